module bdl_trim_formal
  import bdl_pkg::*;
(
    input logic clk,

    input logic [L_APPLY_W-1:0] l_apply,  // held for the whole run
    input logic [   LANE_W-1:0] watch,    // lane under proof, held for the whole run

    input logic              decide,
    input logic              fire,
    input logic [LANE_W-1:0] fire_offset,  // f = N mod 16 of a commit firing now
    input logic              restart,

    input bdl_cal_cfg_t                regs_cal_cfg,
    input bdl_cal_cfg_t                regs_shadow_cfg,
    input logic         [CFG_REGS-1:0] regs_dirty_cfg,

    input logic [LANES-1:0][TOTAL_W-1:0] regs_shadow_skew,
    input logic [LANES-1:0][  DTC_W-1:0] regs_shadow_dtc,
    input logic [LANES-1:0]              regs_dirty_skew,
    input logic [LANES-1:0]              regs_dirty_dtc,

    input logic          loop_trim_cmd_valid,
    input bdl_skew_cmd_t loop_trim_cmd
);

  localparam int TRIM_Q_DIRTY = (int'(REG_TRIM_Q) - int'(REG_CAL_CTRL)) / 4;
  localparam int AGE_W = 8;
  localparam int WIDE_W = 24;  // q Q + c and its differences, with room to spare
  localparam int TO_FILTER = 11;  // stage 1 to the stage-12 skew multiply
  localparam int DECIDE_LEAD = 3;  // decision on X - L_apply - 3
  localparam int FIRE_LEAD = COMMIT_PREP;  // firing on n - L_apply - 8
  localparam int RESTART_QUIET = 4;  // restart pipeline

  localparam int PRODUCT_W = DTC_W + Q_W + 1;

  typedef logic signed [DTC_W-1:0] code_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [TOTAL_W-1:0] total_t;
  typedef logic signed [SKEW_W-1:0] coef_t;
  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef logic [AGE_W-1:0] age_t;

  localparam wide_t C_MAX = WIDE_W'((1 << (SKEW_W - 1)) - 1);
  localparam wide_t C_MIN = -WIDE_W'(1 << (SKEW_W - 1));

  function automatic wide_t clamp_coef(wide_t value);
    if (value > C_MAX) return C_MAX;
    if (value < C_MIN) return C_MIN;
    return value;
  endfunction

  // RESET
  // The harness starts in reset for one cycle and never resets again.
  logic rst_n = 1'b0;
  logic [1:0] boot;  // 1 on trim cycle 0, 2 on trim cycle 1 (the reset strobe)

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
    if (!rst_n) boot <= 2'd1;
    else if (boot != 2'd3) boot <= boot + 1'b1;
  end

  // RUN CONSTANTS
  logic [L_APPLY_W-1:0] l_apply_held;
  logic [LANE_W-1:0] watch_held;

  always_ff @(posedge clk) begin
    l_apply_held <= l_apply;
    watch_held   <= watch;
  end

  // SCHEDULE
  logic update_live;
  age_t update_age;  // cycles since the decision
  logic commit_live;
  age_t commit_age;  // cycles since firing
  logic [LANE_W-1:0] commit_offset;
  logic [3:1] kick;  // firing or restart, 1 to 3 cycles ago
  logic kick_commit;
  age_t restart_age;

  age_t update_land;  // X at stage 1, in cycles from the decision
  age_t commit_land;  // landing beat of the watched lane at stage 1
  logic watch_below;  // the watched lane lands on n + 1
  logic [LANES-1:0] lanes_low;
  logic [LANES-1:0] commit_mask_s12;
  logic update_event_s12;

  logic loop_trim_decide;
  logic tb_fire;
  logic loop_trim_restart;
  logic [LANES-1:0] tb_trim_strobe_next;

  assign loop_trim_decide = decide;
  assign tb_fire = fire;
  assign loop_trim_restart = restart;

  always_comb begin
    update_land = age_t'(l_apply) + age_t'(DECIDE_LEAD);
    watch_below = watch < commit_offset;
    commit_land = age_t'(l_apply) + age_t'(FIRE_LEAD) + age_t'(watch_below);
    lanes_low = LANES'((32'd1 << commit_offset) - 1);

    // Requests two cycles ahead of E_(n - L_apply) and E_(n + 1 - L_apply),
    // as the timebase drives them
    tb_trim_strobe_next = '0;
    if (commit_live && commit_age == age_t'(FIRE_LEAD - 2)) tb_trim_strobe_next = ~lanes_low;
    if (commit_live && commit_age == age_t'(FIRE_LEAD - 1)) tb_trim_strobe_next = lanes_low;

    // Coefficient events of the beat at the skew multiply
    update_event_s12 = update_live && update_age == update_land + age_t'(TO_FILTER);
    commit_mask_s12  = '0;
    if (commit_live && commit_age == age_t'(l_apply) + age_t'(FIRE_LEAD + TO_FILTER)) begin
      commit_mask_s12 = ~lanes_low;
    end
    if (commit_live && commit_age == age_t'(l_apply) + age_t'(FIRE_LEAD + TO_FILTER + 1)) begin
      commit_mask_s12 = lanes_low;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      update_live <= 1'b0;
      update_age <= '0;
      commit_live <= 1'b0;
      commit_age <= '0;
      commit_offset <= '0;
      kick <= '0;
      kick_commit <= 1'b0;
      restart_age <= '1;
    end else begin
      if (loop_trim_decide) begin
        update_live <= 1'b1;
        update_age  <= 1;
      end else if (update_live && update_age == update_land + age_t'(TO_FILTER)) begin
        update_live <= 1'b0;
      end else if (update_live) begin
        update_age <= update_age + 1'b1;
      end

      if (tb_fire) begin
        commit_live <= 1'b1;
        commit_age <= 1;
        commit_offset <= fire_offset;
      end else if (commit_live &&
                   commit_age == age_t'(l_apply) + age_t'(FIRE_LEAD + TO_FILTER + 1)) begin
        commit_live <= 1'b0;
      end else if (commit_live) begin
        commit_age <= commit_age + 1'b1;
      end

      kick <= {kick[2:1], tb_fire || loop_trim_restart};
      if (tb_fire || loop_trim_restart) kick_commit <= tb_fire;
      if (loop_trim_restart) restart_age <= 1;
      else if (restart_age != '1) restart_age <= restart_age + 1'b1;
    end
  end

  // DESIGN
  logic [LANES-1:0] trim_skewfir_c_wr;
  logic [LANES-1:0][SKEW_W-1:0] trim_skewfir_c_val;
  logic [LANES-1:0] skewfir_trim_c_pending;
  logic [LANES*DTC_W-1:0] dtc_code;
  logic [LANES-1:0] dtc_update;
  logic [LANES-1:0][DTC_W-1:0] trim_regs_q;
  logic [LANES-1:0][SKEW_W-1:0] trim_regs_c;
  logic [Q_W-1:0] trim_regs_q_step;
  logic trim_regs_int_limit;
  logic trim_regs_trim_limit;

  bdl_trim #(
      .TRIM_ONLY(1'b0)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_cal_cfg          (regs_cal_cfg),
      .regs_shadow_cfg       (regs_shadow_cfg),
      .regs_dirty_cfg        (regs_dirty_cfg),
      .regs_shadow_skew      (regs_shadow_skew),
      .regs_shadow_dtc       (regs_shadow_dtc),
      .regs_dirty_skew       (regs_dirty_skew),
      .regs_dirty_dtc        (regs_dirty_dtc),
      .tb_fire               (tb_fire),
      .tb_trim_strobe_next   (tb_trim_strobe_next),
      .loop_trim_cmd_valid   (loop_trim_cmd_valid),
      .loop_trim_cmd         (loop_trim_cmd),
      .loop_trim_decide      (loop_trim_decide),
      .loop_tb_win_start_next(1'b0),
      .loop_trim_strobe_next ('0),
      .loop_trim_restart     (loop_trim_restart),
      .trim_skewfir_c_wr     (trim_skewfir_c_wr),
      .trim_skewfir_c_val    (trim_skewfir_c_val),
      .skewfir_trim_c_pending(skewfir_trim_c_pending),
      .dtc_code              (dtc_code),
      .dtc_update            (dtc_update),
      .trim_regs_q           (trim_regs_q),
      .trim_regs_c           (trim_regs_c),
      .trim_regs_q_step      (trim_regs_q_step),
      .trim_regs_int_limit   (trim_regs_int_limit),
      .trim_regs_trim_limit  (trim_regs_trim_limit)
  );

  // Coefficient stage of the skew filter lanes. The sample path has no
  // load and drops out of the proof.
  coef_t [LANES-1:0] c_use;  // coefficient applied to the stage-12 sample
  coef_t [LANES-1:0] c_pending_value;
  coef_t [LANES-1:0] c_active;

  for (genvar k = 0; k < LANES; k++) begin : g_lane
    bdl_skewfir_lane u_lane (
        .clk            (clk),
        .rst_n          (rst_n),
        .c_event_s12    (update_event_s12 || commit_mask_s12[k]),
        .c_wr           (trim_skewfir_c_wr[k]),
        .c_val          (trim_skewfir_c_val[k]),
        .c_pending      (skewfir_trim_c_pending[k]),
        .sample_s5      ('0),
        .ovr_s5         (1'b0),
        .sample_s6      (),
        .ovr_s6         (),
        .sample_s7      (),
        .ovr_s7         (),
        .next_sample_s6 ('0),
        .next_ovr_s6    ('0),
        .prior_sample_s6('0),
        .prior_ovr_s6   ('0),
        .sample_s15     (),
        .tuser_ovr_s15  (),
        .own_ovr_s15    (),
        .deriv_s15      ()
    );

    assign c_use[k] = u_lane.c_use;
    assign c_pending_value[k] = u_lane.c_pending_value;
    assign c_active[k] = u_lane.c_active;
  end

  // WATCHED LANE
  code_t code_now;
  coef_t coef_now;
  code_t port_code;
  logic  port_strobe;

  always_comb begin
    code_now = trim_regs_q[watch];
    coef_now = trim_regs_c[watch];
    port_code = dtc_code[watch*DTC_W+:DTC_W];
    port_strobe = dtc_update[watch];
  end

  // DTC MODEL
  // A strobe at E_c loads the port code, which applies from input cycle
  // c + L_apply on. The port is seen at stage-1 cycle c - 1, so the code
  // takes effect L_apply + 1 cycles after the port strobe.
  logic dtc_known;  // the reset code is in effect
  code_t dtc_effect;  // code in effect for the stage-1 beat of the last cycle
  logic dtc_slot;  // strobed, not yet in effect
  code_t dtc_slot_code;
  logic [L_APPLY_W-1:0] dtc_slot_count;
  logic dtc_apply;
  code_t dtc_now;  // code in effect for the stage-1 beat of this cycle

  always_comb begin
    dtc_apply = dtc_slot && dtc_slot_count == '0;
    dtc_now   = dtc_apply ? dtc_slot_code : dtc_effect;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dtc_known <= 1'b0;
      dtc_slot  <= 1'b0;
    end else begin
      if (port_strobe) begin
        dtc_slot <= 1'b1;
        dtc_slot_code <= port_code;
        dtc_slot_count <= l_apply;
      end else if (dtc_apply) begin
        dtc_slot <= 1'b0;
      end else if (dtc_slot) begin
        dtc_slot_count <= dtc_slot_count - 1'b1;
      end
      if (dtc_apply) begin
        dtc_effect <= dtc_slot_code;
        dtc_known  <= 1'b1;
      end
    end
  end

  // HANDOVER REFERENCE
  // Taken from the trim state on the decision cycle, which holds c after the
  // window's skew updates. Only the inputs of the rule are held, and the
  // results are formed from them.
  logic over;
  logic decide_step;
  logic step;  // the watched lane hands over
  code_t code_before;
  coef_t coef_before;
  logic [Q_W-1:0] step_size;
  logic down;  // c is negative, so the code steps down
  code_t code_after;
  coef_t coef_written;  // c sent to the filter lane
  code_t code_landed;  // code in effect at X

  always_comb begin
    over = (coef_now < 0 ? -wide_t'(coef_now) : wide_t'(coef_now)) > wide_t'(regs_cal_cfg.trim_win);
    decide_step = regs_cal_cfg.trim_en && over &&
        (coef_now < 0 ? code_now != code_t'(DTC_MIN) : code_now != code_t'(DTC_MAX));

    down = coef_before < 0;
    code_after = !step ? code_before : down ? code_before - 1'b1 : code_before + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (loop_trim_decide) begin
      step <= decide_step;
      code_before <= code_now;
      coef_before <= coef_now;
      step_size <= trim_regs_q_step;
    end
    if (update_live && update_age == 1) coef_written <= coef_now;
    if (update_live && update_age == update_land) code_landed <= dtc_now;
  end

  // COMMIT REFERENCE
  // The rule for a lane whose SKEW or DTC is dirty, from the present state
  // and the shadows on the firing cycle.
  logic commit_lands;  // the watched lane's SKEW or DTC is dirty
  logic commit_dtc;
  logic commit_skew;
  code_t commit_code_before;
  coef_t commit_coef_before;
  logic [Q_W-1:0] commit_step_before;
  code_t commit_code_after;
  logic [Q_W-1:0] commit_step_after;
  wide_t commit_skew_total;
  product_t commit_product_before;  // q Q
  product_t commit_product_after;  // q' Q'
  wide_t commit_total_before;
  wide_t commit_unclamped;  // T' - q'Q'
  coef_t commit_coef_after;
  code_t commit_landed;

  // The products are those of the trim's own multiplier for the lane, taken
  // from its pipeline registers, and the harness checks their operands. Two multipliers with equal operands would make the solver
  // prove the multiply twice. q Q + c is below 2^19 in magnitude
  // (64 x 4095 + 32768), so it is formed in the 20 bits of T as the trim
  // forms it.
  always_comb begin
    commit_total_before = wide_t'(total_t'(TOTAL_W'(commit_product_before) +
                                           TOTAL_W'(commit_coef_before)));
    commit_unclamped = (commit_skew ? commit_skew_total : commit_total_before) -
        wide_t'(commit_product_after);
    commit_coef_after = commit_lands ? coef_t'(clamp_coef(commit_unclamped)) : commit_coef_before;
  end

  always_ff @(posedge clk) begin
    if (commit_live && commit_age == 2) commit_product_before <= dut.product_s2[watch];
    if (commit_live && commit_age == 3) commit_product_after <= dut.subtrahend_s3[watch];
  end

  always_ff @(posedge clk) begin
    if (tb_fire) begin
      commit_lands <= regs_dirty_skew[watch] || regs_dirty_dtc[watch];
      commit_dtc <= regs_dirty_dtc[watch];
      commit_skew <= regs_dirty_skew[watch];
      commit_code_before <= code_now;
      commit_coef_before <= coef_now;
      commit_step_before <= trim_regs_q_step;
      commit_code_after <= regs_dirty_dtc[watch] ? code_t'(regs_shadow_dtc[watch]) : code_now;
      commit_step_after <= regs_dirty_cfg[TRIM_Q_DIRTY] ? regs_shadow_cfg.trim_q : trim_regs_q_step;
      commit_skew_total <= wide_t'($signed(regs_shadow_skew[watch]));
    end
    if (commit_live && commit_age == commit_land) commit_landed <= dtc_now;
  end

  // ASSUMPTIONS
  // Each restates a rule of the specification on the inputs of the trim.
  logic in_flight;  // an update or a commit is between decision or firing and landing
  logic quiet;  // no flight, and the reset code of the DTC is in effect

  always_comb begin
    in_flight = update_live || commit_live;
    quiet = rst_n && boot == 2'd3 && dtc_known && !in_flight && !dtc_slot;
  end

  always_comb begin
    if (rst_n) begin
      // L_apply and the watched lane are fixed for the run, so one proof
      // covers every L_apply from 0 to 127 and every lane.
      assume (l_apply == l_apply_held);
      assume (watch == watch_held);

      // The first update lands long after the reset code is in effect
      // (X_1 > 1024 + 4096), and updates are at least W + 512 cycles apart,
      // far more than an update takes to land. A commit stops the schedule
      // 1024 cycles ahead of firing, and the next window starts after it
      // has landed. A restart stops the schedule too, so the next decision
      // is the reload one, 1024 - L_apply - 3 cycles later.
      if (loop_trim_decide) assume (quiet && restart_age > age_t'(RESTART_QUIET));

      // An update still in flight at the stop lands before F, and the
      // restart that a live commit refuses cannot have started within the
      // last 1024 cycles.
      if (tb_fire) assume (quiet && restart_age > age_t'(RESTART_QUIET) && !loop_trim_decide);

      // CAL_RESTART is refused while a commit is armed or fired. A restart
      // during an update in flight is allowed and keeps that update.
      if (loop_trim_restart) assume (!commit_live && !tb_fire);

      // The loop sends a window's skew commands and re-centering right after
      // the window completes, thousands of cycles before the decision that
      // carries them, and none while the schedule is stopped. The trim has
      // finished them on every decision and firing (checked in simulation
      // by the trim checker).
      if (loop_trim_cmd_valid) assume (!in_flight && !loop_trim_decide && !tb_fire);
      if (loop_trim_decide || tb_fire) assume (!dut.trim_busy);
    end
  end

  // HANDOVER AND COMMIT PROPERTIES
  logic  strobe_expected;
  age_t  update_to_land;
  age_t  commit_to_land;
  logic  update_land_s12;
  logic  commit_land_s12;
  coef_t c_expected;  // coefficient for the watched lane's stage-12 sample
  coef_t c_held;  // the same for the samples before
  wide_t code_moved;
  wide_t total_moved;
  wide_t written_moved;

  function automatic wide_t moved_by(wide_t code_step, coef_t coef_new);
    wide_t moved;
    moved = wide_t'(coef_new) - wide_t'(coef_before);
    if (code_step == 1) moved = moved + wide_t'({1'b0, step_size});
    if (code_step == -1) moved = moved - wide_t'({1'b0, step_size});
    return moved;
  endfunction

  wide_t total_landed;

  always_comb begin
    update_to_land = update_land - update_age;
    commit_to_land = commit_land - commit_age;
    update_land_s12 = update_live && update_age == update_land + age_t'(TO_FILTER);
    commit_land_s12 = commit_live && commit_age == commit_land + age_t'(TO_FILTER);

    // A lane whose code moves is strobed exactly L_apply + 1 cycles before
    // its landing beat reaches stage 1, that is at E_(X - L_apply)
    strobe_expected = boot == 2'd2 ||
        (update_live && update_to_land == age_t'(l_apply) + 1'b1 && step) ||
        (commit_live && commit_to_land == age_t'(l_apply) + 1'b1 && commit_dtc);

    c_expected = c_held;
    if (update_land_s12) c_expected = coef_written;
    if (commit_land_s12 && commit_lands) c_expected = commit_coef_after;

    // q Q + c moves by (q' - q) Q + (c' - c), and a handover moves q by one
    // at most, so the update's check needs no multiply. The same sum is
    // kept at zero for the c on its way to the filter lane.
    code_moved = wide_t'(code_landed) - wide_t'(code_before);
    total_moved = moved_by(code_moved, c_use[watch]);
    written_moved = moved_by(wide_t'(code_after) - wide_t'(code_before), coef_written);
    total_landed = wide_t'(commit_product_after) + wide_t'(c_use[watch]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) c_held <= '0;
    else c_held <= c_expected;
  end

  always_comb begin
    if (rst_n) begin
      // 1. Strobe L_apply ahead of the landing, with the new code
      assert (port_strobe == strobe_expected);
      if (boot == 2'd2) assert (port_code == '0);
      if (port_strobe && boot == 2'd3) begin
        assert (port_code == (update_live ? code_after : commit_code_after));
      end
      if (update_live && update_age <= update_land) begin
        assert (dtc_now == (update_age == update_land ? code_after : code_before));
      end
      if (commit_live && commit_age <= commit_land) begin
        assert (dtc_now == (commit_age == commit_land ? commit_code_after : commit_code_before));
      end

      // 2. c changes on the landing sample and on no other
      assert (c_use[watch] == c_expected);

      // 3. q Q + c held across the handover and the committed code move
      if (update_land_s12) assert ((code_moved >= -1 && code_moved <= 1) && total_moved == '0);
      if (commit_land_s12 && commit_dtc && !commit_skew &&
          commit_unclamped <= C_MAX && commit_unclamped >= C_MIN) begin
        assert (commit_landed == commit_code_after && trim_regs_q_step == commit_step_after &&
                total_landed == commit_total_before);
      end
    end
  end

  // REFERENCE INVARIANTS
  always_comb begin
    if (rst_n) begin
      assert (!(update_live && commit_live));
      if (update_live) assert (update_age != '0 && update_age <= update_land + age_t'(TO_FILTER));
      if (commit_live) begin
        assert (commit_age != '0 &&
                commit_age <= age_t'(l_apply) + age_t'(FIRE_LEAD + TO_FILTER + 1));
      end
      if (in_flight) assert (boot == 2'd3 && dtc_known);
      if (update_live && step) begin
        assert (down ? code_before != code_t'(DTC_MIN) : code_before != code_t'(DTC_MAX));
      end
      if (update_live && update_age > update_land) assert (code_landed == code_after);
      if (commit_live && !commit_dtc) assert (commit_code_after == commit_code_before);
      if (commit_live) assert (commit_lands == (commit_dtc || commit_skew));
      if (commit_live && commit_age > commit_land) assert (commit_landed == commit_code_after);
    end
  end

  // DESIGN INVARIANTS
  // These tie the trim, the port and the filter lane to the reference
  // through a flight, so that induction needs no more depth than the
  // recompute pipeline.
  logic  due_expected;
  logic  slot_expected;
  age_t  slot_left;  // cycles until the strobed code is in effect
  logic  pending_expected;
  coef_t pending_value;

  always_comb begin
    due_expected = (update_live && update_age == 1 && step) ||
        (commit_live && commit_dtc && commit_age <= age_t'(FIRE_LEAD - 2) + age_t'(watch_below));
    slot_expected = (update_live && step && update_to_land <= age_t'(l_apply)) ||
        (commit_live && commit_dtc && commit_to_land <= age_t'(l_apply));
    slot_left = update_live ? update_to_land : commit_to_land;
    pending_expected = (update_live && update_age >= 2) ||
        (commit_live && commit_lands && commit_age >= 5 && commit_age <= commit_land +
         age_t'(TO_FILTER));
    pending_value = update_live ? coef_written : commit_coef_after;
  end

  always_comb begin
    if (rst_n) begin
      assert (boot != '0);
      if (boot == 2'd1) assert (kick == '0 && restart_age == '1 && c_held == '0);
      assert (dut.init_seen == (boot != 2'd1));
      assert (dut.decide_delayed == (update_live && update_age == 1));
      assert (dut.calc_s1 == kick[1] && dut.calc_s2 == kick[2] && dut.calc_s3 == kick[3]);
      if (kick != '0) assert (dut.calc_commit == kick_commit);
      if (commit_live && commit_age <= 3) assert (kick_commit && kick == 3'(1 << (commit_age - 1)));
      if (kick != '0 && kick_commit) assert (commit_live && commit_age <= 3);
      if (kick != '0 && !kick_commit) begin
        assert (!commit_live && restart_age == (kick[1] ? 1 : kick[2] ? 2 : 3));
      end
      if (restart_age >= 1 && restart_age <= 3) assert (kick[restart_age[1:0]]);
      assert (restart_age != '0);
      if (commit_live) assert (restart_age > age_t'(RESTART_QUIET));

      // DTC port
      if (boot == 2'd3 && !port_strobe)
        assert (port_code == (dtc_slot ? dtc_slot_code : dtc_effect));
      if (in_flight || dtc_known) begin
        assert (dut.strobe_due[watch] == due_expected);
        assert (dtc_slot == slot_expected);
        if (dtc_slot) begin
          assert (dtc_slot_count == L_APPLY_W'(slot_left));
          assert (dtc_slot_code == (update_live ? code_after : commit_code_after));
        end
      end
      if (!dtc_known && boot == 2'd3) assert (dtc_slot && dtc_slot_code == '0);
      if (!dtc_known) assert (!dut.strobe_due[watch] && code_now == '0 && !in_flight);
      if (boot != 2'd3) assert (!dtc_known && !dtc_slot && !in_flight && code_now == '0);

      // Trim state of the watched lane
      if (quiet) assert (code_now == dtc_effect);
      if (update_live && update_age > update_land) assert (dtc_effect == code_after);
      if (commit_live && commit_age > commit_land) assert (dtc_effect == commit_code_after);
      if (update_live) assert (code_now == code_after && trim_regs_q_step == step_size);
      if (update_live && update_age == 1) begin
        assert (moved_by(wide_t'(code_after) - wide_t'(code_before), coef_now) == '0);
      end
      if (update_live && update_age >= 2) assert (written_moved == '0);
      if (commit_live && commit_age <= 3) begin
        assert (code_now == commit_code_before && coef_now == commit_coef_before &&
                trim_regs_q_step == commit_step_before);
      end
      if (commit_live && commit_age > 3) begin
        assert (code_now == commit_code_after && trim_regs_q_step == commit_step_after);
        if (commit_lands) assert (coef_now == commit_coef_after);
      end
      if (commit_live) begin
        assert (dut.commit_lanes[watch] == commit_lands);
        assert (dut.commit_skew[watch] == commit_skew);
        assert (dut.commit_code[watch] == commit_code_after);
        assert (dut.commit_q_step == commit_step_after);
        if (commit_skew) assert (wide_t'($signed(dut.commit_total[watch])) == commit_skew_total);
        if (commit_age == 1) begin
          assert (dut.mult_code[watch] == commit_code_before &&
                  dut.mult_step == commit_step_before);
        end
        if (commit_age == 2) begin
          assert (dut.mult_code[watch] == commit_code_after && dut.mult_step == commit_step_after);
        end
        if (commit_age == 3) begin
          assert (wide_t'($signed(dut.target_s3[watch])) ==
                  (commit_skew ? commit_skew_total : commit_total_before));
        end
      end
      if (in_flight) assert (!dut.trim_busy);

      // Filter lane of the watched lane
      assert (trim_skewfir_c_wr[watch] == ((update_live && update_age == 1) ||
                                           (commit_live && commit_lands && commit_age == 4)));
      assert (skewfir_trim_c_pending[watch] == pending_expected);
      if (pending_expected) assert (c_pending_value[watch] == pending_value);
      assert (c_active[watch] == c_held);
    end
  end

  // COVERS
  always_comb begin
    if (rst_n) begin
      cover (update_land_s12 && step && l_apply != '0);
      cover (update_land_s12 && !step);
      cover (update_live && restart_age < update_age);
      cover (commit_land_s12 && commit_dtc && !commit_skew && watch_below);
      cover (commit_land_s12 && commit_dtc && !commit_skew && !watch_below && commit_offset != '0);
      cover (commit_land_s12 && commit_skew && commit_unclamped > C_MAX);
      cover (commit_land_s12 && !commit_lands);
    end
  end

endmodule
