  localparam logic [ApbAddrW-1:0] AlignIngRingP = 16'h0080;
  localparam logic [ApbAddrW-1:0] AlignIngRingNp = 16'h0084;
  localparam logic [ApbAddrW-1:0] AlignIngRingCpl = 16'h0088;
  localparam logic [ApbAddrW-1:0] AlignCommitStatus = 16'h001c;
  localparam logic [ApbAddrW-1:0] AlignLateCplCount = 16'h0020;
  localparam logic [ApbAddrW-1:0] AlignUnsupportedCount = 16'h001c;
  localparam logic [ApbAddrW-1:0] AlignMalformedCount = 16'h0010;
  localparam int AlignEgrNpHdr = 32;
  localparam int AlignEgrCplHdr = 544;
  localparam int AlignEgrCplSlots = 704;
  localparam int AlignDownLimit = 20_000;
  localparam int AlignSettle = 3000;

  localparam int AlignPartHost = 1;
  localparam int AlignPartRounds = 16;
  localparam int AlignPartEarliest = -4;
  localparam int AlignPartOffsets = 8;
  localparam int AlignPartHold = 400;

  localparam int AlignNpHost = 2;
  localparam int AlignNpFirst = 2;
  localparam int AlignNpLast = 40;
  localparam int AlignNpRepeats = 3;

  localparam int AlignEgrHost = 3;
  localparam int AlignEgrFirst = 0;
  localparam int AlignEgrLast = 47;
  localparam int AlignEgrQuiesces = 8;

  typedef struct {
    int p_hdr;
    int p_slots;
    int np_hdr;
    int np_slots;
    int cpl_hdr;
    int cpl_slots;
  } align_part_t;

  // port events of the alignment tests, counted in core cycles of each die
  longint align_cycle[NumDies];
  bit align_up_q[NumDies][NumHosts];
  bit align_reset_q[NumDies][NumHosts];
  longint align_rise[NumDies][NumHosts];
  longint align_fall[NumDies][NumHosts];
  longint align_take[NumDies][NumHosts];
  int align_init_late[NumDies][NumHosts];
  logic [NumClasses-1:0][PortCredHdrW-1:0] align_hdr_init_q[NumDies][NumHosts];
  logic [NumClasses-1:0][PortCredDataW-1:0] align_data_init_q[NumDies][NumHosts];
  longint align_np_taken[NumDies][NumHosts];
  bit align_egr_valid_q[NumDies][NumHosts];
  bit align_egr_taken_q[NumDies][NumHosts];
  longint align_pick[NumDies][NumHosts];
  longint align_beat[NumDies][NumHosts];
  longint align_reset_rise[NumDies][NumHosts];

  for (genvar d = 0; d < NumDies; d++) begin : g_align_mon
    always @(posedge clk_core[d]) begin
      align_cycle[d]++;
      for (int h = 0; h < NumHosts; h++) begin
        bit up;
        bit fresh;
        up = host_link_up[d][h] && !host_hot_reset[d][h];

        // Link edges and the initial credits. A load in the first cycle of link-up shows in the
        // second, so a change is seen here up to one edge after the rise.
        if (up && !align_up_q[d][h]) align_rise[d][h] = align_cycle[d];
        if (!up && align_up_q[d][h]) align_fall[d][h] = align_cycle[d];
        align_up_q[d][h] = up;
        if (host_ing_cred_hdr_init[d][h] != align_hdr_init_q[d][h] ||
            host_ing_cred_data_init[d][h] != align_data_init_q[d][h]) begin
          if (!up || align_cycle[d] <= align_rise[d][h] + 1) align_take[d][h] = align_cycle[d];
          else align_init_late[d][h]++;
        end
        align_hdr_init_q[d][h]  = host_ing_cred_hdr_init[d][h];
        align_data_init_q[d][h] = host_ing_cred_data_init[d][h];

        // non-posted headers taken at the ingress port
        if (host_ing_hdr_valid[d][h] && host_ing_hdr_ready[d][h] &&
            tlp_class_of(host_ing_hdr[d][h]) == CLASS_NP)
          align_np_taken[d][h] = align_cycle[d];

        // egress headers with data as they are first offered, and data beats taken
        fresh = host_egr_hdr_valid[d][h] && (!align_egr_valid_q[d][h] || align_egr_taken_q[d][h]);
        if (fresh && hdr_has_data(host_egr_hdr[d][h])) align_pick[d][h] = align_cycle[d];
        align_egr_valid_q[d][h] = host_egr_hdr_valid[d][h];
        align_egr_taken_q[d][h] = host_egr_hdr_valid[d][h] && host_egr_hdr_ready[d][h];
        if (host_egr_data_valid[d][h] && host_egr_data_ready[d][h]) align_beat[d][h] = align_cycle[d];

        if (host_hot_reset[d][h] && !align_reset_q[d][h]) align_reset_rise[d][h] = align_cycle[d];
        align_reset_q[d][h] = host_hot_reset[d][h];
      end
    end
  end

  // A port input set here is driven by the host model at the next edge and seen by the probe
  // one edge later, so a change wanted in probe cycle t is made in cycle t - 2.
  task automatic align_at(input int die, input longint cycle);
    while (align_cycle[die] < cycle) begin
      wait_core(die);
      #(100);
    end
  endtask

  task automatic align_host_down(input int die, input int host, input bit down);
    lbn_tb_host_ctl ctl = get_host(die, host);
    ctl.hot_reset = down;
    ctl.link_up   = !down;
  endtask

  task automatic align_wait_ack(input int die, input int host, input int acks, output longint seen);
    int cycles = 0;
    while (ctrl_sent[die][host][CTRL_DOWN_ACK] == acks && cycles < AlignDownLimit) begin
      wait_core(1 - die);
      #(100);
      cycles++;
    end
    seen = align_cycle[1-die];
    if (ctrl_sent[die][host][CTRL_DOWN_ACK] == acks)
      tb_error($sformatf("die %0d sent no DOWN_ACK for host %0d within %0d cycles", die, host,
                         AlignDownLimit));
  endtask

  task automatic align_strict(input int host);
    sb.allow_loss(0);
    sb.far_up(0, host);
    sb.far_up(1, host);
  endtask

  function automatic int align_min(input int a, input int b);
    return (a < b) ? a : b;
  endfunction

  // the initial credits a partition gives, NP headers capped at 32
  function automatic bit align_advertises(input int die, input int host, input align_part_t part);
    return int'(host_ing_cred_hdr_init[die][host][CLASS_P]) == align_min(part.p_hdr, 255) &&
        int'(host_ing_cred_data_init[die][host][CLASS_P]) == part.p_slots &&
        int'(host_ing_cred_hdr_init[die][host][CLASS_NP]) == align_min(part.np_hdr, 32) &&
        int'(host_ing_cred_data_init[die][host][CLASS_NP]) == part.np_slots &&
        int'(host_ing_cred_hdr_init[die][host][CLASS_CPL]) == align_min(part.cpl_hdr, 255) &&
        int'(host_ing_cred_data_init[die][host][CLASS_CPL]) == part.cpl_slots;
  endfunction

  function automatic string align_part_name(input align_part_t part);
    return $sformatf("P %0d/%0d NP %0d/%0d Cpl %0d/%0d", part.p_hdr, part.p_slots, part.np_hdr,
                     part.np_slots, part.cpl_hdr, part.cpl_slots);
  endfunction

  task automatic align_commit(input int die, input int host, input align_part_t part);
    logic [ApbDataW-1:0] value;
    int cycles = 0;
    reg_write(die, host_reg(host, AlignIngRingP), (part.p_slots << 16) | part.p_hdr);
    reg_write(die, host_reg(host, AlignIngRingNp), (part.np_slots << 16) | part.np_hdr);
    reg_write(die, host_reg(host, AlignIngRingCpl), (part.cpl_slots << 16) | part.cpl_hdr);
    reg_write(die, RegCommit, 1);
    do begin
      reg_read(die, AlignCommitStatus, value);
      cycles += 4;
    end while (value[0] && cycles < 2000);
    if (value[0]) tb_error("commit still pending after 2000 cycles");
    reg_read(die, host_reg(host, AlignIngRingNp), value);
    if (value != ((part.np_slots << 16) | part.np_hdr))
      tb_error($sformatf("ING_RING_NP reads %08h after the write", value));
  endtask

  // 4-byte reads of die A into die B's stopped port, exactly what die B's egress NP ring and
  // die A's ingress NP ring hold
  task automatic align_np_fill(input int host, input int ring_hdr, input string phase);
    lbn_tb_host_ctl reader = get_host(0, host);
    int start = reader.ing_tlps;
    int last = -1;
    int settled = 0;
    int cycles = 0;
    int taken;
    int offered;
    get_host(1, host).egr_ready_percent = 0;
    repeat (ring_hdr + AlignEgrNpHdr + 24) reader.send_queue.push_back(cut_read(0, host, 4));
    while (settled < AlignSettle && cycles < 50_000) begin
      wait_core(0, 100);
      cycles += 100;
      settled = (reader.ing_tlps == last) ? settled + 100 : 0;
      last = reader.ing_tlps;
    end
    taken = reader.ing_tlps - start;
    offered = host_egr_hdr_valid[1][host] ? 1 : 0;
    $display("%s: die A host %0d took %0d reads with die B's port stopped, rings of %0d and %0d headers, %0d offered at die B",
             phase, host, taken, AlignEgrNpHdr, ring_hdr, offered);
    if (taken != AlignEgrNpHdr + ring_hdr + offered)
      tb_error($sformatf("%s: die A host %0d took %0d reads with the far port stopped, the NP rings hold %0d",
                         phase, host, taken, AlignEgrNpHdr + ring_hdr + offered));
    get_host(1, host).egr_ready_percent = 100;
    drain(100_000);
  endtask

  // Reads of one completion each with the completions held at the far port, checked against the
  // capacity rule of the specification: N = min(512 - R, H - 65 - R, D / S), because later NP
  // credits stop when 65 headers are left unspoken and such reads do not change that count.
  task automatic align_read_fill(input int die, input int host, input int bytes, input int count,
                                 input string phase);
    lbn_tb_host_ctl requester = get_host(die, host);
    lbn_tb_host_ctl completer = get_host(1 - die, host);
    int sent_start = sb.np_count[die][host];
    int seen_start = sb.received_class[1-die][host][CLASS_NP];
    int refused = sb.ur_count[die][host];
    int seen = 0;
    int last = -1;
    int settled = 0;
    int cycles = 0;
    int queued;
    int held;
    int cpl_count;
    int cpl_slots;
    int by_hdr;
    int limit;
    completer.hold_completions = 1;
    repeat (count) requester.send_queue.push_back(cut_read(die, host, bytes));
    while (settled < AlignSettle && cycles < 100_000) begin
      wait_core(0, 100);
      cycles += 100;
      seen = sb.received_class[1-die][host][CLASS_NP] - seen_start;
      settled = (seen == last) ? settled + 100 : 0;
      last = seen;
    end
    queued = sb.np_count[die][host] - sent_start - seen;
    held = queued + requester.ing_cred_hdr[CLASS_NP];
    sb.ref_model.read_cpl_need(bytes / 4, 0, cpl_count, cpl_slots);
    if (cpl_count != 1)
      tb_error($sformatf("%s: a fill read of %0d bytes has %0d completions", phase, bytes, cpl_count));
    by_hdr = AlignEgrCplHdr - cpl_ring_read_spare() - held;
    limit = align_min(align_min(TrkEntries - held, by_hdr), AlignEgrCplSlots / cpl_slots);
    $display("%s: die %0d host %0d sent %0d reads of %0d bytes with completions held, %0d held at ingress, limit %0d",
             phase, die, host, seen, bytes, held, limit);
    if (seen != limit)
      tb_error($sformatf("%s: die %0d host %0d sent %0d reads of %0d bytes, the capacity rule gives %0d",
                         phase, die, host, seen, bytes, limit));
    completer.hold_completions = 0;
    drain(200_000);
    if (sb.ur_count[die][host] != refused)
      tb_error($sformatf("%s: die %0d host %0d had %0d reads refused", phase, die, host,
                         sb.ur_count[die][host] - refused));
  endtask

  // error counters of a host cleared here and compared with the model later
  task automatic align_counters_clear(input int die, input int host);
    logic [ApbAddrW-1:0] offsets[5] = '{
        RegTimeoutCount, AlignLateCplCount, RegStrayCplCount, AlignUnsupportedCount,
        AlignMalformedCount
    };
    foreach (offsets[i]) reg_write(die, host_reg(host, offsets[i]), 0);
  endtask

  task automatic align_counters_check(input int die, input int host, input int timeouts,
                                      input int strays);
    logic [ApbDataW-1:0] value[5];
    logic [ApbAddrW-1:0] offsets[5] = '{
        RegTimeoutCount, AlignLateCplCount, RegStrayCplCount, AlignUnsupportedCount,
        AlignMalformedCount
    };
    int expected[5] = '{timeouts, 0, strays, 0, 0};
    string names[5] = '{"TIMEOUT", "LATE_CPL", "STRAY_CPL", "UNSUPPORTED", "MALFORMED"};
    foreach (offsets[i]) begin
      reg_read(die, host_reg(host, offsets[i]), value[i]);
      if (int'(value[i][15:0]) != expected[i])
        tb_error($sformatf("die %0d host %0d: %s_COUNT reads %0d, the model counts %0d", die, host,
                           names[i], value[i][15:0], expected[i]));
    end
    $display("die %0d host %0d counters: TIMEOUT %0d LATE_CPL %0d STRAY_CPL %0d UNSUPPORTED %0d MALFORMED %0d",
             die, host, value[0][15:0], value[1][15:0], value[2][15:0], value[3][15:0],
             value[4][15:0]);
  endtask

  // both ingress rings that the two partitions size in opposite directions, filled to what the
  // controller was given
  task automatic align_part_fills(input int host, input align_part_t part, input string phase);
    edge_credits_home(0, host);
    edge_fill_exact(host, part.p_hdr, part.p_slots, phase);
    align_np_fill(host, align_min(part.np_hdr, 32), phase);
    edge_credits_home(0, host);
  endtask

  // A new ingress partition of die A is committed and the host's link goes down. Die B's
  // DOWN_ACK re-initializes the host, and the link comes back a few cycles before or after the
  // ingress takes the partition, which shows at the port as the change of the initial credits
  // while the link is down. The first round calibrates that change against DOWN_ACK on the lanes.
  task automatic test_align_partition();
    int host = AlignPartHost;
    align_part_t part_reset = '{48, 256, 32, 64, 48, 192};
    align_part_t part_x = '{48, 256, 16, 64, 64, 192};
    align_part_t part_y = '{24, 128, 32, 64, 72, 320};
    align_part_t current = part_reset;
    align_part_t target;
    longint latency = -1;
    int after[8] = '{default: 0};
    int kept = 0;
    int kept_near = 0;
    int took = 0;
    int round = 0;
    bit left = 0;
    int cycles;
    bring_up();
    align_part_fills(host, current, "reset partition");

    // a partition left at link-up is taken at the next link-down, which is the step after
    while (round <= AlignPartRounds || left) begin
      int offset = AlignPartEarliest + (round + AlignPartOffsets - 1) % AlignPartOffsets;
      int acks = ctrl_sent[1][host][CTRL_DOWN_ACK];
      bit catch_up = left;
      bit taken;
      longint anchor;
      longint goal;
      longint fall;
      int lag;
      if (!catch_up) begin
        target = (round % 2 == 0) ? part_x : part_y;
        align_commit(0, host, target);
      end
      sb.loss_allowed[0][host] = 1;
      sb.loss_allowed[1][host] = 1;
      align_host_down(0, host, 1);
      align_wait_ack(1, host, acks, anchor);
      fall = align_fall[0][host];
      if (round == 0 || catch_up) begin
        align_at(0, anchor + AlignPartHold);
        goal = align_cycle[0] + 2;
      end else begin
        goal = anchor + latency + offset;
        if (goal < align_cycle[0] + 2) goal = align_cycle[0] + 2;
        align_at(0, goal - 2);
      end
      align_host_down(0, host, 0);
      wait_tunnel(host, cycles);
      wait_core(0, 4);

      // the credits given are those of the partition the ingress took
      taken = align_take[0][host] > fall;
      lag = int'(align_rise[0][host] - align_take[0][host]);
      if (align_rise[0][host] != goal)
        tb_error($sformatf("round %0d: link-up in cycle %0d, planned for %0d", round,
                           align_rise[0][host], goal));
      if (taken && !align_advertises(0, host, target))
        tb_error($sformatf("round %0d: initial credits changed at the link-down but not to %s",
                           round, align_part_name(target)));
      if (!taken && !align_advertises(0, host, current))
        tb_error($sformatf("round %0d: initial credits left %s", round, align_part_name(current)));
      if (catch_up) begin
        if (!taken)
          tb_error($sformatf("round %0d: the partition left at link-up was not taken at the next link-down",
                             round));
        $display("round %0d: next link-down, %s advertised", round,
                 align_part_name(taken ? target : current));
      end else if (round == 0) begin
        if (!taken) tb_error($sformatf("die A host %0d took no partition in %0d cycles after DOWN_ACK",
                                       host, AlignPartHold));
        latency = align_take[0][host] - anchor;
        $display("initial credits of the new partition %0d cycles after DOWN_ACK was seen on the lanes",
                 latency);
      end else begin
        if (taken) begin
          took++;
          if (lag >= -1 && lag < 7) after[lag+1]++;
        end else begin
          kept++;
          if (align_rise[0][host] >= anchor + latency - 4) kept_near++;
        end
        $display("round %0d: link-up %0d cycles from the calibrated change, %s, %s advertised",
                 round, align_rise[0][host] - anchor - latency,
                 taken ? $sformatf("initial credits changed %0d cycles before link-up", lag) :
                         "partition not taken", align_part_name(taken ? target : current));
      end
      drain(100_000);
      align_strict(host);
      if (taken) current = target;
      align_part_fills(host, current, $sformatf("round %0d", round));
      plan_traffic(0, host, 30, PLAN_RANDOM);
      plan_traffic(1, host, 30, PLAN_RANDOM);
      drain(100_000);
      left = !taken && !catch_up;
      if (!left) round++;
    end

    $display("partition taken in %0d rounds, initial credits changed -1 to 6 cycles before link-up %p, partition left at link-up in %0d rounds, %0d of them within 4 cycles of the change",
             took, after, kept, kept_near);
    if (after[0] + after[1] + after[2] + after[3] + after[4] == 0)
      tb_error("no link-up came within 3 cycles after the ingress took the partition");
    if (kept_near == 0) tb_error("no link-up came just before the ingress would take the partition");
    if (align_init_late[0][host] != 0)
      tb_error($sformatf("die A host %0d initial credits changed %0d times after the first cycle of link-up",
                         host, align_init_late[0][host]));
    host_strict_traffic(host, 100);
    edge_credits_home(0, host);
    edge_credits_home(1, host);
  endtask

  // one NP of die A, and the host's link falling a given number of cycles after its header
  task automatic align_np_round(input int host, input int offset, input int kind, output bit sent,
                                output int actual);
    lbn_tb_host_ctl ctl = get_host(0, host);
    lbn_tb_tlp tlp;
    longint taken_before = align_np_taken[0][host];
    longint taken_at;
    longint ack;
    int segments = edge_segments[0][host];
    int acks;
    int cycles = 0;
    case (kind % 4)
      0: tlp = cut_read(0, host, 64);
      1: begin
        tlp = cut_read(0, host, 64);
        tlp.hdr = set_addr(tlp.hdr, hdr_addr(tlp.hdr) | 64'h4);
      end
      2: begin
        tlp = cut_read(0, host, 1024);
        tlp.hdr = set_addr(tlp.hdr, hdr_addr(tlp.hdr) & ~64'hfff);
      end
      default: tlp = make_request(ctl, GEN_CFGRD0, 4);
    endcase
    sb.loss_allowed[0][host] = 1;
    sb.loss_allowed[1][host] = 1;
    ctl.send_queue.push_back(tlp);
    while (align_np_taken[0][host] == taken_before && cycles < 5000) begin
      wait_core(0);
      #(100);
      cycles++;
    end
    if (align_np_taken[0][host] == taken_before) tb_error("the NP was not taken at die A's port");
    taken_at = align_np_taken[0][host];
    align_at(0, taken_at + offset - 2);
    acks = ctrl_sent[1][host][CTRL_DOWN_ACK];
    align_host_down(0, host, 1);
    wait_core(0, 300);
    actual = int'(align_fall[0][host] - taken_at);
    sent = edge_segments[0][host] > segments;
    align_wait_ack(1, host, acks, ack);
    wait_core(0, 100);
    align_host_down(0, host, 0);
    wait_tunnel(host, cycles);
    drain(50_000);
    align_strict(host);
  endtask

  // Host link-downs of die A landing 0 to 3 cycles after the grant of an NP. The grant shows on
  // the lanes, so a sweep of the link-down against the NP's header finds the first offset at
  // which the NP still goes out, and later rounds land on it and the three after it.
  task automatic test_align_np_grant();
    int host = AlignNpHost;
    int first_sent = -1;
    int outside = 0;
    int aligned[4] = '{default: 0};
    int rounds = 0;
    int timeouts;
    int strays;
    bit sent;
    int actual;
    bit seen_sent[AlignNpLast+1];
    bring_up();
    align_read_fill(0, host, 64, 300, "before the link-downs");

    for (int o = AlignNpFirst; o <= AlignNpLast; o++) begin
      align_np_round(host, o, rounds, sent, actual);
      rounds++;
      if (actual != o) tb_error($sformatf("link-down %0d cycles after the header, planned %0d", actual, o));
      seen_sent[o] = sent;
      $display("sweep: link-down %0d cycles after the NP header, NP %s", actual,
               sent ? "sent" : "not sent");
    end
    for (int o = AlignNpLast; o >= AlignNpFirst && seen_sent[o]; o--) first_sent = o;
    if (first_sent < 0 || first_sent == AlignNpFirst) begin
      tb_error($sformatf("the sweep found no first offset at which the NP goes out (%0d)",
                         first_sent));
    end else begin
      for (int rep = 0; rep < AlignNpRepeats; rep++)
        for (int o = first_sent - 1; o <= first_sent + 3; o++) begin
          align_np_round(host, o, rounds, sent, actual);
          rounds++;
          if (sent && actual >= first_sent && actual < first_sent + 4)
            aligned[actual-first_sent]++;
          if (sent != (actual >= first_sent)) outside++;
          $display("round %0d: link-down %0d cycles after the NP header, %0d after the first offset that sends, NP %s",
                   rounds, actual, actual - first_sent, sent ? "sent" : "not sent");
        end
    end
    $display("%0d link-downs after an NP, first offset that sends the NP %0d, link-downs 0 to 3 cycles after the grant %p, %0d rounds off the boundary",
             rounds, first_sent, aligned, outside);
    foreach (aligned[i])
      if (aligned[i] == 0)
        tb_error($sformatf("no link-down landed %0d cycles after an NP's grant", i));

    // the whole tracker and completion ring again, counted by the capacity rule
    align_counters_clear(0, host);
    timeouts = sb.timeout_aborts[0][host];
    strays = sb.stray_count[1][host];
    edge_credits_home(0, host);
    align_read_fill(0, host, 64, 300, "after the link-downs");
    align_read_fill(0, host, 4, TrkEntries + 8, "after the link-downs");
    host_strict_traffic(host, 100);
    align_counters_check(0, host, sb.timeout_aborts[0][host] - timeouts,
                         sb.stray_count[1][host] - strays);
    edge_credits_home(0, host);
    edge_credits_home(1, host);
  endtask

  // Die B's port is held with TLPs with data waiting, then takes every beat from cycle 0, and
  // the host resets the given number of cycles later.
  task automatic align_egress_round(input int host, input int offset, output int since_pick,
                                    output int since_beat, output bit open);
    lbn_tb_host_ctl receiver = get_host(1, host);
    int other = (host + 1) % NumHosts;
    longint released;
    longint reset_seen;
    int acks = ctrl_sent[0][host][CTRL_DOWN_ACK];
    int cycles;
    longint ack;
    receiver.egr_ready_percent = 0;
    sb.loss_allowed[0][host] = 1;
    sb.loss_allowed[1][host] = 1;
    plan_traffic(1, host, 2, PLAN_READS, 256);
    plan_traffic(0, host, 6, PLAN_WRITES, 512);
    plan_traffic(0, other, 12, PLAN_WRITES, 512);
    wait_core(1, 600);
    #(100);
    released = align_cycle[1];
    receiver.egr_ready_percent = 100;
    align_at(1, released + offset);
    open = receiver.egr_open != 0;
    align_host_down(1, host, 1);
    wait_core(1, 4);
    reset_seen = align_reset_rise[1][host];
    since_pick = int'(reset_seen - align_pick[1][host]);
    since_beat = int'(reset_seen - align_beat[1][host]);
    wait_core(1, ReconfigHotResetCycles);
    align_host_down(1, host, 0);
    wait_tunnel(host, cycles);
    align_wait_ack(0, host, acks, ack);
    drain(100_000);
    align_strict(host);
  endtask

  // Host resets of die B while its egress picks and reads TLPs with data for the port, then
  // quiesces while the egress still reads them slowly, then the rings are filled. The port is
  // idle in the cycle the host goes down, so a header offered in that cycle never shows, and
  // resets are counted from one cycle after the offer.
  task automatic test_align_egress_cut();
    int host = AlignEgrHost;
    int picked[4] = '{default: 0};
    int reading = 0;
    int beat_next = 0;
    int busy_quiesces = 0;
    int others_busy = 0;
    int cuts;
    int cycles;
    lbn_tb_host_ctl receiver = get_host(1, host);
    bring_up();
    edge_fill_exact(host, CutIngRingPHdr, CutIngRingPSlots, "before the resets");
    align_read_fill(1, host, 64, 300, "before the resets");

    for (int o = AlignEgrFirst; o <= AlignEgrLast; o++) begin
      int since_pick;
      int since_beat;
      bit open;
      align_egress_round(host, o, since_pick, since_beat, open);
      if (since_pick > 0 && since_pick <= 4) picked[since_pick-1]++;
      if (open) reading++;
      if (since_beat == 1) beat_next++;
      $display("reset %0d cycles after the port was released: %0d cycles after the last header with data was offered, %0d after the last beat taken, TLP %s",
               o, since_pick, since_beat, open ? "open" : "not open");
    end
    $display("die B host %0d resets 1 to 4 cycles after a header with data was offered %p, %0d with a TLP open at the port, %0d right after a beat",
             host, picked, reading, beat_next);
    foreach (picked[i])
      if (picked[i] == 0)
        tb_error($sformatf("no reset landed %0d cycles after die B offered a TLP with data", i + 1));
    if (reading == 0) tb_error("no reset landed while a TLP was open at die B's port");

    // quiesces while die B's port reads the host's writes slowly and the other hosts run
    cuts = 0;
    for (int d = 0; d < NumDies; d++) for (int h = 0; h < NumHosts; h++) cuts += get_host(d, h).egr_cut;
    for (int q = 0; q < AlignEgrQuiesces; q++) begin
      int busy = 0;
      receiver.egr_ready_percent = 20;
      plan_traffic(0, host, 10, PLAN_WRITES, 512);
      for (int h = 0; h < NumHosts; h++) if (h != host) plan_traffic(0, h, 60, PLAN_WRITES, 512);
      wait_core(1, 300 + 37 * q);
      if (receiver.egr_open != 0) busy_quiesces++;
      quiesce_host(host, q % 2 == 0, q % 2 == 1, cycles);
      for (int h = 0; h < NumHosts; h++) if (h != host && get_host(1, h).egr_open != 0) busy++;
      if (busy > 0) others_busy++;
      receiver.egr_ready_percent = 100;
      drain(200_000);
    end
    for (int d = 0; d < NumDies; d++) for (int h = 0; h < NumHosts; h++) cuts -= get_host(d, h).egr_cut;
    $display("%0d quiesces, %0d started with a TLP open at die B host %0d, %0d ended with another host's TLP open at die B, %0d TLPs cut",
             AlignEgrQuiesces, busy_quiesces, host, others_busy, -cuts);
    if (cuts != 0) tb_error($sformatf("%0d TLPs ended with discontinue during the quiesces", -cuts));
    if (busy_quiesces == 0) tb_error("no quiesce started while die B's port was reading a TLP");
    if (others_busy == 0) tb_error("no quiesce ended while another host's TLP was open at die B");

    // die B's egress rings and the credits it gives die A are whole again
    edge_credits_home(0, host);
    edge_fill_exact(host, CutIngRingPHdr, CutIngRingPSlots, "after the resets");
    align_read_fill(1, host, 64, 300, "after the resets");
    host_strict_traffic(host, 100);
    edge_credits_home(0, host);
    edge_credits_home(1, host);
  endtask

  // The runners and decoders of the reconfiguration tests are already running here.
  task automatic run_align_test(input string name, output bit found);
    case (name)
      "align_partition", "align_np_grant", "align_egress_cut": found = 1'b1;
      default: found = 1'b0;
    endcase
    if (!found) return;
    fork
      edge_decode_lanes(0);
      edge_decode_lanes(1);
    join_none
    case (name)
      "align_partition": fork test_align_partition(); join
      "align_np_grant": fork test_align_np_grant(); join
      default: fork test_align_egress_cut(); join
    endcase
  endtask
