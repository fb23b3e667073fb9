// Unit testbench shell around the out-of-band solver with a flat configuration and a readout bank.
module bdl_loop_solver_tb
  import bdl_pkg::*;
  import bdl_solver_pkg::*;
#(
    parameter bit TRIM_ONLY = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // CONFIGURATION
    input logic [1:0] mode,
    input logic gain_en,
    input logic skew_en,
    input logic trim_en,
    input logic [EXP_W-1:0] gain_start_exp,
    input logic [EXP_W-1:0] gain_final_exp,
    input logic [EXP_W-1:0] gain_leak,
    input logic [EXP_W-1:0] skew_start_exp,
    input logic [EXP_W-1:0] skew_final_exp,
    input logic [EXP_W-1:0] skew_leak,
    input logic [5:0] det_shift,
    input logic [5:0] p2_shift,
    input logic [2:0] moment_leak,
    input logic [3:0] gear_slack,
    input logic [7:0] warm_up,

    // WINDOW
    input logic start,
    input logic discard,
    input logic gain_frozen,
    input logic skew_frozen,
    input logic overrange,
    input logic gain_final,
    input logic signed [ACC_W:0] variance[LANES],
    input logic signed [SKEW_ERR_W-1:0] msd[LANES],
    input logic [EXP_W-1:0] gain_exp,
    input logic [EXP_W-1:0] skew_exp,
    input logic signed [GAIN_INT_W-1:0] gain_applied[LANES],
    input logic signed [SKEW_INT_W-1:0] total_applied[LANES],
    input logic clear,

    // READOUT BANK
    input logic [ACC_W-1:0] bank[SOL_ADDRS],
    input logic bank_valid,
    input logic [1:0] bank_sat,
    output logic rd_en,
    output logic [SOL_ADDR_W-1:0] rd_addr,

    // RESULTS
    output logic gain_wr,
    output logic signed [GAIN_INT_W-1:0] gain_value[LANES],
    output logic gain_advanced,
    output logic skew_advanced,
    output logic cmd_valid,
    output logic cmd_load,
    output logic cmd_recentre,
    output logic [LANE_W-1:0] cmd_lane,
    output logic signed [SKEW_DELTA_W-1:0] cmd_delta,
    output logic signed [SOL_HELD_W-1:0] held_gain[LANES],
    output logic signed [SOL_HELD_W-1:0] held_skew[LANES],
    output logic [SOL_PATTERNS-1:0] fallback,
    output logic [LANES-1:0] held,
    output logic int_limit,
    output logic busy
);

  bdl_cal_cfg_t cfg;
  logic [ACC_W-1:0] rd_data;
  bdl_skew_cmd_t cmd;
  logic [SOL_PATTERNS:1] fallback_mask;
  logic signed [LANES-1:0][ACC_W:0] variance_bus;
  logic signed [LANES-1:0][SKEW_ERR_W-1:0] msd_bus;
  logic [LANES-1:0][GAIN_INT_W-1:0] gain_bus;
  logic [LANES-1:0][SKEW_INT_W-1:0] total_bus;
  logic [LANES-1:0][GAIN_INT_W-1:0] gain_value_bus;
  logic [LANES-1:0][SOL_HELD_W-1:0] held_gain_bus;
  logic [LANES-1:0][SOL_HELD_W-1:0] held_skew_bus;

  // LANE BUSES
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      variance_bus[k] = variance[k];
      msd_bus[k] = msd[k];
      gain_bus[k] = gain_applied[k];
      total_bus[k] = total_applied[k];
      gain_value[k] = gain_value_bus[k];
      held_gain[k] = held_gain_bus[k];
      held_skew[k] = held_skew_bus[k];
    end
  end

  // CONFIGURATION
  always_comb begin
    cfg = '0;
    cfg.ofs_en = 1'b1;
    cfg.gain_en = gain_en;
    cfg.skew_en = skew_en;
    cfg.trim_en = trim_en;
    cfg.mode = bdl_cal_mode_e'(mode);
    cfg.win_log2 = WIN_LOG2_W'(12);
    cfg.gain_step.start_exp = gain_start_exp;
    cfg.gain_step.final_exp = gain_final_exp;
    cfg.gain_step.gear_windows = GEAR_W'(32);
    cfg.gain_step.leak_shift = gain_leak;
    cfg.skew_step.start_exp = skew_start_exp;
    cfg.skew_step.final_exp = skew_final_exp;
    cfg.skew_step.gear_windows = GEAR_W'(32);
    cfg.skew_step.leak_shift = skew_leak;
    cfg.trim_win = 16'd1000;
    cfg.trim_q = Q_W'(Q_DEFAULT);
    cfg.solver.det_shift = det_shift;
    cfg.solver.p2_shift = p2_shift;
    cfg.solver.moment_leak = moment_leak;
    cfg.solver.gear_slack = gear_slack;
    cfg.solver.warm_up = warm_up;
  end

  // READOUT BANK
  always_ff @(posedge clk) begin
    if (rd_en) rd_data <= bank[rd_addr];
  end

  // EVALUATION
  // The window's freeze reasons and in-band vectors are driven with the
  // start and held, so the evaluation is ready on the next cycle.
  logic ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready <= 1'b0;
    end else begin
      ready <= start;
    end
  end

  bdl_loop_solver #(
      .TRIM_ONLY(TRIM_ONLY)
  ) u_solver (
      .clk(clk),
      .rst_n(rst_n),
      .regs_cal_cfg(cfg),
      .eval_solver_start(start),
      .eval_solver_ready(ready),
      .eval_solver_discard(discard),
      .eval_solver_gain_frozen(gain_frozen),
      .eval_solver_skew_frozen(skew_frozen),
      .eval_solver_overrange(overrange),
      .eval_solver_gain_final(gain_final),
      .eval_solver_variance(variance_bus),
      .skew_solver_msd(msd_bus),
      .int_solver_gain_exp(gain_exp),
      .skew_solver_exp(skew_exp),
      .int_solver_gain(gain_bus),
      .trim_loop_total(total_bus),
      .solver_clear(clear),
      .loop_stats_sol_rd_en(rd_en),
      .loop_stats_sol_rd_addr(rd_addr),
      .stats_loop_sol_rd_data(rd_data),
      .stats_loop_sol_valid(bank_valid),
      .stats_loop_sol_sat(bank_sat),
      .solver_int_gain_wr(gain_wr),
      .solver_int_gain_val(gain_value_bus),
      .solver_gain_advanced(gain_advanced),
      .solver_skew_advanced(skew_advanced),
      .solver_trim_cmd_valid(cmd_valid),
      .solver_trim_cmd(cmd),
      .loop_stats_held_gain(held_gain_bus),
      .loop_stats_held_skew(held_skew_bus),
      .loop_regs_fallback(fallback_mask),
      .loop_regs_held(held),
      .solver_int_limit(int_limit),
      .solver_busy(busy)
  );

  assign cmd_load = cmd.load;
  assign cmd_recentre = cmd.recentre;
  assign cmd_lane = cmd.lane;
  assign cmd_delta = cmd.delta;
  assign fallback = fallback_mask;

endmodule
