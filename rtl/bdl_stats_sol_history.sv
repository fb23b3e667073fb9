// Sample history aligned to the low instant, so that every tap of G reads a fixed stage.
module bdl_stats_sol_history
  import bdl_pkg::*;
#(
    parameter int WIDTH        = 15,
    parameter int SPAN         = 201,  // stages, the first one at sample j - 96
    parameter int ARRIVAL_BASE = 176   // stage of arrival 0 at offset 0
) (
    input logic clk,
    input logic load,
    input logic advance_step,  // next instant one lane on, 17 samples
    input logic advance_wrap,  // lane 7 to lane 0 of the next beat, 9 samples
    input logic [2:0] offset,  // lane of the next low instant
    input logic [WIDTH-1:0] arrival[2*LANES],  // two newest beats, older one first
    output logic [WIDTH-1:0] history[SPAN]
);

  // Stages from here on take the arriving beats at the offset of the next
  // instant, the others shift by one of three fixed distances.
  localparam int LOAD_FIRST = SPAN - LANES - 1;

  for (genvar stage = 0; stage < SPAN; stage++) begin : g_stage
    logic [WIDTH-1:0] source;

    if (stage < LOAD_FIRST) begin : g_shift
      // Holding by a whole beat (16 samples) is the third source. It lets
      // the history wait for a restarted phase without a wider multiplexer.
      always_comb begin
        if (advance_wrap) source = history[stage+LANES/2+1];
        else if (advance_step) source = history[stage+LANES+1];
        else source = history[stage+LANES];
      end
    end else begin : g_load
      assign source = arrival[stage-ARRIVAL_BASE+int'(offset)];
    end

    always_ff @(posedge clk) begin
      if (load) history[stage] <= source;
    end
  end

endmodule
