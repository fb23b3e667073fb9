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

    input logic                  valid_s2,
    input logic                  valid_s3,
    input logic                  valid_s4,
    input bdl_side_t             side_s2,
    input bdl_side_t             side_s3,
    input bdl_side_t             side_s4,
    input logic      [LANES-1:0] ofs_event_s1,
    input logic      [LANES-1:0] gain_event_s2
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

  // Coefficient protocol as seen from the ports
  logic [LANES-1:0] model_ofs_pending;
  logic [LANES-1:0] model_gain_pending;
  logic [LANES-1:0][OFS_W-1:0] model_ofs_value;
  logic [LANES-1:0][GAIN_W-1:0] model_gain_value;
  logic [LANES-1:0][OFS_W-1:0] model_ofs_active;
  logic [LANES-1:0][GAIN_W-1:0] model_gain_active;
  logic [LANES-1:0] model_ofs_take;
  logic [LANES-1:0] model_gain_take;
  logic [LANES-1:0][OFS_W-1:0] model_ofs_use;
  logic [LANES-1:0][GAIN_W-1:0] model_gain_use;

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

  // REFERENCE COEFFICIENTS
  // Offsets land with the stage-1 beat and gains with the stage-2 beat.
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      model_ofs_take[k] = model_ofs_pending[k] && tb_front_valid_s1 &&
          (tb_front_side_s1.upd_land || tb_front_side_s1.commit_mask[k]);
      model_gain_take[k] = model_gain_pending[k] && shadow[2].valid &&
          (shadow[2].side.upd_land || shadow[2].side.commit_mask[k]);
      model_ofs_use[k] = model_ofs_take[k] ? model_ofs_value[k] : model_ofs_active[k];
      model_gain_use[k] = model_gain_take[k] ? model_gain_value[k] : model_gain_active[k];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_ofs_pending <= '0;
      model_gain_pending <= '0;
      model_ofs_value <= '0;
      model_gain_value <= '0;
      model_ofs_active <= '0;
      model_gain_active <= '0;
    end else begin
      for (int k = 0; k < LANES; k++) begin
        if (loop_front_ofs_wr[k]) model_ofs_value[k] <= loop_front_ofs_val[k];
        if (loop_front_gain_wr[k]) model_gain_value[k] <= loop_front_gain_val[k];
        if (loop_front_ofs_wr[k] || model_ofs_take[k]) begin
          model_ofs_pending[k] <= loop_front_ofs_wr[k];
        end
        if (loop_front_gain_wr[k] || model_gain_take[k]) begin
          model_gain_pending[k] <= loop_front_gain_wr[k];
        end
        if (model_ofs_take[k]) model_ofs_active[k] <= model_ofs_value[k];
        if (model_gain_take[k]) model_gain_active[k] <= model_gain_value[k];
      end
    end
  end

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
      shadow[2].ofs <= model_ofs_use;
      shadow[3] <= shadow[2];
      shadow[3].gain <= model_gain_use;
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
        ofs_event_s1,
        gain_event_s2,
        front_loop_ofs_pending,
        front_loop_gain_pending,
        front_regs_ofs_active,
        front_regs_gain_active
      }
  ));

  for (genvar k = 0; k < LANES; k++) begin : g_lane

    // PENDING AND ACTIVE PROTOCOL
    a_ofs_write_while_pending :
    assert property (loop_front_ofs_wr[k] |-> !front_loop_ofs_pending[k]);

    a_gain_write_while_pending :
    assert property (loop_front_gain_wr[k] |-> !front_loop_gain_pending[k]);

    a_ofs_pending :
    assert property (front_loop_ofs_pending[k] == model_ofs_pending[k]);

    a_gain_pending :
    assert property (front_loop_gain_pending[k] == model_gain_pending[k]);

    a_ofs_active :
    assert property (front_regs_ofs_active[k] == model_ofs_active[k]);

    a_gain_active :
    assert property (front_regs_gain_active[k] == model_gain_active[k]);

    // A value written less than two cycles before its event beat reached
    // stage 1 would land one beat early.
    a_ofs_write_lead :
    assert property (model_ofs_take[k] |-> !ofs_write_s2[k]);

    a_gain_write_lead :
    assert property (model_gain_take[k] |-> !gain_write_s2[k] && !gain_write_s3[k]);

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
