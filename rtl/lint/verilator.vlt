`verilator_config

// the observation port is accepted and held ready, its data is read by the capture engine, which is not built yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/crb_dfe_top.sv" -match "*i_obs_t*"

// the gate-open flag is consumed by the capture rejection of the adaptation engine, which is not built yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/crb_dfe_top.sv" -match "*gate_open*"
