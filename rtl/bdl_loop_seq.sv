// Calibration window schedule, update decisions and landings.
module bdl_loop_seq
  import bdl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [WIN_LOG2_W-1:0] regs_win_log2,
    input logic [ L_APPLY_W-1:0] regs_l_apply,

    input logic tb_loop_stop_next,
    input logic tb_loop_resume_next,
    input logic tb_loop_resume_lead,
    input logic regs_loop_restart_next,

    output logic loop_tb_win_start_next,
    output logic loop_tb_win_last_next,
    output logic loop_tb_win_abort_next,
    output logic loop_tb_upd_land_next,

    output logic                  seq_decide,           // pending values are written this cycle
    output logic                  seq_update_dropped,
    output logic                  seq_restart,          // calibration restart acts this cycle
    output logic                  seq_window_complete,  // last beat of a completed window
    output logic [WIN_LOG2_W-1:0] seq_done_win_log2,    // w of the last completed window
    output logic                  seq_land_near         // L_APPLY writes are refused
);

  localparam int POS_W = WIN_LOG2_MAX + 1;
  localparam int RESTART_W = 11;
  localparam int LAND_W = L_APPLY_W + 1;
  localparam int LOCK_CYCLES = 132;  // L_APPLY refusal span before a landing
  localparam int NEAR_FIRST = 2;  // cycles from the flag input to the write it refuses
  localparam int NEAR_LAST = NEAR_FIRST + LOCK_CYCLES;

  typedef logic [POS_W-1:0] pos_t;

  // SCHEDULE STATE
  logic [15:0] gap_lfsr;
  logic period_active;  // a window or its gap is running
  logic first_beat;  // first beat of the window, period limits not yet loaded
  logic in_window;
  pos_t pos;  // cycles since the window start
  pos_t last_pos;  // W - 2
  pos_t final_pos;  // W - 1
  pos_t end_pos;  // W + G - 1
  pos_t near_first_pos;  // end_pos - NEAR_LAST
  pos_t near_last_pos;  // end_pos - NEAR_FIRST
  logic [WIN_LOG2_W-1:0] win_log2_now;

  logic restart_active;
  logic reload_armed;  // the restart window carries the reload
  logic [RESTART_W-1:0] restart_count;  // cycles to the cycle before the restart window

  logic upd_armed;  // a completed window waits for its decision
  logic due;  // decision kept through a stop, taken on the stop cycle
  logic [LAND_W-1:0] due_land;
  logic land_active;
  logic [LAND_W-1:0] land_count;

  // START, LAST AND ABORT
  logic stop_any;
  logic start_period;
  logic start_restart;
  logic start_any;
  logic next_in_window;

  assign stop_any = tb_loop_stop_next || regs_loop_restart_next;
  assign start_period = period_active && !first_beat && pos == end_pos;
  assign start_restart = restart_active && restart_count == '0;
  assign start_any = start_period || start_restart || tb_loop_resume_next;
  assign next_in_window = start_any || (in_window && (first_beat || pos != final_pos));

  assign loop_tb_win_start_next = start_any;
  assign loop_tb_win_last_next = in_window && !first_beat && pos == last_pos && !stop_any;
  assign loop_tb_win_abort_next = stop_any && next_in_window;

  // DECISIONS
  // A decision is taken on the first cycle at or past X - L_apply - 3, so a
  // late change of L_APPLY cannot skip it. The target is registered to keep
  // the decision to one compare, and it trails an L_APPLY write by a cycle.
  logic [POS_W:0] period_target;
  logic [POS_W:0] period_target_early;  // one cycle ahead of the target
  logic period_decide;
  logic period_decide_next;
  logic reload_decide;
  logic reload_decide_next;
  logic keep_period;
  logic keep_reload;
  logic drop_any;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_target <= '0;
      period_target_early <= '0;
    end else begin
      period_target <= {1'b0, end_pos} - (POS_W + 1)'(regs_l_apply) - (POS_W + 1)'(2);
      period_target_early <= {1'b0, end_pos} - (POS_W + 1)'(regs_l_apply) - (POS_W + 1)'(3);
    end
  end

  assign period_decide = upd_armed && {1'b0, pos} >= period_target;
  assign period_decide_next = upd_armed && {1'b0, pos} >= period_target_early;
  assign reload_decide = reload_armed && restart_count <= RESTART_W'(regs_l_apply) + RESTART_W'(2);
  assign reload_decide_next = reload_armed &&
      restart_count <= RESTART_W'(regs_l_apply) + RESTART_W'(3);

  assign keep_period = stop_any && period_decide_next && !period_decide;
  assign keep_reload = stop_any && reload_decide_next && !reload_decide;
  assign drop_any = stop_any && ((upd_armed && !period_decide_next) ||
                                 (reload_armed && !reload_decide_next));

  assign seq_decide = period_decide || reload_decide || due;

  // LANDING
  assign loop_tb_upd_land_next = land_active && land_count == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      land_active <= 1'b0;
      land_count  <= '0;
    end else if (seq_decide || land_active) begin
      land_active <= seq_decide || land_count != '0;
      if (due) begin
        land_count <= due_land;
      end else if (period_decide) begin
        land_count <= LAND_W'(end_pos - pos - 1'b1);
      end else if (reload_decide) begin
        land_count <= LAND_W'(restart_count - 1'b1);
      end else begin
        land_count <= land_count - 1'b1;
      end
    end
  end

  // GAP LFSR
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_lfsr <= GAP_LFSR_SEED;
    end else if (start_any) begin
      gap_lfsr <= {gap_lfsr[14:0], gap_lfsr[15] ^ gap_lfsr[13] ^ gap_lfsr[12] ^ gap_lfsr[10]};
    end
  end

  // PERIOD
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_active <= 1'b0;
      first_beat <= 1'b0;
      in_window <= 1'b0;
      pos <= '0;
    end else begin
      first_beat <= start_any;
      in_window  <= next_in_window && !stop_any;
      if (stop_any) begin
        period_active <= 1'b0;
      end else if (start_any) begin
        period_active <= 1'b1;
      end
      if (start_any) begin
        pos <= '0;
      end else if (period_active) begin
        pos <= pos + 1'b1;
      end
    end
  end

  // Limits use the configuration and the LFSR of the first beat.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_log2_now <= WIN_LOG2_W'(WIN_LOG2_MIN);
      last_pos <= '0;
      final_pos <= '0;
      end_pos <= '0;
      near_first_pos <= '0;
      near_last_pos <= '0;
    end else if (first_beat) begin
      win_log2_now <= regs_win_log2;
      last_pos <= (pos_t'(1) << regs_win_log2) - pos_t'(2);
      final_pos <= (pos_t'(1) << regs_win_log2) - pos_t'(1);
      end_pos <= (pos_t'(1) << regs_win_log2) + pos_t'(GAP_BASE) +
          pos_t'(gap_lfsr[GAP_DITHER_W-1:0]) - pos_t'(1);
      near_first_pos <= (pos_t'(1) << regs_win_log2) + pos_t'(GAP_BASE) +
          pos_t'(gap_lfsr[GAP_DITHER_W-1:0]) - pos_t'(1 + NEAR_LAST);
      near_last_pos <= (pos_t'(1) << regs_win_log2) + pos_t'(GAP_BASE) +
          pos_t'(gap_lfsr[GAP_DITHER_W-1:0]) - pos_t'(1 + NEAR_FIRST);
    end
  end

  // COMPLETED WINDOWS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_window_complete <= 1'b0;
      seq_done_win_log2   <= WIN_LOG2_W'(WIN_LOG2_MIN);
    end else begin
      seq_window_complete <= loop_tb_win_last_next;
      if (loop_tb_win_last_next) seq_done_win_log2 <= win_log2_now;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_armed <= 1'b0;
    end else if (loop_tb_win_last_next || period_decide || stop_any) begin
      upd_armed <= loop_tb_win_last_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due <= 1'b0;
      due_land <= '0;
    end else begin
      due <= keep_period || keep_reload;
      if (keep_period) begin
        due_land <= LAND_W'(end_pos - pos - pos_t'(2));
      end else if (keep_reload) begin
        due_land <= LAND_W'(restart_count - RESTART_W'(2));
      end
    end
  end

  // RESTART COUNTDOWN
  // Reset leaves the count at 1024 for cycle -1, so the first window starts
  // on cycle 1024.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_active <= 1'b1;
      reload_armed   <= 1'b0;
      restart_count  <= RESTART_W'(RESTART_LEAD);
    end else if (regs_loop_restart_next) begin
      restart_active <= 1'b1;
      reload_armed   <= 1'b1;
      restart_count  <= RESTART_W'(RESTART_LEAD - 1);
    end else if (tb_loop_resume_lead) begin
      restart_active <= 1'b1;
      reload_armed   <= 1'b0;
      restart_count  <= RESTART_W'(RESTART_LEAD - 2);
    end else if (stop_any || start_restart) begin
      restart_active <= 1'b0;
      reload_armed   <= 1'b0;
    end else begin
      if (reload_decide) reload_armed <= 1'b0;
      if (restart_active) restart_count <= restart_count - 1'b1;
    end
  end

  // LANDINGS AHEAD
  // The flag after cycle c covers landings on c + NEAR_FIRST to c + NEAR_LAST,
  // because a write acting on t is refused from the state after t - 2. A
  // stop takes out the update or reload it drops on the stop cycle itself.
  // Cycles to the landing are end_pos - pos in the period, land_count once
  // decided, due_land + 1 when kept through a stop and restart_count for a
  // reload.
  logic near_period;
  logic near_decided;
  logic near_due;
  logic near_reload;

  assign near_period = period_active && !first_beat && pos >= near_first_pos &&
      pos <= near_last_pos && (!stop_any || period_decide_next);
  assign near_decided = land_active && land_count >= LAND_W'(NEAR_FIRST) &&
      land_count <= LAND_W'(NEAR_LAST);
  assign near_due = due && due_land >= LAND_W'(NEAR_FIRST - 1) && due_land <= LAND_W'(NEAR_LAST - 1);
  assign near_reload = reload_armed && restart_count >= RESTART_W'(NEAR_FIRST) &&
      restart_count <= RESTART_W'(NEAR_LAST) && (!stop_any || reload_decide_next);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_land_near <= 1'b0;
    end else begin
      seq_land_near <= near_period || near_decided || near_due || near_reload;
    end
  end

  // EVENTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_update_dropped <= 1'b0;
      seq_restart <= 1'b0;
    end else begin
      seq_update_dropped <= drop_any;
      seq_restart <= regs_loop_restart_next;
    end
  end

endmodule
