  localparam logic [31:0] FarlossMark = 32'h0000_000b;
  localparam logic [15:0] FarlossCompleter = 16'hfa11;
  localparam logic [ApbAddrW-1:0] FarlossLateCplCount = 16'h0020;
  localparam int FarlossFirstCycles = 2;
  localparam int FarlossLastCycles = 16;
  localparam int FarlossMinPhase = 4;
  localparam int FarlossPhaseNps = 3;
  localparam int FarlossNpReserve = 12;
  localparam int FarlossFinalStep = 3;
  localparam int FarlossLead = 40;
  localparam int FarlossAfter = 20;
  localparam int FarlossLimit = 60_000;
  // the drain timer runs from the far-lost pulse, a few cycles ahead of host_far_link_up
  localparam int FarlossDrainTime = 4096;
  localparam int FarlossTimerSlack = 64;

  // phases of a loss window on the surviving die
  localparam int FarlossFirst = 0;
  localparam int FarlossDrain = 1;
  localparam int FarlossHot = 2;
  localparam int FarlossReinit = 3;
  localparam int FarlossBack = 4;
  localparam int FarlossLast = 5;
  localparam int FarlossPhases = 6;
  localparam int FarlossNeedAll = 6'b10_1111;
  localparam int FarlossNeedReset = 6'b10_0111;
  localparam int FarlossNeedLocal = 6'b01_0001;
  localparam int FarlossNeedOpen = 6'b00_0011;

  function automatic string farloss_phase_name(input int phase);
    case (phase)
      FarlossFirst: return "first cycles";
      FarlossDrain: return "drain";
      FarlossHot: return "host_far_hot_reset before DOWN_ACK";
      FarlossReinit: return "after DOWN_ACK";
      FarlossBack: return "after the local down";
      default: return "last cycles";
    endcase
  endfunction

  // surviving die and host, and the window as seen at its port
  int farloss_die = 1;
  int farloss_host = 0;
  bit farloss_armed = 0;
  longint farloss_cycle[NumDies];
  longint farloss_fall;
  longint farloss_hot;
  longint farloss_ack;
  longint farloss_rise;
  longint farloss_down;
  longint farloss_back;
  int farloss_acks;
  int farloss_now = -1;
  bit farloss_both_high;
  bit farloss_streaming = 0;
  bit farloss_final = 0;
  int farloss_final_count = 0;
  int farloss_round_first = 0;
  int farloss_cpl_first = 0;
  int farloss_head = -1;
  int farloss_phase_p[FarlossPhases];
  int farloss_phase_np[FarlossPhases];
  int farloss_crossed;

  // marked requests of the surviving controller, indexed by the sequence number in their address
  lbn_tb_tlp farloss_tlp[$];
  int farloss_phase_of[$];
  longint farloss_window_at[$];
  longint farloss_taken_at[$];
  int farloss_answers[$];
  longint farloss_answer_at[$];
  logic [2:0] farloss_status[$];
  bit farloss_ended[$];
  bit farloss_seen_far[$];

  // nps offered in the window by tag: taken and not answered, answered, ended by a local down
  int farloss_np_open[int];
  int farloss_np_closed[int];
  int farloss_np_reset[int];

  // completions offered for reads of the lost host, with a completer ID no other TLP uses
  lbn_tb_tlp farloss_cpl[$];
  int farloss_cpl_phase[$];
  longint farloss_cpl_taken[$];
  int farloss_cpl_crossed;

  function automatic int farloss_seq(input tlp_hdr_t hdr);
    int seq;
    if (!(tlp_class_of(hdr) inside {CLASS_P, CLASS_NP}) || !hdr_is_4dw(hdr) || is_msg(hdr))
      return -1;
    if (hdr_addr(hdr) [63:32] != FarlossMark) return -1;
    seq = int'(hdr_addr(hdr) [31:12]);
    return (seq < farloss_tlp.size()) ? seq : -1;
  endfunction

  function automatic int farloss_cpl_index(input tlp_hdr_t hdr);
    for (int i = farloss_cpl_first; i < farloss_cpl.size(); i++)
      if (farloss_cpl[i].hdr === hdr) return i;
    return -1;
  endfunction

  function automatic void farloss_forget_tag(input int tag);
    farloss_np_closed.delete(tag);
    farloss_np_reset.delete(tag);
  endfunction

  // window events and the surviving port
  function automatic void farloss_survivor(input int die, input int host);
    bit down = !host_link_up[die][host] || host_hot_reset[die][host];
    tlp_hdr_t ingress_hdr = host_ing_hdr[die][host];
    tlp_hdr_t egress_hdr = host_egr_hdr[die][host];
    int acks = ctrl_sent[0][host][CTRL_DOWN_ACK] + ctrl_sent[1][host][CTRL_DOWN_ACK];
    int seq = farloss_seq(ingress_hdr);
    int tag;

    // window edges
    if (farloss_fall < 0 && !host_far_link_up[die][host]) farloss_fall = farloss_cycle[die];
    if (farloss_fall >= 0 && farloss_rise < 0) begin
      if (farloss_hot < 0 && host_far_hot_reset[die][host]) farloss_hot = farloss_cycle[die];
      if (farloss_ack < 0 && acks > farloss_acks) farloss_ack = farloss_cycle[die];
      if (host_far_link_up[die][host]) farloss_rise = farloss_cycle[die];
    end
    if (farloss_rise >= 0 && host_far_link_up[die][host] && host_far_hot_reset[die][host] &&
        !farloss_both_high) begin
      farloss_both_high = 1;
      tb_error($sformatf("die %s host %0d: host_far_hot_reset still high %0d cycles after host_far_link_up rose",
                         die_name(die), host, farloss_cycle[die] - farloss_rise));
    end

    // a local down inside the window, the controller forgets what it offered and sent
    if (farloss_fall >= 0 && farloss_rise < 0 && down) begin
      if (farloss_down < 0) farloss_down = farloss_cycle[die];
      if (farloss_head >= 0 && farloss_taken_at[farloss_head] < 0 &&
          farloss_phase_of[farloss_head] >= 0) begin
        if (tlp_class_of(farloss_tlp[farloss_head].hdr) == CLASS_NP)
          farloss_phase_np[farloss_phase_of[farloss_head]]--;
        else farloss_phase_p[farloss_phase_of[farloss_head]]--;
        farloss_phase_of[farloss_head] = -1;
      end
      farloss_head = -1;
      foreach (farloss_np_open[key]) begin
        farloss_ended[farloss_np_open[key]] = 1;
        farloss_np_reset[key] = farloss_np_open[key];
      end
      farloss_np_open.delete();
    end
    if (farloss_down >= 0 && farloss_back < 0 && !down) farloss_back = farloss_cycle[die];

    if (farloss_fall < 0 || farloss_rise >= 0) farloss_now = -1;
    else if (farloss_back >= 0) farloss_now = FarlossBack;
    else if (farloss_cycle[die] - farloss_fall < FarlossFirstCycles) farloss_now = FarlossFirst;
    else if (farloss_hot < 0) farloss_now = FarlossDrain;
    else if (farloss_ack < 0) farloss_now = FarlossHot;
    else farloss_now = FarlossReinit;

    // headers offered and taken
    if (host_ing_hdr_valid[die][host]) begin
      if (seq >= 0) begin
        if (farloss_now >= 0 && farloss_phase_of[seq] < 0) begin
          farloss_phase_of[seq] = farloss_now;
          farloss_window_at[seq] = farloss_cycle[die];
          if (tlp_class_of(ingress_hdr) == CLASS_NP) farloss_phase_np[farloss_now]++;
          else farloss_phase_p[farloss_now]++;
        end
        farloss_head = seq;
      end else if (is_cpl(ingress_hdr) && farloss_now >= 0) begin
        int index = farloss_cpl_index(ingress_hdr);
        if (index >= 0 && farloss_cpl_phase[index] < 0) farloss_cpl_phase[index] = farloss_now;
      end
    end
    if (host_ing_hdr_valid[die][host] && host_ing_hdr_ready[die][host]) begin
      tag = int'(req_tag(ingress_hdr));
      if (seq >= 0) begin
        farloss_taken_at[seq] = farloss_cycle[die];
        farloss_head = -1;
      end
      if (tlp_class_of(ingress_hdr) == CLASS_NP) begin
        farloss_forget_tag(tag);
        if (seq >= 0 && farloss_phase_of[seq] >= 0) farloss_np_open[tag] = seq;
      end
      if (is_cpl(ingress_hdr)) begin
        int index = farloss_cpl_index(ingress_hdr);
        if (index >= 0 && farloss_cpl_taken[index] < 0)
          farloss_cpl_taken[index] = farloss_cycle[die];
      end
    end

    // completions of the nps offered in the window
    if (host_egr_hdr_valid[die][host] && host_egr_hdr_ready[die][host] && is_cpl(egress_hdr)) begin
      tag = int'(cpl_tag(egress_hdr));
      if (farloss_np_open.exists(tag)) begin
        seq = farloss_np_open[tag];
        farloss_answers[seq]++;
        farloss_answer_at[seq] = farloss_cycle[die];
        farloss_status[seq] = cpl_status(egress_hdr);
        farloss_np_open.delete(tag);
        farloss_np_closed[tag] = seq;
      end else if (farloss_np_closed.exists(tag)) begin
        seq = farloss_np_closed[tag];
        farloss_answers[seq]++;
        if (farloss_answers[seq] == 2)
          tb_error($sformatf("die %s host %0d: second completion (status %0d) for tag %0d of request %0d, offered in the window",
                           die_name(die), host, cpl_status(egress_hdr), tag, seq));
      end else if (farloss_np_reset.exists(tag)) begin
        tb_error($sformatf("die %s host %0d: completion (status %0d) for tag %0d of request %0d after the local down that ended it",
                           die_name(die), host, cpl_status(egress_hdr), tag, farloss_np_reset[tag]));
        farloss_np_reset.delete(tag);
      end
    end
  endfunction

  // nothing offered in the window reaches the lost host's port
  function automatic void farloss_lost(input int die, input int host);
    tlp_hdr_t egress_hdr = host_egr_hdr[die][host];
    int seq = farloss_seq(egress_hdr);
    if (!host_egr_hdr_valid[die][host]) return;
    if (seq >= 0 && farloss_phase_of[seq] >= 0 && !farloss_seen_far[seq]) begin
      farloss_seen_far[seq] = 1;
      farloss_crossed++;
      tb_error($sformatf("die %s host %0d: %s offered in the window (%s) reached the far port",
                         die_name(die), host, tlp_name(egress_hdr),
                         farloss_phase_name(farloss_phase_of[seq])));
    end
    if (is_cpl(egress_hdr) && hdr_id(egress_hdr) == FarlossCompleter && host_egr_hdr_ready[die][host]) begin
      farloss_cpl_crossed++;
      tb_error($sformatf("die %s host %0d: completion of an abandoned read reached the port, tag %0d byte count %0d",
                         die_name(die), host, cpl_tag(egress_hdr), cpl_byte_count(egress_hdr)));
    end
  endfunction

  for (genvar d = 0; d < NumDies; d++) begin : g_farloss_mon
    always @(posedge clk_core[d]) begin
      farloss_cycle[d]++;
      if (farloss_armed && rst_core_n[d]) begin
        if (d == farloss_die) farloss_survivor(d, farloss_host);
        else farloss_lost(d, farloss_host);
      end
    end
  end

  function automatic lbn_tb_tlp farloss_request(input lbn_tb_host_ctl ctl, input bit np);
    lbn_tb_tlp tlp;
    int seq = farloss_tlp.size();
    if (!np) begin
      tlp = make_request(ctl, GEN_MWR64, 4 * int'(urand_range(1, 64)));
    end else if (chance(70)) begin
      tlp = make_request(ctl, GEN_MRD64, 4 * int'(urand_range(1, 256)));
    end else begin
      tlp = make_request(ctl, GEN_FETCHADD, chance(50) ? 4 : 8);
      tlp.hdr[29] = 1'b1;
    end
    tlp.hdr = set_addr(tlp.hdr, {FarlossMark, 20'(seq), 12'h000});
    farloss_tlp.push_back(tlp);
    farloss_phase_of.push_back(-1);
    farloss_window_at.push_back(-1);
    farloss_taken_at.push_back(-1);
    farloss_answers.push_back(0);
    farloss_answer_at.push_back(-1);
    farloss_status.push_back('0);
    farloss_ended.push_back(0);
    farloss_seen_far.push_back(0);
    return tlp;
  endfunction

  // NP header credits do not come back in the window, so some are kept for its end, where
  // every third TLP is an NP
  function automatic bit farloss_pick_np(input lbn_tb_host_ctl ctl);
    int reserve = farloss_final ? 0 : FarlossNpReserve;
    if (farloss_final) farloss_final_count++;
    if (!ctl.ing_cred_infinite_hdr[CLASS_NP] && ctl.ing_cred_hdr[CLASS_NP] <= reserve) return 0;
    if (farloss_final) return farloss_final_count % FarlossFinalStep == 0;
    if (farloss_now < 0) return chance(20);
    return farloss_phase_np[farloss_now] < FarlossPhaseNps;
  endfunction

  // the surviving controller offers a TLP in every cycle it can
  task automatic farloss_stream();
    lbn_tb_host_ctl ctl = get_host(farloss_die, farloss_host);
    while (farloss_streaming) begin
      wait_core(farloss_die);
      if (ctl.window_queue.size() == 0 && ctl.ing_cred_valid)
        ctl.window_queue.push_back(farloss_request(ctl, farloss_pick_np(ctl)));
    end
  endtask

  task automatic farloss_arm(input int die, input int host, input bit stream);
    farloss_die = die;
    farloss_host = host;
    farloss_fall = -1;
    farloss_hot = -1;
    farloss_ack = -1;
    farloss_rise = -1;
    farloss_down = -1;
    farloss_back = -1;
    farloss_head = -1;
    farloss_both_high = 0;
    farloss_final = 0;
    farloss_final_count = 0;
    farloss_crossed = 0;
    farloss_cpl_crossed = 0;
    farloss_acks = ctrl_sent[0][host][CTRL_DOWN_ACK] + ctrl_sent[1][host][CTRL_DOWN_ACK];
    farloss_round_first = farloss_tlp.size();
    farloss_cpl_first = farloss_cpl.size();
    farloss_np_open.delete();
    farloss_np_closed.delete();
    farloss_np_reset.delete();
    for (int p = 0; p < FarlossPhases; p++) begin
      farloss_phase_p[p]  = 0;
      farloss_phase_np[p] = 0;
    end
    sb.loss_allowed[0][host] = 1;
    sb.loss_allowed[1][host] = 1;
    farloss_armed = 1;
    farloss_streaming = stream;
    if (stream) begin
      fork
        farloss_stream();
      join_none
    end
  endtask

  task automatic farloss_wait_fall(input string label);
    int cycles = 0;
    while (farloss_fall < 0 && cycles < FarlossLimit) begin
      wait_core(farloss_die);
      cycles++;
    end
    if (farloss_fall < 0)
      tb_error($sformatf("%s: host_far_link_up of die %s host %0d never fell", label,
                         die_name(farloss_die), farloss_host));
  endtask

  task automatic farloss_wait_rise(input string label);
    int cycles = 0;
    while (farloss_rise < 0 && cycles < FarlossLimit) begin
      wait_core(farloss_die);
      cycles++;
    end
    if (farloss_rise < 0)
      tb_error($sformatf("%s: host_far_link_up of die %s host %0d did not rise again", label,
                         die_name(farloss_die), farloss_host));
  endtask

  // end of the stream, everything offered is taken and the scoreboard is strict again
  task automatic farloss_settle(input string label);
    lbn_tb_host_ctl ctl = get_host(farloss_die, farloss_host);
    int cycles = 0;
    wait_core(farloss_die, FarlossAfter);
    farloss_streaming = 0;
    while ((ctl.window_queue.size() > 0 || host_ing_hdr_valid[farloss_die][farloss_host]) &&
           cycles < FarlossLimit) begin
      wait_core(farloss_die);
      cycles++;
    end
    sb.allow_loss(0);
    for (int d = 0; d < NumDies; d++) for (int h = 0; h < NumHosts; h++) sb.far_up(d, h);
    drain(100_000);
  endtask

  function automatic longint farloss_phase_cycles(input int phase);
    longint hot_end = (farloss_ack >= 0) ? farloss_ack : farloss_rise;
    case (phase)
      FarlossFirst: return FarlossFirstCycles;
      FarlossDrain: return (farloss_hot < 0) ? 0 : farloss_hot - farloss_fall - FarlossFirstCycles;
      FarlossHot: return (farloss_hot < 0) ? 0 : hot_end - farloss_hot;
      FarlossReinit: return (farloss_ack < 0) ? 0 : farloss_rise - farloss_ack;
      FarlossBack: return (farloss_back < 0) ? 0 : farloss_rise - farloss_back;
      default: return FarlossLastCycles;
    endcase
  endfunction

  // An NP taken in the window before the last cycle of the drain, before the drain timer ends
  // and with the local host up since the loss is owed one Completer Abort, which must leave
  // before host_far_hot_reset rises. Every later NP of the window is ended by that reset and
  // gets no completion.
  function automatic int farloss_owed(input longint taken);
    longint timer = farloss_fall + FarlossDrainTime;
    if (farloss_down >= 0 && taken >= farloss_down) return 0;
    if (farloss_hot >= 0 && taken >= farloss_hot - 1) return 0;
    if (taken >= timer + FarlossTimerSlack) return 0;
    if (taken >= timer - FarlossTimerSlack) return -1;
    return 1;
  endfunction

  // every TLP offered in the window taken, its NPs answered by the rule above, and each phase
  // the test needs reached by a write and an NP (the first cycles by one TLP)
  function automatic void farloss_check(input string label, input int need);
    int window = 0;
    int owed = 0;
    int ended = 0;
    int unowed = 0;
    int cpls = 0;
    for (int seq = farloss_round_first; seq < farloss_tlp.size(); seq++) begin
      lbn_tb_tlp tlp = farloss_tlp[seq];
      int phase = farloss_phase_of[seq];
      int rule;
      string where;
      if (phase < 0) continue;
      window++;
      if (farloss_rise >= 0 && farloss_window_at[seq] >= farloss_rise - FarlossLastCycles) begin
        if (tlp_class_of(tlp.hdr) == CLASS_NP) farloss_phase_np[FarlossLast]++;
        else farloss_phase_p[FarlossLast]++;
      end
      if (farloss_taken_at[seq] < 0) begin
        tb_error($sformatf("%s: %s offered in the window (%s) was never taken", label,
                           tlp_name(tlp.hdr), farloss_phase_name(phase)));
        continue;
      end
      if (tlp_class_of(tlp.hdr) != CLASS_NP) continue;
      rule = farloss_owed(farloss_taken_at[seq]);
      where = $sformatf("%s offered in the window (%s, %0d cycles after the fall) and taken %0d cycles after it",
                        tlp_name(tlp.hdr), farloss_phase_name(phase),
                        farloss_window_at[seq] - farloss_fall, farloss_taken_at[seq] - farloss_fall);
      if (rule < 0) continue;
      if (rule == 0) begin
        unowed++;
        if (farloss_answers[seq] != 0)
          tb_error($sformatf("%s: %s got %0d completions (status %0d, %0d cycles after the fall), host_far_hot_reset ended it",
                             label, where, farloss_answers[seq], farloss_status[seq],
                             farloss_answer_at[seq] - farloss_fall));
        continue;
      end
      owed++;
      if (farloss_ended[seq]) begin
        ended++;
        if (farloss_answers[seq] > 1)
          tb_error($sformatf("%s: %s got %0d completions before the local down", label, where,
                             farloss_answers[seq]));
        continue;
      end
      if (farloss_answers[seq] != 1 || farloss_status[seq] != CplStatusCa)
        tb_error($sformatf("%s: %s got %0d completions, status %0d", label, where,
                           farloss_answers[seq], farloss_status[seq]));
      else if (farloss_hot >= 0 && farloss_answer_at[seq] >= farloss_hot)
        tb_error($sformatf("%s: %s got its Completer Abort %0d cycles after host_far_hot_reset rose",
                           label, where, farloss_answer_at[seq] - farloss_hot));
    end
    for (int i = farloss_cpl_first; i < farloss_cpl.size(); i++) begin
      if (farloss_cpl_phase[i] < 0) continue;
      cpls++;
      if (farloss_cpl_taken[i] < 0)
        tb_error($sformatf("%s: completion offered in the window (%s) was never taken", label,
                           farloss_phase_name(farloss_cpl_phase[i])));
    end
    $display("%s: window of die %s host %0d from cycle %0d, host_far_hot_reset %0d, DOWN_ACK %0d, local down %0d and back %0d, host_far_link_up %0d",
             label, die_name(farloss_die), farloss_host, farloss_fall, farloss_hot, farloss_ack,
             farloss_down, farloss_back, farloss_rise);
    $display("%s: %0d TLPs offered in the window, NPs owed an abort %0d (%0d ended by the local down) and ended by the reset %0d, %0d completions, %0d reached the far port",
             label, window, owed, ended, unowed, cpls, farloss_crossed + farloss_cpl_crossed);
    for (int p = 0; p < FarlossPhases; p++) begin
      $display("%s: %s, %0d cycles, %0d writes and %0d NPs offered", label, farloss_phase_name(p),
               farloss_phase_cycles(p), farloss_phase_p[p], farloss_phase_np[p]);
      if (need[p] && farloss_phase_cycles(p) >= FarlossMinPhase &&
          (farloss_phase_p[p] + farloss_phase_np[p] == 0 ||
           (p != FarlossFirst && (farloss_phase_p[p] == 0 || farloss_phase_np[p] == 0))))
        tb_error($sformatf("%s: no write or no NP offered in the phase %s, the stimulus missed it",
                           label, farloss_phase_name(p)));
    end
    if (farloss_hot < 0)
      tb_error($sformatf("%s: host_far_hot_reset of die %s host %0d never rose in the window", label,
                         die_name(farloss_die), farloss_host));
  endfunction

  // The lost host goes down for a while, by hot reset or by link-down, while the surviving
  // controller offers writes and NPs in every cycle.
  task automatic farloss_host_down_round(input int host, input int down_cycles, input bit hot,
                                         input string label);
    lbn_tb_host_ctl lost = get_host(0, host);
    farloss_arm(1, host, 1);
    wait_core(1, FarlossLead);
    lost.hot_reset = hot;
    lost.link_up = 0;
    farloss_wait_fall(label);
    wait_core(0, down_cycles);
    farloss_final = 1;
    lost.hot_reset = 0;
    lost.link_up = 1;
    farloss_wait_rise(label);
    farloss_settle(label);
    farloss_check(label, (farloss_ack >= 0) ? FarlossNeedAll : FarlossNeedReset);
    farloss_armed = 0;
    edge_credits_home(1, host);
    host_strict_traffic(host, 60);
  endtask

  task automatic test_farloss_phases();
    int host = 1;
    get_host(0, host).reset_on_link_down = 1;
    bring_up();
    farloss_host_down_round(host, 2500, 1, "hot reset, long");
    farloss_host_down_round(host, 300, 0, "link-down, short");
    farloss_host_down_round(host, 1200, 0, "link-down");
  endtask

  // die A's core reset, so die B sees a link reset with every host up
  task automatic test_farloss_core_reset();
    int host = 2;
    int holds[2] = '{60, 1500};
    foreach (holds[i]) begin
      string label = $sformatf("core reset of %0d cycles", holds[i]);
      if (i == 0) bring_up();
      sb.allow_loss(1);
      farloss_arm(1, host, 1);
      wait_core(1, FarlossLead);
      // die B sees the link reset only when die A's link restarts
      repair_core_reset(0);
      wait_core(1, holds[i]);
      farloss_final = 1;
      repair_core_release(0);
      farloss_wait_fall(label);
      farloss_wait_rise(label);
      repair_wait_tunnels(4'hf, label);
      farloss_settle(label);
      farloss_check(label, FarlossNeedReset);
      farloss_armed = 0;
      edge_credits_home(1, host);
      repair_all_strict(20);
    end
  endtask

  // The surviving host goes down inside the window, by hot reset in the drain or by link-down
  // after DOWN_ACK, and its controller offers TLPs again once it is back.
  task automatic test_farloss_local_down();
    int host = 3;
    lbn_tb_host_ctl lost = get_host(0, host);
    lbn_tb_host_ctl survivor = get_host(1, host);
    bring_up();
    for (int round = 0; round < 2; round++) begin
      string label = (round == 0) ? "hot reset in the drain" : "link-down after DOWN_ACK";
      int cycles = 0;
      survivor.reset_on_link_down = (round == 1);
      farloss_arm(1, host, 1);
      wait_core(1, FarlossLead);
      lost.hot_reset = 1;
      lost.link_up = 0;
      farloss_wait_fall(label);
      if (round == 0) begin
        wait_core(1, 6);
        survivor.hot_reset = 1;
        survivor.link_up = 0;
        wait_core(1, 150);
        survivor.hot_reset = 0;
        survivor.link_up = 1;
      end else begin
        while (farloss_ack < 0 && cycles < FarlossLimit) begin
          wait_core(1);
          cycles++;
        end
        wait_core(1, 30);
        survivor.link_up = 0;
        wait_core(1, 80);
        survivor.link_up = 1;
      end
      wait_core(1, 1500);
      farloss_final = 1;
      lost.hot_reset = 0;
      lost.link_up = 1;
      farloss_wait_rise(label);
      farloss_settle(label);
      farloss_check(label, FarlossNeedLocal);
      if (farloss_down < 0 || farloss_phase_p[FarlossBack] + farloss_phase_np[FarlossBack] == 0)
        tb_error($sformatf("%s: nothing offered after the local down inside the window", label));
      farloss_armed = 0;
      edge_credits_home(1, host);
      host_strict_traffic(host, 60);
    end
    survivor.reset_on_link_down = 0;
  endtask

  // tags the controller may give out, every other one held
  function automatic void farloss_pin_tags(input lbn_tb_host_ctl ctl, input int tags[$],
                                           output bit pinned[1024]);
    foreach (pinned[t]) pinned[t] = 0;
    foreach (ctl.tag_busy[t]) begin
      bit keep = 0;
      foreach (tags[i]) if (tags[i] == t) keep = 1;
      if (!keep && !ctl.tag_busy[t]) begin
        ctl.tag_busy[t] = 1;
        pinned[t] = 1;
      end
    end
  endfunction

  function automatic void farloss_unpin_tags(input lbn_tb_host_ctl ctl, input bit pinned[1024]);
    foreach (pinned[t]) if (pinned[t]) ctl.tag_busy[t] = 0;
  endfunction

  // completions from the kept queue of the surviving controller, with the marked completer ID
  function automatic void farloss_offer_cpls(input lbn_tb_host_ctl ctl, input int count);
    for (int i = 0; i < count && ctl.kept_cpls.size() > 0; i++) begin
      lbn_tb_tlp cpl = ctl.kept_cpls.pop_front();
      cpl.hdr[63:48] = FarlossCompleter;
      farloss_cpl.push_back(cpl);
      farloss_cpl_phase.push_back(-1);
      farloss_cpl_taken.push_back(-1);
      ctl.window_queue.push_back(cpl);
    end
  endfunction

  // Reads of die A held at die B's controller, die A's host goes down, and die B's controller
  // offers their completions in each phase of the window. The new reads of die A reuse the
  // tags of the old ones.
  task automatic test_farloss_cpl_reuse();
    int host = 2;
    int sizes[2][4] = '{'{12, 200, 1020, 2048}, '{4, 64, 516, 3000}};
    int splits[2] = '{128, 256};
    lbn_tb_host_ctl requester = get_host(0, host);
    lbn_tb_host_ctl completer = get_host(1, host);
    requester.reset_on_link_down = 1;
    bring_up();
    for (int round = 0; round < 2; round++) begin
      string label = $sformatf("round %0d", round);
      lbn_tb_tlp old_reads[$];
      int tags[$];
      bit pinned[1024];
      int kept;
      int groups[5];
      int reads = sb.received_class[1][host][CLASS_NP];
      int cycles = 0;
      logic [ApbDataW-1:0] stray_before;
      logic [ApbDataW-1:0] late_before;
      logic [ApbDataW-1:0] stray_after;
      logic [ApbDataW-1:0] late_after;
      reg_read(0, host_reg(host, RegStrayCplCount), stray_before);
      reg_read(0, host_reg(host, FarlossLateCplCount), late_before);
      completer.cpl_split_bytes = splits[round];
      completer.hold_completions = 1;
      completer.keep_cpls = 1;
      completer.kept_cpls.delete();
      foreach (sizes[round][i]) begin
        lbn_tb_tlp tlp = repair_read(requester, sizes[round][i]);
        old_reads.push_back(tlp);
        requester.send_queue.push_back(tlp);
      end
      repair_wait_reads(1, host, reads, old_reads.size(), label);
      wait_core(0, 50);
      foreach (old_reads[i]) tags.push_back(int'(req_tag(old_reads[i].hdr)));

      // the completions go out in five groups, one per phase of the window
      farloss_arm(1, host, 0);
      requester.hot_reset = (round == 1);
      requester.link_up = 0;
      farloss_wait_fall(label);
      wait_core(1);
      kept = completer.kept_cpls.size();
      for (int g = 0; g < 5; g++) groups[g] = (kept + 4 - g) / 5;
      farloss_offer_cpls(completer, groups[0]);
      wait_core(1, 30);
      farloss_offer_cpls(completer, groups[1]);
      while (farloss_hot < 0 && cycles < FarlossLimit) begin
        wait_core(1);
        cycles++;
      end
      farloss_offer_cpls(completer, groups[2]);
      while (farloss_ack < 0 && cycles < FarlossLimit) begin
        wait_core(1);
        cycles++;
      end
      wait_core(1, 20);
      farloss_offer_cpls(completer, groups[3]);
      wait_core(0, 1800);
      farloss_offer_cpls(completer, groups[4]);
      wait_core(0, 200);
      requester.hot_reset = 0;
      requester.link_up = 1;
      farloss_wait_rise(label);
      completer.hold_completions = 0;
      completer.keep_cpls = 0;

      // new reads on the freed tags
      farloss_pin_tags(requester, tags, pinned);
      repeat (3 * old_reads.size()) requester.send_queue.push_back(repair_read(requester, 64));
      farloss_settle(label);
      farloss_unpin_tags(requester, pinned);
      farloss_check(label, 0);
      for (int i = farloss_cpl_first; i < farloss_cpl.size(); i++)
        if (farloss_cpl_phase[i] < 0)
          tb_error($sformatf("%s: completion %0d of the kept ones was not offered in the window",
                             label, i - farloss_cpl_first));
      $display("%s: %0d completions of %0d reads offered in groups of %0d %0d %0d %0d %0d",
               label, kept, old_reads.size(), groups[0], groups[1], groups[2], groups[3],
               groups[4]);
      reg_read(0, host_reg(host, RegStrayCplCount), stray_after);
      reg_read(0, host_reg(host, FarlossLateCplCount), late_after);
      if (stray_after != stray_before || late_after != late_before)
        tb_error($sformatf("%s: die A host %0d STRAY_CPL_COUNT %0d to %0d and LATE_CPL_COUNT %0d to %0d, completions of the window crossed the link",
                           label, host, stray_before, stray_after, late_before, late_after));
      farloss_armed = 0;
      edge_credits_home(1, host);
      host_strict_traffic(host, 60);
    end
  endtask

  // Die B's controller holds its egress Cpl credits, so completions of its reads and the
  // aborts of the loss wait in its queues when the window opens. It frees them later in the
  // window.
  task automatic test_farloss_cpl_full();
    int host = 0;
    int releases[2] = '{300, 1500};
    lbn_tb_host_ctl lost = get_host(0, host);
    lbn_tb_host_ctl survivor = get_host(1, host);
    survivor.egr_cred_hdr_init[CLASS_CPL] = 4;
    survivor.egr_cred_data_init[CLASS_CPL] = 32;
    bring_up();
    foreach (releases[round]) begin
      string label = $sformatf("Cpl credits freed %0d cycles into the window", releases[round]);
      int reads = sb.received_class[0][host][CLASS_NP];
      survivor.hold_credits = 1;
      repeat (24) survivor.send_queue.push_back(repair_read(survivor, 256));
      repair_wait_reads(0, host, reads, 24, label);
      wait_core(1, 300);
      farloss_arm(1, host, 1);
      wait_core(1, FarlossLead);
      lost.hot_reset = 1;
      lost.link_up = 0;
      farloss_wait_fall(label);
      wait_core(1, releases[round]);
      survivor.hold_credits = 0;
      wait_core(1, 2500);
      farloss_final = 1;
      lost.hot_reset = 0;
      lost.link_up = 1;
      farloss_wait_rise(label);
      farloss_settle(label);
      farloss_check(label, FarlossNeedOpen);
      farloss_armed = 0;
      edge_credits_home(1, host);
      host_strict_traffic(host, 60);
    end
  endtask

  task automatic run_farloss_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "farloss_phases": fork test_farloss_phases(); join
      "farloss_core_reset": fork test_farloss_core_reset(); join
      "farloss_local_down": fork test_farloss_local_down(); join
      "farloss_cpl_reuse": fork test_farloss_cpl_reuse(); join
      "farloss_cpl_full": fork test_farloss_cpl_full(); join
      default: found = 1'b0;
    endcase
  endtask
