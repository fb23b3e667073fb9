// Sample line, slice scheduling and terms of the out-of-band correlations.
module bdl_stats_oob
  import bdl_pkg::*;
  import bdl_oob_taps_pkg::*;
  import bdl_stats_oob_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic egress_stats_valid,
    input sample_t [LANES-1:0] egress_stats_sample,
    input logic egress_stats_start,  // first beat of a window
    input deriv_t [LANES-1:0] egress_stats_deriv,
    input sample_t [LANES-1:0] sample_s1,  // beat after the centre beat
    input logic term_valid_s2,
    input logic term_load_s2,
    input logic term_add_s2,
    input logic term_last_s2,
    output logic [LANES-1:0] oob_term_valid_s7,
    output logic oob_term_load_s7,
    output logic oob_term_add_s7,
    output logic signed [OOB_SLICES-1:0][OOB_B_TERM_W-1:0] oob_b_term_s8,
    output logic signed [OOB_SLICES-1:0][OOB_C_TERM_W-1:0] oob_c_term_s8,
    output logic oob_window_end_s9
);

  localparam int SPAN = 2 * OOB_HALF + 1;
  localparam int SIDE_BEATS = 2;
  localparam int LINE_BEATS = 2 * SIDE_BEATS + 1;
  localparam int LINE_SAMPLES = LINE_BEATS * LANES;
  localparam int CENTRE = SIDE_BEATS * LANES;
  localparam int HOLD_FIRST = CENTRE - OOB_HALF;  // line position of the first held sample
  localparam int HOLD_SAMPLES = LANES + 2 * OOB_HALF;
  localparam int SELECT_W = OOB_DECIMATION > 1 ? $clog2(OOB_DECIMATION) : 1;
  localparam int PHASE_W = OOB_SLICE_LANES > 1 ? $clog2(OOB_SLICE_LANES) : 1;
  localparam int END_DELAY = OOB_SLICE_LANES + 6;

  typedef struct packed {
    logic valid;
    logic load;
    logic add;
    logic [PHASE_W-1:0] phase;
  } slot_ctrl_t;

  // The taps must stay within the line, and the slices share the lanes evenly
  if (OOB_HALF > SIDE_BEATS * LANES || LANES % OOB_SLICE_LANES != 0) begin : g_unsupported
    $error("residual filter span or decimation not supported by the sample line");
  end

  // BEAT SELECTION
  // Beats are counted from the first beat of every window, and the count
  // runs on outside windows.
  logic [SELECT_W-1:0] select_count;
  logic [SELECT_W-1:0] select_index_s0;
  logic select_s0;
  logic select_s1;
  logic select_s2;

  if (OOB_DECIMATION > 1) begin : g_select
    always_comb begin
      if (egress_stats_start) begin
        select_index_s0 = '0;
      end else if (select_count == SELECT_W'(OOB_DECIMATION - 1)) begin
        select_index_s0 = '0;
      end else begin
        select_index_s0 = select_count + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        select_count <= '0;
      end else if (egress_stats_valid) begin
        select_count <= select_index_s0;
      end
    end
  end else begin : g_every_beat
    assign select_index_s0 = '0;
    assign select_count = '0;
  end

  assign select_s0 = select_index_s0 == SELECT_W'(OOB_PHASE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_s1 <= 1'b0;
      select_s2 <= 1'b0;
    end else if (egress_stats_valid) begin
      select_s1 <= select_s0;
      select_s2 <= select_s1;
    end
  end

  // SAMPLE LINE
  // The line is reset so that beats before the first one after reset read
  // zero. The beat at stage 1 is reset for the same reason.
  sample_t [SIDE_BEATS:0][LANES-1:0] line_s2;  // centre beat and the two before it

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_s2 <= '0;
    end else if (egress_stats_valid) begin
      line_s2[0] <= sample_s1;
      for (int beat = 1; beat <= SIDE_BEATS; beat++) begin
        line_s2[beat] <= line_s2[beat-1];
      end
    end
  end

  // DERIVATIVE OF THE CENTRE BEAT
  // With decimation a selected beat keeps its derivative until its line is
  // complete two beats later, which is no later than the next selection.
  deriv_t [LANES-1:0] deriv_s2;

  if (OOB_DECIMATION > 1) begin : g_deriv_hold
    always_ff @(posedge clk) begin
      if (egress_stats_valid && select_s0) begin
        deriv_s2 <= egress_stats_deriv;
      end
    end
  end else begin : g_deriv_line
    deriv_t [LANES-1:0] deriv_s1;
    always_ff @(posedge clk) begin
      if (egress_stats_valid) begin
        deriv_s1 <= egress_stats_deriv;
        deriv_s2 <= deriv_s1;
      end
    end
  end

  // HOLD REGISTER
  // A selected beat loads its line here once the two beats after it are in.
  // Every cycle after that the hold moves down by one sample, so that each
  // slice sees its next lane.
  logic hold_load_s2;
  // Samples of the line beyond the reach of the taps are left unread
  /* verilator lint_off UNUSEDSIGNAL */
  sample_t [LINE_SAMPLES-1:0] line_all_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  sample_t [HOLD_SAMPLES-1:0] hold_sample_s3;
  deriv_t [LANES-1:0] hold_deriv_s3;

  assign hold_load_s2 = egress_stats_valid && term_valid_s2 && select_s2 &&
      (term_load_s2 || term_add_s2);

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      line_all_s2[lane] = line_s2[2][lane];
      line_all_s2[LANES+lane] = line_s2[1][lane];
      line_all_s2[CENTRE+lane] = line_s2[0][lane];
      line_all_s2[CENTRE+LANES+lane] = sample_s1[lane];
      line_all_s2[CENTRE+2*LANES+lane] = egress_stats_sample[lane];
    end
  end

  always_ff @(posedge clk) begin
    if (hold_load_s2) begin
      hold_sample_s3 <= line_all_s2[HOLD_FIRST+:HOLD_SAMPLES];
      hold_deriv_s3  <= deriv_s2;
    end else if (OOB_SLICE_LANES > 1) begin
      hold_sample_s3 <= hold_sample_s3 >> SAMPLE_W;
      hold_deriv_s3  <= hold_deriv_s3 >> DERIV_W;
    end
  end

  // SLOT CONTROL
  // The first counted beat of a window loads the accumulators, which need
  // not be the window's first beat.
  logic first_pending;
  logic first_count_s2;
  slot_ctrl_t [7:3] slot;

  assign first_count_s2 = term_load_s2 || first_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_pending <= 1'b0;
    end else if (egress_stats_valid && term_valid_s2) begin
      first_pending <= first_count_s2 && !hold_load_s2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot[3] <= '0;
    end else if (hold_load_s2) begin
      slot[3].valid <= 1'b1;
      slot[3].load  <= first_count_s2;
      slot[3].add   <= term_add_s2;
      slot[3].phase <= '0;
    end else if (slot[3].valid) begin
      slot[3].valid <= slot[3].phase != PHASE_W'(OOB_SLICE_LANES - 1);
      slot[3].phase <= slot[3].phase + 1'b1;
    end
  end

  for (genvar stage = 4; stage <= 7; stage++) begin : g_slot
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot[stage] <= '0;
      end else if (slot[stage-1].valid || slot[stage].valid) begin
        slot[stage] <= slot[stage-1];
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      oob_term_valid_s7[lane] = slot[7].valid && slot[7].phase == PHASE_W'(lane % OOB_SLICE_LANES);
    end
  end

  assign oob_term_load_s7 = slot[7].load;
  assign oob_term_add_s7  = slot[7].add;

  // SLICES
  for (genvar slice = 0; slice < OOB_SLICES; slice++) begin : g_slice
    localparam int FIRST = slice * OOB_SLICE_LANES;

    bdl_stats_oob_slice u_slice (
        .clk          (clk),
        .slot_valid_s3(slot[3].valid),
        .window_s3    (hold_sample_s3[FIRST+:SPAN]),
        .deriv_s3     (hold_deriv_s3[slice*OOB_SLICE_LANES]),
        .slot_valid_s4(slot[4].valid),
        .slot_valid_s5(slot[5].valid),
        .slot_valid_s6(slot[6].valid),
        .slot_valid_s7(slot[7].valid),
        .oob_b_term_s8(oob_b_term_s8[slice]),
        .oob_c_term_s8(oob_c_term_s8[slice])
    );
  end

  // WINDOW END
  // The end waits as if the last beat of the window were counted, so that
  // every lane of the last counted beat is in the accumulators.
  logic [END_DELAY-1:0] window_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_end <= '0;
    end else begin
      window_end <= {window_end[END_DELAY-2:0], term_valid_s2 && term_last_s2};
    end
  end

  assign oob_window_end_s9 = window_end[END_DELAY-1];

endmodule
