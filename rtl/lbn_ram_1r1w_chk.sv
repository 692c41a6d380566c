module lbn_ram_1r1w_chk #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 64,
    localparam int AW = $clog2(DEPTH)
) (
    input logic             wr_clk,
    input logic             wr_en,
    input logic [   AW-1:0] wr_addr,
    input logic [WIDTH-1:0] wr_data,
    input logic [WIDTH-1:0] wr_mask,
    input logic             rd_clk,
    input logic             rd_en,
    input logic [   AW-1:0] rd_addr,
    input logic [WIDTH-1:0] rd_data
);

  // first edge skipped, flops still hold their random start values
  bit wr_clk_armed_q = 1'b0;

  always @(posedge wr_clk) wr_clk_armed_q <= 1'b1;

  // first edge skipped, flops still hold their random start values
  bit rd_clk_armed_q = 1'b0;

  always @(posedge rd_clk) rd_clk_armed_q <= 1'b1;

  // write port
  a_wr_en_known :
  assert property (@(posedge wr_clk) disable iff (!wr_clk_armed_q) !$isunknown(wr_en));
  a_wr_addr_known :
  assert property (@(posedge wr_clk) disable iff (!wr_clk_armed_q) wr_en |-> !$isunknown(
      wr_addr
  ) && !$isunknown(
      wr_mask
  ));
  a_wr_addr_range :
  assert property (@(posedge wr_clk) disable iff (!wr_clk_armed_q) wr_en |-> wr_addr < DEPTH);

  // read port
  a_rd_en_known :
  assert property (@(posedge rd_clk) disable iff (!rd_clk_armed_q) !$isunknown(rd_en));
  a_rd_addr_known :
  assert property (@(posedge rd_clk) disable iff (!rd_clk_armed_q) rd_en |-> !$isunknown(rd_addr));
  a_rd_addr_range :
  assert property (@(posedge rd_clk) disable iff (!rd_clk_armed_q) rd_en |-> rd_addr < DEPTH);
  a_rd_data_hold :
  assert property (@(posedge rd_clk) disable iff (!rd_clk_armed_q) !rd_en |=> $stable(rd_data));

endmodule

bind lbn_ram_1r1w lbn_ram_1r1w_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_chk (.*);
