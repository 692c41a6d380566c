module lbn_sync_bit_chk #(
    parameter int WIDTH = 1,
    parameter int STAGES = 2,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input logic             clk,
    input logic             rst_n,
    input logic [WIDTH-1:0] d,
    input logic [WIDTH-1:0] q
);

  // first edge skipped, flops still hold their random start values
  bit clk_armed_q = 1'b0;

  always @(posedge clk) clk_armed_q <= 1'b1;

  int live_cycles_q;

  // edges since reset, saturating at STAGES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_cycles_q <= 0;
    end else if (live_cycles_q < STAGES) begin
      live_cycles_q <= live_cycles_q + 1;
    end
  end

  a_reset_value :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) live_cycles_q < STAGES |-> q == RESET_VALUE);
  a_delay :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) live_cycles_q == STAGES |-> q == $past(
      d, STAGES
  ));

endmodule

bind lbn_sync_bit lbn_sync_bit_chk #(
    .WIDTH(WIDTH),
    .STAGES(STAGES),
    .RESET_VALUE(RESET_VALUE)
) u_chk (.*);
