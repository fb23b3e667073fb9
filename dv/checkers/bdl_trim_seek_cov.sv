// Cover points of the trim-only seek and hold decisions.
module bdl_trim_seek_cov
  import bdl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic             seek_write,
    input logic [LANES-1:0] seek_moved,
    input logic             seek_refuse,
    input logic             recentre_up,
    input logic             recentre_down,
    input logic             result_valid,
    input logic             step,
    input logic             take,
    input logic             refuse,
    input logic             toward,
    input logic             away,
    input logic             counts,
    input logic [      7:0] regs_trim_hold,
    input logic [LANES-1:0] seek_lane_reset,
    input logic             seek_kill
);

  c_seek_step_away :
  cover property (@(posedge clk) result_valid && away && take);
  c_seek_enter_hold :
  cover property (@(posedge clk) result_valid && toward && !step);
  c_seek_step_back :
  cover property (@(posedge clk) result_valid && toward && take);
  c_hold_counts :
  cover property (@(posedge clk) result_valid && counts && !step);
  c_hold_steps :
  cover property (@(posedge clk) result_valid && counts && take);
  c_hold_zero_setting :
  cover property (@(posedge clk) result_valid && counts && regs_trim_hold == '0);
  c_seek_refused :
  cover property (@(posedge clk) seek_write && seek_refuse);
  c_seek_refused_step :
  cover property (@(posedge clk) result_valid && refuse);
  c_recentre_up :
  cover property (@(posedge clk) seek_write && recentre_up);
  c_recentre_down :
  cover property (@(posedge clk) seek_write && recentre_down);
  c_seek_moved :
  cover property (@(posedge clk) |seek_moved);
  c_seek_lane_reset :
  cover property (@(posedge clk) |seek_lane_reset);
  c_seek_kill :
  cover property (@(posedge clk) seek_kill);

endmodule

bind bdl_trim_seek bdl_trim_seek_cov u_bdl_trim_seek_cov (.*);
