module lbn_egress
  import lbn_pkg::*;
#(
    // kept for the instance, the egress does not depend on it
    /* verilator lint_off UNUSEDPARAM */
    parameter int HOST_ID = 0,
    /* verilator lint_on UNUSEDPARAM */
    parameter bit RO_EN   = RoEnDefault,
    parameter bit IDO_EN  = IdoEnDefault
) (
    input logic       clk,
    input logic       rst_n,
    input logic       link_reset,
    input ring_cfg_t  cfg_ring,
    /* verilator lint_off UNUSEDSIGNAL */
    input host_ctrl_t hs_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */

    // deframer writes
    input  logic                    dfr_eg_data_valid,
    input  logic       [ClassW-1:0] dfr_eg_data_class,
    input  logic       [       2:0] dfr_eg_data_count,
    input  logic       [ BeatW-1:0] dfr_eg_data,
    input  logic                    dfr_eg_hdr_valid,
    input  hdr_entry_t              dfr_eg_hdr,
    input  logic                    dfr_eg_abort,
    output logic                    eg_dfr_ready,

    // local completions
    input  logic                   ing_eg_ur_valid,
    output logic                   eg_ing_ur_ready,
    input  tlp_hdr_t               ing_eg_ur_hdr,
    input  logic                   trk_eg_ca_valid,
    output logic                   eg_trk_ca_ready,
    input  tlp_hdr_t               trk_eg_ca_hdr,
    input  logic     [TrkIdxW-1:0] trk_eg_ca_idx,
    input  logic                   trk_eg_ca_follows,

    // host port
    output logic                                         host_egr_hdr_valid,
    input  logic                                         host_egr_hdr_ready,
    output tlp_hdr_t                                     host_egr_hdr,
    output logic                                         host_egr_data_valid,
    input  logic                                         host_egr_data_ready,
    output logic     [ PortDataW-1:0]                    host_egr_data,
    output logic                                         host_egr_data_last,
    output logic                                         host_egr_data_discontinue,
    input  logic     [NumClasses-1:0]                    host_egr_cred_hdr_inc,
    input  logic     [NumClasses-1:0][ PortCredIncW-1:0] host_egr_cred_data_inc,
    input  logic     [NumClasses-1:0][ PortCredHdrW-1:0] host_egr_cred_hdr_init,
    input  logic     [NumClasses-1:0][PortCredDataW-1:0] host_egr_cred_data_init,
    input  logic                                         host_link_up,
    input  logic                                         host_hot_reset,

    // link credits and status
    output logic                  eg_cm_rel_valid,
    output logic [    ClassW-1:0] eg_cm_rel_class,
    output logic [DataSlotsW-1:0] eg_cm_rel_slots,
    output logic [  RingHdrW-1:0] eg_cm_cpl_free_hdr,
    output logic [   RingSlotW:0] eg_cm_cpl_free_data,
    output logic                  eg_hs_empty
);

  localparam int HdrCredW = PortCredHdrW + 1;
  localparam int DataCredW = PortCredDataW + 1;
  localparam int BeatFifoDepth = 4;
  localparam int BeatFifoCountW = $clog2(BeatFifoDepth + 1);
  localparam int CumW = RingSlotW + 3;

  typedef struct packed {
    logic [BeatW-1:0] data;
    logic             two_beats;
    logic             last;
    logic             discontinue;
  } read_beat_t;

  localparam int CplKeyW = 26;

  // requester and tag of a completion, the local one for a request and its link one share both
  function automatic logic [CplKeyW-1:0] cpl_key(input logic [95:0] hdr);
    /* verilator lint_off UNUSEDSIGNAL */
    tlp_dw0_t dw0;
    tlp_cpl_dw2_t dw2;
    logic [31:0] dw1;
    /* verilator lint_on UNUSEDSIGNAL */
    {dw2, dw1, dw0} = hdr;
    return {dw2.requester_id, dw0.tag9, dw0.tag8, dw2.tag};
  endfunction

  logic store_hdr_valid;
  hdr_entry_t store_hdr;
  logic [NumClasses-1:0][RingHdrW-1:0] st_free_hdr;
  logic [NumClasses-1:0][RingSlotW:0] st_free_data;

  // local completions never enter the store
  assign store_hdr_valid = dfr_eg_hdr_valid;
  assign store_hdr = dfr_eg_hdr;

  // A reinit empties the store, so the slots that a link TLP still missed at the reinit are not
  // written. They are cut from the front of the later writes of its class, which can also carry
  // the first data of the next TLP of the ring, and that data then starts the new ring. An abort
  // ends the TLP and the count. It still goes to the store, where no slot of the class is
  // missing, because it may also end a TLP of another class.
  logic [NumClasses-1:0][DataSlotsW-1:0] void_slots_q;
  logic [NumClasses-1:0][DataSlotsW-1:0] void_left;
  logic [NumClasses-1:0][DataSlotsW-1:0] void_reinit;
  logic [NumClasses-1:0][CumW-1:0] backlog;
  logic [NumClasses-1:0] short_left;
  logic [2:0] void_skip;
  logic [2:0] store_data_count;
  logic [BeatW-1:0] store_data;
  logic store_data_valid;
  logic [NumClasses-1:0] data_class_hot;
  logic [NumClasses-1:0] class_write;
  logic [NumClasses-1:0][2:0] class_skip;
  logic [NumClasses-1:0][2:0] class_count;

  // formed per class and selected by the class one-hot, so the class flop reaches the store
  // counters through a select only
  always_comb begin
    void_skip = '0;
    store_data_count = '0;
    for (int c = 0; c < NumClasses; c++) begin
      data_class_hot[c] = dfr_eg_data_valid && (dfr_eg_data_class == ClassW'(c));
      class_write[c] = data_class_hot[c] && (void_slots_q[c] < DataSlotsW'(dfr_eg_data_count));
      class_skip[c] = (void_slots_q[c] < DataSlotsW'(dfr_eg_data_count)) ?
          3'(void_slots_q[c]) : dfr_eg_data_count;
      class_count[c] = dfr_eg_data_count - class_skip[c];
      if (data_class_hot[c]) begin
        void_skip = void_skip | class_skip[c];
        store_data_count = store_data_count | class_count[c];
      end
    end
    case (void_skip)
      3'd0: store_data = dfr_eg_data;
      3'd1: store_data = dfr_eg_data >> SlotW;
      3'd2: store_data = dfr_eg_data >> (2 * SlotW);
      default: store_data = dfr_eg_data >> (3 * SlotW);
    endcase
    for (int c = 0; c < NumClasses; c++) begin
      void_left[c] = void_slots_q[c];
      if (dfr_eg_abort) begin
        void_left[c] = '0;
      end else if (data_class_hot[c]) begin
        void_left[c] = void_slots_q[c] - DataSlotsW'(class_skip[c]);
      end
    end
  end

  // the skip cancels out of the count left plus the slots still missing
  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      logic [2:0] raw_count;
      raw_count = (dfr_eg_data_valid && (dfr_eg_data_class == ClassW'(c))) ? dfr_eg_data_count : '0;
      void_reinit[c] = void_left[c];
      if (!dfr_eg_abort && short_left[c]) begin
        void_reinit[c] = DataSlotsW'(CumW'(void_slots_q[c]) + backlog[c] - CumW'(raw_count));
      end
    end
  end

  assign store_data_valid = |class_write;

  // the missing slots of an earlier reinit are kept, because the store forgets their tlp
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      void_slots_q <= '0;
    end else if (hs_ctrl.reinit) begin
      void_slots_q <= void_reinit;
    end else begin
      void_slots_q <= void_left;
    end
  end

  // space is promised by link credits, so ready only feeds assertions
  assign eg_dfr_ready = (!dfr_eg_data_valid
      || (st_free_data[dfr_eg_data_class] >= (RingSlotW + 1)'(dfr_eg_data_count)))
      && (!dfr_eg_hdr_valid || (st_free_hdr[dfr_eg_hdr.tlp_class] != '0));

  // store
  logic [NumClasses-1:0] head_valid;
  logic [NumClasses-1:0] head_eligible;
  hdr_entry_t [NumClasses-1:0] head;
  logic [NumClasses-1:0] pop;
  logic [NumClasses-1:0][DataSlotsW-1:0] hold_slots;
  logic [NumClasses-1:0][DataSlotsW-1:0] pop_slots;
  logic rd_req;
  logic [ClassW-1:0] rd_class_q;
  logic [RingSlotW-1:0] rd_ptr_q;
  logic [2:0] rd_count;
  logic rd_valid;
  logic [BeatW-1:0] rd_data;
  logic release_valid;
  logic [ClassW-1:0] release_class;
  logic [DataSlotsW-1:0] release_slots;
  logic st_rel_valid;
  logic [ClassW-1:0] st_rel_class;
  logic [DataSlotsW-1:0] st_rel_slots;
  logic st_empty;

  lbn_tlp_store #(
      .HDR_DEPTH (EgrHdrDepth),
      .DATA_SLOTS(EgrDataSlots),
      .RO_EN     (RO_EN),
      .IDO_EN    (IDO_EN)
  ) u_store (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_ring        (cfg_ring),
      .cfg_apply       (hs_ctrl.reinit),
      .flush           (1'b0),
      .wr_data_valid   (store_data_valid),
      .wr_data_class   (dfr_eg_data_class),
      .wr_data_count   (store_data_count),
      .wr_data         (store_data),
      .wr_hdr_valid    (store_hdr_valid),
      .wr_hdr          (store_hdr),
      .wr_abort        (dfr_eg_abort),
      .free_hdr        (st_free_hdr),
      .free_data       (st_free_data),
      .rd_head_valid   (head_valid),
      .rd_head_eligible(head_eligible),
      .rd_head         (head),
      .rd_pop          (pop),
      .rd_hold_slots   (hold_slots),
      .rd_pop_slots    (pop_slots),
      .rd_data_req     (rd_req),
      .rd_data_class   (rd_class_q),
      .rd_data_ptr     (rd_ptr_q),
      .rd_data_count   (rd_count),
      .rd_data_valid   (rd_valid),
      .rd_data         (rd_data),
      .rd_release      (release_valid),
      .rd_release_class(release_class),
      .rd_release_slots(release_slots),
      .rel_valid       (st_rel_valid),
      .rel_class       (st_rel_class),
      .rel_slots       (st_rel_slots),
      .empty           (st_empty)
  );

  // data arrival per class, for cut-through
  logic [NumClasses-1:0] head_first;
  logic [NumClasses-1:0] head_done;
  logic [NumClasses-1:0] head_dead;
  logic [NumClasses-1:0][CumW-1:0] head_start;
  logic [NumClasses-1:0][CumW-1:0] written;
  logic [NumClasses-1:0][CumW-1:0] written_next;
  logic [NumClasses-1:0] dying;
  logic [NumClasses-1:0][DataSlotsW-1:0] head_slots;
  // read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumClasses-1:0] head_dead_read;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      head_slots[c] = head[c].data_slots;
    end
  end

  lbn_egress_track #(
      .HDR_DEPTH(EgrHdrDepth),
      .CUM_W    (CumW)
  ) u_track (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_hdr_size  (cfg_ring.hdr_size),
      .cfg_apply     (hs_ctrl.reinit),
      .wr_data_valid (store_data_valid),
      .wr_data_class (dfr_eg_data_class),
      .wr_data_count (store_data_count),
      .wr_hdr_valid  (store_hdr_valid),
      .wr_hdr_class  (store_hdr.tlp_class),
      .wr_hdr_slots  (store_hdr.data_slots),
      .wr_abort      (dfr_eg_abort),
      .pop           (pop),
      .head_slots    (head_slots),
      .hold_slots    (hold_slots),
      .pop_slots     (pop_slots),
      .head_first    (head_first),
      .head_done     (head_done),
      .head_dead     (head_dead),
      .head_start    (head_start),
      .written       (written),
      .written_next  (written_next),
      .dying         (dying),
      .backlog       (backlog),
      .short_left    (short_left),
      .head_dead_read(head_dead_read)
  );

  // local completions, beside the store
  localparam int LocalCountW = RingHdrW + 2;

  logic direct_valid;
  tlp_hdr_t direct_hdr;
  logic direct_pop;
  logic released_valid;
  tlp_hdr_t released_hdr;
  logic released_pop;
  logic [LocalCountW-1:0] local_count;
  logic local_empty;

  lbn_egress_local u_local (
      .clk           (clk),
      .rst_n         (rst_n),
      .reinit        (hs_ctrl.reinit),
      .ur_valid      (ing_eg_ur_valid),
      .ur_ready      (eg_ing_ur_ready),
      .ur_hdr        (ing_eg_ur_hdr),
      .ca_valid      (trk_eg_ca_valid),
      .ca_ready      (eg_trk_ca_ready),
      .ca_hdr        (trk_eg_ca_hdr),
      .ca_idx        (trk_eg_ca_idx),
      .ca_follows    (trk_eg_ca_follows),
      .far_hdr_write (dfr_eg_hdr_valid),
      .cpl_write     (dfr_eg_hdr_valid && (dfr_eg_hdr.tlp_class == CLASS_CPL)),
      .cpl_write_idx (dfr_eg_hdr.trk_idx),
      .cpl_write_live(dfr_eg_hdr.trk_live),
      .cpl_pop       (pop[CLASS_CPL]),
      .direct_valid  (direct_valid),
      .direct_hdr    (direct_hdr),
      .direct_pop    (direct_pop),
      .released_valid(released_valid),
      .released_hdr  (released_hdr),
      .released_pop  (released_pop),
      .count         (local_count),
      .empty         (local_empty)
  );

  // held local completions count as Cpl ring entries in use
  logic [LocalCountW:0] cpl_free_left;

  assign cpl_free_left = (LocalCountW + 1)'(st_free_hdr[CLASS_CPL])
      - (LocalCountW + 1)'(local_count);
  assign eg_cm_cpl_free_hdr = cpl_free_left[LocalCountW] ? '0 : RingHdrW'(cpl_free_left);
  assign eg_cm_cpl_free_data = st_free_data[CLASS_CPL];

  // controller credits, an initial value of zero means infinite
  logic link_up_q;
  logic [NumClasses-1:0] hdr_infinite_q;
  logic [NumClasses-1:0] data_infinite_q;
  logic [NumClasses-1:0][HdrCredW-1:0] hdr_credit_q;
  logic [NumClasses-1:0][DataCredW-1:0] data_credit_q;
  logic [NumClasses-1:0] credit_ok;
  logic [ClassW-1:0] pick_class;
  logic pick_local;
  logic pick;
  logic send;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_up_q <= 1'b0;
    end else begin
      link_up_q <= host_link_up;
    end
  end

  for (genvar c = 0; c < NumClasses; c++) begin : g_credit
    logic used;
    logic used_data;
    assign used = send && (pick_class == ClassW'(c));
    assign used_data = used && !pick_local;
    assign credit_ok[c] = (hdr_infinite_q[c] || (hdr_credit_q[c] != '0))
        && (data_infinite_q[c] || (data_credit_q[c] >= DataCredW'(head[c].data_slots)));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hdr_infinite_q[c] <= 1'b0;
        data_infinite_q[c] <= 1'b0;
        hdr_credit_q[c] <= '0;
        data_credit_q[c] <= '0;
      end else if (!host_link_up) begin
        hdr_infinite_q[c] <= 1'b0;
        data_infinite_q[c] <= 1'b0;
        hdr_credit_q[c] <= '0;
        data_credit_q[c] <= '0;
      end else if (!link_up_q) begin
        hdr_infinite_q[c] <= (host_egr_cred_hdr_init[c] == '0);
        data_infinite_q[c] <= (host_egr_cred_data_init[c] == '0);
        hdr_credit_q[c] <= HdrCredW'(host_egr_cred_hdr_init[c]);
        data_credit_q[c] <= DataCredW'(host_egr_cred_data_init[c]);
      end else begin
        hdr_credit_q[c] <= hdr_credit_q[c] + HdrCredW'(host_egr_cred_hdr_inc[c])
            - HdrCredW'(used && !hdr_infinite_q[c]);
        data_credit_q[c] <= data_credit_q[c] + DataCredW'(host_egr_cred_data_inc[c])
            - ((used_data && !data_infinite_q[c]) ? DataCredW'(head[c].data_slots) : '0);
      end
    end
  end

  // flush drains the store without the port and still returns link credits
  logic flushing_q;
  logic flushing;

  assign flushing = hs_ctrl.egr_flush || flushing_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flushing_q <= 1'b0;
    end else begin
      flushing_q <= hs_ctrl.egr_flush || (flushing_q && !(st_empty && local_empty));
    end
  end

  // after a link reset the old link's posted and non-posted TLPs are dropped, its completions
  // still answer requests that the tracker has already matched, so they go to the port
  localparam int SettleCycles = 5;
  localparam int SettleW = $clog2(SettleCycles + 1);

  logic stale_q;
  logic [SettleW-1:0] settle_q;
  logic [NumClasses-1:0] drop_class;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_q  <= 1'b0;
      settle_q <= '0;
    end else if (link_reset) begin
      stale_q  <= 1'b1;
      settle_q <= SettleW'(SettleCycles);
    end else begin
      if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end
      if ((settle_q == '0) && eg_hs_empty) begin
        stale_q <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      drop_class[c] = flushing || (stale_q && (ClassW'(c) != CLASS_CPL));
    end
  end

  // A port that goes down abandons the TLP in progress. Its reads still run, so that it is
  // released as usual, and its beats are popped and dropped until none is left.
  logic port_down_q;
  logic abandon_q;
  logic abandon;
  logic [1:0] reads_inflight_q;
  logic beat_head_valid;

  assign abandon = port_down_q || abandon_q;

  // pick, round robin over the three rings and the local heads
  localparam int NumSources = NumClasses + 1;
  localparam int SourceW = $clog2(NumSources);
  localparam logic [SourceW-1:0] SourceLocal = SourceW'(NumClasses);

  logic hdr_valid_q;
  tlp_hdr_t hdr_q;
  logic [DataSlotsW-1:0] reads_left_q;
  logic [DataSlotsW-1:0] tlp_slots_q;
  logic [NumSources-1:0] candidate;
  logic [SourceW-1:0] rr_q;
  logic [SourceW-1:0] pick_source;
  logic hdr_free;
  logic reader_busy;
  logic reader_ending;
  logic reader_may_end_q;
  logic local_pass;
  logic local_credit_ok;
  logic direct_candidate;
  logic released_candidate;
  logic released_turn_q;
  logic local_released;
  logic direct_own_read;
  logic released_own_read;
  logic [CplKeyW-1:0] rd_key_q;

  // A local completion has no data, so it may go while an earlier TLP still waits for data. It
  // never passes a completion with its own requester and tag, because the abort that cuts that
  // completion can reach the store after the Completer Abort, which must follow the cut.
  assign hdr_free = !hdr_valid_q || host_egr_hdr_ready;
  assign reader_busy = (reads_left_q != '0);

  // The pick takes the ordering rule from flops. A head is eligible when the store holds no
  // posted TLP, or when the same head was eligible in the cycle before, because a posted TLP
  // that arrives behind it cannot make it wait. Other heads go a cycle later than the store
  // rule allows.
  localparam int PostedW = RingHdrW + 1;

  logic [PostedW-1:0] posted_held_q;
  logic [PostedW-1:0] posted_plus;
  logic posted_none_q;
  logic [NumClasses-1:0] ordered_q;
  logic [NumClasses-1:0] pick_eligible;

  assign posted_plus = posted_held_q
      + PostedW'(store_hdr_valid && (store_hdr.tlp_class == CLASS_P));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      posted_held_q <= '0;
      posted_none_q <= 1'b1;
      ordered_q <= '0;
    end else if (hs_ctrl.reinit) begin
      posted_held_q <= '0;
      posted_none_q <= 1'b1;
      ordered_q <= '0;
    end else begin
      posted_held_q <= posted_plus - PostedW'(pop[CLASS_P]);
      posted_none_q <= pop[CLASS_P] ? (posted_plus == PostedW'(1)) : (posted_plus == '0);
      ordered_q <= head_eligible & ~pop;
    end
  end

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      pick_eligible[c] = head_valid[c]
          && ((ClassW'(c) == CLASS_P) || ordered_q[c] || posted_none_q);
    end
  end

  // A local head never crossed the link, so no posted TLP holds it, and it needs one Cpl header
  // credit only. Each queue head waits for the reader on its own.
  assign local_credit_ok = hdr_infinite_q[CLASS_CPL] || (hdr_credit_q[CLASS_CPL] != '0);
  assign direct_own_read = (rd_class_q == CLASS_CPL) && (cpl_key(direct_hdr[95:0]) == rd_key_q);
  assign released_own_read = (rd_class_q == CLASS_CPL) && (cpl_key(released_hdr[95:0]) == rd_key_q);
  assign direct_candidate = direct_valid && (flushing || local_credit_ok)
      && (!reader_busy || (local_pass && !direct_own_read));
  assign released_candidate = released_valid && (flushing || local_credit_ok)
      && (!reader_busy || (local_pass && !released_own_read));
  assign local_released = released_candidate && (released_turn_q || !direct_candidate);

  // hdr_free gates the pick last. Through host_egr_hdr_ready it carries the host status of the
  // port, which arrives late, and the pop fans out to every class queue.
  logic pick_ready;
  logic send_ready;

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      candidate[c] = pick_eligible[c] && !reader_busy
          && (head_dead[c] || (drop_class[c] ? head_done[c] : (credit_ok[c] && head_first[c])));
    end
    candidate[SourceLocal] = direct_candidate || released_candidate;
    pick_ready = 1'b0;
    pick_source = '0;
    for (int k = NumSources - 1; k >= 0; k--) begin
      logic [SourceW-1:0] c;
      c = SourceW'((32'(rr_q) + k) % NumSources);
      if (candidate[c]) begin
        pick_ready  = 1'b1;
        pick_source = c;
      end
    end
    pick_local = (pick_source == SourceLocal);
    pick_class = pick_local ? CLASS_CPL : ClassW'(pick_source);
    pick_ready = pick_ready && !abandon && !hs_ctrl.reinit;
    send_ready = pick_ready && (pick_local ? !flushing
        : (!drop_class[pick_class] && !head_dead[pick_class]));
    pick = pick_ready && hdr_free;
    send = send_ready && hdr_free;
    pop = '0;
    pop[pick_class] = pick && !pick_local;
    direct_pop = pick && pick_local && !local_released;
    released_pop = pick && pick_local && local_released;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_q <= '0;
      released_turn_q <= 1'b0;
    end else if (pick) begin
      rr_q <= (pick_source == SourceW'(NumSources - 1)) ? '0 : pick_source + 1'b1;
      if (pick_local) begin
        released_turn_q <= !local_released;
      end
    end
  end

  // header channel
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_valid_q <= 1'b0;
    end else if (abandon) begin
      hdr_valid_q <= 1'b0;
    end else if (send) begin
      hdr_valid_q <= 1'b1;
    end else if (host_egr_hdr_ready) begin
      hdr_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (send) begin
      if (!pick_local) begin
        hdr_q <= head[pick_class].hdr;
      end else if (local_released) begin
        hdr_q <= released_hdr;
      end else begin
        hdr_q <= direct_hdr;
      end
    end
  end

  assign host_egr_hdr_valid = hdr_valid_q && !abandon;
  assign host_egr_hdr = hdr_q;

  // data reads, four slots at a time while the beat fifo has room
  logic [BeatFifoCountW-1:0] beat_count;
  logic beat_room;
  logic last_read;
  logic release_now;
  logic [1:0] release_pipe_q;
  logic [1:0][ClassW-1:0] release_class_q;
  logic [1:0][DataSlotsW-1:0] release_slots_q;
  logic [1:0] read_last_q;
  logic [1:0] read_two_q;
  logic start_reads;
  logic [CumW-1:0] next_pos_q;
  logic [CumW-1:0] end_pos_q;
  logic [CumW-1:0] avail;
  logic [2:0] want;
  logic cur_dead_q;
  logic cur_short;
  logic [NumClasses-1:0] dies_at_pick;
  logic disc_now;

  // reads follow the data as it arrives, in even slot counts so port beats stay whole
  assign start_reads = send && !pick_local && (head[pick_class].data_slots != '0);
  assign beat_room = (32'(beat_count) + 32'(reads_inflight_q)) < BeatFifoDepth;
  assign avail = written[rd_class_q] - next_pos_q;
  assign want = (reads_left_q > DataSlotsW'(BeatSlots)) ? 3'(BeatSlots) : 3'(reads_left_q);

  always_comb begin
    if ($signed(avail) >= $signed(CumW'(want))) begin
      rd_count = want;
    end else if ($signed(avail) >= $signed(CumW'(PortSlots))) begin
      rd_count = 3'(PortSlots);
    end else begin
      rd_count = '0;
    end
  end

  assign rd_req = reader_busy && beat_room && (rd_count != '0) && !cur_dead_q;
  assign last_read = rd_req && (DataSlotsW'(rd_count) == reads_left_q);

  // a tlp cut short after its header went out ends with a discontinue beat behind its data
  assign disc_now = reader_busy && cur_dead_q && (reads_inflight_q == '0) && beat_room;
  assign reader_ending = last_read || disc_now;

  // A local completion is not picked beside the reader in a cycle in which the reader may end.
  // The pick reads this from a flop, set a cycle ahead when the next cycle leaves at most one
  // read and all its slots are written. A reinit blocks for a cycle, and a discontinue owed
  // blocks through cur_dead_q itself.
  logic [DataSlotsW-1:0] reads_after;
  logic [NumClasses-1:0] ends_at_start;
  logic may_end_next;

  assign local_pass = !reader_may_end_q && !cur_dead_q;

  assign reads_after = disc_now ? '0 : (rd_req ? reads_left_q - DataSlotsW'(rd_count) :
                                                 reads_left_q);

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      ends_at_start[c] = (head[c].data_slots <= DataSlotsW'(BeatSlots)) &&
          ($signed(head_start[c] + CumW'(head[c].data_slots) - written_next[c]) <= 0);
    end
    if (start_reads) begin
      may_end_next = ends_at_start[pick_class];
    end else begin
      may_end_next = (reads_after != '0) && (reads_after <= DataSlotsW'(BeatSlots)) &&
          ($signed(end_pos_q - written_next[rd_class_q]) <= 0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reader_may_end_q <= 1'b0;
    end else begin
      reader_may_end_q <= may_end_next || hs_ctrl.reinit;
    end
  end

  assign cur_short = $signed(end_pos_q - written[rd_class_q]) > 0;

  // formed per class, so the late pick only selects
  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      dies_at_pick[c] = dying[c] &&
          ($signed(head_start[c] + CumW'(head[c].data_slots) - written[c]) > 0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_left_q <= '0;
      reads_inflight_q <= '0;
      cur_dead_q <= 1'b0;
    end else begin
      if (start_reads) begin
        reads_left_q <= head[pick_class].data_slots;
      end else if (disc_now) begin
        reads_left_q <= '0;
      end else if (rd_req) begin
        reads_left_q <= reads_left_q - DataSlotsW'(rd_count);
      end
      reads_inflight_q <= reads_inflight_q + 2'(rd_req) - 2'(rd_valid);
      if (start_reads) begin
        cur_dead_q <= dies_at_pick[pick_class];
      end else if (hs_ctrl.reinit && reader_busy && !reader_ending) begin
        cur_dead_q <= 1'b1;
      end else if (!reader_busy || disc_now) begin
        cur_dead_q <= 1'b0;
      end else if (dying[rd_class_q] && cur_short) begin
        cur_dead_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_reads) begin
      rd_class_q <= pick_class;
      rd_ptr_q <= head[pick_class].data_ptr;
      tlp_slots_q <= head[pick_class].data_slots;
      rd_key_q <= cpl_key(head[pick_class].hdr[95:0]);
      next_pos_q <= head_start[pick_class];
      end_pos_q <= head_start[pick_class] + CumW'(head[pick_class].data_slots);
    end else if (rd_req) begin
      rd_ptr_q   <= rd_ptr_q + RingSlotW'(rd_count);
      next_pos_q <= next_pos_q + CumW'(rd_count);
    end
    read_last_q <= {read_last_q[0], last_read};
    read_two_q  <= {read_two_q[0], rd_count > 3'd2};
  end

  // release two cycles after the last read, or after the pop of a tlp without data
  logic pick_release;
  logic release_void_q;
  assign pick_release = pick && !pick_local && (drop_class[pick_class] || head_dead[pick_class]
      || (head[pick_class].data_slots == '0));
  assign release_now = pick_release || (reader_ending && !release_void_q);

  // A reinit empties the store, so nothing popped before it may be released after it. The
  // TLP still being read at the reinit ends without a release.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_void_q <= 1'b0;
    end else if (hs_ctrl.reinit) begin
      release_void_q <= reader_busy && !reader_ending;
    end else if (reader_ending) begin
      release_void_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_pipe_q <= '0;
    end else if (hs_ctrl.reinit) begin
      release_pipe_q <= '0;
    end else begin
      release_pipe_q <= {release_pipe_q[0], release_now};
    end
  end

  always_ff @(posedge clk) begin
    if (pick_release) begin
      release_class_q[0] <= pick_class;
      release_slots_q[0] <= head[pick_class].data_slots;
    end else if (reader_ending) begin
      release_class_q[0] <= rd_class_q;
      release_slots_q[0] <= tlp_slots_q;
    end
    release_class_q[1] <= release_class_q[0];
    release_slots_q[1] <= release_slots_q[0];
  end

  assign release_valid   = release_pipe_q[1] && !hs_ctrl.reinit;
  assign release_class   = release_class_q[1];
  assign release_slots   = release_slots_q[1];

  // the old link's credits restarted at reset
  assign eg_cm_rel_valid = st_rel_valid && !stale_q;
  assign eg_cm_rel_class = st_rel_class;
  assign eg_cm_rel_slots = st_rel_slots;

  // data channel, one store read gives two port beats
  read_beat_t beat_wr;
  read_beat_t beat_head;
  logic beat_pop;
  // read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic beat_wr_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic second_q;

  assign beat_wr.data = disc_now ? '0 : rd_data;
  assign beat_wr.two_beats = !disc_now && read_two_q[1];
  assign beat_wr.last = disc_now || read_last_q[1];
  assign beat_wr.discontinue = disc_now;

  lbn_sync_fifo #(
      .WIDTH($bits(read_beat_t)),
      .DEPTH(BeatFifoDepth)
  ) u_beat_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(rd_valid || disc_now),
      .wr_ready(beat_wr_ready),
      .wr_data (beat_wr),
      .rd_valid(beat_head_valid),
      .rd_ready(beat_pop),
      .rd_data (beat_head),
      .count   (beat_count)
  );

  assign host_egr_data_valid = beat_head_valid && !abandon;
  assign host_egr_data = second_q ? beat_head.data[BeatW-1:PortDataW]
      : beat_head.data[PortDataW-1:0];
  assign host_egr_data_last = beat_head.last && (second_q || !beat_head.two_beats);
  assign host_egr_data_discontinue = beat_head.discontinue;
  assign beat_pop = beat_head_valid
      && (abandon || (host_egr_data_ready && (second_q || !beat_head.two_beats)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_q <= 1'b0;
    end else if (abandon) begin
      second_q <= 1'b0;
    end else if (beat_head_valid && host_egr_data_ready) begin
      second_q <= !second_q && beat_head.two_beats;
    end
  end

  // abandon until the reads of the last TLP have left the beat fifo
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_down_q <= 1'b1;
      abandon_q   <= 1'b0;
    end else begin
      port_down_q <= !host_link_up || host_hot_reset;
      abandon_q   <= abandon && ((reads_left_q != '0) || (reads_inflight_q != '0)
          || (beat_count != '0));
    end
  end

  // a local completion offered now is only counted from the next cycle
  assign eg_hs_empty = st_empty && local_empty && !dfr_eg_hdr_valid && !dfr_eg_data_valid
      && !hdr_valid_q
      && !ing_eg_ur_valid && !trk_eg_ca_valid && (reads_left_q == '0)
      && (reads_inflight_q == '0) && !beat_head_valid && (release_pipe_q == '0)
      && (settle_q == '0);

endmodule
