// Per-lane offset and gain correction, stages 2 to 5.
module bdl_front
  import bdl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic          tb_front_valid_s1,
    input bdl_raw_beat_t tb_front_beat_s1,
    input bdl_side_t     tb_front_side_s1,

    input logic [LANES-1:0]             loop_front_ofs_wr,
    input logic [LANES-1:0][ OFS_W-1:0] loop_front_ofs_val,
    input logic [LANES-1:0]             loop_front_gain_wr,
    input logic [LANES-1:0][GAIN_W-1:0] loop_front_gain_val,

    output logic      front_skewfir_valid_s5,
    output bdl_beat_t front_skewfir_beat_s5,
    output bdl_side_t front_skewfir_side_s5,

    output logic [LANES-1:0][ OFS_W-1:0] front_regs_ofs_active,
    output logic [LANES-1:0][GAIN_W-1:0] front_regs_gain_active,
    output logic [LANES-1:0]             front_loop_ofs_pending,
    output logic [LANES-1:0]             front_loop_gain_pending
);

  localparam int SCALED_W = CODE_W + SAMPLE_FRAC_W + 1;  // s = 16 x - ofs
  localparam int HALF_W = GAIN_W / 2;
  localparam int PARTIAL_W = SCALED_W + HALF_W;
  localparam int PRODUCT_W = SCALED_W + GAIN_W;
  localparam int ROUNDED_W = PRODUCT_W - GAIN_SHIFT;
  localparam int SUM_W = SCALED_W + 1;

  localparam logic signed [PRODUCT_W-1:0] GAIN_ROUND = PRODUCT_W'(1) <<< (GAIN_SHIFT - 1);
  localparam logic signed [SUM_W-1:0] SAMPLE_MAX = SUM_W'((1 << (SAMPLE_W - 1)) - 1);
  localparam logic signed [SUM_W-1:0] SAMPLE_MIN = -SUM_W'(1 << (SAMPLE_W - 1));

  typedef logic signed [SCALED_W-1:0] scaled_t;
  typedef logic signed [PARTIAL_W-1:0] partial_t;
  typedef logic signed [ROUNDED_W-1:0] rounded_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  logic [LANES-1:0][OFS_W-1:0] ofs_pending_value;
  logic [LANES-1:0][GAIN_W-1:0] gain_pending_value;
  logic [LANES-1:0] ofs_take;  // pending offset lands on the stage-1 beat
  logic [LANES-1:0] gain_take;  // pending gain lands on the stage-2 beat
  logic [LANES-1:0][OFS_W-1:0] ofs_use;
  logic [LANES-1:0][GAIN_W-1:0] gain_use;
  partial_t [LANES-1:0] gain_high;
  partial_t [LANES-1:0] gain_low;

  logic valid_s2;
  logic valid_s3;
  logic valid_s4;
  bdl_side_t side_s2;
  bdl_side_t side_s3;
  bdl_side_t side_s4;
  logic [LANES-1:0] ovr_s2;
  logic [LANES-1:0] ovr_s3;
  logic [LANES-1:0] ovr_s4;
  scaled_t [LANES-1:0] scaled_s2;
  scaled_t [LANES-1:0] scaled_s3;
  scaled_t [LANES-1:0] scaled_s4;
  partial_t [LANES-1:0] partial_low_s3;
  partial_t [LANES-1:0] partial_high_s3;
  rounded_t [LANES-1:0] rounded_s4;
  sum_t [LANES-1:0] sum_s4;

  // COEFFICIENT EVENTS
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      ofs_take[k] = tb_front_valid_s1 && front_loop_ofs_pending[k] &&
          (tb_front_side_s1.upd_land || tb_front_side_s1.commit_mask[k]);
      gain_take[k] = valid_s2 && front_loop_gain_pending[k] &&
          (side_s2.upd_land || side_s2.commit_mask[k]);
      ofs_use[k] = ofs_take[k] ? ofs_pending_value[k] : front_regs_ofs_active[k];
      gain_use[k] = gain_take[k] ? gain_pending_value[k] : front_regs_gain_active[k];
      gain_high[k] = PARTIAL_W'($signed(gain_use[k][GAIN_W-1:HALF_W]));
      gain_low[k] = PARTIAL_W'(gain_use[k][HALF_W-1:0]);
    end
  end

  // PENDING AND ACTIVE COEFFICIENTS
  // A write to a lane whose pending value is still valid overwrites it. The
  // loop never does this, and the checker flags it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ofs_pending_value <= '0;
      gain_pending_value <= '0;
      front_loop_ofs_pending <= '0;
      front_loop_gain_pending <= '0;
      front_regs_ofs_active <= '0;
      front_regs_gain_active <= '0;
    end else begin
      for (int k = 0; k < LANES; k++) begin
        if (loop_front_ofs_wr[k]) ofs_pending_value[k] <= loop_front_ofs_val[k];
        if (loop_front_gain_wr[k]) gain_pending_value[k] <= loop_front_gain_val[k];
        if (loop_front_ofs_wr[k] || ofs_take[k]) front_loop_ofs_pending[k] <= loop_front_ofs_wr[k];
        if (loop_front_gain_wr[k] || gain_take[k]) begin
          front_loop_gain_pending[k] <= loop_front_gain_wr[k];
        end
        if (ofs_take[k]) front_regs_ofs_active[k] <= ofs_pending_value[k];
        if (gain_take[k]) front_regs_gain_active[k] <= gain_pending_value[k];
      end
    end
  end

  // VALID AND SIDEBAND
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      front_skewfir_valid_s5 <= 1'b0;
    end else if (1'b1) begin
      valid_s2 <= tb_front_valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
      front_skewfir_valid_s5 <= valid_s4;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_s2 <= '0;
      side_s3 <= '0;
      side_s4 <= '0;
      front_skewfir_side_s5 <= '0;
    end else begin
      if (tb_front_valid_s1) side_s2 <= tb_front_side_s1;
      if (valid_s2) side_s3 <= side_s2;
      if (valid_s3) side_s4 <= side_s3;
      if (valid_s4) front_skewfir_side_s5 <= side_s4;
    end
  end

  // STAGE 2: OFFSET
  always_ff @(posedge clk) begin
    if (tb_front_valid_s1) begin
      ovr_s2 <= tb_front_beat_s1.ovr;
      for (int k = 0; k < LANES; k++) begin
        scaled_s2[k] <= (SCALED_W'(tb_front_beat_s1.code[k]) <<< SAMPLE_FRAC_W) -
            SCALED_W'($signed(ofs_use[k]));
      end
    end
  end

  // STAGE 3: GAIN PARTIAL PRODUCTS
  // The gain is split into a signed high byte and an unsigned low byte, and
  // the two partial products are summed in stage 4 to keep half of the
  // multiply in each stage.
  always_ff @(posedge clk) begin
    if (valid_s2) begin
      ovr_s3 <= ovr_s2;
      scaled_s3 <= scaled_s2;
      for (int k = 0; k < LANES; k++) begin
        partial_high_s3[k] <= PARTIAL_W'(scaled_s2[k]) * gain_high[k];
        partial_low_s3[k]  <= PARTIAL_W'(scaled_s2[k]) * gain_low[k];
      end
    end
  end

  // STAGE 4: PRODUCT AND ROUNDING
  always_ff @(posedge clk) begin
    if (valid_s3) begin
      ovr_s4 <= ovr_s3;
      scaled_s4 <= scaled_s3;
      for (int k = 0; k < LANES; k++) begin
        rounded_s4[k] <= ROUNDED_W'(((PRODUCT_W'(partial_high_s3[k]) <<< HALF_W) +
                                     PRODUCT_W'(partial_low_s3[k]) + GAIN_ROUND) >>> GAIN_SHIFT);
      end
    end
  end

  // STAGE 5: GAIN ADD AND SATURATION
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      sum_s4[k] = SUM_W'(scaled_s4[k]) + SUM_W'(rounded_s4[k]);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      for (int k = 0; k < LANES; k++) begin
        if (sum_s4[k] > SAMPLE_MAX) begin
          front_skewfir_beat_s5.sample[k] <= SAMPLE_W'(SAMPLE_MAX);
          front_skewfir_beat_s5.ovr[k] <= 1'b1;
        end else if (sum_s4[k] < SAMPLE_MIN) begin
          front_skewfir_beat_s5.sample[k] <= SAMPLE_W'(SAMPLE_MIN);
          front_skewfir_beat_s5.ovr[k] <= 1'b1;
        end else begin
          front_skewfir_beat_s5.sample[k] <= SAMPLE_W'(sum_s4[k]);
          front_skewfir_beat_s5.ovr[k] <= ovr_s4[k];
        end
      end
    end
  end

endmodule
