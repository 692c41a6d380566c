  localparam logic [ApbAddrW-1:0] CornerTestCtrl = 16'h0124;
  localparam int CornerTimeoutMax = 66667;
  localparam int CornerEgrCplHdr = 544;
  localparam int CornerEgrCplSlots = 704;
  localparam int CornerEgrPDefault = (256 << 16) | 64;
  localparam int CornerEgrPSmall = (128 << 16) | 32;
  localparam int CornerOverSlack = 16;
  localparam int CornerQuiesceWait = 20_000;

  // port events of the corner tests, in core cycles of each die
  longint corner_cycle[NumDies];
  longint corner_np_taken[NumDies][NumHosts];
  int corner_np_tag[NumDies][NumHosts];
  longint corner_lock_taken[NumDies][NumHosts];
  longint corner_far_down[NumDies][NumHosts];
  time corner_far_down_time[NumDies][NumHosts];
  int corner_flush_gap[NumDies][NumHosts];
  bit corner_far_up_q[NumDies][NumHosts];
  int corner_cpl_sent[NumDies][NumHosts];
  int corner_egr_slots[NumDies][NumHosts];
  int corner_cpl_taken[NumDies][NumHosts];

  // completions offered for one watched tag per port
  int corner_watch_tag[NumDies][NumHosts];
  longint corner_watch_offered[NumDies][NumHosts];
  int corner_watch_count[NumDies][NumHosts];
  logic [2:0] corner_watch_status[NumDies][NumHosts];

  initial
    for (int d = 0; d < NumDies; d++)
      for (int h = 0; h < NumHosts; h++) begin
        corner_np_taken[d][h] = -100;
        corner_lock_taken[d][h] = -100;
        corner_watch_tag[d][h] = -1;
        corner_watch_offered[d][h] = -1;
      end

  for (genvar d = 0; d < NumDies; d++) begin : g_corner_mon
    always @(posedge clk_core[d]) begin
      corner_cycle[d]++;
      for (int h = 0; h < NumHosts; h++) begin
        tlp_hdr_t ingress_hdr;
        tlp_hdr_t egress_hdr;
        bit watched;
        ingress_hdr = host_ing_hdr[d][h];
        egress_hdr  = host_egr_hdr[d][h];

        // headers taken at the ingress port
        if (host_ing_hdr_valid[d][h] && host_ing_hdr_ready[d][h]) begin
          if (tlp_class_of(ingress_hdr) == CLASS_NP) begin
            corner_np_taken[d][h] = corner_cycle[d];
            corner_np_tag[d][h] = int'(req_tag(ingress_hdr));
          end
          if (hdr_type(ingress_hdr) == TypeMemLk) corner_lock_taken[d][h] = corner_cycle[d];
          if (tlp_class_of(ingress_hdr) == CLASS_CPL) corner_cpl_sent[d][h]++;
        end

        // completions at the egress port
        if (host_egr_hdr_valid[d][h] && is_cpl(egress_hdr)) begin
          watched = corner_watch_tag[d][h] == int'(cpl_tag(egress_hdr));
          if (watched && corner_watch_offered[d][h] < 0) begin
            corner_watch_offered[d][h] = corner_cycle[d];
            corner_watch_status[d][h]  = cpl_status(egress_hdr);
          end
          if (host_egr_hdr_ready[d][h]) begin
            corner_cpl_taken[d][h]++;
            if (watched) corner_watch_count[d][h]++;
          end
        end
        if (host_egr_data_valid[d][h] && host_egr_data_ready[d][h])
          corner_egr_slots[d][h] += PortDataW / 128;

        // far host leaving UP, the ingress flush of a far host loss starts about here
        if (corner_far_up_q[d][h] && !host_far_link_up[d][h]) begin
          corner_far_down[d][h] = corner_cycle[d];
          corner_far_down_time[d][h] = $time;
          corner_flush_gap[d][h] = int'(corner_cycle[d] - corner_np_taken[d][h]);
        end
        corner_far_up_q[d][h] = host_far_link_up[d][h];
      end
    end
  end

  // the longest timeout, 64 ms, on the test time base
  task automatic test_cpl_timeout_max();
    int host = 1;
    lbn_tb_host_ctl ctl = get_host(0, host);
    lbn_tb_host_ctl silent_host = get_host(1, host);
    logic [ApbDataW-1:0] value;
    longint earliest = sb.ref_model.timeout_min_cycles(CornerTimeoutMax, 1);
    longint latest = sb.ref_model.timeout_max_cycles(CornerTimeoutMax, 1);
    longint taken;
    longint offered;
    silent_host.silent = 1;
    sb.far_silent[0][host] = 1;
    bring_up();
    reg_write(0, CornerTestCtrl, 1);
    reg_write(0, host_reg(host, RegCplTimeout), CornerTimeoutMax);
    reg_write(0, RegCommit, 1);
    wait_core(0, 200);
    sb.ca_min = time'(earliest) * CorePeriodPs;
    sb.ca_window = time'(latest) * CorePeriodPs;

    // one read, its tag watched from the port
    ctl.send_queue.push_back(make_request(ctl, GEN_MRD32, 64));
    while (corner_np_taken[0][host] < 0) wait_core(0);
    corner_watch_tag[0][host] = corner_np_tag[0][host];
    taken = corner_np_taken[0][host];
    $display("read taken at cycle %0d, tag %0d, Completer Abort due between %0d and %0d cycles",
             taken, corner_watch_tag[0][host], earliest, latest);

    while (corner_watch_offered[0][host] < 0 && corner_cycle[0] < taken + latest + 4000)
      wait_core(0, 1000);
    offered = corner_watch_offered[0][host];
    wait_core(0, 4 * ScanPeriodCycles);

    apb_read(0, host_reg(host, RegTimeoutCount), value);
    $display("host %0d: completion offered %0d cycles after the read, status %0d, %0d taken for the tag, %0d completions in all, TIMEOUT_COUNT %0d",
             host, offered - taken, corner_watch_status[0][host], corner_watch_count[0][host],
             corner_cpl_taken[0][host], value[15:0]);
    if (offered < 0) tb_error("no completion for the read within its timeout window");
    else begin
      if (offered - taken < earliest || offered - taken > latest)
        tb_error($sformatf("completion offered %0d cycles after the read, window %0d to %0d",
                           offered - taken, earliest, latest));
      if (corner_watch_status[0][host] != CplStatusCa)
        tb_error($sformatf("completion status %0d, expected Completer Abort",
                           corner_watch_status[0][host]));
    end
    if (corner_watch_count[0][host] != 1 || corner_cpl_taken[0][host] != 1)
      tb_error($sformatf("%0d completions for the tag and %0d in all, expected exactly one",
                         corner_watch_count[0][host], corner_cpl_taken[0][host]));
    if (value[15:0] != 16'd1) tb_error($sformatf("TIMEOUT_COUNT reads %0d, expected 1", value));
    drain(20_000);
  endtask

  // large reads whose completions arrive while new reads wait for egress completion space
  task automatic test_cpl_overcommit();
    int host = 0;
    int count = 150;
    int length_dw = 128;
    int slots_per_read = length_dw / 4;
    int limit;
    int occupancy;
    int peak = 0;
    bit over = 0;
    int overcommits = 0;
    int windows = 0;
    int cpl_seen = 0;
    int cycles = 0;
    lbn_tb_host_ctl requester = get_host(0, host);
    lbn_tb_host_ctl completer = get_host(1, host);
    requester.egr_ready_percent = 5;
    completer.cpl_delay = 1;
    completer.cpl_split_bytes = 64;
    bring_up();
    begin
      int cpl_count;
      int cpl_slots;
      sb.ref_model.read_cpl_need(length_dw, 0, cpl_count, cpl_slots);
      limit = CornerEgrCplHdr / cpl_count;
      if (CornerEgrCplSlots / cpl_slots < limit) limit = CornerEgrCplSlots / cpl_slots;
    end

    repeat (count) begin
      lbn_tb_tlp tlp = make_request(requester, chance(50) ? GEN_MRD32 : GEN_MRD64, 4 * length_dw);
      logic [63:0] addr = hdr_addr(tlp.hdr) & ~64'hfff;
      addr |= 64'(urand_range(0, 56) * 64);
      tlp.hdr = set_addr(tlp.hdr, addr);
      requester.send_queue.push_back(tlp);
    end

    // slots held for reads that reached die B, less the data beats already taken at die A's
    // port; a beat may leave the store a few cycles before the port takes it, hence the slack
    while ((requester.send_queue.size() > 0 || sb.np_by_tag[0][host].num() > 0) &&
           cycles < 300_000) begin
      wait_core(0);
      cycles++;
      occupancy = slots_per_read * sb.received_class[1][host][CLASS_NP] - corner_egr_slots[0][host];
      if (occupancy > peak) peak = occupancy;
      if (corner_cpl_sent[1][host] != cpl_seen) begin
        if (occupancy > CornerEgrCplSlots - slots_per_read) windows++;
        cpl_seen = corner_cpl_sent[1][host];
      end
      if (occupancy > CornerEgrCplSlots + CornerOverSlack && !over) begin
        overcommits++;
        if (overcommits <= 3)
          tb_error($sformatf(
                   "die A host %0d: %0d egress completion slots committed, the ring has %0d (%0d reads of %0d slots at most)",
                   host, occupancy, CornerEgrCplSlots, limit, slots_per_read));
      end
      over = occupancy > CornerEgrCplSlots + CornerOverSlack;
    end
    $display("die A host %0d: peak %0d of %0d slots, %0d completions sent while the ring was fully reserved, %0d over-commits",
             host, peak, CornerEgrCplSlots, windows, overcommits);
    if (peak <= CornerEgrCplSlots - slots_per_read)
      tb_error("the egress completion ring was never fully reserved");
    requester.egr_ready_percent = 100;
    drain(100_000);
  endtask

  // far host hot resets while an NP stream passes the ingress decode and write stages
  task automatic test_np_far_flush();
    int host = 1;
    int resets = 16;
    int hits = 0;
    int stranded = 0;
    time previous_fall = 0;
    bit reported[int];
    lbn_tb_host_ctl requester = get_host(0, host);
    lbn_tb_host_ctl completer = get_host(1, host);
    completer.cpl_delay = 1;
    bring_up();
    sb.loss_allowed[0][host] = 1;
    sb.loss_allowed[1][host] = 1;
    for (int i = 0; i < resets; i++) begin
      int cycles;
      int found = 0;
      string offsets = "";
      time fall;
      repeat (400) requester.send_queue.push_back(make_request(requester, GEN_MRD32, 4));
      wait_core(1, 600 + 3 * i);
      #(97 * (i % 5));
      hot_reset_pulse(1, host);
      wait_tunnel(host, cycles);
      wait_core(0, 2000);
      fall = corner_far_down_time[0][host];
      if (corner_flush_gap[0][host] <= 4) hits++;

      // every request taken before the flush ends during the drain; offsets are in cycles from
      // the nearest fall of host_far_link_up, negative before it
      foreach (sb.np_by_tag[0][host][tag]) begin
        lbn_tb_np np = sb.np_by_tag[0][host][tag];
        time taken = np.req.ingress_time;
        if (taken < fall && !reported.exists(tag)) begin
          reported[tag] = 1;
          found++;
          if (i > 0 && taken - previous_fall < fall - taken)
            offsets = {offsets, $sformatf(" +%0d (reset %0d)", (taken - previous_fall) / CorePeriodPs, i - 1)};
          else offsets = {offsets, $sformatf(" -%0d", (fall - taken) / CorePeriodPs)};
        end
      end
      stranded += found;
      $display("reset %0d: last NP taken %0d cycles before host_far_link_up fell, %0d reads left without a completion%s",
               i, corner_flush_gap[0][host], found, offsets);
      if (found > 0)
        tb_error($sformatf("reset %0d: die A host %0d has %0d reads without a completion, taken at%s",
                           i, host, found, offsets));
      previous_fall = fall;
    end
    $display("%0d far hot resets, %0d with an NP taken within 4 cycles before the flush, %0d requests left without a completion",
             resets, hits, stranded);
    if (hits == 0) tb_error("no flush found an NP just taken at the port");
    drain(30_000);
  endtask

  // core cycle at which HOST_STATE reads UP again after it left UP
  task automatic corner_wait_up(input int host, input longint start, output longint up_cycle);
    logic [ApbDataW-1:0] value;
    bit left = 0;
    up_cycle = -1;
    while (corner_cycle[0] - start < ReconfigQuiesceLimit) begin
      apb_read(0, host_reg(host, ReconfigHostState), value);
      if (host_state(value) != ReconfigStateUp) left = 1;
      else if (left) begin
        up_cycle = corner_cycle[0];
        return;
      end
    end
  endtask

  // unsupported requests swept across the re-initialization of a quiesce
  task automatic test_ur_at_reinit();
    int host = 2;
    int sweeps = 160;
    int lead = 48;
    int span = 59;
    int hits = 0;
    int lost = 0;
    int histogram[int];
    longint start;
    longint up_cycle;
    longint calibration;
    lbn_tb_host_ctl ctl = get_host(0, host);
    bring_up();

    apb_write(0, host_reg(host, ReconfigHostCtrl), 1);
    start = corner_cycle[0];
    corner_wait_up(host, start, up_cycle);
    if (up_cycle < 0) begin
      tb_error("calibration quiesce never returned to UP");
      return;
    end
    calibration = up_cycle - start;
    $display("quiesce of die A host %0d reads UP again %0d cycles after the write", host,
             calibration);

    for (int i = 0; i < sweeps; i++) begin
      int urs = sb.ur_count[0][host];
      longint delay = calibration - lead + (i * 17) % span;
      longint offset;
      wait_core(0, 300);

      // every other quiesce also changes the egress partition, which applies at its reinit
      if (i % 2 == 1) begin
        apb_write(0, host_reg(host, ReconfigEgrRingP), (i % 4 == 1) ? CornerEgrPSmall :
                                                                       CornerEgrPDefault);
        apb_write(0, RegCommit, 1);
        wait_core(0, 100);
      end
      apb_write(0, host_reg(host, ReconfigHostCtrl), 1);
      start = corner_cycle[0];
      fork
        corner_wait_up(host, start, up_cycle);
        begin
          while (corner_cycle[0] < start + delay) wait_core(0);
          ctl.send_queue.push_back(make_request(ctl, GEN_MRDLK, 4));
        end
      join
      wait_core(0, 400);
      offset = corner_lock_taken[0][host] - up_cycle;
      if (up_cycle < 0) tb_error($sformatf("quiesce %0d never returned to UP", i));
      if (!histogram.exists(int'(offset))) histogram[int'(offset)] = 0;
      histogram[int'(offset)]++;
      if (offset >= -10 && offset <= -1) hits++;
      if (sb.ur_count[0][host] != urs + 1) begin
        lost++;
        tb_error($sformatf(
                 "quiesce %0d: MRdLk taken %0d cycles from the first UP read got %0d UR completions",
                 i, offset, sb.ur_count[0][host] - urs));
      end
    end
    foreach (histogram[key])
      $display("MRdLk taken %0d cycles from the first UP read: %0d times", key, histogram[key]);
    $display("%0d quiesces, %0d with the MRdLk taken 1 to 10 cycles before the first UP read, %0d UR completions missing",
             sweeps, hits, lost);
    if (hits == 0) tb_error("no MRdLk reached the port just before a re-initialization");
    drain(50_000);
  endtask

  // HOST_CTRL.QUIESCE written while the host is DOWN, then while it drains
  task automatic test_quiesce_not_up();
    int host = 3;
    int cycles;
    lbn_tb_host_ctl local_host = get_host(0, host);
    lbn_tb_host_ctl far_host = get_host(1, host);
    logic [ApbDataW-1:0] value;
    logic [ApbDataW-1:0] unused;
    bit err;
    int quiesces_before;
    bring_up();
    sb.loss_allowed[0][host] = 1;
    sb.loss_allowed[1][host] = 1;

    for (int phase = 0; phase < 2; phase++) begin
      string when = (phase == 0) ? "DOWN" : "DRAIN";
      int state = 0;
      quiesces_before = ctrl_sent[0][host][CTRL_QUIESCE];

      // phase 0 holds die A's own host in hot reset, phase 1 drains die A behind a stalled port
      if (phase == 0) begin
        local_host.hot_reset = 1;
        local_host.link_up   = 0;
        wait_core(0, 100);
      end else begin
        local_host.egr_ready_percent = 0;
        plan_traffic(1, host, 40, PLAN_WRITES);
        wait_core(0, 1500);
        far_host.hot_reset = 1;
        far_host.link_up   = 0;
      end
      cycles = 0;
      do begin
        apb_read(0, host_reg(host, ReconfigHostState), value);
        state = host_state(value);
        cycles++;
      end while (state != ((phase == 0) ? 0 : 3) && cycles < 2000);
      apb_access(0, 1'b1, host_reg(host, ReconfigHostCtrl), 1, unused, err);
      $display("die A host %0d: HOST_STATE %03h when HOST_CTRL.QUIESCE was written, PSLVERR %0d",
               host, value, err);
      if (state != ((phase == 0) ? 0 : 3))
        tb_error($sformatf("die A host %0d never reached %s", host, when));

      // release the host and give the written quiesce time to start
      wait_core(0, 200);
      if (phase == 0) begin
        local_host.hot_reset = 0;
        local_host.link_up   = 1;
      end else begin
        far_host.hot_reset = 0;
        far_host.link_up   = 1;
        local_host.egr_ready_percent = 100;
      end
      wait_tunnel(host, cycles);
      cycles = 0;
      while (ctrl_sent[0][host][CTRL_QUIESCE] == quiesces_before && cycles < CornerQuiesceWait) begin
        wait_core(0, 10);
        cycles += 10;
      end
      $display("die A host %0d: %0d QUIESCE messages sent after the write in %s", host,
               ctrl_sent[0][host][CTRL_QUIESCE] - quiesces_before, when);
      if (!err && ctrl_sent[0][host][CTRL_QUIESCE] == quiesces_before)
        tb_error($sformatf(
                 "HOST_CTRL.QUIESCE written in %s: no PSLVERR and no quiesce within %0d cycles of the host coming back",
                 when, CornerQuiesceWait));
      drain(100_000);
    end
  endtask

  // these tests share the register and traffic runners of the reconfiguration tests
  task automatic run_corner_test(input string name, output bit found);
    case (name)
      "cpl_timeout_max", "cpl_overcommit", "np_far_flush", "ur_at_reinit", "quiesce_not_up":
      found = 1'b1;
      default: found = 1'b0;
    endcase
    if (!found) return;
    decode_start();
    fork
      plan_runner();
      reg_runner(0);
      reg_runner(1);
    join_none
    case (name)
      "cpl_timeout_max": fork test_cpl_timeout_max(); join
      "cpl_overcommit": fork test_cpl_overcommit(); join
      "np_far_flush": fork test_np_far_flush(); join
      "ur_at_reinit": fork test_ur_at_reinit(); join
      default: fork test_quiesce_not_up(); join
    endcase
  endtask
