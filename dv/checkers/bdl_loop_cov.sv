// Cover points of qualification, gears and saturation of the loops.
module bdl_loop_cov
  import bdl_pkg::*;
  import bdl_solver_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input bdl_cal_cfg_t              regs_cal_cfg,
    input bdl_frz_t                  loop_regs_frz,
    input logic                      loop_regs_frz_guard,
    input logic                      loop_regs_update_dropped,
    input logic                      eval_int_done,
    input logic          [LANES-1:0] eval_int_lane_ovr,
    input logic                      eval_solver_mode,
    input logic                      int_loop_gain_final,
    input logic                      seq_restart,
    input logic          [LANES-1:0] eval_int_ofs_up,
    input logic          [LANES-1:0] eval_int_ofs_down,
    input logic          [LANES-1:0] eval_int_gain_up,
    input logic          [LANES-1:0] eval_int_gain_down,
    input logic                      loop_trim_cmd_valid,
    input bdl_skew_cmd_t             loop_trim_cmd,

    input logic [EXP_W-1:0] ofs_exponent,
    input logic             ofs_reload,
    input logic [EXP_W-1:0] gain_exponent,
    input logic             gain_reload,
    input logic [EXP_W-1:0] skew_exponent,
    input logic             skew_reload,
    input logic             ofs_landing,
    input logic             gain_landing,
    input logic             skew_landing,

    input logic ofs_write,
    input logic ofs_clamped,
    input logic gain_write,
    input logic gain_clamped,
    input logic recenter_write,
    input logic recenter_clamped,
    input logic int_discard,
    input logic [LANES-1:0] ofs_qual,
    input logic [LANES-1:0] gain_qual,

    input logic                  loop_trim_decide,
    input logic                  eval_solver_start,
    input logic                  eval_solver_discard,
    input logic                  eval_solver_gain_final,
    input logic                  solver_int_gain_wr,
    input logic                  solver_gain_advanced,
    input logic                  solver_skew_advanced,
    input logic                  solver_int_limit,
    input logic                  solver_discard,
    input logic [SOL_PATTERNS:1] loop_regs_fallback,
    input logic [     LANES-1:0] loop_regs_held
);

  // FREEZE RULES
  c_frz_ovr :
  cover property (@(posedge clk) loop_regs_frz.ovr);
  c_frz_sat :
  cover property (@(posedge clk) loop_regs_frz.sat);
  c_frz_power :
  cover property (@(posedge clk) loop_regs_frz.power);
  c_frz_sens :
  cover property (@(posedge clk) loop_regs_frz.sens);
  c_frz_mean_spread :
  cover property (@(posedge clk) loop_regs_frz.mean_spread);
  c_frz_pwr_spread :
  cover property (@(posedge clk) loop_regs_frz.pwr_spread);
  c_frz_ofs_delta :
  cover property (@(posedge clk) loop_regs_frz.ofs_delta);
  c_frz_guard :
  cover property (@(posedge clk) loop_regs_frz_guard);
  c_frz_guard_alone :
  cover property (@(posedge clk) loop_regs_frz_guard && loop_regs_frz == '0);
  c_ovr_one_lane :
  cover property (@(posedge clk) eval_int_done && $onehot(
      eval_int_lane_ovr
  ) && !eval_int_lane_ovr[0]);
  c_ovr_lane0_only :
  cover property (@(posedge clk) eval_int_done && eval_int_lane_ovr == 16'd1);
  c_skew_waits_gain :
  cover property (@(posedge clk)
      eval_int_done && regs_cal_cfg.skew_en && regs_cal_cfg.gain_en && !eval_solver_mode &&
      !int_loop_gain_final);
  c_update_dropped :
  cover property (@(posedge clk) loop_regs_update_dropped);
  c_restart_discard :
  cover property (@(posedge clk) seq_restart && int_discard);

  // GEARS
  c_ofs_gear_step :
  cover property (@(posedge clk) !$past(ofs_reload) && ofs_exponent < $past(ofs_exponent));
  c_gain_gear_step :
  cover property (@(posedge clk) !$past(gain_reload) && gain_exponent < $past(gain_exponent));
  c_skew_gear_step :
  cover property (@(posedge clk) !$past(skew_reload) && skew_exponent < $past(skew_exponent));
  c_ofs_gear_commit :
  cover property (@(posedge clk) ofs_reload && $past(ofs_landing));
  c_gain_gear_commit :
  cover property (@(posedge clk) gain_reload && $past(gain_landing));
  c_skew_gear_commit :
  cover property (@(posedge clk) skew_reload && $past(skew_landing));
  c_gear_restart :
  cover property (@(posedge clk) seq_restart);

  // STEP SIGNS AND LEAK
  c_ofs_step_up :
  cover property (@(posedge clk) eval_int_done && |eval_int_ofs_up);
  c_ofs_step_down :
  cover property (@(posedge clk) eval_int_done && |eval_int_ofs_down);
  c_gain_step_up :
  cover property (@(posedge clk) eval_int_done && |eval_int_gain_up);
  c_gain_step_down :
  cover property (@(posedge clk) eval_int_done && |eval_int_gain_down);
  c_skew_step_up :
  cover property (@(posedge clk) loop_trim_cmd_valid && !loop_trim_cmd.recentre && $signed(
      loop_trim_cmd.delta
  ) > 0);
  c_skew_step_down :
  cover property (@(posedge clk) loop_trim_cmd_valid && !loop_trim_cmd.recentre && $signed(
      loop_trim_cmd.delta
  ) < 0);
  c_ofs_leak :
  cover property (@(posedge clk) ofs_write && |ofs_qual && regs_cal_cfg.ofs_step.leak_shift != 0);
  c_gain_leak :
  cover property (@(posedge clk)
      gain_write && |gain_qual && regs_cal_cfg.gain_step.leak_shift != 0);

  // SOLVER
  // Fallback and held lanes are scored on the decision of the update that
  // carries them.
  c_solver_window :
  cover property (@(posedge clk) eval_int_done && eval_solver_mode);
  c_solver_discarded :
  cover property (@(posedge clk) eval_solver_start && eval_solver_discard);
  c_solver_gain_not_final :
  cover property (@(posedge clk) eval_solver_start && !eval_solver_gain_final);
  c_solver_gain_write :
  cover property (@(posedge clk) solver_int_gain_wr && !solver_discard);
  c_solver_gain_gear :
  cover property (@(posedge clk) solver_gain_advanced && !solver_discard);
  c_solver_skew_gear :
  cover property (@(posedge clk) solver_skew_advanced && !solver_discard);
  c_solver_limit :
  cover property (@(posedge clk) solver_int_limit && !solver_discard);
  c_every_pattern_fell_back :
  cover property (@(posedge clk) loop_trim_decide && eval_solver_mode && &loop_regs_fallback);
  c_no_pattern_fell_back :
  cover property (@(posedge clk) loop_trim_decide && eval_solver_mode && loop_regs_fallback == '0);
  c_held_lane :
  cover property (@(posedge clk) loop_trim_decide && eval_solver_mode && |loop_regs_held);

  for (genvar m = 1; m <= SOL_PATTERNS; m++) begin : g_pattern
    c_fell_back :
    cover property (@(posedge clk) loop_trim_decide && eval_solver_mode && loop_regs_fallback[m]);
    c_solved :
    cover property (@(posedge clk) loop_trim_decide && eval_solver_mode && !loop_regs_fallback[m]);
  end

  // INTEGRATOR SATURATION
  c_ofs_saturated :
  cover property (@(posedge clk) ofs_write && ofs_clamped);
  c_gain_saturated :
  cover property (@(posedge clk) gain_write && gain_clamped);
  c_recenter_saturated :
  cover property (@(posedge clk) recenter_write && recenter_clamped);

endmodule

bind bdl_loop bdl_loop_cov u_bdl_loop_cov (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .regs_cal_cfg            (regs_cal_cfg),
    .loop_regs_frz           (loop_regs_frz),
    .loop_regs_frz_guard     (loop_regs_frz_guard),
    .loop_regs_update_dropped(loop_regs_update_dropped),
    .eval_int_done           (eval_int_done),
    .eval_int_lane_ovr       (eval_int_lane_ovr),
    .eval_solver_mode        (eval_solver_mode),
    .int_loop_gain_final     (int_loop_gain_final),
    .seq_restart             (seq_restart),
    .eval_int_ofs_up         (eval_int_ofs_up),
    .eval_int_ofs_down       (eval_int_ofs_down),
    .eval_int_gain_up        (eval_int_gain_up),
    .eval_int_gain_down      (eval_int_gain_down),
    .loop_trim_cmd_valid     (loop_trim_cmd_valid),
    .loop_trim_cmd           (loop_trim_cmd),
    .ofs_exponent            (u_integrator.ofs_gear.exponent),
    .ofs_reload              (u_integrator.ofs_gear_reload),
    .gain_exponent           (u_integrator.gain_gear.exponent),
    .gain_reload             (u_integrator.gain_gear_reload),
    .skew_exponent           (u_skew.gear.exponent),
    .skew_reload             (u_skew.gear_reload),
    .ofs_landing             (u_integrator.ofs_gear_landing),
    .gain_landing            (u_integrator.gain_gear_landing),
    .skew_landing            (u_skew.gear_landing),
    .ofs_write               (u_integrator.write_enable && u_integrator.update_valid[2]),
    .ofs_clamped             (u_integrator.ofs_clamped),
    .gain_write              (u_integrator.write_enable && u_integrator.update_valid[2]),
    .gain_clamped            (u_integrator.gain_clamped),
    .recenter_write          (u_integrator.write_enable && u_integrator.recenter_valid),
    .recenter_clamped        (u_integrator.recenter_clamped),
    .int_discard             (u_integrator.discard),
    .ofs_qual                (u_integrator.ofs_qual),
    .gain_qual               (u_integrator.gain_qual),
    .loop_trim_decide        (loop_trim_decide),
    .eval_solver_start       (eval_solver_start),
    .eval_solver_discard     (eval_solver_discard),
    .eval_solver_gain_final  (eval_solver_gain_final),
    .solver_int_gain_wr      (solver_int_gain_wr),
    .solver_gain_advanced    (solver_gain_advanced),
    .solver_skew_advanced    (solver_skew_advanced),
    .solver_int_limit        (solver_int_limit),
    .solver_discard          (solver_discard),
    .loop_regs_fallback      (loop_regs_fallback),
    .loop_regs_held          (loop_regs_held)
);
