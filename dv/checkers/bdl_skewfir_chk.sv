module bdl_skewfir_chk
  import bdl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                              front_skewfir_valid_s5,
    input bdl_beat_t                         front_skewfir_beat_s5,
    input bdl_side_t                         front_skewfir_side_s5,
    input logic      [LANES-1:0]             trim_skewfir_c_wr,
    input logic      [LANES-1:0][SKEW_W-1:0] trim_skewfir_c_val,

    input logic                  skewfir_egress_valid_s15,
    input bdl_beat_t             skewfir_egress_beat_s15,
    input logic      [LANES-1:0] skewfir_egress_own_ovr_s15,
    input bdl_side_t             skewfir_egress_side_s15,
    input deriv_t    [LANES-1:0] skewfir_egress_deriv_s15,
    input logic      [LANES-1:0] skewfir_trim_c_pending,

    input logic      [     14:6] valid_s,
    input bdl_side_t [     14:6] side_s,
    input logic      [LANES-1:0] c_event_s12
);

  localparam int WRITE_LEAD = 12;  // stage 1 to stage 12, plus one cycle
  localparam int FIRST = LANES - DIFF_HALF;
  localparam int LAST = 2 * LANES + DIFF_HALF - 1;
  localparam longint DERIV_MAX = (longint'(1) <<< (DERIV_W - 1)) - 1;
  localparam longint SAMPLE_MAX = (longint'(1) <<< (SAMPLE_W - 1)) - 1;

  // Stage-5 beat with its reference derivative and coefficient, carried
  // beside the pipeline
  typedef struct packed {
    logic valid;
    bdl_side_t side;
    bdl_beat_t beat;
    logic [LANES-1:0] window_ovr;
    deriv_t [LANES-1:0] deriv;
    logic [LANES-1:0] deriv_clamp;
    logic [LANES-1:0][SKEW_W-1:0] c;
  } shadow_t;

  shadow_t [15:6] shadow;
  logic [WRITE_LEAD-1:0][LANES-1:0] recent_write;
  logic [LANES-1:0] young_pending;

  // Coefficient protocol as seen from the ports
  logic [LANES-1:0] model_pending;
  logic [LANES-1:0][SKEW_W-1:0] model_pending_value;
  logic [LANES-1:0][SKEW_W-1:0] model_active;
  logic [LANES-1:0] model_take;
  logic [LANES-1:0][SKEW_W-1:0] model_use;

  // Reference results of the stage-6 beat and of the stage-15 beat
  deriv_t [LANES-1:0] expected_deriv;
  logic [LANES-1:0] expected_deriv_clamp;
  logic [LANES-1:0] expected_window_ovr;
  sample_t [LANES-1:0] expected_sample;
  logic [LANES-1:0] expected_own_ovr;
  logic [LANES-1:0] expected_tuser_ovr;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // REFERENCE DIFFERENTIATOR
  // Window of samples n-7 to n+7 around lane 0 to 15 of the stage-6 beat. A
  // beat with no previous beat sees zeros with clear flags.
  always_comb begin
    longint window_sample[LAST:FIRST];
    logic   window_flag  [LAST:FIRST];
    longint sum;
    longint scaled;
    for (int j = FIRST; j <= LAST; j++) begin
      if (j < LANES) begin
        window_sample[j] = shadow[7].valid ? longint'($signed(shadow[7].beat.sample[j])) : 0;
        window_flag[j]   = shadow[7].valid && shadow[7].beat.ovr[j];
      end else if (j < 2 * LANES) begin
        window_sample[j] = longint'($signed(shadow[6].beat.sample[j-LANES]));
        window_flag[j]   = shadow[6].beat.ovr[j-LANES];
      end else begin
        window_sample[j] = longint'($signed(front_skewfir_beat_s5.sample[j-2*LANES]));
        window_flag[j]   = front_skewfir_beat_s5.ovr[j-2*LANES];
      end
    end
    for (int k = 0; k < LANES; k++) begin
      sum = 0;
      expected_window_ovr[k] = 1'b0;
      for (int i = 1; i <= DIFF_HALF; i++) begin
        sum += longint'(DIFF_TAP[i]) * (window_sample[LANES+k+i] - window_sample[LANES+k-i]);
      end
      for (int j = LANES + k - DIFF_HALF; j <= LANES + k + DIFF_HALF; j++) begin
        expected_window_ovr[k] |= window_flag[j];
      end
      scaled = (sum + (longint'(1) <<< (DIFF_SHIFT - 1))) >>> DIFF_SHIFT;
      expected_deriv_clamp[k] = scaled > DERIV_MAX || scaled < -DERIV_MAX - 1;
      if (scaled > DERIV_MAX) scaled = DERIV_MAX;
      if (scaled < -DERIV_MAX - 1) scaled = -DERIV_MAX - 1;
      expected_deriv[k] = DERIV_W'(scaled);
    end
  end

  // REFERENCE COEFFICIENTS
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      model_take[k] = model_pending[k] && shadow[12].valid &&
          (shadow[12].side.upd_land || shadow[12].side.commit_mask[k]);
      model_use[k] = model_take[k] ? model_pending_value[k] : model_active[k];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_pending <= '0;
      model_pending_value <= '0;
      model_active <= '0;
    end else begin
      for (int k = 0; k < LANES; k++) begin
        if (trim_skewfir_c_wr[k]) model_pending_value[k] <= trim_skewfir_c_val[k];
        if (trim_skewfir_c_wr[k] || model_take[k]) model_pending[k] <= trim_skewfir_c_wr[k];
        if (model_take[k]) model_active[k] <= model_pending_value[k];
      end
    end
  end

  // REFERENCE CORRECTION
  always_comb begin
    longint correction;
    longint out;
    logic   out_clamp;
    logic   deriv_flag;
    for (int k = 0; k < LANES; k++) begin
      correction = (longint'($signed(shadow[15].c[k])) * longint'($signed(shadow[15].deriv[k])) +
                    (longint'(1) <<< (SKEW_SHIFT - 1))) >>> SKEW_SHIFT;
      out = longint'($signed(shadow[15].beat.sample[k])) - correction;
      out_clamp = out > SAMPLE_MAX || out < -SAMPLE_MAX - 1;
      if (out > SAMPLE_MAX) out = SAMPLE_MAX;
      if (out < -SAMPLE_MAX - 1) out = -SAMPLE_MAX - 1;
      deriv_flag = shadow[15].deriv_clamp[k] && shadow[15].c[k] != '0;
      expected_sample[k] = SAMPLE_W'(out);
      expected_own_ovr[k] = shadow[15].beat.ovr[k] || out_clamp || deriv_flag;
      expected_tuser_ovr[k] = shadow[15].window_ovr[k] || out_clamp || deriv_flag;
    end
  end

  // SHADOW PIPELINE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 6; stage <= 15; stage++) shadow[stage] <= '0;
      recent_write <= '0;
    end else begin
      shadow[6].valid <= front_skewfir_valid_s5;
      shadow[6].side  <= front_skewfir_side_s5;
      shadow[6].beat  <= front_skewfir_beat_s5;
      for (int stage = 7; stage <= 15; stage++) shadow[stage] <= shadow[stage-1];
      shadow[7].window_ovr <= expected_window_ovr;
      shadow[7].deriv <= expected_deriv;
      shadow[7].deriv_clamp <= expected_deriv_clamp;
      shadow[13].c <= model_use;
      recent_write <= {recent_write[WRITE_LEAD-2:0], trim_skewfir_c_wr};
    end
  end

  always_comb begin
    young_pending = '0;
    for (int i = 0; i < WRITE_LEAD; i++) young_pending |= recent_write[i];
  end

  // VALID AND SIDEBAND
  a_valid_latency :
  assert property (skewfir_egress_valid_s15 == shadow[15].valid);

  a_side_latency :
  assert property (skewfir_egress_valid_s15 |-> skewfir_egress_side_s15 == shadow[15].side);

  a_control_known :
  assert property (!$isunknown(
      {
        skewfir_egress_valid_s15,
        skewfir_egress_side_s15,
        skewfir_trim_c_pending,
        c_event_s12,
        valid_s,
        side_s
      }
  ));

  a_own_within_tuser :
  assert property (skewfir_egress_valid_s15 |->
      (skewfir_egress_own_ovr_s15 & ~skewfir_egress_beat_s15.ovr) == '0);

  for (genvar k = 0; k < LANES; k++) begin : g_lane

    // PENDING AND ACTIVE PROTOCOL
    a_write_while_pending :
    assert property (trim_skewfir_c_wr[k] |-> !skewfir_trim_c_pending[k]);

    a_pending :
    assert property (skewfir_trim_c_pending[k] == model_pending[k]);

    // A value written less than two cycles before its event beat reached
    // stage 1 would land on an earlier beat than the writer meant.
    a_write_lead :
    assert property (model_take[k] |-> !young_pending[k]);

    // ARITHMETIC, SATURATION AND FLAGS
    a_deriv :
    assert property (skewfir_egress_valid_s15 |-> skewfir_egress_deriv_s15[k] == shadow[15].deriv[k]);

    a_sample :
    assert property (skewfir_egress_valid_s15 |->
        skewfir_egress_beat_s15.sample[k] == expected_sample[k]);

    a_own_flag :
    assert property (skewfir_egress_valid_s15 |->
        skewfir_egress_own_ovr_s15[k] == expected_own_ovr[k]);

    a_tuser_flag :
    assert property (skewfir_egress_valid_s15 |->
        skewfir_egress_beat_s15.ovr[k] == expected_tuser_ovr[k]);

    a_zero_passthrough :
    assert property (skewfir_egress_valid_s15 && shadow[15].c[k] == '0 |->
        skewfir_egress_beat_s15.sample[k] == shadow[15].beat.sample[k] &&
        skewfir_egress_own_ovr_s15[k] == shadow[15].beat.ovr[k]);
  end

endmodule

bind bdl_skewfir bdl_skewfir_chk skewfir_chk (.*);
