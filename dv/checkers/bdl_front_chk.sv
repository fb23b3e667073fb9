module bdl_front_chk
  import bdl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                  tb_front_valid_s1,
    input bdl_raw_beat_t                         tb_front_beat_s1,
    input bdl_side_t                             tb_front_side_s1,
    input logic          [LANES-1:0]             loop_front_ofs_wr,
    input logic          [LANES-1:0][ OFS_W-1:0] loop_front_ofs_val,
    input logic          [LANES-1:0]             loop_front_gain_wr,
    input logic          [LANES-1:0][GAIN_W-1:0] loop_front_gain_val,

    input logic                              front_skewfir_valid_s5,
    input bdl_beat_t                         front_skewfir_beat_s5,
    input bdl_side_t                         front_skewfir_side_s5,
    input logic      [LANES-1:0][ OFS_W-1:0] front_regs_ofs_active,
    input logic      [LANES-1:0][GAIN_W-1:0] front_regs_gain_active,
    input logic      [LANES-1:0]             front_loop_ofs_pending,
    input logic      [LANES-1:0]             front_loop_gain_pending,

    input logic      [LANES-1:0][ OFS_W-1:0] ofs_pending_value,
    input logic      [LANES-1:0][GAIN_W-1:0] gain_pending_value,
    input logic      [LANES-1:0]             ofs_take,
    input logic      [LANES-1:0]             gain_take,
    input logic      [LANES-1:0][ OFS_W-1:0] ofs_use,
    input logic      [LANES-1:0][GAIN_W-1:0] gain_use,
    input logic                              valid_s2,
    input logic                              valid_s3,
    input logic                              valid_s4,
    input bdl_side_t                         side_s2,
    input bdl_side_t                         side_s3,
    input bdl_side_t                         side_s4
);

  // Input beat and the coefficients it used, carried beside the pipeline
  typedef struct packed {
    logic valid;
    bdl_side_t side;
    logic [LANES-1:0] ovr;
    code_t [LANES-1:0] code;
    logic [LANES-1:0][OFS_W-1:0] ofs;
    logic [LANES-1:0][GAIN_W-1:0] gain;
  } shadow_t;

  shadow_t [5:2] shadow;
  logic [LANES-1:0] ofs_write_s2;  // written on the cycle before
  logic [LANES-1:0] gain_write_s2;
  logic [LANES-1:0] gain_write_s3;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // REFERENCE ARITHMETIC
  function automatic logic [SAMPLE_W:0] expected(input code_t code, input logic [OFS_W-1:0] ofs,
                                                 input logic [GAIN_W-1:0] gain);
    longint scaled;
    longint product;
    longint sum;
    scaled = 16 * longint'(code) - longint'($signed(ofs));
    product = scaled * longint'($signed(gain));
    sum = scaled + ((product + (longint'(1) <<< (GAIN_SHIFT - 1))) >>> GAIN_SHIFT);
    if (sum > 32767) return {1'b1, 16'sh7FFF};
    if (sum < -32768) return {1'b1, 16'sh8000};
    return {1'b0, SAMPLE_W'(sum)};
  endfunction

  // SHADOW PIPELINE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow <= '0;
      ofs_write_s2 <= '0;
      gain_write_s2 <= '0;
      gain_write_s3 <= '0;
    end else begin
      shadow[2].valid <= tb_front_valid_s1;
      shadow[2].side <= tb_front_side_s1;
      shadow[2].ovr <= tb_front_beat_s1.ovr;
      shadow[2].code <= tb_front_beat_s1.code;
      shadow[2].ofs <= ofs_use;
      shadow[3] <= shadow[2];
      shadow[3].gain <= gain_use;
      shadow[4] <= shadow[3];
      shadow[5] <= shadow[4];
      ofs_write_s2 <= loop_front_ofs_wr;
      gain_write_s2 <= loop_front_gain_wr;
      gain_write_s3 <= gain_write_s2;
    end
  end

  // VALID AND SIDEBAND
  a_valid_latency :
  assert property (front_skewfir_valid_s5 == shadow[5].valid);

  a_side_latency :
  assert property (front_skewfir_valid_s5 |-> front_skewfir_side_s5 == shadow[5].side);

  a_control_known :
  assert property (!$isunknown(
      {
        front_skewfir_valid_s5,
        valid_s2,
        valid_s3,
        valid_s4,
        front_skewfir_side_s5,
        side_s2,
        side_s3,
        side_s4,
        front_loop_ofs_pending,
        front_loop_gain_pending,
        front_regs_ofs_active,
        front_regs_gain_active,
        ofs_pending_value,
        gain_pending_value
      }
  ));

  for (genvar k = 0; k < LANES; k++) begin : g_lane

    // PENDING AND ACTIVE PROTOCOL
    a_ofs_write_while_pending :
    assert property (loop_front_ofs_wr[k] |-> !front_loop_ofs_pending[k]);

    a_gain_write_while_pending :
    assert property (loop_front_gain_wr[k] |-> !front_loop_gain_pending[k]);

    a_ofs_write_loads :
    assert property (loop_front_ofs_wr[k] |=>
        front_loop_ofs_pending[k] && ofs_pending_value[k] == $past(
        loop_front_ofs_val[k]
    ));

    a_gain_write_loads :
    assert property (loop_front_gain_wr[k] |=>
        front_loop_gain_pending[k] && gain_pending_value[k] == $past(
        loop_front_gain_val[k]
    ));

    a_ofs_event_uses_pending :
    assert property (tb_front_valid_s1 && front_loop_ofs_pending[k] &&
        (tb_front_side_s1.upd_land || tb_front_side_s1.commit_mask[k]) |->
        ofs_use[k] == ofs_pending_value[k]);

    a_gain_event_uses_pending :
    assert property (valid_s2 && front_loop_gain_pending[k] &&
        (side_s2.upd_land || side_s2.commit_mask[k]) |-> gain_use[k] == gain_pending_value[k]);

    a_ofs_take :
    assert property (ofs_take[k] |=>
        !front_loop_ofs_pending[k] && front_regs_ofs_active[k] == $past(
        ofs_pending_value[k]
    ));

    a_gain_take :
    assert property (gain_take[k] |=>
        !front_loop_gain_pending[k] && front_regs_gain_active[k] == $past(
        gain_pending_value[k]
    ));

    a_ofs_active_holds :
    assert property (!ofs_take[k] |=> $stable(front_regs_ofs_active[k]));

    a_gain_active_holds :
    assert property (!gain_take[k] |=> $stable(front_regs_gain_active[k]));

    a_ofs_pending_holds :
    assert property (front_loop_ofs_pending[k] && !ofs_take[k] |=> front_loop_ofs_pending[k]);

    a_gain_pending_holds :
    assert property (front_loop_gain_pending[k] && !gain_take[k] |=> front_loop_gain_pending[k]);

    // A value written less than two cycles before its event beat reached
    // stage 1 would land one beat early.
    a_ofs_write_lead :
    assert property (ofs_take[k] |-> !ofs_write_s2[k]);

    a_gain_write_lead :
    assert property (gain_take[k] |-> !gain_write_s2[k] && !gain_write_s3[k]);

    // ARITHMETIC, SATURATION AND FLAGS
    a_lane_result :
    assert property (front_skewfir_valid_s5 |->
        {front_skewfir_beat_s5.ovr[k], front_skewfir_beat_s5.sample[k]} ==
        (expected(
        shadow[5].code[k], shadow[5].ofs[k], shadow[5].gain[k]
    ) | {shadow[5].ovr[k], 16'h0000}));

    a_ovr_kept :
    assert property (front_skewfir_valid_s5 && shadow[5].ovr[k] |-> front_skewfir_beat_s5.ovr[k]);

    a_ovr_only_at_rail :
    assert property (front_skewfir_valid_s5 && front_skewfir_beat_s5.ovr[k] &&
        !shadow[5].ovr[k] |-> front_skewfir_beat_s5.sample[k] inside {16'sh7FFF, 16'sh8000});

    a_zero_passthrough :
    assert property (front_skewfir_valid_s5 && shadow[5].ofs[k] == '0 &&
        shadow[5].gain[k] == '0 |->
        front_skewfir_beat_s5.sample[k] == SAMPLE_W'(shadow[5].code[k]) <<< SAMPLE_FRAC_W &&
        front_skewfir_beat_s5.ovr[k] == shadow[5].ovr[k]);
  end

endmodule

bind bdl_front bdl_front_chk front_chk (.*);
