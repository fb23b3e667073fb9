// Cover points of APB wait states, errors and refusals.
module bdl_regs_cov
  import bdl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                            access_respond,
    input logic                            access_start,
    input logic                            penable,
    input logic           [           3:0] access_error,
    input logic                            pwrite,
    input logic           [           3:0] pstrb,
    input logic                            irq,
    input logic           [           1:0] access_waits,
    input logic                            addr_mapped,
    input logic                            addr_read_only,
    input logic                            in_active,
    input logic                            in_stats,
    input logic                            win_log2_bad,
    input logic                            marker_bad,
    input logic                            l_apply_locked,
    input logic                            snap_control_refused,
    input logic                            snap_data_hit,
    input logic                            snap_data_refused,
    input logic                            restart_refused,
    input logic                            restart_request,
    input bdl_commit_op_t                  commit_op,
    input logic                            commit_op_multiple,
    input logic                            commit_refused,
    input logic                            commit_write,
    input logic                            commit_realigned,
    input logic                            commit_busy,
    input logic                            tb_regs_commit_armed,
    input logic                            tb_regs_commit_fired,
    input logic                            tb_regs_lead_short,
    input logic                            tb_regs_evt_realign,
    input logic                            realign_d1,
    input logic                            realign_d2,
    input logic                            commit_arm_cancelled,
    input logic                            stats_low,
    input logic           [APB_ADDR_W-1:0] word_addr
);

  // Every decision is made on the response edge, one edge before the access
  // completes.
  logic read_done;
  logic write_done;
  logic access_done;
  logic pslverr;
  logic commit_arming;

  assign access_done = access_respond;
  assign commit_arming = access_done && (commit_op.arm || commit_op.now) && !commit_op_multiple;
  assign pslverr = access_error != '0;
  assign read_done = access_done && !pwrite;
  assign write_done = access_done && pwrite;

  // WAIT STATES
  c_read_no_wait :
  cover property (@(posedge clk) read_done && access_waits == 2'd0 && !pslverr);
  c_read_one_wait :
  cover property (@(posedge clk) read_done && access_waits == 2'd1 && !pslverr);
  c_read_one_wait_error :
  cover property (@(posedge clk) read_done && access_waits == 2'd1 && pslverr);
  c_snap_read_two_waits :
  cover property (@(posedge clk) read_done && snap_data_hit && access_waits == 2'd2);
  c_commit_three_waits :
  cover property (@(posedge clk) commit_write && access_done && !pslverr);
  c_write_no_wait :
  cover property (@(posedge clk) write_done && access_waits == 2'd0 && !pslverr);

  // ERRORS
  c_read_unmapped :
  cover property (@(posedge clk) read_done && !addr_mapped);
  c_write_unmapped :
  cover property (@(posedge clk) write_done && !addr_mapped);
  c_write_read_only :
  cover property (@(posedge clk) write_done && addr_mapped && addr_read_only);
  c_write_active_block :
  cover property (@(posedge clk) write_done && in_active);
  c_write_stats_block :
  cover property (@(posedge clk) write_done && in_stats);
  c_write_snap_data :
  cover property (@(posedge clk) write_done && snap_data_hit);
  c_win_log2_refused :
  cover property (@(posedge clk) write_done && win_log2_bad);
  c_marker_refused :
  cover property (@(posedge clk) write_done && marker_bad);
  c_l_apply_locked :
  cover property (@(posedge clk) write_done && l_apply_locked);
  c_snap_ctrl_refused :
  cover property (@(posedge clk) write_done && snap_control_refused);
  c_snap_read_refused :
  cover property (@(posedge clk) read_done && snap_data_refused);
  c_commit_refused :
  cover property (@(posedge clk) access_done && commit_refused);
  c_commit_multiple :
  cover property (@(posedge clk) access_done && commit_op_multiple);
  c_restart :
  cover property (@(posedge clk) write_done && restart_request && !restart_refused);
  c_restart_refused :
  cover property (@(posedge clk) access_done && restart_refused);
  c_commit_refused_armed :
  cover property (@(posedge clk) commit_arming && tb_regs_commit_armed);
  c_commit_refused_fired :
  cover property (@(posedge clk) commit_arming && tb_regs_commit_fired);
  c_commit_refused_lead :
  cover property (@(posedge clk)
      commit_arming && commit_op.arm && tb_regs_lead_short && !commit_busy && !commit_realigned);
  c_commit_refused_realign_t2 :
  cover property (@(posedge clk) commit_arming && tb_regs_evt_realign && !commit_busy);
  c_commit_refused_realign_t3 :
  cover property (@(posedge clk) commit_arming && realign_d1 && !commit_busy);
  c_commit_refused_realign_t4 :
  cover property (@(posedge clk) access_done && commit_refused && realign_d2 && commit_realigned);
  c_commit_cancelled_on_arming :
  cover property (@(posedge clk) commit_arm_cancelled);
  c_access_without_setup :
  cover property (@(posedge clk) access_start && penable);

  // STROBES, LATCH AND INTERRUPT
  c_write_partial_strobe :
  cover property (@(posedge clk) write_done && pstrb != 4'hF && pstrb != 4'h0 && !pslverr);
  c_write_no_strobe :
  cover property (@(posedge clk) write_done && pstrb == 4'h0);
  c_stats_low_read :
  cover property (@(posedge clk) read_done && stats_low);
  c_irq :
  cover property (@(posedge clk) irq);

  // SOLVER REGISTERS
  c_solver_cfg_write :
  cover property (@(posedge clk) write_done && word_addr == REG_SOLVER_CFG && !pslverr);
  c_solver_status_read :
  cover property (@(posedge clk) read_done && word_addr == REG_SOLVER_STATUS && !pslverr);
  c_guard_count_read :
  cover property (@(posedge clk) read_done && word_addr == REG_GUARD_COUNT && !pslverr);

endmodule

bind bdl_regs bdl_regs_cov u_bdl_regs_cov (.*);
