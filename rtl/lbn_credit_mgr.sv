module lbn_credit_mgr
  import lbn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic link_reset,

    input host_ctrl_t [NumHosts-1:0] hs_ctrl,
    input ring_cfg_t  [NumHosts-1:0] cfg_egr_ring,
    input logic       [        15:0] cfg_credit_refresh,

    input logic              lrx_cm_upd_valid,
    input credit_upd_t [1:0] lrx_cm_upd,

    input logic                  arb_cm_grant_valid,
    input logic [     HostW-1:0] arb_cm_grant_host,
    input logic [    ClassW-1:0] arb_cm_grant_class,
    input logic [DataSlotsW-1:0] arb_cm_grant_slots,
    input logic [  RingHdrW-1:0] arb_cm_resv_hdr,
    input logic [   RingSlotW:0] arb_cm_resv_slots,

    output logic [NumHosts-1:0][NumClasses-1:0][ CredHdrW-1:0] cm_arb_hdr_avail,
    output logic [NumHosts-1:0][NumClasses-1:0][CredDataW-1:0] cm_arb_data_avail,
    output logic [NumHosts-1:0][  RingHdrW-1:0]                cm_arb_cpl_hdr_avail,
    output logic [NumHosts-1:0][   RingSlotW:0]                cm_arb_cpl_data_avail,

    input  logic [NumHosts-1:0][         7:0] ing_cm_np_promised,
    input  logic [NumHosts-1:0]               ing_cm_np_write,
    output logic [NumHosts-1:0][RingHdrW-1:0] cm_ing_cpl_hdr_free,

    input logic [NumHosts-1:0][RingHdrW-1:0] eg_cm_cpl_free_hdr,
    input logic [NumHosts-1:0][ RingSlotW:0] eg_cm_cpl_free_data,

    input logic                trk_cm_unreserve_valid,
    input logic [   HostW-1:0] trk_cm_unreserve_host,
    input logic [RingHdrW-1:0] trk_cm_unreserve_hdr,
    input logic [ RingSlotW:0] trk_cm_unreserve_slots,

    input logic [NumHosts-1:0]                 eg_cm_rel_valid,
    input logic [NumHosts-1:0][    ClassW-1:0] eg_cm_rel_class,
    input logic [NumHosts-1:0][DataSlotsW-1:0] eg_cm_rel_slots,

    input logic                  dfr_cm_rel_valid,
    input logic [     HostW-1:0] dfr_cm_rel_host,
    input logic [    ClassW-1:0] dfr_cm_rel_class,
    input logic [DataSlotsW-1:0] dfr_cm_rel_slots,

    output credit_upd_t [1:0] cm_ltx_upd,
    input  logic              ltx_cm_upd_taken,

    output logic cm_mg_credit_ok,
    input  logic mg_cm_req_sent,
    input  logic mg_cm_req_freed
);

  localparam int MgmtTargetBuffers = 2;
  localparam int ChanIdxW = $clog2(NumCredChans);
  localparam int ChanMgmtIdx = NumCredChans - 1;
  localparam int AgeW = 16;
  localparam int ResvHdrW = RingHdrW + 1;
  localparam int ResvSlotW = RingSlotW + 2;

  // Header credits given to the host already own a ring entry each, so the arbiter view leaves
  // them out. The ingress can give a credit in each of the two cycles before its count reaches
  // the arbiter view, so that view keeps two more headers back.
  localparam int CplHdrGuard = 2;

  typedef logic [NumCredChans-1:0] chan_vec_t;

  // far credits
  logic        [    NumHosts-1:0]                                epoch_q;
  logic        [    NumHosts-1:0][NumClasses-1:0][ CredHdrW-1:0] far_hdr_limit_q;
  logic        [    NumHosts-1:0][NumClasses-1:0][CredDataW-1:0] far_data_limit_q;
  logic        [    NumHosts-1:0][NumClasses-1:0][ CredHdrW-1:0] far_hdr_used_q;
  logic        [    NumHosts-1:0][NumClasses-1:0][CredDataW-1:0] far_data_used_q;
  logic        [    NumHosts-1:0][NumClasses-1:0][ CredHdrW-1:0] far_hdr_limit_next;
  logic        [    NumHosts-1:0][NumClasses-1:0][CredDataW-1:0] far_data_limit_next;
  logic        [    NumHosts-1:0][NumClasses-1:0][ CredHdrW-1:0] far_hdr_used_next;
  logic        [    NumHosts-1:0][NumClasses-1:0][CredDataW-1:0] far_data_used_next;
  logic        [    CredHdrW-1:0]                                mgmt_limit_q;
  logic        [    CredHdrW-1:0]                                mgmt_used_q;
  logic        [    CredHdrW-1:0]                                mgmt_limit_next;
  logic        [    CredHdrW-1:0]                                mgmt_used_next;

  // local advertisement
  logic        [    NumHosts-1:0][NumClasses-1:0][ CredHdrW-1:0] adv_hdr_q;
  logic        [    NumHosts-1:0][NumClasses-1:0][CredDataW-1:0] adv_data_q;
  logic        [    NumHosts-1:0][NumClasses-1:0][ CredHdrW-1:0] adv_hdr_next;
  logic        [    NumHosts-1:0][NumClasses-1:0][CredDataW-1:0] adv_data_next;
  logic        [    CredHdrW-1:0]                                mgmt_adv_q;
  logic                                                          adv_load_q;

  // completion space
  logic        [    NumHosts-1:0][  ResvHdrW-1:0]                resv_hdr_q;
  logic        [    NumHosts-1:0][ ResvSlotW-1:0]                resv_slots_q;
  logic        [    NumHosts-1:0][  ResvHdrW-1:0]                resv_hdr_next;
  logic        [    NumHosts-1:0][ ResvSlotW-1:0]                resv_slots_next;
  logic        [    NumHosts-1:0][    ResvHdrW:0]                hdr_room;
  logic        [    NumHosts-1:0][   ResvSlotW:0]                slot_room;
  logic        [    NumHosts-1:0][    ResvHdrW:0]                arb_hdr_held;
  logic        [    NumHosts-1:0][    ResvHdrW:0]                ing_hdr_held;

  // update rotation
  chan_vec_t                                                     dirty_q;
  chan_vec_t                                                     changed;
  chan_vec_t                                                     sent_clean;
  chan_vec_t                                                     due;
  logic        [NumCredChans-1:0][      AgeW-1:0]                age_q;
  logic        [    ChanIdxW-1:0]                                rotate_q;
  logic        [    ChanIdxW-1:0]                                pick_first;
  logic        [    ChanIdxW-1:0]                                pick_second;
  logic        [    ChanIdxW-1:0]                                sent_chan           [2];
  credit_upd_t [NumCredChans-1:0]                                chan_upd;
  credit_upd_t [             1:0]                                upd_q;

  function automatic logic [ChanIdxW-1:0] chan_wrap(input int unsigned index);
    return (index >= NumCredChans) ? ChanIdxW'(index - NumCredChans) : ChanIdxW'(index);
  endfunction

  // first set bit at or after start, in rotation order
  function automatic logic [ChanIdxW:0] find_from(input chan_vec_t vector,
                                                  input logic [ChanIdxW-1:0] start);
    logic [ChanIdxW:0] found;
    found = '1;
    for (int step = NumCredChans - 1; step >= 0; step--) begin
      if (vector[chan_wrap(32'(start)+32'(step))]) begin
        found = {1'b0, chan_wrap(32'(start) + 32'(step))};
      end
    end
    return found;
  endfunction

  // far credit counters
  always_comb begin
    far_hdr_limit_next  = far_hdr_limit_q;
    far_data_limit_next = far_data_limit_q;
    far_hdr_used_next   = far_hdr_used_q;
    far_data_used_next  = far_data_used_q;
    mgmt_limit_next     = mgmt_limit_q;
    mgmt_used_next      = mgmt_used_q + CredHdrW'(mg_cm_req_sent);

    for (int h = 0; h < NumHosts; h++) begin
      for (int c = 0; c < NumClasses; c++) begin
        if (arb_cm_grant_valid && (arb_cm_grant_host == HostW'(h)) &&
            (arb_cm_grant_class == ClassW'(c))) begin
          far_hdr_used_next[h][c]  = far_hdr_used_q[h][c] + 1'b1;
          far_data_used_next[h][c] = far_data_used_q[h][c] + CredDataW'(arb_cm_grant_slots);
        end
        for (int f = 0; f < 2; f++) begin
          if (lrx_cm_upd_valid && lrx_cm_upd[f].valid && (lrx_cm_upd[f].chan == CredChanW'(h)) &&
              (lrx_cm_upd[f].tlp_class == ClassW'(c)) && (lrx_cm_upd[f].epoch == epoch_q[h])) begin
            far_hdr_limit_next[h][c]  = lrx_cm_upd[f].hdr_limit;
            far_data_limit_next[h][c] = lrx_cm_upd[f].data_limit;
          end
        end
        if (hs_ctrl[h].reinit || hs_ctrl[h].credit_mute) begin
          far_hdr_limit_next[h][c]  = '0;
          far_data_limit_next[h][c] = '0;
          far_hdr_used_next[h][c]   = '0;
          far_data_used_next[h][c]  = '0;
        end
      end
    end

    for (int f = 0; f < 2; f++) begin
      if (lrx_cm_upd_valid && lrx_cm_upd[f].valid && (lrx_cm_upd[f].chan == CredChanW'(CredChanMgmt))) begin
        mgmt_limit_next = lrx_cm_upd[f].hdr_limit;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q          <= '0;
      far_hdr_limit_q  <= '0;
      far_data_limit_q <= '0;
      far_hdr_used_q   <= '0;
      far_data_used_q  <= '0;
      mgmt_limit_q     <= '0;
      mgmt_used_q      <= '0;
    end else if (link_reset) begin
      epoch_q          <= '0;
      far_hdr_limit_q  <= '0;
      far_data_limit_q <= '0;
      far_hdr_used_q   <= '0;
      far_data_used_q  <= '0;
      mgmt_limit_q     <= '0;
      mgmt_used_q      <= '0;
    end else begin
      for (int h = 0; h < NumHosts; h++) begin
        if (hs_ctrl[h].reinit) begin
          epoch_q[h] <= hs_ctrl[h].epoch_load ? hs_ctrl[h].epoch : !epoch_q[h];
        end
      end
      far_hdr_limit_q  <= far_hdr_limit_next;
      far_data_limit_q <= far_data_limit_next;
      far_hdr_used_q   <= far_hdr_used_next;
      far_data_used_q  <= far_data_used_next;
      mgmt_limit_q     <= mgmt_limit_next;
      mgmt_used_q      <= mgmt_used_next;
    end
  end

  // available credits, registered from the next state so a grant is seen the cycle after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cm_arb_hdr_avail  <= '0;
      cm_arb_data_avail <= '0;
      cm_mg_credit_ok   <= 1'b0;
    end else if (link_reset) begin
      cm_arb_hdr_avail  <= '0;
      cm_arb_data_avail <= '0;
      cm_mg_credit_ok   <= 1'b0;
    end else begin
      for (int h = 0; h < NumHosts; h++) begin
        for (int c = 0; c < NumClasses; c++) begin
          cm_arb_hdr_avail[h][c]  <= far_hdr_limit_next[h][c] - far_hdr_used_next[h][c];
          cm_arb_data_avail[h][c] <= far_data_limit_next[h][c] - far_data_used_next[h][c];
        end
      end
      cm_mg_credit_ok <= (mgmt_limit_next != mgmt_used_next);
    end
  end

  // local advertisement
  always_comb begin
    for (int h = 0; h < NumHosts; h++) begin
      for (int c = 0; c < NumClasses; c++) begin
        adv_hdr_next[h][c] = adv_load_q ? CredHdrW'(cfg_egr_ring[h].hdr_size[c]) : adv_hdr_q[h][c];
        adv_data_next[h][c] = adv_load_q ? CredDataW'(cfg_egr_ring[h].data_size[c]) :
            adv_data_q[h][c];
        if (eg_cm_rel_valid[h] && (eg_cm_rel_class[h] == ClassW'(c))) begin
          adv_hdr_next[h][c]  = adv_hdr_next[h][c] + 1'b1;
          adv_data_next[h][c] = adv_data_next[h][c] + CredDataW'(eg_cm_rel_slots[h]);
        end
        if (dfr_cm_rel_valid && (dfr_cm_rel_host == HostW'(h)) &&
            (dfr_cm_rel_class == ClassW'(c))) begin
          adv_hdr_next[h][c]  = adv_hdr_next[h][c] + 1'b1;
          adv_data_next[h][c] = adv_data_next[h][c] + CredDataW'(dfr_cm_rel_slots);
        end
        if (hs_ctrl[h].reinit) begin
          adv_hdr_next[h][c]  = CredHdrW'(cfg_egr_ring[h].hdr_size[c]);
          adv_data_next[h][c] = CredDataW'(cfg_egr_ring[h].data_size[c]);
        end
      end
    end
  end

  // the partition is loaded in the first cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adv_load_q <= 1'b1;
    end else begin
      adv_load_q <= link_reset;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adv_hdr_q  <= '0;
      adv_data_q <= '0;
      mgmt_adv_q <= '0;
    end else begin
      adv_hdr_q <= adv_hdr_next;
      adv_data_q <= adv_data_next;
      mgmt_adv_q <= (adv_load_q ? CredHdrW'(MgmtTargetBuffers) : mgmt_adv_q) +
          CredHdrW'(mg_cm_req_freed);
    end
  end

  // completion space reservations
  always_comb begin
    for (int h = 0; h < NumHosts; h++) begin
      logic [ ResvHdrW:0] hdr_sum;
      logic [ResvSlotW:0] slot_sum;
      hdr_sum  = {1'b0, resv_hdr_q[h]} + (ResvHdrW + 1)'(ing_cm_np_write[h]);
      slot_sum = {1'b0, resv_slots_q[h]};
      if (arb_cm_grant_valid && (arb_cm_grant_host == HostW'(h))) begin
        hdr_sum  = hdr_sum + (ResvHdrW + 1)'(arb_cm_resv_hdr);
        slot_sum = slot_sum + (ResvSlotW + 1)'(arb_cm_resv_slots);
      end
      if (trk_cm_unreserve_valid && (trk_cm_unreserve_host == HostW'(h))) begin
        hdr_sum  = (hdr_sum > (ResvHdrW + 1)'(trk_cm_unreserve_hdr)) ?
            hdr_sum - (ResvHdrW + 1)'(trk_cm_unreserve_hdr) : '0;
        slot_sum = (slot_sum > (ResvSlotW + 1)'(trk_cm_unreserve_slots)) ?
            slot_sum - (ResvSlotW + 1)'(trk_cm_unreserve_slots) : '0;
      end
      resv_hdr_next[h]   = ResvHdrW'(hdr_sum);
      resv_slots_next[h] = ResvSlotW'(slot_sum);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resv_hdr_q   <= '0;
      resv_slots_q <= '0;
    end else if (link_reset) begin
      resv_hdr_q   <= '0;
      resv_slots_q <= '0;
    end else begin
      resv_hdr_q   <= resv_hdr_next;
      resv_slots_q <= resv_slots_next;
    end
  end

  always_comb begin
    for (int h = 0; h < NumHosts; h++) begin
      hdr_room[h] = (ResvHdrW + 1)'(eg_cm_cpl_free_hdr[h]) - (ResvHdrW + 1)'(resv_hdr_next[h]);
      slot_room[h] = (ResvSlotW + 1)'(eg_cm_cpl_free_data[h]) - (ResvSlotW + 1)'(resv_slots_next[h]);
      arb_hdr_held[h] = (ResvHdrW + 1)'(ing_cm_np_promised[h]) + (ResvHdrW + 1)'(CplHdrGuard);
      // The ingress view keeps the completions of the largest read back, so the credits a host
      // keeps never leave its next read without room.
      ing_hdr_held[h] = (ResvHdrW + 1)'(ing_cm_np_promised[h]) + (ResvHdrW + 1)'(CplHdrReadSpare);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cm_arb_cpl_hdr_avail  <= '0;
      cm_arb_cpl_data_avail <= '0;
      cm_ing_cpl_hdr_free   <= '0;
    end else begin
      for (int h = 0; h < NumHosts; h++) begin
        if (hdr_room[h][ResvHdrW] || (hdr_room[h] < arb_hdr_held[h])) begin
          cm_arb_cpl_hdr_avail[h] <= '0;
        end else begin
          cm_arb_cpl_hdr_avail[h] <= RingHdrW'(hdr_room[h] - arb_hdr_held[h]);
        end
        if (hdr_room[h][ResvHdrW] || (hdr_room[h] < ing_hdr_held[h])) begin
          cm_ing_cpl_hdr_free[h] <= '0;
        end else begin
          cm_ing_cpl_hdr_free[h] <= RingHdrW'(hdr_room[h] - ing_hdr_held[h]);
        end
        cm_arb_cpl_data_avail[h] <= slot_room[h][ResvSlotW] ? '0 : (RingSlotW + 1)'(slot_room[h]);
      end
    end
  end

  // channel contents
  always_comb begin
    chan_upd = '0;
    changed  = '0;
    for (int h = 0; h < NumHosts; h++) begin
      for (int c = 0; c < NumClasses; c++) begin
        chan_upd[h*NumClasses+c].valid = !hs_ctrl[h].credit_mute;
        chan_upd[h*NumClasses+c].chan = CredChanW'(h);
        chan_upd[h*NumClasses+c].tlp_class = ClassW'(c);
        chan_upd[h*NumClasses+c].epoch = epoch_q[h];
        chan_upd[h*NumClasses+c].hdr_limit = adv_hdr_q[h][c];
        chan_upd[h*NumClasses+c].data_limit = adv_data_q[h][c];
        changed[h*NumClasses+c] = hs_ctrl[h].reinit || (adv_hdr_next[h][c] != adv_hdr_q[h][c]) ||
            (adv_data_next[h][c] != adv_data_q[h][c]);
      end
    end
    chan_upd[ChanMgmtIdx].valid     = 1'b1;
    chan_upd[ChanMgmtIdx].chan      = CredChanW'(CredChanMgmt);
    chan_upd[ChanMgmtIdx].hdr_limit = mgmt_adv_q;
    changed[ChanMgmtIdx]            = mg_cm_req_freed;
    if (adv_load_q) begin
      changed = '1;
    end
  end

  // changed channels, then old ones in the first field, the rotation always in the second.
  // A muted channel is left to the rotation, which sends it invalid and moves on, so the
  // other hosts keep their refresh period.
  always_comb begin
    logic      [ChanIdxW:0] due_pick;
    logic      [ChanIdxW:0] dirty_pick;
    chan_vec_t              dirty_live;
    for (int k = 0; k < NumCredChans; k++) begin
      due[k] = (age_q[k] >= (AgeW'(cfg_credit_refresh) >> 1)) && chan_upd[k].valid;
      dirty_live[k] = dirty_q[k] && chan_upd[k].valid;
    end
    due_pick   = find_from(due, rotate_q);
    dirty_pick = find_from(dirty_live, rotate_q);
    if (!dirty_pick[ChanIdxW]) begin
      pick_first = dirty_pick[ChanIdxW-1:0];
    end else if (!due_pick[ChanIdxW]) begin
      pick_first = due_pick[ChanIdxW-1:0];
    end else begin
      pick_first = rotate_q;
    end
    pick_second = (pick_first == rotate_q) ? chan_wrap(32'(rotate_q) + 1) : rotate_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_q <= '0;
    end else begin
      upd_q[0] <= chan_upd[pick_first];
      upd_q[1] <= chan_upd[pick_second];
    end
  end

  assign cm_ltx_upd = upd_q;

  // a taken channel stays dirty if its value moved after the fields were built
  always_comb begin
    sent_chan[0] = (upd_q[0].chan == CredChanW'(CredChanMgmt)) ? ChanIdxW'(ChanMgmtIdx) :
        ChanIdxW'(32'(upd_q[0].chan) * NumClasses + 32'(upd_q[0].tlp_class));
    sent_chan[1] = (upd_q[1].chan == CredChanW'(CredChanMgmt)) ? ChanIdxW'(ChanMgmtIdx) :
        ChanIdxW'(32'(upd_q[1].chan) * NumClasses + 32'(upd_q[1].tlp_class));
    sent_clean = '0;
    for (int f = 0; f < 2; f++) begin
      if (ltx_cm_upd_taken && upd_q[f].valid && (upd_q[f] == chan_upd[sent_chan[f]])) begin
        sent_clean[sent_chan[f]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dirty_q  <= '1;
      age_q    <= '0;
      rotate_q <= '0;
    end else if (link_reset) begin
      dirty_q  <= '1;
      age_q    <= '0;
      rotate_q <= '0;
    end else begin
      dirty_q <= (dirty_q & ~sent_clean) | changed;
      for (int k = 0; k < NumCredChans; k++) begin
        if (ltx_cm_upd_taken && upd_q[0].valid && (sent_chan[0] == ChanIdxW'(k))) begin
          age_q[k] <= '0;
        end else if (ltx_cm_upd_taken && upd_q[1].valid && (sent_chan[1] == ChanIdxW'(k))) begin
          age_q[k] <= '0;
        end else if (age_q[k] != '1) begin
          age_q[k] <= age_q[k] + 1'b1;
        end
      end
      if (ltx_cm_upd_taken) begin
        rotate_q <= chan_wrap(32'(sent_chan[1]) + 1);
      end
    end
  end

endmodule
