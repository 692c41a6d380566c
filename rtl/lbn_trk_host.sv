module lbn_trk_host
  import lbn_pkg::*;
  import lbn_trk_pkg::*;
#(
    parameter  int ENTRIES = TrkEntries,
    localparam int IdxW    = $clog2(ENTRIES),
    localparam int OffsetW = IdxW - ScanLaneW
) (
    input logic clk,
    input logic rst_n,
    input logic link_reset,
    input logic far_lost,
    input logic local_down,

    input logic [    TsW-1:0] cfg_timeout,
    input logic               cfg_test_time,
    input logic [        9:0] cfg_expired_limit,
    input logic [OffsetW-1:0] scan_ptr,
    input logic [ScanTsW-1:0] scan_now,
    input logic [ScanTsW-1:0] scan_next,

    input  logic                  alloc_valid,
    // the completion type is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  trk_alloc_t            alloc,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       [IdxW-1:0] alloc_idx,
    output logic       [  IdxW:0] free_count,

    input logic                grant_valid,
    input logic [    IdxW-1:0] grant_idx,
    input logic [RingHdrW-1:0] grant_hdr,
    input logic [ RingSlotW:0] grant_slots,

    input logic            discard_valid,
    input logic [IdxW-1:0] discard_idx,

    output logic [ENTRIES-1:0] expired,

    input  logic     lookup_valid,
    input  tlp_hdr_t lookup_hdr,
    input  logic     lookup_open,
    input  logic     lookup_split,
    output logic     rsp_valid,
    output logic     rsp_match,
    output logic     rsp_live,
    output tlp_hdr_t rsp_hdr,

    input  logic end_valid,
    input  logic null_valid,
    output logic cut,

    output logic                ca_valid,
    input  logic                ca_ready,
    output tlp_hdr_t            ca_hdr,
    output logic     [IdxW-1:0] ca_idx,
    output logic                ca_follows,

    output logic [RingHdrW-1:0] unres_hdr,
    output logic [ RingSlotW:0] unres_slots,
    input  logic                unres_take,

    output logic       sent_empty,
    output logic       expired_over,
    output logic       quarantined,
    output trk_event_t event_pulse
);

  localparam int CaDepth = 4;
  localparam int LaneEntries = ENTRIES / ScanLanes;
  // every queued word holds at least one owed operation and each entry owes at most one
  localparam int QueueDepth = ENTRIES;
  localparam int QueueW = $bits(trk_scan_op_t);
  localparam int AbortW = $bits(trk_abort_op_t);
  // queues 0 to 3 hold abort operations by bucket modulo 4, the last one the side operations
  localparam int ScanQueues = AbortQueues + 1;
  localparam int ScanQueueW = $clog2(ScanQueues);
  localparam int Side = AbortQueues;
  // one pass pushes at most one word per cycle, and a side operation refused waits for its next visit
  localparam int SideDepth = LaneEntries;
  localparam int DiscardDepth = 8;
  localparam int ReturnDepth = 4;
  localparam int StaticW = $bits(trk_static_t);
  localparam int GrantW = $bits(trk_grant_t);
  localparam int DynW = $bits(trk_dyn_t);
  localparam int CountW = IdxW + 1;
  localparam int ReleaseDelay = 3;

  // entry state in flops, shared by lookup and scan
  trk_state_e [ENTRIES-1:0] state_q;
  logic [ENTRIES-1:0] pending_q;
  logic [ENTRIES-1:0] doomed_q;
  logic [ENTRIES-1:0] stale_q;
  logic [ENTRIES-1:0] queued_q;
  // the abort is queued or offered, not yet taken by the egress
  logic [ENTRIES-1:0] abort_owed_q;
  // freed while its abort was owed, the index waits for the take
  logic [ENTRIES-1:0] push_deferred_q;
  // one header of the reservation is held until the abort's take
  logic [ENTRIES-1:0] header_kept_q;
  logic sent_empty_q;

  logic far_lost_q;
  logic local_down_q;
  logic lost_edge;
  logic down_edge;
  logic clear;
  logic gen_q;

  logic [CountW-1:0] sent_count_q;
  logic [CountW-1:0] quarantine_count_q;
  logic [RingHdrW-1:0] resv_total_hdr_q;
  logic [RingSlotW:0] resv_total_slots_q;
  logic [RingHdrW-1:0] unres_hdr_q;
  logic [RingSlotW:0] unres_slots_q;
  logic [ReleaseDelay-1:0][RingHdrW-1:0] delay_hdr_q;
  logic [ReleaseDelay-1:0][RingSlotW:0] delay_slots_q;

  // queue status read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic alloc_head_valid;
  logic discard_wr_ready;
  logic ca_wr_ready;
  logic [$clog2(DiscardDepth+1)-1:0] discard_count;
  logic scan_op_wr_ready;
  logic scan_op_head_valid;
  logic return_wr_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic grant_apply;

  assign lost_edge = far_lost && !far_lost_q;
  assign down_edge = local_down && !local_down_q;
  assign clear = down_edge;
  assign grant_apply = grant_valid && (state_q[grant_idx] == TRK_QUEUED);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_lost_q <= 1'b0;
      local_down_q <= 1'b0;
      gen_q <= 1'b0;
    end else begin
      far_lost_q   <= far_lost;
      local_down_q <= local_down;
      if (clear) begin
        gen_q <= !gen_q;
      end
    end
  end

  // pipeline registers
  logic p0_valid;
  trk_op_e p0_op;
  logic [IdxW-1:0] p0_idx;
  logic p1_valid_q;
  logic p1_end_q;
  logic p1_open_q;
  logic p1_split_q;
  trk_op_e p1_op_q;
  logic [IdxW-1:0] p1_idx_q;
  tlp_hdr_t p1_hdr_q;
  logic p1_dyn_fwd_q;
  trk_dyn_t p1_dyn_fwd_data_q;
  logic p1_grant_fwd_q;
  trk_grant_t p1_grant_fwd_data_q;
  logic p1_may_ca;
  logic discard_ok;
  logic scan_op_ok;
  logic ca_room;
  logic select_null;
  logic select_discard;
  logic select_scan_op;
  logic p1_scan_op;
  logic p1_op_owed;
  logic [ScanLanes-1:0] scan_set_pending;
  logic [OffsetW-1:0] s1_ptr_q;
  logic free_push;
  logic push_defer;
  logic free_list_push;
  logic [IdxW-1:0] free_list_idx;

  // entry rams, one writer each
  trk_static_t static_rd;
  trk_grant_t  grant_rd;
  trk_dyn_t    dyn_rd;
  trk_static_t alloc_static;
  logic dyn_write;
  trk_dyn_t dyn_wdata;

  always_comb begin
    alloc_static.orig_tag = alloc.orig_tag;
    alloc_static.requester_id = alloc.requester_id;
    alloc_static.tc = alloc.tc;
    alloc_static.attr_ido = alloc.attr_ido;
    alloc_static.attr_ro = alloc.attr_ro;
    alloc_static.attr_ns = alloc.attr_ns;
    alloc_static.lower_addr = alloc.lower_addr;
    alloc_static.byte_count = alloc.byte_count;
  end

  lbn_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(StaticW)
  ) u_static_ram (
      .wr_clk (clk),
      .wr_en  (alloc_valid),
      .wr_addr(alloc_idx),
      .wr_data(alloc_static),
      .wr_mask({StaticW{1'b1}}),
      .rd_clk (clk),
      .rd_en  (p0_valid),
      .rd_addr(p0_idx),
      .rd_data(static_rd)
  );

  lbn_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(GrantW)
  ) u_grant_ram (
      .wr_clk (clk),
      .wr_en  (grant_valid),
      .wr_addr(grant_idx),
      .wr_data({grant_hdr, grant_slots}),
      .wr_mask({GrantW{1'b1}}),
      .rd_clk (clk),
      .rd_en  (p0_valid),
      .rd_addr(p0_idx),
      .rd_data(grant_rd)
  );

  lbn_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(DynW)
  ) u_dyn_ram (
      .wr_clk (clk),
      .wr_en  (dyn_write),
      .wr_addr(p1_idx_q),
      .wr_data(dyn_wdata),
      .wr_mask({DynW{1'b1}}),
      .rd_clk (clk),
      .rd_en  (p0_valid),
      .rd_addr(p0_idx),
      .rd_data(dyn_rd)
  );

  // queued discards and scan operations
  trk_discard_t discard_wr;
  trk_discard_t discard_head;
  logic discard_head_valid;
  logic discard_pop;

  // The abort queues keep the operations that may send an abort, each queue the buckets of one
  // value modulo 4. The side queue takes the ones that cannot (ended entries, sweeps of expired
  // and quarantined ones) at the lowest priority.
  trk_scan_op_t [ScanQueues-1:0] queue_head;
  logic [ScanQueues-1:0] queue_head_valid;
  logic [ScanQueues-1:0] queue_pop;
  logic [ScanQueues-1:0] queue_select;
  trk_scan_op_t side_wr;
  logic side_push;
  logic side_wr_ready;
  logic [ScanLanes-1:0] side_lanes;

  trk_abort_op_t [AbortQueues-1:0] abort_wr_q;
  logic [AbortQueues-1:0] abort_push_q;
  trk_abort_op_t [AbortQueues-1:0] abort_word;
  logic [AbortQueues-1:0] abort_form;
  logic [AbortQueues-1:0] abort_wr_ready;
  trk_abort_op_t [AbortQueues-1:0] abort_head;
  logic [AbortQueues-1:0] abort_next_valid;
  trk_abort_op_t [AbortQueues-1:0] abort_next;
  logic [AbortQueues-1:0][BucketW-1:0] abort_tail_q;
  logic [BucketW-1:0] abort_last_q;
  logic [AbortQueueW-1:0] abort_choice_q;
  logic abort_choice_valid_q;
  logic [AbortQueueW:0] abort_choice_keep;
  logic [AbortQueueW:0] abort_choice_pop;
  logic abort_choice_taken;
  logic [AbortQueueW-1:0] lost_queue;
  logic [BucketW-1:0] lost_bucket;
  logic [ScanLanes-1:0][BucketW-1:0] lane_bucket;
  logic [ScanLanes-1:0][AbortQueueW-1:0] lane_queue;
  logic [ScanLanes-1:0] scan_op_want;
  logic [ScanLanes-1:0] side_want;
  logic [ScanLanes-1:0] lane_push;
  logic [ScanLanes-1:0] lane_lost;

  trk_ca_t ca_wr;
  trk_ca_t ca_head;
  logic ca_push;
  logic ca_head_valid;
  logic ca_pop;
  logic [$clog2(CaDepth+1)-1:0] ca_count;

  // abort takes and the indices they return
  logic take_q;
  logic [IdxW-1:0] take_idx_q;
  logic take_apply;
  logic take_release;
  trk_return_t return_wr;
  trk_return_t return_head;
  logic return_push;
  logic return_head_valid;
  logic return_ok;
  logic return_pop;
  logic [$clog2(ReturnDepth+1)-1:0] return_count;
  logic return_room;

  assign discard_wr.gen = gen_q;
  assign discard_wr.idx = TrkIdxW'(discard_idx);

  lbn_sync_fifo #(
      .WIDTH($bits(trk_discard_t)),
      .DEPTH(DiscardDepth)
  ) u_discard_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(discard_valid),
      .wr_ready(discard_wr_ready),
      .wr_data (discard_wr),
      .rd_valid(discard_head_valid),
      .rd_ready(discard_pop),
      .rd_data (discard_head),
      .count   (discard_count)
  );

  // scan queues, each a ram with two prefetch registers
  for (genvar q = 0; q < AbortQueues; q++) begin : g_queue
    /* verilator lint_off UNUSEDSIGNAL */
    logic [$clog2(QueueDepth)+2:0] count;
    /* verilator lint_on UNUSEDSIGNAL */

    lbn_ram_fifo #(
        .WIDTH(AbortW),
        .DEPTH(QueueDepth)
    ) u_queue (
        .clk          (clk),
        .rst_n        (rst_n),
        .wr_valid     (abort_push_q[q]),
        .wr_ready     (abort_wr_ready[q]),
        .wr_data      (abort_wr_q[q]),
        .rd_valid     (queue_head_valid[q]),
        .rd_ready     (queue_pop[q]),
        .rd_data      (abort_head[q]),
        .rd_next_valid(abort_next_valid[q]),
        .rd_next_data (abort_next[q]),
        .count        (count)
    );

    assign queue_head[q] = abort_head[q].op;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(SideDepth)+2:0] side_count;
  logic side_next_valid;
  trk_scan_op_t side_next;
  /* verilator lint_on UNUSEDSIGNAL */

  lbn_ram_fifo #(
      .WIDTH(QueueW),
      .DEPTH(SideDepth)
  ) u_side_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_valid     (side_push),
      .wr_ready     (side_wr_ready),
      .wr_data      (side_wr),
      .rd_valid     (queue_head_valid[Side]),
      .rd_ready     (queue_pop[Side]),
      .rd_data      (queue_head[Side]),
      .rd_next_valid(side_next_valid),
      .rd_next_data (side_next),
      .count        (side_count)
  );

  assign scan_op_wr_ready = &abort_wr_ready;
  assign scan_op_head_valid = queue_head_valid[ScanQueueW'(abort_choice_q)];

  // Entries left over from before a clear carry the old generation and are dropped. No abort is
  // offered in the local-down edge cycle either, because the host's entries are freed in it.
  // An abort is offered only with room for the index its take may return. No other take comes
  // while it waits, so the room stays and the offer is never withdrawn.
  assign return_room = (32'(return_count) + 32'(take_q)) < ReturnDepth;
  assign ca_valid = ca_head_valid && (ca_head.gen == gen_q) && !clear && return_room;
  assign ca_hdr = ca_head.hdr;
  assign ca_idx = IdxW'(ca_head.idx);
  assign ca_follows = ca_head.follows;
  assign ca_pop = ca_head_valid && ((ca_ready && ca_valid) || (ca_head.gen != gen_q));

  lbn_sync_fifo #(
      .WIDTH($bits(trk_ca_t)),
      .DEPTH(CaDepth)
  ) u_ca_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(ca_push),
      .wr_ready(ca_wr_ready),
      .wr_data (ca_wr),
      .rd_valid(ca_head_valid),
      .rd_ready(ca_pop),
      .rd_data (ca_head),
      .count   (ca_count)
  );

  // the take is applied a cycle later, a take registered before a clear is ignored
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_q <= 1'b0;
    end else begin
      take_q <= ca_valid && ca_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (ca_valid && ca_ready) begin
      take_idx_q <= ca_idx;
    end
  end

  assign take_apply = take_q && !clear;
  assign take_release = take_apply && header_kept_q[take_idx_q];
  assign return_push = take_apply && push_deferred_q[take_idx_q];
  assign return_wr.gen = gen_q;
  assign return_wr.idx = TrkIdxW'(take_idx_q);

  lbn_sync_fifo #(
      .WIDTH($bits(trk_return_t)),
      .DEPTH(ReturnDepth)
  ) u_return_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(return_push),
      .wr_ready(return_wr_ready),
      .wr_data (return_wr),
      .rd_valid(return_head_valid),
      .rd_ready(return_pop),
      .rd_data (return_head),
      .count   (return_count)
  );

  // the pipeline's own free goes first, indices from before a clear are dropped
  assign return_ok  = return_head_valid && (return_head.gen == gen_q);
  assign return_pop = return_head_valid && (!return_ok || !free_push);

  // completion open on the link, at most one per host
  logic rec_valid_q;
  logic rec_live_q;
  logic rec_split_q;
  logic rec_cut_q;
  logic [IdxW-1:0] rec_idx_q;
  logic [RingHdrW-1:0] rec_hdr_q;
  logic [RingSlotW:0] rec_slots_q;
  logic [ByteCountW-1:0] rec_bytes_q;
  logic [IdxW-1:0] null_idx;

  // pipeline stage 0, operation select

  logic [ScanQueues-1:0] scan_head_ok;
  logic [ScanQueues-1:0][ScanLanes-1:0] scan_left;
  logic [ScanQueues-1:0][ScanLaneW-1:0] scan_lane;
  logic [ScanQueues-1:0] scan_last_lane;
  logic [ScanQueues-1:0][ScanLanes-1:0] served_q;
  logic [ScanQueues-1:0] scan_queue_ok;
  logic [ScanQueueW-1:0] scan_queue;
  logic select_side_op;
  logic scan_sel_lost;
  logic [IdxW-1:0] scan_sel_idx;

  assign discard_ok = discard_head_valid && (discard_head.gen == gen_q);
  // a nullify never waits, so scan operations leave one abort slot free for it
  assign p1_may_ca = p1_valid_q
      && ((p1_op_q == OP_EXPIRE) || (p1_op_q == OP_LOST) || (p1_op_q == OP_NULL));
  assign ca_room = (32'(ca_count) + 32'(p1_may_ca)) < (CaDepth - 1);

  // the lanes of one word leave lowest first
  always_comb begin
    for (int q = 0; q < ScanQueues; q++) begin
      scan_head_ok[q] = queue_head_valid[q] && (queue_head[q].gen == gen_q);
      scan_left[q] = queue_head[q].lanes & ~served_q[q];
      scan_lane[q] = '0;
      for (int l = ScanLanes - 1; l >= 0; l--) begin
        if (scan_left[q][l]) begin
          scan_lane[q] = ScanLaneW'(l);
        end
      end
      scan_queue_ok[q]  = scan_head_ok[q] && (scan_left[q] != '0);
      scan_last_lane[q] = ((scan_left[q] & ~(ScanLanes'(1) << scan_lane[q])) == '0);
    end
    // the abort queue of the oldest bucket was chosen a cycle ahead
    scan_op_ok = abort_choice_valid_q && scan_queue_ok[ScanQueueW'(abort_choice_q)];
    scan_queue = scan_op_ok ? ScanQueueW'(abort_choice_q) : ScanQueueW'(Side);
    scan_sel_lost = queue_head[scan_queue].lost[scan_lane[scan_queue]];
    scan_sel_idx = {scan_lane[scan_queue], OffsetW'(queue_head[scan_queue].offset)};
  end

  // completions and nullify markers never wait, discards come next, scan operations last
  assign select_null = !lookup_valid && null_valid;
  assign select_discard = !lookup_valid && !null_valid && discard_ok;
  assign select_scan_op = !lookup_valid && !null_valid && !discard_ok && scan_op_ok && ca_room;
  assign select_side_op = !lookup_valid && !null_valid && !discard_ok && !scan_op_ok
      && scan_queue_ok[Side] && ca_room;
  assign discard_pop = discard_head_valid && (select_discard || !discard_ok);

  always_comb begin
    for (int q = 0; q < AbortQueues; q++) begin
      queue_select[q] = select_scan_op && (abort_choice_q == AbortQueueW'(q));
    end
    queue_select[Side] = select_side_op;
  end

  // a word left over from before a clear is dropped whole
  for (genvar q = 0; q < ScanQueues; q++) begin : g_serve
    assign queue_pop[q] = queue_head_valid[q]
        && ((queue_select[q] && scan_last_lane[q]) || !scan_head_ok[q]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        served_q[q] <= '0;
      end else if (queue_pop[q]) begin
        served_q[q] <= '0;
      end else if (queue_select[q]) begin
        served_q[q] <= served_q[q] | (ScanLanes'(1) << scan_lane[q]);
      end
    end
  end

  // The choice of the next cycle is made from the heads that cycle will show, one set for the
  // chosen word kept and one for it taken, so only the late select picks between them.
  function automatic logic [AbortQueueW:0] oldest_queue(
      input logic [AbortQueues-1:0] valid, input logic [AbortQueues-1:0][BucketW-1:0] bucket);
    logic [AbortQueues-1:0] first;
    logic found;
    logic [AbortQueueW-1:0] pick;
    for (int q = 0; q < AbortQueues; q++) begin
      first[q] = valid[q];
      for (int j = 0; j < AbortQueues; j++) begin
        if ((j != q) && valid[j] && bucket_before(bucket[j], bucket[q])) begin
          first[q] = 1'b0;
        end
      end
    end
    // buckets a full span apart have no oldest, the lowest queue is taken then
    found = 1'b0;
    pick  = '0;
    for (int q = AbortQueues - 1; q >= 0; q--) begin
      if (valid[q] && !(|first)) begin
        found = 1'b1;
        pick  = AbortQueueW'(q);
      end
      if (first[q]) begin
        found = 1'b1;
        pick  = AbortQueueW'(q);
      end
    end
    return {found, pick};
  endfunction

  logic [AbortQueues-1:0] keep_valid;
  logic [AbortQueues-1:0][BucketW-1:0] keep_bucket;
  logic [AbortQueues-1:0] pop_valid;
  logic [AbortQueues-1:0][BucketW-1:0] pop_bucket;

  always_comb begin
    for (int q = 0; q < AbortQueues; q++) begin
      logic next_ok;
      next_ok = abort_next_valid[q] && (abort_next[q].op.gen == gen_q);
      if (scan_head_ok[q]) begin
        keep_valid[q]  = 1'b1;
        keep_bucket[q] = abort_head[q].bucket;
      end else begin
        keep_valid[q]  = next_ok;
        keep_bucket[q] = abort_next[q].bucket;
      end
      pop_valid[q]  = keep_valid[q];
      pop_bucket[q] = keep_bucket[q];
      if (abort_choice_q == AbortQueueW'(q)) begin
        pop_valid[q]  = next_ok;
        pop_bucket[q] = abort_next[q].bucket;
      end
    end
    abort_choice_keep = oldest_queue(keep_valid, keep_bucket);
    abort_choice_pop  = oldest_queue(pop_valid, pop_bucket);
  end

  assign abort_choice_taken = select_scan_op && scan_last_lane[ScanQueueW'(abort_choice_q)];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_choice_valid_q <= 1'b0;
      abort_choice_q <= '0;
    end else if (abort_choice_taken) begin
      {abort_choice_valid_q, abort_choice_q} <= abort_choice_pop;
    end else begin
      {abort_choice_valid_q, abort_choice_q} <= abort_choice_keep;
    end
  end

  // a smaller tracker leaves the upper tags of the range unmatched
  logic [TrkIdxW-1:0] lookup_tag_idx;
  logic lookup_tag_fits;
  logic p1_tag_fits_q;

  assign lookup_tag_idx = {lookup_hdr[23], lookup_hdr[79:72]};
  assign lookup_tag_fits = (32'(lookup_tag_idx) < ENTRIES);

  // a completion opened by the lookup in stage 1 is the one a nullify marker ends
  assign null_idx = (p1_valid_q && (p1_op_q == OP_LOOKUP) && p1_open_q) ? p1_idx_q : rec_idx_q;

  always_comb begin
    p0_valid = lookup_valid || select_null || select_discard || select_scan_op || select_side_op;
    if (lookup_valid) begin
      p0_op  = OP_LOOKUP;
      p0_idx = IdxW'(lookup_tag_idx);
    end else if (select_null) begin
      p0_op  = OP_NULL;
      p0_idx = null_idx;
    end else if (select_discard) begin
      p0_op  = OP_DISCARD;
      p0_idx = IdxW'(discard_head.idx);
    end else begin
      p0_op  = scan_sel_lost ? OP_LOST : OP_EXPIRE;
      p0_idx = scan_sel_idx;
    end
  end

  // the ram reads in stage 0 miss the write of stage 1 and a grant of the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
      p1_end_q   <= 1'b0;
    end else begin
      // a leftover scan operation that meets a new allocation of its entry is dropped
      p1_valid_q <= p0_valid && (!clear || (p0_op == OP_LOOKUP))
          && ((p0_op == OP_LOOKUP) || (p0_op == OP_NULL)
          || !(alloc_valid && (alloc_idx == p0_idx)));
      p1_end_q <= end_valid && !clear;
    end
  end

  always_ff @(posedge clk) begin
    if (p0_valid) begin
      p1_op_q <= p0_op;
      p1_idx_q <= p0_idx;
      p1_hdr_q <= lookup_hdr;
      p1_open_q <= lookup_open;
      p1_split_q <= lookup_split;
      p1_tag_fits_q <= lookup_tag_fits;
      p1_dyn_fwd_q <= dyn_write && (p1_idx_q == p0_idx);
      p1_dyn_fwd_data_q <= dyn_wdata;
      p1_grant_fwd_q <= grant_valid && (grant_idx == p0_idx);
      p1_grant_fwd_data_q <= {grant_hdr, grant_slots};
    end
  end

  // pipeline stage 1, read-modify-write of one entry
  trk_state_e cur_state;
  trk_state_e eff_state;
  trk_state_e end_state;
  logic end_apply;
  logic end_same;
  logic end_commit;
  logic rec_hit;
  logic cur_pending;
  logic cur_doomed;
  logic cur_stale;
  logic grant_now;
  trk_grant_t grant_eff;
  trk_dyn_t dyn_eff;
  logic [ByteCountW-1:0] remaining;
  logic [RingHdrW-1:0] resv_hdr;
  logic [RingSlotW:0] resv_slots;
  /* verilator lint_off UNUSEDSIGNAL */
  tlp_dw0_t cpl_dw0;
  tlp_cpl_dw1_t cpl_dw1;
  tlp_cpl_dw2_t cpl_dw2;
  /* verilator lint_on UNUSEDSIGNAL */
  logic cpl_in_range;
  logic cpl_has_data;
  logic [LenW:0] cpl_len_dw;
  logic [ByteCountW-1:0] cpl_room;
  logic [RingSlotW:0] cpl_slots;
  logic cpl_last;
  logic cpl_id_ok;
  logic was_sent;
  logic was_open;
  trk_dyn_owed_t dyn_owed;
  logic [ByteCountW-1:0] abort_bytes;
  logic [ByteCountW-1:0] open_before;
  logic [ByteCountW-1:0] open_after;
  logic [RingHdrW-1:0] own_hdr;
  logic [RingSlotW:0] own_slots;
  logic [ByteCountW-1:0] ca_bytes;
  logic commit_state;
  trk_state_e next_state;
  logic clear_flags;
  logic clear_pending;
  logic [RingHdrW-1:0] unres_add_hdr;
  logic [RingSlotW:0] unres_add_slots;
  logic [RingHdrW-1:0] unres_end_hdr;
  logic [RingSlotW:0] unres_end_slots;
  logic rsp_match_d;
  logic rsp_live_d;
  tlp_hdr_t rsp_hdr_d;
  trk_event_t event_d;
  logic sent_dec;
  logic sent_end_dec;
  // read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic end_ends;
  /* verilator lint_on UNUSEDSIGNAL */
  logic quarantine_inc;
  logic quarantine_dec;
  logic open_take;
  logic late_owed_set;
  logic abort_waiting;
  logic keep_hdr;
  logic rec_set;
  logic rec_drop;
  logic rec_keep_share;
  logic cut_d;

  assign p1_scan_op = p1_valid_q && ((p1_op_q == OP_EXPIRE) || (p1_op_q == OP_LOST));
  assign p1_op_owed = queued_q[p1_idx_q]
      || (lane_push[p1_idx_q[IdxW-1-:ScanLaneW]] && (s1_ptr_q == p1_idx_q[OffsetW-1:0]));

  // the open completion that ends good in this cycle, seen before the operation of stage 1
  always_comb begin
    end_apply  = p1_end_q && rec_valid_q && rec_live_q;
    end_state  = state_q[rec_idx_q];
    end_same   = end_apply && (rec_idx_q == p1_idx_q);
    end_commit = end_apply && ((end_state == TRK_CLOSING) || (end_state == TRK_ENDING));
    rec_hit    = rec_valid_q && !end_apply && (rec_idx_q == p1_idx_q);
    // a register left by a link reset or far-host loss waits for its sweep, so a completion
    // opened meanwhile is settled at its lookup
    open_take  = p1_open_q && !(rec_valid_q && !rec_live_q);
  end

  always_comb begin
    cur_state = state_q[p1_idx_q];
    if (end_same && ((cur_state == TRK_CLOSING) || (cur_state == TRK_ENDING))) begin
      cur_state = TRK_ENDED;
    end
    // a timeout decided by the scan in this cycle already counts
    cur_pending = pending_q[p1_idx_q] || (scan_set_pending[p1_idx_q[IdxW-1-:ScanLaneW]]
        && (s1_ptr_q == p1_idx_q[OffsetW-1:0]));
    cur_doomed = doomed_q[p1_idx_q];
    cur_stale = stale_q[p1_idx_q];
    grant_now = grant_valid && (grant_idx == p1_idx_q) && (cur_state == TRK_QUEUED);
    eff_state = grant_now ? TRK_SENT : cur_state;
    if (grant_now) begin
      grant_eff = {grant_hdr, grant_slots};
    end else if (p1_grant_fwd_q) begin
      grant_eff = p1_grant_fwd_data_q;
    end else begin
      grant_eff = grant_rd;
    end
    dyn_eff  = p1_dyn_fwd_q ? p1_dyn_fwd_data_q : dyn_rd;
    dyn_owed = trk_dyn_owed_t'(dyn_eff);
    was_sent = (eff_state == TRK_SENT) || (eff_state == TRK_PARTIAL);
    was_open = (eff_state == TRK_PARTIAL) || (eff_state == TRK_CLOSING);

    if ((eff_state == TRK_PARTIAL) || (eff_state == TRK_QUARANTINE)
        || (eff_state == TRK_CLOSING) || (eff_state == TRK_ENDING)) begin
      remaining = dyn_eff.remaining;
    end else if (eff_state == TRK_LATE_OWED) begin
      remaining = dyn_owed.remaining;
    end else begin
      remaining = static_rd.byte_count;
    end
    abort_bytes = (eff_state == TRK_LATE_OWED) ? dyn_owed.abort_bytes : remaining;
    case (eff_state)
      TRK_QUEUED: begin
        resv_hdr   = RingHdrW'(1);
        resv_slots = '0;
      end
      TRK_SENT: begin
        resv_hdr   = grant_eff.resv_hdr + 1'b1;
        resv_slots = grant_eff.resv_slots;
      end
      TRK_PARTIAL, TRK_CLOSING: begin
        resv_hdr   = dyn_eff.resv_hdr;
        resv_slots = dyn_eff.resv_slots;
      end
      default: begin
        resv_hdr   = '0;
        resv_slots = '0;
      end
    endcase

    // A partial entry with its completion open holds the bytes left after that completion, and
    // a closing one the bytes left before it, so a dead completion gives both counts.
    if ((eff_state == TRK_CLOSING) || (eff_state == TRK_ENDING)) begin
      open_before = remaining;
      open_after  = '0;
    end else begin
      open_before = remaining + rec_bytes_q;
      open_after  = remaining;
    end

    // completion fields
    cpl_dw0 = p1_hdr_q[31:0];
    cpl_dw1 = p1_hdr_q[63:32];
    cpl_dw2 = p1_hdr_q[95:64];
    cpl_in_range = (cpl_dw0.tag9 ^ cpl_dw0.tag8) && p1_tag_fits_q;
    cpl_has_data = cpl_dw0.fmt[1];
    cpl_len_dw = (cpl_dw0.length == '0) ? (LenW + 1)'(1024) : {1'b0, cpl_dw0.length};
    cpl_room = cpl_has_data ? ({cpl_len_dw, 2'b00} - ByteCountW'(cpl_dw2.lower_addr[1:0])) : '0;
    cpl_slots = cpl_has_data ? (RingSlotW + 1)'((cpl_len_dw + (LenW + 1)'(3)) >> 2) : '0;
    cpl_last = (cpl_dw1.status != CplStatusSc) || !cpl_has_data || (cpl_room >= remaining);
    cpl_id_ok = cpl_in_range && (cpl_dw2.requester_id == static_rd.requester_id);
    own_hdr = (resv_hdr != '0) ? RingHdrW'(1) : '0;
    own_slots = (cpl_slots < resv_slots) ? cpl_slots : resv_slots;
  end

  always_comb begin
    commit_state = 1'b0;
    next_state = cur_state;
    clear_flags = 1'b0;
    clear_pending = 1'b0;
    free_push = 1'b0;
    push_defer = 1'b0;
    keep_hdr = 1'b0;
    late_owed_set = 1'b0;
    ca_push = 1'b0;
    ca_bytes = abort_bytes;
    dyn_write = 1'b0;
    dyn_wdata = '0;
    unres_add_hdr = '0;
    unres_add_slots = '0;
    rsp_match_d = 1'b0;
    rsp_live_d = 1'b0;
    rsp_hdr_d = p1_hdr_q;
    event_d = '0;
    sent_dec = 1'b0;
    quarantine_inc = 1'b0;
    quarantine_dec = 1'b0;
    rec_set = 1'b0;
    rec_drop = 1'b0;
    rec_keep_share = 1'b0;
    cut_d = 1'b0;

    if (p1_valid_q) begin
      case (p1_op_q)
        OP_LOOKUP: begin
          if (cpl_id_ok && (was_sent || (eff_state == TRK_LATE_OWED)) && cur_pending) begin
            // timed out before its abort: release now, keep the abort's byte count
            event_d.late_cpl = 1'b1;
            commit_state = 1'b1;
            next_state = TRK_LATE_OWED;
            late_owed_set = 1'b1;
            unres_add_hdr = resv_hdr;
            unres_add_slots = resv_slots;
            sent_dec = was_sent;
            quarantine_inc = was_sent;
            dyn_write = 1'b1;
            dyn_wdata = trk_dyn_t'({
              (cpl_last ? ByteCountW'(0) : remaining - cpl_room), abort_bytes, dyn_owed.unused
            });
          end else if (cpl_id_ok && was_sent) begin
            rsp_match_d = 1'b1;
            rsp_live_d = 1'b1;
            rsp_hdr_d[23] = static_rd.orig_tag[9];
            rsp_hdr_d[19] = static_rd.orig_tag[8];
            rsp_hdr_d[79:72] = static_rd.orig_tag[7:0];
            commit_state = 1'b1;
            if (open_take) begin
              // bytes are counted now and taken back if the completion dies, its own share of
              // the reservation waits for its last beat
              rec_set   = 1'b1;
              dyn_write = 1'b1;
              if (cpl_last) begin
                next_state = TRK_CLOSING;
                unres_add_hdr = resv_hdr - own_hdr;
                unres_add_slots = resv_slots - own_slots;
                dyn_wdata.remaining = remaining;
              end else begin
                next_state = TRK_PARTIAL;
                dyn_wdata.remaining = remaining - cpl_room;
                dyn_wdata.resv_hdr = resv_hdr - own_hdr;
                dyn_wdata.resv_slots = resv_slots - own_slots;
              end
            end else if (cpl_last) begin
              // this lookup ends the request, its entry may be reused before the header is stored
              rsp_live_d = 1'b0;
              next_state = TRK_FREE;
              unres_add_hdr = resv_hdr;
              unres_add_slots = resv_slots;
              sent_dec = 1'b1;
            end else begin
              next_state = TRK_PARTIAL;
              unres_add_hdr = own_hdr;
              unres_add_slots = own_slots;
              dyn_write = 1'b1;
              dyn_wdata.remaining = remaining - cpl_room;
              dyn_wdata.resv_hdr = resv_hdr - unres_add_hdr;
              dyn_wdata.resv_slots = resv_slots - unres_add_slots;
            end
          end else if (cpl_id_ok && (eff_state == TRK_QUARANTINE)) begin
            event_d.late_cpl = 1'b1;
            commit_state = 1'b1;
            if (cpl_last) begin
              next_state = TRK_FREE;
              quarantine_dec = 1'b1;
            end else begin
              next_state = TRK_QUARANTINE;
              dyn_write = 1'b1;
              dyn_wdata.remaining = remaining - cpl_room;
            end
          end else begin
            event_d.stray_cpl = 1'b1;
          end
        end

        // the open completion died on the far die: abort at once, its bytes never come
        OP_NULL: begin
          if (rec_hit && rec_live_q) begin
            rec_drop = 1'b1;
            if (was_open) begin
              commit_state = 1'b1;
              ca_push = 1'b1;
              ca_bytes = open_before;
              sent_dec = 1'b1;
              unres_add_hdr = resv_hdr;
              unres_add_slots = resv_slots;
              if (open_after == '0) begin
                next_state = TRK_FREE;
              end else begin
                next_state = TRK_QUARANTINE;
                quarantine_inc = 1'b1;
                dyn_write = 1'b1;
                dyn_wdata.remaining = open_after;
              end
            end else if (eff_state == TRK_ENDING) begin
              commit_state = 1'b1;
              next_state = TRK_FREE;
              ca_push = !rec_cut_q;
              ca_bytes = open_before;
            end
          end
        end

        OP_DISCARD: begin
          if (eff_state == TRK_EXPIRED) begin
            commit_state = 1'b1;
            next_state   = TRK_FREE;
          end else if ((eff_state == TRK_QUEUED) && cur_pending) begin
            // popped ahead of its expire operation, which then sends the abort and frees it
            commit_state = 1'b1;
            next_state   = TRK_EXPIRED;
          end
        end

        OP_EXPIRE: begin
          clear_pending = 1'b1;
          if (eff_state == TRK_ENDED) begin
            commit_state = 1'b1;
            next_state   = TRK_FREE;
          end else if (cur_pending && (eff_state == TRK_CLOSING) && rec_hit && rec_live_q
                       && !rec_split_q) begin
            // a last completion sent in one segment is all on the link, so it ends the request
            commit_state = 1'b1;
            next_state = TRK_ENDING;
            sent_dec = 1'b1;
          end else if (cur_pending && was_open && rec_hit && rec_live_q && rec_split_q) begin
            // cut the completion at the port, then abort for every byte it carried
            cut_d = 1'b1;
            rec_keep_share = 1'b1;
            commit_state = 1'b1;
            ca_push = 1'b1;
            ca_bytes = open_before;
            event_d.timeout = 1'b1;
            sent_dec = 1'b1;
            unres_add_hdr = resv_hdr;
            unres_add_slots = resv_slots;
            if (open_after == '0) begin
              next_state = TRK_ENDING;
            end else begin
              next_state = TRK_QUARANTINE;
              quarantine_inc = 1'b1;
              dyn_write = 1'b1;
              dyn_wdata.remaining = open_after;
            end
          end else if (cur_pending && (eff_state == TRK_LATE_OWED)) begin
            commit_state = 1'b1;
            ca_push = 1'b1;
            event_d.timeout = 1'b1;
            next_state = (remaining == '0) ? TRK_FREE : TRK_QUARANTINE;
            quarantine_dec = (remaining == '0);
          end else if (cur_pending && (eff_state == TRK_EXPIRED)) begin
            commit_state = 1'b1;
            ca_push = 1'b1;
            event_d.timeout = 1'b1;
            unres_add_hdr = RingHdrW'(1);
            next_state = TRK_FREE;
          end else if (cur_pending && (was_sent || (eff_state == TRK_QUEUED))) begin
            commit_state = 1'b1;
            ca_push = 1'b1;
            event_d.timeout = 1'b1;
            unres_add_hdr = resv_hdr;
            unres_add_slots = resv_slots;
            if (was_sent) begin
              next_state = TRK_QUARANTINE;
              sent_dec = 1'b1;
              quarantine_inc = 1'b1;
              dyn_write = 1'b1;
              dyn_wdata.remaining = remaining;
            end else begin
              next_state = TRK_EXPIRED;
            end
          end
        end

        default: begin
          if (cur_doomed && (eff_state != TRK_FREE)) begin
            commit_state = 1'b1;
            next_state = TRK_FREE;
            ca_push = was_sent || (eff_state == TRK_QUEUED) || (eff_state == TRK_LATE_OWED)
                || (eff_state == TRK_CLOSING)
                || ((eff_state == TRK_ENDING) && rec_hit && !rec_cut_q);
            unres_add_hdr = resv_hdr;
            unres_add_slots = resv_slots;
            sent_dec = was_sent || (eff_state == TRK_CLOSING);
            quarantine_dec = (eff_state == TRK_QUARANTINE) || (eff_state == TRK_LATE_OWED);
            // the completion still open died with the link or the far host
            if (rec_hit) begin
              rec_drop = 1'b1;
              ca_bytes = (was_open || (eff_state == TRK_ENDING)) ? open_before : abort_bytes;
            end
          end
        end
      endcase
    end

    // the share of a completion that ends or dies leaves with it
    unres_end_hdr = '0;
    unres_end_slots = '0;
    sent_end_dec = end_apply && (end_state == TRK_CLOSING);
    end_ends = end_apply
        && ((end_state == TRK_CLOSING) || ((end_state == TRK_ENDING) && !rec_cut_q));
    if (end_apply || rec_drop || rec_keep_share || (rec_set && rec_valid_q)) begin
      unres_end_hdr   = rec_hdr_q;
      unres_end_slots = rec_slots_q;
    end

    // An entry that still has a scan operation queued, or gets one from the visit of this cycle,
    // waits in ENDED until that operation frees it. Its index can then never meet an operation
    // of its previous use.
    // The egress finds a parked abort's completion by the entry index, so an entry whose abort
    // it has not taken yet becomes FREE but its index waits for the take. A take applied in
    // this cycle has already cleared the flag for this purpose.
    abort_waiting = ca_push
        || (abort_owed_q[p1_idx_q] && !(take_apply && (take_idx_q == p1_idx_q)));
    if (commit_state && (next_state == TRK_FREE)) begin
      if (p1_op_owed) begin
        next_state = TRK_ENDED;
      end else begin
        clear_flags = 1'b1;
        push_defer  = abort_waiting;
        free_push   = !abort_waiting;
      end
    end
    // the credit manager dropped every reservation made before the link reset
    if (cur_stale) begin
      unres_add_hdr   = '0;
      unres_add_slots = '0;
    end
    if (rec_valid_q && stale_q[rec_idx_q]) begin
      unres_end_hdr   = '0;
      unres_end_slots = '0;
    end
    // The abort counts as a local completion only from its take, so one header of the request
    // stays reserved until then. A late-owed entry keeps it from its late completion.
    if (ca_push || late_owed_set) begin
      if (unres_add_hdr != '0) begin
        unres_add_hdr = unres_add_hdr - 1'b1;
        keep_hdr = 1'b1;
      end else if ((rec_drop || rec_keep_share) && (unres_end_hdr != '0)) begin
        unres_end_hdr = unres_end_hdr - 1'b1;
        keep_hdr = 1'b1;
      end
    end
    if (clear) begin
      commit_state = 1'b0;
      clear_flags = 1'b0;
      clear_pending = 1'b0;
      free_push = 1'b0;
      push_defer = 1'b0;
      keep_hdr = 1'b0;
      ca_push = 1'b0;
      dyn_write = 1'b0;
      unres_add_hdr = '0;
      unres_add_slots = '0;
      unres_end_hdr = '0;
      unres_end_slots = '0;
      sent_dec = 1'b0;
      sent_end_dec = 1'b0;
      quarantine_inc = 1'b0;
      quarantine_dec = 1'b0;
      rec_set = 1'b0;
      cut_d = 1'b0;
    end
  end

  // open completion register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid_q <= 1'b0;
      rec_live_q  <= 1'b0;
    end else if (clear) begin
      rec_valid_q <= 1'b0;
      rec_live_q  <= 1'b0;
    end else begin
      if (rec_set) begin
        // a completion opened in the cycle of the loss has its later beats cut by the deframer
        rec_valid_q <= 1'b1;
        rec_live_q  <= !(link_reset || lost_edge);
      end else if (end_apply || rec_drop) begin
        rec_valid_q <= 1'b0;
        rec_live_q  <= 1'b0;
      end else if (link_reset || lost_edge) begin
        // the deframer cuts the completion itself, the sweep aborts its entry
        rec_live_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rec_set) begin
      rec_idx_q   <= p1_idx_q;
      rec_split_q <= p1_split_q;
      rec_cut_q   <= 1'b0;
      rec_hdr_q   <= own_hdr;
      rec_slots_q <= own_slots;
      rec_bytes_q <= cpl_room;
    end else if (rec_keep_share) begin
      rec_cut_q   <= 1'b1;
      rec_hdr_q   <= '0;
      rec_slots_q <= '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut <= 1'b0;
    end else begin
      cut <= cut_d && !link_reset;
    end
  end

  assign ca_wr.gen = gen_q;
  assign ca_wr.idx = TrkIdxW'(p1_idx_q);
  // A request that never matched a completion has none of its own in the egress to follow. A
  // late-owed entry also comes from SENT, through a late completion that was dropped, so there
  // the bytes still owed tell whether one was matched.
  assign ca_wr.follows = !((eff_state == TRK_SENT) || (eff_state == TRK_QUEUED)
      || (eff_state == TRK_EXPIRED)
      || ((eff_state == TRK_LATE_OWED) && (abort_bytes == static_rd.byte_count)));
  assign ca_wr.hdr = ca_header(static_rd, ca_bytes);

  // freed entries return to the free list
  assign free_list_push = free_push || return_ok;
  assign free_list_idx = free_push ? p1_idx_q : IdxW'(return_head.idx);

  lbn_trk_free_list #(
      .ENTRIES(ENTRIES)
  ) u_free_list (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .push_valid(free_list_push),
      .push_idx  (free_list_idx),
      .pop       (alloc_valid),
      .head_valid(alloc_head_valid),
      .head_idx  (alloc_idx),
      .free_count(free_count)
  );

  // per-entry state
  for (genvar i = 0; i < ENTRIES; i++) begin : g_entry
    logic commit_hit;
    logic live;
    logic scan_hit;
    assign commit_hit = p1_valid_q && (p1_idx_q == IdxW'(i));
    assign scan_hit = (s1_ptr_q == OffsetW'(i % LaneEntries));

    // an allocation in the cycle of the event is swept as well
    assign live = (state_q[i] != TRK_FREE) || (alloc_valid && (alloc_idx == IdxW'(i)));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q[i]   <= TRK_FREE;
        pending_q[i] <= 1'b0;
        doomed_q[i]  <= 1'b0;
        stale_q[i]   <= 1'b0;
        queued_q[i]  <= 1'b0;
      end else if (clear) begin
        state_q[i]   <= TRK_FREE;
        pending_q[i] <= 1'b0;
        doomed_q[i]  <= 1'b0;
        stale_q[i]   <= 1'b0;
        queued_q[i]  <= 1'b0;
      end else begin
        if (commit_hit && commit_state) begin
          state_q[i] <= next_state;
        end else if (end_commit && (rec_idx_q == IdxW'(i))) begin
          state_q[i] <= TRK_ENDED;
        end else if (grant_apply && (grant_idx == IdxW'(i))) begin
          state_q[i] <= TRK_SENT;
        end else if (alloc_valid && (alloc_idx == IdxW'(i))) begin
          state_q[i] <= TRK_QUEUED;
        end

        if (commit_hit && (clear_flags || clear_pending)) begin
          pending_q[i] <= 1'b0;
        end else if (scan_set_pending[i/LaneEntries] && scan_hit) begin
          pending_q[i] <= 1'b1;
        end

        // at most one scan operation per entry waits in its lane queue
        if (lane_push[i/LaneEntries] && scan_hit) begin
          queued_q[i] <= 1'b1;
        end else if ((select_scan_op || select_side_op) && (p0_idx == IdxW'(i))) begin
          queued_q[i] <= 1'b0;
        end

        if (commit_hit && clear_flags) begin
          doomed_q[i] <= 1'b0;
        end else if ((lost_edge || link_reset) && live) begin
          doomed_q[i] <= 1'b1;
        end

        if (commit_hit && clear_flags) begin
          stale_q[i] <= 1'b0;
        end else if (link_reset && live) begin
          stale_q[i] <= 1'b1;
        end
      end
    end

    // the abort queue and the free list restart at a clear, the reservation at a link reset
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        abort_owed_q[i]    <= 1'b0;
        push_deferred_q[i] <= 1'b0;
        header_kept_q[i]   <= 1'b0;
      end else if (clear) begin
        abort_owed_q[i]    <= 1'b0;
        push_deferred_q[i] <= 1'b0;
        header_kept_q[i]   <= 1'b0;
      end else begin
        if (commit_hit && ca_push) begin
          abort_owed_q[i] <= 1'b1;
        end else if (take_apply && (take_idx_q == IdxW'(i))) begin
          abort_owed_q[i] <= 1'b0;
        end

        if (commit_hit && push_defer) begin
          push_deferred_q[i] <= 1'b1;
        end else if (take_apply && (take_idx_q == IdxW'(i))) begin
          push_deferred_q[i] <= 1'b0;
        end

        if (link_reset) begin
          header_kept_q[i] <= 1'b0;
        end else if (commit_hit && keep_hdr) begin
          header_kept_q[i] <= 1'b1;
        end else if (take_apply && (take_idx_q == IdxW'(i))) begin
          header_kept_q[i] <= 1'b0;
        end
      end
    end

    // a timeout decided on a queued entry already stops the arbiter, ahead of its operation
    assign expired[i] = (state_q[i] == TRK_EXPIRED) || ((state_q[i] == TRK_QUEUED) && pending_q[i]);
  end

  // A completion's share of the reservation reaches the credit manager no earlier than its data
  // and header are counted as used by the egress store, which is five cycles after the lookup
  // or the end in stage 1 of this pipeline (deframer stage 2 and output, egress input register,
  // store counters). Releasing earlier would let the space be granted twice.
  logic [RingHdrW-1:0] release_hdr;
  logic [ RingSlotW:0] release_slots;

  logic [RingHdrW-1:0] delay_sum_hdr;
  logic [ RingSlotW:0] delay_sum_slots;

  assign release_hdr   = unres_add_hdr + unres_end_hdr + RingHdrW'(take_release);
  assign release_slots = unres_add_slots + unres_end_slots;

  always_comb begin
    delay_sum_hdr   = '0;
    delay_sum_slots = '0;
    for (int k = 0; k < ReleaseDelay; k++) begin
      delay_sum_hdr   = delay_sum_hdr + delay_hdr_q[k];
      delay_sum_slots = delay_sum_slots + delay_slots_q[k];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_hdr_q   <= '0;
      delay_slots_q <= '0;
    end else if (link_reset || down_edge) begin
      delay_hdr_q   <= '0;
      delay_slots_q <= '0;
    end else begin
      delay_hdr_q   <= {delay_hdr_q[ReleaseDelay-2:0], release_hdr};
      delay_slots_q <= {delay_slots_q[ReleaseDelay-2:0], release_slots};
    end
  end

  // counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_count_q <= '0;
      quarantine_count_q <= '0;
      resv_total_hdr_q <= '0;
      resv_total_slots_q <= '0;
      unres_hdr_q <= '0;
      unres_slots_q <= '0;
    end else if (down_edge) begin
      // every reservation still held goes back at once
      sent_count_q <= '0;
      quarantine_count_q <= '0;
      resv_total_hdr_q <= '0;
      resv_total_slots_q <= '0;
      unres_hdr_q <= (unres_take ? '0 : unres_hdr_q) + resv_total_hdr_q + delay_sum_hdr;
      unres_slots_q <= (unres_take ? '0 : unres_slots_q) + resv_total_slots_q + delay_sum_slots;
    end else begin
      sent_count_q <= sent_count_q + CountW'(grant_apply) - CountW'(sent_dec)
          - CountW'(sent_end_dec);
      quarantine_count_q <= quarantine_count_q + CountW'(quarantine_inc) - CountW'(quarantine_dec);
      if (link_reset) begin
        resv_total_hdr_q <= '0;
        resv_total_slots_q <= '0;
        unres_hdr_q <= '0;
        unres_slots_q <= '0;
      end else begin
        resv_total_hdr_q <= resv_total_hdr_q + RingHdrW'(alloc_valid)
            + (grant_apply ? grant_hdr : '0) - release_hdr;
        resv_total_slots_q <= resv_total_slots_q + (grant_apply ? grant_slots : '0) - release_slots;
        unres_hdr_q <= (unres_take ? '0 : unres_hdr_q) + delay_hdr_q[ReleaseDelay-1];
        unres_slots_q <= (unres_take ? '0 : unres_slots_q) + delay_slots_q[ReleaseDelay-1];
      end
    end
  end

  assign unres_hdr   = unres_hdr_q;
  assign unres_slots = unres_slots_q;

  // a sweep in progress or an abort not yet taken keeps the host busy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_empty_q <= 1'b1;
    end else begin
      sent_empty_q <= (sent_count_q == '0) && !(|doomed_q) && !(|pending_q) && (ca_count == '0)
          && !ca_push;
    end
  end

  assign sent_empty = sent_empty_q;
  assign quarantined = (quarantine_count_q != '0);

  assign expired_over = (cfg_expired_limit != '0)
      && (quarantine_count_q >= CountW'(cfg_expired_limit));

  // lookup response and events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid   <= 1'b0;
      rsp_match   <= 1'b0;
      rsp_live    <= 1'b0;
      event_pulse <= '0;
    end else begin
      rsp_valid   <= p1_valid_q && (p1_op_q == OP_LOOKUP);
      rsp_match   <= rsp_match_d;
      rsp_live    <= rsp_live_d;
      event_pulse <= clear ? '0 : event_d;
    end
  end

  always_ff @(posedge clk) begin
    rsp_hdr <= rsp_hdr_d;
  end

  // timeout scan, four lanes of one entry per cycle, so every entry is visited every 128 cycles
  logic [ScanTsW-1:0] alloc_ts;
  trk_scan_word_t alloc_scan;
  logic [BucketW-1:0] bucket_q;
  logic [OffsetW-1:0] scan_ptr_next;
  logic [ScanTsW-1:0] s1_now_q;
  logic [ScanTsW-1:0] timeout_span;

  // an offset the scan has not passed yet, or reads in this cycle, counts from this pass
  assign alloc_ts = (alloc_idx[OffsetW-1:0] >= scan_ptr) ? scan_now : scan_next;
  assign alloc_scan.stamp = alloc_ts;
  assign alloc_scan.bucket = bucket_q;
  assign scan_ptr_next = scan_ptr + 1'b1;

  // one bucket per half pass, and a link reset that restarts the pointer starts a new one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bucket_q <= '0;
    end else if (link_reset || (scan_ptr_next[OffsetW-1] != scan_ptr[OffsetW-1])) begin
      bucket_q <= bucket_q + 1'b1;
    end
  end

  // The test time base steps 64 units a pass, so the timeout waits one step more. Without it the
  // shortest test timeout could fall one pass after the allocation.
  assign timeout_span = {cfg_timeout, ScanLaneW'(0)} + (cfg_test_time ? ScanTsW'(TestTimeStep) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_ptr_q <= '0;
      s1_now_q <= '0;
    end else begin
      s1_ptr_q <= scan_ptr;
      s1_now_q <= scan_now;
    end
  end

  for (genvar l = 0; l < ScanLanes; l++) begin : g_lane
    trk_scan_word_t scan_rd;
    logic [IdxW-1:0] s1_idx;
    logic s1_alloc_hit_q;
    trk_state_e scan_state;
    logic scan_live;
    logic scan_expire;
    logic scan_owed;
    logic scan_ended;
    logic scan_lost;
    logic scan_side;
    logic scan_wants;
    logic scan_taken;
    logic [ScanTsW-1:0] scan_age;

    lbn_ram_1r1w #(
        .DEPTH(LaneEntries),
        .WIDTH($bits(trk_scan_word_t))
    ) u_scan_ram (
        .wr_clk (clk),
        .wr_en  (alloc_valid && (alloc_idx[IdxW-1-:ScanLaneW] == ScanLaneW'(l))),
        .wr_addr(alloc_idx[OffsetW-1:0]),
        .wr_data(alloc_scan),
        .wr_mask({$bits(trk_scan_word_t) {1'b1}}),
        .rd_clk (clk),
        .rd_en  (1'b1),
        .rd_addr(scan_ptr),
        .rd_data(scan_rd)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        s1_alloc_hit_q <= 1'b0;
      end else begin
        s1_alloc_hit_q <= alloc_valid && (alloc_idx == {ScanLaneW'(l), scan_ptr});
      end
    end

    always_comb begin
      s1_idx = {ScanLaneW'(l), s1_ptr_q};
      scan_state = state_q[s1_idx];
      scan_live = ((scan_state == TRK_QUEUED) || (scan_state == TRK_SENT)
          || (scan_state == TRK_PARTIAL) || (scan_state == TRK_CLOSING)) && !s1_alloc_hit_q;
      scan_ended = (scan_state == TRK_ENDED);
      scan_age = s1_now_q - scan_rd.stamp;
      scan_lost = doomed_q[s1_idx];
      // an age with the top bit set is a stamp of the next pass after the test bit was cleared
      scan_expire = scan_live && !scan_lost && !pending_q[s1_idx] && !scan_age[ScanTsW-1]
          && (scan_age >= timeout_span);
      scan_owed = pending_q[s1_idx] && !scan_lost;
      scan_side = scan_ended || (scan_lost && ((scan_state == TRK_EXPIRED)
          || (scan_state == TRK_QUARANTINE) || (scan_state == TRK_FREE)));
    end

    // The queued flag clears at the select, but the flags the operation settles change only at
    // its commit a cycle later, so the visit in that cycle wants nothing.
    assign scan_taken = p1_scan_op && (p1_idx_q == s1_idx);

    // the timeout is decided at the visit, and its operation always finds room in the queue
    assign scan_set_pending[l] = scan_expire && !clear;
    assign scan_wants = (scan_expire || scan_owed || scan_ended || scan_lost)
        && !queued_q[s1_idx] && !scan_taken && !clear;
    assign scan_op_want[l] = scan_wants && !scan_side;
    assign side_want[l] = scan_wants && scan_side;
    assign side_lanes[l] = side_want[l] && side_wr_ready;
    assign lane_push[l] = scan_op_want[l] || side_lanes[l];
    assign lane_lost[l] = scan_lost;
    assign lane_bucket[l] = scan_rd.bucket;
    assign lane_queue[l] = scan_lost ? lost_queue : scan_rd.bucket[AbortQueueW-1:0];
  end

  assign side_push = |side_lanes;
  assign side_wr.gen = gen_q;
  assign side_wr.lost = lane_lost & side_lanes;
  assign side_wr.lanes = side_lanes;
  assign side_wr.offset = (TrkIdxW - ScanLaneW)'(s1_ptr_q);

  // A sweep's abort joins the queue of the oldest bucket owed, behind the last word put in it,
  // or the queue of the last word when none is owed. The queue then stays in bucket order.
  assign lost_queue = abort_choice_valid_q ? abort_choice_q : abort_last_q[AbortQueueW-1:0];
  assign lost_bucket = abort_choice_valid_q ? abort_tail_q[abort_choice_q] : abort_last_q;

  // the lanes of one visit that share a queue share a bucket too
  always_comb begin
    for (int q = 0; q < AbortQueues; q++) begin
      abort_word[q] = '0;
      abort_word[q].op.gen = gen_q;
      abort_word[q].op.offset = (TrkIdxW - ScanLaneW)'(s1_ptr_q);
      abort_word[q].bucket = lost_bucket;
      for (int l = ScanLanes - 1; l >= 0; l--) begin
        if (scan_op_want[l] && (lane_queue[l] == AbortQueueW'(q))) begin
          abort_word[q].op.lanes[l] = 1'b1;
          abort_word[q].op.lost[l]  = lane_lost[l];
          if (!lane_lost[l]) begin
            abort_word[q].bucket = lane_bucket[l];
          end
        end
      end
      abort_form[q] = (abort_word[q].op.lanes != '0);
    end
  end

  // the words of a visit are pushed a cycle later, so no ram output runs into the choice
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_push_q <= '0;
      abort_tail_q <= '0;
      abort_last_q <= '0;
    end else begin
      abort_push_q <= abort_form;
      for (int q = AbortQueues - 1; q >= 0; q--) begin
        if (abort_form[q]) begin
          abort_tail_q[q] <= abort_word[q].bucket;
          abort_last_q <= abort_word[q].bucket;
        end
      end
    end
  end

  for (genvar q = 0; q < AbortQueues; q++) begin : g_push
    always_ff @(posedge clk) begin
      if (abort_form[q]) begin
        abort_wr_q[q] <= abort_word[q];
      end
    end
  end

endmodule
