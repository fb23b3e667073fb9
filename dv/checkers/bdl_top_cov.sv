// Cover points of commit landings and resets, and the hook that writes the coverage file.
module bdl_top_cov
  import bdl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic rst_sync_n,

    input logic         [   LANES-1:0] dtc_update,
    input bdl_side_t                   tb_front_side_s1,
    input logic                        tb_fire,
    input logic                        tb_regs_evt_landed,
    input logic                        tb_regs_evt_realign,
    input logic                        tb_regs_commit_armed,
    input logic                        tb_regs_commit_fired,
    input logic                        regs_loop_restart_next,
    input bdl_cal_cfg_t                regs_cal_cfg,
    input logic         [CFG_REGS-1:0] regs_dirty_cfg,
    input logic                        stats_loop_window_done,
    input logic                        snap_regs_busy,
    input logic                        pready,
    input logic                        psel,
    input logic                        penable
);

  import "DPI-C" context function void bdl_coverage_write();

  final bdl_coverage_write();

  // LANDING OFFSET AND STROBES
  // The landing is scored two cycles after it is reported, when every
  // strobe of the commit has been seen.
  logic in_commit;
  logic strobed;
  logic mask_seen;
  logic [LANE_W-1:0] offset;
  logic [2:1] landed_delay;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_commit <= 1'b0;
      strobed <= 1'b0;
      mask_seen <= 1'b0;
      offset <= '0;
      landed_delay <= '0;
    end else begin
      landed_delay <= {landed_delay[1], tb_regs_evt_landed};
      if (tb_fire) begin
        in_commit <= 1'b1;
        strobed   <= 1'b0;
        mask_seen <= 1'b0;
      end else if (landed_delay[2]) begin
        in_commit <= 1'b0;
      end
      if (in_commit && |dtc_update) strobed <= 1'b1;
      if (in_commit && !mask_seen && |tb_front_side_s1.commit_mask) begin
        mask_seen <= 1'b1;
        for (int k = LANES - 1; k >= 0; k--) begin
          if (tb_front_side_s1.commit_mask[k]) offset <= LANE_W'(k);
        end
      end
    end
  end

  for (genvar f = 0; f < LANES; f++) begin : g_offset
    c_land_strobed :
    cover property (@(posedge clk) landed_delay[2] && offset == f && strobed);
    c_land_plain :
    cover property (@(posedge clk) landed_delay[2] && offset == f && !strobed);
  end

  // RESETS AND RESTARTS, EACH ALONE
  // The flag starts low by its initializer, so that the reset driven before
  // the first edge does not count as one in mid-traffic.
  logic running = 1'b0;

  always_ff @(posedge clk) begin
    if (rst_n) running <= 1'b1;
  end

  c_reset_mid_traffic :
  cover property (@(posedge clk) running && !rst_n);

  // The units leave reset with the synchronized reset. The access phase may
  // already be on the first edge after its release, or on the second when the
  // setup phase takes the first.
  logic [2:1] rst_history;

  always_ff @(posedge clk) begin
    rst_history <= {rst_history[1], rst_sync_n};
  end

  c_reset_access_first :
  cover property (@(posedge clk) rst_sync_n && psel && penable && pready && !(&rst_history));
  c_restart_alone :
  cover property (@(posedge clk)
      regs_loop_restart_next && !tb_regs_commit_armed && !tb_regs_commit_fired && !snap_regs_busy);
  c_realign_alone :
  cover property (@(posedge clk)
      tb_regs_evt_realign && !tb_regs_commit_armed && !tb_regs_commit_fired && !snap_regs_busy);

  // CALIBRATION MODES
  // A commit that lands CAL_CTRL clears the solver's averages, whatever the
  // mode it carries.
  localparam int CFG_CAL_CTRL = 0;

  c_commit_cal_ctrl :
  cover property (@(posedge clk) tb_fire && regs_dirty_cfg[CFG_CAL_CTRL]);

  for (genvar m = 0; m < 4; m++) begin : g_mode
    c_window_in_mode :
    cover property (@(posedge clk) stats_loop_window_done && regs_cal_cfg.mode == bdl_cal_mode_e'(m));
  end

endmodule

bind bdl_top bdl_top_cov u_bdl_top_cov (.*);
