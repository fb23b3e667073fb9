// Snapshot registers, their refusals and the start of buffer reads.
module bdl_regs_snap
  import bdl_pkg::*;
#(
    localparam int WORD_SEL_W = $clog2(LANES * SAMPLE_W / APB_DATA_W)
) (
    input logic clk,
    input logic rst_n,

    input logic                  access_start,
    input logic                  write_ok,
    input logic                  bus_write,
    input logic [APB_ADDR_W-1:0] word_addr,
    input logic [APB_DATA_W-1:0] write_data,
    input logic [APB_DATA_W-1:0] write_mask,

    input logic snap_regs_busy,
    input logic snap_regs_armed,
    input logic snap_regs_capturing,
    input logic snap_regs_done,

    output logic                  control_refused,  // SNAP_CTRL write refused
    output logic [APB_DATA_W-1:0] control_rdata,    // SNAP_CTRL
    output logic [APB_DATA_W-1:0] status_rdata,     // SNAP_STATUS
    output logic                  data_hit,
    output logic                  data_refused,     // buffer read while busy
    output logic                  data_wait,        // buffer read with wait states

    output logic                             regs_snap_arm,
    output logic                             regs_snap_cancel,
    output logic                             regs_snap_source,
    output bdl_snap_trig_e                   regs_snap_trigger,
    output logic           [    INDEX_W-1:0] regs_snap_n,
    output logic                             regs_snap_read_start,
    output logic           [SNAP_ADDR_W-1:0] regs_snap_read_beat,
    output logic           [ WORD_SEL_W-1:0] regs_snap_read_word
);

  localparam int WORD_W = APB_DATA_W;
  localparam int TRIGGER_W = 2;
  localparam int WORD_LSB = 2;
  localparam int BEAT_LSB = WORD_LSB + WORD_SEL_W;
  localparam logic [TRIGGER_W-1:0] TRIGGER_NONE = 2'd3;

  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = REG_SNAP_CTRL;
  localparam logic [APB_ADDR_W-1:0] ADDR_N_LO = REG_SNAP_N_LO;
  localparam logic [APB_ADDR_W-1:0] ADDR_N_HI = REG_SNAP_N_HI;

  typedef logic [WORD_W-1:0] word_t;

  function automatic word_t merge(word_t old_value, word_t data, word_t mask);
    return (old_value & ~mask) | (data & mask);
  endfunction

  // CONTROL WRITE
  // ARM and CANCEL sit in the second byte and act only with its strobe. An
  // arming takes SOURCE and TRIGGER as they stand after the write, and a
  // CANCEL leaves them alone.
  logic ctrl_write;
  logic source_field;
  logic arm_bit;
  logic cancel_bit;
  logic source_next;
  logic [TRIGGER_W-1:0] trigger_next;
  logic [TRIGGER_W-1:0] trigger_field;
  logic ctrl_taken;

  assign ctrl_write = bus_write && word_addr == ADDR_CTRL;
  assign arm_bit = write_mask[SNAP_CTRL_ARM] && write_data[SNAP_CTRL_ARM];
  assign cancel_bit = write_mask[SNAP_CTRL_CANCEL] && write_data[SNAP_CTRL_CANCEL];
  assign source_next = write_mask[SNAP_CTRL_SOURCE] ? write_data[SNAP_CTRL_SOURCE] : source_field;
  assign trigger_next = write_mask[SNAP_CTRL_TRIG_LSB] ?
      write_data[SNAP_CTRL_TRIG_LSB+:TRIGGER_W] : trigger_field;

  assign control_refused = ctrl_write &&
      ((snap_regs_busy && !(cancel_bit && !arm_bit)) || (arm_bit && cancel_bit) ||
       (arm_bit && trigger_next == TRIGGER_NONE));
  assign ctrl_taken = write_ok && ctrl_write;

  assign regs_snap_arm = ctrl_taken && arm_bit;
  assign regs_snap_cancel = ctrl_taken && cancel_bit;
  assign regs_snap_source = source_next;
  assign regs_snap_trigger = bdl_snap_trig_e'(trigger_next);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      source_field  <= 1'b0;
      trigger_field <= '0;
    end else if (ctrl_taken && !cancel_bit) begin
      source_field  <= source_next;
      trigger_field <= trigger_next;
    end
  end

  // TRIGGER INDEX
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_snap_n <= '0;
    end else if (write_ok && word_addr == ADDR_N_LO) begin
      regs_snap_n[WORD_W-1:0] <= merge(regs_snap_n[WORD_W-1:0], write_data, write_mask);
    end else if (write_ok && word_addr == ADDR_N_HI) begin
      regs_snap_n[INDEX_W-1:WORD_W] <= merge(regs_snap_n[INDEX_W-1:WORD_W], write_data, write_mask);
    end
  end

  // CONTROL READ
  always_comb begin
    control_rdata = '0;
    control_rdata[SNAP_CTRL_SOURCE] = source_field;
    control_rdata[SNAP_CTRL_TRIG_LSB+:TRIGGER_W] = trigger_field;
  end

  always_comb begin
    status_rdata = '0;
    status_rdata[SNAP_ST_ARMED] = snap_regs_armed;
    status_rdata[SNAP_ST_CAPTURING] = snap_regs_capturing;
    status_rdata[SNAP_ST_DONE] = snap_regs_done;
  end

  // BUFFER DATA
  // A read is refused or accepted on its start edge. The buffer cannot turn
  // busy later in the access, because only a write arms it.
  assign data_hit = word_addr >= REG_SNAP_DATA_BASE;
  assign data_refused = !bus_write && data_hit && snap_regs_busy;
  assign data_wait = !bus_write && data_hit && !snap_regs_busy;

  assign regs_snap_read_start = access_start && data_wait;
  assign regs_snap_read_beat = word_addr[BEAT_LSB+:SNAP_ADDR_W];
  assign regs_snap_read_word = word_addr[WORD_LSB+:WORD_SEL_W];

endmodule
