// Multiply-accumulate engine of the solver: four 17x17 pieces into a carry-save sum.
module bdl_loop_solver_mac #(
    parameter  int TAG_W  = 8,
    localparam int PIECES = 4,
    localparam int LIMB_W = 17,
    localparam int SUM_W  = 96
) (
    input logic clk,
    input logic rst_n,

    input logic                                 issue_valid,
    input logic                                 issue_first,  // clears the sum
    input logic                                 issue_last,   // resolves the sum after this cycle
    input logic                                 issue_round,  // starts the sum at 2^13
    input logic        [ TAG_W-1:0]             issue_tag,
    input logic signed [PIECES-1:0][LIMB_W-1:0] issue_x,
    input logic signed [PIECES-1:0][LIMB_W-1:0] issue_y,
    input logic        [PIECES-1:0][       2:0] issue_shift,  // in 16-bit limbs
    input logic        [PIECES-1:0]             issue_negate,

    output logic                    result_valid,
    output logic        [TAG_W-1:0] result_tag,
    output logic signed [SUM_W-1:0] result_value
);

  localparam int PRODUCT_W = 2 * LIMB_W;
  localparam int CHUNK_W = SUM_W / 3;
  localparam int ROUND_BIT = 13;

  typedef logic [SUM_W-1:0] sum_t;

  typedef struct packed {
    logic first;
    logic last;
    logic round;
    logic [TAG_W-1:0] tag;
  } control_t;

  // OPERANDS
  logic operand_valid;
  control_t operand_control;
  logic [PIECES-1:0][LIMB_W-1:0] operand_x;
  logic [PIECES-1:0][LIMB_W-1:0] operand_y;
  logic [PIECES-1:0][2:0] operand_shift;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      operand_valid <= 1'b0;
    end else begin
      operand_valid <= issue_valid;
    end
  end

  // A negated limb still fits 17 bits, because limbs are at most 16 bits
  // unsigned or signed.
  always_ff @(posedge clk) begin
    if (issue_valid) begin
      operand_control <= '{
          first: issue_first,
          last: issue_last,
          round: issue_round,
          tag: issue_tag
      };
      for (int i = 0; i < PIECES; i++) begin
        operand_x[i] <= issue_negate[i] ? -issue_x[i] : issue_x[i];
      end
      operand_y <= issue_y;
      operand_shift <= issue_shift;
    end
  end

  // PRODUCTS
  logic product_valid;
  control_t product_control;
  logic signed [PIECES-1:0][PRODUCT_W-1:0] product;
  logic [PIECES-1:0][2:0] product_shift;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_valid <= 1'b0;
    end else begin
      product_valid <= operand_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (operand_valid) begin
      product_control <= operand_control;
      product_shift   <= operand_shift;
      for (int i = 0; i < PIECES; i++) begin
        product[i] <= $signed(operand_x[i]) * $signed(operand_y[i]);
      end
    end
  end

  // CARRY-SAVE SUM
  function automatic sum_t place(logic signed [PRODUCT_W-1:0] value, logic [2:0] shift);
    sum_t wide;
    wide = sum_t'(value);
    for (int i = PRODUCT_W; i < SUM_W; i++) wide[i] = value[PRODUCT_W-1];
    return wide << (16 * shift);
  endfunction

  function automatic sum_t majority(sum_t a, sum_t b, sum_t c);
    return ((a & b) | (a & c) | (b & c)) << 1;
  endfunction

  sum_t save_sum;
  sum_t save_carry;
  sum_t start_sum;
  sum_t start_carry;
  sum_t [PIECES-1:0] placed;
  sum_t level1_sum_a;
  sum_t level1_carry_a;
  sum_t level1_sum_b;
  sum_t level1_carry_b;
  sum_t level2_sum;
  sum_t level2_carry;
  sum_t next_sum;
  sum_t next_carry;

  always_comb begin
    for (int i = 0; i < PIECES; i++) placed[i] = place(product[i], product_shift[i]);
    start_sum = product_control.first ? (product_control.round ? sum_t'(1) << ROUND_BIT : '0) :
        save_sum;
    start_carry = product_control.first ? '0 : save_carry;

    level1_sum_a = start_sum ^ start_carry ^ placed[0];
    level1_carry_a = majority(start_sum, start_carry, placed[0]);
    level1_sum_b = placed[1] ^ placed[2] ^ placed[3];
    level1_carry_b = majority(placed[1], placed[2], placed[3]);

    level2_sum = level1_sum_a ^ level1_carry_a ^ level1_sum_b;
    level2_carry = majority(level1_sum_a, level1_carry_a, level1_sum_b);

    next_sum = level2_sum ^ level2_carry ^ level1_carry_b;
    next_carry = majority(level2_sum, level2_carry, level1_carry_b);
  end

  logic resolve_valid;
  logic [TAG_W-1:0] resolve_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resolve_valid <= 1'b0;
    end else begin
      resolve_valid <= product_valid && product_control.last;
    end
  end

  always_ff @(posedge clk) begin
    if (product_valid) begin
      save_sum   <= next_sum;
      save_carry <= next_carry;
    end
    if (product_valid && product_control.last) resolve_tag <= product_control.tag;
  end

  // RESOLUTION
  // Three 32-bit chunks, one a cycle, with the carry registered between them.
  logic [2:1] chunk_valid;
  logic [2:1][TAG_W-1:0] chunk_tag;
  logic [2:1][CHUNK_W-1:0] chunk_low;
  logic [CHUNK_W-1:0] chunk_middle;
  logic chunk_carry_low;
  logic chunk_carry_middle;
  logic [1:0][CHUNK_W-1:0] pending_sum;
  logic [1:0][CHUNK_W-1:0] pending_carry;
  logic [CHUNK_W-1:0] pending_high_sum;
  logic [CHUNK_W-1:0] pending_high_carry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_valid  <= '0;
      result_valid <= 1'b0;
    end else begin
      chunk_valid  <= {chunk_valid[1], resolve_valid};
      result_valid <= chunk_valid[2];
    end
  end

  always_ff @(posedge clk) begin
    if (resolve_valid) begin
      chunk_tag[1] <= resolve_tag;
      {chunk_carry_low, chunk_low[1]} <= {1'b0, save_sum[CHUNK_W-1:0]} +
          {1'b0, save_carry[CHUNK_W-1:0]};
      pending_sum <= save_sum[SUM_W-1:CHUNK_W];
      pending_carry <= save_carry[SUM_W-1:CHUNK_W];
    end
    if (chunk_valid[1]) begin
      chunk_tag[2] <= chunk_tag[1];
      chunk_low[2] <= chunk_low[1];
      {chunk_carry_middle, chunk_middle} <= {1'b0, pending_sum[0]} + {1'b0, pending_carry[0]} +
          (CHUNK_W + 1)'(chunk_carry_low);
      pending_high_sum <= pending_sum[1];
      pending_high_carry <= pending_carry[1];
    end
    if (chunk_valid[2]) begin
      result_tag <= chunk_tag[2];
      result_value <= {
        pending_high_sum + pending_high_carry + CHUNK_W'(chunk_carry_middle),
        chunk_middle,
        chunk_low[2]
      };
    end
  end

endmodule
