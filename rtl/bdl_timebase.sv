// Input register, sample counter, SYSREF handling and commit timing.
module bdl_timebase
  import bdl_pkg::*;
#(
    parameter int LOW_W = CYCLE_W / 2,  // low part of the split counters, narrowed in unit tests
    parameter int MIN_LEAD = COMMIT_MIN_LEAD  // power of two, shortened in formal proofs
) (
    input logic clk,
    input logic rst_n,

    input logic [LANES*CODE_W-1:0] adc_code,
    input logic [       LANES-1:0] adc_ovr,
    input logic                    sysref,

    output logic          tb_front_valid_s1,
    output bdl_raw_beat_t tb_front_beat_s1,
    output bdl_side_t     tb_front_side_s1,

    input  logic             loop_tb_win_start_next,
    input  logic             loop_tb_win_last_next,
    input  logic             loop_tb_win_abort_next,
    input  logic             loop_tb_upd_land_next,
    output logic             tb_loop_stop_next,
    output logic             tb_loop_resume_next,
    output logic             tb_loop_resume_lead,
    output logic             tb_fire,
    output logic [LANES-1:0] tb_trim_strobe_next,

    input  logic [          1:0] regs_tb_sysref_mode,
    input  logic                 regs_tb_sysref_arm,
    output logic                 tb_regs_sysref_arm_clear,
    input  logic [         23:0] regs_tb_sysref_period,
    // RELOAD bits [3:0] are stored by the registers but never used
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  INDEX_W-1:0] regs_tb_reload,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [          5:0] regs_tb_marker_shift,
    input  logic [L_APPLY_W-1:0] regs_l_apply,
    output logic [  INDEX_W-1:0] tb_regs_count,
    output logic [  INDEX_W-1:0] tb_regs_capture,

    input  logic                         regs_tb_commit_start,
    input  bdl_commit_op_t               regs_tb_commit_op,
    input  logic           [INDEX_W-1:0] regs_tb_commit_n,
    input  logic                         regs_tb_commit_go,
    output logic                         tb_regs_lead_short,
    output logic           [INDEX_W-1:0] tb_regs_commit_n_now,
    output logic                         tb_regs_commit_armed,
    output logic                         tb_regs_commit_fired,
    output logic                         tb_regs_sched_stopped,
    output logic                         tb_regs_evt_landed,
    output logic                         tb_regs_evt_cancelled,
    output logic                         tb_regs_evt_realign
);

  localparam int HIGH_W = CYCLE_W - LOW_W;
  localparam int PERIOD_W = 24;
  localparam int LANE_BITS = INDEX_W - CYCLE_W;
  localparam int LAND_W = 8;
  localparam int LEAD_SMALL_W = $clog2(MIN_LEAD);

  // Offsets from the cycle of the start pulse (t - 4) to the values needed
  localparam int NOW_LEAD = COMMIT_WAIT + 1;
  localparam int NOW_OFFSET = NOW_LEAD + MIN_LEAD + COMMIT_PREP;
  localparam int FIRE_OFFSET = NOW_LEAD + COMMIT_PREP;

  // Cycles after firing, counted from 1 on the cycle after F. The strobe
  // request leads the DTC port flops by a cycle, and they lead the load edge
  // E_(n - L_apply) by another.
  localparam int STROBE_HIGH_AT = COMMIT_PREP - 3;
  localparam int STROBE_LOW_AT = COMMIT_PREP - 2;

  localparam logic [LOW_W-1:0] LOW_ONES = '1;
  localparam logic [LOW_W-1:0] LOW_ONES_BUT_ONE = LOW_ONES - 1'b1;

  typedef logic [LOW_W-1:0] low_t;
  typedef logic [HIGH_W-1:0] high_t;
  typedef logic [CYCLE_W-1:0] cycle_t;

  // INPUT STAGE
  logic sysref_s1;
  logic sysref_previous;
  logic win_start_s1;
  logic win_last_s1;
  logic win_abort_s1;
  logic upd_land_s1;
  logic [LANES-1:0] commit_mask_s1;

  // SYSREF AND PHASE
  logic [PERIOD_W:0] phase_plus;  // p of the previous cycle, plus one
  logic [PERIOD_W-1:0] phase_next;
  logic sysref_edge;
  logic one_shot_armed;
  logic continuous_due;
  logic realign;

  // COUNTER
  low_t count_low;  // cycle number the beat has without realignment
  high_t count_high;
  logic count_low_full;
  cycle_t count_cycle;
  cycle_t reload_cycle;
  cycle_t cycle_now;
  low_t next_low;
  high_t next_high;
  logic next_low_full;
  cycle_t cycle_mask;
  logic marker_count;
  logic marker_reload;
  logic [INDEX_W-1:0] capture;

  // ARMING CHECK
  logic check_s2;
  bdl_commit_op_t op;
  high_t target_high;  // n of the requested sample index, high half
  logic [LANE_BITS-1:0] target_lane;
  high_t base_high;  // count during the start pulse
  logic [LOW_W+1:0] lead_low_s2;
  logic [LOW_W:0] now_low_s2;
  high_t lead_high;
  logic lead_high_zero;
  cycle_t lead;  // F - now
  logic lead_exact;
  cycle_t now_target;
  logic arm_go;
  logic cancel_go;

  // COMMIT STATE
  logic armed;
  logic fired;
  logic stopped;  // this commit stopped the schedule
  logic schedule_stopped;
  logic stop_now;  // the schedule stops on this cycle
  logic fire_due;
  logic cancel_by_write;
  logic cancel_request;
  logic cancel_by_realign;
  logic [LANE_BITS-1:0] commit_lane;
  logic [LANES-1:0] mask_high;
  logic [LANES-1:0] mask_low;
  logic landed;

  // Cycles remaining to F, split with a registered borrow
  low_t remaining_low;
  high_t remaining_high;
  logic remaining_low_zero;
  logic remaining_high_zero;
  logic remaining_stop_next;
  logic remaining_fire_next;

  logic [LAND_W-1:0] land_count;
  logic [LAND_W-1:0] mask_high_at;
  logic [LAND_W-1:0] mask_low_at;
  logic [LAND_W-1:0] landed_at;

  // INPUT REGISTER
  always_ff @(posedge clk) begin
    tb_front_beat_s1.code <= adc_code;
    tb_front_beat_s1.ovr  <= adc_ovr;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_front_valid_s1 <= 1'b0;
      sysref_s1 <= 1'b0;
      win_start_s1 <= 1'b0;
      win_last_s1 <= 1'b0;
      win_abort_s1 <= 1'b0;
      upd_land_s1 <= 1'b0;
    end else begin
      tb_front_valid_s1 <= 1'b1;
      sysref_s1 <= sysref;
      win_start_s1 <= loop_tb_win_start_next;
      win_last_s1 <= loop_tb_win_last_next;
      win_abort_s1 <= loop_tb_win_abort_next;
      upd_land_s1 <= loop_tb_upd_land_next;
    end
  end

  // SYSREF EDGE AND PHASE
  // Realignment and the marker are decided on the stage-1 beat, so that a
  // configuration write acting on cycle t already governs beat t.
  always_comb begin
    phase_next = (phase_plus >= {1'b0, regs_tb_sysref_period}) ? '0 : phase_plus[PERIOD_W-1:0];
    sysref_edge = tb_front_valid_s1 && sysref_s1 && !sysref_previous;
    one_shot_armed = bdl_sysref_mode_e'(regs_tb_sysref_mode) == SYSREF_ONE_SHOT &&
        regs_tb_sysref_arm;
    continuous_due = bdl_sysref_mode_e'(regs_tb_sysref_mode) == SYSREF_CONTINUOUS &&
        phase_next != '0;
    realign = sysref_edge && (one_shot_armed || continuous_due);
  end

  // The phase is kept plus one, so that no increment sits in front of the
  // realignment, which reaches the status and the commit in the cycle it is
  // decided. It resets to 2^24 so that cycle 0 computes p = 0 for any period.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_plus <= {1'b1, {PERIOD_W{1'b0}}};
      sysref_previous <= 1'b0;
    end else if (tb_front_valid_s1) begin
      phase_plus <= realign ? (PERIOD_W + 1)'(1) : {1'b0, phase_next} + 1'b1;
      sysref_previous <= sysref_s1;
    end
  end

  // SAMPLE COUNTER
  always_comb begin
    count_cycle = {count_high, count_low};
    reload_cycle = regs_tb_reload[INDEX_W-1:LANE_BITS];
    cycle_now = realign ? reload_cycle : count_cycle;

    if (realign) begin
      next_low = reload_cycle[LOW_W-1:0] + 1'b1;
      next_high = reload_cycle[CYCLE_W-1:LOW_W] + HIGH_W'(reload_cycle[LOW_W-1:0] == LOW_ONES);
      next_low_full = reload_cycle[LOW_W-1:0] == LOW_ONES_BUT_ONE;
    end else begin
      next_low = count_low + 1'b1;
      next_high = count_high + HIGH_W'(count_low_full);
      next_low_full = count_low == LOW_ONES_BUT_ONE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_low <= '0;
      count_high <= '0;
      count_low_full <= 1'b0;
      capture <= '0;
    end else if (tb_front_valid_s1) begin
      count_low <= next_low;
      count_high <= next_high;
      count_low_full <= next_low_full;
      if (sysref_edge) capture <= {count_cycle, LANE_BITS'(0)};
    end
  end

  // MARKER
  always_comb begin
    for (int i = 0; i < CYCLE_W; i++) begin
      cycle_mask[i] = i + LANE_BITS < int'(regs_tb_marker_shift);
    end
    marker_count  = (count_cycle & cycle_mask) == '0;
    marker_reload = (reload_cycle & cycle_mask) == '0;
  end

  // STAGE-1 OUTPUTS
  always_comb begin
    tb_front_side_s1.marker = realign ? marker_reload : marker_count;
    tb_front_side_s1.realign = realign;
    tb_front_side_s1.win_start = win_start_s1;
    tb_front_side_s1.win_last = win_last_s1;
    tb_front_side_s1.win_abort = win_abort_s1;
    tb_front_side_s1.upd_land = upd_land_s1;
    tb_front_side_s1.commit_mask = commit_mask_s1;
  end

  assign tb_regs_count = {cycle_now, LANE_BITS'(0)};
  assign tb_regs_capture = sysref_edge ? {count_cycle, LANE_BITS'(0)} : capture;
  assign tb_regs_evt_realign = realign;
  assign tb_regs_sysref_arm_clear = realign && one_shot_armed;

  // ARMING CHECK
  // The start pulse falls on cycle t-4 of an access acting on t, and now is
  // cyc(t-4) + 4. The count is taken without a realignment on t-4, because
  // any realignment on t-4 to t-2 refuses the access. Low halves are formed
  // on t-4 and high halves with the borrow on t-3, which puts the lead check
  // in a flop ahead of the response edge.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_s2 <= 1'b0;
      op <= '0;
      target_high <= '0;
      target_lane <= '0;
      base_high <= '0;
      lead_low_s2 <= '0;
      now_low_s2 <= '0;
    end else begin
      check_s2 <= regs_tb_commit_start;
      if (regs_tb_commit_start) begin
        op <= regs_tb_commit_op;
        target_high <= regs_tb_commit_n[INDEX_W-1:LANE_BITS+LOW_W];
        target_lane <= regs_tb_commit_n[LANE_BITS-1:0];
        base_high <= count_high;
        lead_low_s2 <= {2'b00, regs_tb_commit_n[LANE_BITS+LOW_W-1:LANE_BITS]} -
            {2'b00, count_low} - (LOW_W + 2)'(regs_l_apply) - (LOW_W + 2)'(FIRE_OFFSET);
        now_low_s2 <= {1'b0, count_low} + (LOW_W + 1)'(regs_l_apply) + (LOW_W + 1)'(NOW_OFFSET);
      end
    end
  end

  always_comb begin
    lead_high = target_high - base_high +
        {{(HIGH_W - 2) {lead_low_s2[LOW_W+1]}}, lead_low_s2[LOW_W+1:LOW_W]};
    lead_high_zero = lead_high == '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead <= '0;
      lead_exact <= 1'b0;
      tb_regs_lead_short <= 1'b0;
      now_target <= '0;
    end else if (check_s2) begin
      lead <= {lead_high, lead_low_s2[LOW_W-1:0]};
      lead_exact <= lead_high_zero && lead_low_s2[LOW_W-1:0] == LOW_W'(MIN_LEAD);
      tb_regs_lead_short <= lead_high[HIGH_W-1] ||
          (lead_high_zero && lead_low_s2[LOW_W-1:LEAD_SMALL_W] == '0);
      now_target <= {base_high + HIGH_W'(now_low_s2[LOW_W]), now_low_s2[LOW_W-1:0]};
    end
  end

  // Taken on the last access cycle
  always_comb begin
    tb_regs_commit_n_now = {now_target, LANE_BITS'(0)};
    arm_go = regs_tb_commit_go && (op.arm || op.now);
    cancel_go = regs_tb_commit_go && op.cancel;
  end

  // COUNTDOWN TO F
  assign remaining_stop_next = remaining_high_zero && remaining_low == LOW_W'(MIN_LEAD + 1);
  assign remaining_fire_next = remaining_high_zero && remaining_low == LOW_W'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remaining_low <= '0;
      remaining_high <= '0;
      remaining_low_zero <= 1'b1;
      remaining_high_zero <= 1'b1;
    end else if (arm_go) begin
      remaining_low <= op.now ? LOW_W'(MIN_LEAD) : lead[LOW_W-1:0];
      remaining_high <= op.now ? '0 : lead[CYCLE_W-1:LOW_W];
      remaining_low_zero <= !op.now && lead[LOW_W-1:0] == '0;
      remaining_high_zero <= op.now || lead[CYCLE_W-1:LOW_W] == '0;
    end else if (armed) begin
      remaining_low <= remaining_low - 1'b1;
      remaining_low_zero <= remaining_low == LOW_W'(1);
      if (remaining_low_zero) begin
        remaining_high <= remaining_high - 1'b1;
        remaining_high_zero <= remaining_high == HIGH_W'(1);
      end
    end
  end

  // ARMING, STOP, FIRE AND CANCEL
  // A CANCEL acting on F still finds the commit unfired, so it wins over
  // the firing of that cycle.
  always_comb begin
    cancel_by_realign = armed && realign;
    cancel_request = cancel_go && armed && !realign && !fire_due;
    tb_fire = fire_due && !realign;
    tb_loop_stop_next = (armed && remaining_stop_next && !realign && !cancel_go) ||
        (arm_go && (op.now || lead_exact));
    tb_regs_evt_cancelled = cancel_by_realign || cancel_by_write;
    tb_loop_resume_lead = stopped && (cancel_by_realign || cancel_by_write);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed <= 1'b0;
      fire_due <= 1'b0;
      cancel_by_write <= 1'b0;
      commit_lane <= '0;
    end else begin
      fire_due <= armed && remaining_fire_next && !realign && !cancel_go;
      cancel_by_write <= cancel_request;
      if (arm_go) begin
        armed <= 1'b1;
        commit_lane <= op.now ? '0 : target_lane;
      end else if (realign || cancel_request || fire_due) begin
        armed <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stopped <= 1'b0;
    end else if (tb_loop_stop_next) begin
      stopped <= 1'b1;
    end else if (cancel_by_realign || cancel_by_write || landed) begin
      stopped <= 1'b0;
    end
  end

  // The schedule counts as stopped from reset or a commit stop until the
  // next window starts. A window starting on the stop cycle is abandoned.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_now <= 1'b0;
      schedule_stopped <= 1'b1;
    end else begin
      stop_now <= tb_loop_stop_next;
      if (tb_loop_stop_next) schedule_stopped <= 1'b1;
      else if (win_start_s1 && !stop_now) schedule_stopped <= 1'b0;
    end
  end

  // LANDING
  always_comb begin
    mask_low = LANES'((32'd1 << commit_lane) - 1);
    mask_high = ~mask_low;
    mask_high_at = LAND_W'(regs_l_apply) + LAND_W'(COMMIT_PREP - 1);
    mask_low_at = LAND_W'(regs_l_apply) + LAND_W'(COMMIT_PREP);
    landed_at = commit_lane == '0 ? mask_high_at : mask_low_at;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fired <= 1'b0;
      land_count <= '0;
      landed <= 1'b0;
      tb_trim_strobe_next <= '0;
      commit_mask_s1 <= '0;
    end else begin
      landed <= fired && land_count == landed_at;
      tb_trim_strobe_next <= '0;
      commit_mask_s1 <= '0;

      if (tb_fire) begin
        fired <= 1'b1;
        land_count <= LAND_W'(1);
      end else if (landed) begin
        fired <= 1'b0;
      end else if (fired) begin
        land_count <= land_count + 1'b1;
      end

      if (fired && land_count == LAND_W'(STROBE_HIGH_AT)) tb_trim_strobe_next <= mask_high;
      if (fired && land_count == LAND_W'(STROBE_LOW_AT)) tb_trim_strobe_next <= mask_low;
      if (fired && land_count == mask_high_at) commit_mask_s1 <= mask_high;
      if (fired && land_count == mask_low_at) commit_mask_s1 <= mask_low;
    end
  end

  // STATUS
  // The levels show the state after the stage-1 cycle, as a register read
  // completing in this cycle must.
  assign tb_regs_commit_armed = armed && !fire_due && !realign;
  assign tb_regs_commit_fired = (fired && !landed) || tb_fire;
  assign tb_regs_sched_stopped = schedule_stopped && (stop_now || !win_start_s1);
  assign tb_regs_evt_landed = landed;
  assign tb_loop_resume_next = landed;

endmodule
