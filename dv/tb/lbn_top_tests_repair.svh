  localparam logic [ApbAddrW-1:0] RepairHostState = 16'h0000;
  localparam logic [ApbAddrW-1:0] RepairHostCtrl = 16'h0004;
  localparam logic [ApbAddrW-1:0] RepairPoisonedCount = 16'h0014;
  localparam logic [ApbAddrW-1:0] RepairIngLogInfo = 16'h002c;
  localparam logic [ApbAddrW-1:0] RepairIngLogHdr = 16'h0030;
  localparam logic [ApbAddrW-1:0] RepairDrrQuantum = 16'h0040;
  localparam logic [ApbAddrW-1:0] RepairNakSentCount = 16'h00a8;
  localparam logic [ApbAddrW-1:0] RepairRxReplayCount = 16'h00b0;
  localparam logic [ApbAddrW-1:0] RepairTrkLogInfo = 16'h00c0;
  localparam logic [ApbAddrW-1:0] RepairTrkLogHdr = 16'h00c4;
  localparam logic [ApbAddrW-1:0] RepairReplayTimer = 16'h0110;
  localparam logic [ApbAddrW-1:0] RepairTestCtrl = 16'h0124;

  localparam int RepairStateUp = 1;
  localparam int RepairTunnelUpBit = 4;
  localparam logic [31:0] RepairLogValid = 32'h8000_0000;
  localparam logic [31:0] RepairIngPoisoned = 32'h0000_0002;
  localparam logic [31:0] RepairTrkStray = 32'h0000_0020;

  localparam int RepairSettle = 3000;
  localparam int RepairRejoinLimit = 30_000;
  localparam int RepairLinkLimit = 20_000;
  localparam int RepairReachLimit = 5000;
  localparam int RepairExchangeWait = 200;

  // downs during link training
  localparam int RepairStallNone = 0;
  localparam int RepairStallRx = 1;
  localparam int RepairStallFarCore = 2;
  localparam int RepairTrainingDown = 324;
  localparam int RepairStallTail = 200;
  localparam int RepairRxPulse = 20;
  localparam int RepairFarCoreLead = 100;
  localparam int RepairRxRounds = 14;
  localparam int RepairRxLeadFirst = 640;
  localparam int RepairRxLeadStep = 40;
  localparam int RepairUpReturns[6] = '{0, 2, 5, 12, 40, 150};
  localparam int RepairUpOffsets[6] = '{-40, -16, -8, -4, 0, 4};
  localparam int RepairTogether = 8;
  localparam int RepairFlowWrites = 40;

  // local hot reset against the far die's HOST_DOWN
  localparam int RepairLocalReset = 39;
  localparam int RepairFarReset = 300;
  localparam int RepairDrainFirst = 0;
  localparam int RepairDrainRounds = 36;
  localparam int RepairAlignedSlack = 2;

  // crossed HOST_DOWN
  localparam int RepairCrossRounds = 20;
  localparam int RepairCrossTlps = 150;
  localparam int RepairCrossDrain = 30_000;

  // link reset against HOST_UP
  localparam int RepairShortDown = 60;
  localparam int RepairCoreResetFirst = 34;
  localparam int RepairCoreResetStep = 3;
  localparam int RepairCoreResetRounds = 43;

  // far-host loss with completions presented
  localparam int RepairLossRounds = 4;
  localparam int RepairLossOldReads = 4;
  localparam int RepairLossOldBytes = 408;
  localparam int RepairLossNewReads = 24;
  localparam int RepairLossNewBytes = 64;

  // reads presented across the end of a far drain
  localparam int RepairEdgeRounds = 24;
  localparam int RepairEdgeHost = 1;

  // local completions behind held writes
  localparam int RepairHeldTimeout = 11;
  localparam int RepairHeldWrites = 4;
  localparam int RepairHeldDelivered = 2;
  localparam int RepairHeldCycles = 3000;

  // remote write across a retrain
  localparam int RepairMgmtTimer = 254;
  localparam int RepairMgmtRounds = 14;
  localparam logic [ApbDataW-1:0] RepairMgmtValue = 32'h0000_0415;
  localparam logic [ApbDataW-1:0] RepairMgmtBefore = 32'h0000_0040;
  localparam logic [ApbDataW-1:0] RepairMgmtMarker = 32'h0000_00a5;
  localparam int RepairMgmtHost = 3;

  // quiesce with completions behind posted writes
  localparam int RepairStateQuiesce = 2;
  localparam int RepairQuiesceReads = 2;
  localparam int RepairQuiesceWrites = 24;
  localparam int RepairQuiesceBytes = 512;
  localparam int RepairQuiesceLimit = 20_000;
  localparam int RepairQuiesceFarHdr = 2;
  localparam int RepairQuiesceHeld = 300;
  localparam int RepairQuiesceHoldLimit = 3000;

  localparam logic [DwW-1:0] RepairTailFill = 32'hbad0_0001;

  // cycles before the host's return at which a stalled receiver is released, 0 for after it
  int repair_rx_lead = 0;
  // cycles after the first read of LINK_UP 1 at which the host returns, -1 for a fixed down
  int repair_return_after_up = -1;
  // last stalled round: link up before (-1), with (0) or after (1) the host's return, and the
  // cycles from the receiver's release to the first read of LINK_UP 1
  int repair_link_order = 0;
  longint repair_link_delay = -1;

  // port probes
  longint repair_cycle[NumDies] = '{0, 0};
  bit repair_window[NumDies][NumHosts];
  int repair_cpl_offered[NumDies][NumHosts];
  tlp_hdr_t repair_cpl_first[NumDies][NumHosts];
  bit repair_offer_open[NumDies][NumHosts];
  bit repair_seen_down[NumDies][NumHosts];
  int repair_watch_bytes[NumDies][NumHosts] = '{default: -1};
  int repair_watch_seen[NumDies][NumHosts];
  int repair_far_reset_rises[NumDies][NumHosts];
  int repair_far_link_falls[NumDies][NumHosts];
  longint repair_far_fall_cycle[NumDies][NumHosts];
  longint repair_hot_rise_cycle[NumDies][NumHosts];
  int repair_ing_cpl_far_down[NumDies][NumHosts];
  bit repair_far_reset_q[NumDies][NumHosts];
  bit repair_far_link_q[NumDies][NumHosts];
  bit repair_hot_q[NumDies][NumHosts];
  bit repair_ing_open[NumDies][NumHosts];
  int repair_np_owed_abort[NumDies][NumHosts];
  int repair_np_edge[NumDies][NumHosts];
  int repair_np_in_reset[NumDies][NumHosts];
  int repair_cpl_in_reset[NumDies][NumHosts];
  bit repair_np_prev[NumDies][NumHosts];
  longint repair_p_data_given[NumDies][NumHosts];
  int repair_ing_taken[NumDies][NumHosts][NumClasses];

  for (genvar d = 0; d < NumDies; d++) begin : g_repair_port
    always @(posedge clk_core[d]) begin
      repair_cycle[d]++;
      for (int h = 0; h < NumHosts; h++) begin
        automatic bit down = !host_link_up[d][h] || host_hot_reset[d][h];
        automatic bit offered = host_egr_hdr_valid[d][h] && is_cpl(host_egr_hdr[d][h]);
        automatic bit presented = host_ing_hdr_valid[d][h] &&
            tlp_class_of(host_ing_hdr[d][h]) == CLASS_CPL;

        // counted from the first cycle the port shows the host down, and a completion still
        // offered in that cycle counts as a new offer
        if (repair_window[d][h] && down) repair_seen_down[d][h] = 1;
        if (offered && (!repair_offer_open[d][h] || down) && repair_window[d][h] &&
            repair_seen_down[d][h]) begin
          if (repair_cpl_offered[d][h] == 0) repair_cpl_first[d][h] = host_egr_hdr[d][h];
          repair_cpl_offered[d][h]++;
          if (cpl_byte_count(host_egr_hdr[d][h]) == repair_watch_bytes[d][h])
            repair_watch_seen[d][h]++;
        end
        repair_offer_open[d][h] = offered && !host_egr_hdr_ready[d][h] && !down;

        if (presented && !repair_ing_open[d][h] && !host_far_link_up[d][h])
          repair_ing_cpl_far_down[d][h]++;
        repair_ing_open[d][h] = presented && !host_ing_hdr_ready[d][h];
        repair_p_data_given[d][h] += longint'(host_ing_cred_data_inc[d][h][CLASS_P]);
        if (host_ing_hdr_valid[d][h] && host_ing_hdr_ready[d][h] &&
            tlp_class_of(host_ing_hdr[d][h]) >= 0)
          repair_ing_taken[d][h][tlp_class_of(host_ing_hdr[d][h])]++;

        // reads taken in a loss window, by the far hot reset around them
        if (repair_np_prev[d][h]) begin
          if (host_far_hot_reset[d][h]) repair_np_edge[d][h]++;
          else repair_np_owed_abort[d][h]++;
        end
        repair_np_prev[d][h] = 0;
        if (host_ing_hdr_valid[d][h] && host_ing_hdr_ready[d][h] && !host_far_link_up[d][h] &&
            tlp_class_of(host_ing_hdr[d][h]) == CLASS_NP) begin
          if (host_far_hot_reset[d][h]) repair_np_in_reset[d][h]++;
          else repair_np_prev[d][h] = 1;
        end
        if (host_far_hot_reset[d][h] && host_egr_hdr_valid[d][h] && host_egr_hdr_ready[d][h] &&
            is_cpl(host_egr_hdr[d][h]))
          repair_cpl_in_reset[d][h]++;

        if (host_far_hot_reset[d][h] && !repair_far_reset_q[d][h]) repair_far_reset_rises[d][h]++;
        if (!host_far_link_up[d][h] && repair_far_link_q[d][h]) begin
          repair_far_link_falls[d][h]++;
          repair_far_fall_cycle[d][h] = repair_cycle[d];
        end
        if (host_hot_reset[d][h] && !repair_hot_q[d][h])
          repair_hot_rise_cycle[d][h] = repair_cycle[d];
        repair_far_reset_q[d][h] = host_far_hot_reset[d][h];
        repair_far_link_q[d][h] = host_far_link_up[d][h];
        repair_hot_q[d][h] = host_hot_reset[d][h];
      end
    end
  end

  function automatic bit repair_tunnels_up(input int host_mask);
    for (int h = 0; h < NumHosts; h++)
      if (host_mask[h] && !(host_far_link_up[0][h] && host_far_link_up[1][h])) return 0;
    return 1;
  endfunction

  task automatic repair_wait_tunnels(input int host_mask, input string label);
    int cycles = 0;
    while (!repair_tunnels_up(host_mask) && cycles < RepairRejoinLimit) begin
      wait_core(0);
      cycles++;
    end
    if (cycles >= RepairRejoinLimit)
      tb_error($sformatf("%s: tunnels of hosts %04b not up within %0d cycles (far_link_up A %04b B %04b)",
                         label, host_mask[3:0], RepairRejoinLimit, host_far_link_up[0],
                         host_far_link_up[1]));
  endtask

  task automatic repair_wait_link(input int die, input bit up, input string label);
    logic [ApbDataW-1:0] value;
    int cycles = 0;
    do begin
      reg_read(die, RegLinkStatus, value);
      cycles += 4;
    end while (value[0] != up && cycles < RepairLinkLimit);
    if (value[0] != up)
      tb_error($sformatf("%s: die %s LINK_STATUS.LINK_UP not %0d within %0d cycles", label,
                         die_name(die), up, RepairLinkLimit));
  endtask

  // both dies read STATE UP with TUNNEL_UP set
  task automatic repair_check_up(input int host, input string label);
    logic [ApbDataW-1:0] state;
    for (int d = 0; d < NumDies; d++) begin
      reg_read(d, host_reg(host, RepairHostState), state);
      if (int'(state[1:0]) != RepairStateUp || !state[RepairTunnelUpBit])
        tb_error($sformatf("%s: die %s host %0d HOST_STATE %03h, expected STATE UP and TUNNEL_UP",
                           label, die_name(d), host, state));
    end
  endtask

  // host_far_link_up high on both dies and writes of the host delivered both ways
  task automatic repair_check_flow(input int host, input string label);
    int base[NumDies];
    for (int d = 0; d < NumDies; d++) begin
      if (!host_far_link_up[d][host])
        tb_error($sformatf("%s: host_far_link_up of die %s host %0d low after the return", label,
                           die_name(d), host));
      base[d] = sb.received_class[d][host][CLASS_P];
    end
    sb.allow_loss(0);
    sb.far_up(0, host);
    sb.far_up(1, host);
    plan_traffic(0, host, RepairFlowWrites, PLAN_WRITES, 64);
    plan_traffic(1, host, RepairFlowWrites, PLAN_WRITES, 64);
    drain(RepairCrossDrain);
    for (int d = 0; d < NumDies; d++)
      if (sb.received_class[d][host][CLASS_P] - base[d] != RepairFlowWrites)
        tb_error($sformatf("%s: die %s host %0d received %0d of %0d writes after the return", label,
                           die_name(d), host, sb.received_class[d][host][CLASS_P] - base[d],
                           RepairFlowWrites));
  endtask

  task automatic repair_wait_reads(input int die, input int host, input int base, input int count,
                                   input string label);
    int cycles = 0;
    while (sb.received_class[die][host][CLASS_NP] < base + count && cycles < RepairReachLimit) begin
      wait_core(0);
      cycles++;
    end
    if (sb.received_class[die][host][CLASS_NP] < base + count)
      tb_error($sformatf("%s: %0d of %0d reads reached die %s host %0d", label,
                         sb.received_class[die][host][CLASS_NP] - base, count, die_name(die), host));
  endtask

  task automatic repair_core_reset(input int die);
    #(500);
    rst_core_n[die] = 1'b0;
    sb.core_reset(die);
    for (int h = 0; h < NumHosts; h++) get_host(die, h).link_up = 0;
  endtask

  task automatic repair_core_release(input int die);
    #(333);
    rst_core_n[die] = 1'b1;
    wait_core(die, 4);
    decode_resync();
    for (int h = 0; h < NumHosts; h++) get_host(die, h).link_up = 1;
  endtask

  task automatic repair_all_strict(input int count);
    sb.allow_loss(0);
    for (int d = 0; d < NumDies; d++) for (int h = 0; h < NumHosts; h++) sb.far_up(d, h);
    plan_all(count, PLAN_RANDOM);
    drain(250_000);
  endtask

  // a read with all bytes enabled and the host's own requester ID, so that its completions
  // differ from those of another read only in tag, address and size
  function automatic lbn_tb_tlp repair_read(input lbn_tb_host_ctl ctl, input int bytes);
    lbn_tb_tlp tlp = make_request(ctl, GEN_MRD32, bytes);
    tlp.hdr[63:48] = ctl.requester_id();
    tlp.hdr[39:32] = (bytes > 4) ? 8'hff : 8'h0f;
    return tlp;
  endfunction

  // One read of the host held at the far controller, then a down of the host. The far
  // controller answers right after the down, and no completion of the old read may reach the
  // port until new requests are made. The far die must hold its function in hot reset.
  task automatic repair_down_round(input int die, input int host, input int down_cycles,
                                   input bit hot, input int stall, input string label);
    int far = 1 - die;
    lbn_tb_host_ctl local_ctl = get_host(die, host);
    lbn_tb_host_ctl far_ctl = get_host(far, host);
    int downs = ctrl_sent[die][host][CTRL_HOST_DOWN];
    int acks = ctrl_sent[far][host][CTRL_DOWN_ACK];
    int resets = repair_far_reset_rises[far][host];
    int reads = sb.received_class[far][host][CLASS_NP];
    int tunnels = (stall == RepairStallFarCore) ? 4'hf : (1 << host);
    logic [ApbDataW-1:0] value;
    bit link_at_down = 0;
    bit polling = 1;
    longint released_at = -1;
    longint link_seen = -1;
    longint back_at = -1;
    longint down_at;
    longint lead;

    far_ctl.hold_completions = 1;
    local_ctl.reset_on_link_down = 1;
    local_ctl.send_queue.push_back(repair_read(local_ctl, 64));
    repair_wait_reads(far, host, reads, 1, label);
    wait_core(0, 20);
    if (stall == RepairStallFarCore) sb.allow_loss(1);
    sb.loss_allowed[0][host] = 1;
    sb.loss_allowed[1][host] = 1;

    // A receiver held in reset does not stop a running link, so a short receive reset starts
    // the retrain and a second one, held, stalls the training.
    if (stall == RepairStallRx) begin
      #(500);
      rst_rx_n[die] = 1'b0;
      wait_core(die, RepairRxPulse);
      #(333);
      rst_rx_n[die] = 1'b1;
      repair_wait_link(die, 0, label);
      rst_rx_n[die] = 1'b0;
    end else if (stall == RepairStallFarCore) begin
      repair_core_reset(far);
      wait_core(die, RepairFarCoreLead);
    end

    // The receiver released before the down, so the training may end near the host's return.
    // The wait leaves about six cycles for the LINK_STATUS read and the down.
    if (stall == RepairStallRx && repair_rx_lead > down_cycles) begin
      #(333);
      rst_rx_n[die] = 1'b1;
      released_at = repair_cycle[die];
      wait_core(die, repair_rx_lead - down_cycles - 6);
    end
    if (stall != RepairStallNone) begin
      reg_read(die, RegLinkStatus, value);
      link_at_down = value[0];
    end

    // the down
    wait_core(die);
    #(100);
    repair_cpl_offered[die][host] = 0;
    repair_seen_down[die][host] = 0;
    repair_window[die][host] = 1;
    if (hot) local_ctl.hot_reset = 1;
    else local_ctl.link_up = 0;
    down_at = repair_cycle[die];

    // LINK_STATUS polled through the down of a stalled training
    fork
      begin
        if (stall == RepairStallRx && repair_rx_lead > 0 && repair_rx_lead <= down_cycles) begin
          wait_core(die, down_cycles - repair_rx_lead);
          #(333);
          rst_rx_n[die] = 1'b1;
          released_at = repair_cycle[die];
          if (repair_return_after_up < 0) begin
            wait_core(die, repair_rx_lead);
          end else begin
            while (link_seen < 0 && repair_cycle[die] - released_at < RepairLinkLimit)
              wait_core(die);
            wait_core(die, repair_return_after_up);
          end
        end else begin
          wait_core(die, down_cycles);
        end
        #(100);
        local_ctl.hot_reset = 0;
        local_ctl.link_up = 1;
        far_ctl.hold_completions = 0;
        back_at = repair_cycle[die];
        polling = 0;
      end
      while (stall == RepairStallRx && polling) begin
        reg_read(die, RegLinkStatus, value);
        if (value[0] && link_seen < 0) link_seen = repair_cycle[die];
      end
    join

    // link back after the host
    if (stall != RepairStallNone) begin
      reg_read(die, RegLinkStatus, value);
      $display("%s: LINK_UP %0d when the host went down and %0d when it came back", label,
               link_at_down, value[0]);
      if (stall == RepairStallRx && link_at_down)
        tb_error($sformatf("%s: the link was up when the host went down", label));
      if (stall == RepairStallRx && repair_rx_lead <= 0 && (value[0] || link_seen >= 0))
        tb_error($sformatf("%s: the link was up during the host's down", label));
      if (stall == RepairStallRx && repair_rx_lead <= 0) begin
        wait_core(die, RepairStallTail);
        #(333);
        rst_rx_n[die] = 1'b1;
        released_at = repair_cycle[die];
      end else if (stall == RepairStallFarCore) begin
        wait_core(die, RepairStallTail);
        repair_core_release(far);
      end
      repair_wait_link(die, 1, label);
      if (link_seen < 0) link_seen = repair_cycle[die];
    end
    if (stall == RepairStallRx) begin
      lead = back_at - link_seen;
      repair_link_delay = link_seen - released_at;
      repair_link_order = (lead > RepairTogether) ? -1 : (lead < -RepairTogether) ? 1 : 0;
      $display("%s: host down %0d cycles, receiver released %0d cycles before the host's return, LINK_UP read 1 %0d cycles after the release and %0d cycles before the host's return, %s",
               label, back_at - down_at, back_at - released_at, repair_link_delay, lead,
               (repair_link_order < 0) ? "link up first" :
               (repair_link_order > 0) ? "host back first" : "together");
    end

    wait_core(0, RepairExchangeWait);
    repair_wait_tunnels(tunnels, label);
    wait_core(0, RepairSettle);
    repair_window[die][host] = 0;
    $display("%s: HOST_DOWN sent by die %s %0d, DOWN_ACK by die %s %0d, host_far_hot_reset rises on die %s %0d, completions offered after the down %0d",
             label, die_name(die), ctrl_sent[die][host][CTRL_HOST_DOWN] - downs, die_name(far),
             ctrl_sent[far][host][CTRL_DOWN_ACK] - acks, die_name(far),
             repair_far_reset_rises[far][host] - resets, repair_cpl_offered[die][host]);
    if (repair_cpl_offered[die][host] != 0)
      tb_error($sformatf("%s: %0d completions of requests made before the down offered at die %s host %0d, first %032h",
                         label, repair_cpl_offered[die][host], die_name(die), host,
                         repair_cpl_first[die][host]));
    if (stall != RepairStallFarCore) begin
      if (ctrl_sent[die][host][CTRL_HOST_DOWN] == downs)
        tb_error($sformatf("%s: die %s sent no HOST_DOWN for host %0d", label, die_name(die), host));
      if (ctrl_sent[far][host][CTRL_DOWN_ACK] == acks)
        tb_error($sformatf("%s: die %s sent no DOWN_ACK for host %0d", label, die_name(far), host));
      if (repair_far_reset_rises[far][host] == resets)
        tb_error($sformatf("%s: host_far_hot_reset of die %s host %0d never rose", label,
                           die_name(far), host));
    end
    for (int h = 0; h < NumHosts; h++) if (tunnels[h]) repair_check_up(h, label);
    if (stall == RepairStallRx) repair_check_flow(host, label);

    if (stall == RepairStallFarCore) repair_all_strict(60);
    else host_strict_traffic(host, 100);
  endtask

  task automatic test_repair_host_down_short();
    bring_up();
    repair_down_round(0, 1, 1, 0, RepairStallNone, "link-up low one cycle");
    repair_down_round(0, 1, 1, 1, RepairStallNone, "hot reset one cycle");
    repair_down_round(1, 2, 1, 0, RepairStallNone, "die B link-up low one cycle");
  endtask

  task automatic test_repair_host_down_two();
    bring_up();
    repair_down_round(0, 1, 2, 0, RepairStallNone, "link-up low two cycles");
    repair_down_round(0, 1, 2, 1, RepairStallNone, "hot reset two cycles");
  endtask

  // Die A host 2 goes down while a held receive reset stalls the training. The receiver is
  // released at swept points before the host's fixed return, then at the down with the host back
  // a swept number of cycles after LINK_UP reads 1, then at the down with downs placed around the
  // measured training time.
  task automatic test_repair_host_down_training();
    int orders[3] = '{0, 0, 0};
    longint delay = -1;
    bring_up();
    for (int round = 0; round < RepairRxRounds; round++) begin
      repair_rx_lead = (round == 0) ? 0 : RepairRxLeadFirst - RepairRxLeadStep * (round - 1);
      repair_down_round(0, 2, RepairTrainingDown, 0, RepairStallRx,
                        $sformatf("down during a stalled training, receiver released %0d cycles before the host's return",
                                  repair_rx_lead));
      orders[repair_link_order+1]++;
    end

    for (int i = 0; i < $size(RepairUpReturns); i++) begin
      repair_rx_lead = RepairTrainingDown;
      repair_return_after_up = RepairUpReturns[i];
      repair_down_round(0, 2, RepairTrainingDown, 0, RepairStallRx,
                        $sformatf("down during a stalled training, receiver released at the down, host back %0d cycles after LINK_UP reads 1",
                                  RepairUpReturns[i]));
      orders[repair_link_order+1]++;
      if (delay < 0 || repair_link_delay < delay) delay = repair_link_delay;
    end
    repair_return_after_up = -1;

    for (int i = 0; i < $size(RepairUpOffsets); i++) begin
      repair_rx_lead = int'(delay) + RepairUpOffsets[i];
      repair_down_round(0, 2, repair_rx_lead, 0, RepairStallRx,
                        $sformatf("down during a stalled training, receiver released at the down, host back %0d cycles after the shortest training seen",
                                  RepairUpOffsets[i]));
      orders[repair_link_order+1]++;
    end
    $display("stalled training rounds: link up first %0d, together %0d, host back first %0d",
             orders[0], orders[1], orders[2]);
    if (orders[0] == 0 || orders[1] == 0 || orders[2] == 0)
      tb_error("the sweep missed an ordering of the link's and the host's return");

    repair_down_round(0, 1, RepairTrainingDown, 0, RepairStallFarCore,
                      "down with the far core in reset");
  endtask

  // Die B's host 0 goes down with a read of die A's host 0 held at its controller, and die A's
  // host 0 hot-resets for 39 cycles from a chosen cycle after B's HOST_DOWN left the lanes. The
  // sweep places one reset start on the cycle in which die A learns of the far down.
  task automatic test_repair_host_down_far_drain();
    int host = 0;
    int aligned = 0;
    lbn_tb_host_ctl local_ctl = get_host(0, host);
    lbn_tb_host_ctl far_ctl = get_host(1, host);
    bring_up();
    for (int round = 0; round < RepairDrainRounds; round++) begin
      int offset = RepairDrainFirst + round;
      int reads = sb.received_class[1][host][CLASS_NP];
      int downs = ctrl_sent[1][host][CTRL_HOST_DOWN];
      int cycles = 0;
      longint distance;
      string label = $sformatf("round %0d", round);
      far_ctl.hold_completions = 1;
      local_ctl.send_queue.push_back(repair_read(local_ctl, 64));
      repair_wait_reads(1, host, reads, 1, label);
      wait_core(0, 20);
      sb.loss_allowed[0][host] = 1;
      sb.loss_allowed[1][host] = 1;
      fork
        begin
          wait_core(1);
          #(100);
          far_ctl.hot_reset = 1;
          far_ctl.link_up = 0;
          wait_core(1, RepairFarReset);
          #(100);
          far_ctl.hot_reset = 0;
          far_ctl.link_up = 1;
        end
        begin
          while (ctrl_sent[1][host][CTRL_HOST_DOWN] == downs && cycles < RepairReachLimit) begin
            wait_core(0);
            cycles++;
          end
          wait_core(0, offset);
          #(100);
          repair_cpl_offered[0][host] = 0;
          repair_seen_down[0][host] = 0;
          repair_window[0][host] = 1;
          local_ctl.hot_reset = 1;
          wait_core(0, RepairLocalReset);
          #(100);
          local_ctl.hot_reset = 0;
        end
      join
      far_ctl.hold_completions = 0;
      wait_core(0, RepairExchangeWait);
      repair_wait_tunnels(1 << host, label);
      wait_core(0, RepairSettle);
      repair_window[0][host] = 0;
      distance = repair_hot_rise_cycle[0][host] - repair_far_fall_cycle[0][host];
      if (distance >= -RepairAlignedSlack && distance <= RepairAlignedSlack) aligned++;
      $display("%s: die A hot reset %0d cycles after B's HOST_DOWN on the lanes, %0d cycles from host_far_link_up falling, %0d completions offered after it",
               label, offset, distance, repair_cpl_offered[0][host]);
      if (repair_cpl_offered[0][host] != 0)
        tb_error($sformatf("%s: %0d completions offered at die A host 0 after its hot reset, first %032h",
                           label, repair_cpl_offered[0][host], repair_cpl_first[0][host]));
      repair_check_up(host, label);
      host_strict_traffic(host, 20);
    end
    $display("%0d rounds started the hot reset within %0d cycles of host_far_link_up falling",
             aligned, RepairAlignedSlack);
    if (aligned == 0)
      tb_error("no hot reset started near the cycle die A learned of the far down, the sweep missed");
    host_strict_traffic(host, 100);
  endtask

  // both dies' host 3 go down close together, die A at a swept offset from die B's HOST_DOWN on
  // the lanes, and each comes back 100 to 150 cycles after its own down
  task automatic test_repair_crossed_down();
    int host = 3;
    lbn_tb_host_ctl near_ctl = get_host(0, host);
    lbn_tb_host_ctl far_ctl = get_host(1, host);
    bring_up();
    for (int round = 0; round < RepairCrossRounds; round++) begin
      int back = 100 + (round * 7) % 51;
      int downs = ctrl_sent[1][host][CTRL_HOST_DOWN];
      int acks_a = ctrl_sent[0][host][CTRL_DOWN_ACK];
      int acks_b = ctrl_sent[1][host][CTRL_DOWN_ACK];
      int delivered_a = sb.received_class[0][host][CLASS_P];
      int delivered_b = sb.received_class[1][host][CLASS_P];
      int cycles = 0;
      string label = $sformatf("round %0d", round);
      sb.loss_allowed[0][host] = 1;
      sb.loss_allowed[1][host] = 1;
      fork
        begin
          wait_core(1);
          #(100);
          far_ctl.hot_reset = 1;
          far_ctl.link_up = 0;
          wait_core(1, back);
          #(100);
          far_ctl.hot_reset = 0;
          far_ctl.link_up = 1;
        end
        begin
          while (ctrl_sent[1][host][CTRL_HOST_DOWN] == downs && cycles < RepairReachLimit) begin
            wait_core(0);
            cycles++;
          end
          wait_core(0, round);
          #(100);
          near_ctl.hot_reset = 1;
          near_ctl.link_up = 0;
          wait_core(0, back);
          #(100);
          near_ctl.hot_reset = 0;
          near_ctl.link_up = 1;
        end
      join
      wait_core(0, RepairExchangeWait);
      repair_wait_tunnels(1 << host, label);
      wait_core(0, RepairExchangeWait);
      repair_check_up(host, label);
      sb.allow_loss(0);
      sb.far_up(0, host);
      sb.far_up(1, host);
      plan_traffic(0, host, RepairCrossTlps, PLAN_WRITES, 64);
      plan_traffic(1, host, RepairCrossTlps, PLAN_WRITES, 64);
      drain(RepairCrossDrain);
      $display("%s: die A down %0d cycles after B's HOST_DOWN on the lanes, up after %0d, DOWN_ACK A %0d B %0d, writes delivered A %0d B %0d",
               label, round, back, ctrl_sent[0][host][CTRL_DOWN_ACK] - acks_a,
               ctrl_sent[1][host][CTRL_DOWN_ACK] - acks_b,
               sb.received_class[0][host][CLASS_P] - delivered_a,
               sb.received_class[1][host][CLASS_P] - delivered_b);
      if (sb.received_class[0][host][CLASS_P] - delivered_a != RepairCrossTlps ||
          sb.received_class[1][host][CLASS_P] - delivered_b != RepairCrossTlps)
        tb_error($sformatf("%s: writes delivered A %0d B %0d of %0d each way", label,
                           sb.received_class[0][host][CLASS_P] - delivered_a,
                           sb.received_class[1][host][CLASS_P] - delivered_b, RepairCrossTlps));
      if (error_count > 0) break;
    end
  endtask

  // Die B's core reset, its hosts come up again, and while the link still trains host 1 of
  // die A goes down and comes back, so die A's HOST_UP for it is due at the link reset.
  task automatic test_repair_host_up_link_reset();
    int host = 1;
    lbn_tb_host_ctl ctl = get_host(0, host);
    logic [ApbDataW-1:0] value;
    bring_up();
    sb.allow_loss(1);
    repair_core_reset(1);
    wait_core(0, 20);
    repair_core_release(1);
    repair_wait_link(0, 0, "far core reset");

    wait_core(0, 20);
    #(100);
    ctl.hot_reset = 1;
    ctl.link_up = 0;
    wait_core(0, RepairShortDown);
    #(100);
    ctl.hot_reset = 0;
    ctl.link_up = 1;
    reg_read(0, RegLinkStatus, value);
    if (value[0]) tb_error("the link was up again before host 1 of die A came back");

    repair_wait_tunnels(4'hf, "after the link reset");
    wait_core(0, RepairExchangeWait);
    for (int h = 0; h < NumHosts; h++) repair_check_up(h, "after the link reset");
    if (error_count > 0) return;
    repair_all_strict(60);
  endtask

  // Host 0 of die A goes down, and die A's core is reset 34 to 160 cycles later, so die B
  // may hold host 0 in DOWN with its HOST_UP due at the link reset.
  task automatic test_repair_host_up_far_reset();
    int host = 0;
    lbn_tb_host_ctl ctl = get_host(0, host);
    bring_up();
    for (int round = 0; round < RepairCoreResetRounds; round++) begin
      int lead = RepairCoreResetFirst + round * RepairCoreResetStep;
      int rises = repair_far_reset_rises[1][host];
      string label = $sformatf("core reset %0d cycles after the down", lead);
      sb.allow_loss(1);
      wait_core(0);
      #(100);
      ctl.hot_reset = 1;
      ctl.link_up = 0;
      wait_core(0, lead);
      $display("%s: host_far_hot_reset of die B host 0 rose %0d times before it", label,
               repair_far_reset_rises[1][host] - rises);
      repair_core_reset(0);
      ctl.hot_reset = 0;
      wait_core(0, 20);
      repair_core_release(0);

      repair_wait_tunnels(4'hf, label);
      wait_core(0, RepairExchangeWait);
      for (int h = 0; h < NumHosts; h++) repair_check_up(h, label);
      if (error_count > 0) break;
      repair_all_strict(10);
    end
  endtask

  // Die A's host 2 loses its link with four reads held by die B's controller, which presents
  // their completions once host_far_link_up falls and until host_far_hot_reset rises. After
  // the rejoin 24 new reads reuse the tracker entries, and none may receive an old completion.
  task automatic test_repair_far_loss_cpl();
    int host = 2;
    int presented = 0;
    lbn_tb_host_ctl requester = get_host(0, host);
    lbn_tb_host_ctl completer = get_host(1, host);
    int split = completer.cpl_split_bytes;
    completer.cpl_split_bytes = MaxReadBytes;
    completer.present_until_far_reset = 1;
    requester.reset_on_link_down = 1;
    bring_up();
    for (int round = 0; round < RepairLossRounds; round++) begin
      int reads = sb.received_class[1][host][CLASS_NP];
      int offered = repair_ing_cpl_far_down[1][host];
      int cycles = 0;
      string label = $sformatf("round %0d", round);
      completer.hold_completions = 1;
      repeat (RepairLossOldReads)
        requester.send_queue.push_back(repair_read(requester, RepairLossOldBytes));
      repair_wait_reads(1, host, reads, RepairLossOldReads, label);
      wait_core(0, 50);
      sb.loss_allowed[0][host] = 1;
      sb.loss_allowed[1][host] = 1;
      repair_watch_seen[0][host] = 0;
      repair_watch_bytes[0][host] = RepairLossOldBytes;
      repair_seen_down[0][host] = 0;
      repair_window[0][host] = 1;

      wait_core(0);
      #(100);
      requester.link_up = 0;
      while (host_far_link_up[1][host] && cycles < RepairReachLimit) begin
        wait_core(1);
        cycles++;
      end
      completer.hold_completions = 0;
      while (!host_far_hot_reset[1][host] && cycles < RepairReachLimit) begin
        wait_core(1);
        cycles++;
      end
      offered = repair_ing_cpl_far_down[1][host] - offered;
      presented += offered;
      wait_core(0, 100);
      #(100);
      requester.link_up = 1;
      repeat (RepairLossNewReads)
        requester.send_queue.push_back(repair_read(requester, RepairLossNewBytes));
      repair_wait_tunnels(1 << host, label);
      sb.allow_loss(0);
      sb.far_up(0, host);
      sb.far_up(1, host);
      drain(50_000);
      repair_window[0][host] = 0;
      repair_watch_bytes[0][host] = -1;
      $display("%s: die B presented %0d completions while its tunnel was down, %0d of %0d bytes reached die A host 2 after the rejoin",
               label, offered, repair_watch_seen[0][host], RepairLossOldBytes);
      if (repair_watch_seen[0][host] != 0)
        tb_error($sformatf("%s: %0d completions of the abandoned %0d-byte reads reached die A host %0d after the rejoin",
                           label, repair_watch_seen[0][host], RepairLossOldBytes, host));
    end
    if (presented == 0)
      tb_error("die B's controller presented no completion during the drain, the stimulus missed");
    // the closing traffic has reads above Max_Payload_Size, which need split completions
    completer.present_until_far_reset = 0;
    completer.cpl_split_bytes = split;
    host_strict_traffic(host, 100);
  endtask

  // Die A's host goes down while die B's controller presents reads at a later cycle of die B's
  // loss window in every round. A read taken before the last cycle ahead of host_far_hot_reset
  // must get its Completer Abort before the reset rises. The others are ended by the reset, and
  // no completion may reach die B's host while it is high.
  task automatic test_repair_np_window_end();
    int host = RepairEdgeHost;
    lbn_tb_host_ctl downer = get_host(0, host);
    lbn_tb_host_ctl requester = get_host(1, host);
    requester.present_in_far_loss = 1;
    requester.ing_valid_percent = 100;
    downer.reset_on_link_down = 1;
    bring_up();
    for (int round = 0; round < RepairEdgeRounds; round++) begin
      int cycles = 0;
      string label = $sformatf("round %0d", round);
      sb.loss_allowed[0][host] = 1;
      sb.loss_allowed[1][host] = 1;
      wait_core(0);
      #(100);
      downer.link_up = 0;
      while (host_far_link_up[1][host] && cycles < RepairReachLimit) begin
        wait_core(1);
        cycles++;
      end
      wait_core(1, round);
      requester.send_queue.push_back(repair_read(requester, 4));
      wait_core(1, 2);
      requester.send_queue.push_back(repair_read(requester, 4));
      wait_core(1, 6);
      requester.send_queue.push_back(repair_read(requester, 4));
      while (!host_far_hot_reset[1][host] && cycles < RepairReachLimit) begin
        wait_core(1);
        cycles++;
      end
      if (!host_far_hot_reset[1][host])
        tb_error($sformatf("%s: host_far_hot_reset of die B host %0d never rose", label, host));
      wait_core(0, 100);
      downer.link_up = 1;
      repair_wait_tunnels(1 << host, label);
      sb.allow_loss(0);
      sb.far_up(0, host);
      sb.far_up(1, host);
      drain(20_000);
      if (error_count > 0) break;
    end
    requester.present_in_far_loss = 0;
    $display("die B host %0d: reads taken in its loss windows, %0d before the last cycle ahead of host_far_hot_reset, %0d in that cycle, %0d with the reset high, %0d completions offered with it high",
             host, repair_np_owed_abort[1][host], repair_np_edge[1][host],
             repair_np_in_reset[1][host], repair_cpl_in_reset[1][host]);
    if (repair_cpl_in_reset[1][host] != 0)
      tb_error($sformatf("%0d completions reached die B host %0d while its host_far_hot_reset was high",
                         repair_cpl_in_reset[1][host], host));
    if (repair_np_owed_abort[1][host] == 0 || repair_np_edge[1][host] == 0 ||
        repair_np_in_reset[1][host] == 0)
      tb_error("the reads missed a part of the loss window, the stimulus needs retiming");
    host_strict_traffic(host, 100);
  endtask

  // Die A host 1 has two P header credits and returns none, so two of four writes from die B
  // wait in its egress store. A read that times out and a read across a 4 KB boundary must
  // still be answered by the deadline.
  task automatic test_repair_local_cpl_held_writes();
    int host = 1;
    int delivered;
    int writes_at_ca = -1;
    int writes_at_ur = -1;
    int waited = 0;
    longint bound = sb.ref_model.timeout_max_cycles(RepairHeldTimeout, 1);
    longint ca_cycles = -1;
    longint ur_cycles = -1;
    lbn_tb_host_ctl requester = get_host(0, host);
    lbn_tb_host_ctl far_ctl = get_host(1, host);
    lbn_tb_tlp timed;
    lbn_tb_tlp refused;
    logic [63:0] addr;
    logic [ApbDataW-1:0] value;
    requester.egr_cred_hdr_init[CLASS_P]  = 2;
    requester.egr_cred_data_init[CLASS_P] = 0;
    requester.hold_credits = 1;
    far_ctl.silent = 1;
    sb.far_silent[0][host] = 1;
    bring_up();
    reg_write(0, RepairTestCtrl, 1);
    reg_write(0, host_reg(host, RegCplTimeout), RepairHeldTimeout);
    reg_write(0, RegCommit, 1);
    wait_core(0, 200);

    delivered = sb.received_class[0][host][CLASS_P];
    repeat (RepairHeldWrites) far_ctl.send_queue.push_back(make_request(far_ctl, GEN_MWR32, 32));
    wait_core(0, 500);
    if (sb.received_class[0][host][CLASS_P] - delivered != RepairHeldDelivered)
      tb_error($sformatf("%0d writes delivered with two P header credits, expected %0d",
                         sb.received_class[0][host][CLASS_P] - delivered, RepairHeldDelivered));

    timed = repair_read(requester, 4);
    refused = repair_read(requester, 8);
    addr = hdr_addr(refused.hdr) | 64'hffc;
    refused.hdr = set_addr(refused.hdr, addr);
    requester.send_queue.push_back(timed);
    requester.send_queue.push_back(refused);

    while ((ca_cycles < 0 || ur_cycles < 0) && waited < RepairHeldCycles) begin
      wait_core(0);
      waited++;
      if (host_egr_hdr_valid[0][host] && is_cpl(host_egr_hdr[0][host])) begin
        if (ca_cycles < 0 && timed.ingress_time != 0 &&
            cpl_tag(host_egr_hdr[0][host]) == req_tag(timed.hdr) &&
            cpl_status(host_egr_hdr[0][host]) == CplStatusCa) begin
          ca_cycles = longint'(($time - timed.ingress_time) / CorePeriodPs);
          writes_at_ca = sb.received_class[0][host][CLASS_P] - delivered;
        end
        if (ur_cycles < 0 && refused.ingress_time != 0 &&
            cpl_tag(host_egr_hdr[0][host]) == req_tag(refused.hdr) &&
            cpl_status(host_egr_hdr[0][host]) == CplStatusUr) begin
          ur_cycles = longint'(($time - refused.ingress_time) / CorePeriodPs);
          writes_at_ur = sb.received_class[0][host][CLASS_P] - delivered;
        end
      end
    end
    if (waited < RepairHeldCycles) wait_core(0, RepairHeldCycles - waited);
    $display("die A host 1: Completer Abort offered %0d cycles after its read, UR %0d cycles, bound %0d, writes delivered by then %0d and %0d",
             ca_cycles, ur_cycles, bound, writes_at_ca, writes_at_ur);
    if (!requester.idle_between(
            timed.ingress_time + time'(bound - DeadlineIdleCycles) * CorePeriodPs,
            timed.ingress_time + time'(bound) * CorePeriodPs))
      tb_error("die A host 1 was not idle in the last 192 cycles before the bound");
    if (ca_cycles < 0 || ca_cycles > bound)
      tb_error($sformatf("Completer Abort of the timed-out read offered at %0d cycles, bound %0d",
                         ca_cycles, bound));
    if (ur_cycles < 0 || ur_cycles > bound)
      tb_error($sformatf("UR of the read across 4 KB offered at %0d cycles, bound %0d", ur_cycles,
                         bound));
    if (sb.received_class[0][host][CLASS_P] - delivered != RepairHeldDelivered)
      tb_error("the held writes did not stay held while the P credits were held");

    requester.hold_credits = 0;
    drain(50_000);
    reg_read(0, host_reg(host, RegTimeoutCount), value);
    if (value[15:0] != 16'd1) tb_error($sformatf("TIMEOUT_COUNT reads %0d, expected 1", value[15:0]));
    far_ctl.silent = 0;
    sb.far_silent[0][host] = 0;
  endtask

  // die A writes die B's DRR_QUANTUM of host 3 through the remote window while a receive
  // reset of one die makes both retrain a few cycles after the request left
  task automatic test_repair_mgmt_retrain();
    logic [ApbAddrW-1:0] target = host_reg(RepairMgmtHost, RepairDrrQuantum);
    bring_up();
    reg_write(0, RepairReplayTimer, RepairMgmtTimer);
    reg_write(0, RegCommit, 1);
    wait_core(0, 200);
    for (int round = 0; round < RepairMgmtRounds; round++) begin
      int reset_die = round % 2;
      int delay = round - reset_die;
      int hold = 5 + (round * 5) % 31;
      int sent;
      int waited = 0;
      int cycles = 0;
      logic [ApbDataW-1:0] value = RepairMgmtValue + ApbDataW'(round);
      logic [ApbDataW-1:0] rdata;
      logic [ApbDataW-1:0] far_value;
      bit err = 0;
      time start;
      string label = $sformatf("round %0d", round);
      reg_write(1, target, RepairMgmtBefore);
      sent = mgmt_sent(0);
      fork
        begin
          start = $time;
          reg_access(0, 1'b1, RegRemote | target, value, rdata, err);
          cycles = int'(($time - start) / CorePeriodPs);
        end
        begin
          while (mgmt_sent(0) == sent && waited < RepairReachLimit) begin
            wait_core(0);
            waited++;
          end
          wait_core(0, delay);
          #(500);
          rst_rx_n[reset_die] = 1'b0;
          wait_core(0, hold);
          #(333);
          rst_rx_n[reset_die] = 1'b1;
        end
      join
      repair_wait_link(0, 1, label);
      repair_wait_link(1, 1, label);
      reg_read(1, target, far_value);
      $display("%s: rst_rx_n of die %s low %0d cycles from %0d cycles after the request left, access ended after %0d cycles with PSLVERR %0d, die B reads %03h",
               label, die_name(reset_die), hold, delay, cycles, err, far_value);
      if (waited >= RepairReachLimit) tb_error($sformatf("%s: no MGMT request seen on the lanes", label));
      if (err && cycles < 5 * RepairMgmtTimer)
        tb_error($sformatf("%s: PSLVERR after %0d cycles, before five REPLAY_TIMER periods%s",
                           label, cycles, (far_value == value) ? ", and die B applied the write" : ""));
      if (!err && far_value != value)
        tb_error($sformatf("%s: write of %03h completed but die B reads %03h", label, value,
                           far_value));

      // a late copy must not be applied over a newer local write
      reg_write(1, target, RepairMgmtMarker);
      wait_core(0, 3 * RepairMgmtTimer);
      reg_read(1, target, far_value);
      if (far_value != RepairMgmtMarker)
        tb_error($sformatf("%s: die B reads %03h after a local write of %03h, a copy was applied again",
                           label, far_value, RepairMgmtMarker));
    end
    reg_write(1, target, 64);
    drain(50_000);
  endtask

  // 1 to 9 DW writes whose last beat carries nonzero DWs past the Length
  task automatic test_repair_unused_dw();
    bring_up();
    for (int d = 0; d < NumDies; d++)
      for (int h = 0; h < NumHosts; h++) begin
        lbn_tb_host_ctl ctl = get_host(d, h);
        for (int length = 1; length <= 9; length++) begin
          lbn_tb_tlp tlp = make_request(ctl, (length % 2) ? GEN_MWR32 : GEN_MWR64, 4 * length);
          if (length % BeatDw == 0) continue;
          tlp.tail_fill = RepairTailFill;
          ctl.send_queue.push_back(tlp);
        end
      end
    drain(50_000);
  endtask

  task automatic repair_log_check(input int die, input logic [ApbAddrW-1:0] info_addr,
                                  input logic [ApbAddrW-1:0] hdr_addr, input logic [31:0] info,
                                  input tlp_hdr_t hdr, input string label);
    logic [ApbDataW-1:0] value;
    reg_read(die, info_addr, value);
    if (value != info)
      tb_error($sformatf("%s: die %s log info %08h, expected %08h", label, die_name(die), value,
                         info));
    for (int n = 0; n < 4; n++) begin
      reg_read(die, hdr_addr + ApbAddrW'(4 * n), value);
      if (value != hdr[32*n+:32])
        tb_error($sformatf("%s: die %s log header DW%0d %08h, expected %08h", label,
                           die_name(die), n, value, hdr[32*n+:32]));
    end
  endtask

  // one poisoned write on a die fresh from reset
  task automatic test_repair_ing_log_poisoned();
    int host = 2;
    lbn_tb_host_ctl ctl = get_host(0, host);
    lbn_tb_tlp tlp = make_request(ctl, GEN_MWR64, 64);
    logic [ApbDataW-1:0] value;
    bring_up();
    repair_log_check(0, host_reg(host, RepairIngLogInfo), host_reg(host, RepairIngLogHdr), '0, '0,
                     "before the write");
    tlp.hdr[14] = 1'b1;
    ctl.send_queue.push_back(tlp);
    drain(20_000);
    repair_log_check(0, host_reg(host, RepairIngLogInfo), host_reg(host, RepairIngLogHdr),
                     RepairLogValid | RepairIngPoisoned, tlp.hdr, "after one poisoned write");
    reg_read(0, host_reg(host, RepairPoisonedCount), value);
    if (value[15:0] != 16'd1)
      tb_error($sformatf("POISONED_COUNT reads %0d, expected 1", value[15:0]));
  endtask

  function automatic lbn_tb_tlp repair_stray(input int die, input int host, input int length_dw,
                                             input int tag);
    lbn_tb_tlp cpl = new();
    cpl.die = die;
    cpl.host = host;
    cpl.hdr[31:29] = (length_dw > 0) ? FmtData3Dw : FmtNoData3Dw;
    cpl.hdr[28:24] = TypeCpl;
    cpl.hdr[9:0] = 10'(length_dw);
    cpl.hdr[63:48] = get_host(die, host).requester_id();
    cpl.hdr[43:32] = 12'((length_dw > 0) ? length_dw * 4 : 4);
    cpl.hdr[95:80] = get_host(1 - die, host).requester_id();
    cpl.hdr = set_cpl_tag(cpl.hdr, 10'(tag));
    fill_payload(cpl, length_dw);
    return cpl;
  endfunction

  // two stray completions toward die B's tracker, each logged with its own header
  task automatic test_repair_trk_log();
    int host = 1;
    lbn_tb_tlp strays[2];
    strays[0] = repair_stray(0, host, 2, TagBase + 17);
    strays[1] = repair_stray(0, host, 0, TagBase + TrkEntries - 3);
    bring_up();
    repair_log_check(1, RepairTrkLogInfo, RepairTrkLogHdr, '0, '0, "before any event");
    for (int i = 0; i < 2; i++) begin
      get_host(0, host).send_queue.push_back(strays[i]);
      drain(20_000);
      repair_log_check(1, RepairTrkLogInfo, RepairTrkLogHdr,
                       RepairLogValid | RepairTrkStray | 32'(host), strays[i].hdr,
                       $sformatf("after stray completion %0d", i + 1));
    end
  endtask

  // flits toward die B hit by short bursts; die A counts every new NAK identifier of die B
  task automatic test_repair_rx_replay_count();
    int naks;
    logic [ApbDataW-1:0] count_a;
    logic [ApbDataW-1:0] sent_b;
    bring_up();
    naks = g_die[1].u_mon.nak_events;
    for (int h = 0; h < NumHosts; h++) plan_traffic(0, h, 300, PLAN_WRITES);
    for (int i = 0; i < 4; i++) begin
      wait_core(0, 1500);
      g_die[0].u_phy.start_burst(2, 2);
    end
    drain(250_000);
    wait_core(0, 500);
    naks = g_die[1].u_mon.nak_events - naks;
    reg_read(0, RepairRxReplayCount, count_a);
    reg_read(1, RepairNakSentCount, sent_b);
    $display("die B sent %0d NAK identifiers (NAK_SENT_COUNT %0d), die A RX_REPLAY_COUNT %0d", naks,
             sent_b, count_a);
    if (naks == 0) tb_error("die B sent no NAK, the bursts missed");
    if (count_a != ApbDataW'(naks))
      tb_error($sformatf("die A RX_REPLAY_COUNT %0d for %0d NAK events received", count_a, naks));
  endtask

  // Die B host 0 has two reads held at die A's controller when die A starts a quiesce. Die B's
  // controller then returns no P credits for a while, so the writes that die A's controller
  // queues fill both stores and wait at the controller beyond its P data credits, with the
  // completions of the reads queued behind them.
  task automatic test_repair_quiesce_held_cpl();
    int host = 0;
    int reads;
    int cycles = 0;
    int cpls = 0;
    int waiting = 0;
    int waiting_seen = 0;
    int covered_fewest = RepairQuiesceWrites;
    int released = -1;
    int write_slots = data_units(RepairQuiesceBytes / 4);
    int writes_base;
    int cpls_base;
    int cpls_taken_base;
    int writes_taken_base;
    longint given_base;
    longint start;
    bit started = 0;
    bit done = 0;
    bit watching = 1;
    lbn_tb_host_ctl responder = get_host(0, host);
    lbn_tb_host_ctl reader = get_host(1, host);
    logic [ApbDataW-1:0] state_a;
    logic [ApbDataW-1:0] state_b;
    responder.hold_completions = 1;
    reader.egr_cred_hdr_init[CLASS_P] = RepairQuiesceFarHdr;
    bring_up();
    reads = sb.received_class[0][host][CLASS_NP];
    repeat (RepairQuiesceReads) reader.send_queue.push_back(repair_read(reader, 64));
    repair_wait_reads(0, host, reads, RepairQuiesceReads, "quiesce");
    wait_core(0, 50);

    // P data credits counted at the port from here, all of them with the controller
    if (responder.ing_cred_data[CLASS_P] != int'(host_ing_cred_data_init[0][host][CLASS_P]))
      tb_error($sformatf("die A host 0 holds %0d P data credits before the writes, initial %0d",
                         responder.ing_cred_data[CLASS_P],
                         host_ing_cred_data_init[0][host][CLASS_P]));
    given_base = repair_p_data_given[0][host];
    cpls_taken_base = repair_ing_taken[0][host][CLASS_CPL];
    writes_taken_base = repair_ing_taken[0][host][CLASS_P];
    writes_base = sb.received_class[1][host][CLASS_P];
    cpls_base = sb.received_class[1][host][CLASS_CPL];

    reg_write(0, host_reg(host, RepairHostCtrl), 1);
    reader.hold_credits = 1;
    repeat (RepairQuiesceWrites)
      responder.send_queue.push_back(make_request(responder, GEN_MWR32, RepairQuiesceBytes));
    wait_core(0);
    responder.cpls_in_order = 1;
    responder.hold_completions = 0;
    wait_core(0, 2);
    foreach (responder.send_queue[i]) if (is_cpl(responder.send_queue[i].hdr)) cpls++;
    if (cpls < RepairQuiesceReads)
      tb_error($sformatf("%0d completions queued behind the writes at die A, expected at least %0d",
                         cpls, RepairQuiesceReads));

    // A cycle counts as waiting when every write that the credits given since the baseline
    // cover has crossed the port, some writes are left, and no completion has crossed yet.
    start = repair_cycle[0];
    fork
      while (watching) begin
        longint slots = longint'(host_ing_cred_data_init[0][host][CLASS_P]) +
            repair_p_data_given[0][host] - given_base;
        int covered = int'(slots / write_slots);
        if (covered < RepairQuiesceWrites &&
            repair_ing_taken[0][host][CLASS_P] - writes_taken_base >= covered &&
            repair_ing_taken[0][host][CLASS_CPL] == cpls_taken_base) begin
          waiting++;
          if (covered < covered_fewest) covered_fewest = covered;
        end
        wait_core(0);
      end
      begin
        while (!done && cycles < RepairQuiesceLimit) begin
          int earlier = waiting;
          reg_read(0, host_reg(host, RepairHostState), state_a);
          if (host_state(state_a) == RepairStateQuiesce && waiting > earlier) waiting_seen++;
          reg_read(1, host_reg(host, RepairHostState), state_b);
          if (host_state(state_a) != RepairStateUp) started = 1;
          cycles = int'(repair_cycle[0] - start);
          if (reader.hold_credits &&
              (waiting >= RepairQuiesceHeld || cycles >= RepairQuiesceHoldLimit)) begin
            reader.hold_credits = 0;
            released = cycles;
          end
          done = started && !reader.hold_credits && host_state(state_a) == RepairStateUp &&
              host_state(state_b) == RepairStateUp;
        end
        watching = 0;
      end
    join
    reader.hold_credits = 0;
    $display("quiesce of host 0: writes waited beyond P data credits with %0d completions behind them for %0d cycles, %0d reads of QUIESCE among them, fewest writes covered %0d of %0d, P credits of die B released after %0d cycles, quiesce ended %0d after about %0d cycles (HOST_STATE A %03h B %03h)",
             cpls, waiting, waiting_seen, covered_fewest, RepairQuiesceWrites, released, done,
             cycles, state_a, state_b);
    if (waiting == 0)
      tb_error("the writes never waited for P data credits at die A with the completions behind them");
    else if (waiting_seen == 0)
      tb_error("die A never read HOST_STATE QUIESCE while the writes waited for P data credits");
    if (!started) tb_error("die A never left UP after the quiesce write");
    if (!done)
      tb_error($sformatf("quiesce of host 0 not finished after %0d cycles (HOST_STATE A %03h B %03h)",
                         RepairQuiesceLimit, state_a, state_b));
    if (!done) return;

    drain(100_000);
    $display("die B host 0 received %0d writes and %0d completions after the quiesce write",
             sb.received_class[1][host][CLASS_P] - writes_base,
             sb.received_class[1][host][CLASS_CPL] - cpls_base);
    if (sb.received_class[1][host][CLASS_P] - writes_base != RepairQuiesceWrites ||
        sb.received_class[1][host][CLASS_CPL] - cpls_base != cpls)
      tb_error($sformatf("die B host 0 received %0d writes and %0d completions, expected %0d and %0d",
                         sb.received_class[1][host][CLASS_P] - writes_base,
                         sb.received_class[1][host][CLASS_CPL] - cpls_base, RepairQuiesceWrites,
                         cpls));
    repair_check_up(host, "after the quiesce");
    responder.cpls_in_order = 0;
    host_strict_traffic(host, 100);
  endtask

  task automatic run_repair_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "host_down_short": fork test_repair_host_down_short(); join
      "host_down_two": fork test_repair_host_down_two(); join
      "host_down_training": fork test_repair_host_down_training(); join
      "host_down_far_drain": fork test_repair_host_down_far_drain(); join
      "crossed_down": fork test_repair_crossed_down(); join
      "host_up_link_reset": fork test_repair_host_up_link_reset(); join
      "host_up_far_reset": fork test_repair_host_up_far_reset(); join
      "far_loss_cpl": fork test_repair_far_loss_cpl(); join
      "np_window_end": fork test_repair_np_window_end(); join
      "local_cpl_held_writes": fork test_repair_local_cpl_held_writes(); join
      "mgmt_retrain_write": fork test_repair_mgmt_retrain(); join
      "unused_dw": fork test_repair_unused_dw(); join
      "ing_log_poisoned": fork test_repair_ing_log_poisoned(); join
      "trk_log_header": fork test_repair_trk_log(); join
      "rx_replay_count": fork test_repair_rx_replay_count(); join
      "quiesce_held_cpl": fork test_repair_quiesce_held_cpl(); join
      default: found = 1'b0;
    endcase
  endtask
