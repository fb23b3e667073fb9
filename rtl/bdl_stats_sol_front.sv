// Statistics-path beat of the out-of-band solver, from the statistics tap to the parts engine.
module bdl_stats_sol_front
  import bdl_pkg::*;
  import bdl_solver_pkg::*;
#(
    parameter bit TRIM_ONLY = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic                  egress_stats_valid,
    input bdl_beat_t             egress_stats_beat,
    input bdl_side_t             egress_stats_side,
    input deriv_t    [LANES-1:0] egress_stats_deriv,

    input  logic [LANES-1:0]             trim_skewfir_c_wr,
    input  logic [LANES-1:0][SKEW_W-1:0] trim_skewfir_c_val,
    output logic [LANES-1:0]             skewfir_trim_c_pending,

    input logic [LANES-1:0][SOL_HELD_W-1:0] loop_stats_held_gain,
    input logic [LANES-1:0][SOL_HELD_W-1:0] loop_stats_held_skew,

    output logic                    front_parts_valid,
    output sample_t     [LANES-1:0] front_parts_y,
    output deriv_t      [LANES-1:0] front_parts_d,
    output sol_window_t             front_parts_window
);

  // The corrected samples y_s leave the variant's path at CORRECTED_STAGE and
  // their own derivative takes three more stages.
  localparam int CORRECTED_STAGE = TRIM_ONLY ? 13 : 5;
  localparam int LATENCY = CORRECTED_STAGE + 4;

  // Skew regressor of the statistics, least squares on the relative error
  // to 3.25 GHz, taps 1 to 16 at 2^-15
  localparam logic signed [DIFF_COEF_W-1:0] SOL_DIFF_TAP[1:SOL_DIFF_HALF] = '{
      16'sd32473,
      -16'sd15801,
      16'sd10064,
      -16'sd7076,
      16'sd5203,
      -16'sd3903,
      16'sd2946,
      -16'sd2215,
      16'sd1648,
      -16'sd1204,
      16'sd859,
      -16'sd591,
      16'sd389,
      -16'sd239,
      16'sd130,
      -16'sd42
  };

  typedef struct packed {
    logic [LANES-1:0][SOL_HELD_W-1:0] gain;
    logic [LANES-1:0][SOL_HELD_W-1:0] skew;
  } held_t;

  // UNUSED INPUTS
  // Overrange flags and the other sideband bits have no reader here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LANES-1:0] unused_ovr;
  bdl_side_t unused_side;
  assign unused_ovr  = egress_stats_beat.ovr;
  assign unused_side = egress_stats_side;
  /* verilator lint_on UNUSEDSIGNAL */

  // VALID AND WINDOW FLAGS
  logic [LATENCY:1] valid_s;
  sol_window_t [LATENCY:1] window_s;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s  <= '0;
      window_s <= '0;
    end else begin
      valid_s <= {valid_s[LATENCY-1:1], egress_stats_valid};
      window_s[1].win_start <= egress_stats_side.win_start;
      window_s[1].win_last <= egress_stats_side.win_last;
      window_s[1].win_abort <= egress_stats_side.win_abort;
      for (int stage = 2; stage <= LATENCY; stage++) window_s[stage] <= window_s[stage-1];
    end
  end

  // HELD CORRECTIONS
  // held_q belongs to the beat at stage 1 and to those behind it up to the
  // next window start.
  logic  take_held;
  held_t held_q;

  assign take_held = egress_stats_valid && egress_stats_side.win_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else if (take_held) begin
      held_q <= {loop_stats_held_gain, loop_stats_held_skew};
    end
  end

  // INPUT REGISTER
  // The path never stalls, so data registers load on every cycle and the
  // valid bits qualify what they hold. The beat is registered first to keep
  // the tap's wires out of the arithmetic.
  sample_t [LANES-1:0] sample_s1;
  sample_t [LANES-1:0] corrected;  // y_s at CORRECTED_STAGE

  always_ff @(posedge clk) begin
    sample_s1 <= egress_stats_beat.sample;
  end

  if (TRIM_ONLY) begin : g_trim_only
    // TRIM-ONLY PATH
    // The path forms the skew filter's derivative d_f of the front output,
    // removes the trim's digital coefficient with it and then the held
    // correction.
    /* verilator lint_off UNUSEDSIGNAL */
    deriv_t [LANES-1:0] unused_deriv;
    assign unused_deriv = egress_stats_deriv;
    /* verilator lint_on UNUSEDSIGNAL */

    // The coefficient is taken on the beat at stage 5, one cycle earlier than
    // stage 12 of the skew filter. Writes are due before the event beat
    // enters the front in both variants, so this costs the trim nothing.
    localparam int TAKE_STAGE = 5;
    localparam int HELD_STAGE = 9;

    typedef struct packed {
      logic upd_land;
      logic [LANES-1:0] commit_mask;
    } event_side_t;

    sample_t [TAKE_STAGE:2][LANES-1:0] sample_s;
    deriv_t [LANES-1:0] deriv_s5;
    deriv_t [HELD_STAGE:TAKE_STAGE+1][LANES-1:0] deriv_s;
    sample_t [LANES-1:0] skew_corrected_s9;
    event_side_t [TAKE_STAGE-1:1] event_side_s;
    logic [LANES-1:0] c_event_s5;
    held_t held_late_q;

    // SAMPLE DELAY
    always_ff @(posedge clk) begin
      sample_s[2] <= sample_s1;
      for (int stage = 3; stage <= TAKE_STAGE; stage++) sample_s[stage] <= sample_s[stage-1];
      deriv_s[TAKE_STAGE+1] <= deriv_s5;
      for (int stage = TAKE_STAGE + 2; stage <= HELD_STAGE; stage++) begin
        deriv_s[stage] <= deriv_s[stage-1];
      end
    end

    // SKEW FILTER DERIVATIVE, STAGES 3 TO 5
    bdl_stats_sol_diff #(
        .HALF(DIFF_HALF),
        .TAP (DIFF_TAP)
    ) u_skew_diff (
        .clk         (clk),
        .next_beat   (sample_s1),
        .current_beat(sample_s[2]),
        .prior_beat  (sample_s[3]),
        .prior_valid (valid_s[3]),
        .deriv       (deriv_s5)
    );

    // COEFFICIENT EVENTS
    // The lane events of the stage-5 beat are decoded a stage early.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        event_side_s <= '0;
        c_event_s5   <= '0;
      end else begin
        event_side_s[1].upd_land <= egress_stats_side.upd_land;
        event_side_s[1].commit_mask <= egress_stats_side.commit_mask;
        for (int stage = 2; stage < TAKE_STAGE; stage++) begin
          event_side_s[stage] <= event_side_s[stage-1];
        end
        c_event_s5 <= {LANES{valid_s[TAKE_STAGE-1]}} &
            ({LANES{event_side_s[TAKE_STAGE-1].upd_land}} | event_side_s[TAKE_STAGE-1].commit_mask);
      end
    end

    // HELD CORRECTIONS OF THE STAGE-9 BEAT
    // Window starts are thousands of beats apart, so held_q still holds the
    // values of the start beat when it reaches stage 9.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_late_q <= '0;
      end else if (valid_s[HELD_STAGE-1] && window_s[HELD_STAGE-1].win_start) begin
        held_late_q <= held_q;
      end
    end

    for (genvar k = 0; k < LANES; k++) begin : g_lane
      logic [SKEW_W-1:0] c_pending_value;
      logic [SKEW_W-1:0] c_active;
      logic c_pending;
      logic c_take;  // pending coefficient lands on the stage-5 beat
      logic [SKEW_W-1:0] c_use;

      // COEFFICIENT
      assign c_take = c_event_s5[k] && c_pending;
      assign c_use  = c_take ? c_pending_value : c_active;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          c_pending <= 1'b0;
          c_active  <= '0;
        end else begin
          if (trim_skewfir_c_wr[k] || c_take) c_pending <= trim_skewfir_c_wr[k];
          if (c_take) c_active <= c_pending_value;
        end
      end

      // The pending value is read only while its flag is set
      always_ff @(posedge clk) begin
        if (trim_skewfir_c_wr[k]) c_pending_value <= trim_skewfir_c_val[k];
      end

      assign skewfir_trim_c_pending[k] = c_pending;

      // DIGITAL SKEW, STAGES 6 TO 9
      bdl_stats_sol_correct u_skew (
          .clk      (clk),
          .sample   (sample_s[TAKE_STAGE][k]),
          .deriv    (deriv_s5[k]),
          .gain     ('0),
          .skew     (c_use),
          .corrected(skew_corrected_s9[k])
      );

      // HELD CORRECTION, STAGES 10 TO 13
      bdl_stats_sol_correct u_held (
          .clk      (clk),
          .sample   (skew_corrected_s9[k]),
          .deriv    (deriv_s[HELD_STAGE][k]),
          .gain     (held_late_q.gain[k]),
          .skew     (held_late_q.skew[k]),
          .corrected(corrected[k])
      );
    end

  end else begin : g_corrector
    // CORRECTOR PATH
    // The held correction uses the skew filter's d of the same beat.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [LANES-1:0] unused_c_wr;
    logic [LANES-1:0][SKEW_W-1:0] unused_c_val;
    assign unused_c_wr  = trim_skewfir_c_wr;
    assign unused_c_val = trim_skewfir_c_val;
    /* verilator lint_on UNUSEDSIGNAL */

    deriv_t [LANES-1:0] deriv_s1;

    assign skewfir_trim_c_pending = '0;

    always_ff @(posedge clk) begin
      deriv_s1 <= egress_stats_deriv;
    end

    // HELD CORRECTION, STAGES 2 TO 5
    for (genvar k = 0; k < LANES; k++) begin : g_lane
      bdl_stats_sol_correct u_held (
          .clk      (clk),
          .sample   (sample_s1[k]),
          .deriv    (deriv_s1[k]),
          .gain     (held_q.gain[k]),
          .skew     (held_q.skew[k]),
          .corrected(corrected[k])
      );
    end
  end

  // CORRECTED SAMPLE DELAY
  sample_t [LATENCY:CORRECTED_STAGE+1][LANES-1:0] corrected_s;

  always_ff @(posedge clk) begin
    corrected_s[CORRECTED_STAGE+1] <= corrected;
    for (int stage = CORRECTED_STAGE + 2; stage <= LATENCY; stage++) begin
      corrected_s[stage] <= corrected_s[stage-1];
    end
  end

  // SKEW REGRESSOR
  bdl_stats_sol_diff #(
      .HALF(SOL_DIFF_HALF),
      .TAP (SOL_DIFF_TAP)
  ) u_regressor (
      .clk         (clk),
      .next_beat   (corrected),
      .current_beat(corrected_s[CORRECTED_STAGE+1]),
      .prior_beat  (corrected_s[CORRECTED_STAGE+2]),
      .prior_valid (valid_s[CORRECTED_STAGE+2]),
      .deriv       (front_parts_d)
  );

  // OUTPUT
  assign front_parts_valid  = valid_s[LATENCY];
  assign front_parts_y      = corrected_s[LATENCY];
  assign front_parts_window = window_s[LATENCY];

endmodule
