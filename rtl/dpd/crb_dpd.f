crb_dpd_pkg.sv
crb_dpd_mag.sv
crb_dpd_branch.sv
crb_dpd_sum.sv
crb_dpd_actuator.sv
crb_band_coef_pkg.sv
crb_band_pkg.sv
crb_band_rail.sv
crb_band_split.sv
