// Differentiator and skew correction of one lane, stages 6 to 15.
module bdl_skewfir_lane
  import bdl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic c_event_s12,  // the stage-12 beat lands a new coefficient on this lane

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
  localparam int TAP_INDEX_W = $clog2(DIFF_HALF + 1);
  localparam int SHIFT_W = $clog2(DIGITS);
  localparam int SKEW_PRODUCT_W = DERIV_W + SKEW_W;
  localparam int SKEW_ROWS = SKEW_W + 1;  // one per coefficient bit and the bias row
  localparam int CORRECTION_W = SKEW_PRODUCT_W - SKEW_SHIFT + 1;
  localparam int OUT_W = SAMPLE_W + 1;

  localparam logic [SKEW_PRODUCT_W-1:0] SKEW_ROUND = SKEW_PRODUCT_W'(1) << (SKEW_SHIFT - 1);
  localparam logic signed [SCALED_D_W-1:0] DERIV_MAX = SCALED_D_W'((1 << (DERIV_W - 1)) - 1);
  localparam logic signed [SCALED_D_W-1:0] DERIV_MIN = -SCALED_D_W'(1 << (DERIV_W - 1));
  localparam logic signed [OUT_W-1:0] SAMPLE_MAX = OUT_W'((1 << (SAMPLE_W - 1)) - 1);
  localparam logic signed [OUT_W-1:0] SAMPLE_MIN = -OUT_W'(1 << (SAMPLE_W - 1));

  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic [TREE_W-1:0] row_t;  // carry-save rows, modulo 2^TREE_W
  typedef logic signed [SCALED_D_W-1:0] scaled_d_t;
  typedef logic [SKEW_PRODUCT_W-1:0] product_row_t;  // modulo 2^SKEW_PRODUCT_W
  typedef logic signed [CORRECTION_W-1:0] correction_t;
  typedef logic signed [OUT_W-1:0] out_t;

  // One shifted difference per nonzero digit of a tap
  typedef struct packed {
    logic [TAP_INDEX_W-1:0] tap;
    logic [SHIFT_W-1:0] shift;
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
          terms[row].tap = TAP_INDEX_W'(i);
          terms[row].shift = SHIFT_W'(position);
          terms[row].negative = minus[position];
          row++;
        end
      end
    end
    return terms;
  endfunction

  localparam term_t [TERMS-1:0] TERM = list_terms();

  // Every term enters as its difference with the sign bit inverted, which
  // adds 2^16 and needs no sign extension, and the bias row takes the 2^16
  // back. A negative term enters as the complement of the difference, so
  // the bias row also takes its missing +1.
  function automatic row_t filter_bias();
    row_t bias;
    bias = row_t'(1) << (DIFF_SHIFT - 1);
    for (int t = 0; t < TERMS; t++) begin
      bias -= row_t'(1) << (int'(TERM[t].shift) + DIFF_W - 1);
      if (TERM[t].negative) bias += row_t'(1) << TERM[t].shift;
    end
    return bias;
  endfunction

  localparam row_t BIAS = filter_bias();

  function automatic product_row_t skew_bias();
    product_row_t bias;
    bias = SKEW_ROUND;
    for (int j = 0; j < SKEW_W; j++) bias -= product_row_t'(1) << (j + DERIV_W - 1);
    return bias;
  endfunction

  localparam product_row_t SKEW_BIAS = skew_bias();

  localparam int ROWS = TERMS + 1;  // with the bias row

  // SIGNALS
  sample_t [14:6] sample_s;
  logic [14:6] own_ovr_s;
  logic [14:7] window_ovr_s;
  logic window_any_ovr;

  diff_t [DIFF_HALF:1] diff_s7;
  row_t [ROWS-1:0] tree_row;
  row_t [1:0] sum_row;
  row_t [1:0] sum_row_s8;
  scaled_d_t scaled_d_s9;
  deriv_t [12:10] deriv_s;
  logic [12:10] deriv_sat_s;

  logic [SKEW_W-1:0] c_pending_value;
  logic [SKEW_W-1:0] c_active;
  logic c_take;  // pending coefficient lands on the stage-12 beat
  logic [SKEW_W-1:0] c_use;
  logic deriv_top;
  logic [DERIV_W-2:0] deriv_rest;
  product_row_t [SKEW_ROWS-1:0] skew_row;
  product_row_t [1:0] skew_sum_row;

  deriv_t deriv_s13;
  deriv_t deriv_s14;
  logic deriv_sat_s13;
  logic deriv_sat_s14;
  product_row_t [1:0] skew_sum_row_s13;
  correction_t correction_s14;
  out_t out_s14;

  // SAMPLE DELAY
  // The data path never stalls, so data registers load on every cycle and
  // the valid bits of the unit qualify what they hold.
  always_ff @(posedge clk) begin
    sample_s[6]  <= sample_s5;
    own_ovr_s[6] <= ovr_s5;
    for (int stage = 7; stage <= 14; stage++) begin
      sample_s[stage]  <= sample_s[stage-1];
      own_ovr_s[stage] <= own_ovr_s[stage-1];
    end
    for (int stage = 8; stage <= 14; stage++) window_ovr_s[stage] <= window_ovr_s[stage-1];
  end

  assign sample_s6 = sample_s[6];
  assign ovr_s6 = own_ovr_s[6];
  assign sample_s7 = sample_s[7];
  assign ovr_s7 = own_ovr_s[7];

  // STAGE 7: PRE-SUBTRACTION AND FLAG WINDOW
  assign window_any_ovr = own_ovr_s[6] || (|next_ovr_s6) || (|prior_ovr_s6);

  always_ff @(posedge clk) begin
    window_ovr_s[7] <= window_any_ovr;
    for (int i = 1; i <= DIFF_HALF; i++) begin
      diff_s7[i] <= DIFF_W'(next_sample_s6[i]) - DIFF_W'(prior_sample_s6[i]);
    end
  end

  // STAGE 8: TAP TERMS AND CARRY-SAVE TREE
  for (genvar t = 0; t < TERMS; t++) begin : g_term
    localparam term_t TERM_T = TERM[t];
    localparam int TAP = int'(TERM_T.tap);
    if (TERM_T.negative) begin : g_minus
      assign tree_row[t] = row_t'({diff_s7[TAP][DIFF_W-1], ~diff_s7[TAP][DIFF_W-2:0]}) <<
          TERM_T.shift;
    end else begin : g_plus
      assign tree_row[t] = row_t'({~diff_s7[TAP][DIFF_W-1], diff_s7[TAP][DIFF_W-2:0]}) <<
          TERM_T.shift;
    end
  end

  assign tree_row[TERMS] = BIAS;

  bdl_skewfir_csa #(
      .WIDTH(TREE_W),
      .ROWS (ROWS)
  ) u_filter_tree (
      .rows    (tree_row),
      .sum_rows(sum_row)
  );

  always_ff @(posedge clk) begin
    sum_row_s8 <= sum_row;
  end

  // STAGE 9: CARRY-PROPAGATE ADD
  // The bits below DIFF_SHIFT only feed the carry, so they are dropped here.
  always_ff @(posedge clk) begin
    scaled_d_s9 <= SCALED_D_W'((sum_row_s8[0] + sum_row_s8[1]) >> DIFF_SHIFT);
  end

  // STAGE 10: DERIVATIVE SATURATION
  always_ff @(posedge clk) begin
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

  // STAGES 11 AND 12: DERIVATIVE DELAY
  // The filter is shorter than its slot in the fixed latency, so the
  // narrowest point, after saturation, is delayed.
  always_ff @(posedge clk) begin
    for (int stage = 11; stage <= 12; stage++) begin
      deriv_s[stage] <= deriv_s[stage-1];
      deriv_sat_s[stage] <= deriv_sat_s[stage-1];
    end
  end

  // COEFFICIENT
  assign c_take = c_event_s12 && c_pending;
  assign c_use  = c_take ? c_pending_value : c_active;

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

  // STAGE 13: COEFFICIENT PRODUCT IN CARRY-SAVE FORM
  // Row j holds d << j where bit j of c is set, entered as for the filter
  // terms with its sign bit inverted, so an empty row holds 2^17 << j and
  // the bias row takes it back. The sign bit of c weighs -2^15, so its row
  // takes the complement of d. The bias constants have no bits below 2^17,
  // so the +1 of that complement takes bit 15 of the bias row.
  assign deriv_top  = deriv_s[12][DERIV_W-1];
  assign deriv_rest = deriv_s[12][DERIV_W-2:0];

  always_comb begin
    logic row_top;
    logic [DERIV_W-2:0] row_rest;
    for (int j = 0; j < SKEW_W - 1; j++) begin
      row_top = !(c_use[j] && deriv_top);
      row_rest = c_use[j] ? deriv_rest : '0;
      skew_row[j] = product_row_t'({row_top, row_rest}) << j;
    end
    row_top = !c_use[SKEW_W-1] || deriv_top;
    row_rest = c_use[SKEW_W-1] ? ~deriv_rest : '0;
    skew_row[SKEW_W-1] = product_row_t'({row_top, row_rest}) << (SKEW_W - 1);
    skew_row[SKEW_W] = SKEW_BIAS | (product_row_t'(c_use[SKEW_W-1]) << (SKEW_W - 1));
  end

  bdl_skewfir_csa #(
      .WIDTH(SKEW_PRODUCT_W),
      .ROWS (SKEW_ROWS)
  ) u_skew_tree (
      .rows    (skew_row),
      .sum_rows(skew_sum_row)
  );

  always_ff @(posedge clk) begin
    deriv_s13 <= deriv_s[12];
    deriv_sat_s13 <= deriv_sat_s[12] && (c_use != '0);
    skew_sum_row_s13 <= skew_sum_row;
  end

  // STAGE 14: CORRECTION
  always_ff @(posedge clk) begin
    deriv_s14 <= deriv_s13;
    deriv_sat_s14 <= deriv_sat_s13;
    correction_s14 <= CORRECTION_W'($signed(
        skew_sum_row_s13[0] + skew_sum_row_s13[1]
    ) >>> SKEW_SHIFT);
  end

  // STAGE 15: SUBTRACT, SATURATE AND FLAG
  assign out_s14 = OUT_W'(sample_s[14]) - OUT_W'(correction_s14);

  always_ff @(posedge clk) begin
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

endmodule
