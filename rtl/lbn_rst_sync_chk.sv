module lbn_rst_sync_chk #(
    parameter int STAGES = 2
) (
    input logic clk,
    input logic rst_n_in,
    input logic rst_n_out
);

  // first edge skipped, flops still hold their random start values
  bit clk_armed_q = 1'b0;

  always @(posedge clk) clk_armed_q <= 1'b1;

  int released_cycles_q;

  // edges since rst_n_in rose, saturating at STAGES
  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      released_cycles_q <= 0;
    end else if (released_cycles_q < STAGES) begin
      released_cycles_q <= released_cycles_q + 1;
    end
  end

  a_assert_with_input :
  assert property (@(posedge clk) disable iff (!clk_armed_q) !rst_n_in |-> !rst_n_out);
  a_release_after_stages :
  assert property (@(posedge clk) disable iff (!clk_armed_q) rst_n_out == (rst_n_in && released_cycles_q == STAGES));

endmodule

bind lbn_rst_sync lbn_rst_sync_chk #(.STAGES(STAGES)) u_chk (.*);
