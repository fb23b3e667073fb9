module bdl_regs_chk
  import bdl_pkg::*;
  import bdl_solver_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [           3:0] pstrb,
    input logic                  pready,
    input logic [APB_DATA_W-1:0] prdata,
    input logic                  pslverr,
    input logic                  irq,

    input bdl_cal_cfg_t                              regs_cal_cfg,
    input bdl_cal_cfg_t                              regs_shadow_cfg,
    input logic         [ CFG_REGS-1:0]              regs_dirty_cfg,
    input logic         [    LANES-1:0][  OFS_W-1:0] regs_shadow_ofs,
    input logic         [    LANES-1:0][ GAIN_W-1:0] regs_shadow_gain,
    input logic         [    LANES-1:0][TOTAL_W-1:0] regs_shadow_skew,
    input logic         [    LANES-1:0][  DTC_W-1:0] regs_shadow_dtc,
    input logic         [    LANES-1:0]              regs_dirty_ofs,
    input logic         [    LANES-1:0]              regs_dirty_gain,
    input logic         [    LANES-1:0]              regs_dirty_skew,
    input logic         [    LANES-1:0]              regs_dirty_dtc,
    input logic                                      regs_loop_restart_next,
    input logic         [L_APPLY_W-1:0]              regs_l_apply,

    input logic                         regs_tb_sysref_arm,
    input logic                         tb_regs_sysref_arm_clear,
    input logic           [        5:0] regs_tb_marker_shift,
    input logic           [INDEX_W-1:0] tb_regs_count,
    input logic           [INDEX_W-1:0] tb_regs_capture,
    input logic                         regs_tb_commit_start,
    input bdl_commit_op_t               regs_tb_commit_op,
    input logic           [INDEX_W-1:0] regs_tb_commit_n,
    input logic                         regs_tb_commit_go,
    input logic           [INDEX_W-1:0] tb_regs_commit_n_now,
    input logic                         tb_regs_commit_armed,
    input logic                         tb_regs_commit_fired,
    input logic                         tb_fire,
    input logic                         tb_regs_evt_landed,
    input logic                         tb_regs_evt_cancelled,
    input logic                         tb_regs_evt_realign,

    input logic                      regs_stats_rd_en,
    input logic     [     ACC_W-1:0] stats_regs_rd_data,
    input logic                      stats_regs_window_done,
    input logic                      stats_regs_acc_sat,
    input bdl_frz_t                  loop_regs_frz,
    input logic                      loop_regs_frz_guard,
    input logic                      loop_regs_int_limit,
    input logic                      loop_regs_update_dropped,
    input logic                      trim_regs_int_limit,
    input logic                      trim_regs_trim_limit,
    input logic     [SOL_PATTERNS:1] loop_regs_fallback,
    input logic     [     LANES-1:0] loop_regs_held,

    input logic snap_regs_busy,
    input logic [INDEX_W-1:0] snap_regs_first,
    input logic snap_regs_evt_done,
    input logic snap_regs_evt_cancelled,

    input logic [STATUS_W-1:0]       status_value,
    input logic [STATUS_W-1:0]       irq_enable,
    input logic [COUNTERS-1:0][15:0] event_count,
    input logic [        15:0]       guard_count,
    input logic [        31:0]       window_count
);

  // Some reference flops below sample the reset as data. The checker never
  // drives anything.
  /* verilator lint_off SYNCASYNCNET */

  localparam int FRZ_REASONS = $bits(bdl_frz_t);
  localparam int CFG_BASE = int'(REG_CAL_CTRL[APB_ADDR_W-1:2]);
  localparam logic [APB_ADDR_W-1:0] SNAP_FIRST_LO = REG_SNAP_FIRST_LO;
  localparam logic [APB_ADDR_W-1:0] SNAP_FIRST_HI = REG_SNAP_FIRST_HI;
  localparam bdl_solver_cfg_t SOLVER_RESET = '{
      det_shift: 6'd15,
      p2_shift: 6'd10,
      moment_leak: 3'd6,
      gear_slack: 4'd6,
      warm_up: 8'd8
  };

  // ACCESS CLASSES
  logic [APB_ADDR_W-1:0] addr;
  logic [APB_DATA_W-1:0] byte_mask;
  logic access;
  logic done_read;
  logic done_write;
  logic write_taken;
  logic in_active;
  logic in_stats;
  logic in_snap_data;
  logic [3:0] stats_word;
  logic stats_mapped;
  logic stats_low;
  logic high_word_read;
  logic [2:0] expected_waits;

  assign addr = {paddr[APB_ADDR_W-1:2], 2'b00};
  assign byte_mask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
  assign access = psel && penable;
  assign done_read = pready && !pwrite;
  assign done_write = pready && pwrite;
  assign write_taken = done_write && !pslverr;

  assign in_active = addr >= REG_ACTIVE_BASE && addr < REG_ACTIVE_BASE + 16'(16 * LANES);
  assign in_stats = addr >= REG_STATS_BASE && addr < REG_STATS_BASE + 16'(64 * LANES);
  assign in_snap_data = addr >= REG_SNAP_DATA_BASE;
  assign stats_word = addr[5:2];
  assign stats_mapped = in_stats && stats_word < 4'd14;
  assign stats_low = stats_mapped && stats_word < 4'd12 && !stats_word[0];
  assign high_word_read = addr == REG_TB_COUNT_HI || addr == REG_SYSREF_CAPT_HI ||
      addr == SNAP_FIRST_HI ||
      (stats_mapped && stats_word < 4'd12 && stats_word[0]);

  always_comb begin
    if (pwrite && addr == REG_COMMIT_CTRL) begin
      expected_waits = 3'(COMMIT_WAIT);
    end else if (!pwrite && (in_active || in_stats)) begin
      expected_waits = 3'd1;
    end else if (!pwrite && in_snap_data && !snap_regs_busy) begin
      expected_waits = 3'(SNAP_WAIT);
    end else begin
      expected_waits = 3'd0;
    end
  end

  // TRANSFER TRACKING
  // A transfer starts on the first edge that sees PSEL, normally its setup
  // phase, and PREADY must rise exactly its wait states plus one edges later.
  // A transfer begun during reset has its first edge in the access phase and
  // so shows one wait state more.
  logic [2:0] transfer_cycles;  // edges of the transfer before this one
  logic transfer_start;
  logic [2:0] transfer_waits;
  logic ready_expected;
  logic start_d1;
  logic snap_busy_at_start;
  logic transfer_end;

  assign transfer_end   = !psel || (penable && pready);
  assign transfer_start = psel && transfer_cycles == '0;
  assign ready_expected = transfer_cycles != '0 && transfer_cycles == transfer_waits + 3'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      transfer_cycles <= '0;
      transfer_waits <= '0;
      start_d1 <= 1'b0;
      snap_busy_at_start <= 1'b0;
    end else begin
      start_d1 <= transfer_start;
      if (transfer_end) begin
        transfer_cycles <= '0;
      end else begin
        transfer_cycles <= transfer_cycles == '1 ? transfer_cycles : transfer_cycles + 3'd1;
      end
      if (transfer_start) begin
        transfer_waits <= expected_waits;
        snap_busy_at_start <= snap_regs_busy;
      end
    end
  end

  // APB PROTOCOL
  // The outputs are flops cleared by the reset itself, so they are checked
  // half a cycle into every reset cycle. A reset that is low from time zero
  // has no edge to clear them before the first clock edge, so the check starts
  // after that edge.
  logic clocked = 1'b0;

  always_ff @(posedge clk) clocked <= 1'b1;

  a_low_in_reset :
  assert property (@(negedge clk) clocked && !rst_n |-> !pready && !pslverr && !irq);

  a_ready_only_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> access);

  a_error_only_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  a_wait_states :
  assert property (@(posedge clk) disable iff (!rst_n) access |-> pready == ready_expected);

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> access);

  // PWDATA and PSTRB carry nothing on a read, so only writes hold them
  logic [APB_ADDR_W+APB_DATA_W+4:0] bus_request;
  logic [APB_ADDR_W+APB_DATA_W+4:0] bus_held;
  logic bus_waiting;

  assign bus_request = {paddr, pwrite, pwrite ? {pwdata, pstrb} : '0};

  always_ff @(posedge clk) begin
    bus_held <= bus_request;
    bus_waiting <= rst_n && psel && !(penable && pready);
  end

  a_bus_stable_in_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      bus_waiting |-> access && bus_request == bus_held);

  a_read_data_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !done_read |-> prdata == '0);

  a_read_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) done_read |-> !$isunknown(prdata));

  a_unmapped_read_zero :
  assert property (@(posedge clk) disable iff (!rst_n) done_read && pslverr |-> prdata == '0);

  // VALUES OF THE RESPONSE CYCLE
  // A read that completes at E_t returns what the block held in the cycle
  // that ends at E_(t-1), so every value it is compared with is one cycle old.
  logic [INDEX_W-1:0] count_prev;
  logic [INDEX_W-1:0] capture_prev;
  logic [INDEX_W-1:0] first_prev;
  logic [ACC_W-1:0] stats_prev;
  logic [STATUS_W-1:0] status_read_prev;
  logic [SOL_PATTERNS:1] fallback_prev;
  logic [LANES-1:0] held_prev;
  logic [15:0] guard_count_prev;
  logic commit_busy_prev;
  logic [2:0] realign_history;  // cycles t-2, t-3 and t-4 at E_t
  logic [L_APPLY_W-1:0] l_apply_resp;
  logic [INDEX_W-1:0] commit_n_resp;

  // HIGH WORD LATCH
  logic [APB_DATA_W-1:0] latch_model;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      latch_model <= '0;
    end else if (done_read && addr == REG_TB_COUNT_LO) begin
      latch_model <= count_prev[INDEX_W-1:APB_DATA_W];
    end else if (done_read && addr == REG_SYSREF_CAPT_LO) begin
      latch_model <= capture_prev[INDEX_W-1:APB_DATA_W];
    end else if (done_read && addr == SNAP_FIRST_LO) begin
      latch_model <= first_prev[INDEX_W-1:APB_DATA_W];
    end else if (done_read && stats_low) begin
      latch_model <= {{(INDEX_W - ACC_W) {stats_prev[ACC_W-1]}}, stats_prev[ACC_W-1:APB_DATA_W]};
    end
  end

  a_high_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_read && high_word_read |-> prdata == latch_model);

  a_count_low_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_read && addr == REG_TB_COUNT_LO |-> prdata == count_prev[APB_DATA_W-1:0]);

  a_capture_low_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_read && addr == REG_SYSREF_CAPT_LO |-> prdata == capture_prev[APB_DATA_W-1:0]);

  a_snap_first_low_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_read && addr == SNAP_FIRST_LO |-> prdata == first_prev[APB_DATA_W-1:0]);

  a_status_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_read && addr == REG_STATUS |-> prdata == APB_DATA_W'(status_read_prev));

  a_solver_status_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_read && addr == REG_SOLVER_STATUS |->
      prdata == {held_prev, 7'd0, fallback_prev, 1'b0});

  a_guard_count_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_read && addr == REG_GUARD_COUNT |-> prdata == APB_DATA_W'(guard_count_prev));

  a_stats_read_at_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_stats_rd_en |-> transfer_start && !pwrite && stats_mapped);

  // REFERENCE STATE
  // Every flop below holds the value its register must take at the next
  // edge, and tracking says that one edge has passed since the reset.
  logic tracking;
  logic [LANES-1:0] dirty_ofs_next;
  logic [LANES-1:0] dirty_gain_next;
  logic [LANES-1:0] dirty_skew_next;
  logic [LANES-1:0] dirty_dtc_next;
  logic [CFG_REGS-1:0] dirty_cfg_next;
  logic [LANES-1:0] shadow_hold;
  logic shadow_cfg_hold;
  logic [LANES-1:0][OFS_W-1:0] shadow_ofs_prev;
  logic [LANES-1:0][GAIN_W-1:0] shadow_gain_prev;
  logic [LANES-1:0][TOTAL_W-1:0] shadow_skew_prev;
  logic [LANES-1:0][DTC_W-1:0] shadow_dtc_prev;
  bdl_cal_cfg_t shadow_cfg_prev;
  bdl_cal_cfg_t cal_cfg_next;
  logic l_apply_hold;
  logic [L_APPLY_W-1:0] l_apply_prev;
  logic commit_now_check;
  logic [INDEX_W-1:0] commit_n_next;
  logic arm_clear_check;
  logic [STATUS_W-1:0] status_next;
  logic [COUNTERS-1:0][15:0] count_next;
  logic [15:0] guard_count_next;
  logic [31:0] window_count_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tracking <= 1'b0;
    else tracking <= 1'b1;
  end

  // COMMIT HANDSHAKE
  // The refusal is recomputed from the response cycle (t-1), in which the
  // count is cyc(t-2), so now = cyc(t-2) + 2.
  logic commit_write;
  logic commit_op_valid;
  logic commit_op_arming;
  logic commit_op_multiple;
  logic [CYCLE_W-1:0] commit_now;
  logic [CYCLE_W-1:0] commit_lead;
  logic commit_refuse_expected;
  logic commit_accepted;
  logic arm_cancel;

  assign commit_write = access && pwrite && addr == REG_COMMIT_CTRL;
  assign commit_op_valid = commit_write && pstrb[0] && pwdata[2:0] != '0;
  assign commit_op_arming = pwdata[0] || pwdata[1];
  assign commit_op_multiple = $countones(pwdata[2:0]) > 1;
  assign commit_now = count_prev[INDEX_W-1:4] + CYCLE_W'(2);
  assign commit_lead = commit_n_resp[INDEX_W-1:4] - CYCLE_W'(l_apply_resp) -
      CYCLE_W'(COMMIT_PREP) - commit_now;
  assign commit_refuse_expected = commit_op_multiple ||
      (commit_op_arming && (commit_busy_prev || realign_history != '0)) ||
      (pwdata[0] && (commit_lead[CYCLE_W-1] || commit_lead < CYCLE_W'(COMMIT_MIN_LEAD)));
  assign commit_accepted = commit_op_valid && pready && !commit_refuse_expected;
  assign arm_cancel = commit_accepted && commit_op_arming && tb_regs_evt_realign;

  a_commit_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_tb_commit_start == (commit_write && start_d1));

  a_commit_go :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_tb_commit_go |-> commit_write && pready && !pslverr && $onehot(
      regs_tb_commit_op
  ));

  a_commit_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_op_valid && pready && commit_refuse_expected |-> pslverr && !regs_tb_commit_go);

  a_commit_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_accepted |-> !pslverr && regs_tb_commit_go == !arm_cancel);

  a_commit_now_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_accepted && pwdata[1] |-> tb_regs_commit_n_now == {
        commit_now + CYCLE_W'(COMMIT_MIN_LEAD) + CYCLE_W'(l_apply_resp) + CYCLE_W'(COMMIT_PREP),
        4'd0
      });

  a_commit_now_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      tracking && commit_now_check |-> regs_tb_commit_n == commit_n_next);

  // RESTART AND REFUSED WRITES
  logic restart_write;
  logic commit_busy;

  assign restart_write = done_write && addr == REG_CTRL && pstrb[0] && pwdata[CTRL_CAL_RESTART];
  assign commit_busy   = tb_regs_commit_armed || tb_regs_commit_fired;

  a_restart_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_loop_restart_next |-> restart_write && !pslverr);

  a_restart_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      restart_write && !commit_busy_prev |-> regs_loop_restart_next);

  a_restart_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      restart_write && commit_busy_prev |-> pslverr && !regs_loop_restart_next);

  a_l_apply_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
      tracking && l_apply_hold |-> regs_l_apply == l_apply_prev);

  // L_APPLY BEFORE A LANDING
  // A write acting on t changes L_APPLY on the sample at E_(t+1), the same
  // sample that sees the stage-1 flags of a landing on beat t. The landings
  // are taken from the top level, because the registers never see them.
  localparam int LOCK_CYCLES = 132;
  localparam int AGE_MAX = LOCK_CYCLES + 8;

  logic landing;
  logic l_apply_write;
  logic [L_APPLY_W-1:0] l_apply_before;
  int change_age_prev;
  int change_age;  // cycles since L_APPLY last changed
  int write_age;  // samples since the last accepted L_APPLY write

  assign landing = bdl_top.tb_front_valid_s1 &&
      (bdl_top.tb_front_side_s1.upd_land || bdl_top.tb_front_side_s1.commit_mask != '0);
  assign l_apply_write = write_taken && addr == REG_L_APPLY;
  assign change_age = regs_l_apply != l_apply_before ? 0 : change_age_prev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l_apply_before <= '0;
      change_age_prev <= AGE_MAX;
      write_age <= AGE_MAX;
    end else begin
      l_apply_before <= regs_l_apply;
      change_age_prev <= change_age < AGE_MAX ? change_age + 1 : AGE_MAX;
      write_age <= l_apply_write ? 1 : (write_age < AGE_MAX ? write_age + 1 : AGE_MAX);
    end
  end

  a_l_apply_steady_before_landing :
  assert property (@(posedge clk) disable iff (!rst_n) landing |-> change_age > LOCK_CYCLES);

  a_l_apply_write_before_landing :
  assert property (@(posedge clk) disable iff (!rst_n) landing |-> write_age > LOCK_CYCLES + 1);

  a_win_log2_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_shadow_cfg.win_log2 >= WIN_LOG2_W'(WIN_LOG2_MIN) &&
      regs_shadow_cfg.win_log2 <= WIN_LOG2_W'(WIN_LOG2_MAX) &&
      regs_cal_cfg.win_log2 >= WIN_LOG2_W'(WIN_LOG2_MIN) &&
      regs_cal_cfg.win_log2 <= WIN_LOG2_W'(WIN_LOG2_MAX));

  a_marker_range :
  assert property (@(posedge clk) disable iff (!rst_n) regs_tb_marker_shift >= 6'(LANE_W));

  a_arm_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      tracking && arm_clear_check |-> !regs_tb_sysref_arm);

  // SHADOWS AND DIRTY BITS
  logic lane_write;
  logic [LANES-1:0] lane_select;
  logic [LANES-1:0] ofs_written;
  logic [LANES-1:0] gain_written;
  logic [LANES-1:0] skew_written;
  logic [LANES-1:0] dtc_written;
  logic [CFG_REGS-1:0] cfg_written;
  int cfg_offset;

  assign lane_write = write_taken && |pstrb && addr >= REG_SHADOW_BASE &&
      addr < REG_SHADOW_BASE + 16'(16 * LANES);
  assign lane_select = LANES'(1) << addr[7:4];
  assign ofs_written = (lane_write && addr[3:0] == LANE_OFS[3:0]) ? lane_select : '0;
  assign gain_written = (lane_write && addr[3:0] == LANE_GAIN[3:0]) ? lane_select : '0;
  assign skew_written = (lane_write && addr[3:0] == LANE_SKEW[3:0]) ? lane_select : '0;
  assign dtc_written = (lane_write && addr[3:0] == LANE_DTC[3:0]) ? lane_select : '0;

  assign cfg_offset = int'(addr[APB_ADDR_W-1:2]) - CFG_BASE;
  assign cfg_written = (write_taken && |pstrb && cfg_offset >= 0 && cfg_offset < CFG_REGS) ?
      CFG_REGS'(1) << cfg_offset : '0;

  a_dirty_ofs :
  assert property (@(posedge clk) disable iff (!rst_n)
      tracking |-> regs_dirty_ofs == dirty_ofs_next);

  a_dirty_gain :
  assert property (@(posedge clk) disable iff (!rst_n)
      tracking |-> regs_dirty_gain == dirty_gain_next);

  a_dirty_skew :
  assert property (@(posedge clk) disable iff (!rst_n)
      tracking |-> regs_dirty_skew == dirty_skew_next);

  a_dirty_dtc :
  assert property (@(posedge clk) disable iff (!rst_n)
      tracking |-> regs_dirty_dtc == dirty_dtc_next);

  a_dirty_cfg :
  assert property (@(posedge clk) disable iff (!rst_n)
      tracking |-> regs_dirty_cfg == dirty_cfg_next);

  for (genvar k = 0; k < LANES; k++) begin : g_lane
    a_shadow_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        tracking && shadow_hold[k] |->
        regs_shadow_ofs[k] == shadow_ofs_prev[k] && regs_shadow_gain[k] == shadow_gain_prev[k] &&
        regs_shadow_skew[k] == shadow_skew_prev[k] && regs_shadow_dtc[k] == shadow_dtc_prev[k]);
  end

  a_shadow_cfg_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      tracking && shadow_cfg_hold |-> regs_shadow_cfg == shadow_cfg_prev);

  a_cal_ctrl_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_read && addr == REG_CAL_CTRL |-> prdata == {
        19'd0,
        shadow_cfg_prev.win_log2,
        1'b0,
        shadow_cfg_prev.mode,
        shadow_cfg_prev.dc_remove,
        shadow_cfg_prev.trim_en,
        shadow_cfg_prev.skew_en,
        shadow_cfg_prev.gain_en,
        shadow_cfg_prev.ofs_en
      });

  a_solver_cfg_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_read && addr == REG_SOLVER_CFG |-> prdata == {
        shadow_cfg_prev.solver.warm_up,
        shadow_cfg_prev.solver.gear_slack,
        1'b0,
        shadow_cfg_prev.solver.moment_leak,
        2'd0,
        shadow_cfg_prev.solver.p2_shift,
        2'd0,
        shadow_cfg_prev.solver.det_shift
      });

  // COMMITTED CONFIGURATION
  function automatic bdl_cal_cfg_t landed_cfg(bdl_cal_cfg_t active, bdl_cal_cfg_t payload,
                                              logic [CFG_REGS-1:0] dirty);
    bdl_cal_cfg_t result;
    result = active;
    if (dirty[0]) begin
      result.ofs_en = payload.ofs_en;
      result.gain_en = payload.gain_en;
      result.skew_en = payload.skew_en;
      result.trim_en = payload.trim_en;
      result.dc_remove = payload.dc_remove;
      result.mode = payload.mode;
      result.win_log2 = payload.win_log2;
    end
    if (dirty[1]) begin
      result.ofs_step.start_exp  = payload.ofs_step.start_exp;
      result.ofs_step.final_exp  = payload.ofs_step.final_exp;
      result.ofs_step.leak_shift = payload.ofs_step.leak_shift;
    end
    if (dirty[2]) result.ofs_step.gear_windows = payload.ofs_step.gear_windows;
    if (dirty[3]) begin
      result.gain_step.start_exp  = payload.gain_step.start_exp;
      result.gain_step.final_exp  = payload.gain_step.final_exp;
      result.gain_step.leak_shift = payload.gain_step.leak_shift;
    end
    if (dirty[4]) result.gain_step.gear_windows = payload.gain_step.gear_windows;
    if (dirty[5]) begin
      result.skew_step.start_exp  = payload.skew_step.start_exp;
      result.skew_step.final_exp  = payload.skew_step.final_exp;
      result.skew_step.leak_shift = payload.skew_step.leak_shift;
    end
    if (dirty[6]) result.skew_step.gear_windows = payload.skew_step.gear_windows;
    if (dirty[7]) result.pwr_floor = payload.pwr_floor;
    if (dirty[8]) begin
      result.sens_shift = payload.sens_shift;
      result.pwr_spread_shift = payload.pwr_spread_shift;
    end
    if (dirty[9]) result.mean_spread = payload.mean_spread;
    if (dirty[10]) result.ofs_delta = payload.ofs_delta;
    if (dirty[11]) result.trim_win = payload.trim_win;
    if (dirty[12]) result.trim_q = payload.trim_q;
    if (dirty[13]) result.trim_hold = payload.trim_hold;
    if (dirty[14]) result.solver = payload.solver;
    return result;
  endfunction

  bdl_cal_cfg_t fired_cfg;
  logic [CFG_REGS-1:0] fired_dirty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fired_cfg   <= '0;
      fired_dirty <= '0;
    end else if (tb_fire) begin
      fired_cfg   <= regs_shadow_cfg;
      fired_dirty <= regs_dirty_cfg;
    end
  end

  a_active_cfg :
  assert property (@(posedge clk) disable iff (!rst_n) tracking |-> regs_cal_cfg == cal_cfg_next);

  // Hybrid mode, study gears and solver thresholds out of reset
  a_reset_cfg :
  assert property (@(posedge clk) disable iff (!rst_n)
      !tracking |-> regs_cal_cfg.mode == MODE_HYBRID && regs_cal_cfg.win_log2 == 5'd12 &&
      {regs_cal_cfg.ofs_en, regs_cal_cfg.gain_en, regs_cal_cfg.skew_en, regs_cal_cfg.trim_en,
       regs_cal_cfg.dc_remove} == 5'b11110 &&
      regs_cal_cfg.gain_step.start_exp == 5'd21 && regs_cal_cfg.gain_step.final_exp == 5'd12 &&
      regs_cal_cfg.gain_step.gear_windows == 16'd32 &&
      regs_cal_cfg.skew_step.start_exp == 5'd22 && regs_cal_cfg.skew_step.final_exp == 5'd15 &&
      regs_cal_cfg.skew_step.gear_windows == 16'd32 && regs_cal_cfg.solver == SOLVER_RESET &&
      regs_shadow_cfg == regs_cal_cfg);

  // STATUS
  logic arm_cancel_d1;  // COMMIT_CANCELLED of an arming after a realignment
  logic [STATUS_W-1:0] status_set;
  logic [STATUS_W-1:0] status_clear;

  always_comb begin
    status_set = '0;
    status_set[ST_ACC_SAT] = stats_regs_acc_sat;
    status_set[ST_INT_LIMIT] = loop_regs_int_limit || trim_regs_int_limit;
    status_set[ST_TRIM_LIMIT] = trim_regs_trim_limit;
    status_set[ST_FRZ_OVR+:FRZ_REASONS] = loop_regs_frz;
    status_set[ST_REALIGN] = tb_regs_evt_realign;
    status_set[ST_COMMIT_CANCELLED] = tb_regs_evt_cancelled || arm_cancel_d1;
    status_set[ST_COMMIT_REFUSED] = pslverr && pwrite && addr == REG_COMMIT_CTRL;
    status_set[ST_COMMIT_LANDED] = tb_regs_evt_landed;
    status_set[ST_WINDOW_DONE] = stats_regs_window_done;
    status_set[ST_UPDATE_DROPPED] = loop_regs_update_dropped;
    status_set[ST_SNAP_READ_ERR] = pslverr && !pwrite && in_snap_data;
    status_set[ST_APB_ERR] = pslverr && !(pwrite && (addr == REG_COMMIT_CTRL || addr == REG_CTRL)) &&
        !(!pwrite && in_snap_data);
    status_set[ST_RESTART_REFUSED] = pslverr && pwrite && addr == REG_CTRL;
    status_set[ST_SNAP_DONE] = snap_regs_evt_done;
    status_set[ST_SNAP_CANCELLED] = snap_regs_evt_cancelled;
    status_set[ST_FRZ_GUARD] = loop_regs_frz_guard;
  end

  assign status_clear = (write_taken && addr == REG_STATUS) ? STATUS_W'(pwdata & byte_mask) : '0;

  a_status_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) tracking |-> status_value == status_next);

  a_snapshot_read_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_read && in_snap_data |-> pslverr == snap_busy_at_start);

  logic [STATUS_W-1:0] status_early;

  assign status_early = status_set & STATUS_W'((1 << ST_REALIGN) | (1 << ST_COMMIT_CANCELLED) |
      (1 << ST_SNAP_CANCELLED) | (1 << ST_UPDATE_DROPPED));

  logic irq_next;

  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) tracking |-> irq == irq_next);

  // COUNTERS
  logic [COUNTERS-1:0] count_event;

  always_comb begin
    count_event = '0;
    count_event[CNT_FRZ_OVR+:FRZ_REASONS] = loop_regs_frz;
    count_event[CNT_UPDATE_DROPPED] = loop_regs_update_dropped;
    count_event[CNT_REALIGN] = tb_regs_evt_realign;
    count_event[CNT_COMMIT_CANCELLED] = tb_regs_evt_cancelled || arm_cancel_d1;
  end

  a_counters :
  assert property (@(posedge clk) disable iff (!rst_n) tracking |-> event_count == count_next);

  a_guard_counter :
  assert property (@(posedge clk) disable iff (!rst_n)
      tracking |-> guard_count == guard_count_next);

  a_window_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      tracking |-> window_count == window_count_next);

  // REFERENCE UPDATE
  always_ff @(posedge clk) begin
    dirty_ofs_next <= (tb_fire ? '0 : regs_dirty_ofs) | ofs_written;
    dirty_gain_next <= (tb_fire ? '0 : regs_dirty_gain) | gain_written;
    dirty_skew_next <= (tb_fire ? '0 : regs_dirty_skew) | skew_written;
    dirty_dtc_next <= (tb_fire ? '0 : regs_dirty_dtc) | dtc_written;
    dirty_cfg_next <= (tb_fire ? '0 : regs_dirty_cfg) | cfg_written;

    shadow_hold <= ~(ofs_written | gain_written | skew_written | dtc_written);
    shadow_ofs_prev <= regs_shadow_ofs;
    shadow_gain_prev <= regs_shadow_gain;
    shadow_skew_prev <= regs_shadow_skew;
    shadow_dtc_prev <= regs_shadow_dtc;
    shadow_cfg_hold <= cfg_written == '0;
    shadow_cfg_prev <= regs_shadow_cfg;
    cal_cfg_next <= tb_regs_evt_landed ? landed_cfg(
        regs_cal_cfg, fired_cfg, fired_dirty
    ) : regs_cal_cfg;

    l_apply_hold <= commit_busy_prev;
    l_apply_prev <= regs_l_apply;
    commit_now_check <= commit_accepted && pwdata[1];
    commit_n_next <= tb_regs_commit_n_now;
    arm_clear_check <= tb_regs_sysref_arm_clear &&
        !(write_taken && addr == REG_SYSREF_CTRL && pstrb[0]);

    status_next <= (status_value & ~status_clear) | status_set;
    for (int i = 0; i < COUNTERS; i++) begin
      count_next[i] <= event_count[i] + 16'(count_event[i] && event_count[i] != '1);
    end
    guard_count_next <= guard_count + 16'(loop_regs_frz_guard && guard_count != '1);
    window_count_next <= window_count + 32'(stats_regs_window_done);
    irq_next <= |((status_value | status_early) & irq_enable);

    count_prev <= tb_regs_count;
    capture_prev <= tb_regs_capture;
    first_prev <= snap_regs_first;
    stats_prev <= stats_regs_rd_data;
    status_read_prev <= status_value | status_early;
    fallback_prev <= loop_regs_fallback;
    held_prev <= loop_regs_held;
    guard_count_prev <= guard_count;
    commit_busy_prev <= commit_busy;
    l_apply_resp <= regs_l_apply;
    commit_n_resp <= regs_tb_commit_n;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      realign_history <= '0;
      arm_cancel_d1   <= 1'b0;
    end else begin
      realign_history <= {realign_history[1:0], tb_regs_evt_realign};
      arm_cancel_d1   <= arm_cancel;
    end
  end

endmodule

bind bdl_regs bdl_regs_chk u_bdl_regs_chk (.*);
