// Skew loop: running-sum error, qualification, gear and the commands to the trim.
module bdl_loop_skew
  import bdl_pkg::*;
#(
    parameter bit TRIM_ONLY = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic                regs_skew_en,
    input logic                regs_trim_en,
    input logic                regs_gain_en,
    input logic [   EXP_W-1:0] regs_skew_start_exp,
    input logic [   EXP_W-1:0] regs_skew_final_exp,
    input logic [  GEAR_W-1:0] regs_skew_gear_windows,
    input logic [CFG_REGS-1:0] regs_dirty_cfg,
    input logic                tb_fire,
    input logic                tb_loop_resume_next,

    input logic seq_window_complete,
    input logic seq_restart,
    input logic int_skew_gain_final,

    input logic             eval_solver_mode,
    input logic             eval_skew_msd_valid,
    input logic             eval_skew_msd_first,
    input logic             eval_skew_msd_last,
    input logic [ACC_W-1:0] eval_skew_msd,
    input logic             eval_int_done,
    input logic             eval_int_skew_frozen,
    input logic             solver_skew_advanced,

    output logic                         skew_stats_rd_en,
    output logic            [LANE_W-1:0] skew_stats_rd_lane,
    output bdl_stat_field_e              skew_stats_rd_field,
    input  logic            [ ACC_W-1:0] stats_loop_rd_data,

    output logic skew_trim_cmd_valid,
    output bdl_skew_cmd_t skew_trim_cmd,

    output logic [LANES-1:0][SKEW_ERR_W-1:0] skew_solver_msd,  // E_k, E_0 = 0
    output logic [EXP_W-1:0]                 skew_solver_exp,
    output logic                             skew_pass_done,
    output logic                             skew_discard,

    output logic skew_idle,
    output logic skew_owed   // a completed window has not issued its commands yet
);

  localparam int CFG_SKEW_STEP = (int'(REG_SKEW_STEP) - int'(REG_CAL_CTRL)) / 4;
  localparam int CFG_SKEW_GEAR = (int'(REG_SKEW_GEAR) - int'(REG_CAL_CTRL)) / 4;
  localparam int DELTA_W = SKEW_DELTA_W;
  localparam int SUM_W = ACC_W + LANE_W;  // sum of the sixteen D
  localparam int SUM_LOW_W = SUM_W / 2;
  localparam int RUN_W = SKEW_ERR_W;
  localparam int RUN_LOW_W = RUN_W / 2;
  localparam int RUN_HIGH_W = RUN_W - RUN_LOW_W;

  typedef logic signed [DELTA_W-1:0] delta_t;

  typedef enum logic [2:0] {
    SKEW_IDLE,
    SKEW_READ,
    SKEW_DRAIN,
    SKEW_RECENTRE,
    SKEW_FINISH
  } skew_state_e;

  typedef struct packed {
    logic [EXP_W-1:0]  exponent;
    logic [GEAR_W-1:0] count;
  } skew_gear_t;

  // MEAN OF D
  // The sum of the sixteen D is built as the first pass returns them, low
  // half first and the high half one cycle later with the carry.
  logic [SUM_LOW_W-1:0] sum_low;
  logic [SUM_W-SUM_LOW_W-1:0] sum_high;
  logic sum_carry;
  logic sum_high_valid;
  logic sum_high_first;
  logic sum_high_last;
  logic mean_ready;  // the sum of the sixteen D is complete
  logic [ACC_W-SUM_LOW_W-1:0] sum_pending;  // high half of the D just added
  logic [ACC_W-1:0] msd_mean;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_high_valid <= 1'b0;
      mean_ready <= 1'b0;
    end else begin
      sum_high_valid <= eval_skew_msd_valid;
      mean_ready <= sum_high_valid && sum_high_last;
    end
  end

  always_ff @(posedge clk) begin
    if (eval_skew_msd_valid) begin
      {sum_carry, sum_low} <= (eval_skew_msd_first ? '0 : {1'b0, sum_low}) +
          {1'b0, eval_skew_msd[SUM_LOW_W-1:0]};
      sum_pending <= eval_skew_msd[ACC_W-1:SUM_LOW_W];
      sum_high_first <= eval_skew_msd_first;
      sum_high_last <= eval_skew_msd_last;
    end
    if (sum_high_valid) begin
      sum_high <= (sum_high_first ? '0 : sum_high) + (SUM_W - SUM_LOW_W)'(sum_pending) +
          (SUM_W - SUM_LOW_W)'(sum_carry);
    end
  end

  assign msd_mean = ACC_W'({sum_high, sum_low} >> LANE_W);

  // QUALIFICATION
  // Lanes 1 to 15 qualify together, because Dm takes every lane. Skew waits
  // for the gain loop, because a gain error reads as a false skew in the MSD
  // detector and the early coarse steps would run away with it.
  logic skew_enable;
  logic skew_qual;

  assign skew_enable = regs_skew_en && (regs_trim_en || !TRIM_ONLY) &&
      (int_skew_gain_final || !regs_gain_en);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skew_qual <= 1'b0;
    end else if (eval_int_done) begin
      skew_qual <= skew_enable && !eval_int_skew_frozen;
    end
  end

  // CONTROL
  // The second pass reads D_k and S_k of lanes 1 to 15, two cycles a lane,
  // after the freeze reasons are known. With the solver it reads D_k alone,
  // one lane a cycle, as soon as the mean of D is known, because the solver
  // waits for the errors and needs no qualification from this pass.
  skew_state_e state;
  logic [LANE_W-1:0] read_lane;
  logic read_slot;  // 0 reads the error statistic, 1 reads SENS
  logic pass_last;  // lane 15 has formed its error
  logic discard;  // a restart came after the window completed
  logic issue;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= SKEW_IDLE;
      read_lane <= '0;
      read_slot <= 1'b0;
    end else begin
      case (state)
        SKEW_IDLE: begin
          read_lane <= LANE_W'(1);
          read_slot <= 1'b0;
          if (eval_solver_mode ? mean_ready : eval_int_done) state <= SKEW_READ;
        end
        SKEW_READ: begin
          read_slot <= !read_slot && !eval_solver_mode;
          if (read_slot || eval_solver_mode) begin
            read_lane <= read_lane + 1'b1;
            if (read_lane == LANE_W'(LANES - 1)) state <= SKEW_DRAIN;
          end
        end
        SKEW_DRAIN: begin
          if (pass_last) state <= SKEW_RECENTRE;
        end
        SKEW_RECENTRE: state <= SKEW_FINISH;
        default: state <= SKEW_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skew_owed <= 1'b0;
      discard   <= 1'b0;
    end else begin
      if (seq_window_complete) begin
        skew_owed <= 1'b1;
      end else if (state == SKEW_FINISH) begin
        skew_owed <= 1'b0;
      end
      if (seq_restart && skew_owed) begin
        discard <= 1'b1;
      end else if (state == SKEW_FINISH) begin
        discard <= 1'b0;
      end
    end
  end

  assign issue = !discard && !seq_restart && !eval_solver_mode;
  assign skew_idle = state == SKEW_IDLE;
  assign skew_pass_done = state == SKEW_FINISH;
  assign skew_discard = discard;

  assign skew_stats_rd_en = state == SKEW_READ;
  assign skew_stats_rd_lane = read_lane;
  assign skew_stats_rd_field = read_slot ? STAT_SENS : STAT_MSD;

  // RUNNING SUM
  // Lane k adds D_k - Dm to the sum of the lanes before it. Each stage holds
  // one half-width add: the low difference, then the high difference with
  // the low sum, then the high sum.
  logic [4:1] pass_valid;
  logic [4:1][LANE_W-1:0] pass_lane;
  logic [ACC_W-1:0] subtrahend;
  logic [RUN_W-1:0] operand;
  logic [RUN_LOW_W-1:0] diff_low;
  logic diff_borrow;
  logic [RUN_HIGH_W-1:0] operand_high;
  logic [RUN_HIGH_W-1:0] diff_high;
  logic [RUN_LOW_W-1:0] run_low;
  logic [RUN_LOW_W-1:0] run_low_s4;  // the next lane's low sum may be in run_low
  logic [RUN_HIGH_W-1:0] run_high;
  logic run_carry;
  logic run_restart;
  logic run_restart_s3;
  logic [ACC_W-1:0] lane_sens;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_valid <= '0;
    end else begin
      pass_valid <= {pass_valid[3:1], skew_stats_rd_en && !read_slot};
    end
  end

  always_ff @(posedge clk) begin
    pass_lane[1] <= read_lane;
    for (int i = 2; i <= 4; i++) pass_lane[i] <= pass_lane[i-1];
  end

  assign subtrahend = msd_mean;
  assign operand = RUN_W'(stats_loop_rd_data);
  assign run_restart = pass_lane[2] == LANE_W'(1);

  always_ff @(posedge clk) begin
    if (pass_valid[1]) begin
      {diff_borrow, diff_low} <= {1'b0, operand[RUN_LOW_W-1:0]} -
          {1'b0, RUN_LOW_W'(subtrahend[RUN_LOW_W-1:0])};
      operand_high <= operand[RUN_W-1:RUN_LOW_W];
    end
    if (pass_valid[2]) begin
      diff_high <= operand_high - RUN_HIGH_W'(subtrahend[ACC_W-1:RUN_LOW_W]) -
          RUN_HIGH_W'(diff_borrow);
      {run_carry, run_low} <= (run_restart ? '0 : {1'b0, run_low}) + {1'b0, diff_low};
      lane_sens <= stats_loop_rd_data;
      run_restart_s3 <= run_restart;
    end
    if (pass_valid[3]) begin
      run_high   <= (run_restart_s3 ? '0 : run_high) + diff_high + RUN_HIGH_W'(run_carry);
      run_low_s4 <= run_low;
    end
  end

  assign pass_last = pass_valid[4] && pass_lane[4] == LANE_W'(LANES - 1);

  // ERROR AND SIGN
  // E_k is exact in 60 bits, because every D stays below 2^55.
  logic signed [SKEW_ERR_W-1:0] err;
  logic err_up;
  logic err_down;

  assign err = {run_high, run_low_s4};
  assign err_down = err[SKEW_ERR_W-1];
  assign err_up = !err[SKEW_ERR_W-1] && err != '0;

  // SOLVER ERRORS
  logic [LANES-1:1][SKEW_ERR_W-1:0] lane_error;

  always_ff @(posedge clk) begin
    for (int k = 1; k < LANES; k++) begin
      if (pass_valid[4] && pass_lane[4] == LANE_W'(k)) lane_error[k] <= err;
    end
  end

  assign skew_solver_msd = {lane_error, SKEW_ERR_W'(0)};

  // GEAR
  skew_gear_t gear;
  logic gear_reload;
  logic gear_landing;  // the commit carries SKEW_STEP or SKEW_GEAR

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gear_reload  <= 1'b1;
      gear_landing <= 1'b0;
    end else begin
      gear_reload <= seq_restart || (tb_loop_resume_next && gear_landing);
      if (tb_fire) begin
        gear_landing <= regs_dirty_cfg[CFG_SKEW_STEP] || regs_dirty_cfg[CFG_SKEW_GEAR];
      end else if (tb_loop_resume_next) begin
        gear_landing <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gear <= '0;
    end else if (gear_reload) begin
      gear <= '{exponent: regs_skew_start_exp, count: '0};
    end else if (((state == SKEW_FINISH && !discard && skew_qual && !eval_solver_mode) ||
                  solver_skew_advanced) && regs_skew_gear_windows != '0) begin
      if (gear.count + 1'b1 >= regs_skew_gear_windows) begin
        gear.count <= '0;
        if (gear.exponent > regs_skew_final_exp) gear.exponent <= gear.exponent - 1'b1;
      end else begin
        gear.count <= gear.count + 1'b1;
      end
    end
  end

  assign skew_solver_exp = gear.exponent;

  // COMMANDS
  function automatic delta_t skew_delta(logic up, logic down, logic [EXP_W-1:0] exponent);
    delta_t magnitude;
    magnitude = delta_t'(1) <<< exponent;
    if (up) return magnitude;
    if (down) return -magnitude;
    return '0;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skew_trim_cmd_valid <= 1'b0;
      skew_trim_cmd <= '0;
    end else begin
      skew_trim_cmd_valid <= 1'b0;
      if (pass_valid[4] && issue && skew_qual) begin
        skew_trim_cmd_valid <= 1'b1;
        skew_trim_cmd <= '{
            load: 1'b0,
            recentre: 1'b0,
            lane: pass_lane[4],
            delta: skew_delta(err_up, err_down, gear.exponent),
            err: err,
            sens: lane_sens
        };
      end else if (state == SKEW_RECENTRE && issue && skew_qual) begin
        skew_trim_cmd_valid <= 1'b1;
        skew_trim_cmd <= '{
            load: 1'b0,
            recentre: 1'b1,
            lane: '0,
            delta: '0,
            err: '0,
            sens: '0
        };
      end
    end
  end

endmodule
