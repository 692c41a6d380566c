`timescale 1ps / 1ps

module lbn_credit_mgr_tb;

  import lbn_pkg::*;

  localparam int CLK_PERIOD = 1875;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int STEP_LIMIT = 5000;
  localparam int REFRESH = 256;
  localparam int LINK_DELAY = 6;
  localparam int TAKE_PERIOD = 4;
  localparam int unsigned SEED = 32'h0c2e_d17a;
  localparam int Dies = 2;

  // egress ring sizes each die advertises, P, NP and Cpl
  localparam int RingHdr[NumClasses] = '{64, 32, 544};
  localparam int RingData[NumClasses] = '{256, 64, 704};

  typedef struct {
    credit_upd_t [1:0] upd;
    longint            due;
  } link_item_t;

  logic clk;
  logic rst_n;
  longint cycle;
  logic link_reset;

  host_ctrl_t  [NumHosts-1:0]                                hs_ctrl       [Dies];
  ring_cfg_t   [NumHosts-1:0]                                egr_ring;
  logic                                                      upd_valid     [Dies];
  credit_upd_t [       1:0]                                  upd_in        [Dies];
  credit_upd_t [       1:0]                                  upd_out       [Dies];
  logic                                                      upd_taken;
  logic        [NumHosts-1:0][NumClasses-1:0][ CredHdrW-1:0] hdr_avail     [Dies];
  logic        [NumHosts-1:0][NumClasses-1:0][CredDataW-1:0] data_avail    [Dies];
  logic        [NumHosts-1:0][  RingHdrW-1:0]                cpl_hdr_avail [Dies];
  logic        [NumHosts-1:0][   RingSlotW:0]                cpl_data_avail[Dies];
  logic        [NumHosts-1:0][  RingHdrW-1:0]                cpl_hdr_free  [Dies];
  logic                                                      mg_credit_ok  [Dies];
  logic        [NumHosts-1:0]                                rel_valid     [Dies];
  logic        [NumHosts-1:0][    ClassW-1:0]                rel_class     [Dies];
  logic        [NumHosts-1:0][DataSlotsW-1:0]                rel_slots     [Dies];

  for (genvar d = 0; d < Dies; d++) begin : g_die
    lbn_credit_mgr u_dut (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .link_reset            (link_reset),
        .hs_ctrl               (hs_ctrl[d]),
        .cfg_egr_ring          (egr_ring),
        .cfg_credit_refresh    (16'(REFRESH)),
        .lrx_cm_upd_valid      (upd_valid[d]),
        .lrx_cm_upd            (upd_in[d]),
        .arb_cm_grant_valid    (1'b0),
        .arb_cm_grant_host     ('0),
        .arb_cm_grant_class    ('0),
        .arb_cm_grant_slots    ('0),
        .arb_cm_resv_hdr       ('0),
        .arb_cm_resv_slots     ('0),
        .cm_arb_hdr_avail      (hdr_avail[d]),
        .cm_arb_data_avail     (data_avail[d]),
        .cm_arb_cpl_hdr_avail  (cpl_hdr_avail[d]),
        .cm_arb_cpl_data_avail (cpl_data_avail[d]),
        .ing_cm_np_promised    ('0),
        .ing_cm_np_write       ('0),
        .cm_ing_cpl_hdr_free   (cpl_hdr_free[d]),
        .eg_cm_cpl_free_hdr    ('0),
        .eg_cm_cpl_free_data   ('0),
        .trk_cm_unreserve_valid(1'b0),
        .trk_cm_unreserve_host ('0),
        .trk_cm_unreserve_hdr  ('0),
        .trk_cm_unreserve_slots('0),
        .eg_cm_rel_valid       (rel_valid[d]),
        .eg_cm_rel_class       (rel_class[d]),
        .eg_cm_rel_slots       (rel_slots[d]),
        .dfr_cm_rel_valid      (1'b0),
        .dfr_cm_rel_host       ('0),
        .dfr_cm_rel_class      ('0),
        .dfr_cm_rel_slots      ('0),
        .cm_ltx_upd            (upd_out[d]),
        .ltx_cm_upd_taken      (upd_taken),
        .cm_mg_credit_ok       (mg_credit_ok[d]),
        .mg_cm_req_sent        (1'b0),
        .mg_cm_req_freed       (1'b0)
    );
  end

  // link model: the fields taken from one die reach the other after a fixed delay
  link_item_t link    [Dies][$];
  longint     last_sent [Dies][NumCredChans];
  int         muted_sent[Dies][NumHosts];
  int         max_gap;
  bit         gap_check;
  bit         hold_link;

  task automatic fail(input string reason);
    $display("FAIL lbn_credit_mgr_tb: %s (cycle %0d)", reason, cycle);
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

  function automatic int chan_index(input credit_upd_t u);
    if (u.chan == CredChanW'(CredChanMgmt)) return NumCredChans - 1;
    return int'(u.chan) * NumClasses + int'(u.tlp_class);
  endfunction

  always_comb begin
    for (int h = 0; h < NumHosts; h++) begin
      for (int c = 0; c < NumClasses; c++) begin
        egr_ring[h].hdr_size[c]  = RingHdrW'(RingHdr[c]);
        egr_ring[h].data_size[c] = (RingSlotW + 1)'(RingData[c]);
      end
    end
  end

  assign upd_taken = rst_n && (cycle % TAKE_PERIOD == 0);

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int d = 0; d < Dies; d++) begin
        link[d].delete();
        upd_valid[d] <= 1'b0;
        upd_in[d]    <= '0;
      end
    end else begin
      cycle <= cycle + 1;
      for (int d = 0; d < Dies; d++) begin
        if (upd_taken) begin
          link[d].push_back('{upd: upd_out[d], due: cycle + LINK_DELAY});
          for (int f = 0; f < 2; f++) begin
            if (upd_out[d][f].valid) begin
              int k;
              k = chan_index(upd_out[d][f]);
              if (gap_check && (cycle - last_sent[d][k] > max_gap)) begin
                max_gap = int'(cycle - last_sent[d][k]);
              end
              last_sent[d][k] = cycle;
              if (k < NumHosts * NumClasses && hs_ctrl[d][k/NumClasses].credit_mute) begin
                muted_sent[d][k/NumClasses]++;
              end
            end
          end
        end
        upd_valid[1-d] <= 1'b0;
        if (link[d].size() > 0 && link[d][0].due <= cycle && !hold_link) begin
          link_item_t it;
          it = link[d].pop_front();
          upd_valid[1-d] <= 1'b1;
          upd_in[1-d]    <= it.upd;
        end
      end
    end
  end

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic pulse_reinit(input int die, input int host, input bit load, input bit epoch);
    hs_ctrl[die][host].reinit     <= 1'b1;
    hs_ctrl[die][host].epoch_load <= load;
    hs_ctrl[die][host].epoch      <= epoch;
    @(posedge clk);
    hs_ctrl[die][host].reinit     <= 1'b0;
    hs_ctrl[die][host].epoch_load <= 1'b0;
    hs_ctrl[die][host].epoch      <= 1'b0;
  endtask

  task automatic release_credits(input int die, input int host, input int count);
    for (int i = 0; i < count; i++) begin
      rel_valid[die][host] <= 1'b1;
      rel_class[die][host] <= ClassW'(CLASS_P);
      rel_slots[die][host] <= DataSlotsW'(2);
      @(posedge clk);
      rel_valid[die][host] <= 1'b0;
      @(posedge clk);
    end
  endtask

  // waits until the far credits of one host and class reach a value
  task automatic wait_avail(input int die, input int host, input int hdr, input int data,
                            input string what);
    int n = 0;
    while (hdr_avail[die][host][CLASS_P] != CredHdrW'(hdr) ||
           data_avail[die][host][CLASS_P] != CredDataW'(data)) begin
      @(negedge clk);
      if (++n > STEP_LIMIT) begin
        fail($sformatf("%s: die %0d host %0d P credits %0d/%0d, expected %0d/%0d", what, die,
                       host, hdr_avail[die][host][CLASS_P], data_avail[die][host][CLASS_P], hdr,
                       data));
      end
    end
  endtask

  // no header or data credit for any class of the host over a number of cycles, sampled
  // between edges
  task automatic expect_no_credit(input int die, input int host, input int count,
                                  input string what);
    for (int i = 0; i <= count; i++) begin
      @(negedge clk);
      for (int c = 0; c < NumClasses; c++) begin
        if (hdr_avail[die][host][c] != '0 || data_avail[die][host][c] != '0) begin
          fail($sformatf("%s: die %0d host %0d class %0d has credit %0d/%0d", what, die, host,
                         c, hdr_avail[die][host][c], data_avail[die][host][c]));
        end
      end
    end
  endtask

  task automatic reset_duts();
    rst_n      <= 1'b0;
    link_reset <= 1'b0;
    hold_link = 1'b0;
    gap_check = 1'b0;
    for (int d = 0; d < Dies; d++) begin
      hs_ctrl[d]   <= '0;
      rel_valid[d] <= '0;
      rel_class[d] <= '0;
      rel_slots[d] <= '0;
      for (int h = 0; h < NumHosts; h++) muted_sent[d][h] = 0;
      for (int k = 0; k < NumCredChans; k++) last_sent[d][k] = 0;
    end
    wait_cycles(4);
    rst_n <= 1'b1;
    wait_cycles(2);
  endtask

  // after reset every die holds exactly the far ring partition
  task automatic test_bring_up();
    reset_duts();
    for (int d = 0; d < Dies; d++) begin
      for (int h = 0; h < NumHosts; h++) begin
        wait_avail(d, h, RingHdr[CLASS_P], RingData[CLASS_P], "bring-up");
      end
    end
    $display("bring-up: every host holds the far partition");
  endtask

  // a re-initialization with no update leaves the host without credit until an
  // update of the new epoch arrives
  task automatic test_reinit_without_update();
    int host = 1;
    hold_link = 1'b1;
    wait_cycles(LINK_DELAY + 2);
    pulse_reinit(0, host, 1'b1, 1'b1);
    expect_no_credit(0, host, 3 * REFRESH, "reinit without update");
    hold_link = 1'b0;
    expect_no_credit(0, host, 3 * REFRESH, "reinit against the old epoch");
    pulse_reinit(1, host, 1'b1, 1'b1);
    wait_avail(0, host, RingHdr[CLASS_P], RingData[CLASS_P], "reinit with the new epoch");
    wait_avail(1, host, RingHdr[CLASS_P], RingData[CLASS_P], "reinit with the new epoch");
    $display("reinit without update: no credit until the new epoch arrived");
  endtask

  // die 1 finished a quiesce and flipped its epoch, die 0 is hot reset before it flips
  // and then takes die 1's epoch from DOWN_ACK; die 0's update of its old advertisement
  // must never be applied by die 1
  task automatic test_update_during_hot_reset();
    int host = 0;
    int extra = 5;
    bit old_epoch;
    release_credits(0, host, extra);
    release_credits(1, host, 3);
    wait_avail(1, host, RingHdr[CLASS_P] + extra, RingData[CLASS_P] + 2 * extra,
               "hot reset setup");
    wait_avail(0, host, RingHdr[CLASS_P] + 3, RingData[CLASS_P] + 6, "hot reset setup");
    old_epoch = 1'b0;

    // die 1 re-initializes for its quiesce
    pulse_reinit(1, host, 1'b1, !old_epoch);
    wait_cycles(2);

    // die 0 sends HOST_DOWN, die 1 answers with DOWN_ACK and the epoch of die 0
    hs_ctrl[0][host].credit_mute <= 1'b1;
    wait_cycles(REFRESH);
    pulse_reinit(1, host, 1'b1, old_epoch);
    gap_check = 1'b1;
    max_gap   = 0;
    for (int i = 0; i < 3 * REFRESH; i++) begin
      expect_no_credit(0, host, 1, "update during hot reset");
      expect_no_credit(1, host, 0, "update during hot reset");
    end
    for (int d = 0; d < Dies; d++) begin
      for (int k = 0; k < NumCredChans; k++) begin
        if (k / NumClasses != host && cycle - last_sent[d][k] > REFRESH) begin
          fail($sformatf("update during hot reset: die %0d channel %0d not refreshed", d, k));
        end
      end
    end
    if (muted_sent[0][host] != 0) begin
      fail($sformatf("update during hot reset: %0d updates of the muted host sent",
                     muted_sent[0][host]));
    end
    if (max_gap > REFRESH) begin
      fail($sformatf("update during hot reset: another channel waited %0d cycles", max_gap));
    end
    gap_check = 1'b0;

    // DOWN_ACK arrives at die 0, the mute ends after its re-initialization
    hs_ctrl[0][host].reinit     <= 1'b1;
    hs_ctrl[0][host].epoch_load <= 1'b1;
    hs_ctrl[0][host].epoch      <= old_epoch;
    @(posedge clk);
    hs_ctrl[0][host].reinit      <= 1'b0;
    hs_ctrl[0][host].epoch_load  <= 1'b0;
    hs_ctrl[0][host].epoch       <= 1'b0;
    hs_ctrl[0][host].credit_mute <= 1'b0;
    wait_avail(1, host, RingHdr[CLASS_P], RingData[CLASS_P], "rejoin");
    wait_avail(0, host, RingHdr[CLASS_P], RingData[CLASS_P], "rejoin");
    for (int i = 0; i < 2 * REFRESH; i++) begin
      @(negedge clk);
      if (hdr_avail[1][host][CLASS_P] != CredHdrW'(RingHdr[CLASS_P])) begin
        fail($sformatf("rejoin: die 1 took limit %0d, die 0 advertises %0d",
                       hdr_avail[1][host][CLASS_P], RingHdr[CLASS_P]));
      end
    end
    for (int f = 0; f < 2; f++) begin
      if (upd_out[0][f].valid && upd_out[0][f].chan == CredChanW'(host) &&
          upd_out[0][f].epoch != old_epoch) begin
        fail("rejoin: die 0 did not take the epoch of DOWN_ACK");
      end
    end
    $display("update during hot reset: muted for %0d cycles, other channels within %0d cycles",
             4 * REFRESH, max_gap);
  endtask

  // a link reset returns both dies to epoch 0 and the full partition
  task automatic test_link_reset();
    pulse_reinit(0, 2, 1'b0, 1'b0);
    pulse_reinit(1, 2, 1'b0, 1'b0);
    wait_avail(0, 2, RingHdr[CLASS_P], RingData[CLASS_P], "flip");
    link_reset <= 1'b1;
    @(posedge clk);
    link_reset <= 1'b0;
    // no credit is left in the cycle after the reset, before the far die advertises again
    @(negedge clk);
    for (int d = 0; d < Dies; d++) begin
      if (hdr_avail[d] != '0 || data_avail[d] != '0 || mg_credit_ok[d]) begin
        fail($sformatf("link reset: die %0d kept credits", d));
      end
    end
    for (int d = 0; d < Dies; d++) begin
      for (int h = 0; h < NumHosts; h++) begin
        wait_avail(d, h, RingHdr[CLASS_P], RingData[CLASS_P], "link reset");
      end
    end
    wait_cycles(2 * REFRESH);
    for (int d = 0; d < Dies; d++) begin
      for (int f = 0; f < 2; f++) begin
        if (upd_out[d][f].valid && upd_out[d][f].epoch) fail("link reset: epoch not 0");
      end
    end
    $display("link reset: epochs back to 0, partitions advertised again");
  endtask

  initial begin
    $display("lbn_credit_mgr_tb seed %0d", SEED);
    void'($urandom(SEED));
    cycle = 0;
    rst_n = 1'b0;
    link_reset = 1'b0;
    for (int d = 0; d < Dies; d++) begin
      hs_ctrl[d] = '0;
      rel_valid[d] = '0;
      rel_class[d] = '0;
      rel_slots[d] = '0;
      upd_valid[d] = 1'b0;
      upd_in[d] = '0;
    end

    test_bring_up();
    test_reinit_without_update();
    test_update_during_hot_reset();
    test_link_reset();

    $display("PASS lbn_credit_mgr_tb");
    $finish;
  end

endmodule
