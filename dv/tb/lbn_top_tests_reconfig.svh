  // register offsets used by the reconfiguration tests
  localparam logic [ApbAddrW-1:0] ReconfigLinkCtrl = 16'h0014;
  localparam logic [ApbAddrW-1:0] ReconfigCommitStatus = 16'h001c;
  localparam logic [ApbAddrW-1:0] ReconfigReplayTimer = 16'h0110;
  localparam logic [ApbAddrW-1:0] ReconfigHostState = 16'h0000;
  localparam logic [ApbAddrW-1:0] ReconfigHostCtrl = 16'h0004;
  localparam logic [ApbAddrW-1:0] ReconfigLateCplCount = 16'h0020;
  localparam logic [ApbAddrW-1:0] ReconfigDrrQuantum = 16'h0040;
  localparam logic [ApbAddrW-1:0] ReconfigIngRingP = 16'h0080;
  localparam logic [ApbAddrW-1:0] ReconfigEgrRingP = 16'h008c;

  localparam int ReconfigHotResetCycles = 300;
  localparam int ReconfigReplayTimerReset = 512;
  localparam int ReconfigRejoinLimit = 100_000;
  localparam int ReconfigQuiesceLimit = 50_000;
  localparam int ReconfigStateUp = 1;

  // segments decoded from the transmit lanes of each die
  int decode_last_seq[NumDies] = '{-1, -1};
  int decode_left[NumDies];
  int ctrl_sent[NumDies][NumHosts][8];
  int ctrl_clear_stopped[NumDies][NumHosts];
  int mgmt_requests[NumDies][16];
  int mgmt_responses[NumDies][16];
  int remote_done[NumDies];

  for (genvar d = 0; d < NumDies; d++) begin : g_remote_count
    always @(posedge clk_core[d])
      if (psel[d] && penable[d] && pready[d] && paddr[d][RemoteWindowBit]) remote_done[d]++;
  end

  // flits to corrupt in the phy model before they arrive
  int corrupt_kind[NumDies] = '{-1, -1};
  int corrupt_host[NumDies];
  int corrupt_ctrl[NumDies];
  int corrupt_mgmt_class[NumDies];
  int corrupt_flits[NumDies];
  int corrupt_copies[NumDies];
  int corrupt_seq[NumDies] = '{-1, -1};
  int corrupt_copies_left[NumDies];
  int corrupted_flits[NumDies];

  // a die must send no credit update for a host between its HOST_DOWN and the far DOWN_ACK
  bit silence_check[NumDies];
  int silence_host[NumDies];
  bit silence_active[NumDies];
  int silence_windows[NumDies];
  int silence_violations[NumDies];

  function automatic logic [127:0] flit_slot(input byte unsigned flit[256], input int slot);
    logic [127:0] value;
    for (int k = 0; k < 16; k++) value[8*k+:8] = flit[16*slot+k];
    return value;
  endfunction

  function automatic void corrupt_in_flight(input int die);
    // beat 0 or 1 of the flit just sent, still inside the phy model's delay line
    if (die == 0) g_die[0].u_phy.flip_history(2, 0, 3);
    else g_die[1].u_phy.flip_history(2, 0, 3);
    corrupted_flits[die]++;
  endfunction

  function automatic void decode_flit(input int die, input byte unsigned flit[256]);
    logic [127:0] head = flit_slot(flit, 0);
    int seq = int'(head[11:2]);
    int distance;
    bit fresh;
    bit corrupt = 0;
    bit pad = 0;

    for (int field = 0; field < 2; field++) begin
      logic [31:0] update = head[32+32*field+:32];
      if (silence_active[die] && update[0] && int'(update[3:1]) == silence_host[die]) begin
        silence_violations[die]++;
        if (silence_violations[die] == 1)
          tb_error($sformatf(
                   "die %0d sent a credit update for host %0d between its HOST_DOWN and DOWN_ACK",
                   die,
                   silence_host[die]
                   ));
      end
    end
    if (head[1:0] != FLIT_DATA) return;

    // replayed copies of a flit chosen for corruption
    if (seq == corrupt_seq[die] && corrupt_copies_left[die] > 0) begin
      corrupt_copies_left[die]--;
      corrupt = 1;
    end

    distance = (seq - decode_last_seq[die] + 1024) % 1024;
    fresh = (decode_last_seq[die] < 0) || (distance != 0 && distance < 512);
    if (decode_last_seq[die] >= 0 && distance > 1 && distance < 512) decode_left[die] = 0;
    if (fresh) begin
      decode_last_seq[die] = seq;
      for (int s = 1; s < FlitSlots; s++) begin
        logic [127:0] slot = flit_slot(flit, s);
        logic [31:0] prefix = slot[31:0];
        int host = int'(prefix[3:2]);
        bit match = 0;
        if (s % BeatSlots == 0) pad = 0;
        if (decode_left[die] > 0) begin
          decode_left[die]--;
          continue;
        end
        if (pad) continue;
        if (prefix == '0) begin
          pad = 1;
          continue;
        end
        case (prefix[1:0])
          PFX_TLP: decode_left[die] = g_die[0].u_mon.segment_slots(prefix);
          PFX_CTRL: begin
            int kind = int'(slot[35:32]);
            if (kind < 8) ctrl_sent[die][host][kind]++;
            if (kind == CTRL_STOPPED && !slot[36]) ctrl_clear_stopped[die][host]++;
            if (kind == CTRL_HOST_DOWN && silence_check[die] && host == silence_host[die]) begin
              silence_active[die] = 1;
              silence_windows[die]++;
            end
            if (kind == CTRL_DOWN_ACK && silence_check[1-die] && host == silence_host[1-die])
              silence_active[1-die] = 0;
            match = (corrupt_kind[die] == PFX_CTRL && host == corrupt_host[die] &&
                     kind == corrupt_ctrl[die]);
          end
          PFX_MGMT: begin
            int tag = int'(slot[39:36]);
            if (prefix[5:4] == 2'd0) mgmt_requests[die][tag]++;
            else mgmt_responses[die][tag]++;
            match = (corrupt_kind[die] == PFX_MGMT && int'(prefix[5:4]) == corrupt_mgmt_class[die]);
          end
          default: ;
        endcase
        if (match && corrupt_flits[die] > 0 && !corrupt) begin
          corrupt_flits[die]--;
          corrupt_seq[die] = seq;
          corrupt_copies_left[die] = corrupt_copies[die] - 1;
          corrupt = 1;
        end
      end
    end
    if (corrupt) corrupt_in_flight(die);
  endfunction

  task automatic decode_lanes(input int die);
    byte unsigned flit[256];
    forever begin
      if (die == 0) begin
        @(g_die[0].u_mon.flit_good);
        flit = g_die[0].u_mon.good_flit;
      end else begin
        @(g_die[1].u_mon.flit_good);
        flit = g_die[1].u_mon.good_flit;
      end
      decode_flit(die, flit);
    end
  endtask

  task automatic decode_start();
    fork
      decode_lanes(0);
      decode_lanes(1);
    join_none
  endtask

  // a link reset restarts the sequence numbers
  function automatic void decode_resync();
    for (int d = 0; d < NumDies; d++) begin
      decode_last_seq[d] = -1;
      decode_left[d] = 0;
    end
  endfunction

  function automatic void corrupt_rule(input int die, input int kind, input int host,
                                       input int selector, input int flits, input int copies);
    corrupt_kind[die] = kind;
    corrupt_host[die] = host;
    corrupt_ctrl[die] = selector;
    corrupt_mgmt_class[die] = selector;
    corrupt_flits[die] = flits;
    corrupt_copies[die] = copies;
    corrupt_copies_left[die] = 0;
  endfunction

  function automatic void corrupt_stop();
    for (int d = 0; d < NumDies; d++) begin
      corrupt_kind[d] = -1;
      corrupt_flits[d] = 0;
      corrupt_copies_left[d] = 0;
    end
  endfunction

  // per-host payload counters at every egress port
  function automatic void egress_snapshot(output longint bytes[NumDies][NumHosts]);
    for (int d = 0; d < NumDies; d++)
    for (int h = 0; h < NumHosts; h++) bytes[d][h] = get_host(d, h).egr_payload_bytes;
  endfunction

  function automatic real gbps_between(input longint first, input longint last, input time start,
                                       input time stop);
    if (stop <= start) return 0.0;
    return real'(last - first) * 8.0 / (real'(stop - start) / 1000.0);
  endfunction

  function automatic string die_name(input int die);
    return (die == 0) ? "A" : "B";
  endfunction

  function automatic bit host_busy(input int die, input int host);
    return get_host(die, host).send_queue.size() > 0;
  endfunction

  task automatic hot_reset_pulse(input int die, input int host);
    lbn_tb_host_ctl ctl = get_host(die, host);
    int cycles = 0;
    ctl.hot_reset = 1;
    ctl.link_up   = 0;
    wait_core(die, ReconfigHotResetCycles);
    if (host_far_link_up[die][host])
      tb_error($sformatf(
               "die %0d host %0d: host_far_link_up still high after %0d cycles of hot reset",
               die,
               host,
               ReconfigHotResetCycles
               ));
    ctl.hot_reset = 0;
    ctl.link_up   = 1;
  endtask

  task automatic wait_tunnel(input int host, output int cycles);
    cycles = 0;
    while (!(host_far_link_up[0][host] && host_far_link_up[1][host]) &&
           cycles < ReconfigRejoinLimit) begin
      wait_core(0);
      cycles++;
    end
    $display("host %0d tunnel up %0d cycles after the wait started", host, cycles);
    if (cycles >= ReconfigRejoinLimit)
      tb_error($sformatf("host %0d tunnel not back within %0d cycles", host, ReconfigRejoinLimit));
  endtask

  typedef enum int {
    PLAN_RANDOM,
    PLAN_WRITES,
    PLAN_MIXED,
    PLAN_READS
  } plan_e;

  typedef struct {
    int die;
    int host;
    int count;
    plan_e plan;
    int bytes;
  } plan_t;

  typedef struct {
    bit write;
    logic [ApbAddrW-1:0] addr;
    logic [ApbDataW-1:0] data;
  } reg_request_t;

  // Requests and register accesses of these tests go through one runner each, because every
  // call site of the generators and of the APB master is inlined and the build grows with them.
  plan_t plans[$];
  int plans_issued = 0;
  int plans_done = 0;
  reg_request_t reg_requests[NumDies][$];
  int reg_issued[NumDies];
  int reg_done[NumDies];
  logic [ApbDataW-1:0] reg_result[NumDies][int];
  bit reg_result_err[NumDies][int];

  task automatic plan_runner();
    forever begin
      plan_t item;
      lbn_tb_host_ctl ctl;
      while (plans.size() == 0) wait_core(0);
      item = plans.pop_front();
      ctl  = get_host(item.die, item.host);
      if (item.plan == PLAN_RANDOM) begin
        queue_random(item.die, item.host, item.count, 0);
      end else begin
        for (int i = 0; i < item.count; i++) begin
          bit read = (item.plan == PLAN_READS) || (item.plan == PLAN_MIXED && i % 4 == 3);
          int size = (item.plan == PLAN_MIXED) ? (read ? 512 : 256) : item.bytes;
          ctl.send_queue.push_back(make_request(ctl, read ? GEN_MRD32 : GEN_MWR32, size));
        end
      end
      plans_done++;
    end
  endtask

  task automatic plan_traffic(input int die, input int host, input int count, input plan_e plan,
                              input int bytes = 256);
    plan_t item = '{die, host, count, plan, bytes};
    int ticket;
    plans.push_back(item);
    plans_issued++;
    ticket = plans_issued;
    while (plans_done < ticket) wait_core(0);
  endtask

  task automatic plan_all(input int count, input plan_e plan);
    for (int d = 0; d < NumDies; d++)
    for (int h = 0; h < NumHosts; h++) plan_traffic(d, h, count, plan);
  endtask

  task automatic reg_runner(input int die);
    forever begin
      reg_request_t item;
      logic [ApbDataW-1:0] rdata;
      bit err;
      while (reg_requests[die].size() == 0) wait_core(die);
      item = reg_requests[die].pop_front();
      apb_access(die, item.write, item.addr, item.data, rdata, err);
      reg_done[die]++;
      reg_result[die][reg_done[die]] = rdata;
      reg_result_err[die][reg_done[die]] = err;
    end
  endtask

  task automatic reg_access(input int die, input bit write, input logic [ApbAddrW-1:0] addr,
                            input logic [ApbDataW-1:0] data, output logic [ApbDataW-1:0] rdata,
                            output bit err);
    reg_request_t item = '{write, addr, data};
    int ticket;
    reg_requests[die].push_back(item);
    reg_issued[die]++;
    ticket = reg_issued[die];
    while (reg_done[die] < ticket) wait_core(die);
    rdata = reg_result[die][ticket];
    err   = reg_result_err[die][ticket];
  endtask

  task automatic reg_read(input int die, input logic [ApbAddrW-1:0] addr,
                          output logic [ApbDataW-1:0] data);
    bit err;
    reg_access(die, 1'b0, addr, '0, data, err);
    if (err) tb_error($sformatf("die %0d: apb read %04h slverr", die, addr));
  endtask

  task automatic reg_write(input int die, input logic [ApbAddrW-1:0] addr,
                           input logic [ApbDataW-1:0] data);
    logic [ApbDataW-1:0] unused;
    bit err;
    reg_access(die, 1'b1, addr, data, unused, err);
    if (err) tb_error($sformatf("die %0d: apb write %04h slverr", die, addr));
  endtask

  // after a loss window, a host is checked again without losses
  task automatic host_strict_traffic(input int host, input int count);
    sb.allow_loss(0);
    sb.far_up(0, host);
    sb.far_up(1, host);
    plan_traffic(0, host, count, PLAN_RANDOM);
    plan_traffic(1, host, count, PLAN_RANDOM);
    drain(250_000);
  endtask

  function automatic int host_state(input logic [ApbDataW-1:0] value);
    return int'(value[1:0]);
  endfunction

  // software quiesce on one or both dies, done when both sent a clear STOPPED and read UP
  task automatic quiesce_host(input int host, input bit on_a, input bit on_b, output int cycles);
    int stopped_a = ctrl_clear_stopped[0][host];
    int stopped_b = ctrl_clear_stopped[1][host];
    logic [ApbDataW-1:0] state_a;
    logic [ApbDataW-1:0] state_b;
    time start = $time;
    bit done = 0;
    fork
      if (on_a) reg_write(0, host_reg(host, ReconfigHostCtrl), 1);
      if (on_b) reg_write(1, host_reg(host, ReconfigHostCtrl), 1);
    join
    while (!done && ($time - start) / CorePeriodPs < ReconfigQuiesceLimit) begin
      wait_core(0, 20);
      if (ctrl_clear_stopped[0][host] > stopped_a && ctrl_clear_stopped[1][host] > stopped_b) begin
        reg_read(0, host_reg(host, ReconfigHostState), state_a);
        reg_read(1, host_reg(host, ReconfigHostState), state_b);
        done = host_state(state_a) == ReconfigStateUp && host_state(state_b) == ReconfigStateUp;
      end
    end
    cycles = int'(($time - start) / CorePeriodPs);
    if (!done) begin
      reg_read(0, host_reg(host, ReconfigHostState), state_a);
      reg_read(1, host_reg(host, ReconfigHostState), state_b);
      tb_error($sformatf(
               "host %0d quiesce not finished after %0d cycles (HOST_STATE A %03h B %03h, clear STOPPED A %0d B %0d)",
               host,
               cycles,
               state_a,
               state_b,
               ctrl_clear_stopped[0][host] - stopped_a,
               ctrl_clear_stopped[1][host] - stopped_b
               ));
    end else begin
      $display("host %0d quiesce finished in %0d cycles", host, cycles);
    end
  endtask

  // full-rate writes on the given hosts of both dies, reads mixed in on the others
  task automatic queue_full_rate(input int write_mask, input int mixed_mask, input int count);
    for (int d = 0; d < NumDies; d++)
    for (int h = 0; h < NumHosts; h++) begin
      if (write_mask[h]) plan_traffic(d, h, count, PLAN_WRITES);
      if (mixed_mask[h]) plan_traffic(d, h, count, PLAN_MIXED);
    end
  endtask

  // hot reset of one or two hosts while all four run at full rate both ways
  task automatic test_reconfig_hot_reset_perf(input string label, input int die_first,
                                              input int host_first, input int die_second,
                                              input int host_second);
    longint opening[NumDies][NumHosts];
    longint closing[NumDies][NumHosts];
    real steady[NumDies][NumHosts];
    real during[NumDies][NumHosts];
    int reset_mask = (1 << host_first) | ((host_second >= 0) ? (1 << host_second) : 0);
    int cycles;
    time start;
    time stop;
    set_word_delay(50);
    for (int d = 0; d < NumDies; d++)
      for (int h = 0; h < NumHosts; h++) get_host(d, h).cred_release_delay = 2;
    bring_up();
    for (int h = 0; h < NumHosts; h++)
      if (reset_mask[h]) begin
        sb.loss_allowed[0][h] = 1;
        sb.loss_allowed[1][h] = 1;
      end
    queue_full_rate(~reset_mask & 4'hf, reset_mask, 1600);

    // steady state
    wait_core(0, 3000);
    egress_snapshot(opening);
    start = $time;
    wait_core(0, 6000);
    egress_snapshot(closing);
    stop = $time;
    for (int d = 0; d < NumDies; d++)
      for (int h = 0; h < NumHosts; h++)
        steady[d][h] = gbps_between(opening[d][h], closing[d][h], start, stop);

    // reset and rejoin
    egress_snapshot(opening);
    start = $time;
    hot_reset_pulse(die_first, host_first);
    if (host_second >= 0) hot_reset_pulse(die_second, host_second);
    wait_tunnel(host_first, cycles);
    if (host_second >= 0) wait_tunnel(host_second, cycles);
    egress_snapshot(closing);
    stop = $time;
    $display("reset and rejoin window %0d cycles", (stop - start) / CorePeriodPs);
    for (int d = 0; d < NumDies; d++)
      for (int h = 0; h < NumHosts; h++) begin
        during[d][h] = gbps_between(opening[d][h], closing[d][h], start, stop);
        if (!reset_mask[h] && !host_busy(1 - d, h))
          tb_error($sformatf(
                   "die %0d host %0d ran out of writes before the rejoin, the window is not at full rate",
                   1 - d,
                   h
                   ));
      end

    for (int h = 0; h < NumHosts; h++) begin
      if (reset_mask[h]) continue;
      for (int d = 0; d < NumDies; d++) begin
        bit met = during[d][h] >= 0.95 * steady[d][h];
        $display(
            "THROUGHPUT %s host %0d die %s to %s %0.1f Gb/s steady, %0.1f Gb/s during reset and rejoin (within 5%%, %s)",
            label, h, die_name(1 - d), die_name(d), steady[d][h], during[d][h], verdict(met));
        if (!met)
          tb_error($sformatf(
                   "%s: host %0d die %s to %s slowed from %0.1f to %0.1f Gb/s",
                   label,
                   h,
                   die_name(
                       1 - d
                   ),
                   die_name(
                       d
                   ),
                   steady[d][h],
                   during[d][h]
                   ));
      end
    end
    drain(300_000);

    for (int h = 0; h < NumHosts; h++) if (reset_mask[h]) host_strict_traffic(h, 150);
  endtask

  // quiesce with a new ring partition on one host while the others run at full rate
  task automatic test_reconfig_quiesce_partition();
    int host = 2;
    int cycles;
    int ing_hdr = 24;
    int ing_data = 128;
    set_word_delay(20);
    bring_up();
    queue_full_rate(4'hb, 4'h4, 800);
    wait_core(0, 2000);

    reg_write(1, host_reg(host, ReconfigIngRingP), (ing_data << 16) | ing_hdr);
    reg_write(1, host_reg(host, ReconfigEgrRingP), (128 << 16) | 32);
    reg_write(0, host_reg(host, ReconfigEgrRingP), (128 << 16) | 32);
    reg_write(0, RegCommit, 1);
    reg_write(1, RegCommit, 1);
    quiesce_host(host, 0, 1, cycles);
    wait_core(0, 2000);
    quiesce_host(host, 1, 0, cycles);
    drain(300_000);

    // the new ingress partition is advertised at the next link-up
    sb.loss_allowed[0][host] = 1;
    sb.loss_allowed[1][host] = 1;
    hot_reset_pulse(1, host);
    wait_tunnel(host, cycles);
    wait_core(1, 4);
    if (int'(host_ing_cred_hdr_init[1][host][CLASS_P]) != ing_hdr ||
        int'(host_ing_cred_data_init[1][host][CLASS_P]) != ing_data)
      tb_error($sformatf(
               "die B host %0d advertises P credits %0d/%0d after link-up, partition is %0d/%0d",
               host,
               host_ing_cred_hdr_init[1][host][CLASS_P],
               host_ing_cred_data_init[1][host][CLASS_P],
               ing_hdr,
               ing_data
               ));
    drain(250_000);
    host_strict_traffic(host, 200);
  endtask

  // writes granted before quiesce cross the DRAINED messages, optionally with STOPPED corrupted
  task automatic test_reconfig_quiesce_cross(input bit corrupt);
    int host = 2;
    int cycles;
    int words = 20;
    int crossed;
    void'($value$plusargs("word_delay=%d", words));
    set_word_delay(words);
    bring_up();
    cross_watch_start();
    queue_full_rate(4'hf, 4'h0, 1200);
    for (int round = 0; round < 3; round++) begin
      wait_core(0, 1500 + 400 * round);
      if (corrupt) begin
        corrupt_rule(0, PFX_CTRL, host, CTRL_STOPPED, 1, 2);
        corrupt_rule(1, PFX_CTRL, host, CTRL_STOPPED, 1, 2);
      end
      quiesce_host(host, 1, 1, cycles);
    end
    if (corrupt) begin
      $display("flits corrupted: toward die B %0d, toward die A %0d", corrupted_flits[0],
               corrupted_flits[1]);
      if (corrupted_flits[0] == 0 || corrupted_flits[1] == 0)
        tb_error("no STOPPED flit was corrupted in one direction");
    end
    crossed = cross_count(0, host) + cross_count(1, host);
    $display("host 2 writes on the wire with a far DRAINED: die A %0d (%0d launched after it), die B %0d (%0d after it)",
             cross_count(0, host), cross_count_after(0, host), cross_count(1, host),
             cross_count_after(1, host));
    if (!corrupt && crossed == 0) tb_error("no host 2 write was on the wire with a far DRAINED");
    drain(300_000);
    host_strict_traffic(host, 200);
  endtask

  // core reset of die B after host 1 went through a hot reset
  task automatic test_reconfig_core_after_hot_reset();
    int cycles;
    logic [ApbDataW-1:0] value;
    bring_up();
    sb.loss_allowed[0][1] = 1;
    sb.loss_allowed[1][1] = 1;
    plan_all(200, PLAN_RANDOM);
    wait_core(0, 2000);
    hot_reset_pulse(0, 1);
    wait_tunnel(1, cycles);
    drain(250_000);
    host_strict_traffic(1, 100);

    sb.allow_loss(1);
    plan_all(200, PLAN_RANDOM);
    wait_core(0, 2000);
    #(500);
    rst_core_n[1] = 1'b0;
    sb.core_reset(1);
    for (int h = 0; h < NumHosts; h++) get_host(1, h).link_up = 0;
    wait_core(0, 20);
    #(333);
    rst_core_n[1] = 1'b1;
    wait_core(1, 4);
    decode_resync();
    reg_read(1, RegId, value);
    for (int h = 0; h < NumHosts; h++) get_host(1, h).link_up = 1;
    cycles = 0;
    while (!(&host_far_link_up[0] && &host_far_link_up[1]) && cycles < ReconfigRejoinLimit) begin
      wait_core(0);
      cycles++;
    end
    $display("tunnels back %0d cycles after the core reset", cycles);
    if (cycles >= ReconfigRejoinLimit) tb_error("tunnels did not come back after the core reset");
    drain(250_000);

    sb.allow_loss(0);
    for (int d = 0; d < NumDies; d++) for (int h = 0; h < NumHosts; h++) sb.far_up(d, h);
    plan_all(100, PLAN_RANDOM);
    drain(250_000);
  endtask

  // Quiesce while the only tracker entries left are timed out and waiting for late completions.
  // Die A declares the far host lost instead of sending DRAINED, both dies drain and rejoin,
  // and die B holds its function in hot reset, so the freed requests are never answered.
  task automatic test_reconfig_quiesce_quarantined();
    int host = 3;
    int reads = 20;
    int timeout_units = 11;
    int cycles = 0;
    int strays;
    int acks;
    int drained;
    bit seen_down[NumDies];
    bit seen_far_reset;
    lbn_tb_host_ctl requester = get_host(0, host);
    lbn_tb_host_ctl function_host = get_host(1, host);
    logic [ApbDataW-1:0] state_a;
    logic [ApbDataW-1:0] state_b;
    logic [ApbDataW-1:0] value;
    function_host.hold_completions = 1;
    sb.far_silent[0][host] = 1;
    bring_up();
    reg_write(0, host_reg(host, RegCplTimeout), timeout_units);
    reg_write(0, RegCommit, 1);
    wait_core(0, 200);
    sb.ca_min = time'(timeout_units * ScanPeriodCycles) * CorePeriodPs;
    sb.ca_window = time'((timeout_units + 1) * ScanPeriodCycles + 200) * CorePeriodPs;
    plan_traffic(0, host, reads, PLAN_READS, 64);
    while (sb.ca_count[0][host] < reads && cycles < 20_000) begin
      wait_core(0, 100);
      cycles += 100;
    end
    if (sb.ca_count[0][host] != reads)
      tb_error($sformatf(
               "%0d of %0d reads ended with a Completer Abort", sb.ca_count[0][host], reads));

    acks = ctrl_sent[0][host][CTRL_DOWN_ACK];
    drained = ctrl_sent[0][host][CTRL_DRAINED];
    strays = sb.stray_count[1][host];
    sb.loss_allowed[0][host] = 1;
    sb.loss_allowed[1][host] = 1;
    seen_down = '{0, 0};
    seen_far_reset = 0;
    reg_write(0, host_reg(host, ReconfigHostCtrl), 1);
    cycles = 0;
    while (!(seen_down[0] && seen_down[1] && host_far_link_up[0][host] &&
             host_far_link_up[1][host]) && cycles < ReconfigQuiesceLimit) begin
      wait_core(0);
      cycles++;
      for (int d = 0; d < NumDies; d++) if (!host_far_link_up[d][host]) seen_down[d] = 1;
      if (host_far_hot_reset[1][host]) seen_far_reset = 1;
    end
    if (cycles >= ReconfigQuiesceLimit)
      tb_error($sformatf(
               "host %0d: quiesce with only quarantined entries not back up within %0d cycles (tunnel down on A %0d B %0d)",
               host,
               ReconfigQuiesceLimit,
               seen_down[0],
               seen_down[1]
               ));
    $display("host %0d quiesce ended in the far host loss and rejoin after %0d cycles", host,
             cycles);
    if (ctrl_sent[0][host][CTRL_DOWN_ACK] != acks + 1)
      tb_error($sformatf("die A sent %0d DOWN_ACK, expected 1", ctrl_sent[0][host][CTRL_DOWN_ACK] - acks));
    if (ctrl_sent[0][host][CTRL_DRAINED] != drained)
      tb_error("die A sent DRAINED while it held quarantined entries");
    if (!seen_far_reset) tb_error("die B did not raise host_far_hot_reset");
    reg_read(0, host_reg(host, ReconfigHostState), state_a);
    reg_read(1, host_reg(host, ReconfigHostState), state_b);
    if (host_state(state_a) != ReconfigStateUp || host_state(state_b) != ReconfigStateUp)
      tb_error($sformatf("HOST_STATE A %03h B %03h after the rejoin", state_a, state_b));

    function_host.hold_completions = 0;
    drain(100_000);
    reg_read(0, host_reg(host, ReconfigLateCplCount), value);
    if (sb.stray_count[1][host] != strays || value[15:0] != 16'd0)
      tb_error($sformatf(
               "%0d completions of freed requests crossed, LATE_CPL_COUNT reads %0d",
               sb.stray_count[1][host] - strays,
               value[15:0]
               ));
    sb.far_silent[0][host] = 0;
    sb.ca_min = 0;
    sb.ca_window = 0;
    host_strict_traffic(host, 100);
  endtask

  // quiesce model counterexample: hot reset with a write held in the far egress ring
  task automatic test_reconfig_model_ring_write();
    lbn_tb_host_ctl root = get_host(0, 0);
    lbn_tb_host_ctl function_host = get_host(1, 0);
    int cycles;
    function_host.egr_cred_hdr_init[CLASS_P]  = 2;
    function_host.egr_cred_data_init[CLASS_P] = 32;
    bring_up();
    sb.loss_allowed[0][0] = 1;
    sb.loss_allowed[1][0] = 1;
    function_host.hold_credits = 1;
    plan_traffic(0, 0, 24, PLAN_WRITES, 64);
    wait_core(0, 3000);
    hot_reset_pulse(0, 0);
    wait_tunnel(0, cycles);
    function_host.hold_credits = 0;
    drain(100_000);

    // a slow function lets the new ring fill to its advertised size
    function_host.egr_ready_percent = 10;
    sb.allow_loss(0);
    sb.far_up(0, 0);
    sb.far_up(1, 0);
    plan_traffic(0, 0, 600, PLAN_WRITES);
    plan_traffic(1, 0, 200, PLAN_RANDOM);
    drain(300_000);
    if (root.egr_tlps == 0) tb_error("die A host 0 received nothing after the rejoin");
  endtask

  // quiesce model counterexample: second quiesce while the far die still waits for its ring
  task automatic test_reconfig_model_second_quiesce();
    lbn_tb_host_ctl function_host = get_host(1, 0);
    int cycles;
    int stopped;
    logic [ApbDataW-1:0] value;
    set_word_delay(20);
    function_host.egr_ready_percent = 5;
    bring_up();
    plan_traffic(0, 0, 200, PLAN_WRITES);
    wait_core(0, 500);
    stopped = ctrl_clear_stopped[0][0];
    fork
      reg_write(0, host_reg(0, ReconfigHostCtrl), 1);
      reg_write(1, host_reg(0, ReconfigHostCtrl), 1);
    join

    // second quiesce from die A as soon as it reads UP again
    cycles = 0;
    do begin
      wait_core(0, 4);
      cycles += 4;
      reg_read(0, host_reg(0, ReconfigHostState), value);
    end while (!(ctrl_clear_stopped[0][0] > stopped && host_state(value) == ReconfigStateUp) &&
               cycles < ReconfigQuiesceLimit);
    if (cycles >= ReconfigQuiesceLimit) tb_error("die A never left the first quiesce");
    quiesce_host(0, 1, 0, cycles);
    function_host.egr_ready_percent = 100;
    drain(250_000);
    host_strict_traffic(0, 150);
  endtask

  // quiesce model counterexamples: hot reset after one die re-initialized, with the silence check
  task automatic test_reconfig_model_reset_after_reinit(input bit silence);
    int cycles = 0;
    int stopped_b;
    set_word_delay(50);
    bring_up();
    silence_check[0] = silence;
    silence_host[0] = 0;
    sb.loss_allowed[0][0] = 1;
    sb.loss_allowed[1][0] = 1;
    stopped_b = ctrl_clear_stopped[1][0];
    fork
      reg_write(0, host_reg(0, ReconfigHostCtrl), 1);
      reg_write(1, host_reg(0, ReconfigHostCtrl), 1);
    join
    while (ctrl_clear_stopped[1][0] == stopped_b && cycles < ReconfigQuiesceLimit) begin
      wait_core(0);
      cycles++;
    end
    if (cycles >= ReconfigQuiesceLimit) tb_error("die B sent no STOPPED");
    $display("die B STOPPED sent after %0d cycles, die A had sent %0d, hot reset of die A host 0",
             cycles, ctrl_sent[0][0][CTRL_STOPPED]);
    hot_reset_pulse(0, 0);
    wait_tunnel(0, cycles);
    drain(100_000);
    if (silence) begin
      $display("die A HOST_DOWN windows %0d, credit updates for host 0 inside them %0d",
               silence_windows[0], silence_violations[0]);
      if (silence_windows[0] == 0) tb_error("die A sent no HOST_DOWN for host 0");
      silence_check[0] = 0;
    end
    host_strict_traffic(0, 300);
  endtask

  // quiesce model counterexample: a completion queued at die B when HOST_DOWN arrives
  task automatic test_reconfig_model_cpl_at_down();
    lbn_tb_host_ctl root = get_host(0, 0);
    lbn_tb_host_ctl function_host = get_host(1, 0);
    lbn_tb_tlp stray = new();
    int cycles;
    for (int c = 0; c < NumClasses; c++) begin
      root.egr_cred_hdr_init[c]  = 2;
      root.egr_cred_data_init[c] = 32;
    end
    root.hold_completions = 1;
    bring_up();
    sb.loss_allowed[0][0] = 1;
    sb.loss_allowed[1][0] = 1;

    // the root port takes nothing, so die A's rings for host 0 fill and die B runs out of credits
    root.hold_credits = 1;
    plan_traffic(0, 0, 300, PLAN_READS, 256);
    plan_traffic(1, 0, 60, PLAN_READS, 64);
    wait_core(0, 6000);

    // stray completion queued behind the answers at die B
    stray.die = 1;
    stray.host = 0;
    stray.hdr[31:29] = FmtNoData3Dw;
    stray.hdr[28:24] = TypeCpl;
    stray.hdr[63:48] = function_host.requester_id();
    stray.hdr[43:32] = 12'd4;
    stray.hdr[95:80] = 16'hff00;
    stray.hdr = set_cpl_tag(stray.hdr, 10'(TagBase + TrkEntries - 1));
    function_host.send_queue.push_front(stray);
    wait_core(0, 500);
    reg_write(1, host_reg(0, ReconfigHostCtrl), 1);
    wait_core(0, 200);
    for (int c = 0; c < NumClasses; c++) begin
      root.egr_cred_hdr_init[c]  = 0;
      root.egr_cred_data_init[c] = 0;
    end
    hot_reset_pulse(0, 0);
    root.hold_credits = 0;
    root.hold_completions = 0;
    wait_tunnel(0, cycles);
    drain(150_000);
    host_strict_traffic(0, 150);
  endtask

  // stuck lanes under traffic both ways: spare, then x8
  task automatic test_reconfig_lanes(input bit degrade);
    logic [ApbDataW-1:0] status[NumDies];
    logic [ApbDataW-1:0] retrains_before;
    logic [ApbDataW-1:0] retrains_after;
    longint last_bytes;
    time last_change;
    time longest_gap = 0;
    time start;
    real gbps;
    for (int d = 0; d < NumDies; d++)
      for (int h = 0; h < NumHosts; h++) get_host(d, h).cred_release_delay = 2;
    bring_up();
    reg_read(0, RegRetrainCount, retrains_before);
    queue_full_rate(4'hf, 4'h0, 1400);
    plan_traffic(0, 1, 100, PLAN_RANDOM);
    plan_traffic(1, 2, 100, PLAN_RANDOM);
    wait_core(0, 2000);

    // lane 9 toward die A stuck at 1
    g_die[1].u_phy.stuck[9] = 1;
    start = $time;
    last_bytes = egress_bytes(0, 4'hf);
    last_change = $time;
    while ($time - start < time'(20_000) * CorePeriodPs) begin
      wait_core(0);
      if (egress_bytes(0, 4'hf) != last_bytes) begin
        if ($time - last_change > longest_gap) longest_gap = $time - last_change;
        last_bytes  = egress_bytes(0, 4'hf);
        last_change = $time;
      end
    end
    if (!host_busy(1, 0)) tb_error("die B ran out of writes during the stall measurement");
    $display("STALL lane_spare_traffic %0d cycles (target %0d, %s)", longest_gap / CorePeriodPs,
             StallTarget, verdict(longest_gap / CorePeriodPs < StallTarget));
    if (longest_gap / CorePeriodPs >= StallTarget)
      tb_error($sformatf("delivery stalled %0d cycles at the spare swap",
                         longest_gap / CorePeriodPs));
    reg_read(0, RegLinkStatus, status[0]);
    reg_read(1, RegLinkStatus, status[1]);
    reg_read(0, RegRetrainCount, retrains_after);
    $display("LINK_STATUS die A %08h, die B %08h, die A retrains %0d", status[0], status[1],
             retrains_after[15:0] - retrains_before[15:0]);
    if (!(status[0][4] && status[0][12:8] == 5'd9) && !(status[1][4] && status[1][12:8] == 5'd9))
      tb_error($sformatf("LINK_STATUS %08h and %08h, neither has the spare for lane 9", status[0],
                         status[1]));
    if (retrains_after[15:0] == retrains_before[15:0])
      tb_error("RETRAIN_COUNT did not move for the spare swap");

    if (degrade) begin
      // a second lane in the upper half leaves lanes 0 to 7
      g_die[1].u_phy.stuck[12] = 0;
      wait_core(0, 20_000);
      reg_read(0, RegLinkStatus, status[0]);
      reg_read(1, RegLinkStatus, status[1]);
      $display("LINK_STATUS after the second lane, die A %08h, die B %08h", status[0], status[1]);
      if (!(status[0][2] && !status[0][3]) && !(status[1][2] && !status[1][3]))
        tb_error($sformatf("LINK_STATUS %08h and %08h, neither reports x8 on the lower lanes",
                           status[0], status[1]));
      drain(300_000);
      for (int h = 0; h < NumHosts; h++) plan_traffic(1, h, 400, PLAN_WRITES);
      measure_throughput(0, 4'hf, longint'(400) * 4 * 256, gbps);
      $display("THROUGHPUT lane_degrade_x8 %0.1f Gb/s die B to A at x8", gbps);
    end
    drain(300_000);
  endtask

  // one software retrain request, one retrain
  task automatic test_reconfig_retrain_once();
    logic [ApbDataW-1:0] opening[NumDies];
    logic [ApbDataW-1:0] closing[NumDies];
    bring_up();
    queue_full_rate(4'hf, 4'h0, 300);
    wait_core(0, 1000);
    for (int d = 0; d < NumDies; d++) reg_read(d, RegRetrainCount, opening[d]);
    reg_write(0, ReconfigLinkCtrl, 1);
    wait_core(0, 20_000);
    for (int d = 0; d < NumDies; d++) reg_read(d, RegRetrainCount, closing[d]);
    $display("RETRAIN_COUNT moved by %0d on die A and %0d on die B",
             closing[0][15:0] - opening[0][15:0], closing[1][15:0] - opening[1][15:0]);
    if (closing[0][15:0] - opening[0][15:0] != 16'd1)
      tb_error($sformatf("die A RETRAIN_COUNT moved by %0d for one request",
                         closing[0][15:0] - opening[0][15:0]));
    drain(200_000);
  endtask

  function automatic int mgmt_sent(input int die);
    int total = 0;
    for (int t = 0; t < 16; t++) total += mgmt_requests[die][t];
    return total;
  endfunction

  // remote accesses both ways under traffic with MGMT flits corrupted until the retry runs
  task automatic test_reconfig_mgmt_traffic();
    logic [ApbDataW-1:0] value;
    int quiesces;
    int accesses[NumDies];
    int sent[NumDies];
    int done[NumDies];
    set_word_delay(20);
    bring_up();
    queue_full_rate(4'hf, 4'h0, 600);
    for (int d = 0; d < NumDies; d++) plan_traffic(d, 3, 100, PLAN_RANDOM);
    wait_core(0, 1000);
    for (int d = 0; d < NumDies; d++) begin
      sent[d] = mgmt_sent(d);
      done[d] = remote_done[d];
    end

    // requests toward B and responses toward A hit twice each
    corrupt_rule(0, PFX_MGMT, 0, 0, 6, 2);
    corrupt_rule(1, PFX_MGMT, 0, 1, 6, 2);
    fork
      remote_accesses(0, 30);
      remote_accesses(1, 30);
    join

    // a repeated remote write of HOST_CTRL.QUIESCE must start one quiesce on die B
    quiesces = ctrl_sent[1][1][CTRL_QUIESCE];
    corrupt_rule(0, PFX_MGMT, 0, 0, 1, 2);
    reg_write(0, RegRemote | host_reg(1, ReconfigHostCtrl), 1);
    wait_core(0, 20_000);
    for (int d = 0; d < NumDies; d++) accesses[d] = remote_done[d] - done[d];
    quiesces = ctrl_sent[1][1][CTRL_QUIESCE] - quiesces;
    corrupt_stop();
    $display("MGMT requests sent A %0d for %0d accesses, B %0d for %0d, flits corrupted %0d and %0d",
             mgmt_sent(0) - sent[0], accesses[0], mgmt_sent(1) - sent[1], accesses[1],
             corrupted_flits[0], corrupted_flits[1]);
    if (mgmt_sent(0) - sent[0] <= accesses[0] && mgmt_sent(1) - sent[1] <= accesses[1])
      tb_error("no MGMT retry was seen on the lanes, the stimulus missed");
    if (quiesces != 1)
      tb_error($sformatf("die B sent %0d QUIESCE messages for one remote HOST_CTRL write", quiesces));
    reg_read(0, RegCrcErrCount, value);
    if (value == 0) tb_error("die A counted no CRC error");
    drain(250_000);
  endtask

  // no response ever returns, the fifth attempt ends the access with PSLVERR
  task automatic test_reconfig_mgmt_retry_limit();
    logic [ApbDataW-1:0] value;
    bit err;
    int first;
    int attempts = 0;
    time start;
    int cycles;
    set_word_delay(20);
    bring_up();
    queue_full_rate(4'hf, 4'h0, 300);
    wait_core(0, 1000);
    for (int t = 0; t < 16; t++) attempts -= mgmt_requests[0][t];

    // every copy of the flit with the first response toward die A is corrupted
    corrupt_rule(1, PFX_MGMT, 0, 1, 1, 1000);
    start = $time;
    reg_access(0, 1'b0, RegRemote | RegId, '0, value, err);
    cycles = int'(($time - start) / CorePeriodPs);
    corrupt_stop();
    for (int t = 0; t < 16; t++) attempts += mgmt_requests[0][t];
    $display("remote read without response: PSLVERR %0d after %0d cycles, %0d attempts on the lanes",
             err, cycles, attempts);
    if (!err) tb_error("remote read with every response lost ended without PSLVERR");
    if (attempts != 5) tb_error($sformatf("%0d request attempts, expected 5", attempts));
    if (cycles < 5 * ReconfigReplayTimerReset)
      tb_error($sformatf("PSLVERR after %0d cycles, before five replay timer periods", cycles));
    if (corrupted_flits[1] == 0) tb_error("no response flit was corrupted");

    // the channel works again
    reg_read(0, RegRemote | RegId, value);
    if (value != IdValue) tb_error($sformatf("remote ID reads %08h after the retry limit", value));
    drain(200_000);
  endtask

  // remote access with the far die held in core reset
  task automatic test_reconfig_mgmt_link_down();
    logic [ApbDataW-1:0] value;
    bit err;
    time start;
    int cycles = 0;
    bring_up();
    reg_read(0, RegRemote | RegId, value);
    if (value != IdValue) tb_error($sformatf("remote ID reads %08h", value));
    sb.allow_loss(1);
    #(500);
    rst_core_n[1] = 1'b0;
    sb.core_reset(1);
    for (int h = 0; h < NumHosts; h++) get_host(1, h).link_up = 0;
    do begin
      reg_read(0, RegLinkStatus, value);
      cycles += 4;
    end while (value[0] && cycles < 20_000);
    if (value[0]) tb_error("die A LINK_STATUS.LINK_UP stayed high with die B in reset");
    start = $time;
    reg_access(0, 1'b0, RegRemote | RegId, '0, value, err);
    cycles = int'(($time - start) / CorePeriodPs);
    $display("remote read with the link down: PSLVERR %0d after %0d cycles", err, cycles);
    if (!err) tb_error("remote read with the link down ended without PSLVERR");
    if (cycles >= ReconfigReplayTimerReset)
      tb_error($sformatf("PSLVERR only after %0d cycles with the link down", cycles));

    rst_core_n[1] = 1'b1;
    wait_core(1, 4);
    decode_resync();
    for (int h = 0; h < NumHosts; h++) get_host(1, h).link_up = 1;
    cycles = 0;
    while (!(&host_far_link_up[0] && &host_far_link_up[1]) && cycles < ReconfigRejoinLimit) begin
      wait_core(0);
      cycles++;
    end
    if (cycles >= ReconfigRejoinLimit) tb_error("tunnels did not come back after die B's reset");
    reg_read(0, RegRemote | RegId, value);
    if (value != IdValue) tb_error($sformatf("remote ID reads %08h after the link returned", value));
    sb.allow_loss(0);
    for (int d = 0; d < NumDies; d++) for (int h = 0; h < NumHosts; h++) sb.far_up(d, h);
    drain(50_000);
  endtask

  // new DRR quanta committed under traffic change each host's share
  task automatic test_reconfig_commit_drr();
    int quantum[NumHosts] = '{64, 64, 64, 48};
    longint opening[NumDies][NumHosts];
    longint closing[NumDies][NumHosts];
    real share[2][NumHosts];
    real expected[2][NumHosts];
    int total_quantum = 0;
    int cycles = 0;
    logic [ApbDataW-1:0] value;
    // no added wire delay, so far credits never hold a host below its share and every host
    // stays backlogged, which the quantum shares assume
    set_word_delay(0);
    for (int h = 0; h < NumHosts; h++) get_host(1, h).cred_release_delay = 2;
    bring_up();
    foreach (quantum[h]) total_quantum += quantum[h];
    for (int h = 0; h < NumHosts; h++) plan_traffic(0, h, 2000, PLAN_WRITES);

    for (int phase = 0; phase < 2; phase++) begin
      longint total = 0;
      wait_core(0, 2000);
      egress_snapshot(opening);
      wait_core(0, 8000);
      egress_snapshot(closing);
      for (int h = 0; h < NumHosts; h++) total += closing[1][h] - opening[1][h];
      for (int h = 0; h < NumHosts; h++) begin
        share[phase][h] = (total == 0) ? 0.0 : real'(closing[1][h] - opening[1][h]) / real'(total);
        expected[phase][h] = (phase == 0) ? 0.25 : real'(quantum[h]) / real'(total_quantum);
        $display("DRR share host %0d %s commit %0.3f, expected %0.3f", h,
                 (phase == 0) ? "before" : "after", share[phase][h], expected[phase][h]);
        if (share[phase][h] < 0.9 * expected[phase][h] || share[phase][h] > 1.1 * expected[phase][h])
          tb_error($sformatf("host %0d share %0.3f %s the commit, expected %0.3f within 10%%", h,
                             share[phase][h], (phase == 0) ? "before" : "after",
                             expected[phase][h]));
        if (!host_busy(0, h)) tb_error($sformatf("host %0d ran out of writes", h));
      end
      if (phase == 0) begin
        for (int h = 0; h < NumHosts; h++) reg_write(0, host_reg(h, ReconfigDrrQuantum), quantum[h]);
        reg_write(0, RegCommit, 1);
        do begin
          reg_read(0, ReconfigCommitStatus, value);
          cycles += 4;
        end while (value[0] && cycles < 1000);
        $display("COMMIT_STATUS.PENDING clear after about %0d cycles", cycles);
        if (value[0]) tb_error("commit still pending after 1000 cycles of traffic");
      end
    end
    drain(300_000);
  endtask

  task automatic run_reconfig_test(input string name, output bit found);
    found = 1'b1;
    decode_start();
    fork
      plan_runner();
      reg_runner(0);
      reg_runner(1);
    join_none
    case (name)
      "perf_hot_reset": fork test_reconfig_hot_reset_perf("perf_hot_reset", 0, 1, -1, -1); join
      "perf_hot_reset_die_b": fork test_reconfig_hot_reset_perf("perf_hot_reset_die_b", 1, 1, -1, -1); join
      "perf_hot_reset_two": fork test_reconfig_hot_reset_perf("perf_hot_reset_two", 0, 1, 0, 2); join
      "quiesce_partition": fork test_reconfig_quiesce_partition(); join
      "quiesce_cross_drained": fork test_reconfig_quiesce_cross(0); join
      "quiesce_stopped_crc": fork test_reconfig_quiesce_cross(1); join
      "core_reset_after_hot_reset": fork test_reconfig_core_after_hot_reset(); join
      "quiesce_quarantined": fork test_reconfig_quiesce_quarantined(); join
      "model_ring_write_hot_reset": fork test_reconfig_model_ring_write(); join
      "model_second_quiesce": fork test_reconfig_model_second_quiesce(); join
      "model_reset_after_reinit": fork test_reconfig_model_reset_after_reinit(0); join
      "model_update_during_reset": fork test_reconfig_model_reset_after_reinit(1); join
      "model_cpl_at_host_down": fork test_reconfig_model_cpl_at_down(); join
      "lane_spare_traffic": fork test_reconfig_lanes(0); join
      "lane_degrade_x8": fork test_reconfig_lanes(1); join
      "retrain_once": fork test_reconfig_retrain_once(); join
      "mgmt_retry_traffic": fork test_reconfig_mgmt_traffic(); join
      "mgmt_retry_limit": fork test_reconfig_mgmt_retry_limit(); join
      "mgmt_link_down": fork test_reconfig_mgmt_link_down(); join
      "commit_drr": fork test_reconfig_commit_drr(); join
      default: found = 1'b0;
    endcase
  endtask
