`timescale 1ps / 1ps

module lbn_host_state_tb;

  import lbn_pkg::*;

  localparam int CLK_PERIOD = 1875;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int STEP_LIMIT = 20000;
  localparam int DRAIN_TIME = 300;
  localparam int OUTSTANDING_READS = 20;
  localparam int RANDOM_QUIESCES = 12;
  localparam int unsigned SEED = 32'h4057_a7e1;
  localparam int Dies = 2;
  localparam int TxRandom = 0;
  localparam int TxHold = 1;
  localparam int TxTake = 2;

  typedef struct {
    bit        is_tlp;
    int        host;
    ctrl_msg_t msg;
    longint    due;
  } item_t;

  logic                           clk;
  logic                           rst_n;
  longint                         cycle;

  // dut connections, one set per die
  logic                           link_up       [Dies];
  logic                           link_reset    [Dies];
  logic       [NumHosts-1:0]      host_link_up  [Dies];
  logic       [NumHosts-1:0]      host_hot_reset[Dies];
  logic       [NumHosts-1:0]      far_link_up   [Dies];
  logic       [NumHosts-1:0]      far_hot_reset [Dies];
  host_ctrl_t [NumHosts-1:0]      hs_ctrl       [Dies];
  host_stat_t [NumHosts-1:0]      hs_stat       [Dies];
  logic                           dfr_valid     [Dies];
  ctrl_msg_t                      dfr_msg       [Dies];
  logic                           pk_valid      [Dies];
  logic                           pk_ready      [Dies];
  ctrl_msg_t                      pk_msg        [Dies];
  logic       [NumHosts-1:0]      quiesce_req   [Dies];
  logic       [NumHosts-1:0][1:0] rg_state      [Dies];
  logic       [NumHosts-1:0]      np_owed       [Dies];
  logic       [NumHosts-1:0]      abandon       [Dies];

  for (genvar d = 0; d < Dies; d++) begin : g_die
    lbn_host_state u_dut (
        .clk               (clk),
        .rst_n             (rst_n),
        .link_up           (link_up[d]),
        .link_reset        (link_reset[d]),
        .cfg_drain_time    (16'(DRAIN_TIME)),
        .host_link_up      (host_link_up[d]),
        .host_hot_reset    (host_hot_reset[d]),
        .host_far_link_up  (far_link_up[d]),
        .host_far_hot_reset(far_hot_reset[d]),
        .hs_ctrl           (hs_ctrl[d]),
        .hs_stat           (hs_stat[d]),
        .ing_hs_np_owed    (np_owed[d]),
        .hs_ing_abandon    (abandon[d]),
        .dfr_hs_ctrl_valid (dfr_valid[d]),
        .dfr_hs_ctrl       (dfr_msg[d]),
        .hs_pk_ctrl_valid  (pk_valid[d]),
        .pk_hs_ctrl_ready  (pk_ready[d]),
        .hs_pk_ctrl        (pk_msg[d]),
        .rg_hs_quiesce_req (quiesce_req[d]),
        .hs_rg_state       (rg_state[d])
    );
  end

  // die models: ingress queue, egress ring, tracker, traffic source
  item_t chan                [Dies][       $];
  int    ing_q               [Dies][NumHosts];
  int    egr_tlp             [Dies][NumHosts];
  int    egr_ca              [Dies][NumHosts];
  int    trk_out             [Dies][NumHosts];
  int    ca_pending          [Dies][NumHosts];
  int    extra_credits       [Dies][NumHosts];
  int    traffic_pct         [Dies][NumHosts];
  bit    drain_on            [Dies][NumHosts];
  bit    expired_over        [Dies][NumHosts];
  bit    quarantine          [Dies][NumHosts];
  bit    open_tlp            [Dies][NumHosts];
  bit    hold_rx             [Dies];
  int    tx_mode             [Dies];
  bit    down_open           [Dies][NumHosts];
  bit    ack_seen            [Dies][NumHosts];
  bit    ack_epoch           [Dies][NumHosts];
  bit    lost_open           [Dies][NumHosts];
  bit    lost_epoch          [Dies][NumHosts];
  bit    lost_mute           [Dies][NumHosts];
  bit    lost_mute_arm       [Dies][NumHosts];
  int    far_resets          [Dies][NumHosts];
  bit    far_reset_q         [Dies][NumHosts];
  bit    cm_epoch            [Dies][NumHosts];
  bit    granted             [Dies][NumHosts];
  int    generated           [Dies][NumHosts];
  int    delivered           [Dies][NumHosts];
  int    dropped             [Dies][NumHosts];
  int    flushed             [Dies][NumHosts];
  int    reinits             [Dies][NumHosts];
  int    far_losts           [Dies][NumHosts];
  int    local_downs         [Dies][NumHosts];
  int    sent_count          [Dies][NumHosts] [16];
  bit    last_sent_flag      [Dies][NumHosts] [16];
  int    max_latency;
  bit    strict_quiesce;
  int    inject_after_drained[Dies][NumHosts];
  int    owed_nps            [Dies][NumHosts];
  int    abandons            [Dies][NumHosts];
  int    late_aborts         [Dies][NumHosts];
  int    egr_flush_cycles    [Dies][NumHosts];
  int    port_tlp            [Dies][NumHosts];
  int    port_ca             [Dies][NumHosts];
  longint down_taken_cycle   [Dies][NumHosts];
  longint down_seen_cycle    [Dies][NumHosts];
  string only;
  int    ctl_writes          [Dies][NumHosts];
  int    ctl_cpls            [Dies][NumHosts];
  longint cpl_due            [Dies][NumHosts] [$];
  bit    far_report          [Dies][NumHosts];

  task automatic fail(input string reason);
    $display("FAIL lbn_host_state_tb: %s (cycle %0d)", reason, cycle);
    $fatal(1, reason);
  endtask

  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2) clk = ~clk;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    fail("watchdog expired");
  end

  function automatic bit tlp_in_flight(input int to_die, input int host);
    foreach (chan[1-to_die][i]) begin
      if (chan[1-to_die][i].is_tlp && chan[1-to_die][i].host == host) return 1'b1;
    end
    return 1'b0;
  endfunction

  // status seen by the duts
  always_comb begin
    for (int d = 0; d < Dies; d++) begin
      for (int h = 0; h < NumHosts; h++) begin
        hs_stat[d][h].open_tlp         = open_tlp[d][h];
        hs_stat[d][h].ing_empty        = (ing_q[d][h] == 0) && (owed_nps[d][h] == 0);
        np_owed[d][h]                  = (owed_nps[d][h] != 0);
        hs_stat[d][h].egr_empty        = (egr_tlp[d][h] == 0) && (egr_ca[d][h] == 0);
        hs_stat[d][h].trk_sent_empty   = (trk_out[d][h] == 0) && (ca_pending[d][h] == 0);
        hs_stat[d][h].granted          = granted[d][h];
        hs_stat[d][h].trk_expired_over = expired_over[d][h];
        hs_stat[d][h].trk_quarantine   = quarantine[d][h];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int d = 0; d < Dies; d++) begin
        chan[d].delete();
        dfr_valid[d] <= 1'b0;
        pk_ready[d]  <= 1'b0;
        for (int h = 0; h < NumHosts; h++) begin
          granted[d][h]  <= 1'b0;
          cm_epoch[d][h] = 1'b0;
        end
      end
    end else begin
      cycle <= cycle + 1;
      for (int d = 0; d < Dies; d++) begin
        // ctrl message into the channel
        if (pk_valid[d] && pk_ready[d]) begin
          int h;
          int t;
          h = int'(pk_msg[d].host);
          t = int'(pk_msg[d].payload.msg_type);
          if (t == int'(CTRL_DOWN_ACK) && !far_hot_reset[d][h]) begin
            fail($sformatf("die %0d host %0d sent DOWN_ACK before raising far hot reset", d, h));
          end
          if (t == int'(CTRL_HOST_DOWN)) begin
            down_open[d][h] = 1'b1;
            down_taken_cycle[d][h] = cycle;
          end
          if (t == int'(CTRL_DOWN_ACK) && pk_msg[d].payload.flag) lost_mute_arm[d][h] = 1'b1;
          if (t != int'(CTRL_DOWN_ACK) && pk_msg[d].payload.epoch) begin
            fail($sformatf("die %0d host %0d sent an epoch outside DOWN_ACK", d, h));
          end
          sent_count[d][h][t]++;
          last_sent_flag[d][h][t] = pk_msg[d].payload.flag;
          if (t == int'(CTRL_QUIESCE)) far_report[d][h] = 1'b0;
          chan[d].push_back('{is_tlp: 1'b0, host: h, msg: pk_msg[d],
                            due: cycle + 2 + $urandom_range(max_latency)});
          if (t == int'(CTRL_DRAINED) && inject_after_drained[d][h] > 0) begin
            ing_q[d][h] += inject_after_drained[d][h];
            generated[d][h] += inject_after_drained[d][h];
            inject_after_drained[d][h] = 0;
          end
        end
        // the packer takes messages at random, never, or always
        if (tx_mode[d] == TxHold) pk_ready[d] <= 1'b0;
        else if (tx_mode[d] == TxTake) pk_ready[d] <= 1'b1;
        else pk_ready[d] <= ($urandom_range(3) != 0);

        for (int h = 0; h < NumHosts; h++) begin
          // grants go behind anything accepted in the same cycle; link credits
          // exist only while both credit managers have the same epoch for the
          // host and neither has muted its credit updates
          granted[d][h] <= 1'b0;
          if (hs_ctrl[d][h].up && hs_ctrl[d][h].arb_hold == '0 && ing_q[d][h] > 0 &&
              !hs_ctrl[d][h].credit_mute && !hs_ctrl[1-d][h].credit_mute &&
              (cm_epoch[d][h] == cm_epoch[1-d][h]) && $urandom_range(
                  1
              ) == 1) begin
            ing_q[d][h]--;
            granted[d][h] <= 1'b1;
            chan[d].push_back('{is_tlp: 1'b1, host: h, msg: '0,
                              due: cycle + 2 + $urandom_range(max_latency)});
          end

          // traffic source within released credits
          if (hs_ctrl[d][h].ing_accept && !hs_ctrl[d][h].ing_flush && $urandom_range(
                  99
              ) < traffic_pct[d][h]) begin
            if (!hs_ctrl[d][h].stop_req_credits) begin
              ing_q[d][h]++;
              generated[d][h]++;
            end else if (extra_credits[d][h] > 0) begin
              extra_credits[d][h]--;
              ing_q[d][h]++;
              generated[d][h]++;
            end
          end
          if (hs_ctrl[d][h].ing_flush) begin
            flushed[d][h] += ing_q[d][h];
            ing_q[d][h] = 0;
          end

          // P credits only while the far die owes no answer, going by its last report
          if (hs_ctrl[d][h].stop_posted_credits &&
              !(hs_ctrl[d][h].stop_req_credits && far_report[d][h])) begin
            fail($sformatf("die %0d host %0d holds P credits without a report from the far die",
                           d, h));
          end
          if (!hs_ctrl[d][h].up) far_report[d][h] = 1'b0;
          if (dfr_valid[d] && dfr_msg[d].host == HostW'(h)) begin
            if (dfr_msg[d].payload.msg_type == CTRL_QUIESCE && hs_ctrl[d][h].arb_hold == '0) begin
              far_report[d][h] = 1'b0;
            end
            if (dfr_msg[d].payload.msg_type inside {CTRL_DRAINED, CTRL_ANSWERED}) begin
              far_report[d][h] = !dfr_msg[d].payload.flag;
            end
          end

          // controller queue, a completion never passes an earlier write
          if (hs_ctrl[d][h].ing_accept && !hs_ctrl[d][h].ing_flush) begin
            if (ctl_writes[d][h] > 0) begin
              if (!hs_ctrl[d][h].stop_posted_credits) begin
                ctl_writes[d][h]--;
                ing_q[d][h]++;
                generated[d][h]++;
              end
            end else if (ctl_cpls[d][h] > 0) begin
              ctl_cpls[d][h]--;
              ing_q[d][h]++;
              generated[d][h]++;
              cpl_due[1-d][h].push_back(cycle + 30);
            end
          end
          if (cpl_due[d][h].size() > 0 && cpl_due[d][h][0] <= cycle) begin
            void'(cpl_due[d][h].pop_front());
            if (trk_out[d][h] > 0) trk_out[d][h]--;
          end

          // the ingress answers its owed requests when the drain abandons them
          if (abandon[d][h]) begin
            abandons[d][h]++;
            late_aborts[d][h] += owed_nps[d][h];
            egr_ca[d][h] += owed_nps[d][h];
            owed_nps[d][h] = 0;
          end
          if (hs_ctrl[d][h].egr_flush) egr_flush_cycles[d][h]++;

          // egress toward the local host
          if (hs_ctrl[d][h].egr_flush) begin
            egr_tlp[d][h] = 0;
            egr_ca[d][h]  = 0;
          end else if (drain_on[d][h] && $urandom_range(2) == 0) begin
            if (egr_ca[d][h] > 0) begin
              egr_ca[d][h]--;
              port_ca[d][h]++;
            end else if (egr_tlp[d][h] > 0) begin
              egr_tlp[d][h]--;
              port_tlp[d][h]++;
            end
          end

          // tracker, a link reset aborts every outstanding read on its own
          if (link_reset[d]) begin
            ca_pending[d][h] += trk_out[d][h];
            trk_out[d][h]   = 0;
            down_open[d][h] = 1'b0;
            ack_seen[d][h]  = 1'b0;
            lost_open[d][h] = 1'b0;
            lost_mute[d][h] = 1'b0;
          end
          if (hs_ctrl[d][h].far_lost) begin
            far_losts[d][h]++;
            ca_pending[d][h] += trk_out[d][h];
            trk_out[d][h] = 0;
          end
          if (hs_ctrl[d][h].local_down) begin
            local_downs[d][h]++;
            trk_out[d][h]    = 0;
            ca_pending[d][h] = 0;
          end
          if (ca_pending[d][h] > 0 && $urandom_range(1) == 1) begin
            ca_pending[d][h]--;
            egr_ca[d][h]++;
          end

          if (far_hot_reset[d][h] && !far_reset_q[d][h]) far_resets[d][h]++;
          far_reset_q[d][h] = far_hot_reset[d][h];

          // A flagged DOWN_ACK received while up mutes the receiver until the reinit at the
          // end of its drain, which comes after its aborts left and takes the carried epoch.
          // The sender stays muted from that DOWN_ACK until it receives HOST_UP.
          if (lost_open[d][h] && !hs_ctrl[d][h].credit_mute) begin
            fail($sformatf("die %0d host %0d credit updates not muted after a flagged DOWN_ACK",
                           d, h));
          end
          if (lost_open[d][h] && hs_ctrl[d][h].reinit) begin
            if (hs_ctrl[d][h].epoch != lost_epoch[d][h]) begin
              fail($sformatf("die %0d host %0d did not take the flagged DOWN_ACK epoch", d, h));
            end
            if (egr_ca[d][h] != 0 || ca_pending[d][h] != 0 || trk_out[d][h] != 0) begin
              fail($sformatf("die %0d host %0d reinit before the aborts of a flagged DOWN_ACK",
                             d, h));
            end
            if (!far_hot_reset[d][h]) begin
              fail($sformatf("die %0d host %0d reinit after a flagged DOWN_ACK without far hot reset",
                             d, h));
            end
            lost_open[d][h] = 1'b0;
          end
          if (dfr_valid[d] && dfr_msg[d].host == HostW'(h) &&
              dfr_msg[d].payload.msg_type == CTRL_HOST_UP) begin
            lost_mute[d][h] = 1'b0;
          end
          if (dfr_valid[d] && dfr_msg[d].host == HostW'(h) &&
              dfr_msg[d].payload.msg_type == CTRL_HOST_DOWN) begin
            down_seen_cycle[d][h] = cycle;
          end
          if (lost_mute[d][h] && !hs_ctrl[d][h].credit_mute) begin
            fail($sformatf("die %0d host %0d unmuted after a flagged DOWN_ACK before HOST_UP", d,
                           h));
          end
          if (lost_mute_arm[d][h]) begin
            lost_mute[d][h] = 1'b1;
            lost_mute_arm[d][h] = 1'b0;
          end
          if (dfr_valid[d] && dfr_msg[d].host == HostW'(h) &&
              dfr_msg[d].payload.msg_type == CTRL_DOWN_ACK && dfr_msg[d].payload.flag &&
              hs_ctrl[d][h].up) begin
            lost_open[d][h]  = 1'b1;
            lost_epoch[d][h] = dfr_msg[d].payload.epoch;
          end

          // credit updates stay muted from HOST_DOWN to the reinit after DOWN_ACK,
          // which takes the epoch that the DOWN_ACK carried
          if (down_open[d][h] && !hs_ctrl[d][h].credit_mute) begin
            fail($sformatf("die %0d host %0d credit updates not muted after HOST_DOWN", d, h));
          end
          if (hs_ctrl[d][h].reinit && ack_seen[d][h]) begin
            if (hs_ctrl[d][h].epoch != ack_epoch[d][h]) begin
              fail($sformatf("die %0d host %0d did not take the DOWN_ACK epoch", d, h));
            end
            down_open[d][h] = 1'b0;
            ack_seen[d][h]  = 1'b0;
          end
          if (hs_ctrl[d][h].far_lost || hs_ctrl[d][h].local_down) quarantine[d][h] = 1'b0;

          if (link_reset[d]) cm_epoch[d][h] = 1'b0;
          if (hs_ctrl[d][h].reinit) begin
            cm_epoch[d][h] = hs_ctrl[d][h].epoch;
            reinits[d][h]++;
            if (strict_quiesce) begin
              if (egr_tlp[d][h] != 0 || tlp_in_flight(d, h)) begin
                fail($sformatf(
                     "die %0d host %0d reinit with TLPs left (egress %0d, in flight %0d)",
                     d,
                     h,
                     egr_tlp[d][h],
                     tlp_in_flight(
                         d, h
                     ),
                     reinits[d][h],
                     reinits[1-d][h]
                     ));
              end
            end
          end
          if (far_hot_reset[d][h] && (egr_ca[d][h] != 0 || ca_pending[d][h] != 0) &&
              drain_on[d][h]) begin
            fail($sformatf("die %0d host %0d far hot reset before its aborts left", d, h));
          end
        end

        // delivery from the far die, one item per cycle
        dfr_valid[d] <= 1'b0;
        if (chan[1-d].size() > 0 && chan[1-d][0].due <= cycle && !hold_rx[d]) begin
          item_t it;
          it = chan[1-d].pop_front();
          if (!it.is_tlp && it.msg.payload.msg_type == CTRL_DOWN_ACK && !it.msg.payload.flag &&
              down_open[d][it.host]) begin
            ack_seen[d][it.host]  = 1'b1;
            ack_epoch[d][it.host] = it.msg.payload.epoch;
          end
          if (it.is_tlp) begin
            if (hs_ctrl[d][it.host].up) begin
              egr_tlp[d][it.host]++;
              delivered[1-d][it.host]++;
            end else begin
              dropped[1-d][it.host]++;
            end
          end else begin
            dfr_valid[d] <= 1'b1;
            dfr_msg[d]   <= it.msg;
          end
        end
      end
    end
  end

  task automatic clear_model();
    for (int d = 0; d < Dies; d++) begin
      hold_rx[d] = 1'b0;
      tx_mode[d] = TxRandom;
      for (int h = 0; h < NumHosts; h++) begin
        ing_q[d][h] = 0;
        egr_tlp[d][h] = 0;
        egr_ca[d][h] = 0;
        trk_out[d][h] = 0;
        ca_pending[d][h] = 0;
        extra_credits[d][h] = 0;
        traffic_pct[d][h] = 0;
        drain_on[d][h] = 1'b1;
        expired_over[d][h] = 1'b0;
        quarantine[d][h] = 1'b0;
        open_tlp[d][h] = 1'b0;
        down_open[d][h] = 1'b0;
        ack_seen[d][h] = 1'b0;
        lost_open[d][h] = 1'b0;
        lost_mute[d][h] = 1'b0;
        lost_mute_arm[d][h] = 1'b0;
        far_resets[d][h] = 0;
        generated[d][h] = 0;
        delivered[d][h] = 0;
        dropped[d][h] = 0;
        flushed[d][h] = 0;
        reinits[d][h] = 0;
        far_losts[d][h] = 0;
        local_downs[d][h] = 0;
        inject_after_drained[d][h] = 0;
        owed_nps[d][h] = 0;
        abandons[d][h] = 0;
        late_aborts[d][h] = 0;
        egr_flush_cycles[d][h] = 0;
        port_tlp[d][h] = 0;
        port_ca[d][h] = 0;
        down_taken_cycle[d][h] = -1;
        down_seen_cycle[d][h] = -1;
        ctl_writes[d][h] = 0;
        ctl_cpls[d][h] = 0;
        cpl_due[d][h].delete();
        far_report[d][h] = 1'b0;
        for (int t = 0; t < 16; t++) begin
          sent_count[d][h][t] = 0;
          last_sent_flag[d][h][t] = 1'b0;
        end
      end
    end
  endtask

  function automatic bit all_up(input int host);
    for (int d = 0; d < Dies; d++) begin
      if (!(hs_ctrl[d][host].up && hs_ctrl[d][host].ing_accept && far_link_up[d][host] &&
            rg_state[d][host] == 2'd1 && !far_hot_reset[d][host])) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic wait_all_up(input int host, input string what);
    int n = 0;
    while (!all_up(
        host
    )) begin
      @(posedge clk);
      n++;
      if (n > STEP_LIMIT) fail($sformatf("%s: host %0d not up on both dies", what, host));
    end
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // idle the link so that nothing is left in flight
  task automatic settle();
    int n = 0;
    while (chan[0].size() != 0 || chan[1].size() != 0 || pk_valid[0] || pk_valid[1]) begin
      @(posedge clk);
      n++;
      if (n > STEP_LIMIT) fail("channel does not settle");
    end
    wait_cycles(20);
  endtask

  task automatic check_epochs(input string what);
    for (int h = 0; h < NumHosts; h++) begin
      if (hs_ctrl[0][h].epoch != hs_ctrl[1][h].epoch) begin
        fail($sformatf("%s: host %0d epochs differ", what, h));
      end
      if (reinits[0][h] != reinits[1][h]) begin
        fail($sformatf(
             "%s: host %0d reinit count %0d on die 0 and %0d on die 1",
             what,
             h,
             reinits[0][h],
             reinits[1][h]
             ));
      end
    end
  endtask

  task automatic check_untouched(input int host, input string what);
    for (int d = 0; d < Dies; d++) begin
      if (reinits[d][host] != 0 || far_losts[d][host] != 0 || local_downs[d][host] != 0) begin
        fail($sformatf(
             "%s: host %0d on die %0d was disturbed (reinit %0d, far_lost %0d, local_down %0d)",
             what,
             host,
             d,
             reinits[d][host],
             far_losts[d][host],
             local_downs[d][host]
             ));
      end
      if (!all_up(host)) fail($sformatf("%s: host %0d left UP", what, host));
    end
  endtask

  task automatic reset_duts();
    rst_n <= 1'b0;
    for (int d = 0; d < Dies; d++) begin
      link_up[d]        <= 1'b0;
      link_reset[d]     <= 1'b0;
      host_link_up[d]   <= '0;
      host_hot_reset[d] <= '0;
      quiesce_req[d]    <= '0;
    end
    wait_cycles(4);
    clear_model();
    rst_n <= 1'b1;
    wait_cycles(2);
  endtask

  // tests
  task automatic test_bring_up();
    int n = 0;
    reset_duts();
    host_link_up[0] <= 4'b1111;
    wait_cycles(30);
    for (int h = 0; h < NumHosts; h++) begin
      if (hs_ctrl[0][h].up || hs_ctrl[0][h].ing_accept) fail("host up before the link");
    end
    link_up[0] <= 1'b1;
    link_up[1] <= 1'b1;
    wait_cycles(200);
    for (int h = 0; h < NumHosts; h++) begin
      if (hs_ctrl[0][h].up || far_link_up[1][h]) fail("host up with the far host down");
      if (sent_count[0][h][CTRL_HOST_UP] != 1)
        fail($sformatf(
             "HOST_UP sent %0d times for host %0d, state %0d",
             sent_count[0][h][CTRL_HOST_UP],
             h,
             rg_state[0][h]
             ));
    end
    host_link_up[1] <= 4'b1111;
    for (int h = 0; h < NumHosts; h++) wait_all_up(h, "bring-up");
    settle();
    for (int h = 0; h < NumHosts; h++) begin
      for (int d = 0; d < Dies; d++) begin
        if (sent_count[d][h][CTRL_HOST_UP] != 1) fail("HOST_UP repeated");
        if (reinits[d][h] != 0) fail("reinit during bring-up");
      end
    end
    $display("bring-up: all hosts up on both dies");
  endtask

  task automatic test_hot_reset();
    int host = 1;
    longint lost_cycle;
    longint hot_cycle;
    clear_model();
    trk_out[1][host] = OUTSTANDING_READS;
    for (int d = 0; d < Dies; d++) traffic_pct[d][host] = 30;
    wait_cycles(300);
    host_hot_reset[0][host] <= 1'b1;
    wait_cycles(2);
    if (hs_ctrl[0][host].ing_accept || !hs_ctrl[0][host].ing_flush ||
        !hs_ctrl[0][host].egr_flush) begin
      fail("hot reset: local ingress not stopped and flushed");
    end
    for (int d = 0; d < Dies; d++) traffic_pct[d][host] = 0;
    while (far_losts[1][host] == 0) begin
      @(posedge clk);
      if (cycle > WATCHDOG_CYCLES) fail("no far_lost");
    end
    lost_cycle = cycle;
    while (!far_hot_reset[1][host]) @(posedge clk);
    hot_cycle = cycle;
    if (egr_ca[1][host] != 0 || ca_pending[1][host] != 0) fail("hot reset: aborts not drained");
    wait_cycles(300);
    if (local_downs[0][host] != 1 || far_losts[1][host] != 1)
      fail("hot reset: local_down or far_lost count");
    if (rg_state[0][host] != 2'd0 || rg_state[1][host] != 2'd0)
      fail("hot reset: not DOWN while in reset");
    if (!far_hot_reset[1][host]) fail("hot reset: far hot reset dropped early");
    host_hot_reset[0][host] <= 1'b0;
    wait_all_up(host, "hot reset rejoin");
    settle();
    check_epochs("hot reset");
    if (reinits[0][host] != 1) fail("hot reset: expected one reinit per die");
    for (int h = 0; h < NumHosts; h++) begin
      if (h != host) check_untouched(h, "hot reset");
    end
    $display("hot reset: %0d aborts left before far hot reset (%0d cycles after far_lost)",
             OUTSTANDING_READS, hot_cycle - lost_cycle);
  endtask

  task automatic test_drain_timeout();
    int host = 2;
    longint lost_cycle;
    clear_model();
    egr_tlp[1][host]  = 5;
    drain_on[1][host] = 1'b0;
    host_link_up[0][host] <= 1'b0;
    while (far_losts[1][host] == 0) @(posedge clk);
    lost_cycle = cycle;
    while (!far_hot_reset[1][host]) @(posedge clk);
    if (cycle - lost_cycle < DRAIN_TIME || cycle - lost_cycle > DRAIN_TIME + 20) begin
      fail($sformatf("drain timeout: far hot reset after %0d cycles", cycle - lost_cycle));
    end
    wait_cycles(5);
    if (egr_tlp[1][host] != 0) fail("drain timeout: egress not flushed");
    drain_on[1][host] = 1'b1;
    host_link_up[0][host] <= 1'b1;
    wait_all_up(host, "drain timeout rejoin");
    settle();
    check_epochs("drain timeout");
    $display("drain timeout: egress flushed after %0d cycles", DRAIN_TIME);
  endtask

  // The host still has an open TLP in the packer when the drain timer expires. The egress is
  // flushed at the timer, but the far hot reset and DOWN_ACK wait for the TLP to end.
  task automatic test_drain_open_tlp();
    int host = 1;
    int acks;
    int n;
    clear_model();
    egr_tlp[1][host]  = 5;
    drain_on[1][host] = 1'b0;
    open_tlp[1][host] = 1'b1;
    acks = sent_count[1][host][CTRL_DOWN_ACK];
    host_link_up[0][host] <= 1'b0;
    while (far_losts[1][host] == 0) @(posedge clk);
    wait_cycles(DRAIN_TIME + 100);
    if (egr_tlp[1][host] != 0) fail("drain with an open TLP: egress not flushed at the timer");
    if (far_hot_reset[1][host] || sent_count[1][host][CTRL_DOWN_ACK] != acks) begin
      fail("drain with an open TLP: ended before the TLP did");
    end
    open_tlp[1][host] = 1'b0;
    n = 0;
    while (!far_hot_reset[1][host]) begin
      @(posedge clk);
      if (++n > 20) fail("drain with an open TLP: no far hot reset after the TLP ended");
    end
    drain_on[1][host] = 1'b1;
    host_link_up[0][host] <= 1'b1;
    wait_all_up(host, "drain with an open TLP rejoin");
    settle();
    check_epochs("drain with an open TLP");
    $display("drain with an open TLP: far hot reset %0d cycles after the TLP ended", n);
  endtask

  // Die 0's host goes down while die 1 owes requests whose beats never come. At the timer die 1
  // abandons them instead of flushing its egress, and the drain ends once their aborts left.
  // With the egress stuck the drain ends at the second timer, which flushes the egress.
  task automatic test_drain_abandon(input int host, input bit stuck);
    string what = stuck ? "abandon with a stuck egress" : "abandon";
    longint lost_cycle;
    longint abandon_cycle;
    clear_model();
    drain_on[1][host] = !stuck;
    host_link_up[0][host] <= 1'b0;
    while (far_losts[1][host] == 0) @(posedge clk);
    lost_cycle = cycle;
    owed_nps[1][host] = 2;
    while (abandons[1][host] == 0) begin
      @(posedge clk);
      if (cycle > lost_cycle + 2 * DRAIN_TIME) fail($sformatf("%s: no abandon", what));
    end
    abandon_cycle = cycle;
    if (abandon_cycle - lost_cycle < DRAIN_TIME || abandon_cycle - lost_cycle > DRAIN_TIME + 4)
      fail($sformatf("%s: abandon %0d cycles after far_lost", what, abandon_cycle - lost_cycle));
    if (egr_flush_cycles[1][host] != 0) fail($sformatf("%s: egress flushed at the timer", what));
    while (!far_hot_reset[1][host]) begin
      @(posedge clk);
      if (cycle > lost_cycle + 3 * DRAIN_TIME) fail($sformatf("%s: drain did not end", what));
    end
    if (!stuck && cycle - abandon_cycle > 60)
      fail($sformatf("%s: drain ended %0d cycles after the abandon", what, cycle - abandon_cycle));
    if (stuck && (cycle - abandon_cycle < DRAIN_TIME || cycle - abandon_cycle > DRAIN_TIME + 20))
      fail($sformatf("%s: drain ended %0d cycles after the abandon", what, cycle - abandon_cycle));
    wait_cycles(5);
    if (stuck && egr_flush_cycles[1][host] == 0)
      fail($sformatf("%s: egress not flushed at the second timer", what));
    if (abandons[1][host] != 1 || late_aborts[1][host] != 2)
      fail($sformatf("%s: %0d abandons and %0d aborts", what, abandons[1][host],
                     late_aborts[1][host]));
    drain_on[1][host] = 1'b1;
    host_link_up[0][host] <= 1'b1;
    wait_all_up(host, what);
    settle();
    check_epochs(what);
    if (!stuck && egr_flush_cycles[1][host] != 0)
      fail($sformatf("%s: egress of die 1 flushed", what));
    $display("%s: two owed requests answered, drain ended %0d cycles after the timer", what,
             cycle - abandon_cycle);
  endtask

  // The owed beat comes shortly before the timer while the egress holds its abort. Within
  // 16 cycles the timer restarts instead of flushing the abort, earlier it flushes as before.
  task automatic test_drain_owed_window(input int host, input int lead);
    string what = $sformatf("beat %0d cycles ahead of the timer", lead);
    bit extend = (lead <= 12);
    longint lost_cycle;
    clear_model();
    drain_on[1][host] = 1'b0;
    host_link_up[0][host] <= 1'b0;
    while (far_losts[1][host] == 0) @(posedge clk);
    lost_cycle = cycle;
    owed_nps[1][host] = 1;
    while (cycle < lost_cycle + DRAIN_TIME - lead) @(posedge clk);
    owed_nps[1][host] = 0;
    egr_ca[1][host]++;
    while (cycle < lost_cycle + DRAIN_TIME + 30) @(posedge clk);
    if (extend && (egr_flush_cycles[1][host] != 0 || far_hot_reset[1][host] ||
                   abandons[1][host] != 1))
      fail($sformatf("%s: drain not extended", what));
    if (!extend && (egr_flush_cycles[1][host] == 0 || !far_hot_reset[1][host] ||
                    abandons[1][host] != 0))
      fail($sformatf("%s: drain extended", what));
    drain_on[1][host] = 1'b1;
    while (!far_hot_reset[1][host]) begin
      @(posedge clk);
      if (cycle > lost_cycle + 3 * DRAIN_TIME) fail($sformatf("%s: drain did not end", what));
    end
    if (extend && egr_flush_cycles[1][host] != 0) fail($sformatf("%s: abort flushed", what));
    host_link_up[0][host] <= 1'b1;
    wait_all_up(host, what);
    settle();
    check_epochs(what);
    if (extend) $display("%s: abort kept", what);
    else $display("%s: egress flushed at the timer", what);
  endtask

  task automatic quiesce_once(input int die, input int host, input string what);
    int n = 0;
    int start_count = reinits[die][host];
    quiesce_req[die][host] <= 1'b1;
    @(posedge clk);
    quiesce_req[die][host] <= 1'b0;
    while (reinits[0][host] == start_count || reinits[1][host] == start_count || !all_up(
        host
    )) begin
      @(posedge clk);
      n++;
      if (n > STEP_LIMIT) fail($sformatf("%s: quiesce of host %0d does not finish", what, host));
    end
  endtask

  task automatic test_quiesce_crossing();
    int host = 0;
    clear_model();
    strict_quiesce = 1'b1;
    extra_credits[0][host] = 1;
    inject_after_drained[0][host] = 1;
    quiesce_once(0, host, "crossing");
    settle();
    strict_quiesce = 1'b0;
    check_epochs("crossing");
    if (sent_count[0][host][CTRL_DRAINED] < 2 || sent_count[1][host][CTRL_DRAINED] < 2) begin
      fail("crossing: the TLP behind DRAINED did not force another round");
    end
    if (delivered[0][host] != 1 || dropped[0][host] != 0) fail("crossing: TLP lost");
    if (reinits[0][host] != 1) fail("crossing: expected one reinit per die");
    for (int h = 1; h < NumHosts; h++) check_untouched(h, "crossing");
    $display("quiesce crossing: %0d rounds", sent_count[0][host][CTRL_DRAINED]);
  endtask

  task automatic test_quiesce_random();
    int host;
    int die;
    for (int i = 0; i < RANDOM_QUIESCES; i++) begin
      clear_model();
      host = $urandom_range(NumHosts - 1);
      die  = $urandom_range(1);
      for (int d = 0; d < Dies; d++) begin
        for (int h = 0; h < NumHosts; h++) begin
          traffic_pct[d][h]   = 20 + $urandom_range(40);
          extra_credits[d][h] = $urandom_range(3);
        end
      end
      wait_cycles($urandom_range(200));
      strict_quiesce = 1'b1;
      if (i % 4 == 3) begin
        quiesce_req[1-die][host] <= 1'b1;
        @(posedge clk);
        quiesce_req[1-die][host] <= 1'b0;
      end
      quiesce_once(die, host, "random");
      strict_quiesce = 1'b0;
      for (int d = 0; d < Dies; d++) begin
        for (int h = 0; h < NumHosts; h++) traffic_pct[d][h] = 0;
      end
      for (int d = 0; d < Dies; d++) drain_on[d] = '{default: 1'b1};
      settle();
      check_epochs("random quiesce");
      for (int d = 0; d < Dies; d++) begin
        for (int h = 0; h < NumHosts; h++) begin
          while (ing_q[d][h] != 0) @(posedge clk);
        end
      end
      settle();
      for (int d = 0; d < Dies; d++) begin
        for (int h = 0; h < NumHosts; h++) begin
          if (dropped[d][h] != 0 || flushed[d][h] != 0) fail("random quiesce: TLP dropped");
          if (generated[d][h] != delivered[d][h]) begin
            fail($sformatf(
                 "random quiesce: die %0d host %0d generated %0d delivered %0d",
                 d,
                 h,
                 generated[d][h],
                 delivered[d][h]
                 ));
          end
          if (h != host && reinits[d][h] != 0) fail("random quiesce: other host reinit");
        end
      end
      if (reinits[0][host] != 1) fail("random quiesce: expected one reinit per die");
    end
    $display("random quiesce: %0d quiesces under traffic", RANDOM_QUIESCES);
  endtask

  task automatic test_expired_over();
    int host = 3;
    clear_model();
    trk_out[1][host] = 4;
    trk_out[0][host] = OUTSTANDING_READS;
    expired_over[1][host] = 1'b1;
    while (!far_hot_reset[1][host]) @(posedge clk);
    expired_over[1][host] = 1'b0;
    wait_all_up(host, "expired limit");
    settle();
    check_epochs("expired limit");
    // die 0's host stayed up, so its own requests end with aborts, not a silent free
    if (far_losts[1][host] != 1 || far_losts[0][host] != 1 || local_downs[0][host] != 0)
      fail("expired limit: pulses");
    if (far_resets[0][host] != 1) fail("expired limit: die 0 did not hold its function in reset");
    if (trk_out[0][host] != 0 || ca_pending[0][host] != 0 || egr_ca[0][host] != 0)
      fail("expired limit: die 0 requests not answered");
    if (sent_count[1][host][CTRL_DOWN_ACK] != 1 || !last_sent_flag[1][host][CTRL_DOWN_ACK]) begin
      fail("expired limit: no flagged DOWN_ACK");
    end
    if (sent_count[0][host][CTRL_HOST_DOWN] != 0) fail("expired limit: unexpected HOST_DOWN");
    for (int h = 0; h < NumHosts; h++) begin
      if (h != host) check_untouched(h, "expired limit");
    end
    $display("expired limit: far host declared lost and rejoined");
  endtask

  task automatic test_crossed_down();
    int host = 2;
    clear_model();
    host_hot_reset[0][host] <= 1'b1;
    host_hot_reset[1][host] <= 1'b1;
    wait_cycles(400);
    host_hot_reset[0][host] <= 1'b0;
    wait_cycles(37);
    host_hot_reset[1][host] <= 1'b0;
    wait_all_up(host, "crossed host down");
    settle();
    check_epochs("crossed host down");
    $display("crossed host down: %0d reinits per die", reinits[0][host]);
  endtask

  // die 1 finishes a quiesce and flips its epoch while its STOPPED is still on the
  // way, and then the host on die 0 goes into hot reset
  task automatic test_reset_after_reinit();
    int host = 0;
    bit start_epoch;
    int n = 0;
    clear_model();
    wait_all_up(host, "reset after reinit setup");
    start_epoch = hs_ctrl[0][host].epoch;
    quiesce_req[0][host] <= 1'b1;
    @(posedge clk);
    quiesce_req[0][host] <= 1'b0;
    while (hs_ctrl[0][host].arb_hold == '0) begin
      @(posedge clk);
      if (++n > STEP_LIMIT) fail("reset after reinit: die 0 never holds");
    end
    hold_rx[0] = 1'b1;
    while (reinits[1][host] == 0) begin
      @(posedge clk);
      if (++n > STEP_LIMIT) fail("reset after reinit: die 1 never re-initializes");
    end
    if (sent_count[1][host][CTRL_STOPPED] != 1 || reinits[0][host] != 0) begin
      fail("reset after reinit: die 0 saw the far STOPPED too early");
    end
    host_hot_reset[0][host] <= 1'b1;
    while (sent_count[0][host][CTRL_HOST_DOWN] == 0) begin
      @(posedge clk);
      if (++n > STEP_LIMIT) fail("reset after reinit: no HOST_DOWN");
    end
    wait_cycles(100);
    hold_rx[0] = 1'b0;
    while (local_downs[0][host] == 0) begin
      @(posedge clk);
      if (++n > STEP_LIMIT) fail("reset after reinit: no DOWN_ACK");
    end
    host_hot_reset[0][host] <= 1'b0;
    wait_all_up(host, "reset after reinit rejoin");
    settle();
    if (reinits[1][host] != 2 || reinits[0][host] != 1) begin
      fail($sformatf("reset after reinit: %0d and %0d reinits", reinits[0][host], reinits[1][host]));
    end
    for (int d = 0; d < Dies; d++) begin
      if (hs_ctrl[d][host].epoch != start_epoch) begin
        fail($sformatf("reset after reinit: die %0d epoch %0d, expected %0d", d,
                       hs_ctrl[d][host].epoch, start_epoch));
      end
    end
    for (int d = 0; d < Dies; d++) traffic_pct[d][host] = 30;
    wait_cycles(300);
    for (int d = 0; d < Dies; d++) traffic_pct[d][host] = 0;
    settle();
    for (int d = 0; d < Dies; d++) begin
      while (ing_q[d][host] != 0) begin
        @(posedge clk);
        if (++n > 4 * STEP_LIMIT) fail("reset after reinit: no credits after the rejoin");
      end
    end
    settle();
    for (int d = 0; d < Dies; d++) begin
      if (generated[d][host] == 0 || generated[d][host] != delivered[d][host]) begin
        fail($sformatf("reset after reinit: die %0d generated %0d delivered %0d", d,
                       generated[d][host], delivered[d][host]));
      end
    end
    for (int h = 1; h < NumHosts; h++) check_untouched(h, "reset after reinit");
    $display("reset after reinit: both dies back in epoch %0d, %0d TLPs each way", start_epoch,
             generated[0][host]);
  endtask

  // die 1 holds only quarantined entries when the quiesce reaches it
  task automatic test_quiesce_quarantine();
    int host = 1;
    int n = 0;
    clear_model();
    wait_all_up(host, "quiesce with quarantine setup");
    quarantine[1][host] = 1'b1;
    trk_out[0][host] = OUTSTANDING_READS;
    quiesce_req[0][host] <= 1'b1;
    @(posedge clk);
    quiesce_req[0][host] <= 1'b0;
    while (!far_hot_reset[1][host]) begin
      @(posedge clk);
      if (++n > STEP_LIMIT) fail("quiesce with quarantine: far host never declared lost");
    end
    wait_all_up(host, "quiesce with quarantine");
    settle();
    check_epochs("quiesce with quarantine");
    if (quarantine[1][host]) fail("quiesce with quarantine: entries not freed");
    if (far_losts[1][host] != 1 || far_losts[0][host] != 1 || local_downs[0][host] != 0) begin
      fail("quiesce with quarantine: far_lost or local_down count");
    end
    if (trk_out[0][host] != 0 || ca_pending[0][host] != 0 || egr_ca[0][host] != 0)
      fail("quiesce with quarantine: die 0 requests not answered");
    if (sent_count[1][host][CTRL_DOWN_ACK] != 1 || !last_sent_flag[1][host][CTRL_DOWN_ACK]) begin
      fail("quiesce with quarantine: no flagged DOWN_ACK");
    end
    if (sent_count[1][host][CTRL_DRAINED] != 0) begin
      fail("quiesce with quarantine: DRAINED sent with quarantined entries");
    end
    if (sent_count[0][host][CTRL_HOST_DOWN] != 0) fail("quiesce with quarantine: HOST_DOWN sent");
    for (int h = 0; h < NumHosts; h++) begin
      if (h != host) check_untouched(h, "quiesce with quarantine");
    end
    $display("quiesce with quarantine: far host declared lost, quiesce ended in %0d cycles", n);
  endtask

  // traffic both ways after a rejoin, every TLP delivered
  task automatic check_traffic(input int host, input string what);
    int n = 0;
    for (int d = 0; d < Dies; d++) begin
      generated[d][host] = 0;
      delivered[d][host] = 0;
      traffic_pct[d][host] = 30;
    end
    wait_cycles(300);
    for (int d = 0; d < Dies; d++) traffic_pct[d][host] = 0;
    for (int d = 0; d < Dies; d++) begin
      while (ing_q[d][host] != 0) begin
        @(posedge clk);
        if (++n > 4 * STEP_LIMIT) fail($sformatf("%s: no credits after the rejoin", what));
      end
    end
    settle();
    for (int d = 0; d < Dies; d++) begin
      if (generated[d][host] == 0 || generated[d][host] != delivered[d][host]) begin
        fail($sformatf("%s: die %0d generated %0d delivered %0d", what, d, generated[d][host],
                       delivered[d][host]));
      end
    end
  endtask

  // both hosts go down at once after a quiesce finished on die 1 only, so the two dies start
  // the crossed exchange in different epochs
  task automatic test_crossed_unequal();
    int host = 3;
    int n = 0;
    clear_model();
    wait_all_up(host, "crossed unequal setup");
    quiesce_req[0][host] <= 1'b1;
    @(posedge clk);
    quiesce_req[0][host] <= 1'b0;
    while (hs_ctrl[0][host].arb_hold == '0) begin
      @(posedge clk);
      if (++n > STEP_LIMIT) fail("crossed unequal: die 0 never holds");
    end
    hold_rx[0] = 1'b1;
    while (reinits[1][host] == 0) begin
      @(posedge clk);
      if (++n > STEP_LIMIT) fail("crossed unequal: die 1 never re-initializes");
    end
    hold_rx[1] = 1'b1;
    wait_cycles(2);
    if (hs_ctrl[0][host].epoch == hs_ctrl[1][host].epoch || reinits[0][host] != 0)
      fail("crossed unequal: epochs not apart before the host down");
    host_hot_reset[0][host] <= 1'b1;
    host_hot_reset[1][host] <= 1'b1;
    while (sent_count[0][host][CTRL_HOST_DOWN] == 0 || sent_count[1][host][CTRL_HOST_DOWN] == 0)
        begin
      @(posedge clk);
      if (++n > STEP_LIMIT) fail("crossed unequal: HOST_DOWN not sent by both");
    end
    hold_rx[0] = 1'b0;
    hold_rx[1] = 1'b0;
    wait_cycles(400);
    host_hot_reset[0][host] <= 1'b0;
    host_hot_reset[1][host] <= 1'b0;
    wait_all_up(host, "crossed unequal rejoin");
    settle();
    if (reinits[0][host] != 2 || reinits[1][host] != 3)
      fail($sformatf("crossed unequal: %0d and %0d reinits", reinits[0][host], reinits[1][host]));
    if (hs_ctrl[0][host].epoch != hs_ctrl[1][host].epoch) fail("crossed unequal: epochs differ");
    check_traffic(host, "crossed unequal");
    for (int h = 0; h < NumHosts; h++) begin
      if (h != host) check_untouched(h, "crossed unequal");
    end
    $display("crossed host down from unequal epochs: both dies end in epoch %0d",
             hs_ctrl[0][host].epoch);
  endtask

  // die 0 finishes a quiesce and starts the next one while die 1 still waits for its egress
  task automatic test_quiesce_back_to_back();
    int host = 2;
    int n = 0;
    clear_model();
    wait_all_up(host, "back-to-back setup");
    quiesce_req[0][host] <= 1'b1;
    @(posedge clk);
    quiesce_req[0][host] <= 1'b0;
    while (hs_ctrl[1][host].arb_hold == '0) begin
      @(posedge clk);
      if (++n > STEP_LIMIT) fail("back-to-back: die 1 never holds");
    end
    egr_tlp[1][host]  = 3;
    drain_on[1][host] = 1'b0;
    while (reinits[0][host] == 0 || !hs_ctrl[0][host].up || hs_ctrl[0][host].arb_hold != '0) begin
      @(posedge clk);
      if (++n > STEP_LIMIT) fail("back-to-back: die 0 never finishes");
    end
    if (reinits[1][host] != 0) fail("back-to-back: die 1 finished with its egress full");
    quiesce_req[0][host] <= 1'b1;
    @(posedge clk);
    quiesce_req[0][host] <= 1'b0;
    while (sent_count[0][host][CTRL_ANSWERED] < 2 || chan[0].size() != 0) begin
      @(posedge clk);
      if (++n > STEP_LIMIT) fail("back-to-back: die 0 sent no second ANSWERED");
    end
    wait_cycles(50);
    if (reinits[1][host] != 0) fail("back-to-back: die 1 finished with its egress full");
    drain_on[1][host] = 1'b1;
    n = 0;
    while (reinits[0][host] < 2 || reinits[1][host] < 2 || !all_up(host)) begin
      @(posedge clk);
      if (++n > STEP_LIMIT) fail("back-to-back: second quiesce does not finish");
    end
    settle();
    check_epochs("back-to-back");
    if (reinits[0][host] != 2) fail("back-to-back: expected two reinits per die");
    check_traffic(host, "back-to-back");
    for (int h = 0; h < NumHosts; h++) begin
      if (h != host) check_untouched(h, "back-to-back");
    end
    $display("back-to-back quiesce: QUIESCE and ANSWERED kept while die 1 waited for its egress");
  endtask

  task automatic wait_quiesce_end(input int host, input int start_count, input string what);
    int n = 0;
    while (reinits[0][host] == start_count || reinits[1][host] == start_count || !all_up(
        host
    )) begin
      @(posedge clk);
      if (++n > STEP_LIMIT) fail($sformatf("%s: quiesce of host %0d does not finish", what, host));
    end
  endtask

  task automatic check_all_delivered(input int host, input string what);
    settle();
    for (int d = 0; d < Dies; d++) begin
      while (ing_q[d][host] != 0) @(posedge clk);
    end
    settle();
    for (int d = 0; d < Dies; d++) begin
      if (ctl_writes[d][host] != 0 || ctl_cpls[d][host] != 0 || trk_out[d][host] != 0) begin
        fail($sformatf("%s: die %0d still owes TLPs or answers", what, d));
      end
      if (dropped[d][host] != 0 || flushed[d][host] != 0 ||
          generated[d][host] != delivered[d][host]) begin
        fail($sformatf("%s: die %0d generated %0d delivered %0d", what, d, generated[d][host],
                       delivered[d][host]));
      end
    end
  endtask

  // Die 1 has two reads at die 0, whose controller has queued writes beyond its P credits and
  // the two completions behind them. The writes need P credits before the completions can go.
  task automatic test_quiesce_owed_completions();
    int host = 3;
    int n = 0;
    clear_model();
    wait_all_up(host, "owed completions setup");
    trk_out[1][host] = 2;
    quiesce_req[0][host] <= 1'b1;
    @(posedge clk);
    quiesce_req[0][host] <= 1'b0;
    while (rg_state[0][host] != 2'd2) begin
      @(posedge clk);
      if (++n > STEP_LIMIT) fail("owed completions: no quiesce");
    end
    ctl_writes[0][host] = 6;
    ctl_cpls[0][host]   = 2;
    wait_quiesce_end(host, 0, "owed completions");
    if (sent_count[0][host][CTRL_ANSWERED] != 1 || sent_count[1][host][CTRL_ANSWERED] != 1 ||
        last_sent_flag[1][host][CTRL_ANSWERED]) begin
      fail("owed completions: expected one clear ANSWERED from each die");
    end
    check_epochs("owed completions");
    check_all_delivered(host, "owed completions");
    check_traffic(host, "owed completions");
    for (int h = 0; h < NumHosts; h++) begin
      if (h != host) check_untouched(h, "owed completions");
    end
    $display("owed completions: writes and both completions left before P credits were held");
  endtask

  // Die 1 has answered everything and die 0 holds P credits when die 1 sends a late read on a
  // credit from before the quiesce. Die 0's controller answers it only after queued writes.
  task automatic test_quiesce_late_read();
    int host = 1;
    int n = 0;
    clear_model();
    wait_all_up(host, "late read setup");
    egr_tlp[1][host]  = 2;
    drain_on[1][host] = 1'b0;
    quiesce_req[0][host] <= 1'b1;
    @(posedge clk);
    quiesce_req[0][host] <= 1'b0;
    while (!hs_ctrl[0][host].stop_posted_credits) begin
      @(posedge clk);
      if (++n > STEP_LIMIT) fail("late read: die 0 never holds P credits");
    end
    ctl_writes[0][host] = 4;
    ctl_cpls[0][host] = 1;
    trk_out[1][host] = 1;
    ing_q[1][host]++;
    generated[1][host]++;
    n = 0;
    while (hs_ctrl[0][host].stop_posted_credits) begin
      @(posedge clk);
      if (++n > STEP_LIMIT) fail("late read: die 0 keeps holding P credits");
    end
    if (sent_count[1][host][CTRL_ANSWERED] != 2 || !last_sent_flag[1][host][CTRL_ANSWERED]) begin
      fail("late read: no flagged ANSWERED from die 1");
    end
    drain_on[1][host] = 1'b1;
    wait_quiesce_end(host, 0, "late read");
    check_epochs("late read");
    check_all_delivered(host, "late read");
    check_traffic(host, "late read");
    for (int h = 0; h < NumHosts; h++) begin
      if (h != host) check_untouched(h, "late read");
    end
    $display("late read: P credits released on the flagged ANSWERED, released for %0d cycles", n);
  endtask

  // die 1 loses its core, die 0 drains its four tunnels and brings them up again
  task automatic test_link_reset();
    int slow = 2;
    longint reset_cycle;
    int ack_before[NumHosts];
    clear_model();
    for (int h = 0; h < NumHosts; h++) wait_all_up(h, "link reset setup");
    for (int d = 0; d < Dies; d++) begin
      for (int h = 0; h < NumHosts; h++) traffic_pct[d][h] = 30;
    end
    wait_cycles(100);
    for (int h = 0; h < NumHosts; h++) begin
      trk_out[0][h] = OUTSTANDING_READS;
      egr_tlp[0][h] = 3;
      ack_before[h] = sent_count[0][h][CTRL_DOWN_ACK];
    end
    drain_on[0][slow] = 1'b0;
    link_up[0]    <= 1'b0;
    link_up[1]    <= 1'b0;
    link_reset[0] <= 1'b1;
    link_reset[1] <= 1'b1;
    @(posedge clk);
    reset_cycle = cycle;
    link_reset[0] <= 1'b0;
    link_reset[1] <= 1'b0;
    for (int d = 0; d < Dies; d++) begin
      for (int h = 0; h < NumHosts; h++) traffic_pct[d][h] = 0;
    end
    // the link layer restarts empty and die 1 holds nothing
    chan[0].delete();
    chan[1].delete();
    for (int h = 0; h < NumHosts; h++) begin
      ing_q[1][h]      = 0;
      egr_tlp[1][h]    = 0;
      egr_ca[1][h]     = 0;
      trk_out[1][h]    = 0;
      ca_pending[1][h] = 0;
    end
    @(posedge clk);
    for (int h = 0; h < NumHosts; h++) begin
      if (hs_ctrl[0][h].up || hs_ctrl[0][h].ing_accept || rg_state[0][h] != 2'd3)
        fail($sformatf("link reset: host %0d not draining", h));
      if (!hs_ctrl[0][h].ing_flush) fail("link reset: ingress not flushed");
      if (far_hot_reset[0][h]) fail("link reset: far hot reset raised before the drain");
    end
    wait_cycles(1);
    for (int h = 0; h < NumHosts; h++) begin
      if (far_losts[0][h] != 1) fail($sformatf("link reset: host %0d far_lost count", h));
    end

    // the slow host stays in the drain while its aborts wait at the port
    wait_cycles(DRAIN_TIME / 2);
    if (rg_state[0][slow] != 2'd3 || far_hot_reset[0][slow])
      fail("link reset: drain ended with aborts still queued");
    for (int h = 0; h < NumHosts; h++) begin
      if (h != slow && !far_hot_reset[0][h])
        fail($sformatf("link reset: host %0d drain did not end", h));
    end
    drain_on[0][slow] = 1'b1;
    while (!far_hot_reset[0][slow]) begin
      @(posedge clk);
      if (cycle > reset_cycle + 2 * DRAIN_TIME) fail("link reset: slow host drain did not end");
    end
    if (egr_ca[0][slow] != 0 || ca_pending[0][slow] != 0)
      fail("link reset: far hot reset before the aborts left");
    for (int h = 0; h < NumHosts; h++) begin
      if (rg_state[0][h] == 2'd3) fail("link reset: drain did not return to DOWN");
    end

    wait_cycles(50);
    link_up[0] <= 1'b1;
    link_up[1] <= 1'b1;
    for (int h = 0; h < NumHosts; h++) wait_all_up(h, "link reset");
    settle();
    for (int d = 0; d < Dies; d++) begin
      for (int h = 0; h < NumHosts; h++) begin
        if (reinits[d][h] != 0) fail("link reset: reinit pulsed");
        if (local_downs[d][h] != 0) fail("link reset: local_down pulsed");
      end
    end
    for (int h = 0; h < NumHosts; h++) begin
      if (sent_count[0][h][CTRL_DOWN_ACK] != ack_before[h]) fail("link reset: DOWN_ACK sent");
    end
    $display("link reset: four tunnels drained and back up");
  endtask

  // every host of die 0 owes a request when the link resets without a hot reset of any host
  task automatic test_link_reset_abandon();
    longint reset_cycle;
    clear_model();
    for (int h = 0; h < NumHosts; h++) wait_all_up(h, "link reset with owed requests setup");
    link_up[0]    <= 1'b0;
    link_up[1]    <= 1'b0;
    link_reset[0] <= 1'b1;
    link_reset[1] <= 1'b1;
    @(posedge clk);
    reset_cycle = cycle;
    link_reset[0] <= 1'b0;
    link_reset[1] <= 1'b0;
    chan[0].delete();
    chan[1].delete();
    wait_cycles(2);
    for (int h = 0; h < NumHosts; h++) owed_nps[0][h] = 1 + h % 2;
    for (int h = 0; h < NumHosts; h++) begin
      while (!far_hot_reset[0][h]) begin
        @(posedge clk);
        if (cycle > reset_cycle + 2 * DRAIN_TIME)
          fail($sformatf("link reset with owed requests: host %0d drain did not end", h));
      end
    end
    for (int h = 0; h < NumHosts; h++) begin
      if (abandons[0][h] != 1 || late_aborts[0][h] != 1 + h % 2 || egr_flush_cycles[0][h] != 0)
        fail($sformatf("link reset with owed requests: host %0d %0d abandons, %0d aborts, %0d flush cycles",
                       h, abandons[0][h], late_aborts[0][h], egr_flush_cycles[0][h]));
    end
    wait_cycles(50);
    link_up[0] <= 1'b1;
    link_up[1] <= 1'b1;
    for (int h = 0; h < NumHosts; h++) wait_all_up(h, "link reset with owed requests");
    settle();
    $display("link reset with owed requests: every host abandoned them once at the timer");
  endtask


  // local host down of die 0, by link-down or hot reset
  task automatic set_down(input int host, input bit hot_reset, input bit down);
    if (hot_reset) host_hot_reset[0][host] = down;
    else host_link_up[0][host] = !down;
  endtask

  // from a local down until its DOWN_ACK the host stays down and its egress flushed
  task automatic wait_down_ack(input int host, input string what);
    int n = 0;
    while (local_downs[0][host] == 0) begin
      if (hs_ctrl[0][host].up) fail($sformatf("%s: host up again before its DOWN_ACK", what));
      if (!hs_ctrl[0][host].egr_flush)
        fail($sformatf("%s: egress not flushed before DOWN_ACK", what));
      @(negedge clk);
      if (++n > STEP_LIMIT) fail($sformatf("%s: no DOWN_ACK", what));
    end
  endtask

  task automatic check_one_exchange(input int host, input string what);
    if (sent_count[0][host][CTRL_HOST_DOWN] != 1 || local_downs[0][host] != 1 ||
        sent_count[1][host][CTRL_DOWN_ACK] != 1 || far_resets[1][host] == 0) begin
      fail($sformatf("%s: %0d HOST_DOWN, %0d local_down, %0d DOWN_ACK, %0d far hot resets", what,
                     sent_count[0][host][CTRL_HOST_DOWN], local_downs[0][host],
                     sent_count[1][host][CTRL_DOWN_ACK], far_resets[1][host]));
    end
  endtask

  // Die 0 has reads outstanding at die 1 and their completions are on the way when its host
  // goes down for one or two cycles. The down gets the full exchange and the completions
  // never reach the port.
  task automatic test_short_down(input int host, input int length, input bit hot_reset);
    string what;
    what = $sformatf("%0d-cycle %s", length, hot_reset ? "hot reset" : "link-down");
    clear_model();
    wait_all_up(host, {what, " setup"});
    settle();
    @(negedge clk);
    trk_out[0][host] = OUTSTANDING_READS;
    for (int i = 0; i < 8; i++) begin
      chan[1].push_back('{is_tlp: 1'b1, host: host, msg: '0, due: cycle + 3 + 4 * i});
    end
    set_down(host, hot_reset, 1'b1);
    repeat (length) @(negedge clk);
    set_down(host, hot_reset, 1'b0);
    wait_down_ack(host, what);
    wait_all_up(host, {what, " rejoin"});
    settle();
    check_one_exchange(host, what);
    if (port_tlp[0][host] != 0 || port_ca[0][host] != 0)
      fail($sformatf("%s: %0d completions and %0d aborts of old reads reached the port", what,
                     port_tlp[0][host], port_ca[0][host]));
    check_epochs(what);
    check_traffic(host, what);
    for (int h = 0; h < NumHosts; h++) begin
      if (h != host) check_untouched(h, what);
    end
    $display("%s: full host-down exchange, old completions dropped", what);
  endtask

  // The host goes down while the link is down and comes back before it is up again, so its
  // HOST_DOWN waits for the packer the whole time.
  task automatic test_down_link_down(input int host);
    string what = "down while the link is down";
    clear_model();
    wait_all_up(host, {what, " setup"});
    settle();
    @(negedge clk);
    for (int d = 0; d < Dies; d++) begin
      link_up[d] = 1'b0;
      tx_mode[d] = TxHold;
    end
    set_down(host, 1'b1, 1'b1);
    repeat (6) @(negedge clk);
    set_down(host, 1'b1, 1'b0);
    repeat (324) begin
      @(negedge clk);
      if (hs_ctrl[0][host].up) fail($sformatf("%s: host up again with its HOST_DOWN unsent", what));
    end
    for (int d = 0; d < Dies; d++) begin
      link_up[d] = 1'b1;
      tx_mode[d] = TxRandom;
    end
    wait_down_ack(host, what);
    wait_all_up(host, {what, " rejoin"});
    settle();
    check_one_exchange(host, what);
    check_epochs(what);
    check_traffic(host, what);
    $display("%s: HOST_DOWN sent once the link was back, then the rejoin", what);
  endtask

  // die 1 restarts while die 0's host is down and back, so its old reads end in aborts
  // that must not reach its port
  task automatic link_restart();
    for (int d = 0; d < Dies; d++) begin
      link_up[d]    <= 1'b0;
      link_reset[d] <= 1'b1;
    end
    @(posedge clk);
    for (int d = 0; d < Dies; d++) link_reset[d] <= 1'b0;
    chan[0].delete();
    chan[1].delete();
    for (int h = 0; h < NumHosts; h++) begin
      ing_q[1][h]      = 0;
      egr_tlp[1][h]    = 0;
      egr_ca[1][h]     = 0;
      trk_out[1][h]    = 0;
      ca_pending[1][h] = 0;
    end
  endtask

  task automatic test_down_link_reset(input int host);
    string what = "down before a link reset";
    clear_model();
    for (int h = 0; h < NumHosts; h++) wait_all_up(h, {what, " setup"});
    settle();
    @(negedge clk);
    trk_out[0][host] = 3 * OUTSTANDING_READS;
    for (int d = 0; d < Dies; d++) begin
      link_up[d] = 1'b0;
      tx_mode[d] = TxHold;
    end
    set_down(host, 1'b0, 1'b1);
    repeat (6) @(negedge clk);
    set_down(host, 1'b0, 1'b0);
    repeat (100) @(negedge clk);
    if (hs_ctrl[0][host].up) fail($sformatf("%s: host up again with its HOST_DOWN unsent", what));
    @(posedge clk);
    link_restart();
    for (int d = 0; d < Dies; d++) begin
      tx_mode[d] = TxRandom;
      link_up[d] <= 1'b1;
    end
    for (int h = 0; h < NumHosts; h++) wait_all_up(h, {what, " rejoin"});
    settle();
    if (port_ca[0][host] != 0)
      fail($sformatf("%s: %0d aborts of old reads reached the port", what, port_ca[0][host]));
    check_traffic(host, what);
    $display("%s: aborts of the old reads dropped, host back up", what);
  endtask

  // die 0's host goes down during the drain for a link reset
  task automatic test_down_in_link_drain(input int host);
    string what = "down during a link-reset drain";
    int mark;
    clear_model();
    for (int h = 0; h < NumHosts; h++) wait_all_up(h, {what, " setup"});
    settle();
    trk_out[0][host] = 3 * OUTSTANDING_READS;
    @(posedge clk);
    link_restart();
    @(negedge clk);
    @(negedge clk);
    if (rg_state[0][host] != 2'd3) fail($sformatf("%s: not draining", what));
    mark = port_ca[0][host];
    set_down(host, 1'b1, 1'b1);
    repeat (39) @(negedge clk);
    set_down(host, 1'b1, 1'b0);
    repeat (50) @(negedge clk);
    for (int d = 0; d < Dies; d++) link_up[d] = 1'b1;
    for (int h = 0; h < NumHosts; h++) wait_all_up(h, {what, " rejoin"});
    settle();
    if (port_ca[0][host] != mark)
      fail($sformatf("%s: %0d aborts of old reads reached the port after the down", what,
                     port_ca[0][host] - mark));
    check_traffic(host, what);
    $display("%s: aborts after the down dropped", what);
  endtask

  // Die 1's host goes down, and die 0's host hot-resets for 39 cycles starting `lag` cycles
  // after die 1's HOST_DOWN reached die 0. Die 0 has reads outstanding at die 1.
  task automatic test_down_in_far_drain(input int host, input int lag);
    string what;
    int mark;
    longint down_cycle;
    bit held = 1'b0;
    int n = 0;
    what = $sformatf("down %0d cycles into the far drain", lag);
    clear_model();
    wait_all_up(host, {what, " setup"});
    settle();
    @(negedge clk);
    trk_out[0][host] = 3 * OUTSTANDING_READS;
    hold_rx[0] = 1'b1;
    host_hot_reset[1][host] = 1'b1;
    while (!(chan[1].size() > 0 && chan[1][0].msg.payload.msg_type == CTRL_HOST_DOWN &&
             chan[1][0].due <= cycle)) begin
      @(negedge clk);
    end
    hold_rx[0] = 1'b0;
    repeat (lag + 1) @(negedge clk);
    mark = port_ca[0][host];
    down_cycle = cycle;
    host_hot_reset[0][host] = 1'b1;

    // once die 1 has the HOST_DOWN of die 0, each die sends its DOWN_ACK before the other's
    // arrives
    repeat (39) begin
      @(negedge clk);
      if (down_seen_cycle[1][host] >= 0 && !held) begin
        for (int d = 0; d < Dies; d++) hold_rx[d] = 1'b1;
        held = 1'b1;
      end
    end
    host_hot_reset[0][host] = 1'b0;
    if (down_cycle != down_seen_cycle[0][host] + lag)
      fail($sformatf("%s: down came %0d cycles after the far HOST_DOWN", what,
                     down_cycle - down_seen_cycle[0][host]));
    while (held && (sent_count[0][host][CTRL_DOWN_ACK] == 0 ||
                    sent_count[1][host][CTRL_DOWN_ACK] == 0)) begin
      @(negedge clk);
      if (++n > STEP_LIMIT) fail($sformatf("%s: DOWN_ACK not sent by both", what));
    end
    for (int d = 0; d < Dies; d++) hold_rx[d] = 1'b0;
    repeat (150) @(negedge clk);
    host_hot_reset[1][host] = 1'b0;
    wait_all_up(host, {what, " rejoin"});
    settle();
    if (port_ca[0][host] != mark)
      fail($sformatf("%s: %0d aborts of old reads reached the port after the down", what,
                     port_ca[0][host] - mark));
    if (sent_count[0][host][CTRL_HOST_DOWN] != 1 || local_downs[0][host] != 1)
      fail($sformatf("%s: %0d HOST_DOWN, %0d local_down on die 0", what,
                     sent_count[0][host][CTRL_HOST_DOWN], local_downs[0][host]));
    check_epochs(what);
    if (hs_ctrl[0][host].epoch != 1'b0) fail($sformatf("%s: crossed exchange not in epoch 0", what));
    check_traffic(host, what);
    $display("%s: aborts after the down dropped, exchange crossed", what);
  endtask

  // Both hosts go down, die 1's HOST_DOWN waits at die 0's input and die 0's own HOST_DOWN
  // waits for the packer. The packer then takes it `lead` cycles after the far one arrives
  // (negative: before).
  task automatic test_crossed_order(input int host, input int lead);
    string what;
    int n = 0;
    what = $sformatf("crossed HOST_DOWN taken %0d cycles after the far one", lead);
    clear_model();
    wait_all_up(host, {what, " setup"});
    settle();
    @(negedge clk);
    hold_rx[0] = 1'b1;
    tx_mode[0] = TxHold;
    host_hot_reset[1][host] = 1'b1;
    host_hot_reset[0][host] = 1'b1;
    while (!(chan[1].size() > 0 && chan[1][0].msg.payload.msg_type == CTRL_HOST_DOWN &&
             chan[1][0].due <= cycle && pk_valid[0] && pk_msg[0].host == HostW'(host) &&
             pk_msg[0].payload.msg_type == CTRL_HOST_DOWN)) begin
      @(negedge clk);
      if (++n > STEP_LIMIT) fail($sformatf("%s: HOST_DOWN messages not ready", what));
    end
    if (lead >= 0) begin
      hold_rx[0] = 1'b0;
      repeat (lead) @(negedge clk);
      tx_mode[0] = TxTake;
    end else begin
      tx_mode[0] = TxTake;
      repeat (-lead) @(negedge clk);
      hold_rx[0] = 1'b0;
    end
    repeat (4) @(negedge clk);
    tx_mode[0] = TxRandom;
    if (down_taken_cycle[0][host] != down_seen_cycle[0][host] + lead)
      fail($sformatf("%s: taken at %0d, far one seen at %0d", what, down_taken_cycle[0][host],
                     down_seen_cycle[0][host]));

    // each die sends its DOWN_ACK before the other's arrives
    while (down_seen_cycle[1][host] < down_taken_cycle[0][host]) begin
      @(negedge clk);
      if (++n > STEP_LIMIT) fail($sformatf("%s: HOST_DOWN of die 0 not received", what));
    end
    for (int d = 0; d < Dies; d++) hold_rx[d] = 1'b1;
    while (sent_count[0][host][CTRL_DOWN_ACK] == 0 || sent_count[1][host][CTRL_DOWN_ACK] == 0)
        begin
      @(negedge clk);
      if (++n > STEP_LIMIT) fail($sformatf("%s: DOWN_ACK not sent by both", what));
    end
    for (int d = 0; d < Dies; d++) hold_rx[d] = 1'b0;
    repeat (120) @(negedge clk);
    host_hot_reset[0][host] = 1'b0;
    repeat (30) @(negedge clk);
    host_hot_reset[1][host] = 1'b0;
    wait_all_up(host, {what, " rejoin"});
    settle();
    for (int d = 0; d < Dies; d++) begin
      if (sent_count[d][host][CTRL_HOST_DOWN] != 1 || sent_count[d][host][CTRL_DOWN_ACK] != 1 ||
          local_downs[d][host] != 1 || sent_count[d][host][CTRL_DOWN_ACK] != 1 ||
          last_sent_flag[d][host][CTRL_DOWN_ACK])
        fail($sformatf("%s: die %0d messages or local_down count", what, d));
    end
    check_epochs(what);
    if (hs_ctrl[0][host].epoch != 1'b0) fail($sformatf("%s: crossed exchange not in epoch 0", what));
    check_traffic(host, what);
    $display("%s: both dies in epoch 0, traffic flows", what);
  endtask

  // Die 1's host goes down and die 0's host goes down for one cycle at the end of its drain,
  // either once its DOWN_ACK is in the output register (sent first, exchange not crossed) or
  // while another host's message holds the register (HOST_DOWN first, exchange crossed).
  task automatic test_down_at_ack(input int host, input bit loaded);
    string what;
    int other = (host + 1) % NumHosts;
    int n = 0;
    what = loaded ? "down with DOWN_ACK loaded" : "down with DOWN_ACK waiting";
    clear_model();
    for (int h = 0; h < NumHosts; h++) wait_all_up(h, {what, " setup"});
    settle();

    // start in epoch 1, so that two exchanges in a row and a crossed one end apart
    if (hs_ctrl[0][host].epoch == 1'b0) quiesce_once(0, host, {what, " setup"});
    settle();
    clear_model();
    if (hs_ctrl[0][host].epoch != 1'b1 || hs_ctrl[1][host].epoch != 1'b1)
      fail($sformatf("%s: not in epoch 1", what));
    @(negedge clk);
    host_hot_reset[1][host] = 1'b1;
    while (far_losts[0][host] == 0) begin
      @(negedge clk);
      if (++n > STEP_LIMIT) fail($sformatf("%s: no far_lost", what));
    end
    tx_mode[0] = TxHold;
    if (!loaded) begin
      host_hot_reset[0][other] = 1'b1;
      while (!(pk_valid[0] && pk_msg[0].host == HostW'(other))) begin
        @(negedge clk);
        if (++n > STEP_LIMIT) fail($sformatf("%s: other host sends nothing", what));
      end
    end
    while (!far_hot_reset[0][host]) begin
      @(negedge clk);
      if (++n > STEP_LIMIT) fail($sformatf("%s: drain does not end", what));
    end
    repeat (2) @(negedge clk);
    if (loaded != (pk_valid[0] && pk_msg[0].host == HostW'(host) &&
                   pk_msg[0].payload.msg_type == CTRL_DOWN_ACK))
      fail($sformatf("%s: output register not as intended", what));
    host_hot_reset[0][host] = 1'b1;
    @(negedge clk);
    host_hot_reset[0][host] = 1'b0;
    @(negedge clk);
    tx_mode[0] = TxRandom;
    repeat (150) @(negedge clk);
    host_hot_reset[1][host]  = 1'b0;
    host_hot_reset[0][other] = 1'b0;
    wait_all_up(host, {what, " rejoin"});
    wait_all_up(other, {what, " rejoin"});
    settle();
    if (sent_count[0][host][CTRL_HOST_DOWN] != 1 || local_downs[0][host] != 1 ||
        sent_count[0][host][CTRL_DOWN_ACK] != 1 || sent_count[1][host][CTRL_DOWN_ACK] != 1)
      fail($sformatf("%s: messages or local_down count", what));
    check_epochs(what);
    if (hs_ctrl[0][host].epoch != (loaded ? 1'b1 : 1'b0))
      fail($sformatf("%s: ended in epoch %0d", what, hs_ctrl[0][host].epoch));
    check_traffic(host, what);
    $display("%s: both dies in epoch %0d", what, hs_ctrl[0][host].epoch);
  endtask

  // Die 1's host stays in hot reset after its exchange, so die 0 waits in DOWN with its
  // HOST_UP sent when its own host goes down for one cycle, while another host's HOST_DOWN
  // holds the output register. The far die may take the host for up, so the down still owes
  // HOST_DOWN once the register is free.
  task automatic test_down_after_up_sent(input int host);
    string what = "down after HOST_UP sent";
    int other = (host + 1) % NumHosts;
    int n = 0;
    clear_model();
    for (int h = 0; h < NumHosts; h++) wait_all_up(h, {what, " setup"});
    settle();
    clear_model();
    @(negedge clk);
    host_hot_reset[1][host] = 1'b1;
    while (sent_count[0][host][CTRL_HOST_UP] == 0) begin
      @(negedge clk);
      if (++n > STEP_LIMIT) fail($sformatf("%s: no HOST_UP from die 0", what));
    end
    tx_mode[0] = TxHold;
    host_hot_reset[0][other] = 1'b1;
    while (!(pk_valid[0] && pk_msg[0].host == HostW'(other))) begin
      @(negedge clk);
      if (++n > STEP_LIMIT) fail($sformatf("%s: other host sends nothing", what));
    end
    host_hot_reset[0][host] = 1'b1;
    @(negedge clk);
    host_hot_reset[0][host] = 1'b0;
    repeat (20) @(negedge clk);
    tx_mode[0] = TxRandom;
    repeat (100) @(negedge clk);
    host_hot_reset[0][other] = 1'b0;
    host_hot_reset[1][host]  = 1'b0;
    wait_all_up(host, {what, " rejoin"});
    wait_all_up(other, {what, " rejoin"});
    settle();
    if (sent_count[0][host][CTRL_HOST_DOWN] != 1 || sent_count[1][host][CTRL_DOWN_ACK] != 1 ||
        local_downs[0][host] != 1 || sent_count[1][host][CTRL_HOST_DOWN] != 1 ||
        sent_count[0][host][CTRL_DOWN_ACK] != 1)
      fail($sformatf("%s: %0d HOST_DOWN and %0d DOWN_ACK of die 0, %0d and %0d of die 1", what,
                     sent_count[0][host][CTRL_HOST_DOWN], sent_count[0][host][CTRL_DOWN_ACK],
                     sent_count[1][host][CTRL_HOST_DOWN], sent_count[1][host][CTRL_DOWN_ACK]));
    check_epochs(what);
    check_traffic(host, what);
    $display("%s: HOST_DOWN sent once the register was free, then the rejoin", what);
  endtask

  function automatic bit selected(input string name);
    return (only == "") || (only == name);
  endfunction

  initial begin
    $display("lbn_host_state_tb seed %0d", SEED);
    if (!$value$plusargs("only=%s", only)) only = "";
    void'($urandom(SEED));
    cycle = 0;
    max_latency = 12;
    strict_quiesce = 1'b0;
    rst_n = 1'b0;
    for (int d = 0; d < Dies; d++) begin
      link_up[d] = 1'b0;
      link_reset[d] = 1'b0;
      host_link_up[d] = '0;
      host_hot_reset[d] = '0;
      quiesce_req[d] = '0;
      dfr_valid[d] = 1'b0;
      dfr_msg[d] = '0;
      pk_ready[d] = 1'b0;
    end
    clear_model();

    // +only=NAME runs bring-up and that test alone
    test_bring_up();
    if (selected("hot_reset")) test_hot_reset();
    if (selected("drain_timeout")) test_drain_timeout();
    if (selected("drain_open_tlp")) test_drain_open_tlp();
    if (selected("quiesce_crossing")) test_quiesce_crossing();
    if (selected("quiesce_random")) test_quiesce_random();
    if (selected("expired_over")) test_expired_over();
    if (selected("crossed_down")) test_crossed_down();
    if (selected("reset_after_reinit")) test_reset_after_reinit();
    if (selected("quiesce_quarantine")) test_quiesce_quarantine();
    if (selected("crossed_unequal")) test_crossed_unequal();
    if (selected("quiesce_back_to_back")) test_quiesce_back_to_back();
    if (selected("quiesce_owed_completions")) test_quiesce_owed_completions();
    if (selected("quiesce_late_read")) test_quiesce_late_read();
    if (selected("link_reset")) test_link_reset();
    if (selected("drain_abandon")) begin
      test_drain_abandon(3, 0);
      test_drain_abandon(0, 1);
    end
    if (selected("drain_owed_window")) begin
      test_drain_owed_window(1, 6);
      test_drain_owed_window(1, 10);
      test_drain_owed_window(2, 40);
    end
    if (selected("link_reset_abandon")) test_link_reset_abandon();
    if (selected("short_down_hot_1")) test_short_down(1, 1, 1'b1);
    if (selected("short_down_hot_2")) test_short_down(2, 2, 1'b1);
    if (selected("short_down_link_1")) test_short_down(3, 1, 1'b0);
    if (selected("short_down_link_2")) test_short_down(0, 2, 1'b0);
    if (selected("down_link_down")) test_down_link_down(2);
    if (selected("down_link_reset")) test_down_link_reset(1);
    if (selected("down_in_link_drain")) test_down_in_link_drain(3);
    if (selected("down_in_far_drain_0")) test_down_in_far_drain(0, 0);
    if (selected("down_in_far_drain_1")) test_down_in_far_drain(0, 1);
    if (selected("down_in_far_drain_20")) test_down_in_far_drain(2, 20);
    if (selected("crossed_same_cycle")) test_crossed_order(1, 0);
    if (selected("crossed_loaded")) test_crossed_order(3, 3);
    if (selected("crossed_taken_first")) test_crossed_order(0, -1);
    if (selected("down_at_ack_loaded")) test_down_at_ack(2, 1'b1);
    if (selected("down_at_ack_waiting")) test_down_at_ack(1, 1'b0);
    if (selected("down_after_up_sent")) test_down_after_up_sent(2);

    $display("PASS lbn_host_state_tb");
    $finish;
  end

endmodule
