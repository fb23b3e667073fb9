// Gain and skew correction of one statistics-path sample, four stages.
module bdl_stats_sol_correct
  import bdl_pkg::*;
  import bdl_solver_pkg::*;
(
    input logic clk,

    input sample_t                  sample,  // y
    input deriv_t                   deriv,   // d of the same sample
    input logic    [SOL_HELD_W-1:0] gain,    // 2^-20
    input logic    [SOL_HELD_W-1:0] skew,    // 2^-22 of a sample period

    output sample_t corrected  // four cycles later
);

  localparam int HALF_W = SOL_HELD_W / 2;
  localparam int GAIN_LOW_W = SAMPLE_W + HALF_W + 1;
  localparam int GAIN_HIGH_W = SAMPLE_W + HALF_W;
  localparam int SKEW_LOW_W = DERIV_W + HALF_W + 1;
  localparam int SKEW_HIGH_W = DERIV_W + HALF_W;
  localparam int GAIN_PRODUCT_W = SAMPLE_W + SOL_HELD_W;
  localparam int SKEW_PRODUCT_W = DERIV_W + SOL_HELD_W;

  localparam int GAIN_TERM_W = GAIN_PRODUCT_W - GAIN_SHIFT + 1;
  localparam int SKEW_TERM_W = SKEW_PRODUCT_W - SKEW_SHIFT + 1;
  localparam int OUT_W = SAMPLE_W + 2;

  localparam logic signed [OUT_W-1:0] SAMPLE_MAX = OUT_W'((1 << (SAMPLE_W - 1)) - 1);
  localparam logic signed [OUT_W-1:0] SAMPLE_MIN = -OUT_W'(1 << (SAMPLE_W - 1));

  logic signed [GAIN_LOW_W-1:0] gain_low_s1;
  logic signed [GAIN_HIGH_W-1:0] gain_high_s1;
  logic signed [SKEW_LOW_W-1:0] skew_low_s1;
  logic signed [SKEW_HIGH_W-1:0] skew_high_s1;
  sample_t [3:1] sample_s;

  logic signed [GAIN_PRODUCT_W-1:0] gain_product;
  logic signed [SKEW_PRODUCT_W-1:0] skew_product;
  logic signed [GAIN_TERM_W:0] gain_half_s2;  // product >>> (shift - 1)
  logic signed [SKEW_TERM_W:0] skew_half_s2;
  logic signed [GAIN_TERM_W-1:0] gain_term_s3;
  logic signed [SKEW_TERM_W-1:0] skew_term_s3;

  logic signed [OUT_W-1:0] sum_s3;

  // STAGE 1: PARTIAL PRODUCTS
  // Each coefficient is split into a signed upper half and an unsigned lower
  // half, so a stage holds one 16x8 multiply.
  always_ff @(posedge clk) begin
    sample_s[1]  <= sample;
    gain_low_s1  <= $signed(sample) * $signed({1'b0, gain[HALF_W-1:0]});
    gain_high_s1 <= $signed(sample) * $signed(gain[SOL_HELD_W-1:HALF_W]);
    skew_low_s1  <= $signed(deriv) * $signed({1'b0, skew[HALF_W-1:0]});
    skew_high_s1 <= $signed(deriv) * $signed(skew[SOL_HELD_W-1:HALF_W]);
  end

  // STAGE 2: PRODUCTS
  // Only the bits from one place below the rounding point are kept.
  assign gain_product = (GAIN_PRODUCT_W'(gain_high_s1) <<< HALF_W) + GAIN_PRODUCT_W'(gain_low_s1);
  assign skew_product = (SKEW_PRODUCT_W'(skew_high_s1) <<< HALF_W) + SKEW_PRODUCT_W'(skew_low_s1);

  always_ff @(posedge clk) begin
    sample_s[2]  <= sample_s[1];
    gain_half_s2 <= (GAIN_TERM_W + 1)'(gain_product >>> (GAIN_SHIFT - 1));
    skew_half_s2 <= (SKEW_TERM_W + 1)'(skew_product >>> (SKEW_SHIFT - 1));
  end

  // STAGE 3: ROUNDING
  always_ff @(posedge clk) begin
    sample_s[3]  <= sample_s[2];
    gain_term_s3 <= GAIN_TERM_W'((gain_half_s2 + (GAIN_TERM_W + 1)'(1)) >>> 1);
    skew_term_s3 <= SKEW_TERM_W'((skew_half_s2 + (SKEW_TERM_W + 1)'(1)) >>> 1);
  end

  // STAGE 4: ADD AND SATURATE
  assign sum_s3 = OUT_W'(sample_s[3]) + OUT_W'(gain_term_s3) - OUT_W'(skew_term_s3);

  always_ff @(posedge clk) begin
    if (sum_s3 > SAMPLE_MAX) begin
      corrected <= SAMPLE_W'(SAMPLE_MAX);
    end else if (sum_s3 < SAMPLE_MIN) begin
      corrected <= SAMPLE_W'(SAMPLE_MIN);
    end else begin
      corrected <= SAMPLE_W'(sum_s3);
    end
  end

endmodule
