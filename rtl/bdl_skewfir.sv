// First-order Farrow skew correction across beat boundaries, stages 6 to 15.
module bdl_skewfir
  import bdl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic      front_skewfir_valid_s5,
    input bdl_beat_t front_skewfir_beat_s5,
    input bdl_side_t front_skewfir_side_s5,

    input logic [LANES-1:0]             trim_skewfir_c_wr,
    input logic [LANES-1:0][SKEW_W-1:0] trim_skewfir_c_val,

    output logic                  skewfir_egress_valid_s15,
    output bdl_beat_t             skewfir_egress_beat_s15,
    output logic      [LANES-1:0] skewfir_egress_own_ovr_s15,
    output bdl_side_t             skewfir_egress_side_s15,
    output deriv_t    [LANES-1:0] skewfir_egress_deriv_s15,
    output logic      [LANES-1:0] skewfir_trim_c_pending
);

  localparam int FIRST = LANES - DIFF_HALF;  // window of samples n-7 to n+7
  localparam int LAST = 2 * LANES + DIFF_HALF - 1;
  localparam int DIFF_W = SAMPLE_W + 1;
  localparam int HALF_W = DIFF_COEF_W / 2;
  localparam int TAP_PARTIAL_W = DIFF_W + HALF_W;
  localparam int TAP_W = DIFF_W + DIFF_COEF_W;
  localparam int TREE_W = TAP_W + 2;
  localparam int SCALED_D_W = TREE_W - DIFF_SHIFT;
  localparam int SKEW_HALF_W = SKEW_W / 2;
  localparam int SKEW_PARTIAL_W = DERIV_W + SKEW_HALF_W + 1;
  localparam int SKEW_PRODUCT_W = DERIV_W + SKEW_W;
  localparam int CORRECTION_W = SKEW_PRODUCT_W - SKEW_SHIFT + 1;
  localparam int OUT_W = SAMPLE_W + 1;

  localparam logic signed [TREE_W-1:0] DIFF_ROUND = TREE_W'(1) <<< (DIFF_SHIFT - 1);
  localparam logic signed [SKEW_PRODUCT_W-1:0] SKEW_ROUND = SKEW_PRODUCT_W'(1) <<< (SKEW_SHIFT - 1);
  localparam logic signed [SCALED_D_W-1:0] DERIV_MAX = SCALED_D_W'((1 << (DERIV_W - 1)) - 1);
  localparam logic signed [SCALED_D_W-1:0] DERIV_MIN = -SCALED_D_W'(1 << (DERIV_W - 1));
  localparam logic signed [OUT_W-1:0] SAMPLE_MAX = OUT_W'((1 << (SAMPLE_W - 1)) - 1);
  localparam logic signed [OUT_W-1:0] SAMPLE_MIN = -OUT_W'(1 << (SAMPLE_W - 1));

  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [TAP_PARTIAL_W-1:0] tap_partial_t;
  typedef logic signed [TAP_W-1:0] tap_t;
  typedef logic signed [TREE_W-1:0] tree_t;
  typedef logic signed [SCALED_D_W-1:0] scaled_d_t;
  typedef logic signed [SKEW_PARTIAL_W-1:0] skew_partial_t;
  typedef logic signed [CORRECTION_W-1:0] correction_t;
  typedef logic signed [OUT_W-1:0] out_t;

  // Per-stage valid, sideband, samples and flags
  logic [14:6] valid_s;
  bdl_side_t [14:6] side_s;
  sample_t [14:6][LANES-1:0] sample_s;
  logic [14:6][LANES-1:0] own_ovr_s;
  logic [14:7][LANES-1:0] window_ovr_s;

  // Tail of the previous beat
  logic previous_valid;
  sample_t [LANES-1:FIRST] previous_sample;
  logic [LANES-1:FIRST] previous_ovr;

  sample_t [LAST:FIRST] window_sample;
  logic [LAST:FIRST] window_ovr;
  logic [LANES-1:0] window_any_ovr;

  tap_partial_t [DIFF_HALF:1] tap_high;
  tap_partial_t [DIFF_HALF:1] tap_low;
  diff_t [DIFF_HALF:1][LANES-1:0] diff_s7;
  tap_partial_t [DIFF_HALF:1][LANES-1:0] tap_high_s8;
  tap_partial_t [DIFF_HALF:1][LANES-1:0] tap_low_s8;
  tap_t [DIFF_HALF:1][LANES-1:0] tap_s9;
  tree_t [3:0][LANES-1:0] tree_s10;
  tree_t [1:0][LANES-1:0] tree_s11;
  tree_t [LANES-1:0] acc_s12;

  logic [LANES-1:0][SKEW_W-1:0] c_pending_value;
  logic [LANES-1:0][SKEW_W-1:0] c_active;
  logic [LANES-1:0] c_event_s12;
  logic [LANES-1:0] c_take;  // pending coefficient lands on the stage-12 beat
  logic [LANES-1:0][SKEW_W-1:0] c_use;
  skew_partial_t [LANES-1:0] c_high;
  skew_partial_t [LANES-1:0] c_low;
  scaled_d_t [LANES-1:0] scaled_d_s12;
  deriv_t [LANES-1:0] deriv_s12;
  logic [LANES-1:0] deriv_sat_s12;

  deriv_t [LANES-1:0] deriv_s13;
  deriv_t [LANES-1:0] deriv_s14;
  logic [LANES-1:0] deriv_sat_s13;
  logic [LANES-1:0] deriv_sat_s14;
  skew_partial_t [LANES-1:0] skew_high_s13;
  skew_partial_t [LANES-1:0] skew_low_s13;
  correction_t [LANES-1:0] correction_s14;
  out_t [LANES-1:0] out_s14;

  // VALID AND SIDEBAND
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_valid <= 1'b0;
      skewfir_egress_valid_s15 <= 1'b0;
      for (int stage = 6; stage <= 14; stage++) valid_s[stage] <= 1'b0;
    end else if (1'b1) begin
      previous_valid <= valid_s[6];
      skewfir_egress_valid_s15 <= valid_s[14];
      valid_s[6] <= front_skewfir_valid_s5;
      for (int stage = 7; stage <= 14; stage++) valid_s[stage] <= valid_s[stage-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skewfir_egress_side_s15 <= '0;
      for (int stage = 6; stage <= 14; stage++) side_s[stage] <= '0;
    end else begin
      if (valid_s[14]) skewfir_egress_side_s15 <= side_s[14];
      if (front_skewfir_valid_s5) side_s[6] <= front_skewfir_side_s5;
      for (int stage = 7; stage <= 14; stage++) begin
        if (valid_s[stage-1]) side_s[stage] <= side_s[stage-1];
      end
    end
  end

  // STAGE 6 AND SAMPLE DELAY
  // Stage 6 holds the current beat while the next one waits at stage 5.
  always_ff @(posedge clk) begin
    if (front_skewfir_valid_s5) begin
      sample_s[6]  <= front_skewfir_beat_s5.sample;
      own_ovr_s[6] <= front_skewfir_beat_s5.ovr;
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

  // PREVIOUS BEAT TAIL
  always_ff @(posedge clk) begin
    if (valid_s[6]) begin
      previous_sample <= sample_s[6][LANES-1:FIRST];
      previous_ovr <= own_ovr_s[6][LANES-1:FIRST];
    end
  end

  // The first beat after reset has no previous beat. Its tail reads as zero
  // with clear flags, so the first outputs do not depend on stale registers.
  always_comb begin
    for (int j = FIRST; j < LANES; j++) begin
      window_sample[j] = previous_valid ? previous_sample[j] : '0;
      window_ovr[j] = previous_valid && previous_ovr[j];
    end
    for (int j = 0; j < LANES; j++) begin
      window_sample[LANES+j] = sample_s[6][j];
      window_ovr[LANES+j] = own_ovr_s[6][j];
    end
    for (int j = 0; j < DIFF_HALF; j++) begin
      window_sample[2*LANES+j] = front_skewfir_beat_s5.sample[j];
      window_ovr[2*LANES+j] = front_skewfir_beat_s5.ovr[j];
    end
  end

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      window_any_ovr[k] = 1'b0;
      for (int j = LANES + k - DIFF_HALF; j <= LANES + k + DIFF_HALF; j++) begin
        window_any_ovr[k] = window_any_ovr[k] | window_ovr[j];
      end
    end
  end

  // STAGE 7: PRE-SUBTRACTION AND FLAG WINDOW
  always_ff @(posedge clk) begin
    if (valid_s[6]) begin
      window_ovr_s[7] <= window_any_ovr;
      for (int k = 0; k < LANES; k++) begin
        for (int i = 1; i <= DIFF_HALF; i++) begin
          diff_s7[i][k] <= DIFF_W'(window_sample[LANES+k+i]) - DIFF_W'(window_sample[LANES+k-i]);
        end
      end
    end
  end

  // STAGE 8: TAP PARTIAL PRODUCTS
  // Taps and skew coefficients are split into a signed high byte and an
  // unsigned low byte, so every multiply spreads over two stages.
  always_comb begin
    for (int i = 1; i <= DIFF_HALF; i++) begin
      tap_high[i] = TAP_PARTIAL_W'($signed(DIFF_TAP[i][DIFF_COEF_W-1:HALF_W]));
      tap_low[i]  = TAP_PARTIAL_W'(DIFF_TAP[i][HALF_W-1:0]);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s[7]) begin
      for (int i = 1; i <= DIFF_HALF; i++) begin
        for (int k = 0; k < LANES; k++) begin
          tap_high_s8[i][k] <= TAP_PARTIAL_W'(diff_s7[i][k]) * tap_high[i];
          tap_low_s8[i][k]  <= TAP_PARTIAL_W'(diff_s7[i][k]) * tap_low[i];
        end
      end
    end
  end

  // STAGE 9: TAP PRODUCTS
  always_ff @(posedge clk) begin
    if (valid_s[8]) begin
      for (int i = 1; i <= DIFF_HALF; i++) begin
        for (int k = 0; k < LANES; k++) begin
          tap_s9[i][k] <= (TAP_W'(tap_high_s8[i][k]) <<< HALF_W) + TAP_W'(tap_low_s8[i][k]);
        end
      end
    end
  end

  // STAGES 10 TO 12: ADDER TREE
  // The rounding constant takes the eighth input of the tree.
  always_ff @(posedge clk) begin
    if (valid_s[9]) begin
      for (int k = 0; k < LANES; k++) begin
        tree_s10[0][k] <= TREE_W'(tap_s9[1][k]) + TREE_W'(tap_s9[2][k]);
        tree_s10[1][k] <= TREE_W'(tap_s9[3][k]) + TREE_W'(tap_s9[4][k]);
        tree_s10[2][k] <= TREE_W'(tap_s9[5][k]) + TREE_W'(tap_s9[6][k]);
        tree_s10[3][k] <= TREE_W'(tap_s9[7][k]) + DIFF_ROUND;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s[10]) begin
      for (int k = 0; k < LANES; k++) begin
        tree_s11[0][k] <= tree_s10[0][k] + tree_s10[1][k];
        tree_s11[1][k] <= tree_s10[2][k] + tree_s10[3][k];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s[11]) begin
      for (int k = 0; k < LANES; k++) acc_s12[k] <= tree_s11[0][k] + tree_s11[1][k];
    end
  end

  // COEFFICIENT EVENTS
  // The lane events of the stage-12 beat are decoded a stage early, valid
  // included, to keep the sideband fanout out of the multiply stage.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_event_s12 <= '0;
    end else if (1'b1) begin
      c_event_s12 <= {LANES{valid_s[11]}} & ({LANES{side_s[11].upd_land}} | side_s[11].commit_mask);
    end
  end

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      c_take[k] = skewfir_trim_c_pending[k] && c_event_s12[k];
      c_use[k]  = c_take[k] ? c_pending_value[k] : c_active[k];
      c_high[k] = SKEW_PARTIAL_W'($signed(c_use[k][SKEW_W-1:SKEW_HALF_W]));
      c_low[k]  = SKEW_PARTIAL_W'(c_use[k][SKEW_HALF_W-1:0]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_pending_value <= '0;
      c_active <= '0;
      skewfir_trim_c_pending <= '0;
    end else begin
      for (int k = 0; k < LANES; k++) begin
        if (trim_skewfir_c_wr[k]) c_pending_value[k] <= trim_skewfir_c_val[k];
        if (trim_skewfir_c_wr[k] || c_take[k]) skewfir_trim_c_pending[k] <= trim_skewfir_c_wr[k];
        if (c_take[k]) c_active[k] <= c_pending_value[k];
      end
    end
  end

  // STAGE 13: DERIVATIVE SATURATION AND COEFFICIENT PARTIAL PRODUCTS
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      scaled_d_s12[k]  = SCALED_D_W'(acc_s12[k] >>> DIFF_SHIFT);
      deriv_sat_s12[k] = 1'b1;
      if (scaled_d_s12[k] > DERIV_MAX) deriv_s12[k] = DERIV_W'(DERIV_MAX);
      else if (scaled_d_s12[k] < DERIV_MIN) deriv_s12[k] = DERIV_W'(DERIV_MIN);
      else begin
        deriv_s12[k] = DERIV_W'(scaled_d_s12[k]);
        deriv_sat_s12[k] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s[12]) begin
      deriv_s13 <= deriv_s12;
      for (int k = 0; k < LANES; k++) begin
        deriv_sat_s13[k] <= deriv_sat_s12[k] && (c_use[k] != '0);
        skew_high_s13[k] <= SKEW_PARTIAL_W'(deriv_s12[k]) * c_high[k];
        skew_low_s13[k]  <= SKEW_PARTIAL_W'(deriv_s12[k]) * c_low[k];
      end
    end
  end

  // STAGE 14: CORRECTION
  always_ff @(posedge clk) begin
    if (valid_s[13]) begin
      deriv_s14 <= deriv_s13;
      deriv_sat_s14 <= deriv_sat_s13;
      for (int k = 0; k < LANES; k++) begin
        correction_s14[k] <= CORRECTION_W'(((SKEW_PRODUCT_W'(skew_high_s13[k]) <<< SKEW_HALF_W) +
                                             SKEW_PRODUCT_W'(skew_low_s13[k]) + SKEW_ROUND) >>>
                                           SKEW_SHIFT);
      end
    end
  end

  // STAGE 15: SUBTRACT, SATURATE AND FLAG
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      out_s14[k] = OUT_W'(sample_s[14][k]) - OUT_W'(correction_s14[k]);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s[14]) begin
      skewfir_egress_deriv_s15 <= deriv_s14;
      for (int k = 0; k < LANES; k++) begin
        if (out_s14[k] > SAMPLE_MAX || out_s14[k] < SAMPLE_MIN) begin
          skewfir_egress_beat_s15.sample[k] <= out_s14[k] > SAMPLE_MAX ?
              SAMPLE_W'(SAMPLE_MAX) : SAMPLE_W'(SAMPLE_MIN);
          skewfir_egress_beat_s15.ovr[k] <= 1'b1;
          skewfir_egress_own_ovr_s15[k] <= 1'b1;
        end else begin
          skewfir_egress_beat_s15.sample[k] <= SAMPLE_W'(out_s14[k]);
          skewfir_egress_beat_s15.ovr[k] <= window_ovr_s[14][k] || deriv_sat_s14[k];
          skewfir_egress_own_ovr_s15[k] <= own_ovr_s[14][k] || deriv_sat_s14[k];
        end
      end
    end
  end

endmodule
