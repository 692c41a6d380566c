module lbn_sync_fifo_chk #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4,
    localparam int CW = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             wr_valid,
    input logic             wr_ready,
    input logic [WIDTH-1:0] wr_data,
    input logic             rd_valid,
    input logic             rd_ready,
    input logic [WIDTH-1:0] rd_data,
    input logic [   CW-1:0] count
);

  // first edge skipped, flops still hold their random start values
  bit clk_armed_q = 1'b0;

  always @(posedge clk) clk_armed_q <= 1'b1;

  logic push;
  logic pop;

  assign push = wr_valid && wr_ready;
  assign pop  = rd_valid && rd_ready;

  a_handshake_known :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) !$isunknown(
      {wr_valid, rd_ready}
  ));
  a_count_range :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) count <= DEPTH);
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) wr_ready |-> count < DEPTH);
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) rd_valid == (count != 0));
  a_count :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) count == $past(
      count
  ) + CW'($past(
      push
  )) - CW'($past(
      pop
  )));
  a_rd_hold :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      rd_valid && !rd_ready |=> rd_valid && $stable(
      rd_data
  ));
  a_no_ready_in_reset :
  assert property (@(posedge clk) disable iff (!clk_armed_q) !rst_n |-> !wr_ready && !rd_valid);

endmodule

bind lbn_sync_fifo lbn_sync_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_chk (.*);
