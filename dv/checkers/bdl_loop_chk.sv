module bdl_loop_chk
  import bdl_pkg::*;
  import bdl_solver_pkg::*;
#(
    parameter bit TRIM_ONLY = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic [WIN_LOG2_W-1:0] win_log2,
    input logic [ L_APPLY_W-1:0] l_apply,

    input logic win_start_next,
    input logic win_last_next,
    input logic win_abort_next,
    input logic upd_land_next,
    input logic stop_next,
    input logic resume_next,
    input logic resume_lead,
    input logic restart_next,

    input logic [LANES-1:0] ofs_wr,
    input logic [LANES-1:0] gain_wr,
    input logic [LANES-1:0] ofs_pending,
    input logic [LANES-1:0] gain_pending,
    input logic             decide,
    input logic             restart,
    input logic             update_dropped,

    input logic window_done,
    input logic window_complete,
    input logic window_owed,
    input logic eval_busy,

    input logic                         ofs_write,
    input logic signed [          33:0] ofs_sum,
    input logic signed [ OFS_INT_W-1:0] ofs_new,
    input logic signed [          33:0] gain_sum,
    input logic signed [GAIN_INT_W-1:0] gain_new,

    input logic                      eval_done,
    input logic                      skew_idle,
    input logic                      skew_owed,
    input logic                      cmd_valid,
    input bdl_skew_cmd_t             cmd,
    input logic          [LANES-1:0] strobe_next,

    input logic eval_read,
    input logic skew_read,
    input logic msd_valid,
    input logic msd_first,
    input logic solver_mode,

    input logic solver_start,
    input logic solver_ready,
    input logic solver_gain_frozen,
    input logic solver_skew_frozen,
    input logic frz_guard,
    input logic regs_frz_guard,
    input logic solver_owed,
    input logic solver_gain_wr,
    input logic solver_cmd_valid,
    input logic skew_cmd_valid,
    input logic int_idle
);

  localparam int SINCE_W = WIN_LOG2_MAX + 2;
  localparam int DUE_W = 11;

  // WINDOW TRACKING
  logic start_beat;
  logic in_window;
  logic [SINCE_W-1:0] since_start;  // beats since the last window start
  logic [SINCE_W-1:0] window_beats;
  logic period_clean;  // no stop, restart or resume since the last start

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_beat <= 1'b0;
      in_window <= 1'b0;
      since_start <= '0;
      window_beats <= '0;
      period_clean <= 1'b0;
    end else begin
      start_beat <= win_start_next;
      if (win_start_next) begin
        since_start <= '0;
      end else begin
        since_start <= since_start + 1'b1;
      end
      if (start_beat) window_beats <= SINCE_W'(1) << win_log2;
      if (win_abort_next || win_last_next) begin
        in_window <= 1'b0;
      end else if (win_start_next) begin
        in_window <= 1'b1;
      end
      if (win_start_next && !stop_next && !restart_next) begin
        period_clean <= 1'b1;
      end else if (stop_next || restart_next || resume_lead) begin
        period_clean <= 1'b0;
      end
    end
  end

  // RESTART DUE
  logic stopped;
  logic due_active;
  logic [DUE_W-1:0] due_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stopped <= 1'b1;
      due_active <= 1'b1;
      due_count <= DUE_W'(RESTART_LEAD);
    end else begin
      if (restart_next) begin
        due_active <= 1'b1;
        due_count  <= DUE_W'(RESTART_LEAD - 1);
      end else if (resume_lead) begin
        due_active <= 1'b1;
        due_count  <= DUE_W'(RESTART_LEAD - 2);
      end else if (stop_next || (due_active && due_count == '0)) begin
        due_active <= 1'b0;
      end else if (due_active) begin
        due_count <= due_count - 1'b1;
      end
      if (stop_next || restart_next) begin
        stopped <= 1'b1;
      end else if (win_start_next) begin
        stopped <= 1'b0;
      end
    end
  end

  // UPDATE BOOKKEEPING
  logic window_update;  // a completed window has an update not yet landed or dropped
  logic [1:0] reload_updates;  // restarts whose reload may still land
  logic dropped_quiet;  // a commit stop dropped the update, nothing may be written

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_update  <= 1'b0;
      reload_updates <= '0;
      dropped_quiet  <= 1'b0;
    end else begin
      if (win_last_next) begin
        window_update <= 1'b1;
      end else if (upd_land_next || update_dropped) begin
        window_update <= 1'b0;
      end
      if (restart_next && reload_updates != 2'd3) begin
        reload_updates <= reload_updates + 1'b1;
      end else if (!restart_next && upd_land_next && !window_update && reload_updates != '0) begin
        reload_updates <= reload_updates - 1'b1;
      end
      if (win_last_next || restart) begin
        dropped_quiet <= 1'b0;
      end else if (update_dropped) begin
        dropped_quiet <= 1'b1;
      end
    end
  end

  // ENGINE BUDGET
  localparam int ENGINE_BUDGET = 250;

  logic [8:0] engine_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_cycles <= '0;
    end else if (window_done) begin
      engine_cycles <= 9'd1;
    end else if (engine_cycles != '0 && (window_owed || skew_owed) && engine_cycles != '1) begin
      engine_cycles <= engine_cycles + 1'b1;
    end else if (!window_owed && !skew_owed) begin
      engine_cycles <= '0;
    end
  end

  a_engine_budget :
  assert property (@(posedge clk) disable iff (!rst_n) engine_cycles <= 9'(ENGINE_BUDGET));

  // SCHEDULE
  a_first_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_start_next && stopped && !resume_next |-> due_active && due_count == '0);

  a_restart_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      due_active && due_count == '0 && !stop_next |-> win_start_next);

  a_window_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_last_next |-> !start_beat && since_start + 1'b1 == window_beats - 1'b1);

  a_window_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_start_next && period_clean && !resume_next |->
      since_start + 1'b1 >= window_beats + SINCE_W'(GAP_BASE) &&
      since_start + 1'b1 <= window_beats + SINCE_W'(2 * GAP_BASE - 1));

  a_last_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) win_last_next |-> in_window);

  a_abort_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_abort_next |-> (in_window || win_start_next) && (stop_next || restart_next));

  a_last_not_aborted :
  assert property (@(posedge clk) disable iff (!rst_n) win_last_next |-> !win_abort_next);

  // PROGRESS
  // Windows as the statistics see them on the stage-1 beat. Quiet counts the
  // beats since the last window closed, the schedule restarted, or a commit
  // stopped it, and stays 0 until that commit lands or is cancelled. The
  // first cycle out of reset is the one before cycle 0.
  localparam int QUIET_W = WIN_LOG2_MAX + 2;
  localparam int GAP_W = GAP_DITHER_W + 1;

  typedef logic [QUIET_W-1:0] quiet_t;

  logic running;
  logic start_s1;
  logic last_s1;
  logic abort_s1;
  logic stop_s1;
  logic restart_s1;
  logic held_reg;
  logic held;  // a commit holds the schedule on this beat
  logic window_open;
  logic window_now;
  logic [WIN_LOG2_W-1:0] window_log2_reg;
  logic [WIN_LOG2_W-1:0] window_log2;
  logic [SINCE_W-1:0] window_pos_reg;
  logic [SINCE_W-1:0] window_pos;
  logic [SINCE_W-1:0] window_final;
  logic gap_open;
  logic [15:0] gap_lfsr;
  logic [GAP_W-1:0] gap_reg;
  logic [GAP_W-1:0] gap;
  quiet_t quiet_reg;
  quiet_t quiet;
  quiet_t quiet_bound;

  always_comb begin
    held = held_reg || stop_s1;
    window_now = !abort_s1 && (start_s1 || window_open);
    window_log2 = start_s1 ? win_log2 : window_log2_reg;
    window_pos = start_s1 ? '0 : window_pos_reg + 1'b1;
    window_final = (SINCE_W'(1) << window_log2) - 1'b1;
    gap = start_s1 ? GAP_W'(GAP_BASE) + GAP_W'(gap_lfsr[GAP_DITHER_W-1:0]) : gap_reg;
    quiet = (held || restart_s1 || (window_now && last_s1)) ? '0 : quiet_reg + 1'b1;
    quiet_bound = window_now ? quiet_t'(window_final) + quiet_t'(2 * GAP_BASE) :
        quiet_t'(2 * GAP_BASE - 1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      start_s1 <= 1'b0;
      last_s1 <= 1'b0;
      abort_s1 <= 1'b0;
      stop_s1 <= 1'b0;
      restart_s1 <= 1'b0;
      held_reg <= 1'b0;
      window_open <= 1'b0;
      window_log2_reg <= '0;
      window_pos_reg <= '0;
      gap_open <= 1'b0;
      gap_lfsr <= GAP_LFSR_SEED;
      gap_reg <= '0;
      quiet_reg <= quiet_t'(-2);
    end else begin
      running <= 1'b1;
      start_s1 <= win_start_next;
      last_s1 <= win_last_next;
      abort_s1 <= win_abort_next;
      stop_s1 <= stop_next;
      restart_s1 <= restart_next;
      held_reg <= held && !resume_next && !resume_lead;
      window_open <= window_now && !last_s1;
      window_log2_reg <= window_log2;
      window_pos_reg <= window_pos;
      gap_reg <= gap;
      quiet_reg <= quiet;
      if (win_start_next) begin
        gap_lfsr <= {gap_lfsr[14:0], gap_lfsr[15] ^ gap_lfsr[13] ^ gap_lfsr[12] ^ gap_lfsr[10]};
      end
      if (start_s1 || held || restart_s1) gap_open <= 1'b0;
      else if (window_now && last_s1) gap_open <= 1'b1;
    end
  end

  // A window that is not abandoned closes on its beat W - 1
  a_window_closes :
  assert property (@(posedge clk) disable iff (!rst_n)
      running && window_now && window_pos == window_final |-> last_s1);

  a_window_closes_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      running && last_s1 |-> window_now && window_pos == window_final);

  // The next window starts G + 1 beats after the last beat of the one before
  a_gap_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      running && gap_open && !held && !restart_s1 |->
      start_s1 == (quiet == quiet_t'(gap_reg) + 1'b1));

  // Unless a commit holds the schedule, a window starts within 1024 beats
  // and closes within W + 1023 beats of the last close or restart
  a_window_progress :
  assert property (@(posedge clk) disable iff (!rst_n) running && !held |-> quiet <= quiet_bound);

  a_held_no_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_reg && !resume_next |-> !win_start_next);

  // UPDATES
  // Every pending value and strobe decision is ready by X - L_apply - 3,
  // the solver's included.
  a_ready_at_decision :
  assert property (@(posedge clk) disable iff (!rst_n) decide |-> !window_owed && !solver_owed);

  a_one_update_per_window :
  assert property (@(posedge clk) disable iff (!rst_n) win_last_next |-> !window_update);

  a_update_on_next_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_start_next && period_clean && window_update |-> upd_land_next);

  a_landing_has_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_land_next |-> window_update || reload_updates != '0);

  a_dropped_not_written :
  assert property (@(posedge clk) disable iff (!rst_n) dropped_quiet |-> !decide);

  a_window_evaluated :
  assert property (@(posedge clk) disable iff (!rst_n) window_complete |-> !window_owed);

  a_no_overlapping_evaluation :
  assert property (@(posedge clk) disable iff (!rst_n) window_done |-> !eval_busy);

  // PENDING VALUES
  a_ofs_pending_free :
  assert property (@(posedge clk) disable iff (!rst_n) (ofs_wr & ofs_pending) == '0);

  a_gain_pending_free :
  assert property (@(posedge clk) disable iff (!rst_n) (gain_wr & gain_pending) == '0);

  a_update_writes_all :
  assert property (@(posedge clk) disable iff (!rst_n) decide |-> &ofs_wr && &gain_wr);

  // INTEGRATORS
  // A written value equals the wide sum, or the rail on the side it left.
  function automatic logic fits(logic signed [33:0] sum, logic signed [33:0] value, int width);
    logic signed [33:0] top;
    logic signed [33:0] bottom;
    top = (34'sd1 <<< (width - 1)) - 34'sd1;
    bottom = -(34'sd1 <<< (width - 1));
    if (sum > top) return value == top;
    if (sum < bottom) return value == bottom;
    return value == sum;
  endfunction

  a_ofs_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) ofs_write |-> fits(
      ofs_sum, 34'(ofs_new), OFS_INT_W
  ));

  a_gain_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) ofs_write |-> fits(
      gain_sum, 34'(gain_new), GAIN_INT_W
  ));

  // SKEW COMMANDS
  logic [LANES-1:0] commanded;  // lanes with a command from this window
  logic [LANES-1:0] loaded;  // lanes with a load from this window
  logic recentred;
  logic [2:1] decide_delay;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commanded <= '0;
      loaded <= '0;
      recentred <= 1'b0;
      decide_delay <= '0;
    end else begin
      decide_delay <= {decide_delay[1], decide};
      if (eval_done) begin
        commanded <= '0;
        loaded <= '0;
        recentred <= 1'b0;
      end else if (cmd_valid) begin
        if (cmd.load) loaded[cmd.lane] <= 1'b1;
        else if (cmd.recentre) recentred <= 1'b1;
        else commanded[cmd.lane] <= 1'b1;
      end
    end
  end

  a_commands_before_decision :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide |-> skew_idle && !skew_owed && !cmd_valid);

  a_command_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd.recentre && !cmd.load |->
      cmd.lane != '0 && !commanded[cmd.lane] && !recentred && loaded == '0);

  a_recentre_after_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd.recentre |-> !cmd.load && commanded != '0 && !recentred);

  a_load_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd.load |-> !loaded[cmd.lane] && commanded == '0 && !recentred);

  // A step is a power of two, up to 2^31 either way.
  logic [SKEW_DELTA_W-1:0] step_size;

  assign step_size = cmd.delta[SKEW_DELTA_W-1] ? -cmd.delta : cmd.delta;

  a_command_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd.recentre && !cmd.load && cmd.delta != '0 |->
      $countones(
      step_size
  ) == 1 && !step_size[SKEW_DELTA_W-1]);

  a_strobe_after_decision :
  assert property (@(posedge clk) disable iff (!rst_n) strobe_next == (decide_delay[2] ? '1 : '0));

  // The step has the sign of the error it was formed from.
  a_command_sign :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd.recentre && !cmd.load |->
      (cmd.delta == '0) == (cmd.err == '0) && (cmd.delta < 0) == (cmd.err < 0));

  // SKEW PASS
  // Every D of a window is summed before the skew pass reads any lane, and
  // the two read passes never meet on the statistics port.
  logic [LANES:0] msd_count;  // one bit per D summed in this window

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msd_count <= '0;
    end else if (window_done) begin
      msd_count <= '0;
    end else if (msd_valid) begin
      msd_count <= msd_first ? (LANES + 1)'(1) : {msd_count[LANES-1:0], 1'b1};
    end
  end

  a_read_port_shared :
  assert property (@(posedge clk) disable iff (!rst_n) !(eval_read && skew_read));

  a_mean_before_pass :
  assert property (@(posedge clk) disable iff (!rst_n) skew_read |-> msd_count[LANES-1]);

  // SOLVER
  // The solver owns gain and skew in every mode but statistics-only, and the
  // lane-wise loops own them there. Its gain write comes after the lane pass
  // of the integrators, and it shares the trim port with the skew loop.
  a_solver_ready_mode :
  assert property (@(posedge clk) disable iff (!rst_n) solver_ready |-> solver_mode);

  a_solver_gain_mode :
  assert property (@(posedge clk) disable iff (!rst_n) solver_gain_wr |-> solver_mode && int_idle);

  a_solver_cmd_mode :
  assert property (@(posedge clk) disable iff (!rst_n) solver_cmd_valid |-> solver_mode);

  a_skew_cmd_mode :
  assert property (@(posedge clk) disable iff (!rst_n) skew_cmd_valid |-> !solver_mode);

  a_cmd_port_shared :
  assert property (@(posedge clk) disable iff (!rst_n) !(skew_cmd_valid && solver_cmd_valid));

  a_load_from_solver :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && cmd.load |-> solver_cmd_valid);

  // The solver starts with the bank copy and takes the evaluation's results
  // when the skew pass is done. The skew pass runs ahead of the evaluation
  // in these modes, so the freeze reasons must be known by then.
  logic evaluated;  // this window's freeze reasons are known

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evaluated <= 1'b0;
    end else if (window_done || eval_done) begin
      evaluated <= eval_done;
    end
  end

  a_solver_after_evaluation :
  assert property (@(posedge clk) disable iff (!rst_n) solver_ready |-> evaluated);

  a_solver_on_copy :
  assert property (@(posedge clk) disable iff (!rst_n) solver_start |-> window_done);

  a_solver_one_run :
  assert property (@(posedge clk) disable iff (!rst_n) solver_start |-> !solver_owed);

  // GUARD BAND
  // The rule is left out of statistics-only windows, and it freezes gain and
  // skew of the solver in the window it is raised.
  a_guard_mode :
  assert property (@(posedge clk) disable iff (!rst_n) eval_done && frz_guard |-> solver_mode);

  a_guard_reported :
  assert property (@(posedge clk) disable iff (!rst_n) regs_frz_guard == (eval_done && frz_guard));

  a_guard_freezes_solver :
  assert property (@(posedge clk) disable iff (!rst_n)
      solver_ready && frz_guard |-> solver_gain_frozen && solver_skew_frozen);

  // COVERAGE
  c_abort :
  cover property (@(posedge clk) disable iff (!rst_n) win_abort_next);

  c_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) update_dropped);

  c_landing_after_stop :
  cover property (@(posedge clk) disable iff (!rst_n) upd_land_next && stopped);

  c_long_lead :
  cover property (@(posedge clk) disable iff (!rst_n) decide && l_apply == 7'd127);

  c_recentre :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_valid && cmd.recentre);

  c_solver_long_lead :
  cover property (@(posedge clk) disable iff (!rst_n) decide && solver_mode && l_apply == 7'd127);

  c_solver_restart_in_run :
  cover property (@(posedge clk) disable iff (!rst_n) restart && solver_owed);

  c_guard_in_run :
  cover property (@(posedge clk) disable iff (!rst_n) solver_ready && frz_guard);


endmodule

bind bdl_loop bdl_loop_chk #(
    .TRIM_ONLY(TRIM_ONLY)
) u_loop_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .win_log2          (regs_cal_cfg.win_log2),
    .l_apply           (regs_l_apply),
    .win_start_next    (loop_tb_win_start_next),
    .win_last_next     (loop_tb_win_last_next),
    .win_abort_next    (loop_tb_win_abort_next),
    .upd_land_next     (loop_tb_upd_land_next),
    .stop_next         (tb_loop_stop_next),
    .resume_next       (tb_loop_resume_next),
    .resume_lead       (tb_loop_resume_lead),
    .restart_next      (regs_loop_restart_next),
    .ofs_wr            (loop_front_ofs_wr),
    .gain_wr           (loop_front_gain_wr),
    .ofs_pending       (front_loop_ofs_pending),
    .gain_pending      (front_loop_gain_pending),
    .decide            (loop_trim_decide),
    .restart           (loop_trim_restart),
    .update_dropped    (loop_regs_update_dropped),
    .window_done       (stats_loop_window_done),
    .window_complete   (seq_window_complete),
    .window_owed       (int_window_owed),
    .eval_busy         (eval_busy),
    .ofs_write         (u_integrator.update_valid[2]),
    .ofs_sum           (u_integrator.ofs_sum_s3),
    .ofs_new           (u_integrator.ofs_new),
    .gain_sum          (u_integrator.gain_sum_s3),
    .gain_new          (u_integrator.gain_new),
    .eval_done         (eval_int_done),
    .skew_idle         (skew_idle),
    .skew_owed         (skew_owed),
    .cmd_valid         (loop_trim_cmd_valid),
    .cmd               (loop_trim_cmd),
    .strobe_next       (loop_trim_strobe_next),
    .eval_read         (eval_stats_rd_en),
    .skew_read         (skew_stats_rd_en),
    .msd_valid         (eval_skew_msd_valid),
    .msd_first         (eval_skew_msd_first),
    .solver_mode       (eval_solver_mode),
    .solver_start      (eval_solver_start),
    .solver_ready      (eval_solver_ready),
    .solver_gain_frozen(eval_solver_gain_frozen),
    .solver_skew_frozen(eval_solver_skew_frozen),
    .frz_guard         (eval_int_frz_guard),
    .regs_frz_guard    (loop_regs_frz_guard),
    .solver_owed       (solver_owed),
    .solver_gain_wr    (solver_int_gain_wr),
    .solver_cmd_valid  (solver_trim_cmd_valid),
    .skew_cmd_valid    (skew_trim_cmd_valid),
    .int_idle          (!int_busy)
);
