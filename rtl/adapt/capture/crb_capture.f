crb_capture_meas.sv
crb_capture.sv
crb_align_interp_pkg.sv
crb_align_corr_lane.sv
crb_align_corr.sv
crb_align_metric.sv
crb_align_peak.sv
crb_align_refine.sv
crb_align_sqrt_step.sv
crb_align_fine.sv
crb_align_farrow.sv
crb_align_stream.sv
crb_align_gain_sum.sv
crb_align_solve.sv
crb_align_apply.sv
crb_align.sv
