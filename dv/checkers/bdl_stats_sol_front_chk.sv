module bdl_stats_sol_front_chk
  import bdl_pkg::*;
  import bdl_solver_pkg::*;
#(
    parameter bit TRIM_ONLY = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic egress_stats_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input bdl_side_t egress_stats_side,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic [LANES-1:0] trim_skewfir_c_wr,
    input logic [LANES-1:0] skewfir_trim_c_pending,

    input logic        front_parts_valid,
    input sol_window_t front_parts_window
);

  localparam int LATENCY = TRIM_ONLY ? 17 : 9;
  localparam int START_SPACING = 9;  // trim-only held values reach stage 9
  localparam int COUNT_W = $clog2(START_SPACING + 1);

  logic [LATENCY:1] valid_shadow;
  sol_window_t [LATENCY:1] window_shadow;
  logic [COUNT_W-1:0] since_start;  // beats since the last window start, saturating
  logic seen_start;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // SHADOW PIPELINE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_shadow <= '0;
      window_shadow <= '0;
      since_start <= '0;
      seen_start <= 1'b0;
    end else begin
      valid_shadow <= {valid_shadow[LATENCY-1:1], egress_stats_valid};
      window_shadow[1].win_start <= egress_stats_side.win_start;
      window_shadow[1].win_last <= egress_stats_side.win_last;
      window_shadow[1].win_abort <= egress_stats_side.win_abort;
      for (int stage = 2; stage <= LATENCY; stage++) window_shadow[stage] <= window_shadow[stage-1];
      if (egress_stats_valid && egress_stats_side.win_start) begin
        since_start <= COUNT_W'(1);
        seen_start  <= 1'b1;
      end else if (egress_stats_valid && since_start < COUNT_W'(START_SPACING)) begin
        since_start <= since_start + COUNT_W'(1);
      end
    end
  end

  // VALID AND WINDOW FLAGS
  a_valid_latency :
  assert property (front_parts_valid == valid_shadow[LATENCY]);

  a_window_latency :
  assert property (front_parts_valid |-> front_parts_window == window_shadow[LATENCY]);

  a_control_known :
  assert property (!$isunknown({front_parts_valid, front_parts_window, skewfir_trim_c_pending}));

  if (TRIM_ONLY) begin : g_trim_only
    // HELD VALUES AND COEFFICIENTS
    // One register carries the held values from the tap to stage 9, so two
    // window starts must be that far apart.
    a_start_spacing :
    assert property (egress_stats_valid && egress_stats_side.win_start && seen_start |->
        since_start >= COUNT_W'(START_SPACING));

    for (genvar k = 0; k < LANES; k++) begin : g_lane
      a_write_while_pending :
      assert property (trim_skewfir_c_wr[k] |-> !skewfir_trim_c_pending[k]);
    end
  end else begin : g_corrector
    /* verilator lint_off UNUSEDSIGNAL */
    logic [LANES-1:0] unused_write;
    logic unused_start;
    assign unused_write = trim_skewfir_c_wr;
    assign unused_start = seen_start ^ (|since_start);
    /* verilator lint_on UNUSEDSIGNAL */

    a_no_pending :
    assert property (skewfir_trim_c_pending == '0);
  end

endmodule

bind bdl_stats_sol_front bdl_stats_sol_front_chk #(
    .TRIM_ONLY(TRIM_ONLY)
) u_bdl_stats_sol_front_chk (.*);
