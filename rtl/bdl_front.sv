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

  logic valid_s2;
  logic valid_s3;
  logic valid_s4;
  bdl_side_t side_s2;
  bdl_side_t side_s3;
  bdl_side_t side_s4;
  logic [LANES-1:0] ofs_event_s1;
  logic [LANES-1:0] gain_event_s2;

  // VALID AND SIDEBAND
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      front_skewfir_valid_s5 <= 1'b0;
    end else begin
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

  // COEFFICIENT EVENTS
  // Offsets land with the stage-1 beat and gains with the stage-2 beat.
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      ofs_event_s1[k] = tb_front_valid_s1 &&
          (tb_front_side_s1.upd_land || tb_front_side_s1.commit_mask[k]);
      gain_event_s2[k] = valid_s2 && (side_s2.upd_land || side_s2.commit_mask[k]);
    end
  end

  // LANES
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    bdl_front_lane u_lane (
        .clk          (clk),
        .rst_n        (rst_n),
        .ofs_event_s1 (ofs_event_s1[lane]),
        .gain_event_s2(gain_event_s2[lane]),
        .code_s1      (tb_front_beat_s1.code[lane]),
        .ovr_s1       (tb_front_beat_s1.ovr[lane]),
        .ofs_wr       (loop_front_ofs_wr[lane]),
        .ofs_val      (loop_front_ofs_val[lane]),
        .gain_wr      (loop_front_gain_wr[lane]),
        .gain_val     (loop_front_gain_val[lane]),
        .sample_s5    (front_skewfir_beat_s5.sample[lane]),
        .ovr_s5       (front_skewfir_beat_s5.ovr[lane]),
        .ofs_active   (front_regs_ofs_active[lane]),
        .gain_active  (front_regs_gain_active[lane]),
        .ofs_pending  (front_loop_ofs_pending[lane]),
        .gain_pending (front_loop_gain_pending[lane])
    );
  end

endmodule
