// Sticky status, solver status, interrupt enables, event counters and the window count.
module bdl_regs_status
  import bdl_pkg::*;
  import bdl_solver_pkg::*;
#(
    parameter int COUNT_W = 16,
    parameter int WINDOW_COUNT_W = 32
) (
    input logic clk,
    input logic rst_n,

    // unit events
    input logic                      stats_regs_window_done,
    input logic                      stats_regs_acc_sat,
    input bdl_frz_t                  loop_regs_frz,
    input logic                      loop_regs_frz_guard,
    input logic                      loop_regs_int_limit,
    input logic                      loop_regs_update_dropped,
    input logic                      trim_regs_int_limit,
    input logic                      trim_regs_trim_limit,
    input logic     [SOL_PATTERNS:1] loop_regs_fallback,
    input logic     [     LANES-1:0] loop_regs_held,
    input logic                      tb_regs_evt_landed,
    input logic                      tb_regs_evt_cancelled,
    input logic                      tb_regs_evt_realign,

    // access events
    input logic apb_error_event,
    input logic commit_refused_event,
    input logic restart_refused_event,
    input logic snap_read_error_event,
    input logic snap_regs_evt_done,
    input logic snap_regs_evt_cancelled,

    // register writes
    input logic                  status_write,
    input logic                  irq_enable_write,
    input logic [APB_DATA_W-1:0] write_data,
    input logic [APB_DATA_W-1:0] write_mask,

    output logic [      STATUS_W-1:0]              status_value,
    output logic [      STATUS_W-1:0]              status_read,
    output logic [    APB_DATA_W-1:0]              solver_status_read,
    output logic [      STATUS_W-1:0]              irq_enable,
    output logic [      COUNTERS-1:0][COUNT_W-1:0] event_count,
    output logic [      COUNTERS-1:0][COUNT_W-1:0] count_read,
    output logic [       COUNT_W-1:0]              guard_count,
    output logic [WINDOW_COUNT_W-1:0]              window_count,
    output logic                                   irq
);

  localparam int FRZ_REASONS = $bits(bdl_frz_t);
  localparam int SOLVER_HELD_LSB = 16;

  // A realignment and what it cancels are decided while their beat is in
  // stage 1, and a dropped update is reported on the cycle after its stop
  // cycle. The read data and irq registered on that cycle must already show
  // them, so they are added to the flop values on the way out.
  localparam logic [STATUS_W-1:0] EARLY_STATUS = STATUS_W'((1 << ST_REALIGN) |
      (1 << ST_COMMIT_CANCELLED) | (1 << ST_SNAP_CANCELLED) | (1 << ST_UPDATE_DROPPED));
  localparam logic [COUNTERS-1:0] EARLY_COUNT = COUNTERS'((1 << CNT_REALIGN) |
      (1 << CNT_COMMIT_CANCELLED) | (1 << CNT_UPDATE_DROPPED));

  logic [STATUS_W-1:0] status_set;
  logic [STATUS_W-1:0] status_clear;
  logic [COUNTERS-1:0] count_event;
  logic [COUNTERS-1:0][COUNT_W-1:0] count_plus;  // event_count + 1, for the early reads
  logic [COUNTERS-1:0] count_full;

  // EVENTS
  always_comb begin
    status_set = '0;
    status_set[ST_ACC_SAT] = stats_regs_acc_sat;
    status_set[ST_INT_LIMIT] = loop_regs_int_limit || trim_regs_int_limit;
    status_set[ST_TRIM_LIMIT] = trim_regs_trim_limit;
    status_set[ST_FRZ_OVR+:FRZ_REASONS] = loop_regs_frz;
    status_set[ST_REALIGN] = tb_regs_evt_realign;
    status_set[ST_COMMIT_CANCELLED] = tb_regs_evt_cancelled;
    status_set[ST_COMMIT_REFUSED] = commit_refused_event;
    status_set[ST_COMMIT_LANDED] = tb_regs_evt_landed;
    status_set[ST_WINDOW_DONE] = stats_regs_window_done;
    status_set[ST_UPDATE_DROPPED] = loop_regs_update_dropped;
    status_set[ST_APB_ERR] = apb_error_event;
    status_set[ST_RESTART_REFUSED] = restart_refused_event;
    status_set[ST_SNAP_READ_ERR] = snap_read_error_event;
    status_set[ST_SNAP_DONE] = snap_regs_evt_done;
    status_set[ST_SNAP_CANCELLED] = snap_regs_evt_cancelled;
    status_set[ST_FRZ_GUARD] = loop_regs_frz_guard;
  end

  always_comb begin
    count_event = '0;
    count_event[CNT_FRZ_OVR+:FRZ_REASONS] = loop_regs_frz;
    count_event[CNT_UPDATE_DROPPED] = loop_regs_update_dropped;
    count_event[CNT_REALIGN] = tb_regs_evt_realign;
    count_event[CNT_COMMIT_CANCELLED] = tb_regs_evt_cancelled;
  end

  assign status_clear = status_write ? STATUS_W'(write_data & write_mask) : '0;

  // STATUS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_value <= '0;
    end else if (|status_set || status_write) begin
      status_value <= (status_value & ~status_clear) | status_set;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable <= '0;
    end else if (irq_enable_write) begin
      irq_enable <= STATUS_W'((APB_DATA_W'(irq_enable) & ~write_mask) | (write_data & write_mask));
    end
  end

  assign status_read = status_value | (status_set & EARLY_STATUS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq <= 1'b0;
    end else begin
      irq <= |(status_read & irq_enable);
    end
  end

  // SOLVER STATUS
  always_comb begin
    solver_status_read = '0;
    solver_status_read[SOL_PATTERNS:1] = loop_regs_fallback;
    solver_status_read[SOLVER_HELD_LSB+:LANES] = loop_regs_held;
  end

  // COUNTERS
  // The next value and the full flag are kept in flops, so that an early
  // read selects a value instead of adding in the read path.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_count <= '0;
      count_plus  <= {COUNTERS{COUNT_W'(1)}};
      count_full  <= '0;
    end else begin
      for (int i = 0; i < COUNTERS; i++) begin
        if (count_event[i] && !count_full[i]) begin
          event_count[i] <= count_plus[i];
          count_plus[i]  <= count_plus[i] + COUNT_W'(1);
          count_full[i]  <= count_plus[i] == '1;
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < COUNTERS; i++) begin
      count_read[i] = event_count[i];
      if (EARLY_COUNT[i] && count_event[i] && !count_full[i]) count_read[i] = count_plus[i];
    end
  end

  // GUARD BAND COUNTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_count <= '0;
    end else if (loop_regs_frz_guard && guard_count != '1) begin
      guard_count <= guard_count + COUNT_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_count <= '0;
    end else if (stats_regs_window_done) begin
      window_count <= window_count + WINDOW_COUNT_W'(1);
    end
  end

endmodule
