// Signed solver accumulator split into a low and a high word with a registered carry.
module bdl_stats_sol_acc #(
    parameter int TERM_W = 32,
    parameter int SUM_W = 48,
    parameter int LOW_W = 24,
    parameter bit SATURATE = 1'b1
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     clear,           // first beat of a window
    input  logic                     add,
    input  logic signed [TERM_W-1:0] term,
    output logic signed [ SUM_W-1:0] result,          // sum including the owed high part
    output logic                     result_sat,
    output logic                     result_negative  // direction of the bound once saturated
);

  // One guard bit holds the first sum past the bound
  localparam int HIGH_W = SUM_W - LOW_W + 1;
  localparam int WIDE_W = TERM_W > LOW_W ? TERM_W : LOW_W + 1;
  localparam int TAIL_W = WIDE_W - LOW_W;

  // STATE
  logic [LOW_W-1:0] low;
  logic carry;  // owed to the high word
  logic signed [TAIL_W-1:0] tail;  // high part of the last term, owed to the high word
  logic signed [HIGH_W-1:0] high;
  logic sticky;
  logic sticky_negative;

  logic signed [WIDE_W-1:0] term_wide;
  logic [LOW_W:0] low_sum;
  logic signed [HIGH_W-1:0] high_sum;
  logic out_of_range;
  logic update;

  // LOW WORD
  assign term_wide = WIDE_W'(term);
  assign low_sum   = {1'b0, low} + {1'b0, term_wide[LOW_W-1:0]};

  // HIGH WORD AND RANGE CHECK
  // The high word lags the low word by one term, so the check covers the sum
  // before the current term and the last term is checked on the result.
  assign high_sum  = high + HIGH_W'(tail) + HIGH_W'({1'b0, carry});

  if (SATURATE) begin : g_range
    assign out_of_range = high_sum[HIGH_W-1] != high_sum[HIGH_W-2];
  end else begin : g_no_range
    assign out_of_range = 1'b0;
  end

  // A saturated sum stops, so the words never wrap.
  assign update = add && !sticky && !out_of_range;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sticky <= 1'b0;
      sticky_negative <= 1'b0;
    end else if (clear) begin
      sticky <= 1'b0;
      sticky_negative <= 1'b0;
    end else if (add && !sticky && out_of_range) begin
      sticky <= 1'b1;
      sticky_negative <= high_sum[HIGH_W-1];
    end
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      low   <= '0;
      carry <= 1'b0;
      tail  <= '0;
      high  <= '0;
    end else if (update) begin
      low   <= low_sum[LOW_W-1:0];
      carry <= low_sum[LOW_W];
      tail  <= term_wide[WIDE_W-1:LOW_W];
      high  <= high_sum;
    end
  end

  // RESULT
  assign result = {high_sum[SUM_W-LOW_W-1:0], low};
  assign result_sat = sticky || out_of_range;
  assign result_negative = sticky ? sticky_negative : high_sum[HIGH_W-1];

endmodule
