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
    input  logic                              clk,
    input  logic                              tree_en,
    input  logic                              part_en,
    // Low operand bits that no rounded term reaches are left unread.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [      OPERAND_W-1:0] operand[TAPS],  // sample under each tap
    /* verilator lint_on UNUSEDSIGNAL */
    output logic signed [SUM_W-SOL_GUARD-1:0] part
);

  localparam int DIGITS = 8;  // signed digits of a tap, at most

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

  // A rounded term carries one bit, but a negative one rounded by one bit
  // always carries 1, which goes into the constant row.
  function automatic bit has_carry(int digit);
    return digit != 0 && digit_shift(digit) < 0 && (digit > 0 || digit_shift(digit) < -1);
  endfunction

  // ROW ORDER
  // A slot is tap * DIGITS + index. Terms are ordered by their shift so that
  // rows of like alignment meet in the tree, and the rounding carries follow.
  localparam int SLOTS = TAPS * DIGITS;

  function automatic int slot_digit(int slot);
    return tap_digit(slot / DIGITS, slot % DIGITS);
  endfunction

  function automatic int word_rank(int slot);
    int shift;
    int other_shift;
    int count;
    shift = digit_shift(slot_digit(slot));
    count = 0;
    for (int other = 0; other < SLOTS; other++) begin
      other_shift = digit_shift(slot_digit(other));
      if (slot_digit(other) != 0 && (other_shift < shift || (other_shift == shift && other < slot)))
        count++;
    end
    return count;
  endfunction

  function automatic int carry_rank(int slot);
    int count;
    count = 0;
    for (int other = 0; other < slot; other++) begin
      if (has_carry(slot_digit(other))) count++;
    end
    return count;
  endfunction

  function automatic int row_count(bit carries);
    int count;
    count = 0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (carries ? has_carry(slot_digit(slot)) : slot_digit(slot) != 0) count++;
    end
    return count;
  endfunction

  localparam int WORDS = row_count(1'b0);
  localparam int CARRIES = row_count(1'b1);
  localparam int ROWS = WORDS + CARRIES + 1;

  // TERMS
  // A term is (+-x 2^position + 32) >>> 6. Its row holds the operand bits
  // from column position - 6 on, inverted for a negative digit, with the sign
  // bit flipped so that no row needs sign extension. The rounding carry of
  // a term below column 0 is a row of one bit. Every constant part of the
  // terms (flipped sign bits, negation, the lane-part rounding) is gathered
  // in the last row.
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

  localparam logic [OPERAND_W-1:0] SIGN_BIT = OPERAND_W'(1) << (OPERAND_W - 1);

  logic [SUM_W-1:0] rows[ROWS];

  for (genvar tap = 0; tap < TAPS; tap++) begin : g_tap
    for (genvar index = 0; index < DIGITS; index++) begin : g_digit
      localparam int DIGIT_VALUE = tap_digit(tap, index);
      localparam int SHIFT = digit_shift(DIGIT_VALUE);
      localparam int DROP = SHIFT < 0 ? -SHIFT : 0;

      if (DIGIT_VALUE != 0) begin : g_term
        localparam int ROW = word_rank(tap * DIGITS + index);
        localparam int CARRY_ROW = WORDS + carry_rank(tap * DIGITS + index);
        logic [OPERAND_W-1:DROP] kept;

        assign kept = (DIGIT_VALUE < 0 ? ~operand[tap][OPERAND_W-1:DROP] :
            operand[tap][OPERAND_W-1:DROP]) ^ SIGN_BIT[OPERAND_W-1:DROP];

        if (SHIFT >= 0) begin : g_left
          assign rows[ROW] = SUM_W'(kept) << SHIFT;
        end else begin : g_right
          assign rows[ROW] = SUM_W'(kept);
        end

        if (has_carry(DIGIT_VALUE) && DIGIT_VALUE > 0) begin : g_round_up
          logic carry;
          assign carry = operand[tap][DROP-1];
          assign rows[CARRY_ROW] = SUM_W'(carry);
        end else if (has_carry(DIGIT_VALUE)) begin : g_round_down
          logic carry;
          assign carry = ~(operand[tap][DROP-1] & (|operand[tap][DROP-2:0]));
          assign rows[CARRY_ROW] = SUM_W'(carry);
        end
      end
    end
  end

  assign rows[ROWS-1] = tree_constant();

  // TREE
  // The whole tree is one stage. Its ten or eleven 3:2 levels take less time
  // than the 16x16 multiply a stage may hold, and a register halfway down
  // would cost about 200 flops a class.
  logic [SUM_W-1:0] sum_rows[2];

  bdl_stats_sol_csa #(
      .WIDTH(SUM_W),
      .ROWS (ROWS)
  ) u_tree (
      .rows    (rows),
      .sum_rows(sum_rows)
  );

  // PIPELINE
  logic [SUM_W-1:0] sum_rows_q[2];

  // The guard bits of the total are rounded off.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SUM_W-1:0] total;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (tree_en) sum_rows_q <= sum_rows;
  end

  assign total = sum_rows_q[0] + sum_rows_q[1];

  always_ff @(posedge clk) begin
    if (part_en) part <= total[SUM_W-1:SOL_GUARD];
  end

endmodule
