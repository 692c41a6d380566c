  localparam logic [ApbAddrW-1:0] LqTestCtrl = 16'h0124;
  localparam logic [ApbAddrW-1:0] LqExpiredLimit = 16'h0120;
  localparam logic [ApbAddrW-1:0] LqEgrRingCpl = 16'h0094;

  localparam int LqHeldWrites = 6;
  localparam int LqHeldDelivered = 2;
  localparam int LqeReachLimit = 60_000;

  // tracker entry reuse
  localparam int LqReuseTimeout = 60;
  localparam int LqReuseFirst = 480;
  localparam int LqReuseSecond = 40;

  // flood of local completions
  localparam int LqFloodTimeout = 11;
  localparam int LqFloodWrites = 16;
  localparam int LqFloodCplCredits = 8;
  localparam int LqFloodAnswered = 8;
  localparam int LqFloodUr = 40;
  localparam int LqFloodTimeouts = 40;
  localparam int LqFloodCplHold = 9000;
  localparam int LqFloodReturnCycles = 1024;
  localparam int LqFloodLimit = 150_000;
  // the smallest Cpl ring the registers take, a full ingress store of NP credits (128) plus the
  // 65 headers a later NP credit leaves free
  localparam int LqSmallRingHdr = 193;
  localparam int LqCplRingSlots = 704;

  // abort parked behind a completion of its own request
  localparam int LqParkTimeout = 11;
  localparam int LqParkBytes = 128;
  localparam int LqParkOthers = 6;
  localparam int LqParkQuiet = 2000;
  localparam int LqParkHotReset = 0;
  localparam int LqParkLinkDown = 1;
  localparam int LqParkFarReset = 2;

  // Cpl ring driven to its header limit with URs behind held completions
  localparam int LqLimitRingMin = 193;
  localparam int LqLimitRingMax = 200;
  localparam int LqLimitReads = 40;
  localparam int LqLimitBlocksMin = 4;
  localparam int LqLimitBlocksMax = 8;
  localparam int LqLimitNpCredits = 32;
  localparam int LqLimitUrSpare = 8;
  localparam int LqLimitMixMin = 40;
  localparam int LqLimitMixMax = 60;
  localparam int LqLimitTimeoutMin = 11;
  localparam int LqLimitTimeoutMax = 50;
  localparam int LqLimitHoldMin = 3000;
  localparam int LqLimitHoldMax = 5000;
  // the arbiter keeps up to n + 1 headers free ahead of a read of n completions
  localparam int LqLimitSlack = LqLimitBlocksMax + 2;
  // cycles from a completion crossing the link to its lookup, with margin
  localparam int LqLimitLookupCycles = 64;

  // random mix on every host
  localparam int LqStormCycles = 200_000;
  localparam int LqStormTimeout = 11;

  bit lq_storm_running = 0;

  // A read with the host's own requester ID and neither RO nor IDO, so its completions must
  // stay behind earlier posted TLPs.
  function automatic lbn_tb_tlp lqe_read(input lbn_tb_host_ctl ctl, input int bytes);
    lbn_tb_tlp tlp = make_request(ctl, GEN_MRD32, bytes);
    tlp.hdr[63:48] = ctl.requester_id();
    tlp.hdr[39:32] = (bytes > 4) ? 8'hff : 8'h0f;
    tlp.hdr[18] = 1'b0;
    tlp.hdr[13] = 1'b0;
    return tlp;
  endfunction

  // a read answered by exactly count completions at the 64-byte completion boundary
  function automatic lbn_tb_tlp lq_read_blocks(input lbn_tb_host_ctl ctl, input int count);
    int offset = 4 * int'(urand_range(0, 15));
    int low = (count == 1) ? 4 : (count - 1) * 64 - offset + 4;
    int high = count * 64 - offset;
    int bytes = 4 * int'(urand_range(low / 4, high / 4));
    lbn_tb_tlp tlp = lqe_read(ctl, bytes);
    logic [63:0] addr = (hdr_addr(tlp.hdr) & ~64'hfff) | 64'(64 * urand_range(0, 63 - count)) |
        64'(offset);
    tlp.hdr = set_addr(tlp.hdr, addr);
    return tlp;
  endfunction

  // a read across a 4 KB boundary, dropped at the ingress with a UR
  function automatic lbn_tb_tlp lq_read_across(input lbn_tb_host_ctl ctl);
    lbn_tb_tlp tlp = lqe_read(ctl, 64);
    tlp.hdr = set_addr(tlp.hdr, hdr_addr(tlp.hdr) | 64'hff0);
    return tlp;
  endfunction

  // the open request of a read once it was taken at its port, null when it has ended
  function automatic lbn_tb_np lq_np(input int die, input int host, input lbn_tb_tlp tlp);
    int tag = int'(req_tag(tlp.hdr));
    if (tlp.ingress_time == 0 || !sb.np_by_tag[die][host].exists(tag)) return null;
    if (sb.np_by_tag[die][host][tag].req != tlp) return null;
    return sb.np_by_tag[die][host][tag];
  endfunction

  function automatic bit lq_ended(input int die, input int host, input lbn_tb_tlp tlp);
    return tlp.ingress_time != 0 && lq_np(die, host, tlp) == null;
  endfunction

  // first completion of a read of LqParkBytes at a 64-byte aligned address
  function automatic lbn_tb_tlp lq_first_cpl(input lbn_tb_host_ctl ctl, input lbn_tb_tlp req,
                                              input int link_tag);
    lbn_tb_tlp cpl = new();
    tlp_hdr_t hdr = '0;
    logic [63:0] addr = request_first_byte(req.hdr);
    hdr[31:29] = FmtData3Dw;
    hdr[28:24] = TypeCpl;
    hdr[22:20] = req.hdr[22:20];
    hdr[18] = req.hdr[18];
    hdr[13:12] = req.hdr[13:12];
    hdr[9:0] = 10'(LqParkBytes / 8);
    hdr[63:48] = ctl.requester_id();
    hdr[47:45] = CplStatusSc;
    hdr[43:32] = 12'(request_byte_count(req.hdr));
    hdr[95:80] = hdr_id(req.hdr);
    hdr[70:64] = addr[6:0];
    cpl.hdr = set_cpl_tag(hdr, 10'(link_tag));
    cpl.die = ctl.die;
    cpl.host = ctl.host;
    fill_payload(cpl, LqParkBytes / 8);
    return cpl;
  endfunction

  task automatic lq_program(input int units, input bit test_time);
    for (int d = 0; d < NumDies; d++) begin
      for (int h = 0; h < NumHosts; h++) reg_write(d, host_reg(h, RegCplTimeout), units);
      reg_write(d, LqTestCtrl, 32'(test_time));
      reg_write(d, LqExpiredLimit, 0);
      reg_write(d, RegCommit, 1);
    end
    wait_core(0, 200);
  endtask

  task automatic lq_wait_count(input int die, input int host, input int cls, input int target,
                               input string label);
    int cycles = 0;
    while (sb.received_class[die][host][cls] < target && cycles < LqeReachLimit) begin
      wait_core(0);
      cycles++;
    end
    if (sb.received_class[die][host][cls] < target)
      tb_error($sformatf("%s: %0d of %0d seen at die %s host %0d", label,
                         sb.received_class[die][host][cls], target, die_name(die), host));
  endtask

  // Die B's host writes to die A's host, which returns P credits for none of them, so all but
  // the first two wait.
  task automatic lq_hold_writes(input int host, input int count, output int base);
    lbn_tb_host_ctl sender = get_host(1, host);
    base = sb.received_class[0][host][CLASS_P];
    repeat (count) sender.send_queue.push_back(make_request(sender, GEN_MWR32, 32));
    lq_wait_count(0, host, CLASS_P, base + LqHeldDelivered, "writes before the held credits");
    wait_core(0, 500);
    if (sb.received_class[0][host][CLASS_P] - base != LqHeldDelivered)
      tb_error($sformatf("die A host %0d: %0d writes delivered with two P header credits, expected %0d",
                         host, sb.received_class[0][host][CLASS_P] - base, LqHeldDelivered));
  endtask

  task automatic lqe_check_timeouts(input int host, input int expected);
    logic [ApbDataW-1:0] value;
    reg_read(0, host_reg(host, RegTimeoutCount), value);
    if (int'(value[15:0]) != expected)
      tb_error($sformatf("die A host %0d: TIMEOUT_COUNT reads %0d, expected %0d", host,
                         value[15:0], expected));
  endtask

  // Far completions of earlier requests wait behind held writes while later requests on the
  // same tracker entries time out.
  task automatic test_lq_entry_reuse();
    int host = int'($urandom % NumHosts);
    lbn_tb_host_ctl requester = get_host(0, host);
    lbn_tb_host_ctl completer = get_host(1, host);
    lbn_tb_tlp first[$];
    lbn_tb_tlp second[$];
    lbn_tb_np first_np[$];
    lbn_tb_np second_np[$];
    bit first_entry[int];
    int writes;
    int reads;
    int cpls;
    int reused = 0;
    int ended = 0;
    int cycles = 0;
    time last_deadline = 0;
    requester.egr_cred_hdr_init[CLASS_P] = 2;
    requester.hold_class[CLASS_P] = 1;
    bring_up();
    cpl_ring_tracker_rings(1 << host, LqReuseFirst + LqReuseSecond - TrkEntries);
    lq_program(LqReuseTimeout, 0);
    lq_hold_writes(host, LqHeldWrites, writes);

    // first reads outstanding together, so each holds its own entry
    completer.hold_completions = 1;
    reads = sb.received_class[1][host][CLASS_NP];
    cpls = sb.received_class[0][host][CLASS_CPL];
    repeat (LqReuseFirst) begin
      first.push_back(lqe_read(requester, 4));
      requester.send_queue.push_back(first[$]);
    end
    lq_wait_count(1, host, CLASS_NP, reads + LqReuseFirst, "first reads");
    foreach (first[i]) begin
      lbn_tb_np np = lq_np(0, host, first[i]);
      if (np == null || np.link_tag < 0) begin
        tb_error($sformatf("first read %0d (uid %0d) not outstanding", i, first[i].uid));
        continue;
      end
      first_np.push_back(np);
      first_entry[np.link_tag] = 1;
    end
    $display("die A host %0d: %0d first reads outstanding on %0d entries", host, first_np.size(),
             first_entry.num());

    // their completions cross and wait behind the writes
    completer.hold_completions = 0;
    forever begin
      int open = 0;
      foreach (first_np[i]) if (!first_np[i].link_closed) open++;
      if (open == 0 || cycles >= LqeReachLimit) break;
      wait_core(0, 10);
      cycles += 10;
    end
    wait_core(0, 1000);
    if (sb.received_class[0][host][CLASS_CPL] != cpls)
      tb_error($sformatf("die A host %0d: %0d completions without RO or IDO passed the held writes",
                         host, sb.received_class[0][host][CLASS_CPL] - cpls));

    // second reads to a silent far controller take freed entries
    completer.silent = 1;
    reads = sb.received_class[1][host][CLASS_NP];
    repeat (LqReuseSecond) begin
      second.push_back(lqe_read(requester, 4));
      requester.send_queue.push_back(second[$]);
    end
    lq_wait_count(1, host, CLASS_NP, reads + LqReuseSecond, "second reads");
    foreach (second[i]) begin
      lbn_tb_np np = lq_np(0, host, second[i]);
      if (np == null || np.link_tag < 0) begin
        tb_error($sformatf("second read %0d (uid %0d) not outstanding", i, second[i].uid));
        continue;
      end
      second_np.push_back(np);
      if (first_entry.exists(np.link_tag)) reused++;
      if (np.deadline > last_deadline) last_deadline = np.deadline;
    end
    $display("die A host %0d: %0d of %0d second reads on an entry whose earlier completion waits",
             host, reused, second_np.size());
    if (reused == 0)
      tb_error("no second read took the entry of a first read, the stimulus missed");

    // every abort by its deadline, the first completions still held
    while ($time < last_deadline + time'(64) * CorePeriodPs) wait_core(0);
    foreach (second_np[i]) if (second_np[i].done) ended++;
    $display("die A host %0d: %0d of %0d second reads ended by their deadlines, %0d writes and %0d completions delivered",
             host, ended, LqReuseSecond, sb.received_class[0][host][CLASS_P] - writes,
             sb.received_class[0][host][CLASS_CPL] - cpls);
    if (!requester.open_spans.between(last_deadline - time'(DeadlineIdleCycles) * CorePeriodPs,
                                      last_deadline))
      tb_error("die A host was not idle with a Cpl credit before the last deadline");
    if (ended != LqReuseSecond)
      tb_error($sformatf("die A host %0d: %0d of %0d Completer Aborts offered by the deadline while earlier completions on their entries wait behind posted writes",
                         host, ended, LqReuseSecond));
    if (sb.received_class[0][host][CLASS_P] - writes != LqHeldDelivered)
      tb_error("the held writes did not stay held");

    requester.hold_class[CLASS_P] = 0;
    drain(100_000);
    foreach (first_np[i])
      if (!first_np[i].done) tb_error($sformatf("first read %0d never completed", i));
    if (sb.received_class[0][host][CLASS_P] - writes != LqHeldWrites)
      tb_error($sformatf("%0d of %0d writes delivered", sb.received_class[0][host][CLASS_P] - writes,
                         LqHeldWrites));
    lqe_check_timeouts(host, LqReuseSecond);
  endtask

  // The Cpl ring of die A's host is set to a small header count, which takes effect at the
  // host-down exchange of a hot reset.
  task automatic lq_small_ring(input int host, input int hdr = LqSmallRingHdr);
    lbn_tb_host_ctl requester = get_host(0, host);
    logic [ApbDataW-1:0] value;
    reg_write(0, host_reg(host, LqEgrRingCpl), (LqCplRingSlots << 16) | hdr);
    reg_write(0, RegCommit, 1);
    wait_core(0, 300);
    sb.loss_allowed[0][host] = 1;
    sb.loss_allowed[1][host] = 1;
    requester.hot_reset = 1;
    requester.link_up = 0;
    wait_core(0, 2 * ReconfigHotResetCycles);
    requester.hot_reset = 0;
    requester.link_up = 1;
    repair_wait_tunnels(1 << host, "small Cpl ring");
    wait_core(0, 100);
    sb.allow_loss(0);
    sb.far_up(0, host);
    sb.far_up(1, host);
    reg_read(0, host_reg(host, LqEgrRingCpl), value);
    if (value != ((LqCplRingSlots << 16) | hdr))
      tb_error($sformatf("EGR_RING_CPL reads %08h after the write", value));
  endtask

  // an 8 DW read that crosses a 4 KB boundary, dropped at the ingress with a UR
  function automatic lbn_tb_tlp lq_read_across_short(input lbn_tb_host_ctl ctl);
    lbn_tb_tlp tlp = lqe_read(ctl, 32);
    tlp.hdr = set_addr(tlp.hdr, (hdr_addr(tlp.hdr) & ~64'hfff) |
                       64'(12'hfe4 + 4 * urand_range(0, 6)));
    return tlp;
  endfunction

  // a 4-byte read to a page that the far completer never answers
  function automatic lbn_tb_tlp lq_read_quiet(input lbn_tb_host_ctl ctl, input longint page);
    lbn_tb_tlp tlp = lqe_read(ctl, 4);
    tlp.hdr = set_addr(tlp.hdr, (64'(page) << 12) | 64'(64 * urand_range(0, 63)) |
                       64'(4 * urand_range(0, 15)));
    return tlp;
  endfunction

  // Completions a request can still bring into the Cpl ring of its requester, never more than
  // the ring holds for it. One that may have timed out counts none, because its abort is
  // counted only once the egress takes it, unless its completions crossed the link well before
  // its timeout and wait in the ring.
  function automatic int lq_owed(input int host, input lbn_tb_tlp tlp, input bit ur,
                                 input time crossed, input time timeout_min);
    lbn_tb_np np = lq_np(0, host, tlp);
    if (tlp.ingress_time == 0) return 0;
    if (np == null) return 0;
    if (ur) return 1;
    if (np.link_tag < 0) return sb.timed_out(np) ? 0 : 1;
    if (np.remaining <= 0) return 0;
    if (sb.timed_out(np) && !(crossed != 0 && crossed + time'(LqLimitLookupCycles) * CorePeriodPs <
                                                np.req.ingress_time + timeout_min))
      return 0;
    return int'(((np.next_byte + 64'(np.remaining) - 1) >> 6) - (np.next_byte >> 6)) + 1;
  endfunction

  // Every NP header credit given to die A's host, used or not, holds a Cpl ring entry until
  // the last completion of its request leaves the port. Die A's host keeps its few Cpl credits
  // while answered reads of several completions, then URs and reads that time out, take every
  // credit it gets.
  task automatic test_lq_ring_limit();
    int host = int'($urandom % NumHosts);
    lbn_tb_host_ctl requester = get_host(0, host);
    lbn_tb_host_ctl completer = get_host(1, host);
    int ring_hdr = int'(urand_range(LqLimitRingMin, LqLimitRingMax));
    int cpl_credits = int'(urand_range(1, 4));
    int timeout = int'(urand_range(LqLimitTimeoutMin, LqLimitTimeoutMax));
    int hold = int'(urand_range(LqLimitHoldMin, LqLimitHoldMax));
    int mix = int'(urand_range(LqLimitMixMin, LqLimitMixMax));
    time timeout_min;
    longint quiet_page;
    lbn_tb_tlp requests[$];
    bit is_ur[$];
    bit is_quiet[$];
    time crossed[$];
    int urs = 0;
    int quiet = 0;
    int ur_base;
    int timeout_base;
    int peak = 0;
    time peak_time = 0;
    int over = 0;
    bit watching = 1;
    int open;

    requester.egr_cred_hdr_init[CLASS_CPL] = cpl_credits;
    bring_up();
    lq_small_ring(host, ring_hdr);
    lq_program(timeout, 1);
    timeout_min = time'(sb.ref_model.timeout_min_cycles(timeout, 1)) * CorePeriodPs;

    // one page stays unanswered
    quiet_page = longint'(hdr_addr(make_request(requester, GEN_MRD32, 4).hdr) >> 12);
    completer.unanswered_pages[quiet_page] = 1;

    // answered reads first, then URs beyond the credits the ring can give, then a mix
    repeat (LqLimitReads) begin
      lbn_tb_tlp tlp;
      do tlp = lq_read_blocks(requester, int'(urand_range(LqLimitBlocksMin, LqLimitBlocksMax)));
      while (longint'(hdr_addr(tlp.hdr) >> 12) == quiet_page);
      requests.push_back(tlp);
      is_ur.push_back(0);
      is_quiet.push_back(0);
    end
    repeat (ring_hdr - LqLimitNpCredits + LqLimitUrSpare) begin
      requests.push_back(lq_read_across_short(requester));
      is_ur.push_back(1);
      is_quiet.push_back(0);
    end
    repeat (mix) begin
      bit ur = urand_range(0, 1) == 1;
      requests.push_back(ur ? lq_read_across_short(requester) : lq_read_quiet(requester, quiet_page));
      is_ur.push_back(ur);
      is_quiet.push_back(!ur);
    end
    foreach (requests[i]) begin
      crossed.push_back(0);
      if (is_ur[i]) urs++;
      if (is_quiet[i]) quiet++;
    end
    $display("die A host %0d: Cpl ring of %0d headers, %0d Cpl credits held, timeout %0d test units, %0d reads answered, %0d URs, %0d unanswered, credits back after %0d cycles",
             host, ring_hdr, cpl_credits, timeout, LqLimitReads, urs, quiet, hold);

    ur_base = sb.ur_count[0][host];
    timeout_base = sb.timeout_aborts[0][host];
    requester.hold_class[CLASS_CPL] = 1;
    foreach (requests[i]) requester.send_queue.push_back(requests[i]);

    // entries held for die A's host, from its credits and its open requests
    fork
      while (watching) begin
        int held = requester.ing_cred_hdr[CLASS_NP];
        foreach (requests[i]) begin
          lbn_tb_np np = lq_np(0, host, requests[i]);
          if (np != null && np.link_closed && crossed[i] == 0) crossed[i] = $time;
          held += lq_owed(host, requests[i], is_ur[i], crossed[i], timeout_min);
        end
        if (held > peak) begin
          peak = held;
          peak_time = $time;
        end
        if (held > ring_hdr && over++ == 0)
          tb_error($sformatf("die A host %0d: %0d Cpl ring entries promised or in use, the ring holds %0d",
                             host, held, ring_hdr));
        wait_core(0);
      end
    join_none

    wait_core(0, hold);
    requester.hold_class[CLASS_CPL] = 0;
    drain(100_000);
    watching = 0;
    wait_core(0, 2);

    open = 0;
    foreach (requests[i]) if (!lq_ended(0, host, requests[i])) open++;
    $display("die A host %0d: at most %0d of %0d Cpl ring entries held (at %0t), %0d cycles over, %0d requests open, %0d URs, %0d timeouts",
             host, peak, ring_hdr, peak_time, over, open, sb.ur_count[0][host] - ur_base,
             sb.timeout_aborts[0][host] - timeout_base);
    if (peak < ring_hdr - LqLimitSlack)
      tb_error($sformatf("die A host %0d: at most %0d of %0d Cpl ring entries held, the ring was not driven to its limit",
                         host, peak, ring_hdr));
    if (open > 0)
      tb_error($sformatf("die A host %0d: %0d of %0d requests never completed", host, open,
                         requests.size()));
    if (sb.ur_count[0][host] - ur_base != urs)
      tb_error($sformatf("die A host %0d: %0d URs, expected %0d", host,
                         sb.ur_count[0][host] - ur_base, urs));
    if (sb.timeout_aborts[0][host] - timeout_base < quiet)
      tb_error($sformatf("die A host %0d: %0d timeouts, at least %0d reads were never answered",
                         host, sb.timeout_aborts[0][host] - timeout_base, quiet));
    lqe_check_timeouts(host, sb.timeout_aborts[0][host] - timeout_base);
  endtask

  // URs and timeouts at once while Cpl and P credits are held
  task automatic test_lq_flood(input bit small_ring);
    int host = int'($urandom % NumHosts);
    lbn_tb_host_ctl requester = get_host(0, host);
    lbn_tb_host_ctl completer = get_host(1, host);
    lbn_tb_tlp answered[$];
    lbn_tb_tlp flood[$];
    lbn_tb_tlp overdue[$];
    int writes;
    int reads;
    int ur_base;
    int urs = LqFloodUr;
    int timeouts = LqFloodTimeouts;
    int open;
    int late = 0;
    int cycles = 0;
    time returned;
    requester.egr_cred_hdr_init[CLASS_P] = 2;
    requester.hold_class[CLASS_P] = 1;
    requester.egr_cred_hdr_init[CLASS_CPL] = LqFloodCplCredits;
    bring_up();
    if (small_ring) lq_small_ring(host);
    lq_program(LqFloodTimeout, 0);
    lq_hold_writes(host, LqFloodWrites, writes);

    // answered reads of one completion each, their completions wait behind the writes
    reads = sb.received_class[1][host][CLASS_NP];
    repeat (LqFloodAnswered) begin
      answered.push_back(lq_read_blocks(requester, 1));
      requester.send_queue.push_back(answered[$]);
    end
    lq_wait_count(1, host, CLASS_NP, reads + LqFloodAnswered, "answered reads");
    wait_core(0, 1000);

    // the flood, with Cpl credit returns held
    requester.hold_class[CLASS_CPL] = 1;
    completer.silent = 1;
    ur_base = sb.ur_count[0][host];
    while (urs + timeouts > 0) begin
      if (int'($urandom % (urs + timeouts)) < urs) begin
        flood.push_back(lq_read_across(requester));
        urs--;
      end else begin
        flood.push_back(lq_read_blocks(requester, 1));
        timeouts--;
      end
      requester.send_queue.push_back(flood[$]);
    end
    wait_core(0, LqFloodCplHold);

    // every request already past its deadline window is answered soon after the return
    returned = $time;
    foreach (flood[i])
      if (flood[i].ingress_time != 0 && !lq_ended(0, host, flood[i]) &&
          sb.answer_deadline(flood[i]) < returned + time'(DeadlineIdleCycles) * CorePeriodPs)
        overdue.push_back(flood[i]);
    requester.hold_class[CLASS_CPL] = 0;
    wait_core(0, LqFloodReturnCycles);
    foreach (overdue[i]) if (!lq_ended(0, host, overdue[i])) late++;
    $display("die A host %0d: %0d requests were due when the Cpl credits returned, %0d still unanswered %0d cycles later",
             host, overdue.size(), late, LqFloodReturnCycles);
    if (late > 0)
      tb_error($sformatf("die A host %0d: %0d of %0d due local completions not offered within %0d cycles of the Cpl credit return",
                         host, late, overdue.size(), LqFloodReturnCycles));

    // the rest by their own deadlines, the writes still held
    do begin
      open = 0;
      foreach (flood[i]) if (!lq_ended(0, host, flood[i])) open++;
      if (open > 0) begin
        wait_core(0, 100);
        cycles += 100;
      end
    end while (open > 0 && cycles < LqFloodLimit);
    $display("die A host %0d: %0d flood requests unanswered after %0d cycles, %0d URs, %0d writes delivered",
             host, open, cycles, sb.ur_count[0][host] - ur_base,
             sb.received_class[0][host][CLASS_P] - writes);
    if (open > 0)
      tb_error($sformatf("die A host %0d: %0d of %0d flood requests never answered with P credits held",
                         host, open, flood.size()));
    if (sb.received_class[0][host][CLASS_P] - writes != LqHeldDelivered)
      tb_error("the held writes did not stay held");

    requester.hold_class[CLASS_P] = 0;
    drain(100_000);
    foreach (answered[i])
      if (!lq_ended(0, host, answered[i])) tb_error($sformatf("answered read %0d never ended", i));
    if (sb.received_class[0][host][CLASS_P] - writes != LqFloodWrites)
      tb_error($sformatf("%0d of %0d writes delivered", sb.received_class[0][host][CLASS_P] - writes,
                         LqFloodWrites));
    if (sb.ur_count[0][host] - ur_base != LqFloodUr)
      tb_error($sformatf("%0d URs, expected %0d", sb.ur_count[0][host] - ur_base, LqFloodUr));
    lqe_check_timeouts(host, LqFloodTimeouts);
  endtask

  // The abort of a read that got the first of its two completions waits behind that completion,
  // itself behind held writes, when a host goes down.
  task automatic test_lq_parked(input int mode);
    int host = int'($urandom % NumHosts);
    lbn_tb_host_ctl requester = get_host(0, host);
    lbn_tb_host_ctl completer = get_host(1, host);
    lbn_tb_tlp parked;
    lbn_tb_tlp first_cpl;
    lbn_tb_tlp others[$];
    lbn_tb_np parked_np;
    lbn_tb_np others_np[$];
    logic [63:0] first_byte;
    int writes;
    int reads;
    int cpls;
    int ended = 0;
    int cycles = 0;
    time last_deadline = 0;
    string label = (mode == LqParkHotReset) ? "hot reset of die A's host" :
        (mode == LqParkLinkDown) ? "link-down of die A's host" : "hot reset of die B's host";
    requester.egr_cred_hdr_init[CLASS_P] = 2;
    requester.hold_class[CLASS_P] = 1;
    requester.reset_on_link_down = 1;
    completer.silent = 1;
    bring_up();
    lq_program(LqParkTimeout, 0);
    lq_hold_writes(host, LqHeldWrites, writes);

    reads = sb.received_class[1][host][CLASS_NP];
    parked = lqe_read(requester, LqParkBytes);
    parked.hdr = set_addr(parked.hdr, hdr_addr(parked.hdr) & ~64'h7f);
    requester.send_queue.push_back(parked);
    repeat (LqParkOthers) begin
      others.push_back(lqe_read(requester, 4));
      requester.send_queue.push_back(others[$]);
    end
    lq_wait_count(1, host, CLASS_NP, reads + 1 + LqParkOthers, "reads");
    parked_np = lq_np(0, host, parked);
    foreach (others[i]) begin
      lbn_tb_np np = lq_np(0, host, others[i]);
      if (np == null) continue;
      others_np.push_back(np);
      if (np.deadline > last_deadline) last_deadline = np.deadline;
    end
    if (parked_np == null || parked_np.link_tag < 0 || others_np.size() != LqParkOthers) begin
      tb_error("the reads are not outstanding at die B");
      return;
    end
    first_byte = parked_np.next_byte;

    // die B answers the first 64 bytes only
    cpls = sb.received_class[0][host][CLASS_CPL];
    first_cpl = lq_first_cpl(completer, parked, parked_np.link_tag);
    completer.send_queue.push_back(first_cpl);
    while ($time < parked_np.deadline + time'(200) * CorePeriodPs) wait_core(0);
    while ($time < last_deadline + time'(64) * CorePeriodPs) wait_core(0);
    foreach (others_np[i]) if (others_np[i].done) ended++;
    $display("%s: first completion taken at die B %0t, parked read ended %0d, %0d of %0d other reads ended by their deadlines, %0d completions delivered",
             label, first_cpl.ingress_time, parked_np.done, ended, LqParkOthers,
             sb.received_class[0][host][CLASS_CPL] - cpls);
    if (first_cpl.ingress_time == 0) tb_error("die B never took the first completion");
    if (parked_np.done || parked_np.got_cpl)
      tb_error("the parked read was answered while its first completion waited behind the writes");
    if (ended != LqParkOthers)
      tb_error($sformatf("%0d of %0d Completer Aborts of reads without a completion of their own offered by the deadline",
                         ended, LqParkOthers));
    sb.loss_allowed[0][host] = 1;
    sb.loss_allowed[1][host] = 1;

    if (mode != LqParkFarReset) begin
      // a new host gets nothing of the old requests
      sb.down_cpl_check = 1;
      // a hot reset takes the link down too, so the controller gives its credits afresh
      if (mode == LqParkHotReset) requester.hot_reset = 1;
      if (mode != LqParkHotReset || !$test$plusargs("lq_keep_link")) requester.link_up = 0;
      wait_core(0, 2 * ReconfigHotResetCycles);
      requester.hot_reset = 0;
      requester.link_up = 1;
      requester.hold_class[CLASS_P] = 0;
      repair_wait_tunnels(1 << host, label);
      cpls = sb.received_class[0][host][CLASS_CPL];
      wait_core(0, LqParkQuiet);
      if (sb.received_class[0][host][CLASS_CPL] != cpls)
        tb_error($sformatf("%s: %0d completions reached die A's host after it came back, before it made a request",
                           label, sb.received_class[0][host][CLASS_CPL] - cpls));
    end else begin
      // every request of die A's host gets exactly one ending completion
      completer.hot_reset = 1;
      while (host_far_link_up[0][host] && cycles < LqeReachLimit) begin
        wait_core(0);
        cycles++;
      end
      wait_core(0, 100);
      requester.hold_class[CLASS_P] = 0;
      wait_core(1, 2 * ReconfigHotResetCycles);
      completer.hot_reset = 0;
      repair_wait_tunnels(1 << host, label);
      wait_core(0, 500);
      $display("%s: parked read ended %0d after %0d of %0d bytes", label, parked_np.done,
               int'(parked_np.next_byte - first_byte), LqParkBytes);
      if (!parked_np.done) tb_error("the parked read got no Completer Abort after the far loss");
      if (parked_np.next_byte != first_byte + 64)
        tb_error("the first completion of the parked read did not reach die A's host before its abort");
      foreach (others_np[i])
        if (!others_np[i].done) tb_error($sformatf("other read %0d never ended", i));
    end

    // traffic resumes
    sb.allow_loss(0);
    sb.far_up(0, host);
    sb.far_up(1, host);
    completer.silent = 0;
    queue_random(0, host, 60, 0);
    queue_random(1, host, 60, 0);
    drain(100_000);
  endtask

  function automatic lbn_tb_tlp lq_storm_tlp(input lbn_tb_host_ctl ctl);
    int roll = int'($urandom % 100);
    gen_kind_e kind;
    lbn_tb_tlp tlp;
    if (roll < 40) begin
      tlp = lq_read_blocks(ctl, int'(urand_range(1, 4)));
      if (chance(20)) tlp.hdr[13] = 1'b1;
      if (chance(20)) tlp.hdr[18] = 1'b1;
      return tlp;
    end
    if (roll < 43) return lq_read_across(ctl);
    if (roll < 85) return make_request(ctl, chance(50) ? GEN_MWR32 : GEN_MWR64,
                                       4 * int'(urand_range(1, 64)));
    kind = random_kind(0);
    return make_request(ctl, kind, random_size(kind));
  endfunction

  task automatic lq_storm_feed(input int die, input int host);
    lbn_tb_host_ctl ctl = get_host(die, host);
    while (lq_storm_running) begin
      if (ctl.send_queue.size() < 8) ctl.send_queue.push_back(lq_storm_tlp(ctl));
      wait_core(die, int'(urand_range(2, 24)));
    end
  endtask

  task automatic lq_storm_credits(input int die, input int host);
    lbn_tb_host_ctl ctl = get_host(die, host);
    while (lq_storm_running) begin
      int pick = int'($urandom % 3);
      wait_core(die, int'(urand_range(2000, 12_000)));
      if (!lq_storm_running) break;
      if (pick != 1) ctl.hold_class[CLASS_P] = 1;
      if (pick != 0) ctl.hold_class[CLASS_CPL] = 1;
      wait_core(die, int'(urand_range(200, 6000)));
      ctl.hold_class[CLASS_P] = 0;
      ctl.hold_class[CLASS_CPL] = 0;
    end
  endtask

  task automatic test_lq_storm();
    int timeouts = 0;
    int urs = 0;
    for (int d = 0; d < NumDies; d++)
      for (int h = 0; h < NumHosts; h++) begin
        lbn_tb_host_ctl ctl = get_host(d, h);
        ctl.ing_valid_percent = int'(urand_range(70, 100));
        ctl.egr_ready_percent = int'(urand_range(60, 100));
        ctl.cred_release_delay = int'(urand_range(0, 20));
        ctl.cpl_delay = int'(urand_range(1, 20));
        ctl.egr_cred_hdr_init[CLASS_P] = int'(urand_range(4, 16));
        ctl.egr_cred_data_init[CLASS_P] = 128;
        ctl.egr_cred_hdr_init[CLASS_CPL] = int'(urand_range(4, 16));
        ctl.egr_cred_data_init[CLASS_CPL] = 128;
        ctl.unanswered_percent = 1;
      end
    bring_up();
    lq_program(LqStormTimeout, 0);

    lq_storm_running = 1;
    for (int d = 0; d < NumDies; d++)
      for (int h = 0; h < NumHosts; h++) begin
        automatic int die = d;
        automatic int host = h;
        fork
          lq_storm_feed(die, host);
          lq_storm_credits(die, host);
        join_none
      end
    wait_core(0, LqStormCycles);
    lq_storm_running = 0;
    wait_core(0, 100);
    for (int d = 0; d < NumDies; d++)
      for (int h = 0; h < NumHosts; h++) begin
        get_host(d, h).hold_class[CLASS_P] = 0;
        get_host(d, h).hold_class[CLASS_CPL] = 0;
      end
    drain(400_000);

    for (int d = 0; d < NumDies; d++)
      for (int h = 0; h < NumHosts; h++) begin
        timeouts += sb.timeout_aborts[d][h];
        urs += sb.ur_count[d][h];
      end
    $display("storm: %0d timeouts, %0d URs, %0d answers by the deadline, %0d with the port busy, %0d misses",
             timeouts, urs, sb.answered_in_time, sb.deadline_port_busy, sb.deadline_misses);
    if (timeouts == 0 || urs == 0) tb_error("the storm made no timeout or no UR");
  endtask

  task automatic run_lqedge_test(input string name, output bit found);
    found = 1'b1;
    // every late answer is listed and the test still runs to its end
    if (name.substr(0, 2) == "lq_") error_limit = 400;
    case (name)
      "lq_entry_reuse": fork test_lq_entry_reuse(); join
      "lq_flood": fork test_lq_flood(0); join
      "lq_flood_small_ring": fork test_lq_flood(1); join
      "lq_host_down_parked": fork test_lq_parked(LqParkHotReset); join
      "lq_link_down_parked": fork test_lq_parked(LqParkLinkDown); join
      "lq_far_down_parked": fork test_lq_parked(LqParkFarReset); join
      "lq_storm": fork test_lq_storm(); join
      "lq_ring_limit": fork test_lq_ring_limit(); join
      default: found = 1'b0;
    endcase
  endtask
