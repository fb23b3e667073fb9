// Products and Nyquist sums of one lane's parts at the two instants of a beat.
module bdl_stats_sol_lane
  import bdl_pkg::*;
  import bdl_solver_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic instant_s0,  // both parts of the beat are instants
    input logic negate_s0,  // odd phase, (-1)^j = -1
    input logic signed [1:0][SOL_U_W-1:0] parts_u_s0,
    input logic signed [1:0][SOL_UK_W-1:0] parts_uk_s0,
    input logic signed [1:0][SOL_VK_W-1:0] parts_vk_s0,
    input logic clear_s2,
    input logic add_s2,
    output logic signed [SOL_B_SUM_W-1:0] b_sum,  // sum of u u_k
    output logic b_sat,
    output logic b_negative,
    output logic signed [SOL_B_SUM_W-1:0] c_sum,  // sum of u v_k
    output logic c_sat,
    output logic c_negative,
    output logic signed [SOL_ALT_B_W-1:0] alt_b_sum,  // sum of (-1)^j u_k
    output logic signed [SOL_ALT_C_W-1:0] alt_c_sum  // sum of (-1)^j v_k
);

  // u is split so that each partial product is no wider than 11 x 12 bits
  localparam int U_LOW_W = 10;
  localparam int U_HIGH_W = SOL_U_W - U_LOW_W;
  localparam int B_PART_W = U_HIGH_W + SOL_UK_W;
  localparam int C_PART_W = U_HIGH_W + SOL_VK_W;
  localparam int B_TERM_W = SOL_U_W + SOL_UK_W + 1;
  localparam int C_TERM_W = SOL_U_W + SOL_VK_W + 1;
  localparam int ALT_B_TERM_W = SOL_UK_W + 2;
  localparam int ALT_C_TERM_W = SOL_VK_W + 2;

  // PARTIAL PRODUCTS
  typedef logic signed [U_HIGH_W-1:0] u_half_t;
  typedef logic signed [SOL_UK_W-1:0] uk_t;
  typedef logic signed [SOL_VK_W-1:0] vk_t;
  typedef logic signed [B_PART_W-1:0] b_part_t;
  typedef logic signed [C_PART_W-1:0] c_part_t;

  u_half_t [1:0] u_high_s0;
  u_half_t [1:0] u_low_s0;  // low bits, zero-extended
  uk_t [1:0] uk_s0;
  vk_t [1:0] vk_s0;
  logic signed [ALT_B_TERM_W-1:0] alt_b_pair_s0;
  logic signed [ALT_C_TERM_W-1:0] alt_c_pair_s0;

  always_comb begin
    for (int part = 0; part < 2; part++) begin
      u_high_s0[part] = parts_u_s0[part][SOL_U_W-1:U_LOW_W];
      u_low_s0[part]  = U_HIGH_W'({1'b0, parts_u_s0[part][U_LOW_W-1:0]});
      uk_s0[part]     = parts_uk_s0[part];
      vk_s0[part]     = parts_vk_s0[part];
    end
    alt_b_pair_s0 = ALT_B_TERM_W'(uk_s0[0]) + ALT_B_TERM_W'(uk_s0[1]);
    alt_c_pair_s0 = ALT_C_TERM_W'(vk_s0[0]) + ALT_C_TERM_W'(vk_s0[1]);
  end

  b_part_t [1:0] b_high_s1;
  b_part_t [1:0] b_low_s1;
  c_part_t [1:0] c_high_s1;
  c_part_t [1:0] c_low_s1;
  logic signed [ALT_B_TERM_W-1:0] alt_b_term_s1;
  logic signed [ALT_C_TERM_W-1:0] alt_c_term_s1;

  always_ff @(posedge clk) begin
    if (instant_s0) begin
      for (int part = 0; part < 2; part++) begin
        b_high_s1[part] <= B_PART_W'(u_high_s0[part]) * B_PART_W'(uk_s0[part]);
        b_low_s1[part]  <= B_PART_W'(u_low_s0[part]) * B_PART_W'(uk_s0[part]);
        c_high_s1[part] <= C_PART_W'(u_high_s0[part]) * C_PART_W'(vk_s0[part]);
        c_low_s1[part]  <= C_PART_W'(u_low_s0[part]) * C_PART_W'(vk_s0[part]);
      end
      alt_b_term_s1 <= negate_s0 ? -alt_b_pair_s0 : alt_b_pair_s0;
      alt_c_term_s1 <= negate_s0 ? -alt_c_pair_s0 : alt_c_pair_s0;
    end
  end

  // TERMS
  logic instant_s1;
  logic signed [B_TERM_W-1:0] b_term_s2;
  logic signed [C_TERM_W-1:0] c_term_s2;
  logic signed [ALT_B_TERM_W-1:0] alt_b_term_s2;
  logic signed [ALT_C_TERM_W-1:0] alt_c_term_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      instant_s1 <= 1'b0;
    end else begin
      instant_s1 <= instant_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (instant_s1) begin
      b_term_s2 <= (B_TERM_W'(b_high_s1[0]) <<< U_LOW_W) + (B_TERM_W'(b_high_s1[1]) <<< U_LOW_W) +
          B_TERM_W'(b_low_s1[0]) + B_TERM_W'(b_low_s1[1]);
      c_term_s2 <= (C_TERM_W'(c_high_s1[0]) <<< U_LOW_W) + (C_TERM_W'(c_high_s1[1]) <<< U_LOW_W) +
          C_TERM_W'(c_low_s1[0]) + C_TERM_W'(c_low_s1[1]);
      alt_b_term_s2 <= alt_b_term_s1;
      alt_c_term_s2 <= alt_c_term_s1;
    end
  end

  // ACCUMULATORS
  bdl_stats_sol_acc #(
      .TERM_W  (B_TERM_W),
      .SUM_W   (SOL_B_SUM_W),
      .LOW_W   (SOL_SUM_LOW_W),
      .SATURATE(1'b1)
  ) u_b (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear_s2),
      .add            (add_s2),
      .term           (b_term_s2),
      .result         (b_sum),
      .result_sat     (b_sat),
      .result_negative(b_negative)
  );

  bdl_stats_sol_acc #(
      .TERM_W  (C_TERM_W),
      .SUM_W   (SOL_B_SUM_W),
      .LOW_W   (SOL_SUM_LOW_W),
      .SATURATE(1'b1)
  ) u_c (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear_s2),
      .add            (add_s2),
      .term           (c_term_s2),
      .result         (c_sum),
      .result_sat     (c_sat),
      .result_negative(c_negative)
  );

  // Nyquist sums never reach their width, so they carry no flag.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] alt_sat;
  logic [1:0] alt_negative;
  /* verilator lint_on UNUSEDSIGNAL */

  bdl_stats_sol_acc #(
      .TERM_W  (ALT_B_TERM_W),
      .SUM_W   (SOL_ALT_B_W),
      .LOW_W   (SOL_SUM_LOW_W),
      .SATURATE(1'b0)
  ) u_alt_b (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear_s2),
      .add            (add_s2),
      .term           (alt_b_term_s2),
      .result         (alt_b_sum),
      .result_sat     (alt_sat[0]),
      .result_negative(alt_negative[0])
  );

  bdl_stats_sol_acc #(
      .TERM_W  (ALT_C_TERM_W),
      .SUM_W   (SOL_ALT_C_W),
      .LOW_W   (SOL_SUM_LOW_W),
      .SATURATE(1'b0)
  ) u_alt_c (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear_s2),
      .add            (add_s2),
      .term           (alt_c_term_s2),
      .result         (alt_c_sum),
      .result_sat     (alt_sat[1]),
      .result_negative(alt_negative[1])
  );

endmodule
