module lbn_crc32_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         in_valid,
    input logic         in_first,
    input logic [511:0] in_data,
    input logic         out_valid,
    input logic [ 31:0] out_crc
);

  // first edge skipped, flops still hold their random start values
  bit clk_armed_q = 1'b0;

  always @(posedge clk) clk_armed_q <= 1'b1;

  localparam int BEATS = 4;

  int   beats_q;
  logic last_beat;

  // beats taken in the open flit, 0 when none is open
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_q <= 0;
    end else if (in_valid) begin
      if (in_first) begin
        beats_q <= 1;
      end else begin
        beats_q <= (beats_q == BEATS - 1) ? 0 : beats_q + 1;
      end
    end
  end

  assign last_beat = in_valid && !in_first && beats_q == BEATS - 1;

  m_valid_known :
  assume property (@(posedge clk) disable iff (!rst_n) !$isunknown(in_valid));
  m_beat_known :
  assume property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown(
      {in_first, in_data}
  ));
  m_first_opens_flit :
  assume property (@(posedge clk) disable iff (!rst_n) in_valid && !in_first |-> beats_q != 0);

  a_result_after_last :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) last_beat |=> out_valid);
  a_result_only_after_last :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) out_valid |-> $past(
      last_beat
  ));
  a_result_known :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) out_valid |-> !$isunknown(
      out_crc
  ));

endmodule

bind lbn_crc32 lbn_crc32_chk u_chk (.*);
