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
  logic [LANES-1:0] eval_int_sat_power;
  logic [LANES-1:0] eval_int_skew_up;
  logic [LANES-1:0] eval_int_skew_down;
  logic eval_busy;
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
      .regs_mean_spread      (regs_cal_cfg.mean_spread),
      .regs_pwr_spread_shift (regs_cal_cfg.pwr_spread_shift),
      .regs_ofs_delta        (regs_cal_cfg.ofs_delta),
      .int_eval_ofs_final    (int_eval_ofs_final),
      .int_eval_delta_store  (int_eval_delta_store),
      .int_eval_delta_forget (int_eval_delta_forget),
      .loop_stats_rd_en      (loop_stats_rd_en),
      .loop_stats_rd_lane    (loop_stats_rd_lane),
      .loop_stats_rd_field   (loop_stats_rd_field),
      .stats_loop_rd_data    (stats_loop_rd_data),
      .eval_int_done         (eval_int_done),
      .eval_int_frz          (eval_int_frz),
      .eval_int_ofs_up       (eval_int_ofs_up),
      .eval_int_ofs_down     (eval_int_ofs_down),
      .eval_int_gain_up      (eval_int_gain_up),
      .eval_int_gain_down    (eval_int_gain_down),
      .eval_int_lane_ovr     (eval_int_lane_ovr),
      .eval_int_sat_sum      (eval_int_sat_sum),
      .eval_int_sat_power    (eval_int_sat_power),
      .eval_int_skew_up      (eval_int_skew_up),
      .eval_int_skew_down    (eval_int_skew_down),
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
      .eval_int_sat_power(eval_int_sat_power),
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

  // SKEW QUALIFICATION
  localparam int CFG_SKEW_STEP = (int'(REG_SKEW_STEP) - int'(REG_CAL_CTRL)) / 4;
  localparam int CFG_SKEW_GEAR = (int'(REG_SKEW_GEAR) - int'(REG_CAL_CTRL)) / 4;
  localparam int DELTA_W = TOTAL_W + SKEW_FRAC_W;

  typedef logic signed [DELTA_W-1:0] delta_t;

  typedef enum logic [1:0] {
    SKEW_IDLE,
    SKEW_ISSUE,
    SKEW_RECENTRE,
    SKEW_FINISH
  } skew_state_e;

  typedef struct packed {
    logic [EXP_W-1:0]  exponent;
    logic [GEAR_W-1:0] count;
  } skew_gear_t;

  logic skew_enable;
  logic skew_frozen;
  logic [LANES-1:0] skew_qual_now;
  logic [LANES-1:0] skew_qual;

  // Skew waits for the gain loop, because a gain error reads as a false skew
  // in the MSD detector and the early coarse steps would run away with it.
  assign skew_enable = !TRIM_ONLY && regs_cal_cfg.skew_en &&
      (int_loop_gain_final || !regs_cal_cfg.gain_en);
  assign skew_frozen = eval_int_frz.power || eval_int_frz.sens || eval_int_frz.pwr_spread ||
      eval_int_frz.mean_spread || eval_int_frz.sat;

  always_comb begin
    skew_qual_now[0] = 1'b0;
    for (int k = 1; k < LANES; k++) begin
      skew_qual_now[k] = skew_enable && !skew_frozen && !eval_int_lane_ovr[k-1] &&
          !eval_int_lane_ovr[k] && !eval_int_lane_ovr[(k+1)%LANES];
    end
  end

  // SKEW CONTROL
  skew_state_e skew_state;
  logic [LANE_W-1:0] skew_lane;
  logic skew_owed;  // a completed window has not issued its commands yet
  logic skew_discard;  // a restart came after the window completed
  logic skew_issue;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skew_state <= SKEW_IDLE;
      skew_lane  <= '0;
    end else begin
      case (skew_state)
        SKEW_IDLE: begin
          skew_lane <= LANE_W'(1);
          if (eval_int_done) skew_state <= SKEW_ISSUE;
        end
        SKEW_ISSUE: begin
          skew_lane <= skew_lane + 1'b1;
          if (skew_lane == LANE_W'(LANES - 1)) skew_state <= SKEW_RECENTRE;
        end
        SKEW_RECENTRE: skew_state <= SKEW_FINISH;
        default: skew_state <= SKEW_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skew_qual <= '0;
    end else if (eval_int_done) begin
      skew_qual <= skew_qual_now;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skew_owed <= 1'b0;
      skew_discard <= 1'b0;
    end else begin
      if (seq_window_complete) begin
        skew_owed <= 1'b1;
      end else if (skew_state == SKEW_FINISH) begin
        skew_owed <= 1'b0;
      end
      if (seq_restart && skew_owed) begin
        skew_discard <= 1'b1;
      end else if (skew_state == SKEW_FINISH) begin
        skew_discard <= 1'b0;
      end
    end
  end

  assign skew_issue = !skew_discard && !seq_restart;

  // SKEW GEAR
  skew_gear_t skew_gear;
  logic skew_gear_reload;
  logic skew_gear_landing;  // the commit carries SKEW_STEP or SKEW_GEAR

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skew_gear_reload  <= 1'b1;
      skew_gear_landing <= 1'b0;
    end else begin
      skew_gear_reload <= seq_restart || (tb_loop_resume_next && skew_gear_landing);
      if (tb_fire) begin
        skew_gear_landing <= regs_dirty_cfg[CFG_SKEW_STEP] || regs_dirty_cfg[CFG_SKEW_GEAR];
      end else if (tb_loop_resume_next) begin
        skew_gear_landing <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skew_gear <= '0;
    end else if (skew_gear_reload) begin
      skew_gear <= '{exponent: regs_cal_cfg.skew_step.start_exp, count: '0};
    end else if (skew_state == SKEW_FINISH && !skew_discard && |skew_qual &&
                 regs_cal_cfg.skew_step.gear_windows != '0) begin
      if (skew_gear.count + 1'b1 >= regs_cal_cfg.skew_step.gear_windows) begin
        skew_gear.count <= '0;
        if (skew_gear.exponent > regs_cal_cfg.skew_step.final_exp) begin
          skew_gear.exponent <= skew_gear.exponent - 1'b1;
        end
      end else begin
        skew_gear.count <= skew_gear.count + 1'b1;
      end
    end
  end

  // SKEW COMMANDS
  // A step of 2^31 does not fit the command and is cut to 2^31 - 1. Either
  // value drives c to its rail, because c with its fraction is 28 bits wide.
  function automatic delta_t skew_delta(logic up, logic down, logic [EXP_W-1:0] exponent);
    delta_t magnitude;
    if (exponent >= EXP_W'(DELTA_W - 1)) magnitude = {1'b0, {(DELTA_W - 1) {1'b1}}};
    else magnitude = delta_t'(1) <<< exponent;
    if (up) return magnitude;
    if (down) return -magnitude;
    return '0;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_trim_cmd_valid <= 1'b0;
      loop_trim_cmd <= '0;
    end else begin
      loop_trim_cmd_valid <= 1'b0;
      if (skew_state == SKEW_ISSUE && skew_issue && skew_qual[skew_lane]) begin
        loop_trim_cmd_valid <= 1'b1;
        loop_trim_cmd <= '{
            recentre: 1'b0,
            lane: skew_lane,
            delta:
            skew_delta
            (
                eval_int_skew_up[skew_lane], eval_int_skew_down[skew_lane], skew_gear.exponent
            ),
            err: '0,
            sens: '0
        };
      end else if (skew_state == SKEW_RECENTRE && skew_issue && |skew_qual) begin
        loop_trim_cmd_valid <= 1'b1;
        loop_trim_cmd <= '{recentre: 1'b1, lane: '0, delta: '0, err: '0, sens: '0};
      end
    end
  end

  // HANDOVER STROBES
  // Every decided update lands, so its strobe follows the decision by the
  // two cycles between X - L_apply - 3 and X - L_apply - 1.
  logic [2:1] strobe_delay;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strobe_delay <= '0;
    end else begin
      strobe_delay <= {strobe_delay[1], seq_decide && !TRIM_ONLY};
    end
  end

  assign loop_trim_strobe_next = {LANES{strobe_delay[2]}};

  // TRIM AND STATUS
  assign loop_trim_decide = seq_decide;
  assign loop_trim_restart = seq_restart;

  assign loop_regs_frz = eval_int_done ? eval_int_frz : '0;

  // UNUSED INPUTS
  // The pending flags and the busy and owed states are only watched by the
  // bound checker. The trim fields of the configuration are read by the trim.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LANES-1:0] unused_pending;
  logic [2:0] unused_state;
  bdl_cal_cfg_t unused_cfg;
  assign unused_pending = front_loop_ofs_pending | front_loop_gain_pending;
  assign unused_state = {eval_busy, int_window_owed, int_busy};
  assign unused_cfg = regs_cal_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
