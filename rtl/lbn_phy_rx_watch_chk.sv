module lbn_phy_rx_watch_chk
  import lbn_pkg::*;
  import lbn_phy_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 framing,
    input logic                                 idle,
    input lane_map_t                            map,
    input logic                                 parity_check,
    input logic      [ NumLanes-1:0]            lane_valid,
    input logic      [ NumLanes-1:0][LaneW-1:0] lane_words,
    input logic      [DataLanes-1:0]            parity_err,
    input logic                                 parity_excess,
    input logic                                 lane_lost,
    input logic                                 train_seen
);

  // first edge skipped, flops still hold their random start values
  bit clk_armed_q = 1'b0;

  always @(posedge clk) clk_armed_q <= 1'b1;

  // faults are raised only while framing and held until the receiver idles
  a_raise_while_framing :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) $rose(
      parity_excess
  ) || $rose(
      lane_lost
  ) || $rose(
      train_seen
  ) |-> $past(
      framing
  ));
  a_held_until_idle :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) $fell(
      parity_excess
  ) || $fell(
      lane_lost
  ) || $fell(
      train_seen
  ) |-> $past(
      idle
  ));
  a_no_parity_on_substituted_spare :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      map.spare_used || !parity_check |-> parity_err == '0);

endmodule

bind lbn_phy_rx_watch lbn_phy_rx_watch_chk u_chk (.*);
