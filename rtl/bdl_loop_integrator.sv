// Offset and gain integrators with their gears, commit loads and restart reload.
module bdl_loop_integrator
  import bdl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic          regs_ofs_en,
    input logic          regs_gain_en,
    input logic          regs_dc_remove,
    input bdl_step_cfg_t regs_ofs_step,
    input bdl_step_cfg_t regs_gain_step,

    input logic             eval_int_done,
    input logic             eval_int_ofs_frozen,
    input logic             eval_int_gain_frozen,
    input logic [LANES-1:0] eval_int_ofs_up,
    input logic [LANES-1:0] eval_int_ofs_down,
    input logic [LANES-1:0] eval_int_gain_up,
    input logic [LANES-1:0] eval_int_gain_down,
    input logic [LANES-1:0] eval_int_lane_ovr,
    input logic [LANES-1:0] eval_int_sat_sum,
    input logic [LANES-1:0] eval_int_sat_gain,

    input logic seq_window_complete,
    input logic seq_restart,

    input logic                             solver_int_gain_wr,
    input logic [LANES-1:0][GAIN_INT_W-1:0] solver_int_gain_val,
    input logic                             solver_gain_advanced,

    input logic                            tb_fire,
    input logic                            tb_loop_resume_next,
    input logic [   LANES-1:0][ OFS_W-1:0] regs_shadow_ofs,
    input logic [   LANES-1:0][GAIN_W-1:0] regs_shadow_gain,
    input logic [   LANES-1:0]             regs_dirty_ofs,
    input logic [   LANES-1:0]             regs_dirty_gain,
    input logic [CFG_REGS-1:0]             regs_dirty_cfg,

    output logic [LANES-1:0][ OFS_W-1:0] int_front_ofs_val,
    output logic [LANES-1:0][GAIN_W-1:0] int_front_gain_val,
    output logic                         int_front_commit_wr,
    output logic [LANES-1:0]             int_front_ofs_mask,
    output logic [LANES-1:0]             int_front_gain_mask,

    output logic [LANES-1:0][GAIN_INT_W-1:0] int_solver_gain,
    output logic [EXP_W-1:0]                 int_solver_gain_exp,

    output logic int_eval_ofs_final,
    output logic int_loop_gain_final,
    output logic int_eval_delta_store,
    output logic int_eval_delta_forget,
    output logic int_regs_int_limit,
    output logic int_window_owed,  // a completed window has not been applied yet
    output logic int_busy
);

  localparam int WIDE_W = 34;  // holds I - leak(I) + 2^31
  localparam int MID_W = GAIN_INT_W + 1;
  localparam int CFG_OFS_STEP = (int'(REG_OFS_STEP) - int'(REG_CAL_CTRL)) / 4;
  localparam int CFG_OFS_GEAR = (int'(REG_OFS_GEAR) - int'(REG_CAL_CTRL)) / 4;
  localparam int CFG_GAIN_STEP = (int'(REG_GAIN_STEP) - int'(REG_CAL_CTRL)) / 4;
  localparam int CFG_GAIN_GEAR = (int'(REG_GAIN_GEAR) - int'(REG_CAL_CTRL)) / 4;

  localparam logic signed [WIDE_W-1:0] OFS_MAX = WIDE_W'((1 << (OFS_INT_W - 1)) - 1);
  localparam logic signed [WIDE_W-1:0] OFS_MIN = -WIDE_W'(1 << (OFS_INT_W - 1));
  localparam logic signed [WIDE_W-1:0] GAIN_MAX = WIDE_W'((1 << (GAIN_INT_W - 1)) - 1);
  localparam logic signed [WIDE_W-1:0] GAIN_MIN = -WIDE_W'(1 << (GAIN_INT_W - 1));
  localparam logic signed [MID_W-1:0] CENTER_MAX = MID_W'((1 << (GAIN_INT_W - 1)) - 1);
  localparam logic signed [MID_W-1:0] CENTER_MIN = -MID_W'(1 << (GAIN_INT_W - 1));

  typedef logic signed [OFS_INT_W-1:0] ofs_int_t;
  typedef logic signed [GAIN_INT_W-1:0] gain_int_t;
  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef logic signed [MID_W-1:0] mid_t;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_UPDATE,
    ST_UPDATE_DRAIN,
    ST_MIDPOINT,
    ST_RECENTER,
    ST_RECENTER_DRAIN,
    ST_FINISH
  } state_e;

  typedef struct packed {
    logic [EXP_W-1:0]  exponent;
    logic [GEAR_W-1:0] count;
  } gear_t;

  ofs_int_t [LANES-1:0] ofs_int;
  gain_int_t [LANES-1:0] gain_int;
  logic [LANES-1:0][OFS_W-1:0] ofs_committed;
  logic [LANES-1:0][GAIN_W-1:0] gain_committed;

  // QUALIFICATION
  logic [LANES-1:0] ofs_qual_now;
  logic [LANES-1:0] gain_qual_now;
  logic [LANES-1:0] ofs_qual;
  logic [LANES-1:0] gain_qual;
  logic ofs_frozen;
  logic gain_frozen;

  assign ofs_frozen  = eval_int_ofs_frozen;
  assign gain_frozen = eval_int_gain_frozen;

  always_comb begin
    ofs_qual_now[0] = regs_ofs_en && regs_dc_remove && !ofs_frozen &&
        !eval_int_lane_ovr[0] && !eval_int_sat_sum[0];
    gain_qual_now[0] = 1'b0;
    for (int k = 1; k < LANES; k++) begin
      ofs_qual_now[k] = regs_ofs_en && !ofs_frozen && !eval_int_lane_ovr[k] &&
          !eval_int_lane_ovr[0] && !eval_int_sat_sum[k] && !eval_int_sat_sum[0];
      gain_qual_now[k] = regs_gain_en && !gain_frozen && !eval_int_lane_ovr[k] &&
          !eval_int_lane_ovr[0] && !eval_int_sat_sum[k] && !eval_int_sat_sum[0] &&
          !eval_int_sat_gain[k] && !eval_int_sat_gain[0];
    end
  end

  // CONTROL
  state_e state;
  logic discard;  // a restart came after the window completed
  logic [LANE_W-1:0] issue_lane;
  logic update_last;
  logic recenter_last;
  logic limit_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      issue_lane <= '0;
    end else begin
      case (state)
        ST_IDLE: begin
          issue_lane <= '0;
          if (eval_int_done) state <= ST_UPDATE;
        end
        ST_UPDATE: begin
          issue_lane <= issue_lane + 1'b1;
          if (issue_lane == LANE_W'(LANES - 1)) state <= ST_UPDATE_DRAIN;
        end
        ST_UPDATE_DRAIN: begin
          if (update_last) state <= |gain_qual ? ST_MIDPOINT : ST_FINISH;
        end
        ST_MIDPOINT: state <= ST_RECENTER;
        ST_RECENTER: begin
          issue_lane <= issue_lane + 1'b1;
          if (issue_lane == LANE_W'(LANES - 1)) state <= ST_RECENTER_DRAIN;
        end
        ST_RECENTER_DRAIN: begin
          if (recenter_last) state <= ST_FINISH;
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ofs_qual  <= '0;
      gain_qual <= '0;
    end else if (eval_int_done) begin
      ofs_qual  <= ofs_qual_now;
      gain_qual <= gain_qual_now;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_window_owed <= 1'b0;
      discard <= 1'b0;
    end else begin
      if (seq_window_complete) begin
        int_window_owed <= 1'b1;
      end else if (state == ST_FINISH) begin
        int_window_owed <= 1'b0;
      end
      if (seq_restart && int_window_owed) begin
        discard <= 1'b1;
      end else if (state == ST_FINISH) begin
        discard <= 1'b0;
      end
    end
  end

  assign int_busy = state != ST_IDLE;

  // GEARS
  gear_t ofs_gear;
  gear_t gain_gear;
  logic  ofs_gear_reload;
  logic  gain_gear_reload;
  logic  ofs_gear_landing;  // the commit carries OFS_STEP or OFS_GEAR
  logic  gain_gear_landing;

  function automatic gear_t gear_advance(gear_t gear, logic [GEAR_W-1:0] windows,
                                         logic [EXP_W-1:0] final_exp);
    gear_t next;
    next = gear;
    if (windows != '0) begin
      if (gear.count + 1'b1 >= windows) begin
        next.count = '0;
        if (gear.exponent > final_exp) next.exponent = gear.exponent - 1'b1;
      end else begin
        next.count = gear.count + 1'b1;
      end
    end
    return next;
  endfunction

  // A reload reads START_EXP one cycle after it is requested, because a
  // commit landing changes the configuration on the same edge.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ofs_gear_reload   <= 1'b1;
      gain_gear_reload  <= 1'b1;
      ofs_gear_landing  <= 1'b0;
      gain_gear_landing <= 1'b0;
    end else begin
      ofs_gear_reload  <= seq_restart || (tb_loop_resume_next && ofs_gear_landing);
      gain_gear_reload <= seq_restart || (tb_loop_resume_next && gain_gear_landing);
      if (tb_fire) begin
        ofs_gear_landing  <= regs_dirty_cfg[CFG_OFS_STEP] || regs_dirty_cfg[CFG_OFS_GEAR];
        gain_gear_landing <= regs_dirty_cfg[CFG_GAIN_STEP] || regs_dirty_cfg[CFG_GAIN_GEAR];
      end else if (tb_loop_resume_next) begin
        ofs_gear_landing  <= 1'b0;
        gain_gear_landing <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ofs_gear  <= '0;
      gain_gear <= '0;
    end else begin
      if (ofs_gear_reload) begin
        ofs_gear <= '{exponent: regs_ofs_step.start_exp, count: '0};
      end else if (state == ST_FINISH && !discard && |ofs_qual) begin
        ofs_gear <= gear_advance(ofs_gear, regs_ofs_step.gear_windows, regs_ofs_step.final_exp);
      end
      if (gain_gear_reload) begin
        gain_gear <= '{exponent: regs_gain_step.start_exp, count: '0};
      end else if ((state == ST_FINISH && !discard && |gain_qual) || solver_gain_advanced) begin
        gain_gear <= gear_advance(gain_gear, regs_gain_step.gear_windows, regs_gain_step.final_exp);
      end
    end
  end

  assign int_solver_gain_exp = gain_gear.exponent;
  assign int_eval_ofs_final = ofs_gear.exponent <= regs_ofs_step.final_exp;
  assign int_loop_gain_final = gain_gear.exponent <= regs_gain_step.final_exp;
  assign int_eval_delta_store = state == ST_FINISH && !discard && |ofs_qual;
  assign int_eval_delta_forget = seq_restart || tb_loop_resume_next;

  // UPDATE PIPELINE
  // Stage 1 takes the leak and the step, stage 2 subtracts the leak, and the
  // write adds the step and saturates. Frozen lanes pass through unchanged.
  // Both helpers return through if statements, because an unsigned '0 in a
  // conditional operator would turn the arithmetic shift into a logical one.
  function automatic wide_t leak_of(wide_t value, logic [EXP_W-1:0] shift);
    if (shift == '0) return '0;
    return value >>> shift;
  endfunction

  function automatic wide_t step_of(logic up, logic down, logic [EXP_W-1:0] exponent);
    wide_t step;
    step = wide_t'(1) <<< exponent;
    if (up) return step;
    if (down) return -step;
    return '0;
  endfunction

  logic [2:1] update_valid;
  logic [2:1][LANE_W-1:0] update_lane;
  wide_t ofs_value_s1;
  wide_t ofs_leak_s1;
  wide_t ofs_step_s1;
  wide_t gain_value_s1;
  wide_t gain_leak_s1;
  wide_t gain_step_s1;
  wide_t ofs_value_s2;
  wide_t ofs_step_s2;
  wide_t gain_value_s2;
  wide_t gain_step_s2;
  wide_t ofs_sum_s3;
  wide_t gain_sum_s3;
  ofs_int_t ofs_new;
  gain_int_t gain_new;
  logic ofs_clamped;
  logic gain_clamped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_valid <= '0;
    end else begin
      update_valid <= {update_valid[1], state == ST_UPDATE};
    end
  end

  always_ff @(posedge clk) begin
    update_lane[1] <= issue_lane;
    update_lane[2] <= update_lane[1];
    if (state == ST_UPDATE) begin
      ofs_value_s1 <= wide_t'(ofs_int[issue_lane]);
      gain_value_s1 <= wide_t'(gain_int[issue_lane]);
      ofs_leak_s1 <= ofs_qual[issue_lane] ? leak_of(
          wide_t'(ofs_int[issue_lane]), regs_ofs_step.leak_shift
      ) : '0;
      gain_leak_s1 <= gain_qual[issue_lane] ? leak_of(
          wide_t'(gain_int[issue_lane]), regs_gain_step.leak_shift
      ) : '0;
      ofs_step_s1 <= ofs_qual[issue_lane] ? step_of(
          eval_int_ofs_up[issue_lane], eval_int_ofs_down[issue_lane], ofs_gear.exponent
      ) : '0;
      gain_step_s1 <= gain_qual[issue_lane] ? step_of(
          eval_int_gain_up[issue_lane], eval_int_gain_down[issue_lane], gain_gear.exponent
      ) : '0;
    end
    if (update_valid[1]) begin
      ofs_value_s2  <= ofs_value_s1 - ofs_leak_s1;
      gain_value_s2 <= gain_value_s1 - gain_leak_s1;
      ofs_step_s2   <= ofs_step_s1;
      gain_step_s2  <= gain_step_s1;
    end
  end

  assign ofs_sum_s3  = ofs_value_s2 + ofs_step_s2;
  assign gain_sum_s3 = gain_value_s2 + gain_step_s2;

  always_comb begin
    ofs_clamped  = 1'b1;
    gain_clamped = 1'b1;
    if (ofs_sum_s3 > OFS_MAX) begin
      ofs_new = OFS_INT_W'(OFS_MAX);
    end else if (ofs_sum_s3 < OFS_MIN) begin
      ofs_new = OFS_INT_W'(OFS_MIN);
    end else begin
      ofs_new = OFS_INT_W'(ofs_sum_s3);
      ofs_clamped = 1'b0;
    end
    if (gain_sum_s3 > GAIN_MAX) begin
      gain_new = GAIN_INT_W'(GAIN_MAX);
    end else if (gain_sum_s3 < GAIN_MIN) begin
      gain_new = GAIN_INT_W'(GAIN_MIN);
    end else begin
      gain_new = GAIN_INT_W'(gain_sum_s3);
      gain_clamped = 1'b0;
    end
  end

  assign update_last = update_valid[2] && update_lane[2] == LANE_W'(LANES - 1);

  // MIDRANGE
  // The extremes follow the written gains, so the midpoint is known one
  // cycle after the last lane.
  gain_int_t gain_max;
  gain_int_t gain_min;
  mid_t midpoint;
  logic recenter_valid;
  logic [LANE_W-1:0] recenter_lane;
  mid_t recenter_diff;
  gain_int_t recenter_new;
  logic recenter_clamped;

  always_ff @(posedge clk) begin
    if (update_valid[2]) begin
      if (update_lane[2] == '0 || gain_new > gain_max) gain_max <= gain_new;
      if (update_lane[2] == '0 || gain_new < gain_min) gain_min <= gain_new;
    end
    if (state == ST_MIDPOINT) begin
      midpoint <= (mid_t'(gain_max) + mid_t'(gain_min)) >>> 1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recenter_valid <= '0;
    end else begin
      recenter_valid <= state == ST_RECENTER;
    end
  end

  always_ff @(posedge clk) begin
    recenter_lane <= issue_lane;
    if (state == ST_RECENTER) begin
      recenter_diff <= mid_t'(gain_int[issue_lane]) - midpoint;
    end
  end

  always_comb begin
    recenter_clamped = 1'b1;
    if (recenter_diff > CENTER_MAX) begin
      recenter_new = GAIN_INT_W'(CENTER_MAX);
    end else if (recenter_diff < CENTER_MIN) begin
      recenter_new = GAIN_INT_W'(CENTER_MIN);
    end else begin
      recenter_new = GAIN_INT_W'(recenter_diff);
      recenter_clamped = 1'b0;
    end
  end

  assign recenter_last = recenter_valid && recenter_lane == LANE_W'(LANES - 1);

  // INTEGRATORS
  // A restart reload or a commit load wins over an update write. Neither
  // meets a live update, because a restart discards the window in progress
  // and the engine is idle when a commit fires. The solver writes every gain
  // long after the lane pass of its window has finished.
  logic write_enable;

  assign write_enable = !discard && !seq_restart;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ofs_int <= '0;
      gain_int <= '0;
      ofs_committed <= '0;
      gain_committed <= '0;
    end else begin
      for (int k = 0; k < LANES; k++) begin
        if (seq_restart) begin
          ofs_int[k]  <= {ofs_committed[k], INT_FRAC_W'(0)};
          gain_int[k] <= {gain_committed[k], INT_FRAC_W'(0)};
        end else begin
          if (tb_fire && regs_dirty_ofs[k]) begin
            ofs_int[k] <= {regs_shadow_ofs[k], INT_FRAC_W'(0)};
            ofs_committed[k] <= regs_shadow_ofs[k];
          end else if (write_enable && update_valid[2] && update_lane[2] == LANE_W'(k)) begin
            ofs_int[k] <= ofs_new;
          end
          if (tb_fire && regs_dirty_gain[k]) begin
            gain_int[k] <= {regs_shadow_gain[k], INT_FRAC_W'(0)};
            gain_committed[k] <= regs_shadow_gain[k];
          end else if (write_enable && update_valid[2] && update_lane[2] == LANE_W'(k)) begin
            gain_int[k] <= gain_new;
          end else if (write_enable && recenter_valid && recenter_lane == LANE_W'(k)) begin
            gain_int[k] <= recenter_new;
          end else if (solver_int_gain_wr) begin
            gain_int[k] <= solver_int_gain_val[k];
          end
        end
      end
    end
  end

  assign int_solver_gain = gain_int;

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      int_front_ofs_val[k]  = ofs_int[k][OFS_INT_W-1:INT_FRAC_W];
      int_front_gain_val[k] = gain_int[k][GAIN_INT_W-1:INT_FRAC_W];
    end
  end

  // COMMIT WRITE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_front_commit_wr <= 1'b0;
      int_front_ofs_mask  <= '0;
      int_front_gain_mask <= '0;
    end else begin
      int_front_commit_wr <= tb_fire;
      if (tb_fire) begin
        int_front_ofs_mask  <= regs_dirty_ofs;
        int_front_gain_mask <= regs_dirty_gain;
      end
    end
  end

  // INT_LIMIT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_hit <= 1'b0;
      int_regs_int_limit <= 1'b0;
    end else begin
      if (state == ST_IDLE) begin
        limit_hit <= 1'b0;
      end else if ((update_valid[2] && (ofs_clamped || gain_clamped)) ||
                   (recenter_valid && recenter_clamped)) begin
        limit_hit <= 1'b1;
      end
      int_regs_int_limit <= state == ST_FINISH && !discard && limit_hit;
    end
  end

endmodule
