// APB4 register file of the calibration engine.
module bdl_regs
  import bdl_pkg::*;
  import bdl_solver_pkg::*;
#(
    parameter  bit TRIM_ONLY  = 1'b0,
    localparam int WORD_SEL_W = $clog2(LANES * SAMPLE_W / APB_DATA_W)
) (
    input logic clk,
    input logic rst_n,

    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic                  pready,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pslverr,
    output logic                  irq,

    output bdl_cal_cfg_t                              regs_cal_cfg,
    output bdl_cal_cfg_t                              regs_shadow_cfg,
    output logic         [ CFG_REGS-1:0]              regs_dirty_cfg,
    output logic         [    LANES-1:0][  OFS_W-1:0] regs_shadow_ofs,
    output logic         [    LANES-1:0][ GAIN_W-1:0] regs_shadow_gain,
    output logic         [    LANES-1:0][TOTAL_W-1:0] regs_shadow_skew,
    output logic         [    LANES-1:0][  DTC_W-1:0] regs_shadow_dtc,
    output logic         [    LANES-1:0]              regs_dirty_ofs,
    output logic         [    LANES-1:0]              regs_dirty_gain,
    output logic         [    LANES-1:0]              regs_dirty_skew,
    output logic         [    LANES-1:0]              regs_dirty_dtc,
    output logic                                      regs_loop_restart_next,
    output logic         [L_APPLY_W-1:0]              regs_l_apply,

    output logic           [        1:0] regs_tb_sysref_mode,
    output logic                         regs_tb_sysref_arm,
    input  logic                         tb_regs_sysref_arm_clear,
    output logic           [       23:0] regs_tb_sysref_period,
    output logic           [INDEX_W-1:0] regs_tb_reload,
    output logic           [        5:0] regs_tb_marker_shift,
    input  logic           [INDEX_W-1:0] tb_regs_count,
    input  logic           [INDEX_W-1:0] tb_regs_capture,
    output logic                         regs_tb_commit_start,
    output bdl_commit_op_t               regs_tb_commit_op,
    output logic           [INDEX_W-1:0] regs_tb_commit_n,
    output logic                         regs_tb_commit_go,
    input  logic                         tb_regs_lead_short,
    input  logic           [INDEX_W-1:0] tb_regs_commit_n_now,
    input  logic                         tb_regs_commit_armed,
    input  logic                         tb_regs_commit_fired,
    input  logic                         tb_regs_sched_stopped,
    input  logic                         tb_fire,
    input  logic                         tb_regs_evt_landed,
    input  logic                         tb_regs_evt_cancelled,
    input  logic                         tb_regs_evt_realign,

    input logic [LANES-1:0][ OFS_W-1:0] front_regs_ofs_active,
    input logic [LANES-1:0][GAIN_W-1:0] front_regs_gain_active,
    input logic [LANES-1:0][ DTC_W-1:0] trim_regs_q,
    input logic [LANES-1:0][SKEW_W-1:0] trim_regs_c,
    input logic [  Q_W-1:0]             trim_regs_q_step,

    output logic                         regs_stats_rd_en,
    output logic            [LANE_W-1:0] regs_stats_rd_lane,
    output bdl_stat_field_e              regs_stats_rd_field,
    input  logic            [ ACC_W-1:0] stats_regs_rd_data,
    input  logic                         stats_regs_window_done,
    input  logic                         stats_regs_acc_sat,

    input bdl_frz_t                  loop_regs_frz,
    input logic                      loop_regs_frz_guard,
    input logic                      loop_regs_int_limit,
    input logic                      loop_regs_update_dropped,
    input logic                      loop_regs_land_near,
    input logic                      trim_regs_int_limit,
    input logic                      trim_regs_trim_limit,
    input logic     [SOL_PATTERNS:1] loop_regs_fallback,
    input logic     [     LANES-1:0] loop_regs_held,

    output logic                             regs_snap_arm,
    output logic                             regs_snap_cancel,
    output logic                             regs_snap_source,
    output bdl_snap_trig_e                   regs_snap_trigger,
    output logic           [    INDEX_W-1:0] regs_snap_n,
    output logic                             regs_snap_read_start,
    output logic           [SNAP_ADDR_W-1:0] regs_snap_read_beat,
    output logic           [ WORD_SEL_W-1:0] regs_snap_read_word,
    input  logic                             snap_regs_busy,
    input  logic                             snap_regs_armed,
    input  logic                             snap_regs_capturing,
    input  logic                             snap_regs_done,
    input  logic           [    INDEX_W-1:0] snap_regs_first,
    input  logic                             snap_regs_evt_done,
    input  logic                             snap_regs_evt_cancelled,
    input  logic           [ APB_DATA_W-1:0] snap_regs_read_data
);

  localparam int WAIT_W = 2;
  localparam int COUNT_W = 16;
  localparam int WINDOW_COUNT_W = 32;
  localparam int WORD_W = APB_DATA_W;
  localparam int PERIOD_W = 24;
  localparam int MARKER_W = 6;
  localparam int MARKER_SHIFT_MIN = LANE_W;
  localparam int SYSREF_ARM_BIT = 4;
  localparam int TRIM_Q_FIELD_W = 16;  // ACT_TRIM holds q in [15:0] and c in [31:16]
  localparam int CONTROL_WORDS = 64;
  localparam int SHADOW_WORDS = 4 * LANES;

  localparam logic [WAIT_W-1:0] WAIT_SLOW = WAIT_W'(1);
  localparam logic [WAIT_W-1:0] WAIT_COMMIT = WAIT_W'(COMMIT_WAIT);
  localparam logic [WAIT_W-1:0] WAIT_SNAP = WAIT_W'(SNAP_WAIT);
  localparam logic [PERIOD_W-1:0] PERIOD_RESET = PERIOD_W'(64);
  localparam logic [MARKER_W-1:0] MARKER_SHIFT_RESET = MARKER_W'(16);

  // Regions by the upper address bits
  localparam logic [7:0] REGION_CONTROL = REG_ID[15:8];
  localparam logic [7:0] REGION_SHADOW = REG_SHADOW_BASE[15:8];
  localparam logic [7:0] REGION_ACTIVE = REG_ACTIVE_BASE[15:8];
  localparam logic [5:0] REGION_STATS = REG_STATS_BASE[15:10];

  // Words of a lane in the shadow and active blocks
  localparam logic [1:0] KIND_OFS = LANE_OFS[3:2];
  localparam logic [1:0] KIND_GAIN = LANE_GAIN[3:2];
  localparam logic [1:0] KIND_SKEW = LANE_SKEW[3:2];
  localparam logic [1:0] KIND_DTC = LANE_DTC[3:2];

  // Words of a lane in the statistics block, two per wide field
  localparam logic [3:0] STAT_WORD_OVR = 4'(2 * int'(STAT_OVR));
  localparam logic [3:0] STAT_WORD_SAT = 4'(2 * int'(STAT_OVR) + 1);

  // Words of the control block, one bit each
  localparam logic [CONTROL_WORDS-1:0] ONE_WORD = CONTROL_WORDS'(1);
  localparam logic [CONTROL_WORDS-1:0] CFG_WORDS =
      ((ONE_WORD << CFG_REGS) - ONE_WORD) << REG_CAL_CTRL[7:2];
  localparam logic [CONTROL_WORDS-1:0] COUNTER_WORDS =
      ((ONE_WORD << COUNTERS) - ONE_WORD) << REG_CNT_BASE[7:2];
  localparam logic [CONTROL_WORDS-1:0] CONTROL_WRITABLE =
      (ONE_WORD << REG_CTRL[7:2]) | (ONE_WORD << REG_STATUS[7:2]) |
      (ONE_WORD << REG_IRQ_EN[7:2]) | (ONE_WORD << REG_L_APPLY[7:2]) |
      (ONE_WORD << REG_SYSREF_CTRL[7:2]) | (ONE_WORD << REG_SYSREF_PERIOD[7:2]) |
      (ONE_WORD << REG_RELOAD_LO[7:2]) | (ONE_WORD << REG_RELOAD_HI[7:2]) |
      (ONE_WORD << REG_MARKER_SHIFT[7:2]) | (ONE_WORD << REG_COMMIT_N_LO[7:2]) |
      (ONE_WORD << REG_COMMIT_N_HI[7:2]) | (ONE_WORD << REG_COMMIT_CTRL[7:2]) | CFG_WORDS |
      (ONE_WORD << REG_SNAP_CTRL[7:2]) | (ONE_WORD << REG_SNAP_N_LO[7:2]) |
      (ONE_WORD << REG_SNAP_N_HI[7:2]);
  localparam logic [CONTROL_WORDS-1:0] CONTROL_MAPPED = CONTROL_WRITABLE |
      (ONE_WORD << REG_ID[7:2]) | (ONE_WORD << REG_VARIANT[7:2]) |
      (ONE_WORD << REG_WINDOW_COUNT[7:2]) | (ONE_WORD << REG_TB_COUNT_LO[7:2]) |
      (ONE_WORD << REG_TB_COUNT_HI[7:2]) | (ONE_WORD << REG_SYSREF_CAPT_LO[7:2]) |
      (ONE_WORD << REG_SYSREF_CAPT_HI[7:2]) | (ONE_WORD << REG_DIRTY_OFS[7:2]) |
      (ONE_WORD << REG_DIRTY_GAIN[7:2]) | (ONE_WORD << REG_DIRTY_SKEW[7:2]) |
      (ONE_WORD << REG_DIRTY_DTC[7:2]) | (ONE_WORD << REG_DIRTY_CFG[7:2]) |
      (ONE_WORD << REG_GUARD_COUNT[7:2]) | (ONE_WORD << REG_SOLVER_STATUS[7:2]) | COUNTER_WORDS |
      (ONE_WORD << REG_SNAP_STATUS[7:2]) | (ONE_WORD << REG_SNAP_FIRST_LO[7:2]) |
      (ONE_WORD << REG_SNAP_FIRST_HI[7:2]);

  typedef logic [WORD_W-1:0] word_t;

  // Causes of PSLVERR, one per status bit they set
  typedef struct packed {
    logic apb;
    logic commit;
    logic restart;
    logic snap_read;
  } access_error_t;

  function automatic word_t merge(word_t old_value, word_t data, word_t mask);
    return (old_value & ~mask) | (data & mask);
  endfunction

  // UNUSED INPUTS
  // PPROT is ignored, and the byte offset is not decoded
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2:0] unused_prot;
  logic [1:0] unused_byte;
  assign unused_prot = pprot;
  assign unused_byte = paddr[1:0];
  /* verilator lint_on UNUSEDSIGNAL */

  // ACCESS SEQUENCE
  // An access starts on the first edge that sees PSEL, which is its setup
  // phase unless the master began it during reset, and its response is
  // registered access_waits edges later. Read ports are started on the start
  // edge.
  logic access_open;  // started and not complete
  logic access_start;
  logic access_respond;
  logic access_complete;
  logic read_done;
  logic write_ok;
  logic [WAIT_W-1:0] wait_left;
  logic [WAIT_W-1:0] access_waits;

  assign access_start = psel && !access_open;
  assign access_respond = access_start ? access_waits == '0 :
      access_open && !pready && wait_left == WAIT_W'(1);
  assign access_complete = psel && penable && pready;
  assign read_done = access_complete && !pwrite;
  assign write_ok = access_complete && pwrite && !pslverr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_open <= 1'b0;
      wait_left   <= '0;
    end else begin
      if (access_start) begin
        access_open <= 1'b1;
        wait_left   <= access_waits;
      end else if (access_complete) begin
        access_open <= 1'b0;
      end else if (access_open && !pready) begin
        wait_left <= wait_left - WAIT_W'(1);
      end
    end
  end

  // SNAPSHOT DECODE
  logic snap_control_refused;
  word_t snap_control_rdata;
  word_t snap_status_rdata;
  logic snap_data_hit;
  logic snap_data_refused;
  logic snap_data_wait;
  word_t high_word;
  word_t write_mask;

  // ADDRESS DECODE
  logic [APB_ADDR_W-1:0] word_addr;
  logic in_control;
  logic in_shadow;
  logic in_active;
  logic in_stats;
  logic [LANE_W-1:0] lane;  // shadow and active blocks
  logic [1:0] lane_kind;
  logic [LANE_W-1:0] stats_lane;
  logic [3:0] stats_word;
  logic stats_mapped;
  logic stats_low;
  logic [3:0] block_index;  // configuration block
  logic cfg_hit;
  logic [CONTROL_WORDS-1:0] control_select;
  logic [SHADOW_WORDS-1:0] shadow_select;
  logic control_mapped;
  logic control_read_only;
  logic addr_mapped;
  logic addr_read_only;

  assign word_addr = {paddr[APB_ADDR_W-1:2], 2'b00};
  assign in_control = paddr[15:8] == REGION_CONTROL;
  assign in_shadow = paddr[15:8] == REGION_SHADOW;
  assign in_active = paddr[15:8] == REGION_ACTIVE;
  assign in_stats = paddr[15:10] == REGION_STATS;

  assign lane = paddr[7:4];
  assign lane_kind = paddr[3:2];
  assign stats_lane = paddr[9:6];
  assign stats_word = paddr[5:2];
  assign stats_mapped = in_stats && stats_word <= STAT_WORD_SAT;
  assign stats_low = stats_mapped && !stats_word[0] && stats_word < STAT_WORD_OVR;

  assign block_index = paddr[5:2];
  assign cfg_hit = in_control && paddr[7:6] == REG_CAL_CTRL[7:6] && 32'(block_index) < CFG_REGS;

  assign control_select = in_control ? ONE_WORD << paddr[7:2] : '0;
  assign shadow_select = in_shadow ? SHADOW_WORDS'(1) << paddr[7:2] : '0;
  assign control_mapped = |(control_select & CONTROL_MAPPED);
  assign control_read_only = !(|(control_select & CONTROL_WRITABLE));

  assign addr_mapped = control_mapped || in_shadow || in_active || stats_mapped || snap_data_hit;
  assign addr_read_only = in_control ? control_read_only : (in_active || in_stats || snap_data_hit);

  // ERRORS AND REFUSALS
  // Every refusal is decided on the response edge, from the state after
  // cycle t-2 of an access that acts on t.
  logic commit_busy;
  logic win_log2_bad;
  logic marker_bad;
  logic l_apply_locked;
  logic apb_error;
  logic restart_request;
  logic restart_refused;
  logic commit_write;
  bdl_commit_op_t commit_op;
  logic commit_op_multiple;
  logic commit_realigned;
  logic commit_refused;
  access_error_t access_error;

  assign commit_busy = tb_regs_commit_armed || tb_regs_commit_fired;

  assign win_log2_bad = word_addr == REG_CAL_CTRL && pstrb[1] &&
      (pwdata[12:8] < WIN_LOG2_W'(WIN_LOG2_MIN) || pwdata[12:8] > WIN_LOG2_W'(WIN_LOG2_MAX));
  assign marker_bad = word_addr == REG_MARKER_SHIFT && pstrb[0] &&
      pwdata[MARKER_W-1:0] < MARKER_W'(MARKER_SHIFT_MIN);
  assign l_apply_locked = word_addr == REG_L_APPLY && (commit_busy || loop_regs_land_near);
  assign apb_error = !addr_mapped || (pwrite &&
      (addr_read_only || win_log2_bad || marker_bad || l_apply_locked || snap_control_refused));

  assign restart_request = pwrite && word_addr == REG_CTRL && pstrb[0] && pwdata[CTRL_CAL_RESTART];
  assign restart_refused = restart_request && commit_busy;

  // A write of COMMIT_CTRL with no op bit does nothing and is never refused
  assign commit_write = pwrite && word_addr == REG_COMMIT_CTRL;
  assign commit_op = (commit_write && pstrb[0]) ? bdl_commit_op_t'(pwdata[2:0]) : '0;
  assign commit_op_multiple = (commit_op.arm && commit_op.now) ||
      (commit_op.arm && commit_op.cancel) || (commit_op.now && commit_op.cancel);
  assign commit_refused = commit_op != '0 && (commit_op_multiple ||
      ((commit_op.arm || commit_op.now) && (commit_busy || commit_realigned)) ||
      (commit_op.arm && tb_regs_lead_short));

  assign access_error.apb = apb_error;
  assign access_error.commit = commit_refused;
  assign access_error.restart = restart_refused;
  assign access_error.snap_read = snap_data_refused;

  // WAIT STATES
  assign access_waits = commit_write ? WAIT_COMMIT :
      (!pwrite && (in_active || in_stats)) ? WAIT_SLOW : snap_data_wait ? WAIT_SNAP : '0;

  // COMMIT CHECK
  // The start pulse on cycle t-4 lets the timebase form F - now in time for
  // the response edge. Realignments on t-4 to t-2 refuse the access.
  logic realign_d1;
  logic realign_d2;
  logic commit_arming;
  logic commit_arm_cancelled;  // armed on a cycle after a realignment

  assign regs_tb_commit_start = access_open && !pready && wait_left == WAIT_COMMIT && commit_write;
  assign regs_tb_commit_op = commit_op;
  assign commit_realigned = tb_regs_evt_realign || realign_d1 || realign_d2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      realign_d1 <= 1'b0;
      realign_d2 <= 1'b0;
    end else begin
      realign_d1 <= tb_regs_evt_realign;
      realign_d2 <= realign_d1;
    end
  end

  // COMMIT HANDSHAKE
  // A realignment on the cycle before the arming cycle cancels the commit
  // instead of arming it, so the timebase never arms against a counter that
  // has just jumped.
  assign commit_arming = access_complete && !pslverr && (commit_op.arm || commit_op.now);
  assign regs_tb_commit_go = access_complete && !pslverr && commit_op != '0 &&
      !(commit_arming && tb_regs_evt_realign);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_arm_cancelled <= 1'b0;
    end else begin
      commit_arm_cancelled <= commit_arming && tb_regs_evt_realign;
    end
  end

  assign regs_loop_restart_next = write_ok && restart_request;

  // WRITE DATA
  logic shadow_write;
  logic [LANES-1:0] lane_select;

  assign write_mask   = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
  assign shadow_write = write_ok && in_shadow && |pstrb;
  assign lane_select  = LANES'(1) << lane;

  // SNAPSHOT REGISTERS
  bdl_regs_snap u_snap (
      .clk                 (clk),
      .rst_n               (rst_n),
      .access_start        (access_start),
      .write_ok            (write_ok),
      .bus_write           (pwrite),
      .word_addr           (word_addr),
      .write_data          (pwdata),
      .write_mask          (write_mask),
      .snap_regs_busy      (snap_regs_busy),
      .snap_regs_armed     (snap_regs_armed),
      .snap_regs_capturing (snap_regs_capturing),
      .snap_regs_done      (snap_regs_done),
      .control_refused     (snap_control_refused),
      .control_rdata       (snap_control_rdata),
      .status_rdata        (snap_status_rdata),
      .data_hit            (snap_data_hit),
      .data_refused        (snap_data_refused),
      .data_wait           (snap_data_wait),
      .regs_snap_arm       (regs_snap_arm),
      .regs_snap_cancel    (regs_snap_cancel),
      .regs_snap_source    (regs_snap_source),
      .regs_snap_trigger   (regs_snap_trigger),
      .regs_snap_n         (regs_snap_n),
      .regs_snap_read_start(regs_snap_read_start),
      .regs_snap_read_beat (regs_snap_read_beat),
      .regs_snap_read_word (regs_snap_read_word)
  );

  // TIMEBASE REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_l_apply <= '0;
    end else if (write_ok && word_addr == REG_L_APPLY) begin
      regs_l_apply <= L_APPLY_W'(merge(word_t'(regs_l_apply), pwdata, write_mask));
    end
  end

  // A write that sets ARM on the edge where a realignment clears it wins,
  // because it acts on a later cycle than the edge that used the old ARM.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_tb_sysref_mode <= '0;
      regs_tb_sysref_arm  <= 1'b0;
    end else if (write_ok && word_addr == REG_SYSREF_CTRL && pstrb[0]) begin
      regs_tb_sysref_mode <= pwdata[1:0];
      regs_tb_sysref_arm  <= pwdata[SYSREF_ARM_BIT];
    end else if (tb_regs_sysref_arm_clear) begin
      regs_tb_sysref_arm <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_tb_sysref_period <= PERIOD_RESET;
    end else if (write_ok && word_addr == REG_SYSREF_PERIOD) begin
      regs_tb_sysref_period <= PERIOD_W'(merge(word_t'(regs_tb_sysref_period), pwdata, write_mask));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_tb_reload <= '0;
    end else if (write_ok && word_addr == REG_RELOAD_LO) begin
      regs_tb_reload[WORD_W-1:0] <= merge(regs_tb_reload[WORD_W-1:0], pwdata, write_mask);
    end else if (write_ok && word_addr == REG_RELOAD_HI) begin
      regs_tb_reload[INDEX_W-1:WORD_W] <=
          merge(regs_tb_reload[INDEX_W-1:WORD_W], pwdata, write_mask);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_tb_marker_shift <= MARKER_SHIFT_RESET;
    end else if (write_ok && word_addr == REG_MARKER_SHIFT) begin
      regs_tb_marker_shift <= MARKER_W'(merge(word_t'(regs_tb_marker_shift), pwdata, write_mask));
    end
  end

  // COMMIT INDEX
  logic commit_now_load;

  assign commit_now_load = access_complete && !pslverr && commit_op.now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_tb_commit_n <= '0;
    end else if (commit_now_load) begin
      regs_tb_commit_n <= tb_regs_commit_n_now;
    end else if (write_ok && word_addr == REG_COMMIT_N_LO) begin
      regs_tb_commit_n[WORD_W-1:0] <= merge(regs_tb_commit_n[WORD_W-1:0], pwdata, write_mask);
    end else if (write_ok && word_addr == REG_COMMIT_N_HI) begin
      regs_tb_commit_n[INDEX_W-1:WORD_W] <=
          merge(regs_tb_commit_n[INDEX_W-1:WORD_W], pwdata, write_mask);
    end
  end

  // LANE SHADOWS AND DIRTY BITS
  // A write that completes at the firing edge sets its dirty bit again,
  // because it belongs to the next commit.
  logic [LANES-1:0] ofs_write;
  logic [LANES-1:0] gain_write;
  logic [LANES-1:0] skew_write;
  logic [LANES-1:0] dtc_write;

  assign ofs_write  = (shadow_write && lane_kind == KIND_OFS) ? lane_select : '0;
  assign gain_write = (shadow_write && lane_kind == KIND_GAIN) ? lane_select : '0;
  assign skew_write = (shadow_write && lane_kind == KIND_SKEW) ? lane_select : '0;
  assign dtc_write  = (shadow_write && lane_kind == KIND_DTC) ? lane_select : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_shadow_ofs  <= '0;
      regs_shadow_gain <= '0;
      regs_shadow_skew <= '0;
      regs_shadow_dtc  <= '0;
    end else begin
      for (int k = 0; k < LANES; k++) begin
        if (ofs_write[k]) begin
          regs_shadow_ofs[k] <= OFS_W'(merge(word_t'(regs_shadow_ofs[k]), pwdata, write_mask));
        end
        if (gain_write[k]) begin
          regs_shadow_gain[k] <= GAIN_W'(merge(word_t'(regs_shadow_gain[k]), pwdata, write_mask));
        end
        if (skew_write[k]) begin
          regs_shadow_skew[k] <= TOTAL_W'(merge(word_t'(regs_shadow_skew[k]), pwdata, write_mask));
        end
        if (dtc_write[k]) begin
          regs_shadow_dtc[k] <= DTC_W'(merge(word_t'(regs_shadow_dtc[k]), pwdata, write_mask));
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_dirty_ofs  <= '0;
      regs_dirty_gain <= '0;
      regs_dirty_skew <= '0;
      regs_dirty_dtc  <= '0;
    end else if (shadow_write || tb_fire) begin
      regs_dirty_ofs  <= ofs_write | (tb_fire ? '0 : regs_dirty_ofs);
      regs_dirty_gain <= gain_write | (tb_fire ? '0 : regs_dirty_gain);
      regs_dirty_skew <= skew_write | (tb_fire ? '0 : regs_dirty_skew);
      regs_dirty_dtc  <= dtc_write | (tb_fire ? '0 : regs_dirty_dtc);
    end
  end

  // CONFIGURATION
  logic [CFG_REGS-1:0] cfg_write;
  logic [CFG_REGS-1:0][WORD_W-1:0] cfg_shadow_word;

  assign cfg_write = (write_ok && cfg_hit && |pstrb) ? CFG_REGS'(1) << block_index : '0;

  bdl_regs_cfg u_cfg (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_write         (cfg_write),
      .write_data        (pwdata),
      .write_mask        (write_mask),
      .tb_fire           (tb_fire),
      .tb_regs_evt_landed(tb_regs_evt_landed),
      .cfg_shadow_word   (cfg_shadow_word),
      .regs_shadow_cfg   (regs_shadow_cfg),
      .regs_cal_cfg      (regs_cal_cfg),
      .regs_dirty_cfg    (regs_dirty_cfg)
  );

  // STATUS AND COUNTERS
  logic [STATUS_W-1:0] status_read;
  word_t solver_status_read;
  logic [STATUS_W-1:0] irq_enable;
  logic [COUNTERS-1:0][COUNT_W-1:0] count_read;
  logic [COUNT_W-1:0] guard_count;

  // The flop values themselves are read only by the register checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [STATUS_W-1:0] status_value;
  logic [COUNTERS-1:0][COUNT_W-1:0] event_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WINDOW_COUNT_W-1:0] window_count;
  access_error_t response_error;
  logic commit_cancelled_event;
  logic apb_error_event;
  logic commit_refused_event;
  logic restart_refused_event;
  logic snap_read_error_event;
  logic status_write;
  logic irq_enable_write;

  assign commit_cancelled_event = tb_regs_evt_cancelled || commit_arm_cancelled;
  assign apb_error_event = access_complete && response_error.apb;
  assign commit_refused_event = access_complete && response_error.commit;
  assign restart_refused_event = access_complete && response_error.restart;
  assign snap_read_error_event = access_complete && response_error.snap_read;
  assign status_write = write_ok && word_addr == REG_STATUS;
  assign irq_enable_write = write_ok && word_addr == REG_IRQ_EN;

  bdl_regs_status #(
      .COUNT_W       (COUNT_W),
      .WINDOW_COUNT_W(WINDOW_COUNT_W)
  ) u_status (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .stats_regs_window_done  (stats_regs_window_done),
      .stats_regs_acc_sat      (stats_regs_acc_sat),
      .loop_regs_frz           (loop_regs_frz),
      .loop_regs_frz_guard     (loop_regs_frz_guard),
      .loop_regs_int_limit     (loop_regs_int_limit),
      .loop_regs_update_dropped(loop_regs_update_dropped),
      .trim_regs_int_limit     (trim_regs_int_limit),
      .trim_regs_trim_limit    (trim_regs_trim_limit),
      .loop_regs_fallback      (loop_regs_fallback),
      .loop_regs_held          (loop_regs_held),
      .tb_regs_evt_landed      (tb_regs_evt_landed),
      .tb_regs_evt_cancelled   (commit_cancelled_event),
      .tb_regs_evt_realign     (tb_regs_evt_realign),
      .apb_error_event         (apb_error_event),
      .commit_refused_event    (commit_refused_event),
      .restart_refused_event   (restart_refused_event),
      .snap_read_error_event   (snap_read_error_event),
      .snap_regs_evt_done      (snap_regs_evt_done),
      .snap_regs_evt_cancelled (snap_regs_evt_cancelled),
      .status_write            (status_write),
      .irq_enable_write        (irq_enable_write),
      .write_data              (pwdata),
      .write_mask              (write_mask),
      .status_value            (status_value),
      .status_read             (status_read),
      .solver_status_read      (solver_status_read),
      .irq_enable              (irq_enable),
      .event_count             (event_count),
      .count_read              (count_read),
      .guard_count             (guard_count),
      .window_count            (window_count),
      .irq                     (irq)
  );

  // CONTROL BLOCK READ
  // Each word is selected one-hot and merged by an AND-OR tree, which keeps
  // the path from PADDR in the setup phase to PRDATA short.
  word_t control_word  [CONTROL_WORDS];
  word_t control_rdata;

  always_comb begin
    control_word = '{default: '0};
    control_word[REG_ID[7:2]] = BDL_ID;
    control_word[REG_VARIANT[7:2]] = word_t'(TRIM_ONLY);
    control_word[REG_STATUS[7:2]] = word_t'(status_read);
    control_word[REG_IRQ_EN[7:2]] = word_t'(irq_enable);
    control_word[REG_WINDOW_COUNT[7:2]] = word_t'(window_count);
    control_word[REG_L_APPLY[7:2]] = word_t'(regs_l_apply);
    control_word[REG_TB_COUNT_LO[7:2]] = tb_regs_count[WORD_W-1:0];
    control_word[REG_TB_COUNT_HI[7:2]] = high_word;
    control_word[REG_SYSREF_CTRL[7:2]][1:0] = regs_tb_sysref_mode;
    control_word[REG_SYSREF_CTRL[7:2]][SYSREF_ARM_BIT] = regs_tb_sysref_arm;
    control_word[REG_SYSREF_PERIOD[7:2]] = word_t'(regs_tb_sysref_period);
    control_word[REG_RELOAD_LO[7:2]] = regs_tb_reload[WORD_W-1:0];
    control_word[REG_RELOAD_HI[7:2]] = regs_tb_reload[INDEX_W-1:WORD_W];
    control_word[REG_SYSREF_CAPT_LO[7:2]] = tb_regs_capture[WORD_W-1:0];
    control_word[REG_SYSREF_CAPT_HI[7:2]] = high_word;
    control_word[REG_MARKER_SHIFT[7:2]] = word_t'(regs_tb_marker_shift);
    control_word[REG_COMMIT_N_LO[7:2]] = regs_tb_commit_n[WORD_W-1:0];
    control_word[REG_COMMIT_N_HI[7:2]] = regs_tb_commit_n[INDEX_W-1:WORD_W];
    control_word[REG_COMMIT_CTRL[7:2]][2:0] = {
      tb_regs_sched_stopped, tb_regs_commit_fired, tb_regs_commit_armed
    };
    control_word[REG_DIRTY_OFS[7:2]] = word_t'(regs_dirty_ofs);
    control_word[REG_DIRTY_GAIN[7:2]] = word_t'(regs_dirty_gain);
    control_word[REG_DIRTY_SKEW[7:2]] = word_t'(regs_dirty_skew);
    control_word[REG_DIRTY_DTC[7:2]] = word_t'(regs_dirty_dtc);
    control_word[REG_DIRTY_CFG[7:2]] = word_t'(regs_dirty_cfg);
    control_word[REG_GUARD_COUNT[7:2]] = word_t'(guard_count);
    control_word[REG_SOLVER_STATUS[7:2]] = solver_status_read;
    for (int i = 0; i < CFG_REGS; i++) begin
      control_word[int'(REG_CAL_CTRL[7:2])+i] = cfg_shadow_word[i];
    end
    for (int i = 0; i < COUNTERS; i++) begin
      control_word[int'(REG_CNT_BASE[7:2])+i] = word_t'(count_read[i]);
    end
    control_word[REG_SNAP_CTRL[7:2]] = snap_control_rdata;
    control_word[REG_SNAP_STATUS[7:2]] = snap_status_rdata;
    control_word[REG_SNAP_N_LO[7:2]] = regs_snap_n[WORD_W-1:0];
    control_word[REG_SNAP_N_HI[7:2]] = regs_snap_n[INDEX_W-1:WORD_W];
    control_word[REG_SNAP_FIRST_LO[7:2]] = snap_regs_first[WORD_W-1:0];
    control_word[REG_SNAP_FIRST_HI[7:2]] = high_word;
  end

  always_comb begin
    control_rdata = '0;
    for (int i = 0; i < CONTROL_WORDS; i++) begin
      control_rdata = control_rdata | (control_word[i] & {WORD_W{control_select[i]}});
    end
  end

  // SHADOW BLOCK READ
  word_t shadow_word  [SHADOW_WORDS];
  word_t shadow_rdata;

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      shadow_word[4*k+int'(KIND_OFS)]  = word_t'($signed(regs_shadow_ofs[k]));
      shadow_word[4*k+int'(KIND_GAIN)] = word_t'($signed(regs_shadow_gain[k]));
      shadow_word[4*k+int'(KIND_SKEW)] = word_t'($signed(regs_shadow_skew[k]));
      shadow_word[4*k+int'(KIND_DTC)]  = word_t'($signed(regs_shadow_dtc[k]));
    end
  end

  always_comb begin
    shadow_rdata = '0;
    for (int i = 0; i < SHADOW_WORDS; i++) begin
      shadow_rdata = shadow_rdata | (shadow_word[i] & {WORD_W{shadow_select[i]}});
    end
  end

  // ACTIVE BLOCK READ
  // The lane and word come from the address held since the start edge, so the
  // multiply for ACT_SKEW starts at a flop and has the whole wait state.
  logic [LANE_W-1:0] held_lane;
  logic [1:0] held_kind;
  logic signed [DTC_W-1:0] active_q;
  logic signed [SKEW_W-1:0] active_c;
  logic signed [TOTAL_W-1:0] active_total;
  word_t active_rdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_lane <= '0;
      held_kind <= '0;
    end else if (access_start) begin
      held_lane <= lane;
      held_kind <= lane_kind;
    end
  end

  assign active_q = trim_regs_q[held_lane];
  assign active_c = trim_regs_c[held_lane];
  assign active_total = TOTAL_W'(active_q) * TOTAL_W'($signed(
      {1'b0, trim_regs_q_step}
  )) + TOTAL_W'(active_c);

  always_comb begin
    case (held_kind)
      KIND_OFS:  active_rdata = word_t'($signed(front_regs_ofs_active[held_lane]));
      KIND_GAIN: active_rdata = word_t'($signed(front_regs_gain_active[held_lane]));
      KIND_SKEW: active_rdata = word_t'(active_total);
      default:   active_rdata = {active_c, TRIM_Q_FIELD_W'(active_q)};
    endcase
  end

  // STATISTICS READ
  // The read port is started on the start edge, and its data arrive for the
  // response edge.
  logic [INDEX_W-1:0] stats_wide;
  word_t stats_rdata;

  assign regs_stats_rd_en   = access_start && !pwrite && stats_mapped;
  assign regs_stats_rd_lane = stats_lane;

  always_comb begin
    if (stats_word == STAT_WORD_OVR) begin
      regs_stats_rd_field = STAT_OVR;
    end else if (stats_word == STAT_WORD_SAT) begin
      regs_stats_rd_field = STAT_SAT;
    end else begin
      regs_stats_rd_field = bdl_stat_field_e'(stats_word[3:1]);
    end
  end

  assign stats_wide = INDEX_W'($signed(stats_regs_rd_data));

  always_comb begin
    if (stats_word == STAT_WORD_OVR) begin
      stats_rdata = word_t'(stats_regs_rd_data[OVR_CNT_W-1:0]);
    end else if (stats_word == STAT_WORD_SAT) begin
      stats_rdata = word_t'(stats_regs_rd_data[SAT_FLAGS-1:0]);
    end else if (stats_word[0]) begin
      stats_rdata = high_word;
    end else begin
      stats_rdata = stats_wide[WORD_W-1:0];
    end
  end

  // HIGH WORD LATCH
  // The high half is taken on the response edge with the low half, and the
  // latch loads it as the LO read completes.
  logic  high_low_hit;
  word_t high_value;
  word_t high_pending;

  assign high_low_hit = word_addr == REG_TB_COUNT_LO || word_addr == REG_SYSREF_CAPT_LO ||
      word_addr == REG_SNAP_FIRST_LO || stats_low;

  always_comb begin
    if (word_addr == REG_TB_COUNT_LO) begin
      high_value = tb_regs_count[INDEX_W-1:WORD_W];
    end else if (word_addr == REG_SYSREF_CAPT_LO) begin
      high_value = tb_regs_capture[INDEX_W-1:WORD_W];
    end else if (word_addr == REG_SNAP_FIRST_LO) begin
      high_value = snap_regs_first[INDEX_W-1:WORD_W];
    end else begin
      high_value = stats_wide[INDEX_W-1:WORD_W];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_pending <= '0;
    end else if (access_respond && !pwrite && high_low_hit) begin
      high_pending <= high_value;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_word <= '0;
    end else if (read_done && high_low_hit) begin
      high_word <= high_pending;
    end
  end

  // READ DATA
  word_t read_value;
  word_t read_data;

  always_comb begin
    read_value = control_rdata | shadow_rdata;
    if (in_active) read_value = read_value | active_rdata;
    if (in_stats) read_value = read_value | stats_rdata;
    if (snap_data_hit) read_value = read_value | snap_regs_read_data;
  end

  assign read_data = (!pwrite && addr_mapped && !snap_data_refused) ? read_value : '0;

  // RESPONSE
  // PREADY, PSLVERR and PRDATA are loaded on the response edge and cleared as
  // the access completes.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready <= 1'b0;
      pslverr <= 1'b0;
      prdata <= '0;
      response_error <= '0;
    end else if (access_respond) begin
      pready <= 1'b1;
      pslverr <= access_error != '0;
      prdata <= read_data;
      response_error <= access_error;
    end else if (access_complete) begin
      pready <= 1'b0;
      pslverr <= 1'b0;
      prdata <= '0;
      response_error <= '0;
    end
  end

endmodule
