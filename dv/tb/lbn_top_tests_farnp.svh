  localparam int FarnpHost = 2;
  localparam int FarnpRounds = 20;
  localparam int FarnpPauseCycles = 400;
  localparam int FarnpBurst = 24;
  localparam int FarnpAnswerLimit = 30_000;
  localparam int FarnpGood = 0;
  localparam int FarnpMalformed = 1;
  localparam int FarnpUnsupported = 2;
  localparam logic [ApbAddrW-1:0] FarnpLateBeatCount = 16'h0008;
  localparam int FarnpDrainTime = 4096;
  localparam int FarnpLateRounds = 6;
  localparam int FarnpNeverRounds = 3;
  localparam int FarnpLatePause = FarnpDrainTime + 1500;
  localparam int FarnpCoreResetPause = FarnpDrainTime + 6000;
  localparam int FarnpNeverPause = 50_000_000;
  // the abort of an abandoned request is offered at most 24 cycles after the drain timer, which
  // runs from the far-lost pulse a few cycles ahead of host_far_link_up
  localparam int FarnpTimerSlack = 64;

  // requests of die A host 2 watched at its ports, in the order they were queued
  lbn_tb_tlp farnp_tlp[$];
  int farnp_kind[$];
  int farnp_round[$];
  longint farnp_taken[$];
  int farnp_status[$];
  int farnp_answers[$];
  bit farnp_cut[$];
  bit farnp_owed[$];
  int farnp_pending[$];
  int farnp_by_tag[int];
  longint farnp_last_cycle[$];
  longint farnp_answer_cycle[$];
  tlp_hdr_t farnp_answer_hdr[$];

  // TLPs with data in header order, the watched index or -1, against the last beats taken
  int farnp_data_order[$];
  int farnp_lasts = 0;
  longint farnp_cycle = 0;
  longint farnp_fall_cycle = -1;
  int farnp_falls = 0;
  bit farnp_up_q = 0;

  always @(posedge clk_core[0]) begin
    tlp_hdr_t taken_hdr;
    tlp_hdr_t egress_hdr;
    int index;
    int tag;
    farnp_cycle++;
    taken_hdr  = host_ing_hdr[0][FarnpHost];
    egress_hdr = host_egr_hdr[0][FarnpHost];

    // headers taken
    if (host_ing_hdr_valid[0][FarnpHost] && host_ing_hdr_ready[0][FarnpHost]) begin
      index = -1;
      if (farnp_pending.size() > 0 && farnp_tlp[farnp_pending[0]].hdr === taken_hdr) begin
        index = farnp_pending.pop_front();
        farnp_taken[index] = farnp_cycle;
        farnp_by_tag[int'(req_tag(taken_hdr))] = index;
        if (!host_far_link_up[0][FarnpHost]) farnp_cut[index] = 1;
      end
      if (hdr_has_data(taken_hdr)) farnp_data_order.push_back(index);
    end

    if (host_ing_data_valid[0][FarnpHost] && host_ing_data_ready[0][FarnpHost] &&
        host_ing_data_last[0][FarnpHost]) begin
      if (farnp_lasts < farnp_data_order.size() && farnp_data_order[farnp_lasts] >= 0)
        farnp_last_cycle[farnp_data_order[farnp_lasts]] = farnp_cycle;
      farnp_lasts++;
    end

    // the completion that ends a watched request
    if (host_egr_hdr_valid[0][FarnpHost] && host_egr_hdr_ready[0][FarnpHost] &&
        is_cpl(egress_hdr)) begin
      tag = int'(cpl_tag(egress_hdr));
      if (farnp_by_tag.exists(tag)) begin
        index = farnp_by_tag[tag];
        farnp_status[index] = int'(cpl_status(egress_hdr));
        farnp_answers[index]++;
        farnp_answer_cycle[index] = farnp_cycle;
        farnp_answer_hdr[index] = egress_hdr;
        farnp_by_tag.delete(tag);
      end
    end

    // far host lost, a request with data whose last beat is not yet taken is owed its beat
    if (rst_core_n[0] && farnp_up_q && !host_far_link_up[0][FarnpHost]) begin
      farnp_falls++;
      farnp_fall_cycle = farnp_cycle;
      foreach (farnp_by_tag[key]) farnp_cut[farnp_by_tag[key]] = 1;
      for (int k = farnp_lasts; k < farnp_data_order.size(); k++)
        if (farnp_data_order[k] >= 0) farnp_owed[farnp_data_order[k]] = 1;
    end
    farnp_up_q = rst_core_n[0] && host_far_link_up[0][FarnpHost];
  end

  function automatic void farnp_watch(input lbn_tb_tlp tlp, input int kind, input int round);
    farnp_tlp.push_back(tlp);
    farnp_kind.push_back(kind);
    farnp_round.push_back(round);
    farnp_taken.push_back(-1);
    farnp_status.push_back(-1);
    farnp_answers.push_back(0);
    farnp_cut.push_back(0);
    farnp_owed.push_back(0);
    farnp_last_cycle.push_back(-1);
    farnp_answer_cycle.push_back(-1);
    farnp_answer_hdr.push_back('0);
    farnp_pending.push_back(farnp_tlp.size() - 1);
  endfunction

  // requests that fail an ingress check
  function automatic lbn_tb_tlp farnp_bad_request(input lbn_tb_host_ctl ctl, input int pick,
                                                  output int kind);
    lbn_tb_tlp tlp;
    kind = FarnpMalformed;
    case (pick % 7)
      0: begin
        tlp  = make_request(ctl, GEN_MRDLK, 4 * urand_range(1, 16));
        kind = FarnpUnsupported;
      end
      1: begin
        tlp = make_request(ctl, GEN_IORD, 4);
        tlp.hdr[9:0] = 10'd2;
      end
      2: begin
        tlp = make_request(ctl, GEN_CFGRD0, 4);
        tlp.hdr[9:0] = 10'd2;
      end
      3: begin
        tlp = make_request(ctl, GEN_CFGRD1, 4);
        tlp.hdr[9:0] = 10'd2;
      end
      4: begin
        tlp = make_request(ctl, GEN_MRD32, 128);
        tlp.hdr = set_addr(tlp.hdr, {32'd0, 20'($urandom), 12'hfc0});
        tlp.hdr[39:32] = 8'hff;
      end
      5: begin
        tlp = make_request(ctl, GEN_IOWR, 4);
        tlp.hdr[9:0] = 10'd2;
        fill_payload(tlp, 2);
      end
      default: begin
        tlp = make_request(ctl, GEN_FETCHADD, 12);
      end
    endcase
    return tlp;
  endfunction

  // requests with data that pass the checks
  function automatic lbn_tb_tlp farnp_data_request(input lbn_tb_host_ctl ctl, input int pick);
    gen_kind_e kinds[6] = '{GEN_IOWR, GEN_CFGWR0, GEN_CFGWR1, GEN_FETCHADD, GEN_SWAP, GEN_CAS};
    return make_request(ctl, kinds[pick%6], random_size(kinds[pick%6]));
  endfunction

  // a paused write, a request with data that waits behind it, then a burst of requests
  // without data; returns the index of the request with data
  function automatic int farnp_queue_pattern(input int round, input int pick);
    lbn_tb_host_ctl ctl = get_host(0, FarnpHost);
    lbn_tb_tlp tlp;
    int kind;
    int data_index;
    tlp = make_request(ctl, GEN_MWR32, 512);
    tlp.hdr[14] = 1'b0;
    tlp.pause_beat = 1 + pick % 3;
    tlp.pause_cycles = FarnpPauseCycles;
    ctl.send_queue.push_back(tlp);

    // every third request with data fails a check
    if (pick % 3 == 2) begin
      tlp = farnp_bad_request(ctl, 5 + pick % 2, kind);
    end else begin
      tlp  = farnp_data_request(ctl, pick);
      kind = FarnpGood;
    end
    farnp_watch(tlp, kind, round);
    data_index = farnp_tlp.size() - 1;
    ctl.send_queue.push_back(tlp);

    for (int i = 0; i < FarnpBurst; i++) begin
      if (i % 4 == 3) begin
        ctl.send_queue.push_back(make_request(ctl, GEN_MRD32, 4));
      end else begin
        tlp = farnp_bad_request(ctl, pick + i, kind);
        farnp_watch(tlp, kind, round);
        ctl.send_queue.push_back(tlp);
      end
    end
    return data_index;
  endfunction

  // the ingress log must hold the last request answered with UR
  task automatic farnp_check_log(input int round);
    logic [ApbDataW-1:0] value;
    int last = -1;
    int info_bit;
    foreach (farnp_status[i]) if (farnp_status[i] == int'(CplStatusUr)) last = i;
    if (last < 0) return;
    info_bit = (farnp_kind[last] == FarnpUnsupported) ? 3 : 0;
    apb_read(0, host_reg(FarnpHost, RegIngLogInfo), value);
    if (!(value[31] && value[info_bit]))
      tb_error($sformatf("round %0d: ING_LOG_INFO %08h, expected VALID and bit %0d", round, value,
                         info_bit));
    for (int n = 0; n < 4; n++) begin
      logic [31:0] expected = farnp_tlp[last].hdr[32*n+:32];
      if (n == 3 && !hdr_is_4dw(farnp_tlp[last].hdr)) continue;
      apb_read(0, host_reg(FarnpHost, RegIngLogHdr + ApbAddrW'(4 * n)), value);
      if (value != expected)
        tb_error($sformatf("round %0d: ING_LOG_HDR%0d %08h, expected %08h of %s", round, n, value,
                           expected, farnp_tlp[last].describe()));
    end
  endtask

  // die B host 2 goes through hot reset while die A host 2 sends requests that fail a check and
  // requests with data; owed aims the loss at the pause in front of a request's data beat,
  // otherwise at the burst of failing requests behind it
  task automatic test_farnp(input bit owed);
    lbn_tb_host_ctl requester = get_host(0, FarnpHost);
    lbn_tb_host_ctl completer = get_host(1, FarnpHost);
    logic [ApbDataW-1:0] value;
    int latency = -1;
    int owed_good = 0;
    int owed_good_ca = 0;
    int owed_bad = 0;
    int owed_bad_ca = 0;
    int bad_ca = 0;
    int malformed_ur = 0;
    int unsupported_ur = 0;
    int good_ca = 0;
    requester.ing_valid_percent = 100;
    completer.cpl_delay = 1;
    bring_up();
    sb.loss_allowed[0][FarnpHost] = 1;
    sb.loss_allowed[1][FarnpHost] = 1;

    for (int round = 0; round < FarnpRounds; round++) begin
      int data_index;
      int cycles = 0;
      int delay;
      longint trigger;
      for (int d = 0; d < NumDies; d++)
        for (int h = 0; h < NumHosts; h++) if (h != FarnpHost) queue_random(d, h, 20, 0);
      queue_random(1, FarnpHost, 8, 0);
      data_index = farnp_queue_pattern(round, round);
      void'(farnp_queue_pattern(round, round + 1));

      while (farnp_taken[data_index] < 0 && cycles < FarnpAnswerLimit) begin
        wait_core(0);
        cycles++;
      end
      if (farnp_taken[data_index] < 0) begin
        tb_error($sformatf("round %0d: the request with data was never taken", round));
        break;
      end

      // the first round, and every round that aims at the pause, measures the loss latency
      if (owed || latency < 0) delay = 3 * (round % 8);
      else delay = FarnpPauseCycles + 16 + 4 * (round % 10) - latency;
      if (delay < 0) delay = 0;
      wait_core(0, delay);
      #(97 * (round % 5));
      trigger = farnp_cycle;
      sb.loss_allowed[0][FarnpHost] = 1;
      sb.loss_allowed[1][FarnpHost] = 1;
      hot_reset_pulse(1, FarnpHost);
      wait_tunnel(FarnpHost, cycles);
      if (farnp_fall_cycle > trigger) latency = int'(farnp_fall_cycle - trigger);
      $display("round %0d: far host lost %0d cycles after the hot reset, %0d cycles after the request with data was taken",
               round, latency, farnp_fall_cycle - farnp_taken[data_index]);

      // every watched request of the round ends before the next one
      cycles = 0;
      while ((farnp_pending.size() > 0 || farnp_by_tag.num() > 0 ||
              requester.send_queue.size() > 0) && cycles < FarnpAnswerLimit) begin
        wait_core(0, 10);
        cycles += 10;
      end
      if (cycles >= FarnpAnswerLimit)
        tb_error($sformatf("round %0d: %0d watched requests not taken and %0d not answered",
                           round, farnp_pending.size(), farnp_by_tag.num()));
      wait_core(0, 200);
      farnp_check_log(round);
    end
    drain(100_000);

    // one answer each, with the status of its case
    foreach (farnp_tlp[i]) begin
      string what = $sformatf("round %0d %s (tag %0d)", farnp_round[i], farnp_tlp[i].describe(),
                              req_tag(farnp_tlp[i].hdr));
      logic [2:0] status = 3'(farnp_status[i]);
      if (farnp_answers[i] != 1) begin
        tb_error($sformatf("%s: %0d completions", what, farnp_answers[i]));
        continue;
      end
      if (farnp_owed[i]) begin
        if (farnp_kind[i] == FarnpGood) owed_good++;
        else owed_bad++;
      end
      if (status == CplStatusCa) begin
        if (!farnp_cut[i]) tb_error($sformatf("%s: Completer Abort without a far host loss", what));
        if (farnp_kind[i] == FarnpGood) good_ca++;
        else bad_ca++;
        if (farnp_owed[i] && farnp_kind[i] == FarnpGood) owed_good_ca++;
        if (farnp_owed[i] && farnp_kind[i] != FarnpGood) owed_bad_ca++;
      end else if (status == CplStatusUr) begin
        if (farnp_kind[i] == FarnpGood) tb_error($sformatf("%s: UR for a good request", what));
        if (farnp_kind[i] == FarnpMalformed) malformed_ur++;
        if (farnp_kind[i] == FarnpUnsupported) unsupported_ur++;
      end else if (status == CplStatusSc) begin
        if (farnp_kind[i] != FarnpGood)
          tb_error($sformatf("%s: successful completion for a failing request", what));
        if (farnp_owed[i])
          tb_error($sformatf("%s: successful completion although its data beat was owed at the loss",
                             what));
      end else begin
        tb_error($sformatf("%s: completion status %0d", what, status));
      end
    end

    // only the failing requests answered with UR are counted
    apb_read(0, host_reg(FarnpHost, RegMalformedCount), value);
    if (value[15:0] != 16'(malformed_ur))
      tb_error($sformatf("MALFORMED_COUNT reads %0d, %0d malformed requests got their UR",
                         value[15:0], malformed_ur));
    apb_read(0, host_reg(FarnpHost, RegUnsupportedCount), value);
    if (value[15:0] != 16'(unsupported_ur))
      tb_error($sformatf("UNSUPPORTED_COUNT reads %0d, %0d MRdLk got their UR", value[15:0],
                         unsupported_ur));

    $display("die A host %0d: %0d far host losses, %0d watched requests", FarnpHost, farnp_falls,
             farnp_tlp.size());
    $display("failing requests: %0d answered with Completer Abort (%0d without an owed beat), %0d malformed and %0d unsupported with UR",
             bad_ca, bad_ca - owed_bad_ca, malformed_ur, unsupported_ur);
    $display("data beat owed at the loss: %0d good requests (%0d Completer Aborts), %0d failing requests (%0d Completer Aborts); %0d good requests aborted in all",
             owed_good, owed_good_ca, owed_bad, owed_bad_ca, good_ca);
    if (farnp_falls != FarnpRounds)
      tb_error($sformatf("%0d far host losses for %0d hot resets", farnp_falls, FarnpRounds));
    if (owed && owed_good_ca == 0)
      tb_error("no good request with data had its beat owed at the loss");
    if (owed && owed_bad == 0)
      tb_error("no failing request with data had its beat owed at the loss");
    if (!owed && bad_ca == owed_bad_ca)
      tb_error("no failing request without an owed beat was cut off by the loss before its UR");
  endtask

  // both directions of the host without losses once the tunnel is back
  task automatic farnp_strict(input int count);
    sb.allow_loss(0);
    sb.far_up(0, FarnpHost);
    sb.far_up(1, FarnpHost);
    queue_random(0, FarnpHost, count, 0);
    queue_random(1, FarnpHost, count, 0);
    drain(100_000);
  endtask

  // a paused write and one request with data behind it, nothing after them, so no header of die
  // A host 2 waits at the port while the request's beat is owed
  function automatic int farnp_owed_pattern(input int round, input int pause);
    lbn_tb_host_ctl ctl = get_host(0, FarnpHost);
    lbn_tb_tlp tlp;
    int kind = FarnpGood;
    tlp = make_request(ctl, GEN_MWR32, 512);
    tlp.hdr[14] = 1'b0;
    tlp.pause_beat = 1 + round % 3;
    tlp.pause_cycles = pause;
    ctl.send_queue.push_back(tlp);
    if (round % 3 == 2) tlp = farnp_bad_request(ctl, 5 + round % 2, kind);
    else tlp = farnp_data_request(ctl, round);
    farnp_watch(tlp, kind, round);
    ctl.send_queue.push_back(tlp);
    return farnp_tlp.size() - 1;
  endfunction

  task automatic farnp_wait_taken(input int index, input string what);
    int cycles = 0;
    while (farnp_taken[index] < 0 && cycles < FarnpAnswerLimit) begin
      wait_core(0);
      cycles++;
    end
    if (farnp_taken[index] < 0) tb_error($sformatf("%s: the request with data was never taken", what));
  endtask

  // The request was owed its beat at the drain timer when its last beat was not taken by then.
  // Such a request gets one Completer Abort built as its UR would be, before its beat and at
  // most 24 cycles after the timer.
  function automatic bit farnp_check_abandoned(input int index, input longint fall);
    string what = $sformatf("round %0d %s (tag %0d)", farnp_round[index],
                            farnp_tlp[index].describe(), req_tag(farnp_tlp[index].hdr));
    longint timer = fall + longint'(FarnpDrainTime);
    string mismatch;
    if (farnp_last_cycle[index] >= 0 && farnp_last_cycle[index] <= timer + FarnpTimerSlack)
      return 0;
    if (farnp_answers[index] != 1) begin
      tb_error($sformatf("%s: %0d completions, its beat owed at the drain timer", what,
                         farnp_answers[index]));
      return 1;
    end
    mismatch = sb.ref_model.local_cpl_mismatch(farnp_answer_hdr[index], farnp_tlp[index].hdr,
                                               CplStatusCa,
                                               sb.ref_model.ur_byte_count(farnp_tlp[index].hdr));
    if (mismatch != "") tb_error($sformatf("%s: abort at the drain timer with %s", what, mismatch));
    if (farnp_answer_cycle[index] > timer + FarnpTimerSlack)
      tb_error($sformatf("%s: abort %0d cycles after the far host loss, drain timer %0d", what,
                         farnp_answer_cycle[index] - fall, FarnpDrainTime));
    if (farnp_last_cycle[index] >= 0 && farnp_answer_cycle[index] > farnp_last_cycle[index])
      tb_error($sformatf("%s: abort after its late beat", what));
    return 1;
  endfunction

  // every watched request ended exactly once
  task automatic farnp_check_once();
    foreach (farnp_tlp[i])
      if (farnp_answers[i] != 1)
        tb_error($sformatf("round %0d %s (tag %0d): %0d completions", farnp_round[i],
                           farnp_tlp[i].describe(), req_tag(farnp_tlp[i].hdr), farnp_answers[i]));
  endtask

  // die B host 2 goes through hot reset while die A host 2 owes the beat of a request with data,
  // and the beat comes well after the drain timer; it must be dropped and counted
  task automatic test_farnp_late_beat();
    lbn_tb_host_ctl requester = get_host(0, FarnpHost);
    logic [ApbDataW-1:0] value;
    int abandoned = 0;
    int late_beats = 0;
    lbn_tb_host_ctl completer = get_host(1, FarnpHost);
    requester.ing_valid_percent = 100;
    completer.cpl_delay = 1;
    bring_up();
    sb.loss_allowed[0][FarnpHost] = 1;
    sb.loss_allowed[1][FarnpHost] = 1;

    for (int round = 0; round < FarnpLateRounds; round++) begin
      int index;
      int cycles;
      longint fall;
      for (int d = 0; d < NumDies; d++)
        for (int h = 0; h < NumHosts; h++) if (h != FarnpHost) queue_random(d, h, 20, 0);
      index = farnp_owed_pattern(round, FarnpLatePause);
      farnp_wait_taken(index, $sformatf("round %0d", round));
      wait_core(0, 3 * (round % 4));
      sb.loss_allowed[0][FarnpHost] = 1;
      sb.loss_allowed[1][FarnpHost] = 1;
      hot_reset_pulse(1, FarnpHost);
      wait_tunnel(FarnpHost, cycles);
      fall = farnp_fall_cycle;

      // the paused write resumes long after the timer, the request's beat follows it
      cycles = 0;
      while (farnp_last_cycle[index] < 0 && cycles < 2 * FarnpLatePause) begin
        wait_core(0, 10);
        cycles += 10;
      end
      wait_core(0, 200);
      $display("round %0d: %s taken %0d cycles before the far host loss, answered %0d and its beat taken %0d cycles after it",
               round, farnp_tlp[index].describe(), fall - farnp_taken[index],
               farnp_answer_cycle[index] - fall, farnp_last_cycle[index] - fall);
      if (farnp_last_cycle[index] < 0) tb_error($sformatf("round %0d: the late beat was never taken", round));
      if (farnp_check_abandoned(index, fall)) begin
        abandoned++;
        if (farnp_last_cycle[index] >= 0) late_beats += farnp_tlp[index].data_beats();
      end
    end
    drain(100_000);
    farnp_check_once();

    apb_read(0, host_reg(FarnpHost, FarnpLateBeatCount), value);
    $display("die A host %0d: %0d requests owed their beat at the drain timer, %0d late beats sent, LATE_BEAT_COUNT %0d",
             FarnpHost, abandoned, late_beats, value[15:0]);
    if (abandoned == 0) tb_error("no request with data owed its beat at the drain timer");
    if (late_beats == 0) tb_error("no beat of an abandoned request was sent");
    if (value[15:0] != 16'(late_beats))
      tb_error($sformatf("LATE_BEAT_COUNT reads %0d, %0d beats of abandoned requests were taken",
                         value[15:0], late_beats));
    edge_credits_home(0, FarnpHost);
    farnp_strict(100);
    edge_credits_home(0, FarnpHost);
  endtask

  // the controller never sends the beat; after the abort its credits are whole while the beat is
  // still withheld, and its own link-down then ends the wait at the port
  task automatic test_farnp_beat_never();
    lbn_tb_host_ctl requester = get_host(0, FarnpHost);
    logic [ApbDataW-1:0] value;
    int abandoned = 0;
    lbn_tb_host_ctl completer = get_host(1, FarnpHost);
    requester.ing_valid_percent = 100;
    completer.cpl_delay = 1;
    bring_up();

    for (int round = 0; round < FarnpNeverRounds; round++) begin
      int index;
      int cycles;
      longint fall;
      sb.loss_allowed[0][FarnpHost] = 1;
      sb.loss_allowed[1][FarnpHost] = 1;
      index = farnp_owed_pattern(round, FarnpNeverPause);
      farnp_wait_taken(index, $sformatf("round %0d", round));
      wait_core(0, 5 * round);
      hot_reset_pulse(1, FarnpHost);
      wait_tunnel(FarnpHost, cycles);
      fall = farnp_fall_cycle;
      cycles = 0;
      while (farnp_answers[index] == 0 && farnp_cycle < fall + 2 * FarnpDrainTime + 1000) begin
        wait_core(0, 10);
        cycles += 10;
      end
      wait_core(0, 500);
      $display("round %0d: %s taken %0d cycles before the far host loss, answered %0d cycles after it, beat withheld",
               round, farnp_tlp[index].describe(), fall - farnp_taken[index],
               farnp_answer_cycle[index] - fall);
      if (farnp_last_cycle[index] >= 0) tb_error($sformatf("round %0d: the withheld beat was taken", round));
      if (farnp_check_abandoned(index, fall)) abandoned++;
      edge_credits_home(0, FarnpHost);
      apb_read(0, host_reg(FarnpHost, FarnpLateBeatCount), value);
      if (value[15:0] != 0)
        tb_error($sformatf("round %0d: LATE_BEAT_COUNT reads %0d with no beat sent", round,
                           value[15:0]));

      // the controller's link-down forgets the owed beats
      sb.loss_allowed[0][FarnpHost] = 1;
      sb.loss_allowed[1][FarnpHost] = 1;
      hot_reset_pulse(0, FarnpHost);
      wait_tunnel(FarnpHost, cycles);
      farnp_lasts = farnp_data_order.size();
      drain(50_000);
    end
    farnp_check_once();
    $display("die A host %0d: %0d requests answered at the drain timer with their beat never sent",
             FarnpHost, abandoned);
    if (abandoned == 0) tb_error("no request with data owed its beat at the drain timer");
    farnp_strict(100);
    edge_credits_home(0, FarnpHost);
    apb_read(0, host_reg(FarnpHost, FarnpLateBeatCount), value);
    if (value[15:0] != 0) tb_error($sformatf("LATE_BEAT_COUNT reads %0d at the end", value[15:0]));
  endtask

  // A core reset of die B is a link reset for die A, which loses the far host of every host
  // without a hot reset at any port. Die A's reads are outstanding on every host, and die A
  // host 2 owes the beat of a request with data until well after the drain timer.
  task automatic test_farnp_far_core_reset();
    lbn_tb_host_ctl requester = get_host(0, FarnpHost);
    logic [ApbDataW-1:0] value;
    int outstanding[NumHosts];
    int aborts[NumHosts];
    int total = 0;
    int abandoned = 0;
    int late_beats = 0;
    int index;
    int cycles;
    bit err;
    longint fall;
    requester.ing_valid_percent = 100;
    bring_up();
    sb.allow_loss(1);
    for (int h = 0; h < NumHosts; h++) begin
      get_host(1, h).hold_completions = 1;
      for (int i = 0; i < 12; i++)
        get_host(0, h).send_queue.push_back(cut_read(0, h, 64 * int'(urand_range(1, 4))));
    end
    cycles = 0;
    while (cycles < FarnpAnswerLimit) begin
      bit busy = 0;
      for (int h = 0; h < NumHosts; h++) if (get_host(0, h).send_queue.size() > 0) busy = 1;
      if (!busy) break;
      wait_core(0);
      cycles++;
    end
    wait_core(0, 500);
    index = farnp_owed_pattern(0, FarnpCoreResetPause);
    farnp_wait_taken(index, "core reset");
    wait_core(0, 20);
    for (int h = 0; h < NumHosts; h++) begin
      outstanding[h] = sb.np_by_tag[0][h].num();
      aborts[h] = sb.ca_count[0][h];
      total += outstanding[h];
    end

    #(500);
    rst_core_n[1] = 1'b0;
    sb.core_reset(1);
    for (int h = 0; h < NumHosts; h++) get_host(1, h).link_up = 0;
    wait_core(0, 20);
    #(333);
    rst_core_n[1] = 1'b1;
    wait_core(1, 1);
    apb_access(1, 1'b0, RegId, '0, value, err);
    if (err || value != IdValue)
      tb_error($sformatf("first APB read after die B's core reset: %08h, slverr %0d", value, err));
    for (int h = 0; h < NumHosts; h++) begin
      get_host(1, h).link_up = 1;
      get_host(1, h).hold_completions = 0;
    end
    cut_wait_tunnels(cycles);
    fall = farnp_fall_cycle;
    cycles = 0;
    while (farnp_last_cycle[index] < 0 && cycles < 2 * FarnpCoreResetPause) begin
      wait_core(0, 10);
      cycles += 10;
    end
    wait_core(0, 200);
    drain(100_000);

    $display("die B core reset with %0d reads of die A outstanding, %s taken %0d cycles before die A host 2's far host loss, answered %0d and its beat taken %0d cycles after it",
             total, farnp_tlp[index].describe(), fall - farnp_taken[index],
             farnp_answer_cycle[index] - fall, farnp_last_cycle[index] - fall);
    for (int h = 0; h < NumHosts; h++) begin
      int seen = sb.ca_count[0][h] - aborts[h];
      $display("die A host %0d: %0d requests outstanding at the reset, %0d completer aborts", h,
               outstanding[h], seen);
      if (seen != outstanding[h])
        tb_error($sformatf("die A host %0d: %0d completer aborts for %0d requests outstanding at the link reset",
                           h, seen, outstanding[h]));
      if (sb.np_by_tag[0][h].num() != 0)
        tb_error($sformatf("die A host %0d: %0d requests without a completion after the link reset",
                           h, sb.np_by_tag[0][h].num()));
    end
    if (farnp_last_cycle[index] < 0) tb_error("the late beat was never taken");
    if (farnp_check_abandoned(index, fall)) begin
      abandoned++;
      if (farnp_last_cycle[index] >= 0) late_beats += farnp_tlp[index].data_beats();
    end
    farnp_check_once();
    apb_read(0, host_reg(FarnpHost, FarnpLateBeatCount), value);
    $display("die A host %0d: %0d requests owed their beat at the drain timer, %0d late beats, LATE_BEAT_COUNT %0d",
             FarnpHost, abandoned, late_beats, value[15:0]);
    if (total == 0) tb_error("no request was outstanding at the link reset");
    if (abandoned == 0) tb_error("no request with data owed its beat at the drain timer of the link reset");
    if (value[15:0] != 16'(late_beats))
      tb_error($sformatf("LATE_BEAT_COUNT reads %0d, %0d beats of abandoned requests were taken",
                         value[15:0], late_beats));
    for (int h = 0; h < NumHosts; h++) edge_credits_home(0, h);
    cut_rejoin_traffic(50);
    for (int h = 0; h < NumHosts; h++) edge_credits_home(0, h);
  endtask

  task automatic run_farnp_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "farnp_data_owed": fork test_farnp(1); join
      "farnp_malformed": fork test_farnp(0); join
      "farnp_late_beat": fork test_farnp_late_beat(); join
      "farnp_beat_never": fork test_farnp_beat_never(); join
      "farnp_far_core_reset": fork test_farnp_far_core_reset(); join
      default: found = 1'b0;
    endcase
  endtask
