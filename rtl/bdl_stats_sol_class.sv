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

  // A term rounded by one bit and negated carries a constant 1
  function automatic bit has_carry(int digit);
    return digit != 0 && digit_shift(digit) < 0 && (digit > 0 || digit_shift(digit) < -1);
  endfunction

  // ROW ORDER
  // Terms are ordered by their shift so that rows of like alignment meet in
  // the tree, and the rounding carries follow them.
  function automatic int word_rank(int tap, int index);
    int mine;
    int other;
    int count;
    mine  = digit_shift(tap_digit(tap, index));
    count = 0;
    for (int before_tap = 0; before_tap < TAPS; before_tap++) begin
      for (int before_index = 0; before_index < DIGITS; before_index++) begin
        other = digit_shift(tap_digit(before_tap, before_index));
        if (tap_digit(
                before_tap, before_index
            ) != 0 && (other < mine || (other == mine &&
                                        before_tap * DIGITS + before_index < tap * DIGITS + index)))
          count++;
      end
    end
    return count;
  endfunction

  function automatic int carry_rank(int tap, int index);
    int count;
    count = 0;
    for (int earlier = 0; earlier < tap * DIGITS + index; earlier++) begin
      if (has_carry(tap_digit(earlier / DIGITS, earlier % DIGITS))) count++;
    end
    return count;
  endfunction

  function automatic int row_count(bit carries);
    int count;
    count = 0;
    for (int tap = 0; tap < TAPS; tap++) begin
      for (int index = 0; index < DIGITS; index++) begin
        if (carries ? has_carry(tap_digit(tap, index)) : tap_digit(tap, index) != 0) count++;
      end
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
        localparam int ROW = word_rank(tap, index);
        localparam int CARRY_ROW = WORDS + carry_rank(tap, index);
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
