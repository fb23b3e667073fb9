// Buffer macro seen only through its ports, with the write data masked outside writes.
module fakeram7_256x256 (
    output logic [255:0] rd_out,
    input  logic [  7:0] addr_in,
    input  logic         we_in,
    input  logic [255:0] wd_in,
    input  logic         clk,
    input  logic         ce_in
);

  logic [255:0] wd_gated;

  // The macro stores wd_in only when ce_in and we_in are both high
  assign wd_gated = ce_in && we_in ? wd_in : '0;

  fakeram7_256x256_array u_array (
      .rd_out (rd_out),
      .addr_in(addr_in),
      .we_in  (we_in),
      .wd_in  (wd_gated),
      .clk    (clk),
      .ce_in  (ce_in)
  );

endmodule

module fakeram7_256x256_array (
    output logic [255:0] rd_out,
    input  logic [  7:0] addr_in,
    input  logic         we_in,
    input  logic [255:0] wd_in,
    input  logic         clk,
    input  logic         ce_in
);
endmodule
