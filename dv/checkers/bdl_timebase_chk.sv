module bdl_timebase_chk
  import bdl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic sysref,

    input logic      tb_front_valid_s1,
    input bdl_side_t tb_front_side_s1,

    input logic             loop_tb_win_start_next,
    input logic             loop_tb_win_last_next,
    input logic             loop_tb_win_abort_next,
    input logic             loop_tb_upd_land_next,
    input logic             tb_loop_stop_next,
    input logic             tb_loop_resume_next,
    input logic             tb_loop_resume_lead,
    input logic             tb_fire,
    input logic [LANES-1:0] tb_trim_strobe_next,

    input logic [          1:0] regs_tb_sysref_mode,
    input logic                 regs_tb_sysref_arm,
    input logic                 tb_regs_sysref_arm_clear,
    input logic [         23:0] regs_tb_sysref_period,
    // RELOAD bits [3:0] are ignored by definition
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [  INDEX_W-1:0] regs_tb_reload,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [          5:0] regs_tb_marker_shift,
    input logic [L_APPLY_W-1:0] regs_l_apply,
    input logic [  INDEX_W-1:0] tb_regs_count,
    input logic [  INDEX_W-1:0] tb_regs_capture,

    input logic                         regs_tb_commit_start,
    input bdl_commit_op_t               regs_tb_commit_op,
    input logic           [INDEX_W-1:0] regs_tb_commit_n,
    input logic                         regs_tb_commit_go,
    input logic                         tb_regs_lead_short,
    input logic           [INDEX_W-1:0] tb_regs_commit_n_now,
    input logic                         tb_regs_commit_armed,
    input logic                         tb_regs_commit_fired,
    input logic                         tb_regs_sched_stopped,
    input logic                         tb_regs_evt_landed,
    input logic                         tb_regs_evt_cancelled,
    input logic                         tb_regs_evt_realign
);

  typedef logic [CYCLE_W-1:0] cycle_t;

  // CYCLES SINCE RESET
  longint unsigned clock;
  logic started;
  logic [INDEX_W-1:0] count_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clock <= 0;
      started <= 1'b0;
      count_before <= '0;
    end else begin
      clock <= clock + 1;
      started <= tb_front_valid_s1;
      count_before <= tb_regs_count;
    end
  end

  // SYSREF REFERENCE
  logic sysref_now;
  logic sysref_before;
  longint unsigned phase;  // p of the previous cycle
  longint unsigned phase_expected;
  logic edge_expected;
  logic realign_expected;
  logic [INDEX_W-1:0] count_expected;
  logic [INDEX_W-1:0] marker_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sysref_now <= 1'b0;
      sysref_before <= 1'b0;
      phase <= 0;
    end else begin
      sysref_now <= sysref;
      sysref_before <= sysref_now;
      phase <= tb_front_side_s1.realign ? 0 : phase_expected;
    end
  end

  always_comb begin
    if (!started) phase_expected = 0;
    else if (longint'(phase) >= longint'(regs_tb_sysref_period) - 1) phase_expected = 0;
    else phase_expected = phase + 1;
    edge_expected = sysref_now && !sysref_before;
    realign_expected = edge_expected &&
        ((regs_tb_sysref_mode == 2'd1 && regs_tb_sysref_arm) ||
         (regs_tb_sysref_mode == 2'd2 && phase_expected != 0));
    count_expected = started ? count_before + 64'd16 : '0;
    marker_mask = (64'd1 << regs_tb_marker_shift) - 64'd1;
  end

  // COUNTER
  a_count_low_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    tb_front_valid_s1 |-> tb_regs_count[3:0] == 4'd0);

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    tb_front_valid_s1 && !tb_front_side_s1.realign |-> tb_regs_count == count_expected);

  a_count_reload :
  assert property (@(posedge clk) disable iff (!rst_n)
    tb_front_side_s1.realign |-> tb_regs_count == {regs_tb_reload[INDEX_W-1:4], 4'd0});

  a_realign :
  assert property (@(posedge clk) disable iff (!rst_n)
    tb_front_valid_s1 |-> tb_front_side_s1.realign == realign_expected);

  a_realign_event :
  assert property (@(posedge clk) disable iff (!rst_n)
    tb_regs_evt_realign == tb_front_side_s1.realign);

  a_arm_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    tb_regs_sysref_arm_clear == (tb_front_side_s1.realign && regs_tb_sysref_mode == 2'd1));

  a_capture :
  assert property (@(posedge clk) disable iff (!rst_n)
    tb_front_valid_s1 && edge_expected |-> tb_regs_capture == count_expected);

  a_capture_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
    tb_front_valid_s1 && started && !edge_expected |-> $stable(
      tb_regs_capture
  ));

  a_marker :
  assert property (@(posedge clk) disable iff (!rst_n)
    tb_front_valid_s1 |-> tb_front_side_s1.marker == ((tb_regs_count & marker_mask) == '0));

  a_valid_stays :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> tb_front_valid_s1);

  a_loop_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
    started |-> tb_front_side_s1.win_start == $past(
      loop_tb_win_start_next
  ) && tb_front_side_s1.win_last == $past(
      loop_tb_win_last_next
  ) && tb_front_side_s1.win_abort == $past(
      loop_tb_win_abort_next
  ) && tb_front_side_s1.upd_land == $past(
      loop_tb_upd_land_next
  ));

  // COMMIT REFERENCE
  // The reference keeps F as an absolute cycle number and compares it with
  // the counter, independently of the countdown in the design.
  bdl_commit_op_t request_op;
  logic [INDEX_W-1:0] request_n;
  longint unsigned request_clock;
  logic [1:0] realign_history;
  logic model_armed;
  logic model_fired;
  logic model_stopped;
  cycle_t model_fire_cycle;
  logic [3:0] model_lane;
  longint unsigned model_stop_clock;
  longint unsigned model_fire_clock;
  logic [LANES-1:0] model_seen;
  logic cancel_by_write;
  logic schedule_stopped;  // from reset or a stop to the next window start
  logic stop_now;

  cycle_t cycle_now;
  cycle_t next_cycle;
  cycle_t request_fire;
  cycle_t request_lead;  // F - now on the response cycle
  logic [COMMIT_WAIT-2:0] start_history;
  logic response;
  logic last_access;
  logic lead_short_expected;
  logic arming;
  cycle_t fire_arming;
  logic cancel_acting;  // a CANCEL that takes effect on the next cycle
  longint unsigned since_fire;
  longint unsigned landing;  // cycles from F to n
  logic [LANES-1:0] mask_low;
  logic [LANES-1:0] strobe_expected;
  logic [LANES-1:0] commit_mask_expected;
  logic landed_expected;
  logic stop_expected;

  always_comb begin
    cycle_now = tb_regs_count[INDEX_W-1:4];
    next_cycle = cycle_now + 1'b1;
    request_fire = request_n[INDEX_W-1:4] - CYCLE_W'(regs_l_apply) - CYCLE_W'(COMMIT_PREP);
    request_lead = request_fire - next_cycle - 1'b1;
    response = start_history[COMMIT_WAIT-2];
    last_access = clock == request_clock + longint'(COMMIT_WAIT);
    arming = regs_tb_commit_go && (request_op.arm || request_op.now);
    fire_arming = request_op.now ? next_cycle + CYCLE_W'(COMMIT_MIN_LEAD) : request_fire;
    cancel_acting = regs_tb_commit_go && request_op.cancel && model_armed && !tb_fire &&
        !tb_front_side_s1.realign;

    since_fire = clock - model_fire_clock;
    landing = longint'(regs_l_apply) + longint'(COMMIT_PREP);
    mask_low = LANES'((32'd1 << model_lane) - 1);
    strobe_expected = '0;
    commit_mask_expected = '0;
    landed_expected = 1'b0;
    if (model_fired) begin
      if (since_fire == longint'(COMMIT_PREP) - 2) strobe_expected = ~mask_low;
      if (since_fire == longint'(COMMIT_PREP) - 1) strobe_expected = mask_low;
      if (since_fire == landing) commit_mask_expected = ~mask_low;
      if (since_fire == landing + 1) commit_mask_expected = mask_low;
      landed_expected = since_fire == landing + longint'(model_lane != 0);
    end
    lead_short_expected = request_lead[CYCLE_W-1] || request_lead < CYCLE_W'(COMMIT_MIN_LEAD);
    stop_expected = (arming && fire_arming - next_cycle == CYCLE_W'(COMMIT_MIN_LEAD)) ||
        (model_armed && !tb_front_side_s1.realign && !cancel_acting &&
         model_fire_cycle - next_cycle == CYCLE_W'(COMMIT_MIN_LEAD));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_op <= '0;
      request_n <= '0;
      request_clock <= '1;
      realign_history <= '0;
      start_history <= '0;
      model_armed <= 1'b0;
      model_fired <= 1'b0;
      model_stopped <= 1'b0;
      model_fire_cycle <= '0;
      model_lane <= '0;
      model_stop_clock <= 0;
      model_fire_clock <= 0;
      model_seen <= '0;
      cancel_by_write <= 1'b0;
      schedule_stopped <= 1'b1;
      stop_now <= 1'b0;
    end else begin
      stop_now <= tb_loop_stop_next;
      if (tb_loop_stop_next) schedule_stopped <= 1'b1;
      else if (tb_front_side_s1.win_start && !stop_now) schedule_stopped <= 1'b0;
      realign_history <= {realign_history[0], tb_front_side_s1.realign};
      start_history   <= {start_history[COMMIT_WAIT-3:0], regs_tb_commit_start};
      cancel_by_write <= cancel_acting;
      if (regs_tb_commit_start) begin
        request_op <= regs_tb_commit_op;
        request_n <= regs_tb_commit_n;
        request_clock <= clock;
      end

      if (arming) begin
        model_armed <= 1'b1;
        model_fire_cycle <= fire_arming;
        model_lane <= request_op.now ? 4'd0 : request_n[3:0];
      end else if (tb_fire || tb_front_side_s1.realign || cancel_acting) begin
        model_armed <= 1'b0;
      end

      if (tb_loop_stop_next) begin
        model_stopped <= 1'b1;
        model_stop_clock <= clock + 1;
      end else if (tb_regs_evt_cancelled || tb_regs_evt_landed) begin
        model_stopped <= 1'b0;
      end

      if (tb_fire) begin
        model_fired <= 1'b1;
        model_fire_clock <= clock;
        model_seen <= '0;
      end else if (tb_regs_evt_landed) begin
        model_fired <= 1'b0;
      end else begin
        model_seen <= model_seen | tb_front_side_s1.commit_mask;
      end
    end
  end

  // ARMING
  // The count of the start cycle is exact only without a realignment on t-4
  // to t-2, which refuses the access anyway.
  a_start_valid :
  assert property (@(posedge clk) disable iff (!rst_n) regs_tb_commit_start |-> tb_front_valid_s1);

  a_lead_short :
  assert property (@(posedge clk) disable iff (!rst_n)
    response && realign_history == '0 && !tb_front_side_s1.realign |->
        tb_regs_lead_short == lead_short_expected);

  a_now_index :
  assert property (@(posedge clk) disable iff (!rst_n)
    arming && request_op.now |-> tb_regs_commit_n_now ==
        {next_cycle + CYCLE_W'(COMMIT_MIN_LEAD) + CYCLE_W'(regs_l_apply) + CYCLE_W'(COMMIT_PREP),
         4'd0});

  a_go_last_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) regs_tb_commit_go |-> last_access);

  a_single_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(tb_regs_commit_armed && tb_regs_commit_fired));

  a_armed_level :
  assert property (@(posedge clk) disable iff (!rst_n)
    tb_regs_commit_armed == (model_armed && !tb_fire && !tb_front_side_s1.realign) &&
        tb_regs_commit_fired == ((model_fired && !tb_regs_evt_landed) || tb_fire));

  // FIRING AND CANCELLATION
  a_fire_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
    tb_fire == (model_armed && cycle_now == model_fire_cycle && !tb_front_side_s1.realign));

  a_cancel_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    tb_regs_evt_cancelled == ((model_armed && tb_front_side_s1.realign) || cancel_by_write));

  a_resume_lead :
  assert property (@(posedge clk) disable iff (!rst_n)
    tb_loop_resume_lead == (tb_regs_evt_cancelled && model_stopped));

  // SCHEDULE STOP
  a_stop_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) tb_loop_stop_next == stop_expected);

  a_stop_lead :
  assert property (@(posedge clk) disable iff (!rst_n)
    tb_fire |-> model_stopped && clock - model_stop_clock >= longint'(COMMIT_MIN_LEAD));

  a_stopped_level :
  assert property (@(posedge clk) disable iff (!rst_n)
    tb_regs_sched_stopped == (schedule_stopped && (stop_now || !tb_front_side_s1.win_start)));

  // LANDING
  a_strobe_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) tb_trim_strobe_next == strobe_expected);

  a_commit_mask_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    tb_front_side_s1.commit_mask == commit_mask_expected);

  a_commit_mask_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    (tb_front_side_s1.commit_mask & model_seen) == '0);

  a_commit_mask_all :
  assert property (@(posedge clk) disable iff (!rst_n)
    tb_regs_evt_landed |-> (model_seen | tb_front_side_s1.commit_mask) == '1);

  a_landed_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    tb_regs_evt_landed == landed_expected && tb_loop_resume_next == landed_expected);

  // LANDING REFERENCE
  // Expected landing from N and L_apply alone. Landing is timed in cycles
  // from F, because a commit that has fired completes whatever the counter
  // does afterwards.
  logic reference_armed;
  logic reference_fired;
  cycle_t reference_fire;  // F = n - L_apply - 8
  logic [3:0] reference_lane;  // f
  logic [L_APPLY_W-1:0] reference_l_apply;
  logic [7:0] reference_since;  // cycles since F
  logic [LANES-1:0] reference_seen;

  cycle_t arm_n;
  cycle_t arm_fire;
  cycle_t arm_lead;
  logic reference_cancel;
  logic reference_fire_now;
  logic [7:0] reference_landing;  // n - F
  logic reference_last;
  logic [LANES-1:0] reference_low;
  logic [LANES-1:0] reference_mask;
  logic [LANES-1:0] reference_strobe;

  always_comb begin
    arm_n = request_op.now ?
        next_cycle + CYCLE_W'(COMMIT_MIN_LEAD) + CYCLE_W'(regs_l_apply) + CYCLE_W'(COMMIT_PREP) :
        request_n[INDEX_W-1:4];
    arm_fire = arm_n - CYCLE_W'(regs_l_apply) - CYCLE_W'(COMMIT_PREP);
    arm_lead = arm_fire - next_cycle;
    reference_fire_now = reference_armed && cycle_now == reference_fire &&
        !tb_front_side_s1.realign;
    reference_cancel = regs_tb_commit_go && request_op.cancel && reference_armed &&
        !tb_front_side_s1.realign && !reference_fire_now;

    reference_landing = 8'(reference_l_apply) + 8'(COMMIT_PREP);
    reference_last = reference_fired &&
        reference_since == reference_landing + 8'(reference_lane != 0);
    reference_low = LANES'((32'd1 << reference_lane) - 1);
    reference_mask = '0;
    reference_strobe = '0;
    if (reference_fired && reference_since == reference_landing) reference_mask = ~reference_low;
    if (reference_fired && reference_since == reference_landing + 1) reference_mask = reference_low;
    if (reference_fired && reference_since == 8'(COMMIT_PREP - 2))
      reference_strobe = ~reference_low;
    if (reference_fired && reference_since == 8'(COMMIT_PREP - 1)) reference_strobe = reference_low;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reference_armed <= 1'b0;
      reference_fired <= 1'b0;
      reference_fire <= '0;
      reference_lane <= '0;
      reference_l_apply <= '0;
      reference_since <= '0;
      reference_seen <= '0;
    end else begin
      if (arming) begin
        reference_armed <= 1'b1;
        reference_fire <= arm_fire;
        reference_lane <= request_op.now ? 4'd0 : request_n[3:0];
        reference_l_apply <= regs_l_apply;
      end else if (reference_fire_now || tb_front_side_s1.realign || reference_cancel) begin
        reference_armed <= 1'b0;
      end

      if (reference_fire_now) begin
        reference_fired <= 1'b1;
        reference_since <= 8'd1;
        reference_seen  <= '0;
      end else if (reference_last) begin
        reference_fired <= 1'b0;
      end else if (reference_fired) begin
        reference_since <= reference_since + 1'b1;
        reference_seen  <= reference_seen | tb_front_side_s1.commit_mask;
      end
    end
  end

  // ARMED COMMIT LANDING
  a_land_arm_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    arming |-> !reference_armed && (!reference_fired || reference_last));

  a_land_arm_lead :
  assert property (@(posedge clk) disable iff (!rst_n)
    arming |-> !arm_lead[CYCLE_W-1] && arm_lead >= CYCLE_W'(COMMIT_MIN_LEAD));

  a_land_fire :
  assert property (@(posedge clk) disable iff (!rst_n) tb_fire == reference_fire_now);

  a_land_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
    tb_front_side_s1.commit_mask == reference_mask);

  a_land_lane_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    (tb_front_side_s1.commit_mask & reference_seen) == '0);

  a_land_lane_all :
  assert property (@(posedge clk) disable iff (!rst_n)
    reference_last |-> (tb_front_side_s1.commit_mask | reference_seen) == '1);

  a_land_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) tb_trim_strobe_next == reference_strobe);

endmodule


bind bdl_timebase bdl_timebase_chk timebase_chk (.*);
