module lbn_replay_buf
  import lbn_pkg::*;
#(
    localparam int ReplayIdxW = $clog2(ReplayFlits)
) (
    /* verilator lint_off UNUSEDSIGNAL */
    // the proof does not follow flit contents, so the storage is left out
    input  logic                  clk,
    input  logic                  wr_valid,
    input  logic [ReplayIdxW-1:0] wr_slot,
    input  logic [  BeatIdxW-1:0] wr_beat_idx,
    input  logic [     BeatW-1:0] wr_beat,
    input  logic                  rd_valid,
    input  logic [ReplayIdxW-1:0] rd_slot,
    input  logic [  BeatIdxW-1:0] rd_beat_idx,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [     BeatW-1:0] rd_beat
);

  assign rd_beat = '0;

endmodule
