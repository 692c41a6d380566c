module lbn_phy_tx_chk
  import lbn_pkg::*;
  import lbn_phy_pkg::*;
#(
    parameter bit LANE_REPAIR_EN = LaneRepairEnDefault
) (
    input logic                                clk,
    input logic                                rst_n,
    input ptx_ctrl_t                           tc_ptx_ctrl,
    input ptx_stat_t                           ptx_tc_stat,
    input logic                                fifo_ptx_valid,
    input logic                                ptx_fifo_ready,
    input logic      [   BeatW-1:0]            fifo_ptx_beat,
    input logic      [BeatIdxW-1:0]            fifo_ptx_beat_idx,
    input logic                                fifo_ptx_flit_avail,
    input logic      [NumLanes-1:0][LaneW-1:0] phy_tx_data,
    input logic      [NumLanes-1:0]            phy_tx_valid,
    input logic                                ctrl_req_s,
    input logic                                ctrl_ack_q,
    input logic                                armed_q,
    input logic      [                2:0]     flit_word_q,
    input lane_map_t                           map,
    input logic                                warm,
    input logic      [          SetIdxW-1:0]   set_word_q,
    input train_adv_t                          set_adv_q,
    input logic      [NumLanes-1:0][LaneW-1:0] tx_data_d
);

  // first edge skipped, flops still hold their random start values
  bit clk_armed_q = 1'b0;

  always @(posedge clk) clk_armed_q <= 1'b1;

  logic pop;
  logic last_beat;

  assign pop       = fifo_ptx_valid && ptx_fifo_ready;
  assign last_beat = (fifo_ptx_beat_idx == BeatIdxW'(FlitBeats - 1));

  // fifo read side
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) ptx_fifo_ready |-> fifo_ptx_valid);
  a_whole_flit :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      ptx_tc_stat.sending && pop && fifo_ptx_beat_idx == '0 |-> fifo_ptx_flit_avail);
  a_beats_back_to_back_x16 :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      ptx_tc_stat.sending && !map.width_x8 && pop && !last_beat
      |=> ptx_fifo_ready || !fifo_ptx_valid);
  a_beats_paired_x8 :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      ptx_tc_stat.sending && map.width_x8 && pop && !last_beat
      |=> !ptx_fifo_ready ##1 (ptx_fifo_ready || !fifo_ptx_valid));

  // control capture, stable then valid
  a_ack_follows_req :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) $changed(
      ctrl_ack_q
  ) |-> ctrl_ack_q == $past(
      ctrl_req_s
  ));
  a_data_needs_arm :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) ptx_tc_stat.sending |-> armed_q);

  // lanes
  a_training_all_lanes :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      !ptx_tc_stat.sending && warm |=> &phy_tx_valid);
  a_quiet_until_warm :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) !warm |=> phy_tx_valid == '0);

  // ordered sets, one advertisement per set and word 3 the complement of word 1
  a_set_info_held :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      !ptx_tc_stat.sending && set_word_q != '0 |=> $stable(set_adv_q));
  a_word3_complement :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      !ptx_tc_stat.sending && warm && set_word_q == SetIdxW'(3) |-> tx_data_d == ~$past(tx_data_d, 2));
  a_map_held_in_flit :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      ptx_tc_stat.sending && (flit_word_q != '0) |-> $stable(map));
  a_spare_always_on :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      ptx_tc_stat.sending |=> phy_tx_valid[SpareLane]);
  if (!LANE_REPAIR_EN) begin : g_no_repair
    a_map_without_repair :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) map == '0);
  end

endmodule

bind lbn_phy_tx lbn_phy_tx_chk #(.LANE_REPAIR_EN(LANE_REPAIR_EN)) u_chk (.*);
