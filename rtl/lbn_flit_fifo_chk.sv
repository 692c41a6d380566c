module lbn_flit_fifo_chk #(
    parameter int BEAT_W = 512,
    parameter int SIDE_W = 1,
    parameter int BEATS  = 4,
    parameter int FLITS  = 3
) (
    input logic                     wr_clk,
    input logic                     wr_rst_n,
    input logic                     wr_valid,
    input logic                     wr_ready,
    input logic [       BEAT_W-1:0] wr_beat,
    input logic [       SIDE_W-1:0] wr_side,
    input logic                     rd_clk,
    input logic                     rd_rst_n,
    input logic                     rd_valid,
    input logic                     rd_ready,
    input logic [       BEAT_W-1:0] rd_beat,
    input logic [       SIDE_W-1:0] rd_side,
    input logic [$clog2(BEATS)-1:0] rd_beat_idx,
    input logic                     wr_flit_space,
    input logic                     rd_flit_avail,
    input logic                     wr_flush,
    input logic                     wr_open_q,
    input logic                     rd_flush,
    input logic                     rd_open_q,
    input logic [  $clog2(FLITS):0] wr_gray_q,
    input logic                     wr_busy_seen_q,
    input logic [  $clog2(FLITS):0] rd_gray_q,
    input logic                     rd_busy_seen_q
);

  // first edge skipped, flops still hold their random start values
  bit wr_clk_armed_q = 1'b0;

  always @(posedge wr_clk) wr_clk_armed_q <= 1'b1;

  // first edge skipped, flops still hold their random start values
  bit rd_clk_armed_q = 1'b0;

  always @(posedge rd_clk) rd_clk_armed_q <= 1'b1;

  int                  wr_beats_q;
  longint              wr_flits_q;
  logic                wr_committed_q;
  int                  rd_beats_q;
  longint              rd_flits_q;
  logic   [SIDE_W-1:0] rd_first_side_q;
  logic                wr_take;
  logic                rd_take;
  logic                flush_held_q;
  logic                flush_req;

  assign wr_take = wr_valid && wr_ready;
  assign rd_take = rd_valid && rd_ready;

  // whole flits written and read since the pointers were last cleared
  always_ff @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_beats_q     <= 0;
      wr_flits_q     <= 0;
      wr_committed_q <= 1'b0;
    end else if (wr_flush) begin
      wr_beats_q     <= 0;
      wr_flits_q     <= 0;
      wr_committed_q <= 1'b0;
    end else if (wr_take) begin
      wr_beats_q <= (wr_beats_q == BEATS - 1) ? 0 : wr_beats_q + 1;
      wr_flits_q <= (wr_beats_q == BEATS - 1) ? wr_flits_q + 1 : wr_flits_q;
      if (wr_beats_q == 0 && wr_flit_space) begin
        wr_committed_q <= 1'b1;
      end else if (wr_beats_q == BEATS - 1) begin
        wr_committed_q <= 1'b0;
      end
    end
  end

  // a flush seen inside a flit is applied at its end
  always_ff @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      flush_held_q <= 1'b0;
    end else begin
      flush_held_q <= flush_req && (rd_beats_q != 0);
    end
  end

  assign flush_req = rd_flush || flush_held_q;

  always_ff @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_beats_q <= 0;
      rd_flits_q <= 0;
    end else if (flush_req && rd_beats_q == 0) begin
      rd_beats_q <= 0;
      rd_flits_q <= 0;
    end else if (rd_take) begin
      rd_beats_q <= (rd_beats_q == BEATS - 1) ? 0 : rd_beats_q + 1;
      rd_flits_q <= (rd_beats_q == BEATS - 1) ? rd_flits_q + 1 : rd_flits_q;
    end
  end

  always_ff @(posedge rd_clk) begin
    if (rd_take && rd_beats_q == 0) begin
      rd_first_side_q <= rd_side;
    end
  end

  // write side
  a_wr_valid_known :
  assert property (@(posedge wr_clk) disable iff (!wr_clk_armed_q || !wr_rst_n) !$isunknown(
      wr_valid
  ));
  // the read counts restart at a read reset before the write side flushes
  a_wr_no_overflow :
  assert property (@(posedge wr_clk) disable iff (!wr_clk_armed_q || !wr_rst_n || !rd_open_q)
      wr_flits_q - rd_flits_q + longint'(wr_beats_q != 0) <= FLITS);
  a_wr_space_gives_ready :
  assert property (@(posedge wr_clk) disable iff (!wr_clk_armed_q || !wr_rst_n)
      wr_beats_q == 0 && wr_flit_space |-> wr_ready);
  a_wr_committed_flit :
  assert property (@(posedge wr_clk) disable iff (!wr_clk_armed_q || !wr_rst_n || wr_flush)
      wr_committed_q |-> wr_ready);
  a_wr_closed_in_reset :
  assert property (@(posedge wr_clk) disable iff (!wr_clk_armed_q) !wr_rst_n |-> !wr_ready && !wr_flit_space);
  a_wr_closed_in_flush :
  assert property (@(posedge wr_clk) disable iff (!wr_clk_armed_q || !wr_rst_n)
      wr_flush || !wr_open_q |-> !wr_ready && !wr_flit_space);
  // the pointer a side shows is held through its own reset until the busy handshake
  a_wr_pointer_held :
  assert property (@(posedge wr_clk) disable iff (!wr_clk_armed_q)
      !wr_rst_n || (!wr_open_q && !wr_busy_seen_q) |=> $stable(
      wr_gray_q
  ));
  a_wr_open_stays :
  assert property (@(posedge wr_clk) disable iff (!wr_clk_armed_q || !wr_rst_n) wr_open_q |=> wr_open_q);

  // read side
  a_rd_ready_known :
  assert property (@(posedge rd_clk) disable iff (!rd_clk_armed_q || !rd_rst_n || flush_req) !$isunknown(
      rd_ready
  ));
  a_rd_whole_flit :
  assert property (@(posedge rd_clk) disable iff (!rd_clk_armed_q || !rd_rst_n || flush_req || !wr_open_q)
      rd_valid |-> rd_flits_q < wr_flits_q);
  a_rd_closed :
  assert property (@(posedge rd_clk) disable iff (!rd_clk_armed_q || !rd_rst_n) !rd_open_q |-> !rd_valid);
  a_rd_pointer_held :
  assert property (@(posedge rd_clk) disable iff (!rd_clk_armed_q)
      !rd_rst_n || (!rd_open_q && !rd_busy_seen_q) |=> $stable(
      rd_gray_q
  ));
  a_rd_open_stays :
  assert property (@(posedge rd_clk) disable iff (!rd_clk_armed_q || !rd_rst_n) rd_open_q |=> rd_open_q);
  a_rd_avail :
  assert property (@(posedge rd_clk) disable iff (!rd_clk_armed_q || !rd_rst_n || flush_req) rd_flit_avail == rd_valid);
  a_rd_no_underflow :
  assert property (@(posedge rd_clk) disable iff (!rd_clk_armed_q || !rd_rst_n || flush_req) rd_beats_q != 0 |-> rd_valid);
  a_rd_beat_idx :
  assert property (@(posedge rd_clk) disable iff (!rd_clk_armed_q || !rd_rst_n || flush_req)
      rd_valid |-> int'(rd_beat_idx) == rd_beats_q);
  a_rd_side_per_flit :
  assert property (@(posedge rd_clk) disable iff (!rd_clk_armed_q || !rd_rst_n || flush_req)
      rd_valid && rd_beats_q != 0 |-> rd_side == rd_first_side_q);
  a_rd_hold :
  assert property (@(posedge rd_clk) disable iff (!rd_clk_armed_q || !rd_rst_n || flush_req)
      rd_valid && !rd_ready |=> rd_valid && $stable(
      rd_beat
  ) && $stable(
      rd_side
  ) && $stable(
      rd_beat_idx
  ));
  a_rd_quiet_after_reset :
  assert property (@(posedge rd_clk) disable iff (!rd_clk_armed_q) rd_rst_n && !$past(
      rd_rst_n
  ) |-> !rd_valid);

endmodule

bind lbn_flit_fifo lbn_flit_fifo_chk #(
    .BEAT_W(BEAT_W),
    .SIDE_W(SIDE_W),
    .BEATS (BEATS),
    .FLITS (FLITS)
) u_chk (.*);
