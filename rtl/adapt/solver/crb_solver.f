crb_solver_table_pkg.sv
crb_solver_pkg.sv
crb_solver_umul.sv
crb_solver_fmul.sv
crb_solver_fadd.sv
crb_solver_fix2sf.sv
crb_solver_newton.sv
crb_solver_rsqrt.sv
crb_solver_cmac.sv
crb_solver_load.sv
crb_solver_sched.sv
crb_solver_work.sv
crb_solver.sv
