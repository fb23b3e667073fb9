// Antisymmetric differentiator of one statistics-path sample, three stages.
module bdl_stats_sol_diff_lane
  import bdl_pkg::*;
#(
    parameter int HALF = DIFF_HALF,
    parameter logic signed [DIFF_COEF_W-1:0] TAP[1:HALF] = DIFF_TAP  // at 2^-15
) (
    input logic clk,

    input sample_t [HALF:1] next_sample,  // y[n+i]
    input sample_t [HALF:1] prior_sample, // y[n-i]

    output deriv_t deriv  // three cycles later
);

  localparam int DIFF_W = SAMPLE_W + 1;
  localparam int TREE_W = DIFF_W + DIFF_COEF_W + 2;
  localparam int SCALED_D_W = TREE_W - DIFF_SHIFT;
  localparam int DIGITS = DIFF_COEF_W + 1;  // signed digits of a tap
  localparam int TAP_INDEX_W = $clog2(HALF + 1);
  localparam int SHIFT_W = $clog2(DIGITS);

  localparam logic signed [SCALED_D_W-1:0] DERIV_MAX = SCALED_D_W'((1 << (DERIV_W - 1)) - 1);
  localparam logic signed [SCALED_D_W-1:0] DERIV_MIN = -SCALED_D_W'(1 << (DERIV_W - 1));

  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic [TREE_W-1:0] row_t;  // carry-save rows, modulo 2^TREE_W
  typedef logic signed [SCALED_D_W-1:0] scaled_d_t;

  typedef struct packed {
    logic [TAP_INDEX_W-1:0] tap;
    logic [SHIFT_W-1:0] shift;
    logic negative;
  } term_t;

  // TAP DIGITS
  // Canonical signed digits from the magnitude m and 3m, as in the skew
  // filter: a digit is nonzero where they differ one place up.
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
    for (int i = 1; i <= HALF; i++) begin
      count += $countones(tap_digits(TAP[i], 1'b0) | tap_digits(TAP[i], 1'b1));
    end
    return count;
  endfunction

  localparam int TERMS = count_terms();
  localparam int LOW_TERMS = TERMS / 2;  // first carry-save group
  localparam int HIGH_TERMS = TERMS - LOW_TERMS;

  function automatic term_t [TERMS-1:0] list_terms();
    term_t [TERMS-1:0] terms;
    logic [DIGITS-1:0] plus;
    logic [DIGITS-1:0] minus;
    int row;
    terms = '0;
    row   = 0;
    for (int i = 1; i <= HALF; i++) begin
      plus  = tap_digits(TAP[i], 1'b0);
      minus = tap_digits(TAP[i], 1'b1);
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

  // A term enters as its difference with the sign bit inverted, which adds
  // 2^16 and needs no sign extension. A negative term enters as the
  // complement of the difference. The bias row takes back every 2^16, adds
  // the missing +1 of each complement and holds the rounding constant.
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

  diff_t [HALF:1] diff;
  row_t [TERMS-1:0] term_row;
  row_t [1:0] low_sum;
  row_t [1:0] high_sum;
  row_t [3:0] group_sum_s1;
  row_t [4:0] merge_row;
  row_t [1:0] merge_sum;
  scaled_d_t scaled_d_s2;

  // STAGE 1: PRE-SUBTRACTION AND TWO CARRY-SAVE GROUPS
  always_comb begin
    for (int i = 1; i <= HALF; i++) diff[i] = DIFF_W'(next_sample[i]) - DIFF_W'(prior_sample[i]);
  end

  for (genvar t = 0; t < TERMS; t++) begin : g_term
    localparam term_t TERM_T = TERM[t];
    localparam int TAP_INDEX = int'(TERM_T.tap);
    if (TERM_T.negative) begin : g_minus
      assign term_row[t] = row_t'({diff[TAP_INDEX][DIFF_W-1], ~diff[TAP_INDEX][DIFF_W-2:0]}) <<
          TERM_T.shift;
    end else begin : g_plus
      assign term_row[t] = row_t'({~diff[TAP_INDEX][DIFF_W-1], diff[TAP_INDEX][DIFF_W-2:0]}) <<
          TERM_T.shift;
    end
  end

  bdl_skewfir_csa #(
      .WIDTH(TREE_W),
      .ROWS (LOW_TERMS)
  ) u_low_tree (
      .rows    (term_row[LOW_TERMS-1:0]),
      .sum_rows(low_sum)
  );

  bdl_skewfir_csa #(
      .WIDTH(TREE_W),
      .ROWS (HIGH_TERMS)
  ) u_high_tree (
      .rows    (term_row[TERMS-1:LOW_TERMS]),
      .sum_rows(high_sum)
  );

  always_ff @(posedge clk) begin
    group_sum_s1 <= {high_sum, low_sum};
  end

  // STAGE 2: MERGE WITH THE BIAS ROW AND CARRY-PROPAGATE ADD
  // The bits below DIFF_SHIFT only feed the carry, so they are dropped here.
  assign merge_row = {BIAS, group_sum_s1};

  bdl_skewfir_csa #(
      .WIDTH(TREE_W),
      .ROWS (5)
  ) u_merge_tree (
      .rows    (merge_row),
      .sum_rows(merge_sum)
  );

  always_ff @(posedge clk) begin
    scaled_d_s2 <= SCALED_D_W'((merge_sum[0] + merge_sum[1]) >> DIFF_SHIFT);
  end

  // STAGE 3: SATURATION
  always_ff @(posedge clk) begin
    if (scaled_d_s2 > DERIV_MAX) begin
      deriv <= DERIV_W'(DERIV_MAX);
    end else if (scaled_d_s2 < DERIV_MIN) begin
      deriv <= DERIV_W'(DERIV_MIN);
    end else begin
      deriv <= DERIV_W'(scaled_d_s2);
    end
  end

endmodule
