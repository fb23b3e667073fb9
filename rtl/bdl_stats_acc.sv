// Saturating window accumulator split into a low word and a high word with a registered carry.
module bdl_stats_acc
  import bdl_pkg::*;
#(
    parameter bit SIGNED_TERM = 1'b0,
    parameter int LOW_W = 32
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             term_valid_s2,
    input  logic             term_load_s2,       // first term of a window
    input  logic             term_add_s2,        // term belongs to the open window
    input  logic [LOW_W-1:0] term_a_s3,
    input  logic [LOW_W-1:0] term_b_s3,
    input  logic             term_neg_s3,        // term is negative, its high part is all ones
    output logic [ACC_W-1:0] result_s4,          // sum including the pending carry, not clamped
    output logic             result_sat_s4,
    output logic             result_negative_s4  // direction of the bound once saturated
);

  localparam int HIGH_W = ACC_W - LOW_W + (SIGNED_TERM ? 1 : 0);

  // WINDOW CONTROLS
  // Every accumulator keeps its own copy of the controls, so that the load,
  // which reaches the carry chain of the low word, drives one accumulator
  // instead of a whole bank.
  logic term_valid_s3;
  logic term_load_s3;
  logic term_add_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      term_valid_s3 <= 1'b0;
      term_load_s3  <= 1'b0;
      term_add_s3   <= 1'b0;
    end else if (term_valid_s2 || term_valid_s3) begin
      term_valid_s3 <= term_valid_s2;
      term_load_s3  <= term_load_s2;
      term_add_s3   <= term_add_s2;
    end
  end

  // STATE
  logic [LOW_W-1:0] low_s4;
  logic signed [HIGH_W-1:0] high_s4;
  logic signed [1:0] carry_s4;  // -1, 0 or +1 owed to the high word
  logic sticky_s4;

  logic [LOW_W:0] low_sum_s3;
  logic signed [1:0] carry_next_s3;
  logic signed [HIGH_W-1:0] high_sum_s4;
  logic signed [HIGH_W-1:0] high_next_s3;
  logic sticky_next_s3;
  logic update_s3;

  function automatic logic out_of_range(logic signed [HIGH_W-1:0] high);
    if (SIGNED_TERM) begin
      return high[HIGH_W-1] != high[HIGH_W-2];
    end
    return high[HIGH_W-1];
  endfunction

  // LOW WORD AND CARRY
  always_comb begin
    low_sum_s3 = (term_load_s3 ? '0 : {1'b0, low_s4}) + {1'b0, term_a_s3} + {1'b0, term_b_s3};
    carry_next_s3 = $signed({1'b0, low_sum_s3[LOW_W]}) - $signed({1'b0, term_neg_s3});
  end

  // HIGH WORD AND RANGE CHECK
  // The high word lags the low word by one term, so the range check on its
  // next value covers the sum before the current term. The last term of a
  // window is checked on the resolved result instead.
  assign high_sum_s4 = high_s4 + HIGH_W'(carry_s4);

  always_comb begin
    high_next_s3   = term_load_s3 ? '0 : high_sum_s4;
    sticky_next_s3 = term_load_s3 ? 1'b0 : sticky_s4 | out_of_range(high_sum_s4);
  end

  // Accumulation stops once the sum has left the range, so the words never wrap.
  assign update_s3 = term_valid_s3 && (term_load_s3 || (term_add_s3 && !sticky_s4));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_s4  <= '0;
      sticky_s4 <= 1'b0;
    end else if (update_s3) begin
      carry_s4  <= carry_next_s3;
      sticky_s4 <= sticky_next_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (update_s3) begin
      low_s4  <= low_sum_s3[LOW_W-1:0];
      high_s4 <= high_next_s3;
    end
  end

  // RESOLVED RESULT
  // Clamping is left to the read ports, which need it for two values
  // instead of one per accumulator.
  assign result_s4 = {high_sum_s4[ACC_W-LOW_W-1:0], low_s4};
  assign result_sat_s4 = sticky_s4 || out_of_range(high_sum_s4);
  assign result_negative_s4 = SIGNED_TERM && high_sum_s4[HIGH_W-1];

endmodule
