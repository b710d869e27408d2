crb_dpd_pkg.sv
crb_dpd_mag.sv
crb_dpd_branch.sv
crb_dpd_sum.sv
crb_dpd_actuator.sv
