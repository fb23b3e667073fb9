bdl_pkg.sv
bdl_reset_sync.sv
bdl_timebase.sv
bdl_front_lane.sv
bdl_front.sv
bdl_skewfir_csa.sv
bdl_skewfir_lane.sv
bdl_skewfir.sv
bdl_egress.sv
bdl_stats_acc.sv
bdl_stats_lane.sv
bdl_stats.sv
bdl_loop_eval.sv
bdl_loop_integrator.sv
bdl_loop_seq.sv
bdl_loop.sv
bdl_trim.sv
bdl_regs_cfg.sv
bdl_regs_status.sv
bdl_regs.sv
bdl_top.sv
