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

  a_single_port :
  assert property (@(posedge clk) !(wr_valid && rd_valid));
  a_request_known :
  assert property (@(posedge clk) !$isunknown({wr_valid, rd_valid}));

endmodule

bind lbn_replay_buf lbn_replay_buf_chk u_chk (.*);
