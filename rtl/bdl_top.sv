// Top level of the calibration engine, corrector or trim-only.
module bdl_top
  import bdl_pkg::*;
  import bdl_solver_pkg::*;
#(
    parameter bit TRIM_ONLY = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic [LANES*CODE_W-1:0] adc_code,
    input logic [       LANES-1:0] adc_ovr,
    input logic                    sysref,

    output logic                      m_axis_tvalid,
    output logic [LANES*SAMPLE_W-1:0] m_axis_tdata,
    output logic [       TUSER_W-1:0] m_axis_tuser,

    output logic [LANES*DTC_W-1:0] dtc_code,
    output logic [      LANES-1:0] dtc_update,

    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic                  pready,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pslverr,
    output logic                  irq
);

  localparam int SNAP_WORD_W = $clog2(LANES * SAMPLE_W / APB_DATA_W);

  // RESET
  logic rst_sync_n;

  // INPUT STAGE
  logic tb_front_valid_s1;
  bdl_raw_beat_t tb_front_beat_s1;
  bdl_side_t tb_front_side_s1;

  // FRONT
  logic front_skewfir_valid_s5;
  bdl_beat_t front_skewfir_beat_s5;
  bdl_side_t front_skewfir_side_s5;
  logic [LANES-1:0][OFS_W-1:0] front_regs_ofs_active;
  logic [LANES-1:0][GAIN_W-1:0] front_regs_gain_active;
  logic [LANES-1:0] front_loop_ofs_pending;
  logic [LANES-1:0] front_loop_gain_pending;

  // SKEW FILTER
  logic skewfir_egress_valid;
  bdl_beat_t skewfir_egress_beat;
  logic [LANES-1:0] skewfir_egress_own_ovr;
  bdl_side_t skewfir_egress_side;
  deriv_t [LANES-1:0] skewfir_egress_deriv;
  logic [LANES-1:0] skewfir_trim_c_pending;

  // OUTPUT STAGE
  logic egress_stats_valid;
  bdl_beat_t egress_stats_beat;
  bdl_side_t egress_stats_side;
  deriv_t [LANES-1:0] egress_stats_deriv;

  // STATISTICS
  logic loop_stats_rd_en;
  logic [LANE_W-1:0] loop_stats_rd_lane;
  bdl_stat_field_e loop_stats_rd_field;
  logic [ACC_W-1:0] stats_loop_rd_data;
  logic regs_stats_rd_en;
  logic [LANE_W-1:0] regs_stats_rd_lane;
  bdl_stat_field_e regs_stats_rd_field;
  logic [ACC_W-1:0] stats_regs_rd_data;
  logic stats_loop_window_done;
  logic stats_regs_acc_sat;
  logic loop_stats_sol_rd_en;
  logic [SOL_ADDR_W-1:0] loop_stats_sol_rd_addr;
  logic [ACC_W-1:0] stats_loop_sol_rd_data;
  logic stats_loop_sol_valid;
  logic [1:0] stats_loop_sol_sat;
  logic [GUARD_SUM_W-1:0] stats_loop_sol_b_sum;
  logic [LANES-1:0][SOL_HELD_W-1:0] loop_stats_held_gain;
  logic [LANES-1:0][SOL_HELD_W-1:0] loop_stats_held_skew;
  // The corrector takes its pending flags from the skew filter
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LANES-1:0] stats_trim_c_pending;
  /* verilator lint_on UNUSEDSIGNAL */

  // SCHEDULE AND COMMITS
  logic loop_tb_win_start_next;
  logic loop_tb_win_last_next;
  logic loop_tb_win_abort_next;
  logic loop_tb_upd_land_next;
  logic tb_loop_stop_next;
  logic tb_loop_resume_next;
  logic tb_loop_resume_lead;
  logic tb_fire;
  logic [LANES-1:0] tb_trim_strobe_next;
  logic regs_tb_commit_start;
  bdl_commit_op_t regs_tb_commit_op;
  logic [INDEX_W-1:0] regs_tb_commit_n;
  logic regs_tb_commit_go;
  logic tb_regs_lead_short;
  logic [INDEX_W-1:0] tb_regs_commit_n_now;
  logic tb_regs_commit_armed;
  logic tb_regs_commit_fired;
  logic tb_regs_sched_stopped;
  logic tb_regs_evt_landed;
  logic tb_regs_evt_cancelled;
  logic tb_regs_evt_realign;

  // TIMEBASE CONFIGURATION
  logic [1:0] regs_tb_sysref_mode;
  logic regs_tb_sysref_arm;
  logic tb_regs_sysref_arm_clear;
  logic [23:0] regs_tb_sysref_period;
  logic [INDEX_W-1:0] regs_tb_reload;
  logic [5:0] regs_tb_marker_shift;
  logic [L_APPLY_W-1:0] regs_l_apply;
  logic [INDEX_W-1:0] tb_regs_count;
  logic [INDEX_W-1:0] tb_regs_capture;

  // CALIBRATION CONFIGURATION AND SHADOWS
  bdl_cal_cfg_t regs_cal_cfg;
  bdl_cal_cfg_t regs_shadow_cfg;
  logic [CFG_REGS-1:0] regs_dirty_cfg;
  logic [LANES-1:0][OFS_W-1:0] regs_shadow_ofs;
  logic [LANES-1:0][GAIN_W-1:0] regs_shadow_gain;
  logic [LANES-1:0][TOTAL_W-1:0] regs_shadow_skew;
  logic [LANES-1:0][DTC_W-1:0] regs_shadow_dtc;
  logic [LANES-1:0] regs_dirty_ofs;
  logic [LANES-1:0] regs_dirty_gain;
  logic [LANES-1:0] regs_dirty_skew;
  logic [LANES-1:0] regs_dirty_dtc;
  logic regs_loop_restart_next;

  // LOOP
  logic [LANES-1:0] loop_front_ofs_wr;
  logic [LANES-1:0][OFS_W-1:0] loop_front_ofs_val;
  logic [LANES-1:0] loop_front_gain_wr;
  logic [LANES-1:0][GAIN_W-1:0] loop_front_gain_val;
  logic loop_trim_cmd_valid;
  bdl_skew_cmd_t loop_trim_cmd;
  logic loop_trim_decide;
  logic [LANES-1:0] loop_trim_strobe_next;
  logic loop_trim_restart;
  bdl_frz_t loop_regs_frz;
  logic loop_regs_frz_guard;
  logic loop_regs_int_limit;
  logic loop_regs_update_dropped;
  logic loop_regs_land_near;
  logic [SOL_PATTERNS:1] loop_regs_fallback;
  logic [LANES-1:0] loop_regs_held;

  // TRIM
  // The skew filter takes c in the corrector, and the statistics path in
  // trim-only.
  logic [LANES-1:0] trim_skewfir_c_wr;
  logic [LANES-1:0][SKEW_W-1:0] trim_skewfir_c_val;
  logic [LANES-1:0][SKEW_INT_W-1:0] trim_loop_total;
  logic [LANES-1:0][DTC_W-1:0] trim_regs_q;
  logic [LANES-1:0][SKEW_W-1:0] trim_regs_c;
  logic [Q_W-1:0] trim_regs_q_step;
  logic trim_regs_int_limit;
  logic trim_regs_trim_limit;

  // SNAPSHOT
  logic regs_snap_arm;
  logic regs_snap_cancel;
  logic regs_snap_source;
  bdl_snap_trig_e regs_snap_trigger;
  logic [INDEX_W-1:0] regs_snap_n;
  logic regs_snap_read_start;
  logic [SNAP_ADDR_W-1:0] regs_snap_read_beat;
  logic [SNAP_WORD_W-1:0] regs_snap_read_word;
  logic snap_regs_busy;
  logic snap_regs_armed;
  logic snap_regs_capturing;
  logic snap_regs_done;
  logic [INDEX_W-1:0] snap_regs_first;
  logic snap_regs_evt_done;
  logic snap_regs_evt_cancelled;
  logic [APB_DATA_W-1:0] snap_regs_read_data;

  bdl_reset_sync u_reset_sync (
      .clk        (clk),
      .rst_async_n(rst_n),
      .rst_sync_n (rst_sync_n)
  );

  bdl_timebase u_timebase (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .adc_code                (adc_code),
      .adc_ovr                 (adc_ovr),
      .sysref                  (sysref),
      .tb_front_valid_s1       (tb_front_valid_s1),
      .tb_front_beat_s1        (tb_front_beat_s1),
      .tb_front_side_s1        (tb_front_side_s1),
      .loop_tb_win_start_next  (loop_tb_win_start_next),
      .loop_tb_win_last_next   (loop_tb_win_last_next),
      .loop_tb_win_abort_next  (loop_tb_win_abort_next),
      .loop_tb_upd_land_next   (loop_tb_upd_land_next),
      .tb_loop_stop_next       (tb_loop_stop_next),
      .tb_loop_resume_next     (tb_loop_resume_next),
      .tb_loop_resume_lead     (tb_loop_resume_lead),
      .tb_fire                 (tb_fire),
      .tb_trim_strobe_next     (tb_trim_strobe_next),
      .regs_tb_sysref_mode     (regs_tb_sysref_mode),
      .regs_tb_sysref_arm      (regs_tb_sysref_arm),
      .tb_regs_sysref_arm_clear(tb_regs_sysref_arm_clear),
      .regs_tb_sysref_period   (regs_tb_sysref_period),
      .regs_tb_reload          (regs_tb_reload),
      .regs_tb_marker_shift    (regs_tb_marker_shift),
      .regs_l_apply            (regs_l_apply),
      .tb_regs_count           (tb_regs_count),
      .tb_regs_capture         (tb_regs_capture),
      .regs_tb_commit_start    (regs_tb_commit_start),
      .regs_tb_commit_op       (regs_tb_commit_op),
      .regs_tb_commit_n        (regs_tb_commit_n),
      .regs_tb_commit_go       (regs_tb_commit_go),
      .tb_regs_lead_short      (tb_regs_lead_short),
      .tb_regs_commit_n_now    (tb_regs_commit_n_now),
      .tb_regs_commit_armed    (tb_regs_commit_armed),
      .tb_regs_commit_fired    (tb_regs_commit_fired),
      .tb_regs_sched_stopped   (tb_regs_sched_stopped),
      .tb_regs_evt_landed      (tb_regs_evt_landed),
      .tb_regs_evt_cancelled   (tb_regs_evt_cancelled),
      .tb_regs_evt_realign     (tb_regs_evt_realign)
  );

  bdl_front u_front (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .tb_front_valid_s1      (tb_front_valid_s1),
      .tb_front_beat_s1       (tb_front_beat_s1),
      .tb_front_side_s1       (tb_front_side_s1),
      .loop_front_ofs_wr      (loop_front_ofs_wr),
      .loop_front_ofs_val     (loop_front_ofs_val),
      .loop_front_gain_wr     (loop_front_gain_wr),
      .loop_front_gain_val    (loop_front_gain_val),
      .front_skewfir_valid_s5 (front_skewfir_valid_s5),
      .front_skewfir_beat_s5  (front_skewfir_beat_s5),
      .front_skewfir_side_s5  (front_skewfir_side_s5),
      .front_regs_ofs_active  (front_regs_ofs_active),
      .front_regs_gain_active (front_regs_gain_active),
      .front_loop_ofs_pending (front_loop_ofs_pending),
      .front_loop_gain_pending(front_loop_gain_pending)
  );

  // SKEW FILTER OR BYPASS
  if (TRIM_ONLY) begin : g_trim_only
    assign skewfir_egress_valid = front_skewfir_valid_s5;
    assign skewfir_egress_beat = front_skewfir_beat_s5;
    assign skewfir_egress_own_ovr = front_skewfir_beat_s5.ovr;
    assign skewfir_egress_side = front_skewfir_side_s5;
    assign skewfir_egress_deriv = '0;
    assign skewfir_trim_c_pending = stats_trim_c_pending;
  end else begin : g_corrector
    bdl_skewfir u_skewfir (
        .clk                       (clk),
        .rst_n                     (rst_sync_n),
        .front_skewfir_valid_s5    (front_skewfir_valid_s5),
        .front_skewfir_beat_s5     (front_skewfir_beat_s5),
        .front_skewfir_side_s5     (front_skewfir_side_s5),
        .trim_skewfir_c_wr         (trim_skewfir_c_wr),
        .trim_skewfir_c_val        (trim_skewfir_c_val),
        .skewfir_egress_valid_s15  (skewfir_egress_valid),
        .skewfir_egress_beat_s15   (skewfir_egress_beat),
        .skewfir_egress_own_ovr_s15(skewfir_egress_own_ovr),
        .skewfir_egress_side_s15   (skewfir_egress_side),
        .skewfir_egress_deriv_s15  (skewfir_egress_deriv),
        .skewfir_trim_c_pending    (skewfir_trim_c_pending)
    );
  end

  bdl_egress u_egress (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .skewfir_egress_valid  (skewfir_egress_valid),
      .skewfir_egress_beat   (skewfir_egress_beat),
      .skewfir_egress_own_ovr(skewfir_egress_own_ovr),
      .skewfir_egress_side   (skewfir_egress_side),
      .skewfir_egress_deriv  (skewfir_egress_deriv),
      .m_axis_tvalid         (m_axis_tvalid),
      .m_axis_tdata          (m_axis_tdata),
      .m_axis_tuser          (m_axis_tuser),
      .egress_stats_valid    (egress_stats_valid),
      .egress_stats_beat     (egress_stats_beat),
      .egress_stats_side     (egress_stats_side),
      .egress_stats_deriv    (egress_stats_deriv)
  );

  bdl_stats #(
      .TRIM_ONLY(TRIM_ONLY)
  ) u_stats (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .egress_stats_valid    (egress_stats_valid),
      .egress_stats_beat     (egress_stats_beat),
      .egress_stats_side     (egress_stats_side),
      .egress_stats_deriv    (egress_stats_deriv),
      .regs_stats_win_log2   (regs_cal_cfg.win_log2),
      .loop_stats_rd_en      (loop_stats_rd_en),
      .loop_stats_rd_lane    (loop_stats_rd_lane),
      .loop_stats_rd_field   (loop_stats_rd_field),
      .stats_loop_rd_data    (stats_loop_rd_data),
      .regs_stats_rd_en      (regs_stats_rd_en),
      .regs_stats_rd_lane    (regs_stats_rd_lane),
      .regs_stats_rd_field   (regs_stats_rd_field),
      .stats_regs_rd_data    (stats_regs_rd_data),
      .stats_loop_window_done(stats_loop_window_done),
      .stats_regs_acc_sat    (stats_regs_acc_sat),
      .loop_stats_sol_rd_en  (loop_stats_sol_rd_en),
      .loop_stats_sol_rd_addr(loop_stats_sol_rd_addr),
      .stats_loop_sol_rd_data(stats_loop_sol_rd_data),
      .stats_loop_sol_valid  (stats_loop_sol_valid),
      .stats_loop_sol_sat    (stats_loop_sol_sat),
      .stats_loop_sol_b_sum  (stats_loop_sol_b_sum),
      .loop_stats_held_gain  (loop_stats_held_gain),
      .loop_stats_held_skew  (loop_stats_held_skew),
      .trim_skewfir_c_wr     (trim_skewfir_c_wr),
      .trim_skewfir_c_val    (trim_skewfir_c_val),
      .skewfir_trim_c_pending(stats_trim_c_pending)
  );

  bdl_loop #(
      .TRIM_ONLY(TRIM_ONLY)
  ) u_loop (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .regs_cal_cfg            (regs_cal_cfg),
      .regs_l_apply            (regs_l_apply),
      .loop_tb_win_start_next  (loop_tb_win_start_next),
      .loop_tb_win_last_next   (loop_tb_win_last_next),
      .loop_tb_win_abort_next  (loop_tb_win_abort_next),
      .loop_tb_upd_land_next   (loop_tb_upd_land_next),
      .tb_loop_stop_next       (tb_loop_stop_next),
      .tb_loop_resume_next     (tb_loop_resume_next),
      .tb_loop_resume_lead     (tb_loop_resume_lead),
      .tb_fire                 (tb_fire),
      .regs_loop_restart_next  (regs_loop_restart_next),
      .regs_shadow_ofs         (regs_shadow_ofs),
      .regs_shadow_gain        (regs_shadow_gain),
      .regs_dirty_ofs          (regs_dirty_ofs),
      .regs_dirty_gain         (regs_dirty_gain),
      .regs_dirty_cfg          (regs_dirty_cfg),
      .loop_stats_rd_en        (loop_stats_rd_en),
      .loop_stats_rd_lane      (loop_stats_rd_lane),
      .loop_stats_rd_field     (loop_stats_rd_field),
      .stats_loop_rd_data      (stats_loop_rd_data),
      .stats_loop_window_done  (stats_loop_window_done),
      .loop_stats_sol_rd_en    (loop_stats_sol_rd_en),
      .loop_stats_sol_rd_addr  (loop_stats_sol_rd_addr),
      .stats_loop_sol_rd_data  (stats_loop_sol_rd_data),
      .stats_loop_sol_valid    (stats_loop_sol_valid),
      .stats_loop_sol_sat      (stats_loop_sol_sat),
      .stats_loop_sol_b_sum    (stats_loop_sol_b_sum),
      .loop_stats_held_gain    (loop_stats_held_gain),
      .loop_stats_held_skew    (loop_stats_held_skew),
      .loop_front_ofs_wr       (loop_front_ofs_wr),
      .loop_front_ofs_val      (loop_front_ofs_val),
      .loop_front_gain_wr      (loop_front_gain_wr),
      .loop_front_gain_val     (loop_front_gain_val),
      .front_loop_ofs_pending  (front_loop_ofs_pending),
      .front_loop_gain_pending (front_loop_gain_pending),
      .loop_trim_cmd_valid     (loop_trim_cmd_valid),
      .loop_trim_cmd           (loop_trim_cmd),
      .loop_trim_decide        (loop_trim_decide),
      .loop_trim_strobe_next   (loop_trim_strobe_next),
      .loop_trim_restart       (loop_trim_restart),
      .trim_loop_total         (trim_loop_total),
      .loop_regs_frz           (loop_regs_frz),
      .loop_regs_frz_guard     (loop_regs_frz_guard),
      .loop_regs_int_limit     (loop_regs_int_limit),
      .loop_regs_update_dropped(loop_regs_update_dropped),
      .loop_regs_land_near     (loop_regs_land_near),
      .loop_regs_fallback      (loop_regs_fallback),
      .loop_regs_held          (loop_regs_held)
  );

  bdl_trim #(
      .TRIM_ONLY(TRIM_ONLY)
  ) u_trim (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .regs_cal_cfg          (regs_cal_cfg),
      .regs_shadow_cfg       (regs_shadow_cfg),
      .regs_dirty_cfg        (regs_dirty_cfg),
      .regs_shadow_skew      (regs_shadow_skew),
      .regs_shadow_dtc       (regs_shadow_dtc),
      .regs_dirty_skew       (regs_dirty_skew),
      .regs_dirty_dtc        (regs_dirty_dtc),
      .tb_fire               (tb_fire),
      .tb_trim_strobe_next   (tb_trim_strobe_next),
      .loop_trim_cmd_valid   (loop_trim_cmd_valid),
      .loop_trim_cmd         (loop_trim_cmd),
      .loop_trim_decide      (loop_trim_decide),
      .loop_tb_win_start_next(loop_tb_win_start_next),
      .loop_trim_strobe_next (loop_trim_strobe_next),
      .loop_trim_restart     (loop_trim_restart),
      .trim_skewfir_c_wr     (trim_skewfir_c_wr),
      .trim_skewfir_c_val    (trim_skewfir_c_val),
      .skewfir_trim_c_pending(skewfir_trim_c_pending),
      .dtc_code              (dtc_code),
      .dtc_update            (dtc_update),
      .trim_loop_total       (trim_loop_total),
      .trim_regs_q           (trim_regs_q),
      .trim_regs_c           (trim_regs_c),
      .trim_regs_q_step      (trim_regs_q_step),
      .trim_regs_int_limit   (trim_regs_int_limit),
      .trim_regs_trim_limit  (trim_regs_trim_limit)
  );

  bdl_regs #(
      .TRIM_ONLY(TRIM_ONLY)
  ) u_regs (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .psel                    (psel),
      .penable                 (penable),
      .pwrite                  (pwrite),
      .paddr                   (paddr),
      .pwdata                  (pwdata),
      .pstrb                   (pstrb),
      .pprot                   (pprot),
      .pready                  (pready),
      .prdata                  (prdata),
      .pslverr                 (pslverr),
      .irq                     (irq),
      .regs_cal_cfg            (regs_cal_cfg),
      .regs_shadow_cfg         (regs_shadow_cfg),
      .regs_dirty_cfg          (regs_dirty_cfg),
      .regs_shadow_ofs         (regs_shadow_ofs),
      .regs_shadow_gain        (regs_shadow_gain),
      .regs_shadow_skew        (regs_shadow_skew),
      .regs_shadow_dtc         (regs_shadow_dtc),
      .regs_dirty_ofs          (regs_dirty_ofs),
      .regs_dirty_gain         (regs_dirty_gain),
      .regs_dirty_skew         (regs_dirty_skew),
      .regs_dirty_dtc          (regs_dirty_dtc),
      .regs_loop_restart_next  (regs_loop_restart_next),
      .regs_l_apply            (regs_l_apply),
      .regs_tb_sysref_mode     (regs_tb_sysref_mode),
      .regs_tb_sysref_arm      (regs_tb_sysref_arm),
      .tb_regs_sysref_arm_clear(tb_regs_sysref_arm_clear),
      .regs_tb_sysref_period   (regs_tb_sysref_period),
      .regs_tb_reload          (regs_tb_reload),
      .regs_tb_marker_shift    (regs_tb_marker_shift),
      .tb_regs_count           (tb_regs_count),
      .tb_regs_capture         (tb_regs_capture),
      .regs_tb_commit_start    (regs_tb_commit_start),
      .regs_tb_commit_op       (regs_tb_commit_op),
      .regs_tb_commit_n        (regs_tb_commit_n),
      .regs_tb_commit_go       (regs_tb_commit_go),
      .tb_regs_lead_short      (tb_regs_lead_short),
      .tb_regs_commit_n_now    (tb_regs_commit_n_now),
      .tb_regs_commit_armed    (tb_regs_commit_armed),
      .tb_regs_commit_fired    (tb_regs_commit_fired),
      .tb_regs_sched_stopped   (tb_regs_sched_stopped),
      .tb_fire                 (tb_fire),
      .tb_regs_evt_landed      (tb_regs_evt_landed),
      .tb_regs_evt_cancelled   (tb_regs_evt_cancelled),
      .tb_regs_evt_realign     (tb_regs_evt_realign),
      .front_regs_ofs_active   (front_regs_ofs_active),
      .front_regs_gain_active  (front_regs_gain_active),
      .trim_regs_q             (trim_regs_q),
      .trim_regs_c             (trim_regs_c),
      .trim_regs_q_step        (trim_regs_q_step),
      .regs_stats_rd_en        (regs_stats_rd_en),
      .regs_stats_rd_lane      (regs_stats_rd_lane),
      .regs_stats_rd_field     (regs_stats_rd_field),
      .stats_regs_rd_data      (stats_regs_rd_data),
      .stats_regs_window_done  (stats_loop_window_done),
      .stats_regs_acc_sat      (stats_regs_acc_sat),
      .loop_regs_frz           (loop_regs_frz),
      .loop_regs_frz_guard     (loop_regs_frz_guard),
      .loop_regs_int_limit     (loop_regs_int_limit),
      .loop_regs_update_dropped(loop_regs_update_dropped),
      .loop_regs_land_near     (loop_regs_land_near),
      .loop_regs_fallback      (loop_regs_fallback),
      .loop_regs_held          (loop_regs_held),
      .trim_regs_int_limit     (trim_regs_int_limit),
      .trim_regs_trim_limit    (trim_regs_trim_limit),
      .regs_snap_arm           (regs_snap_arm),
      .regs_snap_cancel        (regs_snap_cancel),
      .regs_snap_source        (regs_snap_source),
      .regs_snap_trigger       (regs_snap_trigger),
      .regs_snap_n             (regs_snap_n),
      .regs_snap_read_start    (regs_snap_read_start),
      .regs_snap_read_beat     (regs_snap_read_beat),
      .regs_snap_read_word     (regs_snap_read_word),
      .snap_regs_busy          (snap_regs_busy),
      .snap_regs_armed         (snap_regs_armed),
      .snap_regs_capturing     (snap_regs_capturing),
      .snap_regs_done          (snap_regs_done),
      .snap_regs_first         (snap_regs_first),
      .snap_regs_evt_done      (snap_regs_evt_done),
      .snap_regs_evt_cancelled (snap_regs_evt_cancelled),
      .snap_regs_read_data     (snap_regs_read_data)
  );

  // The corrected beat is taken as sent on TDATA, and the raw beat, the
  // marker, the realignment and the index from stage 1.
  bdl_snap #(
      .TRIM_ONLY(TRIM_ONLY)
  ) u_snap (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .tb_snap_valid_s1       (tb_front_valid_s1),
      .tb_snap_code_s1        (tb_front_beat_s1.code),
      .tb_snap_marker_s1      (tb_front_side_s1.marker),
      .tb_snap_realign_s1     (tb_regs_evt_realign),
      .tb_snap_count          (tb_regs_count),
      .regs_snap_reload       (regs_tb_reload),
      .egress_snap_tdata      (m_axis_tdata),
      .regs_snap_arm          (regs_snap_arm),
      .regs_snap_cancel       (regs_snap_cancel),
      .regs_snap_source       (regs_snap_source),
      .regs_snap_trigger      (regs_snap_trigger),
      .regs_snap_n            (regs_snap_n),
      .regs_snap_read_start   (regs_snap_read_start),
      .regs_snap_read_beat    (regs_snap_read_beat),
      .regs_snap_read_word    (regs_snap_read_word),
      .snap_regs_busy         (snap_regs_busy),
      .snap_regs_armed        (snap_regs_armed),
      .snap_regs_capturing    (snap_regs_capturing),
      .snap_regs_done         (snap_regs_done),
      .snap_regs_first        (snap_regs_first),
      .snap_regs_evt_done     (snap_regs_evt_done),
      .snap_regs_evt_cancelled(snap_regs_evt_cancelled),
      .snap_regs_read_data    (snap_regs_read_data)
  );

endmodule
