// Calibration configuration shadows, their commit payload and the active copy.
module bdl_regs_cfg
  import bdl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [  CFG_REGS-1:0] cfg_write,          // completing write with a byte strobe
    input logic [APB_DATA_W-1:0] write_data,
    input logic [APB_DATA_W-1:0] write_mask,
    input logic                  tb_fire,
    input logic                  tb_regs_evt_landed,

    output logic         [CFG_REGS-1:0][APB_DATA_W-1:0] cfg_shadow_word,
    output bdl_cal_cfg_t                                regs_shadow_cfg,
    output bdl_cal_cfg_t                                regs_cal_cfg,
    output logic         [CFG_REGS-1:0]                 regs_dirty_cfg
);

  typedef logic [CFG_REGS-1:0][APB_DATA_W-1:0] cfg_words_t;

  // REGISTER INDEX
  localparam int CFG_BASE = int'(REG_CAL_CTRL[APB_ADDR_W-1:2]);
  localparam int CAL_CTRL = int'(REG_CAL_CTRL[APB_ADDR_W-1:2]) - CFG_BASE;
  localparam int OFS_STEP = int'(REG_OFS_STEP[APB_ADDR_W-1:2]) - CFG_BASE;
  localparam int OFS_GEAR = int'(REG_OFS_GEAR[APB_ADDR_W-1:2]) - CFG_BASE;
  localparam int GAIN_STEP = int'(REG_GAIN_STEP[APB_ADDR_W-1:2]) - CFG_BASE;
  localparam int GAIN_GEAR = int'(REG_GAIN_GEAR[APB_ADDR_W-1:2]) - CFG_BASE;
  localparam int SKEW_STEP = int'(REG_SKEW_STEP[APB_ADDR_W-1:2]) - CFG_BASE;
  localparam int SKEW_GEAR = int'(REG_SKEW_GEAR[APB_ADDR_W-1:2]) - CFG_BASE;
  localparam int PWR_FLOOR = int'(REG_PWR_FLOOR[APB_ADDR_W-1:2]) - CFG_BASE;
  localparam int QUAL_SHIFT = int'(REG_QUAL_SHIFT[APB_ADDR_W-1:2]) - CFG_BASE;
  localparam int MEAN_SPREAD = int'(REG_MEAN_SPREAD[APB_ADDR_W-1:2]) - CFG_BASE;
  localparam int OFS_DELTA = int'(REG_OFS_DELTA[APB_ADDR_W-1:2]) - CFG_BASE;
  localparam int TRIM_WIN = int'(REG_TRIM_WIN[APB_ADDR_W-1:2]) - CFG_BASE;
  localparam int TRIM_Q = int'(REG_TRIM_Q[APB_ADDR_W-1:2]) - CFG_BASE;
  localparam int TRIM_HOLD = int'(REG_TRIM_HOLD[APB_ADDR_W-1:2]) - CFG_BASE;
  localparam int SOLVER_CFG = int'(REG_SOLVER_CFG[APB_ADDR_W-1:2]) - CFG_BASE;

  // FIELDS AND RESET VALUES
  function automatic cfg_words_t field_masks();
    cfg_words_t mask;
    mask[CAL_CTRL] = 32'h0000_1F7F;
    mask[OFS_STEP] = 32'h001F_1F1F;
    mask[OFS_GEAR] = 32'h0000_FFFF;
    mask[GAIN_STEP] = 32'h001F_1F1F;
    mask[GAIN_GEAR] = 32'h0000_FFFF;
    mask[SKEW_STEP] = 32'h001F_1F1F;
    mask[SKEW_GEAR] = 32'h0000_FFFF;
    mask[PWR_FLOOR] = 32'hFFFF_FFFF;
    mask[QUAL_SHIFT] = 32'h0000_3F3F;
    mask[MEAN_SPREAD] = 32'h0000_FFFF;
    mask[OFS_DELTA] = 32'h0000_FFFF;
    mask[TRIM_WIN] = 32'h0000_FFFF;
    mask[TRIM_Q] = 32'h0000_0FFF;
    mask[TRIM_HOLD] = 32'h0000_00FF;
    mask[SOLVER_CFG] = 32'hFFF7_3F3F;
    return mask;
  endfunction

  function automatic cfg_words_t reset_words();
    cfg_words_t value;
    value[CAL_CTRL] = 32'h0000_0C2F;
    value[OFS_STEP] = 32'h0000_0812;
    value[OFS_GEAR] = 32'd8;
    value[GAIN_STEP] = 32'h0000_0C15;
    value[GAIN_GEAR] = 32'd32;
    value[SKEW_STEP] = 32'h0000_0F16;
    value[SKEW_GEAR] = 32'd32;
    value[PWR_FLOOR] = 32'd65536;
    value[QUAL_SHIFT] = 32'h0000_0306;
    value[MEAN_SPREAD] = 32'd1024;
    value[OFS_DELTA] = 32'd3;
    value[TRIM_WIN] = 32'd1000;
    value[TRIM_Q] = 32'(Q_DEFAULT);
    value[TRIM_HOLD] = 32'd4;
    value[SOLVER_CFG] = 32'h0866_0A0F;
    return value;
  endfunction

  localparam cfg_words_t FIELD_MASK = field_masks();
  localparam cfg_words_t RESET_WORD = reset_words();

  function automatic bdl_cal_cfg_t cfg_fields(cfg_words_t word);
    bdl_cal_cfg_t cfg;
    cfg.ofs_en = word[CAL_CTRL][0];
    cfg.gain_en = word[CAL_CTRL][1];
    cfg.skew_en = word[CAL_CTRL][2];
    cfg.trim_en = word[CAL_CTRL][3];
    cfg.dc_remove = word[CAL_CTRL][4];
    cfg.mode = bdl_cal_mode_e'(word[CAL_CTRL][6:5]);
    cfg.win_log2 = word[CAL_CTRL][12:8];
    cfg.ofs_step = '{
        start_exp: word[OFS_STEP][4:0],
        final_exp: word[OFS_STEP][12:8],
        gear_windows: word[OFS_GEAR][GEAR_W-1:0],
        leak_shift: word[OFS_STEP][20:16]
    };
    cfg.gain_step = '{
        start_exp: word[GAIN_STEP][4:0],
        final_exp: word[GAIN_STEP][12:8],
        gear_windows: word[GAIN_GEAR][GEAR_W-1:0],
        leak_shift: word[GAIN_STEP][20:16]
    };
    cfg.skew_step = '{
        start_exp: word[SKEW_STEP][4:0],
        final_exp: word[SKEW_STEP][12:8],
        gear_windows: word[SKEW_GEAR][GEAR_W-1:0],
        leak_shift: word[SKEW_STEP][20:16]
    };
    cfg.pwr_floor = word[PWR_FLOOR];
    cfg.sens_shift = word[QUAL_SHIFT][5:0];
    cfg.pwr_spread_shift = word[QUAL_SHIFT][13:8];
    cfg.mean_spread = word[MEAN_SPREAD][15:0];
    cfg.ofs_delta = word[OFS_DELTA][15:0];
    cfg.trim_win = word[TRIM_WIN][15:0];
    cfg.trim_q = word[TRIM_Q][Q_W-1:0];
    cfg.trim_hold = word[TRIM_HOLD][7:0];
    cfg.solver = '{
        det_shift: word[SOLVER_CFG][5:0],
        p2_shift: word[SOLVER_CFG][13:8],
        moment_leak: word[SOLVER_CFG][18:16],
        gear_slack: word[SOLVER_CFG][23:20],
        warm_up: word[SOLVER_CFG][31:24]
    };
    return cfg;
  endfunction

  // SHADOWS AND DIRTY BITS
  // A write that completes at the firing edge sets its dirty bit again,
  // because it belongs to the next commit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_shadow_word <= RESET_WORD;
      regs_dirty_cfg  <= '0;
    end else begin
      for (int i = 0; i < CFG_REGS; i++) begin
        if (cfg_write[i]) begin
          cfg_shadow_word[i] <= ((cfg_shadow_word[i] & ~write_mask) | (write_data & write_mask)) &
              FIELD_MASK[i];
        end
        if (cfg_write[i] || tb_fire) regs_dirty_cfg[i] <= cfg_write[i];
      end
    end
  end

  // PAYLOAD
  cfg_words_t payload_word;
  logic [CFG_REGS-1:0] payload_dirty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      payload_word  <= RESET_WORD;
      payload_dirty <= '0;
    end else if (tb_fire) begin
      payload_word  <= cfg_shadow_word;
      payload_dirty <= regs_dirty_cfg;
    end
  end

  // ACTIVE CONFIGURATION
  cfg_words_t active_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_word <= RESET_WORD;
    end else if (tb_regs_evt_landed) begin
      for (int i = 0; i < CFG_REGS; i++) begin
        if (payload_dirty[i]) active_word[i] <= payload_word[i];
      end
    end
  end

  assign regs_shadow_cfg = cfg_fields(cfg_shadow_word);
  assign regs_cal_cfg = cfg_fields(active_word);

endmodule
