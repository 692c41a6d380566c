module lbn_ram_fifo_chk #(
    parameter  int WIDTH = 16,
    parameter  int DEPTH = 512,
    localparam int CW    = $clog2(DEPTH) + 3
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
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) count <= CW'(DEPTH + 3));
  a_full_ram :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) !wr_ready |-> count >= CW'(DEPTH));
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) (count == 0) |-> !rd_valid);
  // a word offered during reset is not taken, because the pointers are held
  a_count :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) $past(
      rst_n
  ) |-> count == $past(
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
  a_no_valid_in_reset :
  assert property (@(posedge clk) disable iff (!clk_armed_q) !rst_n |-> !rd_valid);

endmodule

bind lbn_ram_fifo lbn_ram_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_chk (.*);
