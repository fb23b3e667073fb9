module bdl_timebase_formal
  import bdl_pkg::*;
#(
    parameter int LOW_W = CYCLE_W / 2,
    parameter int MIN_LEAD = COMMIT_MIN_LEAD
) (
    input logic clk,

    input logic sysref,
    input logic loop_tb_win_start_next,
    input logic loop_tb_win_last_next,
    input logic loop_tb_win_abort_next,
    input logic loop_tb_upd_land_next,

    input logic [        1:0] regs_tb_sysref_mode,
    input logic               regs_tb_sysref_arm,
    input logic [       23:0] regs_tb_sysref_period,
    input logic [INDEX_W-1:0] regs_tb_reload,
    input logic [        5:0] regs_tb_marker_shift,
    input logic [INDEX_W-1:0] regs_tb_commit_n,

    input logic                           write_commit,        // COMMIT_CTRL access begins
    input bdl_commit_op_t                 write_op,
    input logic                           write_l_apply,
    input logic           [L_APPLY_W-1:0] write_l_apply_value
);

  localparam int LANE_BITS = INDEX_W - CYCLE_W;

  typedef logic [CYCLE_W-1:0] cycle_t;
  typedef logic [LANE_BITS-1:0] lane_t;

  // RESET
  // The harness starts in reset for one cycle and never resets again.
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // REGISTER FILE SIDE
  logic regs_tb_commit_start;
  bdl_commit_op_t regs_tb_commit_op;
  logic regs_tb_commit_go;
  logic [L_APPLY_W-1:0] regs_l_apply;
  logic [1:0] access_wait;  // cycles into a COMMIT_CTRL access
  bdl_commit_op_t access_op;
  logic access_multiple;
  logic access_arming;
  logic commit_busy;
  logic commit_refuse;
  logic commit_refused;  // registered on the response edge
  logic realign_d1;
  logic realign_d2;

  logic tb_front_valid_s1;
  bdl_raw_beat_t tb_front_beat_s1;
  bdl_side_t tb_front_side_s1;
  logic tb_loop_stop_next;
  logic tb_loop_resume_next;
  logic tb_loop_resume_lead;
  logic tb_fire;
  logic [LANES-1:0] tb_trim_strobe_next;
  logic tb_regs_sysref_arm_clear;
  logic [INDEX_W-1:0] tb_regs_count;
  logic [INDEX_W-1:0] tb_regs_capture;
  logic tb_regs_lead_short;
  logic [INDEX_W-1:0] tb_regs_commit_n_now;
  logic tb_regs_commit_armed;
  logic tb_regs_commit_fired;
  logic tb_regs_sched_stopped;
  logic tb_regs_evt_landed;
  logic tb_regs_evt_cancelled;
  logic tb_regs_evt_realign;

  // The refusal is decided on the response cycle and registered, and a
  // realignment on the last access cycle keeps an arming from going ahead.
  always_comb begin
    commit_busy = tb_regs_commit_armed || tb_regs_commit_fired;
    regs_tb_commit_start = rst_n && write_commit && access_wait == '0 && tb_front_valid_s1;
    regs_tb_commit_op = regs_tb_commit_start ? write_op : access_wait != '0 ? access_op : '0;
    access_multiple = (access_op.arm && access_op.now) || (access_op.arm && access_op.cancel) ||
        (access_op.now && access_op.cancel);
    access_arming = access_op.arm || access_op.now;
    commit_refuse = access_multiple ||
        (access_arming && (commit_busy || tb_regs_evt_realign || realign_d1 || realign_d2)) ||
        (access_op.arm && tb_regs_lead_short);
    regs_tb_commit_go = access_wait == 2'(COMMIT_WAIT) && access_op != '0 && !commit_refused &&
        !(access_arming && tb_regs_evt_realign);
  end

  // One APB access at a time, and L_APPLY writes are refused while a commit is live
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_wait <= '0;
      access_op <= '0;
      regs_l_apply <= '0;
      commit_refused <= 1'b0;
      realign_d1 <= 1'b0;
      realign_d2 <= 1'b0;
    end else begin
      realign_d1 <= tb_regs_evt_realign;
      realign_d2 <= realign_d1;
      if (access_wait == 2'(COMMIT_WAIT - 1)) commit_refused <= commit_refuse;
      if (regs_tb_commit_start) begin
        access_wait <= 2'd1;
        access_op   <= write_op;
      end else if (access_wait != '0) begin
        access_wait <= access_wait == 2'(COMMIT_WAIT) ? '0 : access_wait + 1'b1;
      end
      if (write_l_apply && !write_commit && access_wait == '0 && !commit_busy) begin
        regs_l_apply <= write_l_apply_value;
      end
    end
  end

  // DESIGN
  bdl_timebase #(
      .LOW_W   (LOW_W),
      .MIN_LEAD(MIN_LEAD)
  ) dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .adc_code                ('0),
      .adc_ovr                 ('0),
      .sysref                  (sysref),
      .tb_front_valid_s1       (tb_front_valid_s1),
      .tb_front_beat_s1        (tb_front_beat_s1),
      .tb_front_side_s1        (tb_front_side_s1),
      .loop_tb_win_start_next  (loop_tb_win_start_next),
      .loop_tb_win_last_next   (loop_tb_win_last_next),
      .loop_tb_win_abort_next  (loop_tb_win_abort_next),
      .loop_tb_upd_land_next   (loop_tb_upd_land_next),
      .tb_loop_stop_next       (tb_loop_stop_next),
      .tb_loop_resume_next     (tb_loop_resume_next),
      .tb_loop_resume_lead     (tb_loop_resume_lead),
      .tb_fire                 (tb_fire),
      .tb_trim_strobe_next     (tb_trim_strobe_next),
      .regs_tb_sysref_mode     (regs_tb_sysref_mode),
      .regs_tb_sysref_arm      (regs_tb_sysref_arm),
      .tb_regs_sysref_arm_clear(tb_regs_sysref_arm_clear),
      .regs_tb_sysref_period   (regs_tb_sysref_period),
      .regs_tb_reload          (regs_tb_reload),
      .regs_tb_marker_shift    (regs_tb_marker_shift),
      .regs_l_apply            (regs_l_apply),
      .tb_regs_count           (tb_regs_count),
      .tb_regs_capture         (tb_regs_capture),
      .regs_tb_commit_start    (regs_tb_commit_start),
      .regs_tb_commit_op       (regs_tb_commit_op),
      .regs_tb_commit_n        (regs_tb_commit_n),
      .regs_tb_commit_go       (regs_tb_commit_go),
      .tb_regs_lead_short      (tb_regs_lead_short),
      .tb_regs_commit_n_now    (tb_regs_commit_n_now),
      .tb_regs_commit_armed    (tb_regs_commit_armed),
      .tb_regs_commit_fired    (tb_regs_commit_fired),
      .tb_regs_sched_stopped   (tb_regs_sched_stopped),
      .tb_regs_evt_landed      (tb_regs_evt_landed),
      .tb_regs_evt_cancelled   (tb_regs_evt_cancelled),
      .tb_regs_evt_realign     (tb_regs_evt_realign)
  );

  // REFERENCE TIMEBASE
  logic   realign;
  cycle_t count;  // cyc(c) without realignment on this cycle
  cycle_t cycle_now;

  always_comb begin
    realign   = tb_front_side_s1.realign;
    cycle_now = realign ? regs_tb_reload[INDEX_W-1:LANE_BITS] : count;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) count <= '0;
    else if (tb_front_valid_s1) count <= cycle_now + 1'b1;
  end

  // REFERENCE COMMIT
  logic [INDEX_W-1:0] access_n;
  logic arming;
  logic cancelling;
  cycle_t now_next;  // the cycle the access acts on
  cycle_t arm_n;
  cycle_t arm_fire;
  cycle_t arm_lead;  // F - now
  cycle_t response_lead;  // F - now seen from the response cycle
  logic expect_fire;

  logic armed;
  logic fired;
  cycle_t fire_cycle;  // F = n - L_apply - 8
  lane_t lane;  // f
  logic [L_APPLY_W-1:0] l_apply;
  logic [7:0] since_fire;
  logic [7:0] landing;  // n - F
  logic last_landing;
  logic [LANES-1:0] lanes_high;
  logic [LANES-1:0] lanes_low;
  logic [LANES-1:0] lanes_seen;
  logic [LANES-1:0] expect_mask;
  logic [LANES-1:0] expect_strobe;

  always_ff @(posedge clk) begin
    if (regs_tb_commit_start) access_n <= regs_tb_commit_n;
  end

  // Arming, firing and cancellation
  always_comb begin
    arming = regs_tb_commit_go && (access_op.arm || access_op.now);
    cancelling = regs_tb_commit_go && access_op.cancel && armed && !realign && !expect_fire;
    now_next = cycle_now + 1'b1;
    arm_n = access_op.now ? now_next + CYCLE_W'(MIN_LEAD) + CYCLE_W'(regs_l_apply) +
        CYCLE_W'(COMMIT_PREP) : access_n[INDEX_W-1:LANE_BITS];
    arm_fire = arm_n - CYCLE_W'(regs_l_apply) - CYCLE_W'(COMMIT_PREP);
    arm_lead = arm_fire - now_next;
    response_lead = access_n[INDEX_W-1:LANE_BITS] - CYCLE_W'(regs_l_apply) -
        CYCLE_W'(COMMIT_PREP) - cycle_now - CYCLE_W'(2);
    expect_fire = armed && cycle_now == fire_cycle && !realign;

    landing = 8'(l_apply) + 8'(COMMIT_PREP);
    last_landing = fired && since_fire == landing + 8'(lane != '0);
    lanes_low = LANES'((32'd1 << lane) - 1);
    lanes_high = ~lanes_low;

    // Lanes f to 15 on cycle n and lanes 0 to f-1 on n + 1
    expect_mask = '0;
    if (fired && since_fire == landing) expect_mask = lanes_high;
    if (fired && since_fire == landing + 1'b1) expect_mask = lanes_low;

    // Requests two cycles ahead of E_(n - L_apply) and E_(n + 1 - L_apply),
    // because the DTC port flops sit between them and the pins
    expect_strobe = '0;
    if (fired && since_fire == 8'(COMMIT_PREP - 2)) expect_strobe = lanes_high;
    if (fired && since_fire == 8'(COMMIT_PREP - 1)) expect_strobe = lanes_low;
  end

  // Landing is timed from F in cycles, because a commit that has fired
  // completes whatever the counter does afterwards.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed <= 1'b0;
      fired <= 1'b0;
      fire_cycle <= '0;
      lane <= '0;
      l_apply <= '0;
      since_fire <= '0;
      lanes_seen <= '0;
    end else begin
      if (arming) begin
        armed <= 1'b1;
        fire_cycle <= arm_fire;
        lane <= access_op.now ? '0 : access_n[LANE_BITS-1:0];
        l_apply <= regs_l_apply;
      end else if (expect_fire || realign || cancelling) begin
        armed <= 1'b0;
      end

      if (expect_fire) begin
        fired <= 1'b1;
        since_fire <= 8'd1;
        lanes_seen <= '0;
      end else if (last_landing) begin
        fired <= 1'b0;
      end else if (fired) begin
        since_fire <= since_fire + 1'b1;
        lanes_seen <= lanes_seen | tb_front_side_s1.commit_mask;
      end
    end
  end

  // COMMIT PROPERTIES
  always_comb begin
    if (rst_n) begin
      if (tb_front_valid_s1) assert (tb_regs_count == {cycle_now, LANE_BITS'(0)});
      if (arming) assert (!armed && (!fired || last_landing));
      if (arming) assert (!arm_lead[CYCLE_W-1] && arm_lead >= CYCLE_W'(MIN_LEAD));
      if (arming && access_op.now) assert (tb_regs_commit_n_now == {arm_n, LANE_BITS'(0)});
      if (access_wait == 2'(COMMIT_WAIT - 1) && !realign && !realign_d1 && !realign_d2) begin
        assert (tb_regs_lead_short ==
            (response_lead[CYCLE_W-1] || response_lead < CYCLE_W'(MIN_LEAD)));
      end
      assert (tb_fire == expect_fire);
      assert (tb_front_side_s1.commit_mask == expect_mask);
      assert ((tb_front_side_s1.commit_mask & lanes_seen) == '0);
      if (last_landing) assert ((tb_front_side_s1.commit_mask | lanes_seen) == '1);
      assert (tb_trim_strobe_next == expect_strobe);
    end
  end

  // REFERENCE INVARIANTS
  always_comb begin
    if (rst_n) begin
      assert (!(armed && fired));
      assert (!fired || (since_fire != '0 && since_fire <= landing + 8'(lane != '0)));
      if (armed || fired) assert (regs_l_apply == l_apply);
      if (fired) assert (lanes_seen == (since_fire > landing ? lanes_high : '0));
      assert (access_wait <= 2'(COMMIT_WAIT));
    end
  end

  // DESIGN INVARIANTS
  // These tie the countdown and landing counters of the design to the
  // reference, so that induction needs no more depth than the access.
  always_comb begin
    if (rst_n) begin
      assert ({dut.count_high, dut.count_low} == count);
      assert (dut.count_low_full == (dut.count_low == '1));
      assert (dut.armed == armed);
      assert (dut.fired == fired);
      if (armed) begin
        assert ({dut.remaining_high, dut.remaining_low} == fire_cycle - count);
        assert (dut.remaining_low_zero == (dut.remaining_low == '0));
        assert (dut.remaining_high_zero == (dut.remaining_high == '0));
      end
      assert (dut.fire_due == (armed && count == fire_cycle));
      if (armed || fired) assert (dut.commit_lane == lane);
      if (fired) assert (dut.land_count == since_fire);
    end
  end

  // COVERS
  always_comb begin
    if (rst_n) begin
      cover (last_landing && lane != '0);
      cover (last_landing && lane == '0 && l_apply != '0);
      cover (arming && access_op.now && regs_l_apply != '0);
      cover (armed && realign);
      cover (armed && realign && count == fire_cycle);
      cover (cancelling && count + 1'b1 == fire_cycle);
      cover (fired && realign);
      cover (arming && since_fire != '0);
    end
  end

endmodule
