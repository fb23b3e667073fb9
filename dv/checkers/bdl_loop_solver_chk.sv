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
    input logic          [     ACC_W-1:0] stats_loop_sol_rd_data,
    input logic                           stats_loop_sol_valid,
    input logic                           solver_int_gain_wr,
    input logic                           solver_gain_advanced,
    input logic                           solver_skew_advanced,
    input logic                           solver_int_limit,
    input logic                           solver_trim_cmd_valid,
    input bdl_skew_cmd_t                  solver_trim_cmd,

    input logic                         signs_ready,
    input logic                         run_cancel,
    input logic        [SOL_PATTERNS:1] loop_regs_fallback,
    input logic signed [     ACC_W-1:0] moment_average    [4*SOL_PATTERNS]
);

  // BANK WORDS
  // The engines take N as 32 bits unsigned and the Nyquist sums as 48 bits
  // signed, which the statistics of any window of up to 2^24 beats keep.
  logic returned;
  logic [SOL_ADDR_W-1:0] returned_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      returned <= 1'b0;
    end else begin
      returned <= loop_stats_sol_rd_en;
    end
  end

  always_ff @(posedge clk) begin
    if (loop_stats_sol_rd_en) returned_addr <= loop_stats_sol_rd_addr;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   returned && stats_loop_sol_valid && returned_addr == SOL_ADDR_W'(SOL_ADDR_COUNT)
                   |-> stats_loop_sol_rd_data[ACC_W-1:32] == '0)
  else $error("instant count past 32 bits");

  assert property (@(posedge clk) disable iff (!rst_n)
                   returned && stats_loop_sol_valid && returned_addr >= SOL_ADDR_W'(SOL_ADDR_ALT_B) &&
                   returned_addr <= SOL_ADDR_W'(SOL_ADDR_ALT_U)
                   |-> stats_loop_sol_rd_data[ACC_W-1:47] == '0 || stats_loop_sol_rd_data[ACC_W-1:47] == '1)
  else $error("Nyquist sum past 48 bits");

  // HANDSHAKE
  assert property (@(posedge clk) disable iff (!rst_n) eval_solver_start |-> !solver_busy)
  else $error("solver started while busy");

  assert property (@(posedge clk) disable iff (!rst_n)
                   loop_stats_sol_rd_en |-> loop_stats_sol_rd_addr < SOL_ADDR_W'(SOL_ADDRS))
  else $error("solver read outside the bank");

  assert property (@(posedge clk) disable iff (!rst_n)
                   (loop_stats_sol_rd_en || solver_int_gain_wr || solver_trim_cmd_valid ||
                    solver_gain_advanced || solver_skew_advanced || solver_int_limit) |-> solver_busy)
  else $error("solver output while idle");

  assert property (@(posedge clk) disable iff (!rst_n) solver_gain_advanced == solver_int_gain_wr)
  else $error("gain gear advanced without a write, or the other way round");

  // TRIM LOADS
  // Every load set is sixteen commands on consecutive cycles, lane 0 first.
  logic [LANE_W-1:0] next_lane;
  logic loading;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_lane <= '0;
      loading   <= 1'b0;
    end else if (solver_trim_cmd_valid) begin
      next_lane <= solver_trim_cmd.lane + 1'b1;
      loading   <= solver_trim_cmd.lane != LANE_W'(LANES - 1);
    end else begin
      loading <= 1'b0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   solver_trim_cmd_valid |-> solver_trim_cmd.load && !solver_trim_cmd.recentre)
  else $error("solver command without load");

  assert property (@(posedge clk) disable iff (!rst_n)
                   solver_trim_cmd_valid |-> solver_trim_cmd.lane == (loading ? next_lane : '0))
  else $error("solver loads out of lane order");

  assert property (@(posedge clk) disable iff (!rst_n) loading |-> solver_trim_cmd_valid)
  else $error("solver load set interrupted");

  logic last_load;

  assign last_load = solver_trim_cmd_valid && solver_trim_cmd.lane == LANE_W'(LANES - 1);

  assert property (@(posedge clk) disable iff (!rst_n) solver_skew_advanced |-> last_load)
  else $error("skew gear advanced without a load set");

  // BAND TEST
  // The average holds the solve's own moments from the commit until the
  // fallback bits are written. Each averaged P0 is taken as 56 bits unsigned.
  localparam int P0_TOTAL_W = ACC_W + 3;

  logic [P0_TOTAL_W-1:0] p0_total;
  logic [SOL_PATTERNS:1] band_short;

  always_comb begin
    p0_total = '0;
    for (int m = 1; m <= SOL_PATTERNS; m++) begin
      p0_total += P0_TOTAL_W'(unsigned'(moment_average[4*(m-1)]));
    end
    for (int m = 1; m <= SOL_PATTERNS; m++) begin
      band_short[m] = P0_TOTAL_W'(unsigned'(moment_average[4*(m-1)])) < (p0_total >> 7);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   signs_ready && !run_cancel && band_short != '0 |=> loop_regs_fallback == '1)
  else $error("a pattern solved while a band was empty");

endmodule

bind bdl_loop_solver bdl_loop_solver_chk u_bdl_loop_solver_chk (
    .*,
    .moment_average(u_moments.average)
);
