// Leaky average of the pattern moments, its normalization and the blind and band tests.
module bdl_loop_solver_moments
  import bdl_pkg::*;
  import bdl_solver_pkg::*;
#(
    localparam int WORDS  = 4 * SOL_PATTERNS,
    localparam int WORD_W = $clog2(WORDS)
) (
    input logic clk,
    input logic rst_n,

    input logic              word_valid,
    input logic [WORD_W-1:0] word_index,      // 4 (m - 1) + {P0, P1 re, P1 im, P2}
    input logic [ ACC_W-1:0] word_value,
    input logic              average_loaded,
    input logic [       2:0] average_shift,

    input logic       normalize_start,
    input logic       average_commit,   // take the window into the average first
    input logic [5:0] p2_shift,

    output logic signed [     WORDS-1:0][SOL_MOMENT_W-1:0] moment,
    output logic        [SOL_PATTERNS:1]                   blind,
    output logic                                           band_empty
);

  localparam int HALF_W = ACC_W / 2;
  localparam int DIFF_W = ACC_W + 1;
  localparam int P2_TOTAL_W = ACC_W + 3;  // sum of the eight P2
  localparam int P2_HALF_W = (P2_TOTAL_W + 1) / 2;
  localparam int LENGTH_W = $clog2(ACC_W + 1);
  localparam int P0_TOTAL_W = ACC_W + 3;  // sum of the eight P0, unsigned
  localparam int P0_HALF_W = (P0_TOTAL_W + 1) / 2;
  localparam int BAND_SHIFT = 7;
  localparam int BAND_W = P0_TOTAL_W - BAND_SHIFT;

  typedef logic signed [ACC_W-1:0] value_t;
  typedef logic signed [P2_TOTAL_W-1:0] p2_total_t;

  function automatic logic [LENGTH_W-1:0] magnitude_length(value_t value);
    value_t folded;
    logic [LENGTH_W-1:0] length;
    logic low_clear;
    folded = value[ACC_W-1] ? ~value : value;
    length = '0;
    for (int i = 0; i < ACC_W; i++) begin
      if (folded[i]) length = LENGTH_W'(i + 1);
    end
    low_clear = 1'b1;
    for (int i = 0; i < ACC_W; i++) begin
      if (i < int'(length) && value[i]) low_clear = 1'b0;
    end
    return length + LENGTH_W'(value[ACC_W-1] && low_clear);
  endfunction

  // Signed compare of two wide values as two half-width compares.
  function automatic logic less_than(p2_total_t a, p2_total_t b);
    logic high_less;
    logic high_equal;
    logic low_less;
    high_less  = $signed(a[P2_TOTAL_W-1:P2_HALF_W]) < $signed(b[P2_TOTAL_W-1:P2_HALF_W]);
    high_equal = a[P2_TOTAL_W-1:P2_HALF_W] == b[P2_TOTAL_W-1:P2_HALF_W];
    low_less   = a[P2_HALF_W-1:0] < b[P2_HALF_W-1:0];
    return high_less || (high_equal && low_less);
  endfunction

  // Unsigned compare of two averages as two half-width compares.
  function automatic logic below(value_t a, value_t b);
    logic high_less;
    logic high_equal;
    logic low_less;
    high_less  = a[ACC_W-1:HALF_W] < b[ACC_W-1:HALF_W];
    high_equal = a[ACC_W-1:HALF_W] == b[ACC_W-1:HALF_W];
    low_less   = a[HALF_W-1:0] < b[HALF_W-1:0];
    return high_less || (high_equal && low_less);
  endfunction

  value_t average[WORDS];
  value_t pending[WORDS];  // the average with this window taken in

  // AVERAGE UPDATE
  // average += (window - average) >>> shift, or average = window when not yet
  // loaded. Both wide adds are split at 28 bits. The result waits in pending
  // until the evaluation has cleared the window, because an overrange keeps
  // it out of the average.
  logic [5:1] stage_valid;
  logic [5:1][WORD_W-1:0] stage_index;
  value_t [5:1] stage_window;
  value_t [5:1] stage_average;
  logic [HALF_W-1:0] diff_low;
  logic diff_borrow;
  logic signed [DIFF_W-1:0] diff;
  value_t step;  // the sum is taken modulo 2^56
  logic [HALF_W-1:0] sum_low;
  logic sum_carry;
  logic [HALF_W-1:0] step_high;
  value_t updated;
  value_t settled;
  value_t kept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[4:1], word_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (word_valid) begin
      stage_index[1]   <= word_index;
      stage_window[1]  <= word_value;
      stage_average[1] <= average[word_index];
    end
    for (int s = 2; s <= 5; s++) begin
      if (stage_valid[s-1]) begin
        stage_index[s]   <= stage_index[s-1];
        stage_window[s]  <= stage_window[s-1];
        stage_average[s] <= stage_average[s-1];
      end
    end
    if (stage_valid[1]) begin
      {diff_borrow, diff_low} <= {1'b0, stage_window[1][HALF_W-1:0]} -
          {1'b0, stage_average[1][HALF_W-1:0]};
    end
    if (stage_valid[2]) begin
      diff <= {
        (HALF_W + 1)'($signed(
            stage_window[2][ACC_W-1:HALF_W]
        )) - (HALF_W + 1)'($signed(
            stage_average[2][ACC_W-1:HALF_W]
        )) - (HALF_W + 1)'(diff_borrow),
        diff_low
      };
    end
    if (stage_valid[3]) begin
      step <= ACC_W'(diff >>> average_shift);
    end
    if (stage_valid[4]) begin
      {sum_carry, sum_low} <= {1'b0, stage_average[4][HALF_W-1:0]} + {1'b0, step[HALF_W-1:0]};
      step_high <= step[ACC_W-1:HALF_W];
    end
  end

  // The sum lies between the average and the window value, so its top bits
  // are dropped safely.
  assign updated = {stage_average[5][ACC_W-1:HALF_W] + step_high + HALF_W'(sum_carry), sum_low};
  assign settled = average_loaded ? updated : stage_window[5];
  assign kept = stage_average[5];

  always_ff @(posedge clk) begin
    if (stage_valid[5]) pending[stage_index[5]] <= settled;
    if (average_commit) begin
      for (int i = 0; i < WORDS; i++) average[i] <= pending[i];
    end
  end

  // LENGTHS, P0 AND P2 TOTALS
  // Kept for both outcomes, the average as it was (set 0) and with the
  // window taken in (set 1).
  logic length_valid;
  logic [WORD_W-1:0] length_index;
  value_t [1:0] length_value;
  logic [1:0][LENGTH_W-1:0] length;
  logic [1:0][SOL_PATTERNS:1][LENGTH_W-1:0] pattern_length;
  logic total_valid;
  logic total_first;
  logic [1:0][ACC_W-P2_HALF_W-1:0] total_value;  // high part of the P2 just added
  logic [1:0][P2_HALF_W-1:0] total_low;
  logic [1:0] total_carry;
  logic [1:0][P2_TOTAL_W-P2_HALF_W-1:0] total_high;
  logic p0_total_valid;
  logic p0_total_first;
  logic [1:0][ACC_W-P0_HALF_W-1:0] p0_total_value;  // high part of the P0 just added
  logic [1:0][P0_HALF_W-1:0] p0_total_low;
  logic [1:0] p0_total_carry;
  logic [1:0][P0_TOTAL_W-P0_HALF_W-1:0] p0_total_high;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      length_valid   <= 1'b0;
      total_valid    <= 1'b0;
      p0_total_valid <= 1'b0;
    end else begin
      length_valid   <= stage_valid[5];
      total_valid    <= length_valid && length_index[1:0] == 2'd3;
      p0_total_valid <= length_valid && length_index[1:0] == 2'd0;
    end
  end

  assign length[0] = magnitude_length(length_value[0]);
  assign length[1] = magnitude_length(length_value[1]);

  always_ff @(posedge clk) begin
    if (stage_valid[5]) begin
      length_index <= stage_index[5];
      length_value <= {settled, kept};
    end
    if (length_valid && length_index[1:0] == 2'd3) total_first <= length_index[WORD_W-1:2] == '0;
    if (length_valid && length_index[1:0] == 2'd0) p0_total_first <= length_index[WORD_W-1:2] == '0;
    for (int s = 0; s < 2; s++) begin
      if (length_valid) begin
        if (length_index[1:0] == 2'd0 ||
            length[s] > pattern_length[s][length_index[WORD_W-1:2]+1]) begin
          pattern_length[s][length_index[WORD_W-1:2]+1] <= length[s];
        end
      end
      if (length_valid && length_index[1:0] == 2'd3) begin
        total_value[s] <= length_value[s][ACC_W-1:P2_HALF_W];
        {total_carry[s], total_low[s]} <=
            (length_index[WORD_W-1:2] == '0 ? '0 : {1'b0, total_low[s]}) +
            (P2_HALF_W + 1)'(length_value[s][P2_HALF_W-1:0]);
      end
      if (total_valid) begin
        total_high[s] <= (total_first ? '0 : total_high[s]) + (P2_TOTAL_W - P2_HALF_W)
            '($signed(total_value[s])) + (P2_TOTAL_W - P2_HALF_W)'(total_carry[s]);
      end
      if (length_valid && length_index[1:0] == 2'd0) begin
        p0_total_value[s] <= length_value[s][ACC_W-1:P0_HALF_W];
        {p0_total_carry[s], p0_total_low[s]} <=
            (length_index[WORD_W-1:2] == '0 ? '0 : {1'b0, p0_total_low[s]}) +
            (P0_HALF_W + 1)'(length_value[s][P0_HALF_W-1:0]);
      end
      if (p0_total_valid) begin
        p0_total_high[s] <= (p0_total_first ? '0 : p0_total_high[s]) +
            (P0_TOTAL_W - P0_HALF_W)'(p0_total_value[s]) +
            (P0_TOTAL_W - P0_HALF_W)'(p0_total_carry[s]);
      end
    end
  end

  // NORMALIZATION AND PATTERN TESTS
  // Each pattern's four averages are brought to 24 bits by the shift of the
  // largest, one pattern a cycle. The band test of every pattern is folded
  // into one flag the cycle after the last.
  logic pass_active;
  logic [2:0] pass_pattern;
  logic pass_set;
  logic read_valid;
  logic [2:0] read_pattern;
  value_t [3:0] read_value;
  logic [LENGTH_W-1:0] read_shift;
  p2_total_t p2_threshold;
  logic [LENGTH_W-1:0] read_length;
  logic [BAND_W-1:0] band_threshold;
  logic [SOL_PATTERNS:1] band_short;
  logic band_fold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_active  <= 1'b0;
      pass_pattern <= '0;
      read_valid   <= 1'b0;
      band_fold    <= 1'b0;
    end else begin
      if (normalize_start) begin
        pass_active  <= 1'b1;
        pass_pattern <= '0;
      end else if (pass_active) begin
        pass_pattern <= pass_pattern + 1'b1;
        pass_active  <= pass_pattern != 3'(SOL_PATTERNS - 1);
      end
      read_valid <= pass_active;
      band_fold  <= read_valid && read_pattern == 3'(SOL_PATTERNS - 1);
    end
  end

  assign read_length = pattern_length[pass_set][pass_pattern+1];

  always_ff @(posedge clk) begin
    if (normalize_start) begin
      pass_set <= average_commit;
      p2_threshold <= $signed({total_high[average_commit], total_low[average_commit]}) >>> p2_shift;
      band_threshold <= BAND_W'({p0_total_high[average_commit], p0_total_low[average_commit]} >>
                                BAND_SHIFT);
    end
    if (pass_active) begin
      read_pattern <= pass_pattern;
      for (int i = 0; i < 4; i++) read_value[i] <= average[4*pass_pattern+i];
      read_shift <= read_length > LENGTH_W'(SOL_MOMENT_W - 1) ?
          read_length - LENGTH_W'(SOL_MOMENT_W - 1) : '0;
    end
    if (read_valid) begin
      for (int i = 0; i < 4; i++) begin
        moment[4*read_pattern+i] <= SOL_MOMENT_W'(read_value[i] >>> read_shift);
      end
      blind[read_pattern+1] <= less_than(P2_TOTAL_W'(read_value[3]), p2_threshold);
      band_short[read_pattern+1] <= below(read_value[0], ACC_W'(band_threshold));
    end
    if (band_fold) band_empty <= band_short != '0;
  end

endmodule
