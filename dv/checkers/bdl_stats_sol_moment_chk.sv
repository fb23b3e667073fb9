module bdl_stats_sol_moment_chk (
    input logic clk,
    input logic rst_n,
    input logic capture_s0,
    input logic capture_full,
    input logic load,
    input logic sweep_active,
    input logic [2:0] sweep_index
);

  // Moment instants come one in every eight instant beats, and a sweep takes
  // eight cycles, so a captured instant is always loaded before the next.
  a_capture_free :
  assert property (@(posedge clk) disable iff (!rst_n) capture_s0 |-> !capture_full || load);

  a_load_between_sweeps :
  assert property (@(posedge clk) disable iff (!rst_n)
      load |-> !sweep_active || sweep_index == 3'd7);

endmodule

bind bdl_stats_sol_moment bdl_stats_sol_moment_chk u_bdl_stats_sol_moment_chk (.*);
