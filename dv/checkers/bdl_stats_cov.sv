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
    input logic      stats_regs_acc_sat,

    input logic            regs_stats_rd_en,
    input bdl_stat_field_e regs_stats_rd_field,
    input logic            loop_stats_rd_en,
    input bdl_stat_field_e loop_stats_rd_field
);

  c_acc_saturated :
  cover property (@(posedge clk) stats_regs_acc_sat);
  c_ovr_one_lane :
  cover property (@(posedge clk) egress_stats_valid && $onehot(egress_stats_beat.ovr));
  c_window_abort :
  cover property (@(posedge clk) egress_stats_valid && egress_stats_side.win_abort);
  c_window_done :
  cover property (@(posedge clk) stats_loop_window_done);


  // Reads of every field, by the registers or by the loop
  for (genvar f = 0; f < 8; f++) begin : g_field
    c_read_field :
    cover property (@(posedge clk)
        (regs_stats_rd_en && regs_stats_rd_field == bdl_stat_field_e'(f)) ||
        (loop_stats_rd_en && loop_stats_rd_field == bdl_stat_field_e'(f)));
  end

endmodule

bind bdl_stats bdl_stats_cov u_bdl_stats_cov (.*);
