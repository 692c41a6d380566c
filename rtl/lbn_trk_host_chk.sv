module lbn_trk_host_chk
  import lbn_pkg::*;
  import lbn_trk_pkg::*;
#(
    parameter  int ENTRIES = TrkEntries,
    localparam int IdxW    = $clog2(ENTRIES)
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     clear,
    input logic                     alloc_valid,
    input logic       [   IdxW-1:0] alloc_idx,
    input logic                     alloc_head_valid,
    input logic       [     IdxW:0] free_count,
    input logic                     free_push,
    input logic                     p1_valid_q,
    input trk_op_e                  p1_op_q,
    input logic       [   IdxW-1:0] p1_idx_q,
    input logic                     rsp_match_d,
    input logic                     cpl_last,
    input logic                     open_take,
    input logic                     end_ends,
    input logic                     rec_valid_q,
    input logic       [   IdxW-1:0] rec_idx_q,
    input logic                     cut_d,
    input logic                     rec_split_q,
    input logic                     cur_pending,
    input logic                     ca_push,
    input logic                     ca_wr_ready,
    input logic                     discard_valid,
    input logic                     discard_wr_ready,
    input logic [ScanLanes-1:0]     scan_op_want,
    input logic [ScanLanes-1:0]     scan_op_wr_ready,
    input trk_state_e [ENTRIES-1:0] state_q
);

  // first edge skipped, flops still hold their random start values
  bit clk_armed_q = 1'b0;

  always @(posedge clk) clk_armed_q <= 1'b1;

  // shadow copies of the free list and of the aborts sent since allocation
  logic [ENTRIES-1:0] in_free_q;
  logic [ENTRIES-1:0] ca_sent_q;
  logic [ENTRIES-1:0] ended_q;
  logic ends;
  logic ends_open;

  // a request ends with its abort, with a last completion whole in its first beat, or with the
  // last beat of a last completion that was open on the link
  assign ends = p1_valid_q && (ca_push
      || ((p1_op_q == OP_LOOKUP) && rsp_match_d && cpl_last && !open_take));
  assign ends_open = end_ends;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_free_q <= '1;
      ca_sent_q <= '0;
      ended_q   <= '0;
    end else if (clear) begin
      in_free_q <= '1;
      ca_sent_q <= '0;
      ended_q   <= '0;
    end else begin
      if (ends) begin
        ended_q[p1_idx_q] <= 1'b1;
      end
      if (ends_open) begin
        ended_q[rec_idx_q] <= 1'b1;
      end
      if (alloc_valid) begin
        in_free_q[alloc_idx] <= 1'b0;
        ca_sent_q[alloc_idx] <= 1'b0;
        ended_q[alloc_idx]   <= 1'b0;
      end
      if (free_push) begin
        in_free_q[p1_idx_q] <= 1'b1;
      end
      if (ca_push) begin
        ca_sent_q[p1_idx_q] <= 1'b1;
      end
    end
  end

  a_no_double_free :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || clear) free_push |-> !in_free_q[p1_idx_q]);

  a_alloc_free_entry :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || clear)
      alloc_valid |-> in_free_q[alloc_idx] && (state_q[alloc_idx] == TRK_FREE));

  // the ingress trusts the count, so every index it counts is ready at the head
  a_free_count_ready :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      (free_count != '0) |-> alloc_head_valid);

  a_alloc_head_ready :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) alloc_valid |-> alloc_head_valid);

  a_one_abort_per_entry :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || clear) ca_push |-> !ca_sent_q[p1_idx_q]);

  // exactly once: a request ends once, and no completion is delivered after its end or its
  // timeout
  a_end_once :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || clear) ends |-> !ended_q[p1_idx_q]);

  a_end_once_open :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || clear)
      ends_open |-> !ended_q[rec_idx_q] && !(ends && (p1_idx_q == rec_idx_q)));

  // an entry whose completion is open on the link is the host's open completion, and the open
  // completion always names an entry that is taken
  for (genvar i = 0; i < ENTRIES; i++) begin : g_open
    a_open_is_record :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || clear)
        (state_q[i] == TRK_CLOSING) || (state_q[i] == TRK_ENDING)
        |-> rec_valid_q && (rec_idx_q == IdxW'(i)));
  end

  a_record_taken :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || clear)
      rec_valid_q |-> state_q[rec_idx_q] != TRK_FREE);

  // only a completion sent in several segments is cut, the rest end on their own
  a_cut_split :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || clear)
      cut_d |-> rec_valid_q && rec_split_q);

  a_no_late_delivery :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || clear)
      p1_valid_q && (p1_op_q == OP_LOOKUP) && rsp_match_d |-> !ended_q[p1_idx_q] && !cur_pending);

  a_abort_queue_room :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) ca_push |-> ca_wr_ready);

  a_discard_queue_room :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) discard_valid |-> discard_wr_ready);

  a_scan_queue_room :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      (scan_op_want & ~scan_op_wr_ready) == '0);

endmodule

bind lbn_trk_host lbn_trk_host_chk #(.ENTRIES(ENTRIES)) u_chk (.*);
