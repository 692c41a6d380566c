  localparam logic [ApbAddrW-1:0] TrainLinkCtrl = 16'h0014;
  localparam logic [ApbAddrW-1:0] TrainLaneErrBase = 16'h0040;
  localparam int TrainPollGap = 4;
  localparam int TrainUpLimit = 100_000;
  localparam int TrainTraffic = 150;
  localparam int TrainResetAfter = 2000;
  localparam int TrainStuckLane = 5;
  localparam int TrainNoLane = -1;
  localparam int TrainSnapshotDelay = 16;

  int train_up_events[NumDies] = '{default: 0};
  bit train_link_up[NumDies] = '{default: 1'b0};
  bit train_poll_hold = 1'b0;

  // LINK_STATUS.LINK_UP, read between the test's own accesses
  task automatic train_poll(input int die);
    logic [ApbDataW-1:0] value;
    forever begin
      wait_core(die, TrainPollGap);
      if (!rst_core_n[die]) begin
        train_link_up[die] = 1'b0;
        continue;
      end
      if (train_poll_hold) continue;
      apb_read(die, RegLinkStatus, value);
      if (value[0] && !train_link_up[die]) train_up_events[die]++;
      train_link_up[die] = value[0];
      if (die == 0) g_die[0].u_train.link_poll(value[0]);
      else g_die[1].u_train.link_poll(value[0]);
    end
  endtask

  task automatic train_wait_up(input string phase, input int events[NumDies]);
    int cycles = 0;
    while (!(train_up_events[0] > events[0] && train_up_events[1] > events[1])
           && cycles < TrainUpLimit) begin
      wait_core(0);
      cycles++;
    end
    if (cycles >= TrainUpLimit)
      tb_error($sformatf("%s: link not back after %0d cycles", phase, cycles));
    else $display("%0t %s: both dies up again after %0d cycles", $time, phase, cycles);
  endtask

  task automatic train_lane_errors(input int die, output int counts[NumLanes]);
    logic [ApbDataW-1:0] value;
    for (int l = 0; l < NumLanes; l++) begin
      apb_read(die, TrainLaneErrBase + ApbAddrW'(4 * l), value);
      counts[l] = int'(value[15:0]);
    end
  endtask

  function automatic int train_hunt_sets(input int die);
    if (die == 0) return g_die[0].u_train.sets_by_state[0];
    return g_die[1].u_train.sets_by_state[0];
  endfunction

  // A die that joins from the far training words counts spare parity errors on them until its
  // own receiver is told to train. The counts are therefore taken once both dies send TS_HUNT
  // again, with the poll held so that both dies are read within the lane check.
  task automatic train_snapshot(input string phase, input int hunts[NumDies],
                                output int counts[NumDies][NumLanes]);
    int counts_a[NumLanes];
    int counts_b[NumLanes];
    int cycles = 0;
    while (!(train_hunt_sets(0) > hunts[0] && train_hunt_sets(1) > hunts[1])
           && cycles < TrainUpLimit) begin
      wait_core(0);
      cycles++;
    end
    if (cycles >= TrainUpLimit) tb_error($sformatf("%s: no TS_HUNT set from both dies", phase));
    wait_core(0, TrainSnapshotDelay);
    train_poll_hold = 1'b1;
    fork
      train_lane_errors(0, counts_a);
      train_lane_errors(1, counts_b);
    join
    train_poll_hold = 1'b0;
    counts[0] = counts_a;
    counts[1] = counts_b;
  endtask

  // a bring-up on clean lanes adds no lane error on either receiver
  task automatic train_check_lane_errors(input string phase, input int baseline[NumDies][NumLanes],
                                         input int skip_die, input int skip_lane);
    int after[NumLanes];
    for (int d = 0; d < NumDies; d++) begin
      string grown = "";
      train_lane_errors(d, after);
      for (int l = 0; l < NumLanes; l++) begin
        if (d == skip_die && l == skip_lane) continue;
        if (after[l] > baseline[d][l])
          grown = {grown, $sformatf(" lane %0d %0d to %0d,", l, baseline[d][l], after[l])};
      end
      if (grown != "") tb_error($sformatf("%s: LANE_ERR grew on die %0d:%s", phase, d, grown));
      else $display("%s: LANE_ERR of die %0d unchanged", phase, d);
    end
  endtask

  task automatic train_traffic();
    for (int d = 0; d < NumDies; d++)
      for (int h = 0; h < NumHosts; h++) queue_random(d, h, TrainTraffic, 0);
  endtask

  task automatic test_train_words();
    int baseline[NumDies][NumLanes];
    int events[NumDies];
    int hunts[NumDies];
    logic [ApbDataW-1:0] value;

    sb.allow_loss(0);
    for (int d = 0; d < NumDies; d++)
      for (int h = 0; h < NumHosts; h++) begin
        lbn_tb_host_ctl target = get_host(d, h);
        randomize_host(d, h);
        for (int c = 0; c < NumClasses; c++) begin
          target.egr_cred_hdr_init[c]  = 0;
          target.egr_cred_data_init[c] = 0;
        end
      end
    if (!g_die[0].u_train.enabled || !g_die[1].u_train.enabled)
      tb_error("training word monitor off, run with +train_mon");
    fork
      train_poll(0);
      train_poll(1);
    join_none

    // power-up, the counters start from their reset value
    foreach (baseline[d, l]) baseline[d][l] = 0;
    events = '{default: 0};
    bring_up();
    train_wait_up("power-up", events);
    train_check_lane_errors("power-up", baseline, TrainNoLane, TrainNoLane);

    // traffic
    train_traffic();
    drain(250_000);

    // transmit domain of die A alone, away from the clock edge as in the reset tests
    events = train_up_events;
    for (int d = 0; d < NumDies; d++) hunts[d] = train_hunt_sets(d);
    train_traffic();
    wait_core(0, TrainResetAfter);
    #(500);
    rst_tx_n[0] = 1'b0;
    wait_core(0, 20);
    #(333);
    rst_tx_n[0] = 1'b1;
    train_snapshot("rst_tx_n of die A", hunts, baseline);
    train_wait_up("rst_tx_n of die A", events);
    drain(250_000);
    train_check_lane_errors("rst_tx_n of die A", baseline, TrainNoLane, TrainNoLane);

    // software retrain under traffic
    events = train_up_events;
    for (int d = 0; d < NumDies; d++) hunts[d] = train_hunt_sets(d);
    train_traffic();
    wait_core(0, TrainResetAfter);
    apb_write(0, TrainLinkCtrl, 1);
    train_snapshot("retrain", hunts, baseline);
    train_wait_up("retrain", events);
    drain(250_000);
    train_check_lane_errors("retrain", baseline, TrainNoLane, TrainNoLane);

    // receive domain of die B alone, which also clears its own counters
    events = train_up_events;
    for (int d = 0; d < NumDies; d++) hunts[d] = train_hunt_sets(d);
    train_traffic();
    wait_core(1, TrainResetAfter);
    #(500);
    rst_rx_n[1] = 1'b0;
    wait_core(1, 20);
    #(333);
    rst_rx_n[1] = 1'b1;
    train_snapshot("rst_rx_n of die B", hunts, baseline);
    train_wait_up("rst_rx_n of die B", events);
    drain(250_000);
    train_check_lane_errors("rst_rx_n of die B", baseline, TrainNoLane, TrainNoLane);

    // stuck lane toward die B, which takes the spare for it
    if (LaneRepairEnDefault) begin
      events = train_up_events;
      for (int d = 0; d < NumDies; d++) hunts[d] = train_hunt_sets(d);
      train_traffic();
      wait_core(0, TrainResetAfter);
      g_die[0].u_phy.stuck[TrainStuckLane] = 0;
      train_snapshot("stuck lane", hunts, baseline);
      train_wait_up("stuck lane", events);
      drain(250_000);
      train_check_lane_errors("stuck lane", baseline, 1, TrainStuckLane);
      apb_read(1, RegLinkStatus, value);
      if (!value[4] || value[12:8] != 5'(TrainStuckLane))
        tb_error($sformatf("LINK_STATUS of die B %08h, the spare is not used for lane %0d", value,
                           TrainStuckLane));
    end

    // every link-up of a die follows a start-of-data set of its own
    for (int d = 0; d < NumDies; d++) begin
      int fresh_one;
      int fresh_zero;
      int sod_sets;
      if (d == 0) begin
        g_die[0].u_train.report();
        fresh_one  = g_die[0].u_train.fresh_one_checked;
        fresh_zero = g_die[0].u_train.fresh_zero_checked;
        sod_sets   = g_die[0].u_train.sets_by_state[3];
      end else begin
        g_die[1].u_train.report();
        fresh_one  = g_die[1].u_train.fresh_one_checked;
        fresh_zero = g_die[1].u_train.fresh_zero_checked;
        sod_sets   = g_die[1].u_train.sets_by_state[3];
      end
      $display("TRAIN die %0d: %0d link-ups seen on LINK_STATUS", d, train_up_events[d]);
      if (fresh_one == 0 || fresh_zero == 0)
        tb_error($sformatf("die %0d: fresh judged %0d times as 1 and %0d times as 0", d,
                           fresh_one, fresh_zero));
      if (sod_sets < train_up_events[d])
        tb_error($sformatf("die %0d: %0d link-ups after %0d start-of-data sets", d,
                           train_up_events[d], sod_sets));
    end
  endtask

  task automatic run_train_test(input string name, output bit found);
    found = (name == "train_words");
    if (!found) return;
    fork
      test_train_words();
    join
  endtask
