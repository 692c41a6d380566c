module lbn_phy_rx_chk
  import lbn_pkg::*;
  import lbn_phy_pkg::*;
#(
    parameter bit LANE_REPAIR_EN = LaneRepairEnDefault
) (
    input logic                                clk,
    input logic                                rst_n,
    input ptx_ctrl_t                           tc_ptx_ctrl,
    input prx_stat_t                           prx_tc_stat,
    input logic      [NumLanes-1:0][LaneW-1:0] phy_rx_data,
    input logic      [NumLanes-1:0]            phy_rx_valid,
    input logic                                prx_fifo_valid,
    input logic                                fifo_prx_ready,
    input logic      [   BeatW-1:0]            prx_fifo_beat,
    input logic                                prx_fifo_crc_ok,
    input logic                                fifo_prx_flit_space,
    input logic                                snap_ack_s,
    input logic                                snap_req_q,
    input logic                                snap_load_q,
    input lane_map_t                           map,
    input logic                                beat_valid_q,
    input logic                                beat_keep_q,
    input logic                                beat_first_q
);

  // first edge skipped, flops still hold their random start values
  bit clk_armed_q = 1'b0;

  always @(posedge clk) clk_armed_q <= 1'b1;

  logic [BeatIdxW-1:0] written_q;
  logic                lost;

  // a kept beat that meets a fifo in reset, the fifo starts empty again
  assign lost = beat_valid_q && beat_keep_q && !fifo_prx_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else if (lost) begin
      written_q <= '0;
    end else if (prx_fifo_valid) begin
      written_q <= written_q + 1'b1;
    end
  end

  // fifo write side, whole flits only
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) prx_fifo_valid |-> fifo_prx_ready);
  a_space_before_flit :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) prx_fifo_valid && written_q == '0 |-> $past(
      fifo_prx_flit_space
  ));
  a_flit_completes :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      written_q != '0 && !prx_fifo_valid && !lost |=> prx_fifo_valid || lost);
  a_flit_starts_at_beat_0 :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      prx_fifo_valid && written_q == '0 |-> beat_first_q);

  // snapshot held until the core has taken it
  a_snap_held :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) $changed(
      prx_tc_stat.snap
  ) |-> $past(
      snap_ack_s == snap_req_q && !snap_load_q
  ));
  a_snap_req_after_load :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) $changed(
      prx_tc_stat.snap_req
  ) |-> $past(
      snap_load_q
  ));

  if (!LANE_REPAIR_EN) begin : g_no_repair
    a_map_without_repair :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) map == '0);
  end

endmodule

bind lbn_phy_rx lbn_phy_rx_chk #(.LANE_REPAIR_EN(LANE_REPAIR_EN)) u_chk (.*);
