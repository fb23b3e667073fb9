module bdl_trim_chk
  import bdl_pkg::*;
#(
    parameter bit TRIM_ONLY = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Only the trim fields of the configuration concern the trim
    /* verilator lint_off UNUSEDSIGNAL */
    input bdl_cal_cfg_t                regs_cal_cfg,
    input bdl_cal_cfg_t                regs_shadow_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         [CFG_REGS-1:0] regs_dirty_cfg,

    input logic [LANES-1:0][TOTAL_W-1:0] regs_shadow_skew,
    input logic [LANES-1:0][  DTC_W-1:0] regs_shadow_dtc,
    input logic [LANES-1:0]              regs_dirty_skew,
    input logic [LANES-1:0]              regs_dirty_dtc,

    input logic             tb_fire,
    input logic [LANES-1:0] tb_trim_strobe_next,

    input logic          loop_trim_cmd_valid,
    // The error and sensitivity of a command are not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input bdl_skew_cmd_t loop_trim_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          loop_trim_decide,
    input logic          loop_trim_restart,

    input logic [LANES-1:0]             trim_skewfir_c_wr,
    input logic [LANES-1:0][SKEW_W-1:0] trim_skewfir_c_val,
    input logic [LANES-1:0]             skewfir_trim_c_pending,

    input logic [LANES*DTC_W-1:0] dtc_code,
    input logic [      LANES-1:0] dtc_update,

    input logic [LANES-1:0][SKEW_INT_W-1:0] trim_loop_total,

    input logic [LANES-1:0][ DTC_W-1:0] trim_regs_q,
    input logic [LANES-1:0][SKEW_W-1:0] trim_regs_c,
    input logic [  Q_W-1:0]             trim_regs_q_step,
    input logic                         trim_regs_int_limit,
    input logic                         trim_regs_trim_limit,

    input logic        [LANES-1:0]                  write_lanes_s3,
    input logic signed [LANES-1:0][      TOTAL_W:0] clamped_s3,
    input logic        [LANES-1:0][SKEW_FRAC_W-1:0] fraction,

    input logic                                              command_write,
    input logic        [       4:1]                          command_valid,
    // Only the write stage of the command pipeline is watched
    /* verilator lint_off UNUSEDSIGNAL */
    input logic        [       4:1][             LANE_W-1:0] command_lane,
    input logic        [       3:1][             LANE_W-1:0] load_lane,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                              load_write,
    input logic                                              command_kill,
    input logic signed [ LANES-1:0][TOTAL_W+SKEW_FRAC_W+3:0] moved,
    input logic        [ LANES-1:0]                          moved_valid,
    input logic                                              trim_busy,
    input logic                                              seek_busy,
    input logic        [       2:0]                          recentre_state,  // 2 is the scan
    input logic        [LANE_W-1:0]                          recentre_lane
);

  localparam int TRIM_Q_DIRTY = (int'(REG_TRIM_Q) - int'(REG_CAL_CTRL)) / 4;
  localparam int CFG_CAL_CTRL = 0;
  localparam int C_MAX = (1 << (SKEW_W - 1)) - 1;
  localparam int C_MIN = -(1 << (SKEW_W - 1));
  localparam int SETTLE = 5;  // fire or restart to the last cycle allowed for the new c

  localparam longint FINE_MAX = (longint'(1) << (SKEW_W + SKEW_FRAC_W - 1)) - 1;
  localparam longint FINE_MIN = -(longint'(1) << (SKEW_W + SKEW_FRAC_W - 1));

  function automatic longint clamp_fine(input longint value);
    if (value > FINE_MAX) return FINE_MAX;
    if (value < FINE_MIN) return FINE_MIN;
    return value;
  endfunction

  localparam longint T_MAX = (longint'(1) << (TOTAL_W + SKEW_FRAC_W - 1)) - 1;
  localparam longint T_MIN = -(longint'(1) << (TOTAL_W + SKEW_FRAC_W - 1));

  function automatic longint saturate_total(input longint value);
    if (value > T_MAX) return T_MAX;
    if (value < T_MIN) return T_MIN;
    return value;
  endfunction

  function automatic longint total_of(input int code, input int step, input longint fine);
    return longint'(code) * longint'(step) * (longint'(1) << SKEW_FRAC_W) + fine;
  endfunction

  function automatic int clamp_c(input int value);
    if (value > C_MAX) return C_MAX;
    if (value < C_MIN) return C_MIN;
    return value;
  endfunction

  // MODE
  // Trim-only follows T by the handover rule when the solver moves T.
  logic solver_mode;
  logic window_rule;

  assign solver_mode = regs_cal_cfg.mode != MODE_STATISTICS;
  assign window_rule = !TRIM_ONLY || solver_mode;

  // CYCLES SINCE RESET
  longint unsigned clock;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) clock <= 0;
    else clock <= clock + 1;
  end

  // COMMIT AND RESTART REFERENCE
  logic commit_open;
  logic restart_open;
  longint unsigned open_clock;
  logic [LANES-1:0] commit_lanes;
  logic [LANES-1:0] written_lanes;
  logic limit_expected;
  logic limit_seen;
  int q_step_expected;
  int code_expected[LANES];
  int coef_expected[LANES];
  int total_kept[LANES];  // T'' of each lane
  logic [LANES-1:0] strobe_due;
  int strobe_code[LANES];
  int strobed_code[LANES];

  logic settle_check;
  logic [LANES-1:0] code_match;
  logic [LANES-1:0] coef_match;
  logic [2:1] decide_delay;
  logic [LANES-1:0] request_expected;  // the port strobes the lane on the next cycle
  logic [LANES-1:0] request_held;
  int code_before[LANES];
  logic [LANES-1:0] seek_moved_seen;  // moved by a trim-only decision
  logic [LANES-1:0] seek_step_small;
  logic [LANES-1:0] dtc_match;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_open <= 1'b0;
      restart_open <= 1'b0;
      open_clock <= 0;
      commit_lanes <= '0;
      written_lanes <= '0;
      limit_expected <= 1'b0;
      limit_seen <= 1'b0;
      q_step_expected <= Q_DEFAULT;
      strobe_due <= '0;
      request_held <= '0;
      for (int k = 0; k < LANES; k++) begin
        code_expected[k] <= 0;
        coef_expected[k] <= 0;
        total_kept[k] <= 0;
        strobe_code[k] <= 0;
        strobed_code[k] <= 0;
      end
    end else begin
      if (tb_fire) begin
        automatic logic limit = 1'b0;
        automatic
        int
        q_step_new = regs_dirty_cfg[TRIM_Q_DIRTY] ?
            int'(regs_shadow_cfg.trim_q) : int'(trim_regs_q_step);
        commit_open <= 1'b1;
        open_clock <= clock;
        commit_lanes <= regs_dirty_skew | regs_dirty_dtc;
        written_lanes <= '0;
        limit_seen <= 1'b0;
        q_step_expected <= q_step_new;
        for (int k = 0; k < LANES; k++) begin
          automatic int code_now = int'($signed(trim_regs_q[k]));
          automatic int coef_now = int'($signed(trim_regs_c[k]));
          automatic int code_new = regs_dirty_dtc[k] ? int'($signed(regs_shadow_dtc[k])) : code_now;
          automatic
          int
          total = regs_dirty_skew[k] ? int'($signed(
              regs_shadow_skew[k]
          )) : code_now * int'(trim_regs_q_step) + coef_now;
          automatic int difference = total - code_new * q_step_new;
          if (regs_dirty_skew[k] || regs_dirty_dtc[k]) begin
            code_expected[k] <= code_new;
            coef_expected[k] <= clamp_c(difference);
            total_kept[k] <= total;
            if (clamp_c(difference) != difference) limit = 1'b1;
          end else begin
            code_expected[k] <= code_now;
            coef_expected[k] <= coef_now;
          end
          if (regs_dirty_dtc[k]) begin
            strobe_code[k] <= code_new;
          end
        end
        limit_expected <= limit;
      end else if (loop_trim_restart) begin
        automatic logic limit = 1'b0;
        // A restart on a decision cycle or just after one lets that update
        // land and write first, which this reference does not model. The
        // model comparison covers that case, so no settle check is opened.
        restart_open <= !loop_trim_decide && decide_delay == '0;
        open_clock <= clock;
        commit_lanes <= '0;
        written_lanes <= '0;
        limit_seen <= 1'b0;
        q_step_expected <= int'(trim_regs_q_step);
        for (int k = 0; k < LANES; k++) begin
          automatic int code_now = int'($signed(trim_regs_q[k]));
          automatic int difference = total_kept[k] - code_now * int'(trim_regs_q_step);
          code_expected[k] <= code_now;
          coef_expected[k] <= clamp_c(difference);
          if (clamp_c(difference) != difference) limit = 1'b1;
        end
        limit_expected <= limit;
      end else begin
        if (settle_check) begin
          commit_open  <= 1'b0;
          restart_open <= 1'b0;
        end
        written_lanes <= written_lanes | trim_skewfir_c_wr;
        limit_seen <= limit_seen | trim_regs_int_limit;
      end

      strobe_due <= ((strobe_due | seek_moved_seen) & ~request_expected) |
          (tb_fire ? regs_dirty_dtc : '0) | step_expected;
      request_held <= request_expected;
      for (int k = 0; k < LANES; k++) begin
        code_before[k] <= int'($signed(trim_regs_q[k]));
        if (step_expected[k]) strobe_code[k] <= code_after[k];
        if (seek_moved_seen[k]) strobe_code[k] <= int'($signed(trim_regs_q[k]));
      end

      for (int k = 0; k < LANES; k++) begin
        if (dtc_update[k]) strobed_code[k] <= int'($signed(dtc_code[k*DTC_W+:DTC_W]));
      end
    end
  end

  always_comb begin
    settle_check = (commit_open || restart_open) && clock == open_clock + longint'(SETTLE);
    for (int k = 0; k < LANES; k++) begin
      code_match[k] = int'($signed(trim_regs_q[k])) == code_expected[k];
      coef_match[k] = int'($signed(trim_regs_c[k])) == coef_expected[k];
      seek_step_small[k] = int'($signed(trim_regs_q[k])) - code_before[k] <= (k == 0 ? 1 : 2) &&
          int'($signed(trim_regs_q[k])) - code_before[k] >= (k == 0 ? -1 : -2);
      seek_moved_seen[k] = TRIM_ONLY && !solver_mode && decide_delay[1] &&
          int'($signed(trim_regs_q[k])) != code_before[k];
      request_expected[k] = (strobe_due[k] || seek_moved_seen[k]) &&
          (tb_trim_strobe_next[k] || decide_delay[1]);
      dtc_match[k] = int'($signed(dtc_code[k*DTC_W+:DTC_W])) ==
          (dtc_update[k] && clock != 1 ? strobe_code[k] : strobed_code[k]);
    end
  end

  // HANDOVER REFERENCE
  logic handover_on;
  logic [LANES-1:0] step_expected;
  logic [LANES-1:0] refuse_expected;
  int code_after[LANES];
  int coef_after[LANES];

  assign handover_on = window_rule && regs_cal_cfg.trim_en && loop_trim_decide &&
      write_lanes_s3 == '0;

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      automatic int code_now = int'($signed(trim_regs_q[k]));
      automatic int coef_now = int'($signed(trim_regs_c[k]));
      automatic int size = coef_now < 0 ? -coef_now : coef_now;
      automatic int sign = coef_now < 0 ? -1 : 1;
      step_expected[k] = 1'b0;
      refuse_expected[k] = 1'b0;
      code_after[k] = code_now;
      coef_after[k] = coef_now;
      if (handover_on && size > int'(regs_cal_cfg.trim_win)) begin
        if (code_now + sign >= DTC_MIN && code_now + sign <= DTC_MAX) begin
          step_expected[k] = 1'b1;
          code_after[k] = code_now + sign;
          coef_after[k] = coef_now - sign * int'(trim_regs_q_step);
        end else begin
          refuse_expected[k] = 1'b1;
        end
      end
    end
  end

  logic handover_check;
  logic [LANES-1:0] step_held;
  logic refuse_held;
  int code_held[LANES];
  int coef_held[LANES];
  logic [LANES-1:0] strobe_owed;  // a stepped lane not yet strobed

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handover_check <= 1'b0;
      step_held <= '0;
      refuse_held <= 1'b0;
      strobe_owed <= '0;
      decide_delay <= '0;
      for (int k = 0; k < LANES; k++) begin
        code_held[k] <= 0;
        coef_held[k] <= 0;
      end
    end else begin
      handover_check <= handover_on;
      step_held <= step_expected;
      refuse_held <= |refuse_expected;
      decide_delay <= {decide_delay[1], loop_trim_decide};
      strobe_owed <= (strobe_owed & ~dtc_update) | step_expected;
      for (int k = 0; k < LANES; k++) begin
        code_held[k] <= code_after[k];
        coef_held[k] <= coef_after[k];
      end
    end
  end

  // Refusals of the trim-only seek decision are not modelled here. The model
  // comparison checks TRIM_LIMIT there.
  a_trim_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    window_rule |-> trim_regs_trim_limit == refuse_held);

  a_strobe_before_next_decision :
  assert property (@(posedge clk) disable iff (!rst_n) loop_trim_decide |-> strobe_owed == '0);

  // SKEW COMMANDS
  // The expected result of a command is taken from the lane when it
  // arrives, because no other write reaches that lane before its own. The
  // result is the new T, saturated to 32 bits, and c waits for the
  // re-centering.
  logic [LANES-1:0] command_owed;  // arrived and not yet written
  logic [LANES-1:0] command_moved;  // moved in this window
  longint command_expected[LANES];
  logic [LANES-1:0] command_limit;
  longint fine_now[LANES];
  longint base[LANES];  // T the re-centering starts from

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      fine_now[k] = longint'($signed({trim_regs_c[k], fraction[k]}));
      base[k] = command_moved[k] ? command_expected[k] :
          total_of(int'($signed(trim_regs_q[k])), int'(trim_regs_q_step), fine_now[k]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_owed  <= '0;
      command_moved <= '0;
      command_limit <= '0;
      for (int k = 0; k < LANES; k++) command_expected[k] <= 0;
    end else if (command_kill) begin
      command_owed  <= '0;
      command_moved <= '0;
    end else begin
      if (command_write) command_owed[command_lane[4]] <= 1'b0;
      if (recentre_state == 3'd2 && recentre_lane == '0) command_moved <= '0;
      if (loop_trim_cmd_valid && !loop_trim_cmd.recentre && !loop_trim_cmd.load && !TRIM_ONLY) begin
        automatic int lane = int'(loop_trim_cmd.lane);
        automatic
        longint
        total = total_of(
            int'($signed(trim_regs_q[lane])), int'(trim_regs_q_step), fine_now[lane]
        );
        automatic int shift = int'(regs_cal_cfg.skew_step.leak_shift);
        automatic longint leak = shift == 0 ? 0 : total >>> shift;
        command_owed[lane] <= 1'b1;
        command_moved[lane] <= 1'b1;
        command_expected[lane] <= saturate_total(total - leak + longint'(loop_trim_cmd.delta));
        command_limit[lane] <= saturate_total(
            total - leak + longint'(loop_trim_cmd.delta)
        ) != total - leak + longint'(loop_trim_cmd.delta);
      end
    end
  end

  // LOADS
  // A load sets T to its total, saturated to 32 bits, and c to the rest
  // after q Q, clamped to the range of c. The code and Q of the lane are
  // taken on arrival, because nothing else moves them before the write.
  longint load_expected[LANES];
  logic [LANES-1:0] load_limit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_limit <= '0;
      for (int k = 0; k < LANES; k++) load_expected[k] <= 0;
    end else if (loop_trim_cmd_valid && loop_trim_cmd.load) begin
      automatic int lane = int'(loop_trim_cmd.lane);
      automatic longint wanted = saturate_total(longint'(loop_trim_cmd.delta));
      automatic
      longint
      rest = wanted - total_of(
          int'($signed(trim_regs_q[lane])), int'(trim_regs_q_step), 0
      );
      load_expected[lane] <= clamp_fine(rest);
      load_limit[lane] <= wanted != longint'(loop_trim_cmd.delta) || clamp_fine(rest) != rest;
    end
  end

  // TOTALS
  // The total read by the loop trails q, c and Q by two cycles.
  logic [LANES-1:0] total_settled;
  longint total_expected[LANES];

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      total_expected[k] =
          total_of(int'($signed(trim_regs_q[k])), int'(trim_regs_q_step), fine_now[k]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_settled <= '0;
    end else begin
      for (int k = 0; k < LANES; k++) begin
        total_settled[k] <= clock >= 3 && $stable(trim_regs_q[k]) && $stable(trim_regs_c[k]) &&
            $stable(fraction[k]) && $stable(trim_regs_q_step);
      end
    end
  end

  // RE-CENTERING
  logic recentre_owed;
  longint recentre_expected[LANES];
  logic recentre_clamp_expected;
  logic recentre_clamp_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recentre_owed <= 1'b0;
      recentre_clamp_expected <= 1'b0;
      recentre_clamp_seen <= 1'b0;
      for (int k = 0; k < LANES; k++) recentre_expected[k] <= 0;
    end else if (command_kill || (recentre_owed && !trim_busy)) begin
      recentre_owed <= 1'b0;
    end else if (recentre_state == 3'd2 && recentre_lane == '0) begin
      automatic longint high = 0;
      automatic longint low = 0;
      automatic longint middle;
      automatic logic   clamp = 1'b0;
      for (int k = 0; k < LANES; k++) begin
        if (k == 0 || base[k] > high) high = base[k];
        if (k == 0 || base[k] < low) low = base[k];
      end
      middle = (high + low) >>> 1;
      for (int k = 0; k < LANES; k++) begin
        automatic longint wanted = saturate_total(base[k] - middle);
        automatic
        longint
        rest = wanted - total_of(
            int'($signed(trim_regs_q[k])), int'(trim_regs_q_step), 0
        );
        recentre_expected[k] <= clamp_fine(rest);
        if (wanted != base[k] - middle || clamp_fine(rest) != rest) clamp = 1'b1;
      end
      recentre_owed <= 1'b1;
      recentre_clamp_expected <= clamp;
      recentre_clamp_seen <= 1'b0;
    end else if (recentre_owed) begin
      recentre_clamp_seen <= recentre_clamp_seen || trim_regs_int_limit;
    end
  end

  logic [LANES-1:0] recentre_match;

  always_comb begin
    for (int k = 0; k < LANES; k++) recentre_match[k] = fine_now[k] == recentre_expected[k];
  end

  a_recentre_result :
  assert property (@(posedge clk) disable iff (!rst_n)
    recentre_owed && !trim_busy && !command_kill |-> recentre_match == '1);

  a_recentre_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    recentre_owed && !trim_busy && !command_kill |->
        (recentre_clamp_seen || trim_regs_int_limit) == recentre_clamp_expected);

  a_commands_before_decision :
  assert property (@(posedge clk) disable iff (!rst_n)
    loop_trim_decide |-> !trim_busy && command_owed == '0 && !recentre_owed);

  // TRIM-ONLY SKEW LOOP
  a_seek_ready :
  assert property (@(posedge clk) disable iff (!rst_n) loop_trim_decide |-> !seek_busy);

  a_seek_only_in_trim_only :
  assert property (@(posedge clk) disable iff (!rst_n) !TRIM_ONLY |-> !seek_busy);

  a_no_skew_in_trim_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    TRIM_ONLY |-> command_valid == '0 && recentre_state == '0);

  a_no_load_in_statistics :
  assert property (@(posedge clk) disable iff (!rst_n)
    loop_trim_cmd_valid && loop_trim_cmd.load |-> solver_mode);

  a_no_seek_with_solver :
  assert property (@(posedge clk) disable iff (!rst_n) solver_mode |-> !seek_busy);

  a_killed :
  assert property (@(posedge clk) disable iff (!rst_n) command_kill |=> !trim_busy);

  // RANGES
  for (genvar k = 0; k < LANES; k++) begin : g_lane
    a_c_range :
    assert property (@(posedge clk) disable iff (!rst_n) write_lanes_s3[k] |-> int'($signed(
        clamped_s3[k]
    )) >= C_MIN && int'($signed(
        clamped_s3[k]
    )) <= C_MAX);

    a_q_changes_on_commit_or_handover :
    assert property (@(posedge clk) disable iff (!rst_n) clock > 0 && trim_regs_q[k] != $past(
        trim_regs_q[k]
    ) |-> (commit_open && !settle_check) || handover_check || (TRIM_ONLY && decide_delay[1]));

    // A lane steps by one at most and the re-centering moves every code by
    // one at most, and lane 0 only re-centres.
    a_seek_step_size :
    assert property (@(posedge clk) disable iff (!rst_n)
      TRIM_ONLY && decide_delay[1] && !commit_open |-> seek_step_small[k]);

    // SKEW COMMANDS AND HANDOVERS
    a_command_result :
    assert property (@(posedge clk) disable iff (!rst_n)
      command_write && command_lane[4] == LANE_W'(k) |=>
          moved_valid[k] && longint'($signed(
        moved[k]
    )) == command_expected[k]);

    a_command_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
      command_write && command_lane[4] == LANE_W'(k) |=> trim_regs_int_limit == command_limit[k]);

    a_load_result :
    assert property (@(posedge clk) disable iff (!rst_n)
      load_write && load_lane[3] == LANE_W'(k) |=> fine_now[k] == load_expected[k]);

    a_load_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
      load_write && load_lane[3] == LANE_W'(k) |=> trim_regs_int_limit == load_limit[k]);

    a_total :
    assert property (@(posedge clk) disable iff (!rst_n) total_settled[k] && $stable(
        trim_regs_q[k]
    ) && $stable(
        trim_regs_c[k]
    ) && $stable(
        fraction[k]
    ) && $stable(
        trim_regs_q_step
    ) |-> longint'($signed(
        trim_loop_total[k]
    )) == total_expected[k]);

    a_command_keeps_c :
    assert property (@(posedge clk) disable iff (!rst_n)
      command_write && command_lane[4] == LANE_W'(k) |=> $stable(
        trim_regs_c
    ) && $stable(
        fraction
    ));

    a_handover_result :
    assert property (@(posedge clk) disable iff (!rst_n) handover_check |-> int'($signed(
        trim_regs_q[k]
    )) == code_held[k] && int'($signed(
        trim_regs_c[k]
    )) == coef_held[k]);

    a_one_step_per_update :
    assert property (@(posedge clk) disable iff (!rst_n) handover_check |-> int'($signed(
        trim_regs_q[k]
    )) - int'($signed(
        $past(trim_regs_q[k])
    )) inside {-1, 0, 1});

    a_handover_strobe :
    assert property (@(posedge clk) disable iff (!rst_n)
      decide_delay[2] && strobe_owed[k] |-> dtc_update[k]);

    a_step_has_strobe :
    assert property (@(posedge clk) disable iff (!rst_n)
      step_held[k] && handover_check |-> strobe_due[k]);

    a_fraction_cleared :
    assert property (@(posedge clk) disable iff (!rst_n)
      settle_check && (commit_lanes[k] || restart_open) |-> fraction[k] == '0);

    // SKEW FILTER WRITES
    a_write_free :
    assert property (@(posedge clk) disable iff (!rst_n)
      trim_skewfir_c_wr[k] |-> !skewfir_trim_c_pending[k]);

    a_commit_write_value :
    assert property (@(posedge clk) disable iff (!rst_n)
      commit_open && trim_skewfir_c_wr[k] |->
          int'($signed(
        trim_skewfir_c_val[k]
    )) == coef_expected[k]);

    // DTC PORT
    // A commit strobe is requested two cycles before E_(n - L_apply) and a
    // handover strobe on the cycle after its decision, one cycle ahead of
    // the port.
    a_dtc_strobe :
    assert property (@(posedge clk) disable iff (!rst_n)
      clock >= 2 |-> dtc_update[k] == request_held[k]);

    a_dtc_code :
    assert property (@(posedge clk) disable iff (!rst_n) clock >= 1 |-> dtc_match[k]);
  end

  // COMMIT AND RESTART RESULTS
  a_settle_state :
  assert property (@(posedge clk) disable iff (!rst_n)
    settle_check |-> code_match == '1 && coef_match == '1 &&
        int'(trim_regs_q_step) == q_step_expected);

  a_settle_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
    settle_check |-> (written_lanes | trim_skewfir_c_wr) == commit_lanes);

  a_settle_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    settle_check |-> (limit_seen || trim_regs_int_limit) == limit_expected);

  a_decide_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    loop_trim_decide |=> trim_skewfir_c_wr == '1);

  a_decide_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    loop_trim_decide || loop_trim_cmd_valid |-> !commit_open && !restart_open);

  // A commit fires long after the schedule stopped, so no skew work is left
  a_command_settled :
  assert property (@(posedge clk) disable iff (!rst_n) tb_fire |-> !$past(
      loop_trim_cmd_valid
  ) && !trim_busy);

  // FIRING AGAINST HANDOVERS
  // On a firing cycle the trim takes only the commit's lanes into its
  // pending strobes, so a handover step decided there, or a strobe requested
  // there, would be lost. The schedule keeps them apart: it stops 1024
  // cycles before F, and no update decided after the stop lands.
  a_fire_no_handover_step :
  assert property (@(posedge clk) disable iff (!rst_n) tb_fire |-> step_expected == '0);

  a_fire_no_decision :
  assert property (@(posedge clk) disable iff (!rst_n) tb_fire |-> !loop_trim_decide);

  a_fire_no_strobe_request :
  assert property (@(posedge clk) disable iff (!rst_n) tb_fire |-> request_expected == '0);

  // LANDINGS
  // The trim sees neither L_apply nor the beats, so these checks take both
  // from the top level. A lane lands on stage 1 where the update or its
  // commit mask bit is set, and on the skew multiply 11 cycles later.
  localparam int TO_FILTER = 11;

  logic [L_APPLY_W-1:0] land_l_apply;
  logic land_valid_s1;
  logic land_update_s1;
  logic [LANES-1:0] land_mask_s1;
  logic [LANES-1:0] land_s1;
  logic [LANES-1:0][TO_FILTER:1] land_delay;
  logic [LANES-1:0] land_s12;

  assign land_l_apply   = bdl_top.regs_l_apply;
  assign land_valid_s1  = bdl_top.tb_front_valid_s1;
  assign land_update_s1 = bdl_top.tb_front_side_s1.upd_land;
  assign land_mask_s1   = bdl_top.tb_front_side_s1.commit_mask;

  for (genvar k = 0; k < LANES; k++) begin : g_landing
    assign land_s1[k]  = land_valid_s1 && (land_update_s1 || land_mask_s1[k]);
    assign land_s12[k] = land_delay[k][TO_FILTER];
  end

  // Moves owed to a landing, set on the decision or the firing
  logic [LANES-1:0] code_owed;  // the code changes on the next landing
  logic [LANES-1:0] coef_owed;  // c lands on the next landing
  logic [LANES-1:0] total_owed;  // q Q + c holds across the next landing
  int coef_owed_value[LANES];
  longint total_owed_value[LANES];

  // DTC model, the strobed code in effect L_apply + 1 cycles after the port
  logic [LANES-1:0] strobe_live;
  logic [LANES-1:0][L_APPLY_W-1:0] strobe_count;
  logic [LANES-1:0] strobe_lands;  // the strobed code takes effect on this beat
  int code_effect[LANES];
  int code_landed[LANES];

  // The c written to the filter lane, and the c and q Q + c that landed
  int c_written[LANES];
  int c_taken[LANES];
  longint total_landed[LANES];

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      strobe_lands[k] = strobe_live[k] && strobe_count[k] == '0;
      total_landed[k] = longint'(code_landed[k]) * longint'(trim_regs_q_step) +
          longint'(c_taken[k]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < LANES; k++) begin
        c_written[k] <= 0;
        c_taken[k]   <= 0;
      end
    end else begin
      for (int k = 0; k < LANES; k++) begin
        if (trim_skewfir_c_wr[k]) c_written[k] <= int'($signed(trim_skewfir_c_val[k]));
        if (skewfir_trim_c_pending[k] && !trim_skewfir_c_wr[k] && land_s12[k]) begin
          c_taken[k] <= c_written[k];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      land_delay <= '0;
      code_owed <= '0;
      coef_owed <= '0;
      total_owed <= '0;
      strobe_live <= '0;
      strobe_count <= '0;
      for (int k = 0; k < LANES; k++) begin
        coef_owed_value[k] <= 0;
        total_owed_value[k] <= 0;
        code_effect[k] <= 0;
        code_landed[k] <= 0;
      end
    end else begin
      for (int k = 0; k < LANES; k++) begin
        automatic int code_now = int'($signed(trim_regs_q[k]));
        automatic int coef_now = int'($signed(trim_regs_c[k]));
        automatic
        longint
        total_now = longint'(code_now) * longint'(trim_regs_q_step) + longint'(coef_now);
        land_delay[k] <= {land_delay[k][TO_FILTER-1:1], land_s1[k]};

        if (loop_trim_decide) begin
          code_owed[k] <= step_expected[k];
          coef_owed[k] <= 1'b1;
          total_owed[k] <= 1'b1;
          coef_owed_value[k] <= coef_after[k];
          total_owed_value[k] <= total_now;
        end else if (tb_fire && (regs_dirty_skew[k] || regs_dirty_dtc[k])) begin
          automatic
          int
          step_new = regs_dirty_cfg[TRIM_Q_DIRTY] ?
              int'(regs_shadow_cfg.trim_q) : int'(trim_regs_q_step);
          automatic int code_new = regs_dirty_dtc[k] ? int'($signed(regs_shadow_dtc[k])) : code_now;
          automatic
          longint
          target = regs_dirty_skew[k] ? longint'($signed(
              regs_shadow_skew[k]
          )) : total_now;
          automatic longint difference = target - longint'(code_new) * longint'(step_new);
          code_owed[k] <= regs_dirty_dtc[k] && code_new != code_now;
          coef_owed[k] <= 1'b1;
          coef_owed_value[k] <= clamp_c(int'(difference));
          total_owed[k] <= !regs_dirty_skew[k] && difference >= longint'(C_MIN) &&
              difference <= longint'(C_MAX);
          total_owed_value[k] <= total_now;
        end else begin
          if (land_s1[k]) code_owed[k] <= 1'b0;
          if (land_s12[k]) begin
            coef_owed[k]  <= 1'b0;
            total_owed[k] <= 1'b0;
          end
        end

        if (dtc_update[k] && clock >= 2) begin
          strobe_live[k]  <= 1'b1;
          strobe_count[k] <= land_l_apply;
        end else if (strobe_lands[k]) begin
          strobe_live[k] <= 1'b0;
        end else if (strobe_live[k]) begin
          strobe_count[k] <= strobe_count[k] - 1'b1;
        end
        if (strobe_lands[k]) code_effect[k] <= strobed_code[k];
        if (land_s1[k]) code_landed[k] <= strobe_lands[k] ? strobed_code[k] : code_effect[k];
      end
    end
  end

  for (genvar k = 0; k < LANES; k++) begin : g_land
    // 1. A code move is strobed exactly L_apply ahead of its landing
    a_strobe_lands :
    assert property (@(posedge clk) disable iff (!rst_n) strobe_lands[k] |-> land_s1[k]);

    a_move_strobed :
    assert property (@(posedge clk) disable iff (!rst_n)
      land_s1[k] && code_owed[k] |-> strobe_lands[k]);

    a_one_strobe_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n)
      dtc_update[k] && clock >= 2 |-> !strobe_live[k] || strobe_lands[k]);

    // 2. c changes on the landing sample of the lane and on no other. The
    // filter lane takes its pending c on a coefficient event, which clears
    // the pending flag, and a_write_free keeps a write off a pending lane.
    a_c_only_on_landing :
    assert property (@(posedge clk) disable iff (!rst_n) !TRIM_ONLY && $fell(
        skewfir_trim_c_pending[k]
    ) |-> $past(
        land_s12[k]
    ));

    a_c_on_landing :
    assert property (@(posedge clk) disable iff (!rst_n)
      !TRIM_ONLY && land_s12[k] && coef_owed[k] |=>
          $fell(
        skewfir_trim_c_pending[k]
    ) && c_taken[k] == coef_owed_value[k]);

    a_c_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
      !TRIM_ONLY && land_s12[k] && !coef_owed[k] |=> !$fell(
        skewfir_trim_c_pending[k]
    ));

    // 3. q Q + c holds across the landing
    a_total_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      !TRIM_ONLY && land_s12[k] && total_owed[k] |=> total_landed[k] == total_owed_value[k]);
  end

  // STROBE LEAD AT THE LANDING
  // Every strobe after the reset one, of an update, handover, reload,
  // trim-only move or commit, must come exactly L_apply + 1 cycles before its
  // landing beat reaches stage 1, with L_apply as it stands at the landing.
  // An L_APPLY write between the strobe and the landing breaks this.
  logic [LANES-1:0] strobe_open;  // strobed, landing not yet seen
  longint unsigned strobe_clock[LANES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strobe_open <= '0;
      for (int k = 0; k < LANES; k++) strobe_clock[k] <= 0;
    end else begin
      for (int k = 0; k < LANES; k++) begin
        if (dtc_update[k] && clock >= 2) begin
          strobe_open[k]  <= 1'b1;
          strobe_clock[k] <= clock;
        end else if (land_s1[k]) begin
          strobe_open[k] <= 1'b0;
        end
      end
    end
  end

  for (genvar k = 0; k < LANES; k++) begin : g_lead
    a_strobe_lead_at_landing :
    assert property (@(posedge clk) disable iff (!rst_n)
      land_s1[k] && strobe_open[k] |->
          clock == strobe_clock[k] + longint'(land_l_apply) + 1);

    a_strobe_not_overdue :
    assert property (@(posedge clk) disable iff (!rst_n)
      strobe_open[k] |-> clock <= strobe_clock[k] + longint'(land_l_apply) + 1);
  end

  // RESET STROBE
  a_no_strobe_at_e0 :
  assert property (@(posedge clk) disable iff (!rst_n) clock == 0 |-> dtc_update == '0);

  a_reset_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
    clock == 1 |-> dtc_update == '1 && dtc_code == '0);

endmodule

bind bdl_trim bdl_trim_chk #(.TRIM_ONLY(TRIM_ONLY)) trim_chk (.*);
