module lbn_sync_handshake_chk #(
    parameter int WIDTH = 8
) (
    input logic             src_clk,
    input logic             src_rst_n,
    input logic             src_valid,
    input logic             src_ready,
    input logic [WIDTH-1:0] src_data,
    input logic             dst_clk,
    input logic             dst_rst_n,
    input logic             dst_valid,
    input logic [WIDTH-1:0] dst_data,
    input logic             src_req_q,
    input logic [WIDTH-1:0] src_data_q
);

  // first edge skipped, flops still hold their random start values
  bit src_clk_armed_q = 1'b0;

  always @(posedge src_clk) src_clk_armed_q <= 1'b1;

  // first edge skipped, flops still hold their random start values
  bit dst_clk_armed_q = 1'b0;

  always @(posedge dst_clk) dst_clk_armed_q <= 1'b1;

  longint taken_q;
  longint delivered_q;

  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      taken_q <= 0;
    end else if (src_valid && src_ready) begin
      taken_q <= taken_q + 1;
    end
  end

  always_ff @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      delivered_q <= 0;
    end else if (dst_valid) begin
      delivered_q <= delivered_q + 1;
    end
  end

  // reset is applied to both sides together
  m_reset_together_src :
  assume property (@(posedge src_clk) $fell(src_rst_n) |-> !dst_rst_n);
  m_reset_together_dst :
  assume property (@(posedge dst_clk) $fell(dst_rst_n) |-> !src_rst_n);

  // source side
  a_src_valid_known :
  assert property (@(posedge src_clk) disable iff (!src_clk_armed_q || !src_rst_n) !$isunknown(
      src_valid
  ));
  a_src_busy :
  assert property (@(posedge src_clk) disable iff (!src_clk_armed_q || !src_rst_n) src_req_q |-> !src_ready);
  a_src_data_held :
  assert property (@(posedge src_clk) disable iff (!src_clk_armed_q || !src_rst_n)
      !(src_valid && src_ready) |=> $stable(
      src_data_q
  ));
  a_src_one_in_flight :
  assert property (@(posedge src_clk) disable iff (!src_clk_armed_q || !src_rst_n) taken_q <= delivered_q + 1);

  // destination side
  a_dst_pulse :
  assert property (@(posedge dst_clk) disable iff (!dst_clk_armed_q || !dst_rst_n) dst_valid |=> !dst_valid);
  a_dst_data :
  assert property (@(posedge dst_clk) disable iff (!dst_clk_armed_q || !dst_rst_n)
      dst_valid |-> dst_data == src_data_q);
  a_dst_no_extra :
  assert property (@(posedge dst_clk) disable iff (!dst_clk_armed_q || !dst_rst_n) delivered_q <= taken_q);

endmodule

bind lbn_sync_handshake lbn_sync_handshake_chk #(.WIDTH(WIDTH)) u_chk (.*);
