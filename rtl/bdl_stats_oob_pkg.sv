// Residual filter taps and decimation of the out-of-band statistics.
package bdl_stats_oob_pkg;

  // RESIDUAL FILTER
  // Placeholder response until the specified taps are in: a triangle window
  // moved to Nyquist, h[i] = (-1)^i (33 - i), which is symmetric and has a
  // non-negative response.
  localparam int OOB_HALF = 32;  // taps h[-32] to h[32]
  localparam int OOB_TAP_W = 16;
  localparam int OOB_TAP_SHIFT = 10;  // taps in units of 2^-10
  localparam int OOB_RESID_W = 18;  // r after rounding and saturation
  localparam logic signed [OOB_TAP_W-1:0] OOB_TAP[0:OOB_HALF] = '{
      16'sd33,
      -16'sd32,
      16'sd31,
      -16'sd30,
      16'sd29,
      -16'sd28,
      16'sd27,
      -16'sd26,
      16'sd25,
      -16'sd24,
      16'sd23,
      -16'sd22,
      16'sd21,
      -16'sd20,
      16'sd19,
      -16'sd18,
      16'sd17,
      -16'sd16,
      16'sd15,
      -16'sd14,
      16'sd13,
      -16'sd12,
      16'sd11,
      -16'sd10,
      16'sd9,
      -16'sd8,
      16'sd7,
      -16'sd6,
      16'sd5,
      -16'sd4,
      16'sd3,
      -16'sd2,
      16'sd1
  };

  // DECIMATION
  // The correlations take every OOB_DECIM-th beat of a window, starting with
  // its first beat.
  localparam int OOB_DECIM = 4;

endpackage
