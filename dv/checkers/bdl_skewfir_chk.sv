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

    input logic      [     14:6]             valid_s,
    input bdl_side_t [     14:6]             side_s,
    input logic                              previous_valid,
    input logic      [LANES-1:0][SKEW_W-1:0] c_pending_value,
    input logic      [LANES-1:0][SKEW_W-1:0] c_active,
    input logic      [LANES-1:0]             c_event_s12,
    input logic      [LANES-1:0]             c_take,
    input logic      [LANES-1:0][SKEW_W-1:0] c_use,
    input deriv_t    [LANES-1:0]             deriv_s13,
    input logic      [LANES-1:0]             deriv_sat_s13
);

  localparam int WRITE_LEAD = 12;  // stage 1 to stage 12, plus one cycle

  // Stage-5 beat and the coefficient it used, carried beside the pipeline
  typedef struct packed {
    logic valid;
    bdl_side_t side;
    bdl_beat_t beat;
    logic [LANES-1:0][SKEW_W-1:0] c;
    deriv_t [LANES-1:0] deriv;
    logic [LANES-1:0] deriv_sat;
  } shadow_t;

  shadow_t [15:6] shadow;
  logic [WRITE_LEAD-1:0][LANES-1:0] recent_write;
  logic [LANES-1:0] young_pending;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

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
      shadow[13].c <= c_use;
      shadow[14].deriv <= deriv_s13;
      shadow[14].deriv_sat <= deriv_sat_s13;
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
        previous_valid,
        c_pending_value,
        c_active,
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

    a_write_loads :
    assert property (trim_skewfir_c_wr[k] |=>
        skewfir_trim_c_pending[k] && c_pending_value[k] == $past(
        trim_skewfir_c_val[k]
    ));

    a_event_uses_pending :
    assert property (valid_s[12] && skewfir_trim_c_pending[k] &&
        (side_s[12].upd_land || side_s[12].commit_mask[k]) |-> c_use[k] == c_pending_value[k]);

    a_take :
    assert property (c_take[k] |=> !skewfir_trim_c_pending[k] && c_active[k] == $past(
        c_pending_value[k]
    ));

    a_active_holds :
    assert property (!c_take[k] |=> $stable(c_active[k]));

    a_pending_holds :
    assert property (skewfir_trim_c_pending[k] && !c_take[k] |=> skewfir_trim_c_pending[k]);

    // A value written less than two cycles before its event beat reached
    // stage 1 would land on an earlier beat than the writer meant.
    a_write_lead :
    assert property (c_take[k] |-> !young_pending[k]);

    // SATURATION AND FLAGS
    a_front_flag_kept :
    assert property (skewfir_egress_valid_s15 && shadow[15].beat.ovr[k] |->
        skewfir_egress_own_ovr_s15[k]);

    a_own_flag_cause :
    assert property (skewfir_egress_valid_s15 && skewfir_egress_own_ovr_s15[k] &&
        !shadow[15].beat.ovr[k] && !shadow[15].deriv_sat[k] |->
        skewfir_egress_beat_s15.sample[k] inside {16'sh7FFF, 16'sh8000});

    a_deriv_sat_at_rail :
    assert property (valid_s[13] && deriv_sat_s13[k] |->
        deriv_s13[k] inside {18'sh1FFFF, 18'sh20000});

    a_deriv_sat_needs_coefficient :
    assert property (valid_s[13] && deriv_sat_s13[k] |-> shadow[13].c[k] != '0);

    a_deriv_out :
    assert property (skewfir_egress_valid_s15 |-> skewfir_egress_deriv_s15[k] == shadow[15].deriv[k]);

    a_zero_passthrough :
    assert property (skewfir_egress_valid_s15 && shadow[15].c[k] == '0 |->
        skewfir_egress_beat_s15.sample[k] == shadow[15].beat.sample[k] &&
        skewfir_egress_own_ovr_s15[k] == shadow[15].beat.ovr[k]);
  end

endmodule

bind bdl_skewfir bdl_skewfir_chk skewfir_chk (.*);
