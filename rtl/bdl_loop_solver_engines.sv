// Programs of the two multiply engines: gradients, pattern transforms, moment tests and e_G, e_T.
module bdl_loop_solver_engines
  import bdl_pkg::*;
  import bdl_solver_pkg::*;
#(
    parameter int STEP_W = 9,
    parameter int GRADIENT_AT = 4,
    parameter int GRADIENT_LAG = 2,
    parameter int GRADIENT_CYCLES = 80,
    parameter int TRANSFORM_AT = 112,
    parameter int TEST_AT = 9,
    parameter int PATTERN_AT = 25,
    parameter int PATTERN_CYCLES = 45,
    parameter int DFT_CYCLES = 30,
    localparam int TAG_W = SOL_TAG_W,
    localparam int MAC_W = 96,
    localparam int FOLD_W = SOL_STAT_W + 2,
    localparam int MOMENT_WORDS = 4 * SOL_PATTERNS,
    localparam int OUTPUTS = 2 * SOL_PATTERNS
) (
    input logic clk,
    input logic rst_n,

    input logic              start,
    input logic              running,
    input logic [STEP_W-1:0] step,
    input logic              late_running,
    input logic [STEP_W-1:0] late_step,

    input logic [SOL_PATTERNS:1] solved,
    input logic                  hybrid,

    input logic [     31:0] count_word,
    input logic [     47:0] alt_u_word,
    input logic [ACC_W-1:0] b_word,
    input logic [     47:0] alt_b_word,
    input logic [ACC_W-1:0] c_word,
    input logic [     47:0] alt_c_word,

    input logic [MOMENT_WORDS-1:0][SOL_MOMENT_W-1:0] moment,
    input logic [  SOL_PATTERNS:1][ SOL_SIGMA_W-1:0] sigma,
    input logic [     OUTPUTS-1:0][   SOL_DFT_W-1:0] b_out,
    input logic [     OUTPUTS-1:0][   SOL_DFT_W-1:0] c_out,

    output logic [1:0][LANE_W-1:0] vector_slot,
    input  logic [1:0][FOLD_W-1:0] variance_term,
    input  logic [1:0][FOLD_W-1:0] msd_term,
    input  logic [1:0][FOLD_W-1:0] b_term,
    input  logic [1:0][FOLD_W-1:0] c_term,

    output logic             mac_a_valid,
    output logic [TAG_W-1:0] mac_a_tag,
    output logic [MAC_W-1:0] mac_a_value,
    output logic             mac_b_valid,
    output logic [TAG_W-1:0] mac_b_tag,
    output logic [MAC_W-1:0] mac_b_value
);

  localparam int LIMB_W = 17;
  localparam int PIECES = 4;

  typedef logic signed [LIMB_W-1:0] limb_t;
  typedef logic signed [FOLD_W-1:0] fold_t;
  typedef logic signed [SOL_MOMENT_W-1:0] moment_t;
  typedef logic signed [SOL_DFT_W-1:0] dft_t;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic round;
    sol_tag_t tag;
    logic [PIECES-1:0][LIMB_W-1:0] x;
    logic [PIECES-1:0][LIMB_W-1:0] y;
    logic [PIECES-1:0][2:0] shift;
    logic [PIECES-1:0] negate;
  } issue_t;

  // Transform program: one output (re or im of pattern m) takes its terms two
  // a cycle from the folded vector, weights from the twiddle tables.
  typedef struct packed {
    logic [3:0] out;  // 2 (m - 1) + im
    logic first;
    logic last;
    logic [1:0][15:0] weight;
    logic [1:0][LANE_W-1:0] slot;
  } dft_entry_t;

  typedef struct packed {
    logic [4:0] count;
    logic [4:0][15:0] weight;
    logic [4:0][LANE_W-1:0] slot;
  } dft_terms_t;

  function automatic logic [15:0] negated(logic [15:0] value);
    return -value;
  endfunction

  function automatic dft_terms_t dft_terms(int m, bit im);
    dft_terms_t terms;
    logic [4:0][15:0] weight;
    logic [4:0][LANE_W-1:0] slot;
    terms = '0;
    if (!im && m % 2 == 0) begin
      weight = {
        TWIDDLE_COS[(4*m)%16],
        TWIDDLE_COS[(3*m)%16],
        TWIDDLE_COS[(2*m)%16],
        TWIDDLE_COS[m%16],
        16'sd16384
      };
      slot = {4'd4, 4'd3, 4'd2, 4'd1, 4'd0};
    end else if (!im) begin
      weight = {
        16'sd0, TWIDDLE_COS[(3*m)%16], TWIDDLE_COS[(2*m)%16], TWIDDLE_COS[m%16], 16'sd16384
      };
      slot = {4'd0, 4'd5, 4'd6, 4'd7, 4'd8};
    end else if (m % 2 == 0) begin
      weight = {
        16'sd0,
        16'sd0,
        negated(TWIDDLE_SIN[(3*m)%16]),
        negated(TWIDDLE_SIN[(2*m)%16]),
        negated(TWIDDLE_SIN[m%16])
      };
      slot = {4'd0, 4'd0, 4'd11, 4'd10, 4'd9};
    end else begin
      weight = {
        16'sd0,
        negated(TWIDDLE_SIN[(4*m)%16]),
        negated(TWIDDLE_SIN[(3*m)%16]),
        negated(TWIDDLE_SIN[(2*m)%16]),
        negated(TWIDDLE_SIN[m%16])
      };
      slot = {4'd0, 4'd12, 4'd13, 4'd14, 4'd15};
    end
    for (int t = 0; t < 5; t++) begin
      if (weight[t] != '0) begin
        terms.weight[terms.count] = weight[t];
        terms.slot[terms.count] = slot[t];
        terms.count = terms.count + 1'b1;
      end
    end
    return terms;
  endfunction

  function automatic int dft_cycles();
    int cycles;
    cycles = 0;
    for (int out = 0; out < OUTPUTS - 1; out++) begin
      cycles += (int'(dft_terms(out / 2 + 1, out % 2 == 1).count) + 1) / 2;
    end
    return cycles;
  endfunction

  function automatic dft_entry_t [DFT_CYCLES-1:0] dft_program();
    dft_entry_t [DFT_CYCLES-1:0] entries;
    dft_terms_t terms;
    int cycle;
    entries = '0;
    cycle   = 0;
    for (int out = 0; out < OUTPUTS - 1; out++) begin
      terms = dft_terms(out / 2 + 1, out % 2 == 1);
      for (int t = 0; t < int'(terms.count); t += 2) begin
        entries[cycle].out = 4'(out);
        entries[cycle].first = t == 0;
        entries[cycle].last = t + 2 >= int'(terms.count);
        entries[cycle].weight[0] = terms.weight[t];
        entries[cycle].slot[0] = terms.slot[t];
        if (t + 1 < int'(terms.count)) begin
          entries[cycle].weight[1] = terms.weight[t+1];
          entries[cycle].slot[1]   = terms.slot[t+1];
        end
        cycle++;
      end
    end
    return entries;
  endfunction

  localparam dft_entry_t [DFT_CYCLES-1:0] DFT_PROGRAM = dft_program();

  // First entry and entry count of the outputs of each pattern
  typedef struct packed {
    logic [4:0] first;
    logic [2:0] count;
  } dft_span_t;

  function automatic dft_span_t [SOL_PATTERNS-1:0] dft_spans();
    dft_span_t [SOL_PATTERNS-1:0] spans;
    spans = '0;
    for (int i = DFT_CYCLES - 1; i >= 0; i--) begin
      spans[DFT_PROGRAM[i].out/2].first = 5'(i);
      spans[DFT_PROGRAM[i].out/2].count = spans[DFT_PROGRAM[i].out/2].count + 1'b1;
    end
    return spans;
  endfunction

  localparam dft_span_t [SOL_PATTERNS-1:0] DFT_SPAN = dft_spans();

  if (dft_cycles() != DFT_CYCLES) begin : g_program_length
    $error("transform program of %0d cycles, schedule of %0d", dft_cycles(), DFT_CYCLES);
  end

  // A pattern's in-band outputs must fit in its slot of e_G and e_T products
  for (genvar m = 1; m <= SOL_PATTERNS; m++) begin : g_span
    if (int'(DFT_SPAN[m-1].count) > (m == SOL_PATTERNS ? 3 : 6)) begin : g_long
      $error("in-band outputs of pattern %0d do not fit its slot", m);
    end
  end

  // Limb i of a sign-extended value, unsigned below the top limb
  function automatic limb_t limb(logic [63:0] value, int index, bit top);
    logic [15:0] bits;
    bits = value[16*index+:16];
    return top ? LIMB_W'($signed(bits)) : LIMB_W'(bits);
  endfunction

  // ENGINE PROGRAMS
  logic [LANE_W-1:0] gradient_lane;
  logic [2:0] gradient_phase;
  logic gradient_active;
  logic [GRADIENT_LAG:1] lag_active;
  logic [GRADIENT_LAG:1][LANE_W-1:0] lag_lane;
  logic [GRADIENT_LAG:1][2:0] lag_phase;
  logic transform_active;
  logic test_active;
  logic error_active;
  logic [4:0] dft_index;
  dft_entry_t dft_entry;
  logic [3:0] test_index;
  logic [3:0] test_pattern_a;  // m
  logic [3:0] test_pattern_b;
  logic [3:0] error_pattern;  // m - 1
  logic error_im;
  logic [1:0] error_term;
  logic [2:0] slot_index;  // cycle within the pattern's slot
  logic slot_inband;
  issue_t issue_a;
  issue_t issue_b;

  assign gradient_active = running && step >= STEP_W'(GRADIENT_AT) &&
      step < STEP_W'(GRADIENT_AT + GRADIENT_CYCLES);
  // PATTERN SLOTS
  // Each pattern takes e_G and e_T when it is solved, and otherwise its
  // in-band transforms in hybrid mode, so the two share one slot.
  assign transform_active = running && step >= STEP_W'(TRANSFORM_AT) &&
      step < STEP_W'(TRANSFORM_AT + DFT_CYCLES);
  assign test_active = late_running && late_step >= STEP_W'(TEST_AT) &&
      late_step < STEP_W'(TEST_AT + 2 * SOL_PATTERNS);
  assign error_active = late_running && late_step >= STEP_W'(PATTERN_AT) &&
      late_step < STEP_W'(PATTERN_AT + PATTERN_CYCLES);
  assign slot_index = error_im ? 3'(error_term) + 3'd3 : 3'(error_term);
  assign slot_inband = hybrid && !solved[error_pattern+1] &&
      slot_index < DFT_SPAN[error_pattern[2:0]].count;
  assign dft_index = transform_active ? 5'(step - STEP_W'(TRANSFORM_AT)) :
      DFT_SPAN[error_pattern[2:0]].first + 5'(slot_index);
  assign dft_entry = DFT_PROGRAM[dft_index];
  assign vector_slot = dft_entry.slot;
  assign test_index = 4'(late_step - STEP_W'(TEST_AT));
  assign test_pattern_a = 4'({test_index[3:2], 1'b1});
  assign test_pattern_b = 4'({test_index[3:2], 1'b0}) + 4'd2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gradient_lane <= '0;
      gradient_phase <= '0;
      lag_active <= '0;
      error_pattern <= '0;
      error_im <= 1'b0;
      error_term <= '0;
    end else begin
      if (start) begin
        gradient_lane  <= '0;
        gradient_phase <= '0;
      end else if (gradient_active) begin
        gradient_phase <= gradient_phase == 3'd4 ? '0 : gradient_phase + 1'b1;
        if (gradient_phase == 3'd4) gradient_lane <= gradient_lane + 1'b1;
      end
      lag_active <= {lag_active[GRADIENT_LAG-1:1], gradient_active};
      if (start) begin
        error_pattern <= '0;
        error_im <= 1'b0;
        error_term <= '0;
      end else if (error_active) begin
        error_term <= error_term == 2'd2 ? '0 : error_term + 1'b1;
        if (error_term == 2'd2) begin
          error_im <= !error_im;
          if (error_im) error_pattern <= error_pattern + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    lag_lane  <= {lag_lane[GRADIENT_LAG-1:1], gradient_lane};
    lag_phase <= {lag_phase[GRADIENT_LAG-1:1], gradient_phase};
  end

  // N X - (sum of (-1)^j u)(sum of (-1)^j x_k) over five cycles: N by X in
  // two, the Nyquist product (3 x 3 limbs, negated) in three.
  function automatic issue_t gradient_issue(logic [2:0] phase, logic [LANE_W-1:0] lane,
                                            logic [31:0] count, logic [47:0] alt_u,
                                            logic [ACC_W-1:0] word, logic [47:0] alt_word);
    issue_t issue;
    logic [63:0] x;
    logic [63:0] u;
    logic [63:0] a;
    issue = '0;
    x = 64'($signed(word));
    u = 64'($signed(alt_u));
    a = 64'($signed(alt_word));
    issue.valid = 1'b1;
    issue.first = phase == 3'd0;
    issue.last = phase == 3'd4;
    issue.tag = '{kind: TAG_GRADIENT, index: 5'(lane)};
    case (phase)
      3'd0, 3'd1: begin
        for (int i = 0; i < 4; i++) begin
          issue.x[i] = limb(64'(count), phase == 3'd0 ? 0 : 1, 1'b0);
          issue.y[i] = limb(x, i, i == 3);
          issue.shift[i] = 3'(i) + 3'(phase);
        end
      end
      3'd2: begin
        issue.x = {limb(u, 1, 1'b0), limb(u, 0, 1'b0), limb(u, 0, 1'b0), limb(u, 0, 1'b0)};
        issue.y = {limb(a, 0, 1'b0), limb(a, 2, 1'b1), limb(a, 1, 1'b0), limb(a, 0, 1'b0)};
        issue.shift = {3'd1, 3'd2, 3'd1, 3'd0};
        issue.negate = '1;
      end
      3'd3: begin
        issue.x = {limb(u, 2, 1'b1), limb(u, 2, 1'b1), limb(u, 1, 1'b0), limb(u, 1, 1'b0)};
        issue.y = {limb(a, 1, 1'b0), limb(a, 0, 1'b0), limb(a, 2, 1'b1), limb(a, 1, 1'b0)};
        issue.shift = {3'd3, 3'd2, 3'd3, 3'd2};
        issue.negate = '1;
      end
      default: begin
        issue.x[0] = limb(u, 2, 1'b1);
        issue.y[0] = limb(a, 2, 1'b1);
        issue.shift[0] = 3'd4;
        issue.negate = '1;
      end
    endcase
    return issue;
  endfunction

  function automatic issue_t transform_issue(sol_tag_kind_e kind, logic [3:0] out, logic first,
                                             logic last, logic [1:0][15:0] weight,
                                             fold_t [1:0] term);
    issue_t issue;
    issue = '0;
    issue.valid = 1'b1;
    issue.first = first;
    issue.last = last;
    issue.round = 1'b1;
    issue.tag = '{kind: kind, index: 5'(out)};
    for (int t = 0; t < 2; t++) begin
      issue.x[2*t] = LIMB_W'($signed(weight[t]));
      issue.x[2*t+1] = LIMB_W'($signed(weight[t]));
      issue.y[2*t] = limb(64'(term[t]), 0, 1'b0);
      issue.y[2*t+1] = limb(64'(term[t]), 1, 1'b1);
      issue.shift[2*t] = 3'd0;
      issue.shift[2*t+1] = 3'd1;
    end
    return issue;
  endfunction

  // One product of two values of at most 32 bits, as 2 x 2 limbs
  function automatic issue_t product_issue(logic signed [31:0] a, logic signed [31:0] b,
                                           logic negate);
    issue_t issue;
    issue = '0;
    issue.valid = 1'b1;
    for (int i = 0; i < 2; i++) begin
      for (int j = 0; j < 2; j++) begin
        issue.x[2*i+j] = limb(64'(a), i, i == 1);
        issue.y[2*i+j] = limb(64'(b), j, j == 1);
        issue.shift[2*i+j] = 3'(i + j);
        issue.negate[2*i+j] = negate;
      end
    end
    return issue;
  endfunction

  // Test of pattern m: P2 sigma and P0 P2 alone, then -(p1r^2 + p1i^2)
  function automatic issue_t test_issue(logic [1:0] part, logic [3:0] m,
                                        moment_t [MOMENT_WORDS-1:0] p,
                                        logic [SOL_SIGMA_W-1:0] sigma_m);
    issue_t issue;
    sol_tag_kind_e kind;
    logic [4:0] base;
    base = 5'(4 * (int'(m) - 1));
    case (part)
      2'd0: begin
        issue = product_issue(32'(p[base+3]), 32'(sigma_m), 1'b0);
        kind  = TAG_BOUND;
      end
      2'd1: begin
        issue = product_issue(32'(p[base]), 32'(p[base+3]), 1'b0);
        kind  = TAG_POWER;
      end
      2'd2: begin
        issue = product_issue(32'(p[base+1]), 32'(p[base+1]), 1'b1);
        kind  = TAG_CROSS;
      end
      default: begin
        issue = product_issue(32'(p[base+2]), 32'(p[base+2]), 1'b1);
        kind  = TAG_CROSS;
      end
    endcase
    issue.first = part != 2'd3;
    issue.last  = part != 2'd2;
    issue.tag   = '{kind: kind, index: 5'(m)};
    return issue;
  endfunction

  // e_G = P2 b - P1 c and e_T = P0 c - conj(P1) b, three products each
  function automatic issue_t error_issue(bit skew, logic [3:0] pattern, logic im, logic [1:0] term,
                                         moment_t [MOMENT_WORDS-1:0] p, dft_t [OUTPUTS-1:0] b,
                                         dft_t [OUTPUTS-1:0] c);
    issue_t issue;
    logic [4:0] base;
    logic [3:0] re_index;
    logic [3:0] im_index;
    logic signed [SOL_MOMENT_W-1:0] weight;
    logic signed [SOL_DFT_W-1:0] value;
    logic negate;
    base = 5'(4 * pattern);
    re_index = {pattern[2:0], 1'b0};
    im_index = {pattern[2:0], 1'b1};
    case (term)
      2'd0: begin
        weight = skew ? p[base] : p[base+3];
        value  = skew ? (im ? c[im_index] : c[re_index]) : (im ? b[im_index] : b[re_index]);
        negate = 1'b0;
      end
      2'd1: begin
        weight = p[base+1];
        value  = skew ? (im ? b[im_index] : b[re_index]) : (im ? c[im_index] : c[re_index]);
        negate = 1'b1;
      end
      default: begin
        weight = p[base+2];
        value  = skew ? (im ? b[re_index] : b[im_index]) : (im ? c[re_index] : c[im_index]);
        negate = skew != im;
      end
    endcase
    issue = product_issue(32'(weight), 32'(value), negate);
    issue.first = term == 2'd0;
    issue.last = term == 2'd2;
    issue.tag = '{kind: TAG_ERROR, index: 5'({pattern[2:0], im})};
    return issue;
  endfunction

  always_comb begin
    issue_a = '0;
    issue_b = '0;
    if (gradient_active) begin
      issue_a =
          gradient_issue(gradient_phase, gradient_lane, count_word, alt_u_word, b_word, alt_b_word);
    end else if (transform_active) begin
      issue_a = transform_issue(TAG_TRANSFORM, dft_entry.out, dft_entry.first, dft_entry.last,
                                dft_entry.weight, b_term);
      issue_b = transform_issue(TAG_TRANSFORM, dft_entry.out, dft_entry.first, dft_entry.last,
                                dft_entry.weight, c_term);
    end else if (test_active) begin
      issue_a = test_issue(test_index[1:0], test_pattern_a, moment, sigma[test_pattern_a]);
      issue_b = test_issue(test_index[1:0], test_pattern_b, moment, sigma[test_pattern_b]);
    end else if (error_active && solved[error_pattern+1]) begin
      issue_a = error_issue(1'b0, error_pattern, error_im, error_term, moment, b_out, c_out);
      issue_b = error_issue(1'b1, error_pattern, error_im, error_term, moment, b_out, c_out);
    end else if (error_active && slot_inband) begin
      issue_a = transform_issue(TAG_INBAND, dft_entry.out, dft_entry.first, dft_entry.last,
                                dft_entry.weight, variance_term);
      issue_b = transform_issue(TAG_INBAND, dft_entry.out, dft_entry.first, dft_entry.last,
                                dft_entry.weight, msd_term);
    end
    if (lag_active[GRADIENT_LAG]) begin
      issue_b = gradient_issue(lag_phase[GRADIENT_LAG], lag_lane[GRADIENT_LAG], count_word,
                               alt_u_word, c_word, alt_c_word);
    end
  end

  bdl_loop_solver_mac #(
      .TAG_W(TAG_W)
  ) u_mac_a (
      .clk         (clk),
      .rst_n       (rst_n),
      .issue_valid (issue_a.valid),
      .issue_first (issue_a.first),
      .issue_last  (issue_a.last),
      .issue_round (issue_a.round),
      .issue_tag   (issue_a.tag),
      .issue_x     (issue_a.x),
      .issue_y     (issue_a.y),
      .issue_shift (issue_a.shift),
      .issue_negate(issue_a.negate),
      .result_valid(mac_a_valid),
      .result_tag  (mac_a_tag),
      .result_value(mac_a_value)
  );

  bdl_loop_solver_mac #(
      .TAG_W(TAG_W)
  ) u_mac_b (
      .clk         (clk),
      .rst_n       (rst_n),
      .issue_valid (issue_b.valid),
      .issue_first (issue_b.first),
      .issue_last  (issue_b.last),
      .issue_round (issue_b.round),
      .issue_tag   (issue_b.tag),
      .issue_x     (issue_b.x),
      .issue_y     (issue_b.y),
      .issue_shift (issue_b.shift),
      .issue_negate(issue_b.negate),
      .result_valid(mac_b_valid),
      .result_tag  (mac_b_tag),
      .result_value(mac_b_value)
  );

endmodule
