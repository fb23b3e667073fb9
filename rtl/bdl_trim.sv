// Split of the total skew into DTC codes and digital coefficients.
module bdl_trim
  import bdl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Only TRIM_Q is used until the handovers are built
    /* verilator lint_off UNUSEDSIGNAL */
    input bdl_cal_cfg_t                regs_cal_cfg,
    input bdl_cal_cfg_t                regs_shadow_cfg,
    input logic         [CFG_REGS-1:0] regs_dirty_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic [LANES-1:0][TOTAL_W-1:0] regs_shadow_skew,
    input logic [LANES-1:0][  DTC_W-1:0] regs_shadow_dtc,
    input logic [LANES-1:0]              regs_dirty_skew,
    input logic [LANES-1:0]              regs_dirty_dtc,

    input logic             tb_fire,
    input logic [LANES-1:0] tb_trim_strobe_next,

    input logic loop_trim_cmd_valid,
    // The error and sensitivity of a command are for the handover decision
    /* verilator lint_off UNUSEDSIGNAL */
    input bdl_skew_cmd_t loop_trim_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic loop_trim_decide,
    input logic [LANES-1:0] loop_trim_strobe_next,
    input logic loop_trim_restart,

    output logic [LANES-1:0]             trim_skewfir_c_wr,
    output logic [LANES-1:0][SKEW_W-1:0] trim_skewfir_c_val,
    // Read only by the bound checker
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [LANES-1:0]             skewfir_trim_c_pending,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [LANES*DTC_W-1:0] dtc_code,
    output logic [      LANES-1:0] dtc_update,

    output logic [LANES-1:0][ DTC_W-1:0] trim_regs_q,
    output logic [LANES-1:0][SKEW_W-1:0] trim_regs_c,
    output logic [  Q_W-1:0]             trim_regs_q_step,
    output logic                         trim_regs_int_limit,
    output logic                         trim_regs_trim_limit
);

  localparam int TRIM_Q_DIRTY = (int'(REG_TRIM_Q) - int'(REG_CAL_CTRL)) / 4;
  localparam int PRODUCT_W = DTC_W + Q_W + 1;
  localparam int DIFF_W = TOTAL_W + 1;
  localparam int FINE_W = SKEW_W + SKEW_FRAC_W;  // c with its fraction
  localparam int DELTA_W = TOTAL_W + SKEW_FRAC_W;
  localparam int STEP_W = DELTA_W + 1;

  localparam logic signed [DIFF_W-1:0] C_MAX = DIFF_W'((1 << (SKEW_W - 1)) - 1);
  localparam logic signed [DIFF_W-1:0] C_MIN = -DIFF_W'(1 << (SKEW_W - 1));
  localparam logic signed [STEP_W-1:0] FINE_MAX = STEP_W'((1 << (FINE_W - 1)) - 1);
  localparam logic signed [STEP_W-1:0] FINE_MIN = -STEP_W'(1 << (FINE_W - 1));

  typedef logic signed [DTC_W-1:0] code_t;
  typedef logic signed [SKEW_W-1:0] coef_t;
  typedef logic signed [TOTAL_W-1:0] total_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [STEP_W-1:0] step_t;

  // TRIM STATE
  code_t [LANES-1:0] code;
  coef_t [LANES-1:0] coef;
  logic [LANES-1:0][SKEW_FRAC_W-1:0] fraction;
  logic [Q_W-1:0] q_step;
  total_t [LANES-1:0] committed_total;  // T'' of each lane

  // COMMIT PAYLOAD
  logic [LANES-1:0] commit_lanes;
  logic [LANES-1:0] commit_skew;
  code_t [LANES-1:0] commit_code;
  total_t [LANES-1:0] commit_total;
  logic [Q_W-1:0] commit_q_step;

  // RECOMPUTE PIPELINE
  logic calc_s1;
  logic calc_s2;
  logic calc_s3;
  logic calc_commit;  // a commit, otherwise a calibration restart
  code_t [LANES-1:0] mult_code;
  logic [Q_W-1:0] mult_step;
  product_t [LANES-1:0] product;
  product_t [LANES-1:0] product_s2;
  total_t [LANES-1:0] target_s3;
  product_t [LANES-1:0] subtrahend_s3;
  diff_t [LANES-1:0] difference_s3;
  diff_t [LANES-1:0] clamped_s3;
  logic [LANES-1:0] clamp_s3;
  logic [LANES-1:0] write_lanes_s3;

  // SKEW COMMAND
  logic command_valid;
  logic [LANE_W-1:0] command_lane;
  logic signed [DELTA_W-1:0] command_delta;
  step_t command_sum;
  logic signed [FINE_W-1:0] command_result;
  logic command_clamp;

  // DTC PORT
  logic init_seen;
  logic init_strobe;  // high during cycle 0, so every lane loads at E_1
  logic [LANES-1:0] strobe_due;
  code_t [LANES-1:0] strobed_code;

  // COMMIT CAPTURE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_lanes  <= '0;
      commit_skew   <= '0;
      commit_code   <= '0;
      commit_total  <= '0;
      commit_q_step <= Q_W'(Q_DEFAULT);
    end else if (tb_fire) begin
      commit_lanes  <= regs_dirty_skew | regs_dirty_dtc;
      commit_skew   <= regs_dirty_skew;
      commit_q_step <= regs_dirty_cfg[TRIM_Q_DIRTY] ? regs_shadow_cfg.trim_q : q_step;
      for (int k = 0; k < LANES; k++) begin
        commit_code[k]  <= regs_dirty_dtc[k] ? regs_shadow_dtc[k] : code[k];
        commit_total[k] <= regs_shadow_skew[k];
      end
    end
  end

  // RECOMPUTE CONTROL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      calc_s1 <= 1'b0;
      calc_s2 <= 1'b0;
      calc_s3 <= 1'b0;
      calc_commit <= 1'b0;
    end else if (1'b1) begin
      calc_s1 <= tb_fire || loop_trim_restart;
      calc_s2 <= calc_s1;
      calc_s3 <= calc_s2;
      if (tb_fire || loop_trim_restart) calc_commit <= tb_fire;
    end
  end

  // MULTIPLY
  // One multiplier per lane forms the present q Q in the first stage and the
  // committed q' Q' in the second.
  always_comb begin
    mult_step = calc_s2 ? commit_q_step : q_step;
    for (int k = 0; k < LANES; k++) begin
      mult_code[k] = calc_s2 ? commit_code[k] : code[k];
      product[k]   = PRODUCT_W'(mult_code[k]) * $signed({1'b0, mult_step});
    end
  end

  always_ff @(posedge clk) begin
    if (calc_s1) product_s2 <= product;
  end

  // TARGET AND SUBTRAHEND
  always_ff @(posedge clk) begin
    if (calc_s2) begin
      for (int k = 0; k < LANES; k++) begin
        if (!calc_commit) begin
          target_s3[k] <= committed_total[k];
          subtrahend_s3[k] <= product_s2[k];
        end else begin
          target_s3[k] <= commit_skew[k] ? commit_total[k] :
              TOTAL_W'(product_s2[k]) + TOTAL_W'(coef[k]);
          subtrahend_s3[k] <= product[k];
        end
      end
    end
  end

  // DIFFERENCE AND CLAMP
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      difference_s3[k] = DIFF_W'(target_s3[k]) - DIFF_W'(subtrahend_s3[k]);
      clamp_s3[k] = 1'b1;
      if (difference_s3[k] > C_MAX) clamped_s3[k] = C_MAX;
      else if (difference_s3[k] < C_MIN) clamped_s3[k] = C_MIN;
      else begin
        clamped_s3[k] = difference_s3[k];
        clamp_s3[k]   = 1'b0;
      end
    end
    write_lanes_s3 = !calc_s3 ? '0 : calc_commit ? commit_lanes : '1;
  end

  // SKEW COMMAND
  // A command adds its delta to c and its fraction together, clamped to the
  // range of c. The lane is read one cycle after the command arrives.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_valid <= 1'b0;
      command_lane  <= '0;
      command_delta <= '0;
    end else begin
      command_valid <= loop_trim_cmd_valid;
      if (loop_trim_cmd_valid) begin
        command_lane  <= loop_trim_cmd.lane;
        command_delta <= loop_trim_cmd.delta;
      end
    end
  end

  always_comb begin
    command_sum = STEP_W'($signed({coef[command_lane], fraction[command_lane]})) +
        STEP_W'(command_delta);
    command_clamp = 1'b1;
    if (command_sum > FINE_MAX) command_result = FINE_W'(FINE_MAX);
    else if (command_sum < FINE_MIN) command_result = FINE_W'(FINE_MIN);
    else begin
      command_result = FINE_W'(command_sum);
      command_clamp  = 1'b0;
    end
  end

  // TRIM STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code <= '0;
      coef <= '0;
      fraction <= '0;
      q_step <= Q_W'(Q_DEFAULT);
      committed_total <= '0;
    end else begin
      if (calc_s3 && calc_commit) q_step <= commit_q_step;
      for (int k = 0; k < LANES; k++) begin
        if (write_lanes_s3[k]) begin
          coef[k] <= SKEW_W'(clamped_s3[k]);
          fraction[k] <= '0;
          if (calc_commit) begin
            code[k] <= commit_code[k];
            committed_total[k] <= target_s3[k];
          end
        end else if (command_valid && command_lane == LANE_W'(k)) begin
          {coef[k], fraction[k]} <= command_result;
        end
      end
    end
  end

  // SKEW FILTER WRITES AND LIMITS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trim_skewfir_c_wr   <= '0;
      trim_regs_int_limit <= 1'b0;
    end else if (1'b1) begin
      trim_skewfir_c_wr   <= loop_trim_decide ? '1 : (calc_s3 && calc_commit) ? commit_lanes : '0;
      trim_regs_int_limit <= |(clamp_s3 & write_lanes_s3) || (command_valid && command_clamp);
    end
  end

  assign trim_skewfir_c_val = coef;
  assign trim_regs_q = code;
  assign trim_regs_c = coef;
  assign trim_regs_q_step = q_step;
  assign trim_regs_trim_limit = 1'b0;

  // DTC PORT
  // dtc_update and dtc_code are decoded from flops without a register stage,
  // because the strobe requests arrive only in the cycle before the DTC loads.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_seen <= 1'b0;
      init_strobe <= 1'b0;
      strobe_due <= '0;
      strobed_code <= '0;
    end else if (1'b1) begin
      init_seen   <= 1'b1;
      init_strobe <= !init_seen;
      if (tb_fire) strobe_due <= strobe_due | regs_dirty_dtc;
      else strobe_due <= strobe_due & ~dtc_update;
      for (int k = 0; k < LANES; k++) begin
        if (dtc_update[k]) strobed_code[k] <= code[k];
      end
    end
  end

  always_comb begin
    dtc_update = {LANES{init_strobe}} | ((tb_trim_strobe_next | loop_trim_strobe_next) & strobe_due);
    for (int k = 0; k < LANES; k++) begin
      dtc_code[k*DTC_W+:DTC_W] = dtc_update[k] ? code[k] : strobed_code[k];
    end
  end

endmodule
