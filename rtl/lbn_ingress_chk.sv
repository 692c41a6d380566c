module lbn_ingress_chk
  import lbn_pkg::*;
#(
    parameter int HOST_ID = 0,
    parameter bit FIREWALL_EN = FirewallEnDefault,
    parameter int TailCountW = 9
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           host_ing_hdr_valid,
    input logic                                           host_ing_hdr_ready,
    input tlp_hdr_t                                       host_ing_hdr,
    input logic                                           host_ing_data_valid,
    input logic                                           host_ing_data_ready,
    input logic       [ PortDataW-1:0]                    host_ing_data,
    input logic                                           host_ing_data_last,
    input logic                                           host_ing_data_discontinue,
    input logic       [NumClasses-1:0]                    host_ing_cred_hdr_inc,
    input logic       [NumClasses-1:0][ PortCredIncW-1:0] host_ing_cred_data_inc,
    input logic       [NumClasses-1:0][ PortCredHdrW-1:0] host_ing_cred_hdr_init,
    input logic       [NumClasses-1:0][PortCredDataW-1:0] host_ing_cred_data_init,
    input logic                                           host_link_up,
    input logic                                           host_hot_reset,
    input logic       [           2:0]                    cfg_max_payload,
    input fw_cfg_t                                        cfg_firewall,
    input ring_cfg_t                                      cfg_ring,
    input host_ctrl_t                                     hs_ctrl,
    input logic                                           ing_st_data_valid,
    input logic       [    ClassW-1:0]                    ing_st_data_class,
    input logic       [           2:0]                    ing_st_data_count,
    input logic       [     BeatW-1:0]                    ing_st_data,
    input logic                                           ing_st_hdr_valid,
    input hdr_entry_t                                     ing_st_hdr,
    input logic                                           ing_st_abort,
    input logic                                           ing_st_hdr_open,
    input logic                                           ing_st_close,
    input logic                                           ing_st_nullify,
    input logic                                           ing_st_apply,
    input ring_cfg_t                                      ing_st_ring,
    input logic       [NumClasses-1:0][     RingHdrW-1:0] st_ing_free_hdr,
    input logic       [NumClasses-1:0][      RingSlotW:0] st_ing_free_data,
    input logic                                           st_ing_rel_valid,
    input logic       [    ClassW-1:0]                    st_ing_rel_class,
    input logic       [DataSlotsW-1:0]                    st_ing_rel_slots,
    input logic                                           st_ing_empty,
    input logic                                           ing_trk_alloc_valid,
    input trk_alloc_t                                     ing_trk_alloc,
    input logic       [   TrkIdxW-1:0]                    trk_ing_alloc_idx,
    input logic       [     TrkIdxW:0]                    trk_ing_free_count,
    input logic       [           7:0]                    ing_cm_np_promised,
    input logic                                           ing_cm_np_write,
    input logic       [  RingHdrW-1:0]                    cm_ing_cpl_hdr_free,
    input logic                                           ing_eg_ur_valid,
    input logic                                           eg_ing_ur_ready,
    input tlp_hdr_t                                       ing_eg_ur_hdr,
    input logic                                           hs_ing_abandon,
    input logic                                           ing_hs_np_owed,
    input logic                                           ing_hs_empty,
    input ing_event_t                                     ing_rg_event,
    input tlp_hdr_t                                       ing_rg_log_hdr,
    input logic                                           ing_rg_late_beat,

    // write stage and local completions
    input logic                                           tail_drop,
    input logic       [TailCountW-1:0]                    tails_q,
    input logic       [TailCountW-1:0]                    tails_next,
    input logic                                           ur_push,
    input logic                                           ur_push_ready,
    input logic                                           cpl_push,
    input logic                                           abort_write,
    input logic                                           abort_decode,
    input logic                                           abort_tail_q,
    input logic                                           ur_discard,
    input logic                                           ur_drop,
    input logic       [           2:0]                    promise_back,
    input logic                                           late_push,
    input logic                                           late_write_q,
    input logic                                           late_decode_q,
    input logic                                           late_abort_write_q,
    input logic                                           late_abort_decode_q,
    input logic                                           load_pending_q,
    input logic                                           reload_hold_q,
    input ring_cfg_t                                      applied_ring_q,
    input logic                                           apply_next,

    // far host loss
    input logic                                           loss_window_q,
    input logic                                           stale_hdr_q,
    input logic                                           stale_fire,
    input logic                                           stale_abort,
    input logic                                           hs_ing_far_reset,
    input logic                                           decode_valid_q
);

  // first edge skipped, flops still hold their random start values
  bit clk_armed_q = 1'b0;

  always @(posedge clk) clk_armed_q <= 1'b1;

  logic ur_pop;
  logic init_match;
  logic np_credit;
  logic [TagW-1:0] np_tag;

  assign ur_pop = ing_eg_ur_valid && eg_ing_ur_ready;
  assign np_credit = host_ing_cred_hdr_inc[CLASS_NP];
  assign np_tag = {ing_st_hdr.hdr[23], ing_st_hdr.hdr[19], ing_st_hdr.hdr[47:40]};

  // port
  a_ready_in_reset :
  assert property (@(posedge clk) disable iff (!clk_armed_q) !rst_n |-> !host_ing_hdr_ready && !host_ing_data_ready);
  // a closed port takes only the tails of dropped TLPs and headers of a far host loss
  a_ready_accept :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) !$past(
      hs_ctrl.ing_accept
  ) |-> (!host_ing_hdr_ready || stale_hdr_q) && (!host_ing_data_ready || $past(
      tails_next != '0
  )));

  // headers of a far host loss never reach the decode stage, and nothing is written while the
  // loss lasts
  a_stale_alone :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      stale_fire |-> !decode_valid_q && !late_abort_decode_q ##1 !decode_valid_q);
  // an abort owed in the window is the only decode tail, and none reaches the egress once the
  // far function is reset
  a_stale_abort_first :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      stale_abort |-> (tails_q == '0));
  a_far_reset_silent :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      hs_ing_far_reset |-> !ing_eg_ur_valid);
  a_loss_no_write :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      loss_window_q && !hs_ctrl.ing_accept |-> !ing_st_hdr_valid && !ing_st_data_valid
                                              && !ing_trk_alloc_valid && !ur_push);

  // store writes
  a_data_count :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      ing_st_data_valid |-> (ing_st_data_count == 3'd1) || (ing_st_data_count == 3'd2));
  a_data_upper_zero :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      ing_st_data_valid |-> ing_st_data[BeatW-1:PortDataW] == '0);
  // a beat of one slot ends the length, so its second slot is zero
  a_data_past_length :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      ing_st_data_valid && (ing_st_data_count == 3'd1)
      |-> ing_st_data[PortDataW-1:PortDataW/2] == '0);
  a_open_with_data :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      ing_st_hdr_open |-> ing_st_hdr_valid && ing_st_data_valid
                          && (ing_st_hdr.tlp_class != CLASS_NP));
  a_end_once :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      !(ing_st_close && ing_st_nullify) && !((ing_st_close || ing_st_nullify) && ing_st_hdr_valid));
  a_nullify_no_data :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      ing_st_nullify |-> !ing_st_data_valid);
  m_discontinue_on_last :
  assume property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      host_ing_data_valid && host_ing_data_discontinue |-> host_ing_data_last);

  a_commit_not_abort :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) !(ing_st_hdr_valid && ing_st_abort));

  // tracker allocation and tag rewrite
  a_alloc_write :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) ing_trk_alloc_valid == ing_cm_np_write);
  a_alloc_np :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      ing_trk_alloc_valid |-> ing_st_hdr_valid && (ing_st_hdr.tlp_class == CLASS_NP)
                              && (np_tag == TagW'(TagBase) + TagW'(ing_st_hdr.trk_idx)));
  a_np_alloc :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      (ing_st_hdr_valid && (ing_st_hdr.tlp_class == CLASS_NP)) |-> ing_trk_alloc_valid);
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      ing_trk_alloc_valid |-> trk_ing_free_count != '0);
  a_alloc_spaced :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      ing_trk_alloc_valid |=> !ing_trk_alloc_valid);

  // one NP header credit per promised tracker entry and egress Cpl header, each used by an
  // allocation, a completion that enters the egress or is discarded, or a discontinue
  a_promise_count :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) ($past(
      rst_n
  ) && $past(
      host_link_up
  ) && $past(
      rst_n, 2
  )) |-> (8'(ing_cm_np_promised - $past(
      ing_cm_np_promised
  )) + 8'($past(
      ing_trk_alloc_valid
  )) + 8'($past(
      ur_pop
  )) + 8'($past(
      ur_drop
  )) + 8'($past(
      promise_back
  ))) == 8'(np_credit));
  a_promise_backed :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) np_credit |-> $past(
      (TrkIdxW + 1)'(ing_cm_np_promised) < trk_ing_free_count
  ) && $past(
      cm_ing_cpl_hdr_free != '0
  ) && $past(
      RingHdrW'(ing_cm_np_promised) < st_ing_free_hdr[CLASS_NP]
  ));
  a_promise_spaced :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) np_credit |=> !np_credit);

  // credits and partition held while the link is up
  a_init_held :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) $past(
      rst_n
  ) && $past(
      rst_n, 2
  ) && $past(
      host_link_up
  ) |-> $stable(
      host_ing_cred_hdr_init
  ) && $stable(
      host_ing_cred_data_init
  ) && !$past(
      apply_next
  ));

  always_comb begin
    init_match = 1'b1;
    for (int c = 0; c < NumClasses; c++) begin
      if (host_ing_cred_data_init[c]
          != PortCredDataW'({applied_ring_q.data_size[c][RingSlotW:2], 2'b00})) begin
        init_match = 1'b0;
      end
    end
  end

  // a new partition only reaches an empty store, and the credits follow the store's partition
  a_apply_empty :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) ing_st_apply |-> st_ing_empty);

  // the apply follows the cycle it is chosen in, with the link down and nothing written then
  a_apply_chosen :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) ing_st_apply |-> $past(
      rst_n && !load_pending_q && !host_link_up && st_ing_empty && !ing_st_hdr_valid
      && !ing_st_data_valid
  ));
  a_apply_pulse :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) $past(
      rst_n
  ) |-> (ing_st_apply == $past(
      apply_next
  )));
  a_apply_ring :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      ing_st_apply |-> ing_st_ring == $past(
      cfg_ring
  ));
  a_ring_stable :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) $past(
      rst_n
  ) && !ing_st_apply |-> $stable(
      ing_st_ring
  ));
  a_apply_no_np_credit :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) ing_st_apply |=> !np_credit);

  // the port stays closed while popped TLPs of before the link-down remain, and the report of
  // the last release still falls inside the hold
  a_hold_closed :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      reload_hold_q |-> !host_ing_hdr_ready && !ing_st_hdr_valid && !ing_st_data_valid);
  a_hold_last_release :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) $past(
      reload_hold_q
  ) && !reload_hold_q && host_link_up |-> !st_ing_rel_valid);
  a_init_partition :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      !load_pending_q |-> init_match);

  // quiesce holds NP credits, and P credits once the far die owes nothing
  a_credits_held :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) $past(
      hs_ctrl.stop_req_credits
  ) |-> !np_credit && (host_ing_cred_data_inc[CLASS_NP] == '0));
  a_posted_credits_held :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) $past(
      hs_ctrl.stop_posted_credits
  ) |-> !host_ing_cred_hdr_inc[CLASS_P] && (host_ing_cred_data_inc[CLASS_P] == '0));

  // local completions
  a_ur_hold :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      ing_eg_ur_valid && !eg_ing_ur_ready |=> ur_discard || (ing_eg_ur_valid && $stable(
      ing_eg_ur_hdr
  )));
  a_cpl_one_source :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) $onehot0(
      {ur_push, abort_write, abort_decode, abort_tail_q, late_push}
  ));
  // an abandoned np keeps its tail until the last beat, and its abort leaves within two cycles
  a_late_tail_owed :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      late_write_q || late_decode_q |-> tails_q != '0);
  // the controller starts afresh after a local down, so no beat of it is owed
  a_down_forgets_tails :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      host_hot_reset |=> (tails_q == '0) && !late_write_q && !late_decode_q);
  a_late_beat_owed :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      ing_rg_late_beat |-> $past(
      tail_drop && host_ing_data_valid && host_ing_data_ready
  ));
  a_late_abort_soon :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || !host_link_up)
      late_abort_write_q || late_abort_decode_q |-> ##[0:2] late_push);
  a_abandon_flushed :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      hs_ing_abandon |-> hs_ctrl.ing_flush && !hs_ctrl.ing_accept);
  a_owed_not_empty :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      ing_hs_np_owed |-> !ing_hs_empty);
  // a completion is never refused, since the aborts of a flush are not held back
  a_cpl_room :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) cpl_push |-> ur_push_ready);
  a_cpl_status :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      ing_eg_ur_valid |-> (ing_eg_ur_hdr[47:45] == CplStatusUr)
                          || (ing_eg_ur_hdr[47:45] == CplStatusCa));
  // only a stale header adds a tail while one is owed, which keeps the tails of one flush in
  // port order
  a_tail_fresh :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      (tails_q != '0) && !stale_fire |-> (tails_next <= tails_q));
  a_one_event :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) $onehot0(
      {ing_rg_event.malformed, ing_rg_event.unsupported, ing_rg_event.firewall}
  ));

endmodule

bind lbn_ingress lbn_ingress_chk #(
    .HOST_ID    (HOST_ID),
    .FIREWALL_EN(FIREWALL_EN),
    .TailCountW (TailCountW)
) u_chk (.*);
