module lbn_egress_chk
  import lbn_pkg::*;
#(
    parameter int HOST_ID = 0,
    parameter bit RO_EN   = RoEnDefault,
    parameter bit IDO_EN  = IdoEnDefault
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           link_reset,
    input ring_cfg_t                                      cfg_ring,
    input host_ctrl_t                                     hs_ctrl,
    input logic                                           dfr_eg_data_valid,
    input logic       [    ClassW-1:0]                    dfr_eg_data_class,
    input logic       [           2:0]                    dfr_eg_data_count,
    input logic       [     BeatW-1:0]                    dfr_eg_data,
    input logic                                           dfr_eg_hdr_valid,
    input hdr_entry_t                                     dfr_eg_hdr,
    input logic                                           dfr_eg_abort,
    input logic                                           eg_dfr_ready,
    input logic                                           ing_eg_ur_valid,
    input logic                                           eg_ing_ur_ready,
    input tlp_hdr_t                                       ing_eg_ur_hdr,
    input logic                                           trk_eg_ca_valid,
    input logic                                           eg_trk_ca_ready,
    input tlp_hdr_t                                       trk_eg_ca_hdr,
    input logic       [   TrkIdxW-1:0]                    trk_eg_ca_idx,
    input logic                                           host_egr_hdr_valid,
    input logic                                           host_egr_hdr_ready,
    input tlp_hdr_t                                       host_egr_hdr,
    input logic                                           host_egr_data_valid,
    input logic                                           host_egr_data_ready,
    input logic       [ PortDataW-1:0]                    host_egr_data,
    input logic                                           host_egr_data_last,
    input logic                                           host_egr_data_discontinue,
    input logic       [NumClasses-1:0]                    host_egr_cred_hdr_inc,
    input logic       [NumClasses-1:0][ PortCredIncW-1:0] host_egr_cred_data_inc,
    input logic       [NumClasses-1:0][ PortCredHdrW-1:0] host_egr_cred_hdr_init,
    input logic       [NumClasses-1:0][PortCredDataW-1:0] host_egr_cred_data_init,
    input logic                                           host_link_up,
    input logic                                           host_hot_reset,
    input logic                                           eg_cm_rel_valid,
    input logic       [    ClassW-1:0]                    eg_cm_rel_class,
    input logic       [DataSlotsW-1:0]                    eg_cm_rel_slots,
    input logic       [  RingHdrW-1:0]                    eg_cm_cpl_free_hdr,
    input logic       [   RingSlotW:0]                    eg_cm_cpl_free_data,
    input logic                                           eg_hs_empty,
    input logic                                           send,
    input logic       [    ClassW-1:0]                    pick_class,
    input hdr_entry_t [NumClasses-1:0]                    head,
    input logic                                           rd_valid,
    input logic                                           beat_wr_ready,
    input logic                                           stale_q,
    input logic       [           2:0]                    settle_q,
    input logic                                           abandon,
    input logic       [DataSlotsW-1:0]                    reads_left_q,
    input logic                                           cur_dead_q,
    input logic                                           rd_req,
    input logic       [NumClasses-1:0]                    head_first,
    input logic       [NumClasses-1:0]                    head_done,
    input logic       [NumClasses-1:0][    RingSlotW+2:0] head_start,
    input logic       [NumClasses-1:0][    RingSlotW+2:0] written,
    input logic       [NumClasses-1:0][   DataSlotsW-1:0] void_slots_q,
    input logic                                           pick_release,
    input logic                                           reader_ending,
    input logic                                           reader_may_end_q,
    input logic       [    ClassW-1:0]                    rd_class_q,
    input logic       [ RingSlotW+2:0]                    end_pos_q,
    input logic       [NumClasses-1:0]                    head_dead,
    input logic                                           store_hdr_valid,
    input hdr_entry_t                                     store_hdr,
    input logic       [NumClasses-1:0][   DataSlotsW-1:0] void_left,
    input logic       [NumClasses-1:0][   DataSlotsW-1:0] void_reinit,
    input logic       [NumClasses-1:0][    RingSlotW+2:0] backlog,
    input logic       [NumClasses-1:0]                    short_left,
    input logic                                           store_data_valid,
    input logic       [           2:0]                    store_data_count,
    input logic                                           pick,
    input logic       [NumClasses-1:0]                    pop,
    input logic       [NumClasses-1:0]                    head_valid,
    input logic       [NumClasses-1:0]                    head_eligible,
    input logic                                           posted_none_q,
    input logic       [NumClasses-1:0]                    head_dead_read,
    input logic                                           pick_local,
    input logic                                           local_released,
    input logic                                           direct_valid,
    input tlp_hdr_t                                       direct_hdr,
    input logic                                           direct_pop,
    input logic                                           released_valid,
    input tlp_hdr_t                                       released_hdr,
    input logic                                           released_pop,
    input logic       [  RingHdrW+1:0]                    local_count,
    input logic                                           local_empty,
    input logic       [NumClasses-1:0][     RingHdrW-1:0] st_free_hdr,
    input logic                                           flushing
);

  // first edge skipped, flops still hold their random start values
  bit clk_armed_q = 1'b0;

  always @(posedge clk) clk_armed_q <= 1'b1;

  // controller credits counted again from the port, zero at link-up means infinite
  logic link_up_q;
  logic [NumClasses-1:0] infinite_hdr_q;
  logic [NumClasses-1:0] infinite_data_q;
  int avail_hdr_q[NumClasses];
  int avail_data_q[NumClasses];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_up_q <= 1'b0;
      infinite_hdr_q <= '0;
      infinite_data_q <= '0;
      for (int c = 0; c < NumClasses; c++) begin
        avail_hdr_q[c]  <= 0;
        avail_data_q[c] <= 0;
      end
    end else begin
      link_up_q <= host_link_up;
      for (int c = 0; c < NumClasses; c++) begin
        if (host_link_up && !link_up_q) begin
          infinite_hdr_q[c] <= (host_egr_cred_hdr_init[c] == '0);
          infinite_data_q[c] <= (host_egr_cred_data_init[c] == '0);
          avail_hdr_q[c] <= int'(host_egr_cred_hdr_init[c]);
          avail_data_q[c] <= int'(host_egr_cred_data_init[c]);
        end else begin
          avail_hdr_q[c] <= avail_hdr_q[c] + int'(host_egr_cred_hdr_inc[c])
              - ((send && (pick_class == ClassW'(c))) ? 1 : 0);
          avail_data_q[c] <= avail_data_q[c] + int'(host_egr_cred_data_inc[c])
              - ((send && !pick_local && (pick_class == ClassW'(c))) ? int'(head[c].data_slots)
              : 0);
        end
      end
    end
  end

  a_send_with_credits :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      send |-> host_link_up && link_up_q
      && (infinite_hdr_q[pick_class] || (avail_hdr_q[pick_class] >= 1))
      && (pick_local || infinite_data_q[pick_class]
      || (avail_data_q[pick_class] >= int'(head[pick_class].data_slots))));

  // a local completion takes one Cpl header credit and no data credit
  a_local_cpl_credit :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      send && pick_local |-> (pick_class == CLASS_CPL)
      && (infinite_hdr_q[CLASS_CPL] || (avail_hdr_q[CLASS_CPL] >= 1)));

  // port handshakes, an offer is withdrawn only when the port has gone down
  a_hdr_stable :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      host_egr_hdr_valid && !host_egr_hdr_ready |=> (host_egr_hdr_valid && $stable(
      host_egr_hdr
  )) || (abandon && $past(
      host_hot_reset || !host_link_up
  )));

  a_data_stable :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      host_egr_data_valid && !host_egr_data_ready
      |=> (host_egr_data_valid && $stable(
      host_egr_data
  ) && $stable(
      host_egr_data_last
  )) || (abandon && $past(
      host_hot_reset || !host_link_up
  )));

  a_abandon_silent :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      abandon |-> !host_egr_hdr_valid && !host_egr_data_valid);

  a_disc_on_last :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      host_egr_data_valid && host_egr_data_discontinue
      |-> host_egr_data_last && (host_egr_data == '0));

  a_disc_stable :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      host_egr_data_valid && !host_egr_data_ready |=> $stable(
      host_egr_data_discontinue
  ));

  // headers go out in data order: only a local completion without data passes a tlp whose data
  // is still coming, and every other header has its first port beat in the store
  a_offer_order :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      send |-> (reads_left_q == '0) || pick_local);

  a_offer_first_beat :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      send && !pick_local |-> head_first[pick_class] && !head_dead[pick_class]);

  // a local completion never passes a completion of its own request in the reader
  localparam int CplKeyW = 26;

  function automatic logic [CplKeyW-1:0] req_tag(input tlp_hdr_t hdr);
    return {hdr[95:80], hdr[23], hdr[19], hdr[79:72]};
  endfunction

  logic [CplKeyW-1:0] read_key_q;
  logic read_cpl_q;

  always_ff @(posedge clk) begin
    if (send && !pick_local && (head[pick_class].data_slots != '0)) begin
      read_key_q <= req_tag(head[pick_class].hdr);
      read_cpl_q <= (pick_class == CLASS_CPL);
    end
  end

  tlp_hdr_t local_pick_hdr;

  assign local_pick_hdr = local_released ? released_hdr : direct_hdr;

  a_local_after_own_cpl :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      pick && pick_local && (reads_left_q != '0) && read_cpl_q
      |-> req_tag(
      local_pick_hdr
  ) != read_key_q);

  // A local completion never passes a completion of its own request still in the Cpl ring. A
  // later completion of the request cannot be written, so a key in the ring is of the same one.
  logic [CplKeyW-1:0] ring_keys[$];
  bit local_key_in_ring;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_keys.delete();
    end else if (hs_ctrl.reinit) begin
      ring_keys.delete();
    end else begin
      if (pop[CLASS_CPL] && (ring_keys.size() != 0)) begin
        void'(ring_keys.pop_front());
      end
      if (store_hdr_valid && (store_hdr.tlp_class == CLASS_CPL)) begin
        ring_keys.push_back(req_tag(store_hdr.hdr));
      end
    end
  end

  always_comb begin
    local_key_in_ring = 1'b0;
    foreach (ring_keys[k]) begin
      if (ring_keys[k] == req_tag(local_pick_hdr)) local_key_in_ring = 1'b1;
    end
  end

  a_local_after_ring_cpl :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      send && pick_local |-> !local_key_in_ring);

  // local heads leave only through the pick, one at a time, and the port gets the picked one
  a_local_pop :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      (direct_pop |-> direct_valid && pick && pick_local)
      and (released_pop |-> released_valid && pick && pick_local)
      and !(direct_pop && released_pop)
      and (pick && pick_local |-> direct_pop || released_pop));

  a_local_sent_hdr :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      send && pick_local |=> host_egr_hdr == $past(
      local_pick_hdr
  ));

  a_local_drop_only_flushing :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      pick && pick_local |-> send == !flushing);

  // local completions no longer enter the store, and held ones count against the Cpl ring
  a_store_far_only :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      store_hdr_valid |-> dfr_eg_hdr_valid && !store_hdr.local_cpl);

  a_cpl_free_hdr :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      (eg_cm_cpl_free_hdr <= st_free_hdr[CLASS_CPL])
      && (int'(eg_cm_cpl_free_hdr) == ((int'(st_free_hdr[CLASS_CPL]) > int'(local_count)) ?
      int'(st_free_hdr[CLASS_CPL]) - int'(local_count) : 0)));

  a_empty_local :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      eg_hs_empty |-> local_empty && (local_count == '0));

  // a dead tlp stops reading at once
  a_dead_no_read :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) cur_dead_q |-> !rd_req);

  // the pick and the reader never both release in one cycle
  a_one_release_source :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      !(pick_release && reader_ending));

  // the flag of the local pick is set exactly when the reader has one read left with its slots
  // written, and so covers every cycle in which the reader ends
  a_reader_may_end :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) !$past(
      hs_ctrl.reinit
  ) |-> reader_may_end_q ==
      ((reads_left_q != '0) && (reads_left_q <= DataSlotsW'(BeatSlots)) && ($signed(
      end_pos_q - written[rd_class_q]
  ) <= 0)));

  a_reader_end_covered :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      reader_ending |-> reader_may_end_q || cur_dead_q);

  a_beat_fifo_room :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) rd_valid |-> beat_wr_ready);

  a_local_one_at_a_time :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) !(eg_ing_ur_ready && eg_trk_ca_ready));

  // the old link's posted and non-posted TLPs never reach the port after a link reset
  a_stale_only_cpl :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) send && stale_q |-> pick_class == CLASS_CPL);

  // the host stays down until the old link's TLPs are gone
  a_stale_no_new_tlp :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      stale_q && (settle_q == '0) |-> !dfr_eg_hdr_valid && !dfr_eg_data_valid);

  a_stale_no_credit :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) stale_q |-> !eg_cm_rel_valid);

  // the store empties at a reinit, so a commit of that cycle would be lost
  a_quiesce_reinit_no_commit :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      hs_ctrl.reinit && hs_ctrl.up |-> !store_hdr_valid);

  // A reinit outside a flush comes only with the egress empty, so no local completion is held
  // across it. The reinit at a DOWN_ACK can come while the flush still drops them.
  a_local_not_lost :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      hs_ctrl.reinit && !flushing |-> local_empty);

  // the pick never lets a link TLP pass a posted TLP that the store's ordering rule still waits
  // for
  logic [NumClasses-1:0] eligible_kept_q;

  always_ff @(posedge clk) begin
    eligible_kept_q <= head_eligible & ~pop & {NumClasses{!hs_ctrl.reinit}};
  end

  a_pick_ordered :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      pick && !pick_local |-> head_eligible[pick_class] || eligible_kept_q[pick_class]);

  a_posted_none_head :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      head_valid[CLASS_P] |-> !posted_none_q);

  for (genvar c = 0; c < NumClasses; c++) begin : g_order
    a_posted_none_eligible :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
        posted_none_q && head_valid[c] |-> head_eligible[c]);

    // arrival flags, registered a cycle ahead, against the counts of this cycle
    logic [RingSlotW+2:0] arrived;
    logic [RingSlotW+2:0] first_need;

    assign arrived = written[c] - head_start[c];
    assign first_need = (head[c].data_slots < DataSlotsW'(PortSlots)) ?
        (RingSlotW + 3)'(head[c].data_slots) : (RingSlotW + 3)'(PortSlots);

    a_head_first_registered :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
        head_valid[c] |-> head_first[c] == ($signed(
        arrived
    ) >= $signed(
        first_need
    )));

    a_head_done_registered :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
        head_valid[c] |-> head_done[c] == ($signed(
        arrived
    ) >= $signed(
        (RingSlotW + 3)'(head[c].data_slots)
    )));

    // the write keeps what is left after the slots still missing from a reinit
    a_void_cut :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
        dfr_eg_data_valid && (dfr_eg_data_class == ClassW'(c))
        |-> (store_data_valid == (void_slots_q[c] < DataSlotsW'(dfr_eg_data_count)))
        && (!store_data_valid
        || (store_data_count == dfr_eg_data_count - 3'(void_slots_q[c]))));

    a_head_dead_registered :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
        head_valid[c] |-> head_dead[c] == head_dead_read[c]);

    // the count at a reinit is the count left plus the slots the write leaves missing
    logic [2:0] wrote;
    logic [RingSlotW+2:0] missing;

    assign wrote = (store_data_valid && (dfr_eg_data_class == ClassW'(c))) ? store_data_count : '0;
    assign missing = backlog[c] - (RingSlotW + 3)'(wrote);

    a_short_left :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) short_left[c] == ($signed(
        missing
    ) > 0));

    a_void_reinit :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
        hs_ctrl.reinit && !dfr_eg_abort |-> void_reinit[c] == void_left[c]
        + (short_left[c] ? DataSlotsW'(missing) : '0));
  end

  // slots still missing from before a reinit must all be cut before the next tlp of the ring
  a_void_before_next :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      store_hdr_valid && !hs_ctrl.reinit
      |-> void_left[store_hdr.tlp_class] == '0);

  a_local_not_over_deframer :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      dfr_eg_hdr_valid |-> !eg_ing_ur_ready && !eg_trk_ca_ready);

endmodule

bind lbn_egress lbn_egress_chk #(
    .HOST_ID(HOST_ID),
    .RO_EN  (RO_EN),
    .IDO_EN (IDO_EN)
) u_chk (.*);
