  localparam logic [ApbAddrW-1:0] CplRingIngP = 16'h0080;
  localparam logic [ApbAddrW-1:0] CplRingIngNp = 16'h0084;
  localparam logic [ApbAddrW-1:0] CplRingIngCpl = 16'h0088;
  localparam logic [ApbAddrW-1:0] CplRingEgrCpl = 16'h0094;
  localparam logic [ApbDataW-1:0] CplRingEgrCplReset = (704 << 16) | 544;

  localparam int CplRingTimeout = 60;
  localparam int CplRingSlots = 704;
  localparam int CplRingNpInitMax = 32;
  localparam int CplRingTakeLimit = 20_000;
  localparam int CplRingSettle = 2000;

  // the spare that a later NP credit leaves in the Cpl ring: the completions of the largest
  // read (4 KB at a 4 KB boundary, 64 of them) plus one
  localparam int CplRingReadSpare = MaxReadBytes / 64 + 1;

  // smallest ring of the old software rule, min(32, 32) + 2
  localparam int CplRingOldSmallest = 34;

  // smallest ring the registers take: the largest ingress NP ring, 128 headers, plus the spare
  localparam int CplRingHdrMin = 128 + CplRingReadSpare;

  localparam int CplRingLaterIngNp = 64;
  localparam int CplRingLaterIngSide = 32;
  localparam int CplRingSmallReads = 100;
  localparam int CplRingSendLimit = 5000;

  localparam logic [ApbAddrW-1:0] CplRingEgrP = 16'h008c;
  localparam int CplRingEgrNpHdr = 32;

  function automatic int cpl_ring_read_spare();
    return CplRingReadSpare;
  endfunction

  // Cpl ring headers that let every tracker entry of a host hold a read of one completion, with
  // extra more held in the ring, and the egress P ring shrunk to make room in the store
  function automatic int cpl_ring_tracker_hdr(input int extra);
    return TrkEntries + CplRingReadSpare + extra;
  endfunction

  // The whole tracker of a host is no longer reachable at the reset Cpl ring, because later NP
  // credits leave the read spare free. Die A's hosts in the mask get a larger Cpl ring, taken at a
  // hot reset of all of them.
  task automatic cpl_ring_tracker_rings(input int host_mask, input int extra);
    int hdr = cpl_ring_tracker_hdr(extra);
    int p_hdr = EgrHdrDepth - CplRingEgrNpHdr - hdr;
    int cycles = 0;
    for (int h = 0; h < NumHosts; h++) begin
      if (!host_mask[h]) continue;
      apb_write(0, host_reg(h, CplRingEgrP), (256 << 16) | p_hdr);
      apb_write(0, host_reg(h, CplRingEgrCpl), (CplRingSlots << 16) | hdr);
    end
    apb_write(0, RegCommit, 1);
    wait_core(0, 300);
    for (int h = 0; h < NumHosts; h++) begin
      if (!host_mask[h]) continue;
      sb.loss_allowed[0][h] = 1;
      sb.loss_allowed[1][h] = 1;
      get_host(0, h).hot_reset = 1;
      get_host(0, h).link_up = 0;
    end
    wait_core(0, 2 * ReconfigHotResetCycles);
    for (int h = 0; h < NumHosts; h++) begin
      if (!host_mask[h]) continue;
      get_host(0, h).hot_reset = 0;
      get_host(0, h).link_up = 1;
    end
    cut_wait_tunnels(cycles);
    wait_core(0, 100);
    sb.allow_loss(0);
    for (int d = 0; d < NumDies; d++) for (int h = 0; h < NumHosts; h++) sb.far_up(d, h);
    $display("die A hosts %b: Cpl ring of %0d headers, P ring of %0d", host_mask[NumHosts-1:0],
             hdr, p_hdr);
  endtask

  // a memory read of length_dw at dw_offset in a 64-byte block of a fresh page
  function automatic lbn_tb_tlp cpl_ring_read(input lbn_tb_host_ctl ctl, input int length_dw,
                                              input int block, input int dw_offset);
    lbn_tb_tlp tlp = make_request(ctl, GEN_MRD32, 4 * length_dw);
    logic [63:0] addr = hdr_addr(tlp.hdr) & ~64'hfff;
    tlp.hdr[39:32] = (length_dw > 1) ? 8'hff : 8'h0f;
    tlp.hdr = set_addr(tlp.hdr, addr | 64'(64 * block + 4 * dw_offset));
    return tlp;
  endfunction

  // the scoreboard entry of a read, taken as the port accepts its header
  function automatic lbn_tb_np cpl_ring_open(input int host, input lbn_tb_tlp tlp);
    int tag = int'(req_tag(tlp.hdr));
    if (sb.np_by_tag[0][host].exists(tag) && sb.np_by_tag[0][host][tag].req == tlp)
      return sb.np_by_tag[0][host][tag];
    return null;
  endfunction

  task automatic cpl_ring_take(input int host, input lbn_tb_tlp tlp, output lbn_tb_np np);
    int cycles = 0;
    np = cpl_ring_open(host, tlp);
    while (np == null && cycles < CplRingTakeLimit) begin
      wait_core(0);
      cycles++;
      np = cpl_ring_open(host, tlp);
    end
    if (np == null)
      tb_error($sformatf("die A host %0d: read uid %0d not taken in %0d cycles", host, tlp.uid,
                         CplRingTakeLimit));
  endtask

  // New partitions on die A's host, committed, then taken at a quiesce and at a down and up.
  task automatic cpl_ring_apply(input int host);
    int cycles;
    for (int d = 0; d < NumDies; d++) begin
      reg_write(d, host_reg(host, RegCplTimeout), CplRingTimeout);
      reg_write(d, RegCommit, 1);
    end
    wait_core(0, 200);
    quiesce_host(host, 1, 0, cycles);
    sb.loss_allowed[0][host] = 1;
    sb.loss_allowed[1][host] = 1;
    hot_reset_pulse(0, host);
    wait_tunnel(host, cycles);
    wait_core(0, 100);
    sb.allow_loss(0);
    sb.far_up(0, host);
    sb.far_up(1, host);
  endtask

  task automatic cpl_ring_ring_write(input int host, input logic [ApbAddrW-1:0] offset,
                                     input logic [ApbDataW-1:0] value, input bit refused,
                                     input logic [ApbDataW-1:0] kept);
    logic [ApbDataW-1:0] rdata;
    bit err;
    reg_access(0, 1'b1, host_reg(host, offset), value, rdata, err);
    if (err != refused)
      tb_error($sformatf("die A host %0d: ring write %08h at %04h gave PSLVERR %0b, expected %0b",
                         host, value, offset, err, refused));
    reg_read(0, host_reg(host, offset), rdata);
    if (rdata != (refused ? kept : value))
      tb_error($sformatf("die A host %0d: ring register %04h reads %08h after writing %08h", host,
                         offset, rdata, value));
  endtask

  // every read ended by completions from the far function, by its deadline
  task automatic cpl_ring_check(input int host, input lbn_tb_np nps[$], input string what[$]);
    foreach (nps[i]) begin
      if (nps[i] == null) continue;
      if (!nps[i].done)
        tb_error($sformatf("die A host %0d: %s never ended", host, what[i]));
      else if (nps[i].remaining > 0 || nps[i].far_cpl_time == 0)
        tb_error($sformatf("die A host %0d: %s ended without its data, %0d bytes short (Completer Abort)",
                           host, what[i], nps[i].remaining));
      else if (nps[i].far_cpl_time > nps[i].deadline)
        tb_error($sformatf("die A host %0d: %s answered %0d cycles after its deadline", host,
                           what[i], (nps[i].far_cpl_time - nps[i].deadline) / CorePeriodPs));
      else
        $display("die A host %0d: %s answered %0d cycles after its entry", host, what[i],
                 (nps[i].far_cpl_time - nps[i].req.ingress_time) / CorePeriodPs);
    end
  endtask

  // The Cpl ring of the old smallest size must be refused. With the partition that stays, a
  // host that holds its other initial NP credits gets reads of two completions each answered.
  task automatic test_cpl_ring_smallest();
    int host = int'($urandom % NumHosts);
    lbn_tb_host_ctl requester = get_host(0, host);
    lbn_tb_tlp reads[$];
    lbn_tb_np nps[$];
    string what[$] = '{"32-DW read at a 64-byte boundary", "16-DW read at DW offset 3"};
    int cycles = 0;
    bring_up();
    cpl_ring_ring_write(host, CplRingEgrCpl, (CplRingSlots << 16) | CplRingOldSmallest, 1,
                        CplRingEgrCplReset);
    cpl_ring_apply(host);

    wait_core(0, CplRingSettle);
    if (requester.ing_cred_hdr[CLASS_NP] != CplRingNpInitMax)
      tb_error($sformatf("die A host %0d holds %0d NP header credits, expected its %0d initial ones",
                         host, requester.ing_cred_hdr[CLASS_NP], CplRingNpInitMax));

    reads.push_back(cpl_ring_read(requester, 32, int'(urand_range(0, 61)), 0));
    reads.push_back(cpl_ring_read(requester, 16, int'(urand_range(0, 62)), 3));
    foreach (reads[i]) begin
      lbn_tb_np np;
      requester.send_queue.push_back(reads[i]);
      cpl_ring_take(host, reads[i], np);
      nps.push_back(np);
    end
    $display("die A host %0d: reads taken, %0d NP header credits held", host,
             requester.ing_cred_hdr[CLASS_NP]);

    while ((nps[0] != null && !nps[0].done || nps[1] != null && !nps[1].done) &&
           cycles < 2 * CplRingTimeout * 512 + 4096) begin
      wait_core(0, 16);
      cycles += 16;
    end
    cpl_ring_check(host, nps, what);
    drain(100_000);
  endtask

  // Die B's function holds the completions of small reads while die A's host keeps every later
  // NP credit it is given. The largest read must still be sent, and then every read ends with
  // its data.
  task automatic test_cpl_ring_later_credits();
    int host = int'($urandom % NumHosts);
    lbn_tb_host_ctl requester = get_host(0, host);
    lbn_tb_host_ctl completer = get_host(1, host);
    lbn_tb_tlp outstanding[$];
    lbn_tb_tlp reads[$];
    lbn_tb_np nps[$];
    string what[$] = '{"4 KB read at a 4 KB boundary", "16-DW read at DW offset 1"};
    int seen;
    int expected_credits;
    int cycles = 0;
    bring_up();
    cpl_ring_ring_write(host, CplRingIngP, (256 << 16) | CplRingLaterIngSide, 0, 0);
    cpl_ring_ring_write(host, CplRingIngCpl, (192 << 16) | CplRingLaterIngSide, 0, 0);
    cpl_ring_ring_write(host, CplRingIngNp, (64 << 16) | CplRingLaterIngNp, 0, 0);
    cpl_ring_ring_write(host, CplRingEgrCpl, (CplRingSlots << 16) | CplRingHdrMin, 0, 0);
    cpl_ring_apply(host);
    wait_core(0, 4);
    if (int'(host_ing_cred_hdr_init[0][host][CLASS_NP]) != CplRingNpInitMax ||
        int'(host_ing_cred_hdr_init[0][host][CLASS_P]) != CplRingLaterIngSide)
      tb_error($sformatf("die A host %0d initial credits %p, the new ingress partition was not taken",
                         host, host_ing_cred_hdr_init[0][host]));

    // small reads outstanding, later credits kept
    completer.hold_completions = 1;
    seen = sb.received_class[1][host][CLASS_NP];
    repeat (CplRingSmallReads) begin
      outstanding.push_back(cpl_ring_read(requester, 1, int'(urand_range(0, 63)), 0));
      requester.send_queue.push_back(outstanding[$]);
    end
    while (sb.received_class[1][host][CLASS_NP] < seen + CplRingSmallReads &&
           cycles < CplRingTakeLimit) begin
      wait_core(0, 16);
      cycles += 16;
    end
    if (sb.received_class[1][host][CLASS_NP] < seen + CplRingSmallReads)
      tb_error($sformatf("die B host %0d: %0d of %0d small reads arrived", host,
                         sb.received_class[1][host][CLASS_NP] - seen, CplRingSmallReads));
    wait_core(0, CplRingSettle);

    // Reads of one completion each leave the unspoken count as it is, so credits stop exactly
    // at the spare.
    expected_credits = CplRingHdrMin - CplRingReadSpare - CplRingSmallReads;
    $display("die A host %0d holds %0d NP header credits with %0d reads outstanding", host,
             requester.ing_cred_hdr[CLASS_NP], CplRingSmallReads);
    if (requester.ing_cred_hdr[CLASS_NP] != expected_credits)
      tb_error($sformatf("die A host %0d holds %0d NP header credits, the credit rule gives %0d",
                         host, requester.ing_cred_hdr[CLASS_NP], expected_credits));

    // the largest read goes while the small ones are still outstanding
    seen = sb.received_class[1][host][CLASS_NP];
    reads.push_back(cpl_ring_read(requester, MaxReadBytes / 4, 0, 0));
    reads.push_back(cpl_ring_read(requester, 16, int'(urand_range(0, 62)), 1));
    foreach (reads[i]) begin
      lbn_tb_np np;
      requester.send_queue.push_back(reads[i]);
      cpl_ring_take(host, reads[i], np);
      nps.push_back(np);
    end
    cycles = 0;
    while (sb.received_class[1][host][CLASS_NP] == seen && cycles < CplRingSendLimit) begin
      wait_core(0);
      cycles++;
    end
    if (sb.received_class[1][host][CLASS_NP] == seen)
      tb_error($sformatf("die A host %0d: 4 KB read not sent in %0d cycles while the host keeps %0d NP credits",
                         host, CplRingSendLimit, requester.ing_cred_hdr[CLASS_NP]));
    else $display("die A host %0d: 4 KB read sent %0d cycles after its entry", host, cycles);

    completer.hold_completions = 0;
    cycles = 0;
    while ((nps[0] != null && !nps[0].done || nps[1] != null && !nps[1].done) &&
           cycles < 2 * CplRingTimeout * 512 + 4096) begin
      wait_core(0, 16);
      cycles += 16;
    end
    cpl_ring_check(host, nps, what);
    drain(100_000);
  endtask

  task automatic run_cplring_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "cpl_ring_smallest": fork test_cpl_ring_smallest(); join
      "cpl_ring_later_credits": fork test_cpl_ring_later_credits(); join
      default: found = 1'b0;
    endcase
  endtask
