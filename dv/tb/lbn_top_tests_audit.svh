  localparam int AuditTrainingTimeout = 8192;
  localparam int AuditReplayTimer = 512;
  localparam int AuditHistoryWords = 128;
  localparam logic [31:0] AuditMarkerA = 32'h24ed_e6a4;
  localparam logic [ApbAddrW-1:0] AuditAckCoalesce = 16'h0108;
  localparam logic [ApbAddrW-1:0] AuditAckTimer = 16'h010c;
  localparam logic [ApbAddrW-1:0] AuditCreditRefresh = 16'h0114;

  // segments of fresh flits on the transmit lanes of each die
  int audit_last_seq[NumDies] = '{-1, -1};
  int audit_left[NumDies];
  bit audit_decoding = 0;

  // quiesce rounds seen on the lanes
  bit audit_after_drained[NumDies][NumHosts];
  int audit_round_grants[NumDies][NumHosts];
  int audit_granted_after_drained[NumDies][NumHosts];
  int audit_flagged_stopped[NumDies][NumHosts];
  int audit_flag_errors[NumDies][NumHosts];
  time audit_drained_time[NumDies][NumHosts];
  int audit_in_flight[NumDies][NumHosts];

  // credit epochs of slot 0 updates against the epoch of the last DOWN_ACK
  int audit_down_acks[NumDies][NumHosts];
  int audit_down_ack_epoch[NumDies][NumHosts];
  bit audit_epoch_armed[NumDies][NumHosts];
  int audit_epoch_expected[NumDies][NumHosts];
  int audit_epoch_checked[NumDies][NumHosts];
  int audit_epoch_errors[NumDies][NumHosts];

  // completion headers taken at each egress port, counted only while a window is open
  bit audit_cpl_window[NumDies][NumHosts];
  int audit_cpl_in_window[NumDies][NumHosts];
  int audit_cpl_taken[NumDies][NumHosts];
  int audit_cpl_offered_in[NumDies][NumHosts];

  for (genvar d = 0; d < NumDies; d++) begin : g_audit_port
    always @(posedge clk_core[d]) begin
      for (int h = 0; h < NumHosts; h++) begin
        if (host_egr_hdr_valid[d][h] && host_egr_hdr_ready[d][h] && is_cpl(host_egr_hdr[d][h])) begin
          audit_cpl_taken[d][h]++;
          if (audit_cpl_window[d][h] && !host_hot_reset[d][h]) audit_cpl_in_window[d][h]++;
        end
        if (host_ing_hdr_valid[d][h] && host_ing_hdr_ready[d][h] &&
            tlp_class_of(host_ing_hdr[d][h]) == CLASS_CPL)
          audit_cpl_offered_in[d][h]++;
      end
    end
  end

  function automatic void audit_update(input int die, input logic [31:0] update);
    int host = int'(update[3:1]);
    if (!update[0] || host >= NumHosts || !audit_epoch_armed[die][host]) return;
    if (int'(update[6]) == audit_epoch_expected[die][host]) begin
      audit_epoch_checked[die][host]++;
    end else begin
      audit_epoch_errors[die][host]++;
      if (audit_epoch_errors[die][host] == 1)
        tb_error($sformatf(
                 "die %0d: credit update for host %0d in epoch %0d, the last DOWN_ACK carried %0d",
                 die, host, update[6], audit_epoch_expected[die][host]));
    end
  endfunction

  function automatic void audit_ctrl(input int die, input int host, input logic [127:0] slot);
    int kind = int'(slot[35:32]);
    bit flag = slot[36];
    case (kind)
      CTRL_DRAINED: begin
        audit_after_drained[die][host] = 1;
        audit_round_grants[die][host] = 0;
        audit_drained_time[die][host] = $time;
      end
      CTRL_STOPPED: begin
        if (flag) audit_flagged_stopped[die][host]++;
        if (audit_after_drained[die][host] && audit_round_grants[die][host] > 0 && !flag) begin
          audit_flag_errors[die][host]++;
          tb_error($sformatf(
                   "die %0d: STOPPED for host %0d with a clear flag after %0d TLPs followed its DRAINED",
                   die, host, audit_round_grants[die][host]));
        end
        audit_after_drained[die][host] = 0;
        for (int d = 0; d < NumDies; d++) audit_epoch_armed[d][host] = 0;
      end
      CTRL_QUIESCE: for (int d = 0; d < NumDies; d++) audit_epoch_armed[d][host] = 0;
      CTRL_DOWN_ACK: begin
        audit_down_acks[die][host]++;
        audit_down_ack_epoch[die][host] = int'(slot[37]);
        for (int d = 0; d < NumDies; d++) begin
          audit_epoch_armed[d][host] = 1;
          audit_epoch_expected[d][host] = int'(slot[37]);
        end
      end
      default: ;
    endcase
  endfunction

  function automatic void audit_decode(input int die, input byte unsigned flit[256]);
    logic [127:0] head = flit_slot(flit, 0);
    int seq = int'(head[11:2]);
    int distance;
    bit pad = 0;
    for (int field = 0; field < 2; field++) audit_update(die, head[32+32*field+:32]);
    if (head[1:0] != FLIT_DATA) return;
    distance = (seq - audit_last_seq[die] + 1024) % 1024;
    if (audit_last_seq[die] >= 0 && (distance == 0 || distance >= 512)) return;
    if (audit_last_seq[die] >= 0 && distance > 1) audit_left[die] = 0;
    audit_last_seq[die] = seq;
    for (int s = 1; s < FlitSlots; s++) begin
      logic [127:0] slot = flit_slot(flit, s);
      logic [31:0] prefix = slot[31:0];
      int host = int'(prefix[3:2]);
      if (s % BeatSlots == 0) pad = 0;
      if (audit_left[die] > 0) begin
        audit_left[die]--;
        continue;
      end
      if (pad) continue;
      if (prefix == '0) begin
        pad = 1;
        continue;
      end
      case (prefix[1:0])
        PFX_TLP: begin
          audit_left[die] = g_die[0].u_mon.segment_slots(prefix);
          if (!prefix[17]) begin
            if (audit_after_drained[die][host]) begin
              audit_round_grants[die][host]++;
              audit_granted_after_drained[die][host]++;
            end
            // sent before the far DRAINED can have reached this die
            if (audit_drained_time[1-die][host] > 0 &&
                $time - audit_drained_time[1-die][host] <= time'(g_die[0].u_phy.word_delay) * 2000)
              audit_in_flight[die][host]++;
          end
        end
        PFX_CTRL: audit_ctrl(die, host, slot);
        default: ;
      endcase
    end
  endfunction

  task automatic audit_decode_lanes(input int die);
    byte unsigned flit[256];
    forever begin
      if (die == 0) begin
        @(g_die[0].u_mon.flit_good);
        flit = g_die[0].u_mon.good_flit;
      end else begin
        @(g_die[1].u_mon.flit_good);
        flit = g_die[1].u_mon.good_flit;
      end
      audit_decode(die, flit);
    end
  endtask

  task automatic audit_decode_start();
    if (audit_decoding) return;
    audit_decoding = 1;
    fork
      audit_decode_lanes(0);
      audit_decode_lanes(1);
    join_none
  endtask

  function automatic void audit_resync();
    for (int d = 0; d < NumDies; d++) begin
      audit_last_seq[d] = -1;
      audit_left[d] = 0;
    end
  endfunction

  // beat 0 of the flit whose last word die A launched at the edge before, still on the wire
  function automatic bit audit_flip_first_word(input byte unsigned flit[256],
                                               input logic [31:0] mask);
    int index = (g_die[0].u_phy.head - (FlitBeats - 1) + AuditHistoryWords) % AuditHistoryWords;
    logic [31:0] first = {flit[3], flit[2], flit[1], flit[0]};
    if (g_die[0].u_phy.word_delay < 2 * FlitBeats) return 0;
    if (g_die[0].u_phy.history[index][0] !== first) return 0;
    for (int b = 0; b < LaneW; b++)
      if (mask[b]) g_die[0].u_phy.flip_history(FlitBeats - 1, 0, b);
    return 1;
  endfunction

  // a data flit toward die B arrives with its kind turned from DATA into IDLE and a bad CRC
  task automatic test_idle_kind_crc();
    int crc[NumDies];
    int replays[NumDies];
    int naks[NumDies];
    int retrains[NumDies];
    int crc_before;
    int naks_before;
    int replays_before;
    int flips = 0;
    int tries = 0;
    logic [ApbDataW-1:0] seq_errors;
    set_word_delay(50);
    full_rate_hosts();
    bring_up();
    queue_writes(0, 4'hf, 1200, GEN_MWR32, 256);
    queue_writes(1, 4'hf, 300, GEN_MWR64, 256);
    wait_core(0, 2000);
    read_link_counters(1, crc[1], replays[1], naks[1], retrains[1]);
    crc_before = crc[1];
    naks_before = naks[1];
    replays_before = g_die[0].u_mon.replays;

    while (flips < 6 && tries < 200) begin
      byte unsigned flit[256];
      tries++;
      @(g_die[0].u_mon.flit_good);
      flit = g_die[0].u_mon.good_flit;
      if (flit[0][1:0] != FLIT_DATA || g_die[0].u_mon.in_replay ||
          g_die[0].u_mon.spare_for != -1)
        continue;
      @(negedge clk_tx[0]);
      if (!audit_flip_first_word(flit, 32'h3)) continue;
      flips++;
      wait_core(0, 1500);
    end
    drain(300_000);

    read_link_counters(1, crc[1], replays[1], naks[1], retrains[1]);
    read_link_counters(0, crc[0], replays[0], naks[0], retrains[0]);
    apb_read(1, RegSeqErrCount, seq_errors);
    $display("%0d DATA flits toward die B turned into IDLE in %0d tries: die B %0d CRC errors, %0d NAK events, %0d sequence gaps, die A lanes %0d replays",
             flips, tries, crc[1] - crc_before, naks[1] - naks_before, seq_errors,
             g_die[0].u_mon.replays - replays_before);
    if (flips == 0) tb_error("no DATA flit was turned into IDLE on the lanes");
    if (crc[1] - crc_before != flips)
      tb_error($sformatf("die B counted %0d CRC errors for %0d corrupted flits",
                         crc[1] - crc_before, flips));
    if (naks[1] - naks_before < flips)
      tb_error($sformatf("die B raised %0d NAK events for %0d corrupted flits",
                         naks[1] - naks_before, flips));
    if (g_die[0].u_mon.replays - replays_before < flips)
      tb_error($sformatf("die A replayed %0d times for %0d corrupted flits",
                         g_die[0].u_mon.replays - replays_before, flips));
  endtask

  // the first start-of-data set of a retrain from die A is lost on the lanes
  task automatic test_sod_lost();
    logic [ApbDataW-1:0] opening[NumDies];
    logic [ApbDataW-1:0] closing[NumDies];
    logic [ApbDataW-1:0] status;
    int trainings_a;
    int trainings_b;
    int cycles;
    time start;
    set_word_delay(20);
    full_rate_hosts();
    bring_up();
    queue_writes(0, 4'hf, 900, GEN_MWR32, 256);
    queue_writes(1, 4'hf, 900, GEN_MWR32, 256);
    wait_core(0, 1500);
    for (int d = 0; d < NumDies; d++) apb_read(d, RegRetrainCount, opening[d]);
    trainings_a = g_die[0].u_mon.trainings;
    trainings_b = g_die[1].u_mon.trainings;
    apb_write(0, ReconfigLinkCtrl, 1);

    // every word of the set, on every lane, has bit 0 flipped before it arrives
    wait (g_die[0].u_mon.trainings != trainings_a);
    @(negedge clk_tx[0]);
    if (g_die[0].u_phy.history[(g_die[0].u_phy.head - 3 + AuditHistoryWords) % AuditHistoryWords][0]
        !== AuditMarkerA) begin
      tb_error("the start-of-data set of die A is not where the monitor saw it");
      return;
    end
    for (int w = 0; w < 4; w++)
      for (int l = 0; l < NumLanes; l++) g_die[0].u_phy.flip_history(w, l, 0);
    start = $time;

    cycles = 0;
    do begin
      apb_read(1, RegLinkStatus, status);
      cycles = int'(($time - start) / CorePeriodPs);
    end while (!status[0] && cycles < 4 * AuditTrainingTimeout);
    $display("die B link up %0d cycles after die A's first start-of-data set was lost, die A sent %0d sets, die B %0d",
             cycles, g_die[0].u_mon.trainings - trainings_a,
             g_die[1].u_mon.trainings - trainings_b);
    if (!status[0]) tb_error("die B link not up again after the lost start-of-data set");
    else if (cycles >= AuditTrainingTimeout)
      tb_error($sformatf("die B link up only %0d cycles after the lost set, not before the %0d-cycle training timeout",
                         cycles, AuditTrainingTimeout));
    if (g_die[0].u_mon.trainings - trainings_a < 2)
      tb_error("die A sent no second start-of-data set, the lost one was not retried");
    drain(300_000);
    for (int d = 0; d < NumDies; d++) apb_read(d, RegRetrainCount, closing[d]);
    $display("RETRAIN_COUNT moved by %0d on die A and %0d on die B",
             closing[0][15:0] - opening[0][15:0], closing[1][15:0] - opening[1][15:0]);
  endtask

  // retrain bit in the DATA and NOP flits each die launches, and its rising edges
  int retrain_flits[NumDies] = '{default: 0};
  int retrain_edges[NumDies] = '{default: 0};
  bit retrain_last[NumDies] = '{default: 0};
  bit retrain_watching = 0;

  function automatic void retrain_note(input int die, input byte unsigned flit[256]);
    logic [31:0] head = {flit[3], flit[2], flit[1], flit[0]};
    if (head[1:0] != FLIT_DATA && head[1:0] != FLIT_NOP) return;
    if (head[25]) retrain_flits[die]++;
    if (head[25] && !retrain_last[die]) retrain_edges[die]++;
    retrain_last[die] = head[25];
  endfunction

  task automatic retrain_watch(input int die);
    byte unsigned flit[256];
    forever begin
      if (die == 0) begin
        @(g_die[0].u_mon.flit_good);
        flit = g_die[0].u_mon.good_flit;
      end else begin
        @(g_die[1].u_mon.flit_good);
        flit = g_die[1].u_mon.good_flit;
      end
      retrain_note(die, flit);
    end
  endtask

  task automatic retrain_watch_start();
    if (retrain_watching) return;
    retrain_watching = 1;
    fork
      retrain_watch(0);
      retrain_watch(1);
    join_none
  endtask

  function automatic int sets_sent(input int die);
    return (die == 0) ? g_die[0].u_mon.trainings : g_die[1].u_mon.trainings;
  endfunction

  localparam logic [ApbAddrW-1:0] RegFarRetrainCount = 16'h0028;

  // the far die's FAR_RETRAIN_COUNT moves by one for the request, the requester's stays
  task automatic retrain_far_count_check(input int requester,
                                         input logic [ApbDataW-1:0] far_opening[NumDies]);
    logic [ApbDataW-1:0] far_closing[NumDies];
    for (int d = 0; d < NumDies; d++) begin
      apb_read(d, RegFarRetrainCount, far_closing[d]);
      if (far_closing[d][15:0] - far_opening[d][15:0] != ((d == requester) ? 16'd0 : 16'd1))
        tb_error($sformatf("die %s FAR_RETRAIN_COUNT moved by %0d for one request from die %s",
                           die_name(d), far_closing[d][15:0] - far_opening[d][15:0],
                           die_name(requester)));
    end
  endtask

  // Each software request retrains both dies once. A request written while the link trains has
  // no effect. With need_bit set the bit must also be seen on the lanes, and the far die must
  // count each request in FAR_RETRAIN_COUNT.
  task automatic test_retrain_far_once(input bit need_bit);
    logic [ApbDataW-1:0] opening[NumDies];
    logic [ApbDataW-1:0] closing[NumDies];
    logic [ApbDataW-1:0] far_opening[NumDies];
    int trainings[NumDies];
    int flits[NumDies];
    int far_edges = 0;
    set_word_delay(20);
    full_rate_hosts();
    bring_up();
    retrain_watch_start();
    for (int round = 0; round < 3; round++) begin
      int requester = (round == 1) ? 1 : 0;
      queue_writes(0, 4'hf, 1200, GEN_MWR32, 256);
      queue_writes(1, 4'hf, 1200, GEN_MWR32, 256);
      wait_core(0, 1000);
      for (int d = 0; d < NumDies; d++) begin
        apb_read(d, RegRetrainCount, opening[d]);
        if (need_bit) apb_read(d, RegFarRetrainCount, far_opening[d]);
        trainings[d] = sets_sent(d);
        flits[d] = retrain_flits[d];
      end
      apb_write(requester, ReconfigLinkCtrl, 1);
      wait_core(0, 3000);
      if (!host_busy(0, 0) || !host_busy(1, 0)) tb_error("traffic ran out during the retrain");
      wait_core(0, 17_000);
      for (int d = 0; d < NumDies; d++) apb_read(d, RegRetrainCount, closing[d]);
      $display("retrain request %0d from die %s: RETRAIN_COUNT A +%0d B +%0d, start-of-data sets A +%0d B +%0d, flits with the retrain bit A %0d B %0d",
               round, die_name(requester), closing[0][15:0] - opening[0][15:0],
               closing[1][15:0] - opening[1][15:0], sets_sent(0) - trainings[0],
               sets_sent(1) - trainings[1], retrain_flits[0] - flits[0],
               retrain_flits[1] - flits[1]);
      for (int d = 0; d < NumDies; d++) begin
        if (closing[d][15:0] - opening[d][15:0] != 16'd1)
          tb_error($sformatf("die %s RETRAIN_COUNT moved by %0d for one request from die %s",
                             die_name(d), closing[d][15:0] - opening[d][15:0],
                             die_name(requester)));
        if (sets_sent(d) - trainings[d] != 1)
          tb_error($sformatf("die %s sent %0d start-of-data sets for one retrain", die_name(d),
                             sets_sent(d) - trainings[d]));
      end
      if (need_bit) retrain_far_count_check(requester, far_opening);
    end

    // On an idle link the flit that carries the bit meets an empty transmit FIFO. The request
    // cycle steps against the flit boundary from round to round.
    drain(300_000);
    for (int round = 0; round < 8; round++) begin
      int requester = round % 2;
      int edges = retrain_edges[requester];
      wait_core(0, 500 + 3 * round);
      for (int d = 0; d < NumDies; d++) begin
        apb_read(d, RegRetrainCount, opening[d]);
        if (need_bit) apb_read(d, RegFarRetrainCount, far_opening[d]);
        trainings[d] = sets_sent(d);
        flits[d] = retrain_flits[d];
      end
      apb_write(requester, ReconfigLinkCtrl, 1);
      wait_core(0, 12_000);
      for (int d = 0; d < NumDies; d++) apb_read(d, RegRetrainCount, closing[d]);
      far_edges += retrain_edges[requester] - edges;
      $display("idle retrain request %0d from die %s: RETRAIN_COUNT A +%0d B +%0d, start-of-data sets A +%0d B +%0d, flits with the retrain bit A %0d B %0d, edges from die %s %0d",
               round, die_name(requester), closing[0][15:0] - opening[0][15:0],
               closing[1][15:0] - opening[1][15:0], sets_sent(0) - trainings[0],
               sets_sent(1) - trainings[1], retrain_flits[0] - flits[0],
               retrain_flits[1] - flits[1], die_name(requester),
               retrain_edges[requester] - edges);
      if (retrain_edges[requester] - edges > 1)
        tb_error($sformatf("die %s raised the retrain bit %0d times for one request",
                           die_name(requester), retrain_edges[requester] - edges));
      for (int d = 0; d < NumDies; d++) begin
        if (closing[d][15:0] - opening[d][15:0] != 16'd1)
          tb_error($sformatf("die %s RETRAIN_COUNT moved by %0d for one request from die %s on an idle link",
                             die_name(d), closing[d][15:0] - opening[d][15:0],
                             die_name(requester)));
        if (sets_sent(d) - trainings[d] != 1)
          tb_error($sformatf("die %s sent %0d start-of-data sets for one retrain on an idle link",
                             die_name(d), sets_sent(d) - trainings[d]));
      end
      if (need_bit) retrain_far_count_check(requester, far_opening);
    end
    if (need_bit && far_edges == 0) tb_error("no flit on the lanes carried the retrain bit");
    $display("retrain bit edges from die A %0d, die B %0d", retrain_edges[0], retrain_edges[1]);
    drain(300_000);
  endtask

  localparam int NakAttempts = 4;
  localparam int NakWrites = 120;
  localparam int NakFreshFlit = 3;
  localparam int NakHideFlits = 56;
  localparam int NakHideCycles = 320;
  localparam int NakWindowFlits = 64;

  // two even bits of lane 0 in the reserved header field, so the CRC fails and lane parity holds
  function automatic bit nak_flip_header(input int die, input byte unsigned flit[256]);
    logic [31:0] word = {flit[3], flit[2], flit[1], flit[0]};
    int index;
    if (die == 0) begin
      index = (g_die[0].u_phy.head - (FlitBeats - 1) + AuditHistoryWords) % AuditHistoryWords;
      if (g_die[0].u_phy.word_delay < 2 * FlitBeats ||
          g_die[0].u_phy.history[index][0] !== word)
        return 0;
      g_die[0].u_phy.flip_history(FlitBeats - 1, 0, 28);
      g_die[0].u_phy.flip_history(FlitBeats - 1, 0, 30);
    end else begin
      index = (g_die[1].u_phy.head - (FlitBeats - 1) + AuditHistoryWords) % AuditHistoryWords;
      if (g_die[1].u_phy.word_delay < 2 * FlitBeats ||
          g_die[1].u_phy.history[index][0] !== word)
        return 0;
      g_die[1].u_phy.flip_history(FlitBeats - 1, 0, 28);
      g_die[1].u_phy.flip_history(FlitBeats - 1, 0, 30);
    end
    return 1;
  endfunction

  function automatic int nak_seq(input byte unsigned flit[256]);
    logic [15:0] header = {flit[1], flit[0]};
    return int'(header[11:2]);
  endfunction

  // Die A's replay lasts about one round trip when die B's NAK reaches it at once, so the NAK
  // for a resent flit would arrive after the replay has ended. Die B's flits that carry the
  // first NAK are corrupted until die A holds a long run of unacknowledged flits, and the flit
  // after the hit one is corrupted when die A resends it.
  task automatic test_nak_in_replay();
    int crc[NumDies];
    int replays[NumDies];
    int naks[NumDies];
    int retrains[NumDies];
    int opening_crc[NumDies];
    int opening_retrains[NumDies];
    int near_flips = 0;
    int far_flips = 0;
    int landed = 0;
    int caught = 0;
    set_word_delay(20);
    full_rate_hosts();
    bring_up();
    // die A rides out the hidden NAK flits without a retrain
    apb_write(0, RegCrcRetrainLimit, 255);
    apb_write(0, RegCommit, 1);
    wait_core(0, 200);
    for (int d = 0; d < NumDies; d++)
      read_link_counters(d, opening_crc[d], replays[d], naks[d], opening_retrains[d]);

    for (int attempt = 1; attempt <= NakAttempts; attempt++) begin
      byte unsigned flit[256];
      int fresh = 0;
      int tries = 0;
      int cycles = 0;
      int first_seq;
      int second_seq;
      int first_replays;
      int nested;
      int nak_events = 0;
      int hidden = 0;
      int span = 0;
      int restart = -1;
      bit hit = 0;
      time first_at;
      time replay_at = 0;
      time corrupted_at = 0;

      // every earlier flit acknowledged
      while (!(hosts_idle() && sb.pending() == 0) && cycles < 100_000) begin
        wait_core(0, 100);
        cycles += 100;
      end
      if (cycles >= 100_000) begin
        tb_error("die A's writes did not drain between attempts");
        break;
      end
      wait_core(0, 300);
      queue_writes(0, 4'hf, NakWrites, GEN_MWR32, 256);

      // first error on a fresh flit
      while (fresh < NakFreshFlit && tries < 2000) begin
        @(g_die[0].u_mon.flit_good);
        flit = g_die[0].u_mon.good_flit;
        tries++;
        if (flit[0][1:0] == FLIT_DATA && !g_die[0].u_mon.in_replay) fresh++;
      end
      if (fresh < NakFreshFlit) begin
        tb_error($sformatf("attempt %0d: die A sent no fresh DATA flit", attempt));
        break;
      end
      @(negedge clk_tx[0]);
      if (!nak_flip_header(0, flit)) begin
        $display("attempt %0d: flit %0d already off the wire", attempt, nak_seq(flit));
        continue;
      end
      near_flips++;
      first_seq = nak_seq(flit);
      second_seq = (first_seq + 1) % 1024;
      first_at = $time;
      first_replays = g_die[0].u_mon.replays;
      nested = g_die[0].u_mon.nested_replays;

      fork
        // hide the first NAK
        while (($time - first_at) < time'(NakHideCycles) * CorePeriodPs &&
               (g_die[0].u_mon.newest_seq - first_seq + 1024) % 1024 < NakHideFlits &&
               g_die[0].u_mon.replays == first_replays) begin
          byte unsigned far_flit[256];
          @(g_die[1].u_mon.flit_good);
          far_flit = g_die[1].u_mon.good_flit;
          if (!far_flit[2][6]) continue;
          @(negedge clk_tx[1]);
          if (nak_flip_header(1, far_flit)) hidden++;
        end

        // second error on the resent flit after the first
        begin
          int seen = 0;
          bit resent = 0;
          while (!hit && seen < 2000) begin
            byte unsigned near_flit[256];
            @(g_die[0].u_mon.flit_good);
            near_flit = g_die[0].u_mon.good_flit;
            seen++;
            if (near_flit[0][1:0] != FLIT_DATA) continue;
            if (!resent && nak_seq(near_flit) == first_seq) begin
              resent = 1;
              replay_at = $time;
              span = (g_die[0].u_mon.newest_seq - first_seq + 1024) % 1024 + 1;
            end else if (resent && nak_seq(near_flit) == second_seq) begin
              @(negedge clk_tx[0]);
              hit = nak_flip_header(0, near_flit);
              corrupted_at = $time;
              nak_events = g_die[1].u_mon.nak_events;
            end
          end
        end
      join
      far_flips += hidden;
      if (!hit) begin
        $display("attempt %0d: flit %0d hit, %0d NAK flits of die B hidden, %0s",
                 attempt, first_seq, hidden,
                 (replay_at == 0) ? "no resend of it seen" : "the flit after it not corrupted");
        continue;
      end
      near_flips++;
      landed++;

      cycles = 0;
      while (g_die[0].u_mon.nested_replays == nested && g_die[0].u_mon.in_replay &&
             cycles < 2000) begin
        wait_core(0);
        cycles++;
      end
      if (g_die[0].u_mon.nested_replays != nested) restart = g_die[0].u_mon.last_seq;
      $display("attempt %0d: flit %0d hit, %0d NAK flits of die B hidden, resent at %0t with %0d flits to replay, flit %0d corrupted at %0t, %0d nested replays from flit %0d after %0d cycles, die B NAK events since %0d",
               attempt, first_seq, hidden, replay_at, span, second_seq, corrupted_at,
               g_die[0].u_mon.nested_replays - nested, restart, cycles,
               g_die[1].u_mon.nak_events - nak_events);
      if (restart >= 0) begin
        // a replay timer restart would need AuditReplayTimer cycles without progress
        if (($time - replay_at) / CorePeriodPs >= AuditReplayTimer)
          tb_error("the nested replay came later than a replay timer period");
        if (g_die[1].u_mon.nak_events == nak_events)
          tb_error("die A restarted its replay without a new NAK from die B");
        if ((second_seq - restart + 1024) % 1024 >= NakWindowFlits)
          tb_error($sformatf("the restarted replay began at flit %0d, after the corrupted flit %0d",
                             restart, second_seq));
        caught++;
      end
    end

    drain(300_000);
    for (int d = 0; d < NumDies; d++) read_link_counters(d, crc[d], replays[d], naks[d], retrains[d]);
    $display("%0d replays restarted by a NAK in %0d attempts (%0d with both errors placed), die A lanes %0d replays, %0d nested, flits corrupted toward die B %0d and toward die A %0d",
             caught, NakAttempts, landed, g_die[0].u_mon.replays, g_die[0].u_mon.nested_replays,
             near_flips, far_flips);
    if (caught == 0) tb_error("no replay of die A was restarted by a NAK that arrived during it");
    if (crc[1] - opening_crc[1] != near_flips)
      tb_error($sformatf("die B counted %0d CRC errors for %0d corrupted flits",
                         crc[1] - opening_crc[1], near_flips));
    if (crc[0] - opening_crc[0] != far_flips)
      tb_error($sformatf("die A counted %0d CRC errors for %0d corrupted flits",
                         crc[0] - opening_crc[0], far_flips));
    for (int d = 0; d < NumDies; d++)
      if (retrains[d] != opening_retrains[d])
        tb_error($sformatf("die %s retrained during the test, so the restart cause is unknown",
                           die_name(d)));
  endtask

  // A burst toward die B longer than a replay, two even bits of one lane per word so that the
  // lane parity holds, with die B's CRC retrain limit off. Die A must come through on its replay
  // timer without a retrain.
  task automatic test_burst_whole_replay();
    int crc[NumDies];
    int replays[NumDies];
    int naks[NumDies];
    int retrains[NumDies];
    int opening_retrains[NumDies];
    int burst_words = 1200;
    int whole = 0;
    int started = 0;
    int replays_seen;
    time burst_start;
    bit watching = 0;
    set_word_delay(50);
    full_rate_hosts();
    bring_up();
    apb_write(1, RegCrcRetrainLimit, 0);
    apb_write(1, RegCommit, 1);
    queue_writes(0, 4'hf, 2000, GEN_MWR32, 256);
    queue_writes(1, 4'hf, 300, GEN_MWR32, 256);
    wait_core(0, 2000);
    for (int d = 0; d < NumDies; d++)
      read_link_counters(d, crc[d], replays[d], naks[d], opening_retrains[d]);

    // a replay seen whole on die A's lanes inside the burst had every word hit
    replays_seen = g_die[0].u_mon.replays;
    @(negedge clk_tx[0]);
    burst_start = $time;
    for (int w = 0; w < burst_words; w++) begin
      g_die[0].u_phy.flip_history(0, w % DataLanes, 0);
      g_die[0].u_phy.flip_history(0, w % DataLanes, 2);
      if (g_die[0].u_mon.replays != replays_seen) begin
        replays_seen = g_die[0].u_mon.replays;
        started++;
        watching = g_die[0].u_mon.replay_start_time >= burst_start + time'(FlitBeats) * 2000;
      end
      if (watching && !g_die[0].u_mon.in_replay) begin
        watching = 0;
        whole++;
      end
      @(negedge clk_tx[0]);
    end
    drain(300_000);
    for (int d = 0; d < NumDies; d++) read_link_counters(d, crc[d], replays[d], naks[d], retrains[d]);
    $display("%0d-word burst toward die B: %0d replays started in it, %0d of them inside it from first to newest flit",
             burst_words, started, whole);
    if (whole == 0) tb_error("no replay of die A was corrupted whole by the burst");
    for (int d = 0; d < NumDies; d++)
      if (retrains[d] != opening_retrains[d])
        tb_error($sformatf("die %s retrained although no lane parity failed and the CRC limit is off",
                           die_name(d)));
  endtask

  // every host of die A reaches all 512 entries with reads of 1 to 4 DW at any offset
  task automatic test_np_2048_sizes();
    int cpl_ring_hdr = cpl_ring_tracker_hdr(0);
    int cpl_ring_slots = 704;
    int count = TrkEntries + 8;
    int cycles = 0;
    int settled = 0;
    int last_seen = -1;
    int total = 0;
    for (int h = 0; h < NumHosts; h++) get_host(1, h).hold_completions = 1;
    bring_up();
    cpl_ring_tracker_rings(4'hf, 0);
    for (int h = 0; h < NumHosts; h++) begin
      lbn_tb_host_ctl ctl = get_host(0, h);
      repeat (count) begin
        int length_dw = int'(urand_range(1, 4));
        int dw_offset = int'(urand_range(0, 16 - length_dw));
        int cpl_count;
        int cpl_slots;
        lbn_tb_tlp tlp = make_request(ctl, chance(50) ? GEN_MRD32 : GEN_MRD64, 4 * length_dw);
        logic [63:0] addr = hdr_addr(tlp.hdr) & ~64'hfff;
        addr |= 64'(urand_range(0, 62) * 64 + dw_offset * 4);
        tlp.hdr = set_addr(tlp.hdr, addr);
        sb.ref_model.read_cpl_need(length_dw, dw_offset, cpl_count, cpl_slots);
        if (cpl_count != 1 || cpl_slots != 1)
          tb_error($sformatf("read of %0d DW at DW %0d needs %0d completions and %0d slots",
                             length_dw, dw_offset, cpl_count, cpl_slots));
        ctl.send_queue.push_back(tlp);
      end
    end
    while (settled < 5000 && cycles < 200_000) begin
      wait_core(0, 100);
      cycles += 100;
      if (count_class(1, CLASS_NP) == last_seen) settled += 100;
      else settled = 0;
      last_seen = count_class(1, CLASS_NP);
    end
    for (int h = 0; h < NumHosts; h++) begin
      lbn_tb_host_ctl ctl = get_host(0, h);
      int seen = sb.received_class[1][h][CLASS_NP];
      int queued = sb.np_count[0][h] - seen;
      int held = queued + ctl.ing_cred_hdr[CLASS_NP];
      int hdr_free = cpl_ring_hdr - held - seen;
      int slots_free = cpl_ring_slots - seen;
      total += seen;
      $display("host %0d: %0d reads outstanding, %0d held (%0d queued), %0d headers and %0d slots free",
               h, seen, held, queued, hdr_free, slots_free);
      if (hdr_free < 0 || slots_free < 0 || seen + held > TrkEntries)
        tb_error($sformatf("host %0d: %0d reads outstanding and %0d held overbook the ring or tracker",
                           h, seen, held));
      if (seen != TrkEntries)
        tb_error($sformatf("host %0d: %0d reads outstanding, the capacity rule gives %0d", h, seen,
                           TrkEntries));
    end
    $display("%0d reads outstanding across the four hosts", total);
    for (int h = 0; h < NumHosts; h++) get_host(1, h).hold_completions = 0;
    drain();
    for (int h = 0; h < NumHosts; h++) begin
      if (sb.np_count[0][h] != count || sb.received_class[1][h][CLASS_NP] != count)
        tb_error($sformatf("host %0d: %0d requests accepted and %0d delivered of %0d", h,
                           sb.np_count[0][h], sb.received_class[1][h][CLASS_NP], count));
      if (sb.ur_count[0][h] != 0)
        tb_error($sformatf("host %0d: %0d requests refused", h, sb.ur_count[0][h]));
    end
  endtask

  // host TLPs and DRAINED messages of opposite directions on the wire at the same time
  int cross_last_seq[NumDies] = '{-1, -1};
  int cross_left[NumDies] = '{default: 0};
  bit cross_watching = 0;
  time cross_tlp_times[NumDies][NumHosts][$];
  time cross_drained_time[NumDies][NumHosts] = '{default: 0};
  int cross_before[NumDies][NumHosts] = '{default: 0};
  int cross_after[NumDies][NumHosts] = '{default: 0};
  bit cross_trace = 0;
  int cross_garbled = 0;

  function automatic time cross_wire(input int die);
    int words = (die == 0) ? g_die[0].u_phy.word_delay : g_die[1].u_phy.word_delay;
    return time'(words) * 2000;
  endfunction

  // a TLP launched less than one wire delay before the far DRAINED, or after it but before it
  // arrived
  function automatic void cross_note(input int die, input int host, input bit drained);
    int far = 1 - die;
    if (drained) begin
      foreach (cross_tlp_times[far][host][i])
        if (cross_tlp_times[far][host][i] + cross_wire(far) > $time) cross_before[far][host]++;
      cross_drained_time[die][host] = $time;
      return;
    end
    if (cross_drained_time[far][host] > 0 &&
        $time < cross_drained_time[far][host] + cross_wire(far))
      cross_after[die][host]++;
    while (cross_tlp_times[die][host].size() > 0 &&
           cross_tlp_times[die][host][0] + cross_wire(die) <= $time)
      void'(cross_tlp_times[die][host].pop_front());
    cross_tlp_times[die][host].push_back($time);
  endfunction

  function automatic void cross_decode(input int die, input byte unsigned flit[256]);
    logic [127:0] head = flit_slot(flit, 0);
    int seq = int'(head[11:2]);
    int distance = (seq - cross_last_seq[die] + 1024) % 1024;
    bit pad = 0;
    if (head[1:0] != FLIT_DATA) return;
    if (cross_last_seq[die] >= 0 && (distance == 0 || distance >= 512)) return;
    if (cross_last_seq[die] >= 0 && distance > 1) cross_left[die] = 0;
    cross_last_seq[die] = seq;
    for (int s = 1; s < FlitSlots; s++) begin
      logic [127:0] slot = flit_slot(flit, s);
      logic [31:0] prefix = slot[31:0];
      if (s % BeatSlots == 0) pad = 0;
      if (cross_left[die] > 0) begin
        cross_left[die]--;
        continue;
      end
      if (pad) continue;
      if (prefix == '0) begin
        pad = 1;
        continue;
      end
      if (prefix[31:26] != '0) begin
        cross_garbled++;
        if (cross_garbled == 1)
          tb_error($sformatf("die %s flit %0d slot %0d: prefix %08h has reserved bits set",
                             die_name(die), seq, s, prefix));
      end
      if (cross_trace && prefix[3:2] == 2'd2 && (prefix[1:0] == PFX_TLP || prefix[1:0] == PFX_CTRL))
        $display("%0t die %s seq %0d slot %0d prefix %08h ctrl %0d", $time, die_name(die), seq, s,
                 prefix, (prefix[1:0] == PFX_CTRL) ? int'(slot[36:32]) : -1);
      if (prefix[1:0] == PFX_TLP) begin
        cross_left[die] = g_die[0].u_mon.segment_slots(prefix);
        if (!prefix[17]) cross_note(die, int'(prefix[3:2]), 0);
      end else if (prefix[1:0] == PFX_CTRL && int'(slot[35:32]) == CTRL_DRAINED) begin
        cross_note(die, int'(prefix[3:2]), 1);
      end
    end
  endfunction

  task automatic cross_watch(input int die);
    byte unsigned flit[256];
    forever begin
      if (die == 0) begin
        @(g_die[0].u_mon.flit_good);
        flit = g_die[0].u_mon.good_flit;
      end else begin
        @(g_die[1].u_mon.flit_good);
        flit = g_die[1].u_mon.good_flit;
      end
      cross_decode(die, flit);
    end
  endtask

  task automatic cross_watch_start();
    if (cross_watching) return;
    cross_watching = 1;
    cross_trace = $test$plusargs("cross_trace");
    if (CTRL_DRAINED != 5 || CTRL_STOPPED != 6)
      tb_error($sformatf("CTRL types DRAINED %0d and STOPPED %0d, the flit format gives 5 and 6",
                         CTRL_DRAINED, CTRL_STOPPED));
    fork
      cross_watch(0);
      cross_watch(1);
    join_none
  endtask

  function automatic int cross_count(input int die, input int host);
    return cross_before[die][host] + cross_after[die][host];
  endfunction

  function automatic int cross_count_after(input int die, input int host);
    return cross_after[die][host];
  endfunction

  // Host 2 of the late die reads from the early die, whose function answers after 800 cycles. The
  // late die sends the last ANSWERED and so the first DRAINED, and its STOPPED then waits two wire
  // delays for the early DRAINED. When the late DRAINED shows on the lanes, both controllers spend
  // P credits they were given before the P hold. The late die's writes are granted after its own
  // DRAINED, so its STOPPED must be flagged and the drained round repeated. The early die's writes
  // cross that DRAINED on the wire and each must arrive exactly once.
  task automatic test_quiesce_cross_count();
    int host = 2;
    int writes = 6;
    int reads = 4;
    int cycles;
    int crossed_total = 0;
    int late_total = 0;
    set_word_delay(100);
    bring_up();
    audit_decode_start();
    cross_watch_start();
    for (int round = 0; round < 3; round++) begin
      int late = round % 2;
      int early = 1 - late;
      int delivered = sb.received_class[late][host][CLASS_P];
      int granted = audit_granted_after_drained[late][host];
      int flagged = audit_flagged_stopped[late][host];
      int crossed = cross_count(early, host);
      int drained_late = ctrl_sent[late][host][CTRL_DRAINED];
      int drained_early = ctrl_sent[early][host][CTRL_DRAINED];
      time drained_at = audit_drained_time[late][host];
      bit pushed = 0;
      get_host(late, host).cpl_delay = 1;
      get_host(early, host).cpl_delay = 800;
      queue_full_rate(4'hb, 4'h0, 300);
      wait_core(0, 1000);
      plan_traffic(late, host, reads, PLAN_READS, 64);
      wait_core(0, 300);

      fork
        quiesce_host(host, 1, 1, cycles);
        begin
          int waited = 0;
          while (audit_drained_time[late][host] == drained_at && waited < ReconfigQuiesceLimit) begin
            wait_core(late);
            waited++;
          end
          if (audit_drained_time[late][host] != drained_at) begin
            fork
              plan_traffic(early, host, writes, PLAN_WRITES, 64);
              plan_traffic(late, host, writes, PLAN_WRITES, 64);
            join
            pushed = 1;
          end
        end
      join
      drain(300_000);

      granted = audit_granted_after_drained[late][host] - granted;
      flagged = audit_flagged_stopped[late][host] - flagged;
      crossed = cross_count(early, host) - crossed;
      delivered = sb.received_class[late][host][CLASS_P] - delivered;
      drained_late = ctrl_sent[late][host][CTRL_DRAINED] - drained_late;
      drained_early = ctrl_sent[early][host][CTRL_DRAINED] - drained_early;
      crossed_total += crossed;
      late_total += granted;
      $display("round %0d: die %s reads late, host 2 TLPs of die %s on the wire with die %s's DRAINED %0d (before %0d, after %0d in all), die %s TLPs after its DRAINED %0d, flagged STOPPED %0d, DRAINED sent A %0d B %0d, writes delivered %0d of %0d",
               round, die_name(late), die_name(early), die_name(late), crossed,
               cross_before[early][host], cross_after[early][host], die_name(late), granted,
               flagged, (late == 0) ? drained_late : drained_early,
               (late == 0) ? drained_early : drained_late, delivered, pushed ? writes : 0);
      if (!pushed) tb_error($sformatf("die %s sent no DRAINED for host 2", die_name(late)));
      if (crossed == 0)
        tb_error($sformatf("no host 2 TLP of die %s was on the wire with die %s's DRAINED",
                           die_name(early), die_name(late)));
      if (granted == 0)
        tb_error($sformatf("no host 2 TLP of die %s followed its DRAINED", die_name(late)));
      if (flagged == 0)
        tb_error($sformatf("die %s sent no flagged STOPPED after a TLP followed its DRAINED",
                           die_name(late)));
      if (drained_late < 2 || drained_early < 2)
        tb_error($sformatf("the flagged quiesce was not repeated, DRAINED sent %0d and %0d times",
                           drained_late, drained_early));
      if (delivered != writes)
        tb_error($sformatf("%0d host 2 writes of die %s arrived for the %0d sent across the DRAINED",
                           delivered, die_name(early), writes));
    end
    $display("host 2: %0d TLPs crossed a far DRAINED, %0d followed their own die's DRAINED",
             crossed_total, late_total);
    for (int d = 0; d < NumDies; d++) get_host(d, host).cpl_delay = 2;
    host_strict_traffic(host, 200);
  endtask

  // host-down exchanges after quiesces, both dies use the epoch that DOWN_ACK carried, with the
  // STOPPED and DOWN_ACK flits hit on the wire
  task automatic test_epoch_down_ack();
    int host = 1;
    int cycles;
    set_word_delay(20);
    bring_up();
    audit_decode_start();
    sb.loss_allowed[0][host] = 1;
    sb.loss_allowed[1][host] = 1;
    for (int round = 0; round < 2; round++) begin
      int die = round;
      int acks = audit_down_acks[1-die][host];
      int corrupted = corrupted_flits[1-die];
      plan_all(100, PLAN_RANDOM);
      wait_core(0, 1000);

      // the first STOPPED of the quiesce each way and the DOWN_ACK arrive on their third copy
      corrupt_rule(0, PFX_CTRL, host, CTRL_STOPPED, 1, 2);
      corrupt_rule(1, PFX_CTRL, host, CTRL_STOPPED, 1, 2);
      quiesce_host(host, 1, 1, cycles);
      wait_core(0, 500);
      corrupt_rule(1 - die, PFX_CTRL, host, CTRL_DOWN_ACK, 1, 2);
      corrupted = corrupted_flits[1-die];
      hot_reset_pulse(die, host);
      wait_tunnel(host, cycles);
      wait_core(0, 3000);
      corrupt_stop();
      if (corrupted_flits[1-die] == corrupted)
        tb_error($sformatf("no DOWN_ACK flit from die %s was corrupted", die_name(1 - die)));
      $display("round %0d: die %s DOWN_ACKs %0d, epoch %0d; updates for host %0d in that epoch A %0d B %0d",
               round, die_name(1 - die), audit_down_acks[1-die][host] - acks,
               audit_down_ack_epoch[1-die][host], host, audit_epoch_checked[0][host],
               audit_epoch_checked[1][host]);
      if (audit_down_acks[1-die][host] == acks)
        tb_error($sformatf("die %s sent no DOWN_ACK for host %0d", die_name(1 - die), host));
      for (int d = 0; d < NumDies; d++) begin
        if (audit_epoch_checked[d][host] == 0)
          tb_error($sformatf("die %s sent no credit update for host %0d after the DOWN_ACK",
                             die_name(d), host));
        audit_epoch_checked[d][host] = 0;
      end
      drain(250_000);
      host_strict_traffic(host, 100);
      sb.loss_allowed[0][host] = 1;
      sb.loss_allowed[1][host] = 1;
    end
    sb.allow_loss(0);
  endtask

  // completions queued toward die A host 0 when it goes down are dropped, and their credits return
  task automatic test_cpl_drop_host_down();
    lbn_tb_host_ctl root = get_host(0, 0);
    lbn_tb_host_ctl function_host = get_host(1, 0);
    int cycles;
    int queued;
    int init_hdr;
    int init_data;
    for (int c = 0; c < NumClasses; c++) begin
      root.egr_cred_hdr_init[c]  = 2;
      root.egr_cred_data_init[c] = 32;
    end
    bring_up();
    init_hdr  = function_host.ing_cred_hdr[CLASS_CPL];
    init_data = function_host.ing_cred_data[CLASS_CPL];
    sb.loss_allowed[0][0] = 1;
    sb.loss_allowed[1][0] = 1;

    // die A host 0 takes nothing, so die B's answers back up into both dies
    root.hold_credits = 1;
    plan_traffic(0, 0, 200, PLAN_READS, 256);
    wait_core(0, 8000);
    queued = audit_cpl_offered_in[1][0] - audit_cpl_taken[0][0];
    for (int c = 0; c < NumClasses; c++) begin
      root.egr_cred_hdr_init[c]  = 0;
      root.egr_cred_data_init[c] = 0;
    end
    root.send_queue.delete();
    hot_reset_pulse(0, 0);
    root.send_queue.delete();
    root.hold_credits = 0;
    audit_cpl_window[0][0] = 1;
    wait_tunnel(0, cycles);
    wait_core(0, 5000);
    audit_cpl_window[0][0] = 0;
    $display("die A host 0: %0d completions taken by die B and not delivered at the hot reset, %0d delivered after it",
             queued, audit_cpl_in_window[0][0]);
    if (queued <= 0) tb_error("no completion was queued toward die A host 0 at its hot reset");
    if (audit_cpl_in_window[0][0] != 0)
      tb_error($sformatf("%0d completions for requests from before the hot reset reached die A host 0",
                         audit_cpl_in_window[0][0]));
    drain(150_000);
    if (function_host.ing_cred_hdr[CLASS_CPL] != init_hdr ||
        function_host.ing_cred_data[CLASS_CPL] != init_data)
      tb_error($sformatf("die B host 0 Cpl ingress credits %0d/%0d after the drop, %0d/%0d at link-up",
                         function_host.ing_cred_hdr[CLASS_CPL],
                         function_host.ing_cred_data[CLASS_CPL], init_hdr, init_data));
    host_strict_traffic(0, 150);
  endtask

  // After a quiesce that activates a smaller ingress P partition on die B host 2, the host still
  // spends the credits of the old one, and the ingress must hold every TLP they cover until
  // host_link_up next rises.
  task automatic test_partition_old_credits();
    int host = 2;
    int new_hdr = 24;
    int new_data = 128;
    int old_hdr;
    int cycles;
    int peak = 0;
    lbn_tb_host_ctl sender = get_host(1, host);
    lbn_tb_host_ctl receiver = get_host(0, host);
    receiver.egr_cred_hdr_init[CLASS_P]  = 2;
    receiver.egr_cred_data_init[CLASS_P] = 32;
    bring_up();
    old_hdr = int'(host_ing_cred_hdr_init[1][host][CLASS_P]);
    reg_write(1, host_reg(host, ReconfigIngRingP), (new_data << 16) | new_hdr);
    reg_write(1, RegCommit, 1);
    plan_traffic(0, 0, 300, PLAN_WRITES);
    plan_traffic(1, 3, 300, PLAN_WRITES);
    quiesce_host(host, 1, 1, cycles);

    // die A host 2 takes nothing, so die B's ingress ring for host 2 fills on the old credits
    receiver.hold_credits = 1;
    plan_traffic(1, host, 200, PLAN_WRITES, 64);
    cycles = 0;
    while (sender.send_queue.size() > 0 && cycles < 20_000) begin
      wait_core(1);
      cycles++;
      if (old_hdr - sender.ing_cred_hdr[CLASS_P] > peak) peak = old_hdr - sender.ing_cred_hdr[CLASS_P];
    end
    $display("die B host 2: %0d P header credits of the old partition (%0d) in use at once after the quiesce, new partition %0d",
             peak, old_hdr, new_hdr);
    if (int'(host_ing_cred_hdr_init[1][host][CLASS_P]) != old_hdr)
      tb_error("die B host 2 P credit init changed while the host was up");
    if (peak <= new_hdr)
      tb_error($sformatf("die B host 2 held at most %0d P credits, not more than the new partition",
                         peak));
    receiver.hold_credits = 0;
    drain(250_000);

    // the new partition is advertised at the next link-up
    sb.loss_allowed[0][host] = 1;
    sb.loss_allowed[1][host] = 1;
    hot_reset_pulse(1, host);
    wait_tunnel(host, cycles);
    wait_core(1, 4);
    if (int'(host_ing_cred_hdr_init[1][host][CLASS_P]) != new_hdr ||
        int'(host_ing_cred_data_init[1][host][CLASS_P]) != new_data)
      tb_error($sformatf("die B host 2 advertises P credits %0d/%0d after link-up, partition is %0d/%0d",
                         host_ing_cred_hdr_init[1][host][CLASS_P],
                         host_ing_cred_data_init[1][host][CLASS_P], new_hdr, new_data));
    drain(250_000);
    host_strict_traffic(host, 200);
  endtask

  // The runners and decoder of the reconfiguration tests are already running here, because
  // run_reconfig_test starts them before it looks at the name.
  task automatic run_audit_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "idle_kind_crc": fork test_idle_kind_crc(); join
      "sod_lost": fork test_sod_lost(); join
      "retrain_far_once": fork test_retrain_far_once(0); join
      "retrain_far_bit": fork test_retrain_far_once(1); join
      "nak_in_replay": fork test_nak_in_replay(); join
      "np_2048_sizes": fork test_np_2048_sizes(); join
      "burst_whole_replay": fork test_burst_whole_replay(); join
      "quiesce_cross_count": fork test_quiesce_cross_count(); join
      "epoch_down_ack": fork test_epoch_down_ack(); join
      "cpl_drop_host_down": fork test_cpl_drop_host_down(); join
      "partition_old_credits": fork test_partition_old_credits(); join
      default: found = 1'b0;
    endcase
  endtask
