// Out-of-band solver statistics: statistics path, lane parts of G and the window sums.
module bdl_stats_sol
  import bdl_pkg::*;
  import bdl_solver_pkg::*;
#(
    parameter bit TRIM_ONLY = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic                  egress_stats_valid,
    input bdl_beat_t             egress_stats_beat,
    input bdl_side_t             egress_stats_side,
    input deriv_t    [LANES-1:0] egress_stats_deriv,

    input  logic [LANES-1:0]             trim_skewfir_c_wr,
    input  logic [LANES-1:0][SKEW_W-1:0] trim_skewfir_c_val,
    output logic [LANES-1:0]             skewfir_trim_c_pending,

    input logic [     LANES-1:0][SOL_HELD_W-1:0] loop_stats_held_gain,
    input logic [     LANES-1:0][SOL_HELD_W-1:0] loop_stats_held_skew,
    input logic [WIN_LOG2_W-1:0]                 regs_stats_win_log2,

    input  logic                  loop_stats_sol_rd_en,
    input  logic [SOL_ADDR_W-1:0] loop_stats_sol_rd_addr,
    output logic [     ACC_W-1:0] stats_loop_sol_rd_data,
    output logic                  stats_loop_sol_valid,
    output logic [           1:0] stats_loop_sol_sat,

    output logic                              sol_swap,
    output logic [            1:0]            sol_swap_sat,
    output logic [      LANES-1:0][ACC_W-1:0] sol_bank_b,
    output logic [      LANES-1:0][ACC_W-1:0] sol_bank_c,
    output logic [GUARD_SUM_W-1:0]            stats_loop_sol_b_sum
);

  // STATISTICS PATH
  logic front_parts_valid;
  sample_t [LANES-1:0] front_parts_y;
  deriv_t [LANES-1:0] front_parts_d;
  sol_window_t front_parts_window;

  bdl_stats_sol_front #(
      .TRIM_ONLY(TRIM_ONLY)
  ) u_front (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .egress_stats_valid    (egress_stats_valid),
      .egress_stats_beat     (egress_stats_beat),
      .egress_stats_side     (egress_stats_side),
      .egress_stats_deriv    (egress_stats_deriv),
      .trim_skewfir_c_wr     (trim_skewfir_c_wr),
      .trim_skewfir_c_val    (trim_skewfir_c_val),
      .loop_stats_held_gain  (loop_stats_held_gain),
      .loop_stats_held_skew  (loop_stats_held_skew),
      .skewfir_trim_c_pending(skewfir_trim_c_pending),
      .front_parts_valid     (front_parts_valid),
      .front_parts_y         (front_parts_y),
      .front_parts_d         (front_parts_d),
      .front_parts_window    (front_parts_window)
  );

  // LANE PARTS
  logic parts_sums_valid;
  sol_window_t parts_sums_window;
  logic [LANE_W-1:0] parts_sums_phase;
  logic signed [1:0][SOL_U_W-1:0] parts_sums_u;
  logic signed [1:0][LANES-1:0][SOL_UK_W-1:0] parts_sums_uk;
  logic signed [1:0][LANES-1:0][SOL_VK_W-1:0] parts_sums_vk;

  bdl_stats_sol_parts u_parts (
      .clk               (clk),
      .rst_n             (rst_n),
      .front_parts_valid (front_parts_valid),
      .front_parts_y     (front_parts_y),
      .front_parts_d     (front_parts_d),
      .front_parts_window(front_parts_window),
      .parts_sums_valid  (parts_sums_valid),
      .parts_sums_window (parts_sums_window),
      .parts_sums_phase  (parts_sums_phase),
      .parts_sums_u      (parts_sums_u),
      .parts_sums_uk     (parts_sums_uk),
      .parts_sums_vk     (parts_sums_vk)
  );

  // SUMS AND BANK
  bdl_stats_sol_sums u_sums (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .parts_sums_valid      (parts_sums_valid),
      .parts_sums_window     (parts_sums_window),
      .parts_sums_phase      (parts_sums_phase),
      .parts_sums_u          (parts_sums_u),
      .parts_sums_uk         (parts_sums_uk),
      .parts_sums_vk         (parts_sums_vk),
      .regs_stats_win_log2   (regs_stats_win_log2),
      .loop_stats_sol_rd_en  (loop_stats_sol_rd_en),
      .loop_stats_sol_rd_addr(loop_stats_sol_rd_addr),
      .stats_loop_sol_rd_data(stats_loop_sol_rd_data),
      .stats_loop_sol_valid  (stats_loop_sol_valid),
      .stats_loop_sol_sat    (stats_loop_sol_sat),
      .sol_swap              (sol_swap),
      .sol_swap_sat          (sol_swap_sat),
      .sol_bank_b            (sol_bank_b),
      .sol_bank_c            (sol_bank_c),
      .stats_loop_sol_b_sum  (stats_loop_sol_b_sum)
  );

endmodule
