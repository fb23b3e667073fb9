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
    input logic                         command_saturated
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

endmodule

bind bdl_trim bdl_trim_cov u_bdl_trim_cov (.*);
