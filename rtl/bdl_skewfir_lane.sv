// Differentiator and skew correction of one lane, stages 6 to 15.
module bdl_skewfir_lane
  import bdl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [14:5] valid_s,
    input logic        c_event_s12, // the stage-12 beat lands a new coefficient on this lane

    input  logic              c_wr,
    input  logic [SKEW_W-1:0] c_val,
    output logic              c_pending,

    input  sample_t sample_s5,
    input  logic    ovr_s5,
    output sample_t sample_s6,
    output logic    ovr_s6,
    output sample_t sample_s7,
    output logic    ovr_s7,

    input sample_t [DIFF_HALF:1] next_sample_s6,   // y[n+i]
    input logic    [DIFF_HALF:1] next_ovr_s6,
    input sample_t [DIFF_HALF:1] prior_sample_s6,  // y[n-i]
    input logic    [DIFF_HALF:1] prior_ovr_s6,

    output sample_t sample_s15,
    output logic    tuser_ovr_s15,
    output logic    own_ovr_s15,
    output deriv_t  deriv_s15
);

  localparam int DIFF_W = SAMPLE_W + 1;
  localparam int TREE_W = DIFF_W + DIFF_COEF_W + 2;
  localparam int SCALED_D_W = TREE_W - DIFF_SHIFT;
  localparam int DIGITS = DIFF_COEF_W + 1;  // signed digits of a tap
  localparam int SKEW_HALF_W = SKEW_W / 2;
  localparam int SKEW_PARTIAL_W = DERIV_W + SKEW_HALF_W + 1;
  localparam int SKEW_PRODUCT_W = DERIV_W + SKEW_W;
  localparam int CORRECTION_W = SKEW_PRODUCT_W - SKEW_SHIFT + 1;
  localparam int OUT_W = SAMPLE_W + 1;

  localparam logic signed [SKEW_PRODUCT_W-1:0] SKEW_ROUND = SKEW_PRODUCT_W'(1) <<< (SKEW_SHIFT - 1);
  localparam logic signed [SCALED_D_W-1:0] DERIV_MAX = SCALED_D_W'((1 << (DERIV_W - 1)) - 1);
  localparam logic signed [SCALED_D_W-1:0] DERIV_MIN = -SCALED_D_W'(1 << (DERIV_W - 1));
  localparam logic signed [OUT_W-1:0] SAMPLE_MAX = OUT_W'((1 << (SAMPLE_W - 1)) - 1);
  localparam logic signed [OUT_W-1:0] SAMPLE_MIN = -OUT_W'(1 << (SAMPLE_W - 1));

  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic [TREE_W-1:0] row_t;  // carry-save rows, modulo 2^TREE_W
  typedef logic signed [SCALED_D_W-1:0] scaled_d_t;
  typedef logic signed [SKEW_PARTIAL_W-1:0] skew_partial_t;
  typedef logic signed [CORRECTION_W-1:0] correction_t;
  typedef logic signed [OUT_W-1:0] out_t;

  // One shifted difference per nonzero digit of a tap
  typedef struct packed {
    logic [2:0] tap;
    logic [4:0] shift;
    logic negative;
  } term_t;

  // TAP DIGITS
  // Canonical signed digits of a tap from the magnitude m and 3m: a digit is
  // nonzero where they differ one place up, with the sign of 3m there.
  function automatic logic [DIGITS-1:0] tap_digits(logic signed [DIFF_COEF_W-1:0] tap,
                                                   bit negative);
    logic [DIGITS:0] single;
    logic [DIGITS:0] triple;
    logic [DIGITS:0] change;
    single = tap < 0 ? -(DIGITS + 1)'(tap) : (DIGITS + 1)'(tap);
    triple = single + (single << 1);
    change = single ^ triple;
    if (negative == (tap < 0)) return DIGITS'((triple & change) >> 1);
    return DIGITS'((single & change) >> 1);
  endfunction

  function automatic int count_terms();
    int count;
    count = 0;
    for (int i = 1; i <= DIFF_HALF; i++) begin
      count += $countones(tap_digits(DIFF_TAP[i], 1'b0) | tap_digits(DIFF_TAP[i], 1'b1));
    end
    return count;
  endfunction

  localparam int TERMS = count_terms();

  function automatic term_t [TERMS-1:0] list_terms();
    term_t [TERMS-1:0] terms;
    logic [DIGITS-1:0] plus;
    logic [DIGITS-1:0] minus;
    int row;
    terms = '0;
    row   = 0;
    for (int i = 1; i <= DIFF_HALF; i++) begin
      plus  = tap_digits(DIFF_TAP[i], 1'b0);
      minus = tap_digits(DIFF_TAP[i], 1'b1);
      for (int position = 0; position < DIGITS; position++) begin
        if (plus[position] || minus[position]) begin
          terms[row].tap = 3'(i);
          terms[row].shift = 5'(position);
          terms[row].negative = minus[position];
          row++;
        end
      end
    end
    return terms;
  endfunction

  localparam term_t [TERMS-1:0] TERM = list_terms();

  // A negative term enters as its complement, so its +1 goes into the bias
  // row together with the rounding constant of d.
  function automatic row_t filter_bias();
    row_t bias;
    bias = row_t'(1) << (DIFF_SHIFT - 1);
    for (int t = 0; t < TERMS; t++) begin
      if (TERM[t].negative) bias += row_t'(1);
    end
    return bias;
  endfunction

  localparam row_t BIAS = filter_bias();

  // CARRY-SAVE TREE SHAPE
  // Every level turns each group of three rows into two, and the rows
  // left over pass through. Rows of all levels sit in one flat array.
  localparam int ROWS = TERMS + 1;

  function automatic int level_rows(int level);
    int rows;
    rows = ROWS;
    for (int step = 0; step < level; step++) rows -= rows / 3;
    return rows;
  endfunction

  function automatic int count_levels();
    int level;
    level = 0;
    while (level_rows(level) > 2) level++;
    return level;
  endfunction

  function automatic int level_base(int level);
    int base;
    base = 0;
    for (int step = 0; step < level; step++) base += level_rows(step);
    return base;
  endfunction

  localparam int LEVELS = count_levels();
  localparam int TREE_ROWS = level_base(LEVELS) + 2;

  // SIGNALS
  sample_t [14:6] sample_s;
  logic [14:6] own_ovr_s;
  logic [14:7] window_ovr_s;
  logic window_any_ovr;

  diff_t [DIFF_HALF:1] diff_s7;
  row_t [TREE_ROWS-1:0] tree_row;
  row_t [1:0] sum_row_s8;
  scaled_d_t scaled_d_s9;
  deriv_t [12:10] deriv_s;
  logic [12:10] deriv_sat_s;

  logic [SKEW_W-1:0] c_pending_value;
  logic [SKEW_W-1:0] c_active;
  logic c_take;  // pending coefficient lands on the stage-12 beat
  logic [SKEW_W-1:0] c_use;
  skew_partial_t c_high;
  skew_partial_t c_low;

  deriv_t deriv_s13;
  deriv_t deriv_s14;
  logic deriv_sat_s13;
  logic deriv_sat_s14;
  skew_partial_t skew_high_s13;
  skew_partial_t skew_low_s13;
  correction_t correction_s14;
  out_t out_s14;

  // SAMPLE DELAY
  always_ff @(posedge clk) begin
    if (valid_s[5]) begin
      sample_s[6]  <= sample_s5;
      own_ovr_s[6] <= ovr_s5;
    end
    for (int stage = 7; stage <= 14; stage++) begin
      if (valid_s[stage-1]) begin
        sample_s[stage]  <= sample_s[stage-1];
        own_ovr_s[stage] <= own_ovr_s[stage-1];
      end
    end
    for (int stage = 8; stage <= 14; stage++) begin
      if (valid_s[stage-1]) window_ovr_s[stage] <= window_ovr_s[stage-1];
    end
  end

  assign sample_s6 = sample_s[6];
  assign ovr_s6 = own_ovr_s[6];
  assign sample_s7 = sample_s[7];
  assign ovr_s7 = own_ovr_s[7];

  // STAGE 7: PRE-SUBTRACTION AND FLAG WINDOW
  assign window_any_ovr = own_ovr_s[6] || (|next_ovr_s6) || (|prior_ovr_s6);

  always_ff @(posedge clk) begin
    if (valid_s[6]) begin
      window_ovr_s[7] <= window_any_ovr;
      for (int i = 1; i <= DIFF_HALF; i++) begin
        diff_s7[i] <= DIFF_W'(next_sample_s6[i]) - DIFF_W'(prior_sample_s6[i]);
      end
    end
  end

  // STAGE 8: TAP TERMS AND CARRY-SAVE TREE
  for (genvar t = 0; t < TERMS; t++) begin : g_term
    localparam term_t TERM_T = TERM[t];
    if (TERM_T.negative) begin : g_minus
      assign tree_row[t] = ~(TREE_W'(diff_s7[TERM_T.tap]) << TERM_T.shift);
    end else begin : g_plus
      assign tree_row[t] = TREE_W'(diff_s7[TERM_T.tap]) << TERM_T.shift;
    end
  end

  assign tree_row[TERMS] = BIAS;

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int IN_BASE = level_base(level);
    localparam int OUT_BASE = level_base(level + 1);
    localparam int IN_ROWS = level_rows(level);
    localparam int GROUPS = IN_ROWS / 3;

    for (genvar group = 0; group < GROUPS; group++) begin : g_group
      row_t first;
      row_t second;
      row_t third;
      assign first = tree_row[IN_BASE+3*group];
      assign second = tree_row[IN_BASE+3*group+1];
      assign third = tree_row[IN_BASE+3*group+2];
      assign tree_row[OUT_BASE+2*group] = first ^ second ^ third;
      assign tree_row[OUT_BASE+2*group+1] = ((first & second) | (first & third) | (second & third)) << 1;
    end

    for (genvar rest = 3 * GROUPS; rest < IN_ROWS; rest++) begin : g_pass
      assign tree_row[OUT_BASE+2*GROUPS+rest-3*GROUPS] = tree_row[IN_BASE+rest];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s[7]) sum_row_s8 <= tree_row[TREE_ROWS-1-:2];
  end

  // STAGE 9: CARRY-PROPAGATE ADD
  // The bits below DIFF_SHIFT only feed the carry, so they are dropped here.
  always_ff @(posedge clk) begin
    if (valid_s[8]) scaled_d_s9 <= SCALED_D_W'((sum_row_s8[0] + sum_row_s8[1]) >> DIFF_SHIFT);
  end

  // STAGE 10: DERIVATIVE SATURATION
  always_ff @(posedge clk) begin
    if (valid_s[9]) begin
      if (scaled_d_s9 > DERIV_MAX) begin
        deriv_s[10] <= DERIV_W'(DERIV_MAX);
        deriv_sat_s[10] <= 1'b1;
      end else if (scaled_d_s9 < DERIV_MIN) begin
        deriv_s[10] <= DERIV_W'(DERIV_MIN);
        deriv_sat_s[10] <= 1'b1;
      end else begin
        deriv_s[10] <= DERIV_W'(scaled_d_s9);
        deriv_sat_s[10] <= 1'b0;
      end
    end
  end

  // STAGES 11 AND 12: DERIVATIVE DELAY
  // The filter is shorter than its slot in the fixed latency, so the
  // narrowest point, after saturation, is delayed.
  always_ff @(posedge clk) begin
    for (int stage = 11; stage <= 12; stage++) begin
      if (valid_s[stage-1]) begin
        deriv_s[stage] <= deriv_s[stage-1];
        deriv_sat_s[stage] <= deriv_sat_s[stage-1];
      end
    end
  end

  // COEFFICIENT
  assign c_take = c_event_s12 && c_pending;
  assign c_use  = c_take ? c_pending_value : c_active;
  assign c_high = SKEW_PARTIAL_W'($signed(c_use[SKEW_W-1:SKEW_HALF_W]));
  assign c_low  = SKEW_PARTIAL_W'(c_use[SKEW_HALF_W-1:0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_pending <= 1'b0;
      c_active  <= '0;
    end else begin
      if (c_wr || c_take) c_pending <= c_wr;
      if (c_take) c_active <= c_pending_value;
    end
  end

  // The pending value is read only while its flag is set
  always_ff @(posedge clk) begin
    if (c_wr) c_pending_value <= c_val;
  end

  // STAGE 13: COEFFICIENT PARTIAL PRODUCTS
  // The coefficient is split into a signed high byte and an unsigned low
  // byte, so the multiply spreads over two stages.
  always_ff @(posedge clk) begin
    if (valid_s[12]) begin
      deriv_s13 <= deriv_s[12];
      deriv_sat_s13 <= deriv_sat_s[12] && (c_use != '0);
      skew_high_s13 <= SKEW_PARTIAL_W'(deriv_s[12]) * c_high;
      skew_low_s13 <= SKEW_PARTIAL_W'(deriv_s[12]) * c_low;
    end
  end

  // STAGE 14: CORRECTION
  always_ff @(posedge clk) begin
    if (valid_s[13]) begin
      deriv_s14 <= deriv_s13;
      deriv_sat_s14 <= deriv_sat_s13;
      correction_s14 <= CORRECTION_W'(((SKEW_PRODUCT_W'(skew_high_s13) <<< SKEW_HALF_W) +
                                       SKEW_PRODUCT_W'(skew_low_s13) + SKEW_ROUND) >>> SKEW_SHIFT);
    end
  end

  // STAGE 15: SUBTRACT, SATURATE AND FLAG
  assign out_s14 = OUT_W'(sample_s[14]) - OUT_W'(correction_s14);

  always_ff @(posedge clk) begin
    if (valid_s[14]) begin
      deriv_s15 <= deriv_s14;
      if (out_s14 > SAMPLE_MAX || out_s14 < SAMPLE_MIN) begin
        sample_s15 <= out_s14 > SAMPLE_MAX ? SAMPLE_W'(SAMPLE_MAX) : SAMPLE_W'(SAMPLE_MIN);
        tuser_ovr_s15 <= 1'b1;
        own_ovr_s15 <= 1'b1;
      end else begin
        sample_s15 <= SAMPLE_W'(out_s14);
        tuser_ovr_s15 <= window_ovr_s[14] || deriv_sat_s14;
        own_ovr_s15 <= own_ovr_s[14] || deriv_sat_s14;
      end
    end
  end

endmodule
