module lbn_tlp_store_chk
  import lbn_pkg::*;
#(
    parameter int HDR_DEPTH = IngHdrDepth,
    parameter int DATA_SLOTS = IngDataSlots,
    parameter bit RO_EN = RoEnDefault,
    parameter bit IDO_EN = IdoEnDefault,
    parameter bit POP_REGISTERED = 1'b0
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input ring_cfg_t                                   cfg_ring,
    input logic                                        cfg_apply,
    input logic                                        flush,
    input logic                                        flush_all,
    input logic                                        wr_data_valid,
    input logic       [    ClassW-1:0]                 wr_data_class,
    input logic       [           2:0]                 wr_data_count,
    input logic       [     BeatW-1:0]                 wr_data,
    input logic                                        wr_hdr_valid,
    input hdr_entry_t                                  wr_hdr,
    input logic                                        wr_abort,
    input logic                                        wr_hdr_open,
    input logic                                        wr_close,
    input logic                                        wr_nullify,
    input logic                                        wr_discarded,
    input logic       [NumClasses-1:0][  RingHdrW-1:0] free_hdr,
    input logic       [NumClasses-1:0][   RingSlotW:0] free_data,
    input logic       [NumClasses-1:0]                 rd_head_valid,
    input logic       [NumClasses-1:0]                 rd_head_eligible,
    input hdr_entry_t [NumClasses-1:0]                 rd_head,
    input logic       [NumClasses-1:0]                 rd_next_valid,
    input logic       [NumClasses-1:0]                 rd_next_eligible,
    input hdr_entry_t [NumClasses-1:0]                 rd_next,
    input logic       [NumClasses-1:0]                 rd_pop,
    input logic                                        rd_pop_discard,
    input logic       [NumClasses-1:0][DataSlotsW-1:0] rd_hold_slots,
    input logic       [NumClasses-1:0][DataSlotsW-1:0] rd_pop_slots,
    input logic                                        rd_data_req,
    input logic       [    ClassW-1:0]                 rd_data_class,
    input logic       [ RingSlotW-1:0]                 rd_data_ptr,
    input logic       [           2:0]                 rd_data_count,
    input logic                                        rd_data_valid,
    input logic       [     BeatW-1:0]                 rd_data,
    input logic                                        rd_release,
    input logic       [           1:0]                 rd_release_hdrs,
    input logic       [    ClassW-1:0]                 rd_release_class,
    input logic       [DataSlotsW-1:0]                 rd_release_slots,
    input logic                                        rel_valid,
    input logic       [           1:0]                 rel_hdrs,
    input logic       [    ClassW-1:0]                 rel_class,
    input logic       [DataSlotsW-1:0]                 rel_slots,
    input logic                                        empty,
    input logic       [NumClasses-1:0]                 rd_head_complete,
    input logic                                        rd_open_writing,
    input logic                                        rd_open_nullified,
    input logic       [    ClassW-1:0]                 open_class_q,
    input logic       [  IdoHashW-1:0]                 open_hash_q
);

  // first edge skipped, flops still hold their random start values
  bit clk_armed_q = 1'b0;

  always @(posedge clk) clk_armed_q <= 1'b1;

  localparam int NumHashes = 1 << IdoHashW;

  // shadow of posted order, kept wide so that it never wraps in a run
  logic                    started_q;
  logic                    clear;
  logic                    posted_commit;
  longint                  posted_committed;
  longint                  posted_popped;
  longint                  stamps           [NumClasses] [$];
  logic   [  IdoHashW-1:0] posted_hashes    [         $];
  logic   [NumClasses-1:0] ido_passed;
  int                      ido_pending      [ NumHashes];
  logic                    order_violation;
  logic   [NumClasses-1:0] release_over;
  int                      hdr_used         [NumClasses];
  int                      out_used         [NumClasses];
  logic                    reload;
  logic                    open_q;

  assign reload = !started_q || cfg_apply;
  assign clear = reload || flush || flush_all;
  assign posted_commit = wr_hdr_valid && (wr_hdr.tlp_class == CLASS_P);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  // an IDO entry may pass every posted TLP of another hash, and every younger one
  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      ido_passed[c] = 1'b1;
      if (stamps[c].size() != 0) begin
        foreach (posted_hashes[i]) begin
          if ((stamps[CLASS_P][i] < stamps[c][0]) && (posted_hashes[i] == rd_head[c].ido_hash)) begin
            ido_passed[c] = 1'b0;
          end
        end
      end
    end
  end

  // Neither a local completion of the egress nor an expired NP that the arbiter drops is sent
  // behind posted TLPs, so neither is held by their order.
  always_comb begin
    order_violation = 1'b0;
    for (int c = 1; c < NumClasses; c++) begin
      if (rd_pop[c] && rd_head_valid[c] && !rd_head[c].local_cpl
          && !(rd_pop_discard && (c == CLASS_NP)) && (stamps[c].size() != 0)) begin
        if ((stamps[c][0] > posted_popped)
            && !(RO_EN && (c == CLASS_CPL) && rd_head[c].ro)
            && !(IDO_EN && rd_head[c].ido && ido_passed[c])) begin
          order_violation = 1'b1;
        end
      end
    end
    for (int c = 0; c < NumClasses; c++) begin
      release_over[c] = rd_release && (rd_release_class == ClassW'(c))
          && (hdr_used[c] < int'(rd_release_hdrs));
    end
  end

  // a flush keeps the popped entries that are still to be released, a full flush drops them
  always_ff @(posedge clk) begin
    for (int c = 0; c < NumClasses; c++) begin
      if (!rst_n || reload || flush_all) begin
        out_used[c] <= 0;
      end else begin
        out_used[c] <= out_used[c] + int'(rd_pop[c])
            - ((rd_release && (rd_release_class == ClassW'(c))) ? int'(rd_release_hdrs) : 0);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      posted_committed <= 0;
      posted_popped <= 0;
      posted_hashes.delete();
      for (int c = 0; c < NumClasses; c++) begin
        stamps[c].delete();
        hdr_used[c] <= (!rst_n || reload || flush_all) ? 0 : out_used[c] + int'(rd_pop[c])
            - ((rd_release && (rd_release_class == ClassW'(c))) ? int'(rd_release_hdrs) : 0);
      end
      for (int k = 0; k < NumHashes; k++) begin
        ido_pending[k] <= 0;
      end
    end else begin
      if (wr_hdr_valid) begin
        stamps[wr_hdr.tlp_class].push_back(posted_committed);
        if (wr_hdr.tlp_class == CLASS_P) begin
          posted_committed <= posted_committed + 1;
          posted_hashes.push_back(wr_hdr.ido_hash);
        end
      end

      // a TLP nullified before its pop leaves as if never committed
      if (wr_discarded) begin
        if (stamps[open_class_q].size() != 0) begin
          void'(stamps[open_class_q].pop_back());
        end
        if (open_class_q == CLASS_P) begin
          posted_committed <= posted_committed - 1;
          if (posted_hashes.size() != 0) begin
            void'(posted_hashes.pop_back());
          end
        end
      end
      for (int c = 0; c < NumClasses; c++) begin
        if (rd_pop[c] && (stamps[c].size() != 0)) begin
          void'(stamps[c].pop_front());
        end
        hdr_used[c] <= hdr_used[c] + int'(wr_hdr_valid && (wr_hdr.tlp_class == ClassW'(c)))
            - ((rd_release && (rd_release_class == ClassW'(c))) ? int'(rd_release_hdrs) : 0)
            - int'(wr_discarded && (open_class_q == ClassW'(c)));
      end
      if (rd_pop[CLASS_P]) begin
        posted_popped <= posted_popped + 1;
        if (posted_hashes.size() != 0) begin
          void'(posted_hashes.pop_front());
        end
      end
      for (int k = 0; k < NumHashes; k++) begin
        ido_pending[k] <= ido_pending[k] + int'(posted_commit && (wr_hdr.ido_hash == IdoHashW'(k)))
            - int'(rd_pop[CLASS_P] && (rd_head[CLASS_P].ido_hash == IdoHashW'(k)))
            - int'(wr_discarded && (open_class_q == CLASS_P) && (open_hash_q == IdoHashW'(k)));
      end
    end
  end

  // the TLP being written, one at a time
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      open_q <= 1'b0;
    end else if (wr_hdr_valid && wr_hdr_open) begin
      open_q <= 1'b1;
    end else if (wr_close || wr_nullify) begin
      open_q <= 1'b0;
    end
  end

  a_open_commit_alone :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || clear)
      wr_hdr_valid |-> !open_q);
  a_open_end :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || clear)
      (wr_close || wr_nullify) |-> open_q && !(wr_close && wr_nullify));
  a_open_data_class :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || clear)
      wr_data_valid && open_q |-> (wr_data_class == open_class_q));
  a_discard_on_nullify :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) wr_discarded |-> wr_nullify);
  a_open_state :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      !(rd_open_writing && rd_open_nullified));
  a_one_incomplete_head :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) $onehot0(~rd_head_complete));
  a_incomplete_is_open :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      (~rd_head_complete != '0) |-> open_q);

  // pops
  a_pop_onehot :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) $onehot0(rd_pop));
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) (rd_pop & ~rd_head_valid) == '0);
  a_eligible_valid :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) (rd_head_eligible & ~rd_head_valid) == '0);
  a_discard_np :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      rd_pop_discard |-> rd_pop[CLASS_NP]);
  a_pop_order :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) !order_violation);
  a_next_valid :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) (rd_next_valid & ~rd_head_valid) == '0);
  a_next_eligible_valid :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) (rd_next_eligible & ~rd_next_valid) == '0);

  // A registered pop was decided on the state of the cycle before. That ring was not popped
  // then, and its head has not closed or been nullified since.
  if (POP_REGISTERED) begin : g_registered_pop
    a_pop_not_twice :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) (rd_pop & $past(
        rd_pop
    )) == '0);
    a_pop_head_settled :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || $past(
        clear
    )) (rd_pop != '0) |-> ((rd_pop & rd_head_complete) == (rd_pop & $past(
        rd_head_complete
    ))));
    a_pop_after_clear :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) $past(
        clear
    ) |-> (rd_pop == '0));
    a_open_pop_writing :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
        ((rd_pop & ~rd_head_complete) != '0) |-> rd_open_writing && !rd_open_nullified);
  end
  a_next_moves_up :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      (rd_next_valid[0] && rd_pop[0] && !clear
       && !(wr_discarded && (open_class_q == ClassW'(0)))) |=> rd_head_valid[0] && (rd_head[0] == $past(
      rd_next[0]
  )));
  a_next_moves_up_np :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      (rd_next_valid[1] && rd_pop[1] && !clear
       && !(wr_discarded && (open_class_q == ClassW'(1)))) |=> rd_head_valid[1] && (rd_head[1] == $past(
      rd_next[1]
  )));
  a_next_moves_up_cpl :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      (rd_next_valid[2] && rd_pop[2] && !clear
       && !(wr_discarded && (open_class_q == ClassW'(2)))) |=> rd_head_valid[2] && (rd_head[2] == $past(
      rd_next[2]
  )));
  a_head_stable :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      (rd_head_valid[0] && !rd_pop[0] && !clear) |=> $stable(
      rd_head[0]
  ));
  a_head_stable_np :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      (rd_head_valid[1] && !rd_pop[1] && !clear) |=> $stable(
      rd_head[1]
  ));
  a_head_stable_cpl :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      (rd_head_valid[2] && !rd_pop[2] && !clear) |=> $stable(
      rd_head[2]
  ));

  // writes within free space
  a_write_count :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      wr_data_valid |-> (wr_data_count >= 3'd1) && (wr_data_count <= 3'd4));
  a_write_space :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      wr_data_valid && !open_q |-> free_data[wr_data_class] >= (RingSlotW + 1)'(wr_data_count));
  a_commit_space :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      wr_hdr_valid |-> free_hdr[wr_hdr.tlp_class] != '0);
  a_class_known :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      (wr_data_valid |-> wr_data_class != 2'd3) and (wr_hdr_valid |-> wr_hdr.tlp_class != 2'd3));
  a_release_used :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) release_over == '0);

  // reads
  a_read_count :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      rd_data_req |-> (rd_data_count >= 3'd1) && (rd_data_count <= 3'd4));
  a_read_latency :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) rd_data_req |-> ##2 rd_data_valid);
  a_release_report :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      rd_release |=> rel_valid && (rel_class == $past(
      rd_release_class
  )) && (rel_slots == $past(
      rd_release_slots
  )) && (rel_hdrs == $past(
      rd_release_hdrs
  )));
  a_release_only :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) rel_valid |-> $past(
      rd_release
  ));

  // head slots shown a cycle ahead, for the outcome of the pop
  for (genvar c = 0; c < NumClasses; c++) begin : g_coming
    a_coming_slots :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
        1'b1 |=> !rd_head_valid[c] || (rd_head[c].data_slots == $past(
        rd_pop[c] ? rd_pop_slots[c] : rd_hold_slots[c]
    )));
  end

endmodule

bind lbn_tlp_store_core lbn_tlp_store_chk #(
    .HDR_DEPTH     (HDR_DEPTH),
    .DATA_SLOTS    (DATA_SLOTS),
    .RO_EN         (RO_EN),
    .IDO_EN        (IDO_EN),
    .POP_REGISTERED(POP_REGISTERED)
) u_chk (.*);
