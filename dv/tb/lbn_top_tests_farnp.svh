  localparam int FarnpHost = 2;
  localparam int FarnpRounds = 20;
  localparam int FarnpPauseCycles = 400;
  localparam int FarnpBurst = 24;
  localparam int FarnpAnswerLimit = 30_000;
  localparam int FarnpGood = 0;
  localparam int FarnpMalformed = 1;
  localparam int FarnpUnsupported = 2;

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
        host_ing_data_last[0][FarnpHost])
      farnp_lasts++;

    // the completion that ends a watched request
    if (host_egr_hdr_valid[0][FarnpHost] && host_egr_hdr_ready[0][FarnpHost] &&
        is_cpl(egress_hdr)) begin
      tag = int'(cpl_tag(egress_hdr));
      if (farnp_by_tag.exists(tag)) begin
        index = farnp_by_tag[tag];
        farnp_status[index] = int'(cpl_status(egress_hdr));
        farnp_answers[index]++;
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

  task automatic run_farnp_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "farnp_data_owed": fork test_farnp(1); join
      "farnp_malformed": fork test_farnp(0); join
      default: found = 1'b0;
    endcase
  endtask
