// Formats and readout map of the out-of-band solver statistics.
package bdl_solver_pkg;
  import bdl_pkg::*;

  // RESIDUAL FILTER
  localparam int SOL_HALF = 96;  // G spans samples j - 96 to j + 96
  localparam int SOL_TAPS = 2 * SOL_HALF + 1;
  localparam int SOL_INSTANTS_PER_BEAT = 2;  // lanes p and p + 8
  localparam int SOL_MARGIN = 9;  // beats left out at each end of a window
  localparam int SOL_MOMENT_EVERY = 16;  // instants per moment instant

  // ARITHMETIC
  localparam int SOL_OPERAND_DROP = 2;  // y and d rounded by 2 bits before G
  localparam int SOL_TERM_SHIFT = 6;  // each signed-digit term rounded to 4 guard bits
  localparam int SOL_GUARD = 4;  // lane sums rounded by 4 bits
  localparam int SOL_LANE_DROP = 8;  // lane parts rounded by 8 more bits before products
  localparam int SOL_U_W = 21;  // u, the sum of the lane parts
  localparam int SOL_UK_W = 10;  // u_k after the lane drop
  localparam int SOL_VK_W = 12;  // v_k after the lane drop
  localparam int SOL_DIFF_HALF = 16;  // statistics' own differentiator, 33 taps (corrector)
  localparam int SOL_HELD_W = 16;  // held gain and skew applied in the statistics path

  // WINDOW FLAGS OF A BEAT
  typedef struct packed {
    logic win_start;
    logic win_last;
    logic win_abort;
  } sol_window_t;

  // LOOP ARITHMETIC
  localparam int SOL_GRADIENT_W = 70;  // N B - (Nyquist sums) before the shift
  localparam int SOL_STAT_W = 24;  // B and C after the common normalizing shift
  localparam int SOL_MOMENT_W = 24;  // moments after each pattern's normalizing shift
  localparam int SOL_SIGMA_W = 31;  // C0 at a pattern's moment scale, saturated
  localparam int SOL_DFT_W = 28;  // b_m and c_m
  localparam int SOL_ERROR_W = 56;  // e_G and e_T
  localparam int SOL_WANTED_W = 36;  // wanted gain and total skew, beyond the clamps
  localparam int SOL_PATTERNS = 8;
  localparam int TWIDDLE_SHIFT = 14;

  // ENGINE RESULT TAGS
  localparam int SOL_TAG_W = 8;

  typedef enum logic [2:0] {
    TAG_GRADIENT,
    TAG_INBAND,
    TAG_TRANSFORM,
    TAG_BOUND,  // P2 sigma
    TAG_POWER,  // P0 P2
    TAG_CROSS,  // -(p1r^2 + p1i^2)
    TAG_ERROR
  } sol_tag_kind_e;

  typedef struct packed {
    sol_tag_kind_e kind;
    logic [SOL_TAG_W-4:0] index;
  } sol_tag_t;

  // cos and sin of 2 pi k / 16 at 2^14
  localparam logic signed [15:0] TWIDDLE_COS[16] = '{
      16'sd16384,
      16'sd15137,
      16'sd11585,
      16'sd6270,
      16'sd0,
      -16'sd6270,
      -16'sd11585,
      -16'sd15137,
      -16'sd16384,
      -16'sd15137,
      -16'sd11585,
      -16'sd6270,
      16'sd0,
      16'sd6270,
      16'sd11585,
      16'sd15137
  };
  localparam logic signed [15:0] TWIDDLE_SIN[16] = '{
      16'sd0,
      16'sd6270,
      16'sd11585,
      16'sd15137,
      16'sd16384,
      16'sd15137,
      16'sd11585,
      16'sd6270,
      16'sd0,
      -16'sd6270,
      -16'sd11585,
      -16'sd15137,
      -16'sd16384,
      -16'sd15137,
      -16'sd11585,
      -16'sd6270
  };

  // READOUT BANK
  // One 56-bit word per address, read by the loop through its own port.
  localparam int SOL_ADDR_W = 7;
  localparam int SOL_ADDR_B = 0;  // B_k at 0 + k
  localparam int SOL_ADDR_C = 16;  // C_k at 16 + k
  localparam int SOL_ADDR_ALT_B = 32;  // sum of (-1)^j u_k at 32 + k
  localparam int SOL_ADDR_ALT_C = 48;  // sum of (-1)^j v_k at 48 + k
  localparam int SOL_ADDR_ALT_U = 64;  // sum of (-1)^j u
  localparam int SOL_ADDR_COUNT = 65;  // instants N of the window
  localparam int SOL_ADDR_MOMENT = 72;  // 72 + 4 (m - 1) + {P0, P1 re, P1 im, P2}
  localparam int SOL_ADDRS = SOL_ADDR_MOMENT + 4 * SOL_PATTERNS;

  // SUMS
  // B and C are kept without the factor 256 of the lane drop. The 2^55 bound
  // of the model's sums is then exactly the range of SOL_B_SUM_W bits.
  localparam int SOL_B_SUM_W = ACC_W - SOL_LANE_DROP;
  localparam int SOL_ALT_U_W = SOL_U_W + 2 + WIN_LOG2_MAX;  // sum of (-1)^j u
  localparam int SOL_ALT_B_W = SOL_UK_W + 2 + WIN_LOG2_MAX;  // sum of (-1)^j u_k over 256
  localparam int SOL_ALT_C_W = SOL_VK_W + 2 + WIN_LOG2_MAX;  // sum of (-1)^j v_k over 256
  localparam int SOL_SUM_LOW_W = 24;  // low word of the split sums

endpackage
