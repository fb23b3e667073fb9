// Solver steps back to lanes: wanted integrators, re-centering, writes, trim loads and held parts.
module bdl_loop_solver_steps
  import bdl_pkg::*;
  import bdl_solver_pkg::*;
#(
    parameter int TRIM_SETTLE = 7  // cycles from a lane's re-centred total to its applied total
) (
    input logic clk,
    input logic rst_n,

    input logic reload,
    input logic clear,  // reload every lane next time, hold nothing
    input logic [LANES-1:0][GAIN_INT_W-1:0] int_solver_gain,
    input logic [LANES-1:0][SKEW_INT_W-1:0] trim_loop_total,

    input logic                              start,
    input logic                              cancel,
    input logic                              gain_go,
    input logic                              skew_go,
    input logic signed [SOL_PATTERNS:1][1:0] gain_re,
    input logic signed [SOL_PATTERNS:1][1:0] gain_im,
    input logic signed [SOL_PATTERNS:1][1:0] skew_re,
    input logic signed [SOL_PATTERNS:1][1:0] skew_im,
    input logic        [     EXP_W-1:0]      gain_exp,
    input logic        [     EXP_W-1:0]      skew_exp,
    input logic        [     EXP_W-1:0]      gain_leak,
    input logic        [     EXP_W-1:0]      skew_leak,

    output logic                                      solver_int_gain_wr,
    output logic          [LANES-1:0][GAIN_INT_W-1:0] solver_int_gain_val,
    output logic                                      solver_gain_advanced,
    output logic                                      solver_skew_advanced,
    output logic                                      solver_trim_cmd_valid,
    output bdl_skew_cmd_t                             solver_trim_cmd,
    output logic                                      solver_int_limit,
    output logic          [LANES-1:0][SOL_HELD_W-1:0] loop_stats_held_gain,
    output logic          [LANES-1:0][SOL_HELD_W-1:0] loop_stats_held_skew,
    output logic          [LANES-1:0]                 loop_regs_held,
    output logic                                      done
);

  localparam int WANTED_W = SOL_WANTED_W;
  localparam int WANTED_HALF_W = WANTED_W / 2;
  localparam int TERM_W = 18;  // a twiddle, or 16384 times the sum of the real signs
  localparam int SUM_W = TERM_W + 4;
  localparam int STEP_W = SUM_W + (1 << EXP_W) - 1 - TWIDDLE_SHIFT;
  localparam int OPERAND_W = 40;
  localparam int OPERAND_HALF_W = OPERAND_W / 2;
  localparam int DIFF_W = WANTED_W + 1;
  localparam int DIFF_HALF_W = WANTED_HALF_W;

  typedef logic signed [WANTED_W-1:0] wanted_t;
  typedef logic signed [OPERAND_W-1:0] operand_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [STEP_W-1:0] step_t;

  function automatic logic signed [63:0] saturate(logic signed [63:0] value, int width);
    logic signed [63:0] high;
    logic signed [63:0] low;
    high = (64'sd1 <<< (width - 1)) - 64'sd1;
    low  = -high - 64'sd1;
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  function automatic logic wanted_less(wanted_t a, wanted_t b);
    logic high_less;
    logic high_equal;
    high_less  = $signed(a[WANTED_W-1:WANTED_HALF_W]) < $signed(b[WANTED_W-1:WANTED_HALF_W]);
    high_equal = a[WANTED_W-1:WANTED_HALF_W] == b[WANTED_W-1:WANTED_HALF_W];
    return high_less || (high_equal && a[WANTED_HALF_W-1:0] < b[WANTED_HALF_W-1:0]);
  endfunction

  // The step of lane k takes re_m cos(2 pi m k / 16) - im_m sin(2 pi m k / 16)
  // over the patterns, less the same sum for lane 0, so the lane 0 step is
  // removed before the gear shift and never needs a wide subtraction.
  function automatic term_t twiddle_term(logic signed [1:0] sign, logic signed [15:0] twiddle);
    if (sign == 2'sd1) return TERM_W'(twiddle);
    if (sign == -2'sd1) return -TERM_W'(twiddle);
    return '0;
  endfunction

  wanted_t wanted_gain[LANES];
  wanted_t wanted_skew[LANES];
  logic [GAIN_INT_W-1:0] written_gain[LANES];
  logic [SKEW_INT_W-1:0] written_skew[LANES];
  logic wanted_valid;

  // CONTROL
  typedef enum logic [2:0] {
    STEPS_IDLE,
    STEPS_LANES,
    STEPS_MIDRANGE,
    STEPS_RECENTRE,
    STEPS_HELD
  } steps_state_e;

  steps_state_e state;
  logic [LANE_W-1:0] lane;
  logic [3:0] wait_count;
  logic lanes_drained;
  logic midrange_ready;
  logic recentre_drained;
  logic held_drained;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= STEPS_IDLE;
      lane <= '0;
      wait_count <= '0;
    end else begin
      case (state)
        STEPS_IDLE: begin
          lane <= '0;
          if (start) state <= STEPS_LANES;
        end
        STEPS_LANES: begin
          if (lane != LANE_W'(LANES - 2)) lane <= lane + LANE_W'(2);
          if (lanes_drained) state <= STEPS_MIDRANGE;
        end
        STEPS_MIDRANGE: begin
          lane <= '0;
          if (midrange_ready) state <= STEPS_RECENTRE;
        end
        STEPS_RECENTRE: begin
          if (lane != LANE_W'(LANES - 1)) lane <= lane + 1'b1;
          if (recentre_drained) state <= STEPS_HELD;
        end
        STEPS_HELD: begin
          if (held_drained) state <= STEPS_IDLE;
        end
        default: state <= STEPS_IDLE;
      endcase
      wait_count <= state == STEPS_MIDRANGE ? wait_count + 1'b1 : '0;
    end
  end

  // LANE STEPS
  // Two lanes a cycle (j = 0, 1 on lanes 2i and 2i + 1). Inverse transform
  // of the signs (four adder levels), gear shift, leak and step. The
  // three-operand sum is taken as ~(~w + leak +- d), so the carry vector's
  // free low bit absorbs the +1 of the skew's negation.
  logic [10:1] lane_valid;
  logic [10:1][LANE_W-1:0] lane_index;  // the even lane of the pair
  logic signed [TERM_W-1:0] gain_bias;
  logic signed [TERM_W-1:0] skew_bias;
  term_t [1:0][1:0][15:0] level0;
  sum_t [1:0][1:0][7:0] level1;
  sum_t [1:0][1:0][3:0] level2;
  sum_t [1:0][1:0][1:0] level3;
  sum_t [1:0][1:0] level4;
  step_t [1:0][1:0] lane_step;
  operand_t [1:0][1:0] lane_wanted;
  operand_t [1:0][1:0] lane_leak;
  logic [1:0][1:0][OPERAND_HALF_W-1:0] partial_low;
  logic [1:0][1:0] partial_carry;
  logic [1:0][1:0][OPERAND_HALF_W-1:0] save_high;
  logic [1:0][1:0][OPERAND_HALF_W-1:0] carry_high;
  operand_t [1:0][1:0] lane_result;
  wanted_t [1:0][1:0] lane_new;
  logic [1:0][1:0] lane_limit;
  wanted_t [1:0] pair_min;
  wanted_t [1:0] pair_max;
  wanted_t [1:0] lane_min;
  wanted_t [1:0] lane_max;
  logic [1:0] go;
  logic [1:0][EXP_W-1:0] exponent;
  logic [1:0][EXP_W-1:0] leak_shift;
  logic limit;

  logic lanes_issuing;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lanes_issuing <= 1'b0;
    end else if (start) begin
      lanes_issuing <= 1'b1;
    end else if (lane == LANE_W'(LANES - 2)) begin
      lanes_issuing <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      go <= {skew_go && !cancel, gain_go && !cancel};
      exponent <= {skew_exp, gain_exp};
      leak_shift <= {skew_leak, gain_leak};
      gain_bias <= '0;
      skew_bias <= '0;
      begin
        logic signed [TERM_W-1:0] gain_total;
        logic signed [TERM_W-1:0] skew_total;
        gain_total = '0;
        skew_total = '0;
        for (int m = 1; m <= SOL_PATTERNS; m++) begin
          gain_total = gain_total + TERM_W'($signed(gain_re[m]));
          skew_total = skew_total + TERM_W'($signed(skew_re[m]));
        end
        gain_bias <= -(gain_total <<< TWIDDLE_SHIFT);
        skew_bias <= -(skew_total <<< TWIDDLE_SHIFT);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid <= '0;
    end else begin
      lane_valid <= {lane_valid[9:1], lanes_issuing};
    end
  end

  assign lanes_drained = lane_valid[10] && lane_index[10] == LANE_W'(LANES - 2);

  always_ff @(posedge clk) begin
    lane_index[1] <= lane;
    for (int s = 2; s <= 10; s++) lane_index[s] <= lane_index[s-1];

    for (int j = 0; j < 2; j++) begin
      if (lanes_issuing) begin
        for (int m = 1; m <= SOL_PATTERNS; m++) begin
          logic [LANE_W-1:0] turn;
          turn = LANE_W'(m * (int'(lane) + j));
          level0[j][0][m-1] <= twiddle_term($signed(gain_re[m]), TWIDDLE_COS[turn]);
          level0[j][1][m-1] <= twiddle_term($signed(skew_re[m]), TWIDDLE_COS[turn]);
          level0[j][0][SOL_PATTERNS+m-1] <= m == SOL_PATTERNS ? gain_bias : twiddle_term(
              -$signed(gain_im[m]), TWIDDLE_SIN[turn]
          );
          level0[j][1][SOL_PATTERNS+m-1] <= m == SOL_PATTERNS ? skew_bias : twiddle_term(
              -$signed(skew_im[m]), TWIDDLE_SIN[turn]
          );
        end
      end

      for (int l = 0; l < 2; l++) begin
        if (lane_valid[1]) begin
          for (int i = 0; i < 8; i++)
          level1[j][l][i] <= SUM_W'(level0[j][l][2*i]) + SUM_W'(level0[j][l][2*i+1]);
        end
        if (lane_valid[2]) begin
          for (int i = 0; i < 4; i++) level2[j][l][i] <= level1[j][l][2*i] + level1[j][l][2*i+1];
        end
        if (lane_valid[3]) begin
          for (int i = 0; i < 2; i++) level3[j][l][i] <= level2[j][l][2*i] + level2[j][l][2*i+1];
        end
        if (lane_valid[4]) level4[j][l] <= level3[j][l][0] + level3[j][l][1];
      end

      if (lane_valid[5]) begin
        logic [LANE_W-1:0] index;
        index = lane_index[5] + LANE_W'(j);
        lane_wanted[j][0] <= OPERAND_W'(wanted_gain[index]);
        lane_wanted[j][1] <= OPERAND_W'(wanted_skew[index]);
        for (int l = 0; l < 2; l++) begin
          lane_step[j][l] <= STEP_W'((64'(level4[j][l]) <<< exponent[l]) >>> TWIDDLE_SHIFT);
          if (index == '0 || leak_shift[l] == '0) begin
            lane_leak[j][l] <= '0;
          end else begin
            lane_leak[j][l] <= (l == 0 ? OPERAND_W'(wanted_gain[index]) :
                OPERAND_W'(wanted_skew[index])) >>> leak_shift[l];
          end
        end
      end

      if (lane_valid[6]) begin
        for (int l = 0; l < 2; l++) begin
          operand_t a;
          operand_t b;
          operand_t c;
          operand_t save;
          operand_t carry;
          a = ~lane_wanted[j][l];
          b = lane_leak[j][l];
          c = l == 0 ? OPERAND_W'(lane_step[j][l]) : ~OPERAND_W'(lane_step[j][l]);
          save = a ^ b ^ c;
          carry = ((a & b) | (a & c) | (b & c)) << 1;
          carry[0] = l == 1;
          {partial_carry[j][l], partial_low[j][l]} <= {1'b0, save[OPERAND_HALF_W-1:0]} +
              {1'b0, carry[OPERAND_HALF_W-1:0]};
          save_high[j][l] <= save[OPERAND_W-1:OPERAND_HALF_W];
          carry_high[j][l] <= carry[OPERAND_W-1:OPERAND_HALF_W];
        end
      end

      if (lane_valid[7]) begin
        for (int l = 0; l < 2; l++) begin
          lane_result[j][l] <= ~{
            save_high[j][l] + carry_high[j][l] + OPERAND_HALF_W'(partial_carry[j][l]),
            partial_low[j][l]
          };
        end
      end

      if (lane_valid[8]) begin
        for (int l = 0; l < 2; l++) begin
          lane_new[j][l]   <= WANTED_W'(saturate(64'(lane_result[j][l]), WANTED_W));
          lane_limit[j][l] <= saturate(64'(lane_result[j][l]), WANTED_W) != 64'(lane_result[j][l]);
        end
      end
    end

    // Extremes of the pair, then of all lanes so far
    if (lane_valid[9]) begin
      for (int l = 0; l < 2; l++) begin
        pair_min[l] <= wanted_less(
            lane_new[1][l], lane_new[0][l]
        ) ? lane_new[1][l] : lane_new[0][l];
        pair_max[l] <= wanted_less(
            lane_new[0][l], lane_new[1][l]
        ) ? lane_new[1][l] : lane_new[0][l];
      end
    end
    if (lane_valid[10]) begin
      for (int l = 0; l < 2; l++) begin
        if (lane_index[10] == '0 || wanted_less(pair_min[l], lane_min[l]))
          lane_min[l] <= pair_min[l];
        if (lane_index[10] == '0 || wanted_less(lane_max[l], pair_max[l]))
          lane_max[l] <= pair_max[l];
      end
    end
  end

  // MIDRANGE
  logic [1:0][WANTED_HALF_W-1:0] midrange_low;
  logic [1:0] midrange_carry;
  wanted_t [1:0] midrange;

  assign midrange_ready = wait_count == 4'd2;

  always_ff @(posedge clk) begin
    if (state == STEPS_MIDRANGE && wait_count == 4'd0) begin
      for (int l = 0; l < 2; l++) begin
        {midrange_carry[l], midrange_low[l]} <= {1'b0, lane_min[l][WANTED_HALF_W-1:0]} +
            {1'b0, lane_max[l][WANTED_HALF_W-1:0]};
      end
    end
    if (state == STEPS_MIDRANGE && wait_count == 4'd1) begin
      for (int l = 0; l < 2; l++) begin
        logic signed [WANTED_W-WANTED_HALF_W:0] high;
        high = (WANTED_W - WANTED_HALF_W + 1)'($signed(lane_min[l][WANTED_W-1:WANTED_HALF_W])) +
            (WANTED_W - WANTED_HALF_W + 1)'($signed(lane_max[l][WANTED_W-1:WANTED_HALF_W])) +
            (WANTED_W - WANTED_HALF_W + 1)'(midrange_carry[l]);
        midrange[l] <= WANTED_W'({high, midrange_low[l]} >>> 1);
      end
    end
  end

  // RE-CENTERING
  logic [3:1] centre_valid;
  logic centre_issued;
  logic [3:1][LANE_W-1:0] centre_index;
  logic [1:0][DIFF_HALF_W-1:0] centre_low;
  logic [1:0] centre_borrow;
  wanted_t [1:0] centre_wanted;
  logic [1:0][WANTED_W-DIFF_HALF_W-1:0] centre_high;
  diff_t [1:0] centre_result;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      centre_valid <= '0;
    end else begin
      centre_valid <= {centre_valid[2:1], state == STEPS_RECENTRE && !centre_issued};
    end
  end


  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      centre_issued <= 1'b0;
    end else if (state != STEPS_RECENTRE) begin
      centre_issued <= 1'b0;
    end else if (lane == LANE_W'(LANES - 1)) begin
      centre_issued <= 1'b1;
    end
  end

  assign recentre_drained = centre_valid[3] && centre_index[3] == LANE_W'(LANES - 1);

  always_ff @(posedge clk) begin
    centre_index[1] <= lane;
    centre_index[2] <= centre_index[1];
    centre_index[3] <= centre_index[2];
    if (state == STEPS_RECENTRE) begin
      for (int l = 0; l < 2; l++) begin
        centre_wanted[l] <= l == 0 ? wanted_gain[lane] : wanted_skew[lane];
      end
    end
    if (centre_valid[1]) begin
      for (int l = 0; l < 2; l++) begin
        {centre_borrow[l], centre_low[l]} <= {1'b0, centre_wanted[l][DIFF_HALF_W-1:0]} -
            {1'b0, midrange[l][DIFF_HALF_W-1:0]};
        centre_high[l] <= centre_wanted[l][WANTED_W-1:DIFF_HALF_W];
      end
    end
    if (centre_valid[2]) begin
      for (int l = 0; l < 2; l++) begin
        centre_result[l] <= {
          (DIFF_W - DIFF_HALF_W)'($signed(
              centre_high[l]
          )) - (DIFF_W - DIFF_HALF_W)'($signed(
              midrange[l][WANTED_W-1:DIFF_HALF_W]
          )) - (DIFF_W - DIFF_HALF_W)'(centre_borrow[l]),
          centre_low[l]
        };
      end
    end
  end

  // WRITES AND TRIM LOADS
  wanted_t [1:0] centred;
  logic [GAIN_INT_W-1:0] centred_gain;
  logic [SKEW_INT_W-1:0] centred_total;
  logic centre_limit;

  always_comb begin
    for (int l = 0; l < 2; l++) centred[l] = WANTED_W'(saturate(64'(centre_result[l]), WANTED_W));
    centred_gain = GAIN_INT_W'(saturate(64'(centred[0]), GAIN_INT_W));
    centred_total = SKEW_INT_W'(saturate(64'(centred[1]), SKEW_INT_W));
    centre_limit = (go[0] && (64'(centred[0]) != 64'(centre_result[0]) ||
                              64'($signed(centred_gain)) != 64'(centred[0]))) ||
        (go[1] && (64'(centred[1]) != 64'(centre_result[1]) ||
                   64'($signed(centred_total)) != 64'(centred[1])));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wanted_valid <= 1'b0;
      limit <= 1'b0;
      solver_trim_cmd_valid <= 1'b0;
      solver_int_gain_wr <= 1'b0;
      solver_gain_advanced <= 1'b0;
      solver_skew_advanced <= 1'b0;
      solver_int_limit <= 1'b0;
    end else begin
      if (reload) begin
        wanted_valid <= 1'b1;
      end else if (clear) begin
        wanted_valid <= 1'b0;
      end
      if (start) begin
        limit <= 1'b0;
      end else if (lane_valid[9] && ((go[0] && |{lane_limit[1][0], lane_limit[0][0]}) ||
                                     (go[1] && |{lane_limit[1][1], lane_limit[0][1]}))) begin
        limit <= 1'b1;
      end else if (centre_valid[3] && centre_limit) begin
        limit <= 1'b1;
      end
      solver_trim_cmd_valid <= centre_valid[3] && go[1] && !cancel;
      solver_int_gain_wr <= recentre_drained && go[0] && !cancel;
      solver_gain_advanced <= recentre_drained && go[0] && !cancel;
      solver_skew_advanced <= recentre_drained && go[1] && !cancel;
      solver_int_limit <= recentre_drained && !cancel && (limit || centre_limit);
    end
  end

  always_ff @(posedge clk) begin
    if (reload) begin
      for (int k = 0; k < LANES; k++) begin
        if (!wanted_valid || clear || written_gain[k] != int_solver_gain[k]) begin
          wanted_gain[k] <= WANTED_W'($signed(int_solver_gain[k]));
        end
        if (!wanted_valid || clear || written_skew[k] != trim_loop_total[k]) begin
          wanted_skew[k] <= WANTED_W'($signed(trim_loop_total[k]));
        end
      end
    end else if (lane_valid[9]) begin
      for (int j = 0; j < 2; j++) begin
        if (go[0] && !cancel) wanted_gain[lane_index[9]+LANE_W'(j)] <= lane_new[j][0];
        if (go[1] && !cancel) wanted_skew[lane_index[9]+LANE_W'(j)] <= lane_new[j][1];
      end
    end else if (centre_valid[3]) begin
      if (go[0] && !cancel) wanted_gain[centre_index[3]] <= centred[0];
      if (go[1] && !cancel) wanted_skew[centre_index[3]] <= centred[1];
    end
    if (centre_valid[3] && go[0]) solver_int_gain_val[centre_index[3]] <= centred_gain;
    if (centre_valid[3]) begin
      solver_trim_cmd <= '{
          load: 1'b1,
          recentre: 1'b0,
          lane: centre_index[3],
          delta: SKEW_DELTA_W'($signed(centred_total)),
          err: '0,
          sens: '0
      };
    end
  end

  // HELD PARTS
  // Each lane is taken once the trim has clamped its loaded total, wanted
  // less applied, in units of 2^-12 of the integrators.
  logic [TRIM_SETTLE:1] settle_valid;
  logic [TRIM_SETTLE:1][LANE_W-1:0] settle_index;
  logic [3:1] held_valid;
  logic [3:1][LANE_W-1:0] held_index;
  logic [1:0][DIFF_HALF_W-1:0] held_low;
  logic [1:0] held_borrow;
  wanted_t [1:0] held_wanted;
  wanted_t [1:0] held_applied;
  logic [1:0][WANTED_W-DIFF_HALF_W-1:0] held_wanted_high;
  logic [1:0][WANTED_W-DIFF_HALF_W-1:0] held_applied_high;
  logic [GAIN_INT_W-1:0] held_gain;
  logic [SKEW_INT_W-1:0] held_total;
  diff_t [1:0] held_diff;
  logic [LANE_W-1:0] held_lane;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_valid <= '0;
      held_valid   <= '0;
    end else begin
      settle_valid[1] <= centre_valid[3];
      for (int i = 2; i <= TRIM_SETTLE; i++) settle_valid[i] <= settle_valid[i-1];
      held_valid <= {held_valid[2:1], settle_valid[TRIM_SETTLE]};
    end
  end

  assign held_lane = settle_index[TRIM_SETTLE];

  assign held_drained = held_valid[3] && held_index[3] == LANE_W'(LANES - 1);

  always_ff @(posedge clk) begin
    settle_index[1] <= centre_index[3];
    for (int i = 2; i <= TRIM_SETTLE; i++) settle_index[i] <= settle_index[i-1];
    held_index[1] <= held_lane;
    held_index[2] <= held_index[1];
    held_index[3] <= held_index[2];
    if (settle_valid[TRIM_SETTLE]) begin
      held_wanted[0] <= wanted_gain[held_lane];
      held_wanted[1] <= wanted_skew[held_lane];
      held_applied[0] <= WANTED_W'($signed(
          go[0] ? solver_int_gain_val[held_lane] : int_solver_gain[held_lane]
      ));
      held_applied[1] <= WANTED_W'($signed(trim_loop_total[held_lane]));
    end
    if (held_valid[1]) begin
      for (int l = 0; l < 2; l++) begin
        {held_borrow[l], held_low[l]} <= {1'b0, held_wanted[l][DIFF_HALF_W-1:0]} -
            {1'b0, held_applied[l][DIFF_HALF_W-1:0]};
        held_wanted_high[l] <= held_wanted[l][WANTED_W-1:DIFF_HALF_W];
        held_applied_high[l] <= held_applied[l][WANTED_W-1:DIFF_HALF_W];
      end
      held_gain  <= GAIN_INT_W'(held_applied[0]);
      held_total <= SKEW_INT_W'(held_applied[1]);
    end
    if (held_valid[2]) begin
      for (int l = 0; l < 2; l++) begin
        held_diff[l] <= {
          (DIFF_W - DIFF_HALF_W)'($signed(
              held_wanted_high[l]
          )) - (DIFF_W - DIFF_HALF_W)'($signed(
              held_applied_high[l]
          )) - (DIFF_W - DIFF_HALF_W)'(held_borrow[l]),
          held_low[l]
        };
      end
      if (!cancel) begin
        written_gain[held_index[2]] <= held_gain;
        written_skew[held_index[2]] <= held_total;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_stats_held_gain <= '0;
      loop_stats_held_skew <= '0;
      loop_regs_held <= '0;
      done <= 1'b0;
    end else begin
      if (clear) begin
        loop_stats_held_gain <= '0;
        loop_stats_held_skew <= '0;
      end else if (held_valid[3] && !cancel) begin
        loop_stats_held_gain[held_index[3]] <= SOL_HELD_W'(saturate(
            64'(held_diff[0] >>> INT_FRAC_W), SOL_HELD_W
        ));
        loop_stats_held_skew[held_index[3]] <= SOL_HELD_W'(saturate(
            64'(held_diff[1] >>> INT_FRAC_W), SOL_HELD_W
        ));
        loop_regs_held[held_index[3]] <= held_diff[0] != '0 || held_diff[1] != '0;
      end
      done <= held_drained;
    end
  end

endmodule
