// Per-lane window statistics of the output beat and the solver statistics, with double-buffered readout banks.
module bdl_stats
  import bdl_pkg::*;
  import bdl_solver_pkg::*;
#(
    parameter bit TRIM_ONLY = 1'b0
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              egress_stats_valid,
    input  bdl_beat_t                                         egress_stats_beat,
    input  bdl_side_t                                         egress_stats_side,
    input  deriv_t          [      LANES-1:0]                 egress_stats_deriv,
    input  logic            [      LANES-1:0]                 trim_skewfir_c_wr,
    input  logic            [      LANES-1:0][    SKEW_W-1:0] trim_skewfir_c_val,
    output logic            [      LANES-1:0]                 skewfir_trim_c_pending,
    input  logic            [      LANES-1:0][SOL_HELD_W-1:0] loop_stats_held_gain,
    input  logic            [      LANES-1:0][SOL_HELD_W-1:0] loop_stats_held_skew,
    input  logic            [ WIN_LOG2_W-1:0]                 regs_stats_win_log2,
    input  logic                                              loop_stats_rd_en,
    input  logic            [     LANE_W-1:0]                 loop_stats_rd_lane,
    input  bdl_stat_field_e                                   loop_stats_rd_field,
    output logic            [      ACC_W-1:0]                 stats_loop_rd_data,
    input  logic                                              regs_stats_rd_en,
    input  logic            [     LANE_W-1:0]                 regs_stats_rd_lane,
    input  bdl_stat_field_e                                   regs_stats_rd_field,
    output logic            [      ACC_W-1:0]                 stats_regs_rd_data,
    input  logic                                              loop_stats_sol_rd_en,
    input  logic            [ SOL_ADDR_W-1:0]                 loop_stats_sol_rd_addr,
    output logic            [      ACC_W-1:0]                 stats_loop_sol_rd_data,
    output logic                                              stats_loop_sol_valid,
    output logic            [            1:0]                 stats_loop_sol_sat,
    output logic            [GUARD_SUM_W-1:0]                 stats_loop_sol_b_sum,
    output logic                                              stats_loop_window_done,
    output logic                                              stats_regs_acc_sat
);

  typedef struct packed {
    logic valid;
    logic load;   // first beat of a window
    logic add;    // beat inside the open window
  } term_ctrl_t;

  typedef struct packed {
    logic win_start;
    logic win_last;
    logic win_abort;
  } window_side_t;

  typedef struct packed {
    logic [ACC_W-1:0]     total;
    logic [ACC_W-1:0]     power;
    logic [ACC_W-1:0]     msd;
    logic [ACC_W-1:0]     sens;
    logic [OVR_CNT_W-1:0] ovr;
    logic [SAT_FLAGS-1:0] sat;
    logic                 sum_negative;
  } bank_entry_t;

  // BEAT HOLD
  // Every term of a beat waits here for the next beat, which brings y[n+1]
  // of lane 15, so that all terms of a beat enter the accumulators together.
  logic beat_valid_s1;
  logic prev_valid_s1;  // a beat preceded the held one since reset
  window_side_t side_s1;
  sample_t [LANES-1:0] sample_s1;
  logic [LANES-1:0] ovr_s1;
  sample_t prev_last_s1;  // lane 15 of the beat before the held one

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_s1 <= 1'b0;
      prev_valid_s1 <= 1'b0;
      side_s1       <= '0;
    end else if (egress_stats_valid) begin
      beat_valid_s1 <= 1'b1;
      prev_valid_s1 <= beat_valid_s1;
      side_s1.win_start <= egress_stats_side.win_start;
      side_s1.win_last <= egress_stats_side.win_last;
      side_s1.win_abort <= egress_stats_side.win_abort;
    end
  end

  always_ff @(posedge clk) begin
    if (egress_stats_valid) begin
      sample_s1    <= egress_stats_beat.sample;
      ovr_s1       <= egress_stats_beat.ovr;
      prev_last_s1 <= sample_s1[LANES-1];
    end
  end

  // NEIGHBOURS
  // Lane 0 of the first beat after reset has no y[n-1] and reads zero.
  logic term_valid_s1;
  sample_t [LANES-1:0] sample_prev_s1;
  sample_t [LANES-1:0] sample_next_s1;

  assign term_valid_s1 = egress_stats_valid && beat_valid_s1;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane == 0) begin
        sample_prev_s1[lane] = prev_valid_s1 ? prev_last_s1 : '0;
      end else begin
        sample_prev_s1[lane] = sample_s1[lane-1];
      end
      if (lane == LANES - 1) begin
        sample_next_s1[lane] = egress_stats_beat.sample[0];
      end else begin
        sample_next_s1[lane] = sample_s1[lane+1];
      end
    end
  end

  // WINDOW CONTROL
  // An abort closes the open window. A window that would start on the abort
  // beat is abandoned on that same beat, so it never opens.
  logic window_open;
  logic in_window_s1;
  term_ctrl_t ctrl_s1;
  term_ctrl_t ctrl_s2;

  assign in_window_s1 = !side_s1.win_abort && (side_s1.win_start || window_open);

  always_comb begin
    ctrl_s1.valid = term_valid_s1;
    ctrl_s1.load  = side_s1.win_start && !side_s1.win_abort;
    ctrl_s1.add   = in_window_s1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_open <= 1'b0;
    end else if (term_valid_s1) begin
      window_open <= in_window_s1 && !side_s1.win_last;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_s2 <= '0;
    end else if (ctrl_s1.valid || ctrl_s2.valid) begin
      ctrl_s2 <= ctrl_s1;
    end
  end

  // REGULAR TERMS
  // Each lane registers the window controls of stage 3 itself.
  logic term_valid_s2;
  logic term_load_s2;
  logic term_add_s2;
  logic [LANES-1:0][ACC_W-1:0] sum_s4;
  logic [LANES-1:0] sum_negative_s4;
  logic [LANES-1:0][ACC_W-1:0] power_s4;
  logic [LANES-1:0][ACC_W-1:0] msd_s4;
  logic [LANES-1:0][ACC_W-1:0] sens_s4;
  logic [LANES-1:0][OVR_CNT_W-1:0] ovr_count_s4;
  logic [LANES-1:0][SAT_SENS:SAT_SUM] sat_s4;

  assign term_valid_s2 = ctrl_s2.valid;
  assign term_load_s2  = ctrl_s2.load;
  assign term_add_s2   = ctrl_s2.add;

  // SOLVER STATISTICS
  logic sol_swap;
  logic [1:0] sol_swap_sat;
  logic [LANES-1:0][ACC_W-1:0] sol_bank_b;
  logic [LANES-1:0][ACC_W-1:0] sol_bank_c;

  bdl_stats_sol #(
      .TRIM_ONLY(TRIM_ONLY)
  ) u_sol (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .egress_stats_valid    (egress_stats_valid),
      .egress_stats_beat     (egress_stats_beat),
      .egress_stats_side     (egress_stats_side),
      .egress_stats_deriv    (egress_stats_deriv),
      .trim_skewfir_c_wr     (trim_skewfir_c_wr),
      .trim_skewfir_c_val    (trim_skewfir_c_val),
      .skewfir_trim_c_pending(skewfir_trim_c_pending),
      .loop_stats_held_gain  (loop_stats_held_gain),
      .loop_stats_held_skew  (loop_stats_held_skew),
      .regs_stats_win_log2   (regs_stats_win_log2),
      .loop_stats_sol_rd_en  (loop_stats_sol_rd_en),
      .loop_stats_sol_rd_addr(loop_stats_sol_rd_addr),
      .stats_loop_sol_rd_data(stats_loop_sol_rd_data),
      .stats_loop_sol_valid  (stats_loop_sol_valid),
      .stats_loop_sol_sat    (stats_loop_sol_sat),
      .sol_swap              (sol_swap),
      .sol_swap_sat          (sol_swap_sat),
      .sol_bank_b            (sol_bank_b),
      .sol_bank_c            (sol_bank_c),
      .stats_loop_sol_b_sum  (stats_loop_sol_b_sum)
  );

  // LANES
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    bdl_stats_lane u_lane (
        .clk            (clk),
        .rst_n          (rst_n),
        .term_valid_s1  (term_valid_s1),
        .sample_s1      (sample_s1[lane]),
        .sample_prev_s1 (sample_prev_s1[lane]),
        .sample_next_s1 (sample_next_s1[lane]),
        .ovr_s1         (ovr_s1[lane]),
        .term_valid_s2  (term_valid_s2),
        .term_load_s2   (term_load_s2),
        .term_add_s2    (term_add_s2),
        .sum_s4         (sum_s4[lane]),
        .sum_negative_s4(sum_negative_s4[lane]),
        .power_s4       (power_s4[lane]),
        .msd_s4         (msd_s4[lane]),
        .sens_s4        (sens_s4[lane]),
        .ovr_count_s4   (ovr_count_s4[lane]),
        .sat_s4         (sat_s4[lane])
    );
  end

  // READOUT BANK
  // The bank is not reset. Reads return zero until the first window has
  // been copied, which is what a cleared bank would give. The copy waits for
  // the solver's last beat, by which time the lane accumulators have long
  // been still, and the schedule keeps 512 beats between windows, so no new
  // window has loaded them yet. Bits 4 and 5 of every lane's flags are the
  // solver's, for B or C and for the moments.
  logic bank_copy;
  logic bank_valid;
  logic window_done;
  logic acc_sat;
  logic [LANES-1:0][SAT_FLAGS-1:0] sat_all;
  bank_entry_t [LANES-1:0] bank;

  assign bank_copy = sol_swap;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      sat_all[lane] = '0;
      sat_all[lane][SAT_SENS:SAT_SUM] = sat_s4[lane];
      sat_all[lane][SAT_OOB_C:SAT_OOB_B] = sol_swap_sat;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_valid <= 1'b0;
    end else if (bank_copy) begin
      bank_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_done <= 1'b0;
      acc_sat     <= 1'b0;
    end else if (bank_copy || window_done) begin
      window_done <= bank_copy;
      acc_sat     <= bank_copy && |sat_all;
    end
  end

  always_ff @(posedge clk) begin
    if (bank_copy) begin
      for (int lane = 0; lane < LANES; lane++) begin
        bank[lane].total        <= sum_s4[lane];
        bank[lane].power        <= power_s4[lane];
        bank[lane].msd          <= msd_s4[lane];
        bank[lane].sens         <= sens_s4[lane];
        bank[lane].ovr          <= ovr_count_s4[lane];
        bank[lane].sat          <= sat_all[lane];
        bank[lane].sum_negative <= sum_negative_s4[lane];
      end
    end
  end

  assign stats_loop_window_done = window_done;
  assign stats_regs_acc_sat = acc_sat;

  // READ PORTS
  // The bank holds unclamped sums with their flags, and the clamp to the
  // bound is applied here on the way out. B and C come clamped from the
  // solver's bank, which was taken on the same cycle.
  localparam logic [ACC_W-1:0] ACC_MAX = {1'b0, {(ACC_W - 1) {1'b1}}};
  localparam logic [ACC_W-1:0] ACC_MIN = {1'b1, {(ACC_W - 1) {1'b0}}};

  function automatic logic [ACC_W-1:0] clamp(logic [ACC_W-1:0] value, logic saturated,
                                             logic negative);
    if (!saturated) return value;
    return negative ? ACC_MIN : ACC_MAX;
  endfunction

  function automatic logic [ACC_W-1:0] read_field(logic [LANE_W-1:0] lane, bdl_stat_field_e field);
    bank_entry_t entry;
    entry = bank[lane];
    case (field)
      STAT_SUM:   return clamp(entry.total, entry.sat[SAT_SUM], entry.sum_negative);
      STAT_POWER: return clamp(entry.power, entry.sat[SAT_POWER], 1'b0);
      STAT_MSD:   return clamp(entry.msd, entry.sat[SAT_MSD], 1'b0);
      STAT_SENS:  return clamp(entry.sens, entry.sat[SAT_SENS], 1'b0);
      STAT_OOB_B: return sol_bank_b[lane];
      STAT_OOB_C: return sol_bank_c[lane];
      STAT_OVR:   return ACC_W'(entry.ovr);
      default:    return ACC_W'(entry.sat);
    endcase
  endfunction

  always_ff @(posedge clk) begin
    if (loop_stats_rd_en) begin
      stats_loop_rd_data <= bank_valid ? read_field(loop_stats_rd_lane, loop_stats_rd_field) : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (regs_stats_rd_en) begin
      stats_regs_rd_data <= bank_valid ? read_field(regs_stats_rd_lane, regs_stats_rd_field) : '0;
    end
  end

endmodule
