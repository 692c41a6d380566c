module lbn_arbiter_chk
  import lbn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic link_reset,

    input logic       [NumHosts-1:0][11:0] cfg_drr_quantum,
    input logic       [        15:0]       cfg_starve_bound,
    input host_ctrl_t [NumHosts-1:0]       hs_ctrl,

    input logic       [NumHosts-1:0][NumClasses-1:0] st_arb_head_valid,
    input logic       [NumHosts-1:0][NumClasses-1:0] st_arb_head_eligible,
    input hdr_entry_t [NumHosts-1:0][NumClasses-1:0] st_arb_head,
    input logic       [NumHosts-1:0][NumClasses-1:0] st_arb_next_valid,
    input hdr_entry_t [NumHosts-1:0][NumClasses-1:0] st_arb_next,
    input logic       [NumHosts-1:0][NumClasses-1:0] st_arb_next_eligible,
    input logic       [NumHosts-1:0][NumClasses-1:0] arb_st_pop,
    input logic       [NumHosts-1:0]                 ing_arb_close,
    input logic       [NumHosts-1:0]                 ing_arb_nullify,

    input logic [NumHosts-1:0][NumClasses-1:0][ CredHdrW-1:0] cm_arb_hdr_avail,
    input logic [NumHosts-1:0][NumClasses-1:0][CredDataW-1:0] cm_arb_data_avail,
    input logic [NumHosts-1:0][  RingHdrW-1:0]                cm_arb_cpl_hdr_avail,
    input logic [NumHosts-1:0][   RingSlotW:0]                cm_arb_cpl_data_avail,

    input logic                  arb_cm_grant_valid,
    input logic [     HostW-1:0] arb_cm_grant_host,
    input logic [    ClassW-1:0] arb_cm_grant_class,
    input logic [DataSlotsW-1:0] arb_cm_grant_slots,
    input logic [  RingHdrW-1:0] arb_cm_resv_hdr,
    input logic [   RingSlotW:0] arb_cm_resv_slots,

    input logic [NumHosts-1:0][TrkEntries-1:0] trk_arb_expired,
    input logic                                arb_trk_grant_valid,
    input logic [   HostW-1:0]                 arb_trk_grant_host,
    input logic [ TrkIdxW-1:0]                 arb_trk_grant_idx,
    input logic [RingHdrW-1:0]                 arb_trk_grant_hdr,
    input logic [ RingSlotW:0]                 arb_trk_grant_slots,
    input logic                                arb_trk_discard_valid,
    input logic [   HostW-1:0]                 arb_trk_discard_host,
    input logic [ TrkIdxW-1:0]                 arb_trk_discard_idx,

    input logic                      arb_pk_valid,
    input logic                      pk_arb_ready,
    input logic       [   HostW-1:0] arb_pk_host,
    input hdr_entry_t                arb_pk_entry,
    input logic                      arb_pk_discard,
    input logic                      arb_pk_incomplete,
    input logic       [NumHosts-1:0] pk_arb_done,
    input logic       [NumHosts-1:0] arb_open,
    input logic       [NumHosts-1:0] arb_hs_granted,

    // decision state
    input logic                            decide,
    input logic [   HostW-1:0]             host_pick,
    input logic [  ClassW-1:0]             pick_class,
    input logic                            pick_complete,
    input logic                            pick_discard,
    input logic                            any_complete,
    input logic [NumHosts-1:0][ClassW-1:0] open_class_q,
    input logic                            discard_valid_q,
    input logic [   HostW-1:0]             discard_host_q,
    input logic [ TrkIdxW-1:0]             discard_idx_q
);

  // first edge skipped, flops still hold their random start values
  bit clk_armed_q = 1'b0;

  always @(posedge clk) clk_armed_q <= 1'b1;

  // inputs as the decision saw them, one cycle before the grant outputs
  logic       [ NumHosts-1:0][NumClasses-1:0]                valid_q;
  hdr_entry_t [ NumHosts-1:0][NumClasses-1:0]                head_q;
  logic       [ NumHosts-1:0][NumClasses-1:0][ CredHdrW-1:0] hdr_avail_q;
  logic       [ NumHosts-1:0][NumClasses-1:0][CredDataW-1:0] data_avail_q;
  logic       [ NumHosts-1:0][  RingHdrW-1:0]                cpl_hdr_avail_q;
  logic       [ NumHosts-1:0][   RingSlotW:0]                cpl_data_avail_q;
  host_ctrl_t [ NumHosts-1:0]                                ctrl_q;
  logic       [ NumHosts-1:0][TrkEntries-1:0]                expired_q;
  logic       [ NumHosts-1:0][TrkEntries-1:0]                expired_qq;
  logic       [ NumHosts-1:0][NumClasses-1:0]                hdr_ok_q;
  logic       [ NumHosts-1:0][NumClasses-1:0]                hdr_ok_qq;
  logic       [ NumHosts-1:0][NumClasses-1:0]                pop_q;
  logic       [ NumHosts-1:0][NumClasses-1:0]                pop_qq;
  logic       [ NumHosts-1:0][NumClasses-1:0]                next_ok_q;
  logic       [ NumHosts-1:0][NumClasses-1:0]                next_ok_qq;
  logic       [ NumHosts-1:0]                                flush_q;
  logic       [ NumHosts-1:0]                                open_end_q;
  logic                                                      link_reset_q;
  logic       [ NumHosts-1:0]                                local_down_q;
  logic                                                      rst_seen_q;
  logic                                                      grant_counted;
  logic                                                      inflight_valid_q;
  logic       [    HostW-1:0]                                inflight_host_q;
  logic       [ RingHdrW-1:0]                                inflight_hdr_q;
  logic       [  RingSlotW:0]                                inflight_slots_q;
  logic       [ RingHdrW+1:0]                                resv_hdr_sum;
  logic       [RingSlotW+1:0]                                resv_slots_sum;

  always_ff @(posedge clk) begin
    valid_q          <= st_arb_head_valid;
    head_q           <= st_arb_head;
    hdr_avail_q      <= cm_arb_hdr_avail;
    data_avail_q     <= cm_arb_data_avail;
    cpl_hdr_avail_q  <= cm_arb_cpl_hdr_avail;
    cpl_data_avail_q <= cm_arb_cpl_data_avail;
    ctrl_q           <= hs_ctrl;
    expired_q        <= trk_arb_expired;
    expired_qq       <= expired_q;
    pop_q            <= arb_st_pop;
    pop_qq           <= pop_q;
    next_ok_q        <= st_arb_next_valid & st_arb_next_eligible;
    next_ok_qq       <= next_ok_q;
    link_reset_q     <= link_reset;
    hdr_ok_q         <= st_arb_head_valid & st_arb_head_eligible;
    hdr_ok_qq        <= hdr_ok_q;
    for (int h = 0; h < NumHosts; h++) begin
      flush_q[h]      <= hs_ctrl[h].ing_flush;
      open_end_q[h]   <= ing_arb_close[h] || ing_arb_nullify[h];
      local_down_q[h] <= hs_ctrl[h].local_down;
    end
    inflight_host_q  <= arb_trk_grant_host;
    inflight_hdr_q   <= arb_trk_grant_hdr;
    inflight_slots_q <= arb_trk_grant_slots;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_valid_q <= 1'b0;
    end else begin
      inflight_valid_q <= arb_trk_grant_valid;
    end
  end

  // the decision counts did not yet hold the grant that was on the outputs in that cycle
  always_comb begin
    resv_hdr_sum   = (RingHdrW + 2)'(arb_trk_grant_hdr);
    resv_slots_sum = (RingSlotW + 2)'(arb_trk_grant_slots);
    if (inflight_valid_q && (inflight_host_q == arb_trk_grant_host)) begin
      resv_hdr_sum   = resv_hdr_sum + (RingHdrW + 2)'(inflight_hdr_q);
      resv_slots_sum = resv_slots_sum + (RingSlotW + 2)'(inflight_slots_q);
    end
  end

  // a re-initialization or a host going down clears the counts under a grant in flight
  assign grant_counted = arb_cm_grant_valid && hs_ctrl[arb_cm_grant_host].up &&
      !hs_ctrl[arb_cm_grant_host].reinit && !ctrl_q[arb_cm_grant_host].reinit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_seen_q <= 1'b0;
    end else begin
      rst_seen_q <= 1'b1;
    end
  end

  // the pop register carries the grant of the previous decision to the store
  a_one_grant :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) $onehot0(arb_st_pop));
  a_pop_from_decision :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) decide |=> arb_st_pop[$past(
      host_pick
  )][$past(
      pick_class
  )]);
  a_pop_only_from_decision :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      !decide |=> (arb_st_pop == '0));
  a_pop_with_output :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      (arb_st_pop != '0) |-> arb_pk_valid);
  a_pop_matches_output :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      (arb_st_pop != '0) |-> arb_st_pop[arb_pk_host][arb_pk_entry.tlp_class]);
  // the store pops one cycle after the decision, so the granted entry is still its head
  a_pop_is_head :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      (arb_st_pop != '0) |-> st_arb_head_valid[arb_pk_host][arb_pk_entry.tlp_class] &&
      (arb_pk_entry == st_arb_head[arb_pk_host][arb_pk_entry.tlp_class]));
  a_pop_was_head :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      (arb_st_pop != '0) |-> (arb_pk_entry == head_q[arb_pk_host][arb_pk_entry.tlp_class]));
  a_no_pop_twice :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) (arb_st_pop & pop_q) == '0);
  a_no_grant_at_link_reset :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      (arb_st_pop != '0) |-> !link_reset_q);
  a_no_grant_in_flush :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      (arb_st_pop != '0) |-> !flush_q[arb_pk_host]);
  a_no_open_grant_at_end :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      (arb_st_pop != '0) && arb_pk_incomplete |-> !open_end_q[arb_pk_host]);
  a_next_behind_head :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      (st_arb_next_valid & ~st_arb_head_valid) == '0);
  a_next_eligible_valid :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      (st_arb_next_eligible & ~st_arb_next_valid) == '0);
  a_output_held :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      arb_pk_valid && !pk_arb_ready |=> arb_pk_valid && $stable(
      arb_pk_entry
  ) && $stable(
      arb_pk_host
  ) && $stable(
      arb_pk_discard
  ));
  a_new_output_pops :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) $rose(
      arb_pk_valid
  ) |-> (arb_st_pop != '0));

  // discards reach the tracker one cycle after the packer, from their own register
  a_discard_staged :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      (arb_st_pop != '0) && arb_pk_discard |-> discard_valid_q &&
      (discard_host_q == arb_pk_host) && (discard_idx_q == arb_pk_entry.trk_idx));
  a_discard_follows :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      discard_valid_q && !hs_ctrl[discard_host_q].local_down |=> arb_trk_discard_valid &&
      (arb_trk_discard_host == $past(
      discard_host_q
  )) && (arb_trk_discard_idx == $past(
      discard_idx_q
  )));
  a_discard_only_staged :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      arb_trk_discard_valid |-> $past(
      discard_valid_q
  ) && !local_down_q[arb_trk_discard_host]);

  a_grant_has_credits :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || !rst_seen_q)
      arb_cm_grant_valid |->
      (hdr_avail_q[arb_cm_grant_host][arb_cm_grant_class] != '0) &&
      (data_avail_q[arb_cm_grant_host][arb_cm_grant_class] >= CredDataW'(arb_cm_grant_slots)));
  a_grant_eligible :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || !rst_seen_q)
      arb_cm_grant_valid |->
      valid_q[arb_cm_grant_host][arb_cm_grant_class] &&
      ctrl_q[arb_cm_grant_host].up && !ctrl_q[arb_cm_grant_host].arb_hold[arb_cm_grant_class]);
  // a ring popped two cycles back was judged on its entry behind the head
  a_grant_checked_ahead :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || !rst_seen_q)
      arb_cm_grant_valid && !pop_qq[arb_cm_grant_host][arb_cm_grant_class] |->
      hdr_ok_qq[arb_cm_grant_host][arb_cm_grant_class]);
  a_next_checked_ahead :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || !rst_seen_q)
      arb_cm_grant_valid && pop_qq[arb_cm_grant_host][arb_cm_grant_class] |->
      next_ok_qq[arb_cm_grant_host][arb_cm_grant_class]);
  a_grant_matches_pop :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      arb_cm_grant_valid |-> arb_st_pop[arb_cm_grant_host][arb_cm_grant_class] && !arb_pk_discard &&
      (arb_cm_grant_slots == arb_pk_entry.data_slots));
  // The counts seen with a grant include every earlier grant but not this one, so they must
  // still cover it. Back-to-back grants of one ring are checked here.
  a_credit_not_negative :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || !rst_seen_q)
      grant_counted |->
      (cm_arb_hdr_avail[arb_cm_grant_host][arb_cm_grant_class] != '0) &&
      (cm_arb_data_avail[arb_cm_grant_host][arb_cm_grant_class] >= CredDataW'(arb_cm_grant_slots)));
  // Completion space also shrinks when a completion lands in the egress ring ahead of its
  // release, so it is checked on the counts of the decision cycle. Those lack the grant then
  // in flight, which must fit together with this one.
  a_reservation_not_negative :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || !rst_seen_q)
      arb_trk_grant_valid |->
      ((RingHdrW + 2)'(cpl_hdr_avail_q[arb_trk_grant_host]) >= resv_hdr_sum) &&
      ((RingSlotW + 2)'(cpl_data_avail_q[arb_trk_grant_host]) >= resv_slots_sum));
  a_np_grant_pairs :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      arb_trk_grant_valid |-> arb_cm_grant_valid && (arb_cm_grant_class == ClassW'(CLASS_NP)) &&
      (arb_trk_grant_hdr == arb_cm_resv_hdr) && (arb_trk_grant_slots == arb_cm_resv_slots));
  a_reservation_np_only :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      arb_cm_grant_valid && (arb_cm_grant_class != ClassW'(CLASS_NP)) |->
      (arb_cm_resv_hdr == '0) && (arb_cm_resv_slots == '0));
  a_discard_not_sent :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      discard_valid_q |-> arb_pk_discard && !arb_cm_grant_valid && (arb_hs_granted == '0) &&
      arb_st_pop[discard_host_q][CLASS_NP]);
  // the expired bit is registered one cycle ahead of the decision
  a_discard_was_expired :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || !rst_seen_q)
      discard_valid_q |-> expired_qq[discard_host_q][discard_idx_q]);
  // an expiry since the checks holds the send, so the bit was clear in the decision cycle too
  a_np_sent_live :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || !rst_seen_q)
      arb_trk_grant_valid |-> !expired_qq[arb_trk_grant_host][arb_trk_grant_idx] &&
      !expired_q[arb_trk_grant_host][arb_trk_grant_idx]);
  // cut-through grants
  a_one_open_per_host :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      decide && !pick_complete && !pick_discard |-> !arb_open[host_pick]);
  a_ring_open_blocks :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      decide |-> !(arb_open[host_pick] && (open_class_q[host_pick] == pick_class)));
  a_complete_first :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      decide && !pick_complete |-> !any_complete);
  a_done_open :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      (pk_arb_done & ~arb_open) == '0);
  a_incomplete_not_discard :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      arb_pk_valid |-> !(arb_pk_incomplete && arb_pk_discard));

  a_granted_pulse :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      (arb_hs_granted != '0) |-> arb_cm_grant_valid &&
      (arb_hs_granted == (NumHosts'(1) << arb_cm_grant_host)));

endmodule

bind lbn_arbiter lbn_arbiter_chk u_chk (.*);
