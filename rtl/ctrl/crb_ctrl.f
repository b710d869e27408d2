crb_ctrl_pkg.sv
crb_regs_droplog.sv
crb_regs_chain.sv
crb_regs.sv
crb_axi_mem.sv
