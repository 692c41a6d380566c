  localparam logic [ApbAddrW-1:0] RingIngRingP = 16'h0080;
  localparam logic [ApbAddrW-1:0] RingIngRingNp = 16'h0084;
  localparam logic [ApbAddrW-1:0] RingIngRingCpl = 16'h0088;

  // local completions behind held writes
  localparam int RingHeldHeaderCredits = 2;
  localparam int RingHeldDataCredits = 32;
  localparam int RingHeldWrites = 4;
  localparam int RingHeldDelivered = 2;
  localparam int RingHeldCheck = 300;
  localparam int RingReachLimit = 5000;
  localparam int RingHoldMargin = 300;

  // smallest Cpl ring
  localparam int RingMinHdr = 193;
  localparam int RingMinSlots = 256;
  localparam int RingResetSlots = 704;
  localparam int RingRefusedHdr = 34;
  localparam int RingMinTimeout = 200;
  localparam int RingInitialNp = 32;
  // the ingress store has 128 header entries, so P and Cpl keep one each
  localparam int RingWideNpHdr = 126;
  localparam int RingWideNpSlots = 64;
  localparam int RingNarrowHdr = 1;
  localparam int RingNarrowSlots = 32;
  localparam int RingSettle = 1000;

  // NP credit accounting
  localparam int RingKindUr = 0;
  localparam int RingKindSilent = 1;
  localparam int RingKindAnswered = 2;
  localparam longint RingSilentPage = 64'h000d_ead5;
  localparam int RingOverReports = 5;
  localparam int RingStopMargin = 200;
  localparam int RingBacklogLimit = 50_000;
  localparam int RingPaceOpen = 8;

  // completion offers and header handshakes at every host of die A
  bit ring_watch = 0;
  lq_event_t ring_offers[NumHosts][$];
  lq_event_t ring_taken[NumHosts][$];
  bit ring_offer_open[NumHosts] = '{default: 1'b0};

  always @(posedge clk_core[0]) begin
    if (ring_watch) begin
      for (int h = 0; h < NumHosts; h++) begin
        if (host_egr_hdr_valid[0][h]) begin
          automatic tlp_hdr_t hdr = host_egr_hdr[0][h];
          automatic bit cpl = is_cpl(hdr);
          automatic lq_event_t item = '{$time, tlp_class_of(hdr), cpl ? int'(cpl_tag(hdr)) : -1,
                                        cpl ? cpl_status(hdr) : 3'd0,
                                        cpl ? cpl_byte_count(hdr) : 0};
          if (!ring_offer_open[h] && cpl) ring_offers[h].push_back(item);
          if (host_egr_hdr_ready[0][h]) ring_taken[h].push_back(item);
          ring_offer_open[h] = !host_egr_hdr_ready[0][h];
        end else begin
          ring_offer_open[h] = 0;
        end
      end
    end
  end

  function automatic time ring_offer_time(input int host, input lbn_tb_tlp request,
                                          input logic [2:0] status);
    foreach (ring_offers[host][i])
    if (ring_offers[host][i].tag == int'(req_tag(request.hdr)) &&
        ring_offers[host][i].status == status && ring_offers[host][i].at >= request.ingress_time)
      return ring_offers[host][i].at;
    return 0;
  endfunction

  function automatic int ring_taken_count(input int host, input lbn_tb_tlp request,
                                          input logic [2:0] status);
    int count = 0;
    foreach (ring_taken[host][i])
    if (ring_taken[host][i].cls == CLASS_CPL && ring_taken[host][i].tag == int'(req_tag(request.hdr))
        && ring_taken[host][i].status == status && ring_taken[host][i].at >= request.ingress_time)
      count++;
    return count;
  endfunction

  function automatic string ring_order_since(input int host, input time from,
                                             input lbn_tb_tlp request);
    string order = "";
    foreach (ring_taken[host][i]) begin
      if (ring_taken[host][i].at < from) continue;
      if (ring_taken[host][i].cls == CLASS_P) order = {order, "P "};
      if (ring_taken[host][i].cls == CLASS_CPL &&
          ring_taken[host][i].tag == int'(req_tag(request.hdr)))
        order = {order, $sformatf("C:%0d ", ring_taken[host][i].status)};
    end
    return order;
  endfunction

  // NP credits given to one host of die A and the Cpl header entries its requests hold
  bit ring_count_on = 0;
  int ring_host = 0;
  int ring_promised = 0;
  int ring_credits_given = 0;
  int ring_unmatched = 0;
  tlp_hdr_t ring_cpl_hdrs[$];
  time ring_cycle_at[$];
  int ring_cycle_promised[$];
  lbn_tb_tlp ring_tlps[$];
  lbn_tb_np ring_nps[$];
  int ring_kind[$];
  int ring_cpl_need[$];
  int ring_cpls[$];
  int ring_end_status[$];
  time ring_end_at[$];
  time ring_sent_at[$];
  int ring_pop_record[$];
  time ring_pop_at[$];

  always @(posedge clk_core[0]) begin
    if (ring_count_on) begin
      if (host_ing_cred_hdr_inc[0][ring_host][CLASS_NP]) begin
        ring_promised++;
        ring_credits_given++;
      end
      if (host_ing_hdr_valid[0][ring_host] && host_ing_hdr_ready[0][ring_host] &&
          tlp_class_of(host_ing_hdr[0][ring_host]) == CLASS_NP)
        ring_promised--;
      if (host_egr_hdr_valid[0][ring_host] && host_egr_hdr_ready[0][ring_host] &&
          is_cpl(host_egr_hdr[0][ring_host]))
        ring_cpl_hdrs.push_back(host_egr_hdr[0][ring_host]);
    end
  end

  // Recorded between edges, after the port models and the scoreboard have seen the edge.
  always @(negedge clk_core[0]) if (ring_count_on) ring_record();

  function automatic void ring_add(input lbn_tb_tlp tlp, input int kind);
    int count = 1;
    int slots;
    if (kind == RingKindAnswered)
      sb.ref_model.read_cpl_need(hdr_length_dw(tlp.hdr), int'(hdr_addr(tlp.hdr) >> 2) & 15, count,
                                 slots);
    ring_tlps.push_back(tlp);
    ring_nps.push_back(null);
    ring_kind.push_back(kind);
    ring_cpl_need.push_back(count);
    ring_cpls.push_back(0);
    ring_end_status.push_back(-1);
    ring_end_at.push_back(0);
    ring_sent_at.push_back(0);
  endfunction

  function automatic void ring_record();
    time now = $time;
    while (ring_cpl_hdrs.size() > 0) begin
      tlp_hdr_t hdr = ring_cpl_hdrs.pop_front();
      bit matched = 0;
      foreach (ring_tlps[i]) begin
        if (ring_end_at[i] != 0 || ring_tlps[i].ingress_time == 0 ||
            req_tag(ring_tlps[i].hdr) != cpl_tag(hdr))
          continue;
        matched = 1;
        ring_cpls[i]++;
        ring_pop_record.push_back(i);
        ring_pop_at.push_back(now);
        if (cpl_status(hdr) != CplStatusSc || ring_cpls[i] >= ring_cpl_need[i]) begin
          ring_end_at[i] = now;
          ring_end_status[i] = int'(cpl_status(hdr));
        end
        break;
      end
      if (!matched) begin
        ring_unmatched++;
        tb_error($sformatf("die A host %0d: completion for tag %0d matches no open request (%s)",
                           ring_host, cpl_tag(hdr), tlp_name(hdr)));
      end
    end
    foreach (ring_tlps[i]) begin
      if (ring_end_at[i] != 0 || ring_tlps[i].ingress_time == 0) continue;
      if (ring_nps[i] == null) ring_nps[i] = lq_np(0, ring_host, ring_tlps[i]);
      if (ring_sent_at[i] == 0 && ring_nps[i] != null && ring_nps[i].link_tag >= 0)
        ring_sent_at[i] = now;
    end
    ring_cycle_at.push_back(now);
    ring_cycle_promised.push_back(ring_promised);
  endfunction

  function automatic int ring_open_taken();
    int open = 0;
    foreach (ring_tlps[i]) if (ring_tlps[i].ingress_time != 0 && ring_end_at[i] == 0) open++;
    return open;
  endfunction

  // Counted from the ports once every request has ended. A request holds one header entry from
  // its credit until it is sent, then n entries less the completions taken at the port, and a
  // UR one entry until it is taken. A request that ends with a Completer Abort is counted only
  // up to its earliest timeout, because its abort counts again only from the egress take.
  task automatic ring_check_credits(input int ring_hdr, input time timeout_min, output int over,
                                    output int in_use_max);
    int pops[$];
    int next_pop = 0;
    over = 0;
    in_use_max = 0;
    foreach (ring_tlps[i]) pops.push_back(0);
    foreach (ring_cycle_at[c]) begin
      time now = ring_cycle_at[c];
      int in_use = ring_cycle_promised[c];
      while (next_pop < ring_pop_at.size() && ring_pop_at[next_pop] <= now) begin
        pops[ring_pop_record[next_pop]]++;
        next_pop++;
      end
      foreach (ring_tlps[i]) begin
        time taken = ring_tlps[i].ingress_time;
        bit sent = ring_sent_at[i] != 0 && ring_sent_at[i] <= now;
        if (taken == 0 || taken > now || (ring_end_at[i] != 0 && ring_end_at[i] <= now)) continue;
        if (ring_kind[i] == RingKindUr) in_use += 1;
        else if (ring_end_status[i] == int'(CplStatusSc) || now < taken + timeout_min)
          in_use += sent ? ring_cpl_need[i] - pops[i] : 1;
      end
      if (in_use > in_use_max) in_use_max = in_use;
      if (in_use > ring_hdr) begin
        over++;
        if (over <= RingOverReports)
          tb_error($sformatf(
                   "die A host %0d at %0t: %0d NP credits unused and requests holding %0d more Cpl header entries, %0d in the ring",
                   ring_host, now, ring_cycle_promised[c], in_use - ring_cycle_promised[c],
                   ring_hdr));
      end
    end
  endtask

  function automatic lbn_tb_tlp ring_read_at(input lbn_tb_host_ctl ctl, input int length_dw,
                                             input int page_offset);
    lbn_tb_tlp tlp = lq_plain(lqe_read(ctl, 4 * length_dw));
    tlp.hdr = set_addr(tlp.hdr, (hdr_addr(tlp.hdr) & ~64'hfff) | 64'(page_offset));
    return tlp;
  endfunction

  // a 4-byte read into the page that die B's controller never answers
  function automatic lbn_tb_tlp ring_silent_read(input lbn_tb_host_ctl ctl);
    lbn_tb_tlp tlp = lq_plain(lqe_read(ctl, 4));
    tlp.hdr = set_addr(tlp.hdr, 64'(RingSilentPage << 12) | 64'(4 * urand_range(0, 1023)));
    return tlp;
  endfunction

  function automatic lbn_tb_tlp ring_answered_read(input lbn_tb_host_ctl ctl);
    lbn_tb_tlp tlp = lq_plain(lq_read_blocks(ctl, int'(urand_range(1, 4))));
    if (longint'(hdr_addr(tlp.hdr) >> 12) == RingSilentPage)
      tlp.hdr = set_addr(tlp.hdr, hdr_addr(tlp.hdr) ^ 64'h10_0000);
    return tlp;
  endfunction

  // New ring partitions of die A's host take effect at the host-down exchange of a hot reset.
  task automatic ring_apply(input int host, input logic [ApbDataW-1:0] egress_cpl,
                            input bit wide_np);
    lbn_tb_host_ctl requester = get_host(0, host);
    logic [ApbDataW-1:0] value;
    reg_write(0, host_reg(host, LqEgrRingCpl), egress_cpl);
    if (wide_np) begin
      reg_write(0, host_reg(host, RingIngRingP), (RingNarrowSlots << 16) | RingNarrowHdr);
      reg_write(0, host_reg(host, RingIngRingCpl), (RingNarrowSlots << 16) | RingNarrowHdr);
      reg_write(0, host_reg(host, RingIngRingNp), (RingWideNpSlots << 16) | RingWideNpHdr);
    end
    reg_write(0, RegCommit, 1);
    wait_core(0, 300);
    sb.loss_allowed[0][host] = 1;
    sb.loss_allowed[1][host] = 1;
    requester.hot_reset = 1;
    requester.link_up = 0;
    wait_core(0, 2 * ReconfigHotResetCycles);
    requester.hot_reset = 0;
    requester.link_up = 1;
    repair_wait_tunnels(1 << host, "new ring partition");
    wait_core(0, 100);
    sb.allow_loss(0);
    sb.far_up(0, host);
    sb.far_up(1, host);
    reg_read(0, host_reg(host, LqEgrRingCpl), value);
    if (value != egress_cpl)
      tb_error($sformatf("die A host %0d: EGR_RING_CPL reads %08h, %08h written", host, value,
                         egress_cpl));
    if (int'(host_ing_cred_hdr_init[0][host][CLASS_NP]) != RingInitialNp)
      tb_error($sformatf("die A host %0d: initial NP header credit %0d, expected %0d", host,
                         host_ing_cred_hdr_init[0][host][CLASS_NP], RingInitialNp));
  endtask

  task automatic ring_refused(input int host, input logic [ApbDataW-1:0] data,
                              input string label);
    logic [ApbDataW-1:0] kept;
    logic [ApbDataW-1:0] seen;
    logic [ApbDataW-1:0] unused;
    bit err;
    reg_read(0, host_reg(host, LqEgrRingCpl), kept);
    reg_access(0, 1'b1, host_reg(host, LqEgrRingCpl), data, unused, err);
    reg_read(0, host_reg(host, LqEgrRingCpl), seen);
    $display("EGR_RING_CPL write of %08h (%s): pslverr %0d, reads %08h, %08h before", data, label,
             err, seen, kept);
    if (!err) tb_error($sformatf("EGR_RING_CPL write of %s (%08h) without pslverr", label, data));
    if (seen != kept)
      tb_error($sformatf("EGR_RING_CPL reads %08h after the refused %s, %08h before", seen, label,
                         kept));
  endtask

  // one read at a time, so the controller keeps every other NP credit it holds
  task automatic ring_read_one(input int host, input lbn_tb_tlp tlp, input string label,
                               inout int failed);
    lbn_tb_host_ctl requester = get_host(0, host);
    lbn_tb_np np;
    int length = hdr_length_dw(tlp.hdr);
    int offset = int'(hdr_addr(tlp.hdr) >> 2) & 15;
    int count;
    int slots;
    int cycles = 0;
    sb.ref_model.read_cpl_need(length, offset, count, slots);
    requester.send_queue.push_back(tlp);
    while (tlp.ingress_time == 0 && cycles < RingReachLimit) begin
      wait_core(0);
      cycles++;
    end
    np = lq_np(0, host, tlp);
    if (np == null) begin
      tb_error($sformatf("%s: read of %0d DW at DW offset %0d never taken", label, length, offset));
      failed++;
      return;
    end
    while (!np.done && $time < np.deadline + time'(RingHoldMargin) * CorePeriodPs) wait_core(0);
    if (verbose)
      $display("%0t %s: read of %0d DW at DW offset %0d, n %0d, S %0d, done %0d, %0d bytes owed",
               $time, label, length, offset, count, slots, np.done, np.remaining);
    if (!np.done || np.remaining > 0 || np.far_cpl_time == 0 || np.far_cpl_time > np.deadline) begin
      failed++;
      tb_error($sformatf(
               "%s: read of %0d DW at DW offset %0d (n %0d, S %0d) %s, %0d of %0d bytes owed, last CplD offered %0d cycles after the read, deadline %0d",
               label, length, offset, count, slots, np.done ? "ended" : "open", np.remaining,
               request_byte_count(tlp.hdr), lq_cycles(tlp.ingress_time, np.far_cpl_time),
               lq_cycles(tlp.ingress_time, np.deadline)));
    end
  endtask

  task automatic ring_read_round(input int host, input string label);
    lbn_tb_host_ctl requester = get_host(0, host);
    lbn_tb_tlp reads[$];
    int failed = 0;
    int short_dw = int'(urand_range(1, 16));
    reads.push_back(ring_read_at(requester, 32, 64 * int'(urand_range(0, 62))));
    reads.push_back(ring_read_at(requester, 32, 64 * int'(urand_range(0, 62))));
    for (int a = 1; a < 16; a++)
      reads.push_back(ring_read_at(requester, 16, 64 * int'(urand_range(0, 62)) + 4 * a));
    reads.push_back(ring_read_at(requester, 1024, 0));
    reads.push_back(ring_read_at(requester, 16, 64 * int'(urand_range(0, 63))));
    reads.push_back(ring_read_at(requester, 1, 4 * int'(urand_range(0, 1023))));
    reads.push_back(ring_read_at(requester, short_dw,
                                 64 * int'(urand_range(0, 63)) + 4 * int'(urand_range(0, 16 - short_dw))));
    for (int i = reads.size() - 1; i > 0; i--) begin
      int j = int'($urandom % (i + 1));
      lbn_tb_tlp swap = reads[i];
      reads[i] = reads[j];
      reads[j] = swap;
    end
    $display("%s: die A host %0d holds %0d NP credits before %0d reads", label, host,
             requester.ing_cred_hdr[CLASS_NP], reads.size());
    foreach (reads[i]) ring_read_one(host, reads[i], label, failed);
    $display("%s: %0d of %0d reads ended without all their data by the deadline, %0d NP credits held at the end",
             label, failed, reads.size(), requester.ing_cred_hdr[CLASS_NP]);
  endtask

  // A read of die A waits for its CplD behind two writes held for P credits at die A. A read
  // that die B never answers and a read across 4 KB must still be answered by the abort's
  // deadline.
  task automatic test_ring_local_behind_held();
    int host = int'($urandom % NumHosts);
    int units = int'(urand_range(11, 50));
    lbn_tb_host_ctl requester = get_host(0, host);
    lbn_tb_host_ctl completer = get_host(1, host);
    int held_bytes = (seed == 1) ? 4 : 4 * int'(urand_range(1, 16));
    int write_bytes[RingHeldWrites];
    lbn_tb_tlp held;
    lbn_tb_tlp timed;
    lbn_tb_tlp refused;
    lbn_tb_np held_np;
    int writes_base;
    int cpls_base;
    int held_cpls;
    int held_slots;
    int cycles = 0;
    time deadline;
    time returned;
    time abort_offered;
    time ur_offered;
    time held_offered;
    string order;
    longint bound = sb.ref_model.timeout_max_cycles(units, 1);
    foreach (write_bytes[i]) write_bytes[i] = (seed == 1) ? 32 : 4 * int'(urand_range(1, 64));
    requester.egr_cred_hdr_init[CLASS_P] = RingHeldHeaderCredits;
    requester.egr_cred_data_init[CLASS_P] = RingHeldDataCredits;
    requester.hold_class[CLASS_P] = 1;
    bring_up();
    lq_program(units, 1);
    ring_watch = 1;
    writes_base = sb.received_class[0][host][CLASS_P];
    $display("die A host %0d: CPL_TIMEOUT %0d on the test time base, bound %0d cycles, held read of %0d bytes, writes of %0d, %0d, %0d and %0d bytes",
             host, units, bound, held_bytes, write_bytes[0], write_bytes[1], write_bytes[2],
             write_bytes[3]);

    // Die B's controller queues its writes ahead of the read's answer and sends them together,
    // because at CPL_TIMEOUT 11 the answer must reach die A within 256 cycles of the read.
    completer.cpls_in_order = 1;
    completer.hold_requests = 1;
    foreach (write_bytes[i])
      completer.send_queue.push_back(lq_plain(make_request(completer, GEN_MWR32, write_bytes[i])));
    held = lq_plain(lqe_read(requester, held_bytes));
    sb.ref_model.read_cpl_need(hdr_length_dw(held.hdr), int'(hdr_addr(held.hdr) >> 2) & 15,
                               held_cpls, held_slots);
    requester.send_queue.push_back(held);
    lq_wait_far_queue(completer, RingHeldWrites + held_cpls, "held read");
    held_np = lq_np(0, host, held);
    completer.silent = 1;
    completer.hold_requests = 0;

    // two writes delivered, the rest and the answer wait for P credits at die A
    cpls_base = sb.received_class[0][host][CLASS_CPL];
    lq_wait_count(0, host, CLASS_P, writes_base + RingHeldDelivered, "writes");
    while ((completer.send_queue.size() > 0 || completer.port_pending > 0) &&
           cycles < RingReachLimit) begin
      wait_core(0);
      cycles++;
    end
    if (completer.send_queue.size() > 0 || completer.port_pending > 0)
      tb_error("die B's controller did not send its writes and answer");
    wait_core(0, RingHeldCheck);
    if (sb.received_class[0][host][CLASS_P] - writes_base != RingHeldDelivered)
      tb_error($sformatf("die A host %0d: %0d writes delivered with %0d P header credits", host,
                         sb.received_class[0][host][CLASS_P] - writes_base,
                         RingHeldHeaderCredits));
    if (sb.received_class[0][host][CLASS_CPL] != cpls_base)
      tb_error("a CplD without RO or IDO passed the writes held for P credits");
    if (held_np == null || held_np.done)
      tb_error("the held read was not outstanding while its answer waited behind the writes");

    // unanswered read and read across 4 KB
    timed = lq_plain(lqe_read(requester, 4));
    refused = lq_cross_read(requester);
    requester.send_queue.push_back(timed);
    requester.send_queue.push_back(refused);
    cycles = 0;
    while (refused.ingress_time == 0 && cycles < RingReachLimit) begin
      wait_core(0);
      cycles++;
    end
    if (timed.ingress_time == 0 || refused.ingress_time == 0) begin
      tb_error("the unanswered read or the read across 4 KB was never taken at die A");
      return;
    end
    deadline = timed.ingress_time + time'(bound) * CorePeriodPs;
    while ($time < deadline + time'(RingHoldMargin) * CorePeriodPs) wait_core(0);
    if (sb.received_class[0][host][CLASS_P] - writes_base != RingHeldDelivered)
      tb_error("the held writes did not stay held while P credits were held");
    returned = $time;
    requester.hold_class[CLASS_P] = 0;
    drain(50_000);

    abort_offered = ring_offer_time(host, timed, CplStatusCa);
    ur_offered = ring_offer_time(host, refused, CplStatusUr);
    held_offered = ring_offer_time(host, held, CplStatusSc);
    order = ring_order_since(host, returned, held);
    $display("die A host %0d: Completer Abort offered %0d cycles after its read, UR %0d, deadline %0d, held CplD %0d cycles after the P credits returned, order after the return %s",
             host, lq_cycles(timed.ingress_time, abort_offered),
             lq_cycles(timed.ingress_time, ur_offered), bound, lq_cycles(returned, held_offered),
             order);
    if (!requester.open_spans.between(deadline - time'(DeadlineIdleCycles) * CorePeriodPs,
                                      deadline))
      tb_error("die A's port was not idle with a Cpl header credit before the abort's deadline");
    if (abort_offered == 0 || abort_offered > deadline)
      tb_error($sformatf("Completer Abort offered %0d cycles after its read, by %0d expected with P credits held",
                         lq_cycles(timed.ingress_time, abort_offered), bound));
    if (ur_offered == 0 || ur_offered > deadline)
      tb_error($sformatf("UR offered %0d cycles after the unanswered read, by %0d expected with P credits held",
                         lq_cycles(timed.ingress_time, ur_offered), bound));
    if (held_offered == 0 || held_offered < returned)
      tb_error("the held CplD was not offered after the P credits returned");
    if (order.substr(0, 5) != "P P C:")
      tb_error($sformatf("after the P credits returned die A took %s, expected both writes and then the CplD",
                         order));
    if (ring_taken_count(host, timed, CplStatusCa) != 1)
      tb_error($sformatf("Completer Abort taken %0d times", ring_taken_count(host, timed, CplStatusCa)));
    if (ring_taken_count(host, refused, CplStatusUr) != 1)
      tb_error($sformatf("UR taken %0d times", ring_taken_count(host, refused, CplStatusUr)));
    if (held_np == null || !held_np.done || held_np.remaining > 0)
      tb_error("the held read did not end with all its data");
    if (ring_taken_count(host, held, CplStatusCa) + ring_taken_count(host, held, CplStatusUr) != 0)
      tb_error("the held read also got a local completion");
    if (sb.received_class[0][host][CLASS_P] - writes_base != RingHeldWrites)
      tb_error($sformatf("%0d of %0d writes delivered at die A",
                         sb.received_class[0][host][CLASS_P] - writes_base, RingHeldWrites));
    lqe_check_timeouts(host, 1);
    completer.silent = 0;
    completer.cpls_in_order = 0;
    ring_watch = 0;
  endtask

  // Reads of one, two and 64 completions at the smallest Cpl ring that the registers accept,
  // first with the reset ingress NP ring, then with an NP ring that gives later credits.
  task automatic test_ring_min_read();
    int host = int'($urandom % NumHosts);
    lbn_tb_host_ctl requester = get_host(0, host);
    lbn_tb_host_ctl completer = get_host(1, host);
    logic [ApbDataW-1:0] smallest = (RingMinSlots << 16) | RingMinHdr;
    completer.cpl_split_bytes = 64;
    bring_up();
    lq_program(RingMinTimeout, 1);

    ring_refused(host, (RingResetSlots << 16) | RingRefusedHdr, "HDR 34");
    ring_refused(host, (RingResetSlots << 16) | (RingMinHdr - 1), "HDR 192");
    ring_refused(host, ((RingMinSlots - 4) << 16) | RingMinHdr, "DATA 252");

    ring_apply(host, smallest, 0);
    wait_core(0, RingSettle);
    ring_read_round(host, "NP ring 32");

    ring_apply(host, smallest, 1);
    wait_core(0, RingSettle);
    ring_read_round(host, "NP ring 126");
    drain(50_000);
  endtask

  // Completion credits held while a mix of NPs fills the smallest Cpl ring. The NP credits the
  // adapter gives must never pass the ring's free entries.
  task automatic test_ring_np_credit();
    int host = int'($urandom % NumHosts);
    int units = int'(urand_range(11, 50));
    int ring_hdr = RingMinHdr + int'(urand_range(0, 7));
    int total = int'(urand_range(100, 200));
    int hold = int'(urand_range(3000, 5000));
    lbn_tb_host_ctl requester = get_host(0, host);
    lbn_tb_host_ctl completer = get_host(1, host);
    logic [ApbDataW-1:0] value;
    int made[3] = '{0, 0, 0};
    int ended[3][8];
    int open = 0;
    int ur_base;
    int abort_base;
    int over;
    int in_use_max;
    int cycles = 0;
    lbn_tb_tlp rest[$];
    int stop_at = hold - int'(sb.ref_model.timeout_max_cycles(units, 1)) - RingStopMargin;
    requester.egr_cred_hdr_init[CLASS_CPL] = int'(urand_range(1, 4));
    completer.cpl_split_bytes = 64;
    completer.unanswered_pages[RingSilentPage] = 1;
    bring_up();
    ring_apply(host, (RingResetSlots << 16) | ring_hdr, 0);
    lq_program(units, 1);
    $display("die A host %0d: EGR_RING_CPL.HDR %0d, %0d Cpl header credits, CPL_TIMEOUT %0d on the test time base, %0d NPs, requests paused after %0d cycles, credits returned after %0d",
             host, ring_hdr, requester.egr_cred_hdr_init[CLASS_CPL], units, total, stop_at, hold);

    ring_host = host;
    ring_promised = requester.ing_cred_hdr[CLASS_NP];
    ring_count_on = 1;
    requester.hold_class[CLASS_CPL] = 1;
    ur_base = sb.ur_count[0][host];
    abort_base = sb.timeout_aborts[0][host];
    repeat (total) begin
      int kind = int'($urandom % 3);
      lbn_tb_tlp tlp;
      if (kind == RingKindUr) tlp = lq_cross_read(requester);
      else if (kind == RingKindSilent) tlp = ring_silent_read(requester);
      else tlp = ring_answered_read(requester);
      made[kind]++;
      ring_add(tlp, kind);
      requester.send_queue.push_back(tlp);
    end

    // Requests stop early enough that every deadline passes while Cpl credits are held, and the
    // rest follow a few at a time once the backlog has gone. A request taken later would wait
    // behind a backlog, which the port takes with idle cycles between completions.
    wait_core(0, stop_at);
    requester.hold_requests = 1;
    wait_core(0, hold - stop_at);
    requester.hold_class[CLASS_CPL] = 0;
    while (ring_open_taken() > 0 && cycles < RingBacklogLimit) begin
      wait_core(0, 10);
      cycles += 10;
    end
    if (ring_open_taken() > 0)
      tb_error($sformatf("die A host %0d: %0d requests still open %0d cycles after the Cpl credits returned",
                         host, ring_open_taken(), cycles));
    while (requester.send_queue.size() > 0) rest.push_back(requester.send_queue.pop_front());
    requester.hold_requests = 0;
    while (rest.size() > 0) begin
      if (ring_open_taken() + requester.send_queue.size() + requester.port_pending < RingPaceOpen)
        requester.send_queue.push_back(rest.pop_front());
      else wait_core(0);
    end
    drain(150_000);
    wait_core(0, 10);
    ring_count_on = 0;

    ring_check_credits(ring_hdr, time'(sb.ref_model.timeout_min_cycles(units, 1)) * CorePeriodPs,
                       over, in_use_max);
    foreach (ended[k, s]) ended[k][s] = 0;
    foreach (ring_tlps[i]) begin
      if (ring_end_at[i] == 0) open++;
      else ended[ring_kind[i]][ring_end_status[i]]++;
    end
    $display("die A host %0d: %0d URs, %0d unanswered and %0d answered reads; %0d NP credits given after link-up, at most %0d Cpl header entries counted in use of %0d, %0d cycles over, %0d requests open",
             host, made[RingKindUr], made[RingKindSilent], made[RingKindAnswered],
             ring_credits_given, in_use_max, ring_hdr, over, open);
    $display("die A host %0d: answered reads ended with data %0d, with an abort %0d",
             host, ended[RingKindAnswered][CplStatusSc], ended[RingKindAnswered][CplStatusCa]);
    if (open > 0) tb_error($sformatf("die A host %0d: %0d requests never ended at the port", host, open));
    if (ended[RingKindUr][CplStatusUr] != made[RingKindUr] ||
        sb.ur_count[0][host] - ur_base != made[RingKindUr])
      tb_error($sformatf("die A host %0d: %0d of %0d reads across 4 KB ended with a UR", host,
                         ended[RingKindUr][CplStatusUr], made[RingKindUr]));
    if (ended[RingKindSilent][CplStatusCa] != made[RingKindSilent])
      tb_error($sformatf("die A host %0d: %0d of %0d unanswered reads ended with a Completer Abort",
                         host, ended[RingKindSilent][CplStatusCa], made[RingKindSilent]));
    if (ended[RingKindAnswered][CplStatusSc] + ended[RingKindAnswered][CplStatusCa] !=
        made[RingKindAnswered])
      tb_error($sformatf("die A host %0d: answered reads ended with a status other than SC or CA",
                         host));
    if (over > 0)
      tb_error($sformatf("die A host %0d: NP credits passed the free Cpl header entries in %0d cycles",
                         host, over));
    reg_read(0, host_reg(host, RegTimeoutCount), value);
    if (int'(value[15:0]) != sb.timeout_aborts[0][host] - abort_base ||
        int'(value[15:0]) < made[RingKindSilent])
      tb_error($sformatf("die A host %0d: TIMEOUT_COUNT reads %0d, %0d aborts seen for %0d unanswered reads",
                         host, value[15:0], sb.timeout_aborts[0][host] - abort_base,
                         made[RingKindSilent]));
    completer.unanswered_pages.delete();
  endtask

  task automatic run_ring_test(input string name, output bit found);
    found = 1'b1;
    // every failing read is reported and the test still runs to its end
    if (name.substr(0, 4) == "ring_") error_limit = 400;
    case (name)
      "ring_local_behind_held": fork test_ring_local_behind_held(); join
      "ring_min_read": fork test_ring_min_read(); join
      "ring_np_credit": fork test_ring_np_credit(); join
      default: found = 1'b0;
    endcase
  endtask
