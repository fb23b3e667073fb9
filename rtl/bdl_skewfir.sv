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

  // Per-stage valid and sideband
  logic [14:6] valid_s;
  bdl_side_t [14:6] side_s;
  logic [LANES-1:0] c_event_s12;

  // Lane samples for the windows of their neighbours
  sample_t [LANES-1:0] lane_sample_s6;
  logic [LANES-1:0] lane_ovr_s6;
  // Only lanes 9 to 15 of the previous beat reach a window.
  /* verilator lint_off UNUSEDSIGNAL */
  sample_t [LANES-1:0] lane_sample_s7;
  logic [LANES-1:0] lane_ovr_s7;
  /* verilator lint_on UNUSEDSIGNAL */

  sample_t [LANES-1:0][DIFF_HALF:1] next_sample_s6;
  logic [LANES-1:0][DIFF_HALF:1] next_ovr_s6;
  sample_t [LANES-1:0][DIFF_HALF:1] prior_sample_s6;
  logic [LANES-1:0][DIFF_HALF:1] prior_ovr_s6;

  // VALID AND SIDEBAND
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skewfir_egress_valid_s15 <= 1'b0;
      valid_s <= '0;
    end else begin
      skewfir_egress_valid_s15 <= valid_s[14];
      valid_s <= {valid_s[13:6], front_skewfir_valid_s5};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skewfir_egress_side_s15 <= '0;
      side_s <= '0;
    end else begin
      if (valid_s[14]) skewfir_egress_side_s15 <= side_s[14];
      if (front_skewfir_valid_s5) side_s[6] <= front_skewfir_side_s5;
      for (int stage = 7; stage <= 14; stage++) begin
        if (valid_s[stage-1]) side_s[stage] <= side_s[stage-1];
      end
    end
  end

  // COEFFICIENT EVENTS
  // The lane events of the stage-12 beat are decoded a stage early, valid
  // included, to keep the sideband fanout out of the multiply stage.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_event_s12 <= '0;
    end else begin
      c_event_s12 <= {LANES{valid_s[11]}} & ({LANES{side_s[11].upd_land}} | side_s[11].commit_mask);
    end
  end

  // WINDOWS
  // Lane k filters samples n-7 to n+7. Those past lane 15 come from the next
  // beat, still at stage 5, and those before lane 0 from the previous beat,
  // now at stage 7. The first beat after reset has no previous beat, so its
  // tail reads as zero with clear flags.
  for (genvar k = 0; k < LANES; k++) begin : g_window
    for (genvar i = 1; i <= DIFF_HALF; i++) begin : g_tap
      if (k + i < LANES) begin : g_next_here
        assign next_sample_s6[k][i] = lane_sample_s6[k+i];
        assign next_ovr_s6[k][i] = lane_ovr_s6[k+i];
      end else begin : g_next_beat
        assign next_sample_s6[k][i] = front_skewfir_beat_s5.sample[k+i-LANES];
        assign next_ovr_s6[k][i] = front_skewfir_beat_s5.ovr[k+i-LANES];
      end

      if (k >= i) begin : g_prior_here
        assign prior_sample_s6[k][i] = lane_sample_s6[k-i];
        assign prior_ovr_s6[k][i] = lane_ovr_s6[k-i];
      end else begin : g_prior_beat
        assign prior_sample_s6[k][i] = valid_s[7] ? lane_sample_s7[k-i+LANES] : '0;
        assign prior_ovr_s6[k][i] = valid_s[7] && lane_ovr_s7[k-i+LANES];
      end
    end
  end

  // LANES
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    bdl_skewfir_lane u_lane (
        .clk            (clk),
        .rst_n          (rst_n),
        .c_event_s12    (c_event_s12[lane]),
        .c_wr           (trim_skewfir_c_wr[lane]),
        .c_val          (trim_skewfir_c_val[lane]),
        .c_pending      (skewfir_trim_c_pending[lane]),
        .sample_s5      (front_skewfir_beat_s5.sample[lane]),
        .ovr_s5         (front_skewfir_beat_s5.ovr[lane]),
        .sample_s6      (lane_sample_s6[lane]),
        .ovr_s6         (lane_ovr_s6[lane]),
        .sample_s7      (lane_sample_s7[lane]),
        .ovr_s7         (lane_ovr_s7[lane]),
        .next_sample_s6 (next_sample_s6[lane]),
        .next_ovr_s6    (next_ovr_s6[lane]),
        .prior_sample_s6(prior_sample_s6[lane]),
        .prior_ovr_s6   (prior_ovr_s6[lane]),
        .sample_s15     (skewfir_egress_beat_s15.sample[lane]),
        .tuser_ovr_s15  (skewfir_egress_beat_s15.ovr[lane]),
        .own_ovr_s15    (skewfir_egress_own_ovr_s15[lane]),
        .deriv_s15      (skewfir_egress_deriv_s15[lane])
    );
  end

endmodule
