// Out-of-band solver of the gain and skew loops, run once per window on two multiply engines.
module bdl_loop_solver
  import bdl_pkg::*;
  import bdl_solver_pkg::*;
#(
    parameter bit TRIM_ONLY   = 1'b0,
    parameter int TRIM_SETTLE = 12
) (
    input logic clk,
    input logic rst_n,

    input bdl_cal_cfg_t regs_cal_cfg,

    input logic                                    eval_solver_start,
    input logic                                    eval_solver_discard,
    input logic                                    eval_solver_gain_frozen,
    input logic                                    eval_solver_skew_frozen,
    input logic                                    eval_solver_overrange,
    input logic                                    eval_solver_gain_final,
    input logic signed [LANES-1:0][       ACC_W:0] eval_solver_variance,
    input logic signed [LANES-1:0][SKEW_ERR_W-1:0] skew_solver_msd,
    input logic        [EXP_W-1:0]                 int_solver_gain_exp,
    input logic        [EXP_W-1:0]                 skew_solver_exp,
    input logic        [LANES-1:0][GAIN_INT_W-1:0] int_solver_gain,
    input logic        [LANES-1:0][SKEW_INT_W-1:0] trim_loop_total,
    input logic                                    solver_clear,

    output logic                  loop_stats_sol_rd_en,
    output logic [SOL_ADDR_W-1:0] loop_stats_sol_rd_addr,
    input  logic [     ACC_W-1:0] stats_loop_sol_rd_data,
    input  logic                  stats_loop_sol_valid,
    input  logic [           1:0] stats_loop_sol_sat,

    output logic                                           solver_int_gain_wr,
    output logic          [     LANES-1:0][GAIN_INT_W-1:0] solver_int_gain_val,
    output logic                                           solver_gain_advanced,
    output logic                                           solver_skew_advanced,
    output logic                                           solver_trim_cmd_valid,
    output bdl_skew_cmd_t                                  solver_trim_cmd,
    output logic          [     LANES-1:0][SOL_HELD_W-1:0] loop_stats_held_gain,
    output logic          [     LANES-1:0][SOL_HELD_W-1:0] loop_stats_held_skew,
    output logic          [SOL_PATTERNS:1]                 loop_regs_fallback,
    output logic          [     LANES-1:0]                 loop_regs_held,
    output logic                                           solver_int_limit,
    output logic                                           solver_busy
);

  localparam int STEP_W = 9;
  localparam int TAG_W = 8;
  localparam int LIMB_W = 17;
  localparam int MAC_W = 96;
  localparam int PIECES = 4;
  localparam int LENGTH_W = 7;
  localparam int WIDE_W = 72;  // operand of the magnitude length
  localparam int JOINT_W = SOL_GRADIENT_W - 2;  // N B - (Nyquist sums), shifted by at least 2
  localparam int FOLD_W = SOL_STAT_W + 2;
  localparam int PRODUCT_W = 2 * SOL_MOMENT_W + 2;
  localparam int PRODUCT_HALF_W = PRODUCT_W / 2;
  localparam int MOMENT_WORDS = 4 * SOL_PATTERNS;
  localparam int OUTPUTS = 2 * SOL_PATTERNS;  // re and im of m = 1 to 8, im of 8 is zero

  // SCHEDULE
  // Every step of a solve sits on a fixed cycle after the start. The bank is
  // read once, five words a lane (B, its Nyquist sum, C, its Nyquist sum and
  // one moment word), while engine A forms N B_k - (Nyquist product) and
  // engine B the same for C_k two cycles later.
  localparam int READ_LANES_AT = 2;
  localparam int READ_MOMENTS_AT = READ_LANES_AT + 5 * LANES;
  localparam int READ_STEPS = READ_MOMENTS_AT + MOMENT_WORDS - LANES;
  localparam int GRADIENT_AT = READ_LANES_AT + 2;
  localparam int GRADIENT_LAG = 2;  // engine B behind engine A
  localparam int GRADIENT_CYCLES = 5 * LANES;
  localparam int INBAND_LOAD_AT = LANES + 1;
  localparam int INBAND_FOLD_AT = INBAND_LOAD_AT + LANES;
  localparam int LATENCY = 6;  // issue to result of an engine
  localparam int LANES_LOAD_AT = GRADIENT_AT + GRADIENT_LAG + GRADIENT_CYCLES + LATENCY + 2;
  localparam int LANES_FOLD_AT = LANES_LOAD_AT + LANES;
  localparam int MOMENTS_AT = READ_STEPS + 8;
  localparam int DFT_CYCLES = dft_cycles();
  localparam int INBAND_AT = GRADIENT_AT + GRADIENT_LAG + GRADIENT_CYCLES;
  localparam int TRANSFORM_AT = INBAND_AT + DFT_CYCLES;
  localparam int TEST_AT = TRANSFORM_AT + DFT_CYCLES;
  localparam int TEST_CYCLES = 4 * SOL_PATTERNS / 2;
  localparam int ERROR_AT = TEST_AT + TEST_CYCLES;
  localparam int ERROR_CYCLES = 6 * SOL_PATTERNS - 3;  // no e_G, e_T im at m = 8
  localparam int SIGNS_AT = ERROR_AT + ERROR_CYCLES + LATENCY;

  typedef logic signed [LIMB_W-1:0] limb_t;
  typedef logic signed [FOLD_W-1:0] fold_t;
  typedef logic signed [SOL_MOMENT_W-1:0] moment_t;
  typedef logic signed [SOL_DFT_W-1:0] dft_t;
  typedef logic signed [1:0] sign_t;
  typedef logic signed [WIDE_W-1:0] wide_t;

  typedef enum logic [2:0] {
    TAG_GRADIENT,
    TAG_INBAND,
    TAG_TRANSFORM,
    TAG_PRODUCT,
    TAG_DET,
    TAG_ERROR
  } tag_kind_e;

  typedef struct packed {
    tag_kind_e kind;
    logic [TAG_W-4:0] index;
  } tag_t;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic round;
    tag_t tag;
    logic [PIECES-1:0][LIMB_W-1:0] x;
    logic [PIECES-1:0][LIMB_W-1:0] y;
    logic [PIECES-1:0][2:0] shift;
    logic [PIECES-1:0] negate;
  } issue_t;

  // Transform program: one output (re or im of pattern m) takes its terms two
  // a cycle from the folded vector, weights from the twiddle tables.
  typedef struct packed {
    logic [3:0] out;  // 2 (m - 1) + im
    logic first;
    logic last;
    logic [1:0][15:0] weight;
    logic [1:0][LANE_W-1:0] slot;
  } dft_entry_t;

  typedef struct packed {
    logic [4:0] count;
    logic [4:0][15:0] weight;
    logic [4:0][LANE_W-1:0] slot;
  } dft_terms_t;

  function automatic logic [15:0] negated(logic [15:0] value);
    return -value;
  endfunction

  function automatic dft_terms_t dft_terms(int m, bit im);
    dft_terms_t terms;
    logic [4:0][15:0] weight;
    logic [4:0][LANE_W-1:0] slot;
    terms = '0;
    if (!im && m % 2 == 0) begin
      weight = {
        TWIDDLE_COS[(4*m)%16],
        TWIDDLE_COS[(3*m)%16],
        TWIDDLE_COS[(2*m)%16],
        TWIDDLE_COS[m%16],
        16'sd16384
      };
      slot = {4'd4, 4'd3, 4'd2, 4'd1, 4'd0};
    end else if (!im) begin
      weight = {
        16'sd0, TWIDDLE_COS[(3*m)%16], TWIDDLE_COS[(2*m)%16], TWIDDLE_COS[m%16], 16'sd16384
      };
      slot = {4'd0, 4'd5, 4'd6, 4'd7, 4'd8};
    end else if (m % 2 == 0) begin
      weight = {
        16'sd0,
        16'sd0,
        negated(TWIDDLE_SIN[(3*m)%16]),
        negated(TWIDDLE_SIN[(2*m)%16]),
        negated(TWIDDLE_SIN[m%16])
      };
      slot = {4'd0, 4'd0, 4'd11, 4'd10, 4'd9};
    end else begin
      weight = {
        16'sd0,
        negated(TWIDDLE_SIN[(4*m)%16]),
        negated(TWIDDLE_SIN[(3*m)%16]),
        negated(TWIDDLE_SIN[(2*m)%16]),
        negated(TWIDDLE_SIN[m%16])
      };
      slot = {4'd0, 4'd12, 4'd13, 4'd14, 4'd15};
    end
    for (int t = 0; t < 5; t++) begin
      if (weight[t] != '0) begin
        terms.weight[terms.count] = weight[t];
        terms.slot[terms.count] = slot[t];
        terms.count = terms.count + 1'b1;
      end
    end
    return terms;
  endfunction

  function automatic int dft_cycles();
    int cycles;
    cycles = 0;
    for (int out = 0; out < OUTPUTS - 1; out++) begin
      cycles += (int'(dft_terms(out / 2 + 1, out % 2 == 1).count) + 1) / 2;
    end
    return cycles;
  endfunction

  function automatic dft_entry_t [DFT_CYCLES-1:0] dft_program();
    dft_entry_t [DFT_CYCLES-1:0] entries;
    dft_terms_t terms;
    int cycle;
    entries = '0;
    cycle   = 0;
    for (int out = 0; out < OUTPUTS - 1; out++) begin
      terms = dft_terms(out / 2 + 1, out % 2 == 1);
      for (int t = 0; t < int'(terms.count); t += 2) begin
        entries[cycle].out = 4'(out);
        entries[cycle].first = t == 0;
        entries[cycle].last = t + 2 >= int'(terms.count);
        entries[cycle].weight[0] = terms.weight[t];
        entries[cycle].slot[0] = terms.slot[t];
        if (t + 1 < int'(terms.count)) begin
          entries[cycle].weight[1] = terms.weight[t+1];
          entries[cycle].slot[1]   = terms.slot[t+1];
        end
        cycle++;
      end
    end
    return entries;
  endfunction

  localparam dft_entry_t [DFT_CYCLES-1:0] DFT_PROGRAM = dft_program();

  // Limb i of a sign-extended value, unsigned below the top limb
  function automatic limb_t limb(logic [63:0] value, int index, bit top);
    logic [15:0] bits;
    bits = value[16*index+:16];
    return top ? LIMB_W'($signed(bits)) : LIMB_W'(bits);
  endfunction

  function automatic logic [LENGTH_W-1:0] magnitude_length(wide_t value);
    wide_t folded;
    logic [LENGTH_W-1:0] length;
    logic low_clear;
    folded = value[WIDE_W-1] ? ~value : value;
    length = '0;
    for (int i = 0; i < WIDE_W; i++) begin
      if (folded[i]) length = LENGTH_W'(i + 1);
    end
    low_clear = 1'b1;
    for (int i = 0; i < WIDE_W; i++) begin
      if (i < int'(length) && value[i]) low_clear = 1'b0;
    end
    return length + LENGTH_W'(value[WIDE_W-1] && low_clear);
  endfunction

  function automatic logic [LENGTH_W-1:0] excess_length(logic [LENGTH_W-1:0] length);
    return length > LENGTH_W'(SOL_STAT_W - 1) ? length - LENGTH_W'(SOL_STAT_W - 1) : '0;
  endfunction

  function automatic logic signed [1:0] sign_of(logic negative, logic zero);
    return negative ? -2'sd1 : zero ? 2'sd0 : 2'sd1;
  endfunction

  // CONTROL
  logic running;
  logic [STEP_W-1:0] step;
  logic start;
  logic steps_done;
  logic mode_active;

  assign mode_active = regs_cal_cfg.mode != MODE_STATISTICS;
  assign start = eval_solver_start && !running && mode_active && !eval_solver_discard;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      step <= '0;
    end else begin
      if (start) begin
        running <= 1'b1;
        step <= '0;
      end else if (running) begin
        if (step != '1) step <= step + 1'b1;
        if (steps_done) running <= 1'b0;
      end
    end
  end

  assign solver_busy = running;

  // RUN SETTINGS
  // Taken at the start, so a commit during the solve does not change it.
  logic run_hybrid;
  logic run_gain_frozen;
  logic run_skew_frozen;
  logic run_skew_enable;
  logic run_gain_final;
  logic run_update;
  logic run_loaded;
  logic [7:0] run_averaged;
  logic run_cancel;
  logic [2:0] run_average_shift;
  logic [5:0] run_det_shift;
  logic [5:0] run_p2_shift;
  logic [7:0] run_warm_up;
  logic [EXP_W-1:0] run_gain_exp;
  logic [EXP_W-1:0] run_skew_exp;
  logic [EXP_W-1:0] run_gain_leak;
  logic [EXP_W-1:0] run_skew_leak;
  logic loaded;
  logic [7:0] averaged;  // windows in the moment average, saturating
  logic update;
  logic [3:0] averaged_length;

  assign update = stats_loop_sol_valid && stats_loop_sol_sat == '0 && !eval_solver_overrange;

  always_comb begin
    averaged_length = '0;
    for (int i = 0; i < 8; i++) begin
      if (averaged[i]) averaged_length = 4'(i + 1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded <= 1'b0;
      averaged <= '0;
      run_cancel <= 1'b0;
    end else begin
      if (solver_clear) begin
        loaded   <= 1'b0;
        averaged <= '0;
      end else if (start && update) begin
        loaded <= 1'b1;
        if (averaged != '1) averaged <= averaged + 1'b1;
      end
      if (start) begin
        run_cancel <= 1'b0;
      end else if (running) begin
        if (eval_solver_discard) run_cancel <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      run_hybrid <= regs_cal_cfg.mode != MODE_OUT_OF_BAND;
      run_gain_frozen <= eval_solver_gain_frozen || !regs_cal_cfg.gain_en ||
          !stats_loop_sol_valid || stats_loop_sol_sat != '0;
      run_skew_frozen <= eval_solver_skew_frozen || !stats_loop_sol_valid ||
          stats_loop_sol_sat != '0;
      run_skew_enable <= regs_cal_cfg.skew_en && (regs_cal_cfg.trim_en || !TRIM_ONLY);
      run_gain_final <= eval_solver_gain_final;
      run_update <= update;
      run_loaded <= loaded || update;
      run_averaged <= update && averaged != '1 ? averaged + 1'b1 : averaged;
      run_average_shift <= averaged_length > 4'(regs_cal_cfg.solver.moment_leak) ?
          regs_cal_cfg.solver.moment_leak : 3'(averaged_length);
      run_det_shift <= regs_cal_cfg.solver.det_shift;
      run_p2_shift <= regs_cal_cfg.solver.p2_shift;
      run_warm_up <= regs_cal_cfg.solver.warm_up;
      run_gain_exp <= int_solver_gain_exp;
      run_skew_exp <= skew_solver_exp;
      run_gain_leak <= regs_cal_cfg.gain_step.leak_shift;
      run_skew_leak <= regs_cal_cfg.skew_step.leak_shift;
    end
  end

  // BANK READS
  logic [LANE_W-1:0] read_lane;
  logic [2:0] read_slot;
  logic read_valid;
  logic [SOL_ADDR_W-1:0] read_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_lane <= '0;
      read_slot <= '0;
    end else if (start) begin
      read_lane <= '0;
      read_slot <= '0;
    end else if (running && step >= STEP_W'(READ_LANES_AT) && step < STEP_W'(READ_MOMENTS_AT)) begin
      read_slot <= read_slot == 3'd4 ? '0 : read_slot + 1'b1;
      if (read_slot == 3'd4) read_lane <= read_lane + 1'b1;
    end
  end

  assign loop_stats_sol_rd_en = running && step < STEP_W'(READ_STEPS);

  always_comb begin
    if (step == STEP_W'(0)) begin
      loop_stats_sol_rd_addr = SOL_ADDR_W'(SOL_ADDR_COUNT);
    end else if (step == STEP_W'(1)) begin
      loop_stats_sol_rd_addr = SOL_ADDR_W'(SOL_ADDR_ALT_U);
    end else if (step < STEP_W'(READ_MOMENTS_AT)) begin
      case (read_slot)
        3'd0: loop_stats_sol_rd_addr = SOL_ADDR_W'(SOL_ADDR_B) + SOL_ADDR_W'(read_lane);
        3'd1: loop_stats_sol_rd_addr = SOL_ADDR_W'(SOL_ADDR_ALT_B) + SOL_ADDR_W'(read_lane);
        3'd2: loop_stats_sol_rd_addr = SOL_ADDR_W'(SOL_ADDR_C) + SOL_ADDR_W'(read_lane);
        3'd3: loop_stats_sol_rd_addr = SOL_ADDR_W'(SOL_ADDR_ALT_C) + SOL_ADDR_W'(read_lane);
        default: loop_stats_sol_rd_addr = SOL_ADDR_W'(SOL_ADDR_MOMENT) + SOL_ADDR_W'(read_lane);
      endcase
    end else begin
      loop_stats_sol_rd_addr = SOL_ADDR_W'(SOL_ADDR_MOMENT + LANES) +
          SOL_ADDR_W'(step - STEP_W'(READ_MOMENTS_AT));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
    end else begin
      read_valid <= loop_stats_sol_rd_en;
    end
  end

  always_ff @(posedge clk) begin
    if (loop_stats_sol_rd_en) read_addr <= loop_stats_sol_rd_addr;
  end

  // Words held for the engines: each is replaced after its last use
  logic [31:0] count_word;
  logic [47:0] alt_u_word;
  logic [ACC_W-1:0] b_word;
  logic [47:0] alt_b_word;
  logic [ACC_W-1:0] c_word;
  logic [47:0] alt_c_word;
  logic moment_valid;
  logic [4:0] moment_index;

  always_ff @(posedge clk) begin
    if (read_valid) begin
      if (read_addr == SOL_ADDR_W'(SOL_ADDR_COUNT)) count_word <= stats_loop_sol_rd_data[31:0];
      if (read_addr == SOL_ADDR_W'(SOL_ADDR_ALT_U)) alt_u_word <= stats_loop_sol_rd_data[47:0];
      if (read_addr < SOL_ADDR_W'(SOL_ADDR_C)) b_word <= stats_loop_sol_rd_data;
      if (read_addr >= SOL_ADDR_W'(SOL_ADDR_C) && read_addr < SOL_ADDR_W'(SOL_ADDR_ALT_B)) begin
        c_word <= stats_loop_sol_rd_data;
      end
      if (read_addr >= SOL_ADDR_W'(SOL_ADDR_ALT_B) && read_addr < SOL_ADDR_W'(SOL_ADDR_ALT_C)) begin
        alt_b_word <= stats_loop_sol_rd_data[47:0];
      end
      if (read_addr >= SOL_ADDR_W'(SOL_ADDR_ALT_C) && read_addr < SOL_ADDR_W'(SOL_ADDR_ALT_U)) begin
        alt_c_word <= stats_loop_sol_rd_data[47:0];
      end
    end
  end

  assign moment_valid = read_valid && read_addr >= SOL_ADDR_W'(SOL_ADDR_MOMENT);
  assign moment_index = 5'(read_addr - SOL_ADDR_W'(SOL_ADDR_MOMENT));

  // Shift that drops N B - (Nyquist product) to B's scale, the bit length of N plus one
  logic [5:0] stat_pre;

  always_ff @(posedge clk) begin
    if (running && step == STEP_W'(READ_LANES_AT)) begin
      stat_pre <= '0;
      for (int i = 0; i < 32; i++) begin
        if (count_word[i]) stat_pre <= 6'(i + 2);
      end
    end
  end

  // MOMENTS
  logic loaded_before;

  always_ff @(posedge clk) begin
    if (start) loaded_before <= loaded;
  end

  moment_t [MOMENT_WORDS-1:0] moment;
  logic [SOL_PATTERNS:1] blind;

  bdl_loop_solver_moments u_moments (
      .clk            (clk),
      .rst_n          (rst_n),
      .word_valid     (moment_valid),
      .word_index     (moment_index),
      .word_value     (stats_loop_sol_rd_data),
      .average_write  (run_update),
      .average_loaded (loaded_before),
      .average_shift  (run_average_shift),
      .normalize_start(running && step == STEP_W'(MOMENTS_AT)),
      .p2_shift       (run_p2_shift),
      .moment         (moment),
      .blind          (blind)
  );

  // IN-BAND VECTORS
  // The variance differences and MSD errors are brought to 24 bits by one
  // shift each: lengths in the first pass, shifted loads in the second.
  logic [LENGTH_W-1:0] variance_length;
  logic [LENGTH_W-1:0] msd_length;
  logic [LENGTH_W-1:0] variance_shift;
  logic [LENGTH_W-1:0] msd_shift;
  logic inband_measure;
  logic inband_load;
  logic [LANE_W-1:0] inband_lane;
  logic [LENGTH_W-1:0] variance_lane_length;
  logic [LENGTH_W-1:0] msd_lane_length;

  assign inband_measure = running && step < STEP_W'(LANES);
  assign inband_load = running && step >= STEP_W'(INBAND_LOAD_AT) && step < STEP_W'(INBAND_FOLD_AT);
  assign inband_lane = inband_measure ? LANE_W'(step) : LANE_W'(step - STEP_W'(INBAND_LOAD_AT));
  assign variance_lane_length = magnitude_length(
      WIDE_W'($signed(eval_solver_variance[inband_lane]))
  );
  assign msd_lane_length = magnitude_length(WIDE_W'($signed(skew_solver_msd[inband_lane])));

  always_ff @(posedge clk) begin
    if (inband_measure) begin
      if (step == '0 || variance_lane_length > variance_length)
        variance_length <= variance_lane_length;
      if (step == '0 || msd_lane_length > msd_length) msd_length <= msd_lane_length;
    end
    if (running && step == STEP_W'(LANES)) begin
      variance_shift <= excess_length(variance_length);
      msd_shift <= excess_length(msd_length);
    end
  end

  // GRADIENT RESULTS
  // N B - (Nyquist product) past 70 bits freezes both loops. The rest is
  // shifted by stat_pre and kept whole until the common shift is known.
  logic signed [JOINT_W-1:0] joint_b[LANES];
  logic signed [JOINT_W-1:0] joint_c[LANES];
  logic joint_valid;
  logic joint_is_c;
  logic [LANE_W-1:0] joint_lane;
  logic signed [JOINT_W-1:0] joint;
  logic gradient_overflow;
  logic [LENGTH_W-1:0] joint_length;
  logic [LENGTH_W-1:0] stat_shift;
  logic mac_a_valid;
  tag_t mac_a_tag;
  logic signed [MAC_W-1:0] mac_a_value;
  logic mac_b_valid;
  tag_t mac_b_tag;
  logic signed [MAC_W-1:0] mac_b_value;
  logic gradient_result;
  logic signed [MAC_W-1:0] gradient_value;

  assign gradient_result = (mac_a_valid && mac_a_tag.kind == TAG_GRADIENT) ||
      (mac_b_valid && mac_b_tag.kind == TAG_GRADIENT);
  assign gradient_value = mac_a_valid && mac_a_tag.kind == TAG_GRADIENT ? mac_a_value : mac_b_value;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      joint_valid <= 1'b0;
    end else begin
      joint_valid <= gradient_result;
    end
  end

  always_ff @(posedge clk) begin
    if (start) gradient_overflow <= 1'b0;
    if (gradient_result) begin
      joint_is_c <= !(mac_a_valid && mac_a_tag.kind == TAG_GRADIENT);
      joint_lane <= mac_a_valid && mac_a_tag.kind == TAG_GRADIENT ? LANE_W'(mac_a_tag.index) :
          LANE_W'(mac_b_tag.index);
      joint <= JOINT_W'($signed(gradient_value[SOL_GRADIENT_W-1:0]) >>> stat_pre);
      if (gradient_value[MAC_W-1:SOL_GRADIENT_W-1] != '0 &&
          gradient_value[MAC_W-1:SOL_GRADIENT_W-1] != '1) begin
        gradient_overflow <= 1'b1;
      end
    end
    if (joint_valid) begin
      if (joint_is_c) joint_c[joint_lane] <= joint;
      else joint_b[joint_lane] <= joint;
      if ((!joint_is_c && joint_lane == '0) || magnitude_length(
              WIDE_W'(joint)
          ) > joint_length) begin
        joint_length <= magnitude_length(WIDE_W'(joint));
      end
    end
  end

  assign stat_shift = excess_length(joint_length);

  // LANE VECTORS
  logic lanes_load;
  logic [LANE_W-1:0] lanes_lane;
  logic [1:0][LANE_W-1:0] vector_slot;
  fold_t [1:0] variance_term;
  fold_t [1:0] msd_term;
  fold_t [1:0] b_term;
  fold_t [1:0] c_term;

  assign lanes_load = running && step >= STEP_W'(LANES_LOAD_AT) && step < STEP_W'(LANES_FOLD_AT);
  assign lanes_lane = LANE_W'(step - STEP_W'(LANES_LOAD_AT));

  bdl_loop_solver_vector u_variance (
      .clk        (clk),
      .load_valid (inband_load),
      .load_lane  (inband_lane),
      .load_value (SOL_STAT_W'($signed(eval_solver_variance[inband_lane]) >>> variance_shift)),
      .fold_first (running && step == STEP_W'(INBAND_FOLD_AT)),
      .fold_second(running && step == STEP_W'(INBAND_FOLD_AT + 1)),
      .read_slot  (vector_slot),
      .read_value (variance_term)
  );

  bdl_loop_solver_vector u_msd (
      .clk        (clk),
      .load_valid (inband_load),
      .load_lane  (inband_lane),
      .load_value (SOL_STAT_W'($signed(skew_solver_msd[inband_lane]) >>> msd_shift)),
      .fold_first (running && step == STEP_W'(INBAND_FOLD_AT)),
      .fold_second(running && step == STEP_W'(INBAND_FOLD_AT + 1)),
      .read_slot  (vector_slot),
      .read_value (msd_term)
  );

  bdl_loop_solver_vector u_b (
      .clk        (clk),
      .load_valid (lanes_load),
      .load_lane  (lanes_lane),
      .load_value (SOL_STAT_W'(joint_b[lanes_lane] >>> stat_shift)),
      .fold_first (running && step == STEP_W'(LANES_FOLD_AT)),
      .fold_second(running && step == STEP_W'(LANES_FOLD_AT + 1)),
      .read_slot  (vector_slot),
      .read_value (b_term)
  );

  bdl_loop_solver_vector u_c (
      .clk        (clk),
      .load_valid (lanes_load),
      .load_lane  (lanes_lane),
      .load_value (SOL_STAT_W'(joint_c[lanes_lane] >>> stat_shift)),
      .fold_first (running && step == STEP_W'(LANES_FOLD_AT)),
      .fold_second(running && step == STEP_W'(LANES_FOLD_AT + 1)),
      .read_slot  (vector_slot),
      .read_value (c_term)
  );

  // ENGINE PROGRAMS
  logic [LANE_W-1:0] gradient_lane;
  logic [2:0] gradient_phase;
  logic gradient_active;
  logic [GRADIENT_LAG:1] lag_active;
  logic [GRADIENT_LAG:1][LANE_W-1:0] lag_lane;
  logic [GRADIENT_LAG:1][2:0] lag_phase;
  logic inband_active;
  logic transform_active;
  logic test_active;
  logic error_active;
  logic [4:0] dft_index;
  dft_entry_t dft_entry;
  logic [3:0] test_index;
  logic [3:0] error_pattern;  // m - 1
  logic error_im;
  logic [1:0] error_term;
  issue_t issue_a;
  issue_t issue_b;

  assign gradient_active = running && step >= STEP_W'(GRADIENT_AT) &&
      step < STEP_W'(GRADIENT_AT + GRADIENT_CYCLES);
  assign inband_active = running && step >= STEP_W'(INBAND_AT) && step < STEP_W'(TRANSFORM_AT);
  assign transform_active = running && step >= STEP_W'(TRANSFORM_AT) && step < STEP_W'(TEST_AT);
  assign test_active = running && step >= STEP_W'(TEST_AT) && step < STEP_W'(ERROR_AT);
  assign error_active = running && step >= STEP_W'(ERROR_AT) &&
      step < STEP_W'(ERROR_AT + ERROR_CYCLES);
  assign dft_index = inband_active ? 5'(step - STEP_W'(INBAND_AT)) :
      5'(step - STEP_W'(TRANSFORM_AT));
  assign dft_entry = DFT_PROGRAM[dft_index];
  assign vector_slot = dft_entry.slot;
  assign test_index = 4'(step - STEP_W'(TEST_AT));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gradient_lane <= '0;
      gradient_phase <= '0;
      lag_active <= '0;
      error_pattern <= '0;
      error_im <= 1'b0;
      error_term <= '0;
    end else begin
      if (start) begin
        gradient_lane  <= '0;
        gradient_phase <= '0;
      end else if (gradient_active) begin
        gradient_phase <= gradient_phase == 3'd4 ? '0 : gradient_phase + 1'b1;
        if (gradient_phase == 3'd4) gradient_lane <= gradient_lane + 1'b1;
      end
      lag_active <= {lag_active[GRADIENT_LAG-1:1], gradient_active};
      if (start) begin
        error_pattern <= '0;
        error_im <= 1'b0;
        error_term <= '0;
      end else if (error_active) begin
        error_term <= error_term == 2'd2 ? '0 : error_term + 1'b1;
        if (error_term == 2'd2) begin
          error_im <= !error_im;
          if (error_im) error_pattern <= error_pattern + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    lag_lane  <= {lag_lane[GRADIENT_LAG-1:1], gradient_lane};
    lag_phase <= {lag_phase[GRADIENT_LAG-1:1], gradient_phase};
  end

  // N X - (sum of (-1)^j u)(sum of (-1)^j x_k) over five cycles: N by X in
  // two, the Nyquist product (3 x 3 limbs, negated) in three.
  function automatic issue_t gradient_issue(logic [2:0] phase, logic [LANE_W-1:0] lane,
                                            logic [31:0] count, logic [47:0] alt_u,
                                            logic [ACC_W-1:0] word, logic [47:0] alt_word);
    issue_t issue;
    logic [63:0] x;
    logic [63:0] u;
    logic [63:0] a;
    issue = '0;
    x = 64'($signed(word));
    u = 64'($signed(alt_u));
    a = 64'($signed(alt_word));
    issue.valid = 1'b1;
    issue.first = phase == 3'd0;
    issue.last = phase == 3'd4;
    issue.tag = '{kind: TAG_GRADIENT, index: 5'(lane)};
    case (phase)
      3'd0, 3'd1: begin
        for (int i = 0; i < 4; i++) begin
          issue.x[i] = limb(64'(count), phase == 3'd0 ? 0 : 1, 1'b0);
          issue.y[i] = limb(x, i, i == 3);
          issue.shift[i] = 3'(i) + 3'(phase);
        end
      end
      3'd2: begin
        issue.x = {limb(u, 1, 1'b0), limb(u, 0, 1'b0), limb(u, 0, 1'b0), limb(u, 0, 1'b0)};
        issue.y = {limb(a, 0, 1'b0), limb(a, 2, 1'b1), limb(a, 1, 1'b0), limb(a, 0, 1'b0)};
        issue.shift = {3'd1, 3'd2, 3'd1, 3'd0};
        issue.negate = '1;
      end
      3'd3: begin
        issue.x = {limb(u, 2, 1'b1), limb(u, 2, 1'b1), limb(u, 1, 1'b0), limb(u, 1, 1'b0)};
        issue.y = {limb(a, 1, 1'b0), limb(a, 0, 1'b0), limb(a, 2, 1'b1), limb(a, 1, 1'b0)};
        issue.shift = {3'd3, 3'd2, 3'd3, 3'd2};
        issue.negate = '1;
      end
      default: begin
        issue.x[0] = limb(u, 2, 1'b1);
        issue.y[0] = limb(a, 2, 1'b1);
        issue.shift[0] = 3'd4;
        issue.negate = '1;
      end
    endcase
    return issue;
  endfunction

  function automatic issue_t transform_issue(tag_kind_e kind, logic [3:0] out, logic first,
                                             logic last, logic [1:0][15:0] weight,
                                             fold_t [1:0] term);
    issue_t issue;
    issue = '0;
    issue.valid = 1'b1;
    issue.first = first;
    issue.last = last;
    issue.round = 1'b1;
    issue.tag = '{kind: kind, index: 5'(out)};
    for (int t = 0; t < 2; t++) begin
      issue.x[2*t] = LIMB_W'($signed(weight[t]));
      issue.x[2*t+1] = LIMB_W'($signed(weight[t]));
      issue.y[2*t] = limb(64'(term[t]), 0, 1'b0);
      issue.y[2*t+1] = limb(64'(term[t]), 1, 1'b1);
      issue.shift[2*t] = 3'd0;
      issue.shift[2*t+1] = 3'd1;
    end
    return issue;
  endfunction

  // One product of two values of at most 32 bits, as 2 x 2 limbs
  function automatic issue_t product_issue(logic signed [31:0] a, logic signed [31:0] b,
                                           logic negate);
    issue_t issue;
    issue = '0;
    issue.valid = 1'b1;
    for (int i = 0; i < 2; i++) begin
      for (int j = 0; j < 2; j++) begin
        issue.x[2*i+j] = limb(64'(a), i, i == 1);
        issue.y[2*i+j] = limb(64'(b), j, j == 1);
        issue.shift[2*i+j] = 3'(i + j);
        issue.negate[2*i+j] = negate;
      end
    end
    return issue;
  endfunction

  // Test of pattern m: P0 P2 alone, then P0 P2 - |P1|^2
  function automatic issue_t test_issue(logic [1:0] part, logic [3:0] m,
                                        moment_t [MOMENT_WORDS-1:0] p);
    issue_t issue;
    logic [4:0] base;
    base = 5'(4 * (int'(m) - 1));
    case (part)
      2'd0, 2'd1: issue = product_issue(32'(p[base]), 32'(p[base+3]), 1'b0);
      2'd2: issue = product_issue(32'(p[base+1]), 32'(p[base+1]), 1'b1);
      default: issue = product_issue(32'(p[base+2]), 32'(p[base+2]), 1'b1);
    endcase
    issue.first = part != 2'd3 && part != 2'd2;
    issue.last  = part == 2'd0 || part == 2'd3;
    issue.tag   = '{kind: part == 2'd0 ? TAG_PRODUCT : TAG_DET, index: 5'(m)};
    return issue;
  endfunction

  // TRANSFORMS
  dft_t  [OUTPUTS-1:0] b_out;
  dft_t  [OUTPUTS-1:0] c_out;
  sign_t [OUTPUTS-1:0] variance_sign;
  sign_t [OUTPUTS-1:0] msd_sign;
  sign_t [OUTPUTS-1:0] gain_error_sign;
  sign_t [OUTPUTS-1:0] skew_error_sign;

  // e_G = P2 b - P1 c and e_T = P0 c - conj(P1) b, three products each
  function automatic issue_t error_issue(bit skew, logic [3:0] pattern, logic im, logic [1:0] term,
                                         moment_t [MOMENT_WORDS-1:0] p, dft_t [OUTPUTS-1:0] b,
                                         dft_t [OUTPUTS-1:0] c);
    issue_t issue;
    logic [4:0] base;
    logic [3:0] re_index;
    logic [3:0] im_index;
    logic signed [SOL_MOMENT_W-1:0] weight;
    logic signed [SOL_DFT_W-1:0] value;
    logic negate;
    base = 5'(4 * pattern);
    re_index = {pattern[2:0], 1'b0};
    im_index = {pattern[2:0], 1'b1};
    case (term)
      2'd0: begin
        weight = skew ? p[base] : p[base+3];
        value  = skew ? (im ? c[im_index] : c[re_index]) : (im ? b[im_index] : b[re_index]);
        negate = 1'b0;
      end
      2'd1: begin
        weight = p[base+1];
        value  = skew ? (im ? b[im_index] : b[re_index]) : (im ? c[im_index] : c[re_index]);
        negate = 1'b1;
      end
      default: begin
        weight = p[base+2];
        value  = skew ? (im ? b[re_index] : b[im_index]) : (im ? c[re_index] : c[im_index]);
        negate = skew != im;
      end
    endcase
    issue = product_issue(32'(weight), 32'(value), negate);
    issue.first = term == 2'd0;
    issue.last = term == 2'd2;
    issue.tag = '{kind: TAG_ERROR, index: 5'({pattern[2:0], im})};
    return issue;
  endfunction

  always_comb begin
    issue_a = '0;
    issue_b = '0;
    if (gradient_active) begin
      issue_a =
          gradient_issue(gradient_phase, gradient_lane, count_word, alt_u_word, b_word, alt_b_word);
    end else if (inband_active) begin
      issue_a = transform_issue(TAG_INBAND, dft_entry.out, dft_entry.first, dft_entry.last,
                                dft_entry.weight, variance_term);
      issue_b = transform_issue(TAG_INBAND, dft_entry.out, dft_entry.first, dft_entry.last,
                                dft_entry.weight, msd_term);
    end else if (transform_active) begin
      issue_a = transform_issue(TAG_TRANSFORM, dft_entry.out, dft_entry.first, dft_entry.last,
                                dft_entry.weight, b_term);
      issue_b = transform_issue(TAG_TRANSFORM, dft_entry.out, dft_entry.first, dft_entry.last,
                                dft_entry.weight, c_term);
    end else if (test_active) begin
      issue_a = test_issue(test_index[1:0], 4'({test_index[3:2], 1'b0}) + 4'd1, moment);
      issue_b = test_issue(test_index[1:0], 4'({test_index[3:2], 1'b0}) + 4'd2, moment);
    end else if (error_active) begin
      issue_a = error_issue(1'b0, error_pattern, error_im, error_term, moment, b_out, c_out);
      issue_b = error_issue(1'b1, error_pattern, error_im, error_term, moment, b_out, c_out);
    end
    if (lag_active[GRADIENT_LAG]) begin
      issue_b = gradient_issue(lag_phase[GRADIENT_LAG], lag_lane[GRADIENT_LAG], count_word,
                               alt_u_word, c_word, alt_c_word);
    end
  end

  bdl_loop_solver_mac #(
      .TAG_W(TAG_W)
  ) u_mac_a (
      .clk         (clk),
      .rst_n       (rst_n),
      .issue_valid (issue_a.valid),
      .issue_first (issue_a.first),
      .issue_last  (issue_a.last),
      .issue_round (issue_a.round),
      .issue_tag   (issue_a.tag),
      .issue_x     (issue_a.x),
      .issue_y     (issue_a.y),
      .issue_shift (issue_a.shift),
      .issue_negate(issue_a.negate),
      .result_valid(mac_a_valid),
      .result_tag  (mac_a_tag),
      .result_value(mac_a_value)
  );

  bdl_loop_solver_mac #(
      .TAG_W(TAG_W)
  ) u_mac_b (
      .clk         (clk),
      .rst_n       (rst_n),
      .issue_valid (issue_b.valid),
      .issue_first (issue_b.first),
      .issue_last  (issue_b.last),
      .issue_round (issue_b.round),
      .issue_tag   (issue_b.tag),
      .issue_x     (issue_b.x),
      .issue_y     (issue_b.y),
      .issue_shift (issue_b.shift),
      .issue_negate(issue_b.negate),
      .result_valid(mac_b_valid),
      .result_tag  (mac_b_tag),
      .result_value(mac_b_value)
  );

  // ENGINE RESULTS
  // Transform sums carry 2^13 from the start, so bits 14 up are the rounded
  // value.
  function automatic logic [SOL_DFT_W-1:0] rounded_saturated(logic signed [MAC_W-1:0] value);
    logic [MAC_W-SOL_DFT_W-TWIDDLE_SHIFT:0] top;
    top = value[MAC_W-1:SOL_DFT_W+TWIDDLE_SHIFT-1];
    if (top != '0 && top != '1) begin
      return value[MAC_W-1] ? {1'b1, {(SOL_DFT_W - 1) {1'b0}}} : {1'b0, {(SOL_DFT_W - 1) {1'b1}}};
    end
    return value[SOL_DFT_W+TWIDDLE_SHIFT-1:TWIDDLE_SHIFT];
  endfunction

  function automatic logic signed [1:0] rounded_sign(logic signed [MAC_W-1:0] value);
    return sign_of(value[MAC_W-1], value[MAC_W-1:TWIDDLE_SHIFT] == '0);
  endfunction

  function automatic logic signed [1:0] value_sign(logic signed [MAC_W-1:0] value);
    return sign_of(value[MAC_W-1], value == '0);
  endfunction

  // Pattern tests, P0 P2 <= 0 or det(M) < (P0 P2) >>> det_shift
  typedef logic signed [PRODUCT_W-1:0] product_t;
  logic [1:0] product_positive;
  product_t [1:0] product_shifted;
  logic [SOL_PATTERNS:1] singular;

  function automatic logic product_less(logic signed [PRODUCT_W-1:0] a,
                                        logic signed [PRODUCT_W-1:0] b);
    logic high_less;
    logic high_equal;
    high_less  = $signed(a[PRODUCT_W-1:PRODUCT_HALF_W]) < $signed(b[PRODUCT_W-1:PRODUCT_HALF_W]);
    high_equal = a[PRODUCT_W-1:PRODUCT_HALF_W] == b[PRODUCT_W-1:PRODUCT_HALF_W];
    return high_less || (high_equal && a[PRODUCT_HALF_W-1:0] < b[PRODUCT_HALF_W-1:0]);
  endfunction

  always_ff @(posedge clk) begin
    if (mac_a_valid) begin
      case (mac_a_tag.kind)
        TAG_INBAND: variance_sign[mac_a_tag.index[3:0]] <= rounded_sign(mac_a_value);
        TAG_TRANSFORM: b_out[mac_a_tag.index[3:0]] <= rounded_saturated(mac_a_value);
        TAG_ERROR: gain_error_sign[mac_a_tag.index[3:0]] <= value_sign(mac_a_value);
        default: ;
      endcase
    end
    if (mac_b_valid) begin
      case (mac_b_tag.kind)
        TAG_INBAND: msd_sign[mac_b_tag.index[3:0]] <= rounded_sign(mac_b_value);
        TAG_TRANSFORM: c_out[mac_b_tag.index[3:0]] <= rounded_saturated(mac_b_value);
        TAG_ERROR: skew_error_sign[mac_b_tag.index[3:0]] <= value_sign(mac_b_value);
        default: ;
      endcase
    end
    if (start) begin
      b_out[OUTPUTS-1] <= '0;
      c_out[OUTPUTS-1] <= '0;
    end

    for (int e = 0; e < 2; e++) begin
      logic valid;
      tag_t tag;
      logic signed [MAC_W-1:0] value;
      valid = e == 0 ? mac_a_valid : mac_b_valid;
      tag   = e == 0 ? mac_a_tag : mac_b_tag;
      value = e == 0 ? mac_a_value : mac_b_value;
      if (valid && tag.kind == TAG_PRODUCT) begin
        product_positive[e] <= !value[MAC_W-1] && value != '0;
        product_shifted[e]  <= $signed(value[PRODUCT_W-1:0]) >>> run_det_shift;
      end
      if (valid && tag.kind == TAG_DET) begin
        singular[tag.index[3:0]] <= !product_positive[e] ||
            product_less(value[PRODUCT_W-1:0], product_shifted[e]);
      end
    end
  end

  // SIGNS
  // A solved pattern takes the signs of e_G and e_T. In hybrid mode the
  // others take the in-band signs, skew only once the gain gear is near
  // final.
  logic [SOL_PATTERNS:1] solved;
  sign_t [SOL_PATTERNS:1] gain_re;
  sign_t [SOL_PATTERNS:1] gain_im;
  sign_t [SOL_PATTERNS:1] skew_re;
  sign_t [SOL_PATTERNS:1] skew_im;
  logic gain_go;
  logic skew_go;
  logic signs_ready;

  always_comb begin
    for (int m = 1; m <= SOL_PATTERNS; m++) begin
      solved[m] = run_loaded && run_averaged >= run_warm_up && !singular[m] && !blind[m];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      signs_ready <= 1'b0;
      loop_regs_fallback <= '0;
    end else begin
      signs_ready <= running && step == STEP_W'(SIGNS_AT);
      if (signs_ready && !run_cancel) loop_regs_fallback <= ~solved;
    end
  end

  always_ff @(posedge clk) begin
    if (running && step == STEP_W'(SIGNS_AT)) begin
      for (int m = 1; m <= SOL_PATTERNS; m++) begin
        if (solved[m]) begin
          gain_re[m] <= gain_error_sign[2*(m-1)];
          gain_im[m] <= m == SOL_PATTERNS ? 2'sd0 : gain_error_sign[2*(m-1)+1];
          skew_re[m] <= skew_error_sign[2*(m-1)];
          skew_im[m] <= m == SOL_PATTERNS ? 2'sd0 : skew_error_sign[2*(m-1)+1];
        end else begin
          gain_re[m] <= run_hybrid ? variance_sign[2*(m-1)] : 2'sd0;
          gain_im[m] <= run_hybrid && m != SOL_PATTERNS ? variance_sign[2*(m-1)+1] : 2'sd0;
          skew_re[m] <= run_hybrid && run_gain_final ? msd_sign[2*(m-1)] : 2'sd0;
          skew_im[m] <= run_hybrid && run_gain_final && m != SOL_PATTERNS ?
              msd_sign[2*(m-1)+1] : 2'sd0;
        end
      end
      gain_go <= (solved != '0 || run_hybrid) && !run_gain_frozen && !gradient_overflow;
      skew_go <= (solved != '0 || (run_hybrid && run_gain_final)) && run_skew_enable &&
          !run_skew_frozen && !gradient_overflow;
    end
  end

  // STEPS
  bdl_loop_solver_steps #(
      .TRIM_SETTLE(TRIM_SETTLE)
  ) u_steps (
      .clk                  (clk),
      .rst_n                (rst_n),
      .reload               (start),
      .int_solver_gain      (int_solver_gain),
      .trim_loop_total      (trim_loop_total),
      .start                (signs_ready),
      .cancel               (run_cancel),
      .gain_go              (gain_go),
      .skew_go              (skew_go),
      .gain_re              (gain_re),
      .gain_im              (gain_im),
      .skew_re              (skew_re),
      .skew_im              (skew_im),
      .gain_exp             (run_gain_exp),
      .skew_exp             (run_skew_exp),
      .gain_leak            (run_gain_leak),
      .skew_leak            (run_skew_leak),
      .solver_int_gain_wr   (solver_int_gain_wr),
      .solver_int_gain_val  (solver_int_gain_val),
      .solver_gain_advanced (solver_gain_advanced),
      .solver_skew_advanced (solver_skew_advanced),
      .solver_trim_cmd_valid(solver_trim_cmd_valid),
      .solver_trim_cmd      (solver_trim_cmd),
      .solver_int_limit     (solver_int_limit),
      .loop_stats_held_gain (loop_stats_held_gain),
      .loop_stats_held_skew (loop_stats_held_skew),
      .loop_regs_held       (loop_regs_held),
      .done                 (steps_done)
  );

  // UNUSED INPUTS
  // The other fields of the configuration belong to the lane loops and the trim.
  /* verilator lint_off UNUSEDSIGNAL */
  bdl_cal_cfg_t unused_cfg;
  assign unused_cfg = regs_cal_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
