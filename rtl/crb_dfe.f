pkg/crb_pkg.sv
pkg/crb_adapt_pkg.sv
pkg/crb_rsqrt_seed_pkg.sv
common/crb_ram_1rw_array.sv
common/crb_ram_1r1w_array.sv
common/crb_ram_hold_buf.sv
common/crb_ram_1rw_grid.sv
common/crb_ram_1r1w_grid.sv
common/crb_ram_1rw.sv
common/crb_ram_1r1w.sv
common/crb_sat_counter.sv
-F duc/crb_duc.f
-F cfr/crb_cfr.f
-F dpd/crb_dpd.f
-F oc/crb_oc.f
-F ctrl/crb_ctrl.f
-F adapt/crb_adapt.f
-F stats/crb_stats.f
top/crb_timing.sv
top/crb_dac_port.sv
top/crb_tx_chain.sv
top/crb_dfe_top.sv
