// Lane vector of the solver, folded in place for the pattern transform.
module bdl_loop_solver_vector
  import bdl_pkg::*;
  import bdl_solver_pkg::*;
#(
    localparam int LOAD_LANES = 4,
    localparam int FOLD_W = SOL_STAT_W + 2
) (
    input logic clk,

    input logic                                         load_valid,
    input logic        [    LANE_W-1:0]                 load_lane,   // first of four lanes
    input logic signed [LOAD_LANES-1:0][SOL_STAT_W-1:0] load_value,

    input logic fold_first,  // s_k and d_k of lanes k and 16 - k, a0 = x0 +- x8
    input logic fold_second, // s_k +- s_(8-k) and d_k +- d_(8-k)

    input  logic [1:0][LANE_W-1:0] read_slot,
    output logic [1:0][FOLD_W-1:0] read_value
);

  logic signed [LANES-1:0][FOLD_W-1:0] slot;

  // The folded layout is a0p, sp1..sp3, s4, sm3..sm1, a0m, dm1..dm3, d4,
  // dp3..dp1 in slots 0 to 15.
  always_ff @(posedge clk) begin
    if (load_valid) begin
      for (int i = 0; i < LOAD_LANES; i++)
      slot[load_lane+LANE_W'(i)] <= FOLD_W'($signed(load_value[i]));
    end else if (fold_first) begin
      slot[0] <= slot[0] + slot[8];
      slot[8] <= slot[0] - slot[8];
      for (int k = 1; k < LANES / 2; k++) begin
        slot[k] <= slot[k] + slot[LANES-k];
        slot[LANES-k] <= slot[k] - slot[LANES-k];
      end
    end else if (fold_second) begin
      for (int k = 1; k < LANES / 4; k++) begin
        slot[k] <= slot[k] + slot[LANES/2-k];
        slot[LANES/2-k] <= slot[k] - slot[LANES/2-k];
        slot[LANES-k] <= slot[LANES-k] + slot[LANES/2+k];
        slot[LANES/2+k] <= slot[LANES-k] - slot[LANES/2+k];
      end
    end
  end

  always_comb begin
    for (int i = 0; i < 2; i++) read_value[i] = slot[read_slot[i]];
  end

endmodule
