module bdl_snap_formal
  import bdl_pkg::*;
#(
    parameter  bit TRIM_ONLY  = 1'b0,
    localparam int WORD_SEL_W = $clog2(LANES * SAMPLE_W / APB_DATA_W)
) (
    input logic clk,

    input logic                                realign,
    input logic                                marker,
    input logic           [       INDEX_W-1:0] count,          // idx of the stage-1 beat
    input logic           [       INDEX_W-1:0] reload,
    input code_t          [         LANES-1:0] code,
    input logic           [LANES*SAMPLE_W-1:0] tdata,
    input logic           [       INDEX_W-1:0] snap_n,
    input logic                                write_arm,
    input logic                                write_cancel,
    input logic                                write_source,
    input bdl_snap_trig_e                      write_trigger,
    input logic                                read_start,
    input logic           [   SNAP_ADDR_W-1:0] read_beat,
    input logic           [    WORD_SEL_W-1:0] read_word
);

  localparam int LATENCY = TRIM_ONLY ? LAT_TRIM_ONLY : LAT_CORRECTOR;
  localparam int LANE_BITS = INDEX_W - CYCLE_W;
  localparam int AGE_W = $clog2(SNAP_BEATS + LATENCY + 1);
  localparam int TAG_W = CODE_W;

  typedef logic [CYCLE_W-1:0] cycle_t;
  typedef logic [AGE_W-1:0] age_t;
  typedef logic [TAG_W-1:0] tag_t;

  // RESET
  // The harness starts in reset for one cycle and never resets again. The
  // stage-1 beat is missing on the first cycle out of reset, as in the
  // timebase.
  logic rst_n = 1'b0;
  logic valid = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
    valid <= rst_n;
  end

  // SAMPLE COUNTER
  // The counter input follows the Timebase section: cycle c has the number
  // cyc(c - 1) + 1, or RELOAD on a realignment. Cycle 0 is numbered 0.
  cycle_t cycle_last;  // cyc(c - 1)
  cycle_t cycle_compare;  // cyc(c - 1) + 1
  cycle_t cycle_now;
  tag_t   beat;  // c, used to tag the data of beat c

  always_comb begin
    cycle_compare = cycle_last + 1'b1;
    cycle_now = realign ? reload[INDEX_W-1:LANE_BITS] : cycle_compare;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_last <= CYCLE_W'(-2);
      beat <= '1;
    end else begin
      cycle_last <= valid ? cycle_now : '1;
      beat <= beat + 1'b1;
    end
  end

  // The raw code of lane 0 carries c, and lane 0 of TDATA carries the
  // number of the input cycle whose output beat it is.
  always_comb begin
    if (valid) assume (count == {cycle_now, LANE_BITS'(0)});
    if (!valid) assume (!realign);
    assume (code[0] == beat);
    assume (tdata[TAG_W-1:0] == beat - tag_t'(LATENCY - 1));
  end

  // REGISTER SIDE
  // SNAP_CTRL writes follow the register rules, so an arming comes only
  // while the reference buffer is idle and never with ARM and CANCEL or
  // TRIGGER = 3. Buffer reads start only while idle.
  logic ref_busy;

  always_comb begin
    if (!rst_n) assume (!write_arm && !write_cancel && !read_start);
    assume (!(write_arm && write_cancel));
    if (write_arm) assume (!ref_busy && write_trigger != bdl_snap_trig_e'(2'd3));
    if (read_start) assume (!ref_busy);
  end

  // DESIGN
  logic snap_regs_busy;
  logic snap_regs_armed;
  logic snap_regs_capturing;
  logic snap_regs_done;
  logic [INDEX_W-1:0] snap_regs_first;
  logic snap_regs_evt_done;
  logic snap_regs_evt_cancelled;
  logic [APB_DATA_W-1:0] snap_regs_read_data;

  bdl_snap #(
      .TRIM_ONLY(TRIM_ONLY)
  ) dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .tb_snap_valid_s1       (valid),
      .tb_snap_code_s1        (code),
      .tb_snap_marker_s1      (marker),
      .tb_snap_realign_s1     (realign),
      .tb_snap_count          (count),
      .regs_snap_reload       (reload),
      .egress_snap_tdata      (tdata),
      .regs_snap_n            (snap_n),
      .regs_snap_arm          (write_arm),
      .regs_snap_cancel       (write_cancel),
      .regs_snap_source       (write_source),
      .regs_snap_trigger      (write_trigger),
      .regs_snap_read_start   (read_start),
      .regs_snap_read_beat    (read_beat),
      .regs_snap_read_word    (read_word),
      .snap_regs_busy         (snap_regs_busy),
      .snap_regs_armed        (snap_regs_armed),
      .snap_regs_capturing    (snap_regs_capturing),
      .snap_regs_done         (snap_regs_done),
      .snap_regs_first        (snap_regs_first),
      .snap_regs_evt_done     (snap_regs_evt_done),
      .snap_regs_evt_cancelled(snap_regs_evt_cancelled),
      .snap_regs_read_data    (snap_regs_read_data)
  );

  // REFERENCE CAPTURE
  // Written from the Snapshot buffer section. The cycle of the stage-1 beat
  // is c, and an access acting on c + 1 completes in it.
  logic ref_armed;  // armed on a cycle up to c and not fired or dropped
  logic ref_fresh;  // armed on c itself
  bdl_snap_trig_e ref_trigger;
  cycle_t ref_target;  // floor(N / 16) at arming
  logic ref_arm_source;
  logic ref_dropped;  // cancelled since the last arming
  logic ref_active;  // fired, last beat not yet written
  age_t ref_since;  // c - s
  logic ref_source;  // source of the capture that fired
  tag_t ref_fire_beat;  // s
  logic [INDEX_W-1:0] ref_first;
  logic ref_done;

  cycle_t ref_distance;  // cyc(c - 1) + 1 - floor(N / 16)
  cycle_t fire_distance;  // cyc(s) - floor(N / 16)
  logic ref_reached;
  logic ref_hit;
  logic ref_fire;
  logic ref_cancel_realign;
  logic ref_cancel_write;
  logic ref_capturing;  // busy for a read acting on c + 1
  logic ref_end;  // c = D - 2
  age_t write_first;  // c - s of the write of buffer beat 0
  logic expect_write;
  logic [SNAP_ADDR_W-1:0] expect_addr;
  tag_t expect_tag;
  tag_t write_tag;

  always_comb begin
    ref_distance  = cycle_compare - ref_target;
    fire_distance = count[INDEX_W-1:LANE_BITS] - ref_target;
    ref_reached   = !ref_distance[CYCLE_W-1];
    case (ref_trigger)
      SNAP_TRIG_INDEX: ref_hit = ref_reached && !realign;
      SNAP_TRIG_MARKER: ref_hit = marker && !realign;
      default: ref_hit = 1'b1;
    endcase
    ref_fire = valid && ref_armed && ref_hit;
    ref_cancel_realign = valid && ref_armed && ref_trigger != SNAP_TRIG_NOW && realign;
    ref_cancel_write = write_cancel && ref_armed && !ref_fire && !ref_cancel_realign;

    ref_capturing = ref_active && ref_since <= age_t'(SNAP_BEATS - 1) +
        (ref_source ? age_t'(0) : age_t'(LATENCY));
    ref_end = ref_active && ref_since == age_t'(SNAP_BEATS - 1) +
        (ref_source ? age_t'(0) : age_t'(LATENCY));
    ref_busy = (ref_armed && !ref_cancel_realign) || ref_capturing;

    // Beat s + j reaches buffer beat j one cycle after it leaves stage 1
    // for the raw input, and LATENCY cycles after for the output.
    write_first = ref_source ? age_t'(1) : age_t'(LATENCY);
    expect_write = ref_active && ref_since >= write_first &&
        ref_since <= write_first + age_t'(SNAP_BEATS - 1);
    expect_addr = SNAP_ADDR_W'(ref_since - write_first);
    expect_tag = beat - tag_t'(write_first);
    write_tag = dut.write_data[TAG_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_armed <= 1'b0;
      ref_fresh <= 1'b0;
      ref_trigger <= SNAP_TRIG_NOW;
      ref_target <= '0;
      ref_arm_source <= 1'b0;
      ref_dropped <= 1'b0;
      ref_active <= 1'b0;
      ref_since <= '0;
      ref_source <= 1'b0;
      ref_fire_beat <= '0;
      ref_first <= '0;
      ref_done <= 1'b0;
    end else begin
      ref_fresh <= write_arm;
      if (write_arm) begin
        ref_armed <= 1'b1;
        ref_trigger <= write_trigger;
        ref_target <= snap_n[INDEX_W-1:LANE_BITS];
        ref_arm_source <= write_source;
        ref_dropped <= 1'b0;
      end else begin
        if (ref_fire || ref_cancel_realign || ref_cancel_write) ref_armed <= 1'b0;
        if (ref_cancel_realign || ref_cancel_write) ref_dropped <= 1'b1;
      end

      if (ref_fire) begin
        ref_active <= 1'b1;
        ref_since <= age_t'(1);
        ref_source <= ref_arm_source;
        ref_fire_beat <= beat;
        ref_first <= count;
      end else if (ref_active) begin
        if (ref_since == write_first + age_t'(SNAP_BEATS - 1)) ref_active <= 1'b0;
        ref_since <= ref_since + 1'b1;
      end

      if (write_arm) ref_done <= 1'b0;
      else if (ref_end) ref_done <= 1'b1;
    end
  end

  // TRIGGER PROPERTIES
  always_comb begin
    if (rst_n) begin
      assert (dut.fire == ref_fire);
      assert (snap_regs_busy == ref_busy);
      assert (snap_regs_armed == (ref_armed && !ref_fire && !ref_cancel_realign));
      assert (snap_regs_capturing == (ref_fire || ref_capturing));
      assert (snap_regs_evt_cancelled == ref_cancel_realign);

      // An index capture fires on the beat holding sample N, or on the
      // arming cycle when N has already passed.
      if (ref_fire && ref_trigger == SNAP_TRIG_INDEX) begin
        assert (!fire_distance[CYCLE_W-1]);
        if (!ref_fresh) assert (count == {ref_target, LANE_BITS'(0)});
      end

      // A dropped capture never starts
      if (ref_dropped) assert (!dut.fire && !snap_regs_capturing && !dut.write_valid);
    end
  end

  // CAPTURE PROPERTIES
  always_comb begin
    if (rst_n) begin
      assert (snap_regs_first == (ref_fire ? count : ref_first));
      assert (snap_regs_evt_done == ref_end);
      assert (snap_regs_done == ref_done);
      assert (dut.write_valid == expect_write);
      if (expect_write) begin
        assert (dut.write_addr == expect_addr);
        assert (write_tag == expect_tag);
      end
      if (expect_write && expect_addr == '0) assert (write_tag == ref_fire_beat);
      assert (!(dut.write_valid && dut.read_pending));
    end
  end

  // DESIGN INVARIANTS
  // They tie the capture state and the counters of the design to the
  // reference, so that induction needs only the depth of the comparator.
  always_comb begin
    if (rst_n) begin
      assert (dut.armed == ref_armed);
      if (ref_armed) begin
        assert (dut.trigger == ref_trigger);
        assert (dut.target == ref_target);
        assert (dut.source_raw == ref_arm_source);
      end
      assert (dut.capturing == ref_capturing);
      if (ref_capturing) begin
        assert (dut.age == ref_since);
        assert (dut.source_raw == ref_source);
      end
      assert (!(ref_armed && ref_capturing));
      assert (!ref_active || ref_since != '0);
      if (ref_active) assert (beat == ref_fire_beat + tag_t'(ref_since));
      assert (!ref_active || ref_since <= write_first + age_t'(SNAP_BEATS - 1));
      assert (dut.write_addr == (expect_write ? expect_addr : '0));
      assert (dut.done == ref_done);
      assert (dut.first == ref_first);
      assert (dut.count_previous == cycle_last);
      if (ref_fresh) assert (ref_armed);
      if (ref_dropped) assert (!ref_armed && !ref_active);
    end
  end

  // COVERS
  always_comb begin
    if (rst_n) begin
      cover (ref_fire && ref_trigger == SNAP_TRIG_INDEX && !ref_fresh);
      cover (ref_fire && ref_trigger == SNAP_TRIG_INDEX && ref_fresh &&
             count[INDEX_W-1:LANE_BITS] != ref_target);
      cover (ref_fire && ref_trigger == SNAP_TRIG_INDEX && dut.realign_previous);
      cover (ref_fire && ref_trigger == SNAP_TRIG_MARKER && !ref_fresh);
      cover (ref_fire && ref_trigger == SNAP_TRIG_NOW);
      cover (ref_cancel_realign && write_arm);
      cover (ref_cancel_write);
      cover (ref_armed && realign && ref_trigger == SNAP_TRIG_NOW);
      cover (expect_write && expect_addr == '0 && ref_source);
      cover (expect_write && expect_addr == '0 && !ref_source);
    end
  end

endmodule

// The buffer RAM is left out. Its read data is undriven, which the formal
// flow turns into a free value, since the data read back is not checked.
module bdl_ram_sp
  import bdl_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      ram_request,
    input  logic                      ram_write,
    input  logic [   SNAP_ADDR_W-1:0] ram_addr,
    input  logic [LANES*SAMPLE_W-1:0] ram_write_data,
    output logic [LANES*SAMPLE_W-1:0] ram_read_data
);
endmodule
