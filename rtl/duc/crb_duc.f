crb_duc_coef_pkg.sv
crb_duc_pkg.sv
crb_duc_fifo.sv
crb_duc_halfband.sv
crb_duc_x3.sv
crb_duc_sincos.sv
crb_duc_nco.sv
crb_duc_mixer.sv
crb_duc_combiner.sv
crb_duc_carrier.sv
crb_duc.sv
