  localparam logic [ApbAddrW-1:0] RegSeqErrCount = 16'h00a4;
  localparam logic [ApbAddrW-1:0] RegNakSentCount = 16'h00a8;
  localparam logic [ApbAddrW-1:0] RegLateCplCount = 16'h0020;
  localparam logic [ApbAddrW-1:0] RegCrcRetrainLimit = 16'h0118;
  localparam logic [ApbAddrW-1:0] RegExpiredLimit = 16'h0120;
  localparam real GoodputLossTarget = 2.0;
  localparam int GoodputWrites = 3000;
  // one 8-word burst per 120,000 words keeps 1e-4, so the burst run must span more than that
  localparam int GoodputBurstWrites = 9000;
  localparam int FloodReadyPercent = 50;

  // programmed completion timeouts, followed from the apb writes of every test
  for (genvar d = 0; d < NumDies; d++) begin : g_apb_snoop
    always @(posedge clk_core[d]) begin
      if (psel[d] && penable[d] && pready[d] && pwrite[d] && !pslverr[d])
        sb.register_write(d, paddr[d], pwdata[d]);
    end
  end

  // acknowledgements of die B as they reach die A, delayed by the lanes
  int ack_history[$];
  int ack_at_die_a = -1;
  int replay_window = 0;
  int replay_window_max = 0;
  int replay_full_words = 0;
  int replay_full_at_wrap = 0;

  always @(posedge clk_tx[1]) begin
    ack_history.push_back(g_die[1].u_mon.last_ack);
    while (ack_history.size() > g_die[1].u_phy.word_delay + 1) void'(ack_history.pop_front());
    ack_at_die_a = ack_history[0];
  end

  // flits die A holds unacknowledged, at least this many
  always @(posedge clk_tx[0]) begin
    if (g_die[0].u_mon.newest_seq >= 0 && ack_at_die_a >= 0) begin
      replay_window = (g_die[0].u_mon.newest_seq - ack_at_die_a + 1024) % 1024;
      if (replay_window > replay_window_max) replay_window_max = replay_window;
      if (replay_window == ReplayFlits) begin
        replay_full_words++;
        if (ack_at_die_a > g_die[0].u_mon.newest_seq) replay_full_at_wrap++;
      end
    end
  end

  task automatic read_link_counters(input int die, output int crc, output int replays,
                                    output int naks, output int retrains);
    logic [ApbDataW-1:0] value;
    apb_read(die, RegCrcErrCount, value);
    crc = int'(value);
    apb_read(die, RegReplayCount, value);
    replays = int'(value);
    apb_read(die, RegNakSentCount, value);
    naks = int'(value);
    apb_read(die, RegRetrainCount, value);
    retrains = int'(value[15:0]);
    $display("die %0d: CRC errors %0d, replays %0d, NAKs sent %0d, retrains %0d", die, crc,
             replays, naks, retrains);
  endtask

  // replays and split flits seen on the lanes of die A, polled every core cycle
  task automatic wait_replay(input int cycles, output bit seen);
    int initial_count = g_die[0].u_mon.replays;
    for (int i = 0; i < cycles && g_die[0].u_mon.replays == initial_count; i++) wait_core(0);
    seen = (g_die[0].u_mon.replays != initial_count);
  endtask

  task automatic wait_split_flit(input int cycles, output bit seen);
    int initial_count = g_die[0].u_mon.split_starts;
    for (int i = 0; i < cycles && g_die[0].u_mon.split_starts == initial_count; i++) wait_core(0);
    seen = (g_die[0].u_mon.split_starts != initial_count);
  endtask

  task automatic full_rate_hosts();
    for (int d = 0; d < NumDies; d++)
      for (int h = 0; h < NumHosts; h++) begin
        lbn_tb_host_ctl target = get_host(d, h);
        target.cred_release_delay = 2;
      end
  endtask

  // payload rate at the far ports of both dies between 10% and 90% of the bytes sent
  task automatic measure_both_ways(input longint expected, output real gbps);
    longint base = egress_bytes(0, 4'hf) + egress_bytes(1, 4'hf);
    longint start_bytes = -1;
    time start_time = 0;
    int cycles = 0;
    gbps = 0.0;
    while (cycles < 1_500_000) begin
      longint done = egress_bytes(0, 4'hf) + egress_bytes(1, 4'hf) - base;
      wait_core(0);
      cycles++;
      if (start_bytes < 0 && done >= expected / 10) begin
        start_bytes = done;
        start_time  = $time;
      end
      if (start_bytes >= 0 && done >= expected * 9 / 10) begin
        gbps = real'(done - start_bytes) * 8.0 / (real'($time - start_time) / 1000.0);
        return;
      end
    end
    tb_error("goodput measurement did not complete");
  endtask

  // four hosts both ways at full rate, once error-free and once with errors on both links
  task automatic test_error_goodput(input bit bursts, input int count);
    real clean;
    real errored;
    real loss;
    int crc[NumDies];
    int replays[NumDies];
    int naks[NumDies];
    int retrains[NumDies];
    longint expected = longint'(count) * NumHosts * NumDies * 256;
    set_word_delay(50);
    full_rate_hosts();
    bring_up();

    queue_writes(0, 4'hf, count, GEN_MWR32, 256);
    queue_writes(1, 4'hf, count, GEN_MWR32, 256);
    measure_both_ways(expected, clean);
    drain(400_000);

    if (bursts) begin
      g_die[0].u_phy.set_burst_spread(1e-4, 8, 4);
      g_die[1].u_phy.set_burst_spread(1e-4, 8, 4);
    end else begin
      g_die[0].u_phy.set_flit_error_spread(1e-4);
      g_die[1].u_phy.set_flit_error_spread(1e-4);
    end
    queue_writes(0, 4'hf, count, GEN_MWR32, 256);
    queue_writes(1, 4'hf, count, GEN_MWR32, 256);
    measure_both_ways(expected, errored);
    g_die[0].u_phy.clear_faults();
    g_die[1].u_phy.clear_faults();
    drain(400_000);

    for (int d = 0; d < NumDies; d++) read_link_counters(d, crc[d], replays[d], naks[d], retrains[d]);
    $display("lanes toward die B: %0d words corrupted in %0d bursts", g_die[0].u_phy.injected_words,
             g_die[0].u_phy.bursts);
    $display("lanes toward die A: %0d words corrupted in %0d bursts", g_die[1].u_phy.injected_words,
             g_die[1].u_phy.bursts);
    loss = (clean > 0.0) ? 100.0 * (clean - errored) / clean : 100.0;
    $display(
        "GOODPUT %s errors at 1e-4, both ways: %0.1f Gb/s error-free, %0.1f Gb/s errored, loss %0.2f%% (target under %0.0f%%, %s)",
        bursts ? "burst" : "random", clean, errored, loss, GoodputLossTarget, verdict(
        loss < GoodputLossTarget));
    if (crc[0] + crc[1] == 0) tb_error("no CRC error counted, the errors did not reach a flit");
    if (replays[0] + replays[1] == 0) tb_error("no replay counted");
    // the spread puts at least one error or burst on each link within the errored phase
    if (crc[0] == 0 || crc[1] == 0) tb_error("a die counted no CRC error");
    if (replays[0] == 0 || replays[1] == 0) tb_error("a die counted no replay");
    if (loss >= GoodputLossTarget)
      tb_error($sformatf("goodput loss %0.2f%% at a flit error rate of 1e-4", loss));
  endtask

  // delivered tlps of both dies, to see the link make progress
  function automatic longint delivered();
    longint total = 0;
    for (int d = 0; d < NumDies; d++)
    for (int h = 0; h < NumHosts; h++) total += get_host(d, h).egr_tlps;
    return total;
  endfunction

  // fresh requests on every port first, so that each phase has traffic of its own
  task automatic expect_progress(input string phase, input int cycles);
    longint start_count;
    for (int d = 0; d < NumDies; d++) for (int h = 0; h < NumHosts; h++) queue_random(d, h, 100, 0);
    start_count = delivered();
    wait_core(0, cycles);
    $display("%s: %0d TLPs delivered in %0d cycles", phase, delivered() - start_count, cycles);
    if (delivered() == start_count) tb_error($sformatf("no TLP delivered during %s", phase));
  endtask

  // high error rate, a burst longer than a whole replay, a stuck lane and a dropped lane valid
  task automatic test_error_stress();
    int crc[NumDies];
    int replays[NumDies];
    int naks[NumDies];
    int retrains[NumDies];
    logic [ApbDataW-1:0] status[NumDies];
    for (int d = 0; d < NumDies; d++) for (int h = 0; h < NumHosts; h++) randomize_host(d, h);
    set_word_delay(50);
    bring_up();

    g_die[0].u_phy.set_flit_error_rate(1e-2);
    g_die[1].u_phy.set_flit_error_rate(1e-2);
    expect_progress("flit error rate 1e-2", 6000);

    // 150 flits of four flipped bits per word cover a whole replay of 64 flits
    g_die[0].u_phy.start_burst(600, 4);
    wait_core(0, 700);
    expect_progress("after a 600-word burst toward die B", 30000);

    g_die[1].u_phy.stuck[9] = 1;
    expect_progress("lane 9 toward die A stuck at 1", 30000);

    g_die[0].u_phy.valid_drop[3] = 1;
    expect_progress("lane 3 valid toward die B dropped", 30000);

    g_die[0].u_phy.set_flit_error_rate(0.0);
    g_die[1].u_phy.set_flit_error_rate(0.0);
    drain(400_000);
    for (int d = 0; d < NumDies; d++) begin
      read_link_counters(d, crc[d], replays[d], naks[d], retrains[d]);
      apb_read(d, RegLinkStatus, status[d]);
      $display("die %0d: LINK_STATUS %08h", d, status[d]);
    end
    if (crc[0] == 0 || crc[1] == 0) tb_error("a die counted no CRC error");
    if (replays[0] == 0 || replays[1] == 0) tb_error("a die counted no replay");
    if (retrains[0] == 0) tb_error("no retrain after the stuck lane and the dropped valid");
    // the register does not say which direction it reports, so either assignment is accepted
    if (!(status[0][4] && status[1][4] && ({status[0][12:8], status[1][12:8]} inside {
          {5'd9, 5'd3}, {5'd3, 5'd9}})))
      tb_error($sformatf(
               "LINK_STATUS %08h and %08h, expected the spare for lanes 9 and 3", status[0], status[1]));
  endtask

  // a new nak reaches die A while it replays
  task automatic test_nak_mid_replay();
    int crc[NumDies];
    int replays[NumDies];
    int naks[NumDies];
    int retrains[NumDies];
    int attempts = 0;
    bit seen;
    set_word_delay(50);
    full_rate_hosts();
    bring_up();
    // die A must ride out the bursts toward it without a retrain
    apb_write(0, RegCrcRetrainLimit, 255);
    apb_write(0, RegCommit, 1);
    queue_writes(0, 4'hf, 2500, GEN_MWR32, 256);
    queue_writes(1, 4'hf, 300, GEN_MWR64, 128);
    wait_core(0, 2000);
    while (g_die[0].u_mon.nested_replays == 0 && attempts < 8) begin
      if (attempts < 2) begin
        // nak replay; the first replayed flit clears the nak and a later one raises a new one
        g_die[0].u_phy.start_burst(1, 1);
        wait_replay(2000, seen);
        wait_core(0, 2);
        if (seen) g_die[0].u_phy.start_burst(1, 1);
      end else begin
        // acknowledgements toward die A lost until its replay timer fires, then a flit of that
        // replay is corrupted and its nak arrives once the lanes toward die A are clean again
        g_die[1].u_phy.start_burst(520 + 30 * attempts, 2);
        wait_replay(2000, seen);
        if (seen) g_die[0].u_phy.start_burst(1, 1);
      end
      attempts++;
      wait_core(0, 3000);
    end
    drain(300_000);
    $display("die A lanes: %0d replays, %0d restarted in the middle of a replay after %0d attempts",
             g_die[0].u_mon.replays, g_die[0].u_mon.nested_replays, attempts);
    read_link_counters(0, crc[0], replays[0], naks[0], retrains[0]);
    read_link_counters(1, crc[1], replays[1], naks[1], retrains[1]);
    if (g_die[0].u_mon.nested_replays == 0) tb_error("no replay restarted by a nak mid-replay");
    if (naks[1] < 2) tb_error($sformatf("die B sent %0d NAK events, at least 2 expected", naks[1]));
  endtask

  // a replay across the sequence wrap while die A holds 64 unacknowledged flits
  task automatic test_seq_wrap_full();
    int crc[NumDies];
    int replays[NumDies];
    int naks[NumDies];
    int retrains[NumDies];
    int injected = 0;
    int cycles = 0;
    set_word_delay(127);
    full_rate_hosts();
    // completions toward die B draw on their own, larger, link credits
    for (int h = 0; h < NumHosts; h++) begin
      lbn_tb_host_ctl completer = get_host(0, h);
      completer.cpl_split_bytes = 256;
      completer.cpl_delay = 2;
    end
    bring_up();
    queue_writes(0, 4'hf, 700, GEN_MWR32, 256);
    queue_writes(1, 4'hf, 250, GEN_MRD32, 512);
    while (injected < 2 && cycles < 100_000) begin
      wait_core(0);
      cycles++;
      // the nak makes die B stop acknowledging, so die A fills its 64 flits across the wrap
      if (g_die[0].u_mon.newest_seq inside {[975 : 1000]} && !g_die[0].u_mon.in_replay) begin
        g_die[0].u_phy.start_burst(1, 1);
        injected++;
        wait_core(0, 3000);
      end
    end
    drain(300_000);
    $display(
        "die A lanes: %0d wraps, %0d replays, %0d across the wrap, window up to %0d flits, full for %0d words (%0d spanning the wrap)",
        g_die[0].u_mon.wraps, g_die[0].u_mon.replays, g_die[0].u_mon.wrap_replays,
        replay_window_max, replay_full_words, replay_full_at_wrap);
    read_link_counters(0, crc[0], replays[0], naks[0], retrains[0]);
    read_link_counters(1, crc[1], replays[1], naks[1], retrains[1]);
    if (replay_window_max > ReplayFlits)
      tb_error($sformatf("die A held %0d flits unacknowledged", replay_window_max));
    if (injected == 0) tb_error("die A never reached the sequence wrap");
    if (g_die[0].u_mon.wrap_replays == 0) tb_error("no replay crossed the sequence wrap");
    if (replay_full_at_wrap == 0) tb_error("the replay buffer was never full across the wrap");
  endtask

  // completion send times of cpl_timeout_race, in cycles after their request entered die A
  localparam int RaceUnits = 11;
  localparam int RaceSpan = 560;
  localparam int RaceDelayBase = RaceUnits * ScanPeriodCycles - 300;
  localparam int RaceBinCycles = 32;
  localparam int RaceBins = 12;
  localparam int RaceBinStart = RaceUnits * ScanPeriodCycles - 64;
  localparam int RaceShortWindow = 128;
  localparam int RaceLinkCycles = 48;
  localparam int RaceGapCycles = 12;
  bit race_ramp = 0;
  bit race_watch = 0;
  time race_entry[NumHosts][longint];
  time race_link[NumHosts][int];
  int race_bin[RaceBins];
  int race_early = 0;
  int race_after = 0;
  int race_short = 0;

  function automatic longint race_key(input tlp_hdr_t hdr);
    return {5'(0), hdr[28:24], hdr[63:48], hdr[39:32], hdr[95:66]};
  endfunction

  always @(posedge clk_core[0]) begin
    if (race_watch)
      for (int h = 0; h < NumHosts; h++)
        if (host_ing_hdr_valid[0][h] && host_ing_hdr_ready[0][h] &&
            tlp_class_of(host_ing_hdr[0][h]) == CLASS_NP)
          race_entry[h][race_key(host_ing_hdr[0][h])] = $time;
  end

  always @(posedge clk_core[1]) begin
    if (race_watch)
      for (int h = 0; h < NumHosts; h++) begin
        longint key;
        int tag;
        int offset;
        if (host_egr_hdr_valid[1][h] && host_egr_hdr_ready[1][h] &&
            tlp_class_of(host_egr_hdr[1][h]) == CLASS_NP) begin
          key = race_key(host_egr_hdr[1][h]);
          if (race_entry[h].exists(key)) begin
            race_link[h][int'(req_tag(host_egr_hdr[1][h]))] = race_entry[h][key];
            race_entry[h].delete(key);
          end
        end
        if (host_ing_hdr_valid[1][h] && host_ing_hdr_ready[1][h] && is_cpl(host_ing_hdr[1][h]))
            begin
          tag = int'(cpl_tag(host_ing_hdr[1][h]));
          if (race_link[h].exists(tag)) begin
            offset = int'(($time - race_link[h][tag]) / CorePeriodPs);
            race_link[h].delete(tag);
            if (offset < RaceBinStart) race_early++;
            else if (offset >= RaceBinStart + RaceBins * RaceBinCycles) race_after++;
            else race_bin[(offset-RaceBinStart)/RaceBinCycles]++;
            if (offset > RaceUnits * ScanPeriodCycles - RaceLinkCycles &&
                offset <= RaceUnits * ScanPeriodCycles + RaceShortWindow)
              race_short++;
          end
        end
      end
  end

  // completions that reach the tracker around their timeout, under traffic
  // The completer's delay falls by one every cycle over RaceSpan values and wraps. The
  // completer answers in order, so a rising delay would hold every answer behind the longest
  // one before it, while a falling one releases the answers of a whole period together and
  // spreads them over the span. They leave die B from before the earliest timeout to well after
  // the latest, whether the tracker decides within 128 or 256 cycles of the window's start.
  task automatic test_cpl_timeout_race();
    logic [ApbDataW-1:0] value;
    int late = 0;
    int timeouts = 0;
    int aborts = 0;
    string counts = "";
    for (int h = 0; h < NumHosts; h++) begin
      lbn_tb_host_ctl completer = get_host(1, h);
      randomize_host(1, h);
      completer.cpl_split_bytes = 4096;
      completer.cpl_delay = RaceDelayBase;
      sb.far_silent[0][h] = 1;
    end
    bring_up();
    for (int h = 0; h < NumHosts; h++) apb_write(0, host_reg(h, RegCplTimeout), RaceUnits);
    apb_write(0, RegCommit, 1);
    wait_core(0, 200);
    sb.ca_min = time'(RaceUnits * ScanPeriodCycles) * CorePeriodPs;
    sb.ca_window = 0;
    race_ramp = 1;
    race_watch = 1;
    fork
      begin
        int step = 0;
        while (race_ramp) begin
          for (int h = 0; h < NumHosts; h++)
            get_host(1, h).cpl_delay =
                RaceDelayBase + RaceSpan - 1 - (step + h * RaceSpan / NumHosts) % RaceSpan;
          wait_core(1);
          step++;
        end
      end
    join_none
    for (int h = 0; h < NumHosts; h++) queue_random(1, h, 150, 0);

    // requests enter die A one per host every RaceGapCycles, so their completions meet every
    // step of the ramp
    repeat (150) begin
      for (int h = 0; h < NumHosts; h++) begin
        lbn_tb_host_ctl ctl = get_host(0, h);
        gen_kind_e kind = random_kind(0);
        int bytes = random_size(kind);
        if (kind inside {GEN_MRD32, GEN_MRD64}) bytes = 4 * urand_range(1, 16);
        ctl.send_queue.push_back(make_request(ctl, kind, bytes));
      end
      wait_core(0, RaceGapCycles);
    end
    drain(300_000);
    race_ramp = 0;
    race_watch = 0;
    for (int h = 0; h < NumHosts; h++) begin
      apb_read(0, host_reg(h, RegLateCplCount), value);
      late += int'(value[15:0]);
      apb_read(0, host_reg(h, RegTimeoutCount), value);
      timeouts += int'(value[15:0]);
      aborts += sb.ca_count[0][h];
    end
    foreach (race_bin[i]) counts = {counts, $sformatf(" %0d", race_bin[i])};
    $display("completions sent by die B, cycles after their request entered die A: %0d before %0d, by %0d-cycle bins from there:%s, %0d later",
             race_early, RaceBinStart, RaceBinCycles, counts, race_after);
    $display("%0d completions sent between %0d and %0d cycles after their request, the first %0d cycles of the timeout window less up to %0d for the path to die A's tracker",
             race_short, RaceUnits * ScanPeriodCycles - RaceLinkCycles + 1,
             RaceUnits * ScanPeriodCycles + RaceShortWindow, RaceShortWindow, RaceLinkCycles);
    $display(
        "die A: %0d completions late, %0d timeouts, %0d completer aborts, %0d answered in time, %0d held by a busy port, %0d real completions after the earliest timeout",
        late, timeouts, aborts, sb.answered_in_time, sb.deadline_port_busy, sb.answered_after_min);
    foreach (race_bin[i])
      if (race_bin[i] == 0)
        tb_error($sformatf("no completion sent %0d to %0d cycles after its request", RaceBinStart +
                           i * RaceBinCycles, RaceBinStart + (i + 1) * RaceBinCycles - 1));
    if (race_short == 0) tb_error("no completion sent into the first 128 cycles of the window");
    if (late == 0) tb_error("no completion reached the tracker after its timeout");
    if (timeouts == 0) tb_error("no request timed out");
    if (timeouts != aborts)
      tb_error($sformatf("TIMEOUT_COUNT %0d against %0d completer aborts", timeouts, aborts));
    if (sb.answered_after_min == 0)
      tb_error("no real completion arrived after the earliest timeout of its request");
  endtask

  // host 1 of die A in hot reset while its tlps wait in the replay buffer
  task automatic test_hot_reset_replay();
    lbn_tb_host_ctl ctl = get_host(0, 1);
    int cycles = 0;
    bit seen;
    set_word_delay(50);
    full_rate_hosts();
    bring_up();
    sb.loss_allowed[0][1] = 1;
    sb.loss_allowed[1][1] = 1;
    queue_writes(0, 4'hf, 600, GEN_MWR32, 256);
    queue_writes(1, 4'hf, 200, GEN_MWR32, 256);
    wait_core(0, 2500);

    g_die[0].u_mon.mark();
    g_die[0].u_phy.start_burst(1, 1);
    ctl.hot_reset = 1;
    ctl.link_up   = 0;
    wait_replay(2000, seen);
    wait_core(0, 300);
    ctl.hot_reset = 0;
    ctl.link_up   = 1;
    while (!(host_far_link_up[0][1] && host_far_link_up[1][1]) && cycles < 100_000) begin
      wait_core(0);
      cycles++;
    end
    $display("die A lanes: %0d host 1 TLPs replayed after its hot reset, tunnel back after %0d cycles",
             g_die[0].u_mon.replayed_tlps[1], cycles);
    if (!seen) tb_error("no replay after the injected error");
    if (g_die[0].u_mon.replayed_tlps[1] == 0)
      tb_error("no host 1 TLP was replayed after its hot reset");
    if (cycles >= 100_000) tb_error("host 1 tunnel did not come back after its hot reset");
    drain(300_000);

    sb.allow_loss(0);
    sb.far_up(0, 1);
    sb.far_up(1, 1);
    queue_random(0, 1, 200, 0);
    queue_random(1, 1, 200, 0);
    drain(300_000);
  endtask

  // crc errors in the flit that carries the second part of a tlp
  // The error comes first and the hot reset follows before the NAK is back, so the
  // replay resends host 1 TLPs that left before the reset while the host is held in it.
  task automatic test_hot_reset_replay_late();
    lbn_tb_host_ctl ctl = get_host(0, 1);
    int lead_cycles = 40;
    int replays_before;
    int held_replays = 0;
    int cycles = 0;
    bit seen;
    set_word_delay(50);
    full_rate_hosts();
    bring_up();
    sb.loss_allowed[0][1] = 1;
    sb.loss_allowed[1][1] = 1;
    queue_writes(0, 4'h2, 800, GEN_MWR32, 256);
    queue_writes(0, 4'h1, 50, GEN_MWR64, 64);
    wait_core(0, 2500);

    g_die[0].u_mon.mark();
    replays_before = g_die[0].u_mon.replays;
    g_die[0].u_phy.start_burst(1, 1);
    wait_core(0, lead_cycles);
    if (g_die[0].u_mon.replays != replays_before)
      tb_error($sformatf("replay started within %0d cycles of the error, before the hot reset",
                         lead_cycles));
    ctl.hot_reset = 1;
    ctl.link_up   = 0;
    fork
      begin
        int last = g_die[0].u_mon.replayed_tlps[1];
        repeat (600) begin
          @(posedge clk_tx[0]);
          if (host_hot_reset[0][1] && g_die[0].u_mon.replayed_tlps[1] > last) held_replays++;
          last = g_die[0].u_mon.replayed_tlps[1];
        end
      end
      wait_replay(2000, seen);
    join
    ctl.hot_reset = 0;
    ctl.link_up   = 1;
    while (!(host_far_link_up[0][1] && host_far_link_up[1][1]) && cycles < 100_000) begin
      wait_core(0);
      cycles++;
    end
    $display("die A lanes: %0d host 1 TLPs replayed after the error, %0d while host 1 was held in hot reset, tunnel back after %0d cycles",
             g_die[0].u_mon.replayed_tlps[1], held_replays, cycles);
    if (!seen) tb_error("no replay after the injected error");
    if (held_replays == 0) tb_error("no host 1 TLP was replayed while host 1 was in hot reset");
    if (cycles >= 100_000) tb_error("host 1 tunnel did not come back after its hot reset");
    drain(300_000);

    sb.allow_loss(0);
    sb.far_up(0, 1);
    sb.far_up(1, 1);
    queue_random(0, 1, 200, 0);
    queue_random(1, 1, 200, 0);
    drain(300_000);
  endtask

  task automatic test_split_crc();
    int crc[NumDies];
    int replays[NumDies];
    int naks[NumDies];
    int retrains[NumDies];
    int hits = 0;
    bit seen;
    set_word_delay(50);
    full_rate_hosts();
    bring_up();
    queue_writes(0, 4'h5, 500, GEN_MWR32, 256);
    queue_writes(0, 4'ha, 500, GEN_MWR64, 196);
    wait_core(0, 2000);
    repeat (4) begin
      wait_split_flit(2000, seen);
      if (seen) begin
        g_die[0].u_phy.start_burst(1, 2);
        hits++;
      end
      wait_core(0, 2000);
    end
    drain(300_000);
    read_link_counters(1, crc[1], replays[1], naks[1], retrains[1]);
    read_link_counters(0, crc[0], replays[0], naks[0], retrains[0]);
    $display("%0d errors placed in flits that continue a TLP, %0d of %0d data flits opened so",
             hits, g_die[0].u_mon.split_starts, g_die[0].u_mon.flits_data);
    if (hits == 0) tb_error("no flit continuing a TLP was corrupted");
    if (crc[1] < hits) tb_error($sformatf("die B counted %0d CRC errors for %0d hits", crc[1], hits));
    if (replays[0] == 0) tb_error("die A counted no replay");
  endtask

  // a lane sticks while die A replays, the retrain brings in the spare
  task automatic test_lane_swap_replay();
    logic [ApbDataW-1:0] status[NumDies];
    int crc[NumDies];
    int replays[NumDies];
    int naks[NumDies];
    int retrains[NumDies];
    int swaps_in_replay = 0;
    bit seen;
    set_word_delay(50);
    full_rate_hosts();
    bring_up();
    queue_writes(0, 4'hf, 800, GEN_MWR32, 256);
    queue_writes(1, 4'hf, 300, GEN_MWR32, 256);
    wait_core(0, 2000);
    g_die[0].u_phy.start_burst(1, 1);
    wait_replay(2000, seen);
    if (seen && g_die[0].u_mon.in_replay) swaps_in_replay++;
    g_die[0].u_phy.stuck[5] = 0;
    drain(300_000);
    for (int d = 0; d < NumDies; d++) begin
      read_link_counters(d, crc[d], replays[d], naks[d], retrains[d]);
      apb_read(d, RegLinkStatus, status[d]);
    end
    $display("lane 5 stuck during a replay %0d time(s), LINK_STATUS die A %08h, die B %08h",
             swaps_in_replay, status[0], status[1]);
    if (swaps_in_replay == 0) tb_error("the lane did not stick during a replay");
    if (retrains[0] == 0 || retrains[1] == 0) tb_error("no retrain after the stuck lane");
    if (!(status[0][4] && status[0][12:8] == 5'd5) && !(status[1][4] && status[1][12:8] == 5'd5))
      tb_error($sformatf(
               "LINK_STATUS %08h and %08h, neither has the spare for lane 5", status[0], status[1]));
  endtask

  // resets of the sending die while flits stream into its tx fifo
  task automatic test_tx_fifo_reset(input string domain);
    int streaming = 0;
    int resets = 4;
    set_word_delay(0);
    full_rate_hosts();
    bring_up();
    if (domain == "core") sb.allow_loss(1);
    queue_writes(0, 4'hf, 900, GEN_MWR32, 256);
    queue_writes(1, 4'hf, 300, GEN_MWR32, 256);
    for (int i = 0; i < resets; i++) begin
      int flits_before;
      int cycles = 0;
      wait_core(0, 1500 + 97 * i);
      flits_before = g_die[0].u_mon.flits_data;
      wait_core(0, 40);
      if (g_die[0].u_mon.flits_data >= flits_before + 4) streaming++;
      // assert away from the clock edges, at a different phase each time
      #(137 + 211 * i);
      if (domain == "core") begin
        rst_core_n[0] = 1'b0;
        sb.core_reset(0);
        for (int h = 0; h < NumHosts; h++) get_host(0, h).link_up = 0;
      end else begin
        rst_tx_n[0] = 1'b0;
      end
      wait_core(0, 5 + 3 * i);
      #(333);
      if (domain == "core") begin
        rst_core_n[0] = 1'b1;
        g_die[0].u_mon.reset_link();
        g_die[1].u_mon.reset_link();
        wait_core(0, 4);
        for (int h = 0; h < NumHosts; h++) get_host(0, h).link_up = 1;
      end else begin
        rst_tx_n[0] = 1'b1;
      end
      while (!(&host_far_link_up[0] && &host_far_link_up[1]) && cycles < 100_000) begin
        wait_core(0);
        cycles++;
      end
      if (cycles >= 100_000) tb_error($sformatf("tunnels not back after %s reset %0d", domain, i));
    end
    drain(300_000);
    $display("%0d %s resets of die A, %0d while data flits streamed; lanes from die A: %0d bad flits",
             resets, domain, streaming, g_die[0].u_mon.flits_bad);
    if (streaming == 0) tb_error("no reset hit a stream of data flits");

    // after the last reset nothing may be lost
    if (domain == "core") begin
      sb.allow_loss(0);
      for (int d = 0; d < NumDies; d++) for (int h = 0; h < NumHosts; h++) sb.far_up(d, h);
      queue_writes(0, 4'hf, 200, GEN_MWR32, 256);
      queue_writes(1, 4'hf, 200, GEN_MWR32, 256);
      drain(300_000);
    end
  endtask

  // every entry of every host of die A times out while die A's ports hold back completions
  task automatic test_cpl_timeout_flood();
    logic [ApbDataW-1:0] value;
    int timeout_units = 11;
    int timeouts = 0;
    for (int h = 0; h < NumHosts; h++) begin
      lbn_tb_host_ctl silent_host = get_host(1, h);
      lbn_tb_host_ctl ctl = get_host(0, h);
      silent_host.silent = 1;
      sb.far_silent[0][h] = 1;
      ctl.egr_ready_percent = FloodReadyPercent;
    end
    bring_up();
    for (int h = 0; h < NumHosts; h++) apb_write(0, host_reg(h, RegCplTimeout), timeout_units);
    // every entry of a host is quarantined, above the reset limit at which the far host is lost
    apb_write(0, RegExpiredLimit, 1023);
    apb_write(0, RegCommit, 1);
    wait_core(0, 200);
    sb.ca_min = time'(timeout_units * ScanPeriodCycles) * CorePeriodPs;
    sb.ca_window = 0;
    for (int h = 0; h < NumHosts; h++) begin
      lbn_tb_host_ctl ctl = get_host(0, h);
      repeat (TrkEntries)
      ctl.send_queue.push_back(make_request(ctl, chance(50) ? GEN_MRD32 : GEN_MRD64, 4));
    end
    drain(200_000);
    for (int h = 0; h < NumHosts; h++) begin
      apb_read(0, host_reg(h, RegTimeoutCount), value);
      timeouts += int'(value[15:0]);
      if (value[15:0] != 16'(TrkEntries))
        tb_error($sformatf("host %0d TIMEOUT_COUNT reads %0d, expected %0d", h, value, TrkEntries));
    end
    $display("die A: %0d timeouts, %0d answered by the deadline, %0d held by a busy port, %0d late",
             timeouts, sb.answered_in_time, sb.deadline_port_busy, sb.deadline_misses);
  endtask

  // the shortest timeout, 10 us on the real time base
  task automatic test_cpl_timeout_min();
    logic [ApbDataW-1:0] value;
    int units = 11;
    lbn_tb_host_ctl ctl = get_host(0, 3);
    lbn_tb_host_ctl silent_host = get_host(1, 3);
    silent_host.silent = 1;
    sb.far_silent[0][3] = 1;
    bring_up();
    apb_write(0, host_reg(3, RegCplTimeout), units);
    apb_write(0, RegCommit, 1);
    wait_core(0, 200);
    sb.ca_min = time'(sb.ref_model.timeout_min_cycles(units, 0)) * CorePeriodPs;
    sb.ca_window = 0;
    repeat (30) begin
      gen_kind_e kind = random_kind(0);
      while (!gen_is_np(kind) || kind == GEN_MRDLK) kind = random_kind(0);
      ctl.send_queue.push_back(make_request(ctl, kind, (kind inside {GEN_MRD32, GEN_MRD64}) ?
                                            read_size() : random_size(kind)));
    end
    drain(100_000);
    apb_read(0, host_reg(3, RegTimeoutCount), value);
    $display("host 3, timeout %0d units: TIMEOUT_COUNT %0d, %0d answered by the deadline", units,
             value[15:0], sb.answered_in_time);
    if (value[15:0] != 16'd30)
      tb_error($sformatf("host 3 TIMEOUT_COUNT reads %0d, expected 30", value));
    if (sb.answered_in_time < 30) tb_error("fewer than 30 requests answered by the deadline");
  endtask

  task automatic run_recovery_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "perf_error_random": fork test_error_goodput(0, GoodputWrites); join
      "perf_error_burst": fork test_error_goodput(1, GoodputBurstWrites); join
      "error_stress": fork test_error_stress(); join
      "nak_mid_replay": fork test_nak_mid_replay(); join
      "seq_wrap_full": fork test_seq_wrap_full(); join
      "cpl_timeout_race": fork test_cpl_timeout_race(); join
      "hot_reset_replay": fork test_hot_reset_replay(); join
      "hot_reset_replay_late": fork test_hot_reset_replay_late(); join
      "split_crc": fork test_split_crc(); join
      "lane_swap_replay": fork test_lane_swap_replay(); join
      "tx_fifo_reset_tx": fork test_tx_fifo_reset("tx"); join
      "tx_fifo_reset_core": fork test_tx_fifo_reset("core"); join
      "cpl_timeout_flood": fork test_cpl_timeout_flood(); join
      "cpl_timeout_min": fork test_cpl_timeout_min(); join
      default: found = 1'b0;
    endcase
  endtask
