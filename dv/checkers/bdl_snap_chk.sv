module bdl_snap_chk
  import bdl_pkg::*;
#(
    parameter bit TRIM_ONLY = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic                                tb_snap_valid_s1,
    input logic                                tb_snap_marker_s1,
    input logic                                tb_snap_realign_s1,
    input logic           [       INDEX_W-1:0] tb_snap_count,
    input logic           [LANES*SAMPLE_W-1:0] egress_snap_tdata,
    input logic           [       INDEX_W-1:0] regs_snap_n,
    input logic                                regs_snap_arm,
    input logic                                regs_snap_cancel,
    input logic                                regs_snap_source,
    input bdl_snap_trig_e                      regs_snap_trigger,
    input logic                                regs_snap_read_start,
    input logic           [   SNAP_ADDR_W-1:0] regs_snap_read_beat,
    input logic                                snap_regs_busy,
    input logic                                snap_regs_armed,
    input logic                                snap_regs_capturing,
    input logic                                snap_regs_done,
    input logic           [       INDEX_W-1:0] snap_regs_first,
    input logic                                snap_regs_evt_done,
    input logic                                snap_regs_evt_cancelled,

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

  // TRIGGER REFERENCE
  // The capture as the Snapshot buffer section places it, from the register
  // requests and the stage-1 counter alone. Cycle c is the stage-1 beat, and
  // an access acting on c + 1 completes in it.
  localparam int LANE_BITS = INDEX_W - CYCLE_W;
  localparam int AGE_W = $clog2(SNAP_BEATS + LATENCY + 1);

  typedef logic [CYCLE_W-1:0] cycle_t;
  typedef logic [AGE_W-1:0] age_t;

  cycle_t cycle_last;  // cyc(c - 1), -2 and -1 before cycle 0
  cycle_t ref_distance;  // cyc(c - 1) + 1 - floor(N / 16)
  cycle_t fire_distance;  // cyc(s) - floor(N / 16)
  logic ref_armed;
  logic ref_fresh;  // armed on c itself
  bdl_snap_trig_e ref_trigger;
  cycle_t ref_target;
  logic ref_arm_source;
  logic ref_dropped;  // cancelled since the last arming
  logic ref_active;  // fired, last beat not yet written
  age_t ref_since;  // c - s
  logic ref_source;
  logic [INDEX_W-1:0] ref_first;
  logic ref_done;
  logic ref_hit;
  logic ref_fire;
  logic ref_cancel_realign;
  logic ref_cancel_write;
  logic ref_capturing;
  logic ref_end;
  logic ref_busy;
  age_t ref_last_write;

  always_comb begin
    ref_distance  = cycle_last + 1'b1 - ref_target;
    fire_distance = tb_snap_count[INDEX_W-1:LANE_BITS] - ref_target;
    case (ref_trigger)
      SNAP_TRIG_INDEX: ref_hit = !ref_distance[CYCLE_W-1] && !tb_snap_realign_s1;
      SNAP_TRIG_MARKER: ref_hit = tb_snap_marker_s1 && !tb_snap_realign_s1;
      default: ref_hit = 1'b1;
    endcase
    ref_fire = tb_snap_valid_s1 && ref_armed && ref_hit;
    ref_cancel_realign = tb_snap_valid_s1 && ref_armed && ref_trigger != SNAP_TRIG_NOW &&
        tb_snap_realign_s1;
    ref_cancel_write = regs_snap_cancel && ref_armed && !ref_fire && !ref_cancel_realign;
    ref_capturing = ref_active && ref_since <= age_t'(SNAP_BEATS - 1) +
        (ref_source ? age_t'(0) : age_t'(LATENCY));
    ref_end = ref_active && ref_since == age_t'(SNAP_BEATS - 1) +
        (ref_source ? age_t'(0) : age_t'(LATENCY));
    ref_busy = (ref_armed && !ref_cancel_realign) || ref_capturing;
    ref_last_write = age_t'(SNAP_BEATS) + (ref_source ? age_t'(0) : age_t'(LATENCY - 1));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_last <= CYCLE_W'(-2);
      ref_armed <= 1'b0;
      ref_fresh <= 1'b0;
      ref_trigger <= SNAP_TRIG_NOW;
      ref_target <= '0;
      ref_arm_source <= 1'b0;
      ref_dropped <= 1'b0;
      ref_active <= 1'b0;
      ref_since <= '0;
      ref_source <= 1'b0;
      ref_first <= '0;
      ref_done <= 1'b0;
    end else begin
      cycle_last <= tb_snap_valid_s1 ? tb_snap_count[INDEX_W-1:LANE_BITS] : '1;
      ref_fresh  <= regs_snap_arm;
      if (regs_snap_arm) begin
        ref_armed <= 1'b1;
        ref_trigger <= regs_snap_trigger;
        ref_target <= regs_snap_n[INDEX_W-1:LANE_BITS];
        ref_arm_source <= regs_snap_source;
        ref_dropped <= 1'b0;
      end else begin
        if (ref_fire || ref_cancel_realign || ref_cancel_write) ref_armed <= 1'b0;
        if (ref_cancel_realign || ref_cancel_write) ref_dropped <= 1'b1;
      end
      if (ref_fire) begin
        ref_active <= 1'b1;
        ref_since  <= age_t'(1);
        ref_source <= ref_arm_source;
        ref_first  <= tb_snap_count;
      end else if (ref_active) begin
        if (ref_since == ref_last_write) ref_active <= 1'b0;
        ref_since <= ref_since + 1'b1;
      end
      if (regs_snap_arm) ref_done <= 1'b0;
      else if (ref_end) ref_done <= 1'b1;
    end
  end

  // TRIGGER
  a_fire_on_trigger :
  assert property (@(posedge clk) disable iff (!rst_n) fire == ref_fire);

  // An index capture starts on the beat holding sample N, or on the arming
  // cycle when N has already passed.
  a_index_on_sample :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_fire && ref_trigger == SNAP_TRIG_INDEX && !ref_fresh |->
      tb_snap_count == {ref_target, LANE_BITS'(0)});

  a_index_reached :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_fire && ref_trigger == SNAP_TRIG_INDEX |-> !fire_distance[CYCLE_W-1]);

  a_cancelled_never_starts :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_dropped |-> !fire && !capturing && !write_valid);

  a_first_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      snap_regs_first == (ref_fire ? tb_snap_count : ref_first));

  // STATUS
  a_status_busy :
  assert property (@(posedge clk) disable iff (!rst_n) snap_regs_busy == ref_busy);

  a_status_armed :
  assert property (@(posedge clk) disable iff (!rst_n)
      snap_regs_armed == (ref_armed && !ref_fire && !ref_cancel_realign));

  a_status_capturing :
  assert property (@(posedge clk) disable iff (!rst_n)
      snap_regs_capturing == (ref_fire || ref_capturing));

  a_status_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      snap_regs_done == ref_done && snap_regs_evt_done == ref_end);

  a_cancel_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      snap_regs_evt_cancelled == ref_cancel_realign);

  // The first stored word is beat s
  a_first_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid && write_addr == '0 |->
      ref_active && ref_since == (ref_source ? age_t'(1) : age_t'(LATENCY)));

  // CONTROL
  a_armed_or_capturing :
  assert property (@(posedge clk) disable iff (!rst_n) !(armed && capturing));

  a_arm_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) regs_snap_arm |-> !snap_regs_busy);

  a_fire_valid_beat :
  assert property (@(posedge clk) disable iff (!rst_n) fire |-> tb_snap_valid_s1);

  // COVERAGE
  c_index_later :
  cover property (@(posedge clk) disable iff (!rst_n)
      ref_fire && ref_trigger == SNAP_TRIG_INDEX && !ref_fresh);

  c_index_passed :
  cover property (@(posedge clk) disable iff (!rst_n)
      ref_fire && ref_trigger == SNAP_TRIG_INDEX && ref_fresh && fire_distance != '0);

  c_marker :
  cover property (@(posedge clk) disable iff (!rst_n)
      ref_fire && ref_trigger == SNAP_TRIG_MARKER && !ref_fresh);

  c_cancel_realign :
  cover property (@(posedge clk) disable iff (!rst_n) ref_cancel_realign);

  c_cancel_write :
  cover property (@(posedge clk) disable iff (!rst_n) ref_cancel_write);

endmodule

bind bdl_snap bdl_snap_chk #(.TRIM_ONLY(TRIM_ONLY)) u_bdl_snap_chk (.*);
