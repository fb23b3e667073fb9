// Reset synchronizer, asserted asynchronously and released on the clock.
module bdl_reset_sync (
    input  logic clk,
    input  logic rst_async_n,
    output logic rst_sync_n
);

  // This is the only synchronizer in the design. A hardened cell from the
  // standard-cell library replaces these two flops at implementation.
  logic meta_n;

  always_ff @(posedge clk or negedge rst_async_n) begin
    if (!rst_async_n) begin
      meta_n <= 1'b0;
      rst_sync_n <= 1'b0;
    end else begin
      meta_n <= 1'b1;
      rst_sync_n <= meta_n;
    end
  end

endmodule
