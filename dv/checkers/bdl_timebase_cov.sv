// Cover points of SYSREF, arming, cancel and firing of commits.
module bdl_timebase_cov
  import bdl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic           [          1:0] regs_tb_sysref_mode,
    input logic           [         23:0] regs_tb_sysref_period,
    input logic                           sysref_edge,
    input logic                           one_shot_armed,
    input logic                           realign,
    input bdl_commit_op_t                 op,
    input logic                           lead_exact,
    input logic                           arm_go,
    input logic                           cancel_go,
    input logic                           armed,
    input logic                           fired,
    input logic                           stopped,
    input logic                           cancel_request,
    input logic                           cancel_by_realign,
    input logic                           tb_fire,
    input logic           [L_APPLY_W-1:0] regs_l_apply
);

  // SYSREF
  c_sysref_off :
  cover property (@(posedge clk) sysref_edge && regs_tb_sysref_mode == 2'(SYSREF_OFF));
  c_sysref_mode3 :
  cover property (@(posedge clk) sysref_edge && regs_tb_sysref_mode == 2'd3);
  c_sysref_one_shot :
  cover property (@(posedge clk) realign && one_shot_armed);
  c_sysref_one_shot_unarmed :
  cover property (@(posedge clk)
      sysref_edge && regs_tb_sysref_mode == 2'(SYSREF_ONE_SHOT) && !one_shot_armed);
  c_sysref_continuous :
  cover property (@(posedge clk)
      realign && regs_tb_sysref_mode == 2'(SYSREF_CONTINUOUS) && regs_tb_sysref_period > 24'd1);
  c_sysref_continuous_in_phase :
  cover property (@(posedge clk)
      sysref_edge && regs_tb_sysref_mode == 2'(SYSREF_CONTINUOUS) && !realign);

  // ARMING
  c_commit_arm :
  cover property (@(posedge clk) arm_go && op.arm);
  c_commit_now :
  cover property (@(posedge clk) arm_go && op.now);
  c_commit_lead_minimum :
  cover property (@(posedge clk) arm_go && op.arm && lead_exact);

  // CANCEL, REALIGNMENT AND FIRING
  c_cancel_armed :
  cover property (@(posedge clk) cancel_request);
  c_cancel_after_stop :
  cover property (@(posedge clk) cancel_request && stopped);
  c_cancel_idle :
  cover property (@(posedge clk) cancel_go && !armed && !fired);
  c_cancel_after_fire :
  cover property (@(posedge clk) cancel_go && fired);
  c_realign_armed :
  cover property (@(posedge clk) cancel_by_realign);
  c_realign_armed_stopped :
  cover property (@(posedge clk) cancel_by_realign && stopped);
  c_realign_fired :
  cover property (@(posedge clk) realign && fired);
  c_fire_l_apply_0 :
  cover property (@(posedge clk) tb_fire && regs_l_apply == '0);
  c_fire_l_apply_max :
  cover property (@(posedge clk) tb_fire && regs_l_apply == '1);

endmodule

bind bdl_timebase bdl_timebase_cov u_bdl_timebase_cov (.*);
