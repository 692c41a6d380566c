module lbn_trk_host_chk
  import lbn_pkg::*;
  import lbn_trk_pkg::*;
#(
    parameter  int ENTRIES = TrkEntries,
    localparam int IdxW    = $clog2(ENTRIES)
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               clear,
    input logic                               alloc_valid,
    input logic          [          IdxW-1:0] alloc_idx,
    input logic                               alloc_head_valid,
    input logic          [            IdxW:0] free_count,
    input logic                               free_push,
    input logic                               free_list_push,
    input logic          [          IdxW-1:0] free_list_idx,
    input logic                               push_defer,
    input logic                               return_push,
    input logic                               return_wr_ready,
    input logic                               take_apply,
    input logic                               take_release,
    input logic                               keep_hdr,
    input logic                               late_owed_set,
    input logic                               cur_stale,
    input logic          [      RingHdrW-1:0] resv_hdr,
    input logic                               p1_valid_q,
    input trk_op_e                            p1_op_q,
    input logic          [          IdxW-1:0] p1_idx_q,
    input logic                               rsp_match_d,
    input logic                               rsp_valid,
    input logic                               rsp_match,
    input logic                               rsp_live,
    input logic                               cpl_last,
    input logic                               open_take,
    input logic                               end_ends,
    input logic                               rec_valid_q,
    input logic          [          IdxW-1:0] rec_idx_q,
    input logic                               cut_d,
    input logic                               rec_split_q,
    input logic                               cur_pending,
    input logic                               cpl_id_ok,
    input logic                               ca_push,
    input logic                               ca_wr_ready,
    input logic                               grant_valid,
    input logic          [          IdxW-1:0] grant_idx,
    input logic                               discard_valid,
    input logic                               discard_wr_ready,
    input logic          [     ScanLanes-1:0] scan_op_want,
    input logic                               scan_op_wr_ready,
    input logic                               scan_op_head_valid,
    input logic                               select_scan_op,
    input logic                               select_side_op,
    input logic          [          IdxW-1:0] p0_idx,
    input logic          [     ScanLanes-1:0] lane_push,
    input logic          [       ENTRIES-1:0] queued_q,
    input trk_state_e    [       ENTRIES-1:0] state_q,
    input logic                               link_reset,
    input logic                               lost_edge,
    input logic                               lookup_valid,
    input logic                               select_null,
    input logic                               select_discard,
    input logic                               ca_ready,
    input logic                               ca_valid,
    input logic          [          IdxW-1:0] ca_idx,
    input logic          [       ScanTsW-1:0] timeout_span,
    input logic          [       ScanTsW-1:0] scan_now,
    input logic          [       ScanTsW-1:0] scan_next,
    input logic          [IdxW-ScanLaneW-1:0] s1_ptr_q,
    input logic          [     ScanLanes-1:0] scan_set_pending,
    input logic          [       ENTRIES-1:0] pending_q,
    input logic          [       ENTRIES-1:0] doomed_q,
    input logic          [IdxW-ScanLaneW-1:0] scan_ptr,
    input logic                               gen_q,
    input trk_abort_op_t [   AbortQueues-1:0] abort_head,
    input logic          [     AbortQueues:0] queue_head_valid,
    input logic          [   AbortQueueW-1:0] abort_choice_q,
    input logic          [   AbortQueues-1:0] abort_push_q,
    input trk_abort_op_t [   AbortQueues-1:0] abort_wr_q,
    input logic          [   AbortQueues-1:0] abort_wr_ready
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
      if (free_list_push) begin
        in_free_q[free_list_idx] <= 1'b1;
      end
      if (ca_push) begin
        ca_sent_q[p1_idx_q] <= 1'b1;
      end
    end
  end

  a_no_double_free :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || clear)
      free_list_push |-> !in_free_q[free_list_idx]);

  a_one_push_source :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) !(free_push && push_defer));

  a_alloc_free_entry :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || clear)
      alloc_valid |-> in_free_q[alloc_idx] && (state_q[alloc_idx] == TRK_FREE));

  // the ingress trusts the count, so every index it counts is ready at the head
  a_free_count_ready :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      (free_count != '0) |-> alloc_head_valid);

  a_alloc_head_ready :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) alloc_valid |-> alloc_head_valid);

  // a grant is never ignored, its reservation has to be counted
  a_grant_meets_queued :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      grant_valid |-> state_q[grant_idx] == TRK_QUEUED);

  // a queued entry is discarded only after its timeout, with the expire operation still to come
  a_discard_of_queued :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || clear)
      p1_valid_q && (p1_op_q == OP_DISCARD) && (state_q[p1_idx_q] == TRK_QUEUED)
      |-> pending_q[p1_idx_q] && queued_q[p1_idx_q]);

  // every abort names the entry of its request, taken until the abort is made
  a_abort_of_entry :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || clear)
      ca_push |-> !in_free_q[p1_idx_q] && (state_q[p1_idx_q] != TRK_FREE));

  a_one_abort_per_entry :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || clear) ca_push |-> !ca_sent_q[p1_idx_q]);

  // entries whose abort is queued or offered and not yet taken by the egress
  logic [ENTRIES-1:0] abort_waiting_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_waiting_q <= '0;
    end else if (clear) begin
      abort_waiting_q <= '0;
    end else begin
      if (ca_valid && ca_ready) begin
        abort_waiting_q[ca_idx] <= 1'b0;
      end
      if (ca_push) begin
        abort_waiting_q[p1_idx_q] <= 1'b1;
      end
    end
  end

  // the egress keys a waiting abort by its entry, so the entry is not reused before the take
  a_free_after_take :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || clear)
      free_list_push |-> !abort_waiting_q[free_list_idx]
      && !(ca_push && (p1_idx_q == free_list_idx)));

  a_return_queue_room :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) return_push |-> return_wr_ready);

  // One header of the request stays reserved from the abort, or from the late completion of a
  // late-owed entry, until the take, and is released at the take exactly when it was kept.
  logic [ENTRIES-1:0] kept_q;
  logic take_kept_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_q <= '0;
      take_kept_q <= 1'b0;
    end else if (clear || link_reset) begin
      kept_q <= '0;
      take_kept_q <= 1'b0;
    end else begin
      take_kept_q <= ca_valid && ca_ready && kept_q[ca_idx];
      if (ca_valid && ca_ready) begin
        kept_q[ca_idx] <= 1'b0;
      end
      if (keep_hdr) begin
        kept_q[p1_idx_q] <= 1'b1;
      end
    end
  end

  a_keep_header :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || clear)
      p1_valid_q && (ca_push || late_owed_set) && !cur_stale && (resv_hdr != '0) |-> keep_hdr);

  a_keep_only_at_abort :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      keep_hdr |-> p1_valid_q && (ca_push || late_owed_set));

  a_release_at_take :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || clear || link_reset)
      take_apply |-> take_release == take_kept_q);

  a_release_only_at_take :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) take_release |-> take_apply);

  a_alloc_after_take :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || clear)
      alloc_valid |-> !abort_waiting_q[alloc_idx]);

  a_take_of_waiting :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || clear)
      ca_valid && ca_ready |-> abort_waiting_q[ca_idx]);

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

  // the live bit of a matched lookup tells whether its entry is still taken after the commit
  logic look_q;
  logic [IdxW-1:0] look_idx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_q <= 1'b0;
    end else begin
      look_q <= p1_valid_q && (p1_op_q == OP_LOOKUP) && rsp_match_d && !clear;
    end
  end

  always_ff @(posedge clk) look_idx_q <= p1_idx_q;

  a_live_shadow :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      look_q |-> rsp_match && (rsp_live == (!in_free_q[look_idx_q] && !ended_q[look_idx_q])));

  a_live_state :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      look_q |-> rsp_live == ((state_q[look_idx_q] == TRK_PARTIAL)
      || (state_q[look_idx_q] == TRK_CLOSING)));

  a_live_matched :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      rsp_live |-> rsp_valid && rsp_match);

  a_no_late_delivery :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || clear)
      p1_valid_q && (p1_op_q == OP_LOOKUP) && rsp_match_d |-> !ended_q[p1_idx_q] && !cur_pending);

  // a completion looked up in the cycle the scan decides the timeout of its entry
  c_cpl_at_timeout :
  cover property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || clear)
      p1_valid_q && (p1_op_q == OP_LOOKUP) && cpl_id_ok && !pending_q[p1_idx_q] && cur_pending);

  a_abort_queue_room :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) ca_push |-> ca_wr_ready);

  a_discard_queue_room :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) discard_valid |-> discard_wr_ready);

  a_scan_queue_room :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      (scan_op_want != '0) |-> scan_op_wr_ready);

  a_scan_select_head :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      select_scan_op |-> scan_op_head_valid);

  localparam int Pass = ENTRIES / ScanLanes;

  // scan operations owed per entry, from the push until the commit in the cycle after the select
  logic [ENTRIES-1:0] op_owed_q;
  logic [ENTRIES-1:0] op_push;
  logic [ENTRIES-1:0] op_taken;
  logic op_taken_q;
  logic [IdxW-1:0] op_taken_idx_q;
  logic free_owed;

  // lane l visits entry l * Pass + s1_ptr_q
  always_comb begin
    op_push = '0;
    for (int l = 0; l < ScanLanes; l++) begin
      if (lane_push[l]) begin
        op_push[l*Pass+int'(s1_ptr_q)] = 1'b1;
      end
    end
    op_taken = '0;
    if (op_taken_q) begin
      op_taken[op_taken_idx_q] = 1'b1;
    end
    free_owed = op_push[p1_idx_q]
        || (op_owed_q[p1_idx_q] && !(op_taken_q && (op_taken_idx_q == p1_idx_q)));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_owed_q <= '0;
      op_taken_q <= 1'b0;
      op_taken_idx_q <= '0;
    end else if (clear) begin
      // words of the old generation leave the queues unselected
      op_owed_q  <= '0;
      op_taken_q <= 1'b0;
    end else begin
      op_taken_q <= select_scan_op || select_side_op;
      op_taken_idx_q <= p0_idx;
      op_owed_q <= op_push | (op_owed_q & ~op_taken);
    end
  end

  a_scan_op_once :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || clear)
      (op_push & op_owed_q) == '0);

  a_scan_select_owed :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || clear)
      (select_scan_op || select_side_op) |-> op_owed_q[p0_idx] && queued_q[p0_idx]);

  a_free_not_owed :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || clear) free_push |-> !free_owed);

  a_alloc_not_owed :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || clear)
      alloc_valid |-> !op_owed_q[alloc_idx] && !queued_q[alloc_idx]);

  // a timeout decided at a visit always has its operation queued at that visit
  a_timeout_queued :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || clear)
      (scan_set_pending & ~lane_push) == '0);

  // timeout window and abort deadline, in cycles since the allocation
  // The abort leaves the tracker by two passes and 32 cycles after the earliest timeout (288
  // cycles in the full tracker) and is queued in stage 1 up to 4 cycles before it leaves.
  localparam int AbortQueued = 2 * Pass + 32 - 4;

  logic [31:0] cycle_q;
  logic [31:0] busy_total_q;
  logic [31:0] sweep_total_q;
  logic [31:0] alloc_cycle_q[ENTRIES];
  logic [31:0] alloc_busy_q[ENTRIES];
  logic [31:0] alloc_sweep_q[ENTRIES];
  logic [31:0] alloc_passes_q[ENTRIES];
  logic [31:0] step;
  logic [31:0] passes;
  logic [31:0] window_start;
  logic [31:0] window_end;
  logic [31:0] abort_bound;
  logic busy;
  logic side_op;
  logic [ScanLanes-1:0] window_miss;
  logic [ScanLanes-1:0] overdue;
  logic [ScanLanes-1:0] end_late;
  logic abort_late;

  // passes until now - stamp reaches the span, at one step per pass
  assign step = 32'(ScanTsW'(scan_next - scan_now));
  assign passes = (32'(timeout_span) + step - 1) / step;
  assign window_start = Pass * passes;
  assign window_end = Pass * (passes + 1);
  assign abort_bound = window_start + AbortQueued;
  // sweep and end operations take pipeline cycles outside the count of timeouts
  assign side_op = p1_valid_q && ((p1_op_q == OP_LOST) || ((p1_op_q == OP_EXPIRE) && !cur_pending));
  assign busy = !ca_ready || lookup_valid || select_null || select_discard || side_op;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= '0;
      busy_total_q <= '0;
      sweep_total_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
      busy_total_q <= busy_total_q + 32'(busy);
      sweep_total_q <= sweep_total_q + 32'(link_reset || lost_edge);
      if (alloc_valid) begin
        alloc_cycle_q[alloc_idx]  <= cycle_q;
        alloc_busy_q[alloc_idx]   <= busy_total_q + 32'(busy);
        alloc_sweep_q[alloc_idx]  <= sweep_total_q;
        alloc_passes_q[alloc_idx] <= passes;
      end
    end
  end

  // A request whose last completion is open on the link has its answer at the port, so only
  // requests without one are held to the abort bound.
  always_comb begin
    for (int l = 0; l < ScanLanes; l++) begin
      logic [IdxW-1:0] idx;
      logic [31:0] age;
      logic same;
      logic live;
      logic answered;
      idx = {ScanLaneW'(l), s1_ptr_q};
      age = cycle_q - alloc_cycle_q[idx];
      same = (alloc_passes_q[idx] == passes);
      live = (state_q[idx] == TRK_QUEUED) || (state_q[idx] == TRK_SENT)
          || (state_q[idx] == TRK_PARTIAL) || (state_q[idx] == TRK_CLOSING);
      answered = (state_q[idx] == TRK_CLOSING) || (state_q[idx] == TRK_ENDING)
          || (state_q[idx] == TRK_ENDED);
      window_miss[l] = scan_set_pending[l] && same && ((age <= window_start) || (age > window_end));
      overdue[l] = live && !pending_q[idx] && !doomed_q[idx] && !scan_set_pending[l] && same
          && (age > window_end);
      end_late[l] = !in_free_q[idx] && !ended_q[idx] && !answered && same
          && (alloc_sweep_q[idx] == sweep_total_q)
          && (age > abort_bound + (busy_total_q - alloc_busy_q[idx]));
    end
    abort_late = p1_valid_q && (p1_op_q == OP_EXPIRE) && ca_push
        && (alloc_passes_q[p1_idx_q] == passes) && (alloc_sweep_q[p1_idx_q] == sweep_total_q)
        && (cycle_q - alloc_cycle_q[p1_idx_q]
        > abort_bound + (busy_total_q - alloc_busy_q[p1_idx_q]));
  end

  a_timeout_window :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || clear) window_miss == '0);

  a_timeout_taken :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || clear) overdue == '0);

  // every request without a sweep since its allocation has its abort queued or has ended by the
  // bound, stretched by the cycles its host spent on other work
  a_end_bound :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || clear) end_late == '0);

  a_abort_deadline :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || clear) !abort_late);


  // allocation buckets counted without wrap, one per half pass and one more at a link reset
  localparam int OffsetW = IdxW - ScanLaneW;

  logic [31:0] bucket_count_q;
  logic [31:0] alloc_bucket_q[ENTRIES];
  logic [OffsetW-1:0] ptr_next;
  logic [AbortQueues-1:0] oldest;
  logic [AbortQueues-1:0] head_ready;
  logic [AbortQueues-1:0] push_order_bad;
  logic [AbortQueues-1:0] push_queue_bad;
  logic [AbortQueues-1:0][31:0] last_push_q;
  logic [AbortQueues-1:0] last_push_valid_q;
  logic [AbortQueues-1:0][31:0] push_high;
  logic [AbortQueues-1:0] push_judged;
  logic [ScanLanes-1:0] word_lost_q;
  logic [ScanLanes-1:0] word_same_q;
  logic [ScanLanes-1:0][31:0] word_bucket_q;

  assign ptr_next = scan_ptr + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bucket_count_q <= '0;
    end else begin
      if (link_reset || (ptr_next[OffsetW-1] != scan_ptr[OffsetW-1])) begin
        bucket_count_q <= bucket_count_q + 1'b1;
      end
      if (alloc_valid) begin
        alloc_bucket_q[alloc_idx] <= bucket_count_q;
      end
    end
  end

  // the head of every waiting abort queue lies within the span after the oldest one
  always_comb begin
    for (int q = 0; q < AbortQueues; q++) begin
      head_ready[q] = queue_head_valid[q] && (abort_head[q].op.gen == gen_q);
    end
    for (int q = 0; q < AbortQueues; q++) begin
      oldest[q] = head_ready[q];
      for (int j = 0; j < AbortQueues; j++) begin
        if ((j != q) && head_ready[j]) begin
          logic [BucketW-1:0] ahead;
          ahead = abort_head[j].bucket - abort_head[q].bucket;
          if ((ahead == '0) || (32'(ahead) >= BucketSpan)) oldest[q] = 1'b0;
        end
      end
    end
  end

  a_abort_oldest_bucket :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || clear)
      select_scan_op && (oldest != '0) |-> oldest[abort_choice_q]);

  a_abort_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      (abort_push_q & ~abort_wr_ready) == '0);

  // A timeout whose timeout value was unchanged since its allocation goes to the queue of its
  // bucket modulo 4, and the buckets of one queue rise. The lanes of a visit are seen as the
  // word is pushed, a cycle after the visit.
  always_ff @(posedge clk) begin
    for (int l = 0; l < ScanLanes; l++) begin
      logic [IdxW-1:0] idx;
      idx = {ScanLaneW'(l), s1_ptr_q};
      word_lost_q[l]   <= doomed_q[idx];
      word_same_q[l]   <= (alloc_passes_q[idx] == passes);
      word_bucket_q[l] <= alloc_bucket_q[idx];
    end
  end

  always_comb begin
    for (int q = 0; q < AbortQueues; q++) begin
      push_judged[q] = 1'b0;
      push_high[q] = last_push_valid_q[q] ? last_push_q[q] : '0;
      push_order_bad[q] = 1'b0;
      push_queue_bad[q] = 1'b0;
      for (int l = 0; l < ScanLanes; l++) begin
        if (abort_push_q[q] && abort_wr_q[q].op.lanes[l] && !word_lost_q[l]) begin
          if ((word_bucket_q[l] % AbortQueues) != 32'(q)) push_queue_bad[q] = 1'b1;
          if (word_same_q[l]) begin
            if (BucketW'(word_bucket_q[l]) != abort_wr_q[q].bucket) push_queue_bad[q] = 1'b1;
            if (last_push_valid_q[q] && (word_bucket_q[l] < last_push_q[q])) begin
              push_order_bad[q] = 1'b1;
            end
            push_judged[q] = 1'b1;
            if (word_bucket_q[l] > push_high[q]) push_high[q] = word_bucket_q[l];
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_push_valid_q <= '0;
    end else if (clear || link_reset) begin
      last_push_valid_q <= '0;
    end else begin
      for (int q = 0; q < AbortQueues; q++) begin
        if (push_judged[q]) begin
          last_push_valid_q[q] <= 1'b1;
          last_push_q[q] <= push_high[q];
        end
      end
    end
  end

  a_abort_queue_bucket :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || clear) push_queue_bad == '0);

  a_abort_queue_order :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || clear) push_order_bad == '0);

endmodule

bind lbn_trk_host lbn_trk_host_chk #(.ENTRIES(ENTRIES)) u_chk (.*);
