// Readout bank evaluation of one window: lane powers, spreads and freeze reasons.
module bdl_loop_eval
  import bdl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  stats_loop_window_done,
    input logic [WIN_LOG2_W-1:0] seq_eval_win_log2,
    input logic [          31:0] regs_pwr_floor,
    input logic [           5:0] regs_sens_shift,
    input logic                  regs_solver_mode,
    input logic [          15:0] regs_mean_spread,
    input logic [           5:0] regs_pwr_spread_shift,
    input logic [          15:0] regs_ofs_delta,
    input logic                  int_eval_ofs_final,
    input logic                  int_eval_delta_store,
    input logic                  int_eval_delta_forget,

    output logic                              loop_stats_rd_en,
    output logic            [     LANE_W-1:0] loop_stats_rd_lane,
    output bdl_stat_field_e                   loop_stats_rd_field,
    input  logic            [      ACC_W-1:0] stats_loop_rd_data,
    input  logic            [GUARD_SUM_W-1:0] stats_loop_sol_b_sum, // E_G, signed

    output logic                          eval_int_done,
    output bdl_frz_t                      eval_int_frz,
    output logic                          eval_int_frz_guard,
    output logic     [LANES-1:0]          eval_int_ofs_up,       // offset sign +1
    output logic     [LANES-1:0]          eval_int_ofs_down,     // offset sign -1
    output logic     [LANES-1:0]          eval_int_gain_up,      // gain sign +1
    output logic     [LANES-1:0]          eval_int_gain_down,    // gain sign -1
    output logic     [LANES-1:0]          eval_int_lane_ovr,     // OVR_k > 0
    output logic     [LANES-1:0]          eval_int_sat_sum,
    output logic     [LANES-1:0]          eval_int_sat_gain,
    output logic                          eval_solver_mode,
    output logic                          eval_skew_msd_valid,
    output logic                          eval_skew_msd_first,   // D_0, the first of a window
    output logic                          eval_skew_msd_last,    // D_15
    output logic     [ACC_W-1:0]          eval_skew_msd,
    output logic     [LANES-1:0][ACC_W:0] eval_solver_variance,  // P_k - P_0
    output logic                          eval_busy
);

  // A window of at most 2^24 beats keeps every SUM within 41 bits, so only
  // those bits are carried.
  localparam int MEAN_W = 41;
  localparam int SQUARE_W = 2 * MEAN_W;
  localparam int POWER_W = ACC_W;
  localparam int TOTAL_POWER_W = ACC_W + LANE_W;
  localparam int HALF_W = POWER_W / 2;
  localparam int TOTAL_HALF_W = TOTAL_POWER_W / 2;
  localparam int DELTA_W = MEAN_W + 1;  // dm_k
  localparam int DRIFT_W = DELTA_W + 1;  // dm_k - dm'_k
  localparam int READ_SLOTS = 6;

  typedef logic signed [MEAN_W-1:0] mean_t;
  typedef logic signed [DELTA_W-1:0] delta_t;
  typedef logic signed [DRIFT_W-1:0] drift_t;
  typedef logic [POWER_W-1:0] power_t;
  typedef logic [TOTAL_POWER_W-1:0] total_t;

  typedef struct packed {
    logic [LANE_W-1:0]    lane;
    mean_t                mean;
    power_t               power;
    power_t               sens;
    logic                 ovr;
    logic [SAT_FLAGS-1:0] sat;
  } lane_record_t;

  // READ SEQUENCE
  // Every lane takes six cycles, one per field read, which matches the six
  // products of its squaring.
  logic solver_mode;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      solver_mode <= 1'b0;
    end else if (stats_loop_window_done) begin
      solver_mode <= regs_solver_mode;
    end
  end

  logic read_active;
  logic [LANE_W-1:0] read_lane;
  logic [2:0] read_slot;
  logic return_valid;
  logic [2:0] return_slot;
  logic [LANE_W-1:0] return_lane;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_active <= 1'b0;
      read_lane   <= '0;
      read_slot   <= '0;
    end else if (stats_loop_window_done) begin
      read_active <= 1'b1;
      read_lane   <= '0;
      read_slot   <= '0;
    end else if (read_active) begin
      if (read_slot == 3'(READ_SLOTS - 1)) begin
        read_slot   <= '0;
        read_lane   <= read_lane + 1'b1;
        read_active <= read_lane != LANE_W'(LANES - 1);
      end else begin
        read_slot <= read_slot + 1'b1;
      end
    end
  end

  always_comb begin
    case (read_slot)
      3'd0: loop_stats_rd_field = STAT_SUM;
      3'd1: loop_stats_rd_field = STAT_POWER;
      3'd2: loop_stats_rd_field = STAT_SENS;
      3'd3: loop_stats_rd_field = STAT_OVR;
      3'd4: loop_stats_rd_field = STAT_SAT;
      default: loop_stats_rd_field = STAT_MSD;
    endcase
  end

  assign loop_stats_rd_en   = read_active;
  assign loop_stats_rd_lane = read_lane;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_valid <= 1'b0;
      return_slot  <= '0;
      return_lane  <= '0;
    end else begin
      return_valid <= loop_stats_rd_en;
      if (loop_stats_rd_en) begin
        return_slot <= read_slot;
        return_lane <= read_lane;
      end
    end
  end

  // LANE RECORD
  lane_record_t record;
  logic [ACC_W-1:0] record_msd;
  logic record_done;

  always_ff @(posedge clk) begin
    if (return_valid) begin
      record.lane <= return_lane;
      case (return_slot)
        3'd0: record.mean <= mean_t'(stats_loop_rd_data);
        3'd1: record.power <= stats_loop_rd_data;
        3'd2: record.sens <= stats_loop_rd_data;
        3'd3: record.ovr <= |stats_loop_rd_data[OVR_CNT_W-1:0];
        3'd4: record.sat <= stats_loop_rd_data[SAT_FLAGS-1:0];
        default: record_msd <= stats_loop_rd_data;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_done <= 1'b0;
    end else begin
      record_done <= return_valid && return_slot == 3'(READ_SLOTS - 1);
    end
  end

  assign eval_solver_mode = solver_mode;
  assign eval_skew_msd_valid = record_done;
  assign eval_skew_msd_first = record.lane == '0;
  assign eval_skew_msd_last = record.lane == LANE_W'(LANES - 1);
  assign eval_skew_msd = record_msd;

  // SQUARING
  // The record of a lane waits beside the squarer, and is replaced only
  // after the last product of its square has been issued.
  lane_record_t square_record;
  lane_record_t wait_record;
  logic [2:0] square_count;
  logic square_done;
  logic [SQUARE_W-1:0] square;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square_count <= '0;
    end else if (record_done) begin
      square_count <= 3'(READ_SLOTS - 1);
    end else if (square_count != '0) begin
      square_count <= square_count - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (record_done) square_record <= record;
    if (square_count == 3'd1) wait_record <= square_record;
  end

  bdl_loop_square #(
      .MEAN_W(MEAN_W)
  ) u_square (
      .clk              (clk),
      .rst_n            (rst_n),
      .eval_square_start(record_done),
      .eval_square_mean (record.mean),
      .square_eval_done (square_done),
      .square_eval_value(square)
  );

  // LANE REDUCTION
  // Wide subtractions and compares are split into halves over two stages,
  // with the borrow registered between them.
  logic [WIN_LOG2_W-1:0] win_log2;
  logic [5:1] step_valid;
  lane_record_t lane_record;
  logic lane_first;
  power_t square_shifted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_valid <= '0;
      win_log2   <= WIN_LOG2_W'(WIN_LOG2_MIN);
    end else begin
      step_valid <= {step_valid[4:1], square_done};
      if (stats_loop_window_done) win_log2 <= seq_eval_win_log2;
    end
  end

  always_ff @(posedge clk) begin
    if (square_done) begin
      lane_record <= wait_record;
      lane_first <= wait_record.lane == '0;
      square_shifted <= POWER_W'(square >> win_log2);
    end
  end

  // Step 1: power low half, mean terms
  mean_t mean_zero;
  mean_t mean_max;
  mean_t mean_min;
  delta_t delta;
  logic mean_above;
  logic mean_below;
  logic [HALF_W-1:0] power_low;
  logic power_borrow;
  total_t sens_total;
  logic sens_carry;

  always_ff @(posedge clk) begin
    if (step_valid[1]) begin
      {power_borrow, power_low} <= {1'b0, lane_record.power[HALF_W-1:0]} -
          {1'b0, square_shifted[HALF_W-1:0]};
      {sens_carry, sens_total[TOTAL_HALF_W-1:0]} <=
          (lane_first ? '0 : {1'b0, sens_total[TOTAL_HALF_W-1:0]}) +
          {1'b0, lane_record.sens[TOTAL_HALF_W-1:0]};
      delta <= DELTA_W'(lane_record.mean) - DELTA_W'(lane_first ? lane_record.mean : mean_zero);
      mean_above <= lane_record.mean > mean_max;
      mean_below <= lane_record.mean < mean_min;
    end
  end

  // SPREAD LANES
  // Lanes with an overrange sample are left out of the spreads, so one lane
  // stuck at a rail freezes only its own loops.
  logic mean_seen;
  logic power_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mean_seen  <= 1'b0;
      power_seen <= 1'b0;
    end else begin
      if (step_valid[2]) mean_seen <= (!lane_first && mean_seen) || !lane_record.ovr;
      if (step_valid[5]) power_seen <= (!lane_first && power_seen) || !lane_record.ovr;
    end
  end

  // Step 2: power high half, mean extremes, offset sign and drift
  power_t power;
  delta_t [LANES-1:1] delta_now;
  delta_t [LANES-1:1] delta_prev;
  logic [DELTA_W-1:0] delta_prev_lane;
  logic delta_held;
  drift_t drift;
  logic [LANES-1:0] ofs_up;
  logic [LANES-1:0] ofs_down;

  assign delta_prev_lane = delta_prev[lane_record.lane=='0?LANE_W'(1) : lane_record.lane];

  always_ff @(posedge clk) begin
    if (step_valid[2]) begin
      power <= {
        lane_record.power[POWER_W-1:HALF_W] - square_shifted[POWER_W-1:HALF_W] -
                (POWER_W - HALF_W)'(power_borrow),
        power_low
      };
      sens_total[TOTAL_POWER_W-1:TOTAL_HALF_W] <=
          (lane_first ? '0 : sens_total[TOTAL_POWER_W-1:TOTAL_HALF_W]) +
          (TOTAL_POWER_W - TOTAL_HALF_W)'(lane_record.sens[POWER_W-1:TOTAL_HALF_W]) +
          (TOTAL_POWER_W - TOTAL_HALF_W)'(sens_carry);
      if (!lane_record.ovr && (lane_first || !mean_seen || mean_above)) begin
        mean_max <= lane_record.mean;
      end
      if (!lane_record.ovr && (lane_first || !mean_seen || mean_below)) begin
        mean_min <= lane_record.mean;
      end
      if (lane_first) mean_zero <= lane_record.mean;
      drift <= {delta[DELTA_W-1], delta} - {delta_prev_lane[DELTA_W-1], delta_prev_lane};
      if (lane_first) begin
        ofs_up[0]   <= !lane_record.mean[MEAN_W-1] && lane_record.mean != '0;
        ofs_down[0] <= lane_record.mean[MEAN_W-1];
      end else begin
        delta_now[lane_record.lane] <= delta;
        ofs_up[lane_record.lane] <= !delta[DELTA_W-1] && delta != '0;
        ofs_down[lane_record.lane] <= delta[DELTA_W-1];
      end
    end
  end

  // Step 3: power compares, low halves
  power_t power_zero;
  power_t power_max;
  power_t power_min;
  total_t power_total;
  logic total_carry;
  logic [HALF_W:0] below_max_low;  // max P - P
  logic [HALF_W:0] above_min_low;  // P - min P
  logic [HALF_W:0] versus_zero_low;  // P - P_0
  logic [DRIFT_W-1:0] drift_size;

  always_ff @(posedge clk) begin
    if (step_valid[3]) begin
      below_max_low <= {1'b0, power_max[HALF_W-1:0]} - {1'b0, power[HALF_W-1:0]};
      above_min_low <= {1'b0, power[HALF_W-1:0]} - {1'b0, power_min[HALF_W-1:0]};
      versus_zero_low <= {1'b0, power[HALF_W-1:0]} - {1'b0, power_zero[HALF_W-1:0]};
      {total_carry, power_total[TOTAL_HALF_W-1:0]} <=
          (lane_first ? '0 : {1'b0, power_total[TOTAL_HALF_W-1:0]}) +
          {1'b0, power[TOTAL_HALF_W-1:0]};
      drift_size <= drift[DRIFT_W-1] ? DRIFT_W'(-drift) : DRIFT_W'(drift);
    end
  end

  // Step 4: power compares, high halves
  logic [HALF_W:0] below_max_high;
  logic [HALF_W:0] above_min_high;
  logic [HALF_W:0] versus_zero_high;
  logic versus_zero_equal_low;
  logic [LANES-1:1] drift_over;

  always_ff @(posedge clk) begin
    if (step_valid[4]) begin
      below_max_high <= {1'b0, power_max[POWER_W-1:HALF_W]} - {1'b0, power[POWER_W-1:HALF_W]} -
          (HALF_W + 1)'(below_max_low[HALF_W]);
      above_min_high <= {1'b0, power[POWER_W-1:HALF_W]} - {1'b0, power_min[POWER_W-1:HALF_W]} -
          (HALF_W + 1)'(above_min_low[HALF_W]);
      versus_zero_high <= {1'b0, power[POWER_W-1:HALF_W]} - {1'b0, power_zero[POWER_W-1:HALF_W]} -
          (HALF_W + 1)'(versus_zero_low[HALF_W]);
      versus_zero_equal_low <= versus_zero_low[HALF_W-1:0] == '0;
      power_total[TOTAL_POWER_W-1:TOTAL_HALF_W] <=
          (lane_first ? '0 : power_total[TOTAL_POWER_W-1:TOTAL_HALF_W]) +
          (TOTAL_POWER_W - TOTAL_HALF_W)'(power[POWER_W-1:TOTAL_HALF_W]) +
          (TOTAL_POWER_W - TOTAL_HALF_W)'(total_carry);
      if (!lane_first) begin
        drift_over[lane_record.lane] <= drift_size > (DRIFT_W'(regs_ofs_delta) << win_log2);
      end
    end
  end

  // Step 5: power extremes and gain sign
  logic [LANES-1:0] gain_up;
  logic [LANES-1:0] gain_down;
  logic [LANES-1:0] lane_ovr;
  logic [LANES-1:0] lane_sat;
  logic [LANES-1:0] sat_sum;
  logic [LANES-1:0] sat_gain;
  logic [LANES-1:0][ACC_W:0] variance;
  logic lanes_done;

  always_ff @(posedge clk) begin
    if (step_valid[5]) begin
      if (!lane_record.ovr && (lane_first || !power_seen || below_max_high[HALF_W])) begin
        power_max <= power;
      end
      if (!lane_record.ovr && (lane_first || !power_seen || above_min_high[HALF_W])) begin
        power_min <= power;
      end
      if (lane_first) power_zero <= power;
      gain_up[lane_record.lane] <= !lane_first && versus_zero_high[HALF_W];
      gain_down[lane_record.lane] <= !lane_first && !versus_zero_high[HALF_W] &&
          !(versus_zero_high[HALF_W-1:0] == '0 && versus_zero_equal_low);
      lane_ovr[lane_record.lane] <= lane_record.ovr;
      lane_sat[lane_record.lane] <= |lane_record.sat;
      sat_sum[lane_record.lane] <= lane_record.sat[SAT_SUM];
      sat_gain[lane_record.lane] <= lane_record.sat[SAT_POWER];
      variance[lane_record.lane] <= lane_first ? '0 : {versus_zero_high, versus_zero_low[HALF_W-1:0]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lanes_done <= 1'b0;
    end else begin
      lanes_done <= step_valid[5] && lane_record.lane == LANE_W'(LANES - 1);
    end
  end

  // DELTA MEMORY
  always_ff @(posedge clk) begin
    if (int_eval_delta_store) delta_prev <= delta_now;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delta_held <= 1'b0;
    end else if (int_eval_delta_forget) begin
      delta_held <= 1'b0;
    end else if (int_eval_delta_store) begin
      delta_held <= 1'b1;
    end
  end

  // WINDOW REASONS
  logic [4:1] final_valid;
  logic [DELTA_W-1:0] mean_spread;
  logic [DELTA_W-1:0] mean_limit;
  total_t floor_limit;
  total_t sens_limit;
  power_t spread_limit;
  logic [HALF_W:0] power_spread_low;
  power_t power_spread;
  logic [TOTAL_HALF_W:0] floor_low;  // total P - floor
  logic [TOTAL_HALF_W:0] sens_low;  // total S - limit
  logic [TOTAL_HALF_W:0] guard_low;  // total P - E_G
  logic [TOTAL_HALF_W:0] guard_high;
  logic guard_negative;
  logic [HALF_W:0] spread_low;  // limit - spread
  logic frz_mean_spread;
  logic frz_power;
  logic frz_sens;
  logic frz_pwr_spread;
  logic frz_guard;
  logic [TOTAL_HALF_W:0] floor_high;
  logic [TOTAL_HALF_W:0] sens_high;
  logic [HALF_W:0] spread_high;

  assign spread_high = {1'b0, spread_limit[POWER_W-1:HALF_W]} -
      {1'b0, power_spread[POWER_W-1:HALF_W]} - (HALF_W + 1)'(spread_low[HALF_W]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_valid <= '0;
    end else begin
      final_valid <= {final_valid[3:1], lanes_done};
    end
  end

  always_ff @(posedge clk) begin
    if (lanes_done) begin
      mean_spread <= DELTA_W'(mean_max) - DELTA_W'(mean_min);
      mean_limit <= DELTA_W'(regs_mean_spread) << win_log2;
      floor_limit <= TOTAL_POWER_W'(regs_pwr_floor) << win_log2;
      sens_limit <= power_total >> regs_sens_shift;
      spread_limit <= power_max >> regs_pwr_spread_shift;
      power_spread_low <= {1'b0, power_max[HALF_W-1:0]} - {1'b0, power_min[HALF_W-1:0]};
    end
    if (final_valid[1]) begin
      frz_mean_spread <= mean_seen && mean_spread > mean_limit;
      power_spread <= {
        power_max[POWER_W-1:HALF_W] - power_min[POWER_W-1:HALF_W] -
                       (POWER_W - HALF_W)'(power_spread_low[HALF_W]),
        power_spread_low[HALF_W-1:0]
      };
      floor_low <= {1'b0, power_total[TOTAL_HALF_W-1:0]} - {1'b0, floor_limit[TOTAL_HALF_W-1:0]};
      sens_low <= {1'b0, sens_total[TOTAL_HALF_W-1:0]} - {1'b0, sens_limit[TOTAL_HALF_W-1:0]};
      guard_low <= {1'b0, power_total[TOTAL_HALF_W-1:0]} -
          {1'b0, stats_loop_sol_b_sum[TOTAL_HALF_W-1:0]};
      guard_negative <= stats_loop_sol_b_sum[GUARD_SUM_W-1];
    end
    if (final_valid[2]) begin
      floor_high <= {1'b0, power_total[TOTAL_POWER_W-1:TOTAL_HALF_W]} -
          {1'b0, floor_limit[TOTAL_POWER_W-1:TOTAL_HALF_W]} -
          (TOTAL_HALF_W + 1)'(floor_low[TOTAL_HALF_W]);
      sens_high <= {1'b0, sens_total[TOTAL_POWER_W-1:TOTAL_HALF_W]} -
          {1'b0, sens_limit[TOTAL_POWER_W-1:TOTAL_HALF_W]} - (TOTAL_HALF_W + 1)'(sens_low[TOTAL_HALF_W]);
      guard_high <= {1'b0, power_total[TOTAL_POWER_W-1:TOTAL_HALF_W]} -
          {1'b0, stats_loop_sol_b_sum[GUARD_SUM_W-1:TOTAL_HALF_W]} -
          (TOTAL_HALF_W + 1)'(guard_low[TOTAL_HALF_W]);
      spread_low <= {1'b0, spread_limit[HALF_W-1:0]} - {1'b0, power_spread[HALF_W-1:0]};
    end
    if (final_valid[3]) begin
      frz_power <= floor_high[TOTAL_HALF_W];
      frz_sens <= sens_high[TOTAL_HALF_W];
      frz_pwr_spread <= power_seen && spread_high[HALF_W];
      frz_guard <= solver_mode && !guard_negative && guard_high[TOTAL_HALF_W];
    end
  end

  // RESULTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eval_int_done <= 1'b0;
    end else begin
      eval_int_done <= final_valid[4];
    end
  end

  always_ff @(posedge clk) begin
    if (final_valid[4]) begin
      eval_int_frz <= '{
          ofs_delta: int_eval_ofs_final && delta_held && |drift_over,
          pwr_spread: frz_pwr_spread,
          mean_spread: frz_mean_spread,
          sens: frz_sens,
          power: frz_power,
          sat: |lane_sat,
          ovr: |lane_ovr
      };
      eval_int_ofs_up <= ofs_up;
      eval_int_ofs_down <= ofs_down;
      eval_int_gain_up <= gain_up;
      eval_int_gain_down <= gain_down;
      eval_int_lane_ovr <= lane_ovr;
      eval_int_sat_sum <= sat_sum;
      eval_int_sat_gain <= sat_gain;
      eval_solver_variance <= variance;
      eval_int_frz_guard <= frz_guard;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eval_busy <= 1'b0;
    end else if (stats_loop_window_done || final_valid[4]) begin
      eval_busy <= stats_loop_window_done;
    end
  end

endmodule
