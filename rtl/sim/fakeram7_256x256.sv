// Simulation model of the ASAP7 fakeram7_256x256 macro, replaced by the macro in synthesis.
module fakeram7_256x256 (
    output logic [255:0] rd_out,
    input  logic [  7:0] addr_in,
    input  logic         we_in,
    input  logic [255:0] wd_in,
    input  logic         clk,
    input  logic         ce_in
);

  // The array has no initial value, so a row read before its first write
  // returns whatever the simulator starts it with.
  logic [255:0] mem[256];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
  end

  // The output is only defined on the cycle after a read
  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
