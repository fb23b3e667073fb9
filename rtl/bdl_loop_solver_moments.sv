// Leaky average of the pattern moments, its normalization, the band caps and the blind and band tests.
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

    input logic cap_start,  // every word averaged and both totals complete

    input logic       normalize_start,
    input logic       average_commit,   // take the window into the average first
    input logic [5:0] p2_shift,

    output logic signed [     WORDS-1:0][SOL_MOMENT_W-1:0] moment,
    output logic        [SOL_PATTERNS:1][ SOL_SIGMA_W-1:0] sigma,
    output logic        [SOL_PATTERNS:1]                   blind,
    output logic                                           band_empty
);

  localparam int HALF_W = ACC_W / 2;
  localparam int DIFF_W = ACC_W + 1;
  localparam int LENGTH_W = $clog2(ACC_W + 1);
  localparam int SUM_W = ACC_W + 3;  // unsigned sum over the eight patterns
  localparam int SUM_HALF_W = (SUM_W + 1) / 2;
  localparam int CAP_LENGTH_W = $clog2(SUM_W + SOL_SIGMA_W + 1);
  localparam int CAP_SHIFT = 3;  // each term capped at an eighth of its total
  localparam int BAND_SHIFT = 7;
  localparam int SIGMA_MARGIN = SOL_SIGMA_W - (SOL_MOMENT_W - 1);

  typedef logic signed [ACC_W-1:0] value_t;
  typedef logic [SUM_W-1:0] total_t;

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

  function automatic logic [CAP_LENGTH_W-1:0] bit_length(total_t value);
    logic [CAP_LENGTH_W-1:0] length;
    length = '0;
    for (int i = 0; i < SUM_W; i++) begin
      if (value[i]) length = CAP_LENGTH_W'(i + 1);
    end
    return length;
  endfunction

  // An average taken as 56 bits unsigned
  function automatic total_t widened(value_t value);
    return SUM_W'(unsigned'(value));
  endfunction

  // Unsigned compare of two sums as two half-width compares.
  function automatic logic below(total_t a, total_t b);
    logic high_less;
    logic high_equal;
    logic low_less;
    high_less  = a[SUM_W-1:SUM_HALF_W] < b[SUM_W-1:SUM_HALF_W];
    high_equal = a[SUM_W-1:SUM_HALF_W] == b[SUM_W-1:SUM_HALF_W];
    low_less   = a[SUM_HALF_W-1:0] < b[SUM_HALF_W-1:0];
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

  always_ff @(posedge clk) begin
    if (stage_valid[5]) pending[stage_index[5]] <= settled;
    if (average_commit) begin
      for (int i = 0; i < WORDS; i++) average[i] <= pending[i];
    end
  end

  // LENGTHS, P0 AND P2 TOTALS
  // Formed on the average with the window taken in. The average changes only
  // at a commit, so the lengths, totals and caps of the average as it was are
  // those of the last commit. Kind 0 sums P0 and kind 1 sums P2, each taking
  // its low half one cycle and its high half the next.
  logic length_valid;
  logic [WORD_W-1:0] length_index;
  value_t length_value;
  logic [LENGTH_W-1:0] length;
  logic [SOL_PATTERNS:1][LENGTH_W-1:0] pending_length;
  logic length_summed;  // P0 or P2
  logic total_valid;
  logic total_kind;
  logic total_first;
  logic [ACC_W-SUM_HALF_W-1:0] total_value;  // high part of the word just added
  logic total_carry;
  logic [1:0][SUM_HALF_W-1:0] total_low;
  logic [1:0][SUM_W-SUM_HALF_W-1:0] total_high;
  total_t [1:0] pending_total;

  assign length_summed = length_index[1:0] == 2'd0 || length_index[1:0] == 2'd3;
  assign length = magnitude_length(length_value);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      length_valid <= 1'b0;
      total_valid  <= 1'b0;
    end else begin
      length_valid <= stage_valid[5];
      total_valid  <= length_valid && length_summed;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[5]) begin
      length_index <= stage_index[5];
      length_value <= settled;
    end
    if (length_valid) begin
      if (length_index[1:0] == 2'd0 || length > pending_length[length_index[WORD_W-1:2]+1]) begin
        pending_length[length_index[WORD_W-1:2]+1] <= length;
      end
    end
    if (length_valid && length_summed) begin
      total_kind <= length_index[0];
      total_first <= length_index[WORD_W-1:2] == '0;
      total_value <= length_value[ACC_W-1:SUM_HALF_W];
      {total_carry, total_low[length_index[0]]} <=
          (length_index[WORD_W-1:2] == '0 ? '0 : {1'b0, total_low[length_index[0]]}) +
          (SUM_HALF_W + 1)'(length_value[SUM_HALF_W-1:0]);
    end
    if (total_valid) begin
      total_high[total_kind] <= (total_first ? '0 : total_high[total_kind]) +
          (SUM_W - SUM_HALF_W)'(total_value) + (SUM_W - SUM_HALF_W)'(total_carry);
    end
  end

  always_comb begin
    for (int k = 0; k < 2; k++) pending_total[k] = {total_high[k], total_low[k]};
  end

  // BAND CAPS
  // One pattern a cycle once the totals are in: each P0 and P2 is capped at
  // an eighth of its total and summed like the totals.
  logic cap_active;
  logic [2:0] cap_pattern;
  logic cap_read_valid;
  logic cap_read_first;
  value_t [1:0] cap_read;
  logic cap_term_valid;
  logic cap_term_first;
  value_t [1:0] cap_term;
  logic cap_sum_valid;
  logic cap_sum_first;
  logic [1:0][ACC_W-SUM_HALF_W-1:0] cap_value;  // high part of the term just added
  logic [1:0] cap_carry;
  logic [1:0][SUM_HALF_W-1:0] cap_low;
  logic [1:0][SUM_W-SUM_HALF_W-1:0] cap_high;
  total_t [1:0] pending_cap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_active     <= 1'b0;
      cap_pattern    <= '0;
      cap_read_valid <= 1'b0;
      cap_term_valid <= 1'b0;
      cap_sum_valid  <= 1'b0;
    end else begin
      if (cap_start) begin
        cap_active  <= 1'b1;
        cap_pattern <= '0;
      end else if (cap_active) begin
        cap_pattern <= cap_pattern + 1'b1;
        cap_active  <= cap_pattern != 3'(SOL_PATTERNS - 1);
      end
      cap_read_valid <= cap_active;
      cap_term_valid <= cap_read_valid;
      cap_sum_valid  <= cap_term_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (cap_active) begin
      cap_read_first <= cap_pattern == '0;
      cap_read[0] <= pending[4*cap_pattern];
      cap_read[1] <= pending[4*cap_pattern+3];
    end
    if (cap_read_valid) begin
      cap_term_first <= cap_read_first;
      for (int k = 0; k < 2; k++) begin
        cap_term[k] <= below(widened(cap_read[k]), pending_total[k] >> CAP_SHIFT) ? cap_read[k] :
            ACC_W'(pending_total[k] >> CAP_SHIFT);
      end
    end
    if (cap_term_valid) begin
      cap_sum_first <= cap_term_first;
      for (int k = 0; k < 2; k++) begin
        cap_value[k] <= cap_term[k][ACC_W-1:SUM_HALF_W];
        {cap_carry[k], cap_low[k]} <= (cap_term_first ? '0 : {1'b0, cap_low[k]}) +
            (SUM_HALF_W + 1)'(cap_term[k][SUM_HALF_W-1:0]);
      end
    end
    if (cap_sum_valid) begin
      for (int k = 0; k < 2; k++) begin
        cap_high[k] <= (cap_sum_first ? '0 : cap_high[k]) + (SUM_W - SUM_HALF_W)'(cap_value[k]) +
            (SUM_W - SUM_HALF_W)'(cap_carry[k]);
      end
    end
  end

  always_comb begin
    for (int k = 0; k < 2; k++) pending_cap[k] = {cap_high[k], cap_low[k]};
  end

  // AVERAGE AS COMMITTED
  logic [SOL_PATTERNS:1][LENGTH_W-1:0] average_length;
  total_t average_p0_total;
  total_t [1:0] average_cap;  // C0 and C2

  always_ff @(posedge clk) begin
    if (average_commit) begin
      average_length <= pending_length;
      average_p0_total <= pending_total[0];
      average_cap <= pending_cap;
    end
  end

  // NORMALIZATION AND PATTERN TESTS
  // Each pattern's four averages are brought to 24 bits by the shift of the
  // largest, one pattern a cycle, and C0 by the same shift to give sigma. The
  // band test of every pattern is folded into one flag the cycle after the
  // last.
  logic pass_active;
  logic [2:0] pass_pattern;
  logic [LENGTH_W-1:0] pass_length;
  logic [LENGTH_W-1:0] pass_shift;
  logic read_valid;
  logic [2:0] read_pattern;
  value_t [3:0] read_value;
  logic [LENGTH_W-1:0] read_shift;
  logic read_sigma_full;  // C0 >> shift reaches 2^31
  logic [CAP_LENGTH_W-1:0] c0_length;
  total_t p2_threshold;
  total_t band_threshold;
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

  assign pass_length = average_length[pass_pattern+1];
  assign pass_shift = pass_length > LENGTH_W'(SOL_MOMENT_W - 1) ?
      pass_length - LENGTH_W'(SOL_MOMENT_W - 1) : '0;

  always_ff @(posedge clk) begin
    if (normalize_start) begin
      c0_length <= bit_length(average_commit ? pending_cap[0] : average_cap[0]);
      p2_threshold <= (average_commit ? pending_cap[1] : average_cap[1]) >> p2_shift;
      band_threshold <= (average_commit ? pending_total[0] : average_p0_total) >> BAND_SHIFT;
    end
    if (pass_active) begin
      read_pattern <= pass_pattern;
      for (int i = 0; i < 4; i++) read_value[i] <= average[4*pass_pattern+i];
      read_shift <= pass_shift;
      // Saturation is told from the lengths alone, in parallel with the
      // shift: C0's length must pass 31 and the pattern's length plus 8.
      read_sigma_full <= c0_length > CAP_LENGTH_W'(SOL_SIGMA_W) &&
          c0_length - CAP_LENGTH_W'(SIGMA_MARGIN) > CAP_LENGTH_W'(pass_length);
    end
    if (read_valid) begin
      for (int i = 0; i < 4; i++) begin
        moment[4*read_pattern+i] <= SOL_MOMENT_W'(read_value[i] >>> read_shift);
      end
      sigma[read_pattern+1] <= read_sigma_full ? '1 : SOL_SIGMA_W'(average_cap[0] >> read_shift);
      blind[read_pattern+1] <= below(widened(read_value[3]), p2_threshold);
      band_short[read_pattern+1] <= below(widened(read_value[0]), band_threshold);
    end
    if (band_fold) band_empty <= band_short != '0;
  end

endmodule
