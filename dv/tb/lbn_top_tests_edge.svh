  localparam logic [ApbAddrW-1:0] EdgeExpiredLimit = 16'h0120;
  localparam logic [ApbAddrW-1:0] EdgeLateCplCount = 16'h0020;
  localparam logic [31:0] EdgeMark = 32'h0000_0005;
  localparam int EdgeBeatPs = 2000;
  localparam int EdgeNearPs = 2 * EdgeBeatPs;
  localparam int EdgeFollowPs = 4 * EdgeBeatPs;
  localparam logic [ApbAddrW-1:0] EdgeIngRingP = 16'h0080;
  localparam logic [ApbAddrW-1:0] EdgeIngRingNp = 16'h0084;
  localparam logic [ApbAddrW-1:0] EdgeIngRingCpl = 16'h0088;
  localparam logic [ApbAddrW-1:0] EdgeEgrRingNp = 16'h0090;
  localparam logic [ApbAddrW-1:0] EdgeEgrRingCpl = 16'h0094;
  localparam int EdgeIngPHdr = 16;
  localparam int EdgeFarLossLead = 60;
  localparam int EdgeQuiescePause = 1200;
  localparam int EdgeSettleCycles = 3000;
  localparam int EdgeSyncLead = 120;
  localparam int EdgeSyncSteps = 12;
  localparam int EdgeFreeSteps = 16;
  localparam longint EdgeHeld = 64'h7fff_ffff_ffff;
  localparam logic [ApbDataW-1:0] EdgeIngRingCplReset = (192 << 16) | 48;

  // port events of the edge tests, in core cycles of each die
  longint edge_cycle[NumDies];
  int edge_local_resets[NumDies][NumHosts];
  int edge_tunnel_rises[NumDies][NumHosts];
  bit edge_far_up_q[NumDies][NumHosts];
  bit edge_hot_reset_q[NumDies][NumHosts];
  longint edge_far_rise[NumDies][NumHosts];
  longint edge_far_fall[NumDies][NumHosts];
  time edge_far_fall_time[NumDies][NumHosts];
  longint edge_hot_reset_rise[NumDies][NumHosts];
  int edge_ing_taken[NumDies][NumHosts];
  int edge_taken_at_rise[NumDies][NumHosts];
  int edge_taken_at_reset[NumDies][NumHosts];
  int edge_taken_at_fall[NumDies][NumHosts];
  int edge_np_taken[NumDies][NumHosts];
  longint edge_np_first[NumDies][NumHosts];
  longint edge_np_last[NumDies][NumHosts];
  int edge_cpl_good[NumDies][NumHosts][int];
  int edge_cpl_aborts[NumDies][NumHosts][int];
  longint edge_cpl_ca_first[NumDies][NumHosts];
  longint edge_cpl_ca_last[NumDies][NumHosts];
  longint edge_last_beat[NumDies][NumHosts];
  longint edge_beat_before_fall[NumDies][NumHosts];
  int edge_busy_run[NumDies][NumHosts];
  int edge_busy_longest[NumDies][NumHosts];

  // marked writes, the state of the receiving die when the sender took them
  int edge_mark_resets[longint];
  int edge_mark_tunnel[longint];
  int edge_mark_seq[NumDies][NumHosts];
  int edge_mark_last[NumDies][NumHosts];
  int edge_mark_delivered[NumDies][NumHosts];
  int edge_mark_stale[NumDies][NumHosts];

  initial
    for (int d = 0; d < NumDies; d++)
      for (int h = 0; h < NumHosts; h++) begin
        edge_np_first[d][h] = -1;
        edge_np_last[d][h] = -1;
        edge_cpl_ca_first[d][h] = -1;
        edge_last_beat[d][h] = -1;
        edge_mark_last[d][h] = -1;
      end

  function automatic longint edge_mark_addr(input int die, input int host, input int seq);
    return longint'({EdgeMark, 1'b0, 2'(host), 1'(die), 22'(seq), 6'd0});
  endfunction

  function automatic bit edge_marked(input tlp_hdr_t hdr);
    return tlp_class_of(hdr) == CLASS_P && hdr_has_data(hdr) && hdr_is_4dw(hdr) &&
        hdr_addr(hdr) [63:32] == EdgeMark;
  endfunction

  // a write taken at the far port must not cross a hot reset of the receiving host or a rejoin
  // of the sender's tunnel, and the marked writes of one sender arrive in order
  function automatic void edge_mark_delivery(input int die, input int host, input tlp_hdr_t hdr);
    longint key = longint'(hdr_addr(hdr));
    int seq = int'(hdr_addr(hdr) [27:6]);
    if (!edge_mark_resets.exists(key)) begin
      tb_error($sformatf("die %0d host %0d: marked write %016h taken at egress was never sent",
                         die, host, key));
      return;
    end
    edge_mark_delivered[die][host]++;
    if (edge_local_resets[die][host] != edge_mark_resets[key]) begin
      edge_mark_stale[die][host]++;
      tb_error($sformatf(
               "die %0d host %0d: write %0d delivered after the host's hot reset, the far die took it before",
               die, host, seq));
    end
    if (edge_tunnel_rises[1-die][host] > edge_mark_tunnel[key]) begin
      edge_mark_stale[die][host]++;
      tb_error($sformatf(
               "die %0d host %0d: write %0d delivered after the tunnel of its sender came up again",
               die, host, seq));
    end
    if (seq <= edge_mark_last[die][host])
      tb_error($sformatf("die %0d host %0d: write %0d taken after write %0d, reordered or duplicated",
                         die, host, seq, edge_mark_last[die][host]));
    else edge_mark_last[die][host] = seq;
  endfunction

  for (genvar d = 0; d < NumDies; d++) begin : g_edge_mon
    always @(posedge clk_core[d]) begin
      edge_cycle[d]++;
      for (int h = 0; h < NumHosts; h++) begin
        tlp_hdr_t ingress_hdr;
        tlp_hdr_t egress_hdr;
        int tag;
        longint key;
        ingress_hdr = host_ing_hdr[d][h];
        egress_hdr  = host_egr_hdr[d][h];
        tag = int'(cpl_tag(egress_hdr));
        key = longint'(hdr_addr(ingress_hdr));

        // tunnel and reset edges
        if (host_hot_reset[d][h] && !edge_hot_reset_q[d][h]) begin
          edge_local_resets[d][h]++;
          edge_hot_reset_rise[d][h] = edge_cycle[d];
          edge_taken_at_reset[d][h] = edge_ing_taken[d][h];
        end
        edge_hot_reset_q[d][h] = host_hot_reset[d][h];
        if (host_far_link_up[d][h] != edge_far_up_q[d][h]) begin
          if (host_far_link_up[d][h]) begin
            edge_tunnel_rises[d][h]++;
            edge_far_rise[d][h] = edge_cycle[d];
            edge_taken_at_rise[d][h] = edge_ing_taken[d][h];
          end else begin
            edge_far_fall[d][h] = edge_cycle[d];
            edge_far_fall_time[d][h] = $time;
            edge_taken_at_fall[d][h] = edge_ing_taken[d][h];
            edge_beat_before_fall[d][h] = edge_last_beat[d][h];
          end
        end
        edge_far_up_q[d][h] = host_far_link_up[d][h];

        // headers taken at the ingress port
        if (host_ing_hdr_valid[d][h] && host_ing_hdr_ready[d][h]) begin
          edge_ing_taken[d][h]++;
          if (tlp_class_of(ingress_hdr) == CLASS_NP) begin
            edge_np_taken[d][h]++;
            if (edge_np_first[d][h] < 0) edge_np_first[d][h] = edge_cycle[d];
            edge_np_last[d][h] = edge_cycle[d];
          end
          if (edge_marked(ingress_hdr)) begin
            edge_mark_resets[key] = edge_local_resets[1-d][h];
            edge_mark_tunnel[key] = edge_tunnel_rises[d][h];
          end
        end

        // headers taken at the egress port
        if (host_egr_hdr_valid[d][h] && host_egr_hdr_ready[d][h]) begin
          if (is_cpl(egress_hdr) && cpl_status(egress_hdr) == CplStatusCa) begin
            edge_cpl_aborts[d][h][tag] = edge_cpl_aborts[d][h].exists(tag) ?
                edge_cpl_aborts[d][h][tag] + 1 : 1;
            if (edge_cpl_ca_first[d][h] < 0) edge_cpl_ca_first[d][h] = edge_cycle[d];
            edge_cpl_ca_last[d][h] = edge_cycle[d];
          end else if (is_cpl(egress_hdr) && cpl_status(egress_hdr) == CplStatusSc) begin
            edge_cpl_good[d][h][tag] = edge_cpl_good[d][h].exists(tag) ?
                edge_cpl_good[d][h][tag] + 1 : 1;
          end
          if (edge_marked(egress_hdr)) edge_mark_delivery(d, h, egress_hdr);
        end

        // last beats taken whole, and runs of cycles the port offers something
        if (host_egr_data_valid[d][h] && host_egr_data_ready[d][h] && host_egr_data_last[d][h] &&
            !host_egr_data_discontinue[d][h])
          edge_last_beat[d][h] = edge_cycle[d];
        if (host_egr_hdr_valid[d][h] || host_egr_data_valid[d][h]) begin
          edge_busy_run[d][h]++;
          if (edge_busy_run[d][h] > edge_busy_longest[d][h])
            edge_busy_longest[d][h] = edge_busy_run[d][h];
        end else begin
          edge_busy_run[d][h] = 0;
        end
      end
    end
  end

  // segments on the transmit lanes of each die, fresh data flits only
  int edge_last_seq[NumDies] = '{-1, -1};
  int edge_left[NumDies];
  longint edge_flits[NumDies];
  int edge_seg_host[NumDies];
  int edge_seg_class[NumDies];
  bit edge_seg_end[NumDies];
  bit edge_seg_cont[NumDies];

  bit edge_open[NumDies][NumHosts];
  int edge_segments[NumDies][NumHosts];
  int edge_up_mark[NumDies][NumHosts];
  bit edge_up_seen[NumDies][NumHosts];
  int edge_up_segments[NumDies][NumHosts][$];
  time edge_end_time[NumDies][NumHosts][NumClasses];
  longint edge_tail_pos[NumDies][NumHosts][NumClasses];
  int edge_tails[NumDies][NumHosts][NumClasses];
  int edge_shared_tails[NumDies][NumHosts][NumClasses];
  longint edge_tail_gap_min[NumDies][NumHosts][NumClasses];
  longint edge_tail_gap_last[NumDies][NumHosts][NumClasses];
  bit edge_tail_trace = 0;
  time edge_nullify_time[NumDies][NumHosts];
  bit edge_after_nullify[NumDies][NumHosts];
  int edge_nullify_count[NumDies][NumHosts];
  time edge_nullify_gap[NumDies][NumHosts][$];
  time edge_down_gap[NumDies][NumHosts][$];
  int edge_quiesce_open[NumHosts];
  int edge_drained_open[NumDies][NumHosts];

  initial
    for (int d = 0; d < NumDies; d++)
      for (int h = 0; h < NumHosts; h++)
        for (int c = 0; c < NumClasses; c++) begin
          edge_tail_pos[d][h][c] = -1;
          edge_tail_gap_min[d][h][c] = -1;
          edge_tail_gap_last[d][h][c] = -1;
        end

  // the carried segment ends in this slot
  function automatic void edge_segment_done(input int die, input time when,
                                            input longint position);
    int host = edge_seg_host[die];
    int cls = edge_seg_class[die];
    if (!edge_seg_end[die]) return;
    edge_end_time[die][host][cls] = when;
    edge_open[die][host] = 0;
    if (edge_seg_cont[die]) begin
      edge_tails[die][host][cls]++;
      edge_tail_pos[die][host][cls] = position;
    end
  endfunction

  function automatic void edge_segment_start(input int die, input prefix_t prefix, input time when,
                                             input longint position);
    int host = int'(prefix.host);
    int cls = int'(prefix.tlp_class);
    bit legacy = (32'(prefix) >> 17) == '0;
    int slots = g_die[0].u_mon.segment_slots(32'(prefix));
    if (cls >= NumClasses) return;
    edge_segments[die][host]++;

    // a nullify marker ends the host's open tlp and carries nothing
    if (prefix.cont && prefix.nullify) begin
      edge_open[die][host] = 0;
      edge_end_time[die][host][cls] = when;
      if (cls == CLASS_CPL) begin
        edge_nullify_count[die][host]++;
        edge_nullify_time[die][host] = when;
        edge_after_nullify[die][host] = 1;
      end
      return;
    end

    if (!prefix.cont) begin
      if (cls == CLASS_CPL && edge_after_nullify[die][host]) begin
        edge_nullify_gap[die][host].push_back(when - edge_nullify_time[die][host]);
        edge_after_nullify[die][host] = 0;
      end
      if (edge_tail_pos[die][host][cls] >= 0) begin
        longint beats = position - edge_tail_pos[die][host][cls];
        if (beats == 0) edge_shared_tails[die][host][cls]++;
        if (edge_tail_gap_min[die][host][cls] < 0 || beats < edge_tail_gap_min[die][host][cls])
          edge_tail_gap_min[die][host][cls] = beats;
        edge_tail_gap_last[die][host][cls] = beats;
        edge_tail_pos[die][host][cls] = -1;
      end
      if (!legacy && !prefix.seg_end && prefix.length_dw != '0) edge_open[die][host] = 1;
    end
    edge_seg_host[die] = host;
    edge_seg_class[die] = cls;
    edge_seg_cont[die] = prefix.cont;
    edge_seg_end[die] = legacy || prefix.seg_end;
    edge_left[die] = slots;
    if (slots == 0) edge_segment_done(die, when, position);
  endfunction

  function automatic void edge_ctrl(input int die, input int host, input int kind, input time when);
    case (kind)
      CTRL_HOST_UP: begin
        edge_up_mark[die][host] = edge_segments[die][host];
        edge_up_seen[die][host] = 1;
      end
      CTRL_HOST_DOWN: begin
        if (edge_up_seen[die][host])
          edge_up_segments[die][host].push_back(edge_segments[die][host] - edge_up_mark[die][host]);
        edge_up_seen[die][host] = 0;
        if (edge_end_time[die][host][CLASS_CPL] > 0)
          edge_down_gap[die][host].push_back(when - edge_end_time[die][host][CLASS_CPL]);
      end
      CTRL_QUIESCE: if (edge_open[0][host] || edge_open[1][host]) edge_quiesce_open[host]++;
      CTRL_DRAINED: begin
        if (edge_open[die][host]) begin
          edge_drained_open[die][host]++;
          tb_error($sformatf("die %0d sent DRAINED for host %0d while a TLP of the host was open on its lanes",
                             die, host));
        end
      end
      default: ;
    endcase
  endfunction

  function automatic void edge_decode(input int die, input byte unsigned flit[256]);
    logic [127:0] head = flit_slot(flit, 0);
    int seq = int'(head[11:2]);
    int distance;
    bit pad = 0;
    if (head[1:0] != FLIT_DATA) return;
    distance = (seq - edge_last_seq[die] + 1024) % 1024;
    if (edge_last_seq[die] >= 0 && (distance == 0 || distance >= 512)) return;
    if (edge_last_seq[die] >= 0 && distance > 1) edge_left[die] = 0;
    edge_last_seq[die] = seq;
    edge_flits[die]++;

    // slot times from the flit's last word, one beat per word clock at x16
    for (int s = 1; s < FlitSlots; s++) begin
      logic [127:0] slot = flit_slot(flit, s);
      int beat = s / BeatSlots;
      time when = $time - time'((FlitBeats - 1 - beat) * EdgeBeatPs);
      longint position = edge_flits[die] * FlitBeats + longint'(beat);
      if (s % BeatSlots == 0) pad = 0;
      if (edge_left[die] > 0) begin
        edge_left[die]--;
        if (edge_left[die] == 0) edge_segment_done(die, when, position);
        continue;
      end
      if (pad) continue;
      if (slot[31:0] == '0) begin
        pad = 1;
        continue;
      end
      if (edge_tail_trace && die == 0 && slot[1:0] == PFX_TLP)
        $display("%0t die A segment at beat %0d slot %0d: %p", when, position, s % BeatSlots,
                 prefix_t'(slot[31:0]));
      case (slot[1:0])
        PFX_TLP: edge_segment_start(die, prefix_t'(slot[31:0]), when, position);
        PFX_CTRL: edge_ctrl(die, int'(slot[3:2]), int'(slot[35:32]), when);
        default: ;
      endcase
    end
  endfunction

  task automatic edge_decode_lanes(input int die);
    byte unsigned flit[256];
    forever begin
      if (die == 0) begin
        @(g_die[0].u_mon.flit_good);
        flit = g_die[0].u_mon.good_flit;
      end else begin
        @(g_die[1].u_mon.flit_good);
        flit = g_die[1].u_mon.good_flit;
      end
      edge_decode(die, flit);
    end
  endtask

  task automatic edge_reg_count(input int die, input int host, input logic [ApbAddrW-1:0] offset,
                                output int count);
    logic [ApbDataW-1:0] value;
    reg_read(die, host_reg(host, offset), value);
    count = int'(value[15:0]);
  endtask

  // every ingress credit of a host back at its advertised value
  task automatic edge_credits_home(input int die, input int host);
    lbn_tb_host_ctl ctl = get_host(die, host);
    int hdr_init;
    cut_credits_home(die, host);
    hdr_init = int'(host_ing_cred_hdr_init[die][host][CLASS_NP]);
    if (hdr_init != 0 && ctl.ing_cred_hdr[CLASS_NP] != hdr_init)
      tb_error($sformatf("die %0d host %0d: NP ingress header credits %0d when idle, %0d advertised",
                         die, host, ctl.ing_cred_hdr[CLASS_NP], hdr_init));
  endtask

  // writes whose address carries the sender and a sequence number
  function automatic void edge_queue_marked(input int die, input int host, input int count);
    lbn_tb_host_ctl ctl = get_host(die, host);
    repeat (count) begin
      lbn_tb_tlp tlp = make_request(ctl, GEN_MWR64, 4 * int'(urand_range(1, 32)));
      tlp.hdr = set_addr(tlp.hdr, 64'(edge_mark_addr(die, host, edge_mark_seq[die][host])));
      edge_mark_seq[die][host]++;
      ctl.send_queue.push_back(tlp);
    end
  endfunction

  // completions streaming back while the completer's host goes through hot reset
  task automatic test_cpl_at_far_loss();
    int host = 1;
    int resets = 16;
    int reads = 100;
    int near = 0;
    int stranded = 0;
    lbn_tb_host_ctl requester = get_host(0, host);
    lbn_tb_host_ctl completer = get_host(1, host);
    completer.cpl_delay = 1;
    completer.cpl_split_bytes = 64;
    bring_up();
    sb.loss_allowed[0][host] = 1;
    sb.loss_allowed[1][host] = 1;

    for (int i = 0; i < resets; i++) begin
      int cycles;
      int found = 0;
      int downs = edge_down_gap[1][host].size();
      int aborts = sb.ca_count[0][host];
      bit closed = 0;
      time gap = 0;
      time fall;
      for (int r = 0; r < reads; r++)
        requester.send_queue.push_back(cut_read(0, host, 64 * int'(urand_range(1, 4))));
      while (requester.send_queue.size() > 0) wait_core(0);
      wait_core(1, EdgeFarLossLead + 3 * i);
      #(97 * (i % 5));
      hot_reset_pulse(1, host);
      wait_tunnel(host, cycles);
      wait_core(0, 2000);

      // every read was taken before the fall and must have ended by now
      fall = edge_far_fall_time[0][host];
      foreach (sb.np_by_tag[0][host][tag])
        if (sb.np_by_tag[0][host][tag].req.ingress_time < fall) found++;
      stranded += found;
      if (edge_down_gap[1][host].size() > downs) begin
        gap = edge_down_gap[1][host][$];
        closed = gap <= EdgeNearPs;
      end
      if (closed) near++;
      $display("reset %0d: HOST_DOWN %0d ps after the last completion ended on die B's lanes, last read taken %0d cycles and last completion beat taken %0d cycles before host_far_link_up fell, %0d completer aborts, %0d reads left without a completion",
               i, gap, edge_far_fall[0][host] - edge_np_last[0][host],
               edge_far_fall[0][host] - edge_beat_before_fall[0][host],
               sb.ca_count[0][host] - aborts, found);
      if (found > 0)
        tb_error($sformatf("reset %0d: die A host %0d has %0d reads without a completion", i, host,
                           found));
      if (edge_far_fall[0][host] - edge_np_last[0][host] <= 8)
        tb_error($sformatf("reset %0d: a read was taken %0d cycles before the far host loss", i,
                           edge_far_fall[0][host] - edge_np_last[0][host]));
    end
    $display("%0d hot resets of die B host %0d, %0d with HOST_DOWN within %0d ps of the end of a completion, %0d reads left without a completion",
             resets, host, near, EdgeNearPs, stranded);
    if (near == 0) tb_error("no HOST_DOWN followed the end of a completion closely");
    drain(30_000);

    sb.allow_loss(0);
    sb.far_up(0, host);
    sb.far_up(1, host);
    plan_traffic(0, host, 100, PLAN_READS, 64);
    drain(50_000);
  endtask

  // a cut completion followed at once by another completion for the same host
  task automatic test_cpl_behind_nullify();
    int host = 3;
    int rounds = 8;
    gen_kind_e kinds[8] = '{GEN_MRD32, GEN_MRD32, GEN_CFGWR0, GEN_MRD32, GEN_IOWR, GEN_MRD32,
                            GEN_CFGRD0, GEN_MRD32};
    int sizes[8] = '{4, 64, 4, 256, 4, 32, 4, 512};
    int cut_after[8] = '{1, 2, 3, 5, 1, 4, 2, 6};
    int pause_after[8] = '{1, 1, 2, 2, 1, 3, 1, 2};
    int near = 0;
    int late;
    int stray;
    int timeouts;
    lbn_tb_host_ctl requester = get_host(0, host);
    lbn_tb_host_ctl completer = get_host(1, host);
    completer.cpl_delay = 1;
    completer.cpl_split_bytes = 512;
    bring_up();

    for (int i = 0; i < rounds; i++) begin
      lbn_tb_tlp cut;
      lbn_tb_tlp follower;
      int aborts = sb.nullify_aborts[0][host];
      int markers = edge_nullify_count[1][host];
      int gaps = edge_nullify_gap[1][host].size();
      int cut_tag;
      int follow_tag;
      int cut_ca;
      int follow_ca;
      int follow_good;
      bit closed = 0;
      time gap = 0;
      edge_cpl_good[0][host].delete();
      edge_cpl_aborts[0][host].delete();
      completer.cpl_abandon_count = 1;
      completer.cpl_abandon_skip = 0;
      completer.cpl_abandon_beat = cut_after[i];
      completer.cpl_pause_count = 1;
      completer.cpl_pause_beat = pause_after[i];
      completer.cpl_pause_cycles = 40 + 37 * i;
      cut = cut_read(0, host, 256);
      if (kinds[i] == GEN_MRD32) follower = cut_read(0, host, sizes[i]);
      else follower = make_request(requester, kinds[i], sizes[i]);
      requester.send_queue.push_back(cut);
      requester.send_queue.push_back(follower);
      drain(50_000);

      cut_tag = int'(req_tag(cut.hdr));
      follow_tag = int'(req_tag(follower.hdr));
      cut_ca = edge_cpl_aborts[0][host].exists(cut_tag) ? edge_cpl_aborts[0][host][cut_tag] : 0;
      follow_ca = edge_cpl_aborts[0][host].exists(follow_tag) ?
          edge_cpl_aborts[0][host][follow_tag] : 0;
      follow_good = edge_cpl_good[0][host].exists(follow_tag) ?
          edge_cpl_good[0][host][follow_tag] : 0;
      if (edge_nullify_gap[1][host].size() > gaps) begin
        gap = edge_nullify_gap[1][host][$];
        closed = gap <= EdgeFollowPs;
      end
      if (closed) near++;
      $display("round %0d: completion cut after %0d beats, %s behind it, next completion %0d ps after the nullify marker, %0d aborts for the cut read, %0d completions and %0d aborts for the next",
               i, cut_after[i] + 1, kinds[i].name(), gap, cut_ca, follow_good, follow_ca);
      if (edge_nullify_count[1][host] == markers)
        tb_error($sformatf("round %0d: no nullify marker for host %0d on die B's lanes", i, host));
      if (cut_ca != 1 || sb.nullify_aborts[0][host] != aborts + 1)
        tb_error($sformatf("round %0d: the cut read got %0d completer aborts at the port", i, cut_ca));
      if (follow_ca != 0 || follow_good == 0)
        tb_error($sformatf("round %0d: the %s behind the cut completion got %0d completions and %0d completer aborts",
                           i, kinds[i].name(), follow_good, follow_ca));
    end
    completer.cpl_abandon_count = 0;
    completer.cpl_pause_count = 0;

    edge_reg_count(0, host, EdgeLateCplCount, late);
    edge_reg_count(0, host, RegStrayCplCount, stray);
    edge_reg_count(0, host, RegTimeoutCount, timeouts);
    $display("%0d rounds, %0d with the next completion within %0d ps of the nullify marker, LATE_CPL_COUNT %0d, STRAY_CPL_COUNT %0d, TIMEOUT_COUNT %0d",
             rounds, near, EdgeFollowPs, late, stray, timeouts);
    if (near == 0) tb_error("no completion followed a nullify marker closely");
    if (late != 0 || stray != 0 || timeouts != 0)
      tb_error($sformatf("LATE_CPL_COUNT %0d, STRAY_CPL_COUNT %0d, TIMEOUT_COUNT %0d, expected 0",
                         late, stray, timeouts));
    edge_credits_home(1, host);
  endtask

  // The 512-byte writes of the other hosts and die A host 2's write pause after one beat and
  // resume in one cycle, host 2 up to five cycles later. Their rest arrives faster than the
  // packer takes it, so host 2's rest collects in its store and leaves as one long tail, with
  // host 2's next write complete behind it and no other host left with data to send.
  task automatic edge_sync_tails(input int host, input int step);
    lbn_tb_host_ctl writer = get_host(0, host);
    longint resume = writer.cycle + EdgeSyncLead;
    for (int h = 0; h < NumHosts; h++) begin
      lbn_tb_host_ctl ctl = get_host(0, h);
      lbn_tb_tlp tlp;
      if (h == 0 && step % 3 == 2) continue;
      tlp = make_request(ctl, GEN_MWR32, (h == host) ? 320 + 32 * (step % 6) : 512);
      tlp.pause_beat = 1;
      tlp.resume_cycle = resume + ((h == host) ? longint'(step % 6) : 0);
      ctl.send_queue.push_back(tlp);
    end
    writer.send_queue.push_back(make_request(writer, GEN_MWR32, 16 * (1 + step % 2)));
    drain(20_000);
  endtask

  // Die A hosts 0 and 1 take every segment start until their writes are sent, so host 2's rest
  // collects in its ring and leaves as one tail with its 16-byte write complete behind it. The
  // pauses are held until every port has paused, then released for the same cycle.
  task automatic edge_free_tail(input int host, input int bytes, input int delay,
                                output longint gap, output longint resume);
    lbn_tb_tlp paused[NumHosts];
    int counts[NumHosts];
    int cycles = 0;
    bit started = 0;
    lbn_tb_host_ctl writer = get_host(0, host);
    for (int h = 0; h <= host; h++) begin
      lbn_tb_host_ctl ctl = get_host(0, h);
      paused[h] = make_request(ctl, GEN_MWR32, (h == host) ? bytes : 512);
      paused[h].pause_beat = 1;
      paused[h].resume_cycle = EdgeHeld;
      counts[h] = ctl.ing_paused;
      ctl.send_queue.push_back(paused[h]);
    end
    writer.send_queue.push_back(make_request(writer, GEN_MWR32, 16));
    edge_tail_gap_last[0][host][CLASS_P] = -1;

    while (!started && cycles < CutOpenWait) begin
      wait_core(0);
      cycles++;
      started = 1;
      for (int h = 0; h <= host; h++) if (get_host(0, h).ing_paused == counts[h]) started = 0;
    end
    if (!started) tb_error($sformatf("die A hosts 0 to %0d not all paused after %0d cycles", host,
                                     cycles));

    // the latest pause start sets the resume, so that every pause is at least the delay
    resume = writer.cycle + 1;
    for (int h = 0; h <= host; h++)
      if (get_host(0, h).ing_pause_from + longint'(delay) > resume)
        resume = get_host(0, h).ing_pause_from + longint'(delay);
    for (int h = 0; h <= host; h++) paused[h].resume_cycle = resume;
    drain(20_000);

    for (int h = 0; h <= host; h++)
      if (get_host(0, h).ing_resumed_at != resume)
        tb_error($sformatf("die A host %0d resumed in cycle %0d, expected %0d", h,
                           get_host(0, h).ing_resumed_at, resume));
    gap = edge_tail_gap_last[0][host][CLASS_P];
  endtask

  // tails of paused writes sharing a beat with the next write, across quiesce re-initializations
  task automatic test_reinit_tail_beat();
    int host = 2;
    int rounds = 6;
    int batch = 16;
    int shared_quiesce = 0;
    int shared_after = 0;
    int shared_sync = 0;
    int shared_free = 0;
    int free_steps = 0;
    int free_gaps[int];
    lbn_tb_host_ctl writer = get_host(0, host);
    edge_tail_trace = $test$plusargs("tail_trace");
    bring_up();

    for (int r = 0; r < rounds; r++) begin
      int cycles = 0;
      int shared_start;
      int open_start = edge_quiesce_open[host];

      // every other quiesce also changes die B's egress partition, which applies at its reinit
      if (r % 2 == 1) begin
        reg_write(1, host_reg(host, ReconfigEgrRingP), (r % 4 == 1) ? CornerEgrPSmall :
                                                                       CornerEgrPDefault);
        reg_write(1, RegCommit, 1);
        wait_core(1, 100);
      end

      // the quiesce starts while a write is open on the link
      writer.send_queue.push_back(cut_request(0, host, GEN_MWR32, 512, 2, EdgeQuiescePause));
      writer.send_queue.push_back(make_request(writer, GEN_MWR32, 64));
      writer.send_queue.push_back(cut_request(0, host, GEN_MWR32, 256, 1, 40));
      writer.send_queue.push_back(make_request(writer, GEN_MWR32, 16));
      while (!edge_open[0][host] && cycles < CutOpenWait) begin
        wait_core(0);
        cycles++;
      end
      shared_start = edge_shared_tails[0][host][CLASS_P];
      quiesce_host(host, r % 2 == 0, r % 2 == 1, cycles);
      shared_quiesce += edge_shared_tails[0][host][CLASS_P] - shared_start;

      // paused writes with short ones behind them, right after the re-initialization; in odd
      // rounds hosts 1 and 3 pause theirs at the same time, so the continuations of three hosts
      // compete for the packer, collect data while they wait and end in long tails
      shared_start = edge_shared_tails[0][host][CLASS_P];
      for (int i = 0; i < batch; i++) begin
        for (int h = 1; h < NumHosts; h++) begin
          lbn_tb_host_ctl ctl = get_host(0, h);
          if (h != host && r % 2 == 0) continue;
          ctl.send_queue.push_back(
              cut_request(0, h, GEN_MWR32, 128 * int'(urand_range(2, 4)),
                          int'(urand_range(1, 2)), int'(urand_range(8, 40))));
          repeat (2) ctl.send_queue.push_back(make_request(ctl, GEN_MWR32,
                                                           16 * int'(urand_range(1, 6))));
        end
      end
      drain(100_000);

      // lined-up pauses of hosts 0 to 2 only, host 2's write 448 to 496 bytes
      for (int step = 0; step < EdgeFreeSteps; step++) begin
        int bytes = 448 + 16 * (step % 4);
        int delay = EdgeSyncLead + 4 * (step / 4) + r;
        int sync_start = edge_shared_tails[0][host][CLASS_P];
        longint gap;
        longint resume;
        edge_free_tail(host, bytes, delay, gap, resume);
        shared_free += edge_shared_tails[0][host][CLASS_P] - sync_start;
        free_steps++;
        free_gaps[int'(gap)] = free_gaps.exists(int'(gap)) ? free_gaps[int'(gap)] + 1 : 1;
        $display("quiesce %0d free step %0d: host %0d write of %0d bytes, ports resumed in cycle %0d, %0d cycles after the last pause started, next write %0d beats after the tail",
                 r, step, host, bytes, resume, delay, gap);
      end

      // pauses of four ports lined up, still before the next quiesce
      begin
        int sync_start = edge_shared_tails[0][host][CLASS_P];
        for (int step = 0; step < EdgeSyncSteps; step++) edge_sync_tails(host, step + r);
        shared_sync += edge_shared_tails[0][host][CLASS_P] - sync_start;
      end
      shared_after += edge_shared_tails[0][host][CLASS_P] - shared_start;
      $display("quiesce %0d: %0d started with a write open on the lanes, %0d tails shared a beat with a new write after the re-initialization, %0d tails in all, next write at least %0d beats after a tail",
               r, edge_quiesce_open[host] - open_start,
               edge_shared_tails[0][host][CLASS_P] - shared_start, edge_tails[0][host][CLASS_P],
               edge_tail_gap_min[0][host][CLASS_P]);
    end
    $display("die A host %0d: %0d quiesces, %0d started with a write open, %0d tails sharing a beat during quiesces and %0d after re-initializations (%0d of them behind lined-up pauses), %0d tails in all, next write of the ring at least %0d beats after a tail, %0d DRAINED with a write open",
             host, rounds, edge_quiesce_open[host], shared_quiesce, shared_after, shared_sync,
             edge_tails[0][host][CLASS_P], edge_tail_gap_min[0][host][CLASS_P],
             edge_drained_open[0][host]);
    foreach (free_gaps[g])
      $display("steps of hosts 0 to 2: next write %0d beats after the tail in %0d of %0d steps", g,
               free_gaps[g], free_steps);
    $display("steps of hosts 0 to 2: %0d tails sharing a beat with the next write", shared_free);
    if (edge_quiesce_open[host] == 0) tb_error("no quiesce started while a write was open on the link");
    if (shared_after == 0)
      tb_error("no tail shared a beat with a new write after a re-initialization");
    if (writer.ing_paused == 0) tb_error("no write paused in the middle of its data");
  endtask

  // writes of each die into the other's stopped port, at most what both rings hold
  task automatic edge_ring_fill(input int host, output int taken_a, output int taken_b);
    lbn_tb_tlp writes[NumDies][$];
    int start[NumDies];
    int last[NumDies] = '{-1, -1};
    int settled = 0;
    int cycles = 0;
    for (int d = 0; d < NumDies; d++) begin
      lbn_tb_host_ctl writer = get_host(d, host);
      get_host(1 - d, host).egr_ready_percent = 0;
      repeat (150) writes[d].push_back(make_request(writer, GEN_MWR32, 64));
      start[d] = writer.ing_tlps;
      for (int i = 0; i < writes[d].size(); i++) writer.send_queue.push_back(writes[d][i]);
    end
    while (settled < EdgeSettleCycles && cycles < 50_000) begin
      wait_core(0, 100);
      cycles += 100;
      if (get_host(0, host).ing_tlps == last[0] && get_host(1, host).ing_tlps == last[1])
        settled += 100;
      else settled = 0;
      last[0] = get_host(0, host).ing_tlps;
      last[1] = get_host(1, host).ing_tlps;
    end
    for (int d = 0; d < NumDies; d++) begin
      int taken = get_host(d, host).ing_tlps - start[d];
      int offered = host_egr_hdr_valid[1-d][host] ? 1 : 0;
      int far_fit = cut_fit(writes[d], 0, CutEgrRingPHdr, CutEgrRingPSlots);
      int near_fit = cut_fit(writes[d], far_fit, CutIngRingPHdr, CutIngRingPSlots);
      $display("die %0d host %0d: %0d writes taken with the far port stopped, %0d fit the far ring and %0d the ingress ring",
               d, host, taken, far_fit, near_fit);
      if (taken > far_fit + near_fit + offered)
        tb_error($sformatf("die %0d host %0d: %0d writes taken with the far port stopped, the rings hold %0d",
                           d, host, taken, far_fit + near_fit));
      if (d == 0) taken_a = taken;
      else taken_b = taken;
    end
    for (int d = 0; d < NumDies; d++) get_host(d, host).egr_ready_percent = 100;
    drain(100_000);
  endtask

  // reads from die A with die B's completions held, the capacity rule of the ring
  task automatic edge_cpl_space(input int host, output int seen);
    lbn_tb_host_ctl requester = get_host(0, host);
    lbn_tb_host_ctl completer = get_host(1, host);
    int sent_start = sb.np_count[0][host];
    int seen_start = sb.received_class[1][host][CLASS_NP];
    int last = -1;
    int settled = 0;
    int cycles = 0;
    int queued;
    int np_held;
    int cpl_count;
    int cpl_slots;
    int hdr_free;
    int slots_free;
    completer.hold_completions = 1;
    repeat (300) requester.send_queue.push_back(cut_read(0, host, 64));
    while (settled < 5000 && cycles < 60_000) begin
      wait_core(0, 100);
      cycles += 100;
      seen = sb.received_class[1][host][CLASS_NP] - seen_start;
      settled = (seen == last) ? settled + 100 : 0;
      last = seen;
    end
    queued = sb.np_count[0][host] - sent_start - seen;
    np_held = queued + requester.ing_cred_hdr[CLASS_NP];
    sb.ref_model.read_cpl_need(16, 0, cpl_count, cpl_slots);
    hdr_free = CutEgrRingCplHdr - np_held - cpl_count * seen;
    slots_free = CutEgrRingCplSlots - cpl_slots * seen;
    $display("die A host %0d: %0d reads of 64 bytes sent with their completions held, %0d queued, %0d completion headers and %0d slots left free",
             host, seen, queued, hdr_free, slots_free);
    if (hdr_free < 0 || slots_free < 0 || seen + np_held > TrkEntries)
      tb_error($sformatf("%0d reads sent and %0d held overbook the completion ring or tracker", seen,
                         np_held));
    if (queued > 0 && hdr_free >= cpl_count - 1 + 2 && slots_free >= cpl_slots)
      tb_error($sformatf("%0d reads queued while the next one fits (%0d headers free)", queued,
                         hdr_free));
    completer.hold_completions = 0;
    drain(100_000);
  endtask

  // die A's host goes down again a few cycles after its tunnel came up
  task automatic test_host_up_bounce();
    int host = 0;
    int resets = 12;
    int held = 0;
    int sent_between = 0;
    int cycles;
    int base_a;
    int base_b;
    int base_reads;
    int fill_a;
    int fill_b;
    int reads;
    lbn_tb_host_ctl local_host = get_host(0, host);
    bring_up();

    // ring fill and completion space before any reset, to compare with after
    edge_ring_fill(host, base_a, base_b);
    edge_cpl_space(host, base_reads);
    sb.loss_allowed[0][host] = 1;
    sb.loss_allowed[1][host] = 1;
    local_host.hot_reset = 1;
    local_host.link_up = 0;

    for (int i = 0; i < resets; i++) begin
      int offset = i % 4;
      int taken;
      int segments = -1;
      int ups = edge_up_segments[0][host].size();
      cycles = 0;
      edge_queue_marked(0, host, 8);
      edge_queue_marked(1, host, 8);
      plan_traffic(0, host, 2, PLAN_READS, 64);
      plan_traffic(1, host, 2, PLAN_READS, 64);
      wait_core(0, ReconfigHotResetCycles);
      local_host.hot_reset = 0;
      local_host.link_up = 1;
      while (!host_far_link_up[0][host] && cycles < ReconfigRejoinLimit) begin
        wait_core(0);
        cycles++;
      end
      if (!host_far_link_up[0][host]) begin
        tb_error($sformatf("reset %0d: die A host %0d tunnel not up after %0d cycles", i, host,
                           cycles));
        break;
      end
      wait_core(0, offset);
      #(311 * (i / 4));
      local_host.hot_reset = 1;
      local_host.link_up = 0;
      wait_core(0, 3);
      taken = edge_taken_at_reset[0][host] - edge_taken_at_rise[0][host];
      held += taken;
      wait_core(0, 200);
      if (edge_up_segments[0][host].size() > ups) segments = edge_up_segments[0][host][$];
      if (segments > 0) sent_between += segments;
      $display("reset %0d: hot reset %0d cycles after host_far_link_up rose on die A, %0d TLPs taken in between, %0d segments between HOST_UP and HOST_DOWN on die A's lanes, die B took %0d while its tunnel was up",
               i, edge_hot_reset_rise[0][host] - edge_far_rise[0][host], taken, segments,
               edge_taken_at_fall[1][host] - edge_taken_at_rise[1][host]);
    end
    wait_core(0, ReconfigHotResetCycles);
    local_host.hot_reset = 0;
    local_host.link_up = 1;
    wait_tunnel(host, cycles);
    drain(30_000);

    // a request left without a completion fails the test here, and is then taken off the
    // scoreboard so that the credit checks below still run
    for (int d = 0; d < NumDies; d++) begin
      int tags[$];
      foreach (sb.np_by_tag[d][host][tag]) tags.push_back(tag);
      foreach (tags[i]) begin
        get_host(d, host).free_tag(tags[i]);
        sb.np_by_tag[d][host].delete(tags[i]);
      end
      if (tags.size() > 0)
        tb_error($sformatf("die %0d host %0d: %0d requests taken around the resets never got a completion",
                           d, host, tags.size()));
    end
    $display("die A host %0d: %0d TLPs taken between the tunnel coming up and the next hot reset, %0d segments sent between HOST_UP and HOST_DOWN, marked writes delivered %0d at die A and %0d at die B",
             host, held, sent_between, edge_mark_delivered[0][host], edge_mark_delivered[1][host]);
    if (held == 0) tb_error("no TLP was taken between the tunnel coming up and the hot reset");

    // both directions strictly, then the credits
    sb.allow_loss(0);
    sb.far_up(0, host);
    sb.far_up(1, host);
    edge_queue_marked(0, host, 60);
    edge_queue_marked(1, host, 60);
    plan_traffic(0, host, 60, PLAN_RANDOM);
    plan_traffic(1, host, 60, PLAN_RANDOM);
    drain(100_000);
    edge_credits_home(0, host);
    edge_credits_home(1, host);
    edge_ring_fill(host, fill_a, fill_b);
    edge_cpl_space(host, reads);
    $display("host %0d: writes held with the far port stopped %0d and %0d before the resets, %0d and %0d after, reads sent with completions held %0d before and %0d after",
             host, base_a, base_b, fill_a, fill_b, base_reads, reads);
    if (fill_a != base_a || fill_b != base_b || reads != base_reads)
      tb_error("the rings of the reset host hold less or more after the hot resets than before");
  endtask

  // every tracker entry of every host times out in a burst to a silent far host
  task automatic test_cpl_deadline_full();
    int units = 11;
    int stagger = 600;
    int peak[NumHosts] = '{default: 0};
    int in_time;
    int busy;
    int cycles = 0;
    bring_up();

    // Die A's ingress NP ring and die B's egress NP ring are enlarged, so a host's reads are
    // taken as fast as its port runs instead of as fast as NP link credits come back. Die A's
    // Cpl ring grows so that later NP credits reach every tracker entry. The partitions apply
    // at a host-down exchange and, for the ingress, at the rising link-up.
    for (int h = 0; h < NumHosts; h++) begin
      reg_write(0, host_reg(h, EdgeIngRingP), (256 << 16) | EdgeIngPHdr);
      reg_write(0, host_reg(h, EdgeIngRingNp), (64 << 16) | 96);
      reg_write(0, host_reg(h, EdgeIngRingCpl), (192 << 16) | 16);
      reg_write(1, host_reg(h, EdgeEgrRingNp), (64 << 16) | 256);
      reg_write(1, host_reg(h, EdgeEgrRingCpl), (704 << 16) | 320);
      reg_write(0, host_reg(h, ReconfigEgrRingP),
                (256 << 16) | (EgrHdrDepth - 32 - cpl_ring_tracker_hdr(0)));
      reg_write(0, host_reg(h, EdgeEgrRingCpl), (704 << 16) | cpl_ring_tracker_hdr(0));
      reg_write(0, host_reg(h, RegCplTimeout), units);
    end
    reg_write(0, EdgeExpiredLimit, 1023);
    reg_write(0, RegCommit, 1);
    reg_write(1, RegCommit, 1);
    wait_core(0, 300);
    sb.allow_loss(1);
    for (int h = 0; h < NumHosts; h++) begin
      get_host(0, h).hot_reset = 1;
      get_host(0, h).link_up = 0;
    end
    wait_core(0, 2 * ReconfigHotResetCycles);
    for (int h = 0; h < NumHosts; h++) begin
      get_host(0, h).hot_reset = 0;
      get_host(0, h).link_up = 1;
    end
    cut_wait_tunnels(cycles);
    wait_core(0, 100);
    sb.allow_loss(0);
    for (int d = 0; d < NumDies; d++) for (int h = 0; h < NumHosts; h++) sb.far_up(d, h);
    for (int h = 0; h < NumHosts; h++)
      if (int'(host_ing_cred_hdr_init[0][h][CLASS_P]) != EdgeIngPHdr)
        tb_error($sformatf("host %0d: P header credits %0d advertised after the new partition, expected %0d",
                           h, host_ing_cred_hdr_init[0][h][CLASS_P], EdgeIngPHdr));

    // completed warm-up reads move each host's next free entry
    for (int h = 0; h < NumHosts; h++) begin
      get_host(1, h).cpl_delay = 1;
      if (h > 0) plan_traffic(0, h, 128 * h, PLAN_READS, 4);
    end
    drain(100_000);
    for (int h = 0; h < NumHosts; h++) begin
      get_host(1, h).silent = 1;
      sb.far_silent[0][h] = 1;
      edge_np_first[0][h] = -1;
      edge_np_taken[0][h] = 0;
      edge_busy_longest[0][h] = 0;
    end
    sb.ca_min = time'(sb.ref_model.timeout_min_cycles(units, 0)) * CorePeriodPs;
    sb.ca_window = 0;
    in_time = sb.answered_in_time;
    busy = sb.deadline_port_busy;

    // one host after the other, each as fast as the link takes single-slot reads
    fork
      for (int h = 0; h < NumHosts; h++) begin
        plan_traffic(0, h, TrkEntries, PLAN_READS, 4);
        wait_core(0, stagger);
      end
      while (cycles < 30_000) begin
        wait_core(0, 8);
        cycles += 8;
        for (int h = 0; h < NumHosts; h++)
          if (sb.np_by_tag[0][h].num() > peak[h]) peak[h] = sb.np_by_tag[0][h].num();
        if (hosts_idle() && sb.pending() == 0) break;
      end
    join
    drain(60_000);

    for (int h = 0; h < NumHosts; h++) begin
      int timeouts;
      edge_reg_count(0, h, RegTimeoutCount, timeouts);
      $display("host %0d: %0d reads taken over %0d cycles, %0d outstanding at most, completer aborts offered over %0d cycles, longest busy run at the port %0d cycles, TIMEOUT_COUNT %0d",
               h, edge_np_taken[0][h], edge_np_last[0][h] - edge_np_first[0][h] + 1, peak[h],
               edge_cpl_ca_last[0][h] - edge_cpl_ca_first[0][h] + 1, edge_busy_longest[0][h],
               timeouts);
      if (peak[h] != TrkEntries)
        tb_error($sformatf("host %0d: %0d requests outstanding at most, the tracker holds %0d", h,
                           peak[h], TrkEntries));
      if (edge_np_last[0][h] - edge_np_first[0][h] > 2 * ScanPeriodCycles + ScanPeriodCycles / 8)
        tb_error($sformatf("host %0d: the reads took %0d cycles to enter, the entries do not expire together",
                           h, edge_np_last[0][h] - edge_np_first[0][h] + 1));
      if (timeouts != TrkEntries || sb.timeout_aborts[0][h] != TrkEntries)
        tb_error($sformatf("host %0d: TIMEOUT_COUNT %0d and %0d completer aborts, expected %0d", h,
                           timeouts, sb.timeout_aborts[0][h], TrkEntries));
    end
    $display("%0d completer aborts offered by their deadline, %0d held by a busy port, %0d late",
             sb.answered_in_time - in_time, sb.deadline_port_busy - busy, sb.deadline_misses);
  endtask

  // 64-byte writes of die A into die B's stopped port, exactly what die B's egress ring and die A's
  // ingress ring of the given size hold
  task automatic edge_fill_exact(input int host, input int ring_hdr, input int ring_slots,
                                 input string phase);
    lbn_tb_host_ctl writer = get_host(0, host);
    lbn_tb_tlp writes[$];
    int start = writer.ing_tlps;
    int last = -1;
    int settled = 0;
    int cycles = 0;
    int taken;
    int offered;
    int far_fit;
    int near_fit;
    get_host(1, host).egr_ready_percent = 0;
    repeat (150) writes.push_back(make_request(writer, GEN_MWR32, 64));
    foreach (writes[i]) writer.send_queue.push_back(writes[i]);
    while (settled < EdgeSettleCycles && cycles < 50_000) begin
      wait_core(0, 100);
      cycles += 100;
      settled = (writer.ing_tlps == last) ? settled + 100 : 0;
      last = writer.ing_tlps;
    end
    taken = writer.ing_tlps - start;
    offered = host_egr_hdr_valid[1][host] ? 1 : 0;
    far_fit = cut_fit(writes, 0, CutEgrRingPHdr, CutEgrRingPSlots);
    near_fit = cut_fit(writes, far_fit, ring_hdr, ring_slots);
    $display("%s: die A host %0d took %0d writes with die B's port stopped, %0d fit die B's egress ring, %0d the ingress ring of %0d headers and %0d slots, %0d offered at die B",
             phase, host, taken, far_fit, near_fit, ring_hdr, ring_slots, offered);
    if (taken != far_fit + near_fit + offered)
      tb_error($sformatf("%s: die A host %0d took %0d writes with the far port stopped, the rings hold %0d",
                         phase, host, taken, far_fit + near_fit + offered));
    get_host(1, host).egr_ready_percent = 100;
    drain(100_000);
  endtask

  // die A's controller stays down until die B's DOWN_ACK has re-initialized the host, so the
  // committed partition is active before the link comes back
  task automatic edge_down_past_ack(input int host);
    lbn_tb_host_ctl ctl = get_host(0, host);
    int acks = ctrl_sent[1][host][CTRL_DOWN_ACK];
    int cycles = 0;
    ctl.hot_reset = 1;
    ctl.link_up = 0;
    wait_core(0, ReconfigHotResetCycles);
    while (ctrl_sent[1][host][CTRL_DOWN_ACK] == acks && cycles < ReconfigRejoinLimit) begin
      wait_core(0, 10);
      cycles += 10;
    end
    if (ctrl_sent[1][host][CTRL_DOWN_ACK] == acks)
      tb_error($sformatf("die B sent no DOWN_ACK for host %0d during die A's link-down", host));
    wait_core(0, 200);
    ctl.hot_reset = 0;
    ctl.link_up = 1;
  endtask

  // A write of die A host 2 is paused in the middle of its data, so the packer holds it popped
  // and unreleased, when the controller's link goes down with a new ingress partition due. In
  // the first round a quiesce has made the partition active, so the ingress takes it as the
  // link falls. In the second it is only committed and comes with the host-down exchange.
  task automatic test_partition_popped_down();
    int host = 2;
    int ring_hdr[2] = '{40, 24};
    int ring_slots[2] = '{128, 160};
    logic [ApbDataW-1:0] cpl_ring[2] = '{(128 << 16) | 32, EdgeIngRingCplReset};
    int open_at_down = 0;
    int cycles;
    lbn_tb_host_ctl sender = get_host(0, host);
    bring_up();
    edge_fill_exact(host, CutIngRingPHdr, CutIngRingPSlots, "reset partition");
    edge_credits_home(0, host);

    for (int r = 0; r < 2; r++) begin
      int old_hdr = int'(host_ing_cred_hdr_init[0][host][CLASS_P]);
      reg_write(0, host_reg(host, EdgeIngRingP), (ring_slots[r] << 16) | ring_hdr[r]);
      reg_write(0, host_reg(host, EdgeIngRingCpl), cpl_ring[r]);
      reg_write(0, RegCommit, 1);
      wait_core(0, 200);
      if (r == 0) begin
        quiesce_host(host, 1, 0, cycles);
        if (int'(host_ing_cred_hdr_init[0][host][CLASS_P]) != old_hdr)
          tb_error("die A host 2 P credit init changed at a quiesce with the link up");
      end

      // the write is open on die A's lanes when the link falls
      sb.loss_allowed[0][host] = 1;
      sb.loss_allowed[1][host] = 1;
      sender.send_queue.push_back(cut_request(0, host, GEN_MWR32, 512, 2, CutPauseLong));
      cycles = 0;
      while (!edge_open[0][host] && cycles < CutOpenWait) begin
        wait_core(0);
        cycles++;
      end
      wait_core(0, 100);
      if (edge_open[0][host]) open_at_down++;
      else tb_error($sformatf("round %0d: the paused write was not open on die A's lanes", r));
      edge_down_past_ack(host);
      wait_tunnel(host, cycles);
      wait_core(0, 4);
      if (int'(host_ing_cred_hdr_init[0][host][CLASS_P]) != ring_hdr[r] ||
          int'(host_ing_cred_data_init[0][host][CLASS_P]) != ring_slots[r])
        tb_error($sformatf("round %0d: die A host 2 advertises P credits %0d/%0d after link-up, partition is %0d/%0d",
                           r, host_ing_cred_hdr_init[0][host][CLASS_P],
                           host_ing_cred_data_init[0][host][CLASS_P], ring_hdr[r], ring_slots[r]));
      drain(100_000);
      sb.allow_loss(0);
      sb.far_up(0, host);
      sb.far_up(1, host);

      // credits given at link-up come back whole, and the store holds exactly the new ring
      edge_credits_home(0, host);
      edge_fill_exact(host, ring_hdr[r], ring_slots[r], $sformatf("round %0d", r));
      edge_credits_home(0, host);
    end
    $display("die A host %0d: %0d link-downs with a paused write open on the lanes and a new partition due",
             host, open_at_down);
    if (open_at_down == 0) tb_error("no link-down came with a popped write held by the packer");
    host_strict_traffic(host, 200);
    edge_credits_home(0, host);
    edge_credits_home(1, host);
  endtask

  localparam int EdgeHeldHost = 2;
  localparam int EdgeHeldWrites = 8;
  localparam int EdgeHeldBytes = 512;
  localparam int EdgeHeldCycles = 4000;
  localparam int EdgeLinkDownLimit = 20_000;
  localparam logic [ApbAddrW-1:0] EdgeEgrRingP = 16'h008c;
  localparam logic [ApbDataW-1:0] EdgeIngRingPReset = (256 << 16) | 48;
  localparam logic [ApbDataW-1:0] EdgeIngRingNpReset = (64 << 16) | 32;
  localparam logic [ApbDataW-1:0] EdgeEgrRingPReset = (256 << 16) | 64;
  localparam logic [ApbDataW-1:0] EdgeEgrRingNpReset = (64 << 16) | 32;
  localparam logic [ApbDataW-1:0] EdgeEgrRingCplReset = (704 << 16) | 544;

  bit edge_watch_stop;
  int edge_watch_over;

  // the controller of a host never holds more P credits than its ring
  task automatic edge_watch_ring(input int die, input int host, input int ring_hdr,
                                 input int ring_slots);
    lbn_tb_host_ctl ctl = get_host(die, host);
    while (!edge_watch_stop) begin
      wait_core(die);
      if (ctl.ing_cred_valid && (ctl.ing_cred_hdr[CLASS_P] > ring_hdr ||
                                 ctl.ing_cred_data[CLASS_P] > ring_slots)) begin
        if (edge_watch_over == 0)
          tb_error($sformatf("die %0d host %0d holds P credits %0d/%0d, the ring is %0d/%0d",
                             die, host, ctl.ing_cred_hdr[CLASS_P], ctl.ing_cred_data[CLASS_P],
                             ring_hdr, ring_slots));
        edge_watch_over++;
      end
    end
  endtask

  // Die A's lanes toward die B lose valid, so the die-to-die link stays down while die A's
  // packer holds the writes of host 2 that the arbiter popped. The host's link goes down and
  // comes back up meanwhile, with those writes still in the store.
  task automatic test_credit_popped_held();
    int host = EdgeHeldHost;
    int cycles = 0;
    int start;
    bit held_at_rise = 0;
    logic [ApbDataW-1:0] status;
    lbn_tb_host_ctl sender = get_host(0, host);
    bring_up();
    edge_credits_home(0, host);
    sb.loss_allowed[0][host] = 1;
    sb.loss_allowed[1][host] = 1;

    // die-to-die link down
    for (int l = 0; l < NumLanes; l++) g_die[0].u_phy.valid_drop[l] = 1;
    do begin
      wait_core(0, 100);
      cycles += 100;
      apb_read(0, RegLinkStatus, status);
    end while (status[0] && cycles < EdgeLinkDownLimit);
    if (status[0]) tb_error("die A's link stayed up with its lanes toward die B invalid");

    // writes taken and popped while the link is down
    start = sender.ing_tlps;
    repeat (EdgeHeldWrites) sender.send_queue.push_back(make_request(sender, GEN_MWR32, EdgeHeldBytes));
    cycles = 0;
    while (sender.ing_tlps < start + EdgeHeldWrites && cycles < EdgeLinkDownLimit) begin
      wait_core(0);
      cycles++;
    end
    if (sender.ing_tlps < start + EdgeHeldWrites)
      tb_error($sformatf("die A host %0d took %0d of %0d writes", host, sender.ing_tlps - start,
                         EdgeHeldWrites));
    wait_core(0, 500);

    // host link down and up with the die-to-die link still down
    sender.link_up = 0;
    wait_core(0, ReconfigHotResetCycles);
    sender.link_up = 1;
    wait (host_link_up[0][host]);
    held_at_rise = !g_die[0].u_d2d.st_ing_empty[EdgeHeldHost];
    if (!held_at_rise) tb_error("the ingress store was empty at link-up, no popped write was held");
    edge_watch_stop = 0;
    edge_watch_over = 0;
    fork
      edge_watch_ring(0, host, CutIngRingPHdr, CutIngRingPSlots);
    join_none
    wait_core(0, 10);
    if (int'(host_ing_cred_hdr_init[0][host][CLASS_P]) != CutIngRingPHdr ||
        int'(host_ing_cred_data_init[0][host][CLASS_P]) != CutIngRingPSlots)
      tb_error($sformatf("die A host %0d advertises P credits %0d/%0d with popped writes held, the ring is %0d/%0d",
                         host, host_ing_cred_hdr_init[0][host][CLASS_P],
                         host_ing_cred_data_init[0][host][CLASS_P], CutIngRingPHdr,
                         CutIngRingPSlots));
    wait_core(0, EdgeHeldCycles);

    // link back, the held writes leave
    for (int l = 0; l < NumLanes; l++) g_die[0].u_phy.valid_drop[l] = 0;
    wait_tunnel(host, cycles);
    drain(100_000);
    sb.allow_loss(0);
    sb.far_up(0, host);
    sb.far_up(1, host);
    if (sender.ing_cred_hdr[CLASS_P] != CutIngRingPHdr ||
        sender.ing_cred_data[CLASS_P] != CutIngRingPSlots)
      tb_error($sformatf("die A host %0d: P credits %0d/%0d after the held writes left, the ring is %0d/%0d",
                         host, sender.ing_cred_hdr[CLASS_P], sender.ing_cred_data[CLASS_P],
                         CutIngRingPHdr, CutIngRingPSlots));

    // the ring is filled exactly with the credits given
    edge_fill_exact(host, CutIngRingPHdr, CutIngRingPSlots, "after the held link-down");
    edge_credits_home(0, host);
    edge_watch_stop = 1;
    $display("die A host %0d: popped writes held at link-up %0b, %0d cycles with P credits above the ring",
             host, held_at_rise, edge_watch_over);
    host_strict_traffic(host, 200);
    edge_credits_home(0, host);
    edge_credits_home(1, host);
  endtask

  // ring partitions without header entries or data slots are refused and leave the old one
  task automatic test_credit_ring_refused();
    int host = 1;
    int cycles;
    logic [ApbAddrW-1:0] offsets[6] = '{
        EdgeIngRingNp, EdgeIngRingP, EdgeIngRingCpl, EdgeEgrRingP, EdgeEgrRingNp, EdgeEgrRingCpl
    };
    logic [ApbDataW-1:0] values[6] = '{
        32'h0000_0010, 32'h0003_0030, 32'h00c0_0000, 32'h0000_0040, 32'h0102_0020, 32'h0000_0000
    };
    logic [ApbDataW-1:0] resets[6] = '{
        EdgeIngRingNpReset, EdgeIngRingPReset, EdgeIngRingCplReset, EdgeEgrRingPReset,
        EdgeEgrRingNpReset, EdgeEgrRingCplReset
    };
    logic [ApbDataW-1:0] rdata;
    bit err;
    bring_up();
    foreach (offsets[i]) begin
      for (int d = 0; d < NumDies; d++) begin
        reg_access(d, 1'b1, host_reg(host, offsets[i]), values[i], rdata, err);
        if (!err)
          tb_error($sformatf("die %0d: ring write %08h at %04h without PSLVERR", d, values[i],
                             offsets[i]));
        reg_read(d, host_reg(host, offsets[i]), rdata);
        if (rdata != resets[i])
          tb_error($sformatf("die %0d: ring register %04h reads %08h after a refused write, was %08h",
                             d, offsets[i], rdata, resets[i]));
      end
    end
    reg_write(0, host_reg(host, EdgeIngRingNp), 32'h0004_0001);
    reg_read(0, host_reg(host, EdgeIngRingNp), rdata);
    if (rdata != 32'h0004_0001) tb_error($sformatf("smallest NP ring not taken, reads %08h", rdata));
    reg_write(0, host_reg(host, EdgeIngRingNp), EdgeIngRingNpReset);

    // the partitions that stayed reach the stores and the controller
    reg_write(0, RegCommit, 1);
    reg_write(1, RegCommit, 1);
    wait_core(0, 200);
    sb.loss_allowed[0][host] = 1;
    sb.loss_allowed[1][host] = 1;
    edge_down_past_ack(host);
    wait_tunnel(host, cycles);
    wait_core(0, 4);
    if (int'(host_ing_cred_hdr_init[0][host][CLASS_P]) != 48 ||
        int'(host_ing_cred_data_init[0][host][CLASS_P]) != 256 ||
        int'(host_ing_cred_hdr_init[0][host][CLASS_NP]) != 32 ||
        int'(host_ing_cred_data_init[0][host][CLASS_NP]) != 64 ||
        int'(host_ing_cred_hdr_init[0][host][CLASS_CPL]) != 48 ||
        int'(host_ing_cred_data_init[0][host][CLASS_CPL]) != 192)
      tb_error($sformatf("die A host %0d initial credits %p/%p after refused writes",
                         host, host_ing_cred_hdr_init[0][host], host_ing_cred_data_init[0][host]));
    host_strict_traffic(host, 200);
    edge_credits_home(0, host);
    edge_credits_home(1, host);
  endtask

  task automatic run_edge_test(input string name, output bit found);
    case (name)
      "cpl_at_far_loss", "cpl_behind_nullify", "reinit_tail_beat", "host_up_bounce",
          "cpl_deadline_full", "partition_popped_down", "credit_popped_held", "credit_ring_refused":
      found = 1'b1;
      default: found = 1'b0;
    endcase
    if (!found) return;
    decode_start();
    fork
      edge_decode_lanes(0);
      edge_decode_lanes(1);
      plan_runner();
      reg_runner(0);
      reg_runner(1);
    join_none
    case (name)
      "cpl_at_far_loss": fork test_cpl_at_far_loss(); join
      "cpl_behind_nullify": fork test_cpl_behind_nullify(); join
      "reinit_tail_beat": fork test_reinit_tail_beat(); join
      "host_up_bounce": fork test_host_up_bounce(); join
      "partition_popped_down": fork test_partition_popped_down(); join
      "credit_popped_held": fork test_credit_popped_held(); join
      "credit_ring_refused": fork test_credit_ring_refused(); join
      default: fork test_cpl_deadline_full(); join
    endcase
  endtask
