module bdl_window_formal
  import bdl_pkg::*;
#(
    parameter int WIN_LOG2_LIMIT = WIN_LOG2_MAX  // largest WIN_LOG2 the registers may hold
) (
    input logic clk,

    input logic [WIN_LOG2_W-1:0] regs_win_log2,
    input logic [ L_APPLY_W-1:0] regs_l_apply,
    input logic                  tb_loop_stop_next,
    input logic                  tb_loop_resume_next,
    input logic                  tb_loop_resume_lead,
    input logic                  regs_loop_restart_next
);

  localparam int POS_W = WIN_LOG2_MAX + 1;
  localparam int QUIET_W = WIN_LOG2_MAX + 2;
  localparam int GAP_W = GAP_DITHER_W + 1;

  typedef logic [POS_W-1:0] pos_t;
  typedef logic [QUIET_W-1:0] quiet_t;

  // RESET
  // The harness starts in reset for one cycle and never resets again. The
  // first cycle out of reset decides the flags of cycle 0.
  logic rst_n = 1'b0;
  logic running = 1'b0;  // past the cycle before cycle 0

  always_ff @(posedge clk) begin
    rst_n   <= 1'b1;
    running <= rst_n;
  end

  // DESIGN
  logic loop_tb_win_start_next;
  logic loop_tb_win_last_next;
  logic loop_tb_win_abort_next;
  logic loop_tb_upd_land_next;
  logic seq_decide;
  logic seq_update_dropped;
  logic seq_restart;
  logic seq_window_complete;
  logic [WIN_LOG2_W-1:0] seq_done_win_log2;

  bdl_loop_seq dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_win_log2         (regs_win_log2),
      .regs_l_apply          (regs_l_apply),
      .tb_loop_stop_next     (tb_loop_stop_next),
      .tb_loop_resume_next   (tb_loop_resume_next),
      .tb_loop_resume_lead   (tb_loop_resume_lead),
      .regs_loop_restart_next(regs_loop_restart_next),
      .loop_tb_win_start_next(loop_tb_win_start_next),
      .loop_tb_win_last_next (loop_tb_win_last_next),
      .loop_tb_win_abort_next(loop_tb_win_abort_next),
      .loop_tb_upd_land_next (loop_tb_upd_land_next),
      .seq_decide            (seq_decide),
      .seq_update_dropped    (seq_update_dropped),
      .seq_restart           (seq_restart),
      .seq_window_complete   (seq_window_complete),
      .seq_done_win_log2     (seq_done_win_log2)
  );

  // STAGE-1 FLAGS
  // The window flags and the stop and restart requests are for the next
  // beat, so they are registered as the timebase does. Landing and the
  // cancel of a stopped commit are for the beat of this cycle.
  logic start_s1;
  logic last_s1;
  logic abort_s1;
  logic stop_s1;
  logic restart_s1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_s1 <= 1'b0;
      last_s1 <= 1'b0;
      abort_s1 <= 1'b0;
      stop_s1 <= 1'b0;
      restart_s1 <= 1'b0;
    end else begin
      start_s1 <= loop_tb_win_start_next;
      last_s1 <= loop_tb_win_last_next;
      abort_s1 <= loop_tb_win_abort_next;
      stop_s1 <= tb_loop_stop_next;
      restart_s1 <= regs_loop_restart_next;
    end
  end

  // COMMIT HOLD
  // A commit holds the schedule from the beat its stop acts on to the beat
  // it lands or is cancelled on.
  logic held_reg;
  logic held;
  logic held_next;

  always_comb begin
    held = held_reg || stop_s1;
    held_next = held && !tb_loop_resume_next && !tb_loop_resume_lead;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) held_reg <= 1'b0;
    else held_reg <= held_next;
  end

  // ENVIRONMENT
  // WIN_LOG2 is refused outside 12 to 24. Landing and the resume after a
  // cancel only come for a commit that stopped the schedule, and CAL_RESTART
  // is refused while a commit is armed or fired. A cancel never meets the
  // stop of the next commit, because arming is refused on a realignment and
  // two COMMIT_CTRL writes are at least five cycles apart.
  always_comb begin
    assume (regs_win_log2 >= WIN_LOG2_W'(WIN_LOG2_MIN));
    assume (regs_win_log2 <= WIN_LOG2_W'(WIN_LOG2_LIMIT));
    if (tb_loop_resume_next || tb_loop_resume_lead) assume (held);
    assume (!(tb_loop_resume_next && tb_loop_resume_lead));
    assume (!(tb_loop_stop_next && tb_loop_resume_lead));
    if (regs_loop_restart_next) assume (!held_next && !tb_loop_stop_next);
    if (!rst_n) begin
      assume (!tb_loop_stop_next && !tb_loop_resume_next && !tb_loop_resume_lead);
      assume (!regs_loop_restart_next);
    end
  end

  // REFERENCE WINDOWS
  // Windows as the statistics see them, from the Calibration windows
  // section. Quiet counts the beats since the last window closed, the
  // schedule restarted, or the commit hold ended, and stays 0 while held.
  logic window_open;
  logic in_window;
  logic closing;
  logic [WIN_LOG2_W-1:0] window_log2_reg;
  logic [WIN_LOG2_W-1:0] window_log2;
  pos_t window_pos_reg;
  pos_t window_pos;  // beats since the first beat
  pos_t window_final;  // W - 1
  logic gap_open;  // the window closed and the next has not started
  logic [15:0] lfsr;
  logic [GAP_W-1:0] gap_reg;
  logic [GAP_W-1:0] gap;  // G of the last window that started
  quiet_t quiet_reg;
  quiet_t quiet;
  quiet_t quiet_bound;
  logic restarting;

  always_comb begin
    in_window = !abort_s1 && (start_s1 || window_open);
    window_log2 = start_s1 ? regs_win_log2 : window_log2_reg;
    window_pos = start_s1 ? '0 : window_pos_reg + 1'b1;
    window_final = (pos_t'(1) << window_log2) - 1'b1;
    closing = in_window && last_s1;
    gap = start_s1 ? GAP_W'(GAP_BASE) + GAP_W'(lfsr[GAP_DITHER_W-1:0]) : gap_reg;
    restarting = held || restart_s1 || closing;
    quiet = restarting ? '0 : quiet_reg + 1'b1;
    quiet_bound = in_window ? quiet_t'(window_final) + quiet_t'(GAP_BASE * 2) : quiet_t'(GAP_BASE * 2 - 1);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_open <= 1'b0;
      window_log2_reg <= '0;
      window_pos_reg <= '0;
      gap_open <= 1'b0;
      lfsr <= GAP_LFSR_SEED;
      gap_reg <= '0;
      quiet_reg <= quiet_t'(-2);
    end else begin
      window_open <= in_window && !last_s1;
      window_log2_reg <= window_log2;
      window_pos_reg <= window_pos;
      gap_reg <= gap;
      quiet_reg <= quiet;
      if (loop_tb_win_start_next) lfsr <= {lfsr[14:0], lfsr[15] ^ lfsr[13] ^ lfsr[12] ^ lfsr[10]};
      if (start_s1 || held || restart_s1) gap_open <= 1'b0;
      else if (closing) gap_open <= 1'b1;
    end
  end

  // PROGRESS PROPERTIES
  always_comb begin
    if (running) begin
      // A window that is not abandoned closes on its beat W - 1, and on no
      // other beat
      if (in_window && window_pos == window_final) assert (last_s1);
      if (last_s1) assert (in_window && window_pos == window_final);

      // The next window starts G + 1 beats after the last beat of the one
      // before, with G = 512 + (l & 511) from the gap LFSR
      if (gap_open && !held && !restart_s1)
        assert (start_s1 == (quiet == quiet_t'(gap_reg) + 1'b1));

      // Without a commit holding it, a window closes within W + 1023 beats
      // of the last close, restart or hold
      if (!held) assert (quiet <= quiet_bound);
      if (!held && !in_window) assert (quiet <= quiet_t'(GAP_BASE * 2 - 1));

      // Nothing starts while a commit holds the schedule, except on landing
      if (held_reg && !tb_loop_resume_next) assert (!loop_tb_win_start_next);
    end
  end

  // DESIGN INVARIANTS
  // They tie the window position, the limits, the restart countdown and the
  // LFSR of the design to the reference, so that induction is shallow.
  always_comb begin
    if (rst_n) begin
      assert (dut.gap_lfsr == lfsr);
      assert (dut.first_beat == start_s1);
      assert (dut.in_window == in_window);
      if (in_window) begin
        assert (dut.pos == window_pos);
        assert (window_pos <= window_final);
        assert (quiet <= quiet_t'(window_pos) + quiet_t'(GAP_BASE * 2));
      end
      if (!start_s1 && (in_window || gap_open)) begin
        assert (dut.win_log2_now == window_log2);
        assert (dut.final_pos == window_final);
        assert (dut.last_pos == window_final - 1'b1);
        assert (dut.end_pos == window_final + pos_t'(gap_reg));
        assert (gap_reg >= GAP_W'(GAP_BASE));
      end
      if (window_open || gap_open) assert (window_log2 <= WIN_LOG2_W'(WIN_LOG2_LIMIT));
      if (window_open || gap_open) assert (window_log2 >= WIN_LOG2_W'(WIN_LOG2_MIN));
      if (gap_open && !start_s1 && !held && !restart_s1) begin
        assert (dut.period_active && !dut.in_window && !dut.first_beat);
        assert (dut.pos == window_final + pos_t'(quiet));
        assert (quiet <= quiet_t'(gap_reg));
        assert (!in_window);
      end
      if (dut.period_active && !dut.first_beat && !dut.in_window) assert (gap_open);
      if (dut.restart_active) begin
        assert (!dut.period_active && !dut.in_window);
        if (!held) assert (quiet_t'(dut.restart_count) + quiet == quiet_t'(RESTART_LEAD - 1));
      end
      if (held_reg) assert (!dut.period_active && !dut.restart_active && !dut.in_window);
      if (!held) assert (dut.period_active || dut.restart_active);
      if (dut.period_active && !held) assert (in_window || gap_open);
    end
  end

  // COVERS
  always_comb begin
    if (rst_n) begin
      cover (start_s1 && restart_s1);
      cover (held && tb_loop_resume_lead);
      cover (held && tb_loop_resume_next && loop_tb_win_start_next);
      cover (abort_s1 && start_s1);
    end
  end

endmodule
