module bdl_stats_sol_parts_chk
  import bdl_pkg::*;
  import bdl_solver_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     in_step,
    input logic                     parts_sums_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input sol_window_t              parts_sums_window,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [LANE_W-1:0] parts_sums_phase
);

  localparam int HISTORY_TO_OUTPUT = 4;  // cycles from the history stage to the outputs
  localparam logic [LANE_W-1:0] FIRST_PHASE = LANE_W'(LANES - SOL_MARGIN);

  // BEATS SINCE THE WINDOW START
  logic                         seen_output;
  logic                         seen_start;
  logic [           LANE_W-1:0] last_phase;
  logic [                  3:0] next_offset;  // of the next output beat, held at SOL_MARGIN
  logic [                  3:0] beat_offset;
  logic [HISTORY_TO_OUTPUT-1:0] step_line;  // in_step of the beats in the pipeline

  assign beat_offset = parts_sums_window.win_start ? 4'd0 : next_offset;

  always_ff @(posedge clk) begin
    step_line <= {step_line[HISTORY_TO_OUTPUT-2:0], in_step};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_output <= 1'b0;
      seen_start  <= 1'b0;
      last_phase  <= '0;
      next_offset <= '0;
    end else if (parts_sums_valid) begin
      seen_output <= 1'b1;
      seen_start  <= seen_start || parts_sums_window.win_start;
      last_phase  <= parts_sums_phase;
      next_offset <= beat_offset < 4'(SOL_MARGIN) ? beat_offset + 4'd1 : beat_offset;
    end
  end

  // PHASE
  a_phase_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      parts_sums_valid && seen_output |->
      parts_sums_phase == (parts_sums_window.win_start ? FIRST_PHASE : last_phase + 1'b1));

  // The history must have caught up with a restarted phase by the first
  // instant of the window.
  a_history_in_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      parts_sums_valid && (seen_start || parts_sums_window.win_start) &&
      beat_offset >= 4'(SOL_MARGIN) |-> step_line[HISTORY_TO_OUTPUT-1]);

endmodule

bind bdl_stats_sol_parts bdl_stats_sol_parts_chk u_bdl_stats_sol_parts_chk (.*);
