`verilator_config

// the RAM wrappers' simulation-only flag starts their address checks at the first clock edge,
// because the users' enables hold random pre-reset values until then; it is not synthesized
lint_off -rule PROCASSINIT -file "*rtl/common/crb_ram_1r*.sv" -match "*checking_r*"

// the sequencer reads only the figures its checks need; the register block reads the rest
lint_off -rule UNUSEDSIGNAL -file "*rtl/adapt/seq/crb_adapt_seq.sv" -match "*i_cap_meas*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/adapt/seq/crb_adapt_seq.sv" -match "*i_align_res*"
