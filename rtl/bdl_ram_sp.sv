// Single-port 1024 x 256 buffer RAM on four ASAP7 fakeram macros.
module bdl_ram_sp
  import bdl_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      ram_request,     // one read or one write
    input  logic                      ram_write,
    input  logic [   SNAP_ADDR_W-1:0] ram_addr,
    input  logic [LANES*SAMPLE_W-1:0] ram_write_data,
    output logic [LANES*SAMPLE_W-1:0] ram_read_data    // the cycle after a read
);

  localparam int WIDTH = LANES * SAMPLE_W;
  localparam int MACRO_ADDR_W = 8;
  localparam int BANK_W = SNAP_ADDR_W - MACRO_ADDR_W;
  localparam int BANKS = 1 << BANK_W;

  logic [BANK_W-1:0] bank;
  logic [BANK_W-1:0] read_bank;
  logic [BANKS-1:0] bank_enable;
  logic [BANKS-1:0][WIDTH-1:0] bank_data;

  assign bank = ram_addr[SNAP_ADDR_W-1:MACRO_ADDR_W];

  always_comb begin
    bank_enable = '0;
    bank_enable[bank] = ram_request;
  end

  // MACROS
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    fakeram7_256x256 u_macro (
        .rd_out (bank_data[b]),
        .addr_in(ram_addr[MACRO_ADDR_W-1:0]),
        .we_in  (ram_write),
        .wd_in  (ram_write_data),
        .clk    (clk),
        .ce_in  (bank_enable[b])
    );
  end

  // READ SELECT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_bank <= '0;
    end else if (ram_request && !ram_write) begin
      read_bank <= bank;
    end
  end

  assign ram_read_data = bank_data[read_bank];

endmodule
