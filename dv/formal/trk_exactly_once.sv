module trk_exactly_once
  import lbn_pkg::*;
  import lbn_trk_pkg::*;
#(
    parameter int TIMEOUT = 1,
    parameter bit ABORT = 1'b1,
    parameter bit MATCH = 1'b1,
    parameter bit WINDOW = 1'b1,
    parameter bit BOUND = 1'b1,
    parameter bit COVER = 1'b0,
    parameter bit UNREACHED = 1'b0,
    parameter bit INVARIANT = 1'b0,
    parameter bit TEST_TIME = 1'b0
) (
    input logic           clk,
    input logic           rst_n,
    input logic           link_reset,
    input logic           far_lost,
    input logic           local_down,
    input logic           test_time,
    input logic           alloc_valid,
    input logic           alloc_rid,
    input logic     [3:0] alloc_bytes,
    input logic           grant_valid,
    input logic     [2:0] grant_idx,
    input logic     [1:0] grant_hdr_low,
    input logic     [1:0] grant_slots_low,
    input logic           discard_valid,
    input logic     [2:0] discard_idx,
    input logic           lookup_valid,
    input tlp_hdr_t       lookup_raw,
    input logic           lookup_open,
    input logic           lookup_split,
    input logic           end_valid,
    input logic           null_valid,
    input logic           ca_ready,
    input logic           unres_take
);

  localparam int Entries = 8;
  localparam int IdxW = 3;
  localparam int IncW = 3;
  localparam int Incs = 1 << IncW;
  localparam int LaneEntries = Entries / ScanLanes;
  localparam int OffsetW = $clog2(LaneEntries);

  // Passes until a timeout is due: the time base steps one quarter unit a pass, or the test step
  // with the threshold raised by one test step in test mode.
  localparam int UnitSteps = 1 << (ScanTsW - TsW);
  localparam int NormalPasses = TIMEOUT * UnitSteps;
  localparam int TestPasses = (TIMEOUT * UnitSteps + 2 * TestTimeStep - 1) / TestTimeStep;
  localparam int NormalEarliest = NormalPasses * LaneEntries + 1;
  localparam int NormalLatest = NormalPasses * LaneEntries + LaneEntries;
  localparam int TestEarliest = TestPasses * LaneEntries + 1;
  localparam int TestLatest = TestPasses * LaneEntries + LaneEntries;
  // Every entry owes at most one scan operation, so a timeout finds at most the other entries'
  // operations ahead of it in the abort queues. Its word is pushed in the cycle after the visit and
  // can be chosen in the cycle after that, then needs a pipeline cycle and three places of the
  // abort queue.
  localparam int QueueWait = 2 + (Entries - 1);
  localparam int NormalEnd = NormalLatest + QueueWait + 1 + 3 + 1;
  localparam int TestEnd = TestLatest + QueueWait + 1 + 3 + 1;
  // A far-lost edge or link reset marks the entry in the next cycle. An operation queued before
  // the edge can end without an abort (a closing entry whose completion died with the edge), and
  // the sweep then visits the entry within one pass and queues its operation behind the others
  // once more.
  localparam int LostBound = 1 + QueueWait + 1 + LaneEntries + QueueWait + 1 + 3 + 1;
  // an abort owed after an open completion dies leaves within this many quiet cycles
  localparam int DeathBound = 6;
  localparam int AgeW = 6;

  // format bit 1, tag 9 and 8, length bits 1:0, status, requester ID bit 0, tag bits 2:0 and
  // lower address bits 1:0 of a completion header
  localparam tlp_hdr_t LookupFields = {32'd0, 32'h0001_0703, 32'h0000_E000, 32'h4088_0003};

  // scan position within each lane and time in quarter units, as the tracker drives them
  logic cfg_test_time;
  logic [OffsetW-1:0] scan_ptr_q;
  logic [ScanTsW-1:0] scan_now_q;
  logic [ScanTsW-1:0] scan_next;

  assign cfg_test_time = TEST_TIME && test_time;
  assign scan_next = scan_now_q + (cfg_test_time ? ScanTsW'(TestTimeStep) : ScanTsW'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_ptr_q <= '0;
      scan_now_q <= '0;
    end else if (link_reset) begin
      scan_ptr_q <= '0;
      scan_now_q <= '0;
    end else begin
      scan_ptr_q <= scan_ptr_q + 1'b1;
      if (scan_ptr_q == '1) begin
        scan_now_q <= scan_next;
      end
    end
  end

  // one host of the tracker at eight entries
  trk_alloc_t alloc;
  tlp_hdr_t lookup_hdr;
  logic [RingHdrW-1:0] grant_hdr;
  logic [RingSlotW:0] grant_slots;
  logic [IdxW-1:0] alloc_idx;
  logic [IdxW:0] free_count;
  logic [Entries-1:0] expired;
  logic rsp_valid;
  logic rsp_match;
  logic rsp_live;
  tlp_hdr_t rsp_hdr;
  logic cut;
  logic ca_valid;
  tlp_hdr_t ca_hdr;
  logic [IdxW-1:0] ca_entry;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RingHdrW-1:0] unres_hdr;
  logic [RingSlotW:0] unres_slots;
  logic sent_empty;
  logic expired_over;
  logic quarantined;
  trk_event_t events;
  /* verilator lint_on UNUSEDSIGNAL */

  // ghost state: open requests per entry and incarnation, the original tag carries both
  logic [Entries-1:0][Incs-1:0] open_q;
  logic [Entries-1:0][IncW-1:0] inc_q;
  logic [Entries-1:0][ByteCountW-1:0] rem_q;
  logic [Entries-1:0][AgeW-1:0] age_q;
  logic [Entries-1:0][AgeW-1:0] busy_q;
  logic [Entries-1:0][AgeW-1:0] bound_q;
  logic [Entries-1:0] answered_q;
  logic [Entries-1:0] timed_q;
  logic [Entries-1:0] queued_q;
  logic [Entries-1:0] queued_old_q;
  logic [Entries-1:0] test_q;
  logic test_time_q;
  logic far_lost_q;
  logic local_down_q;
  logic down_edge;
  logic lost_edge;
  logic busy;
  logic [1:0] clear_recent_q;
  logic [3:0] down_gap_q;
  logic [1:0] lookup_pipe_q;
  logic [1:0] open_pipe_q;
  logic gone_q;
  tlp_hdr_t [1:0] lookup_hdr_q;
  logic init_q = 1'b1;

  // fields the tracker does not decide on are tied to zero to keep the model small
  always_comb begin
    alloc = '0;
    alloc.orig_tag = TagW'({inc_q[alloc_idx] + 1'b1, alloc_idx});
    alloc.requester_id = 16'(alloc_rid);
    alloc.byte_count = ByteCountW'(alloc_bytes);
    alloc.with_data = 1'b1;
    lookup_hdr = lookup_raw & LookupFields;
    grant_hdr = RingHdrW'(grant_hdr_low);
    grant_slots = (RingSlotW + 1)'(grant_slots_low);
  end

  lbn_trk_host #(
      .ENTRIES(Entries)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .link_reset       (link_reset),
      .far_lost         (far_lost),
      .local_down       (local_down),
      .cfg_timeout      (TsW'(TIMEOUT)),
      .cfg_test_time    (cfg_test_time),
      .cfg_expired_limit(10'd0),
      .scan_ptr         (scan_ptr_q),
      .scan_now         (scan_now_q),
      .scan_next        (scan_next),
      .alloc_valid      (alloc_valid),
      .alloc            (alloc),
      .alloc_idx        (alloc_idx),
      .free_count       (free_count),
      .grant_valid      (grant_valid),
      .grant_idx        (grant_idx),
      .grant_hdr        (grant_hdr),
      .grant_slots      (grant_slots),
      .discard_valid    (discard_valid),
      .discard_idx      (discard_idx),
      .expired          (expired),
      .lookup_valid     (lookup_valid),
      .lookup_hdr       (lookup_hdr),
      .lookup_open      (lookup_open),
      .lookup_split     (lookup_split),
      .rsp_valid        (rsp_valid),
      .rsp_match        (rsp_match),
      .rsp_live         (rsp_live),
      .rsp_hdr          (rsp_hdr),
      .end_valid        (end_valid),
      .null_valid       (null_valid),
      .cut              (cut),
      .ca_valid         (ca_valid),
      .ca_ready         (ca_ready),
      .ca_hdr           (ca_hdr),
      .ca_idx           (ca_entry),
      .unres_hdr        (unres_hdr),
      .unres_slots      (unres_slots),
      .unres_take       (unres_take),
      .sent_empty       (sent_empty),
      .expired_over     (expired_over),
      .quarantined      (quarantined),
      .event_pulse      (events)
  );

  // deframer: at most one completion of the host open on the link
  logic dfr_open_q;

  // expired bits as the arbiter saw them
  logic [Entries-1:0] expired_q;
  logic [Entries-1:0] expired_qq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expired_q  <= '0;
      expired_qq <= '0;
    end else begin
      expired_q  <= expired;
      expired_qq <= expired_q;
    end
  end

  // environment: one reset, then the rules of the ingress, the arbiter and the deframer
  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb begin
    if (init_q) begin
      assume (!rst_n);
      assume (!alloc_valid && !grant_valid && !discard_valid && !lookup_valid);
      assume (!end_valid && !null_valid);
    end else begin
      assume (rst_n);
    end
    if (alloc_valid) begin
      assume (free_count != '0);
    end
    // The test bit changes only while no request is open, and not in the cycle of an allocation,
    // because the age of an open request would grow at the new rate.
    if (!init_q && (cfg_test_time != test_time_q)) begin
      assume (open_q == '0);
      assume (!alloc_valid);
    end
    // a host goes down again only after the aborts of its last clear have drained, since
    // the abort queue tells its entries apart by a one-bit generation
    if (down_edge) begin
      assume (down_gap_q == '0);
    end
    // The arbiter sees a request at least two cycles after its allocation, and the host applies
    // a grant two cycles after the arbiter decided it on a clear expired bit. A timeout decided
    // since then leaves the entry QUEUED with its timeout pending, not yet EXPIRED.
    if (grant_valid) begin
      assume (queued_q[grant_idx] && queued_old_q[grant_idx] && !expired_qq[grant_idx]);
      assume (!expired[grant_idx]
          || ((dut.state_q[grant_idx] == TRK_QUEUED) && dut.pending_q[grant_idx]));
    end
    // an entry popped by one decision is either granted or discarded
    if (discard_valid) begin
      assume (queued_q[discard_idx] && expired[discard_idx]);
      assume (!grant_valid || (grant_idx != discard_idx));
    end

    // A completion of the host starts only once the previous one has ended, possibly in the
    // same beat. Its end and a nullify marker come only while it is open, and a nullify is a
    // segment of its own, so it never shares a beat with a lookup or an end.
    if (lookup_valid) begin
      assume (!dfr_open_q || end_valid);
      assume (lookup_open || !lookup_split);
    end
    // The deframer looks a completion up only while its host is up at the prefix. The host goes
    // down in the cycle of a far-lost edge or link reset and comes back after a local-down edge.
    if (lookup_valid) begin
      assume (!gone_q && !lost_edge);
    end
    if (end_valid) begin
      assume (dfr_open_q);
    end
    if (null_valid) begin
      assume (dfr_open_q && !lookup_valid && !end_valid);
    end
    // the deframer reports nothing in the cycle of a link reset
    if (link_reset) begin
      assume (!lookup_valid && !end_valid && !null_valid);
    end
  end

  assign lost_edge = far_lost && !far_lost_q;
  assign down_edge = local_down && !local_down_q;

  // cycles in which the host's pipeline or its abort port is taken by other work
  assign busy = !ca_ready || lookup_valid || null_valid || dut.select_discard;

  // completion fields of the lookup answered now
  tlp_hdr_t req;
  /* verilator lint_off UNUSEDSIGNAL */
  tlp_dw0_t req_dw0;
  tlp_cpl_dw1_t req_dw1;
  tlp_cpl_dw2_t req_dw2;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LenW:0] req_len;
  logic [ByteCountW-1:0] req_room;
  logic [IdxW-1:0] rsp_idx;
  logic [IncW-1:0] rsp_inc;
  logic [IdxW-1:0] ca_idx;
  logic [IncW-1:0] ca_inc;
  logic rsp_last;
  logic matched;
  logic matched_whole;
  logic matched_open;

  always_comb begin
    req = lookup_hdr_q[1];
    req_dw0 = req[31:0];
    req_dw1 = req[63:32];
    req_dw2 = req[95:64];
    req_len = (req_dw0.length == '0) ? (LenW + 1)'(1024) : {1'b0, req_dw0.length};
    req_room = req_dw0.fmt[1] ? ({req_len, 2'b00} - ByteCountW'(req_dw2.lower_addr[1:0])) : '0;
    rsp_idx = rsp_hdr[74:72];
    rsp_inc = rsp_hdr[77:75];
    ca_idx = ca_hdr[74:72];
    ca_inc = ca_hdr[77:75];
    rsp_last = (req_dw1.status != CplStatusSc) || !req_dw0.fmt[1] || (req_room >= rem_q[rsp_idx]);
    matched = rsp_valid && rsp_match;
    matched_whole = matched && !open_pipe_q[1];
    matched_open = matched && open_pipe_q[1];
  end

  // Completions open on the link, as the requester sees them. The header is offered at the
  // match, and the completion counts only if its last beat is written, that is when the tracker
  // has not cut it by the cycle after its end. The deframer judges every beat by the host state
  // of the cycle in which it reports the beat to the tracker, so a far-lost edge or link reset
  // in any cycle after the lookup, up to and including that of the end, kills the completion.
  // A nullify or a cut kills it as well.
  typedef struct packed {
    logic            valid;
    logic            matched;
    logic            last;
    logic            dead;
    logic [IdxW-1:0] idx;
    logic [IncW-1:0] inc;
  } flight_t;

  flight_t cur_q;
  flight_t [1:0] fin_q;
  flight_t cur_next;
  flight_t [1:0] fin_next;
  logic [1:0] opened_q;
  logic delivered;
  logic died;
  flight_t died_cpl;

  always_comb begin
    cur_next = cur_q;
    fin_next = {fin_q[0], flight_t'('0)};
    died = 1'b0;
    died_cpl = '0;

    // The answer of a lookup opened two cycles ago belongs to the completion it opened, which
    // has ended in the last cycle if one ended then, or is still open unless it died.
    if (matched_open && opened_q[1]) begin
      if (fin_q[0].valid) begin
        fin_next[1].matched = 1'b1;
        fin_next[1].last = rsp_last;
        fin_next[1].idx = rsp_idx;
        fin_next[1].inc = rsp_inc;
      end else if (cur_q.valid) begin
        cur_next.matched = 1'b1;
        cur_next.last = rsp_last;
        cur_next.idx = rsp_idx;
        cur_next.inc = rsp_inc;
      end
    end

    // a cut in the cycle after an end belongs to the completion that ended
    if (cut) begin
      if (fin_q[0].valid) begin
        died = fin_next[1].matched && !fin_next[1].dead;
        died_cpl = fin_next[1];
        fin_next[1].dead = 1'b1;
      end else if (cur_q.valid) begin
        died = cur_next.matched && !cur_next.dead;
        died_cpl = cur_next;
        cur_next.dead = 1'b1;
      end
    end

    if (lost_edge || link_reset) begin
      if (cur_next.valid && cur_next.matched && !cur_next.dead) begin
        died = 1'b1;
        died_cpl = cur_next;
      end
      cur_next = '0;
    end
    if (end_valid) begin
      fin_next[0] = cur_next;
      cur_next = '0;
    end
    if (null_valid) begin
      if (cur_next.valid && cur_next.matched && !cur_next.dead) begin
        died = 1'b1;
        died_cpl = cur_next;
      end
      cur_next = '0;
    end
    if (lookup_valid && lookup_open) begin
      cur_next = '0;
      cur_next.valid = 1'b1;
    end

    delivered = fin_q[1].valid && fin_q[1].matched && !fin_q[1].dead;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || down_edge) begin
      cur_q <= '0;
      fin_q <= '0;
    end else begin
      cur_q <= cur_next;
      fin_q <= fin_next;
    end
    opened_q <= {opened_q[0], lookup_valid && lookup_open};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dfr_open_q <= 1'b0;
    end else if (link_reset) begin
      dfr_open_q <= 1'b0;
    end else if (lookup_valid) begin
      dfr_open_q <= lookup_open;
    end else if (end_valid || null_valid) begin
      dfr_open_q <= 1'b0;
    end
  end

  function automatic logic [AgeW-1:0] later(input logic [AgeW-1:0] age, input int cycles);
    return ((32'(age) + cycles) >= (1 << AgeW)) ? '1 : AgeW'(32'(age) + cycles);
  endfunction

  // an abort owed after an open completion dies, or after a sweep mark, moves the bound out
  logic [Entries-1:0][AgeW-1:0] bound_next;

  always_comb begin
    bound_next = bound_q;
    for (int i = 0; i < Entries; i++) begin
      if (died && (died_cpl.idx == IdxW'(i)) && (died_cpl.inc == inc_q[i])
          && (bound_next[i] < later(
              age_q[i], DeathBound
          ))) begin
        bound_next[i] = later(age_q[i], DeathBound);
      end
      if ((link_reset || lost_edge) && (bound_next[i] < later(age_q[i], LostBound))) begin
        bound_next[i] = later(age_q[i], LostBound);
      end
    end
  end

  // the scan decides a timeout in this cycle
  logic [Entries-1:0] times_out;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      times_out[i] = dut.scan_set_pending[i/LaneEntries]
          && (dut.s1_ptr_q == OffsetW'(i % LaneEntries));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= '0;
      inc_q <= '0;
      queued_q <= '0;
      queued_old_q <= '0;
      answered_q <= '0;
      timed_q <= '0;
      far_lost_q <= 1'b0;
      local_down_q <= 1'b0;
      lookup_pipe_q <= '0;
      open_pipe_q <= '0;
      gone_q <= 1'b0;
      test_time_q <= cfg_test_time;
      clear_recent_q <= '0;
      down_gap_q <= '0;
    end else begin
      down_gap_q <= down_edge ? 4'd8 : ((down_gap_q != '0) ? down_gap_q - 1'b1 : down_gap_q);
      far_lost_q <= far_lost;
      local_down_q <= local_down;
      test_time_q <= cfg_test_time;
      lookup_pipe_q <= {lookup_pipe_q[0], lookup_valid};
      open_pipe_q <= {open_pipe_q[0], lookup_open};
      gone_q <= (gone_q || lost_edge || link_reset) && !down_edge;
      lookup_hdr_q <= {lookup_hdr_q[0], lookup_hdr};
      queued_old_q <= queued_q;
      clear_recent_q <= {clear_recent_q[0], down_edge};

      for (int i = 0; i < Entries; i++) begin
        if (age_q[i] != '1) age_q[i] <= age_q[i] + 1'b1;
        if (busy && (busy_q[i] != '1)) busy_q[i] <= busy_q[i] + 1'b1;
        if (times_out[i]) timed_q[i] <= 1'b1;
      end

      // an abort, a whole last completion or the last beat of an open one ends its request
      if (ca_valid && ca_ready) open_q[ca_idx][ca_inc] <= 1'b0;
      if (matched_whole && rsp_last) open_q[rsp_idx][rsp_inc] <= 1'b0;
      if (matched && !rsp_last) rem_q[rsp_idx] <= rem_q[rsp_idx] - req_room;
      if (delivered && fin_q[1].last) open_q[fin_q[1].idx][fin_q[1].inc] <= 1'b0;

      // the header of a last completion answers the request until the completion dies
      if (matched_open && rsp_last && (fin_q[0].valid || cur_q.valid)) begin
        answered_q[rsp_idx] <= 1'b1;
      end
      if (died && (died_cpl.inc == inc_q[died_cpl.idx]) && died_cpl.last) begin
        answered_q[died_cpl.idx] <= 1'b0;
      end
      bound_q <= bound_next;

      if (grant_valid) queued_q[grant_idx] <= 1'b0;
      if (discard_valid) queued_q[discard_idx] <= 1'b0;
      if (link_reset || lost_edge) queued_q <= '0;

      if (alloc_valid) begin
        open_q[alloc_idx][inc_q[alloc_idx]+1'b1] <= 1'b1;
        inc_q[alloc_idx] <= inc_q[alloc_idx] + 1'b1;
        rem_q[alloc_idx] <= ByteCountW'(alloc_bytes);
        age_q[alloc_idx] <= AgeW'(1);
        busy_q[alloc_idx] <= '0;
        bound_q[alloc_idx] <= cfg_test_time ? AgeW'(TestEnd) : AgeW'(NormalEnd);
        test_q[alloc_idx] <= cfg_test_time;
        answered_q[alloc_idx] <= 1'b0;
        timed_q[alloc_idx] <= 1'b0;
        queued_q[alloc_idx] <= !link_reset && !lost_edge;
      end

      // a host that goes down forgets its requests
      if (down_edge) begin
        open_q   <= '0;
        queued_q <= '0;
      end
    end
  end

  logic [Entries-1:0] open_now;
  logic [Entries-1:0] waiting;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      open_now[i] = open_q[i][inc_q[i]];
      waiting[i] = ((dut.state_q[i] == TRK_QUEUED) || (dut.state_q[i] == TRK_SENT)
          || (dut.state_q[i] == TRK_PARTIAL) || (dut.state_q[i] == TRK_CLOSING))
          && !dut.pending_q[i] && !dut.doomed_q[i];
    end
  end

  // properties
  always_comb begin
    if (rst_n && !init_q && !down_edge) begin
      // at most one abort per request, never after its last completion
      if (ABORT && ca_valid && ca_ready) begin
        assert (open_q[ca_idx][ca_inc]);
        assert (ca_hdr[47:45] == CplStatusCa);
        assert (ca_entry == ca_idx);
      end

      // An entry is handed out again only once its abort has been taken, so an allocation never
      // takes the original tag of a request still open, even with a port that holds aborts back.
      if (ABORT && alloc_valid) begin
        assert (!open_q[alloc_idx][inc_q[alloc_idx]+1'b1]);
      end

      if (MATCH) begin
        // a completion is matched only to the open request of its entry and before its
        // timeout, so a late one is never delivered
        if (matched && (clear_recent_q == '0)) begin
          assert (open_q[rsp_idx][rsp_inc]);
          assert (rsp_inc == inc_q[rsp_idx]);
          assert (rsp_idx == req[74:72]);
          assert (!timed_q[rsp_idx]);
          // A whole last completion frees its entry at the lookup. An open last one keeps it
          // unless a loss left the open register dead, so that case is not judged here.
          if (!open_pipe_q[1] || !rsp_last) assert (rsp_live == (open_pipe_q[1] || !rsp_last));
        end
        assert (!rsp_live || matched);
        assert (rsp_valid == lookup_pipe_q[1]);

        // the last beat of an open completion ends a request that is still open
        if (delivered && fin_q[1].last && (clear_recent_q == '0)) begin
          assert (open_q[fin_q[1].idx][fin_q[1].inc]);
        end
      end

      for (int i = 0; i < Entries; i++) begin
        // the timeout is decided inside its window whatever the traffic
        if (WINDOW && times_out[i]) begin
          assert (open_now[i]);
          if (test_q[i]) begin
            assert ((age_q[i] >= AgeW'(TestEarliest)) && (age_q[i] <= AgeW'(TestLatest)));
          end else begin
            assert ((age_q[i] >= AgeW'(NormalEarliest)) && (age_q[i] <= AgeW'(NormalLatest)));
          end
        end
        if (WINDOW && waiting[i]) begin
          assert (age_q[i] <= (test_q[i] ? AgeW'(TestLatest) : AgeW'(NormalLatest)));
        end

        // every request ends within its bound, stretched by the cycles taken by other work
        if (BOUND && open_now[i] && !answered_q[i]) begin
          assert (32'(age_q[i]) <= 32'(bound_q[i]) + 32'(busy_q[i]));
        end
      end
    end
  end

  // Invariants for k-induction. They hold in every reachable state after reset and are needed
  // only to prove the other groups without a bound.
  localparam int CaDepth = 4;
  localparam logic [IdxW:0] AllFresh = (IdxW + 1)'(Entries);

  trk_static_t [Entries-1:0] static_word;
  trk_dyn_t [Entries-1:0] dyn_word;
  logic [Entries-1:0] live_open;
  logic [Entries-1:0] tag_ok;
  logic [Entries-1:0][ByteCountW-1:0] rem_now;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      // the count the answer of this cycle leaves
      rem_now[i] = (matched && !rsp_last && (rsp_idx == IdxW'(i))) ? rem_q[i] - req_room : rem_q[i];
      static_word[i] = trk_static_t'(dut.u_static_ram.g_array.mem[i]);
      dyn_word[i] = trk_dyn_t'(dut.u_dyn_ram.g_array.mem[i]);
      tag_ok[i] = (static_word[i].orig_tag == TagW'({inc_q[i], IdxW'(i)}));
      live_open[i] = (dut.state_q[i] == TRK_QUEUED) || (dut.state_q[i] == TRK_SENT)
          || (dut.state_q[i] == TRK_PARTIAL) || (dut.state_q[i] == TRK_CLOSING)
          || (dut.state_q[i] == TRK_LATE_OWED)
          || ((dut.state_q[i] == TRK_ENDING) && !dut.rec_cut_q);
    end
  end

  // abort queue: words of the current generation, their request and the ones owed now
  trk_ca_t [CaDepth-1:0] ca_word;
  logic [CaDepth-1:0] ca_held;
  logic [CaDepth-1:0] ca_current;
  logic [CaDepth-1:0][IdxW-1:0] ca_word_idx;
  logic [CaDepth-1:0][IncW-1:0] ca_word_inc;
  logic [Entries-1:0] ca_owed;

  always_comb begin
    ca_owed = '0;
    for (int o = 0; o < CaDepth; o++) begin
      ca_word[o] = trk_ca_t'(dut.u_ca_fifo.mem[2'(dut.u_ca_fifo.rd_ptr_q+2'(o))]);
      ca_held[o] = (32'(o) < 32'(dut.u_ca_fifo.count_q));
      ca_current[o] = ca_held[o] && (ca_word[o].gen == dut.gen_q);
      ca_word_idx[o] = ca_word[o].hdr[74:72];
      ca_word_inc[o] = ca_word[o].hdr[77:75];
      if (ca_current[o] && (ca_word_inc[o] == inc_q[ca_word_idx[o]])) begin
        ca_owed[ca_word_idx[o]] = 1'b1;
      end
    end
  end

  // discard queue
  localparam int DiscardDepth = 8;
  trk_discard_t [DiscardDepth-1:0] discard_word;
  logic [DiscardDepth-1:0] discard_held;
  logic [DiscardDepth-1:0] discard_current;

  always_comb begin
    for (int o = 0; o < DiscardDepth; o++) begin
      discard_word[o] = trk_discard_t'(dut.u_discard_fifo.mem[3'(dut.u_discard_fifo.rd_ptr_q
          + 3'(o))]);
      discard_held[o] = (32'(o) < 32'(dut.u_discard_fifo.count_q));
      discard_current[o] = discard_held[o] && (discard_word[o].gen == dut.gen_q);
    end
  end

  // return queue: indices freed while their abort was owed, pushed at the take
  localparam int ReturnDepth = 4;
  trk_return_t [ReturnDepth-1:0] return_word;
  logic [ReturnDepth-1:0] return_word_held;
  logic [ReturnDepth-1:0] return_word_current;
  logic [Entries-1:0][IdxW:0] return_held;
  logic [Entries-1:0] ca_for;

  always_comb begin
    return_held = '0;
    for (int o = 0; o < ReturnDepth; o++) begin
      return_word[o] = trk_return_t'(dut.u_return_fifo.mem[2'(dut.u_return_fifo.rd_ptr_q
          + 2'(o))]);
      return_word_held[o] = (32'(o) < 32'(dut.u_return_fifo.count_q));
      return_word_current[o] = return_word_held[o] && (return_word[o].gen == dut.gen_q);
      if (return_word_current[o]) begin
        return_held[IdxW'(return_word[o].idx)] = return_held[IdxW'(return_word[o].idx)] + 1'b1;
      end
    end
    ca_for = '0;
    for (int o = 0; o < CaDepth; o++) begin
      if (ca_current[o]) begin
        ca_for[ca_word_idx[o]] = 1'b1;
      end
    end
  end

  // scan queues: every owed operation is held exactly once, old generations drain in time
  logic [1:0][Entries-1:0][IdxW:0] op_held;
  logic [1:0] op_old_late;
  logic [1:0] op_empty;
  logic [1:0] op_mixed;
  logic [1:0] op_lost_early;

  for (genvar q = 0; q < 2; q++) begin : g_op_queue
    localparam int Depth = (q == 0) ? Entries : LaneEntries;
    localparam int PtrW = $clog2(Depth);

    trk_scan_op_t [1:0] head;
    trk_scan_op_t arrival;
    trk_scan_op_t [Depth-1:0] stored;
    logic [PtrW-1:0] rd_ptr;
    logic [PtrW:0] ram_count;
    logic [1:0] head_count;
    logic inflight;

    always_comb begin
      head = dut.g_queue[q].u_queue.head_q;
      arrival = dut.g_queue[q].u_queue.ram_rd_data;
      rd_ptr = dut.g_queue[q].u_queue.rd_ptr_q;
      ram_count = dut.g_queue[q].u_queue.ram_count_q;
      head_count = dut.g_queue[q].u_queue.head_count_q;
      inflight = dut.g_queue[q].u_queue.inflight_q;
      for (int m = 0; m < Depth; m++) begin
        stored[m] = dut.g_queue[q].u_queue.u_ram.g_array.mem[PtrW'(rd_ptr+PtrW'(m))];
      end
    end

    // words in queue order: the prefetch registers, the read in flight, then the ram
    localparam int Places = 3 + Depth;
    logic [Places-1:0] place_held;
    logic [Places-1:0] place_old;

    always_comb begin
      place_held = '0;
      place_old  = '0;
      for (int k = 0; k < 2; k++) begin
        place_held[k] = (32'(k) < 32'(head_count));
        place_old[k]  = head[k].gen != dut.gen_q;
      end
      place_held[2] = inflight;
      place_old[2]  = arrival.gen != dut.gen_q;
      for (int m = 0; m < Depth; m++) begin
        place_held[3+m] = (32'(m) < 32'(ram_count));
        place_old[3+m]  = stored[m].gen != dut.gen_q;
      end
      // words pushed since the last clear follow every older word
      op_mixed[q] = 1'b0;
      for (int a = 0; a < Places; a++) begin
        for (int b = a + 1; b < Places; b++) begin
          if (place_held[a] && !place_old[a] && place_held[b] && place_old[b]) begin
            op_mixed[q] = 1'b1;
          end
        end
      end
    end

    always_comb begin
      op_old_late[q] = 1'b0;
      op_empty[q] = 1'b0;
      // a sweep operation is queued only for an entry marked by the loss
      op_lost_early[q] = 1'b0;
      for (int l = 0; l < ScanLanes; l++) begin
        for (int k = 0; k < 2; k++) begin
          if ((32'(k) < 32'(head_count)) && (head[k].gen == dut.gen_q) && head[k].lanes[l]
              && !((k == 0) && dut.served_q[q][l]) && head[k].lost[l]
              && !dut.doomed_q[l*LaneEntries+int'(OffsetW'(head[k].offset))])
              begin
            op_lost_early[q] = 1'b1;
          end
        end
        if (inflight && (arrival.gen == dut.gen_q) && arrival.lanes[l] && arrival.lost[l]
            && !dut.doomed_q[l*LaneEntries+int'(OffsetW'(arrival.offset))]) begin
          op_lost_early[q] = 1'b1;
        end
        for (int m = 0; m < Depth; m++) begin
          if ((32'(m) < 32'(ram_count)) && (stored[m].gen == dut.gen_q) && stored[m].lanes[l]
              && stored[m].lost[l] && !dut.doomed_q[l*LaneEntries+int'(OffsetW'(stored[m].offset))])
              begin
            op_lost_early[q] = 1'b1;
          end
        end
      end
      // a word of the current generation always owes an operation
      for (int k = 0; k < 2; k++) begin
        if ((32'(k) < 32'(head_count)) && (head[k].gen == dut.gen_q)
            && ((head[k].lanes & ((k == 0) ? ~dut.served_q[q] : '1)) == '0)) begin
          op_empty[q] = 1'b1;
        end
      end
      if (inflight && (arrival.gen == dut.gen_q) && (arrival.lanes == '0)) begin
        op_empty[q] = 1'b1;
      end
      for (int m = 0; m < Depth; m++) begin
        if ((32'(m) < 32'(ram_count)) && (stored[m].gen == dut.gen_q) && (stored[m].lanes == '0))
            begin
          op_empty[q] = 1'b1;
        end
      end
      for (int i = 0; i < Entries; i++) begin
        op_held[q][i] = '0;
        for (int k = 0; k < 2; k++) begin
          if ((32'(k) < 32'(head_count)) && (head[k].gen == dut.gen_q)
              && head[k].lanes[i/LaneEntries]
              && (OffsetW'(head[k].offset) == OffsetW'(i % LaneEntries))
              && !((k == 0) && dut.served_q[q][i/LaneEntries])) begin
            op_held[q][i] = op_held[q][i] + 1'b1;
          end
        end
        if (inflight && (arrival.gen == dut.gen_q) && arrival.lanes[i/LaneEntries]
            && (OffsetW'(arrival.offset) == OffsetW'(i % LaneEntries))) begin
          op_held[q][i] = op_held[q][i] + 1'b1;
        end
        for (int m = 0; m < Depth; m++) begin
          if ((32'(m) < 32'(ram_count)) && (stored[m].gen == dut.gen_q)
              && stored[m].lanes[i/LaneEntries]
              && (OffsetW'(stored[m].offset) == OffsetW'(i % LaneEntries)))
              begin
            op_held[q][i] = op_held[q][i] + 1'b1;
          end
        end
      end
      // a word of the old generation at place n leaves within n + 1 cycles
      for (int k = 0; k < 2; k++) begin
        if ((32'(k) < 32'(head_count)) && (head[k].gen != dut.gen_q) && (32'(k) >= 32'(down_gap_q)))
            begin
          op_old_late[q] = 1'b1;
        end
      end
      if (inflight && (arrival.gen != dut.gen_q) && (32'(head_count) >= 32'(down_gap_q))) begin
        op_old_late[q] = 1'b1;
      end
      for (int m = 0; m < Depth; m++) begin
        if ((32'(m) < 32'(ram_count)) && (stored[m].gen != dut.gen_q)
            && ((32'(m) + 32'(head_count) + 32'(inflight)) >= 32'(down_gap_q))) begin
          op_old_late[q] = 1'b1;
        end
      end
    end

    always_comb begin
      if (INVARIANT && rst_n && !init_q) begin
        assert (ram_count <= (PtrW + 1)'(Depth));
        assert (head_count <= 2'd2);
        assert ((32'(head_count) + 32'(inflight)) <= 2);
        assert (dut.g_queue[q].u_queue.wr_ptr_q == PtrW'(rd_ptr + PtrW'(ram_count)));
        if (ram_count != '0) begin
          assert ((32'(head_count) + 32'(inflight)) == 2);
        end
        if (head_count == '0) begin
          assert (!inflight);
        end
        assert (!op_old_late[q]);
        assert (!op_empty[q]);
        assert (!op_mixed[q]);
        assert (!op_lost_early[q]);
        // lanes served so far belong to the word at the head
        if (dut.served_q[q] != '0) begin
          assert ((head_count != '0) && ((dut.served_q[q] & ~head[0].lanes) == '0));
        end
      end
    end
  end

  // scan stamps: passes counted since the allocation
  logic [Entries-1:0][ScanTsW-1:0] stamp;
  logic [Entries-1:0][ScanTsW-1:0] stamp_age;
  logic [Entries-1:0][ScanTsW-1:0] stamp_expected;
  logic [Entries-1:0] scan_waiting;

  for (genvar i = 0; i < Entries; i++) begin : g_stamp
    logic alloc_ptr;
    logic [AgeW-1:0] steps;

    assign stamp[i] = dut.g_lane[i/LaneEntries].u_scan_ram.g_array.mem[i%LaneEntries];

    always_comb begin
      alloc_ptr = scan_ptr_q[0] ^ age_q[i][0];
      steps = alloc_ptr ? ((age_q[i] + 1'b1) >> 1) : (age_q[i] >> 1);
      if (((i % LaneEntries) == 0) && alloc_ptr) begin
        steps = steps - 1'b1;
      end
      stamp_age[i] = scan_now_q - stamp[i];
      stamp_expected[i] = test_q[i] ? ScanTsW'(32'(steps) * TestTimeStep) : ScanTsW'(steps);
      scan_waiting[i] = ((dut.state_q[i] == TRK_QUEUED) || (dut.state_q[i] == TRK_SENT)
          || (dut.state_q[i] == TRK_PARTIAL) || (dut.state_q[i] == TRK_CLOSING))
          && !dut.pending_q[i] && !dut.doomed_q[i] && !timed_q[i];
    end
  end

  // free list: how often each index is held, against the entries that are free
  logic [Entries-1:0][IdxW:0] free_held;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      free_held[i] = (IdxW + 1)'(32'(i) >= 32'(dut.u_free_list.fresh_q));
      for (int k = 0; k < 2; k++) begin
        if ((32'(k) < 32'(dut.u_free_list.prefetch_count_q))
            && (dut.u_free_list.prefetch_q[k] == IdxW'(i))) begin
          free_held[i] = free_held[i] + 1'b1;
        end
      end
      if (dut.u_free_list.inflight_q && (dut.u_free_list.ram_rd_data == IdxW'(i))) begin
        free_held[i] = free_held[i] + 1'b1;
      end
      for (int m = 0; m < Entries; m++) begin
        if ((32'(m) < 32'(dut.u_free_list.ram_count_q))
            && (dut.u_free_list.u_ram.g_array.mem[IdxW'(dut.u_free_list.rd_ptr_q + IdxW'(m))]
            == IdxW'(i))) begin
          free_held[i] = free_held[i] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (INVARIANT && rst_n && !init_q) begin
      // free list
      assert ((dut.u_free_list.fresh_q >= (IdxW + 1)'(2)) && (dut.u_free_list.fresh_q <= AllFresh));
      assert (dut.u_free_list.prefetch_count_q <= 2'd2);
      assert (dut.u_free_list.ram_count_q <= AllFresh);
      assert ((32'(dut.u_free_list.prefetch_count_q) + 32'(dut.u_free_list.inflight_q)) <= 2);
      if ((dut.u_free_list.ram_count_q != '0) || (dut.u_free_list.fresh_q != AllFresh)) begin
        assert ((32'(dut.u_free_list.prefetch_count_q) + 32'(dut.u_free_list.inflight_q)) == 2);
      end
      assert (dut.u_free_list.wr_ptr_q
          == IdxW'(dut.u_free_list.rd_ptr_q + IdxW'(dut.u_free_list.ram_count_q)));
      if (dut.u_free_list.prefetch_count_q == '0) begin
        assert (!dut.u_free_list.inflight_q);
      end
      // a FREE entry is in the free list, waits for its abort's take, or waits in the return
      // queue
      for (int i = 0; i < Entries; i++) begin
        assert ((free_held[i] + (IdxW + 1)'(dut.push_deferred_q[i]) + return_held[i])
            == (IdxW + 1)'(dut.state_q[i] == TRK_FREE));
        if (dut.push_deferred_q[i]) begin
          assert (dut.abort_owed_q[i]);
        end
        assert (dut.abort_owed_q[i] == (ca_for[i] || (dut.take_q && (dut.take_idx_q == IdxW'(i)))));
      end

      // entry states
      for (int i = 0; i < Entries; i++) begin
        if (dut.state_q[i] == TRK_FREE) begin
          assert (!dut.pending_q[i] && !dut.doomed_q[i] && !dut.stale_q[i] && !dut.queued_q[i]);
        end else begin
          assert (tag_ok[i]);
        end
        if (dut.doomed_q[i] || dut.stale_q[i]) begin
          assert (gone_q);
        end
        if (queued_q[i]) begin
          assert (!dut.doomed_q[i]);
          assert ((dut.state_q[i] == TRK_QUEUED) || (dut.state_q[i] == TRK_EXPIRED));
        end
        if (live_open[i]) begin
          assert (open_now[i] && !ca_owed[i]);
        end
        if (timed_q[i] && ((dut.state_q[i] == TRK_QUEUED) || (dut.state_q[i] == TRK_SENT)
            || (dut.state_q[i] == TRK_PARTIAL))) begin
          assert (dut.pending_q[i]);
        end
        if ((dut.state_q[i] == TRK_QUEUED) || (dut.state_q[i] == TRK_SENT)) begin
          assert (static_word[i].byte_count == rem_now[i]);
        end
        if (dut.state_q[i] == TRK_PARTIAL) begin
          assert (dyn_word[i].remaining == rem_now[i]);
        end
      end

      // open completion register against the completion open on the link
      if (dut.rec_live_q) begin
        assert (dut.rec_valid_q);
      end
      if (dut.rec_valid_q) begin
        assert ((dut.state_q[dut.rec_idx_q] == TRK_PARTIAL)
            || (dut.state_q[dut.rec_idx_q] == TRK_CLOSING)
            || (dut.state_q[dut.rec_idx_q] == TRK_ENDING)
            || (dut.state_q[dut.rec_idx_q] == TRK_QUARANTINE));
      end
      if (dut.rec_valid_q && !dut.rec_live_q) begin
        assert (gone_q);
      end
      if (cur_q.valid) begin
        assert (!gone_q && dfr_open_q);
      end
      if (dut.rec_live_q && !dut.p1_end_q
          && !(dut.p1_valid_q && (dut.p1_op_q == OP_NULL) && (dut.p1_idx_q == dut.rec_idx_q))) begin
        assert (dfr_open_q);
      end
      for (int i = 0; i < Entries; i++) begin
        if ((dut.state_q[i] == TRK_CLOSING) || (dut.state_q[i] == TRK_ENDING)) begin
          assert (dut.rec_valid_q && (dut.rec_idx_q == IdxW'(i)));
        end
      end
      if (cur_q.valid && cur_q.matched && !cur_q.dead && cur_q.last) begin
        assert (dut.rec_valid_q && dut.rec_live_q && !dut.rec_cut_q);
        assert (dut.rec_idx_q == cur_q.idx);
        assert (cur_q.inc == inc_q[cur_q.idx]);
        assert ((dut.state_q[cur_q.idx] == TRK_CLOSING) || (dut.state_q[cur_q.idx] == TRK_ENDING));
      end

      // timeouts: stamps against ages, and the ages a timeout or an expired entry needs
      for (int i = 0; i < Entries; i++) begin
        if (scan_waiting[i]) begin
          assert (test_q[i] == test_time_q);
          assert (stamp_age[i] == stamp_expected[i]);
          assert (age_q[i] <= (test_q[i] ? AgeW'(TestLatest) : AgeW'(NormalLatest)));
        end
        if (dut.pending_q[i]) begin
          assert (age_q[i] > (test_q[i] ? AgeW'(TestEarliest) : AgeW'(NormalEarliest)));
        end
        if (dut.state_q[i] == TRK_EXPIRED) begin
          assert (age_q[i] > (test_q[i] ? AgeW'(TestEarliest + 1) : AgeW'(NormalEarliest + 1)));
        end
        if ((dut.state_q[i] != TRK_FREE) && (down_gap_q != '0)) begin
          assert ((32'(age_q[i]) + 32'(down_gap_q)) <= 8);
        end
      end

      // scan queues
      for (int i = 0; i < Entries; i++) begin
        assert ((op_held[0][i] + op_held[1][i]) == (IdxW + 1)'(dut.queued_q[i]));
        if (dut.queued_q[i] && (dut.state_q[i] == TRK_QUEUED) && !dut.doomed_q[i]) begin
          assert (dut.pending_q[i]);
        end
      end

      // an expired entry comes too late for a discard of the old generation
      if (discard_current != '0) begin
        assert (discard_held == discard_current);
      end

      // discard queue: expired entries the arbiter no longer holds, each once
      assert (dut.u_discard_fifo.count_q <= 4'(DiscardDepth));
      assert (dut.u_discard_fifo.wr_ptr_q
          == 3'(dut.u_discard_fifo.rd_ptr_q + 3'(dut.u_discard_fifo.count_q)));
      for (int o = 0; o < DiscardDepth; o++) begin
        if (discard_current[o]) begin
          assert (dut.state_q[IdxW'(discard_word[o].idx)] == TRK_EXPIRED);
          assert (!queued_q[IdxW'(discard_word[o].idx)]);
          assert (discard_word[o].idx < TrkIdxW'(Entries));
          for (int p = 0; p < o; p++) begin
            assert (!discard_current[p] || (discard_word[p].idx != discard_word[o].idx));
          end
        end
        if (discard_held[o] && !discard_current[o]) begin
          assert (32'(o) < 32'(down_gap_q));
        end
      end

      // return queue: room for every take, old generations drain before the next clear
      assert (dut.u_return_fifo.count_q <= 3'(ReturnDepth));
      assert ((32'(dut.u_return_fifo.count_q) + 32'(dut.take_q)) <= ReturnDepth);
      assert (dut.u_return_fifo.wr_ptr_q
          == 2'(dut.u_return_fifo.rd_ptr_q + 2'(dut.u_return_fifo.count_q)));
      for (int o = 0; o < ReturnDepth; o++) begin
        if (return_word_current[o]) begin
          assert (return_word[o].idx < TrkIdxW'(Entries));
        end
        if (return_word_held[o] && !return_word_current[o]) begin
          assert (32'(o) < 32'(down_gap_q));
        end
      end
      if (dut.take_q) begin
        assert (dut.abort_owed_q[dut.take_idx_q]);
      end

      // abort queue: one abort per open request, old generations drain before the next clear
      assert (down_gap_q <= 4'd8);
      assert (dut.u_ca_fifo.count_q <= 3'(CaDepth));
      assert (dut.u_ca_fifo.wr_ptr_q == 2'(dut.u_ca_fifo.rd_ptr_q + 2'(dut.u_ca_fifo.count_q)));
      for (int o = 0; o < CaDepth; o++) begin
        if (ca_current[o]) begin
          assert (ca_word[o].hdr[47:45] == CplStatusCa);
          assert (open_q[ca_word_idx[o]][ca_word_inc[o]]);
          assert (ca_word_inc[o] == inc_q[ca_word_idx[o]]);
          assert (ca_word[o].idx == TrkIdxW'(ca_word_idx[o]));
          for (int p = 0; p < o; p++) begin
            assert (!ca_current[p] || (ca_word_idx[p] != ca_word_idx[o])
                || (ca_word_inc[p] != ca_word_inc[o]));
          end
        end
        if (ca_held[o] && !ca_current[o]) begin
          assert ((32'(o) + CaDepth) < 32'(down_gap_q));
          if (o > 0) begin
            assert (!ca_current[o-1]);
          end
        end
      end
    end
  end

  // the paths the bounded checks must reach
  logic [1:0] timed_aborts_q;
  logic [1:0] null_aborts_q;
  logic [Entries-1:0] swept_q;
  logic [1:0] lost_pipe_q;
  logic [Entries-1:0] repeated;
  logic [Entries-1:0] freed_owing;

  // An operation queued again for a timeout whose operation was taken in the last cycle, and an
  // operation queued for an entry freed in the same cycle. Both must stay unreached.
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      repeated[i] = dut.lane_push[i/LaneEntries] && (dut.s1_ptr_q == OffsetW'(i % LaneEntries))
          && dut.pending_q[i] && !dut.doomed_q[i] && !times_out[i];
      freed_owing[i] = dut.free_push && (dut.p1_idx_q == IdxW'(i))
          && (dut.queued_q[i] || (dut.lane_push[i/LaneEntries]
          && (dut.s1_ptr_q == OffsetW'(i % LaneEntries))));
    end
  end

  always_ff @(posedge clk) begin
    lost_pipe_q <= {lost_pipe_q[0], lost_edge};
    if (!rst_n) begin
      timed_aborts_q <= '0;
      null_aborts_q <= '0;
      swept_q <= '0;
    end else begin
      if (lost_edge || link_reset) swept_q <= '1;
      if (alloc_valid) swept_q[alloc_idx] <= lost_edge || link_reset;
      if (ca_valid && ca_ready && timed_q[ca_idx] && (timed_aborts_q != '1)) begin
        timed_aborts_q <= timed_aborts_q + 1'b1;
      end
      if (null_valid && dut.rec_valid_q && (null_aborts_q != '1)) begin
        null_aborts_q <= null_aborts_q + 1'b1;
      end
    end
  end

  always_comb begin
    if (COVER && rst_n && !init_q && !down_edge) begin
      cover (timed_aborts_q == 2'd2);
      cover (cut && (timed_aborts_q != '0));
      cover (null_aborts_q == 2'd2);
      cover (delivered && fin_q[1].last);
      cover (died && died_cpl.last);
      cover (matched && dut.p1_dyn_fwd_q);
      cover (ca_valid && ca_ready && swept_q[ca_idx] && (ca_inc == inc_q[ca_idx])
          && !timed_q[ca_idx]);
      cover (delivered && fin_q[1].last && (lost_edge || lost_pipe_q[0]));
      cover (died && died_cpl.last && lost_edge);
      cover ((times_out & test_q) != '0);
      cover (grant_valid && (dut.state_q[grant_idx] == TRK_QUEUED) && dut.pending_q[grant_idx]);
    end
    if (UNREACHED && rst_n && !init_q && !down_edge) begin
      cover (repeated != '0);
      cover (freed_owing != '0);
    end
  end

endmodule
