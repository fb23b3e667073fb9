// Trim-only skew loop: per-lane bracket-and-hold of the DTC codes.
module bdl_trim_seek
  import bdl_pkg::*;
#(
    parameter int ERR_W  = ACC_W + 1,
    parameter int SENS_W = ACC_W
) (
    input logic clk,
    input logic rst_n,

    input logic [7:0] regs_trim_hold,

    input logic                     loop_seek_cmd_valid,
    input logic        [LANE_W-1:0] loop_seek_cmd_lane,
    input logic signed [ ERR_W-1:0] loop_seek_cmd_err,
    input logic        [SENS_W-1:0] loop_seek_cmd_sens,
    input logic                     loop_seek_decide,
    input logic                     loop_seek_win_start,

    input logic                        seek_kill,        // commit firing or restart
    input logic [LANES-1:0]            seek_lane_reset,  // back to seek, no record
    input logic [LANES-1:0][DTC_W-1:0] seek_code_now,

    output logic                        seek_write,      // the codes take seek_code_next
    output logic [LANES-1:0][DTC_W-1:0] seek_code_next,
    output logic [LANES-1:0]            seek_moved,
    output logic                        seek_refuse,
    output logic                        seek_busy
);

  localparam int DIGIT_W = 16;
  localparam int MAG_W = ERR_W;  // abs of the most negative error still fits
  localparam int DIGITS = 4;  // both operands fit in 64 bits
  localparam int COLUMNS = 2 * DIGITS - 1;
  localparam int COLUMN_W = $clog2(COLUMNS);
  localparam int PAD_W = DIGITS * DIGIT_W;
  localparam int PRODUCT_W = 2 * DIGIT_W;
  localparam int DIFF_W = PRODUCT_W + 1;
  localparam int SUM_W = DIFF_W + 2;
  localparam int TOP_W = SUM_W + 1;  // a column with the carry of the one below
  localparam int LOW_W = MAG_W / 2;
  localparam int HIGH_W = MAG_W - LOW_W;
  localparam int RUN_W = 8;
  localparam int SETTLE = 4;  // tentative steps to the re-centering direction

  localparam logic signed [DTC_W-1:0] CODE_MAX = DTC_W'(DTC_MAX);
  localparam logic signed [DTC_W-1:0] CODE_MIN = DTC_W'(DTC_MIN);

  typedef logic signed [DTC_W-1:0] dtc_t;
  typedef logic signed [DTC_W:0] post_t;  // a code after its step, one bit wider
  typedef logic [MAG_W-1:0] mag_t;
  typedef logic [SENS_W-1:0] sens_t;
  typedef logic [DIGITS-1:0][DIGIT_W-1:0] digits_t;
  typedef logic [RUN_W-1:0] run_t;

  typedef struct packed {
    logic hold;  // phase, seek when clear
    logic valid;  // a record is held
    logic up;  // the record belongs to q + 1, else q - 1
    logic run_up;  // sign of the present run
    run_t run;
  } lane_state_t;

  if (MAG_W > PAD_W || SENS_W > PAD_W) begin : g_width_check
    $error("bdl_trim_seek: the error and SENS must fit in %0d bits", PAD_W);
  end

  logic drop;  // the pending window is given up

  // ERROR MAGNITUDE
  // abs(err) is formed in two half-width stages on arrival, so the
  // comparison sees magnitudes and signs only.
  logic arrive_valid;
  logic [LANE_W-1:0] arrive_lane;
  logic arrive_negative;
  logic arrive_zero;
  logic [LOW_W-1:0] arrive_low;
  logic arrive_carry;
  logic [HIGH_W-1:0] arrive_high;
  sens_t arrive_sens;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrive_valid <= 1'b0;
    end else begin
      arrive_valid <= loop_seek_cmd_valid && !drop;
    end
  end

  always_ff @(posedge clk) begin
    if (loop_seek_cmd_valid) begin
      arrive_lane <= loop_seek_cmd_lane;
      arrive_negative <= loop_seek_cmd_err[ERR_W-1];
      arrive_zero <= loop_seek_cmd_err == '0;
      arrive_sens <= loop_seek_cmd_sens;
      arrive_high <= loop_seek_cmd_err[ERR_W-1] ? ~loop_seek_cmd_err[MAG_W-1:LOW_W] :
          loop_seek_cmd_err[MAG_W-1:LOW_W];
      if (loop_seek_cmd_err[ERR_W-1]) begin
        {arrive_carry, arrive_low} <= {1'b0, ~loop_seek_cmd_err[LOW_W-1:0]} + 1'b1;
      end else begin
        {arrive_carry, arrive_low} <= {1'b0, loop_seek_cmd_err[LOW_W-1:0]};
      end
    end
  end

  // PENDING WINDOW
  // Each lane's error of the window waits here for its decision. A window
  // start drops what is left, because the decision of a window always comes
  // before the next window starts, and a window whose update was dropped
  // must change nothing.
  logic  [LANES-1:0] arrived;
  logic  [LANES-1:0] taken;  // passed to the comparison
  logic  [LANES-1:0] done;  // tentative decision held
  mag_t  [LANES-1:0] pending_mag;
  sens_t [LANES-1:0] pending_sens;
  logic  [LANES-1:0] pending_negative;
  logic  [LANES-1:0] pending_zero;

  assign drop = seek_kill || loop_seek_win_start || loop_seek_decide;

  always_ff @(posedge clk) begin
    if (arrive_valid) begin
      pending_mag[arrive_lane] <= {arrive_high + HIGH_W'(arrive_carry), arrive_low};
      pending_sens[arrive_lane] <= arrive_sens;
      pending_negative[arrive_lane] <= arrive_negative;
      pending_zero[arrive_lane] <= arrive_zero;
    end
  end

  // LANE STATE
  lane_state_t [LANES-1:0] state;
  mag_t [LANES-1:0] record_mag;
  sens_t [LANES-1:0] record_sens;

  // COMPARISON
  // The window is compared with the record as abs(e) s_r against
  // abs(e_r) s. Both products are split into 16-bit digits, and each cycle
  // forms one column of digit products of their difference, seven cycles a
  // lane. That is enough because the errors arrive once a window: the
  // fifteen lanes are settled about 120 cycles after the first error, and
  // with the shortest gap the decision comes about 390 cycles after it,
  // less L_apply.
  logic select_ready;
  logic select_found;
  logic [LANE_W-1:0] select_lane;
  logic [LANES-1:0] waiting;

  logic column_active;
  logic [COLUMN_W-1:0] column;
  logic [LANE_W-1:0] column_lane;
  digits_t operand_window;  // abs(e)
  digits_t operand_record_sens;  // s_r
  digits_t operand_record;  // abs(e_r)
  digits_t operand_window_sens;  // s

  always_comb begin
    waiting = arrived & ~taken;
    select_found = 1'b0;
    select_lane = '0;
    for (int k = LANES - 1; k >= 1; k--) begin
      if (waiting[k]) begin
        select_found = 1'b1;
        select_lane  = LANE_W'(k);
      end
    end
    select_ready = !column_active || column == COLUMN_W'(COLUMNS - 1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrived <= '0;
      taken <= '0;
      column_active <= 1'b0;
      column <= '0;
    end else if (drop) begin
      arrived <= '0;
      taken <= '0;
      column_active <= 1'b0;
      column <= '0;
    end else begin
      if (arrive_valid) arrived[arrive_lane] <= 1'b1;
      if (select_ready && select_found) begin
        taken[select_lane] <= 1'b1;
        column_active <= 1'b1;
        column <= '0;
      end else if (column_active && column == COLUMN_W'(COLUMNS - 1)) begin
        column_active <= 1'b0;
      end else if (column_active) begin
        column <= column + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (select_ready && select_found) begin
      column_lane <= select_lane;
      operand_window <= digits_t'(PAD_W'(pending_mag[select_lane]));
      operand_window_sens <= digits_t'(PAD_W'(pending_sens[select_lane]));
      operand_record <= digits_t'(PAD_W'(record_mag[select_lane]));
      operand_record_sens <= digits_t'(PAD_W'(record_sens[select_lane]));
    end
  end

  // Column m takes digit p of the window error with digit m - p of s_r, and
  // digit p of the recorded error with digit m - p of s.
  logic multiply_valid;
  logic multiply_first;
  logic multiply_last;
  logic [LANE_W-1:0] multiply_lane;
  logic [DIGITS-1:0][PRODUCT_W-1:0] product_window;
  logic [DIGITS-1:0][PRODUCT_W-1:0] product_record;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      multiply_valid <= 1'b0;
    end else begin
      multiply_valid <= column_active && !drop;
    end
  end

  always_ff @(posedge clk) begin
    if (column_active) begin
      multiply_first <= column == '0;
      multiply_last  <= column == COLUMN_W'(COLUMNS - 1);
      multiply_lane  <= column_lane;
      for (int p = 0; p < DIGITS; p++) begin
        if (int'(column) >= p && int'(column) - p < DIGITS) begin
          product_window[p] <= operand_window[p] * operand_record_sens[int'(column)-p];
          product_record[p] <= operand_record[p] * operand_window_sens[int'(column)-p];
        end else begin
          product_window[p] <= '0;
          product_record[p] <= '0;
        end
      end
    end
  end

  // Differences of the digit products, then their sum over the column
  logic difference_valid;
  logic difference_first;
  logic difference_last;
  logic [LANE_W-1:0] difference_lane;
  logic signed [DIGITS-1:0][DIFF_W-1:0] difference;
  logic sum_valid;
  logic sum_first;
  logic sum_last;
  logic [LANE_W-1:0] sum_lane;
  logic signed [SUM_W-1:0] sum_low;  // digits 0 and 1
  logic signed [SUM_W-1:0] sum_high;  // digits 2 and 3
  logic column_valid;
  logic column_first;
  logic column_last;
  logic [LANE_W-1:0] column_sum_lane;
  logic signed [SUM_W-1:0] column_sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      difference_valid <= 1'b0;
      sum_valid <= 1'b0;
      column_valid <= 1'b0;
    end else begin
      difference_valid <= multiply_valid && !drop;
      sum_valid <= difference_valid && !drop;
      column_valid <= sum_valid && !drop;
    end
  end

  always_ff @(posedge clk) begin
    if (multiply_valid) begin
      difference_first <= multiply_first;
      difference_last  <= multiply_last;
      difference_lane  <= multiply_lane;
      for (int p = 0; p < DIGITS; p++) begin
        difference[p] <= DIFF_W'(product_window[p]) - DIFF_W'(product_record[p]);
      end
    end
    if (difference_valid) begin
      sum_first <= difference_first;
      sum_last  <= difference_last;
      sum_lane  <= difference_lane;
      sum_low   <= SUM_W'($signed(difference[0])) + SUM_W'($signed(difference[1]));
      sum_high  <= SUM_W'($signed(difference[2])) + SUM_W'($signed(difference[3]));
    end
    if (sum_valid) begin
      column_first <= sum_first;
      column_last <= sum_last;
      column_sum_lane <= sum_lane;
      column_sum <= sum_low + sum_high;
    end
  end

  // Carry from column to column. The last column holds the sign of the
  // whole difference, and the digits below it only tell zero from positive.
  logic signed [TOP_W-1:0] carry;
  logic signed [TOP_W-1:0] column_total;
  logic low_nonzero;
  logic result_valid;
  logic [LANE_W-1:0] result_lane;
  logic signed [TOP_W-1:0] result_top;
  logic result_low_nonzero;

  assign column_total = column_first ? TOP_W'(column_sum) : TOP_W'(column_sum) + carry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
    end else begin
      result_valid <= column_valid && column_last && !drop;
    end
  end

  always_ff @(posedge clk) begin
    if (column_valid) begin
      carry <= column_total >>> DIGIT_W;
      low_nonzero <= (!column_first && low_nonzero) || column_total[DIGIT_W-1:0] != '0;
    end
    if (column_valid && column_last) begin
      result_lane <= column_sum_lane;
      result_top <= column_total;
      result_low_nonzero <= !column_first && low_nonzero;
    end
  end

  // TENTATIVE DECISION
  // The outcome of each lane is held until the decision cycle, and is
  // dropped with the window when no decision comes.
  logic window_up;  // the error asks for a higher code
  logic grown;  // the window has grown past the record
  logic toward;  // the error points to the recorded code
  logic away;
  logic counts;
  logic at_limit;
  run_t hold_windows;
  run_t run_next;
  lane_state_t lane_now;
  lane_state_t lane_next;
  logic step;
  logic take;  // the window becomes the record
  logic refuse;

  lane_state_t [LANES-1:0] tentative;
  logic [LANES-1:0] tentative_up;
  logic [LANES-1:0] tentative_down;
  logic [LANES-1:0] tentative_take;
  logic [LANES-1:0] tentative_refuse;

  always_comb begin
    lane_now = state[result_lane];
    window_up = !pending_negative[result_lane];
    grown = !result_top[TOP_W-1] && (result_top != '0 || result_low_nonzero);
    toward = !pending_zero[result_lane] && lane_now.valid && window_up == lane_now.up;
    away = !pending_zero[result_lane] && !toward;
    hold_windows = regs_trim_hold == '0 ? run_t'(1) : regs_trim_hold;
    at_limit = window_up ? seek_code_now[result_lane] == CODE_MAX :
        seek_code_now[result_lane] == CODE_MIN;

    // Seek steps until the sign reverses and then keeps the better code.
    // Hold counts the windows that have grown past the record and returns
    // to seek with a step after TRIM_HOLD of them with one sign.
    counts = lane_now.hold && !pending_zero[result_lane] && grown;
    run_next = '0;
    if (counts && lane_now.run_up == window_up) begin
      run_next = lane_now.run == '1 ? lane_now.run : lane_now.run + 1'b1;
    end else if (counts) begin
      run_next = run_t'(1);
    end
    if (lane_now.hold) step = counts && run_next >= hold_windows;
    else step = away || (toward && grown);

    // A refused step keeps code, phase and record, and the run goes on
    refuse = step && at_limit;
    take = step && !refuse;

    lane_next = lane_now;
    if (lane_now.hold) begin
      lane_next.run = run_next;
      if (counts) lane_next.run_up = window_up;
    end else if (toward && !refuse) begin
      lane_next.hold = 1'b1;
      lane_next.run  = '0;
    end
    if (take) begin
      lane_next.valid = 1'b1;
      lane_next.up = !window_up;
      lane_next.run = '0;
      if (lane_now.hold) lane_next.hold = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done <= '0;
    end else if (drop) begin
      done <= '0;
    end else if (result_valid) begin
      done[result_lane] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (result_valid) begin
      tentative[result_lane] <= lane_next;
      tentative_up[result_lane] <= take && window_up;
      tentative_down[result_lane] <= take && !window_up;
      tentative_take[result_lane] <= take;
      tentative_refuse[result_lane] <= refuse;
    end
  end

  // RE-CENTERING DIRECTION
  // The codes after the tentative steps go through a registered max and min
  // tree, so the direction is settled a few cycles after the last lane.
  logic [LANES-1:0] step_up;
  logic [LANES-1:0] step_down;
  post_t [LANES-1:0] post;
  post_t [3:0] group_max;
  post_t [3:0] group_min;
  post_t post_max;
  post_t post_min;
  logic recentre_down;
  logic recentre_up;
  logic [2:0] settle;

  function automatic post_t max_of(post_t a, post_t b);
    return a > b ? a : b;
  endfunction

  function automatic post_t min_of(post_t a, post_t b);
    return a < b ? a : b;
  endfunction

  assign step_up   = tentative_up & done;
  assign step_down = tentative_down & done;

  always_ff @(posedge clk) begin
    for (int k = 0; k < LANES; k++) begin
      post[k] <= post_t'($signed(seek_code_now[k])) + post_t'(step_up[k]) - post_t'(step_down[k]);
    end
    for (int i = 0; i < 4; i++) begin
      group_max[i] <= max_of(max_of(post[4*i], post[4*i+1]), max_of(post[4*i+2], post[4*i+3]));
      group_min[i] <= min_of(min_of(post[4*i], post[4*i+1]), min_of(post[4*i+2], post[4*i+3]));
    end
    post_max <= max_of(max_of(group_max[0], group_max[1]), max_of(group_max[2], group_max[3]));
    post_min <= min_of(min_of(group_min[0], group_min[1]), min_of(group_min[2], group_min[3]));
    recentre_down <= (post_t'(post_max) + post_t'(post_min)) >= post_t'(2);
    recentre_up <= (post_t'(post_max) + post_t'(post_min)) <= -post_t'(2);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle <= '0;
    end else if (result_valid) begin
      settle <= 3'(SETTLE);
    end else if (settle != '0) begin
      settle <= settle - 1'b1;
    end
  end

  assign seek_busy = arrive_valid || waiting != '0 || column_active || multiply_valid ||
      difference_valid || sum_valid || column_valid || result_valid || settle != '0;

  // DECISION
  logic any_done;

  assign any_done = done != '0;
  assign seek_write = loop_seek_decide && any_done;
  assign seek_refuse = loop_seek_decide && (done & tentative_refuse) != '0;

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      seek_code_next[k] = seek_code_now[k] + dtc_t'(step_up[k]) - dtc_t'(step_down[k]) +
          dtc_t'(recentre_up) - dtc_t'(recentre_down);
      seek_moved[k] = seek_write && seek_code_next[k] != seek_code_now[k];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= '0;
    end else begin
      for (int k = 0; k < LANES; k++) begin
        if (seek_lane_reset[k]) state[k] <= '0;
        else if (loop_seek_decide && done[k]) state[k] <= tentative[k];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < LANES; k++) begin
      if (loop_seek_decide && done[k] && tentative_take[k]) begin
        record_mag[k]  <= pending_mag[k];
        record_sens[k] <= pending_sens[k];
      end
    end
  end

endmodule
