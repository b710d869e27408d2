crb_stats_pkg.sv
crb_stats_power.sv
crb_stats_window.sv
crb_stats.sv
crb_protect_chain.sv
crb_protect.sv
