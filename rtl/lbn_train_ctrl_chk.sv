module lbn_train_ctrl_chk
  import lbn_pkg::*;
  import lbn_phy_pkg::*;
#(
    parameter bit LANE_REPAIR_EN = LaneRepairEnDefault
) (
    input logic               clk,
    input logic               rst_n,
    input ptx_ctrl_t          tc_ptx_ctrl,
    input ptx_stat_t          ptx_tc_stat,
    input prx_stat_t          prx_tc_stat,
    input logic               lrx_tc_retrain_req,
    input logic               lrx_tc_far_retrain,
    input logic               ltx_tc_retrain_req,
    input logic               tc_link_up,
    input logic               tc_link_reset,
    input logic               tc_ltx_replay_req,
    input phy_status_t        tc_rg_status,
    input logic        [15:0] tc_rg_far_retrain_count,
    input logic               busy
);

  // first edge skipped, flops still hold their random start values
  bit clk_armed_q = 1'b0;

  always @(posedge clk) clk_armed_q <= 1'b1;

  ptx_ctrl_t fields;

  always_comb begin
    fields             = tc_ptx_ctrl;
    fields.req         = 1'b0;
    fields.rx_snap_ack = 1'b0;
    fields.fresh       = 1'b0;
  end

  // fresh from reset until the link first comes up
  logic up_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_seen_q <= 1'b0;
    end else if (tc_link_up) begin
      up_seen_q <= 1'b1;
    end
  end

  a_fresh_until_up :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      tc_ptx_ctrl.fresh == !(tc_link_up || up_seen_q));

  // control to the word domains: fields settle, then req moves, then nothing until acknowledged
  a_req_follows_fields :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) $changed(
      fields
  ) |=> $changed(
      tc_ptx_ctrl.req
  ));
  a_fields_stable_at_req :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) $changed(
      tc_ptx_ctrl.req
  ) |-> $stable(
      fields
  ));
  a_fields_wait_for_ack :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) $changed(
      fields
  ) |-> $past(
      !busy
  ));

  // link layer restart and replay
  a_link_reset_pulse :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      tc_link_reset |-> !tc_link_up ##1 (tc_link_up && !tc_link_reset));
  a_replay_at_rise :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) tc_ltx_replay_req |-> tc_link_up && !$past(
      tc_link_up
  ));
  a_rise_announced :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) $rose(
      tc_link_up
  ) |-> tc_ltx_replay_req || $past(
      tc_link_reset
  ));
  a_up_needs_both_directions :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) $rose(
      tc_link_up
  ) |-> tc_ptx_ctrl.tx_data && tc_ptx_ctrl.rx_cmd == RX_DATA);
  a_status_link_up :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) tc_rg_status.link_up == tc_link_up);

  // far retrain count moves by one, and only for a far request that took the link down
  a_far_count_step :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) $changed(
      tc_rg_far_retrain_count
  ) |-> $past(
      lrx_tc_far_retrain && tc_link_up
  ) && !tc_link_up && tc_rg_far_retrain_count == $past(
      tc_rg_far_retrain_count
  ) + 16'd1);
  a_far_count_taken :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      lrx_tc_far_retrain && tc_link_up && tc_rg_far_retrain_count != '1 |=>
      $changed(
      tc_rg_far_retrain_count
  ));

  // only decisions the build allows
  if (!LANE_REPAIR_EN) begin : g_no_repair
    a_decision_in_build :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
        !tc_ptx_ctrl.decision.map.spare_used && !tc_ptx_ctrl.decision.map.width_x8);
  end

endmodule

bind lbn_train_ctrl lbn_train_ctrl_chk #(.LANE_REPAIR_EN(LANE_REPAIR_EN)) u_chk (.*);
