// Output register stage, TUSER assembly and statistics tap.
module bdl_egress
  import bdl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  skewfir_egress_valid,
    input bdl_beat_t             skewfir_egress_beat,
    input logic      [LANES-1:0] skewfir_egress_own_ovr,
    input bdl_side_t             skewfir_egress_side,
    input deriv_t    [LANES-1:0] skewfir_egress_deriv,

    output logic                      m_axis_tvalid,
    output logic [LANES*SAMPLE_W-1:0] m_axis_tdata,
    output logic [       TUSER_W-1:0] m_axis_tuser,

    output logic                  egress_stats_valid,
    output bdl_beat_t             egress_stats_beat,
    output bdl_side_t             egress_stats_side,
    output deriv_t    [LANES-1:0] egress_stats_deriv
);

  logic valid_q;
  bdl_side_t side_q;
  logic [LANES-1:0] tuser_ovr_q;
  logic [LANES-1:0] own_ovr_q;
  sample_t [LANES-1:0] sample_q;
  deriv_t [LANES-1:0] deriv_q;

  // CONTROL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      side_q <= '0;
      tuser_ovr_q <= '0;
      own_ovr_q <= '0;
    end else begin
      valid_q <= skewfir_egress_valid;
      side_q <= skewfir_egress_valid ? skewfir_egress_side : '0;
      tuser_ovr_q <= skewfir_egress_valid ? skewfir_egress_beat.ovr : '0;
      own_ovr_q <= skewfir_egress_valid ? skewfir_egress_own_ovr : '0;
    end
  end

  // DATA
  always_ff @(posedge clk) begin
    if (skewfir_egress_valid) begin
      sample_q <= skewfir_egress_beat.sample;
      deriv_q  <= skewfir_egress_deriv;
    end
  end

  // AXI4-STREAM
  assign m_axis_tvalid = valid_q;
  assign m_axis_tdata  = valid_q ? sample_q : '0;

  always_comb begin
    m_axis_tuser = '0;
    m_axis_tuser[TUSER_OVR+:LANES] = tuser_ovr_q;
    m_axis_tuser[TUSER_MARKER] = side_q.marker;
    m_axis_tuser[TUSER_REALIGN] = side_q.realign;
    m_axis_tuser[TUSER_UPDATE] = side_q.upd_land;
    m_axis_tuser[TUSER_COMMIT] = |side_q.commit_mask;
    m_axis_tuser[TUSER_WIN_START] = side_q.win_start;
  end

  // STATISTICS TAP
  assign egress_stats_valid = valid_q;
  assign egress_stats_beat.sample = sample_q;
  assign egress_stats_beat.ovr = own_ovr_q;
  assign egress_stats_side = side_q;
  assign egress_stats_deriv = deriv_q;

endmodule
