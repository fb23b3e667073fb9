// Per-lane window statistics of the output beat with a double-buffered readout bank.
module bdl_stats
  import bdl_pkg::*;
  import bdl_stats_oob_pkg::*;
#(
    parameter bit TRIM_ONLY = 1'b0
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
    logic                 oob_b_negative;
    logic                 oob_c_negative;
  } bank_entry_t;

  // UNUSED INPUTS
  // Of the sideband only the window flags are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  bdl_side_t unused_side;
  assign unused_side = egress_stats_side;
  /* verilator lint_on UNUSEDSIGNAL */

  // BEAT HOLD
  // Every term of a beat waits here for the next beat, which brings y[n+1]
  // of lane 15, so that all terms of a beat enter the accumulators together.
  // The samples are reset because the out-of-band line takes them as the
  // zero beats before the first one.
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
      sample_s1     <= '0;
    end else if (egress_stats_valid) begin
      beat_valid_s1 <= 1'b1;
      prev_valid_s1 <= beat_valid_s1;
      side_s1.win_start <= egress_stats_side.win_start;
      side_s1.win_last <= egress_stats_side.win_last;
      side_s1.win_abort <= egress_stats_side.win_abort;
      sample_s1 <= egress_stats_beat.sample;
    end
  end

  always_ff @(posedge clk) begin
    if (egress_stats_valid) begin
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
  logic term_last_s3;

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
      term_last_s3 <= 1'b0;
    end else if (ctrl_s2.valid || term_last_s3) begin
      term_last_s3 <= ctrl_s2.valid && ctrl_s2.last;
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

  // OUT-OF-BAND TERMS
  logic [LANES-1:0] oob_term_valid_s7;
  logic oob_term_load_s7;
  logic oob_term_add_s7;
  logic signed [OOB_SLICES-1:0][OOB_B_TERM_W-1:0] oob_b_term_s8;
  logic signed [OOB_SLICES-1:0][OOB_C_TERM_W-1:0] oob_c_term_s8;
  logic oob_window_end_s9;
  logic [LANES-1:0][ACC_W-1:0] oob_b_s9;
  logic [LANES-1:0][ACC_W-1:0] oob_c_s9;
  logic [LANES-1:0][SAT_OOB_C:SAT_OOB_B] oob_sat_s9;
  logic [LANES-1:0][SAT_OOB_C:SAT_OOB_B] oob_negative_s9;

  if (TRIM_ONLY) begin : g_no_oob
    // The derivative is zero in trim-only and has no reader.
    /* verilator lint_off UNUSEDSIGNAL */
    deriv_t [LANES-1:0] unused_deriv;
    assign unused_deriv      = egress_stats_deriv;
    /* verilator lint_on UNUSEDSIGNAL */

    assign oob_term_valid_s7 = '0;
    assign oob_term_load_s7  = 1'b0;
    assign oob_term_add_s7   = 1'b0;
    assign oob_b_term_s8     = '0;
    assign oob_c_term_s8     = '0;
    assign oob_window_end_s9 = 1'b0;
  end else begin : g_oob
    bdl_stats_oob u_oob (
        .clk                (clk),
        .rst_n              (rst_n),
        .egress_stats_valid (egress_stats_valid),
        .egress_stats_sample(egress_stats_beat.sample),
        .egress_stats_start (egress_stats_side.win_start),
        .egress_stats_deriv (egress_stats_deriv),
        .sample_s1          (sample_s1),
        .term_valid_s2      (ctrl_s2.valid),
        .term_load_s2       (ctrl_s2.load),
        .term_add_s2        (ctrl_s2.add),
        .term_last_s2       (ctrl_s2.last),
        .oob_term_valid_s7  (oob_term_valid_s7),
        .oob_term_load_s7   (oob_term_load_s7),
        .oob_term_add_s7    (oob_term_add_s7),
        .oob_b_term_s8      (oob_b_term_s8),
        .oob_c_term_s8      (oob_c_term_s8),
        .oob_window_end_s9  (oob_window_end_s9)
    );
  end

  // LANES
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    bdl_stats_lane #(
        .OOB(!TRIM_ONLY)
    ) u_lane (
        .clk              (clk),
        .rst_n            (rst_n),
        .term_valid_s1    (term_valid_s1),
        .sample_s1        (sample_s1[lane]),
        .sample_prev_s1   (sample_prev_s1[lane]),
        .sample_next_s1   (sample_next_s1[lane]),
        .ovr_s1           (ovr_s1[lane]),
        .term_valid_s2    (term_valid_s2),
        .term_load_s2     (term_load_s2),
        .term_add_s2      (term_add_s2),
        .sum_s4           (sum_s4[lane]),
        .sum_negative_s4  (sum_negative_s4[lane]),
        .power_s4         (power_s4[lane]),
        .msd_s4           (msd_s4[lane]),
        .sens_s4          (sens_s4[lane]),
        .ovr_count_s4     (ovr_count_s4[lane]),
        .sat_s4           (sat_s4[lane]),
        .oob_term_valid_s7(oob_term_valid_s7[lane]),
        .oob_term_load_s7 (oob_term_load_s7),
        .oob_term_add_s7  (oob_term_add_s7),
        .oob_b_term_s8    (oob_b_term_s8[lane/OOB_SLICE_LANES]),
        .oob_c_term_s8    (oob_c_term_s8[lane/OOB_SLICE_LANES]),
        .oob_b_s9         (oob_b_s9[lane]),
        .oob_c_s9         (oob_c_s9[lane]),
        .oob_sat_s9       (oob_sat_s9[lane]),
        .oob_negative_s9  (oob_negative_s9[lane])
    );
  end

  // READOUT BANK
  // The bank is not reset. Reads return zero until the first window has
  // been copied, which is what a cleared bank would give. In the corrector
  // the copy waits for the out-of-band terms of the last beat, by which time
  // the other accumulators have long been still. The schedule keeps at least
  // 512 beats between windows, so no new window has loaded them yet.
  logic window_end_s4;
  logic bank_copy;
  logic bank_valid;
  logic window_done;
  logic acc_sat;
  logic [LANES-1:0][SAT_FLAGS-1:0] sat_all;
  bank_entry_t [LANES-1:0] bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_end_s4 <= 1'b0;
    end else if (term_last_s3 || window_end_s4) begin
      window_end_s4 <= term_last_s3;
    end
  end

  assign bank_copy = TRIM_ONLY ? window_end_s4 : oob_window_end_s9;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      sat_all[lane] = '0;
      sat_all[lane][SAT_SENS:SAT_SUM] = sat_s4[lane];
      sat_all[lane][SAT_OOB_C:SAT_OOB_B] = oob_sat_s9[lane];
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
        bank[lane].total          <= sum_s4[lane];
        bank[lane].power          <= power_s4[lane];
        bank[lane].msd            <= msd_s4[lane];
        bank[lane].sens           <= sens_s4[lane];
        bank[lane].oob_b          <= oob_b_s9[lane];
        bank[lane].oob_c          <= oob_c_s9[lane];
        bank[lane].ovr            <= ovr_count_s4[lane];
        bank[lane].sat            <= sat_all[lane];
        bank[lane].sum_negative   <= sum_negative_s4[lane];
        bank[lane].oob_b_negative <= oob_negative_s9[lane][SAT_OOB_B];
        bank[lane].oob_c_negative <= oob_negative_s9[lane][SAT_OOB_C];
      end
    end
  end

  assign stats_loop_window_done = window_done;
  assign stats_regs_acc_sat = acc_sat;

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
      STAT_OOB_B: return clamp(entry.oob_b, entry.sat[SAT_OOB_B], entry.oob_b_negative);
      STAT_OOB_C: return clamp(entry.oob_c, entry.sat[SAT_OOB_C], entry.oob_c_negative);
      STAT_OVR:   return ACC_W'(entry.ovr);
      default:    return ACC_W'(entry.sat);
    endcase
  endfunction

  always_ff @(posedge clk) begin
    if (loop_stats_rd_en) begin
      stats_loop_rd_data <= bank_valid ? read_field(bank[loop_stats_rd_lane], loop_stats_rd_field) :
          '0;
    end
  end

  always_ff @(posedge clk) begin
    if (regs_stats_rd_en) begin
      stats_regs_rd_data <= bank_valid ? read_field(bank[regs_stats_rd_lane], regs_stats_rd_field) :
          '0;
    end
  end

endmodule
