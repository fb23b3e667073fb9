// Widths and slicing of the out-of-band correlations.
package bdl_stats_oob_pkg;
  import bdl_pkg::*;
  import bdl_oob_taps_pkg::*;

  localparam int OOB_RESID_W = SAMPLE_W;  // r is clamped like a sample
  localparam int OOB_B_TERM_W = OOB_RESID_W + SAMPLE_W;
  localparam int OOB_C_TERM_W = OOB_RESID_W + DERIV_W;

  // Each slice filters the lanes of one counted beat in turn, one lane a
  // cycle, and is free again by the next counted beat.
  localparam int OOB_SLICE_LANES = OOB_DECIMATION < LANES ? OOB_DECIMATION : LANES;
  localparam int OOB_SLICES = LANES / OOB_SLICE_LANES;

endpackage
