// Serial squarer of a lane sum, six limb products through one 17x17 multiplier.
module bdl_loop_square #(
    parameter int MEAN_W = 41
) (
    input logic clk,
    input logic rst_n,

    input logic                     eval_square_start,
    input logic signed [MEAN_W-1:0] eval_square_mean,

    output logic                square_eval_done,
    output logic [2*MEAN_W-1:0] square_eval_value
);

  localparam int MAG_W = MEAN_W;
  localparam int LIMB_W = 17;
  localparam int HALF_LIMB_W = 8;
  localparam int PROD_W = 2 * LIMB_W;
  localparam int ACCUM_W = PROD_W + 3;
  localparam int SQUARE_W = 2 * MAG_W;
  localparam int SQUARE_STEPS = 6;

  // OPERANDS
  // The magnitude is cut into two 17-bit limbs and a 7-bit top limb, and the
  // six distinct limb products are issued one per cycle.
  logic [MAG_W-1:0] magnitude;
  logic issue_active;
  logic [2:0] issue_step;

  always_ff @(posedge clk) begin
    if (eval_square_start) begin
      magnitude <= eval_square_mean[MEAN_W-1] ? MAG_W'(-eval_square_mean) :
          MAG_W'(eval_square_mean);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_active <= 1'b0;
      issue_step   <= '0;
    end else if (eval_square_start) begin
      issue_active <= 1'b1;
      issue_step   <= '0;
    end else if (issue_active) begin
      issue_active <= issue_step != 3'(SQUARE_STEPS - 1);
      issue_step   <= issue_step + 1'b1;
    end
  end

  logic [LIMB_W-1:0] limb_low;
  logic [LIMB_W-1:0] limb_mid;
  logic [LIMB_W-1:0] limb_high;
  logic [LIMB_W-1:0] operand_a_next;
  logic [LIMB_W-1:0] operand_b_next;

  assign limb_low  = magnitude[LIMB_W-1:0];
  assign limb_mid  = magnitude[2*LIMB_W-1:LIMB_W];
  assign limb_high = LIMB_W'(magnitude[MAG_W-1:2*LIMB_W]);

  always_comb begin
    case (issue_step)
      3'd0: {operand_a_next, operand_b_next} = {limb_low, limb_low};
      3'd1: {operand_a_next, operand_b_next} = {limb_low, limb_mid};
      3'd2: {operand_a_next, operand_b_next} = {limb_mid, limb_mid};
      3'd3: {operand_a_next, operand_b_next} = {limb_low, limb_high};
      3'd4: {operand_a_next, operand_b_next} = {limb_mid, limb_high};
      default: {operand_a_next, operand_b_next} = {limb_high, limb_high};
    endcase
  end

  // MULTIPLIER
  // A 17x17 product in two stages: two 17x9 and 17x8 partial products, then
  // their sum.
  logic operand_valid;
  logic [2:0] operand_step;
  logic [LIMB_W-1:0] operand_a;
  logic [LIMB_W-1:0] operand_b;
  logic partial_valid;
  logic [2:0] partial_step;
  logic [LIMB_W+LIMB_W-HALF_LIMB_W-1:0] partial_high;
  logic [LIMB_W+HALF_LIMB_W-1:0] partial_low;
  logic product_valid;
  logic [2:0] product_step;
  logic [PROD_W-1:0] product;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      operand_valid <= 1'b0;
      partial_valid <= 1'b0;
      product_valid <= 1'b0;
    end else begin
      operand_valid <= issue_active;
      partial_valid <= operand_valid;
      product_valid <= partial_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_active) begin
      operand_step <= issue_step;
      operand_a <= operand_a_next;
      operand_b <= operand_b_next;
    end
    if (operand_valid) begin
      partial_step <= operand_step;
      partial_high <= operand_a * operand_b[LIMB_W-1:HALF_LIMB_W];
      partial_low  <= operand_a * operand_b[HALF_LIMB_W-1:0];
    end
    if (partial_valid) begin
      product_step <= partial_step;
      product <= (PROD_W'(partial_high) << HALF_LIMB_W) + PROD_W'(partial_low);
    end
  end

  // COLUMN ACCUMULATION
  // Columns of 17 bits are closed in order and their low bits kept as
  // digits. Cross products enter twice, by a left shift.
  logic [ACCUM_W-1:0] accum;
  logic [ACCUM_W-1:0] accum_carry;
  logic [ACCUM_W-1:0] product_once;
  logic [ACCUM_W-1:0] product_twice;
  logic [3:0][LIMB_W-1:0] digit;

  assign accum_carry   = accum >> LIMB_W;
  assign product_once  = ACCUM_W'(product);
  assign product_twice = ACCUM_W'(product) << 1;

  always_ff @(posedge clk) begin
    if (product_valid) begin
      case (product_step)
        3'd0: accum <= product_once;
        3'd1: begin
          digit[0] <= accum[LIMB_W-1:0];
          accum <= accum_carry + product_twice;
        end
        3'd2: begin
          digit[1] <= accum[LIMB_W-1:0];
          accum <= accum_carry + product_once;
        end
        3'd3: accum <= accum + product_twice;
        3'd4: begin
          digit[2] <= accum[LIMB_W-1:0];
          accum <= accum_carry + product_twice;
        end
        default: begin
          digit[3] <= accum[LIMB_W-1:0];
          accum <= accum_carry + product_once;
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square_eval_done <= 1'b0;
    end else begin
      square_eval_done <= product_valid && product_step == 3'(SQUARE_STEPS - 1);
    end
  end

  assign square_eval_value = {accum[SQUARE_W-4*LIMB_W-1:0], digit[3], digit[2], digit[1], digit[0]};

endmodule
