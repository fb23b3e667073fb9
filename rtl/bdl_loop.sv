// Calibration loops: window schedule, window evaluation, integrators, solver and skew commands.
module bdl_loop
  import bdl_pkg::*;
  import bdl_solver_pkg::*;
#(
    parameter bit TRIM_ONLY = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input bdl_cal_cfg_t                 regs_cal_cfg,
    input logic         [L_APPLY_W-1:0] regs_l_apply,

    output logic loop_tb_win_start_next,
    output logic loop_tb_win_last_next,
    output logic loop_tb_win_abort_next,
    output logic loop_tb_upd_land_next,
    input  logic tb_loop_stop_next,
    input  logic tb_loop_resume_next,
    input  logic tb_loop_resume_lead,
    input  logic tb_fire,
    input  logic regs_loop_restart_next,

    input logic [   LANES-1:0][ OFS_W-1:0] regs_shadow_ofs,
    input logic [   LANES-1:0][GAIN_W-1:0] regs_shadow_gain,
    input logic [   LANES-1:0]             regs_dirty_ofs,
    input logic [   LANES-1:0]             regs_dirty_gain,
    input logic [CFG_REGS-1:0]             regs_dirty_cfg,

    output logic                         loop_stats_rd_en,
    output logic            [LANE_W-1:0] loop_stats_rd_lane,
    output bdl_stat_field_e              loop_stats_rd_field,
    input  logic            [ ACC_W-1:0] stats_loop_rd_data,
    input  logic                         stats_loop_window_done,

    output logic                   loop_stats_sol_rd_en,
    output logic [ SOL_ADDR_W-1:0] loop_stats_sol_rd_addr,
    input  logic [      ACC_W-1:0] stats_loop_sol_rd_data,
    input  logic                   stats_loop_sol_valid,
    input  logic [            1:0] stats_loop_sol_sat,
    input  logic [GUARD_SUM_W-1:0] stats_loop_sol_b_sum,

    output logic [LANES-1:0][SOL_HELD_W-1:0] loop_stats_held_gain,
    output logic [LANES-1:0][SOL_HELD_W-1:0] loop_stats_held_skew,

    output logic [LANES-1:0]             loop_front_ofs_wr,
    output logic [LANES-1:0][ OFS_W-1:0] loop_front_ofs_val,
    output logic [LANES-1:0]             loop_front_gain_wr,
    output logic [LANES-1:0][GAIN_W-1:0] loop_front_gain_val,
    input  logic [LANES-1:0]             front_loop_ofs_pending,
    input  logic [LANES-1:0]             front_loop_gain_pending,

    output logic                                      loop_trim_cmd_valid,
    output bdl_skew_cmd_t                             loop_trim_cmd,
    output logic                                      loop_trim_decide,
    output logic          [LANES-1:0]                 loop_trim_strobe_next,
    output logic                                      loop_trim_restart,
    input  logic          [LANES-1:0][SKEW_INT_W-1:0] trim_loop_total,

    output bdl_frz_t                  loop_regs_frz,
    output logic                      loop_regs_frz_guard,
    output logic                      loop_regs_int_limit,
    output logic                      loop_regs_update_dropped,
    output logic                      loop_regs_land_near,
    output logic     [SOL_PATTERNS:1] loop_regs_fallback,
    output logic     [     LANES-1:0] loop_regs_held
);

  // SEQUENCER
  logic seq_decide;
  logic seq_restart;
  logic seq_window_complete;
  logic [WIN_LOG2_W-1:0] seq_done_win_log2;

  bdl_loop_seq u_seq (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_win_log2         (regs_cal_cfg.win_log2),
      .regs_l_apply          (regs_l_apply),
      .tb_loop_stop_next     (tb_loop_stop_next),
      .tb_loop_resume_next   (tb_loop_resume_next),
      .tb_loop_resume_lead   (tb_loop_resume_lead),
      .regs_loop_restart_next(regs_loop_restart_next),
      .loop_tb_win_start_next(loop_tb_win_start_next),
      .loop_tb_win_last_next (loop_tb_win_last_next),
      .loop_tb_win_abort_next(loop_tb_win_abort_next),
      .loop_tb_upd_land_next (loop_tb_upd_land_next),
      .seq_decide            (seq_decide),
      .seq_update_dropped    (loop_regs_update_dropped),
      .seq_restart           (seq_restart),
      .seq_window_complete   (seq_window_complete),
      .seq_done_win_log2     (seq_done_win_log2),
      .seq_land_near         (loop_regs_land_near)
  );

  // WINDOW EVALUATION
  logic eval_int_done;
  bdl_frz_t eval_int_frz;
  logic eval_int_frz_guard;
  logic [LANES-1:0] eval_int_ofs_up;
  logic [LANES-1:0] eval_int_ofs_down;
  logic [LANES-1:0] eval_int_gain_up;
  logic [LANES-1:0] eval_int_gain_down;
  logic [LANES-1:0] eval_int_lane_ovr;
  logic [LANES-1:0] eval_int_sat_sum;
  logic [LANES-1:0] eval_int_sat_gain;
  logic eval_solver_mode;
  logic eval_skew_msd_valid;
  logic eval_skew_msd_first;
  logic eval_skew_msd_last;
  logic [ACC_W-1:0] eval_skew_msd;
  logic [LANES-1:0][ACC_W:0] eval_solver_variance;
  logic eval_busy;
  logic eval_stats_rd_en;
  logic [LANE_W-1:0] eval_stats_rd_lane;
  bdl_stat_field_e eval_stats_rd_field;
  logic int_eval_ofs_final;
  logic int_loop_gain_final;
  logic int_eval_delta_store;
  logic int_eval_delta_forget;

  bdl_loop_eval u_eval (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .stats_loop_window_done(stats_loop_window_done),
      .seq_eval_win_log2     (seq_done_win_log2),
      .regs_pwr_floor        (regs_cal_cfg.pwr_floor),
      .regs_sens_shift       (regs_cal_cfg.sens_shift),
      .regs_solver_mode      (regs_cal_cfg.mode != MODE_STATISTICS),
      .regs_mean_spread      (regs_cal_cfg.mean_spread),
      .regs_pwr_spread_shift (regs_cal_cfg.pwr_spread_shift),
      .regs_ofs_delta        (regs_cal_cfg.ofs_delta),
      .int_eval_ofs_final    (int_eval_ofs_final),
      .int_eval_delta_store  (int_eval_delta_store),
      .int_eval_delta_forget (int_eval_delta_forget),
      .loop_stats_rd_en      (eval_stats_rd_en),
      .loop_stats_rd_lane    (eval_stats_rd_lane),
      .loop_stats_rd_field   (eval_stats_rd_field),
      .stats_loop_rd_data    (stats_loop_rd_data),
      .stats_loop_sol_b_sum  (stats_loop_sol_b_sum),
      .eval_int_done         (eval_int_done),
      .eval_int_frz          (eval_int_frz),
      .eval_int_frz_guard    (eval_int_frz_guard),
      .eval_int_lane_ovr     (eval_int_lane_ovr),
      .eval_int_ofs_up       (eval_int_ofs_up),
      .eval_int_ofs_down     (eval_int_ofs_down),
      .eval_int_gain_up      (eval_int_gain_up),
      .eval_int_gain_down    (eval_int_gain_down),
      .eval_int_sat_sum      (eval_int_sat_sum),
      .eval_int_sat_gain     (eval_int_sat_gain),
      .eval_solver_mode      (eval_solver_mode),
      .eval_skew_msd_valid   (eval_skew_msd_valid),
      .eval_skew_msd_first   (eval_skew_msd_first),
      .eval_skew_msd_last    (eval_skew_msd_last),
      .eval_skew_msd         (eval_skew_msd),
      .eval_solver_variance  (eval_solver_variance),
      .eval_busy             (eval_busy)
  );

  // SOLVER OUTPUTS
  logic eval_solver_start;
  logic eval_solver_ready;
  logic eval_solver_discard;
  logic solver_clear;
  logic cal_ctrl_landing;  // the commit carries CAL_CTRL
  logic solver_int_gain_wr;
  logic [LANES-1:0][GAIN_INT_W-1:0] solver_int_gain_val;
  logic solver_gain_advanced;
  logic solver_skew_advanced;
  logic solver_trim_cmd_valid;
  bdl_skew_cmd_t solver_trim_cmd;
  logic solver_int_limit;
  logic solver_busy;
  logic solver_started;
  logic solver_owed;  // a started solve has outputs left
  logic solver_discard;
  logic solver_issue;

  // FREEZE REASONS OF THE SOLVER
  // Any overrange freezes gain and skew of every lane, because it spoils
  // every pattern, and so does a guard band holding more energy than the
  // whole window, because the solver would take that signal for mismatch
  // images. Fallback skew steps wait for the gain gear to come within
  // GEAR_SLACK of final, not for final itself, because the solver's gain gear
  // runs far longer than the lane-wise loop's.
  logic frz_common;
  logic eval_solver_gain_frozen;
  logic eval_solver_skew_frozen;
  logic eval_solver_gain_final;
  logic [LANES-1:0][GAIN_INT_W-1:0] int_solver_gain;
  logic [EXP_W-1:0] int_solver_gain_exp;

  assign frz_common = eval_int_frz.ovr || eval_int_frz.sat || eval_int_frz.power ||
      eval_int_frz.pwr_spread || eval_int_frz.mean_spread || eval_int_frz_guard;
  assign eval_solver_gain_frozen = !regs_cal_cfg.gain_en || frz_common;
  assign eval_solver_skew_frozen = frz_common || eval_int_frz.sens;
  assign eval_solver_gain_final = !regs_cal_cfg.gain_en ||
      {1'b0, int_solver_gain_exp} <=
      {1'b0, regs_cal_cfg.gain_step.final_exp} + (EXP_W + 1)'(regs_cal_cfg.solver.gear_slack);

  // INTEGRATORS
  logic int_regs_int_limit;
  logic [LANES-1:0][OFS_W-1:0] int_front_ofs_val;
  logic [LANES-1:0][GAIN_W-1:0] int_front_gain_val;
  logic int_front_commit_wr;
  logic [LANES-1:0] int_front_ofs_mask;
  logic [LANES-1:0] int_front_gain_mask;
  logic int_window_owed;
  logic int_busy;

  bdl_loop_integrator u_integrator (
      .clk(clk),
      .rst_n(rst_n),
      .regs_ofs_en(regs_cal_cfg.ofs_en),
      .regs_gain_en(regs_cal_cfg.gain_en && !eval_solver_mode),
      .regs_dc_remove(regs_cal_cfg.dc_remove),
      .regs_ofs_step(regs_cal_cfg.ofs_step),
      .regs_gain_step(regs_cal_cfg.gain_step),
      .eval_int_done(eval_int_done),
      .eval_int_ofs_frozen(eval_int_frz.mean_spread || eval_int_frz.ofs_delta),
      .eval_int_gain_frozen (eval_int_frz.power || eval_int_frz.pwr_spread || eval_int_frz.mean_spread),
      .eval_int_ofs_up(eval_int_ofs_up),
      .eval_int_ofs_down(eval_int_ofs_down),
      .eval_int_gain_up(eval_int_gain_up),
      .eval_int_gain_down(eval_int_gain_down),
      .eval_int_lane_ovr(eval_int_lane_ovr),
      .eval_int_sat_sum(eval_int_sat_sum),
      .eval_int_sat_gain(eval_int_sat_gain),
      .seq_window_complete(seq_window_complete),
      .seq_restart(seq_restart),
      .solver_int_gain_wr(solver_int_gain_wr && solver_issue),
      .solver_int_gain_val(solver_int_gain_val),
      .solver_gain_advanced(solver_gain_advanced && solver_issue),
      .tb_fire(tb_fire),
      .tb_loop_resume_next(tb_loop_resume_next),
      .regs_shadow_ofs(regs_shadow_ofs),
      .regs_shadow_gain(regs_shadow_gain),
      .regs_dirty_ofs(regs_dirty_ofs),
      .regs_dirty_gain(regs_dirty_gain),
      .regs_dirty_cfg(regs_dirty_cfg),
      .int_front_ofs_val(int_front_ofs_val),
      .int_front_gain_val(int_front_gain_val),
      .int_front_commit_wr(int_front_commit_wr),
      .int_front_ofs_mask(int_front_ofs_mask),
      .int_front_gain_mask(int_front_gain_mask),
      .int_solver_gain(int_solver_gain),
      .int_solver_gain_exp(int_solver_gain_exp),
      .int_eval_ofs_final(int_eval_ofs_final),
      .int_loop_gain_final(int_loop_gain_final),
      .int_eval_delta_store(int_eval_delta_store),
      .int_eval_delta_forget(int_eval_delta_forget),
      .int_regs_int_limit(int_regs_int_limit),
      .int_window_owed(int_window_owed),
      .int_busy(int_busy)
  );

  // PENDING WRITES
  // An update writes every lane. A commit writes its dirty lanes on the
  // cycle after firing, when the integrators already hold the committed
  // values.
  always_comb begin
    loop_front_ofs_val  = int_front_ofs_val;
    loop_front_gain_val = int_front_gain_val;
    if (seq_decide) begin
      loop_front_ofs_wr  = '1;
      loop_front_gain_wr = '1;
    end else if (int_front_commit_wr) begin
      loop_front_ofs_wr  = int_front_ofs_mask;
      loop_front_gain_wr = int_front_gain_mask;
    end else begin
      loop_front_ofs_wr  = '0;
      loop_front_gain_wr = '0;
    end
  end

  // SKEW LOOP
  logic skew_stats_rd_en;
  logic [LANE_W-1:0] skew_stats_rd_lane;
  bdl_stat_field_e skew_stats_rd_field;
  logic skew_trim_cmd_valid;
  bdl_skew_cmd_t skew_trim_cmd;
  logic [LANES-1:0][SKEW_ERR_W-1:0] skew_solver_msd;
  logic [EXP_W-1:0] skew_solver_exp;
  logic skew_pass_done;
  logic skew_discard;
  logic skew_idle;
  logic skew_owed;

  bdl_loop_skew #(
      .TRIM_ONLY(TRIM_ONLY)
  ) u_skew (
      .clk(clk),
      .rst_n(rst_n),
      .regs_skew_en(regs_cal_cfg.skew_en),
      .regs_trim_en(regs_cal_cfg.trim_en),
      .regs_gain_en(regs_cal_cfg.gain_en),
      .regs_skew_start_exp(regs_cal_cfg.skew_step.start_exp),
      .regs_skew_final_exp(regs_cal_cfg.skew_step.final_exp),
      .regs_skew_gear_windows(regs_cal_cfg.skew_step.gear_windows),
      .regs_dirty_cfg(regs_dirty_cfg),
      .tb_fire(tb_fire),
      .tb_loop_resume_next(tb_loop_resume_next),
      .seq_window_complete(seq_window_complete),
      .seq_restart(seq_restart),
      .int_skew_gain_final(int_loop_gain_final),
      .eval_solver_mode(eval_solver_mode),
      .eval_skew_msd_valid(eval_skew_msd_valid),
      .eval_skew_msd_first(eval_skew_msd_first),
      .eval_skew_msd_last(eval_skew_msd_last),
      .eval_skew_msd(eval_skew_msd),
      .eval_int_done(eval_int_done),
      .eval_int_skew_frozen(frz_common || eval_int_frz.sens),
      .solver_skew_advanced(solver_skew_advanced && solver_issue),
      .skew_stats_rd_en(skew_stats_rd_en),
      .skew_stats_rd_lane(skew_stats_rd_lane),
      .skew_stats_rd_field(skew_stats_rd_field),
      .stats_loop_rd_data(stats_loop_rd_data),
      .skew_trim_cmd_valid(skew_trim_cmd_valid),
      .skew_trim_cmd(skew_trim_cmd),
      .skew_solver_msd(skew_solver_msd),
      .skew_solver_exp(skew_solver_exp),
      .skew_pass_done(skew_pass_done),
      .skew_discard(skew_discard),
      .skew_idle(skew_idle),
      .skew_owed(skew_owed)
  );

  // SOLVER
  // The solver starts with the bank copy and takes the freeze reasons, the
  // variance differences and the running-sum errors once the skew pass has
  // formed them. A restart after the window completed discards everything
  // the solver would still write.
  localparam int CFG_CAL_CTRL = 0;

  assign eval_solver_start = stats_loop_window_done && regs_cal_cfg.mode != MODE_STATISTICS;
  assign eval_solver_ready = skew_pass_done && eval_solver_mode;
  assign eval_solver_discard = skew_discard || seq_restart;
  assign solver_clear = seq_restart || (tb_loop_resume_next && cal_ctrl_landing);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cal_ctrl_landing <= 1'b0;
    end else if (tb_fire) begin
      cal_ctrl_landing <= regs_dirty_cfg[CFG_CAL_CTRL];
    end else if (tb_loop_resume_next) begin
      cal_ctrl_landing <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      solver_started <= 1'b0;
      solver_discard <= 1'b0;
    end else begin
      solver_started <= eval_solver_start;
      if (eval_solver_start) begin
        solver_discard <= eval_solver_discard;
      end else if (seq_restart && solver_owed) begin
        solver_discard <= 1'b1;
      end
    end
  end

  assign solver_owed  = solver_started || solver_busy;
  assign solver_issue = !solver_discard && !seq_restart;

  bdl_loop_solver #(
      .TRIM_ONLY(TRIM_ONLY)
  ) u_solver (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_cal_cfg           (regs_cal_cfg),
      .eval_solver_start      (eval_solver_start),
      .eval_solver_ready      (eval_solver_ready),
      .eval_solver_discard    (eval_solver_discard),
      .eval_solver_gain_frozen(eval_solver_gain_frozen),
      .eval_solver_skew_frozen(eval_solver_skew_frozen),
      .eval_solver_overrange  (eval_int_frz.ovr),
      .eval_solver_gain_final (eval_solver_gain_final),
      .eval_solver_variance   (eval_solver_variance),
      .skew_solver_msd        (skew_solver_msd),
      .int_solver_gain_exp    (int_solver_gain_exp),
      .skew_solver_exp        (skew_solver_exp),
      .int_solver_gain        (int_solver_gain),
      .trim_loop_total        (trim_loop_total),
      .solver_clear           (solver_clear),
      .loop_stats_sol_rd_en   (loop_stats_sol_rd_en),
      .loop_stats_sol_rd_addr (loop_stats_sol_rd_addr),
      .stats_loop_sol_rd_data (stats_loop_sol_rd_data),
      .stats_loop_sol_valid   (stats_loop_sol_valid),
      .stats_loop_sol_sat     (stats_loop_sol_sat),
      .solver_int_gain_wr     (solver_int_gain_wr),
      .solver_int_gain_val    (solver_int_gain_val),
      .solver_gain_advanced   (solver_gain_advanced),
      .solver_skew_advanced   (solver_skew_advanced),
      .solver_trim_cmd_valid  (solver_trim_cmd_valid),
      .solver_trim_cmd        (solver_trim_cmd),
      .loop_stats_held_gain   (loop_stats_held_gain),
      .loop_stats_held_skew   (loop_stats_held_skew),
      .loop_regs_fallback     (loop_regs_fallback),
      .loop_regs_held         (loop_regs_held),
      .solver_int_limit       (solver_int_limit),
      .solver_busy            (solver_busy)
  );

  // TRIM COMMANDS
  // The skew loop and the solver never run in the same window.
  assign loop_trim_cmd_valid = skew_trim_cmd_valid || (solver_trim_cmd_valid && solver_issue);
  assign loop_trim_cmd = solver_trim_cmd_valid ? solver_trim_cmd : skew_trim_cmd;

  // STATISTICS READS
  // The evaluation pass is over before the skew pass starts.
  assign loop_stats_rd_en = eval_stats_rd_en || skew_stats_rd_en;
  assign loop_stats_rd_lane = skew_stats_rd_en ? skew_stats_rd_lane : eval_stats_rd_lane;
  assign loop_stats_rd_field = skew_stats_rd_en ? skew_stats_rd_field : eval_stats_rd_field;

  // HANDOVER STROBES
  // Every decided update lands, so its strobe follows the decision by the
  // two cycles between X - L_apply - 3 and X - L_apply - 1. The trim passes
  // it only to lanes whose code moved.
  logic [2:1] strobe_delay;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strobe_delay <= '0;
    end else begin
      strobe_delay <= {strobe_delay[1], seq_decide};
    end
  end

  assign loop_trim_strobe_next = {LANES{strobe_delay[2]}};

  // TRIM AND STATUS
  assign loop_trim_decide = seq_decide;
  assign loop_trim_restart = seq_restart;

  assign loop_regs_frz = eval_int_done ? eval_int_frz : '0;
  assign loop_regs_frz_guard = eval_int_done && eval_int_frz_guard;

  // INT_LIMIT
  assign loop_regs_int_limit = int_regs_int_limit || (solver_int_limit && solver_issue);

  // UNUSED INPUTS
  // The pending flags and the busy, idle and owed states are only watched by the
  // bound checker. The trim fields of the configuration are read by the trim.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LANES-1:0] unused_pending;
  logic [4:0] unused_state;
  bdl_cal_cfg_t unused_cfg;
  assign unused_pending = front_loop_ofs_pending | front_loop_gain_pending;
  assign unused_state = {eval_busy, int_window_owed, int_busy, skew_idle, skew_owed};
  assign unused_cfg = regs_cal_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
