// Calibration loops: window schedule, window evaluation, integrators and skew commands.
module bdl_loop
  import bdl_pkg::*;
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

    output logic [LANES-1:0]             loop_front_ofs_wr,
    output logic [LANES-1:0][ OFS_W-1:0] loop_front_ofs_val,
    output logic [LANES-1:0]             loop_front_gain_wr,
    output logic [LANES-1:0][GAIN_W-1:0] loop_front_gain_val,
    input  logic [LANES-1:0]             front_loop_ofs_pending,
    input  logic [LANES-1:0]             front_loop_gain_pending,

    output logic                      loop_trim_cmd_valid,
    output bdl_skew_cmd_t             loop_trim_cmd,
    output logic                      loop_trim_decide,
    output logic          [LANES-1:0] loop_trim_strobe_next,
    output logic                      loop_trim_restart,

    output bdl_frz_t loop_regs_frz,
    output logic     loop_regs_int_limit,
    output logic     loop_regs_update_dropped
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
      .seq_done_win_log2     (seq_done_win_log2)
  );

  // WINDOW EVALUATION
  logic eval_int_done;
  bdl_frz_t eval_int_frz;
  logic [LANES-1:0] eval_int_ofs_up;
  logic [LANES-1:0] eval_int_ofs_down;
  logic [LANES-1:0] eval_int_gain_up;
  logic [LANES-1:0] eval_int_gain_down;
  logic [LANES-1:0] eval_int_lane_ovr;
  logic [LANES-1:0] eval_int_sat_sum;
  logic [LANES-1:0] eval_int_sat_gain;
  logic eval_oob_mode;
  logic eval_skew_msd_valid;
  logic eval_skew_msd_first;
  logic [ACC_W-1:0] eval_skew_msd;
  logic eval_busy;
  logic eval_stats_rd_en;
  logic [LANE_W-1:0] eval_stats_rd_lane;
  bdl_stat_field_e eval_stats_rd_field;
  logic oob_mode;

  // Out-of-band statistics exist in the corrector only.
  assign oob_mode = !TRIM_ONLY && regs_cal_cfg.oob_mode;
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
      .regs_oob_mode         (oob_mode),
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
      .eval_int_done         (eval_int_done),
      .eval_int_frz          (eval_int_frz),
      .eval_int_lane_ovr     (eval_int_lane_ovr),
      .eval_int_ofs_up       (eval_int_ofs_up),
      .eval_int_ofs_down     (eval_int_ofs_down),
      .eval_int_gain_up      (eval_int_gain_up),
      .eval_int_gain_down    (eval_int_gain_down),
      .eval_int_sat_sum      (eval_int_sat_sum),
      .eval_int_sat_gain     (eval_int_sat_gain),
      .eval_oob_mode         (eval_oob_mode),
      .eval_skew_msd_valid   (eval_skew_msd_valid),
      .eval_skew_msd_first   (eval_skew_msd_first),
      .eval_skew_msd         (eval_skew_msd),
      .eval_busy             (eval_busy)
  );

  // INTEGRATORS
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
      .regs_gain_en(regs_cal_cfg.gain_en),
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
      .int_eval_ofs_final(int_eval_ofs_final),
      .int_loop_gain_final(int_loop_gain_final),
      .int_eval_delta_store(int_eval_delta_store),
      .int_eval_delta_forget(int_eval_delta_forget),
      .int_regs_int_limit(loop_regs_int_limit),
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
      .eval_oob_mode(eval_oob_mode),
      .eval_skew_msd_valid(eval_skew_msd_valid),
      .eval_skew_msd_first(eval_skew_msd_first),
      .eval_skew_msd(eval_skew_msd),
      .eval_int_done(eval_int_done),
      .eval_int_skew_frozen(eval_int_frz.ovr || eval_int_frz.sat || eval_int_frz.power ||
                            eval_int_frz.sens || eval_int_frz.pwr_spread || eval_int_frz.mean_spread),
      .skew_stats_rd_en(skew_stats_rd_en),
      .skew_stats_rd_lane(skew_stats_rd_lane),
      .skew_stats_rd_field(skew_stats_rd_field),
      .stats_loop_rd_data(stats_loop_rd_data),
      .skew_trim_cmd_valid(loop_trim_cmd_valid),
      .skew_trim_cmd(loop_trim_cmd),
      .skew_idle(skew_idle),
      .skew_owed(skew_owed)
  );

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
