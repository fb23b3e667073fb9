module bdl_stats_sol_sums_chk
  import bdl_pkg::*;
  import bdl_solver_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              parts_sums_valid,
    input logic [LANE_W-1:0] parts_sums_phase,
    input logic              instant_s0,
    input logic [       6:0] instant_index,
    input logic              start_s0,
    input logic              last_s0
);

  // The moment ring counts cycles, so the beats must come without a gap.
  a_parts_no_stall :
  assert property (@(posedge clk) disable iff (!rst_n) parts_sums_valid |=> parts_sums_valid);

  // The parts engine's phase and the instant count must agree on every instant.
  a_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      instant_s0 |-> parts_sums_phase == instant_index[LANE_W-1:0]);

  c_window_start :
  cover property (@(posedge clk) start_s0);

  c_window_last :
  cover property (@(posedge clk) last_s0);

endmodule

bind bdl_stats_sol_sums bdl_stats_sol_sums_chk u_bdl_stats_sol_sums_chk (.*);
