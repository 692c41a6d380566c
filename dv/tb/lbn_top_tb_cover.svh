  // cover points of the test plan, one statement per point so that every point keeps its name
  // across dies, hosts and classes in the merged coverage data
  localparam int CplTimeoutMinUnits = 11;
  localparam int CplTimeoutMaxUnits = 66667;

  // state encoding of the host state manager
  localparam logic [3:0] HsDown = 4'd0;
  localparam logic [3:0] HsUp = 4'd1;
  localparam logic [3:0] HsQuiesceNotify = 4'd2;
  localparam logic [3:0] HsQuiesceDrain = 4'd3;
  localparam logic [3:0] HsQuiesceHold = 4'd4;
  localparam logic [3:0] HsQuiesceFinish = 4'd5;
  localparam logic [3:0] HsFarDrain = 4'd6;
  localparam logic [3:0] HsFarAck = 4'd7;
  localparam logic [3:0] HsQuiesceAnswer = 4'd8;

  for (genvar d = 0; d < NumDies; d++) begin : g_cover
    // link layer
    c_nak_mid_replay :
    cover property (@(posedge clk_core[d]) disable iff (!rst_core_n[d])
        g_die[d].u_d2d.u_link_tx.nak_take && g_die[d].u_d2d.u_link_tx.replay_active_q &&
        !g_die[d].u_d2d.u_link_tx.link_reset);
    c_seq_wrap_full :
    cover property (@(posedge clk_core[d]) disable iff (!rst_core_n[d])
        (g_die[d].u_d2d.u_link_tx.outstanding_q == 7'(ReplayFlits)) &&
        (SeqW'(g_die[d].u_d2d.u_link_tx.acked_seq_q + 1'b1) > g_die[d].u_d2d.u_link_tx.next_seq_q));
    c_split_crc :
    cover property (@(posedge clk_core[d]) disable iff (!rst_core_n[d])
        g_die[d].u_d2d.u_link_rx.flit_bad && g_die[d].u_d2d.u_deframer.active_q &&
        !g_die[d].u_d2d.u_link_rx.link_reset);

    // lanes
    c_spare_swap :
    cover property (@(posedge clk_core[d]) disable iff (!rst_core_n[d])
        $rose(g_die[d].u_d2d.u_train_ctrl.ctrl_q.rx_map.spare_used));
    c_degrade_x8 :
    cover property (@(posedge clk_core[d]) disable iff (!rst_core_n[d])
        $rose(g_die[d].u_d2d.u_train_ctrl.ctrl_q.rx_map.width_x8));
    // the transmit map takes the far decision while the retrain interrupts a replay
    c_lane_swap_replay :
    cover property (@(posedge clk_core[d]) disable iff (!rst_core_n[d])
        $rose(g_die[d].u_d2d.u_train_ctrl.ctrl_q.tx_map.spare_used) &&
        g_die[d].u_d2d.u_link_tx.replay_active_q);

    // management channel
    c_mgmt_retry :
    cover property (@(posedge clk_core[d]) disable iff (!rst_core_n[d])
        (g_die[d].u_d2d.u_mgmt.rq_retries_q != '0) && !$stable(g_die[d].u_d2d.u_mgmt.rq_retries_q));
    c_mgmt_retry_answered :
    cover property (@(posedge clk_core[d]) disable iff (!rst_core_n[d])
        g_die[d].u_d2d.u_mgmt.rq_rsp_match && (g_die[d].u_d2d.u_mgmt.rq_retries_q != '0));

    // flit boundary, counted by the lane monitor on fresh flits
    logic [NumClasses-1:0][1:0][31:0] boundary_count;

    for (genvar c = 0; c < NumClasses; c++) begin : g_class
      for (genvar s = 0; s < 2; s++) begin : g_size
        assign boundary_count[c][s] = 32'(g_die[d].u_mon.boundary_tlps[c][s]);
      end
    end

    c_boundary_p_3dw :
    cover property (@(posedge clk_tx[d]) !$stable(boundary_count[CLASS_P][0]));
    c_boundary_p_4dw :
    cover property (@(posedge clk_tx[d]) !$stable(boundary_count[CLASS_P][1]));
    c_boundary_np_3dw :
    cover property (@(posedge clk_tx[d]) !$stable(boundary_count[CLASS_NP][0]));
    c_boundary_np_4dw :
    cover property (@(posedge clk_tx[d]) !$stable(boundary_count[CLASS_NP][1]));
    c_boundary_cpl_3dw :
    cover property (@(posedge clk_tx[d]) !$stable(boundary_count[CLASS_CPL][0]));
    c_boundary_cpl_4dw :
    cover property (@(posedge clk_tx[d]) !$stable(boundary_count[CLASS_CPL][1]));

    for (genvar h = 0; h < NumHosts; h++) begin : g_host
      // a tlp of the host leaves the replay buffer again while the host is in hot reset
      int replayed;

      assign replayed = g_die[d].u_mon.replayed_tlps[h];

      c_hot_reset_replay :
      cover property (@(posedge clk_tx[d]) host_hot_reset[d][h] && (g_past[d].g_host[h].replayed_q > g_past[d].g_host[h].replayed_qq));

      // ingress errors
      c_ingress_malformed :
      cover property (@(posedge clk_core[d]) disable iff (!rst_core_n[d])
          g_die[d].u_d2d.ing_rg_event[h].malformed);
      c_ingress_poisoned :
      cover property (@(posedge clk_core[d]) disable iff (!rst_core_n[d])
          g_die[d].u_d2d.ing_rg_event[h].poisoned);
      c_ingress_firewall :
      cover property (@(posedge clk_core[d]) disable iff (!rst_core_n[d])
          g_die[d].u_d2d.ing_rg_event[h].firewall);
      c_ingress_unsupported :
      cover property (@(posedge clk_core[d]) disable iff (!rst_core_n[d])
          g_die[d].u_d2d.ing_rg_event[h].unsupported);

      // completion timeout at both ends of its range
      c_cpl_timeout_10us :
      cover property (@(posedge clk_core[d]) disable iff (!rst_core_n[d])
          g_die[d].u_d2d.trk_rg_event[h].timeout &&
          (g_die[d].u_d2d.u_cpl_tracker.cfg_timeout[h] == TsW'(CplTimeoutMinUnits)));
      c_cpl_timeout_64ms :
      cover property (@(posedge clk_core[d]) disable iff (!rst_core_n[d])
          g_die[d].u_d2d.trk_rg_event[h].timeout &&
          (g_die[d].u_d2d.u_cpl_tracker.cfg_timeout[h] == TsW'(CplTimeoutMaxUnits)));

      // partition change at the host's reinit
      c_partition_change :
      cover property (@(posedge clk_core[d]) disable iff (!rst_core_n[d])
          g_die[d].u_d2d.u_regs.hs_ctrl[h].reinit &&
          ((g_die[d].u_d2d.u_regs.ing_ring_commit_q[h] != g_die[d].u_d2d.u_regs.ing_ring_q[h]) ||
           (g_die[d].u_d2d.u_regs.egr_ring_commit_q[h] != g_die[d].u_d2d.u_regs.egr_ring_q[h])));

      // ordering passes, a head that leaves ahead of an earlier posted request
      c_pass_ro_cpl :
      cover property (@(posedge clk_core[d]) disable iff (!rst_core_n[d])
          g_die[d].u_d2d.g_host[h].u_ing_store.g_queue[CLASS_CPL].u_queue.pop &&
          !g_die[d].u_d2d.g_host[h].u_ing_store.g_queue[CLASS_CPL].u_queue.ordered_q &&
          !g_die[d].u_d2d.g_host[h].u_ing_store.g_queue[CLASS_CPL].u_queue.order_ok &&
          g_die[d].u_d2d.g_host[h].u_ing_store.g_queue[CLASS_CPL].u_queue.ro_ok);
      c_pass_ido_cpl :
      cover property (@(posedge clk_core[d]) disable iff (!rst_core_n[d])
          g_die[d].u_d2d.g_host[h].u_ing_store.g_queue[CLASS_CPL].u_queue.pop &&
          !g_die[d].u_d2d.g_host[h].u_ing_store.g_queue[CLASS_CPL].u_queue.ordered_q &&
          !g_die[d].u_d2d.g_host[h].u_ing_store.g_queue[CLASS_CPL].u_queue.order_ok &&
          !g_die[d].u_d2d.g_host[h].u_ing_store.g_queue[CLASS_CPL].u_queue.ro_ok &&
          g_die[d].u_d2d.g_host[h].u_ing_store.g_queue[CLASS_CPL].u_queue.ido_ok);
      c_pass_ido_np :
      cover property (@(posedge clk_core[d]) disable iff (!rst_core_n[d])
          g_die[d].u_d2d.g_host[h].u_ing_store.g_queue[CLASS_NP].u_queue.pop &&
          !g_die[d].u_d2d.g_host[h].u_ing_store.g_queue[CLASS_NP].u_queue.ordered_q &&
          !g_die[d].u_d2d.g_host[h].u_ing_store.g_queue[CLASS_NP].u_queue.order_ok &&
          g_die[d].u_d2d.g_host[h].u_ing_store.g_queue[CLASS_NP].u_queue.ido_ok);

      // host state transitions
      logic [3:0] host_state;

      assign host_state = g_die[d].u_d2d.u_host_state.g_host[h].state_q;

      c_host_down_up :
      cover property (@(posedge clk_core[d]) disable iff (!rst_core_n[d])
          g_past[d].g_host[h].host_state_q == HsDown && host_state == HsUp);
      c_host_up_notify :
      cover property (@(posedge clk_core[d]) disable iff (!rst_core_n[d])
          g_past[d].g_host[h].host_state_q == HsUp && host_state == HsQuiesceNotify);
      c_host_up_answer :
      cover property (@(posedge clk_core[d]) disable iff (!rst_core_n[d])
          g_past[d].g_host[h].host_state_q == HsUp && host_state == HsQuiesceAnswer);
      c_host_notify_answer :
      cover property (@(posedge clk_core[d]) disable iff (!rst_core_n[d])
          g_past[d].g_host[h].host_state_q == HsQuiesceNotify && host_state == HsQuiesceAnswer);
      c_host_answer_drain :
      cover property (@(posedge clk_core[d]) disable iff (!rst_core_n[d])
          g_past[d].g_host[h].host_state_q == HsQuiesceAnswer && host_state == HsQuiesceDrain);
      c_host_drain_hold :
      cover property (@(posedge clk_core[d]) disable iff (!rst_core_n[d])
          g_past[d].g_host[h].host_state_q == HsQuiesceDrain && host_state == HsQuiesceHold);
      c_host_hold_drain :
      cover property (@(posedge clk_core[d]) disable iff (!rst_core_n[d])
          g_past[d].g_host[h].host_state_q == HsQuiesceHold && host_state == HsQuiesceDrain);
      c_host_hold_finish :
      cover property (@(posedge clk_core[d]) disable iff (!rst_core_n[d])
          g_past[d].g_host[h].host_state_q == HsQuiesceHold && host_state == HsQuiesceFinish);
      c_host_finish_up :
      cover property (@(posedge clk_core[d]) disable iff (!rst_core_n[d])
          g_past[d].g_host[h].host_state_q == HsQuiesceFinish && host_state == HsUp);
      c_host_up_down :
      cover property (@(posedge clk_core[d]) disable iff (!rst_core_n[d])
          g_past[d].g_host[h].host_state_q == HsUp && host_state == HsDown);
      c_host_up_far_drain :
      cover property (@(posedge clk_core[d]) disable iff (!rst_core_n[d])
          g_past[d].g_host[h].host_state_q == HsUp && host_state == HsFarDrain);
      c_host_far_drain_ack :
      cover property (@(posedge clk_core[d]) disable iff (!rst_core_n[d])
          g_past[d].g_host[h].host_state_q == HsFarDrain && host_state == HsFarAck);
      c_host_far_drain_down :
      cover property (@(posedge clk_core[d]) disable iff (!rst_core_n[d])
          g_past[d].g_host[h].host_state_q == HsFarDrain && host_state == HsDown);
      c_host_far_ack_down :
      cover property (@(posedge clk_core[d]) disable iff (!rst_core_n[d])
          g_past[d].g_host[h].host_state_q == HsFarAck && host_state == HsDown);
      c_host_quiesce_down :
      cover property (@(posedge clk_core[d]) disable iff (!rst_core_n[d])
          g_past[d].g_host[h].host_state_q inside {HsQuiesceNotify, HsQuiesceAnswer, HsQuiesceDrain, HsQuiesceHold,
              HsQuiesceFinish} &&
          host_state == HsDown);
      c_host_quiesce_far_drain :
      cover property (@(posedge clk_core[d]) disable iff (!rst_core_n[d])
          g_past[d].g_host[h].host_state_q inside {HsQuiesceNotify, HsQuiesceAnswer, HsQuiesceDrain, HsQuiesceHold,
              HsQuiesceFinish} &&
          host_state == HsFarDrain);
    end
  end

  // in the loop above, $past of a host-local signal returns that of host 0 (seen
  // in the C++ of Verilator 5.052), so the values of the previous cycle are kept
  // here, in a loop of their own to keep the line of every cover point
  for (genvar d = 0; d < NumDies; d++) begin : g_past
    for (genvar h = 0; h < NumHosts; h++) begin : g_host
      int replayed_q;
      int replayed_qq;
      logic [3:0] host_state_q;

      // the monitor counts with blocking updates on the rising edge, so the count is
      // taken on the falling edge, where it has settled
      always @(negedge clk_tx[d]) begin
        replayed_qq <= replayed_q;
        replayed_q  <= g_die[d].u_mon.replayed_tlps[h];
      end

      always @(posedge clk_core[d]) host_state_q <= g_die[d].u_d2d.u_host_state.g_host[h].state_q;
    end
  end
