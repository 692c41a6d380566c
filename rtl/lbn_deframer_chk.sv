module lbn_deframer_chk
  import lbn_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        link_reset,
    input host_ctrl_t [  NumHosts-1:0]                 hs_ctrl,
    input logic                                        lrx_dfr_valid,
    input logic       [     BeatW-1:0]                 lrx_dfr_beat,
    input logic       [  BeatIdxW-1:0]                 lrx_dfr_beat_idx,
    input logic       [  NumHosts-1:0]                 dfr_eg_data_valid,
    input logic       [  NumHosts-1:0][    ClassW-1:0] dfr_eg_data_class,
    input logic       [  NumHosts-1:0][           2:0] dfr_eg_data_count,
    input logic       [  NumHosts-1:0][     BeatW-1:0] dfr_eg_data,
    input logic       [  NumHosts-1:0]                 dfr_eg_hdr_valid,
    input hdr_entry_t [  NumHosts-1:0]                 dfr_eg_hdr,
    input logic       [  NumHosts-1:0]                 dfr_eg_abort,
    input logic       [  NumHosts-1:0]                 eg_dfr_ready,
    input logic                                        dfr_trk_req_valid,
    input logic       [     HostW-1:0]                 dfr_trk_req_host,
    input tlp_hdr_t                                    dfr_trk_req_hdr,
    input logic                                        trk_dfr_rsp_valid,
    input logic                                        trk_dfr_rsp_match,
    input tlp_hdr_t                                    trk_dfr_rsp_hdr,
    input logic                                        trk_dfr_rsp_live,
    input logic                                        dfr_cm_rel_valid,
    input logic       [     HostW-1:0]                 dfr_cm_rel_host,
    input logic       [    ClassW-1:0]                 dfr_cm_rel_class,
    input logic       [DataSlotsW-1:0]                 dfr_cm_rel_slots,
    input logic                                        dfr_hs_ctrl_valid,
    input ctrl_msg_t                                   dfr_hs_ctrl,
    input logic                                        dfr_mg_valid,
    input mgmt_msg_t                                   dfr_mg_msg,
    input logic       [           2:0]                 pad_from,
    input logic                                        dfr_proto_err,
    input logic       [  NumHosts-1:0]                 open_q,
    input logic       [  NumHosts-1:0][DataSlotsW-1:0] open_left_q,
    input logic                                        new_valid,
    input logic       [     HostW-1:0]                 new_host,
    input logic                                        first_ok,
    input logic                                        first_opens,
    input logic                                        cont_ok,
    input logic                                        null_ok,
    input logic                                        new_tlp_end,
    input logic                                        cont_tlp_end,
    input logic       [     HostW-1:0]                 seg_host_q,
    input logic       [    ClassW-1:0]                 seg_class_q,
    input logic                                        cont_write,
    input logic                                        new_write,
    input logic                                        is_first,
    input logic       [    ClassW-1:0]                 new_class,
    input hdr_entry_t                                  new_entry,
    input logic       [           2:0]                 cont_count,
    input logic       [           2:0]                 new_count,
    input logic       [  NumHosts-1:0]                 cut_hit,
    input logic       [  NumHosts-1:0]                 cut_owed_q,
    input logic       [  NumHosts-1:0]                 cpl_emit,
    input logic       [  NumHosts-1:0]                 cut_abort,
    input logic       [  NumHosts-1:0]                 trk_dfr_cut,
    input logic       [  NumHosts-1:0]                 dfr_trk_end,
    input logic       [  NumHosts-1:0]                 kill,
    input logic                                        kill_ok,
    input logic                                        cont_valid,
    input logic                                        seg_open_q,
    input logic                                        dfr_trk_null_valid,
    input logic                                        lookup_s0,
    input logic                                        lookup_s3,
    input logic       [  NumHosts-1:0]                 trk_end_s0,
    input logic                                        trk_null_s0
);

  // first edge skipped, flops still hold their random start values
  bit clk_armed_q = 1'b0;

  always @(posedge clk) clk_armed_q <= 1'b1;

  // every slot after the one decoded segment of a beat is padding
  function automatic logic tail_is_zero(input logic [BeatW-1:0] beat, input logic [2:0] from);
    for (int k = 0; k < BeatSlots; k++) begin
      if ((3'(k) >= from) && (beat[SlotW*k+:SlotW] != '0)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  a_one_prefix_per_beat :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) lrx_dfr_valid |-> tail_is_zero(
      lrx_dfr_beat, pad_from
  ));

  // beats of a flit arrive in order
  logic [BeatIdxW-1:0] last_idx_q;
  logic seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= 1'b0;
      last_idx_q <= '0;
    end else if (link_reset) begin
      seen_q <= 1'b0;
    end else if (lrx_dfr_valid) begin
      seen_q <= 1'b1;
      last_idx_q <= lrx_dfr_beat_idx;
    end
  end

  a_beat_order :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || link_reset)
      lrx_dfr_valid && seen_q |-> lrx_dfr_beat_idx == last_idx_q + 1'b1);

  // nothing from the old link reaches the control plane or the credit manager
  a_quiet_after_reset :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      link_reset |=> !dfr_cm_rel_valid && !dfr_hs_ctrl_valid && !dfr_mg_valid
      ##1 !dfr_cm_rel_valid && !dfr_hs_ctrl_valid && !dfr_mg_valid);

  a_rsp_aligned :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) trk_dfr_rsp_valid == $past(
      dfr_trk_req_valid, 2
  ));

  // a protocol error is counted once and never from a beat that was taken
  a_proto_err_alone :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      new_valid && (first_ok || cont_ok || null_ok) |=> !dfr_proto_err);

  // tracker operations leave one cycle after their parse, none in a link reset cycle
  logic taken_q;
  logic lookup_q;
  logic null_q;
  logic [NumHosts-1:0] end_q;
  logic beat_s1;

  always_ff @(posedge clk) begin
    taken_q  <= lrx_dfr_valid && !link_reset;
    lookup_q <= lookup_s0;
    null_q   <= trk_null_s0;
    end_q    <= trk_end_s0;
  end

  assign beat_s1 = taken_q && !link_reset;

  a_lookup_registered :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      dfr_trk_req_valid |-> beat_s1 && lookup_q);

  a_lookup_kept :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      beat_s1 && lookup_q && hs_ctrl[dfr_trk_req_host].up |-> dfr_trk_req_valid);

  a_end_registered :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      dfr_trk_end == (beat_s1 ? end_q : '0));

  a_null_registered :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      dfr_trk_null_valid == (beat_s1 && null_q));

  // the answer meets its beat in stage 3
  a_rsp_meets_beat :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      trk_dfr_rsp_valid == lookup_s3);

  // a matched completion carries the entry of its link tag (256 + entry) and the live bit of
  // its answer, every other header neither
  logic [TagW-1:0] req_tag_s2_q;
  logic [TagW-1:0] req_tag_s3_q;

  always_ff @(posedge clk) begin
    req_tag_s2_q <= {dfr_trk_req_hdr[23], dfr_trk_req_hdr[19], dfr_trk_req_hdr[79:72]};
    req_tag_s3_q <= req_tag_s2_q;
  end

  a_entry_of_tag :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      trk_dfr_rsp_valid && trk_dfr_rsp_match |-> (TagW'(TagBase) + TagW'(new_entry.trk_idx)
      == req_tag_s3_q) && (new_entry.trk_live == trk_dfr_rsp_live));

  for (genvar h = 0; h < NumHosts; h++) begin : g_entry
    a_entry_cpl_only :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
        dfr_eg_hdr_valid[h] && (dfr_eg_hdr[h].tlp_class != CLASS_CPL)
        |-> !dfr_eg_hdr[h].trk_live && (dfr_eg_hdr[h].trk_idx == '0));
  end

  a_cpl_lookup_class :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      dfr_trk_req_valid |-> hs_ctrl[dfr_trk_req_host].up);

  for (genvar h = 0; h < NumHosts; h++) begin : g_host
    a_egress_room :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
        dfr_eg_data_valid[h] || dfr_eg_hdr_valid[h] |-> eg_dfr_ready[h]);

    a_data_count :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
        dfr_eg_data_valid[h] |-> (dfr_eg_data_count[h] != 3'd0) && (dfr_eg_data_count[h] <= 3'd4));

    // an abort takes back only uncommitted data, so no write of the host may share its cycle
    a_quiet_after_abort :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
        dfr_eg_abort[h] |-> !dfr_eg_data_valid[h]);

    // the abort of a cut completion must not meet a later completion of its host, which it
    // would end as well
    a_cut_abort_first :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
        cut_owed_q[h] || cut_hit[h] |-> !cpl_emit[h]);

    // The abort of a cut leaves at the latest with the next segment of the cut completion, since
    // that beat holds nothing else of the host. A later completion of the host can only start
    // after that segment, so the abort is tied to the cut one.
    logic cut_seg;

    assign cut_seg = (new_valid && (new_host == HostW'(h)) && (cont_ok || null_ok)
        && (new_class == CLASS_CPL)) || (cont_valid && seg_open_q && (seg_host_q == HostW'(h))
        && (seg_class_q == CLASS_CPL));

    a_cut_abort_by_segment :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
        (cut_owed_q[h] || cut_hit[h]) && cut_seg && kill_ok |-> cut_abort[h] || kill[h]);

    // The tracker applies an end before a timeout of the same cycle, so no cut arrives while the
    // beat that ended the host's completion is in stage 3 and may commit the next one.
    a_cut_not_after_end :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
        dfr_trk_end[h] |-> ##2 !trk_dfr_cut[h]);

    // one open tlp per host, a first segment never lands on an open one
    a_one_open :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
        first_opens && (new_host == HostW'(h)) |-> !open_q[h]
        || (cont_tlp_end && (seg_host_q == HostW'(h))));

    // a tlp ends with exactly its length in data slots
    a_end_left :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
        cont_ok && new_tlp_end && (new_host == HostW'(h))
        |=> !open_q[h] && (open_left_q[h] == '0));

    // headers go to the store at the first segment, the data follows and never runs ahead of
    // its header by more than the one beat a held header waits
    logic [NumClasses-1:0][15:0] ahead_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ahead_q <= '0;
      end else if (dfr_eg_abort[h]) begin
        ahead_q <= '0;
      end else begin
        for (int c = 0; c < NumClasses; c++) begin
          ahead_q[c] <= ahead_q[c]
              + ((dfr_eg_data_valid[h] && (dfr_eg_data_class[h] == ClassW'(c))) ?
                 16'(dfr_eg_data_count[h]) : 16'd0)
              - ((dfr_eg_hdr_valid[h] && (dfr_eg_hdr[h].tlp_class == ClassW'(c))) ?
                 16'(dfr_eg_hdr[h].data_slots) : 16'd0);
        end
      end
    end

    // Ring positions per class: the end of the space allocated at first segments, and the
    // next slot of the TLP of that ring still being written. An abort ends that TLP, and the
    // store counts its missing slots as written.
    logic [NumClasses-1:0][15:0] alloc_q;
    logic [NumClasses-1:0][15:0] next_q;
    logic [NumClasses-1:0][15:0] next_mid;
    logic cont_part;
    logic new_part;
    logic [15:0] cont_at;
    logic [15:0] new_at;

    assign cont_part = cont_write && (seg_host_q == HostW'(h)) && (cont_count != '0);
    assign new_part  = new_write && (new_host == HostW'(h)) && (new_count != '0);
    assign cont_at   = next_q[seg_class_q];

    always_comb begin
      next_mid = next_q;
      if (cont_part) begin
        next_mid[seg_class_q] = next_q[seg_class_q] + 16'(cont_count);
      end
      new_at = is_first ? alloc_q[new_class] : next_mid[new_class];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        alloc_q <= '0;
        next_q  <= '0;
      end else begin
        next_q <= dfr_eg_abort[h] ? alloc_q : next_mid;
        if (new_write && (new_host == HostW'(h))) begin
          if (is_first) begin
            alloc_q[new_class] <= alloc_q[new_class] + 16'(new_entry.data_slots);
            next_q[new_class]  <= alloc_q[new_class] + 16'(new_count);
          end else begin
            next_q[new_class] <= next_mid[new_class] + 16'(new_count);
          end
        end
      end
    end

    // the slots a host writes in one beat sit at consecutive positions of one ring, so each
    // lands in its own bank of the egress data store
    a_one_bank_per_beat :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
        cont_part && new_part |-> (new_class == seg_class_q)
        && (cont_at + 16'(cont_count) == new_at));

    for (genvar c = 0; c < NumClasses; c++) begin : g_class
      a_data_behind_header :
      assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) $signed(
          ahead_q[c]
      ) <= 16'sd4);
    end
  end

endmodule

bind lbn_deframer lbn_deframer_chk u_chk (.*);
