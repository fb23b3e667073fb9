// Cover points of accumulator saturation, overrange and aborted windows.
module bdl_stats_cov
  import bdl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic      egress_stats_valid,
    input bdl_beat_t egress_stats_beat,
    input bdl_side_t egress_stats_side,
    input logic      stats_loop_window_done,
    input logic      stats_regs_acc_sat
);

  c_acc_saturated :
  cover property (@(posedge clk) stats_regs_acc_sat);
  c_ovr_one_lane :
  cover property (@(posedge clk) egress_stats_valid && $onehot(egress_stats_beat.ovr));
  c_ovr_all_lanes :
  cover property (@(posedge clk) egress_stats_valid && &egress_stats_beat.ovr);
  c_window_abort :
  cover property (@(posedge clk) egress_stats_valid && egress_stats_side.win_abort);
  c_window_done :
  cover property (@(posedge clk) stats_loop_window_done);

endmodule

bind bdl_stats bdl_stats_cov u_bdl_stats_cov (.*);
