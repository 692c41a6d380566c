  localparam logic [ApbAddrW-1:0] StormHostCtrl = 16'h0004;
  localparam logic [ApbAddrW-1:0] StormDrrQuantum = 16'h0040;
  localparam logic [ApbAddrW-1:0] StormTestCtrl = 16'h0124;
  localparam logic [ApbAddrW-1:0] StormHole = 16'h7ff0;

  localparam int StormCycles = 30_000;
  localparam int StormGapMax = 600;
  localparam int StormQueueLow = 6;
  localparam int StormQueueFill = 8;
  localparam int StormFinalTlps = 40;

  // test-mode completion timeout of every host, 80 steps of 128 cycles
  localparam int StormTimeoutUnits = 1264;
  localparam int StormDrainTime = 4096;
  // one training attempt is 8192 word clocks of 2 ns, counted here in core cycles
  localparam int StormTrainCycles = 8738;
  localparam int StormExchange = 1000;
  // a tunnel that has stayed up this long after its host's last event ends the loss window
  localparam int StormQuiet = 3000;
  localparam int StormWholeWait = 2000;

  // event kinds and their weights
  typedef enum int {
    STORM_DOWN_ONE,
    STORM_DOWN_TWO,
    STORM_DOWN_LONG,
    STORM_CROSSED,
    STORM_QUIESCE,
    STORM_CORE,
    STORM_TX,
    STORM_RX,
    STORM_REMOTE,
    STORM_CREDITS,
    STORM_KINDS
  } storm_kind_e;

  int storm_weight[STORM_KINDS] = '{6, 6, 12, 6, 8, 1, 4, 4, 10, 8};
  int storm_count[STORM_KINDS];

  // downs wait for the port to finish the tlps it has started, for runs past a fault that
  // a down in mid-tlp causes
  bit storm_whole_tlps = 0;
  bit storm_running = 0;
  int storm_events_open = 0;
  int storm_link_count[NumDies][NumHosts];
  int storm_hot_count[NumDies][NumHosts];
  int storm_tx_count[NumDies];
  int storm_rx_count[NumDies];
  bit storm_core_down[NumDies];
  bit storm_core_busy = 0;
  int storm_core_resets[NumDies];
  int storm_host_open[NumHosts];
  longint storm_host_stable[NumHosts];
  int storm_link_open = 0;
  longint storm_link_end = 0;
  bit storm_remote_busy[NumDies];
  int storm_remote_refused = 0;

  function automatic longint storm_now();
    return core_cycles;
  endfunction

  // host port levels from the overlapping downs of one host
  function automatic void storm_apply(input int die, input int host);
    lbn_tb_host_ctl ctl = get_host(die, host);
    ctl.link_up = storm_link_count[die][host] == 0 && !storm_core_down[die];
    ctl.hot_reset = storm_hot_count[die][host] > 0;
  endfunction

  // the quiet time counts from the end of the host's last event, which the keeper can miss
  // between two of its samples
  function automatic void storm_open_host(input int host);
    storm_host_open[host]++;
    storm_host_stable[host] = storm_now();
    sb.loss_allowed[0][host] = 1;
    sb.loss_allowed[1][host] = 1;
  endfunction

  function automatic void storm_close_host(input int host);
    storm_host_open[host]--;
    storm_host_stable[host] = storm_now();
  endfunction

  // a loss window ends once the host's tunnel has stayed up on both dies with no event open
  task automatic storm_loss_keeper();
    forever begin
      wait_core(0, 100);
      for (int h = 0; h < NumHosts; h++) begin
        if (storm_host_open[h] > 0 || !(host_far_link_up[0][h] && host_far_link_up[1][h])) begin
          storm_host_stable[h] = storm_now();
        end else if (storm_now() - storm_host_stable[h] >= StormQuiet &&
                     (sb.loss_allowed[0][h] || sb.loss_allowed[1][h])) begin
          $display("storm %0d: host %0d strict again", storm_now(), h);
          sb.loss_allowed[0][h] = 0;
          sb.loss_allowed[1][h] = 0;
        end
      end
    end
  endtask

  task automatic storm_program(input int die);
    reg_write(die, StormTestCtrl, 1);
    for (int h = 0; h < NumHosts; h++) reg_write(die, host_reg(h, RegCplTimeout), StormTimeoutUnits);
    reg_write(die, RegCommit, 1);
  endtask

  // one local down, link-down or hot reset or both
  task automatic storm_down(input int die, input int host, input int cycles, input int how);
    lbn_tb_host_ctl ctl = get_host(die, host);
    int waited = 0;
    if (storm_whole_tlps) begin
      ctl.hold_completions = 1;
      ctl.hold_requests = 1;
      while (ctl.port_pending > 0 && waited < StormWholeWait) begin
        wait_core(die);
        waited++;
      end
    end
    wait_core(die);
    #(100);
    if (how != 1) storm_link_count[die][host]++;
    if (how != 0) storm_hot_count[die][host]++;
    storm_apply(die, host);
    wait_core(die, cycles);
    #(100);
    if (how != 1) storm_link_count[die][host]--;
    if (how != 0) storm_hot_count[die][host]--;
    storm_apply(die, host);
    if (storm_whole_tlps) begin
      ctl.hold_completions = 0;
      ctl.hold_requests = 0;
    end
  endtask

  function automatic int storm_down_length(input storm_kind_e kind);
    if (kind == STORM_DOWN_ONE) return 1;
    if (kind == STORM_DOWN_TWO) return 2;
    return int'(urand_range(3, 400));
  endfunction

  task automatic storm_core_reset(input int die, input int cycles);
    storm_core_busy = 1;
    storm_link_open++;
    for (int h = 0; h < NumHosts; h++) storm_open_host(h);

    // The APB master is reset with the die, so no access may be open across the reset.
    while (apb_busy[die]) wait_core(die);
    apb_busy[die] = 1;
    #(500);
    rst_core_n[die] = 1'b0;
    sb.core_reset(die);
    storm_core_resets[die]++;
    storm_core_down[die] = 1;
    for (int h = 0; h < NumHosts; h++) storm_apply(die, h);
    wait_core(die, cycles);
    #(333);
    rst_core_n[die] = 1'b1;
    wait_core(die, 4);
    decode_resync();
    apb_busy[die] = 0;

    // the hosts come up once the timeouts of the reset die are programmed again
    storm_program(die);
    storm_core_down[die] = 0;
    for (int h = 0; h < NumHosts; h++) storm_apply(die, h);
    for (int h = 0; h < NumHosts; h++) storm_close_host(h);
    storm_link_open--;
    storm_link_end = storm_now();
    storm_core_busy = 0;
  endtask

  task automatic storm_domain_reset(input int die, input bit tx, input int cycles);
    storm_link_open++;
    #(500);
    if (tx) storm_tx_count[die]++;
    else storm_rx_count[die]++;
    rst_tx_n[die] = storm_tx_count[die] == 0;
    rst_rx_n[die] = storm_rx_count[die] == 0;
    wait_core(die, cycles);
    #(333);
    if (tx) storm_tx_count[die]--;
    else storm_rx_count[die]--;
    rst_tx_n[die] = storm_tx_count[die] == 0;
    rst_rx_n[die] = storm_rx_count[die] == 0;
    storm_link_open--;
    storm_link_end = storm_now();
  endtask

  // A remote access may be refused while the link is down or reset, which a reset of any
  // domain causes until the training that follows it has ended.
  function automatic bit storm_refusal_allowed(input longint start);
    return storm_link_open > 0 || storm_link_end + 2 * StormTrainCycles >= start;
  endfunction

  task automatic storm_remote(input int die, input int kind);
    int far = 1 - die;
    int host = int'($urandom % NumHosts);
    int resets = storm_core_resets[far] + storm_core_resets[die];
    longint start = storm_now();
    logic [ApbAddrW-1:0] offset = host_reg(host, StormDrrQuantum);
    logic [ApbDataW-1:0] data = ApbDataW'(urand_range(64, 127));
    logic [ApbDataW-1:0] value;
    logic [ApbDataW-1:0] far_value;
    bit err;
    bit err_read;
    bit err_far;
    storm_remote_busy[die] = 1;
    case (kind)
      0: begin
        reg_access(die, 1'b0, RegRemote | RegId, '0, value, err);
        if (!err && value != IdValue)
          tb_error($sformatf("die %s: remote ID reads %08h", die_name(die), value));
      end
      1: begin
        reg_access(die, 1'b1, RegRemote | offset, data, value, err);
        reg_access(die, 1'b0, RegRemote | offset, '0, value, err_read);
        reg_access(far, 1'b0, offset, '0, far_value, err_far);
        if (err_far) tb_error($sformatf("die %s: local read %04h refused", die_name(far), offset));
        if (!err && !err_read && storm_core_resets[far] + storm_core_resets[die] == resets &&
            (value != data || far_value != data))
          tb_error($sformatf("die %s: remote write %03h at %04h reads back %03h, far %03h",
                             die_name(die), data, offset, value, far_value));
        err = err || err_read;
      end
      2: begin
        reg_access(die, 1'b1, RegRemote | RegId, data, value, err);
        if (!err) tb_error($sformatf("die %s: remote write to the RO ID without PSLVERR", die_name(die)));
        err = 0;
      end
      default: begin
        reg_access(die, 1'b0, RegRemote | StormHole, '0, value, err);
        if (!err) tb_error($sformatf("die %s: remote read of a hole without PSLVERR", die_name(die)));
        err = 0;
      end
    endcase
    if (err) begin
      storm_remote_refused++;
      if (!storm_refusal_allowed(start))
        tb_error($sformatf("die %s: remote access of kind %0d from cycle %0d refused with the link up",
                           die_name(die), kind, start));
    end
    storm_remote_busy[die] = 0;
  endtask

  task automatic storm_event(input storm_kind_e kind, input int die, input int host);
    lbn_tb_host_ctl ctl = get_host(die, host);
    int cycles;
    int how = int'($urandom % 3);
    logic [ApbDataW-1:0] value;
    bit err;
    storm_count[kind]++;
    case (kind)
      STORM_DOWN_ONE, STORM_DOWN_TWO, STORM_DOWN_LONG: begin
        cycles = storm_down_length(kind);
        $display("storm %0d: die %s host %0d down %0d cycles (%s)", storm_now(), die_name(die),
                 host, cycles, (how == 0) ? "link-down" : (how == 1) ? "hot reset" : "both");
        storm_open_host(host);
        storm_down(die, host, cycles, how);
        storm_close_host(host);
      end
      STORM_CROSSED: begin
        int lead = int'($urandom % 7);
        int first = int'(urand_range(1, 400));
        int second = int'(urand_range(1, 400));
        int how_far = int'($urandom % 3);
        $display("storm %0d: host %0d crossed, die %s down %0d cycles, die %s %0d cycles later for %0d",
                 storm_now(), host, die_name(die), first, die_name(1 - die), lead, second);
        storm_open_host(host);
        fork
          storm_down(die, host, first, how);
          begin
            wait_core(die, lead);
            storm_down(1 - die, host, second, how_far);
          end
        join
        storm_close_host(host);
      end
      STORM_QUIESCE: begin
        // quarantined requests make the quiesce end in a far host loss
        bit lossy = sb.timeout_aborts[0][host] + sb.timeout_aborts[1][host] > 0;
        if (lossy) storm_open_host(host);
        reg_access(die, 1'b1, host_reg(host, StormHostCtrl), 1, value, err);
        $display("storm %0d: die %s host %0d quiesce write%s", storm_now(), die_name(die), host,
                 err ? " refused" : "");
        if (lossy) begin
          wait_core(0, StormDrainTime);
          storm_close_host(host);
        end
      end
      STORM_CORE: begin
        if (storm_core_busy) return;
        cycles = int'(urand_range(8, 200));
        $display("storm %0d: die %s core reset %0d cycles", storm_now(), die_name(die), cycles);
        storm_core_reset(die, cycles);
      end
      STORM_TX, STORM_RX: begin
        cycles = int'(urand_range(3, 60));
        $display("storm %0d: die %s %s low %0d cycles", storm_now(), die_name(die),
                 (kind == STORM_TX) ? "rst_tx_n" : "rst_rx_n", cycles);
        storm_domain_reset(die, kind == STORM_TX, cycles);
      end
      STORM_REMOTE: begin
        if (storm_remote_busy[die]) return;
        storm_remote(die, int'($urandom % 4));
      end
      default: begin
        cycles = int'(urand_range(100, 2500));
        if (ctl.hold_credits) return;
        $display("storm %0d: die %s host %0d holds its egress credits %0d cycles", storm_now(),
                 die_name(die), host, cycles);
        ctl.hold_credits = 1;
        wait_core(die, cycles);
        ctl.hold_credits = 0;
      end
    endcase
  endtask

  function automatic storm_kind_e storm_pick();
    int total = 0;
    int pick;
    foreach (storm_weight[i]) total += storm_weight[i];
    pick = int'($urandom % total);
    foreach (storm_weight[i]) begin
      if (pick < storm_weight[i]) return storm_kind_e'(i);
      pick -= storm_weight[i];
    end
    return STORM_DOWN_LONG;
  endfunction

  task automatic storm_events(input longint stop, input int limit);
    int drawn = 0;
    while (storm_now() < stop && drawn < limit && error_count == 0) begin
      storm_kind_e kind = storm_pick();
      int die = int'($urandom % NumDies);
      int host = int'($urandom % NumHosts);
      wait_core(0, int'(urand_range(1, StormGapMax)));
      drawn++;
      storm_events_open++;
      fork
        automatic storm_kind_e event_kind = kind;
        automatic int event_die = die;
        automatic int event_host = host;
        begin
          storm_event(event_kind, event_die, event_host);
          storm_events_open--;
        end
      join_none
    end
  endtask

  task automatic storm_traffic();
    while (storm_running) begin
      for (int d = 0; d < NumDies; d++)
        for (int h = 0; h < NumHosts; h++)
          if (get_host(d, h).send_queue.size() < StormQueueLow)
            plan_traffic(d, h, StormQueueFill, PLAN_RANDOM);
      wait_core(0, 100);
    end
  endtask

  // Random host downs, quiesces, resets of one die or one domain, remote accesses and held
  // credits under two-way traffic, then every host must come back and carry traffic again.
  task automatic test_storm_host_storm();
    int length = StormCycles;
    int limit = 1_000_000;
    int mask = (1 << STORM_KINDS) - 1;
    longint start;
    bit settled = 0;
    longint settle = 2 * StormDrainTime + sb.ref_model.timeout_max_cycles(StormTimeoutUnits, 1) +
        2 * StormTrainCycles + StormExchange;
    logic [ApbDataW-1:0] value;
    // a shorter storm or fewer kinds, to reduce a failing case
    void'($value$plusargs("storm_cycles=%d", length));
    void'($value$plusargs("storm_events=%d", limit));
    void'($value$plusargs("storm_kinds=%h", mask));
    storm_whole_tlps = $test$plusargs("storm_whole_tlps");
    foreach (storm_weight[i]) storm_weight[i] *= mask[i] ? int'(urand_range(1, 3)) : 0;
    for (int d = 0; d < NumDies; d++)
      for (int h = 0; h < NumHosts; h++) begin
        randomize_host(d, h);
        get_host(d, h).reset_on_link_down = 1;
      end
    sb.down_cpl_check = 1;
    bring_up();
    for (int d = 0; d < NumDies; d++) storm_program(d);
    wait_core(0, 200);
    for (int h = 0; h < NumHosts; h++) storm_host_stable[h] = storm_now();

    storm_running = 1;
    fork
      storm_loss_keeper();
      storm_traffic();
    join_none
    storm_events(storm_now() + longint'(length), limit);
    while (storm_events_open > 0) wait_core(0);
    storm_running = 0;
    $display("storm %0d: last event ended, %0d remote accesses refused", storm_now(),
             storm_remote_refused);
    $display("storm events: downs %0d, %0d, %0d (one, two, longer cycles), crossed %0d, quiesce %0d, core %0d, tx %0d, rx %0d, remote %0d, held credits %0d",
             storm_count[STORM_DOWN_ONE], storm_count[STORM_DOWN_TWO],
             storm_count[STORM_DOWN_LONG], storm_count[STORM_CROSSED], storm_count[STORM_QUIESCE],
             storm_count[STORM_CORE], storm_count[STORM_TX], storm_count[STORM_RX],
             storm_count[STORM_REMOTE], storm_count[STORM_CREDITS]);

    // liveness within the settling bound, a quiesce may still be running
    start = storm_now();
    while (!settled && storm_now() - start < settle) begin
      wait_core(0, 50);
      settled = repair_tunnels_up(4'hf);
      for (int d = 0; d < NumDies; d++)
        for (int h = 0; h < NumHosts; h++) begin
          reg_read(d, host_reg(h, RepairHostState), value);
          if (host_state(value) != RepairStateUp || !value[RepairTunnelUpBit]) settled = 0;
        end
    end
    $display("storm: every host up %0d cycles after the last event, bound %0d",
             storm_now() - start, settle);
    if (!settled)
      tb_error($sformatf("hosts not up %0d cycles after the last event (far_link_up A %04b B %04b)",
                         settle, host_far_link_up[0], host_far_link_up[1]));
    wait_core(0, RepairExchangeWait);
    for (int d = 0; d < NumDies; d++) begin
      reg_read(d, RegLinkStatus, value);
      if (!value[0]) tb_error($sformatf("die %s LINK_STATUS.LINK_UP low after the storm", die_name(d)));
    end
    for (int h = 0; h < NumHosts; h++) repair_check_up(h, "after the storm");

    // a failed storm leaves nothing to learn from the drains
    if (error_count > 0) return;
    drain(250_000);

    // every host strictly checked again
    sb.allow_loss(0);
    for (int d = 0; d < NumDies; d++) for (int h = 0; h < NumHosts; h++) sb.far_up(d, h);
    plan_all(StormFinalTlps, PLAN_RANDOM);
    drain(250_000);
    for (int d = 0; d < NumDies; d++)
      for (int h = 0; h < NumHosts; h++)
        if (sb.received_count[d][h] == 0)
          tb_error($sformatf("die %s host %0d received nothing", die_name(d), h));
    if (storm_count[STORM_DOWN_ONE] + storm_count[STORM_DOWN_TWO] + storm_count[STORM_DOWN_LONG] +
        storm_count[STORM_CROSSED] == 0)
      tb_error("the storm drew no host down");
  endtask

  task automatic run_storm_test(input string name, output bit found);
    found = (name == "host_storm");
    if (!found) return;
    fork
      test_storm_host_storm();
    join
  endtask
