module bdl_loop_solver_chk
  import bdl_pkg::*;
  import bdl_solver_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                           eval_solver_start,
    input logic                           solver_busy,
    input logic                           loop_stats_sol_rd_en,
    input logic          [SOL_ADDR_W-1:0] loop_stats_sol_rd_addr,
    input logic                           solver_int_gain_wr,
    input logic                           solver_trim_cmd_valid,
    input bdl_skew_cmd_t                  solver_trim_cmd
);

  // A new window never completes while the last one is solved
  assert property (@(posedge clk) disable iff (!rst_n) eval_solver_start |-> !solver_busy)
  else $error("solver started while busy");

  assert property (@(posedge clk) disable iff (!rst_n)
                   loop_stats_sol_rd_en |-> loop_stats_sol_rd_addr < SOL_ADDR_W'(SOL_ADDRS))
  else $error("solver read outside the bank");

  assert property (@(posedge clk) disable iff (!rst_n)
                   (loop_stats_sol_rd_en || solver_int_gain_wr || solver_trim_cmd_valid) |-> solver_busy)
  else $error("solver output while idle");

  assert property (@(posedge clk) disable iff (!rst_n)
                   solver_trim_cmd_valid |-> solver_trim_cmd.load && !solver_trim_cmd.recentre)
  else $error("solver command without load");

endmodule

bind bdl_loop_solver bdl_loop_solver_chk u_bdl_loop_solver_chk (.*);
