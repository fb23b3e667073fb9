// Statistics of one lane: differences, squares and the window accumulators.
module bdl_stats_lane
  import bdl_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       term_valid_s1,
    input  sample_t                    sample_s1,
    input  sample_t                    sample_prev_s1,   // y[n-1]
    input  sample_t                    sample_next_s1,   // y[n+1]
    input  logic                       ovr_s1,
    input  logic                       term_valid_s2,
    input  logic                       term_load_s2,
    input  logic                       term_add_s2,
    output logic    [       ACC_W-1:0] sum_s4,
    output logic                       sum_negative_s4,
    output logic    [       ACC_W-1:0] power_s4,
    output logic    [       ACC_W-1:0] msd_s4,
    output logic    [       ACC_W-1:0] sens_s4,
    output logic    [   OVR_CNT_W-1:0] ovr_count_s4,
    output logic    [SAT_SENS:SAT_SUM] sat_s4
);

  localparam int MAG_W = SAMPLE_W;  // |y| and |17-bit difference| both fit
  localparam int HALF_W = MAG_W / 2;
  localparam int SQUARE_W = 2 * MAG_W;
  localparam int MIDDLE_SHIFT = HALF_W + 1;

  // Squares are kept as two words. The outer word packs xh^2 above xl^2 and
  // the middle word holds xh*xl, so x^2 = outer + (middle << 9).
  typedef struct packed {
    logic [SQUARE_W-1:0] outer;
    logic [MAG_W-1:0] middle;
  } square_t;

  // Inputs never reach -2^16, so the magnitude fits in MAG_W bits
  function automatic logic [MAG_W-1:0] magnitude(logic signed [MAG_W:0] value);
    return value[MAG_W] ? MAG_W'(-value) : MAG_W'(value);
  endfunction

  // The halves are squared with folded partial products, which need about
  // half the rows of a general multiply.
  function automatic logic [MAG_W-1:0] half_square(logic [HALF_W-1:0] value);
    logic [MAG_W-1:0] total;
    logic [MAG_W-1:0] row;
    total = '0;
    for (int bit_index = 0; bit_index < HALF_W; bit_index++) begin
      row = (MAG_W'(value >> (bit_index + 1)) << (2 * bit_index + 2)) |
          (MAG_W'(1) << (2 * bit_index));
      total = total + (row & {MAG_W{value[bit_index]}});
    end
    return total;
  endfunction

  function automatic square_t square_parts(logic [MAG_W-1:0] value);
    logic [HALF_W-1:0] value_high;
    logic [HALF_W-1:0] value_low;
    square_t parts;
    value_high = value[MAG_W-1:HALF_W];
    value_low = value[HALF_W-1:0];
    parts.outer = {half_square(value_high), half_square(value_low)};
    parts.middle = MAG_W'(value_high) * MAG_W'(value_low);
    return parts;
  endfunction

  // DIFFERENCES
  logic signed [MAG_W:0] msd_diff_s1;
  logic signed [MAG_W:0] sens_diff_s1;

  sample_t sample_s2;
  logic [MAG_W-1:0] msd_magnitude_s2;
  logic [MAG_W-1:0] sens_magnitude_s2;
  logic ovr_s2;

  assign msd_diff_s1  = (MAG_W + 1)'(sample_s1) - (MAG_W + 1)'(sample_prev_s1);
  assign sens_diff_s1 = (MAG_W + 1)'(sample_next_s1) - (MAG_W + 1)'(sample_prev_s1);

  always_ff @(posedge clk) begin
    if (term_valid_s1) begin
      sample_s2         <= sample_s1;
      msd_magnitude_s2  <= magnitude(msd_diff_s1);
      sens_magnitude_s2 <= magnitude(sens_diff_s1);
      ovr_s2            <= ovr_s1;
    end
  end

  // PARTIAL SQUARES
  sample_t sample_s3;
  square_t power_square_s3;
  square_t msd_square_s3;
  square_t sens_square_s3;
  logic ovr_s3;

  always_ff @(posedge clk) begin
    if (term_valid_s2) begin
      sample_s3       <= sample_s2;
      power_square_s3 <= square_parts(magnitude((MAG_W + 1)'(sample_s2)));
      msd_square_s3   <= square_parts(msd_magnitude_s2);
      sens_square_s3  <= square_parts(sens_magnitude_s2);
      ovr_s3          <= ovr_s2;
    end
  end

  // ACCUMULATORS
  logic [SQUARE_W-1:0] power_middle_s3;
  logic [SQUARE_W-1:0] msd_middle_s3;
  logic [SQUARE_W-1:0] sens_middle_s3;

  assign power_middle_s3 = SQUARE_W'(power_square_s3.middle) << MIDDLE_SHIFT;
  assign msd_middle_s3   = SQUARE_W'(msd_square_s3.middle) << MIDDLE_SHIFT;
  assign sens_middle_s3  = SQUARE_W'(sens_square_s3.middle) << MIDDLE_SHIFT;

  // Only the sum can saturate towards the negative bound
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SAT_SENS:SAT_SUM] negative_s4;
  /* verilator lint_on UNUSEDSIGNAL */

  bdl_stats_acc #(
      .SIGNED_TERM(1'b1),
      .LOW_W      (SQUARE_W)
  ) u_sum (
      .clk               (clk),
      .rst_n             (rst_n),
      .term_valid_s2     (term_valid_s2),
      .term_load_s2      (term_load_s2),
      .term_add_s2       (term_add_s2),
      .term_a_s3         (SQUARE_W'(sample_s3)),
      .term_b_s3         ('0),
      .term_neg_s3       (sample_s3[SAMPLE_W-1]),
      .result_s4         (sum_s4),
      .result_sat_s4     (sat_s4[SAT_SUM]),
      .result_negative_s4(negative_s4[SAT_SUM])
  );

  bdl_stats_acc #(
      .SIGNED_TERM(1'b0),
      .LOW_W      (SQUARE_W)
  ) u_power (
      .clk               (clk),
      .rst_n             (rst_n),
      .term_valid_s2     (term_valid_s2),
      .term_load_s2      (term_load_s2),
      .term_add_s2       (term_add_s2),
      .term_a_s3         (power_square_s3.outer),
      .term_b_s3         (power_middle_s3),
      .term_neg_s3       (1'b0),
      .result_s4         (power_s4),
      .result_sat_s4     (sat_s4[SAT_POWER]),
      .result_negative_s4(negative_s4[SAT_POWER])
  );

  bdl_stats_acc #(
      .SIGNED_TERM(1'b0),
      .LOW_W      (SQUARE_W)
  ) u_msd (
      .clk               (clk),
      .rst_n             (rst_n),
      .term_valid_s2     (term_valid_s2),
      .term_load_s2      (term_load_s2),
      .term_add_s2       (term_add_s2),
      .term_a_s3         (msd_square_s3.outer),
      .term_b_s3         (msd_middle_s3),
      .term_neg_s3       (1'b0),
      .result_s4         (msd_s4),
      .result_sat_s4     (sat_s4[SAT_MSD]),
      .result_negative_s4(negative_s4[SAT_MSD])
  );

  bdl_stats_acc #(
      .SIGNED_TERM(1'b0),
      .LOW_W      (SQUARE_W)
  ) u_sens (
      .clk               (clk),
      .rst_n             (rst_n),
      .term_valid_s2     (term_valid_s2),
      .term_load_s2      (term_load_s2),
      .term_add_s2       (term_add_s2),
      .term_a_s3         (sens_square_s3.outer),
      .term_b_s3         (sens_middle_s3),
      .term_neg_s3       (1'b0),
      .result_s4         (sens_s4),
      .result_sat_s4     (sat_s4[SAT_SENS]),
      .result_negative_s4(negative_s4[SAT_SENS])
  );

  assign sum_negative_s4 = negative_s4[SAT_SUM];

  // OVERRANGE COUNT
  // The lane keeps its own copy of the window controls, which would
  // otherwise fan out to all sixteen lanes, and the load selects after the
  // increment.
  logic term_valid_s3;
  logic term_load_s3;
  logic term_add_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      term_valid_s3 <= 1'b0;
      term_load_s3  <= 1'b0;
      term_add_s3   <= 1'b0;
    end else if (term_valid_s2 || term_valid_s3) begin
      term_valid_s3 <= term_valid_s2;
      term_load_s3  <= term_load_s2;
      term_add_s3   <= term_add_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (term_valid_s3 && (term_load_s3 || term_add_s3)) begin
      ovr_count_s4 <= term_load_s3 ? OVR_CNT_W'(ovr_s3) : ovr_count_s4 + OVR_CNT_W'(ovr_s3);
    end
  end

endmodule
