`timescale 1ns / 1ps

module bdl_gate_reset_tb #(
    parameter bit TRIM_ONLY   = 1'b1,
    parameter int RESET_EDGES = 5,
    parameter int RUN_EDGES   = 1100
);

  // Icarus cannot read bdl_pkg, so the port widths are repeated here
  localparam int LANES = 16;
  localparam int CODE_W = 12;
  localparam int SAMPLE_W = 16;
  localparam int DTC_W = 7;
  localparam int TUSER_W = 21;
  localparam int APB_ADDR_W = 16;
  localparam int APB_DATA_W = 32;

  localparam int HALF_PERIOD = 5;  // ns
  localparam int OUTPUTS = 8;
  localparam int TDATA = OUTPUTS - 1;  // reported, last in the table
  localparam int APB_WAIT_LIMIT = 8;

  // PORTS
  logic clk;
  logic rst_n;
  logic [LANES*CODE_W-1:0] adc_code;
  logic [LANES-1:0] adc_ovr;
  logic sysref;
  logic m_axis_tvalid;
  logic [LANES*SAMPLE_W-1:0] m_axis_tdata;
  logic [TUSER_W-1:0] m_axis_tuser;
  logic [LANES*DTC_W-1:0] dtc_code;
  logic [LANES-1:0] dtc_update;
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [APB_DATA_W-1:0] prdata;
  logic pslverr;
  logic irq;

  bdl_top u_top (
      .clk          (clk),
      .rst_n        (rst_n),
      .adc_code     (adc_code),
      .adc_ovr      (adc_ovr),
      .sysref       (sysref),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .dtc_code     (dtc_code),
      .dtc_update   (dtc_update),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .pready       (pready),
      .prdata       (prdata),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  // X TRACKING
  string output_name[OUTPUTS] = '{
      "m_axis_tvalid",
      "m_axis_tuser",
      "dtc_update",
      "dtc_code",
      "pready",
      "pslverr",
      "irq",
      "m_axis_tdata"
  };
  bit output_known[OUTPUTS];
  bit power_known[OUTPUTS];  // known before rst_n fell
  bit reset_known[OUTPUTS];  // known on every sample while rst_n was low
  int known_from[OUTPUTS];  // edges after release, -1 while unknown
  int x_samples[OUTPUTS];
  int last_x_edge[OUTPUTS];

  bit in_reset;
  int edge_count;  // edges after rst_n rose
  int errors;
  logic last_pready;
  logic last_pslverr;
  logic [APB_DATA_W-1:0] last_prdata;

  function automatic void read_outputs();
    output_known[0] = !$isunknown(m_axis_tvalid);
    output_known[1] = !$isunknown(m_axis_tuser);
    output_known[2] = !$isunknown(dtc_update);
    output_known[3] = !$isunknown(dtc_code);
    output_known[4] = !$isunknown(pready);
    output_known[5] = !$isunknown(pslverr);
    output_known[6] = !$isunknown(irq);
    output_known[TDATA] = !$isunknown(m_axis_tdata);
    last_pready = pready;
    last_pslverr = pslverr;
    last_prdata = prdata;
  endfunction

  function automatic void sample_outputs();
    read_outputs();
    for (int i = 0; i < OUTPUTS; i++) begin
      if (in_reset) begin
        reset_known[i] &= output_known[i];
      end else if (!output_known[i]) begin
        known_from[i] = -1;
        x_samples[i]++;
        last_x_edge[i] = edge_count;
      end else if (known_from[i] < 0) begin
        known_from[i] = edge_count;
      end
    end

    // Control outputs that are known while in reset must hold their reset value
    if (in_reset && (m_axis_tvalid === 1'b1 || pready === 1'b1 || irq === 1'b1 ||
                     |dtc_update === 1'b1)) begin
      $display("ERROR: control output active while in reset at %0t", $time);
      errors++;
    end
  endfunction

  // One clock period. Inputs set before the call have settled when the
  // outputs are sampled, just ahead of the rising edge.
  task automatic tick();
    #1;
    sample_outputs();
    clk = 1'b1;
    #HALF_PERIOD;
    clk = 1'b0;
    #(HALF_PERIOD - 1);
    if (!in_reset) edge_count++;
  endtask

  // STIMULUS
  function automatic void drive_samples();
    for (int k = 0; k < LANES; k++) begin
      adc_code[k*CODE_W+:CODE_W] = CODE_W'($urandom);
    end
    adc_ovr = LANES'($urandom);
  endfunction

  function automatic void drive_idle_bus();
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'($urandom);
    paddr = APB_ADDR_W'($urandom);
    pwdata = $urandom;
    pstrb = 4'($urandom);
    pprot = 3'($urandom);
  endfunction

  function automatic void drive_noise_bus();
    drive_idle_bus();
    psel = 1'($urandom);
    penable = 1'($urandom);
  endfunction

  task automatic apb(input bit write, input logic [APB_ADDR_W-1:0] addr,
                     input logic [APB_DATA_W-1:0] wdata, output logic [APB_DATA_W-1:0] rdata,
                     output logic slverr, output int waits);
    drive_samples();
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? wdata : $urandom;
    pstrb = write ? 4'hF : 4'h0;
    pprot = 3'h0;
    tick();

    penable = 1'b1;
    waits   = 0;
    forever begin
      drive_samples();
      tick();
      if (last_pready === 1'b1) break;
      if (last_pready !== 1'b0 || waits == APB_WAIT_LIMIT) begin
        $display("ERROR: PREADY %b after %0d wait states on address 0x%03h", last_pready, waits,
                 addr);
        errors++;
        break;
      end
      waits++;
    end
    rdata  = last_prdata;
    slverr = last_pslverr;
    drive_idle_bus();
  endtask

  task automatic expect_access(input bit write, input logic [APB_ADDR_W-1:0] addr,
                               input logic [APB_DATA_W-1:0] wdata, input bit read_check,
                               input logic [APB_DATA_W-1:0] rdata_expected,
                               input bit slverr_expected, input int waits_expected);
    logic [APB_DATA_W-1:0] rdata;
    logic slverr;
    int waits;
    apb(write, addr, wdata, rdata, slverr, waits);
    $display("APB %s 0x%03h: PRDATA 0x%08h PSLVERR %b, %0d wait states", write ? "write" : "read",
             addr, rdata, slverr, waits);
    if (slverr !== slverr_expected || waits != waits_expected ||
        (read_check && rdata !== rdata_expected)) begin
      $display("ERROR: expected PRDATA 0x%08h PSLVERR %b, %0d wait states", rdata_expected,
               slverr_expected, waits_expected);
      errors++;
    end
  endtask

  // SEQUENCE
  initial begin
    for (int i = 0; i < OUTPUTS; i++) begin
      reset_known[i] = 1'b1;
      known_from[i]  = -1;
      x_samples[i]   = 0;
      last_x_edge[i] = -1;
    end
    errors = 0;
    edge_count = 0;
    $timeformat(-9, 0, " ns", 0);

    // Every flop starts at X. A falling rst_n before the first edge applies
    // the asynchronous resets.
    clk = 1'b0;
    rst_n = 1'b1;
    sysref = 1'b0;
    in_reset = 1'b1;
    drive_samples();
    drive_noise_bus();
    #1;
    read_outputs();
    for (int i = 0; i < OUTPUTS; i++) power_known[i] = output_known[i];
    rst_n = 1'b0;
    repeat (RESET_EDGES) begin
      drive_samples();
      drive_noise_bus();
      tick();
    end

    // Release between edges, with an idle bus
    drive_samples();
    drive_idle_bus();
    rst_n = 1'b1;
    in_reset = 1'b0;
    repeat (4) begin
      drive_samples();
      drive_idle_bus();
      tick();
    end

    // Register accesses with spec values: ID and VARIANT, a write to a
    // read-only register, and a read of the statistics block
    expect_access(1'b0, 16'h000, '0, 1'b1, 32'h42444C01, 1'b0, 0);
    expect_access(1'b0, 16'h004, '0, 1'b1, 32'(TRIM_ONLY), 1'b0, 0);
    expect_access(1'b1, 16'h000, 32'hFFFF_FFFF, 1'b0, '0, 1'b1, 0);
    expect_access(1'b0, 16'h000, '0, 1'b1, 32'h42444C01, 1'b0, 0);
    expect_access(1'b0, 16'h400, '0, 1'b0, '0, 1'b0, 1);

    while (edge_count < RUN_EDGES) begin
      drive_samples();
      drive_idle_bus();
      tick();
    end

    // REPORT
    $display("%-14s %-9s %-9s %-16s %-10s %s", "output", "power-up", "in reset", "known from edge",
             "X samples", "last X edge");
    for (int i = 0; i < OUTPUTS; i++) begin
      string known_text;
      string reset_text;
      string power_text;
      known_text = "never";
      reset_text = "X";
      power_text = "X";
      if (known_from[i] >= 0) known_text = $sformatf("%0d", known_from[i]);
      if (reset_known[i]) reset_text = "known";
      if (power_known[i]) power_text = "known";
      $display("%-14s %-9s %-9s %-16s %-10d %0d", output_name[i], power_text, reset_text,
               known_text, x_samples[i], last_x_edge[i]);
      if (known_from[i] < 0) begin
        $display("ERROR: %s still unknown %0d edges after reset", output_name[i], RUN_EDGES);
        errors++;
      end
    end
    if (errors == 0) begin
      $display("PASS gate_reset edges=%0d", RUN_EDGES);
      $finish;
    end
    $display("FAIL gate_reset errors=%0d", errors);
    $fatal(1);
  end

endmodule
