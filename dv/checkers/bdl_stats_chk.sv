module bdl_stats_chk
  import bdl_pkg::*;
#(
    parameter bit TRIM_ONLY = 1'b0
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           egress_stats_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input bdl_side_t                                      egress_stats_side,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                           loop_stats_rd_en,
    input logic            [LANE_W-1:0]                   loop_stats_rd_lane,
    input bdl_stat_field_e                                loop_stats_rd_field,
    input logic            [ ACC_W-1:0]                   stats_loop_rd_data,
    input logic                                           regs_stats_rd_en,
    input logic            [LANE_W-1:0]                   regs_stats_rd_lane,
    input bdl_stat_field_e                                regs_stats_rd_field,
    input logic            [ ACC_W-1:0]                   stats_regs_rd_data,
    input logic                                           stats_loop_window_done,
    input logic                                           stats_regs_acc_sat,
    input logic                                           term_valid_s2,
    input logic                                           term_load_s2,
    input logic                                           term_add_s2,
    input logic            [ LANES-1:0][       ACC_W-1:0] sum_s4,
    input logic            [ LANES-1:0]                   sum_negative_s4,
    input logic            [ LANES-1:0][       ACC_W-1:0] power_s4,
    input logic            [ LANES-1:0][       ACC_W-1:0] msd_s4,
    input logic            [ LANES-1:0][       ACC_W-1:0] sens_s4,
    input logic            [ LANES-1:0][   OVR_CNT_W-1:0] ovr_count_s4,
    input logic            [ LANES-1:0][SAT_SENS:SAT_SUM] sat_s4,
    input logic                                           sol_swap,
    input logic            [       1:0]                   sol_swap_sat,
    input logic            [ LANES-1:0][       ACC_W-1:0] sol_bank_b,
    input logic            [ LANES-1:0][       ACC_W-1:0] sol_bank_c,
    input logic                                           stats_loop_sol_valid,
    input logic            [       1:0]                   stats_loop_sol_sat
);

  localparam logic [ACC_W-1:0] ACC_MAX = {1'b0, {(ACC_W - 1) {1'b1}}};
  localparam logic [ACC_W-1:0] ACC_MIN = {1'b1, {(ACC_W - 1) {1'b0}}};
  localparam logic signed [ACC_W-1:0] SUM_STEP_MAX = ACC_W'(2 ** (SAMPLE_W - 1));
  localparam logic [6:0] DONE_LATENCY_MAX = 7'd64;  // tap to the solver's last beat, and some
  localparam int WIN_LEN_W = WIN_LOG2_MAX + 2;
  localparam logic [WIN_LEN_W-1:0] WIN_LEN_MIN = WIN_LEN_W'(1) << WIN_LOG2_MIN;
  localparam logic [WIN_LEN_W-1:0] WIN_LEN_MAX = WIN_LEN_W'(1) << WIN_LOG2_MAX;
  localparam logic [5:0] WINDOW_SPACING_MIN = 6'd48;

  // INPUT WINDOW TRACKING
  logic beat_start;
  logic beat_last;
  logic beat_abort;
  logic beat_in_window;
  logic beat_completes;
  logic window_open;
  logic [WIN_LEN_W-1:0] window_length;
  logic [WIN_LEN_W-1:0] window_length_next;

  assign beat_start = egress_stats_valid && egress_stats_side.win_start;
  assign beat_last = egress_stats_valid && egress_stats_side.win_last;
  assign beat_abort = egress_stats_valid && egress_stats_side.win_abort;
  assign beat_in_window = egress_stats_valid && !beat_abort && (beat_start || window_open);
  assign beat_completes = beat_in_window && beat_last;

  always_comb begin
    if (beat_start) begin
      window_length_next = WIN_LEN_W'(1);
    end else if (window_length == '1) begin
      window_length_next = window_length;
    end else begin
      window_length_next = window_length + WIN_LEN_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_open   <= 1'b0;
      window_length <= '0;
    end else if (egress_stats_valid) begin
      window_open <= beat_in_window && !beat_last;
      if (beat_in_window) begin
        window_length <= window_length_next;
      end
    end
  end

  // WINDOW PROTOCOL
  a_valid_no_stall :
  assert property (@(posedge clk) disable iff (!rst_n) egress_stats_valid |=> egress_stats_valid);

  a_flags_need_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      !egress_stats_valid |-> !egress_stats_side.win_start && !egress_stats_side.win_last &&
      !egress_stats_side.win_abort);

  a_last_inside_window :
  assert property (@(posedge clk) disable iff (!rst_n) beat_last |-> beat_in_window || beat_abort);

  a_start_closes_window :
  assert property (@(posedge clk) disable iff (!rst_n) beat_start && window_open |-> beat_abort);

  a_window_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_completes |-> window_length_next >= WIN_LEN_MIN && window_length_next <= WIN_LEN_MAX);

  // WINDOW SPACING
  // The bank copy waits for the solver's last beat, so a new window must not
  // load the accumulators before it. The schedule keeps 512 beats between
  // windows.
  logic [5:0] since_completion;
  logic completion_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_completion <= '0;
      completion_seen  <= 1'b0;
    end else if (egress_stats_valid) begin
      if (beat_completes) begin
        since_completion <= '0;
        completion_seen  <= 1'b1;
      end else if (since_completion != '1) begin
        since_completion <= since_completion + 6'd1;
      end
    end
  end

  a_window_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_start && completion_seen |-> since_completion >= WINDOW_SPACING_MIN - 6'd1);

  // WINDOW DONE
  // Windows are far longer than the done latency, so at most one completed
  // window waits for its pulse.
  logic done_pending;
  logic [6:0] done_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_pending <= 1'b0;
      done_age     <= '0;
    end else if (beat_completes) begin
      done_pending <= 1'b1;
      done_age     <= '0;
    end else if (stats_loop_window_done) begin
      done_pending <= 1'b0;
    end else if (done_pending && done_age != '1) begin
      done_age <= done_age + 7'd1;
    end
  end

  a_done_only_when_completed :
  assert property (@(posedge clk) disable iff (!rst_n) stats_loop_window_done |-> done_pending);

  a_done_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) done_pending |-> done_age < DONE_LATENCY_MAX);

  a_one_completion_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) beat_completes |-> !done_pending);

  a_done_single_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      stats_loop_window_done |=> !stats_loop_window_done);

  a_acc_sat_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) stats_regs_acc_sat |-> stats_loop_window_done);

  // PREVIOUS CYCLE
  logic term_accumulates;
  logic term_loads;
  logic term_accumulates_q;
  logic term_loads_q;
  logic [LANES-1:0][ACC_W-1:0] sum_q;
  logic [LANES-1:0] sum_negative_q;
  logic [LANES-1:0][ACC_W-1:0] power_q;
  logic [LANES-1:0][ACC_W-1:0] msd_q;
  logic [LANES-1:0][ACC_W-1:0] sens_q;
  logic [LANES-1:0][OVR_CNT_W-1:0] ovr_count_q;
  logic [LANES-1:0][SAT_FLAGS-1:0] sat_q;
  logic [LANES-1:0][SAT_FLAGS-1:0] sat_all;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      sat_all[lane] = '0;
      sat_all[lane][SAT_SENS:SAT_SUM] = sat_s4[lane];
      sat_all[lane][SAT_OOB_C:SAT_OOB_B] = sol_swap_sat;
    end
  end

  // Stage 3 controls as the accumulators register them
  logic term_valid_s3;
  logic term_load_s3;
  logic term_add_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      term_valid_s3 <= 1'b0;
      term_load_s3  <= 1'b0;
      term_add_s3   <= 1'b0;
    end else begin
      term_valid_s3 <= term_valid_s2;
      term_load_s3  <= term_load_s2;
      term_add_s3   <= term_add_s2;
    end
  end

  assign term_accumulates = term_valid_s3 && term_add_s3 && !term_load_s3;
  assign term_loads = term_valid_s3 && term_load_s3;

  always_ff @(posedge clk) begin
    term_accumulates_q <= term_accumulates;
    term_loads_q       <= term_loads;
    sum_q              <= sum_s4;
    sum_negative_q     <= sum_negative_s4;
    power_q            <= power_s4;
    msd_q              <= msd_s4;
    sens_q             <= sens_s4;
    ovr_count_q        <= ovr_count_s4;
    sat_q              <= sat_all;
  end

  // NO WRAP
  // A wrap shows as a step against the direction of the terms or as a step
  // larger than one term. Unflagged unsigned sums stay below 2^55.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic signed [ACC_W-1:0] sum_step;
    assign sum_step = sum_s4[lane] - sum_q[lane];

    a_power_monotonic :
    assert property (@(posedge clk) disable iff (!rst_n)
        term_accumulates_q |-> power_s4[lane] >= power_q[lane]);

    a_msd_monotonic :
    assert property (@(posedge clk) disable iff (!rst_n)
        term_accumulates_q |-> msd_s4[lane] >= msd_q[lane]);

    a_sens_monotonic :
    assert property (@(posedge clk) disable iff (!rst_n)
        term_accumulates_q |-> sens_s4[lane] >= sens_q[lane]);

    a_sum_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        term_accumulates_q && !sat_q[lane][SAT_SUM] && !sat_s4[lane][SAT_SUM] |->
        sum_step <= SUM_STEP_MAX && sum_step >= -SUM_STEP_MAX);

    a_unsigned_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        (sat_s4[lane][SAT_POWER] || !power_s4[lane][ACC_W-1]) &&
        (sat_s4[lane][SAT_MSD] || !msd_s4[lane][ACC_W-1]) &&
        (sat_s4[lane][SAT_SENS] || !sens_s4[lane][ACC_W-1]));

    a_sat_sticky :
    assert property (@(posedge clk) disable iff (!rst_n)
        !term_loads_q |-> (sat_s4[lane] & sat_q[lane][SAT_SENS:SAT_SUM]) ==
        sat_q[lane][SAT_SENS:SAT_SUM]);
  end

  logic [1:0] sol_swap_sat_q;

  always_ff @(posedge clk) begin
    sol_swap_sat_q <= sol_swap_sat;
  end

  // READOUT SHADOW
  // The bank is rebuilt here from the results of the cycle before each pulse.
  logic shadow_valid;
  logic [LANES-1:0][ACC_W-1:0] shadow_sum;
  logic [LANES-1:0] shadow_sum_negative;
  logic [LANES-1:0][ACC_W-1:0] shadow_power;
  logic [LANES-1:0][ACC_W-1:0] shadow_msd;
  logic [LANES-1:0][ACC_W-1:0] shadow_sens;
  logic [LANES-1:0][OVR_CNT_W-1:0] shadow_ovr;
  logic [LANES-1:0][SAT_FLAGS-1:0] shadow_sat;
  logic acc_sat_expected;

  always_comb begin
    acc_sat_expected = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      acc_sat_expected = acc_sat_expected || (sat_q[lane] != '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid <= 1'b0;
    end else if (stats_loop_window_done) begin
      shadow_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (stats_loop_window_done) begin
      shadow_sum          <= sum_q;
      shadow_sum_negative <= sum_negative_q;
      shadow_power        <= power_q;
      shadow_msd          <= msd_q;
      shadow_sens         <= sens_q;
      shadow_ovr          <= ovr_count_q;
      shadow_sat          <= sat_q;
    end
  end

  a_acc_sat_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      stats_loop_window_done |-> stats_regs_acc_sat == acc_sat_expected);

  // SOLVER BANK
  // Both banks are taken on the solver's last beat, so the pulse follows it
  // by one cycle and the solver's flags are those of every lane.
  a_done_after_swap :
  assert property (@(posedge clk) disable iff (!rst_n) sol_swap |=> stats_loop_window_done);

  a_swap_before_done :
  assert property (@(posedge clk) disable iff (!rst_n) stats_loop_window_done |-> $past(sol_swap));

  a_solver_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      stats_loop_window_done |-> stats_loop_sol_sat == sol_swap_sat_q);

  // A read in the cycle of the pulse already sees the new bank
  function automatic logic [ACC_W-1:0] expected_read(logic [LANE_W-1:0] lane,
                                                     bdl_stat_field_e field);
    logic bank_new;
    logic [SAT_FLAGS-1:0] flags;
    logic [ACC_W-1:0] value;
    bank_new = stats_loop_window_done;
    if (!bank_new && !shadow_valid) return '0;
    flags = bank_new ? sat_q[lane] : shadow_sat[lane];
    case (field)
      STAT_SUM: begin
        value = bank_new ? sum_q[lane] : shadow_sum[lane];
        if (flags[SAT_SUM]) begin
          value = (bank_new ? sum_negative_q[lane] : shadow_sum_negative[lane]) ? ACC_MIN : ACC_MAX;
        end
      end
      STAT_POWER:
      value = flags[SAT_POWER] ? ACC_MAX : bank_new ? power_q[lane] : shadow_power[lane];
      STAT_MSD: value = flags[SAT_MSD] ? ACC_MAX : bank_new ? msd_q[lane] : shadow_msd[lane];
      STAT_SENS: value = flags[SAT_SENS] ? ACC_MAX : bank_new ? sens_q[lane] : shadow_sens[lane];
      STAT_OOB_B: value = sol_bank_b[lane];
      STAT_OOB_C: value = sol_bank_c[lane];
      STAT_OVR: value = ACC_W'(bank_new ? ovr_count_q[lane] : shadow_ovr[lane]);
      STAT_SAT: value = ACC_W'(flags);
      default: value = '0;
    endcase
    return value;
  endfunction

  // READ PORTS
  logic loop_rd_en_q;
  logic regs_rd_en_q;
  logic [ACC_W-1:0] loop_expected_q;
  logic [ACC_W-1:0] regs_expected_q;
  logic [ACC_W-1:0] loop_data_q;
  logic [ACC_W-1:0] regs_data_q;

  always_ff @(posedge clk) begin
    loop_rd_en_q    <= loop_stats_rd_en;
    regs_rd_en_q    <= regs_stats_rd_en;
    loop_expected_q <= expected_read(loop_stats_rd_lane, loop_stats_rd_field);
    regs_expected_q <= expected_read(regs_stats_rd_lane, regs_stats_rd_field);
    loop_data_q     <= stats_loop_rd_data;
    regs_data_q     <= stats_regs_rd_data;
  end

  a_loop_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      loop_rd_en_q |-> stats_loop_rd_data == loop_expected_q);

  a_regs_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_rd_en_q |-> stats_regs_rd_data == regs_expected_q);

  a_loop_read_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      !loop_rd_en_q |-> stats_loop_rd_data == loop_data_q);

  a_regs_read_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      !regs_rd_en_q |-> stats_regs_rd_data == regs_data_q);

endmodule

bind bdl_stats bdl_stats_chk #(.TRIM_ONLY(TRIM_ONLY)) u_bdl_stats_chk (.*);
