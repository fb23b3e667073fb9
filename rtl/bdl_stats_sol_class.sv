// Lane part of G from the taps of one residue class, as a signed-digit carry-save tree.
module bdl_stats_sol_class
  import bdl_pkg::*;
  import bdl_solver_pkg::*;
  import bdl_solver_taps_pkg::*;
#(
    parameter int RESIDUE   = 0,   // taps t with t mod 16 = RESIDUE
    parameter int TAPS      = 13,
    parameter int OPERAND_W = 15,
    parameter int SUM_W     = 22
) (
    input  logic                                             clk,
    input  logic                                             tree_en,
    input  logic                                             part_en,
    // Low operand bits that no rounded term reaches are left unread.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [           TAPS-1:0][OPERAND_W-1:0] operand,  // sample under each tap
    /* verilator lint_on UNUSEDSIGNAL */
    output logic signed [SUM_W-SOL_GUARD-1:0]                part
);

  localparam int DIGITS = 8;  // signed digits of a tap, at most
  localparam int MAX_HEIGHT = 96;  // bits of a column before the reduction
  localparam int MAX_LEVELS = 12;
  localparam int DESC_W = 16;

  // Kinds of term bit
  localparam int KIND_BIT = 0;
  localparam int KIND_INVERTED = 1;
  localparam int KIND_ROUND_UP = 2;  // rounding carry of a positive term
  localparam int KIND_ROUND_DOWN = 3;  // rounding carry of a negative term
  localparam int KIND_ONE = 4;

  typedef struct packed {
    logic [7:0] count;
    logic [MAX_HEIGHT-1:0][DESC_W-1:0] bits;
  } column_t;

  typedef struct packed {
    logic [7:0] levels;
    logic [MAX_LEVELS:0][SUM_W-1:0][7:0] height;
    logic [MAX_LEVELS-1:0][SUM_W-1:0][7:0] full;
    logic [MAX_LEVELS-1:0][SUM_W-1:0][7:0] half;
  } plan_t;

  // SIGNED DIGITS
  // A digit is +-(1 + position), lowest first, and 0 past the last one.
  typedef logic signed [TAPS-1:0][DIGITS-1:0][7:0] digit_table_t;

  function automatic digit_table_t digit_table();
    digit_table_t table_out;
    int rest;
    int count;
    table_out = '0;
    for (int tap = 0; tap < TAPS; tap++) begin
      rest  = int'(SOL_G_TAP[RESIDUE+LANES*tap]);
      count = 0;
      for (int position = 0; position < 32; position++) begin
        if (rest[0]) begin
          table_out[tap][count] = 8'(rest[1] ? -(position + 1) : position + 1);
          rest = rest[1] ? rest + 1 : rest - 1;
          count++;
        end
        rest = rest >>> 1;
      end
    end
    return table_out;
  endfunction

  localparam digit_table_t DIGIT = digit_table();

  function automatic int tap_digit(int tap, int index);
    return int'($signed(DIGIT[tap][index]));
  endfunction

  // Column of operand bit 0, negative when the term is rounded
  function automatic int digit_shift(int digit);
    return (digit < 0 ? -digit : digit) - 1 - SOL_TERM_SHIFT;
  endfunction

  // TERMS
  // A term is (+-x 2^position + 32) >>> 6. The operand bits sit at column
  // position - 6 with their sign bit inverted, the rounding carry of a term
  // below column 0 is one more bit, and every constant part of the terms
  // (sign bits, negation, the lane-part rounding) is gathered in one word.
  function automatic logic [SUM_W-1:0] tree_constant();
    longint constant;
    int digit;
    int shift;
    constant = longint'(1) << (SOL_GUARD - 1);
    for (int tap = 0; tap < TAPS; tap++) begin
      for (int index = 0; index < DIGITS; index++) begin
        digit = tap_digit(tap, index);
        shift = digit_shift(digit);
        if (digit != 0) begin
          constant -= longint'(1) << (OPERAND_W - 1 + shift);
          if (digit < 0 && shift >= 0) constant += longint'(1) << shift;
          if (digit < 0 && shift == -1) constant += 1;
        end
      end
    end
    return constant[SUM_W-1:0];
  endfunction

  localparam logic [SUM_W-1:0] TREE_CONSTANT = tree_constant();

  function automatic logic [DESC_W-1:0] describe(int kind, int tap, int index);
    return DESC_W'(kind * 1024 + tap * 32 + index);
  endfunction

  function automatic column_t column_scan(int column);
    column_t scan;
    int digit;
    int shift;
    int operand_bit;
    int kind;
    scan = '0;
    for (int tap = 0; tap < TAPS; tap++) begin
      for (int index = 0; index < DIGITS; index++) begin
        digit = tap_digit(tap, index);
        shift = digit_shift(digit);
        operand_bit = column - shift;
        if (digit != 0 && operand_bit >= 0 && operand_bit < OPERAND_W &&
            int'(scan.count) < MAX_HEIGHT) begin
          kind = ((digit < 0) != (operand_bit == OPERAND_W - 1)) ? KIND_INVERTED : KIND_BIT;
          scan.bits[scan.count] = describe(kind, tap, operand_bit);
          scan.count++;
        end
        if (digit != 0 && column == 0 && shift < 0 && (digit > 0 || shift < -1) &&
            int'(scan.count) < MAX_HEIGHT) begin
          kind = digit > 0 ? KIND_ROUND_UP : KIND_ROUND_DOWN;
          scan.bits[scan.count] = describe(kind, tap, -shift);
          scan.count++;
        end
      end
    end
    if (TREE_CONSTANT[column] && int'(scan.count) < MAX_HEIGHT) begin
      scan.bits[scan.count] = describe(KIND_ONE, 0, 0);
      scan.count++;
    end
    return scan;
  endfunction

  // REDUCTION PLAN
  // Dadda reduction: level by level each column is brought down to the next
  // height of 2, 3, 4, 6, 9, 13, ... with full adders and at most one half
  // adder. Its carries land in the next column of the following level.
  function automatic int dadda_height(int step);
    int height;
    height = 2;
    for (int count = 0; count < step; count++) height = height * 3 / 2;
    return height;
  endfunction

  function automatic plan_t reduction_plan();
    plan_t plan;
    int tallest;
    int target;
    int carry;
    int excess;
    int height;
    plan = '0;
    tallest = 0;
    for (int column = 0; column < SUM_W; column++) begin
      plan.height[0][column] = column_scan(column).count;
      if (int'(plan.height[0][column]) > tallest) tallest = int'(plan.height[0][column]);
    end
    while (dadda_height(int'(plan.levels)) < tallest) plan.levels++;

    for (int level = 0; level < int'(plan.levels); level++) begin
      target = dadda_height(int'(plan.levels) - 1 - level);
      carry  = 0;
      for (int column = 0; column < SUM_W; column++) begin
        height = int'(plan.height[level][column]);
        excess = height + carry - target;
        if (excess > 0) begin
          plan.full[level][column] = 8'(excess / 2);
          plan.half[level][column] = 8'(excess % 2);
        end
        plan.height[level+1][column] = 8'(height + carry - (excess > 0 ? excess : 0));
        carry = excess > 0 ? excess / 2 + excess % 2 : 0;
      end
    end
    return plan;
  endfunction

  localparam plan_t PLAN = reduction_plan();
  localparam int LEVELS = int'(PLAN.levels);

  // Position of each column's first bit in the flat vector of a level, and
  // where a column's carries land in the next column of the next level
  typedef logic [MAX_LEVELS:0][SUM_W:0][15:0] offset_table_t;

  function automatic offset_table_t offset_table(bit carries);
    offset_table_t offsets;
    offsets = '0;
    for (int level = 0; level <= LEVELS; level++) begin
      for (int column = 0; column < SUM_W; column++) begin
        offsets[level][column+1] = offsets[level][column] + 16'(PLAN.height[level][column]);
      end
    end
    if (carries) begin
      for (int level = 0; level < LEVELS; level++) begin
        for (int column = 0; column + 1 < SUM_W; column++) begin
          offsets[level][column] = offsets[level+1][column+1] +
              16'(PLAN.height[level][column+1]) - 16'(2 * PLAN.full[level][column+1]) -
              16'(PLAN.half[level][column+1]);
        end
      end
    end
    return offsets;
  endfunction

  localparam offset_table_t OFFSET = offset_table(1'b0);
  localparam offset_table_t CARRY_OFFSET = offset_table(1'b1);

  function automatic int column_offset(int level, int column);
    return int'(OFFSET[level][column]);
  endfunction

  function automatic int level_bits(int level);
    return int'(OFFSET[level][SUM_W]);
  endfunction

  function automatic bit plan_fits();
    bit fits;
    fits = LEVELS <= MAX_LEVELS;
    for (int column = 0; column < SUM_W; column++) begin
      fits &= int'(PLAN.height[0][column]) < MAX_HEIGHT;
      fits &= PLAN.height[LEVELS][column] <= 2;
      for (int level = 0; level < LEVELS; level++) begin
        fits &= 3 * PLAN.full[level][column] + 2 * PLAN.half[level][column] <=
            PLAN.height[level][column];
      end
    end
    return fits;
  endfunction

  if (!plan_fits()) begin : g_plan_check
    $error("bdl_stats_sol_class: tree of residue %0d does not fit its bounds", RESIDUE);
  end

  // TERM BITS
  logic [level_bits(0)-1:0] term_bit;

  for (genvar column = 0; column < SUM_W; column++) begin : g_term
    localparam column_t SCAN = column_scan(column);
    localparam int BASE = column_offset(0, column);

    for (genvar index = 0; index < int'(SCAN.count); index++) begin : g_bit
      localparam int KIND = int'(SCAN.bits[index][DESC_W-1:10]);
      localparam int TAP = int'(SCAN.bits[index][9:5]);
      localparam int BIT = int'(SCAN.bits[index][4:0]);

      if (KIND == KIND_BIT) begin : g_plain
        assign term_bit[BASE+index] = operand[TAP][BIT];
      end else if (KIND == KIND_INVERTED) begin : g_inverted
        assign term_bit[BASE+index] = ~operand[TAP][BIT];
      end else if (KIND == KIND_ROUND_UP) begin : g_round_up
        assign term_bit[BASE+index] = operand[TAP][BIT-1];
      end else if (KIND == KIND_ROUND_DOWN) begin : g_round_down
        assign term_bit[BASE+index] = ~(operand[TAP][BIT-1] & (|operand[TAP][BIT-2:0]));
      end else begin : g_one
        assign term_bit[BASE+index] = 1'b1;
      end
    end
  end

  // CARRY-SAVE LEVELS
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    logic [  level_bits(level)-1:0] bits_in;
    logic [level_bits(level+1)-1:0] bits_out;

    if (level == 0) begin : g_first
      assign bits_in = term_bit;
    end else begin : g_next
      assign bits_in = g_level[level-1].bits_out;
    end

    for (genvar column = 0; column < SUM_W; column++) begin : g_column
      localparam int HEIGHT = int'(PLAN.height[level][column]);
      localparam int FULL = int'(PLAN.full[level][column]);
      localparam int HALF = int'(PLAN.half[level][column]);
      localparam int PASS = HEIGHT - 3 * FULL - 2 * HALF;
      localparam int IN = column_offset(level, column);
      localparam int OUT = column_offset(level + 1, column);
      localparam int CARRY = int'(CARRY_OFFSET[level][column]);

      // The first, second and third inputs of the full adders are three
      // runs of FULL bits, the half adder's two bits follow them.
      if (FULL > 0) begin : g_full
        logic [FULL-1:0] first;
        logic [FULL-1:0] second;
        logic [FULL-1:0] third;
        assign first = bits_in[IN+:FULL];
        assign second = bits_in[IN+FULL+:FULL];
        assign third = bits_in[IN+2*FULL+:FULL];
        assign bits_out[OUT+:FULL] = first ^ second ^ third;
        if (column + 1 < SUM_W) begin : g_carry
          assign bits_out[CARRY+:FULL] = (first & second) | (third & (first | second));
        end
      end

      if (HALF > 0) begin : g_half
        logic [1:0] pair;
        assign pair = bits_in[IN+3*FULL+:2];
        assign bits_out[OUT+FULL] = ^pair;
        if (column + 1 < SUM_W) begin : g_carry
          assign bits_out[CARRY+FULL] = &pair;
        end
      end

      if (PASS > 0) begin : g_pass
        assign bits_out[OUT+FULL+HALF+:PASS] = bits_in[IN+3*FULL+2*HALF+:PASS];
      end
    end
  end

  // SUM AND CARRY ROWS
  logic [level_bits(LEVELS)-1:0] final_bit;
  logic [SUM_W-1:0] sum_row;
  logic [SUM_W-1:0] carry_row;

  if (LEVELS == 0) begin : g_no_levels
    assign final_bit = term_bit;
  end else begin : g_levels
    assign final_bit = g_level[LEVELS-1].bits_out;
  end

  for (genvar column = 0; column < SUM_W; column++) begin : g_row
    localparam int HEIGHT = int'(PLAN.height[LEVELS][column]);
    localparam int BASE = column_offset(LEVELS, column);
    if (HEIGHT > 0) begin : g_sum
      assign sum_row[column] = final_bit[BASE];
    end else begin : g_no_sum
      assign sum_row[column] = 1'b0;
    end
    if (HEIGHT > 1) begin : g_carry
      assign carry_row[column] = final_bit[BASE+1];
    end else begin : g_no_carry
      assign carry_row[column] = 1'b0;
    end
  end

  // PIPELINE
  logic [SUM_W-1:0] sum_row_q;
  logic [SUM_W-1:0] carry_row_q;
  // The guard bits of the total are rounded off.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SUM_W-1:0] total;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (tree_en) begin
      sum_row_q   <= sum_row;
      carry_row_q <= carry_row;
    end
  end

  assign total = sum_row_q + carry_row_q;

  always_ff @(posedge clk) begin
    if (part_en) part <= total[SUM_W-1:SOL_GUARD];
  end

endmodule
