crb_cfr_pkg.sv
crb_cfr_halfband.sv
crb_cfr_rsqrt.sv
crb_cfr_excess.sv
crb_cfr_peak_detect.sv
crb_cfr_pulse_gen.sv
crb_cfr_mem_port.sv
crb_cfr_cancel.sv
crb_cfr_clip.sv
crb_cfr_stage.sv
