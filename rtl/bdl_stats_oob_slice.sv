// Residual filter and correlation products for the lanes of one slice.
module bdl_stats_oob_slice
  import bdl_pkg::*;
  import bdl_oob_taps_pkg::*;
  import bdl_stats_oob_pkg::*;
#(
    localparam int SPAN = 2 * OOB_HALF + 1
) (
    input  logic                           clk,
    input  logic                           slot_valid_s3,
    input  sample_t     [        SPAN-1:0] window_s3,      // y[n-OOB_HALF] to y[n+OOB_HALF]
    input  deriv_t                         deriv_s3,       // d[n]
    input  logic                           slot_valid_s4,
    input  logic                           slot_valid_s5,
    input  logic                           slot_valid_s6,
    input  logic                           slot_valid_s7,
    output logic signed [OOB_B_TERM_W-1:0] oob_b_term_s8,  // r[n] y[n]
    output logic signed [OOB_C_TERM_W-1:0] oob_c_term_s8   // r[n] d[n]
);

  localparam int PAIR_W = SAMPLE_W + 1;
  localparam int DIGIT_W = OOB_COEF_W + 1;
  localparam int GROUP_TAPS = 8;
  localparam int GROUPS = (OOB_HALF + GROUP_TAPS) / GROUP_TAPS;

  // WIDTHS
  // The filter sum with its rounding half stays below the magnitude sum of
  // all taps times 2^15, plus that half.
  function automatic longint raw_bound();
    longint total;
    longint magnitude;
    total = OOB_SHIFT > 0 ? longint'(1) <<< (OOB_SHIFT - 1) : 0;
    for (int tap = 0; tap <= OOB_HALF; tap++) begin
      magnitude = OOB_TAP[tap] < 0 ? -longint'(OOB_TAP[tap]) : longint'(OOB_TAP[tap]);
      total += (tap == 0 ? magnitude : 2 * magnitude) <<< (SAMPLE_W - 1);
    end
    return total;
  endfunction

  localparam int RAW_W = $clog2(raw_bound() + 1) + 1;
  localparam int SCALED_W = RAW_W - OOB_SHIFT;
  localparam int B_HIGH_W = OOB_RESID_W + SAMPLE_W / 2;
  localparam int B_LOW_W = OOB_RESID_W + SAMPLE_W / 2 + 1;
  localparam int C_HALF_W = DERIV_W / 2;
  localparam int C_HIGH_W = OOB_RESID_W + C_HALF_W;
  localparam int C_LOW_W = OOB_RESID_W + C_HALF_W + 1;

  typedef logic [PAIR_W-1:0] offset_t;
  typedef logic [RAW_W-1:0] raw_t;
  typedef logic signed [OOB_RESID_W-1:0] resid_t;

  // SHIFT-AND-ADD TAPS
  // Each tap is split into non-adjacent signed digits. Pair sums enter the
  // adders in offset binary (u = p + 2^16), and a digit of -1 adds the
  // inverted word, so every addend is unsigned and needs no sign extension.
  // The offsets of all digits fold into one constant.
  function automatic logic [DIGIT_W-1:0] tap_digits(logic signed [OOB_COEF_W-1:0] tap,
                                                    bit negative);
    int rest;
    logic [DIGIT_W-1:0] plus;
    logic [DIGIT_W-1:0] minus;
    rest  = int'(tap);
    plus  = '0;
    minus = '0;
    for (int position = 0; position < DIGIT_W; position++) begin
      if (rest[0]) begin
        if (rest[1]) begin
          minus[position] = 1'b1;
          rest = rest + 1;
        end else begin
          plus[position] = 1'b1;
          rest = rest - 1;
        end
      end
      rest = rest >>> 1;
    end
    return negative ? minus : plus;
  endfunction

  // Offsets of every digit, and the rounding half of the last kept bit
  function automatic raw_t offset_constant();
    longint total;
    logic [DIGIT_W-1:0] plus;
    logic [DIGIT_W-1:0] minus;
    total = OOB_SHIFT > 0 ? longint'(1) <<< (OOB_SHIFT - 1) : 0;
    for (int tap = 0; tap <= OOB_HALF; tap++) begin
      plus  = tap_digits(OOB_TAP[tap], 1'b0);
      minus = tap_digits(OOB_TAP[tap], 1'b1);
      for (int position = 0; position < DIGIT_W; position++) begin
        if (plus[position]) total -= longint'(1) <<< (PAIR_W - 1 + position);
        if (minus[position]) total -= ((longint'(1) <<< (PAIR_W - 1)) - 1) <<< position;
      end
    end
    return RAW_W'(total);
  endfunction

  typedef logic [OOB_HALF:0][DIGIT_W-1:0] digits_t;

  function automatic digits_t all_digits(bit negative);
    digits_t digits;
    for (int tap = 0; tap <= OOB_HALF; tap++) begin
      digits[tap] = tap_digits(OOB_TAP[tap], negative);
    end
    return digits;
  endfunction

  localparam digits_t TAP_PLUS = all_digits(1'b0);
  localparam digits_t TAP_MINUS = all_digits(1'b1);
  localparam raw_t RAW_CONSTANT = offset_constant();

  // STAGE 4: PAIR SUMS
  logic signed [PAIR_W-1:0] pair_s3[OOB_HALF+1];
  offset_t offset_s4[OOB_HALF+1];
  sample_t sample_s4;
  deriv_t deriv_s4;

  always_comb begin
    pair_s3[0] = PAIR_W'(window_s3[OOB_HALF]);
    for (int tap = 1; tap <= OOB_HALF; tap++) begin
      pair_s3[tap] = PAIR_W'(window_s3[OOB_HALF+tap]) + PAIR_W'(window_s3[OOB_HALF-tap]);
    end
  end

  always_ff @(posedge clk) begin
    if (slot_valid_s3) begin
      for (int tap = 0; tap <= OOB_HALF; tap++) begin
        offset_s4[tap] <= {~pair_s3[tap][PAIR_W-1], pair_s3[tap][PAIR_W-2:0]};
      end
      sample_s4 <= window_s3[OOB_HALF];
      deriv_s4  <= deriv_s3;
    end
  end

  // STAGE 5: GROUP SUMS
  raw_t group_s4[GROUPS];
  raw_t group_s5[GROUPS];
  sample_t sample_s5;
  deriv_t deriv_s5;

  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    localparam int FIRST = group * GROUP_TAPS;
    localparam int LAST = FIRST + GROUP_TAPS - 1 < OOB_HALF ? FIRST + GROUP_TAPS - 1 : OOB_HALF;

    always_comb begin
      offset_t inverted;
      group_s4[group] = '0;
      for (int tap = FIRST; tap <= LAST; tap++) begin
        inverted = ~offset_s4[tap];
        for (int position = 0; position < DIGIT_W; position++) begin
          if (TAP_PLUS[tap][position]) group_s4[group] += RAW_W'(offset_s4[tap]) << position;
          if (TAP_MINUS[tap][position]) group_s4[group] += RAW_W'(inverted) << position;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (slot_valid_s4) begin
      group_s5  <= group_s4;
      sample_s5 <= sample_s4;
      deriv_s5  <= deriv_s4;
    end
  end

  // STAGE 6: ROUNDING AND SATURATION OF r
  raw_t raw_s5;
  logic signed [SCALED_W-1:0] scaled_s5;
  resid_t resid_s5;
  resid_t resid_s6;
  sample_t sample_s6;
  deriv_t deriv_s6;

  always_comb begin
    raw_s5 = RAW_CONSTANT;
    for (int group = 0; group < GROUPS; group++) begin
      raw_s5 += group_s5[group];
    end
    scaled_s5 = SCALED_W'($signed(raw_s5) >>> OOB_SHIFT);
  end

  if (SCALED_W > OOB_RESID_W) begin : g_saturate
    localparam logic signed [SCALED_W-1:0] RESID_MAX = SCALED_W'((1 << (OOB_RESID_W - 1)) - 1);
    localparam logic signed [SCALED_W-1:0] RESID_MIN = -SCALED_W'(1 << (OOB_RESID_W - 1));
    always_comb begin
      if (scaled_s5 > RESID_MAX) resid_s5 = OOB_RESID_W'(RESID_MAX);
      else if (scaled_s5 < RESID_MIN) resid_s5 = OOB_RESID_W'(RESID_MIN);
      else resid_s5 = OOB_RESID_W'(scaled_s5);
    end
  end else begin : g_extend
    // The taps cannot drive r past the clamp
    assign resid_s5 = OOB_RESID_W'(scaled_s5);
  end

  always_ff @(posedge clk) begin
    if (slot_valid_s5) begin
      resid_s6  <= resid_s5;
      sample_s6 <= sample_s5;
      deriv_s6  <= deriv_s5;
    end
  end

  // STAGE 7: PARTIAL PRODUCTS
  // Each product is split at the middle of y or d, and the halves are added
  // on the next stage.
  logic signed [B_HIGH_W-1:0] b_high_s7;
  logic signed [ B_LOW_W-1:0] b_low_s7;
  logic signed [C_HIGH_W-1:0] c_high_s7;
  logic signed [ C_LOW_W-1:0] c_low_s7;

  always_ff @(posedge clk) begin
    if (slot_valid_s6) begin
      b_high_s7 <= B_HIGH_W'(resid_s6) * B_HIGH_W'($signed(sample_s6[SAMPLE_W-1:SAMPLE_W/2]));
      b_low_s7  <= B_LOW_W'(resid_s6) * B_LOW_W'(sample_s6[SAMPLE_W/2-1:0]);
      c_high_s7 <= C_HIGH_W'(resid_s6) * C_HIGH_W'($signed(deriv_s6[DERIV_W-1:C_HALF_W]));
      c_low_s7  <= C_LOW_W'(resid_s6) * C_LOW_W'(deriv_s6[C_HALF_W-1:0]);
    end
  end

  // STAGE 8: PRODUCTS
  always_ff @(posedge clk) begin
    if (slot_valid_s7) begin
      oob_b_term_s8 <= (OOB_B_TERM_W'(b_high_s7) <<< (SAMPLE_W / 2)) + OOB_B_TERM_W'(b_low_s7);
      oob_c_term_s8 <= (OOB_C_TERM_W'(c_high_s7) <<< C_HALF_W) + OOB_C_TERM_W'(c_low_s7);
    end
  end

endmodule
