crb_seq_pkg.sv
crb_lut_synth_conv.sv
crb_lut_synth_step.sv
crb_lut_synth.sv
crb_adapt_own.sv
crb_adapt_seq.sv
crb_regs_adapt.sv
crb_regs_basis.sv
crb_adapt_engine.sv
