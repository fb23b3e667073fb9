// Cover points of snapshot triggers, sources and cancels.
module bdl_snap_cov
  import bdl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                 armed,
    input logic                 realign_previous,
    input logic           [4:0] count_compare,
    input logic                 fire,
    input logic                 source_raw,
    input bdl_snap_trig_e       trigger,
    input logic                 cancel_realign,
    input logic                 cancel_write,
    input logic                 regs_snap_cancel,
    input logic                 capturing,
    input logic                 tb_snap_realign_s1,
    input logic                 snap_regs_evt_done,
    input logic                 read_pending
);

  c_fire_now_output :
  cover property (@(posedge clk) fire && trigger == SNAP_TRIG_NOW && !source_raw);
  c_fire_now_raw :
  cover property (@(posedge clk) fire && trigger == SNAP_TRIG_NOW && source_raw);
  c_fire_index_output :
  cover property (@(posedge clk) fire && trigger == SNAP_TRIG_INDEX && !source_raw);
  c_fire_index_raw :
  cover property (@(posedge clk) fire && trigger == SNAP_TRIG_INDEX && source_raw);
  c_fire_marker_output :
  cover property (@(posedge clk) fire && trigger == SNAP_TRIG_MARKER && !source_raw);
  c_fire_marker_raw :
  cover property (@(posedge clk) fire && trigger == SNAP_TRIG_MARKER && source_raw);
  // The carry owed by the low half of the index comparison, in its top two bits
  c_index_carry_zero :
  cover property (@(posedge clk)
      armed && trigger == SNAP_TRIG_INDEX && !realign_previous && count_compare[4:3] == 2'b00);
  c_index_carry_plus :
  cover property (@(posedge clk)
      armed && trigger == SNAP_TRIG_INDEX && !realign_previous && count_compare[4:3] == 2'b01);
  c_index_carry_minus :
  cover property (@(posedge clk)
      armed && trigger == SNAP_TRIG_INDEX && !realign_previous && count_compare[4:3] == 2'b11);
  c_index_after_realign :
  cover property (@(posedge clk) armed && trigger == SNAP_TRIG_INDEX && realign_previous);
  c_fire_on_realign :
  cover property (@(posedge clk) fire && tb_snap_realign_s1);
  c_cancel_realign_index :
  cover property (@(posedge clk) cancel_realign && trigger == SNAP_TRIG_INDEX);
  c_cancel_realign_marker :
  cover property (@(posedge clk) cancel_realign && trigger == SNAP_TRIG_MARKER);
  c_cancel_write :
  cover property (@(posedge clk) cancel_write);
  // A CANCEL is applied on the stage-1 beat before the cycle it acts on, so
  // a realignment on that cycle shows on the next beat.
  c_cancel_write_on_realign :
  cover property (@(posedge clk) $past(cancel_write) && tb_snap_realign_s1);
  c_cancel_while_capturing :
  cover property (@(posedge clk) regs_snap_cancel && capturing);
  c_realign_while_capturing :
  cover property (@(posedge clk) tb_snap_realign_s1 && capturing);
  c_capture_done :
  cover property (@(posedge clk) snap_regs_evt_done);
  c_read_served :
  cover property (@(posedge clk) read_pending);

endmodule

bind bdl_snap bdl_snap_cov u_bdl_snap_cov (.*);
