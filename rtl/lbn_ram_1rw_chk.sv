module lbn_ram_1rw_chk #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 512,
    localparam int AW = $clog2(DEPTH)
) (
    input logic             clk,
    input logic             en,
    input logic             wr,
    input logic [   AW-1:0] addr,
    input logic [WIDTH-1:0] wr_data,
    input logic [WIDTH-1:0] rd_data
);

  // first edge skipped, flops still hold their random start values
  bit clk_armed_q = 1'b0;

  always @(posedge clk) clk_armed_q <= 1'b1;

  a_en_known :
  assert property (@(posedge clk) disable iff (!clk_armed_q) !$isunknown(en));
  a_request_known :
  assert property (@(posedge clk) disable iff (!clk_armed_q) en |-> !$isunknown(
      wr
  ) && !$isunknown(
      addr
  ));
  a_addr_range :
  assert property (@(posedge clk) disable iff (!clk_armed_q) en |-> addr < DEPTH);
  a_rd_data_hold :
  assert property (@(posedge clk) disable iff (!clk_armed_q) !(en && !wr) |=> $stable(rd_data));

endmodule

bind lbn_ram_1rw lbn_ram_1rw_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_chk (.*);
