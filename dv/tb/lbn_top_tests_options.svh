  localparam real HostCeilingGbps = 128.0;
  localparam logic [ApbAddrW-1:0] RegCommitStatus = 16'h001c;
  localparam logic [ApbAddrW-1:0] RegPoisonedCount = 16'h0014;
  localparam logic [ApbAddrW-1:0] RegFirewallCount = 16'h0018;
  localparam logic [ApbAddrW-1:0] RegIngLogInfo = 16'h002c;
  localparam logic [ApbAddrW-1:0] RegIngLogHdr = 16'h0030;
  localparam logic [ApbAddrW-1:0] RegFwCtrl = 16'h0050;
  localparam logic [ApbAddrW-1:0] RegFwRid = 16'h0054;
  localparam logic [ApbAddrW-1:0] RegFwWinBase = 16'h0060;
  localparam logic [ApbAddrW-1:0] RegFwWinStride = 16'h0010;

  // tlps and payload bytes seen at the egress ports of a die
  function automatic longint egress_tlps(input int die, input int host_mask);
    longint total = 0;
    for (int h = 0; h < NumHosts; h++) if (host_mask[h]) total += get_host(die, h).egr_tlps;
    return total;
  endfunction

  // tlp and payload rate at the far ports between 10% and 90% of the tlps sent
  task automatic measure_rate(input int die, input int host_mask, input longint expected,
                              output real mtlps, output real gbps);
    longint base_tlps = egress_tlps(die, host_mask);
    longint base_bytes = egress_bytes(die, host_mask);
    longint start_tlps = -1;
    longint start_bytes = 0;
    time start_time = 0;
    int cycles = 0;
    mtlps = 0.0;
    gbps  = 0.0;
    while (cycles < 400_000) begin
      longint done = egress_tlps(die, host_mask) - base_tlps;
      wait_core(die);
      cycles++;
      if (start_tlps < 0 && done >= expected / 10) begin
        start_tlps  = done;
        start_bytes = egress_bytes(die, host_mask) - base_bytes;
        start_time  = $time;
      end
      if (start_tlps >= 0 && done >= expected * 9 / 10) begin
        real ns = real'($time - start_time) / 1000.0;
        mtlps = real'(done - start_tlps) / ns * 1000.0;
        gbps  = real'(egress_bytes(die, host_mask) - base_bytes - start_bytes) * 8.0 / ns;
        return;
      end
    end
    tb_error("rate measurement did not complete");
  endtask

  function automatic lbn_tb_tlp aligned_read(input lbn_tb_host_ctl ctl, input int bytes);
    lbn_tb_tlp tlp = make_request(ctl, GEN_MRD32, bytes);
    tlp.hdr = set_addr(tlp.hdr, random_addr(bytes, 0) & ~64'(bytes - 1));
    tlp.hdr[39:32] = (bytes > 4) ? 8'hff : 8'h0f;
    return tlp;
  endfunction

  // small tlps from one host and from four, 200 ns round trip
  task automatic test_perf_small();
    int count = 1500;
    int masks[2] = '{1, 15};
    real mtlps;
    real gbps;
    set_word_delay(50);
    for (int h = 0; h < NumHosts; h++) get_host(0, h).cpl_split_bytes = 128;
    bring_up();
    foreach (masks[m]) begin
      int hosts = $countones(masks[m]);

      // 3 dw reads of 64 bytes, die A to B
      for (int h = 0; h < NumHosts; h++)
        if (masks[m][h]) repeat (count) get_host(0, h).send_queue.push_back(
              aligned_read(get_host(0, h), 64));
      measure_rate(1, masks[m], longint'(count) * hosts, mtlps, gbps);
      $display("THROUGHPUT %0.1f Mreq/s 3 DW reads, %0d host(s) die A to B (ceiling 16 GB/s per host)",
               mtlps, hosts);
      drain();

      // 64-byte writes, 3 dw headers
      queue_writes(0, masks[m], count, GEN_MWR32, 64);
      measure_rate(1, masks[m], longint'(count) * hosts, mtlps, gbps);
      $display("THROUGHPUT %0.1f Gb/s 64-byte writes, %0d host(s) die A to B, %0.1f Mtlp/s (ceiling %0.0f Gb/s per host)",
               gbps, hosts, mtlps, HostCeilingGbps);
      drain();

      // 128-byte completions, die A answers aligned reads from die B
      for (int h = 0; h < NumHosts; h++)
        if (masks[m][h]) repeat (count) get_host(1, h).send_queue.push_back(
              aligned_read(get_host(1, h), 128));
      measure_rate(1, masks[m], longint'(count) * hosts, mtlps, gbps);
      $display("THROUGHPUT %0.1f Gb/s 128-byte completions, %0d host(s) die A to B, %0.1f Mtlp/s (ceiling %0.0f Gb/s per host)",
               gbps, hosts, mtlps, HostCeilingGbps);
      drain();
    end
  endtask

  // 256-byte writes from host 0 alone
  task automatic test_perf_one_host();
    int count = 800;
    real mtlps;
    real gbps;
    set_word_delay(50);
    bring_up();
    for (int header = 0; header < 2; header++) begin
      queue_writes(0, 4'h1, count, header ? GEN_MWR64 : GEN_MWR32, 256);
      measure_rate(1, 4'h1, longint'(count), mtlps, gbps);
      $display("THROUGHPUT %0.1f Gb/s 256-byte writes, %0d DW headers, host 0 alone die A to B (ceiling %0.0f Gb/s per host)",
               gbps, header ? 4 : 3, HostCeilingGbps);
      drain();
    end
  endtask

  // completions and nps pass stalled writes only as relaxed and id-based ordering allow
  task automatic test_order_pass();
    lbn_tb_host_ctl writer = get_host(0, 0);
    lbn_tb_host_ctl target = get_host(1, 0);
    int passed_np;
    int passed_cpl;
    target.egr_cred_hdr_init[CLASS_P]  = 4;
    target.egr_cred_data_init[CLASS_P] = 64;
    bring_up();
    target.hold_credits = 1;

    // writes from requester 0x1000 stall at the far port
    repeat (24) begin
      lbn_tb_tlp tlp = make_request(writer, GEN_MWR32, 64);
      tlp.hdr[63:48] = 16'h1000;
      tlp.hdr[18] = 1'b0;
      tlp.hdr[13] = 1'b0;
      writer.send_queue.push_back(tlp);
    end
    wait_core(0, 2000);

    // reads with IDO from another requester, then reads whose completions carry RO
    repeat (16) begin
      lbn_tb_tlp tlp = make_request(writer, GEN_MRD32, 64);
      tlp.hdr[63:48] = 16'h1001;
      tlp.hdr[18] = 1'b1;
      tlp.hdr[13] = 1'b0;
      writer.send_queue.push_back(tlp);
    end
    repeat (16) begin
      lbn_tb_tlp tlp = make_request(target, GEN_MRD32, 64);
      tlp.hdr[18] = 1'b0;
      tlp.hdr[13] = 1'b1;
      target.send_queue.push_back(tlp);
    end
    wait_core(0, 5000);
    passed_np  = sb.passed_posted[1][0][CLASS_NP];
    passed_cpl = sb.passed_posted[1][0][CLASS_CPL];
    $display("die B host 0: %0d NPs and %0d completions passed a stalled write (IDO %0d, RO %0d)",
             passed_np, passed_cpl, IdoEnDefault, RoEnDefault);
    if (IdoEnDefault && passed_np == 0) tb_error("no IDO read passed the stalled writes");
    if (!IdoEnDefault && passed_np != 0) tb_error("a read passed a write without IDO built in");
    if (RoEnDefault && passed_cpl == 0) tb_error("no RO completion passed the stalled writes");
    if (!RoEnDefault && passed_cpl != 0)
      tb_error("a completion passed a write without RO built in");

    target.hold_credits = 0;
    drain();
  endtask

  // firewall shadow registers of one host, applied by a commit
  task automatic firewall_program(input int die, input int host, input lbn_tb_ref::firewall_t config_value);
    logic [ApbDataW-1:0] value;
    bit err;
    int cycles = 0;
    logic [ApbDataW-1:0] words[$];
    logic [ApbDataW-1:0] control = {29'd0, config_value.window[1].enable,
                                    config_value.window[0].enable, config_value.enable};
    words.push_back({config_value.rid_hi, config_value.rid_lo});
    for (int w = 0; w < FwWindows; w++) begin
      words.push_back(config_value.window[w].base[31:0]);
      words.push_back(config_value.window[w].base[63:32]);
      words.push_back(config_value.window[w].limit[31:0]);
      words.push_back(config_value.window[w].limit[63:32]);
    end
    foreach (words[i]) begin
      logic [ApbAddrW-1:0] offset = (i == 0) ? RegFwRid :
          RegFwWinBase + ApbAddrW'((i - 1) / 4) * RegFwWinStride + ApbAddrW'(4 * ((i - 1) % 4));
      apb_access(die, 1'b1, host_reg(host, offset), words[i], value, err);
      if (err && FirewallEnDefault) tb_error($sformatf("firewall register %04h slverr", offset));
      if (err && !FirewallEnDefault)
        $display("firewall register %04h answers PSLVERR in this build", offset);
    end
    apb_access(die, 1'b1, host_reg(host, RegFwCtrl), control, value, err);
    if (err && FirewallEnDefault) tb_error("FW_CTRL slverr");
    apb_write(die, RegCommit, 1);
    do begin
      wait_core(die, 10);
      cycles += 10;
      apb_read(die, RegCommitStatus, value);
    end while (value[0] && cycles < 10_000);
    if (value[0]) tb_error("commit still pending after 10,000 cycles");
    sb.ref_model.firewall[die][host] = config_value;
  endtask

  function automatic lbn_tb_tlp write_at(input lbn_tb_host_ctl ctl, input logic [63:0] addr,
                                         input int bytes);
    lbn_tb_tlp tlp = make_request(ctl, GEN_MWR32, bytes);
    tlp.hdr = set_addr(tlp.hdr, addr);
    tlp.hdr[63:48] = ctl.requester_id();
    tlp.hdr[39:32] = 8'hff;
    return tlp;
  endfunction

  // random requests without atomics, whose UR byte count is checked on its own
  task automatic queue_no_atomics(input int die, input int host, input int count);
    lbn_tb_host_ctl ctl = get_host(die, host);
    repeat (count) begin
      gen_kind_e kind = random_kind(0);
      while (kind inside {GEN_FETCHADD, GEN_SWAP, GEN_CAS}) kind = random_kind(0);
      ctl.send_queue.push_back(make_request(
          ctl, kind, (kind inside {GEN_MRD32, GEN_MRD64}) ? read_size() : random_size(kind)));
    end
  endtask

  // requester id range and two windows on die A host 1, rejected requests dropped or answered UR
  task automatic test_firewall();
    lbn_tb_host_ctl ctl = get_host(0, 1);
    lbn_tb_ref::firewall_t rules;
    logic [ApbDataW-1:0] value;
    lbn_tb_tlp last;
    int rejected;
    int accepted;
    bit err;
    rules.enable = 1;
    rules.rid_lo = 16'h1100;
    rules.rid_hi = 16'h1103;
    rules.window[0] = '{1, 64'h0000_0000_0000_0000, 64'h0000_0000_3fff_f7ff};
    rules.window[1] = '{1, 64'h0000_0001_0000_0000, 64'h7fff_ffff_ffff_ffff};
    bring_up();
    firewall_program(0, 1, rules);

    // random requests from function ids 0 to 7, completions toward die B are never filtered
    queue_no_atomics(0, 1, 300);
    queue_random(1, 1, 100, 0);
    drain(250_000);

    // a write that ends on the window 0 limit passes, one that crosses it
    // does not; the limit sits inside a page, so neither crosses 4 KB
    ctl.send_queue.push_back(write_at(ctl, 64'h3fff_f7c0, 64));
    last = write_at(ctl, 64'h3fff_f7e0, 64);
    ctl.send_queue.push_back(last);
    drain(50_000);

    rejected = sb.dropped_count[0][1];
    accepted = sb.forwarded_count[0][1];
    $display("die A host 1: %0d requests forwarded, %0d refused by the reference firewall", accepted,
             rejected);
    if (FirewallEnDefault && rejected == 0) tb_error("stimulus produced no refused request");
    apb_access(0, 1'b0, host_reg(1, RegFirewallCount), '0, value, err);
    if (!err && value[15:0] != 16'(rejected))
      tb_error($sformatf("FIREWALL_COUNT reads %0d, expected %0d", value[15:0], rejected));
    if (FirewallEnDefault) begin
      apb_read(0, host_reg(1, RegIngLogInfo), value);
      if (!(value[31] && value[2]))
        tb_error($sformatf("ING_LOG_INFO %08h, expected VALID and FIREWALL", value));
      for (int n = 0; n < 4; n++) begin
        apb_read(0, host_reg(1, RegIngLogHdr + ApbAddrW'(4 * n)), value);
        if (value != last.hdr[32*n+:32])
          tb_error($sformatf("ING_LOG_HDR%0d %08h, expected %08h", n, value, last.hdr[32*n+:32]));
      end
    end
  endtask

  // atomics of every operand size refused by the requester id range of die A host 3
  task automatic test_ur_atomic();
    lbn_tb_host_ctl ctl = get_host(0, 3);
    lbn_tb_ref::firewall_t rules;
    logic [ApbDataW-1:0] value;
    int sizes[7] = '{4, 8, 4, 8, 8, 16, 32};
    gen_kind_e kinds[7] = '{GEN_FETCHADD, GEN_FETCHADD, GEN_SWAP, GEN_SWAP, GEN_CAS, GEN_CAS, GEN_CAS};
    rules.enable = 1;
    rules.rid_lo = 16'hff00;
    rules.rid_hi = 16'hffff;
    rules.window[0] = '{1, 64'h0, 64'hffff_ffff_ffff_ffff};
    rules.window[1] = '{0, 64'h0, 64'h0};
    bring_up();
    firewall_program(0, 3, rules);
    foreach (kinds[i]) ctl.send_queue.push_back(make_request(ctl, kinds[i], sizes[i]));
    drain(50_000);
    apb_read(0, host_reg(3, RegFirewallCount), value);
    if (FirewallEnDefault && value[15:0] != 16'd7)
      tb_error($sformatf("FIREWALL_COUNT reads %0d, expected 7", value[15:0]));
  endtask

  // count and log checks of one group of bad tlps, counters cleared after
  task automatic ingress_error_group(input string group, input lbn_tb_tlp tlps[$],
                                     input logic [ApbAddrW-1:0] counter, input int info_bit,
                                     input logic [ApbAddrW-1:0] zero_counter,
                                     input bit header_logged = 1);
    lbn_tb_host_ctl ctl = get_host(0, 2);
    logic [ApbDataW-1:0] value;
    foreach (tlps[i]) ctl.send_queue.push_back(tlps[i]);
    drain(50_000);
    apb_read(0, host_reg(2, counter), value);
    if (value[15:0] != 16'(tlps.size()))
      tb_error($sformatf("%s: counter %02h reads %0d, expected %0d", group, counter, value[15:0],
                         tlps.size()));
    if (zero_counter != counter) begin
      apb_read(0, host_reg(2, zero_counter), value);
      if (value[15:0] != 0)
        tb_error($sformatf("%s: counter %02h reads %0d, expected 0", group, zero_counter,
                           value[15:0]));
    end
    apb_read(0, host_reg(2, RegIngLogInfo), value);
    if (!(value[31] && value[info_bit]))
      tb_error($sformatf("%s: ING_LOG_INFO %08h, expected VALID and bit %0d", group, value,
                         info_bit));
    for (int n = 0; n < 4 && header_logged; n++) begin
      logic [31:0] expected = tlps[$].hdr[32*n+:32];
      if (n == 3 && !hdr_is_4dw(tlps[$].hdr)) continue;
      apb_read(0, host_reg(2, RegIngLogHdr + ApbAddrW'(4 * n)), value);
      if (value != expected)
        tb_error($sformatf("%s: ING_LOG_HDR%0d %08h, expected %08h", group, n, value, expected));
    end
    apb_write(0, host_reg(2, counter), 0);
    apb_write(0, host_reg(2, zero_counter), 0);
  endtask

  // unsupported, malformed and poisoned tlps on die A host 2, between good traffic
  task automatic test_ingress_errors();
    lbn_tb_host_ctl ctl = get_host(0, 2);
    lbn_tb_tlp group[$];
    lbn_tb_tlp tlp;
    logic [ApbDataW-1:0] value;
    bring_up();
    queue_random(0, 2, 50, 0);
    drain();

    // unsupported: MRdLk, answered with UR
    repeat (6) group.push_back(make_request(ctl, GEN_MRDLK, 4 * urand_range(1, 16)));
    ingress_error_group("unsupported", group, RegUnsupportedCount, 3, RegMalformedCount);

    // malformed posted writes: length above 512 bytes, 4 KB crossing, too many data beats
    group.delete();
    group.push_back(make_request(ctl, GEN_MWR32, 516));
    tlp = make_request(ctl, GEN_MWR32, 64);
    tlp.hdr = set_addr(tlp.hdr, 64'h0001_2fe0);
    group.push_back(tlp);
    tlp = make_request(ctl, GEN_MWR64, 64);
    tlp.beats = 3;
    fill_payload(tlp, 24);
    group.push_back(tlp);
    tlp = make_request(ctl, GEN_MWR32, 256);
    tlp.hdr = set_addr(tlp.hdr, 64'h0004_5f80);
    group.push_back(tlp);
    ingress_error_group("malformed P", group, RegMalformedCount, 0, RegPoisonedCount);

    // malformed requests answered with UR: 4 KB crossing read, IO and configuration reads of 2 DW
    group.delete();
    tlp = make_request(ctl, GEN_MRD32, 128);
    tlp.hdr = set_addr(tlp.hdr, 64'h0007_7fc0);
    tlp.hdr[39:32] = 8'hff;
    group.push_back(tlp);
    tlp = make_request(ctl, GEN_IORD, 4);
    tlp.hdr[9:0] = 10'd2;
    group.push_back(tlp);
    tlp = make_request(ctl, GEN_CFGRD0, 4);
    tlp.hdr[9:0] = 10'd2;
    group.push_back(tlp);
    apb_write(0, host_reg(2, RegUnsupportedCount), 0);
    ingress_error_group("malformed NP", group, RegMalformedCount, 0, RegPoisonedCount);
    apb_read(0, host_reg(2, RegUnsupportedCount), value);
    $display("UNSUPPORTED_COUNT %0d after %0d malformed requests answered with UR", value[15:0],
             group.size());

    // poisoned writes are forwarded with EP set; the ingress table logs no
    // header for them although ING_LOG_INFO has a POISONED bit, so only the
    // bit is checked
    group.delete();
    repeat (5) begin
      tlp = make_request(ctl, GEN_MWR64, 4 * urand_range(1, 64));
      tlp.hdr[14] = 1'b1;
      group.push_back(tlp);
    end
    ingress_error_group("poisoned", group, RegPoisonedCount, 1, RegMalformedCount, 0);

    queue_random(0, 2, 50, 0);
    drain();
  endtask

  task automatic run_options_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "perf_small": fork test_perf_small(); join
      "perf_one_host": fork test_perf_one_host(); join
      "order_pass": fork test_order_pass(); join
      "firewall": fork test_firewall(); join
      "ingress_errors": fork test_ingress_errors(); join
      "ur_atomic": fork test_ur_atomic(); join
      default: found = 1'b0;
    endcase
  endtask
