  localparam int LqHost = 1;
  localparam int LqTimeout = 50;
  localparam int LqHeaderCredits = 2;
  localparam int LqDataCredits = 32;
  localparam int LqWrites = 4;
  localparam int LqWriteBytes = 32;
  localparam int LqDelivered = 2;
  localparam int LqSettle = 50;
  localparam int LqHeldCheck = 300;
  localparam int LqHoldCycles = 3000;
  localparam int LqReachLimit = 2000;
  localparam int LqSplitBytes = 128;
  localparam int LqLongBytes = 256;
  localparam int LqCrossBytes = 32;

  typedef struct {
    time at;
    int cls;
    int tag;
    logic [2:0] status;
    int byte_count;
  } lq_event_t;

  // completion offers and header handshakes at die A's port of the host
  lq_event_t lq_offers[$];
  lq_event_t lq_taken[$];
  bit lq_offer_open = 0;

  always @(posedge clk_core[0]) begin
    if (host_egr_hdr_valid[0][LqHost]) begin
      automatic tlp_hdr_t hdr = host_egr_hdr[0][LqHost];
      automatic bit cpl = is_cpl(hdr);
      automatic lq_event_t item = '{$time, tlp_class_of(hdr), cpl ? int'(cpl_tag(hdr)) : -1,
                                    cpl ? cpl_status(hdr) : 3'd0, cpl ? cpl_byte_count(hdr) : 0};
      if (!lq_offer_open && cpl) lq_offers.push_back(item);
      if (host_egr_hdr_ready[0][LqHost]) lq_taken.push_back(item);
      lq_offer_open = !host_egr_hdr_ready[0][LqHost];
    end else begin
      lq_offer_open = 0;
    end
  end

  // first offer of a completion for the tag, 0 for none
  function automatic time lq_offer_time(input lbn_tb_tlp request, input logic [2:0] status);
    foreach (lq_offers[i])
    if (lq_offers[i].tag == int'(req_tag(request.hdr)) && lq_offers[i].status == status &&
        lq_offers[i].at >= request.ingress_time)
      return lq_offers[i].at;
    return 0;
  endfunction

  function automatic longint lq_cycles(input time from, input time to);
    if (to == 0 || from == 0) return -1;
    return longint'((to - from) / CorePeriodPs);
  endfunction

  function automatic int lq_taken_count(input lbn_tb_tlp request, input logic [2:0] status);
    int count = 0;
    foreach (lq_taken[i])
    if (lq_taken[i].cls == CLASS_CPL && lq_taken[i].tag == int'(req_tag(request.hdr)) &&
        lq_taken[i].status == status && lq_taken[i].at >= request.ingress_time)
      count++;
    return count;
  endfunction

  // writes and the completions of the given requests taken from a time on, in order
  function automatic string lq_order_since(input time from, input lbn_tb_tlp requests[$]);
    string order = "";
    foreach (lq_taken[i]) begin
      if (lq_taken[i].at < from) continue;
      if (lq_taken[i].cls == CLASS_P) order = {order, "P "};
      foreach (requests[j])
      if (lq_taken[i].cls == CLASS_CPL && lq_taken[i].tag == int'(req_tag(requests[j].hdr)))
        order = {order, $sformatf("C%0d:%0d ", j, lq_taken[i].status)};
    end
    return order;
  endfunction

  // the entry time starts out random, and a request is known taken once it is set
  function automatic lbn_tb_tlp lq_plain(input lbn_tb_tlp tlp);
    tlp.ingress_time = 0;
    tlp.hdr[18] = 1'b0;
    tlp.hdr[14:12] = 3'b000;
    return tlp;
  endfunction

  function automatic lbn_tb_tlp lq_read(input lbn_tb_host_ctl ctl, input int bytes);
    lbn_tb_tlp tlp = lq_plain(repair_read(ctl, bytes));
    if (bytes > LqSplitBytes) tlp.hdr = set_addr(tlp.hdr, hdr_addr(tlp.hdr) & ~64'(LqSplitBytes - 1));
    return tlp;
  endfunction

  // a read of 8 DW across a 4 KB boundary
  function automatic lbn_tb_tlp lq_cross_read(input lbn_tb_host_ctl ctl);
    lbn_tb_tlp tlp = lq_plain(repair_read(ctl, LqCrossBytes));
    tlp.hdr = set_addr(tlp.hdr, hdr_addr(tlp.hdr) | 64'hffc);
    return tlp;
  endfunction

  function automatic lbn_tb_tlp lq_write(input lbn_tb_host_ctl ctl);
    return lq_plain(make_request(ctl, GEN_MWR32, LqWriteBytes));
  endfunction

  // Die A's controller has two P header credits and returns none, so die B's writes beyond
  // two wait in die A's egress. Completions are taken at once and their credits are infinite.
  task automatic lq_setup(output lbn_tb_host_ctl requester, output lbn_tb_host_ctl far_ctl);
    requester = get_host(0, LqHost);
    far_ctl = get_host(1, LqHost);
    requester.egr_cred_hdr_init[CLASS_P] = LqHeaderCredits;
    requester.egr_cred_data_init[CLASS_P] = LqDataCredits;
    requester.hold_credits = 1;
    bring_up();
    reg_write(0, RepairTestCtrl, 1);
    reg_write(0, host_reg(LqHost, RegCplTimeout), LqTimeout);
    reg_write(0, RegCommit, 1);
    wait_core(0, 200);
  endtask

  task automatic lq_wait_writes(input int base, input int count, input string label);
    int cycles = 0;
    while (sb.received_class[0][LqHost][CLASS_P] - base < count && cycles < LqReachLimit) begin
      wait_core(0);
      cycles++;
    end
    wait_core(0, LqSettle);
    if (sb.received_class[0][LqHost][CLASS_P] - base != count)
      tb_error($sformatf("%s: %0d writes delivered at die A with %0d P header credits, expected %0d",
                         label, sb.received_class[0][LqHost][CLASS_P] - base, LqHeaderCredits,
                         count));
  endtask

  // die B's ingress has taken the completions, so they are expected at die A
  task automatic lq_wait_answers(input int count, input string label);
    int cycles = 0;
    int seen;
    do begin
      seen = 0;
      foreach (sb.ordered[0][LqHost][i]) if (is_cpl(sb.ordered[0][LqHost][i].hdr)) seen++;
      if (seen < count) wait_core(0);
      cycles++;
    end while (seen < count && cycles < LqReachLimit);
    if (seen < count)
      tb_error($sformatf("%s: die B sent %0d of %0d completions", label, seen, count));
  endtask

  task automatic lq_wait_far_queue(input lbn_tb_host_ctl far_ctl, input int count,
                                   input string label);
    int cycles = 0;
    while (far_ctl.send_queue.size() < count && cycles < LqReachLimit) begin
      wait_core(0);
      cycles++;
    end
    if (far_ctl.send_queue.size() != count)
      tb_error($sformatf("%s: die B queued %0d TLPs, expected %0d", label,
                         far_ctl.send_queue.size(), count));
  endtask

  task automatic lq_wait_taken(input lbn_tb_tlp request, input string label);
    int cycles = 0;
    while (request.ingress_time == 0 && cycles < LqReachLimit) begin
      wait_core(0);
      cycles++;
    end
    if (request.ingress_time == 0) tb_error($sformatf("%s: never taken at die A", label));
  endtask

  // P credits stay held for a fixed time from the last read
  task automatic lq_hold(input string label);
    if (verbose) $display("%0t %s: P credits held for %0d cycles", $time, label, LqHoldCycles);
    wait_core(0, LqHoldCycles);
    if (verbose) $display("%0t %s: P credits returned", $time, label);
  endtask

  // the bound applies only with the port idle in its last 192 cycles
  task automatic lq_check_local(input lbn_tb_host_ctl requester, input lbn_tb_tlp request,
                                input logic [2:0] status, input longint bound, input time returned,
                                input string label);
    time offered = lq_offer_time(request, status);
    time deadline = request.ingress_time + time'(bound) * CorePeriodPs;
    if (!requester.idle_between(deadline - time'(DeadlineIdleCycles) * CorePeriodPs, deadline))
      tb_error($sformatf("%s: die A host %0d not idle in the last 192 cycles before the bound",
                         label, LqHost));
    if (offered == 0 || offered > deadline)
      tb_error($sformatf(
               "%s offered %0d cycles after its request, bound %0d, P credits returned after %0d",
               label, lq_cycles(request.ingress_time, offered), bound,
               lq_cycles(request.ingress_time, returned)));
  endtask

  task automatic lq_check_held(input lbn_tb_tlp request, input time returned, input string label);
    time offered = lq_offer_time(request, CplStatusSc);
    if (offered != 0 && offered < returned)
      tb_error($sformatf("%s offered %0d cycles before die A's controller returned P credits",
                         label, lq_cycles(offered, returned)));
    if (offered == 0) tb_error($sformatf("%s never offered", label));
  endtask

  task automatic lq_check_once(input lbn_tb_tlp request, input logic [2:0] status,
                               input string label);
    int count = lq_taken_count(request, status);
    if (count != 1)
      tb_error($sformatf("%s taken %0d times at die A, expected once", label, count));
  endtask

  task automatic lq_check_order(input time returned, input lbn_tb_tlp requests[$],
                                input string expected, input string label);
    string seen = lq_order_since(returned, requests);
    if (seen.substr(0, expected.len() - 1) != expected)
      tb_error($sformatf("%s: after the P credits returned die A took %s, expected %s first",
                         label, seen, expected));
  endtask

  task automatic lq_check_timeouts(input int count);
    logic [ApbDataW-1:0] value;
    reg_read(0, host_reg(LqHost, RegTimeoutCount), value);
    if (value[15:0] != 16'(count))
      tb_error($sformatf("TIMEOUT_COUNT reads %0d, expected %0d", value[15:0], count));
  endtask

  // A read of die A is answered by die B behind two writes that wait for P credits at die A.
  // A read that times out and a read across 4 KB must still be answered by the deadline.
  task automatic test_lq_behind_held_cpl();
    lbn_tb_host_ctl requester;
    lbn_tb_host_ctl far_ctl;
    lbn_tb_tlp held;
    lbn_tb_tlp timed;
    lbn_tb_tlp refused;
    lbn_tb_tlp requests[$];
    int writes_base;
    int reads_base;
    int cpls_base;
    time returned;
    longint bound = sb.ref_model.timeout_max_cycles(LqTimeout, 1);
    lq_setup(requester, far_ctl);
    far_ctl.hold_completions = 1;
    writes_base = sb.received_class[0][LqHost][CLASS_P];
    reads_base = sb.received_class[1][LqHost][CLASS_NP];

    // read held at die B
    held = lq_read(requester, 4);
    requester.send_queue.push_back(held);
    repair_wait_reads(1, LqHost, reads_base, 1, "held read");
    far_ctl.silent = 1;

    // writes, two of them held at die A
    repeat (LqWrites) far_ctl.send_queue.push_back(lq_write(far_ctl));
    lq_wait_writes(writes_base, LqDelivered, "writes");

    // answer behind the held writes
    cpls_base = sb.received_class[0][LqHost][CLASS_CPL];
    far_ctl.hold_completions = 0;
    lq_wait_answers(1, "answer");
    wait_core(0, LqHeldCheck);
    if (sb.received_class[0][LqHost][CLASS_CPL] != cpls_base)
      tb_error("the completion from die B passed the writes held for P credits");

    // read that times out and read across 4 KB
    timed = lq_read(requester, 4);
    refused = lq_cross_read(requester);
    requester.send_queue.push_back(timed);
    requester.send_queue.push_back(refused);
    lq_wait_taken(refused, "read across 4 KB");
    lq_hold("hold");
    if (sb.received_class[0][LqHost][CLASS_P] - writes_base != LqDelivered)
      tb_error("the held writes did not stay held while the P credits were held");
    returned = $time;
    requester.hold_credits = 0;
    drain(50_000);
    if (verbose) $display("%0t drained", $time);

    $display("lq_behind_held_cpl: Completer Abort offered %0d cycles after its read, UR %0d, bound %0d, held CplD offered %0d cycles after its read and %0d after the P credits returned at %0d",
             lq_cycles(timed.ingress_time, lq_offer_time(timed, CplStatusCa)),
             lq_cycles(refused.ingress_time, lq_offer_time(refused, CplStatusUr)), bound,
             lq_cycles(held.ingress_time, lq_offer_time(held, CplStatusSc)),
             lq_cycles(returned, lq_offer_time(held, CplStatusSc)),
             lq_cycles(timed.ingress_time, returned));
    lq_check_local(requester, timed, CplStatusCa, bound, returned, "Completer Abort of the timed-out read");
    lq_check_local(requester, refused, CplStatusUr, bound, returned, "UR of the read across 4 KB");
    lq_check_held(held, returned, "held CplD");
    requests.push_back(held);
    lq_check_order(returned, requests, "P P C0:0 ", "lq_behind_held_cpl");
    lq_check_once(held, CplStatusSc, "CplD of the held read");
    lq_check_once(timed, CplStatusCa, "Completer Abort of the timed-out read");
    lq_check_once(refused, CplStatusUr, "UR of the read across 4 KB");
    if (sb.received_class[0][LqHost][CLASS_P] - writes_base != LqWrites)
      tb_error($sformatf("%0d of %0d writes delivered at die A",
                         sb.received_class[0][LqHost][CLASS_P] - writes_base, LqWrites));
    lq_check_timeouts(1);
    far_ctl.silent = 0;
  endtask

  // The first completion of a read waits behind held writes and the second never comes. The
  // read's abort must follow that first completion, while a UR passes it.
  task automatic test_lq_same_request();
    lbn_tb_host_ctl requester;
    lbn_tb_host_ctl far_ctl;
    lbn_tb_tlp long_read;
    lbn_tb_tlp refused;
    lbn_tb_tlp dropped;
    lbn_tb_tlp requests[$];
    int writes_base;
    int cpls_base;
    time returned;
    time first_taken = 0;
    time abort_offered;
    longint bound = sb.ref_model.timeout_max_cycles(LqTimeout, 1);
    lq_setup(requester, far_ctl);
    far_ctl.cpl_split_bytes = LqSplitBytes;
    far_ctl.cpls_in_order = 1;
    far_ctl.hold_requests = 1;
    writes_base = sb.received_class[0][LqHost][CLASS_P];
    cpls_base = sb.received_class[0][LqHost][CLASS_CPL];

    // writes queued at die B ahead of both completions of the read
    repeat (LqWrites) far_ctl.send_queue.push_back(lq_write(far_ctl));
    long_read = lq_read(requester, LqLongBytes);
    requester.send_queue.push_back(long_read);
    lq_wait_far_queue(far_ctl, LqWrites + LqLongBytes / LqSplitBytes, "split answer");
    far_ctl.silent = 1;
    dropped = far_ctl.send_queue.pop_back();
    if (!is_cpl(dropped.hdr) || cpl_byte_count(dropped.hdr) != LqLongBytes - LqSplitBytes)
      tb_error($sformatf("last TLP queued at die B is %s, expected the second CplD",
                         dropped.describe()));
    far_ctl.hold_requests = 0;
    lq_wait_writes(writes_base, LqDelivered, "writes");
    lq_wait_answers(1, "first CplD");

    refused = lq_cross_read(requester);
    requester.send_queue.push_back(refused);
    lq_wait_taken(refused, "read across 4 KB");
    lq_hold("hold");
    if (sb.received_class[0][LqHost][CLASS_P] - writes_base != LqDelivered)
      tb_error("the held writes did not stay held while the P credits were held");
    if (sb.received_class[0][LqHost][CLASS_CPL] != cpls_base + 1)
      tb_error($sformatf("%0d completions delivered at die A while the P credits were held, expected only the UR",
                         sb.received_class[0][LqHost][CLASS_CPL] - cpls_base));
    returned = $time;
    requester.hold_credits = 0;
    drain(50_000);
    if (verbose) $display("%0t drained", $time);

    foreach (lq_taken[i])
    if (first_taken == 0 && lq_taken[i].cls == CLASS_CPL &&
        lq_taken[i].tag == int'(req_tag(long_read.hdr)) && lq_taken[i].status == CplStatusSc)
      first_taken = lq_taken[i].at;
    abort_offered = lq_offer_time(long_read, CplStatusCa);
    $display("lq_same_request: UR offered %0d cycles after its read, bound %0d, first CplD taken %0d cycles after the P credits returned, Completer Abort offered %0d cycles after its read and %0d after the first CplD was taken, P credits returned %0d cycles after the read",
             lq_cycles(refused.ingress_time, lq_offer_time(refused, CplStatusUr)), bound,
             lq_cycles(returned, first_taken), lq_cycles(long_read.ingress_time, abort_offered),
             (first_taken != 0 && abort_offered >= first_taken) ?
                 lq_cycles(first_taken, abort_offered) : -1,
             lq_cycles(long_read.ingress_time, returned));
    lq_check_local(requester, refused, CplStatusUr, bound, returned, "UR of the read across 4 KB");
    if (abort_offered != 0 && abort_offered < returned)
      tb_error($sformatf("Completer Abort of the split read offered %0d cycles before the P credits returned, ahead of its first CplD",
                         lq_cycles(abort_offered, returned)));
    if (first_taken == 0 || abort_offered == 0 || abort_offered <= first_taken)
      tb_error("the Completer Abort of the split read was not offered after its first CplD");
    lq_check_held(long_read, returned, "first CplD of the split read");
    requests.push_back(long_read);
    lq_check_order(returned, requests, "P P C0:0 C0:4 ", "lq_same_request");
    lq_check_once(long_read, CplStatusSc, "first CplD of the split read");
    lq_check_once(long_read, CplStatusCa, "Completer Abort of the split read");
    lq_check_once(refused, CplStatusUr, "UR of the read across 4 KB");
    foreach (lq_taken[i])
    if (lq_taken[i].cls == CLASS_CPL && lq_taken[i].tag == int'(req_tag(long_read.hdr)) &&
        lq_taken[i].status == CplStatusCa && lq_taken[i].byte_count != LqLongBytes - LqSplitBytes)
      tb_error($sformatf("Completer Abort of the split read with byte count %0d, expected %0d",
                         lq_taken[i].byte_count, LqLongBytes - LqSplitBytes));
    lq_check_timeouts(1);
    far_ctl.silent = 0;
    far_ctl.cpls_in_order = 0;
  endtask

  // A read that times out passes the completions of two other reads that wait behind held
  // writes, and so does a UR.
  task automatic test_lq_abort_passes_other();
    lbn_tb_host_ctl requester;
    lbn_tb_host_ctl far_ctl;
    lbn_tb_tlp first;
    lbn_tb_tlp second;
    lbn_tb_tlp timed;
    lbn_tb_tlp refused;
    lbn_tb_tlp requests[$];
    int writes_base;
    int cpls_base;
    time returned;
    longint bound = sb.ref_model.timeout_max_cycles(LqTimeout, 1);
    lq_setup(requester, far_ctl);
    far_ctl.cpls_in_order = 1;
    far_ctl.hold_requests = 1;
    writes_base = sb.received_class[0][LqHost][CLASS_P];

    repeat (LqWrites) far_ctl.send_queue.push_back(lq_write(far_ctl));
    first = lq_read(requester, 4);
    second = lq_read(requester, 4);
    requester.send_queue.push_back(first);
    requester.send_queue.push_back(second);
    lq_wait_far_queue(far_ctl, LqWrites + 2, "answers");
    far_ctl.silent = 1;
    far_ctl.hold_requests = 0;
    lq_wait_writes(writes_base, LqDelivered, "writes");
    lq_wait_answers(2, "answers");
    cpls_base = sb.received_class[0][LqHost][CLASS_CPL];

    timed = lq_read(requester, 4);
    refused = lq_cross_read(requester);
    requester.send_queue.push_back(timed);
    requester.send_queue.push_back(refused);
    lq_wait_taken(refused, "read across 4 KB");
    lq_hold("hold");
    if (sb.received_class[0][LqHost][CLASS_P] - writes_base != LqDelivered)
      tb_error("the held writes did not stay held while the P credits were held");
    returned = $time;
    requester.hold_credits = 0;
    drain(50_000);
    if (verbose) $display("%0t drained", $time);

    $display("lq_abort_passes_other: Completer Abort offered %0d cycles after its read, UR %0d, bound %0d, held CplDs offered %0d and %0d cycles after the P credits returned at %0d",
             lq_cycles(timed.ingress_time, lq_offer_time(timed, CplStatusCa)),
             lq_cycles(refused.ingress_time, lq_offer_time(refused, CplStatusUr)), bound,
             lq_cycles(returned, lq_offer_time(first, CplStatusSc)),
             lq_cycles(returned, lq_offer_time(second, CplStatusSc)),
             lq_cycles(timed.ingress_time, returned));
    lq_check_local(requester, timed, CplStatusCa, bound, returned, "Completer Abort of the timed-out read");
    lq_check_local(requester, refused, CplStatusUr, bound, returned, "UR of the read across 4 KB");
    lq_check_held(first, returned, "CplD of the first held read");
    lq_check_held(second, returned, "CplD of the second held read");
    requests.push_back(first);
    requests.push_back(second);
    lq_check_order(returned, requests, "P P C0:0 C1:0 ", "lq_abort_passes_other");
    lq_check_once(first, CplStatusSc, "CplD of the first held read");
    lq_check_once(second, CplStatusSc, "CplD of the second held read");
    lq_check_once(timed, CplStatusCa, "Completer Abort of the timed-out read");
    lq_check_once(refused, CplStatusUr, "UR of the read across 4 KB");
    if (sb.received_class[0][LqHost][CLASS_CPL] - cpls_base != 4)
      tb_error($sformatf("%0d completions delivered at die A after the answers were sent, expected 4",
                         sb.received_class[0][LqHost][CLASS_CPL] - cpls_base));
    lq_check_timeouts(1);
    far_ctl.silent = 0;
    far_ctl.cpls_in_order = 0;
  endtask

  task automatic run_localq_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "lq_behind_held_cpl": fork test_lq_behind_held_cpl(); join
      "lq_same_request": fork test_lq_same_request(); join
      "lq_abort_passes_other": fork test_lq_abort_passes_other(); join
      default: found = 1'b0;
    endcase
  endtask
