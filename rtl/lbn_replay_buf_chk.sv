module lbn_replay_buf_chk
  import lbn_pkg::*;
#(
    localparam int ReplayIdxW = $clog2(ReplayFlits)
) (
    input logic                  clk,
    input logic                  wr_valid,
    input logic [ReplayIdxW-1:0] wr_slot,
    input logic [  BeatIdxW-1:0] wr_beat_idx,
    input logic [     BeatW-1:0] wr_beat,
    input logic                  rd_valid,
    input logic [ReplayIdxW-1:0] rd_slot,
    input logic [  BeatIdxW-1:0] rd_beat_idx,
    input logic [     BeatW-1:0] rd_beat
);

  // first edge skipped, flops still hold their random start values
  bit clk_armed_q = 1'b0;

  always @(posedge clk) clk_armed_q <= 1'b1;

  a_single_port :
  assert property (@(posedge clk) disable iff (!clk_armed_q) !(wr_valid && rd_valid));
  a_request_known :
  assert property (@(posedge clk) disable iff (!clk_armed_q) !$isunknown({wr_valid, rd_valid}));

endmodule

bind lbn_replay_buf lbn_replay_buf_chk u_chk (.*);
