module bdl_snap_chk
  import bdl_pkg::*;
#(
    parameter bit TRIM_ONLY = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic                      tb_snap_valid_s1,
    input logic [LANES*SAMPLE_W-1:0] egress_snap_tdata,
    input logic                      regs_snap_arm,
    input logic                      regs_snap_read_start,
    input logic [   SNAP_ADDR_W-1:0] regs_snap_read_beat,
    input logic                      snap_regs_busy,
    input logic                      snap_regs_evt_done,

    input logic                      armed,
    input logic                      capturing,
    input logic                      source_raw,
    input logic                      fire,
    input logic                      write_valid,
    input logic [   SNAP_ADDR_W-1:0] write_addr,
    input logic [LANES*SAMPLE_W-1:0] write_data,
    input logic [LANES*SAMPLE_W-1:0] raw_wide,
    input logic                      read_pending,
    input logic [   SNAP_ADDR_W-1:0] read_beat,
    input logic                      ram_request,
    input logic [   SNAP_ADDR_W-1:0] ram_addr
);

  localparam int LATENCY = TRIM_ONLY ? LAT_TRIM_ONLY : LAT_CORRECTOR;
  localparam int COUNT_W = $clog2(SNAP_BEATS + LATENCY + 4);

  // REFERENCE STATE
  // Cycles since the last firing and writes made since then, counted
  // independently of the capture counters.
  logic fired_once;
  logic [COUNT_W-1:0] since_fire;
  logic [COUNT_W-1:0] writes;
  logic [COUNT_W-1:0] write_at;  // cycle after firing that writes the current beat
  logic done_d1;
  logic done_d2;
  logic source_raw_d1;
  logic [LANES*SAMPLE_W-1:0] raw_d1;
  logic [LANES*SAMPLE_W-1:0] tdata_d1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fired_once <= 1'b0;
      since_fire <= '0;
      writes <= '0;
      done_d1 <= 1'b0;
      done_d2 <= 1'b0;
    end else begin
      done_d1 <= snap_regs_evt_done;
      done_d2 <= done_d1;
      if (fire) begin
        fired_once <= 1'b1;
        since_fire <= COUNT_W'(1);
        writes <= '0;
      end else begin
        if (fired_once && since_fire != '1) since_fire <= since_fire + COUNT_W'(1);
        if (write_valid) writes <= writes + COUNT_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    source_raw_d1 <= source_raw;
    raw_d1 <= raw_wide;
    tdata_d1 <= egress_snap_tdata;
  end

  assign write_at = COUNT_W'(write_addr) + (source_raw ? COUNT_W'(1) : COUNT_W'(LATENCY));

  // BUFFER PORT
  a_port_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(write_valid && read_pending));

  a_addr_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) ram_request |-> 32'(ram_addr) < SNAP_BEATS);

  a_read_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) regs_snap_read_start |-> !snap_regs_busy);

  a_no_read_while_capturing :
  assert property (@(posedge clk) disable iff (!rst_n) read_pending |-> !armed && !capturing);

  a_read_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_snap_read_start |=> read_pending && read_beat == $past(
      regs_snap_read_beat
  ));

  // WRITES
  // Beat b of a capture is written exactly once, in order, on the cycle its
  // source beat has just left the tap.
  a_write_after_fire :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> fired_once && !fire);

  a_write_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid |-> 32'(writes) < SNAP_BEATS && COUNT_W'(write_addr) == writes);

  a_write_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> since_fire == write_at);

  a_write_raw_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid && source_raw_d1 && source_raw |-> write_data == raw_d1);

  a_write_output_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid && !source_raw |-> write_data == tdata_d1);

  a_capture_complete :
  assert property (@(posedge clk) disable iff (!rst_n) done_d2 |-> 32'(writes) == SNAP_BEATS);

  // CONTROL
  a_armed_or_capturing :
  assert property (@(posedge clk) disable iff (!rst_n) !(armed && capturing));

  a_arm_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) regs_snap_arm |-> !snap_regs_busy);

  a_fire_valid_beat :
  assert property (@(posedge clk) disable iff (!rst_n) fire |-> tb_snap_valid_s1);

endmodule

bind bdl_snap bdl_snap_chk #(.TRIM_ONLY(TRIM_ONLY)) u_bdl_snap_chk (.*);
