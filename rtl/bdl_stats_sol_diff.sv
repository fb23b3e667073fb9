// Antisymmetric differentiator across the lanes of a statistics-path beat, three stages.
module bdl_stats_sol_diff
  import bdl_pkg::*;
#(
    parameter int HALF = DIFF_HALF,
    parameter logic signed [DIFF_COEF_W-1:0] TAP[1:HALF] = DIFF_TAP  // at 2^-15
) (
    input logic clk,

    input sample_t [LANES-1:0] next_beat,
    input sample_t [LANES-1:0] current_beat,
    input sample_t [LANES-1:0] prior_beat,
    input logic                prior_valid,   // a beat preceded the current one

    output deriv_t [LANES-1:0] deriv  // of the current beat, three cycles later
);

  sample_t [LANES-1:0][HALF:1] next_sample;
  sample_t [LANES-1:0][HALF:1] prior_sample;

  // WINDOWS
  // Lane k reaches lanes k-HALF to k+HALF, across the beats either side. A
  // beat with no beat before it sees zeros there.
  for (genvar k = 0; k < LANES; k++) begin : g_window
    for (genvar i = 1; i <= HALF; i++) begin : g_tap
      if (k + i < LANES) begin : g_next_here
        assign next_sample[k][i] = current_beat[k+i];
      end else begin : g_next_beat
        assign next_sample[k][i] = next_beat[k+i-LANES];
      end

      if (k >= i) begin : g_prior_here
        assign prior_sample[k][i] = current_beat[k-i];
      end else begin : g_prior_beat
        assign prior_sample[k][i] = prior_valid ? prior_beat[k-i+LANES] : '0;
      end
    end
  end

  // LANES
  for (genvar k = 0; k < LANES; k++) begin : g_lane
    bdl_stats_sol_diff_lane #(
        .HALF(HALF),
        .TAP (TAP)
    ) u_lane (
        .clk         (clk),
        .next_sample (next_sample[k]),
        .prior_sample(prior_sample[k]),
        .deriv       (deriv[k])
    );
  end

endmodule
