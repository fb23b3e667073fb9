// Serial moment engine: lane transforms and moment sums of every pattern on a rotating ring.
module bdl_stats_sol_moment
  import bdl_pkg::*;
  import bdl_solver_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear_s0,  // first beat of a window
    input logic capture_s0,  // moment instant on this beat
    input logic capture_part_s0,
    input logic signed [1:0][LANES-1:0][SOL_UK_W-1:0] parts_uk_s0,
    input logic signed [1:0][LANES-1:0][SOL_VK_W-1:0] parts_vk_s0,
    input logic copy_s0,  // last beat of a completed window
    output logic [SOL_PATTERNS-1:0][3:0][ACC_W-1:0] bank_moment,
    output logic bank_sat,
    output logic settled_sat  // any moment sum saturated, for the bank to take
);

  // A sweep is loaded when the ring brings pattern 1 to the adder this many
  // cycles later, so each pattern's term meets its own sum.
  localparam int LOAD_AHEAD = 5;
  localparam logic [2:0] LOAD_SLOT = 3'(SOL_PATTERNS - LOAD_AHEAD);

  localparam int GROUP_U_W = SOL_UK_W + LANE_W + 1;
  localparam int GROUP_V_W = SOL_VK_W + LANE_W + 1;
  localparam int DFT_W = SOL_VK_W + LANE_W + TWIDDLE_SHIFT + 1;  // before the rounding shift
  localparam int Z_W = DFT_W - 6;  // both transforms in the width of the wider
  localparam int SPLIT_W = 12;  // low bits of the second factor
  localparam int FACTOR_HIGH_W = Z_W - SPLIT_W;
  localparam int PARTIAL_W = Z_W + SPLIT_W + 1;
  localparam int TERM_W = ACC_W + 1;
  localparam int LOW_W = ACC_W / 2;
  localparam int HIGH_W = TERM_W - LOW_W;
  localparam int MOMENTS = 4;  // P0, P1 re, P1 im, P2

  typedef logic signed [GROUP_U_W-1:0] group_u_t;
  typedef logic signed [GROUP_V_W-1:0] group_v_t;
  typedef logic signed [DFT_W-1:0] dft_t;
  typedef logic signed [Z_W-1:0] z_t;
  typedef logic signed [PARTIAL_W-1:0] partial_t;
  typedef logic [TERM_W-1:0] vector_t;

  typedef struct packed {
    logic [ACC_W-1:0] value;
    logic sat;
  } moment_t;

  typedef struct packed {
    logic [LOW_W-1:0] low;
    logic [1:0] carry;
    logic signed [HIGH_W-1:0] high;
    logic [HIGH_W-1:0] sum_high;
    logic [HIGH_W-1:0] carry_high;
    logic sat;
    logic add;
  } half_t;

  // TWIDDLE CLASSES
  // Every twiddle is 0 or +-one of four magnitudes. Lanes are summed by
  // magnitude first, so each transform needs four constant products.
  localparam int CLASSES = 4;
  localparam int MAGNITUDE[CLASSES] = '{16384, 15137, 11585, 6270};

  typedef struct packed {
    logic used;
    logic negate;
    logic [1:0] group;
  } lane_select_t;

  typedef lane_select_t [SOL_PATTERNS-1:0][1:0][LANES-1:0] select_table_t;

  // Real parts take cos and imaginary parts -sin, both at (m k) mod 16
  function automatic select_table_t build_select();
    select_table_t table_out;
    for (int pattern = 0; pattern < SOL_PATTERNS; pattern++) begin
      for (int part = 0; part < 2; part++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          logic [LANE_W-1:0] index;
          int value;
          int magnitude;
          index = LANE_W'((pattern + 1) * lane);
          value = part == 0 ? int'(TWIDDLE_COS[index]) : -int'(TWIDDLE_SIN[index]);
          magnitude = value < 0 ? -value : value;
          table_out[pattern][part][lane] = '0;
          for (int c = 0; c < CLASSES; c++) begin
            if (magnitude == MAGNITUDE[c]) begin
              table_out[pattern][part][lane] = '{used: 1'b1, negate: value < 0, group: 2'(c)};
            end
          end
        end
      end
    end
    return table_out;
  endfunction

  localparam select_table_t SELECT = build_select();

  // CAPTURE AND OPERANDS
  logic capture_full;
  logic load;
  logic [2:0] ring_slot;  // pattern index entering the adder
  logic [LANES-1:0][SOL_UK_W-1:0] capture_uk;
  logic [LANES-1:0][SOL_VK_W-1:0] capture_vk;
  logic [LANES-1:0][SOL_UK_W-1:0] operand_uk;
  logic [LANES-1:0][SOL_VK_W-1:0] operand_vk;
  logic sweep_active;
  logic [2:0] sweep_index;

  assign load = capture_full && ring_slot == LOAD_SLOT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_full <= 1'b0;
    end else if (clear_s0) begin
      capture_full <= 1'b0;
    end else if (capture_s0 || load) begin
      capture_full <= capture_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (capture_s0) begin
      capture_uk <= parts_uk_s0[capture_part_s0];
      capture_vk <= parts_vk_s0[capture_part_s0];
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      operand_uk <= capture_uk;
      operand_vk <= capture_vk;
    end
  end

  // A new window drops the sweep of an aborted one, so that none of its
  // terms reach the cleared sums.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active <= 1'b0;
      sweep_index  <= '0;
    end else if (clear_s0) begin
      sweep_active <= 1'b0;
      sweep_index  <= '0;
    end else if (load || sweep_active) begin
      sweep_active <= load || sweep_index != 3'd7;
      sweep_index  <= load ? 3'd0 : sweep_index + 3'd1;
    end
  end

  // GROUP SUMS
  logic [3:0] term_valid;  // sweep stages 1 to 4
  group_u_t [1:0][CLASSES-1:0] group_u_e1;
  group_v_t [1:0][CLASSES-1:0] group_v_e1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      term_valid <= '0;
    end else begin
      term_valid <= clear_s0 ? '0 : {term_valid[2:0], sweep_active};
    end
  end

  // Negated lanes enter inverted, and the ones they owe are a constant of
  // the pattern, the part and the group.
  typedef logic [LANE_W:0] ones_t;
  typedef ones_t [SOL_PATTERNS-1:0][1:0][CLASSES-1:0] ones_table_t;

  function automatic ones_table_t build_ones();
    ones_table_t table_out;
    table_out = '0;
    for (int pattern = 0; pattern < SOL_PATTERNS; pattern++) begin
      for (int part = 0; part < 2; part++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          lane_select_t select;
          select = SELECT[pattern][part][lane];
          if (select.used && select.negate) begin
            table_out[pattern][part][select.group] = table_out[pattern][part][select.group] + 1'b1;
          end
        end
      end
    end
    return table_out;
  endfunction

  localparam ones_table_t ONES = build_ones();

  function automatic group_v_t lane_sum(group_v_t [LANES-1:0] terms, ones_t ones);
    group_v_t [LANES-1:0] level;
    level = terms;
    for (int width = LANES / 2; width >= 1; width = width / 2) begin
      for (int index = 0; index < width; index++) begin
        level[index] = level[2*index] + level[2*index+1];
      end
    end
    return level[0] + GROUP_V_W'(ones);
  endfunction

  group_u_t [1:0][CLASSES-1:0] group_u_next;
  group_v_t [1:0][CLASSES-1:0] group_v_next;

  always_comb begin
    for (int part = 0; part < 2; part++) begin
      for (int c = 0; c < CLASSES; c++) begin
        group_v_t [LANES-1:0] terms_u;
        group_v_t [LANES-1:0] terms_v;
        for (int lane = 0; lane < LANES; lane++) begin
          lane_select_t select;
          select = SELECT[sweep_index][part][lane];
          terms_u[lane] = '0;
          terms_v[lane] = '0;
          if (select.used && select.group == 2'(c)) begin
            terms_u[lane] = GROUP_V_W'($signed(operand_uk[lane])) ^ {GROUP_V_W{select.negate}};
            terms_v[lane] = GROUP_V_W'($signed(operand_vk[lane])) ^ {GROUP_V_W{select.negate}};
          end
        end
        group_u_next[part][c] = GROUP_U_W'(lane_sum(terms_u, ONES[sweep_index][part][c]));
        group_v_next[part][c] = lane_sum(terms_v, ONES[sweep_index][part][c]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sweep_active) begin
      group_u_e1 <= group_u_next;
      group_v_e1 <= group_v_next;
    end
  end

  // TRANSFORMS
  // The model rounds the transform of 256 x the lane parts by 14 bits, which
  // is the transform of the parts rounded by 6.
  function automatic dft_t scaled(logic signed [GROUP_V_W-1:0] group, int c);
    dft_t value;
    value = DFT_W'(group);
    case (c)
      0: return value <<< 14;
      1: return (value <<< 14) - (value <<< 10) - (value <<< 8) + (value <<< 5) + value;
      2:
      return (value <<< 13) + (value <<< 11) + (value <<< 10) + (value <<< 8) + (value <<< 6) +
          value;
      default: return (value <<< 13) - (value <<< 11) + (value <<< 7) - (value <<< 1);
    endcase
  endfunction

  function automatic z_t transform(logic [CLASSES-1:0][GROUP_V_W-1:0] groups);
    dft_t total;
    total = DFT_W'(32);
    for (int c = 0; c < CLASSES; c++) total = total + scaled(groups[c], c);
    return Z_W'(total >>> 6);
  endfunction

  z_t [1:0] z_e2;  // re, im of the y parts
  z_t [1:0] w_e2;  // re, im of the d parts
  z_t [1:0] z_next;
  z_t [1:0] w_next;

  always_comb begin
    for (int part = 0; part < 2; part++) begin
      logic [CLASSES-1:0][GROUP_V_W-1:0] groups_u;
      for (int c = 0; c < CLASSES; c++) groups_u[c] = GROUP_V_W'(group_u_e1[part][c]);
      z_next[part] = transform(groups_u);
      w_next[part] = transform(group_v_e1[part]);
    end
  end

  always_ff @(posedge clk) begin
    if (term_valid[0]) begin
      z_e2 <= z_next;
      w_e2 <= w_next;
    end
  end

  // PARTIAL PRODUCTS
  // Each product a b is kept as a b_high 2^12 + a b_low.
  localparam int PRODUCTS = 8;
  partial_t [PRODUCTS-1:0] high_e3;
  partial_t [PRODUCTS-1:0] low_e3;
  partial_t [PRODUCTS-1:0] high_next;
  partial_t [PRODUCTS-1:0] low_next;
  z_t [PRODUCTS-1:0] factor_a;
  z_t [PRODUCTS-1:0] factor_b;

  // Products in pairs: P0, P1 re, P1 im (second negated), P2
  assign factor_a = {w_e2[1], w_e2[0], z_e2[0], z_e2[1], z_e2[1], z_e2[0], z_e2[1], z_e2[0]};
  assign factor_b = {w_e2[1], w_e2[0], w_e2[1], w_e2[0], w_e2[1], w_e2[0], z_e2[1], z_e2[0]};

  always_comb begin
    for (int product = 0; product < PRODUCTS; product++) begin
      logic signed [FACTOR_HIGH_W-1:0] factor_high;
      logic signed [SPLIT_W:0] factor_low;
      factor_high = factor_b[product][Z_W-1:SPLIT_W];
      factor_low = {1'b0, factor_b[product][SPLIT_W-1:0]};
      high_next[product] = PARTIAL_W'(factor_a[product]) * PARTIAL_W'(factor_high);
      low_next[product] = PARTIAL_W'(factor_a[product]) * PARTIAL_W'(factor_low);
    end
  end

  always_ff @(posedge clk) begin
    if (term_valid[1]) begin
      high_e3 <= high_next;
      low_e3  <= low_next;
    end
  end

  // CARRY-SAVE TERMS
  // Four partial products reduce to a sum and a carry vector at the full
  // width. A negated pair enters inverted, with its two ones in the free
  // carry bits.
  function automatic vector_t extend(partial_t value, int shift);
    return vector_t'($signed(TERM_W'(value)) <<< shift);
  endfunction

  function automatic logic [TERM_W-2:0] majority(vector_t a, vector_t b, vector_t c);
    return (TERM_W - 1)'((a & b) | (a & c) | (b & c));
  endfunction

  vector_t [MOMENTS-1:0] sum_e4;
  vector_t [MOMENTS-1:0] carry_e4;
  vector_t [MOMENTS-1:0] sum_next;
  vector_t [MOMENTS-1:0] carry_next;

  always_comb begin
    for (int moment = 0; moment < MOMENTS; moment++) begin
      vector_t a;
      vector_t b;
      vector_t c;
      vector_t d;
      vector_t first_sum;
      vector_t first_carry;
      logic negate;
      negate = moment == 2;
      a = extend(high_e3[2*moment], SPLIT_W);
      b = extend(low_e3[2*moment], 0);
      c = extend(high_e3[2*moment+1], SPLIT_W);
      d = extend(low_e3[2*moment+1], 0);
      if (negate) begin
        c = ~c;
        d = ~d;
      end
      first_sum = a ^ b ^ c;
      first_carry = {majority(a, b, c), negate};
      sum_next[moment] = first_sum ^ first_carry ^ d;
      carry_next[moment] = {majority(first_sum, first_carry, d), negate};
    end
  end

  always_ff @(posedge clk) begin
    if (term_valid[2]) begin
      sum_e4   <= sum_next;
      carry_e4 <= carry_next;
    end
  end

  // RING
  // The eight patterns circulate through two adder stages and six holding
  // stages, one stage a cycle. A sum that leaves the range is set to its
  // bound and stops.
  localparam logic [ACC_W-1:0] ACC_MAX = {1'b0, {(ACC_W - 1) {1'b1}}};
  localparam logic [ACC_W-1:0] ACC_MIN = {1'b1, {(ACC_W - 1) {1'b0}}};

  logic [3:0] clear_left;
  logic clearing;
  half_t [MOMENTS-1:0] half_r0;
  half_t [MOMENTS-1:0] half_next;
  moment_t [MOMENTS-1:0] ring[1:7];
  moment_t [MOMENTS-1:0] resolved;

  assign clearing = clear_left != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_left <= '0;
      ring_slot  <= '0;
    end else begin
      if (clear_s0) begin
        clear_left <= 4'(SOL_PATTERNS);
      end else if (clearing) begin
        clear_left <= clear_left - 4'd1;
      end
      ring_slot <= clear_s0 ? LOAD_SLOT : ring_slot + 3'd1;
    end
  end

  // Low word
  always_comb begin
    for (int moment = 0; moment < MOMENTS; moment++) begin
      moment_t entry;
      logic add;
      logic [LOW_W+1:0] low_sum;
      entry = clearing ? '0 : ring[7][moment];
      add = term_valid[3] && !entry.sat;
      low_sum = (LOW_W + 2)'(entry.value[LOW_W-1:0]) +
          (add ? (LOW_W + 2)'(sum_e4[moment][LOW_W-1:0]) : '0) +
          (add ? (LOW_W + 2)'(carry_e4[moment][LOW_W-1:0]) : '0);
      half_next[moment].low = low_sum[LOW_W-1:0];
      half_next[moment].carry = low_sum[LOW_W+1:LOW_W];
      half_next[moment].high = HIGH_W'($signed(entry.value[ACC_W-1:LOW_W]));
      half_next[moment].sum_high = add ? sum_e4[moment][TERM_W-1:LOW_W] : '0;
      half_next[moment].carry_high = add ? carry_e4[moment][TERM_W-1:LOW_W] : '0;
      half_next[moment].sat = entry.sat;
      half_next[moment].add = add;
    end
  end

  // High word and range
  always_comb begin
    for (int moment = 0; moment < MOMENTS; moment++) begin
      logic [HIGH_W-1:0] high_sum;
      high_sum = half_r0[moment].high + half_r0[moment].sum_high + half_r0[moment].carry_high +
          HIGH_W'(half_r0[moment].carry);
      resolved[moment].value = {high_sum[HIGH_W-2:0], half_r0[moment].low};
      resolved[moment].sat = half_r0[moment].sat;
      if (half_r0[moment].add && high_sum[HIGH_W-1] != high_sum[HIGH_W-2]) begin
        resolved[moment].value = high_sum[HIGH_W-1] ? ACC_MIN : ACC_MAX;
        resolved[moment].sat   = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    half_r0 <= half_next;
    ring[1] <= resolved;
    for (int stage = 2; stage <= 7; stage++) ring[stage] <= ring[stage-1];
  end

  // BANK
  // A window runs 2^w beats from the ring's restart, so on its last beat
  // every stage holds a known pattern and the bank takes all eight at once.
  // The ring has been still since the last moment instant, 119 beats before.
  localparam logic [2:0] LAST_SLOT = LOAD_SLOT - 3'd2;  // pattern in the last stage

  moment_t [SOL_PATTERNS-1:0][MOMENTS-1:0] settled;

  always_comb begin
    for (int moment = 0; moment < MOMENTS; moment++) begin
      settled[LAST_SLOT+3'd7][moment].value = {
        half_r0[moment].high[ACC_W-LOW_W-1:0], half_r0[moment].low
      };
      settled[LAST_SLOT+3'd7][moment].sat = half_r0[moment].sat;
    end
    for (int stage = 1; stage <= 7; stage++) begin
      settled[LAST_SLOT+3'(7-stage)] = ring[stage];
    end
    settled_sat = 1'b0;
    for (int pattern = 0; pattern < SOL_PATTERNS; pattern++) begin
      for (int moment = 0; moment < MOMENTS; moment++) begin
        settled_sat = settled_sat || settled[pattern][moment].sat;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (copy_s0) begin
      for (int pattern = 0; pattern < SOL_PATTERNS; pattern++) begin
        for (int moment = 0; moment < MOMENTS; moment++) begin
          bank_moment[pattern][moment] <= settled[pattern][moment].value;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_sat <= 1'b0;
    end else if (copy_s0) begin
      bank_sat <= settled_sat;
    end
  end

endmodule
