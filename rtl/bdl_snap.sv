// Snapshot capture control, trigger comparators and buffer port.
module bdl_snap
  import bdl_pkg::*;
#(
    parameter  bit TRIM_ONLY  = 1'b0,
    localparam int WORD_SEL_W = $clog2(LANES * SAMPLE_W / APB_DATA_W)
) (
    input logic clk,
    input logic rst_n,

    input logic                       tb_snap_valid_s1,
    input code_t [         LANES-1:0] tb_snap_code_s1,
    input logic                       tb_snap_marker_s1,
    input logic                       tb_snap_realign_s1,
    input logic  [       INDEX_W-1:0] tb_snap_count,       // idx of the stage-1 beat
    input logic  [LANES*SAMPLE_W-1:0] egress_snap_tdata,
    // The low four bits of RELOAD and N are stored but never used
    /* verilator lint_off UNUSEDSIGNAL */
    input logic  [       INDEX_W-1:0] regs_snap_reload,
    input logic  [       INDEX_W-1:0] regs_snap_n,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic                             regs_snap_arm,
    input logic                             regs_snap_cancel,
    input logic                             regs_snap_source,
    input bdl_snap_trig_e                   regs_snap_trigger,
    input logic                             regs_snap_read_start,
    input logic           [SNAP_ADDR_W-1:0] regs_snap_read_beat,
    input logic           [ WORD_SEL_W-1:0] regs_snap_read_word,

    output logic                  snap_regs_busy,
    output logic                  snap_regs_armed,
    output logic                  snap_regs_capturing,
    output logic                  snap_regs_done,
    output logic [   INDEX_W-1:0] snap_regs_first,
    output logic                  snap_regs_evt_done,
    output logic                  snap_regs_evt_cancelled,
    output logic [APB_DATA_W-1:0] snap_regs_read_data
);

  localparam int LATENCY = TRIM_ONLY ? LAT_TRIM_ONLY : LAT_CORRECTOR;
  localparam int LOW_W = CYCLE_W / 2;
  localparam int HIGH_W = CYCLE_W - LOW_W;
  localparam int LANE_BITS = INDEX_W - CYCLE_W;
  localparam int WIDTH = LANES * SAMPLE_W;
  localparam int AGE_W = $clog2(SNAP_BEATS + LATENCY + 1);

  // Cycles after firing at which the beats are loaded for writing and the
  // capture ends. The output beat of the firing cycle reaches TDATA
  // LATENCY - 1 cycles after its raw beat leaves stage 1.
  localparam logic [AGE_W-1:0] RAW_LOAD_LAST = AGE_W'(SNAP_BEATS - 1);
  localparam logic [AGE_W-1:0] OUT_LOAD_FIRST = AGE_W'(LATENCY - 1);
  localparam logic [AGE_W-1:0] OUT_LOAD_LAST = AGE_W'(LATENCY - 1 + SNAP_BEATS - 1);
  localparam logic [AGE_W-1:0] RAW_END = AGE_W'(SNAP_BEATS - 1);
  localparam logic [AGE_W-1:0] OUT_END = AGE_W'(SNAP_BEATS - 1 + LATENCY);

  localparam logic [HIGH_W-1:0] HIGH_MAX = {1'b0, {(HIGH_W - 1) {1'b1}}};
  localparam logic [HIGH_W-1:0] HIGH_MIN = {1'b1, {(HIGH_W - 1) {1'b0}}};

  typedef logic [CYCLE_W-1:0] cycle_t;

  // First half of a signed comparison of value + bias against a target
  typedef struct packed {
    logic [1:0] carry;  // -1, 0 or +1 owed by the low half
    logic sign_minus;  // sign of the high difference minus one
    logic sign;  // sign of the high difference
    logic sign_plus;  // sign of the high difference plus one
  } compare_t;

  function automatic compare_t compare_start(cycle_t value, logic [1:0] bias, cycle_t target);
    // Only the carry of the low half is kept
    /* verilator lint_off UNUSEDSIGNAL */
    logic [LOW_W+1:0] low;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [HIGH_W-1:0] high;
    compare_t result;
    low = {2'b00, value[LOW_W-1:0]} + (LOW_W + 2)'(bias) - {2'b00, target[LOW_W-1:0]};
    high = value[CYCLE_W-1:LOW_W] - target[CYCLE_W-1:LOW_W];
    result.carry = low[LOW_W+1:LOW_W];
    result.sign = high[HIGH_W-1];
    result.sign_minus = high[HIGH_W-1] ^ (high == HIGH_MIN) ^ (high == '0);
    result.sign_plus = high[HIGH_W-1] ^ (high == HIGH_MAX) ^ (high == '1);
    return result;
  endfunction

  // The difference is not negative
  function automatic logic compare_reached(compare_t start);
    case (start.carry)
      2'b01:   return !start.sign_plus;
      2'b11:   return !start.sign_minus;
      default: return !start.sign;
    endcase
  endfunction

  // CAPTURE STATE
  logic armed;  // waiting for the trigger
  logic capturing;  // fired on an earlier cycle and not yet complete
  logic done;
  logic source_raw;
  bdl_snap_trig_e trigger;
  cycle_t target;  // floor(N / 16) taken at arming
  logic [AGE_W-1:0] age;  // cycles since the firing cycle
  logic [INDEX_W-1:0] first;

  // INDEX COMPARATOR
  cycle_t count_previous;  // cycle number of the beat before the stage-1 beat
  cycle_t count_target;
  cycle_t reload_cycle;
  compare_t count_compare;
  compare_t reload_compare;
  logic realign_previous;
  logic index_reached;

  // DECISIONS FOR THE STAGE-1 BEAT
  logic trigger_hit;
  logic fire;
  logic cancel_realign;
  logic cancel_write;
  logic capture_end;
  logic load_window;
  logic load;

  // BUFFER PORT
  logic write_valid;
  logic [SNAP_ADDR_W-1:0] write_addr;
  logic [WIDTH-1:0] write_data;
  logic [WIDTH-1:0] raw_wide;
  logic read_pending;
  logic [SNAP_ADDR_W-1:0] read_beat;
  logic [WORD_SEL_W-1:0] read_word;
  logic ram_request;
  logic [SNAP_ADDR_W-1:0] ram_addr;
  logic [WIDTH-1:0] ram_read_data;
  logic [WIDTH/APB_DATA_W-1:0][APB_DATA_W-1:0] ram_read_words;

  // INDEX COMPARATOR
  // The comparison for cycle c starts while c - 1 is in stage 1, from the
  // registered number of c - 2 plus two, and ends from registered halves
  // while c is in stage 1. A realignment on c - 1 spoils that guess, so a
  // second comparison starts from RELOAD plus one. Only a capture armed on c
  // itself can need it, because the realignment cancels any earlier one, so
  // it always compares with the live N.
  assign reload_cycle = regs_snap_reload[INDEX_W-1:LANE_BITS];
  assign count_target = armed ? target : regs_snap_n[INDEX_W-1:LANE_BITS];

  // Out of reset the numbers of the cycles before cycle 0 count as -2 and -1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_previous <= {{(CYCLE_W - 1) {1'b1}}, 1'b0};
      count_compare <= '0;
      reload_compare <= '0;
      realign_previous <= 1'b0;
    end else begin
      count_previous <= tb_snap_valid_s1 ? tb_snap_count[INDEX_W-1:LANE_BITS] : '1;
      count_compare <= compare_start(count_previous, 2'd2, count_target);
      reload_compare <= compare_start(reload_cycle, 2'd1, regs_snap_n[INDEX_W-1:LANE_BITS]);
      realign_previous <= tb_snap_valid_s1 && tb_snap_realign_s1;
    end
  end

  always_comb begin
    if (realign_previous) index_reached = compare_reached(reload_compare);
    else index_reached = compare_reached(count_compare);
  end

  // TRIGGER
  always_comb begin
    case (trigger)
      SNAP_TRIG_INDEX: trigger_hit = index_reached && !tb_snap_realign_s1;
      SNAP_TRIG_MARKER: trigger_hit = tb_snap_marker_s1 && !tb_snap_realign_s1;
      default: trigger_hit = 1'b1;
    endcase
    fire = armed && trigger_hit;
    cancel_realign = armed && trigger != SNAP_TRIG_NOW && tb_snap_realign_s1;
    cancel_write = regs_snap_cancel && armed && !fire && !cancel_realign;
  end

  // CAPTURE
  always_comb begin
    capture_end = capturing && age == (source_raw ? RAW_END : OUT_END);
    if (source_raw) begin
      load_window = capturing && age <= RAW_LOAD_LAST;
    end else begin
      load_window = capturing && age >= OUT_LOAD_FIRST && age <= OUT_LOAD_LAST;
    end
    load = load_window || (fire && source_raw);
  end

  // An arming accepted on the cycle a realignment cancels the previous
  // capture takes over the state.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed <= 1'b0;
      capturing <= 1'b0;
      done <= 1'b0;
      age <= '0;
    end else begin
      if (regs_snap_arm) begin
        armed <= 1'b1;
      end else if (fire || cancel_realign || cancel_write) begin
        armed <= 1'b0;
      end

      if (fire) begin
        capturing <= 1'b1;
        age <= AGE_W'(1);
      end else if (capture_end) begin
        capturing <= 1'b0;
      end else if (capturing) begin
        age <= age + AGE_W'(1);
      end

      if (regs_snap_arm) begin
        done <= 1'b0;
      end else if (capture_end) begin
        done <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      source_raw <= 1'b0;
      trigger <= SNAP_TRIG_NOW;
      target <= '0;
    end else if (regs_snap_arm) begin
      source_raw <= regs_snap_source;
      trigger <= regs_snap_trigger;
      target <= regs_snap_n[INDEX_W-1:LANE_BITS];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first <= '0;
    end else if (fire) begin
      first <= tb_snap_count;
    end
  end

  // REGISTER VIEW
  // Reads completing in this cycle see the decisions made for the stage-1
  // beat, which is the cycle before the one they act on.
  assign snap_regs_busy = capturing || (armed && !cancel_realign);
  assign snap_regs_armed = armed && !fire && !cancel_realign;
  assign snap_regs_capturing = capturing || fire;
  assign snap_regs_done = done;
  assign snap_regs_first = fire ? tb_snap_count : first;
  assign snap_regs_evt_done = capture_end;
  assign snap_regs_evt_cancelled = cancel_realign;

  // WRITE STAGE
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      raw_wide[k*SAMPLE_W+:SAMPLE_W] = SAMPLE_W'($signed(tb_snap_code_s1[k]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid <= 1'b0;
      write_addr  <= '0;
    end else begin
      write_valid <= load;
      if (write_valid) write_addr <= write_addr + SNAP_ADDR_W'(1);
    end
  end

  // The raw beat is taken on every armed cycle so that the late firing
  // decision only has to set the valid flag.
  always_ff @(posedge clk) begin
    if ((armed && source_raw) || load_window) begin
      write_data <= source_raw ? raw_wide : egress_snap_tdata;
    end
  end

  // READ STAGE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending <= 1'b0;
      read_beat <= '0;
      read_word <= '0;
    end else begin
      read_pending <= regs_snap_read_start;
      if (regs_snap_read_start) begin
        read_beat <= regs_snap_read_beat;
        read_word <= regs_snap_read_word;
      end
    end
  end

  // BUFFER
  assign ram_request = write_valid || read_pending;
  assign ram_addr = write_valid ? write_addr : read_beat;

  bdl_ram_sp u_ram (
      .clk           (clk),
      .rst_n         (rst_n),
      .ram_request   (ram_request),
      .ram_write     (write_valid),
      .ram_addr      (ram_addr),
      .ram_write_data(write_data),
      .ram_read_data (ram_read_data)
  );

  assign ram_read_words = ram_read_data;
  assign snap_regs_read_data = ram_read_words[read_word];

endmodule
