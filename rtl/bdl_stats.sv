// Per-lane window statistics of the output beat with a double-buffered readout bank.
module bdl_stats
  import bdl_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */
    parameter bit TRIM_ONLY = 1'b0
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         egress_stats_valid,
    input  bdl_beat_t                    egress_stats_beat,
    input  bdl_side_t                    egress_stats_side,
    input  deriv_t          [ LANES-1:0] egress_stats_deriv,
    input  logic                         loop_stats_rd_en,
    input  logic            [LANE_W-1:0] loop_stats_rd_lane,
    input  bdl_stat_field_e              loop_stats_rd_field,
    output logic            [ ACC_W-1:0] stats_loop_rd_data,
    input  logic                         regs_stats_rd_en,
    input  logic            [LANE_W-1:0] regs_stats_rd_lane,
    input  bdl_stat_field_e              regs_stats_rd_field,
    output logic            [ ACC_W-1:0] stats_regs_rd_data,
    output logic                         stats_loop_window_done,
    output logic                         stats_regs_acc_sat
);

  typedef struct packed {
    logic valid;
    logic load;   // first beat of a window
    logic add;    // beat inside the open window
    logic last;   // last beat of a completed window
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
    logic [ACC_W-1:0]     oob_b;
    logic [ACC_W-1:0]     oob_c;
    logic [OVR_CNT_W-1:0] ovr;
    logic [SAT_FLAGS-1:0] sat;
    logic                 sum_negative;
  } bank_entry_t;

  // UNUSED INPUTS
  // The derivative and the variant only matter to the out-of-band
  // correlations, which are not built in this release. Of the sideband only
  // the window flags are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  deriv_t [LANES-1:0] unused_deriv;
  bdl_side_t unused_side;
  assign unused_deriv = egress_stats_deriv;
  assign unused_side  = egress_stats_side;
  /* verilator lint_on UNUSEDSIGNAL */

  // BEAT HOLD
  // Every term of a beat waits here for the next beat, which brings y[n+1]
  // of lane 15, so that all terms of a beat enter the accumulators together.
  logic beat_valid_s1;
  logic prev_valid_s1;  // a beat preceded the held one since reset
  window_side_t side_s1;
  bdl_beat_t beat_s1;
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
      beat_s1      <= egress_stats_beat;
      prev_last_s1 <= beat_s1.sample[LANES-1];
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
        sample_prev_s1[lane] = beat_s1.sample[lane-1];
      end
      if (lane == LANES - 1) begin
        sample_next_s1[lane] = egress_stats_beat.sample[0];
      end else begin
        sample_next_s1[lane] = beat_s1.sample[lane+1];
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
  term_ctrl_t ctrl_s3;

  assign in_window_s1 = !side_s1.win_abort && (side_s1.win_start || window_open);

  always_comb begin
    ctrl_s1.valid = term_valid_s1;
    ctrl_s1.load  = side_s1.win_start && !side_s1.win_abort;
    ctrl_s1.add   = in_window_s1;
    ctrl_s1.last  = in_window_s1 && side_s1.win_last;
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_s3 <= '0;
    end else if (ctrl_s2.valid || ctrl_s3.valid) begin
      ctrl_s3 <= ctrl_s2;
    end
  end

  // LANES
  logic term_valid_s3;
  logic term_load_s3;
  logic term_add_s3;
  logic [LANES-1:0][ACC_W-1:0] sum_s4;
  logic [LANES-1:0] sum_negative_s4;
  logic [LANES-1:0][ACC_W-1:0] power_s4;
  logic [LANES-1:0][ACC_W-1:0] msd_s4;
  logic [LANES-1:0][ACC_W-1:0] sens_s4;
  logic [LANES-1:0][OVR_CNT_W-1:0] ovr_count_s4;
  logic [LANES-1:0][SAT_FLAGS-1:0] sat_s4;

  assign term_valid_s3 = ctrl_s3.valid;
  assign term_load_s3  = ctrl_s3.load;
  assign term_add_s3   = ctrl_s3.add;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    bdl_stats_lane u_lane (
        .clk            (clk),
        .term_valid_s1  (term_valid_s1),
        .sample_s1      (beat_s1.sample[lane]),
        .sample_prev_s1 (sample_prev_s1[lane]),
        .sample_next_s1 (sample_next_s1[lane]),
        .ovr_s1         (beat_s1.ovr[lane]),
        .term_valid_s2  (ctrl_s2.valid),
        .term_valid_s3  (term_valid_s3),
        .term_load_s3   (term_load_s3),
        .term_add_s3    (term_add_s3),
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
  // been copied, which is what a cleared bank would give.
  logic done_s4;
  logic bank_valid_s5;
  logic window_done_s5;
  logic acc_sat_s5;
  bank_entry_t [LANES-1:0] bank_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_s4 <= 1'b0;
    end else if (ctrl_s3.valid || done_s4) begin
      done_s4 <= ctrl_s3.valid && ctrl_s3.last;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_valid_s5 <= 1'b0;
    end else if (done_s4) begin
      bank_valid_s5 <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_done_s5 <= 1'b0;
      acc_sat_s5     <= 1'b0;
    end else if (done_s4 || window_done_s5) begin
      window_done_s5 <= done_s4;
      acc_sat_s5     <= done_s4 && |sat_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (done_s4) begin
      for (int lane = 0; lane < LANES; lane++) begin
        bank_s5[lane].total        <= sum_s4[lane];
        bank_s5[lane].power        <= power_s4[lane];
        bank_s5[lane].msd          <= msd_s4[lane];
        bank_s5[lane].sens         <= sens_s4[lane];
        bank_s5[lane].oob_b        <= '0;
        bank_s5[lane].oob_c        <= '0;
        bank_s5[lane].ovr          <= ovr_count_s4[lane];
        bank_s5[lane].sat          <= sat_s4[lane];
        bank_s5[lane].sum_negative <= sum_negative_s4[lane];
      end
    end
  end

  assign stats_loop_window_done = window_done_s5;
  assign stats_regs_acc_sat = acc_sat_s5;

  // READ PORTS
  // The bank holds unclamped sums with their flags, and the clamp to the
  // bound is applied here on the way out.
  localparam logic [ACC_W-1:0] ACC_MAX = {1'b0, {(ACC_W - 1) {1'b1}}};
  localparam logic [ACC_W-1:0] ACC_MIN = {1'b1, {(ACC_W - 1) {1'b0}}};

  function automatic logic [ACC_W-1:0] clamp(logic [ACC_W-1:0] value, logic saturated,
                                             logic negative);
    if (!saturated) return value;
    return negative ? ACC_MIN : ACC_MAX;
  endfunction

  function automatic logic [ACC_W-1:0] read_field(bank_entry_t entry, bdl_stat_field_e field);
    case (field)
      STAT_SUM:   return clamp(entry.total, entry.sat[SAT_SUM], entry.sum_negative);
      STAT_POWER: return clamp(entry.power, entry.sat[SAT_POWER], 1'b0);
      STAT_MSD:   return clamp(entry.msd, entry.sat[SAT_MSD], 1'b0);
      STAT_SENS:  return clamp(entry.sens, entry.sat[SAT_SENS], 1'b0);
      STAT_OOB_B: return clamp(entry.oob_b, entry.sat[SAT_OOB_B], 1'b0);
      STAT_OOB_C: return clamp(entry.oob_c, entry.sat[SAT_OOB_C], 1'b0);
      STAT_OVR:   return ACC_W'(entry.ovr);
      default:    return ACC_W'(entry.sat);
    endcase
  endfunction

  always_ff @(posedge clk) begin
    if (loop_stats_rd_en) begin
      stats_loop_rd_data <= bank_valid_s5 ?
          read_field(bank_s5[loop_stats_rd_lane], loop_stats_rd_field) : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (regs_stats_rd_en) begin
      stats_regs_rd_data <= bank_valid_s5 ?
          read_field(bank_s5[regs_stats_rd_lane], regs_stats_rd_field) : '0;
    end
  end

endmodule
