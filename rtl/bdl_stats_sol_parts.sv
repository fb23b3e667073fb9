// Lane parts of u = G y and v = G d at the two instants of every beat.
module bdl_stats_sol_parts
  import bdl_pkg::*;
  import bdl_solver_pkg::*;
  import bdl_solver_taps_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic front_parts_valid,
    input sample_t [LANES-1:0] front_parts_y,
    input deriv_t [LANES-1:0] front_parts_d,
    input sol_window_t front_parts_window,
    output logic parts_sums_valid,
    output sol_window_t parts_sums_window,
    output logic [LANE_W-1:0] parts_sums_phase,  // lane of part 0
    output logic signed [1:0][SOL_U_W-1:0] parts_sums_u,
    output logic signed [1:0][LANES-1:0][SOL_UK_W-1:0] parts_sums_uk,
    output logic signed [1:0][LANES-1:0][SOL_VK_W-1:0] parts_sums_vk
);

  localparam int Y_W = SAMPLE_W - SOL_OPERAND_DROP + 1;  // y' reaches +2^13
  localparam int D_W = DERIV_W - SOL_OPERAND_DROP + 1;
  localparam int SPAN = SOL_TAPS + LANES / 2;  // samples j - 96 to j + 104
  localparam int LEAD = (SOL_HALF + LANES - 1) / LANES;  // newest beat read, after the evaluated one
  localparam int ARRIVAL_BASE = SOL_HALF + (LEAD - 1) * LANES;
  localparam int HIGH_STAGE = LANES / 2;  // history stage of the high instant's first tap
  localparam int LANE_DROP_W = SOL_LANE_DROP;

  // WIDTHS OF THE CLASS SUMS
  // Bound of a class sum with |y'| up to 2^(OPERAND_W - 2), the largest
  // class taken for all sixteen so that one rotation serves them.
  function automatic int sum_width(int operand_w);
    longint worst;
    longint bound;
    int rest;
    int position;
    int shift;
    worst = 0;
    for (int residue = 0; residue < LANES; residue++) begin
      bound = longint'(1) << (SOL_GUARD - 1);
      for (int tap = residue; tap < SOL_TAPS; tap += LANES) begin
        rest = int'(SOL_G_TAP[tap]);
        for (position = 0; position < 32; position++) begin
          if (rest[0]) begin
            shift = position - SOL_TERM_SHIFT;
            bound += longint'(1) << (operand_w - 2 + shift);
            if (shift < 0) bound += 1;
            rest = rest[1] ? rest + 1 : rest - 1;
          end
          rest = rest >>> 1;
        end
      end
      if (bound > worst) worst = bound;
    end
    return $clog2(worst + 1) + 1;
  endfunction

  localparam int SUM_Y_W = sum_width(Y_W);
  localparam int SUM_D_W = sum_width(D_W);
  localparam int PART_Y_W = SUM_Y_W - SOL_GUARD;
  localparam int PART_D_W = SUM_D_W - SOL_GUARD;

  typedef struct packed {
    logic              valid;
    sol_window_t       window;
    logic [LANE_W-1:0] phase;
  } parts_ctrl_t;

  // OPERANDS
  // y' = (y + 2) >>> 2 and d' likewise. The rounding functions here and
  // below leave the bits they drop unread.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [Y_W-1:0] round_y(sample_t value);
    logic signed [SAMPLE_W:0] sum;
    sum = $signed({value[SAMPLE_W-1], value}) + (SAMPLE_W + 1)'(1 << (SOL_OPERAND_DROP - 1));
    return sum[SAMPLE_W:SOL_OPERAND_DROP];
  endfunction

  function automatic logic [D_W-1:0] round_d(deriv_t value);
    logic signed [DERIV_W:0] sum;
    sum = $signed({value[DERIV_W-1], value}) + (DERIV_W + 1)'(1 << (SOL_OPERAND_DROP - 1));
    return sum[DERIV_W:SOL_OPERAND_DROP];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [Y_W-1:0] arrival_y[2*LANES];
  logic [D_W-1:0] arrival_d[2*LANES];

  always_ff @(posedge clk) begin
    if (front_parts_valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        arrival_y[lane] <= arrival_y[LANES+lane];
        arrival_d[lane] <= arrival_d[LANES+lane];
        arrival_y[LANES+lane] <= round_y(front_parts_y[lane]);
        arrival_d[LANES+lane] <= round_d(front_parts_d[lane]);
      end
    end
  end

  // WINDOW LINE
  // Entry 0 belongs to the newest arrival, entry LEAD to the beat evaluated next.
  logic                 arrived;
  logic        [LEAD:0] line_valid;
  sol_window_t [LEAD:0] line_window;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrived     <= 1'b0;
      line_valid  <= '0;
      line_window <= '0;
    end else begin
      arrived <= front_parts_valid;
      if (front_parts_valid) begin
        line_valid  <= {line_valid[LEAD-1:0], 1'b1};
        line_window <= {line_window[LEAD-1:0], front_parts_window};
      end
    end
  end

  // PHASE AND ALIGNMENT
  // The history follows the phase while its offset matches the low lane of
  // the phase. After a window start has moved the phase, the history holds
  // its offset for up to seven beats until the phase comes round to it,
  // which is done before the first instant nine beats in.
  parts_ctrl_t       eval_ctrl;
  logic        [2:0] offset;
  logic        [2:0] offset_next;
  logic              in_step;

  assign in_step = offset == eval_ctrl.phase[2:0];
  assign offset_next = in_step ? offset + 3'd1 : offset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eval_ctrl <= '0;
      offset    <= '0;
    end else begin
      eval_ctrl.valid <= arrived && line_valid[LEAD];
      if (arrived) begin
        eval_ctrl.window <= line_window[LEAD];
        eval_ctrl.phase  <= line_window[LEAD].win_start ? LANE_W'(LANES - SOL_MARGIN) :
            eval_ctrl.phase + 1'b1;
        offset <= offset_next;
      end
    end
  end

  // HISTORY
  logic [Y_W-1:0] history_y[SPAN];
  logic [D_W-1:0] history_d[SPAN];

  bdl_stats_sol_history #(
      .WIDTH       (Y_W),
      .SPAN        (SPAN),
      .ARRIVAL_BASE(ARRIVAL_BASE)
  ) u_history_y (
      .clk         (clk),
      .load        (arrived),
      .advance_step(in_step && offset != 3'd7),
      .advance_wrap(in_step && offset == 3'd7),
      .offset      (offset_next),
      .arrival     (arrival_y),
      .history     (history_y)
  );

  bdl_stats_sol_history #(
      .WIDTH       (D_W),
      .SPAN        (SPAN),
      .ARRIVAL_BASE(ARRIVAL_BASE)
  ) u_history_d (
      .clk         (clk),
      .load        (arrived),
      .advance_step(in_step && offset != 3'd7),
      .advance_wrap(in_step && offset == 3'd7),
      .offset      (offset_next),
      .arrival     (arrival_d),
      .history     (history_d)
  );

  // CONTROL PIPELINE
  parts_ctrl_t tree_ctrl;
  parts_ctrl_t part_ctrl;
  parts_ctrl_t drop_ctrl;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_ctrl <= '0;
      part_ctrl <= '0;
      drop_ctrl <= '0;
    end else begin
      tree_ctrl <= eval_ctrl;
      part_ctrl <= tree_ctrl;
      drop_ctrl <= part_ctrl;
    end
  end

  // CLASS SUMS
  // Instant 0 is the low one at lane offset, instant 1 eight lanes later.
  // Class r holds the taps t = r mod 16, which fall on lane (r + lane of
  // the instant) mod 16.
  logic [PART_Y_W-1:0] class_u[2][LANES];
  logic [PART_D_W-1:0] class_v[2][LANES];

  for (genvar instant = 0; instant < 2; instant++) begin : g_instant
    for (genvar residue = 0; residue < LANES; residue++) begin : g_class
      localparam int TAPS = (SOL_TAPS - 1 - residue) / LANES + 1;
      logic [Y_W-1:0] operand_y[TAPS];
      logic [D_W-1:0] operand_d[TAPS];

      for (genvar tap = 0; tap < TAPS; tap++) begin : g_tap
        assign operand_y[tap] = history_y[instant*HIGH_STAGE+residue+LANES*tap];
        assign operand_d[tap] = history_d[instant*HIGH_STAGE+residue+LANES*tap];
      end

      bdl_stats_sol_class #(
          .RESIDUE  (residue),
          .TAPS     (TAPS),
          .OPERAND_W(Y_W),
          .SUM_W    (SUM_Y_W)
      ) u_class_y (
          .clk    (clk),
          .tree_en(eval_ctrl.valid),
          .part_en(tree_ctrl.valid),
          .operand(operand_y),
          .part   (class_u[instant][residue])
      );

      bdl_stats_sol_class #(
          .RESIDUE  (residue),
          .TAPS     (TAPS),
          .OPERAND_W(D_W),
          .SUM_W    (SUM_D_W)
      ) u_class_d (
          .clk    (clk),
          .tree_en(eval_ctrl.valid),
          .part_en(tree_ctrl.valid),
          .operand(operand_d),
          .part   (class_v[instant][residue])
      );
    end
  end

  // LANE DROP AND SUM OF U
  logic [1:0][LANES-1:0][SOL_UK_W-1:0] drop_u;
  logic [1:0][LANES-1:0][SOL_VK_W-1:0] drop_v;
  logic [SOL_U_W-1:0] total_rows[2][2];

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SOL_UK_W-1:0] lane_drop_u(logic [PART_Y_W-1:0] value);
    logic [PART_Y_W-1:0] sum;
    sum = value + PART_Y_W'(1 << (LANE_DROP_W - 1));
    return sum[LANE_DROP_W+:SOL_UK_W];
  endfunction

  function automatic logic [SOL_VK_W-1:0] lane_drop_v(logic [PART_D_W-1:0] value);
    logic [PART_D_W-1:0] sum;
    sum = value + PART_D_W'(1 << (LANE_DROP_W - 1));
    return sum[LANE_DROP_W+:SOL_VK_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar instant = 0; instant < 2; instant++) begin : g_total
    logic [SOL_U_W-1:0] rows[LANES];

    for (genvar residue = 0; residue < LANES; residue++) begin : g_row
      assign rows[residue] = SOL_U_W'($signed(class_u[instant][residue]));
    end

    bdl_stats_sol_csa #(
        .WIDTH(SOL_U_W),
        .ROWS (LANES)
    ) u_total (
        .rows    (rows),
        .sum_rows(total_rows[instant])
    );
  end

  logic [SOL_U_W-1:0] total_rows_q[2][2];

  always_ff @(posedge clk) begin
    if (part_ctrl.valid) begin
      total_rows_q <= total_rows;
      for (int instant = 0; instant < 2; instant++) begin
        for (int residue = 0; residue < LANES; residue++) begin
          drop_u[instant][residue] <= lane_drop_u(class_u[instant][residue]);
          drop_v[instant][residue] <= lane_drop_v(class_v[instant][residue]);
        end
      end
    end
  end

  // LANE ORDER
  // Class r of an instant at lane q lands on lane (r + q) mod 16. Both
  // instants turn by the low lane, the high one by eight lanes more, and
  // part 0 is the high instant when the phase is eight or more.
  function automatic logic [LANES-1:0][SOL_VK_W-1:0] rotate(logic [LANES-1:0][SOL_VK_W-1:0] value,
                                                            logic [2:0] amount);
    logic [  LANES-1:0][SOL_VK_W-1:0] turned;
    logic [2*LANES-1:0][SOL_VK_W-1:0] doubled;
    turned = value;
    for (int step = 0; step < 3; step++) begin
      doubled = {turned, turned};
      if (amount[step]) turned = doubled[LANES-(1<<step)+:LANES];
    end
    return turned;
  endfunction

  function automatic logic [LANES-1:0][SOL_VK_W-1:0] widen_u(logic [LANES-1:0][SOL_UK_W-1:0] value);
    logic [LANES-1:0][SOL_VK_W-1:0] wide;
    for (int lane = 0; lane < LANES; lane++) wide[lane] = SOL_VK_W'($signed(value[lane]));
    return wide;
  endfunction

  logic [1:0][LANES-1:0][SOL_VK_W-1:0] lane_u;
  logic [1:0][LANES-1:0][SOL_VK_W-1:0] lane_v;
  logic [1:0][LANES-1:0][SOL_VK_W-1:0] turned_u;
  logic [1:0][LANES-1:0][SOL_VK_W-1:0] turned_v;
  logic [1:0][SOL_U_W-1:0] total;
  logic high_first;

  assign high_first = drop_ctrl.phase[LANE_W-1];

  for (genvar instant = 0; instant < 2; instant++) begin : g_turn
    assign turned_u[instant] = rotate(widen_u(drop_u[instant]), drop_ctrl.phase[2:0]);
    assign turned_v[instant] = rotate(drop_v[instant], drop_ctrl.phase[2:0]);
    assign total[instant] = total_rows_q[instant][0] + total_rows_q[instant][1];
  end

  assign lane_u[0] = turned_u[0];
  assign lane_v[0] = turned_v[0];
  assign lane_u[1] = {turned_u[1][LANES/2-1:0], turned_u[1][LANES-1:LANES/2]};
  assign lane_v[1] = {turned_v[1][LANES/2-1:0], turned_v[1][LANES-1:LANES/2]};

  // OUTPUTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parts_sums_valid  <= 1'b0;
      parts_sums_window <= '0;
      parts_sums_phase  <= '0;
    end else begin
      parts_sums_valid <= drop_ctrl.valid;
      if (drop_ctrl.valid) begin
        parts_sums_window <= drop_ctrl.window;
        parts_sums_phase  <= drop_ctrl.phase;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (drop_ctrl.valid) begin
      for (int part = 0; part < 2; part++) begin
        parts_sums_u[part] <= total[part^int'(high_first)];
        for (int lane = 0; lane < LANES; lane++) begin
          parts_sums_uk[part][lane] <= lane_u[part^int'(high_first)][lane][SOL_UK_W-1:0];
          parts_sums_vk[part][lane] <= lane_v[part^int'(high_first)][lane];
        end
      end
    end
  end

endmodule
