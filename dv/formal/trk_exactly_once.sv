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
  // The decision queue holds at most one operation per entry, so a timeout finds at most the
  // other entries' operations ahead of it. It reaches the head in the next cycle, then needs a
  // pipeline cycle and three places of the abort queue.
  localparam int QueueWait = 1 + (Entries - 1);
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
  tlp_hdr_t rsp_hdr;
  logic cut;
  logic ca_valid;
  tlp_hdr_t ca_hdr;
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
      .rsp_hdr          (rsp_hdr),
      .end_valid        (end_valid),
      .null_valid       (null_valid),
      .cut              (cut),
      .ca_valid         (ca_valid),
      .ca_ready         (ca_ready),
      .ca_hdr           (ca_hdr),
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
    // The requester never reuses an original tag whose request is still open, which can happen
    // here when an abort waits at a closed port while its entry is reused eight times.
    if (alloc_valid) begin
      assume (free_count != '0);
      assume (!open_q[alloc_idx][inc_q[alloc_idx]+1'b1]);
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
    // the arbiter sees a request at least two cycles after its allocation
    if (grant_valid) begin
      assume (queued_q[grant_idx] && queued_old_q[grant_idx] && !expired[grant_idx]);
    end
    if (discard_valid) begin
      assume (queued_q[discard_idx] && expired[discard_idx]);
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
      end

      if (MATCH) begin
        // a completion is matched only to the open request of its entry and before its
        // timeout, so a late one is never delivered
        if (matched && (clear_recent_q == '0)) begin
          assert (open_q[rsp_idx][rsp_inc]);
          assert (rsp_inc == inc_q[rsp_idx]);
          assert (rsp_idx == req[74:72]);
          assert (!timed_q[rsp_idx]);
        end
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
    end
    if (UNREACHED && rst_n && !init_q && !down_edge) begin
      cover (repeated != '0);
      cover (freed_owing != '0);
    end
  end

endmodule
