// Cover points of the handover, the clamps of c and the commit loads of the trim.
module bdl_trim_cov
  import bdl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input bdl_cal_cfg_t regs_cal_cfg,

    input logic [LANES-1:0]             handover_step,
    input logic [LANES-1:0]             handover_refuse,
    input logic [LANES-1:0][SKEW_W-1:0] coef,
    input logic [LANES-1:0][ DTC_W-1:0] handover_code,
    input logic [LANES-1:0]             clamp_s3,
    input logic [LANES-1:0]             write_lanes_s3,
    input logic                         calc_commit,
    input logic                         apply_valid,
    input logic                         apply_clamp,
    input logic                         apply_saturated,
    input logic                         command_write,
    input logic                         command_saturated,

    input logic                         solver_mode,
    input logic                         loop_trim_decide,
    input logic [LANES-1:0][ DTC_W-1:0] code,
    input logic                         load_write,
    input logic [      3:1][LANE_W-1:0] load_lane,
    input logic                         load_clamp,
    input logic                         load_saturated_s3
);

  localparam logic [DTC_W-1:0] CODE_MAX = DTC_W'(DTC_MAX);
  localparam logic [DTC_W-1:0] CODE_MIN = DTC_W'(DTC_MIN);

  logic [LANES-1:0] positive;  // c above zero, so the code steps up
  logic [LANES-1:0] to_max;
  logic [LANES-1:0] to_min;

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      positive[k] = !coef[k][SKEW_W-1];
      to_max[k]   = handover_step[k] && positive[k] && handover_code[k] == CODE_MAX;
      to_min[k]   = handover_step[k] && !positive[k] && handover_code[k] == CODE_MIN;
    end
  end

  // HANDOVER
  c_handover_up :
  cover property (@(posedge clk) |(handover_step & positive));
  c_handover_down :
  cover property (@(posedge clk) |(handover_step & ~positive));
  c_handover_to_max :
  cover property (@(posedge clk) |to_max);
  c_handover_to_min :
  cover property (@(posedge clk) |to_min);
  c_handover_refused_max :
  cover property (@(posedge clk) |(handover_refuse & positive));
  c_handover_refused_min :
  cover property (@(posedge clk) |(handover_refuse & ~positive));
  c_handover_two_lanes :
  cover property (@(posedge clk) !$onehot0(handover_step));

  // CLAMPS OF C AND SATURATION OF T
  c_commit_c_clamped :
  cover property (@(posedge clk) calc_commit && |(clamp_s3 & write_lanes_s3));
  c_restart_c_clamped :
  cover property (@(posedge clk) !calc_commit && |(clamp_s3 & write_lanes_s3));
  c_update_c_clamped :
  cover property (@(posedge clk) apply_valid && apply_clamp);
  c_midrange_saturated :
  cover property (@(posedge clk) apply_valid && apply_saturated);
  c_skew_leak :
  cover property (@(posedge clk) command_write && regs_cal_cfg.skew_step.leak_shift != 0);
  c_update_t_saturated :
  cover property (@(posedge clk) command_write && command_saturated);

  // COMMIT LOADS
  c_commit_code_lanes :
  cover property (@(posedge clk) calc_commit && &write_lanes_s3);

  // SOLVER LOADS
  // A load on a lane whose code is at a limit is where the solver holds a
  // correction that the data path cannot apply.
  logic load_code_max;
  logic load_code_min;

  assign load_code_max = code[load_lane[3]] == CODE_MAX;
  assign load_code_min = code[load_lane[3]] == CODE_MIN;

  c_load :
  cover property (@(posedge clk) load_write);
  c_load_clamped :
  cover property (@(posedge clk) load_write && load_clamp);
  c_load_saturated :
  cover property (@(posedge clk) load_write && load_saturated_s3);
  c_load_at_code_max :
  cover property (@(posedge clk) load_write && load_code_max);
  c_load_at_code_min :
  cover property (@(posedge clk) load_write && load_code_min);
  c_load_clamped_at_code_limit :
  cover property (@(posedge clk) load_write && load_clamp && (load_code_max || load_code_min));
  c_solver_handover :
  cover property (@(posedge clk) loop_trim_decide && solver_mode && |handover_step);

endmodule

bind bdl_trim bdl_trim_cov u_bdl_trim_cov (.*);
