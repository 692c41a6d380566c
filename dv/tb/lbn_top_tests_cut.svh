  localparam int CutPauseLong = 12_000;
  localparam int CutPauseShort = 300;
  localparam int CutRejoinLimit = 100_000;
  localparam int CutOpenWait = 6_000;
  localparam int CutOpenHold = 200;
  localparam real CutLatencySlack = 1.10;
  localparam int CutLatencyExtra = 4;
  localparam logic [ApbAddrW-1:0] CutLateCplCount = 16'h0020;
  localparam int CutIngRingPHdr = 48;
  localparam int CutIngRingPSlots = 256;
  localparam int CutEgrRingPHdr = 64;
  localparam int CutEgrRingPSlots = 256;
  localparam int CutEgrRingCplHdr = 544;
  localparam int CutEgrRingCplSlots = 704;

  // a request whose data pauses after some beats, or that its controller discontinues
  function automatic lbn_tb_tlp cut_request(input int die, input int host, input gen_kind_e kind,
                                            input int bytes, input int pause_beat = -1,
                                            input int pause_cycles = 0, input bit abandon = 0,
                                            input int beats = -1);
    lbn_tb_tlp tlp = make_request(get_host(die, host), kind, bytes);
    tlp.pause_beat = pause_beat;
    tlp.pause_cycles = pause_cycles;
    tlp.abandon = abandon;
    tlp.beats = beats;
    return tlp;
  endfunction

  // a memory read of whole DWs from a 512-byte boundary
  function automatic lbn_tb_tlp cut_read(input int die, input int host, input int bytes);
    lbn_tb_tlp tlp = make_request(get_host(die, host), GEN_MRD32, bytes);
    tlp.hdr[35:32] = 4'hf;
    tlp.hdr[39:36] = (bytes > 4) ? 4'hf : 4'h0;
    tlp.hdr = set_addr(tlp.hdr, hdr_addr(tlp.hdr) & ~64'h1ff);
    return tlp;
  endfunction

  function automatic real cut_mean_latency(input int die, input int host_mask);
    longint sum = 0;
    longint count = 0;
    for (int h = 0; h < NumHosts; h++) begin
      if (!host_mask[h]) continue;
      sum += sb.host_latency_sum[die][h];
      count += sb.host_latency_count[die][h];
    end
    return (count == 0) ? 0.0 : real'(sum) / real'(count);
  endfunction

  task automatic cut_host_count(input int die, input int host, input logic [ApbAddrW-1:0] offset,
                                output int count);
    logic [ApbDataW-1:0] value;
    apb_read(die, host_reg(host, offset), value);
    count = int'(value[15:0]);
  endtask

  // ingress credits of the data classes back at their initial values once idle
  task automatic cut_credits_home(input int die, input int host);
    lbn_tb_host_ctl ctl = get_host(die, host);
    int classes[2] = '{CLASS_P, CLASS_CPL};
    wait_core(die, 200);
    foreach (classes[i]) begin
      int c = classes[i];
      int hdr_init = int'(host_ing_cred_hdr_init[die][host][c]);
      int data_init = int'(host_ing_cred_data_init[die][host][c]);
      if ((hdr_init != 0 && ctl.ing_cred_hdr[c] != hdr_init) ||
          (data_init != 0 && ctl.ing_cred_data[c] != data_init))
        tb_error($sformatf(
                 "die %0d host %0d: class %0d ingress credits %0d/%0d when idle, %0d/%0d advertised",
                 die,
                 host,
                 c,
                 ctl.ing_cred_hdr[c],
                 ctl.ing_cred_data[c],
                 hdr_init,
                 data_init
                 ));
    end
    if (ctl.ing_cred_data[CLASS_NP] != int'(host_ing_cred_data_init[die][host][CLASS_NP]) &&
        host_ing_cred_data_init[die][host][CLASS_NP] != '0)
      tb_error($sformatf("die %0d host %0d: NP ingress data credits %0d when idle, %0d advertised",
                         die, host, ctl.ing_cred_data[CLASS_NP],
                         host_ing_cred_data_init[die][host][CLASS_NP]));
  endtask

  // header taken at a port and some of its data delivered, the rest missing for a while, so a
  // short tlp on its way through does not count
  task automatic cut_wait_open(input int die, input int host, input int cycles, output bit seen);
    lbn_tb_host_ctl ctl = get_host(die, host);
    int open_cycles = 0;
    seen = 0;
    for (int i = 0; i < cycles && !seen; i++) begin
      wait_core(die);
      open_cycles = (ctl.egr_open != 0) ? open_cycles + 1 : 0;
      seen = (open_cycles >= CutOpenHold);
    end
  endtask

  task automatic cut_wait_tunnels(output int cycles);
    cycles = 0;
    while (!(&host_far_link_up[0] && &host_far_link_up[1]) && cycles < CutRejoinLimit) begin
      wait_core(0);
      cycles++;
    end
    $display("every tunnel up %0d cycles after the wait started", cycles);
    if (cycles >= CutRejoinLimit) tb_error("tunnels not back after the reset");
  endtask

  // strict traffic on every port once the tunnels are back
  task automatic cut_rejoin_traffic(input int count);
    sb.allow_loss(0);
    for (int d = 0; d < NumDies; d++) for (int h = 0; h < NumHosts; h++) sb.far_up(d, h);
    for (int d = 0; d < NumDies; d++) for (int h = 0; h < NumHosts; h++) queue_random(d, h, count, 0);
    drain(300_000);
  endtask

  // one host pauses in the middle of a write while three hosts run at full rate
  task automatic test_cut_pause_long();
    lbn_tb_host_ctl paused_host = get_host(0, 0);
    lbn_tb_tlp paused;
    real baseline;
    real during;
    real latency_base;
    real latency_during;
    int count = 500;
    set_word_delay(50);
    full_rate_hosts();
    bring_up();

    sb.latency_clear();
    queue_writes(0, 4'he, count, GEN_MWR32, 256);
    measure_throughput(1, 4'he, longint'(count) * 3 * 256, baseline);
    drain();
    latency_base = cut_mean_latency(1, 4'he);

    paused = cut_request(0, 0, GEN_MWR64, 512, 2, CutPauseLong);
    paused_host.send_queue.push_back(paused);
    queue_writes(0, 4'h1, 8, GEN_MWR32, 256);
    wait_core(0, 200);
    sb.latency_clear();
    queue_writes(0, 4'he, count, GEN_MWR32, 256);
    measure_throughput(1, 4'he, longint'(count) * 3 * 256, during);
    latency_during = cut_mean_latency(1, 4'he);
    $display("THROUGHPUT %0.1f Gb/s hosts 1 to 3 alone, %0.1f Gb/s while host 0 pauses mid-TLP",
             baseline, during);
    $display("LATENCY hosts 1 to 3 mean %0.1f cycles alone, %0.1f cycles while host 0 pauses",
             latency_base, latency_during);
    if (paused_host.ing_pause_cycles < CutPauseLong / 2)
      tb_error($sformatf("host 0 paused only %0d cycles by the end of the measurement",
                         paused_host.ing_pause_cycles));
    if (during < 0.95 * baseline)
      tb_error($sformatf(
               "hosts 1 to 3 slowed from %0.1f to %0.1f Gb/s by a paused host 0", baseline, during));
    if (latency_during > latency_base * CutLatencySlack + CutLatencyExtra)
      tb_error($sformatf("hosts 1 to 3 mean latency rose from %0.1f to %0.1f cycles",
                         latency_base, latency_during));
    drain(300_000);
    if (paused_host.ing_paused == 0) tb_error("no TLP paused in the middle of its data");
    $display("host 0: %0d TLPs paused for %0d cycles in all", paused_host.ing_paused,
             paused_host.ing_pause_cycles);
  endtask

  // hot reset of the sending or the receiving host with a write partly delivered at the far port
  task automatic test_cut_hot_reset(input bit receiver);
    lbn_tb_host_ctl sender = get_host(0, 1);
    int cycles;
    bit seen;
    set_word_delay(50);
    full_rate_hosts();
    bring_up();
    sb.loss_allowed[0][1] = 1;
    sb.loss_allowed[1][1] = 1;
    queue_writes(0, 4'hd, 300, GEN_MWR32, 256);
    queue_writes(1, 4'hd, 300, GEN_MWR32, 256);
    queue_writes(0, 4'h2, 4, GEN_MWR32, 128);
    sender.send_queue.push_back(cut_request(0, 1, GEN_MWR32, 512, 3, CutPauseLong));
    queue_writes(0, 4'h2, 4, GEN_MWR32, 128);

    cut_wait_open(1, 1, CutOpenWait, seen);
    if (!seen) tb_error("the paused write never reached die B host 1 in part");
    else $display("%0t die B host 1 holds a partly delivered write", $time);
    hot_reset_pulse(receiver ? 1 : 0, 1);
    wait_tunnel(1, cycles);
    drain(300_000);
    $display("die B host 1: %0d TLPs ended with discontinue, %0d of them while its far host was lost",
             sb.cut_count[1][1], sb.cut_lost[1][1]);
    if (!receiver && sb.cut_count[1][1] == 0)
      tb_error("the partly delivered write was not ended with discontinue at die B host 1");
    if (receiver && get_host(1, 1).egr_reset_open == 0)
      tb_error("die B host 1 entered hot reset with no write partly delivered at its port");
    cut_rejoin_traffic(150);
  endtask

  // core reset of the sending or the receiving die with a write partly delivered at the far port
  task automatic test_cut_core_reset(input int die);
    lbn_tb_host_ctl sender = get_host(0, 1);
    logic [ApbDataW-1:0] value;
    bit err;
    int cycles;
    bit seen;
    bit open_at_reset;
    set_word_delay(50);
    full_rate_hosts();
    bring_up();
    sb.allow_loss(1);
    for (int d = 0; d < NumDies; d++)
      for (int h = 0; h < NumHosts; h++) if (h != 1) queue_random(d, h, 200, 0);
    sender.send_queue.push_back(cut_request(0, 1, GEN_MWR64, 512, 3, CutPauseLong));

    cut_wait_open(1, 1, CutOpenWait, seen);
    if (!seen) tb_error("the paused write never reached die B host 1 in part");
    open_at_reset = (get_host(1, 1).egr_open != 0);
    #(500);
    rst_core_n[die] = 1'b0;
    sb.core_reset(die);
    for (int h = 0; h < NumHosts; h++) get_host(die, h).link_up = 0;
    wait_core(1 - die, 20);
    #(333);
    rst_core_n[die] = 1'b1;
    wait_core(die, 1);
    apb_access(die, 1'b0, RegId, '0, value, err);
    if (err || value != IdValue)
      tb_error($sformatf("first APB read after the core reset: %08h, slverr %0d", value, err));
    for (int h = 0; h < NumHosts; h++) get_host(die, h).link_up = 1;
    cut_wait_tunnels(cycles);
    drain(300_000);
    $display("die B host 1: write open at the reset %0d, %0d TLPs ended with discontinue",
             open_at_reset, sb.cut_count[1][1]);
    if (!open_at_reset) tb_error("no write was partly delivered at die B host 1 when the reset hit");
    if (die == 0 && sb.cut_count[1][1] == 0)
      tb_error("the partly delivered write was not ended with discontinue after die A's reset");
    if (die == 1 && get_host(1, 1).egr_reset_open == 0)
      tb_error("die B was reset with no write partly delivered at its host 1 port");
    cut_rejoin_traffic(100);
  endtask

  // a crc error in a flit that carries the continuation of a tlp
  task automatic test_cut_split_crc();
    int crc[NumDies];
    int replays[NumDies];
    int naks[NumDies];
    int retrains[NumDies];
    int hits = 0;
    int cycles = 0;
    bit stop = 0;
    lbn_tb_host_ctl paused_host = get_host(0, 0);
    set_word_delay(50);
    full_rate_hosts();
    bring_up();
    queue_writes(0, 4'he, 400, GEN_MWR32, 256);
    repeat (80)
    paused_host.send_queue.push_back(
        cut_request(0, 0, GEN_MWR64, 512, int'(urand_range(1, 4)), int'(urand_range(40, 200))));
    fork
      begin
        while (!stop && hits < 4) begin
          @(g_die[0].u_mon.flit_cont);
          if (stop) break;
          g_die[0].u_phy.flip_history(2, 0, 3);
          hits++;
          wait_core(0, 1500);
        end
      end
    join_none
    while (hits < 4 && cycles < 60_000) begin
      wait_core(0, 100);
      cycles += 100;
    end
    stop = 1;
    drain(300_000);
    read_link_counters(1, crc[1], replays[1], naks[1], retrains[1]);
    read_link_counters(0, crc[0], replays[0], naks[0], retrains[0]);
    $display("%0d errors placed in flits with a continuation, %0d continuations and %0d open first segments sent",
             hits, g_die[0].u_mon.cont_segments, g_die[0].u_mon.open_first_segments);
    if (hits == 0) tb_error("no flit carrying a continuation segment was corrupted");
    if (crc[1] < hits) tb_error($sformatf("die B counted %0d CRC errors for %0d hits", crc[1], hits));
    if (replays[0] == 0) tb_error("die A counted no replay");
  endtask

  // a discontinued tlp of every data class between good ones
  task automatic test_cut_discontinue();
    lbn_tb_host_ctl ctl = get_host(0, 2);
    lbn_tb_host_ctl completer = get_host(1, 2);
    int malformed;
    int unsupported;
    int expected = 0;
    gen_kind_e np_kinds[4] = '{GEN_IOWR, GEN_CFGWR0, GEN_FETCHADD, GEN_CAS};
    bring_up();

    // posted, short of their length, on their natural last beat, after a pause
    for (int round = 0; round < 12; round++) begin
      queue_writes(0, 4'h4, 2, GEN_MWR32, 128);
      ctl.send_queue.push_back(cut_request(0, 2, GEN_MWR32, 512, 1, CutPauseShort, 1, 3));
      expected++;
    end
    ctl.send_queue.push_back(cut_request(0, 2, GEN_MWR64, 128, -1, 0, 1));
    ctl.send_queue.push_back(cut_request(0, 2, GEN_MWR32, 4, -1, 0, 1));
    ctl.send_queue.push_back(cut_request(0, 2, GEN_MSGD, 64, -1, 0, 1));
    ctl.send_queue.push_back(cut_request(0, 2, GEN_MWR64, 256, 2, CutPauseShort, 1));
    expected += 4;
    queue_random(0, 2, 40, 0);

    // non-posted with data, discontinued on their only beat
    foreach (np_kinds[i]) begin
      ctl.send_queue.push_back(
          cut_request(0, 2, np_kinds[i], (np_kinds[i] == GEN_CAS) ? 16 : 4, -1, 0, 1));
      expected++;
      ctl.send_queue.push_back(make_request(ctl, GEN_MRD32, 64));
    end
    queue_random(0, 2, 40, 0);
    drain(200_000);

    // a completion with data discontinued by its completer
    completer.cpl_split_bytes = 256;
    completer.cpl_abandon_count = 1;
    completer.cpl_abandon_beat = 3;
    ctl.send_queue.push_back(cut_read(0, 2, 256));
    drain(200_000);
    queue_random(0, 2, 40, 0);
    queue_random(1, 2, 40, 0);
    drain(200_000);

    cut_credits_home(0, 2);
    cut_host_count(0, 2, RegMalformedCount, malformed);
    cut_host_count(0, 2, RegUnsupportedCount, unsupported);
    $display("die A host 2: %0d TLPs discontinued, %0d seen cut at die B, MALFORMED_COUNT %0d",
             ctl.ing_abandoned, sb.cut_abandoned[1][2], malformed);
    $display("die B host 2: %0d completions discontinued, %0d nullify aborts at die A",
             completer.ing_abandoned, sb.nullify_aborts[0][2]);
    if (ctl.ing_abandoned != expected)
      tb_error($sformatf("die A host 2 discontinued %0d TLPs, %0d planned", ctl.ing_abandoned,
                         expected));
    if (completer.ing_abandoned != 1)
      tb_error($sformatf("die B host 2 discontinued %0d completions, 1 planned",
                         completer.ing_abandoned));
    if (sb.nullify_aborts[0][2] != 1)
      tb_error($sformatf("%0d completer aborts for the discontinued completion, expected 1",
                         sb.nullify_aborts[0][2]));
    if (malformed != 0) tb_error($sformatf("MALFORMED_COUNT %0d after discontinued TLPs", malformed));
    if (unsupported != 0)
      tb_error($sformatf("UNSUPPORTED_COUNT %0d after discontinued TLPs", unsupported));
  endtask

  // completer discontinues a completion, alone or in the middle of a split read
  task automatic test_cut_cpl_nullify(input bit split);
    lbn_tb_host_ctl requester = get_host(0, 3);
    lbn_tb_host_ctl completer = get_host(1, 3);
    int reads = 4;
    int late;
    int stray;
    bring_up();
    queue_random(0, 3, 40, 0);
    drain(200_000);
    for (int i = 0; i < reads; i++) begin
      completer.cpl_abandon_count = 1;
      completer.cpl_pause_count = 1;
      if (split) begin
        completer.cpl_split_bytes = 64;
        completer.cpl_abandon_skip = 3;
        completer.cpl_abandon_beat = 1;
        completer.cpl_pause_beat = 1;
        completer.cpl_pause_cycles = CutPauseShort;
        requester.send_queue.push_back(cut_read(0, 3, 512));
      end else begin
        completer.cpl_split_bytes = 256;
        completer.cpl_abandon_skip = 0;
        completer.cpl_abandon_beat = 5;
        completer.cpl_pause_beat = 2;
        completer.cpl_pause_cycles = CutPauseShort;
        requester.send_queue.push_back(cut_read(0, 3, 256));
      end
      drain(200_000);
    end
    completer.cpl_abandon_count = 0;
    completer.cpl_pause_count = 0;
    completer.cpl_split_bytes = 64;
    queue_random(0, 3, 60, 0);
    queue_random(1, 3, 60, 0);
    drain(200_000);

    cut_host_count(0, 3, CutLateCplCount, late);
    cut_host_count(0, 3, RegStrayCplCount, stray);
    $display("die A host 3: %0d reads, %0d completions discontinued, %0d cut at the port, %0d completer aborts, LATE_CPL_COUNT %0d",
             reads, completer.ing_abandoned, sb.cut_abandoned[0][3], sb.nullify_aborts[0][3], late);
    if (completer.ing_abandoned != reads)
      tb_error($sformatf("die B host 3 discontinued %0d completions, %0d planned",
                         completer.ing_abandoned, reads));
    if (sb.nullify_aborts[0][3] != reads)
      tb_error($sformatf("%0d completer aborts ended the %0d nullified reads",
                         sb.nullify_aborts[0][3], reads));
    if (split && late != 4 * reads)
      tb_error($sformatf("LATE_CPL_COUNT %0d, expected %0d completions dropped after the nullified one",
                         late, 4 * reads));
    if (!split && late != 0) tb_error($sformatf("LATE_CPL_COUNT %0d, expected 0", late));
    if (stray != 0) tb_error($sformatf("STRAY_CPL_COUNT %0d, expected 0", stray));
    cut_credits_home(1, 3);
  endtask

  // a request times out while its completion is partly delivered at the requester port
  task automatic test_cut_cpl_timeout_partial();
    lbn_tb_host_ctl requester = get_host(0, 2);
    lbn_tb_host_ctl completer = get_host(1, 2);
    int timeout_units = 11;
    int reads = 3;
    int timeouts;
    int late;
    bring_up();
    apb_write(0, host_reg(2, RegCplTimeout), timeout_units);
    apb_write(0, RegCommit, 1);
    wait_core(0, 200);
    completer.cpl_delay = 1500;
    completer.cpl_split_bytes = 512;
    completer.cpl_pause_beat = 2;
    completer.cpl_pause_cycles = CutPauseLong;

    // one at a time, a later completion would wait behind the paused data at the completer
    repeat (reads) begin
      completer.cpl_pause_count = 1;
      requester.send_queue.push_back(cut_read(0, 2, 512));
      drain(300_000);
      wait_core(1, CutPauseLong);
    end
    completer.cpl_pause_count = 0;
    completer.cpl_delay = 2;

    cut_host_count(0, 2, RegTimeoutCount, timeouts);
    cut_host_count(0, 2, CutLateCplCount, late);
    $display("die A host 2: %0d reads, %0d completions cut at the port after their timeout, %0d completer aborts, TIMEOUT_COUNT %0d, LATE_CPL_COUNT %0d",
             reads, sb.cut_timeout[0][2], sb.timeout_aborts[0][2], timeouts, late);
    if (sb.cut_timeout[0][2] != reads)
      tb_error($sformatf("%0d completions ended with discontinue at their timeout, expected %0d",
                         sb.cut_timeout[0][2], reads));
    if (sb.timeout_aborts[0][2] != reads)
      tb_error($sformatf("%0d completer aborts for %0d timed out reads", sb.timeout_aborts[0][2],
                         reads));
    if (timeouts != reads) tb_error($sformatf("TIMEOUT_COUNT %0d, expected %0d", timeouts, reads));
    if (late != 0) tb_error($sformatf("LATE_CPL_COUNT %0d, expected 0", late));
    queue_random(0, 2, 40, 0);
    queue_random(1, 2, 40, 0);
    drain(300_000);
  endtask

  // data counts that disagree with the length, some after a pause
  task automatic test_cut_malformed();
    lbn_tb_host_ctl ctl = get_host(0, 1);
    int malformed;
    int planned = 0;
    bring_up();
    for (int round = 0; round < 3; round++) begin
      ctl.send_queue.push_back(cut_request(0, 1, GEN_MWR32, 256, 2, CutPauseShort, 0, 3));
      ctl.send_queue.push_back(make_request(ctl, GEN_MRD64, 128));
      ctl.send_queue.push_back(cut_request(0, 1, GEN_MWR64, 64, -1, 0, 0, 3));
      ctl.send_queue.push_back(make_request(ctl, GEN_MWR32, 64));
      ctl.send_queue.push_back(cut_request(0, 1, GEN_MWR32, 512, 4, CutPauseShort, 0, 20));
      ctl.send_queue.push_back(cut_request(0, 1, GEN_MSGD, 96, -1, 0, 0, 1));
      ctl.send_queue.push_back(cut_request(0, 1, GEN_IOWR, 4, -1, 0, 0, 2));
      ctl.send_queue.push_back(cut_request(0, 1, GEN_CFGWR0, 4, -1, 0, 0, 2));
      planned += 6;
      queue_random(0, 1, 20, 0);
    end
    drain(200_000);
    cut_host_count(0, 1, RegMalformedCount, malformed);
    $display("die A host 1: %0d TLPs with a bad data count, MALFORMED_COUNT %0d, %0d cut at die B, %0d UR",
             planned, malformed, sb.cut_abandoned[1][1], sb.ur_count[0][1]);
    if (malformed != planned)
      tb_error($sformatf("MALFORMED_COUNT %0d, expected %0d", malformed, planned));
    if (sb.ur_count[0][1] != 6) tb_error($sformatf("%0d UR completions, expected 6", sb.ur_count[0][1]));
    cut_credits_home(0, 1);
    queue_random(0, 1, 60, 0);
    queue_random(1, 1, 60, 0);
    drain(200_000);
  endtask

  // a completion from the link waits behind a write whose data is paused at its sender, so its
  // request times out, and the abort may pass the write while the completion never follows it
  task automatic test_cut_cpl_behind_paused();
    lbn_tb_host_ctl requester = get_host(1, 2);
    lbn_tb_host_ctl completer = get_host(0, 2);
    gen_kind_e kinds[4] = '{GEN_CFGWR0, GEN_IOWR, GEN_MRD32, GEN_MRD32};
    int sizes[4] = '{4, 4, 4, 64};
    int rounds = 4;
    int timeout_units = 11;
    int pause_cycles = 9_000;
    int answers = 0;
    int timeouts;
    int late;
    bring_up();
    apb_write(1, host_reg(2, RegCplTimeout), timeout_units);
    apb_write(1, RegCommit, 1);
    wait_core(1, 200);
    sb.ca_min = time'(timeout_units * ScanPeriodCycles) * CorePeriodPs;

    foreach (kinds[i]) begin
      int paused = completer.ing_paused;
      int taken;
      int aborts = sb.timeout_aborts[1][2];
      int cycles = 0;
      longint pause_seen;
      bit seen;
      lbn_tb_tlp request;
      completer.send_queue.push_back(cut_request(0, 2, GEN_MWR32, 512, 2, pause_cycles));
      while (completer.ing_paused == paused && cycles < CutOpenWait) begin
        wait_core(0);
        cycles++;
      end
      if (completer.ing_paused == paused) tb_error("the write at die A host 2 never paused");
      taken = completer.ing_tlps;
      request = make_request(requester, kinds[i], sizes[i]);
      requester.send_queue.push_back(request);
      answers += cut_answer_count(request.hdr, completer.cpl_split_bytes);

      // an answer without data goes into die A while the write still waits for its data
      if (kinds[i] != GEN_MRD32) begin
        cycles = 0;
        while (completer.ing_tlps == taken && cycles < CutOpenWait) begin
          wait_core(0);
          cycles++;
        end
        pause_seen = completer.ing_pause_cycles;
        wait_core(0, 20);
        if (completer.ing_tlps == taken || completer.ing_pause_cycles == pause_seen)
          tb_error($sformatf("round %0d: the %s answer was not taken at die A during the pause",
                             i, kinds[i].name()));
      end
      cut_wait_open(1, 2, CutOpenWait, seen);
      if (!seen) tb_error($sformatf("round %0d: the paused write never reached die B host 2 in part", i));

      drain(pause_cycles + 20_000);
      cut_host_count(1, 2, CutLateCplCount, late);
      $display("round %0d: %s from die B host 2, %0d completer aborts and LATE_CPL_COUNT %0d so far",
               i, kinds[i].name(), sb.timeout_aborts[1][2], late);
      if (sb.timeout_aborts[1][2] != aborts + 1)
        tb_error($sformatf("round %0d: the %s request behind the paused write got %0d completer aborts",
                           i, kinds[i].name(), sb.timeout_aborts[1][2] - aborts));
    end
    sb.ca_min = 0;

    cut_host_count(1, 2, RegTimeoutCount, timeouts);
    cut_host_count(1, 2, CutLateCplCount, late);
    $display("die B host 2: %0d requests, %0d completions sent, %0d completer aborts, TIMEOUT_COUNT %0d, LATE_CPL_COUNT %0d, %0d answers in time",
             rounds, answers, sb.timeout_aborts[1][2], timeouts, late, sb.answered_in_time);
    if (timeouts != rounds)
      tb_error($sformatf("TIMEOUT_COUNT %0d, expected %0d", timeouts, rounds));
    // every request times out before its last completion arrives, and an earlier completion
    // of a split read may still come in time
    if (late < rounds || late > answers)
      tb_error($sformatf("LATE_CPL_COUNT %0d, expected %0d to %0d", late, rounds, answers));
    if (completer.ing_paused != rounds)
      tb_error($sformatf("die A host 2 paused %0d writes, %0d planned", completer.ing_paused,
                         rounds));

    apb_write(1, host_reg(2, RegCplTimeout), CplTimeoutReset);
    apb_write(1, RegCommit, 1);
    wait_core(1, 200);
    queue_random(0, 2, 60, 0);
    queue_random(1, 2, 60, 0);
    drain(200_000);
  endtask

  // a read of die A host 1 times out while an earlier read's completion sits in the same egress
  // ring with its data paused at die B; the pause starts before the timeout and ends after the
  // bound, but before the earlier read's own timeout, so that completion must arrive whole
  task automatic test_cut_abort_behind_paused(input bit pause);
    lbn_tb_host_ctl requester = get_host(0, 1);
    lbn_tb_host_ctl completer = get_host(1, 1);
    int timeout_units = 11;
    int first_offset = 3_000;
    int pause_cycles = 4_200;
    longint earliest = sb.ref_model.timeout_min_cycles(timeout_units, 0);
    longint bound = sb.ref_model.timeout_max_cycles(timeout_units, 0);
    longint abort_at = -1;
    longint answer_at = -1;
    longint answer_end = -1;
    longint now = 0;
    longint payload_base;
    int cut_base;
    int tlps_base;
    int paused_base;
    int aborts_base;
    int cycles = 0;
    int timeouts;
    int late;
    bit idle;
    lbn_tb_tlp answered;
    lbn_tb_tlp unanswered;
    bring_up();
    apb_write(0, host_reg(1, RegCplTimeout), timeout_units);
    apb_write(0, RegCommit, 1);
    wait_core(0, 200);
    sb.ca_min = time'(earliest) * CorePeriodPs;
    payload_base = requester.egr_payload_bytes;
    cut_base = requester.egr_cut;
    paused_base = completer.ing_paused;
    aborts_base = sb.timeout_aborts[0][1];

    // the read that is never answered goes first
    tlps_base = completer.egr_tlps;
    completer.silent = 1;
    unanswered = cut_read(0, 1, 64);
    requester.send_queue.push_back(unanswered);
    while ((unanswered.ingress_time == 0 || completer.egr_tlps == tlps_base) &&
           cycles < CutOpenWait) begin
      wait_core(0);
      cycles++;
    end
    if (completer.egr_tlps == tlps_base) tb_error("the unanswered read never reached die B host 1");
    completer.silent = 0;

    // the answered read, split at 256 bytes, its first completion paused after one beat
    completer.cpl_split_bytes = 256;
    completer.cpl_pause_beat = 1;
    completer.cpl_pause_cycles = pause_cycles;
    completer.cpl_pause_count = pause ? 1 : 0;
    answered = cut_read(0, 1, 512);
    while (($time - unanswered.ingress_time) / CorePeriodPs < first_offset) wait_core(0);
    requester.send_queue.push_back(answered);

    // die A host 1 egress, in cycles from the unanswered read's header handshake, watched past
    // the bound so that the idle cycles before it are known
    while (now < 3 * bound && !(now > bound && abort_at >= 0 &&
                                requester.egr_payload_bytes - payload_base >= 512)) begin
      wait_core(0);
      now = longint'(($time - unanswered.ingress_time) / CorePeriodPs);
      if (host_egr_hdr_valid[0][1] && is_cpl(host_egr_hdr[0][1])) begin
        if (abort_at < 0 && cpl_tag(host_egr_hdr[0][1]) == req_tag(unanswered.hdr) &&
            cpl_status(host_egr_hdr[0][1]) == CplStatusCa)
          abort_at = now;
        if (answer_at < 0 && cpl_tag(host_egr_hdr[0][1]) == req_tag(answered.hdr)) answer_at = now;
      end
      if (host_egr_data_valid[0][1] && host_egr_data_ready[0][1] && host_egr_data_last[0][1])
        answer_end = now;
    end
    completer.cpl_pause_count = 0;
    completer.cpl_split_bytes = 64;

    idle = requester.idle_between(
        unanswered.ingress_time + time'(bound - DeadlineIdleCycles) * CorePeriodPs,
        unanswered.ingress_time + time'(bound) * CorePeriodPs);
    $display("die A host 1: answered read offered at %0d, its data ended at %0d, %0d bytes, %0d cut",
             answer_at, answer_end, requester.egr_payload_bytes - payload_base,
             requester.egr_cut - cut_base);
    $display("die A host 1: completer abort offered at %0d cycles, bound %0d, timeout from %0d, port idle before the bound %0d (%s)",
             abort_at, bound, earliest + 1, idle, verdict(abort_at >= 0 && abort_at <= bound));

    // the case holds only with the answer in the ring before the timeout and the port idle
    if (answer_at < 0 || answer_at > earliest)
      tb_error($sformatf("the answered read was offered at %0d, not before the timeout at %0d",
                         answer_at, earliest + 1));
    if (pause && answer_end <= bound)
      tb_error($sformatf("the paused answer ended at %0d, before the bound %0d", answer_end, bound));
    if (!pause && (answer_end < 0 || answer_end > earliest))
      tb_error($sformatf("the answer ended at %0d, expected before the timeout at %0d", answer_end,
                         earliest + 1));
    if (!idle) tb_error("die A host 1 was not idle in the last 192 cycles before the bound");

    if (abort_at < 0)
      tb_error($sformatf("no completer abort offered for the unanswered read within %0d cycles",
                         now));
    else if (abort_at > bound)
      tb_error($sformatf("completer abort offered %0d cycles after the read was taken, bound %0d",
                         abort_at, bound));
    if (requester.egr_payload_bytes - payload_base != 512 || requester.egr_cut != cut_base)
      tb_error($sformatf("the answered read received %0d of 512 bytes, %0d completions cut",
                         requester.egr_payload_bytes - payload_base, requester.egr_cut - cut_base));

    drain(50_000);
    sb.ca_min = 0;
    cut_host_count(0, 1, RegTimeoutCount, timeouts);
    cut_host_count(0, 1, CutLateCplCount, late);
    $display("die A host 1: %0d completer aborts, TIMEOUT_COUNT %0d, LATE_CPL_COUNT %0d, die B paused %0d completions",
             sb.timeout_aborts[0][1] - aborts_base, timeouts, late,
             completer.ing_paused - paused_base);
    if (sb.timeout_aborts[0][1] - aborts_base != 1)
      tb_error($sformatf("%0d completer aborts, expected 1", sb.timeout_aborts[0][1] - aborts_base));
    if (timeouts != 1) tb_error($sformatf("TIMEOUT_COUNT %0d, expected 1", timeouts));
    if (late != 0) tb_error($sformatf("LATE_CPL_COUNT %0d, expected 0", late));
    if (completer.ing_paused - paused_base != int'(pause))
      tb_error($sformatf("die B host 1 paused %0d completions, %0d planned",
                         completer.ing_paused - paused_base, pause));

    apb_write(0, host_reg(1, RegCplTimeout), CplTimeoutReset);
    apb_write(0, RegCommit, 1);
    wait_core(0, 200);
    queue_random(0, 1, 40, 0);
    queue_random(1, 1, 40, 0);
    drain(200_000);
  endtask

  // completions the controller model returns for a request, a read is split at every boundary
  function automatic int cut_answer_count(input tlp_hdr_t hdr, input int split);
    int offset;
    if (!is_mrd(hdr)) return 1;
    offset = int'(request_first_byte(hdr) % 64'(split));
    return (offset + request_byte_count(hdr) + split - 1) / split;
  endfunction

  // tlps from a list, in order, that fit in a ring of the given header entries and data slots
  function automatic int cut_fit(input lbn_tb_tlp list[$], input int first, input int hdr_entries,
                                 input int slots);
    int count = 0;
    for (int i = first; i < list.size() && count < hdr_entries; i++) begin
      int need = hdr_has_data(list[i].hdr) ? data_units(hdr_length_dw(list[i].hdr)) : 0;
      if (need > slots) break;
      slots -= need;
      count++;
    end
    return count;
  endfunction

  // writes taken at die A host 1 or reads delivered at die B host 3, whichever a step watches
  function automatic int cut_progress(input bit reads);
    if (reads) return sb.received_class[1][3][CLASS_NP];
    return get_host(0, 1).ing_tlps;
  endfunction

  task automatic cut_settle(input bit reads, input int quiet);
    int last = -1;
    int settled = 0;
    int cycles = 0;
    while (settled < quiet && cycles < 100_000) begin
      wait_core(0, 100);
      cycles += 100;
      settled = (cut_progress(reads) == last) ? settled + 100 : 0;
      last = cut_progress(reads);
    end
    if (settled < quiet) tb_error($sformatf("%s never settled", reads ? "reads" : "writes"));
  endtask

  // one ring at its last credits, small tlps back to back, so grants in flight meet the checks
  task automatic test_cut_last_credits();
    lbn_tb_host_ctl writer = get_host(0, 1);
    lbn_tb_host_ctl target = get_host(1, 1);
    lbn_tb_host_ctl requester = get_host(0, 3);
    lbn_tb_host_ctl completer = get_host(1, 3);
    lbn_tb_tlp writes[$];
    int held;
    int start;
    int taken;
    int far_fit;
    int near_fit;
    int seen;
    int queued;
    int reads = 300;
    bring_up();

    // posted, far egress ring full
    target.egr_ready_percent = 0;
    repeat (400) writes.push_back(make_request(writer, GEN_MWR32, 4 * int'(urand_range(1, 16))));
    start = writer.ing_tlps;
    foreach (writes[i]) writer.send_queue.push_back(writes[i]);
    cut_settle(0, 3000);
    taken = writer.ing_tlps - start;

    // the write offered at die B host 1 may have left its ring for the port
    held = host_egr_hdr_valid[1][1] ? 1 : 0;
    far_fit = held + cut_fit(writes, held, CutEgrRingPHdr, CutEgrRingPSlots);
    near_fit = cut_fit(writes, far_fit, CutIngRingPHdr, CutIngRingPSlots);
    $display("die A host 1: %0d writes taken with die B host 1 stopped, %0d fit the far ring and %0d the ingress ring",
             taken, far_fit, near_fit);
    if (taken > far_fit + near_fit)
      tb_error($sformatf("%0d writes taken while die B host 1 takes nothing, at most %0d fit",
                         taken, far_fit + near_fit));
    if (taken <= near_fit) tb_error("no write crossed the link before the far ring filled");

    // posted, far ring drained a few entries at a time
    target.egr_ready_percent = 4;
    repeat (300)
    writer.send_queue.push_back(make_request(writer, GEN_MWR32, 4 * int'(urand_range(1, 16))));
    cut_settle(0, 3000);
    target.egr_ready_percent = 100;
    drain(200_000);

    // completion space, completions held back so the ring holds only reservations
    completer.hold_completions = 1;
    repeat (reads) requester.send_queue.push_back(cut_read(0, 3, 64));
    cut_settle(1, 5000);
    seen = sb.received_class[1][3][CLASS_NP];
    queued = sb.np_count[0][3] - seen;
    // the capacity rule of the interface specification, as np_2048_mixed checks it
    begin
      int np_held = queued + requester.ing_cred_hdr[CLASS_NP];
      int cpl_count;
      int cpl_slots;
      int hdr_free;
      int slots_free;
      sb.ref_model.read_cpl_need(16, 0, cpl_count, cpl_slots);
      hdr_free = CutEgrRingCplHdr - np_held - cpl_count * seen;
      slots_free = CutEgrRingCplSlots - cpl_slots * seen;
      $display("die A host 3: %0d reads of 64 bytes sent with their completions held, %0d queued, %0d completion headers and %0d slots left free",
               seen, queued, hdr_free, slots_free);
      if (hdr_free < 0 || slots_free < 0 || seen + np_held > TrkEntries)
        tb_error($sformatf("%0d reads sent and %0d held overbook the completion ring or tracker",
                           seen, np_held));
      if (queued > 0 && hdr_free >= cpl_count - 1 + 2 && slots_free >= cpl_slots)
        tb_error($sformatf("%0d reads queued while the next one fits (%0d headers free)", queued,
                           hdr_free));
    end

    // completion space, completions filling the ring while the requester takes a few
    requester.egr_ready_percent = 4;
    completer.hold_completions = 0;
    repeat (reads) requester.send_queue.push_back(cut_read(0, 3, chance(50) ? 4 : 64));
    cut_settle(1, 5000);
    requester.egr_ready_percent = 100;
    drain(200_000);
    if (sb.received_class[1][3][CLASS_NP] != 2 * reads || sb.ur_count[0][3] != 0)
      tb_error($sformatf("die A host 3: %0d of %0d reads delivered, %0d refused",
                         sb.received_class[1][3][CLASS_NP], 2 * reads, sb.ur_count[0][3]));
  endtask

  // throughput with incomplete tlps present, then latency of every type and size
  task automatic test_perf_cut();
    real gbps;
    int count = 600;
    int failures = 0;
    set_word_delay(50);
    full_rate_hosts();
    bring_up();
    for (int header = 0; header < 2; header++) begin
      int open_first = g_die[0].u_mon.open_first_segments;
      int continuations = g_die[0].u_mon.cont_segments;
      for (int h = 0; h < NumHosts; h++) begin
        lbn_tb_host_ctl ctl = get_host(0, h);
        for (int i = 0; i < count; i++) begin
          lbn_tb_tlp tlp = make_request(ctl, header ? GEN_MWR64 : GEN_MWR32, 256);
          if (h < 2 && i % 4 == 3) begin
            tlp.pause_beat = 2;
            tlp.pause_cycles = 40;
          end
          ctl.send_queue.push_back(tlp);
        end
      end
      measure_throughput(1, 4'hf, longint'(count) * 4 * 256, gbps);
      $display("THROUGHPUT %0.1f Gb/s %0d DW headers die A to B, hosts 0 and 1 pausing (target %0.0f, %s)",
               gbps, header ? 4 : 3, ThroughputTarget, verdict(gbps >= ThroughputTarget));
      $display("%0d writes sent incomplete and %0d continuation segments during the run",
               g_die[0].u_mon.open_first_segments - open_first,
               g_die[0].u_mon.cont_segments - continuations);
      if (gbps < ThroughputTarget)
        tb_error($sformatf("throughput %0.1f Gb/s with %0d DW headers and paused hosts", gbps,
                           header ? 4 : 3));
      drain();
    end
    if (get_host(0, 0).ing_paused == 0) tb_error("no TLP paused during the throughput runs");

    set_word_delay(0);
    restart_all();
    sb.latency_min.delete();
    sb.latency_max.delete();
    sb.latency_samples.delete();
    get_host(1, 0).cpl_split_bytes = 512;
    for (int k = 0; k < NumGenKinds - 1; k++) begin
      gen_kind_e kind = gen_kind_e'(k);
      int sizes[$];
      case (kind)
        GEN_MWR32, GEN_MWR64, GEN_MSGD, GEN_MRD32: begin
          for (int bytes = 4; bytes <= 64; bytes += 4) sizes.push_back(bytes);
          for (int bytes = 80; bytes <= MaxPayloadBytes; bytes += 16) sizes.push_back(bytes);
        end
        GEN_MRD64: sizes = '{4, 64, 512, 4096};
        GEN_FETCHADD, GEN_SWAP: sizes = '{4, 8};
        GEN_CAS: sizes = '{8, 16, 32};
        GEN_MSG: sizes = '{0};
        default: sizes = '{4};
      endcase
      foreach (sizes[i]) begin
        lbn_tb_host_ctl ctl = get_host(0, 0);
        lbn_tb_tlp tlp;
        if (kind == GEN_MRD32) tlp = cut_read(0, 0, sizes[i]);
        else tlp = make_request(ctl, kind, sizes[i]);
        if (kind == GEN_MRD64) begin
          tlp.hdr[35:32] = 4'hf;
          tlp.hdr[39:36] = (sizes[i] > 4) ? 4'hf : 4'h0;
        end
        ctl.send_queue.push_back(tlp);
        drain(50_000);
        wait_core(0, 50);
      end
    end
    begin
      int worst = 0;
      string keys[$];
      foreach (sb.latency_min[key]) keys.push_back(key);
      foreach (keys[i]) begin
        int cycles = sb.latency_min[keys[i]];
        $display("LATENCY cut %s %0d", keys[i], cycles);
        if (cycles > worst) worst = cycles;
        if (cycles > LatencyTarget) begin
          failures++;
          if (failures <= 5)
            tb_error($sformatf("latency of %s is %0d cycles, target %0d", keys[i], cycles,
                               LatencyTarget));
        end
      end
      $display("LATENCY cut worst %0d cycles over %0d types and sizes, %0d above %0d (%s)", worst,
               keys.size(), failures, LatencyTarget, verdict(failures == 0));
      if (keys.size() == 0) tb_error("no latency sample");
    end
  endtask

  task automatic run_cut_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "cut_pause_long": fork test_cut_pause_long(); join
      "cut_hot_reset_sender": fork test_cut_hot_reset(0); join
      "cut_hot_reset_receiver": fork test_cut_hot_reset(1); join
      "cut_core_reset_sender": fork test_cut_core_reset(0); join
      "cut_core_reset_receiver": fork test_cut_core_reset(1); join
      "cut_split_crc": fork test_cut_split_crc(); join
      "cut_discontinue": fork test_cut_discontinue(); join
      "cut_cpl_nullify": fork test_cut_cpl_nullify(0); join
      "cut_cpl_nullify_split": fork test_cut_cpl_nullify(1); join
      "cut_cpl_timeout_partial": fork test_cut_cpl_timeout_partial(); join
      "cut_malformed": fork test_cut_malformed(); join
      "cut_cpl_behind_paused": fork test_cut_cpl_behind_paused(); join
      "cut_abort_behind_paused": fork test_cut_abort_behind_paused(1); join
      "cut_abort_behind_whole": fork test_cut_abort_behind_paused(0); join
      "cut_last_credits": fork test_cut_last_credits(); join
      "perf_cut": fork test_perf_cut(); join
      default: found = 1'b0;
    endcase
  endtask
