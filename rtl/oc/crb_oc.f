crb_oc_table_pkg.sv
crb_oc_pkg.sv
crb_oc_farrow.sv
crb_oc_delay.sv
crb_oc_correct.sv
crb_oc_gate.sv
crb_out_cond.sv
