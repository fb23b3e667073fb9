// Out-of-band solver of the gain and skew loops, run once per window on two multiply engines.
module bdl_loop_solver
  import bdl_pkg::*;
  import bdl_solver_pkg::*;
#(
    parameter bit TRIM_ONLY   = 1'b0,
    parameter int TRIM_SETTLE = 7
) (
    input logic clk,
    input logic rst_n,

    input bdl_cal_cfg_t regs_cal_cfg,

    input logic                                    eval_solver_start,
    input logic                                    eval_solver_ready,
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
  localparam int MAC_W = 96;
  localparam int LENGTH_W = 7;
  localparam int WIDE_W = 72;  // operand of the magnitude length
  localparam int JOINT_W = SOL_GRADIENT_W - 2;  // N B - (Nyquist sums), shifted by at least 2
  localparam int FOLD_W = SOL_STAT_W + 2;
  localparam int BOUND_W = SOL_MOMENT_W + SOL_SIGMA_W + 1;  // P2 sigma and the test operands
  localparam int BOUND_HALF_W = BOUND_W / 2;
  localparam int MOMENT_WORDS = 4 * SOL_PATTERNS;
  localparam int OUTPUTS = 2 * SOL_PATTERNS;  // re and im of m = 1 to 8, im of 8 is zero
  localparam logic [SOL_PATTERNS:1][5:0] CONDITION_OFFSET = {
    6'd4, 6'd4, 6'd4, 6'd4, 6'd4, 6'd4, 6'd4, 6'd3
  };  // Q[m], pattern 8 first
  localparam logic [SOL_PATTERNS:1][5:0] RESOLUTION_OFFSET = {
    6'd9, 6'd7, 6'd5, 6'd4, 6'd3, 6'd2, 6'd2, 6'd0
  };  // R[m], pattern 8 first

  // SCHEDULE
  // The solve starts with the bank copy. The bank is read once, five words a
  // lane (B, its Nyquist sum, C, its Nyquist sum and one moment word), while
  // engine A forms N B_k - (Nyquist product) and engine B the same for C_k
  // two cycles later. The pattern transforms of B and C follow, and so does a
  // pass that caps P0 and P2 of the average with the window taken in for C0
  // and C2.
  // Everything that needs the evaluation runs on a second count, which starts
  // once the evaluation is ready and the engines are free: the average commit,
  // the moment normalization, the pattern tests and the pattern slots. The
  // tests start once the first pair of patterns is normalized, and the slots
  // once every pattern is tested.
  localparam int READ_LANES_AT = 2;
  localparam int READ_MOMENTS_AT = READ_LANES_AT + 5 * LANES;
  localparam int READ_STEPS = READ_MOMENTS_AT + MOMENT_WORDS - LANES;
  localparam int GRADIENT_AT = READ_LANES_AT + 2;
  localparam int GRADIENT_LAG = 2;  // engine B behind engine A
  localparam int GRADIENT_CYCLES = 5 * LANES;
  localparam int LATENCY = 6;  // issue to result of an engine
  localparam int LANES_LOAD_AT = GRADIENT_AT + GRADIENT_LAG + GRADIENT_CYCLES + LATENCY + 2;
  localparam int LANES_FOLD_AT = LANES_LOAD_AT + LANES / 4;
  localparam int DFT_CYCLES = 30;  // checked by the engines against their program
  localparam int TRANSFORM_AT = LANES_FOLD_AT + 2;
  localparam int MOMENTS_DONE_AT = READ_STEPS + 10;  // last word averaged, lengths and totals
  localparam int CAP_AT = MOMENTS_DONE_AT;
  localparam int CAP_LATENCY = 4;  // read, cap, low half, high half
  localparam int CAP_DONE_AT = CAP_AT + SOL_PATTERNS + CAP_LATENCY;  // C0 and C2 readable
  localparam int NORMALIZE_LAG = 1;  // on the second count from here on, pattern m ready at m + 1
  localparam int BAND_AT = SOL_PATTERNS + NORMALIZE_LAG + 1;
  localparam int TEST_AT = NORMALIZE_LAG + 2;
  localparam int LATE_AT = TRANSFORM_AT + DFT_CYCLES - TEST_AT - 1;
  localparam int PATTERN_AT = TEST_AT + 2 * SOL_PATTERNS + LATENCY;  // every pattern tested
  localparam int PATTERN_CYCLES = 6 * SOL_PATTERNS - 3;  // no e_G, e_T im at m = 8
  localparam int SIGNS_AT = PATTERN_AT + PATTERN_CYCLES + LATENCY;

  // In-band vectors, on a count from the evaluation, four lanes a cycle
  localparam int GROUPS = LANES / 4;
  localparam int INBAND_LOAD_AT = GROUPS + 2;
  localparam int INBAND_FOLD_AT = INBAND_LOAD_AT + GROUPS;

  // Each value must be ready before its first reader on the fixed schedule
  if (LANES_FOLD_AT + 2 > TRANSFORM_AT) begin : g_lanes_late
    $error("B and C vectors folded too late");
  end
  if (INBAND_FOLD_AT + 2 > PATTERN_AT + 1) begin : g_inband_late
    $error("in-band vectors folded too late");
  end
  if (MOMENTS_DONE_AT > LATE_AT) begin : g_moments_late
    $error("moment average not complete at the commit");
  end
  if (CAP_DONE_AT > LATE_AT) begin : g_caps_late
    $error("band caps not complete at the commit");
  end
  if (TRANSFORM_AT + DFT_CYCLES + LATENCY > LATE_AT + 1 + PATTERN_AT) begin : g_transform_late
    $error("transforms resolved too late");
  end
  for (genvar pair = 0; pair < SOL_PATTERNS / 2; pair++) begin : g_test_pair
    if (TEST_AT + 4 * pair < 2 * pair + 2 + NORMALIZE_LAG) begin : g_early
      $error("pattern tests issued before their moments are normalized");
    end
  end
  if (TEST_AT + 2 * SOL_PATTERNS + LATENCY > PATTERN_AT) begin : g_test_late
    $error("pattern tests resolved after the first pattern slot");
  end
  if (BAND_AT > PATTERN_AT) begin : g_band_late
    $error("band test resolved too late");
  end

  typedef logic signed [FOLD_W-1:0] fold_t;
  typedef logic signed [SOL_MOMENT_W-1:0] moment_t;
  typedef logic signed [SOL_DFT_W-1:0] dft_t;
  typedef logic signed [1:0] sign_t;
  typedef logic signed [WIDE_W-1:0] wide_t;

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
  // A clear that comes during a solve acts after it. The solve stops at once
  // when a restart discards it before its second count has started.
  logic running;
  logic [STEP_W-1:0] step;
  logic start;
  logic steps_done;
  logic mode_active;
  logic ready;  // the evaluation's results are in
  logic late_running;
  logic late_start;
  logic [STEP_W-1:0] late_step;
  logic [STEP_W-1:0] inband_step;
  logic clear_pending;
  logic clear;
  logic run_cancel;
  logic abandon;

  assign mode_active = regs_cal_cfg.mode != MODE_STATISTICS;
  assign start = eval_solver_start && !running && mode_active && !eval_solver_discard;
  assign late_start = running && ready && !late_running && step >= STEP_W'(LATE_AT) && !run_cancel;
  assign abandon = running && !late_running && (run_cancel || eval_solver_discard);
  assign clear = (solver_clear || clear_pending) && !running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      step <= '0;
      ready <= 1'b0;
      late_running <= 1'b0;
      late_step <= '0;
      inband_step <= '0;
      clear_pending <= 1'b0;
      run_cancel <= 1'b0;
    end else begin
      if (start) begin
        running <= 1'b1;
        step <= '0;
      end else if (running) begin
        if (step != '1) step <= step + 1'b1;
        if (steps_done || abandon) running <= 1'b0;
      end

      if (start || !running) begin
        ready <= 1'b0;
        inband_step <= '0;
      end else if (eval_solver_ready && !ready) begin
        ready <= 1'b1;
        inband_step <= '0;
      end else if (ready && inband_step != '1) begin
        inband_step <= inband_step + 1'b1;
      end

      if (start || !running) begin
        late_running <= 1'b0;
        late_step <= '0;
      end else if (late_start) begin
        late_running <= 1'b1;
        late_step <= '0;
      end else if (late_running && late_step != '1) begin
        late_step <= late_step + 1'b1;
      end

      if (clear) begin
        clear_pending <= 1'b0;
      end else if (solver_clear) begin
        clear_pending <= 1'b1;
      end

      if (start) begin
        run_cancel <= 1'b0;
      end else if (running && eval_solver_discard) begin
        run_cancel <= 1'b1;
      end
    end
  end

  assign solver_busy = running;

  // RUN SETTINGS
  // Taken at the start, so a commit during the solve does not change them,
  // and the evaluation's results when they are ready.
  logic run_hybrid;
  logic run_gain_frozen;
  logic run_skew_frozen;
  logic run_skew_enable;
  logic run_gain_final;
  logic run_valid;  // the bank holds a whole window with no solver saturation
  logic run_loaded;
  logic [7:0] run_averaged;
  logic [2:0] run_average_shift;
  logic [SOL_PATTERNS:1][5:0] run_condition_shift;  // det_shift less Q[m], floored at zero
  logic [SOL_PATTERNS:1][5:0] run_resolution_shift;  // det_shift less R[m], floored at zero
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
  logic run_overrange;

  // An overrange on any lane keeps the window out of the average.
  assign update = run_valid && !run_overrange;

  always_comb begin
    averaged_length = '0;
    for (int i = 0; i < 8; i++) begin
      if (averaged[i]) averaged_length = 4'(i + 1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded   <= 1'b0;
      averaged <= '0;
    end else begin
      if (clear) begin
        loaded   <= 1'b0;
        averaged <= '0;
      end else if (late_start && update) begin
        loaded <= 1'b1;
        if (averaged != '1) averaged <= averaged + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      run_hybrid <= regs_cal_cfg.mode != MODE_OUT_OF_BAND;
      run_skew_enable <= regs_cal_cfg.skew_en && (regs_cal_cfg.trim_en || !TRIM_ONLY);
      run_valid <= stats_loop_sol_valid && stats_loop_sol_sat == '0;
      run_average_shift <= averaged_length > 4'(regs_cal_cfg.solver.moment_leak) ?
          regs_cal_cfg.solver.moment_leak : 3'(averaged_length);
      for (int m = 1; m <= SOL_PATTERNS; m++) begin
        run_condition_shift[m] <= regs_cal_cfg.solver.det_shift > CONDITION_OFFSET[m] ?
            regs_cal_cfg.solver.det_shift - CONDITION_OFFSET[m] : '0;
        run_resolution_shift[m] <= regs_cal_cfg.solver.det_shift > RESOLUTION_OFFSET[m] ?
            regs_cal_cfg.solver.det_shift - RESOLUTION_OFFSET[m] : '0;
      end
      run_p2_shift  <= regs_cal_cfg.solver.p2_shift;
      run_warm_up   <= regs_cal_cfg.solver.warm_up;
      run_gain_exp  <= int_solver_gain_exp;
      run_skew_exp  <= skew_solver_exp;
      run_gain_leak <= regs_cal_cfg.gain_step.leak_shift;
      run_skew_leak <= regs_cal_cfg.skew_step.leak_shift;
    end
    if (running && eval_solver_ready && !ready) begin
      run_gain_frozen <= eval_solver_gain_frozen || !regs_cal_cfg.gain_en || !run_valid;
      run_skew_frozen <= eval_solver_skew_frozen || !run_valid;
      run_gain_final  <= eval_solver_gain_final;
      run_overrange   <= eval_solver_overrange;
    end
    if (late_start) begin
      run_loaded   <= loaded || update;
      run_averaged <= update && averaged != '1 ? averaged + 1'b1 : averaged;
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
    if (start) loaded_before <= loaded && !clear;
  end

  moment_t [MOMENT_WORDS-1:0] moment;
  logic [SOL_PATTERNS:1][SOL_SIGMA_W-1:0] sigma;
  logic [SOL_PATTERNS:1] blind;
  logic band_empty;

  bdl_loop_solver_moments u_moments (
      .clk            (clk),
      .rst_n          (rst_n),
      .word_valid     (moment_valid),
      .word_index     (moment_index),
      .word_value     (stats_loop_sol_rd_data),
      .average_loaded (loaded_before),
      .average_shift  (run_average_shift),
      .cap_start      (running && step == STEP_W'(CAP_AT)),
      .normalize_start(late_start),
      .average_commit (late_start && update),
      .p2_shift       (run_p2_shift),
      .moment         (moment),
      .sigma          (sigma),
      .blind          (blind),
      .band_empty     (band_empty)
  );

  // IN-BAND VECTORS
  // The variance differences and MSD errors are brought to 24 bits by one
  // shift each: lengths in the first pass, shifted loads in the second, both
  // four lanes a cycle.
  logic [LENGTH_W-1:0] variance_length;
  logic [LENGTH_W-1:0] msd_length;
  logic [LENGTH_W-1:0] variance_shift;
  logic [LENGTH_W-1:0] msd_shift;
  logic inband_measure;
  logic inband_load;
  logic [LANE_W-3:0] inband_group;
  logic [LANE_W-1:0] inband_lane;  // first lane of the group
  logic group_valid;
  logic group_first;
  logic [3:0][LENGTH_W-1:0] variance_group_length;
  logic [3:0][LENGTH_W-1:0] msd_group_length;
  logic [SOL_STAT_W*4-1:0] variance_load;
  logic [SOL_STAT_W*4-1:0] msd_load;

  function automatic logic [LENGTH_W-1:0] longest(logic [3:0][LENGTH_W-1:0] lengths,
                                                  logic [LENGTH_W-1:0] floor);
    logic [LENGTH_W-1:0] result;
    result = floor;
    for (int i = 0; i < 4; i++) begin
      if (lengths[i] > result) result = lengths[i];
    end
    return result;
  endfunction

  assign inband_measure = ready && inband_step < STEP_W'(GROUPS);
  assign inband_load = ready && inband_step >= STEP_W'(INBAND_LOAD_AT) &&
      inband_step < STEP_W'(INBAND_FOLD_AT);
  assign inband_group = (LANE_W - 2)'(inband_measure ? inband_step :
                                      inband_step - STEP_W'(INBAND_LOAD_AT));
  assign inband_lane = {inband_group, 2'b00};

  always_comb begin
    for (int i = 0; i < 4; i++) begin
      variance_load[SOL_STAT_W*i+:SOL_STAT_W] =
          SOL_STAT_W'($signed(eval_solver_variance[inband_lane+LANE_W'(i)]) >>> variance_shift);
      msd_load[SOL_STAT_W*i+:SOL_STAT_W] =
          SOL_STAT_W'($signed(skew_solver_msd[inband_lane+LANE_W'(i)]) >>> msd_shift);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_valid <= 1'b0;
    end else begin
      group_valid <= inband_measure;
    end
  end

  always_ff @(posedge clk) begin
    if (inband_measure) begin
      group_first <= inband_step == '0;
      for (int i = 0; i < 4; i++) begin
        variance_group_length[i] <= magnitude_length(
            WIDE_W'($signed(eval_solver_variance[inband_lane+LANE_W'(i)]))
        );
        msd_group_length[i] <= magnitude_length(
            WIDE_W'($signed(skew_solver_msd[inband_lane+LANE_W'(i)]))
        );
      end
    end
    if (group_valid) begin
      variance_length <= longest(variance_group_length, group_first ? '0 : variance_length);
      msd_length <= longest(msd_group_length, group_first ? '0 : msd_length);
    end
    if (ready && inband_step == STEP_W'(GROUPS + 1)) begin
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
  sol_tag_t mac_a_tag;
  logic signed [MAC_W-1:0] mac_a_value;
  logic mac_b_valid;
  sol_tag_t mac_b_tag;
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
  logic [LANE_W-3:0] lanes_group;
  logic [LANE_W-1:0] lanes_lane;  // first lane of the group
  logic [1:0][LANE_W-1:0] vector_slot;
  fold_t [1:0] variance_term;
  fold_t [1:0] msd_term;
  fold_t [1:0] b_term;
  fold_t [1:0] c_term;
  logic [SOL_STAT_W*4-1:0] b_load;
  logic [SOL_STAT_W*4-1:0] c_load;

  assign lanes_load  = running && step >= STEP_W'(LANES_LOAD_AT) && step < STEP_W'(LANES_FOLD_AT);
  assign lanes_group = (LANE_W - 2)'(step - STEP_W'(LANES_LOAD_AT));
  assign lanes_lane  = {lanes_group, 2'b00};

  always_comb begin
    for (int i = 0; i < 4; i++) begin
      b_load[SOL_STAT_W*i+:SOL_STAT_W] = SOL_STAT_W'(joint_b[lanes_lane+LANE_W'(i)] >>> stat_shift);
      c_load[SOL_STAT_W*i+:SOL_STAT_W] = SOL_STAT_W'(joint_c[lanes_lane+LANE_W'(i)] >>> stat_shift);
    end
  end

  bdl_loop_solver_vector u_variance (
      .clk        (clk),
      .load_valid (inband_load),
      .load_lane  (inband_lane),
      .load_value (variance_load),
      .fold_first (ready && inband_step == STEP_W'(INBAND_FOLD_AT)),
      .fold_second(ready && inband_step == STEP_W'(INBAND_FOLD_AT + 1)),
      .read_slot  (vector_slot),
      .read_value (variance_term)
  );

  bdl_loop_solver_vector u_msd (
      .clk        (clk),
      .load_valid (inband_load),
      .load_lane  (inband_lane),
      .load_value (msd_load),
      .fold_first (ready && inband_step == STEP_W'(INBAND_FOLD_AT)),
      .fold_second(ready && inband_step == STEP_W'(INBAND_FOLD_AT + 1)),
      .read_slot  (vector_slot),
      .read_value (msd_term)
  );

  bdl_loop_solver_vector u_b (
      .clk        (clk),
      .load_valid (lanes_load),
      .load_lane  (lanes_lane),
      .load_value (b_load),
      .fold_first (running && step == STEP_W'(LANES_FOLD_AT)),
      .fold_second(running && step == STEP_W'(LANES_FOLD_AT + 1)),
      .read_slot  (vector_slot),
      .read_value (b_term)
  );

  bdl_loop_solver_vector u_c (
      .clk        (clk),
      .load_valid (lanes_load),
      .load_lane  (lanes_lane),
      .load_value (c_load),
      .fold_first (running && step == STEP_W'(LANES_FOLD_AT)),
      .fold_second(running && step == STEP_W'(LANES_FOLD_AT + 1)),
      .read_slot  (vector_slot),
      .read_value (c_term)
  );

  // TRANSFORMS
  dft_t [OUTPUTS-1:0] b_out;
  dft_t [OUTPUTS-1:0] c_out;
  sign_t [OUTPUTS-1:0] variance_sign;
  sign_t [OUTPUTS-1:0] msd_sign;
  sign_t [OUTPUTS-1:0] gain_error_sign;
  sign_t [OUTPUTS-1:0] skew_error_sign;

  // PATTERN TESTS
  // A pattern is solved once the average is warm, every pattern is
  // conditioned and every band holds input, and when it is resolved and not
  // blind.
  logic [SOL_PATTERNS:1] unconditioned;
  logic [SOL_PATTERNS:1] unresolved;
  logic [SOL_PATTERNS:1] p2_positive;
  logic [SOL_PATTERNS:1] solved;

  always_comb begin
    for (int m = 1; m <= SOL_PATTERNS; m++) begin
      p2_positive[m] = !moment[4*(m-1)+3][SOL_MOMENT_W-1] && moment[4*(m-1)+3] != '0;
      solved[m] = run_loaded && run_averaged >= run_warm_up && unconditioned == '0 &&
          !band_empty && !unresolved[m] && !blind[m];
    end
  end

  // ENGINES
  bdl_loop_solver_engines #(
      .STEP_W         (STEP_W),
      .GRADIENT_AT    (GRADIENT_AT),
      .GRADIENT_LAG   (GRADIENT_LAG),
      .GRADIENT_CYCLES(GRADIENT_CYCLES),
      .TRANSFORM_AT   (TRANSFORM_AT),
      .TEST_AT        (TEST_AT),
      .PATTERN_AT     (PATTERN_AT),
      .PATTERN_CYCLES (PATTERN_CYCLES),
      .DFT_CYCLES     (DFT_CYCLES)
  ) u_engines (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .running      (running),
      .step         (step),
      .late_running (late_running),
      .late_step    (late_step),
      .solved       (solved),
      .hybrid       (run_hybrid),
      .count_word   (count_word),
      .alt_u_word   (alt_u_word),
      .b_word       (b_word),
      .alt_b_word   (alt_b_word),
      .c_word       (c_word),
      .alt_c_word   (alt_c_word),
      .moment       (moment),
      .sigma        (sigma),
      .b_out        (b_out),
      .c_out        (c_out),
      .vector_slot  (vector_slot),
      .variance_term(variance_term),
      .msd_term     (msd_term),
      .b_term       (b_term),
      .c_term       (c_term),
      .mac_a_valid  (mac_a_valid),
      .mac_a_tag    (mac_a_tag),
      .mac_a_value  (mac_a_value),
      .mac_b_valid  (mac_b_valid),
      .mac_b_tag    (mac_b_tag),
      .mac_b_value  (mac_b_value)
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

  // Pattern tests
  // det = P0 P2 + n with n = -(p1r^2 + p1i^2). Each test compares n with its
  // threshold less P0 P2, and the two halves of that difference are formed in
  // the two cycles between P0 P2 and n.
  typedef logic signed [BOUND_W-1:0] bound_t;
  typedef logic [BOUND_W-BOUND_HALF_W-1:0] bound_high_t;
  typedef logic [BOUND_HALF_W-1:0] bound_low_t;
  logic        [1:0] bound_positive;  // P2 of the pattern under test above zero
  bound_t      [1:0] bound;  // (P2 sigma) >>> resolution shift
  logic        [1:0] power_valid;
  logic        [1:0] power_positive;
  bound_high_t [1:0] power_high;
  bound_high_t [1:0] scaled_high;  // (P0 P2) >>> condition shift
  bound_low_t  [1:0] condition_low;
  logic        [1:0] condition_borrow;
  bound_low_t  [1:0] resolution_low;
  logic        [1:0] resolution_borrow;
  bound_t      [1:0] condition_limit;
  bound_t      [1:0] resolution_limit;

  function automatic logic bound_less(logic signed [BOUND_W-1:0] a, logic signed [BOUND_W-1:0] b);
    logic high_less;
    logic high_equal;
    high_less  = $signed(a[BOUND_W-1:BOUND_HALF_W]) < $signed(b[BOUND_W-1:BOUND_HALF_W]);
    high_equal = a[BOUND_W-1:BOUND_HALF_W] == b[BOUND_W-1:BOUND_HALF_W];
    return high_less || (high_equal && a[BOUND_HALF_W-1:0] < b[BOUND_HALF_W-1:0]);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_valid <= '0;
    end else begin
      power_valid <= {
        mac_b_valid && mac_b_tag.kind == TAG_POWER, mac_a_valid && mac_a_tag.kind == TAG_POWER
      };
    end
  end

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
      sol_tag_t tag;
      logic [3:0] pattern;
      bound_t value;
      bound_t scaled;
      valid = e == 0 ? mac_a_valid : mac_b_valid;
      tag = e == 0 ? mac_a_tag : mac_b_tag;
      pattern = tag.index[3:0];
      value = e == 0 ? mac_a_value[BOUND_W-1:0] : mac_b_value[BOUND_W-1:0];
      scaled = value >>> run_condition_shift[pattern];
      if (valid && tag.kind == TAG_BOUND) begin
        bound_positive[e] <= p2_positive[pattern];
        bound[e] <= value >>> run_resolution_shift[pattern];
      end
      if (valid && tag.kind == TAG_POWER) begin
        power_positive[e] <= !value[BOUND_W-1] && value != '0;
        power_high[e] <= value[BOUND_W-1:BOUND_HALF_W];
        scaled_high[e] <= scaled[BOUND_W-1:BOUND_HALF_W];
        {condition_borrow[e], condition_low[e]} <= {1'b0, scaled[BOUND_HALF_W-1:0]} -
            {1'b0, value[BOUND_HALF_W-1:0]};
        {resolution_borrow[e], resolution_low[e]} <= {1'b0, bound[e][BOUND_HALF_W-1:0]} -
            {1'b0, value[BOUND_HALF_W-1:0]};
      end
      if (power_valid[e]) begin
        condition_limit[e] <= {
          scaled_high[e] - power_high[e] - bound_high_t'(condition_borrow[e]), condition_low[e]
        };
        resolution_limit[e] <= {
          bound[e][BOUND_W-1:BOUND_HALF_W] - power_high[e] - bound_high_t'(resolution_borrow[e]),
          resolution_low[e]
        };
      end
      if (valid && tag.kind == TAG_CROSS) begin
        unconditioned[pattern] <= !power_positive[e] || bound_less(value, condition_limit[e]);
        unresolved[pattern] <= !bound_positive[e] || bound_less(value, resolution_limit[e]);
      end
    end
  end

  // SIGNS
  // A solved pattern takes the signs of e_G and e_T. In hybrid mode the
  // others take the in-band signs, skew only once the gain gear is near
  // final.
  sign_t [SOL_PATTERNS:1] gain_re;
  sign_t [SOL_PATTERNS:1] gain_im;
  sign_t [SOL_PATTERNS:1] skew_re;
  sign_t [SOL_PATTERNS:1] skew_im;
  logic gain_go;
  logic skew_go;
  logic signs_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      signs_ready <= 1'b0;
      loop_regs_fallback <= '0;
    end else begin
      signs_ready <= late_running && late_step == STEP_W'(SIGNS_AT);
      if (signs_ready && !run_cancel) loop_regs_fallback <= ~solved;
    end
  end

  always_ff @(posedge clk) begin
    if (late_running && late_step == STEP_W'(SIGNS_AT)) begin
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
      .clear                (clear),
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
