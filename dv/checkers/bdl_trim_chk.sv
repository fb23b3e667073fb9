module bdl_trim_chk
  import bdl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Only TRIM_Q of the shadow configuration concerns the trim
    /* verilator lint_off UNUSEDSIGNAL */
    input bdl_cal_cfg_t                regs_shadow_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         [CFG_REGS-1:0] regs_dirty_cfg,

    input logic [LANES-1:0][TOTAL_W-1:0] regs_shadow_skew,
    input logic [LANES-1:0][  DTC_W-1:0] regs_shadow_dtc,
    input logic [LANES-1:0]              regs_dirty_skew,
    input logic [LANES-1:0]              regs_dirty_dtc,

    input logic             tb_fire,
    input logic [LANES-1:0] tb_trim_strobe_next,

    input logic                      loop_trim_cmd_valid,
    // Only the lane and delta of a command are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input bdl_skew_cmd_t             loop_trim_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                      loop_trim_decide,
    input logic          [LANES-1:0] loop_trim_strobe_next,
    input logic                      loop_trim_restart,

    input logic [LANES-1:0]             trim_skewfir_c_wr,
    input logic [LANES-1:0][SKEW_W-1:0] trim_skewfir_c_val,
    input logic [LANES-1:0]             skewfir_trim_c_pending,

    input logic [LANES*DTC_W-1:0] dtc_code,
    input logic [      LANES-1:0] dtc_update,

    input logic [LANES-1:0][ DTC_W-1:0] trim_regs_q,
    input logic [LANES-1:0][SKEW_W-1:0] trim_regs_c,
    input logic [  Q_W-1:0]             trim_regs_q_step,
    input logic                         trim_regs_int_limit,
    input logic                         trim_regs_trim_limit,

    input logic        [LANES-1:0]                  write_lanes_s3,
    input logic signed [LANES-1:0][      TOTAL_W:0] clamped_s3,
    input logic        [LANES-1:0][SKEW_FRAC_W-1:0] fraction
);

  localparam int TRIM_Q_DIRTY = (int'(REG_TRIM_Q) - int'(REG_CAL_CTRL)) / 4;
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

  function automatic int clamp_c(input int value);
    if (value > C_MAX) return C_MAX;
    if (value < C_MIN) return C_MIN;
    return value;
  endfunction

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
  logic [LANES-1:0] strobe_source;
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
        restart_open <= 1'b1;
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

      strobe_due <= (strobe_due & ~dtc_update) | (tb_fire ? regs_dirty_dtc : '0);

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
      strobe_source[k] = clock == 1 ||
          (strobe_due[k] && (tb_trim_strobe_next[k] || loop_trim_strobe_next[k]));
      dtc_match[k] = int'($signed(dtc_code[k*DTC_W+:DTC_W])) ==
          (dtc_update[k] && clock != 1 ? strobe_code[k] : strobed_code[k]);
    end
  end

  // SKEW COMMANDS
  // A command is applied by the second edge after it, to the value the lane
  // holds after the first.
  logic command_seen;
  logic [LANE_W-1:0] command_lane;
  longint command_delta;
  longint fine_before;
  longint fine_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_seen  <= 1'b0;
      command_lane  <= '0;
      command_delta <= 0;
      fine_before   <= 0;
    end else begin
      command_seen <= loop_trim_cmd_valid;
      if (loop_trim_cmd_valid) begin
        command_lane  <= loop_trim_cmd.lane;
        command_delta <= longint'(loop_trim_cmd.delta);
      end
      fine_before <= fine_now;
    end
  end

  always_comb begin
    fine_now = longint'($signed({trim_regs_c[command_lane], fraction[command_lane]}));
  end

  a_command_result :
  assert property (@(posedge clk) disable iff (!rst_n)
    command_seen && !loop_trim_cmd_valid && !commit_open && !restart_open |=>
        fine_now == clamp_fine(
      fine_before + command_delta
  ));

  // RANGES
  for (genvar k = 0; k < LANES; k++) begin : g_lane
    a_c_range :
    assert property (@(posedge clk) disable iff (!rst_n) write_lanes_s3[k] |-> int'($signed(
        clamped_s3[k]
    )) >= C_MIN && int'($signed(
        clamped_s3[k]
    )) <= C_MAX);

    a_q_changes_on_commit :
    assert property (@(posedge clk) disable iff (!rst_n) clock > 0 && trim_regs_q[k] != $past(
        trim_regs_q[k]
    ) |-> commit_open && !settle_check);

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
    a_dtc_source :
    assert property (@(posedge clk) disable iff (!rst_n) dtc_update[k] |-> strobe_source[k]);

    a_dtc_requested :
    assert property (@(posedge clk) disable iff (!rst_n)
      strobe_due[k] && tb_trim_strobe_next[k] |-> dtc_update[k]);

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

  // A command still in flight would change c under the recompute
  a_command_settled :
  assert property (@(posedge clk) disable iff (!rst_n) tb_fire || loop_trim_restart |-> !$past(
      loop_trim_cmd_valid
  ) && !command_seen);

  a_trim_limit_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !trim_regs_trim_limit);

  // RESET STROBE
  a_no_strobe_at_e0 :
  assert property (@(posedge clk) disable iff (!rst_n) clock == 0 |-> dtc_update == '0);

  a_reset_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
    clock == 1 |-> dtc_update == '1 && dtc_code == '0);

endmodule

bind bdl_trim bdl_trim_chk trim_chk (.*);
