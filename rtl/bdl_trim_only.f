bdl_pkg.sv
bdl_solver_pkg.sv
bdl_solver_taps_pkg.sv
bdl_reset_sync.sv
bdl_timebase.sv
bdl_front_lane.sv
bdl_front.sv
bdl_egress.sv
bdl_skewfir_csa.sv
bdl_stats_acc.sv
bdl_stats_lane.sv
bdl_stats_sol_correct.sv
bdl_stats_sol_diff_lane.sv
bdl_stats_sol_diff.sv
bdl_stats_sol_front.sv
bdl_stats_sol_csa.sv
bdl_stats_sol_history.sv
bdl_stats_sol_class.sv
bdl_stats_sol_parts.sv
bdl_stats_sol_acc.sv
bdl_stats_sol_lane.sv
bdl_stats_sol_moment.sv
bdl_stats_sol_sums.sv
bdl_stats_sol.sv
bdl_stats.sv
bdl_loop_square.sv
bdl_loop_eval.sv
bdl_loop_integrator.sv
bdl_loop_seq.sv
bdl_loop_skew.sv
bdl_loop_solver_mac.sv
bdl_loop_solver_vector.sv
bdl_loop_solver_moments.sv
bdl_loop_solver_engines.sv
bdl_loop_solver_steps.sv
bdl_loop_solver.sv
bdl_loop.sv
bdl_trim_seek.sv
bdl_trim.sv
bdl_regs_cfg.sv
bdl_regs_status.sv
bdl_regs_snap.sv
bdl_regs.sv
sim/fakeram7_256x256.sv
bdl_ram_sp.sv
bdl_snap.sv
bdl_top.sv
-GTRIM_ONLY=1
