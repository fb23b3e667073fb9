// Split of the total skew into DTC codes and digital coefficients.
module bdl_trim
  import bdl_pkg::*;
#(
    parameter bit TRIM_ONLY = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // The trim reads MODE, TRIM_EN, TRIM_WIN, TRIM_Q and the skew leak
    /* verilator lint_off UNUSEDSIGNAL */
    input bdl_cal_cfg_t                regs_cal_cfg,
    input bdl_cal_cfg_t                regs_shadow_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         [CFG_REGS-1:0] regs_dirty_cfg,

    input logic [LANES-1:0][TOTAL_W-1:0] regs_shadow_skew,
    input logic [LANES-1:0][  DTC_W-1:0] regs_shadow_dtc,
    input logic [LANES-1:0]              regs_dirty_skew,
    input logic [LANES-1:0]              regs_dirty_dtc,

    input logic             tb_fire,
    input logic [LANES-1:0] tb_trim_strobe_next,

    input logic loop_trim_cmd_valid,
    // Lane commands and loads carry a step or a total, seek reads the error
    // and SENS
    /* verilator lint_off UNUSEDSIGNAL */
    input bdl_skew_cmd_t loop_trim_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic loop_trim_decide,
    // Only trim-only reads the window start
    /* verilator lint_off UNUSEDSIGNAL */
    input logic loop_tb_win_start_next,
    /* verilator lint_on UNUSEDSIGNAL */
    // The loop's strobe comes a cycle too late for the port flops, so the
    // trim times handover strobes from the decision and leaves it unused
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [LANES-1:0] loop_trim_strobe_next,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic loop_trim_restart,

    output logic [LANES-1:0]             trim_skewfir_c_wr,
    output logic [LANES-1:0][SKEW_W-1:0] trim_skewfir_c_val,
    // Read only by the bound checker
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [LANES-1:0]             skewfir_trim_c_pending,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [LANES*DTC_W-1:0] dtc_code,
    output logic [      LANES-1:0] dtc_update,

    output logic [LANES-1:0][SKEW_INT_W-1:0] trim_loop_total,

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
  localparam int INTEGRATOR_W = TOTAL_W + SKEW_FRAC_W;  // T in integrator units
  localparam int DELTA_W = $bits(loop_trim_cmd.delta);
  localparam int WIDE_W = INTEGRATOR_W + 4;  // T before saturation and the sum of two of them

  localparam logic signed [DIFF_W-1:0] C_MAX = DIFF_W'((1 << (SKEW_W - 1)) - 1);
  localparam logic signed [DIFF_W-1:0] C_MIN = -DIFF_W'(1 << (SKEW_W - 1));
  localparam logic signed [WIDE_W-1:0] FINE_MAX = WIDE_W'((1 << (FINE_W - 1)) - 1);
  localparam logic signed [WIDE_W-1:0] FINE_MIN = -WIDE_W'(1 << (FINE_W - 1));
  localparam logic signed [WIDE_W-1:0] T_MAX = WIDE_W'((64'd1 << (INTEGRATOR_W - 1)) - 1);
  localparam logic signed [WIDE_W-1:0] T_MIN = -WIDE_W'(64'd1 << (INTEGRATOR_W - 1));

  typedef logic signed [DTC_W-1:0] code_t;
  typedef logic signed [SKEW_W-1:0] coef_t;
  typedef logic signed [TOTAL_W-1:0] total_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [FINE_W-1:0] fine_t;
  typedef logic signed [DELTA_W-1:0] delta_t;
  typedef logic signed [WIDE_W-1:0] wide_t;

  typedef enum logic [2:0] {
    RC_IDLE,
    RC_DRAIN,
    RC_SCAN,
    RC_FLUSH,
    RC_MIDPOINT,
    RC_APPLY
  } recentre_state_e;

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
  logic skew_active;
  logic command_kill;
  logic [4:1] command_valid;
  logic [4:1][LANE_W-1:0] command_lane;
  delta_t [4:1] command_delta;
  fine_t [LANES-1:0] fine;
  fine_t command_fine_s2;
  product_t command_product_s2;
  wide_t command_total_s3;
  wide_t command_reduced_s4;
  wide_t command_sum;
  wide_t command_result;
  logic command_saturated;
  logic command_write;
  wide_t [LANES-1:0] moved;  // T after a command, saturated, c not yet clamped
  logic [LANES-1:0] moved_valid;

  // RECENTRE
  recentre_state_e recentre_state;
  logic [LANE_W-1:0] recentre_lane;
  logic scan_issue;
  logic scan_issue_first;
  product_t scan_product;
  fine_t scan_fine;
  wide_t scan_moved;
  logic scan_moved_valid;
  logic scan_valid;
  logic scan_first;
  wide_t scan_total;
  wide_t total_max;
  wide_t total_min;
  wide_t midpoint;
  logic [3:1] apply_stage;
  logic [3:1][LANE_W-1:0] apply_stage_lane;
  product_t apply_product;
  fine_t apply_fine;
  wide_t apply_moved;
  logic apply_moved_valid;
  wide_t apply_code_part;
  wide_t apply_total;
  wide_t apply_code_part_s3;
  wide_t apply_wanted;
  logic apply_wanted_saturated;
  logic apply_valid;
  logic [LANE_W-1:0] apply_lane;
  wide_t apply_diff;
  logic apply_saturated;
  fine_t apply_result;
  logic apply_clamp;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic trim_busy;  // a command or a re-centering is in progress
  /* verilator lint_on UNUSEDSIGNAL */

  // HANDOVER
  logic handover_enable;
  logic [LANES-1:0] handover_over;  // abs(c) above TRIM_WIN
  logic [LANES-1:0] handover_step;
  logic [LANES-1:0] handover_refuse;
  coef_t [LANES-1:0] handover_coef;
  code_t [LANES-1:0] handover_code;

  // LOAD
  logic solver_mode;
  logic [3:1] load_stage;
  logic [3:1][LANE_W-1:0] load_lane;
  delta_t load_delta_s1;
  wide_t load_wanted_s2;
  wide_t load_code_part_s2;
  logic load_saturated_s2;
  wide_t load_diff_s3;
  logic load_saturated_s3;
  fine_t load_result;
  logic load_clamp;
  logic load_write;
  logic load_busy;

  // TOTALS
  product_t [LANES-1:0] total_product;

  // TRIM-ONLY SKEW LOOP
  logic seek_write;
  code_t [LANES-1:0] seek_code_next;
  logic [LANES-1:0] seek_moved;
  logic seek_refuse;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic seek_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  // DTC PORT
  logic init_seen;
  logic decide_delayed;
  logic [LANES-1:0] strobe_due;
  logic [LANES-1:0] strobe_request;  // the lane is strobed on the next cycle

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
    end else begin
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

  // SKEW COMMAND PIPELINE
  // A lane command forms T = q Q + c in integrator units, takes its leak and
  // adds the step. Stage 2 reads the lane, stage 3 forms T, stage 4
  // subtracts the leak, and the sum, saturated to 32 bits, is held for the
  // re-centering. A commit or a restart drops every command in flight,
  // because it rewrites c.
  assign skew_active  = !TRIM_ONLY;
  assign command_kill = tb_fire || loop_trim_restart;

  always_comb begin
    for (int k = 0; k < LANES; k++) fine[k] = {coef[k], fraction[k]};
  end

  function automatic wide_t leak_of(wide_t value, logic [EXP_W-1:0] shift);
    if (shift == '0) return '0;
    return value >>> shift;
  endfunction

  function automatic wide_t saturate_total(wide_t value);
    if (value > T_MAX) return T_MAX;
    if (value < T_MIN) return T_MIN;
    return value;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_valid <= '0;
    end else if (command_kill) begin
      command_valid <= '0;
    end else begin
      command_valid <= {
        command_valid[3:1],
        skew_active && loop_trim_cmd_valid && !loop_trim_cmd.recentre && !loop_trim_cmd.load
      };
    end
  end

  always_ff @(posedge clk) begin
    command_lane[1]  <= loop_trim_cmd.lane;
    command_delta[1] <= loop_trim_cmd.delta;
    for (int i = 2; i <= 4; i++) begin
      command_lane[i]  <= command_lane[i-1];
      command_delta[i] <= command_delta[i-1];
    end
    if (command_valid[1]) begin
      command_fine_s2 <= fine[command_lane[1]];
      command_product_s2 <= product[command_lane[1]];
    end
    if (command_valid[2]) begin
      command_total_s3 <= (wide_t'(command_product_s2) <<< SKEW_FRAC_W) + wide_t'(command_fine_s2);
    end
    if (command_valid[3]) begin
      command_reduced_s4 <= command_total_s3 -
          leak_of(command_total_s3, regs_cal_cfg.skew_step.leak_shift);
    end
  end

  assign command_sum = command_reduced_s4 + wide_t'(command_delta[4]);
  assign command_result = saturate_total(command_sum);
  assign command_saturated = command_result != command_sum;
  assign command_write = command_valid[4] && !command_kill;

  // The clamp of c waits for the re-centering, so a moved lane is held wide
  // until then and its c stays as it was.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      moved_valid <= '0;
    end else if (command_kill) begin
      moved_valid <= '0;
    end else begin
      for (int k = 0; k < LANES; k++) begin
        if (command_write && command_lane[4] == LANE_W'(k)) moved_valid[k] <= 1'b1;
        else if (apply_valid && apply_lane == LANE_W'(k)) moved_valid[k] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < LANES; k++) begin
      if (command_write && command_lane[4] == LANE_W'(k)) moved[k] <= command_result;
    end
  end

  // RECENTRE
  // The scan waits for the lane commands to drain and keeps the extremes of
  // T over the sixteen lanes. The apply pipeline then subtracts the midrange
  // from T, saturates it, takes q Q off and clamps the rest into c, one lane
  // per cycle. q stays, so T moves with c.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recentre_state <= RC_IDLE;
      recentre_lane  <= '0;
    end else if (command_kill) begin
      recentre_state <= RC_IDLE;
    end else begin
      case (recentre_state)
        RC_IDLE: begin
          recentre_lane <= '0;
          if (skew_active && loop_trim_cmd_valid && loop_trim_cmd.recentre) begin
            recentre_state <= RC_DRAIN;
          end
        end
        RC_DRAIN: begin
          if (command_valid == '0) recentre_state <= RC_SCAN;
        end
        RC_SCAN: begin
          recentre_lane <= recentre_lane + 1'b1;
          if (recentre_lane == LANE_W'(LANES - 1)) recentre_state <= RC_FLUSH;
        end
        RC_FLUSH: begin
          if (!scan_issue && !scan_valid) recentre_state <= RC_MIDPOINT;
        end
        RC_MIDPOINT: recentre_state <= RC_APPLY;
        default: begin
          recentre_lane <= recentre_lane + 1'b1;
          if (recentre_lane == LANE_W'(LANES - 1)) recentre_state <= RC_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_issue  <= 1'b0;
      scan_valid  <= 1'b0;
      apply_stage <= '0;
      apply_valid <= 1'b0;
    end else begin
      scan_issue  <= recentre_state == RC_SCAN && !command_kill;
      scan_valid  <= scan_issue && !command_kill;
      apply_stage <= command_kill ? '0 : {apply_stage[2:1], recentre_state == RC_APPLY};
      apply_valid <= apply_stage[3] && !command_kill;
    end
  end

  always_ff @(posedge clk) begin
    scan_issue_first <= recentre_lane == '0;
    scan_first <= scan_issue_first;
    apply_stage_lane <= {apply_stage_lane[2:1], recentre_lane};
    apply_lane <= apply_stage_lane[3];
    if (recentre_state == RC_SCAN) begin
      scan_product <= product[recentre_lane];
      scan_fine <= fine[recentre_lane];
      scan_moved <= moved[recentre_lane];
      scan_moved_valid <= moved_valid[recentre_lane];
    end
    if (scan_issue) begin
      scan_total <= scan_moved_valid ? scan_moved :
          (wide_t'(scan_product) <<< SKEW_FRAC_W) + wide_t'(scan_fine);
    end
    if (scan_valid) begin
      if (scan_first || scan_total > total_max) total_max <= scan_total;
      if (scan_first || scan_total < total_min) total_min <= scan_total;
    end
    if (recentre_state == RC_MIDPOINT) midpoint <= (total_max + total_min) >>> 1;

    if (recentre_state == RC_APPLY) begin
      apply_product <= product[recentre_lane];
      apply_fine <= fine[recentre_lane];
      apply_moved <= moved[recentre_lane];
      apply_moved_valid <= moved_valid[recentre_lane];
    end
    if (apply_stage[1]) begin
      apply_code_part <= wide_t'(apply_product) <<< SKEW_FRAC_W;
      apply_total <= apply_moved_valid ? apply_moved :
          (wide_t'(apply_product) <<< SKEW_FRAC_W) + wide_t'(apply_fine);
    end
    if (apply_stage[2]) begin
      apply_wanted <= saturate_total(apply_total - midpoint);
      apply_wanted_saturated <= saturate_total(apply_total - midpoint) != apply_total - midpoint;
      apply_code_part_s3 <= apply_code_part;
    end
    if (apply_stage[3]) begin
      apply_diff <= apply_wanted - apply_code_part_s3;
      apply_saturated <= apply_wanted_saturated;
    end
  end

  always_comb begin
    apply_clamp = 1'b1;
    if (apply_diff > FINE_MAX) apply_result = FINE_W'(FINE_MAX);
    else if (apply_diff < FINE_MIN) apply_result = FINE_W'(FINE_MIN);
    else begin
      apply_result = FINE_W'(apply_diff);
      apply_clamp  = 1'b0;
    end
  end

  // LOAD
  // A load sets T to the total the solver wants, saturated to 32 bits, and c
  // to the rest after q Q, clamped. It runs in both variants, and the code
  // follows T by the handover rule on the next decision.
  assign solver_mode = regs_cal_cfg.mode != MODE_STATISTICS;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_stage <= '0;
    end else if (command_kill) begin
      load_stage <= '0;
    end else begin
      load_stage <= {load_stage[2:1], loop_trim_cmd_valid && loop_trim_cmd.load};
    end
  end

  always_ff @(posedge clk) begin
    load_lane[1]   <= loop_trim_cmd.lane;
    load_lane[3:2] <= load_lane[2:1];
    if (loop_trim_cmd_valid && loop_trim_cmd.load) load_delta_s1 <= loop_trim_cmd.delta;
    if (load_stage[1]) begin
      load_wanted_s2 <= saturate_total(wide_t'(load_delta_s1));
      load_saturated_s2 <= saturate_total(wide_t'(load_delta_s1)) != wide_t'(load_delta_s1);
      load_code_part_s2 <= wide_t'(product[load_lane[1]]) <<< SKEW_FRAC_W;
    end
    if (load_stage[2]) begin
      load_diff_s3 <= load_wanted_s2 - load_code_part_s2;
      load_saturated_s3 <= load_saturated_s2;
    end
  end

  always_comb begin
    load_clamp = 1'b1;
    if (load_diff_s3 > FINE_MAX) load_result = FINE_W'(FINE_MAX);
    else if (load_diff_s3 < FINE_MIN) load_result = FINE_W'(FINE_MIN);
    else begin
      load_result = FINE_W'(load_diff_s3);
      load_clamp  = 1'b0;
    end
  end

  assign load_write = load_stage[3] && !command_kill;
  assign load_busy = load_stage != '0;

  assign trim_busy = command_valid != '0 || recentre_state != RC_IDLE || apply_stage != '0 ||
      apply_valid || load_busy;

  // HANDOVER
  // On the decision cycle every lane with abs(c) above TRIM_WIN steps its
  // code toward the sign of c and gives up Q of c, so T stays. Trim-only
  // takes the same rule when the solver moves T.
  assign handover_enable = (!TRIM_ONLY || solver_mode) && regs_cal_cfg.trim_en && loop_trim_decide;

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      handover_over[k] = coef[k][SKEW_W-1] ?
          ({1'b0, ~coef[k]} + 1'b1) > {1'b0, regs_cal_cfg.trim_win} :
          {1'b0, coef[k]} > {1'b0, regs_cal_cfg.trim_win};
      if (coef[k][SKEW_W-1]) begin
        handover_code[k]   = code[k] - 1'b1;
        handover_coef[k]   = coef[k] + coef_t'({1'b0, q_step});
        handover_refuse[k] = handover_enable && handover_over[k] && code[k] == code_t'(DTC_MIN);
      end else begin
        handover_code[k]   = code[k] + 1'b1;
        handover_coef[k]   = coef[k] - coef_t'({1'b0, q_step});
        handover_refuse[k] = handover_enable && handover_over[k] && code[k] == code_t'(DTC_MAX);
      end
      handover_step[k] = handover_enable && handover_over[k] && !handover_refuse[k];
    end
  end

  // TRIM-ONLY SKEW LOOP
  // A commit or restart returns its lanes to seek when it writes them.
  if (TRIM_ONLY) begin : g_seek
    logic seek_cmd_valid;

    assign seek_cmd_valid = loop_trim_cmd_valid && !loop_trim_cmd.recentre && !loop_trim_cmd.load;

    bdl_trim_seek #(
        .ERR_W ($bits(loop_trim_cmd.err)),
        .SENS_W($bits(loop_trim_cmd.sens))
    ) u_seek (
        .clk                (clk),
        .rst_n              (rst_n),
        .regs_trim_hold     (regs_cal_cfg.trim_hold),
        .loop_seek_cmd_valid(seek_cmd_valid),
        .loop_seek_cmd_lane (loop_trim_cmd.lane),
        .loop_seek_cmd_err  (loop_trim_cmd.err),
        .loop_seek_cmd_sens (loop_trim_cmd.sens),
        .loop_seek_decide   (loop_trim_decide),
        .loop_seek_win_start(loop_tb_win_start_next),
        .seek_kill          (tb_fire || loop_trim_restart),
        .seek_lane_reset    (write_lanes_s3),
        .seek_code_now      (code),
        .seek_write         (seek_write),
        .seek_code_next     (seek_code_next),
        .seek_moved         (seek_moved),
        .seek_refuse        (seek_refuse),
        .seek_busy          (seek_busy)
    );
  end else begin : g_no_seek
    assign seek_write = 1'b0;
    assign seek_code_next = code;
    assign seek_moved = '0;
    assign seek_refuse = 1'b0;
    assign seek_busy = 1'b0;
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
        end else if (handover_step[k]) begin
          code[k] <= handover_code[k];
          coef[k] <= handover_coef[k];
        end else if (seek_write) begin
          code[k] <= seek_code_next[k];
        end else if (apply_valid && apply_lane == LANE_W'(k)) begin
          {coef[k], fraction[k]} <= apply_result;
        end else if (load_write && load_lane[3] == LANE_W'(k)) begin
          {coef[k], fraction[k]} <= load_result;
        end
      end
    end
  end

  // SKEW FILTER WRITES AND LIMITS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trim_skewfir_c_wr <= '0;
      trim_regs_int_limit <= 1'b0;
      trim_regs_trim_limit <= 1'b0;
    end else begin
      trim_skewfir_c_wr <= loop_trim_decide ? '1 : (calc_s3 && calc_commit) ? commit_lanes : '0;
      trim_regs_int_limit <= |(clamp_s3 & write_lanes_s3) ||
          (apply_valid && (apply_clamp || apply_saturated)) ||
          (command_write && command_saturated) ||
          (load_write && (load_clamp || load_saturated_s3));
      trim_regs_trim_limit <= |handover_refuse || seek_refuse;
    end
  end

  assign trim_skewfir_c_val = coef;
  assign trim_regs_q = code;
  assign trim_regs_c = coef;
  assign trim_regs_q_step = q_step;

  // TOTALS
  // T = q Q + c in integrator units, two cycles behind the state. The product
  // is skipped on the cycle that the commit pipeline borrows the multipliers.
  always_ff @(posedge clk) begin
    if (!calc_s2) total_product <= product;
    for (int k = 0; k < LANES; k++) begin
      trim_loop_total[k] <= SKEW_INT_W'((wide_t'(total_product[k]) <<< SKEW_FRAC_W) +
                                        wide_t'(fine[k]));
    end
  end

  // DTC PORT
  // Both ports come straight from flops, so a request is formed one cycle
  // before its strobe. A handover request follows the decision by a cycle.
  assign strobe_request = (tb_trim_strobe_next | {LANES{decide_delayed}}) & strobe_due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_seen <= 1'b0;
      decide_delayed <= 1'b0;
      strobe_due <= '0;
      dtc_update <= '0;
    end else begin
      init_seen <= 1'b1;
      decide_delayed <= loop_trim_decide;
      if (tb_fire) strobe_due <= strobe_due | regs_dirty_dtc;
      else strobe_due <= (strobe_due & ~strobe_request) | handover_step | seek_moved;
      dtc_update <= {LANES{!init_seen}} | strobe_request;
    end
  end

  // Every lane loads its reset code at E_1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dtc_code <= '0;
    end else begin
      for (int k = 0; k < LANES; k++) begin
        if (!init_seen || strobe_request[k]) dtc_code[k*DTC_W+:DTC_W] <= code[k];
      end
    end
  end

endmodule
