module lbn_replay_buf
  import lbn_pkg::*;
#(
    localparam int ReplayIdxW = $clog2(ReplayFlits)
) (
    input  logic                  clk,
    input  logic                  wr_valid,
    input  logic [ReplayIdxW-1:0] wr_slot,
    input  logic [  BeatIdxW-1:0] wr_beat_idx,
    input  logic [     BeatW-1:0] wr_beat,
    input  logic                  rd_valid,
    input  logic [ReplayIdxW-1:0] rd_slot,
    input  logic [  BeatIdxW-1:0] rd_beat_idx,
    output logic [     BeatW-1:0] rd_beat
);

  logic [ReplayIdxW+BeatIdxW-1:0] ram_addr;

  // writes win if both are asserted, the checker flags it
  assign ram_addr = wr_valid ? {wr_slot, wr_beat_idx} : {rd_slot, rd_beat_idx};

  lbn_ram_1rw #(
      .DEPTH(ReplayBeats),
      .WIDTH(BeatW)
  ) u_ram (
      .clk    (clk),
      .en     (wr_valid || rd_valid),
      .wr     (wr_valid),
      .addr   (ram_addr),
      .wr_data(wr_beat),
      .rd_data(rd_beat)
  );

endmodule
