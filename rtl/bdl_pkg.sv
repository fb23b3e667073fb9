// Shared formats, widths, structs and register map of the calibration engine.
package bdl_pkg;

  // GEOMETRY
  localparam int LANES = 16;
  localparam int LANE_W = 4;
  localparam int CODE_W = 12;
  localparam int SAMPLE_W = 16;  // 12 integer, 4 fraction bits
  localparam int SAMPLE_FRAC_W = 4;

  localparam int LAT_CORRECTOR = 16;
  localparam int LAT_TRIM_ONLY = 6;

  // COEFFICIENT FORMATS
  localparam int OFS_W = 12;  // 1/16 LSB
  localparam int GAIN_W = 16;  // gain = 1 + g * 2^-20
  localparam int GAIN_SHIFT = 20;
  localparam int SKEW_W = 16;  // 2^-22 of a sample period
  localparam int SKEW_SHIFT = 22;
  localparam int DERIV_W = 18;
  localparam int TOTAL_W = 20;  // integer part of the total skew T
  localparam int DTC_W = 7;
  localparam int DTC_MIN = -64;
  localparam int DTC_MAX = 63;
  localparam int Q_W = 12;
  localparam int Q_DEFAULT = 1510;

  // Integrators carry 12 fraction bits below the coefficient LSB
  localparam int INT_FRAC_W = 12;
  localparam int OFS_INT_W = OFS_W + INT_FRAC_W;
  localparam int GAIN_INT_W = GAIN_W + INT_FRAC_W;
  localparam int SKEW_FRAC_W = INT_FRAC_W;
  localparam int SKEW_INT_W = TOTAL_W + SKEW_FRAC_W;  // total skew T in integrator units

  // DIFFERENTIATOR
  // Antisymmetric taps h[1..7] at 2^-15, weighted least-squares fit of a
  // derivative over 0 to 0.4444 of the sample rate (dv/scripts/diff_taps.py).
  localparam int DIFF_HALF = 7;
  localparam int DIFF_COEF_W = 16;
  localparam int DIFF_SHIFT = 15;
  localparam logic signed [DIFF_COEF_W-1:0] DIFF_TAP[1:DIFF_HALF] = '{
      16'sd32210,
      -16'sd15289,
      16'sd9333,
      -16'sd6174,
      16'sd4228,
      -16'sd3383,
      16'sd1648
  };

  // STATISTICS
  localparam int ACC_W = 56;
  localparam int OVR_CNT_W = 25;
  localparam int WIN_LOG2_MIN = 12;
  localparam int WIN_LOG2_MAX = 24;
  localparam int WIN_LOG2_W = 5;
  localparam int GUARD_SUM_W = ACC_W + LANE_W;  // sum of the sixteen B_k, or of the lane powers

  typedef enum logic [2:0] {
    STAT_SUM   = 3'd0,
    STAT_POWER = 3'd1,
    STAT_MSD   = 3'd2,
    STAT_SENS  = 3'd3,
    STAT_OOB_B = 3'd4,
    STAT_OOB_C = 3'd5,
    STAT_OVR   = 3'd6,
    STAT_SAT   = 3'd7
  } bdl_stat_field_e;

  // Saturation flags as returned for STAT_SAT, one bit per accumulator
  localparam int SAT_SUM = 0;
  localparam int SAT_POWER = 1;
  localparam int SAT_MSD = 2;
  localparam int SAT_SENS = 3;
  localparam int SAT_OOB_B = 4;
  localparam int SAT_OOB_C = 5;
  localparam int SAT_FLAGS = 6;

  // SCHEDULE
  localparam int GAP_BASE = 512;
  localparam int GAP_DITHER_W = 9;
  localparam logic [15:0] GAP_LFSR_SEED = 16'hACE1;
  localparam int RESTART_LEAD = 1024;
  localparam int COMMIT_MIN_LEAD = 1024;
  localparam int COMMIT_PREP = 8;  // firing precedes the first strobe cycle
  localparam int L_APPLY_W = 7;
  localparam int INDEX_W = 64;
  localparam int CYCLE_W = 60;

  // BEATS
  typedef logic signed [CODE_W-1:0] code_t;
  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef logic signed [DERIV_W-1:0] deriv_t;

  typedef struct packed {
    logic [LANES-1:0]  ovr;
    code_t [LANES-1:0] code;
  } bdl_raw_beat_t;

  typedef struct packed {
    logic [LANES-1:0] ovr;
    sample_t [LANES-1:0] sample;
  } bdl_beat_t;

  typedef struct packed {
    logic marker;
    logic realign;
    logic win_start;
    logic win_last;
    logic win_abort;
    logic upd_land;
    logic [LANES-1:0] commit_mask;
  } bdl_side_t;

  // TUSER
  localparam int TUSER_W = 21;
  localparam int TUSER_OVR = 0;
  localparam int TUSER_MARKER = 16;
  localparam int TUSER_REALIGN = 17;
  localparam int TUSER_UPDATE = 18;
  localparam int TUSER_COMMIT = 19;
  localparam int TUSER_WIN_START = 20;

  // CALIBRATION CONFIGURATION
  localparam int EXP_W = 5;
  localparam int GEAR_W = 16;

  typedef struct packed {
    logic [EXP_W-1:0]  start_exp;
    logic [EXP_W-1:0]  final_exp;
    logic [GEAR_W-1:0] gear_windows;
    logic [EXP_W-1:0]  leak_shift;
  } bdl_step_cfg_t;

  typedef enum logic [1:0] {
    MODE_STATISTICS  = 2'd0,
    MODE_HYBRID      = 2'd1,
    MODE_OUT_OF_BAND = 2'd2,
    MODE_RESERVED    = 2'd3   // acts as MODE_HYBRID
  } bdl_cal_mode_e;

  typedef struct packed {
    logic [5:0] det_shift;  // det(M) below P0 P2 >> det_shift falls back
    logic [5:0] p2_shift;  // P2 below the sum over patterns >> p2_shift falls back
    logic [2:0] moment_leak;  // moment average over 2^moment_leak windows
    logic [3:0] gear_slack;  // fallback skew waits for the gain gear within this many bits of final
    logic [7:0] warm_up;  // averaged windows before a pattern is solved
  } bdl_solver_cfg_t;

  typedef struct packed {
    logic ofs_en;
    logic gain_en;
    logic skew_en;
    logic trim_en;
    logic dc_remove;
    bdl_cal_mode_e mode;
    logic [WIN_LOG2_W-1:0] win_log2;
    bdl_step_cfg_t ofs_step;
    bdl_step_cfg_t gain_step;
    bdl_step_cfg_t skew_step;
    logic [31:0] pwr_floor;
    logic [5:0] sens_shift;
    logic [15:0] mean_spread;
    logic [5:0] pwr_spread_shift;
    logic [15:0] ofs_delta;
    logic [15:0] trim_win;
    logic [Q_W-1:0] trim_q;
    logic [7:0] trim_hold;
    bdl_solver_cfg_t solver;
  } bdl_cal_cfg_t;

  // Skew command from the loop to the trim, one lane per command
  localparam int SKEW_ERR_W = ACC_W + LANE_W;  // running-sum error E_k
  localparam int SKEW_DELTA_W = TOTAL_W + SKEW_FRAC_W + 1;  // step up to +2^31

  typedef struct packed {
    logic load;  // delta holds the new total T of the lane, with no re-centering after it
    logic recentre;  // after the lane commands of a window that advanced
    logic [LANE_W-1:0] lane;
    logic signed [SKEW_DELTA_W-1:0] delta;
    logic signed [SKEW_ERR_W-1:0] err;
    logic [ACC_W-1:0] sens;
  } bdl_skew_cmd_t;

  // STATUS BITS
  localparam int ST_ACC_SAT = 0;
  localparam int ST_INT_LIMIT = 1;
  localparam int ST_TRIM_LIMIT = 2;
  localparam int ST_FRZ_OVR = 3;
  localparam int ST_FRZ_SAT = 4;
  localparam int ST_FRZ_POWER = 5;
  localparam int ST_FRZ_SENS = 6;
  localparam int ST_FRZ_MEAN_SPREAD = 7;
  localparam int ST_FRZ_PWR_SPREAD = 8;
  localparam int ST_FRZ_OFS_DELTA = 9;
  localparam int ST_REALIGN = 10;
  localparam int ST_COMMIT_CANCELLED = 11;
  localparam int ST_COMMIT_REFUSED = 12;
  localparam int ST_COMMIT_LANDED = 13;
  localparam int ST_WINDOW_DONE = 14;
  localparam int ST_UPDATE_DROPPED = 15;
  localparam int ST_SNAP_READ_ERR = 16;
  localparam int ST_APB_ERR = 17;
  localparam int ST_RESTART_REFUSED = 18;
  localparam int ST_SNAP_DONE = 19;
  localparam int ST_SNAP_CANCELLED = 20;
  localparam int ST_FRZ_GUARD = 21;
  localparam int STATUS_W = 22;

  // REGISTER MAP
  localparam int APB_ADDR_W = 16;
  localparam int APB_DATA_W = 32;
  localparam logic [31:0] BDL_ID = 32'h4244_4C01;

  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_VARIANT = 16'h0004;
  localparam logic [15:0] REG_CTRL = 16'h0008;
  localparam logic [15:0] REG_STATUS = 16'h000C;
  localparam logic [15:0] REG_IRQ_EN = 16'h0010;
  localparam logic [15:0] REG_WINDOW_COUNT = 16'h0014;
  localparam logic [15:0] REG_L_APPLY = 16'h0018;

  localparam logic [15:0] REG_TB_COUNT_LO = 16'h0020;
  localparam logic [15:0] REG_TB_COUNT_HI = 16'h0024;
  localparam logic [15:0] REG_SYSREF_CTRL = 16'h0028;
  localparam logic [15:0] REG_SYSREF_PERIOD = 16'h002C;
  localparam logic [15:0] REG_RELOAD_LO = 16'h0030;
  localparam logic [15:0] REG_RELOAD_HI = 16'h0034;
  localparam logic [15:0] REG_SYSREF_CAPT_LO = 16'h0038;
  localparam logic [15:0] REG_SYSREF_CAPT_HI = 16'h003C;
  localparam logic [15:0] REG_MARKER_SHIFT = 16'h0040;

  localparam logic [15:0] REG_COMMIT_N_LO = 16'h0050;
  localparam logic [15:0] REG_COMMIT_N_HI = 16'h0054;
  localparam logic [15:0] REG_COMMIT_CTRL = 16'h0058;
  localparam logic [15:0] REG_DIRTY_OFS = 16'h0060;
  localparam logic [15:0] REG_DIRTY_GAIN = 16'h0064;
  localparam logic [15:0] REG_DIRTY_SKEW = 16'h0068;
  localparam logic [15:0] REG_DIRTY_DTC = 16'h006C;
  localparam logic [15:0] REG_DIRTY_CFG = 16'h0070;

  // Shadowed calibration configuration, dirty bit = (offset - 0x80) / 4
  localparam logic [15:0] REG_CAL_CTRL = 16'h0080;
  localparam logic [15:0] REG_OFS_STEP = 16'h0084;
  localparam logic [15:0] REG_OFS_GEAR = 16'h0088;
  localparam logic [15:0] REG_GAIN_STEP = 16'h008C;
  localparam logic [15:0] REG_GAIN_GEAR = 16'h0090;
  localparam logic [15:0] REG_SKEW_STEP = 16'h0094;
  localparam logic [15:0] REG_SKEW_GEAR = 16'h0098;
  localparam logic [15:0] REG_PWR_FLOOR = 16'h009C;
  localparam logic [15:0] REG_QUAL_SHIFT = 16'h00A0;
  localparam logic [15:0] REG_MEAN_SPREAD = 16'h00A4;
  localparam logic [15:0] REG_OFS_DELTA = 16'h00A8;
  localparam logic [15:0] REG_TRIM_WIN = 16'h00AC;
  localparam logic [15:0] REG_TRIM_Q = 16'h00B0;
  localparam logic [15:0] REG_TRIM_HOLD = 16'h00B4;
  localparam logic [15:0] REG_SOLVER_CFG = 16'h00B8;
  localparam int CFG_REGS = 15;

  // Out-of-band solver status and guard band freezes, read-only
  localparam logic [15:0] REG_GUARD_COUNT = 16'h0074;
  localparam logic [15:0] REG_SOLVER_STATUS = 16'h0078;

  // Freeze and event counters, 16-bit saturating, read-only
  localparam logic [15:0] REG_CNT_BASE = 16'h00C0;
  localparam int CNT_FRZ_OVR = 0;
  localparam int CNT_FRZ_SAT = 1;
  localparam int CNT_FRZ_POWER = 2;
  localparam int CNT_FRZ_SENS = 3;
  localparam int CNT_FRZ_MEAN_SPREAD = 4;
  localparam int CNT_FRZ_PWR_SPREAD = 5;
  localparam int CNT_FRZ_OFS_DELTA = 6;
  localparam int CNT_UPDATE_DROPPED = 7;
  localparam int CNT_REALIGN = 8;
  localparam int CNT_COMMIT_CANCELLED = 9;
  localparam int COUNTERS = 10;

  // Snapshot buffer control
  localparam logic [15:0] REG_SNAP_CTRL = 16'h00E8;
  localparam logic [15:0] REG_SNAP_STATUS = 16'h00EC;
  localparam logic [15:0] REG_SNAP_N_LO = 16'h00F0;
  localparam logic [15:0] REG_SNAP_N_HI = 16'h00F4;
  localparam logic [15:0] REG_SNAP_FIRST_LO = 16'h00F8;
  localparam logic [15:0] REG_SNAP_FIRST_HI = 16'h00FC;

  // Per-lane shadows at base + 16 * lane
  localparam logic [15:0] REG_SHADOW_BASE = 16'h0100;
  localparam logic [15:0] LANE_OFS = 16'h0;
  localparam logic [15:0] LANE_GAIN = 16'h4;
  localparam logic [15:0] LANE_SKEW = 16'h8;
  localparam logic [15:0] LANE_DTC = 16'hC;

  // Per-lane active coefficients at base + 16 * lane, one wait state
  localparam logic [15:0] REG_ACTIVE_BASE = 16'h0200;

  // Per-lane statistics at base + 64 * lane, one wait state
  localparam logic [15:0] REG_STATS_BASE = 16'h0400;

  // Snapshot data, 32 bytes per beat, lanes 2p and 2p+1 in the word at 4p
  localparam logic [15:0] REG_SNAP_DATA_BASE = 16'h8000;
  localparam int SNAP_BEATS = 1024;
  localparam int SNAP_ADDR_W = 10;
  localparam int SNAP_WAIT = 2;  // wait states of a snapshot data read

  typedef enum logic [1:0] {
    SNAP_TRIG_NOW    = 2'd0,
    SNAP_TRIG_INDEX  = 2'd1,
    SNAP_TRIG_MARKER = 2'd2
  } bdl_snap_trig_e;

  localparam int SNAP_CTRL_SOURCE = 0;  // 0 corrected output, 1 raw input
  localparam int SNAP_CTRL_TRIG_LSB = 1;
  localparam int SNAP_CTRL_ARM = 8;
  localparam int SNAP_CTRL_CANCEL = 9;

  localparam int SNAP_ST_ARMED = 0;
  localparam int SNAP_ST_CAPTURING = 1;
  localparam int SNAP_ST_DONE = 2;

  // CONTROL BITS
  localparam int CTRL_CAL_RESTART = 0;

  typedef struct packed {
    logic cancel;
    logic now;
    logic arm;
  } bdl_commit_op_t;

  // Freeze reasons in status and counter order
  typedef struct packed {
    logic ofs_delta;
    logic pwr_spread;
    logic mean_spread;
    logic sens;
    logic power;
    logic sat;
    logic ovr;
  } bdl_frz_t;

  localparam int COMMIT_WAIT = 3;  // wait states of a COMMIT_CTRL write

  typedef enum logic [1:0] {
    SYSREF_OFF        = 2'd0,
    SYSREF_ONE_SHOT   = 2'd1,
    SYSREF_CONTINUOUS = 2'd2
  } bdl_sysref_mode_e;

endpackage
