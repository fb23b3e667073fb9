// Instants, products, Nyquist sums and moments of a window, with the solver readout bank.
module bdl_stats_sol_sums
  import bdl_pkg::*;
  import bdl_solver_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic parts_sums_valid,
    input sol_window_t parts_sums_window,
    input logic [LANE_W-1:0] parts_sums_phase,
    input logic signed [1:0][SOL_U_W-1:0] parts_sums_u,
    input logic signed [1:0][LANES-1:0][SOL_UK_W-1:0] parts_sums_uk,
    input logic signed [1:0][LANES-1:0][SOL_VK_W-1:0] parts_sums_vk,
    input logic [WIN_LOG2_W-1:0] regs_stats_win_log2,
    input logic loop_stats_sol_rd_en,
    input logic [SOL_ADDR_W-1:0] loop_stats_sol_rd_addr,
    output logic [ACC_W-1:0] stats_loop_sol_rd_data,
    output logic stats_loop_sol_valid,
    output logic [1:0] stats_loop_sol_sat,
    output logic sol_swap,  // the bank takes a window this cycle
    output logic [1:0] sol_swap_sat,  // flags the bank takes
    output logic [LANES-1:0][ACC_W-1:0] sol_bank_b,
    output logic [LANES-1:0][ACC_W-1:0] sol_bank_c,
    output logic [GUARD_SUM_W-1:0] stats_loop_sol_b_sum  // signed sum of the bank's B_k
);

  localparam int INSTANTS_W = WIN_LOG2_MAX + 1;
  localparam int MOMENT_GROUP_W = 7;  // instant beats of sixteen moment groups
  localparam logic [3:0] MARGIN_LAST = 4'(SOL_MARGIN - 1);
  localparam int TAIL_BEATS = 128;  // N / 2 = 2^w - 128 for every w from 8

  // WINDOW
  // Instants start SOL_MARGIN beats after the first beat of a window and run
  // for 2^w - 128 beats, two a beat. An abort closes the window, and a window
  // that would start on the abort beat never opens.
  logic window_open;
  logic in_window_s0;
  logic start_s0;
  logic last_s0;
  logic instant_s0;
  logic [3:0] margin_left;
  logic [INSTANTS_W-1:0] instant_left;  // instant beats still to come
  logic [MOMENT_GROUP_W-1:0] instant_index;
  logic [WIN_LOG2_W-1:0] window_log2;

  assign in_window_s0 = parts_sums_valid && !parts_sums_window.win_abort &&
      (parts_sums_window.win_start || window_open);
  assign start_s0 = in_window_s0 && parts_sums_window.win_start;
  assign last_s0 = in_window_s0 && parts_sums_window.win_last;
  assign instant_s0 = in_window_s0 && !start_s0 && margin_left == '0 && instant_left != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_open <= 1'b0;
    end else if (parts_sums_valid) begin
      window_open <= in_window_s0 && !parts_sums_window.win_last;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      margin_left   <= '0;
      instant_left  <= '0;
      instant_index <= '0;
      window_log2   <= WIN_LOG2_W'(WIN_LOG2_MIN);
    end else if (start_s0) begin
      margin_left   <= MARGIN_LAST;
      instant_left  <= (INSTANTS_W'(1) << regs_stats_win_log2) - INSTANTS_W'(TAIL_BEATS);
      instant_index <= '0;
      window_log2   <= regs_stats_win_log2;
    end else if (in_window_s0) begin
      if (margin_left != '0) margin_left <= margin_left - 4'd1;
      if (instant_s0) begin
        instant_left  <= instant_left - INSTANTS_W'(1);
        instant_index <= instant_index + MOMENT_GROUP_W'(1);
      end
    end
  end

  // MOMENT INSTANTS
  // Instant i = 2 b + part of instant beat b is a moment instant when
  // (i >> 4) mod 16 = i mod 16, which is at most one part of a beat.
  logic [3:0] moment_group;
  logic moment_s0;
  logic moment_part_s0;
  logic negate_s0;

  assign moment_group = instant_index[MOMENT_GROUP_W-1:3];
  assign moment_s0 = instant_s0 && instant_index[2:0] == moment_group[3:1];
  assign moment_part_s0 = moment_group[0];
  assign negate_s0 = instant_index[0];

  // TERM CONTROLS
  logic [2:1] clear_pipe;
  logic [2:1] add_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_pipe <= '0;
      add_pipe   <= '0;
    end else begin
      clear_pipe <= {clear_pipe[1], start_s0};
      add_pipe   <= {add_pipe[1], instant_s0};
    end
  end

  // LANES
  logic [LANES-1:0][SOL_B_SUM_W-1:0] b_sum;
  logic [LANES-1:0] b_sat;
  logic [LANES-1:0] b_negative;
  logic [LANES-1:0][SOL_B_SUM_W-1:0] c_sum;
  logic [LANES-1:0] c_sat;
  logic [LANES-1:0] c_negative;
  logic [LANES-1:0][SOL_ALT_B_W-1:0] alt_b_sum;
  logic [LANES-1:0][SOL_ALT_C_W-1:0] alt_c_sum;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic signed [1:0][SOL_UK_W-1:0] lane_uk;
    logic signed [1:0][SOL_VK_W-1:0] lane_vk;

    assign lane_uk = {parts_sums_uk[1][lane], parts_sums_uk[0][lane]};
    assign lane_vk = {parts_sums_vk[1][lane], parts_sums_vk[0][lane]};

    bdl_stats_sol_lane u_lane (
        .clk        (clk),
        .rst_n      (rst_n),
        .instant_s0 (instant_s0),
        .negate_s0  (negate_s0),
        .parts_u_s0 (parts_sums_u),
        .parts_uk_s0(lane_uk),
        .parts_vk_s0(lane_vk),
        .clear_s2   (clear_pipe[2]),
        .add_s2     (add_pipe[2]),
        .b_sum      (b_sum[lane]),
        .b_sat      (b_sat[lane]),
        .b_negative (b_negative[lane]),
        .c_sum      (c_sum[lane]),
        .c_sat      (c_sat[lane]),
        .c_negative (c_negative[lane]),
        .alt_b_sum  (alt_b_sum[lane]),
        .alt_c_sum  (alt_c_sum[lane])
    );
  end

  // NYQUIST SUM OF U
  localparam int ALT_U_TERM_W = SOL_U_W + 2;

  logic signed [ALT_U_TERM_W-1:0] alt_u_pair_s0;
  logic signed [ALT_U_TERM_W-1:0] alt_u_term_s1;
  logic signed [ALT_U_TERM_W-1:0] alt_u_term_s2;
  logic [SOL_ALT_U_W-1:0] alt_u_sum;

  assign alt_u_pair_s0 = ALT_U_TERM_W'($signed(
      parts_sums_u[0]
  )) + ALT_U_TERM_W'($signed(
      parts_sums_u[1]
  ));

  always_ff @(posedge clk) begin
    if (instant_s0) alt_u_term_s1 <= negate_s0 ? -alt_u_pair_s0 : alt_u_pair_s0;
    if (add_pipe[1]) alt_u_term_s2 <= alt_u_term_s1;
  end

  // Never reaches its width, so it carries no flag
  /* verilator lint_off UNUSEDSIGNAL */
  logic alt_u_sat;
  logic alt_u_negative;
  /* verilator lint_on UNUSEDSIGNAL */

  bdl_stats_sol_acc #(
      .TERM_W  (ALT_U_TERM_W),
      .SUM_W   (SOL_ALT_U_W),
      .LOW_W   (SOL_SUM_LOW_W),
      .SATURATE(1'b0)
  ) u_alt_u (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear_pipe[2]),
      .add            (add_pipe[2]),
      .term           (alt_u_term_s2),
      .result         (alt_u_sum),
      .result_sat     (alt_u_sat),
      .result_negative(alt_u_negative)
  );

  // MOMENTS
  logic [SOL_PATTERNS-1:0][3:0][ACC_W-1:0] bank_moment;
  logic moment_sat;
  logic moment_sat_next;

  bdl_stats_sol_moment u_moment (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear_s0       (start_s0),
      .capture_s0     (moment_s0),
      .capture_part_s0(moment_part_s0),
      .parts_uk_s0    (parts_sums_uk),
      .parts_vk_s0    (parts_sums_vk),
      .copy_s0        (last_s0),
      .bank_moment    (bank_moment),
      .bank_sat       (moment_sat),
      .settled_sat    (moment_sat_next)
  );

  // BANK
  // The last instant is 119 beats before the last beat of a window, so every
  // sum is still by then and the bank takes them on the last beat.
  typedef struct packed {
    logic [SOL_B_SUM_W-1:0] b;
    logic b_sat;
    logic b_negative;
    logic [SOL_B_SUM_W-1:0] c;
    logic c_sat;
    logic c_negative;
    logic [SOL_ALT_B_W-1:0] alt_b;
    logic [SOL_ALT_C_W-1:0] alt_c;
  } lane_entry_t;

  logic bank_written;
  logic bank_valid;
  logic bank_sat;
  logic [WIN_LOG2_W-1:0] bank_log2;
  logic [SOL_ALT_U_W-1:0] bank_alt_u;
  lane_entry_t [LANES-1:0] bank_lane;

  assign sol_swap = last_s0;
  assign sol_swap_sat = {moment_sat_next, |{b_sat, c_sat}};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_written <= 1'b0;
      bank_valid   <= 1'b0;
      bank_sat     <= 1'b0;
    end else if (sol_swap) begin
      bank_written <= 1'b1;
      bank_valid   <= instant_left == '0;
      bank_sat     <= |{b_sat, c_sat};
    end
  end

  always_ff @(posedge clk) begin
    if (sol_swap) begin
      bank_log2  <= window_log2;
      bank_alt_u <= alt_u_sum;
      for (int lane = 0; lane < LANES; lane++) begin
        bank_lane[lane].b          <= b_sum[lane];
        bank_lane[lane].b_sat      <= b_sat[lane];
        bank_lane[lane].b_negative <= b_negative[lane];
        bank_lane[lane].c          <= c_sum[lane];
        bank_lane[lane].c_sat      <= c_sat[lane];
        bank_lane[lane].c_negative <= c_negative[lane];
        bank_lane[lane].alt_b      <= alt_b_sum[lane];
        bank_lane[lane].alt_c      <= alt_c_sum[lane];
      end
    end
  end

  assign stats_loop_sol_valid = bank_valid;
  assign stats_loop_sol_sat   = {moment_sat, bank_sat};

  // READ PORT
  // B and C are read in the model's units, 256 times the kept sums, and at
  // the bound once saturated.
  localparam logic [ACC_W-1:0] ACC_MAX = {1'b0, {(ACC_W - 1) {1'b1}}};
  localparam logic [ACC_W-1:0] ACC_MIN = {1'b1, {(ACC_W - 1) {1'b0}}};

  function automatic logic [ACC_W-1:0] product_word(logic [SOL_B_SUM_W-1:0] value, logic saturated,
                                                    logic negative);
    if (saturated) return negative ? ACC_MIN : ACC_MAX;
    return {value, SOL_LANE_DROP'(0)};
  endfunction

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      sol_bank_b[lane] = bank_written ?
          product_word(bank_lane[lane].b, bank_lane[lane].b_sat, bank_lane[lane].b_negative) : '0;
      sol_bank_c[lane] = bank_written ?
          product_word(bank_lane[lane].c, bank_lane[lane].c_sat, bank_lane[lane].c_negative) : '0;
    end
  end

  function automatic logic [ACC_W-1:0] read_word(logic [SOL_ADDR_W-1:0] address);
    logic [LANE_W-1:0] lane;
    lane = address[LANE_W-1:0];
    if (address < SOL_ADDR_W'(SOL_ADDR_C)) return sol_bank_b[lane];
    if (address < SOL_ADDR_W'(SOL_ADDR_ALT_B)) return sol_bank_c[lane];
    if (address < SOL_ADDR_W'(SOL_ADDR_ALT_C)) begin
      return ACC_W'($signed({bank_lane[lane].alt_b, SOL_LANE_DROP'(0)}));
    end
    if (address < SOL_ADDR_W'(SOL_ADDR_ALT_U)) begin
      return ACC_W'($signed({bank_lane[lane].alt_c, SOL_LANE_DROP'(0)}));
    end
    if (address == SOL_ADDR_W'(SOL_ADDR_ALT_U)) return ACC_W'($signed(bank_alt_u));
    if (address == SOL_ADDR_W'(SOL_ADDR_COUNT)) begin
      return (ACC_W'(2) << bank_log2) - ACC_W'(2 * TAIL_BEATS);
    end
    if (address >= SOL_ADDR_W'(SOL_ADDR_MOMENT) && address < SOL_ADDR_W'(SOL_ADDRS)) begin
      return bank_moment[3'((address-SOL_ADDR_W'(SOL_ADDR_MOMENT))>>2)][address[1:0]];
    end
    return '0;
  endfunction

  always_ff @(posedge clk) begin
    if (loop_stats_sol_rd_en) begin
      stats_loop_sol_rd_data <= bank_written ? read_word(loop_stats_sol_rd_addr) : '0;
    end
  end

  // GUARD BAND SUM
  // The tree runs on the live B sums, which are still for the last 119 beats
  // of a window, so the total of the bank is ready when the bank takes the
  // window. The output keeps loading for the depth of the tree after the
  // copy, which corrects the total of a window that closed early.
  localparam int GUARD_LOW_W = 28;
  localparam int GUARD_NODE_W = GUARD_SUM_W - GUARD_LOW_W;
  localparam int GUARD_DEPTH = LANE_W + 2;  // leaves, four levels and the carry stage
  localparam int SETTLE_W = 3;

  logic [SETTLE_W-1:0] settle_left;
  logic guard_run;
  logic guard_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_left <= '0;
    end else if (sol_swap) begin
      settle_left <= SETTLE_W'(GUARD_DEPTH);
    end else if (settle_left != '0) begin
      settle_left <= settle_left - SETTLE_W'(1);
    end
  end

  assign guard_run  = window_open || settle_left != '0;
  assign guard_load = sol_swap || settle_left != '0;

  // Node n adds nodes 2n and 2n + 1, and the leaves 16 to 31 hold the lanes.
  // Each 60-bit sum is kept as a 28-bit low part and a signed high part, and
  // the low carries are added to the high part after the root.
  logic [2*LANES-1:1][GUARD_NODE_W-1:0] low_node;
  logic [2*LANES-1:1][GUARD_NODE_W-1:0] high_node;
  logic [GUARD_SUM_W-1:0] guard_total;

  logic [LANES-1:0][ACC_W-1:0] live_b;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      live_b[lane] = product_word(b_sum[lane], b_sat[lane], b_negative[lane]);
    end
  end

  always_ff @(posedge clk) begin
    if (guard_run) begin
      for (int lane = 0; lane < LANES; lane++) begin
        low_node[LANES+lane]  <= GUARD_NODE_W'(live_b[lane][GUARD_LOW_W-1:0]);
        high_node[LANES+lane] <= GUARD_NODE_W'($signed(live_b[lane][ACC_W-1:GUARD_LOW_W]));
      end
      for (int node = 1; node < LANES; node++) begin
        low_node[node]  <= low_node[2*node] + low_node[2*node+1];
        high_node[node] <= high_node[2*node] + high_node[2*node+1];
      end
      guard_total <= {
        high_node[1] + GUARD_NODE_W'(low_node[1][GUARD_NODE_W-1:GUARD_LOW_W]),
        low_node[1][GUARD_LOW_W-1:0]
      };
    end
  end

  always_ff @(posedge clk) begin
    if (guard_load) stats_loop_sol_b_sum <= guard_total;
  end

  // The instant count gives the phase, and the checker compares it with the
  // one from the parts engine.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LANE_W-1:0] unused_phase;
  assign unused_phase = parts_sums_phase;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
