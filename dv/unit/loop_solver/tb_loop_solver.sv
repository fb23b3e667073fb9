// Unit testbench top of the solver, with the configuration struct taken field by field.
module tb_loop_solver
  import bdl_pkg::*;
  import bdl_solver_pkg::*;
#(
    parameter bit TRIM_ONLY = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic [1:0] cfg_mode,
    input logic       cfg_gain_en,
    input logic       cfg_skew_en,
    input logic       cfg_trim_en,
    input logic [4:0] cfg_gain_leak,
    input logic [4:0] cfg_skew_leak,
    input logic [5:0] cfg_det_shift,
    input logic [5:0] cfg_p2_shift,
    input logic [2:0] cfg_moment_leak,
    input logic [3:0] cfg_gear_slack,
    input logic [7:0] cfg_warm_up,

    input logic                                    eval_solver_start,
    input logic                                    eval_solver_ready,
    input logic                                    eval_solver_discard,
    input logic                                    eval_solver_gain_frozen,
    input logic                                    eval_solver_skew_frozen,
    input logic                                    eval_solver_overrange,
    input logic                                    eval_solver_gain_final,
    input logic signed [LANES-1:0][       ACC_W:0] eval_solver_variance,
    input logic signed [LANES-1:0][SKEW_ERR_W-1:0] skew_solver_msd,
    input logic        [EXP_W-1:0]                 int_solver_gain_exp,
    input logic        [EXP_W-1:0]                 skew_solver_exp,
    input logic        [LANES-1:0][GAIN_INT_W-1:0] int_solver_gain,
    input logic        [LANES-1:0][SKEW_INT_W-1:0] trim_loop_total,
    input logic                                    solver_clear,

    output logic                  loop_stats_sol_rd_en,
    output logic [SOL_ADDR_W-1:0] loop_stats_sol_rd_addr,
    input  logic [     ACC_W-1:0] stats_loop_sol_rd_data,
    input  logic                  stats_loop_sol_valid,
    input  logic [           1:0] stats_loop_sol_sat,

    output logic                                    solver_int_gain_wr,
    output logic [       LANES-1:0][GAIN_INT_W-1:0] solver_int_gain_val,
    output logic                                    solver_gain_advanced,
    output logic                                    solver_skew_advanced,
    output logic                                    solver_trim_cmd_valid,
    output logic                                    cmd_load,
    output logic                                    cmd_recentre,
    output logic [      LANE_W-1:0]                 cmd_lane,
    output logic [SKEW_DELTA_W-1:0]                 cmd_delta,
    output logic [       LANES-1:0][SOL_HELD_W-1:0] loop_stats_held_gain,
    output logic [       LANES-1:0][SOL_HELD_W-1:0] loop_stats_held_skew,
    output logic [  SOL_PATTERNS:1]                 loop_regs_fallback,
    output logic [       LANES-1:0]                 loop_regs_held,
    output logic                                    solver_int_limit,
    output logic                                    solver_busy
);

  bdl_cal_cfg_t  regs_cal_cfg;
  bdl_skew_cmd_t solver_trim_cmd;

  always_comb begin
    regs_cal_cfg = '0;
    regs_cal_cfg.mode = bdl_cal_mode_e'(cfg_mode);
    regs_cal_cfg.gain_en = cfg_gain_en;
    regs_cal_cfg.skew_en = cfg_skew_en;
    regs_cal_cfg.trim_en = cfg_trim_en;
    regs_cal_cfg.gain_step.leak_shift = cfg_gain_leak;
    regs_cal_cfg.skew_step.leak_shift = cfg_skew_leak;
    regs_cal_cfg.solver.det_shift = cfg_det_shift;
    regs_cal_cfg.solver.p2_shift = cfg_p2_shift;
    regs_cal_cfg.solver.moment_leak = cfg_moment_leak;
    regs_cal_cfg.solver.gear_slack = cfg_gear_slack;
    regs_cal_cfg.solver.warm_up = cfg_warm_up;
  end

  assign cmd_load = solver_trim_cmd.load;
  assign cmd_recentre = solver_trim_cmd.recentre;
  assign cmd_lane = solver_trim_cmd.lane;
  assign cmd_delta = solver_trim_cmd.delta;

  bdl_loop_solver #(
      .TRIM_ONLY(TRIM_ONLY)
  ) u_solver (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_cal_cfg           (regs_cal_cfg),
      .eval_solver_start      (eval_solver_start),
      .eval_solver_ready      (eval_solver_ready),
      .eval_solver_discard    (eval_solver_discard),
      .eval_solver_gain_frozen(eval_solver_gain_frozen),
      .eval_solver_skew_frozen(eval_solver_skew_frozen),
      .eval_solver_overrange  (eval_solver_overrange),
      .eval_solver_gain_final (eval_solver_gain_final),
      .eval_solver_variance   (eval_solver_variance),
      .skew_solver_msd        (skew_solver_msd),
      .int_solver_gain_exp    (int_solver_gain_exp),
      .skew_solver_exp        (skew_solver_exp),
      .int_solver_gain        (int_solver_gain),
      .trim_loop_total        (trim_loop_total),
      .solver_clear           (solver_clear),
      .loop_stats_sol_rd_en   (loop_stats_sol_rd_en),
      .loop_stats_sol_rd_addr (loop_stats_sol_rd_addr),
      .stats_loop_sol_rd_data (stats_loop_sol_rd_data),
      .stats_loop_sol_valid   (stats_loop_sol_valid),
      .stats_loop_sol_sat     (stats_loop_sol_sat),
      .solver_int_gain_wr     (solver_int_gain_wr),
      .solver_int_gain_val    (solver_int_gain_val),
      .solver_gain_advanced   (solver_gain_advanced),
      .solver_skew_advanced   (solver_skew_advanced),
      .solver_trim_cmd_valid  (solver_trim_cmd_valid),
      .solver_trim_cmd        (solver_trim_cmd),
      .loop_stats_held_gain   (loop_stats_held_gain),
      .loop_stats_held_skew   (loop_stats_held_skew),
      .loop_regs_fallback     (loop_regs_fallback),
      .loop_regs_held         (loop_regs_held),
      .solver_int_limit       (solver_int_limit),
      .solver_busy            (solver_busy)
  );

endmodule
