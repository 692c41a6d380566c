`timescale 1ps / 1ps

module lbn_arbiter_tb;
  import lbn_pkg::*;

  localparam int ClkPeriod = 1875;
  localparam int unsigned Seed = 32'h0a7b_1d2e;
  localparam longint WatchdogCycles = 400000;
  localparam int NumChans = NumCredChans;
  localparam int CplGuard = 2;
  // headers a later NP credit leaves free: the 64 completions of a 4 KB read and one more
  localparam int CplReadSpare = 65;
  localparam int CplRingHdrMin = 128 + CplReadSpare;
  localparam int TakePeriod = 4;
  localparam int RefreshCycles = 64;
  localparam int HistoryDepth = 4;
  localparam int ShareTolerancePct = 5;
  localparam int StarveSlack = 12;
  localparam int MgmtBuffers = 2;
  localparam int PromiseCap = 8;

  class req_c;
    int         host;
    int         tlp_class;
    hdr_entry_t entry;
    bit         eligible;
    bit         incomplete;
    int         need_hdr;
    int         need_slots;
    longint     enq_cycle;
  endclass

  class cpl_c;
    int host;
    int hdr;
    int slots;
    bit last;
    int remainder_hdr;
    int remainder_slots;
  endclass

  // dut ports
  logic                                                        clk;
  logic                                                        rst_n;
  logic                                                        link_reset;
  logic        [  NumHosts-1:0][          11:0]                cfg_drr_quantum;
  logic        [          15:0]                                cfg_starve_bound;
  logic        [          15:0]                                cfg_credit_refresh;
  host_ctrl_t  [  NumHosts-1:0]                                hs_ctrl;
  ring_cfg_t   [  NumHosts-1:0]                                cfg_egr_ring;
  logic        [  NumHosts-1:0][NumClasses-1:0]                st_arb_head_valid;
  logic        [  NumHosts-1:0][NumClasses-1:0]                st_arb_head_eligible;
  logic        [  NumHosts-1:0][NumClasses-1:0]                st_arb_head_complete;
  logic                                                        arb_pk_incomplete;
  logic        [  NumHosts-1:0]                                pk_arb_done;
  logic        [  NumHosts-1:0][           2:0]                pk_arb_charge;
  logic        [  NumHosts-1:0]                                arb_open;
  hdr_entry_t  [  NumHosts-1:0][NumClasses-1:0]                st_arb_head;
  logic        [  NumHosts-1:0][NumClasses-1:0]                st_arb_next_valid;
  logic        [  NumHosts-1:0][NumClasses-1:0]                st_arb_next_eligible;
  logic        [  NumHosts-1:0]                                ing_arb_close;
  logic        [  NumHosts-1:0]                                ing_arb_nullify;
  hdr_entry_t  [  NumHosts-1:0][NumClasses-1:0]                st_arb_next;
  logic        [  NumHosts-1:0][NumClasses-1:0]                arb_st_pop;
  logic        [  NumHosts-1:0][NumClasses-1:0][ CredHdrW-1:0] cm_arb_hdr_avail;
  logic        [  NumHosts-1:0][NumClasses-1:0][CredDataW-1:0] cm_arb_data_avail;
  logic        [  NumHosts-1:0][  RingHdrW-1:0]                cm_arb_cpl_hdr_avail;
  logic        [  NumHosts-1:0][   RingSlotW:0]                cm_arb_cpl_data_avail;
  logic                                                        arb_cm_grant_valid;
  logic        [     HostW-1:0]                                arb_cm_grant_host;
  logic        [    ClassW-1:0]                                arb_cm_grant_class;
  logic        [DataSlotsW-1:0]                                arb_cm_grant_slots;
  logic        [  RingHdrW-1:0]                                arb_cm_resv_hdr;
  logic        [   RingSlotW:0]                                arb_cm_resv_slots;
  logic        [  NumHosts-1:0][TrkEntries-1:0]                trk_arb_expired;
  logic                                                        arb_trk_grant_valid;
  logic        [     HostW-1:0]                                arb_trk_grant_host;
  logic        [   TrkIdxW-1:0]                                arb_trk_grant_idx;
  logic        [  RingHdrW-1:0]                                arb_trk_grant_hdr;
  logic        [   RingSlotW:0]                                arb_trk_grant_slots;
  logic                                                        arb_trk_discard_valid;
  logic        [     HostW-1:0]                                arb_trk_discard_host;
  logic        [   TrkIdxW-1:0]                                arb_trk_discard_idx;
  logic                                                        arb_pk_valid;
  logic                                                        pk_arb_ready;
  logic        [     HostW-1:0]                                arb_pk_host;
  hdr_entry_t                                                  arb_pk_entry;
  logic                                                        arb_pk_discard;
  logic        [  NumHosts-1:0]                                arb_hs_granted;
  logic        [  NumHosts-1:0][           7:0]                ing_cm_np_promised;
  logic        [  NumHosts-1:0]                                ing_cm_np_write;
  logic        [  NumHosts-1:0][  RingHdrW-1:0]                cm_ing_cpl_hdr_free;
  logic        [  NumHosts-1:0][  RingHdrW-1:0]                eg_cm_cpl_free_hdr;
  logic        [  NumHosts-1:0][   RingSlotW:0]                eg_cm_cpl_free_data;
  logic                                                        trk_cm_unreserve_valid;
  logic        [     HostW-1:0]                                trk_cm_unreserve_host;
  logic        [  RingHdrW-1:0]                                trk_cm_unreserve_hdr;
  logic        [   RingSlotW:0]                                trk_cm_unreserve_slots;
  logic        [  NumHosts-1:0]                                eg_cm_rel_valid;
  logic        [  NumHosts-1:0][    ClassW-1:0]                eg_cm_rel_class;
  logic        [  NumHosts-1:0][DataSlotsW-1:0]                eg_cm_rel_slots;
  logic                                                        dfr_cm_rel_valid;
  logic        [     HostW-1:0]                                dfr_cm_rel_host;
  logic        [    ClassW-1:0]                                dfr_cm_rel_class;
  logic        [DataSlotsW-1:0]                                dfr_cm_rel_slots;
  logic                                                        lrx_cm_upd_valid;
  credit_upd_t [           1:0]                                lrx_cm_upd;
  credit_upd_t [           1:0]                                cm_ltx_upd;
  logic                                                        ltx_cm_upd_taken;
  logic                                                        cm_mg_credit_ok;
  logic                                                        mg_cm_req_sent;
  logic                                                        mg_cm_req_freed;

  lbn_credit_mgr u_credit_mgr (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .link_reset            (link_reset),
      .hs_ctrl               (hs_ctrl),
      .cfg_egr_ring          (cfg_egr_ring),
      .cfg_credit_refresh    (cfg_credit_refresh),
      .lrx_cm_upd_valid      (lrx_cm_upd_valid),
      .lrx_cm_upd            (lrx_cm_upd),
      .arb_cm_grant_valid    (arb_cm_grant_valid),
      .arb_cm_grant_host     (arb_cm_grant_host),
      .arb_cm_grant_class    (arb_cm_grant_class),
      .arb_cm_grant_slots    (arb_cm_grant_slots),
      .arb_cm_resv_hdr       (arb_cm_resv_hdr),
      .arb_cm_resv_slots     (arb_cm_resv_slots),
      .cm_arb_hdr_avail      (cm_arb_hdr_avail),
      .cm_arb_data_avail     (cm_arb_data_avail),
      .cm_arb_cpl_hdr_avail  (cm_arb_cpl_hdr_avail),
      .cm_arb_cpl_data_avail (cm_arb_cpl_data_avail),
      .ing_cm_np_promised    (ing_cm_np_promised),
      .ing_cm_np_write       (ing_cm_np_write),
      .cm_ing_cpl_hdr_free   (cm_ing_cpl_hdr_free),
      .eg_cm_cpl_free_hdr    (eg_cm_cpl_free_hdr),
      .eg_cm_cpl_free_data   (eg_cm_cpl_free_data),
      .trk_cm_unreserve_valid(trk_cm_unreserve_valid),
      .trk_cm_unreserve_host (trk_cm_unreserve_host),
      .trk_cm_unreserve_hdr  (trk_cm_unreserve_hdr),
      .trk_cm_unreserve_slots(trk_cm_unreserve_slots),
      .eg_cm_rel_valid       (eg_cm_rel_valid),
      .eg_cm_rel_class       (eg_cm_rel_class),
      .eg_cm_rel_slots       (eg_cm_rel_slots),
      .dfr_cm_rel_valid      (dfr_cm_rel_valid),
      .dfr_cm_rel_host       (dfr_cm_rel_host),
      .dfr_cm_rel_class      (dfr_cm_rel_class),
      .dfr_cm_rel_slots      (dfr_cm_rel_slots),
      .cm_ltx_upd            (cm_ltx_upd),
      .ltx_cm_upd_taken      (ltx_cm_upd_taken),
      .cm_mg_credit_ok       (cm_mg_credit_ok),
      .mg_cm_req_sent        (mg_cm_req_sent),
      .mg_cm_req_freed       (mg_cm_req_freed)
  );

  lbn_arbiter u_arbiter (
      .clk                  (clk),
      .rst_n                (rst_n),
      .link_reset           (link_reset),
      .cfg_drr_quantum      (cfg_drr_quantum),
      .cfg_starve_bound     (cfg_starve_bound),
      .hs_ctrl              (hs_ctrl),
      .st_arb_head_valid    (st_arb_head_valid),
      .st_arb_head_eligible (st_arb_head_eligible),
      .st_arb_head_complete (st_arb_head_complete),
      .st_arb_head          (st_arb_head),
      .st_arb_next_valid    (st_arb_next_valid),
      .st_arb_next_eligible (st_arb_next_eligible),
      .st_arb_next          (st_arb_next),
      .arb_st_pop           (arb_st_pop),
      .ing_arb_close        (ing_arb_close),
      .ing_arb_nullify      (ing_arb_nullify),
      .cm_arb_hdr_avail     (cm_arb_hdr_avail),
      .cm_arb_data_avail    (cm_arb_data_avail),
      .cm_arb_cpl_hdr_avail (cm_arb_cpl_hdr_avail),
      .cm_arb_cpl_data_avail(cm_arb_cpl_data_avail),
      .arb_cm_grant_valid   (arb_cm_grant_valid),
      .arb_cm_grant_host    (arb_cm_grant_host),
      .arb_cm_grant_class   (arb_cm_grant_class),
      .arb_cm_grant_slots   (arb_cm_grant_slots),
      .arb_cm_resv_hdr      (arb_cm_resv_hdr),
      .arb_cm_resv_slots    (arb_cm_resv_slots),
      .trk_arb_expired      (trk_arb_expired),
      .arb_trk_grant_valid  (arb_trk_grant_valid),
      .arb_trk_grant_host   (arb_trk_grant_host),
      .arb_trk_grant_idx    (arb_trk_grant_idx),
      .arb_trk_grant_hdr    (arb_trk_grant_hdr),
      .arb_trk_grant_slots  (arb_trk_grant_slots),
      .arb_trk_discard_valid(arb_trk_discard_valid),
      .arb_trk_discard_host (arb_trk_discard_host),
      .arb_trk_discard_idx  (arb_trk_discard_idx),
      .arb_pk_valid         (arb_pk_valid),
      .pk_arb_ready         (pk_arb_ready),
      .arb_pk_host          (arb_pk_host),
      .arb_pk_entry         (arb_pk_entry),
      .arb_pk_discard       (arb_pk_discard),
      .arb_pk_incomplete    (arb_pk_incomplete),
      .pk_arb_done          (pk_arb_done),
      .pk_arb_charge        (pk_arb_charge),
      .arb_open             (arb_open),
      .arb_hs_granted       (arb_hs_granted)
  );

  // test state
  longint                                cycle;
  int                                    next_trk;
  bit                                    traffic_on;
  bit                                    quiet;
  bit                                    writes_only;
  bit                                    random_hold;
  bit                                    random_expire;
  bit                                    far_release_on;
  int                                    np_made;
  bit                                    promise_on;
  bit                                    hold_cpl;

  // store heads
  req_c                                  queue             [  NumHosts] [  NumClasses] [$];
  int                                    head_delay        [  NumHosts] [  NumClasses];
  int                                    next_delay        [  NumHosts] [  NumClasses];
  req_c                                  just_popped       [  NumHosts] [  NumClasses];
  longint                                last_pop          [  NumHosts] [  NumClasses];
  longint                                pops_seen;
  bit                                    next_prompt;
  longint                                pops_back_to_back;
  longint                                pops_second_cycle;

  // far receiver, cumulative counts per host and class
  int                                    far_ring_hdr      [NumClasses];
  int                                    far_ring_data     [NumClasses];
  bit                                    far_epoch         [  NumHosts];
  longint                                far_used_hdr      [  NumHosts] [  NumClasses];
  longint                                far_used_data     [  NumHosts] [  NumClasses];
  longint                                far_freed_hdr     [  NumHosts] [  NumClasses];
  longint                                far_freed_data    [  NumHosts] [  NumClasses];
  longint                                far_sent_hdr      [  NumHosts] [  NumClasses];
  longint                                far_sent_data     [  NumHosts] [  NumClasses];
  int                                    far_pending       [         $];
  longint                                far_pending_at    [         $];
  longint                                mgmt_limit_sent;
  longint                                mgmt_used;
  longint                                mgmt_limit_seen;
  bit                                    host_up           [  NumHosts];
  bit                                    host_reinit       [  NumHosts];
  logic   [NumHosts-1:0][NumClasses-1:0] host_hold;

  // local advertisement model
  int                                    adv_hdr           [  NumChans];
  int                                    adv_data          [  NumChans];
  bit                                    adv_epoch         [  NumHosts];
  int                                    hist_hdr          [  NumChans] [HistoryDepth];
  int                                    hist_data         [  NumChans] [HistoryDepth];
  bit                                    hist_epoch        [  NumHosts] [HistoryDepth];
  longint                                last_sent         [  NumChans];
  longint                                worst_gap;
  bit                                    gap_check_on;

  // completion space model
  int                                    resv_hdr          [  NumHosts];
  int                                    resv_slots        [  NumHosts];
  int                                    occ_hdr           [  NumHosts];
  int                                    occ_slots         [  NumHosts];
  int                                    cpl_ring_hdr;
  int                                    cpl_ring_slots;
  int                                    promised          [  NumHosts];
  bit                                    promise_last      [  NumHosts];
  longint                                tight_promised;
  cpl_c                                  cpl_queue         [         $];
  longint                                cpl_due           [         $];
  int                                    drain_hdr         [         $];
  int                                    drain_slots       [         $];
  int                                    drain_host        [         $];
  longint                                drain_due         [         $];

  // packer sink and measurements
  int                                    sink_backlog;
  longint                                granted_slots     [  NumHosts];
  longint                                granted_count     [  NumHosts];
  longint                                max_wait          [  NumHosts];
  longint                                wait_start        [  NumHosts];
  int                                    discards_seen;
  int                                    discards_made;
  int                                    late_expiries;
  bit                                    late_expire;
  int                                    late_sends;
  logic   [NumHosts-1:0][TrkEntries-1:0] expired_prev;

  // cut-through: the TLP each host's ingress is still writing, the packer's open TLPs
  int                                    incomplete_pct;
  int                                    traffic_pct;
  int                                    finish_odds;
  req_c                                  inc_req           [  NumHosts];
  req_c                                  closing           [  NumHosts];
  bit                                    discard_due       [  NumHosts];
  int                                    discard_due_idx   [  NumHosts];
  bit                                    popped_open       [  NumHosts] [  NumClasses];
  bit                                    pk_open           [  NumHosts];
  int                                    pk_open_class     [  NumHosts];
  longint                                pk_done_at        [  NumHosts];
  int                                    charge_period;
  longint                                charged           [  NumHosts];
  int                                    open_grants;
  int                                    ring_waits;

  task automatic fail(input string reason);
    $display("FAIL lbn_arbiter_tb: %s (cycle %0d)", reason, cycle);
    $fatal(1, reason);
  endtask

  function automatic int chan_of(input int host, input int tlp_class);
    return host * NumClasses + tlp_class;
  endfunction

  // worst-case completions, walked block by block
  function automatic void expected_need(input tlp_hdr_t hdr, output int count, output int slots);
    tlp_dw0_t dw0;
    int       length;
    longint   addr;
    longint   remaining;
    dw0    = tlp_dw0_t'(hdr[31:0]);
    length = (dw0.length == 0) ? 1024 : int'(dw0.length);
    count  = 1;
    slots  = 0;
    if (!dw0.fmt[1] && (dw0.tlp_type == TypeMem || dw0.tlp_type == TypeMemLk)) begin
      addr      = dw0.fmt[0] ? longint'(hdr[127:98]) * 4 : longint'(hdr[95:66]) * 4;
      remaining = longint'(length) * 4;
      count     = 0;
      while (remaining > 0) begin
        longint chunk;
        chunk = 64 - (addr % 64);
        if (chunk > remaining) begin
          chunk = remaining;
        end
        count++;
        slots += int'((chunk + 15) / 16);
        addr += chunk;
        remaining -= chunk;
      end
    end else if (dw0.tlp_type == TypeFetchAdd || dw0.tlp_type == TypeSwap) begin
      slots = (length + 3) / 4;
    end else if (dw0.tlp_type == TypeCas) begin
      slots = (length / 2 + 3) / 4;
    end else if (!dw0.fmt[1]) begin
      slots = 1;
    end
  endfunction

  // reads of one dword in the promised-header phase, so every queued read fits a last entry
  bit np_short = 1'b0;

  function automatic req_c make_req(input int host, input int tlp_class, input bit big_write);
    req_c             r;
    tlp_dw0_t         dw0;
    logic     [127:0] hdr;
    int               length;
    int               kind;
    r           = new();
    r.host      = host;
    r.tlp_class = tlp_class;
    r.eligible  = (tlp_class == CLASS_P) || ($urandom_range(3) != 0);
    hdr         = {$urandom(), $urandom(), $urandom(), $urandom()};
    dw0         = tlp_dw0_t'(hdr[31:0]);
    r.entry     = '0;
    if (big_write) begin
      dw0.fmt            = FmtData4Dw;
      dw0.tlp_type       = TypeMem;
      dw0.length         = 64;
      r.entry.data_slots = 16;
      r.entry.hdr_4dw    = 1'b1;
    end else if (tlp_class == CLASS_NP) begin
      kind = $urandom_range(9);
      dw0.fmt = $urandom_range(1) ? FmtNoData4Dw : FmtNoData3Dw;
      if (kind < 6) begin
        dw0.tlp_type = (kind == 0) ? TypeMemLk : TypeMem;
        dw0.length   = LenW'($urandom_range(kind < 3 ? 32 : 1023));
        if (np_short) dw0.length = 1;
      end else if (kind == 6) begin
        dw0.tlp_type = $urandom_range(1) ? TypeIo : TypeCfg0;
        dw0.length   = 1;
      end else if (kind == 7) begin
        dw0.tlp_type       = $urandom_range(1) ? TypeIo : TypeCfg1;
        dw0.fmt            = FmtData3Dw;
        dw0.length         = 1;
        r.entry.data_slots = 1;
      end else begin
        dw0.tlp_type = (kind == 8) ? TypeFetchAdd : TypeCas;
        dw0.fmt = FmtData4Dw;
        dw0.length = (kind == 8) ? LenW'($urandom_range(2, 1)) : LenW'(2 << $urandom_range(2));
        r.entry.data_slots = data_slots_of(dw0.length);
      end
      r.entry.hdr_4dw = dw0.fmt[0];
    end else begin
      length             = $urandom_range(MaxPayloadDw, 1);
      dw0.fmt            = $urandom_range(1) ? FmtData4Dw : FmtData3Dw;
      dw0.tlp_type       = (tlp_class == CLASS_P) ? TypeMem : TypeCpl;
      dw0.length         = LenW'(length);
      r.entry.data_slots = data_slots_of(LenW'(length));
      r.entry.hdr_4dw    = dw0.fmt[0];
    end
    hdr[31:0]         = dw0;
    r.entry.hdr       = hdr;
    r.entry.tlp_class = ClassW'(tlp_class);
    r.entry.length_dw = dw0.length;
    r.entry.trk_idx   = TrkIdxW'(next_trk);
    next_trk          = (next_trk + 1) % TrkEntries;
    expected_need(hdr, r.need_hdr, r.need_slots);
    return r;
  endfunction

  // a posted write of one to eight dwords, always in order
  function automatic req_c make_small(input int host);
    req_c r;
    r = make_req(host, CLASS_P, 1'b0);
    r.entry.length_dw = LenW'($urandom_range(8, 1));
    r.entry.data_slots = data_slots_of(r.entry.length_dw);
    r.entry.hdr[9:0] = r.entry.length_dw;
    r.entry.hdr_4dw = 1'b0;
    r.entry.hdr[29] = 1'b0;
    return r;
  endfunction

  // one ring kept full of small writes for a number of cycles
  task automatic stream_small(input int host, input int cycles);
    for (int n = 0; n < cycles; n++) begin
      @(negedge clk);
      while (queue[host][CLASS_P].size() < 8) begin
        queue[host][CLASS_P].push_back(make_small(host));
      end
    end
  endtask

  // clock
  initial begin
    clk = 1'b0;
    forever #(ClkPeriod / 2) clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      fail("watchdog expired");
    end
  end

  // heads as the store shows them: the entry behind the head moves up at once after a pop when
  // it was shown, otherwise the new head comes a cycle or two later
  always_comb begin
    for (int h = 0; h < NumHosts; h++) begin
      for (int c = 0; c < NumClasses; c++) begin
        st_arb_head_valid[h][c] = (queue[h][c].size() != 0) && (head_delay[h][c] == 0);
        st_arb_head_eligible[h][c] = st_arb_head_valid[h][c] && queue[h][c][0].eligible;
        st_arb_head_complete[h][c] = (queue[h][c].size() == 0) || !queue[h][c][0].incomplete;
        st_arb_head[h][c] = (queue[h][c].size() != 0) ? queue[h][c][0].entry : '0;
        st_arb_next_valid[h][c]    = st_arb_head_valid[h][c] && (queue[h][c].size() > 1) &&
            (next_delay[h][c] == 0);
        st_arb_next[h][c] = (queue[h][c].size() > 1) ? queue[h][c][1].entry : '0;
        st_arb_next_eligible[h][c] = st_arb_next_valid[h][c] && queue[h][c][1].eligible;
      end
    end
  end

  // grant side checks, the pop and the outputs come in the same cycle, the tracker's discard
  // one cycle later
  always @(posedge clk) begin
    if (rst_n) begin
      for (int h = 0; h < NumHosts; h++) begin
        if (discard_due[h]) begin
          discard_due[h] = 1'b0;
          if (!arb_trk_discard_valid || arb_trk_discard_host != HostW'(h) ||
              arb_trk_discard_idx != TrkIdxW'(discard_due_idx[h])) begin
            fail("discard not reported to the tracker");
          end
        end else if (arb_trk_discard_valid && arb_trk_discard_host == HostW'(h)) begin
          fail("tracker discard without a discarded grant");
        end
      end
      for (int h = 0; h < NumHosts; h++) begin
        for (int c = 0; c < NumClasses; c++) begin
          if (arb_st_pop[h][c]) begin
            bit shown;
            if (queue[h][c].size() == 0 || !st_arb_head_valid[h][c]) begin
              fail("pop of an empty queue");
            end
            shown = st_arb_next_valid[h][c];
            popped_open[h][c] = !st_arb_head_complete[h][c];
            just_popped[h][c] = queue[h][c].pop_front();
            head_delay[h][c] = shown ? 0 : $urandom_range(1);
            next_delay[h][c] = next_prompt ? 0 : $urandom_range(2);
            pops_seen++;
            if (last_pop[h][c] == cycle - 1) begin
              pops_back_to_back++;
            end
            if (last_pop[h][c] == cycle - 2) begin
              pops_second_cycle++;
            end
            last_pop[h][c] = cycle;
          end else if (next_delay[h][c] > 0) begin
            next_delay[h][c]--;
          end
        end
      end
      for (int h = 0; h < NumHosts; h++) begin
        for (int c = 0; c < NumClasses; c++) begin
          if (just_popped[h][c] != null) begin
            req_c r;
            r = just_popped[h][c];
            just_popped[h][c] = null;
            if (!arb_pk_valid || arb_pk_host != HostW'(h) || arb_pk_entry != r.entry) begin
              fail("packer grant does not carry the popped head");
            end
            if (arb_pk_discard) begin
              if (!trk_arb_expired[h][r.entry.trk_idx] || c != CLASS_NP) begin
                fail("discard of a live request");
              end
              if (arb_trk_discard_valid && arb_trk_discard_host == HostW'(h)) begin
                fail("tracker discard ahead of its register");
              end
              discard_due[h] = 1'b1;
              discard_due_idx[h] = int'(r.entry.trk_idx);
              trk_arb_expired[h][r.entry.trk_idx] = 1'b0;
              schedule_discard(h);
              discards_seen++;
            end else begin
              int cost;
              if (arb_pk_incomplete != popped_open[h][c]) begin
                fail("incomplete flag does not follow the popped head");
              end
              if (pk_open[h] && pk_open_class[h] == c) begin
                fail($sformatf("host %0d class %0d granted behind its open TLP", h, c));
              end
              if (arb_pk_incomplete) begin
                if (pk_open[h]) begin
                  fail($sformatf("host %0d granted a second open TLP", h));
                end
                pk_open[h]       = 1'b1;
                pk_open_class[h] = c;
                pk_done_at[h]    = cycle + $urandom_range(400, 5);
                open_grants++;
              end
              if (!arb_cm_grant_valid || arb_cm_grant_host != HostW'(h) ||
                  arb_cm_grant_class != ClassW'(c) || arb_cm_grant_slots != r.entry.data_slots) begin
                fail("credit grant does not match the pop");
              end
              if (!arb_hs_granted[h]) begin
                fail("granted pulse missing");
              end
              // an expiry after the decision meets the grant in the tracker, which keeps it
              if (expired_prev[h][r.entry.trk_idx] && c == CLASS_NP) begin
                fail("expired request sent");
              end
              if (trk_arb_expired[h][r.entry.trk_idx] && c == CLASS_NP) begin
                trk_arb_expired[h][r.entry.trk_idx] = 1'b0;
                discards_made--;
                late_sends++;
              end

              // far credits, against what was advertised with the right epoch
              far_used_hdr[h][c] += 1;
              far_used_data[h][c] += r.entry.data_slots;
              if (far_used_hdr[h][c] > far_sent_hdr[h][c] ||
                  far_used_data[h][c] > far_sent_data[h][c]) begin
                fail($sformatf("host %0d class %0d granted beyond its credits", h, c));
              end
              far_pending.push_back(chan_of(h, c) * 256 + int'(r.entry.data_slots));
              far_pending_at.push_back(cycle + $urandom_range(60, 5));

              // completion space
              if (c == CLASS_NP) begin
                if (!arb_trk_grant_valid || arb_trk_grant_idx != r.entry.trk_idx ||
                    int'(arb_trk_grant_hdr) != r.need_hdr - 1 ||
                    int'(arb_trk_grant_slots) != r.need_slots ||
                    int'(arb_cm_resv_hdr) != r.need_hdr - 1 ||
                    int'(arb_cm_resv_slots) != r.need_slots) begin
                  fail($sformatf(
                       "reservation %0d/%0d, expected %0d/%0d for header %h",
                       arb_trk_grant_hdr + 1,
                       arb_trk_grant_slots,
                       r.need_hdr,
                       r.need_slots,
                       r.entry.hdr
                       ));
                end
                resv_hdr[h] += r.need_hdr - 1;
                resv_slots[h] += r.need_slots;
                schedule_completions(h, r);
              end else if (arb_trk_grant_valid) begin
                fail("tracker grant for a posted or completion");
              end
              cost = (r.entry.hdr_4dw ? 2 : 1) + int'(r.entry.data_slots);
              granted_slots[h] += cost;
              granted_count[h] += 1;
              wait_start[h] = -1;
            end
          end
        end
      end
      if (arb_pk_valid && pk_arb_ready) begin
        sink_backlog += (arb_pk_entry.hdr_4dw ? 2 : 1) + int'(arb_pk_entry.data_slots);
      end
      for (int h = 0; h < NumHosts; h++) begin
        if (pk_arb_done[h]) begin
          if (!pk_open[h]) begin
            fail($sformatf("host %0d open TLP state lost", h));
          end
          pk_open[h] = 1'b0;
        end
        if (pk_open[h] && queue[h][pk_open_class[h]].size() != 0 &&
            st_arb_head_valid[h][pk_open_class[h]]) begin
          ring_waits++;
        end
      end
      sink_backlog = (sink_backlog > 4) ? sink_backlog - 4 : 0;
      for (int h = 0; h < NumHosts; h++) begin
        for (int c = 0; c < NumClasses; c++) begin
          if (head_delay[h][c] > 0 && !arb_st_pop[h][c]) begin
            head_delay[h][c]--;
          end
        end
      end
      expired_prev = trk_arb_expired;
    end
  end

  // a completer answers with the worst-case split or with fewer, larger completions
  task automatic schedule_completions(input int host, input req_c r);
    int parts;
    int left_hdr;
    int left_slots;
    left_hdr   = r.need_hdr;
    left_slots = r.need_slots;
    parts      = $urandom_range(r.need_hdr, 1);
    for (int k = 0; k < parts; k++) begin
      cpl_c c;
      c       = new();
      c.host  = host;
      c.hdr   = 1;
      c.slots = (k == parts - 1) ? left_slots : $urandom_range(left_slots / (parts - k));
      c.last  = (k == parts - 1);
      left_hdr--;
      left_slots -= c.slots;
      c.remainder_hdr   = c.last ? left_hdr : 0;
      c.remainder_slots = 0;
      cpl_queue.push_back(c);
      cpl_due.push_back(cycle + $urandom_range(200, 20));
    end
  endtask

  // the tracker frees a discarded entry and its ingress header
  task automatic schedule_discard(input int host);
    cpl_c c;
    c                 = new();
    c.host            = host;
    c.hdr             = 0;
    c.slots           = 0;
    c.last            = 1'b1;
    c.remainder_hdr   = 1;
    c.remainder_slots = 0;
    cpl_queue.push_back(c);
    cpl_due.push_back(cycle + 2);
  endtask

  // tracker, egress and far side models
  // The ingress close of a TLP is seen by the arbiter one cycle before the head turns complete,
  // as the store shows it.
  always @(negedge clk) begin
    ing_arb_nullify <= '0;
    for (int h = 0; h < NumHosts; h++) begin
      ing_arb_close[h] <= 1'b0;
      if (closing[h] != null) begin
        closing[h].incomplete = 1'b0;
        closing[h] = null;
      end
    end
    trk_cm_unreserve_valid <= 1'b0;
    ing_cm_np_write        <= '0;
    eg_cm_rel_valid        <= '0;
    dfr_cm_rel_valid       <= 1'b0;
    lrx_cm_upd_valid       <= 1'b0;
    mg_cm_req_sent         <= 1'b0;
    mg_cm_req_freed        <= 1'b0;
    for (int h = 0; h < NumHosts; h++) begin
      ing_cm_np_promised[h] <= 8'(promised[h]);
    end
    if (rst_n && !quiet) begin

      // completions arrive one per cycle and drain later
      if (!hold_cpl && cpl_queue.size() != 0 && cpl_due[0] <= cycle) begin
        cpl_c c;
        c = cpl_queue.pop_front();
        void'(cpl_due.pop_front());
        trk_cm_unreserve_valid <= 1'b1;
        trk_cm_unreserve_host  <= HostW'(c.host);
        trk_cm_unreserve_hdr   <= RingHdrW'(c.hdr + c.remainder_hdr);
        trk_cm_unreserve_slots <= (RingSlotW + 1)'(c.slots + c.remainder_slots);
        resv_hdr[c.host] -= c.hdr + c.remainder_hdr;
        resv_slots[c.host] -= c.slots + c.remainder_slots;
        occ_hdr[c.host] += c.hdr;
        occ_slots[c.host] += c.slots;
        drain_host.push_back(c.host);
        drain_hdr.push_back(c.hdr);
        drain_slots.push_back(c.slots);
        drain_due.push_back(cycle + $urandom_range(30, 2));
      end
      while (drain_due.size() != 0 && drain_due[0] <= cycle) begin
        int h;
        h = drain_host.pop_front();
        occ_hdr[h] -= drain_hdr.pop_front();
        occ_slots[h] -= drain_slots.pop_front();
        void'(drain_due.pop_front());
      end
      for (int h = 0; h < NumHosts; h++) begin
        eg_cm_cpl_free_hdr[h]  <= RingHdrW'(cpl_ring_hdr - occ_hdr[h]);
        eg_cm_cpl_free_data[h] <= (RingSlotW + 1)'(cpl_ring_slots - occ_slots[h]);
        if (resv_hdr[h] + occ_hdr[h] > cpl_ring_hdr || resv_slots[h] + occ_slots[h] > cpl_ring_slots) begin
          fail($sformatf("host %0d completion ring overbooked", h));
        end
        if (resv_hdr[h] + occ_hdr[h] + promised[h] > cpl_ring_hdr) begin
          fail($sformatf(
               "host %0d completion ring overbooked with %0d headers promised", h, promised[h]));
        end
        if (promised[h] != 0 &&
            resv_hdr[h] + occ_hdr[h] + promised[h] + CplReadSpare >= cpl_ring_hdr) begin
          tight_promised++;
        end
        if (resv_hdr[h] < 0 || resv_slots[h] < 0) begin
          fail($sformatf("host %0d reservation model went negative", h));
        end
      end

      // new requests, an np takes its header at ingress
      if (traffic_on) begin
        for (int h = 0; h < NumHosts; h++) begin
          int c;
          c = writes_only ? CLASS_P : $urandom_range(NumClasses - 1);
          if (queue[h][c].size() < 4 && (writes_only || $urandom_range(99) < traffic_pct)) begin
            if (c != CLASS_NP || (promise_on ? promised[h] != 0 : cm_ing_cpl_hdr_free[h] >= 1)) begin
              req_c r;
              r = make_req(h, c, writes_only);
              r.enq_cycle = cycle;
              // a new TLP of the host means the ingress finished the one before
              if (inc_req[h] != null) begin
                closing[h] = inc_req[h];
                ing_arb_close[h] <= 1'b1;
                inc_req[h] = null;
              end
              if (c != CLASS_NP && r.entry.data_slots >= 3 && $urandom_range(
                      99
                  ) < incomplete_pct) begin
                r.incomplete = 1'b1;
                inc_req[h]   = r;
              end
              queue[h][c].push_back(r);
              if (c == CLASS_NP) begin
                ing_cm_np_write[h] <= 1'b1;
                resv_hdr[h]++;
                if (promise_on) begin
                  promised[h]--;
                end
                np_made++;
                if (random_expire && $urandom_range(19) == 0) begin
                  trk_arb_expired[h][r.entry.trk_idx] = 1'b1;
                  discards_made++;
                end
              end
            end
          end
        end
      end

      // an NP times out while it waits, often at the head
      if (random_expire && late_expire && $urandom_range(63) == 0) begin
        int h;
        int k;
        h = $urandom_range(NumHosts - 1);
        if (queue[h][CLASS_NP].size() != 0) begin
          k = $urandom_range(1) ? 0 : $urandom_range(queue[h][CLASS_NP].size() - 1);
          if (!trk_arb_expired[h][queue[h][CLASS_NP][k].entry.trk_idx]) begin
            trk_arb_expired[h][queue[h][CLASS_NP][k].entry.trk_idx] = 1'b1;
            discards_made++;
            late_expiries++;
          end
        end
      end

      // the ingress writes the last beat of an incomplete TLP, the packer ends open TLPs
      pk_arb_done   <= '0;
      pk_arb_charge <= '0;
      for (int h = 0; h < NumHosts; h++) begin
        if (inc_req[h] != null && $urandom_range(finish_odds) == 0) begin
          closing[h] = inc_req[h];
          ing_arb_close[h] <= 1'b1;
          inc_req[h] = null;
        end
        if (pk_open[h] && cycle >= pk_done_at[h]) begin
          pk_arb_done[h] <= 1'b1;
          pk_done_at[h] = longint'(1) << 60;
        end
        if (charge_period != 0 && h == 0 && cycle % charge_period == 0) begin
          pk_arb_charge[h] <= 3'd1;
          charged[h] += 1;
        end
      end

      // header credits as the ingress gives them, one every other cycle on a free ring header
      for (int h = 0; h < NumHosts; h++) begin
        if (promise_on && !promise_last[h] && cm_ing_cpl_hdr_free[h] != '0 &&
            promised[h] + queue[h][CLASS_NP].size() < PromiseCap) begin
          promised[h]++;
          promise_last[h] = 1'b1;
        end else begin
          promise_last[h] = 1'b0;
        end
      end

      // ordering releases over time
      for (int h = 0; h < NumHosts; h++) begin
        for (int c = 0; c < NumClasses; c++) begin
          if (queue[h][c].size() != 0 && !queue[h][c][0].eligible && $urandom_range(7) == 0) begin
            queue[h][c][0].eligible = 1'b1;
          end
        end
        if (random_hold) begin
          host_hold[h] <= NumClasses'($urandom_range(15) == 0 ? $urandom() : 0);
        end
      end

      // far side frees what it drained and advertises it
      while (far_release_on && far_pending_at.size() != 0 && far_pending_at[0] <= cycle) begin
        int code;
        code = far_pending.pop_front();
        void'(far_pending_at.pop_front());
        far_freed_hdr[code/256/NumClasses][(code/256)%NumClasses] += 1;
        far_freed_data[code/256/NumClasses][(code/256)%NumClasses] += code % 256;
      end
      if ($urandom_range(3) == 0) begin
        credit_upd_t [1:0] upd;
        for (int f = 0; f < 2; f++) begin
          int h;
          int c;
          h            = $urandom_range(NumHosts - 1);
          c            = $urandom_range(NumClasses - 1);
          upd[f]       = '0;
          upd[f].valid = 1'b1;
          if ($urandom_range(15) == 0) begin
            upd[f].chan      = CredChanW'(CredChanMgmt);
            upd[f].hdr_limit = CredHdrW'(mgmt_limit_sent);
            mgmt_limit_seen  = mgmt_limit_sent;
          end else if ($urandom_range(9) == 0) begin
            upd[f].chan       = CredChanW'(h);
            upd[f].tlp_class  = ClassW'(c);
            upd[f].epoch      = !far_epoch[h];
            upd[f].hdr_limit  = CredHdrW'(far_sent_hdr[h][c] + 100);
            upd[f].data_limit = CredDataW'(far_sent_data[h][c] + 1000);
          end else begin
            upd[f].chan         = CredChanW'(h);
            upd[f].tlp_class    = ClassW'(c);
            upd[f].epoch        = far_epoch[h];
            far_sent_hdr[h][c]  = far_ring_hdr[c] + far_freed_hdr[h][c];
            far_sent_data[h][c] = far_ring_data[c] + far_freed_data[h][c];
            upd[f].hdr_limit    = CredHdrW'(far_sent_hdr[h][c]);
            upd[f].data_limit   = CredDataW'(far_sent_data[h][c]);
          end
        end
        lrx_cm_upd_valid <= 1'b1;
        lrx_cm_upd       <= upd;
      end

      // management requests only on credit
      if (cm_mg_credit_ok && $urandom_range(7) == 0) begin
        mg_cm_req_sent <= 1'b1;
        mgmt_used++;
        if (mgmt_used > mgmt_limit_seen) begin
          fail("management request without a far buffer");
        end
      end
      if ($urandom_range(31) == 0) begin
        mgmt_limit_sent++;
      end
      if ($urandom_range(15) == 0) begin
        mg_cm_req_freed <= 1'b1;
        adv_hdr[NumChans-1] = (adv_hdr[NumChans-1] + 1) % 4096;
      end

      // local releases move the advertised limits
      for (int h = 0; h < NumHosts; h++) begin
        if ($urandom_range(5) == 0) begin
          int c;
          int s;
          c = $urandom_range(NumClasses - 1);
          s = $urandom_range(32);
          eg_cm_rel_valid[h] <= 1'b1;
          eg_cm_rel_class[h] <= ClassW'(c);
          eg_cm_rel_slots[h] <= DataSlotsW'(s);
          adv_hdr[chan_of(h, c)]  = (adv_hdr[chan_of(h, c)] + 1) % 4096;
          adv_data[chan_of(h, c)] = (adv_data[chan_of(h, c)] + s) % 4096;
        end
      end
      if ($urandom_range(7) == 0) begin
        int h;
        int c;
        int s;
        h = $urandom_range(NumHosts - 1);
        c = $urandom_range(NumClasses - 1);
        s = $urandom_range(32);
        dfr_cm_rel_valid <= 1'b1;
        dfr_cm_rel_host  <= HostW'(h);
        dfr_cm_rel_class <= ClassW'(c);
        dfr_cm_rel_slots <= DataSlotsW'(s);
        adv_hdr[chan_of(h, c)]  = (adv_hdr[chan_of(h, c)] + 1) % 4096;
        adv_data[chan_of(h, c)] = (adv_data[chan_of(h, c)] + s) % 4096;
      end
    end
  end

  // starvation waits
  always @(posedge clk) begin
    for (int h = 0; h < NumHosts; h++) begin
      bit waiting;
      waiting = 1'b0;
      for (int c = 0; c < NumClasses; c++) begin
        waiting |= st_arb_head_valid[h][c] && st_arb_head_eligible[h][c];
      end
      if (!waiting) begin
        wait_start[h] = -1;
      end else if (wait_start[h] < 0) begin
        wait_start[h] = cycle;
      end else if (cycle - wait_start[h] > max_wait[h]) begin
        max_wait[h] = cycle - wait_start[h];
      end
    end
  end

  // update fields and the rotation
  always @(posedge clk) begin
    for (int k = 0; k < NumChans; k++) begin
      for (int d = HistoryDepth - 1; d > 0; d--) begin
        hist_hdr[k][d]  = hist_hdr[k][d-1];
        hist_data[k][d] = hist_data[k][d-1];
      end
      hist_hdr[k][0]  = adv_hdr[k];
      hist_data[k][0] = adv_data[k];
    end
    for (int h = 0; h < NumHosts; h++) begin
      for (int d = HistoryDepth - 1; d > 0; d--) begin
        hist_epoch[h][d] = hist_epoch[h][d-1];
      end
      hist_epoch[h][0] = adv_epoch[h];
    end
    if (rst_n && ltx_cm_upd_taken) begin
      for (int f = 0; f < 2; f++) begin
        int k;
        bit seen;
        credit_upd_t u;
        u = cm_ltx_upd[f];
        if (!u.valid || u.chan > CredChanMgmt || u.tlp_class >= NumClasses) begin
          fail("malformed credit update field");
        end
        k = (u.chan == CredChanMgmt) ? NumChans - 1 : chan_of(int'(u.chan), int'(u.tlp_class));
        seen = 1'b0;
        for (int d = 0; d < HistoryDepth; d++) begin
          seen |= (int'(u.hdr_limit) == hist_hdr[k][d]) &&
              (u.chan == CredChanMgmt || int'(u.data_limit) == hist_data[k][d]) &&
              (u.chan == CredChanMgmt || u.epoch == hist_epoch[int'(u.chan)][d]);
        end
        if (!seen) begin
          fail($sformatf(
               "channel %0d advertised %0d/%0d, model %0d/%0d",
               k,
               u.hdr_limit,
               u.data_limit,
               adv_hdr[k],
               adv_data[k]
               ));
        end
        if (gap_check_on && last_sent[k] >= 0 && cycle - last_sent[k] > worst_gap) begin
          worst_gap = cycle - last_sent[k];
        end
        last_sent[k] = cycle;
      end
    end
  end

  always @(negedge clk) begin
    ltx_cm_upd_taken <= rst_n && !quiet && (cycle > 8) && (cycle % TakePeriod == 0);
    pk_arb_ready     <= (sink_backlog <= 4);
  end

  always_comb begin
    for (int h = 0; h < NumHosts; h++) begin
      hs_ctrl[h]          = '0;
      hs_ctrl[h].up       = host_up[h];
      hs_ctrl[h].reinit   = host_reinit[h];
      hs_ctrl[h].arb_hold = host_hold[h];
    end
  end

  // phases
  task automatic reset_models();
    for (int h = 0; h < NumHosts; h++) begin
      for (int c = 0; c < NumClasses; c++) begin
        queue[h][c].delete();
        head_delay[h][c]        = 0;
        next_delay[h][c]        = 0;
        just_popped[h][c]       = null;
        last_pop[h][c]          = -10;
        far_used_hdr[h][c]      = 0;
        far_used_data[h][c]     = 0;
        far_freed_hdr[h][c]     = 0;
        far_freed_data[h][c]    = 0;
        far_sent_hdr[h][c]      = 0;
        far_sent_data[h][c]     = 0;
        adv_hdr[chan_of(h, c)]  = int'(cfg_egr_ring[h].hdr_size[c]);
        adv_data[chan_of(h, c)] = int'(cfg_egr_ring[h].data_size[c]);
      end
      far_epoch[h]     = 1'b0;
      adv_epoch[h]     = 1'b0;
      resv_hdr[h]      = 0;
      resv_slots[h]    = 0;
      promised[h]      = 0;
      promise_last[h]  = 1'b0;
      occ_hdr[h]       = 0;
      occ_slots[h]     = 0;
      granted_slots[h] = 0;
      granted_count[h] = 0;
      max_wait[h]      = 0;
      wait_start[h]    = -1;
      inc_req[h]       = null;
      closing[h]       = null;
      discard_due[h]   = 1'b0;
      pk_open[h]       = 1'b0;
      charged[h]       = 0;
      for (int c = 0; c < NumClasses; c++) begin
        popped_open[h][c] = 1'b0;
      end
    end
    adv_hdr[NumChans-1]  = MgmtBuffers;
    adv_data[NumChans-1] = 0;
    for (int k = 0; k < NumChans; k++) begin
      last_sent[k] = -1;
      for (int d = 0; d < HistoryDepth; d++) begin
        hist_hdr[k][d]  = adv_hdr[k];
        hist_data[k][d] = adv_data[k];
      end
    end
    for (int h = 0; h < NumHosts; h++) begin
      for (int d = 0; d < HistoryDepth; d++) begin
        hist_epoch[h][d] = 1'b0;
      end
    end
    far_pending.delete();
    far_pending_at.delete();
    cpl_queue.delete();
    cpl_due.delete();
    drain_host.delete();
    drain_hdr.delete();
    drain_slots.delete();
    drain_due.delete();
    mgmt_limit_sent = 0;
    mgmt_limit_seen = 0;
    mgmt_used       = 0;
    trk_arb_expired = '0;
    sink_backlog    = 0;
  endtask

  task automatic wait_idle(input string phase);
    int quiet;
    quiet = 0;
    while (quiet < 400) begin
      bit busy;
      @(posedge clk);
      busy = (cpl_queue.size() != 0) || (drain_due.size() != 0) || arb_pk_valid;
      for (int h = 0; h < NumHosts; h++) begin
        busy |= pk_open[h];
      end
      for (int h = 0; h < NumHosts; h++) begin
        for (int c = 0; c < NumClasses; c++) begin
          busy |= (queue[h][c].size() != 0);
        end
      end
      quiet = busy ? 0 : quiet + 1;
      if (cycle > WatchdogCycles - 1000) begin
        fail($sformatf("%s never went idle", phase));
      end
    end
  endtask

  task automatic check_space_returned(input string phase);
    int ing_free = (cpl_ring_hdr > CplReadSpare) ? cpl_ring_hdr - CplReadSpare : 0;
    for (int h = 0; h < NumHosts; h++) begin
      if (int'(cm_arb_cpl_hdr_avail[h]) != cpl_ring_hdr - CplGuard ||
          int'(cm_arb_cpl_data_avail[h]) != cpl_ring_slots ||
          int'(cm_ing_cpl_hdr_free[h]) != ing_free) begin
        fail($sformatf(
             "%s: host %0d completion space %0d/%0d/%0d not back to %0d/%0d",
             phase,
             h,
             cm_arb_cpl_hdr_avail[h],
             cm_arb_cpl_data_avail[h],
             cm_ing_cpl_hdr_free[h],
             cpl_ring_hdr,
             cpl_ring_slots
             ));
      end
    end
    $display("%s: reservations back to zero on every host", phase);
  endtask

  initial begin
    void'($urandom(Seed));
    $display("lbn_arbiter_tb seed 0x%08h", Seed);
    cycle              = 0;
    next_trk           = 0;
    traffic_on         = 1'b0;
    quiet              = 1'b0;
    writes_only        = 1'b0;
    random_hold        = 1'b0;
    random_expire      = 1'b0;
    far_release_on     = 1'b1;
    np_made            = 0;
    promise_on         = 1'b0;
    hold_cpl           = 1'b0;
    tight_promised     = 0;
    next_prompt        = 1'b0;
    discards_seen      = 0;
    discards_made      = 0;
    late_expiries      = 0;
    late_expire        = 1'b1;
    late_sends         = 0;
    expired_prev       = '0;
    incomplete_pct     = 0;
    traffic_pct        = 25;
    finish_odds        = 63;
    charge_period      = 0;
    open_grants        = 0;
    ring_waits         = 0;
    worst_gap          = 0;
    gap_check_on       = 1'b0;
    cpl_ring_hdr       = 512;
    cpl_ring_slots     = 512;
    far_ring_hdr       = '{16, 8, 32};
    far_ring_data      = '{64, 16, 128};
    rst_n              = 1'b0;
    link_reset         = 1'b0;
    cfg_drr_quantum    = {12'd18, 12'd18, 12'd18, 12'd18};
    cfg_starve_bound   = 16'd0;
    cfg_credit_refresh = 16'(RefreshCycles);
    host_hold          = '0;
    for (int h = 0; h < NumHosts; h++) begin
      host_up[h] = 1'b1;
      host_reinit[h] = 1'b0;
      cfg_egr_ring[h].hdr_size = {RingHdrW'(cpl_ring_hdr), RingHdrW'(64), RingHdrW'(64)};
      cfg_egr_ring[h].data_size = {
        (RingSlotW + 1)'(cpl_ring_slots), (RingSlotW + 1)'(64), (RingSlotW + 1)'(256)
      };
    end
    trk_arb_expired        = '0;
    ing_cm_np_promised     = '0;
    ing_cm_np_write        = '0;
    eg_cm_cpl_free_hdr     = '0;
    eg_cm_cpl_free_data    = '0;
    trk_cm_unreserve_valid = 1'b0;
    trk_cm_unreserve_host  = '0;
    trk_cm_unreserve_hdr   = '0;
    trk_cm_unreserve_slots = '0;
    eg_cm_rel_valid        = '0;
    eg_cm_rel_class        = '0;
    eg_cm_rel_slots        = '0;
    dfr_cm_rel_valid       = 1'b0;
    dfr_cm_rel_host        = '0;
    dfr_cm_rel_class       = '0;
    dfr_cm_rel_slots       = '0;
    lrx_cm_upd_valid       = 1'b0;
    lrx_cm_upd             = '0;
    ltx_cm_upd_taken       = 1'b0;
    mg_cm_req_sent         = 1'b0;
    mg_cm_req_freed        = 1'b0;
    pk_arb_ready           = 1'b1;
    pk_arb_done            = '0;
    pk_arb_charge          = '0;
    reset_models();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (40) @(negedge clk);

    // mixed traffic on scarce credits, holds and expiries
    gap_check_on  = 1'b1;
    random_hold   = 1'b1;
    random_expire = 1'b1;
    traffic_on    = 1'b1;
    repeat (30000) @(negedge clk);
    traffic_on  = 1'b0;
    random_hold = 1'b0;
    repeat (2) @(negedge clk);
    host_hold = '0;
    wait_idle("mixed traffic");
    gap_check_on = 1'b0;
    if (discards_seen != discards_made || discards_made == 0) begin
      fail($sformatf("%0d of %0d expired requests discarded", discards_seen, discards_made));
    end
    $display("mixed traffic: %0d np requests, %0d discarded after expiry", np_made, discards_seen);
    $display("mixed traffic: %0d expiries of queued requests, %0d met a grant in flight",
             late_expiries, late_sends);
    if (late_expiries == 0) fail("no request expired while queued");
    late_expire = 1'b0;
    check_space_returned("mixed traffic");
    $display("credit refresh: every channel repeated within %0d cycles (bound %0d)", worst_gap,
             RefreshCycles);
    if (worst_gap > RefreshCycles) begin
      fail("credit refresh period exceeded");
    end

    // re-initialize host 1: stale updates must not bring credits back
    // the models pause around the pulse, so no release races the reload of the limits
    repeat (20) @(negedge clk);
    quiet = 1'b1;
    @(negedge clk);
    granted_count[1] = 0;
    host_reinit[1]   = 1'b1;
    far_epoch[1]     = !far_epoch[1];
    adv_epoch[1]     = !adv_epoch[1];
    for (int c = 0; c < NumClasses; c++) begin
      far_used_hdr[1][c] = 0;
      far_used_data[1][c] = 0;
      far_freed_hdr[1][c] = -far_ring_hdr[c];
      far_freed_data[1][c] = -far_ring_data[c];
      far_sent_hdr[1][c] = 0;
      far_sent_data[1][c] = 0;
      adv_hdr[chan_of(1, c)] = int'(cfg_egr_ring[1].hdr_size[c]);
      adv_data[chan_of(1, c)] = int'(cfg_egr_ring[1].data_size[c]);
    end
    @(negedge clk);
    host_reinit[1] = 1'b0;
    quiet = 1'b0;
    queue[1][CLASS_P].push_back(make_req(1, CLASS_P, 1'b0));
    queue[1][CLASS_CPL].push_back(make_req(1, CLASS_CPL, 1'b0));
    queue[1][CLASS_CPL][0].eligible = 1'b1;
    repeat (300) @(negedge clk);
    if (granted_count[1] != 0) begin
      fail("host 1 granted on stale credits after re-initialization");
    end
    for (int c = 0; c < NumClasses; c++) begin
      far_freed_hdr[1][c]  = 0;
      far_freed_data[1][c] = 0;
    end
    wait_idle("re-initialization");
    if (granted_count[1] == 0) begin
      fail("host 1 never granted after fresh credits");
    end
    $display("re-initialization: stale epoch ignored, host 1 resumed after fresh updates");

    // deficit round robin shares
    for (int h = 0; h < NumHosts; h++) begin
      granted_slots[h] = 0;
      granted_count[h] = 0;
    end
    far_ring_hdr    = '{2000, 8, 32};
    far_ring_data   = '{4000, 16, 128};
    cfg_drr_quantum = {12'd72, 12'd54, 12'd36, 12'd18};
    writes_only     = 1'b1;
    traffic_on      = 1'b1;
    repeat (20000) @(negedge clk);
    traffic_on = 1'b0;
    wait_idle("drr shares");
    begin
      longint total;
      total = 0;
      for (int h = 0; h < NumHosts; h++) begin
        total += granted_slots[h];
      end
      for (int h = 0; h < NumHosts; h++) begin
        $display("drr: host %0d quantum %0d granted %0d slots (%0.1f%%, expected %0.1f%%)", h,
                 cfg_drr_quantum[h], granted_slots[h], 100.0 * granted_slots[h] / total,
                 10.0 * (h + 1));
      end
      for (int h = 0; h < NumHosts; h++) begin
        longint expect_share;
        expect_share = total * (h + 1) / 10;
        if (granted_slots[h] * 100 > expect_share * (100 + ShareTolerancePct) ||
            granted_slots[h] * 100 < expect_share * (100 - ShareTolerancePct)) begin
          fail($sformatf("host %0d share off its weight", h));
        end
      end
    end

    // starvation bound against a heavy weight
    cfg_drr_quantum  = {12'd18, 12'd18, 12'd1, 12'd4095};
    cfg_starve_bound = 16'd40;
    for (int h = 0; h < NumHosts; h++) begin
      max_wait[h] = 0;
    end
    traffic_on = 1'b1;
    repeat (20000) @(negedge clk);
    traffic_on = 1'b0;
    wait_idle("starvation bound");
    $display("starvation: longest wait of host 1 is %0d cycles (bound %0d)", max_wait[1],
             cfg_starve_bound);
    if (max_wait[1] > cfg_starve_bound + StarveSlack) begin
      fail("starvation bound not honoured");
    end

    // link reset: every counter and epoch back to its initial state
    cfg_drr_quantum  = {12'd18, 12'd18, 12'd18, 12'd18};
    cfg_starve_bound = 16'd0;
    writes_only      = 1'b0;
    far_ring_hdr     = '{16, 8, 32};
    far_ring_data    = '{64, 16, 128};
    quiet            = 1'b1;
    repeat (2) @(negedge clk);
    link_reset = 1'b1;
    reset_models();
    @(negedge clk);
    link_reset = 1'b0;
    repeat (4) @(negedge clk);
    quiet = 1'b0;
    if (cm_arb_hdr_avail != '0 || cm_arb_data_avail != '0 || cm_mg_credit_ok) begin
      fail("credits left after link reset");
    end
    traffic_on = 1'b1;
    repeat (5000) @(negedge clk);
    traffic_on = 1'b0;
    wait_idle("after link reset");
    check_space_returned("after link reset");

    // one ring on its last credits: back-to-back grants must never pass the same credit twice
    quiet = 1'b1;
    repeat (2) @(negedge clk);
    link_reset = 1'b1;
    far_ring_hdr = '{5, 8, 32};
    far_ring_data = '{20, 16, 128};
    reset_models();
    @(negedge clk);
    link_reset = 1'b0;
    repeat (4) @(negedge clk);
    quiet = 1'b0;
    pops_seen = 0;
    pops_back_to_back = 0;
    pops_second_cycle = 0;
    stream_small(0, 4000);
    wait_idle("last credits");
    $display(
        "last credits: %0d grants, %0d on the cycle after and %0d two cycles after a grant of the same ring",
        pops_seen, pops_back_to_back, pops_second_cycle);
    if (pops_back_to_back != 0) begin
      fail("one ring granted in consecutive cycles");
    end
    if (pops_second_cycle == 0) begin
      fail("no grant of one ring two cycles after the last at its last credits");
    end

    // the same ring with ample credits takes a grant nearly every cycle, with the entry behind
    // the head shown as a four-deep prefetch shows it
    next_prompt   = 1'b1;
    far_ring_hdr  = '{2000, 8, 32};
    far_ring_data = '{4000, 16, 128};
    repeat (200) @(negedge clk);
    pops_seen = 0;
    pops_back_to_back = 0;
    pops_second_cycle = 0;
    stream_small(0, 2000);
    wait_idle("every other cycle");
    $display(
        "every other cycle: %0d grants in 2000 cycles, %0d on the cycle after the last, %0d two cycles after",
        pops_seen, pops_back_to_back, pops_second_cycle);
    if (pops_back_to_back != 0) begin
      fail("one ring granted in consecutive cycles");
    end
    if (pops_seen < 900) begin
      fail("one ring of small writes granted in less than nine of ten possible cycles");
    end
    next_prompt    = 1'b0;

    // heads granted before their last beat is stored, under mixed traffic with expiries
    far_ring_hdr   = '{64, 8, 64};
    far_ring_data  = '{512, 16, 512};
    incomplete_pct = 70;
    traffic_pct    = 3;
    finish_odds    = 255;
    random_expire  = 1'b1;
    traffic_on     = 1'b1;
    repeat (20000) @(negedge clk);
    traffic_on    = 1'b0;
    random_expire = 1'b0;
    wait_idle("cut-through");
    incomplete_pct = 0;
    traffic_pct    = 25;
    finish_odds    = 63;
    $display("cut-through: %0d open grants, %0d cycles a ring waited behind its open TLP",
             open_grants, ring_waits);
    if (open_grants < 100 || ring_waits < 100) begin
      fail("too few open grants or ring waits");
    end
    check_space_returned("cut-through");

    // continuation prefixes and padding charged to host 0 shrink its share
    for (int h = 0; h < NumHosts; h++) begin
      granted_slots[h] = 0;
      granted_count[h] = 0;
      charged[h]       = 0;
    end
    far_ring_hdr    = '{2000, 8, 32};
    far_ring_data   = '{4000, 16, 128};
    cfg_drr_quantum = {12'd18, 12'd18, 12'd18, 12'd18};
    writes_only     = 1'b1;
    charge_period   = 4;
    traffic_on      = 1'b1;
    repeat (20000) @(negedge clk);
    traffic_on    = 1'b0;
    charge_period = 0;
    wait_idle("drr charge");
    writes_only = 1'b0;
    begin
      longint others;
      others = (granted_slots[1] + granted_slots[2] + granted_slots[3]) / 3;
      $display("drr charge: host 0 granted %0d and charged %0d slots, other hosts %0d each",
               granted_slots[0], charged[0], others);
      if ((granted_slots[0] + charged[0]) * 100 > others * (100 + ShareTolerancePct) ||
          (granted_slots[0] + charged[0]) * 100 < others * (100 - ShareTolerancePct)) begin
        fail("charged host share off its weight");
      end
      if (granted_slots[0] * 100 > others * 90) begin
        fail("charges did not reduce the host's grants");
      end
    end

    // completions held until the rings fill, with header credits given the way the ingress
    // gives them: what the host holds must keep its ring entries
    far_ring_hdr  = '{2000, 2000, 2000};
    far_ring_data = '{4000, 4000, 4000};
    repeat (200) @(negedge clk);
    cpl_ring_hdr = CplRingHdrMin;
    for (int h = 0; h < NumHosts; h++) begin
      cfg_egr_ring[h].hdr_size[CLASS_CPL] = RingHdrW'(cpl_ring_hdr);
    end
    repeat (4) @(negedge clk);
    np_made    = 0;
    np_short   = 1'b1;
    promise_on = 1'b1;
    hold_cpl   = 1'b1;
    traffic_on = 1'b1;
    repeat (6000) @(negedge clk);
    traffic_on = 1'b0;
    repeat (300) @(negedge clk);
    for (int h = 0; h < NumHosts; h++) begin
      int hdr_free;
      int slots_free;
      hdr_free   = cpl_ring_hdr - occ_hdr[h] - resv_hdr[h] - promised[h];
      slots_free = cpl_ring_slots - occ_slots[h] - resv_slots[h];
      $display("promised headers: host %0d holds %0d credits, %0d headers and %0d slots free", h,
               promised[h], hdr_free, slots_free);
      if (queue[h][CLASS_NP].size() != 0 && queue[h][CLASS_NP][0].eligible &&
          hdr_free >= queue[h][CLASS_NP][0].need_hdr - 1 + CplGuard &&
          slots_free >= queue[h][CLASS_NP][0].need_slots) begin
        fail($sformatf("host %0d holds an np that fits", h));
      end
    end
    if (tight_promised == 0) begin
      fail("no ring came within its kept-back headers while credits were out");
    end
    hold_cpl = 1'b0;
    np_short = 1'b0;
    wait_idle("promised headers");
    promise_on = 1'b0;
    for (int h = 0; h < NumHosts; h++) begin
      promised[h] = 0;
    end
    repeat (4) @(negedge clk);
    $display("promised headers: %0d np requests, %0d cycles near full with credits out", np_made,
             tight_promised);
    check_space_returned("promised headers");

    $display("PASS lbn_arbiter_tb");
    $finish;
  end

endmodule
