module lbn_arbiter
  import lbn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic link_reset,

    input logic       [NumHosts-1:0][11:0] cfg_drr_quantum,
    input logic       [        15:0]       cfg_starve_bound,
    input host_ctrl_t [NumHosts-1:0]       hs_ctrl,

    input  logic       [NumHosts-1:0][NumClasses-1:0] st_arb_head_valid,
    input  logic       [NumHosts-1:0][NumClasses-1:0] st_arb_head_eligible,
    input  logic       [NumHosts-1:0][NumClasses-1:0] st_arb_head_complete,
    input  hdr_entry_t [NumHosts-1:0][NumClasses-1:0] st_arb_head,
    input  logic       [NumHosts-1:0][NumClasses-1:0] st_arb_next_valid,
    input  logic       [NumHosts-1:0][NumClasses-1:0] st_arb_next_eligible,
    input  hdr_entry_t [NumHosts-1:0][NumClasses-1:0] st_arb_next,
    output logic       [NumHosts-1:0][NumClasses-1:0] arb_st_pop,
    input  logic       [NumHosts-1:0]                 ing_arb_close,
    input  logic       [NumHosts-1:0]                 ing_arb_nullify,

    input logic [NumHosts-1:0][NumClasses-1:0][ CredHdrW-1:0] cm_arb_hdr_avail,
    input logic [NumHosts-1:0][NumClasses-1:0][CredDataW-1:0] cm_arb_data_avail,
    input logic [NumHosts-1:0][  RingHdrW-1:0]                cm_arb_cpl_hdr_avail,
    input logic [NumHosts-1:0][   RingSlotW:0]                cm_arb_cpl_data_avail,

    output logic                  arb_cm_grant_valid,
    output logic [     HostW-1:0] arb_cm_grant_host,
    output logic [    ClassW-1:0] arb_cm_grant_class,
    output logic [DataSlotsW-1:0] arb_cm_grant_slots,
    output logic [  RingHdrW-1:0] arb_cm_resv_hdr,
    output logic [   RingSlotW:0] arb_cm_resv_slots,

    input  logic [NumHosts-1:0][TrkEntries-1:0] trk_arb_expired,
    output logic                                arb_trk_grant_valid,
    output logic [   HostW-1:0]                 arb_trk_grant_host,
    output logic [ TrkIdxW-1:0]                 arb_trk_grant_idx,
    output logic [RingHdrW-1:0]                 arb_trk_grant_hdr,
    output logic [ RingSlotW:0]                 arb_trk_grant_slots,
    output logic                                arb_trk_discard_valid,
    output logic [   HostW-1:0]                 arb_trk_discard_host,
    output logic [ TrkIdxW-1:0]                 arb_trk_discard_idx,

    output logic                           arb_pk_valid,
    input  logic                           pk_arb_ready,
    output logic       [   HostW-1:0]      arb_pk_host,
    output hdr_entry_t                     arb_pk_entry,
    output logic                           arb_pk_discard,
    output logic                           arb_pk_incomplete,
    input  logic       [NumHosts-1:0]      pk_arb_done,
    input  logic       [NumHosts-1:0][2:0] pk_arb_charge,
    output logic       [NumHosts-1:0]      arb_open,
    output logic       [NumHosts-1:0]      arb_hs_granted
);

  localparam int DeficitW = 14;
  localparam int CostW = DataSlotsW + 1;
  localparam int BlockDw = 16;
  localparam logic signed [DeficitW-1:0] DeficitFloor = -(DeficitW'(1) <<< (DeficitW - 2));

  typedef logic signed [DeficitW-1:0] deficit_t;

  localparam int CredSumW = CredDataW + 2;
  localparam int NeedHdrW = RingHdrW + 1;
  localparam int NeedSlotW = RingSlotW + 2;

  // stage 1 sees the head and the entry behind it
  localparam int Head = 0;
  localparam int Next = 1;
  localparam int NumViews = 2;

  // candidates, one cycle ahead of the decision
  hdr_entry_t [  NumHosts-1:0][NumClasses-1:0][NumViews-1:0]            view;
  logic       [  NumHosts-1:0][NumClasses-1:0][NumViews-1:0]            view_valid;
  logic       [  NumHosts-1:0][NumClasses-1:0][NumViews-1:0]            send_next;
  logic       [  NumHosts-1:0][NumClasses-1:0][NumViews-1:0][CostW-1:0] cost_next;
  logic       [  NumHosts-1:0][  NumViews-1:0]                          discard_next;
  logic       [  NumHosts-1:0][  NumViews-1:0]                          np_expired;
  logic       [  NumHosts-1:0][  NumViews-1:0][RingHdrW-1:0]            np_need_hdr;
  logic       [  NumHosts-1:0][  NumViews-1:0][ RingSlotW:0]            np_need_slots;
  logic       [  NumHosts-1:0][NumClasses-1:0][NumViews-1:0]            send_q;
  logic       [  NumHosts-1:0][NumClasses-1:0][NumViews-1:0][CostW-1:0] cost_q;
  deficit_t   [  NumHosts-1:0][NumClasses-1:0][NumViews-1:0]            refill_cost_q;
  logic       [  NumHosts-1:0][  NumViews-1:0]                          discard_q;
  logic       [  NumHosts-1:0][  NumViews-1:0][ TrkIdxW-1:0]            np_idx_q;
  logic       [  NumHosts-1:0][  NumViews-1:0][RingHdrW-1:0]            np_need_hdr_q;
  logic       [  NumHosts-1:0][  NumViews-1:0][ RingSlotW:0]            np_need_slots_q;

  // grant two cycles back, the stores show it as popped from now on
  logic       [  NumHosts-1:0][NumClasses-1:0]                          popped_q;
  // grant of the previous cycle, not yet in the credit counts
  logic       [  NumHosts-1:0][NumClasses-1:0]                          charged_q;
  logic       [DataSlotsW-1:0]                                          charged_slots_q;

  // decision inputs, the view is the head when the ring was not popped last cycle
  logic       [  NumHosts-1:0][NumClasses-1:0]                          take_next;
  logic       [  NumHosts-1:0][NumClasses-1:0]                          send_pick;
  logic       [  NumHosts-1:0][NumClasses-1:0][   CostW-1:0]            cost_pick;
  deficit_t   [  NumHosts-1:0][NumClasses-1:0]                          refill_cost_pick;
  logic       [  NumHosts-1:0]                                          discard_pick;
  logic       [  NumHosts-1:0][   TrkIdxW-1:0]                          np_idx_pick;
  logic       [  NumHosts-1:0][  RingHdrW-1:0]                          np_need_hdr_pick;
  logic       [  NumHosts-1:0][   RingSlotW:0]                          np_need_slots_pick;
  logic       [  NumHosts-1:0]                                          np_space_ok;
  logic       [  NumHosts-1:0][NumClasses-1:0]                          head_ok;
  logic       [  NumHosts-1:0][NumClasses-1:0]                          can_go;
  logic       [  NumHosts-1:0]                                          open_moving;
  logic       [  NumHosts-1:0][TrkEntries-1:0]                          expired_seen_q;
  logic       [  NumHosts-1:0]                                          expiry_rose;
  logic       [  NumHosts-1:0]                                          host_can;
  logic       [  NumHosts-1:0][NumClasses-1:0]                          go_complete;
  logic       [  NumHosts-1:0][NumClasses-1:0]                          go_incomplete;
  logic       [  NumHosts-1:0][NumClasses-1:0]                          can_pick;
  logic                                                                 any_complete;

  // TLPs granted before their last beat was stored, at most one per host
  logic       [  NumHosts-1:0]                                          open_q;
  logic       [  NumHosts-1:0][    ClassW-1:0]                          open_class_q;
  logic       [  NumHosts-1:0][           2:0]                          charge_q;
  logic                                                                 pick_complete;
  logic       [  NumHosts-1:0]                                          host_waiting;
  logic       [  NumHosts-1:0][    ClassW-1:0]                          class_pick;

  // drr and starvation state
  deficit_t   [  NumHosts-1:0]                                          deficit_q;
  deficit_t   [  NumHosts-1:0]                                          deficit_next;
  logic       [  NumHosts-1:0][          15:0]                          wait_q;
  logic       [  NumHosts-1:0][          15:0]                          wait_next;
  logic       [  NumHosts-1:0]                                          starving_next;
  logic       [  NumHosts-1:0]                                          starving_q;
  logic       [  NumHosts-1:0][    ClassW-1:0]                          class_ptr_q;
  logic       [     HostW-1:0]                                          host_ptr_q;
  logic       [  NumHosts-1:0]                                          host_active;

  // decision
  logic                                                                 out_free;
  logic                                                                 decide;
  logic                                                                 replenish;
  logic       [  NumHosts-1:0]                                          tier_starve;
  logic       [  NumHosts-1:0]                                          tier_credit;
  logic       [     HostW-1:0]                                          host_pick;
  logic       [    ClassW-1:0]                                          pick_class;
  hdr_entry_t                                                           pick_entry;
  logic                                                                 pick_discard;

  // discard, held once more ahead of the tracker
  logic                                                                 discard_valid_q;
  logic       [     HostW-1:0]                                          discard_host_q;
  logic       [   TrkIdxW-1:0]                                          discard_idx_q;

  // worst-case completions of a non-posted request, split at 64-byte boundaries
  function automatic void cpl_need(input logic with_data, input logic [4:0] tlp_type,
                                   input logic [LenW-1:0] length_field, input logic [3:0] offset,
                                   output logic [RingHdrW-1:0] count,
                                   output logic [RingSlotW:0] slots);
    logic [  LenW:0] length;
    logic [LenW+1:0] end_dw;
    logic [LenW+1:0] blocks;
    logic [     2:0] first_slots;
    logic [     2:0] last_slots;
    length = (length_field == '0) ? (LenW + 1)'(MaxPayloadDw * 8) : (LenW + 1)'(length_field);
    end_dw = (LenW + 2)'(offset) + (LenW + 2)'(length);
    blocks = (end_dw + (LenW + 2)'(BlockDw - 1)) >> 4;
    first_slots = 3'd4 - 3'(offset[3:2]);
    last_slots = 3'(((end_dw - 1'b1) & (LenW + 2)'(BlockDw - 1)) >> 2) + 3'd1;
    count = RingHdrW'(1);
    slots = '0;
    if (!with_data && ((tlp_type == TypeMem) || (tlp_type == TypeMemLk))) begin
      count = RingHdrW'(blocks);
      if (blocks == (LenW + 2)'(1)) begin
        slots = (RingSlotW + 1)'((length + (LenW + 1)'(3)) >> 2);
      end else begin
        slots = (RingSlotW + 1)'(first_slots) + (RingSlotW + 1)'(last_slots) +
            ((RingSlotW + 1)'(blocks - (LenW + 2)'(2)) << 2);
      end
    end else if ((tlp_type == TypeFetchAdd) || (tlp_type == TypeSwap)) begin
      slots = (RingSlotW + 1)'((length + (LenW + 1)'(3)) >> 2);
    end else if (tlp_type == TypeCas) begin
      slots = (RingSlotW + 1)'(((length >> 1) + (LenW + 1)'(3)) >> 2);
    end else if (!with_data) begin
      slots = (RingSlotW + 1)'(1);
    end
  endfunction

  // worst-case completions of the head and of the entry behind it
  always_comb begin
    for (int h = 0; h < NumHosts; h++) begin
      for (int c = 0; c < NumClasses; c++) begin
        view[h][c][Head] = st_arb_head[h][c];
        view[h][c][Next] = st_arb_next[h][c];
        view_valid[h][c][Head] = st_arb_head_valid[h][c];
        view_valid[h][c][Next] = st_arb_next_valid[h][c];
      end
      for (int v = 0; v < NumViews; v++) begin
        // only format, type and length of the request are read
        /* verilator lint_off UNUSEDSIGNAL */
        tlp_dw0_t dw0;
        /* verilator lint_on UNUSEDSIGNAL */
        logic [3:0] offset;
        dw0 = tlp_dw0_t'(view[h][CLASS_NP][v].hdr[31:0]);
        offset = dw0.fmt[0] ? view[h][CLASS_NP][v].hdr[101:98] : view[h][CLASS_NP][v].hdr[69:66];
        cpl_need(dw0.fmt[1], dw0.tlp_type, dw0.length, offset, np_need_hdr[h][v],
                 np_need_slots[h][v]);
        np_expired[h][v] = trk_arb_expired[h][view[h][CLASS_NP][v].trk_idx];
      end
    end
  end

  // candidate checks
  // The store pops one cycle after the decision, so these checks see the grant of the previous
  // cycle still as the head. A ring is not granted twice in a row, so only the grant of the
  // previous cycle can be of this ring and not yet in the credit counts. It is taken as
  // recorded, whatever the expired bit now says.
  always_comb begin
    for (int h = 0; h < NumHosts; h++) begin
      for (int c = 0; c < NumClasses; c++) begin
        logic [CredSumW-1:0] hdr_spent;
        logic [CredSumW-1:0] data_spent;
        hdr_spent  = CredSumW'(charged_q[h][c]);
        data_spent = charged_q[h][c] ? CredSumW'(charged_slots_q) : '0;
        for (int v = 0; v < NumViews; v++) begin
          logic charged;
          charged = (ClassW'(c) != CLASS_NP) || !np_expired[h][v];
          send_next[h][c][v] = view_valid[h][c][v] && charged &&
              (CredSumW'(cm_arb_hdr_avail[h][c]) > hdr_spent) &&
              (CredSumW'(cm_arb_data_avail[h][c]) >= data_spent +
               CredSumW'(view[h][c][v].data_slots));
          cost_next[h][c][v] = charged ? CostW'(view[h][c][v].hdr_4dw ? 2 : 1) +
              CostW'(view[h][c][v].data_slots) : '0;
        end
        send_next[h][c][Head] = send_next[h][c][Head] && st_arb_head_eligible[h][c];
        send_next[h][c][Next] = send_next[h][c][Next] && st_arb_next_eligible[h][c];
      end
      for (int v = 0; v < NumViews; v++) begin
        discard_next[h][v] = view_valid[h][CLASS_NP][v] && np_expired[h][v];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_q    <= '0;
      discard_q <= '0;
    end else begin
      send_q    <= send_next;
      discard_q <= discard_next;
    end
  end

  always_ff @(posedge clk) begin
    cost_q <= cost_next;
    for (int h = 0; h < NumHosts; h++) begin
      for (int c = 0; c < NumClasses; c++) begin
        for (int v = 0; v < NumViews; v++) begin
          refill_cost_q[h][c][v] <= deficit_t'({1'b0, cfg_drr_quantum[h]}) -
              deficit_t'({1'b0, cost_next[h][c][v]});
        end
      end
    end
  end

  // completion need of the NP views
  // The counts of the decision cycle hold every reservation but that of the previous cycle,
  // which is never of the same ring, so the need of the view alone is compared.
  always_ff @(posedge clk) begin
    for (int h = 0; h < NumHosts; h++) begin
      for (int v = 0; v < NumViews; v++) begin
        np_idx_q[h][v]        <= view[h][CLASS_NP][v].trk_idx;
        np_need_hdr_q[h][v]   <= np_need_hdr[h][v];
        np_need_slots_q[h][v] <= np_need_slots[h][v];
      end
    end
  end

  // the grant of this cycle, seen by the candidate checks of the next
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      popped_q  <= '0;
      charged_q <= '0;
    end else begin
      popped_q  <= arb_st_pop;
      charged_q <= '0;
      if (decide && !pick_discard) begin
        charged_q[host_pick][pick_class] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (decide) begin
      charged_slots_q <= pick_entry.data_slots;
    end
  end

  // expiries since the checks
  // The expired bits were read one cycle ahead. An entry of the host that expired since then
  // holds the host's NP sends for a cycle, because it may be the one about to go.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expired_seen_q <= '0;
    end else begin
      expired_seen_q <= trk_arb_expired;
    end
  end

  always_comb begin
    for (int h = 0; h < NumHosts; h++) begin
      expiry_rose[h] = |(trk_arb_expired[h] & ~expired_seen_q[h]);
    end
  end

  // which heads can go
  // A ring popped two cycles back is judged on its entry behind the head, and a ring whose pop
  // is on its way now waits a cycle.
  always_comb begin
    for (int h = 0; h < NumHosts; h++) begin
      for (int c = 0; c < NumClasses; c++) begin
        take_next[h][c] = popped_q[h][c];
        send_pick[h][c] = send_q[h][c][take_next[h][c]];
        cost_pick[h][c] = cost_q[h][c][take_next[h][c]];
        refill_cost_pick[h][c] = refill_cost_q[h][c][take_next[h][c]];
      end
      discard_pick[h] = discard_q[h][take_next[h][CLASS_NP]];
      np_idx_pick[h] = np_idx_q[h][take_next[h][CLASS_NP]];
      np_need_hdr_pick[h] = np_need_hdr_q[h][take_next[h][CLASS_NP]];
      np_need_slots_pick[h] = np_need_slots_q[h][take_next[h][CLASS_NP]];

      np_space_ok[h] = (np_idx_pick[h] == st_arb_head[h][CLASS_NP].trk_idx) &&
          (NeedHdrW'(cm_arb_cpl_hdr_avail[h]) + NeedHdrW'(1) >= NeedHdrW'(np_need_hdr_pick[h])) &&
          (NeedSlotW'(cm_arb_cpl_data_avail[h]) >= NeedSlotW'(np_need_slots_pick[h]));
      // a ring with an open TLP grants nothing behind it, so its segments stay in ring order
      // A flush would empty the ring before the pop arrives, so a flushed host is not granted.
      for (int c = 0; c < NumClasses; c++) begin
        head_ok[h][c] = st_arb_head_valid[h][c] && hs_ctrl[h].up && !hs_ctrl[h].arb_hold[c]
            && !hs_ctrl[h].ing_flush && !arb_st_pop[h][c]
            && !(open_q[h] && (open_class_q[h] == ClassW'(c)));
        can_go[h][c] = head_ok[h][c] && (cm_arb_hdr_avail[h][c] != '0) && send_pick[h][c];
      end
      can_go[h][CLASS_NP] = (can_go[h][CLASS_NP] && np_space_ok[h] && !expiry_rose[h]) ||
          (head_ok[h][CLASS_NP] && discard_pick[h] &&
           (np_idx_pick[h] == st_arb_head[h][CLASS_NP].trk_idx));
      // The store settles an end of the open TLP before the pop arrives, so an incomplete head
      // is not granted in the cycle of its close or nullify.
      open_moving[h] = ing_arb_close[h] || ing_arb_nullify[h];
      go_complete[h] = can_go[h] & st_arb_head_complete[h];
      go_incomplete[h] = (can_go[h] & ~st_arb_head_complete[h])
          & {NumClasses{!open_q[h] && !open_moving[h]}};
      host_waiting[h] = |(st_arb_head_valid[h] & st_arb_head_eligible[h] & st_arb_head_complete[h]);
    end
  end

  // an incomplete head goes only when no complete head of any host can
  always_comb begin
    any_complete = |go_complete;
    for (int h = 0; h < NumHosts; h++) begin
      can_pick[h] = any_complete ? go_complete[h] : go_incomplete[h];
      host_can[h] = |can_pick[h];
    end
  end

  // class round robin within each host
  always_comb begin
    for (int h = 0; h < NumHosts; h++) begin
      class_pick[h] = '0;
      for (int step = NumClasses - 1; step >= 0; step--) begin
        int unsigned c;
        c = 32'(class_ptr_q[h]) + 32'(step);
        if (c >= NumClasses) begin
          c = c - NumClasses;
        end
        if (can_pick[h][c]) begin
          class_pick[h] = ClassW'(c);
        end
      end
    end
  end

  // host pick: starving hosts, then hosts in credit, then a new round
  always_comb begin
    logic [NumHosts-1:0] tier;
    for (int h = 0; h < NumHosts; h++) begin
      tier_starve[h] = host_can[h] && starving_q[h];
      tier_credit[h] = host_can[h] && (deficit_q[h] > 0);
    end
    replenish = (tier_starve == '0) && (tier_credit == '0);
    tier = (tier_starve != '0) ? tier_starve : (tier_credit != '0) ? tier_credit : host_can;
    host_pick = '0;
    for (int step = NumHosts - 1; step >= 0; step--) begin
      if (tier[HostW'(32'(host_ptr_q)+32'(step))]) begin
        host_pick = HostW'(32'(host_ptr_q) + 32'(step));
      end
    end
    out_free = !arb_pk_valid || pk_arb_ready;
    decide = out_free && (host_can != '0) && !link_reset;
    pick_class = class_pick[host_pick];
    pick_entry = st_arb_head[host_pick][pick_class];
    pick_discard = (pick_class == ClassW'(CLASS_NP)) && discard_pick[host_pick];
    pick_complete = st_arb_head_complete[host_pick][pick_class];
  end

  // a host stays active while its next head is being fetched after a pop
  always_comb begin
    for (int h = 0; h < NumHosts; h++) begin
      host_active[h] = (|st_arb_head_valid[h]) || (|popped_q[h]) || (|arb_st_pop[h]);
    end
  end

  // deficits
  // every outcome is computed from registered values and the pick only selects one
  always_comb begin
    for (int h = 0; h < NumHosts; h++) begin
      deficit_t current;
      deficit_t quantum;
      deficit_t idle;
      deficit_t refill;
      deficit_t [NumClasses-1:0] charged;
      deficit_t [NumClasses-1:0] refill_charged;
      current = deficit_q[h];
      quantum = deficit_t'({1'b0, cfg_drr_quantum[h]});
      idle = (current > 0) ? '0 : current;
      refill = (current > 0) ? quantum : current + quantum;
      for (int c = 0; c < NumClasses; c++) begin
        charged[c] = current - deficit_t'({1'b0, cost_pick[h][c]});
        refill_charged[c] = (current > 0) ? refill_cost_pick[h][c] :
            current + refill_cost_pick[h][c];
        charged[c] = (charged[c] < DeficitFloor) ? DeficitFloor : charged[c];
        refill_charged[c] = (refill_charged[c] < DeficitFloor) ? DeficitFloor : refill_charged[c];
      end

      if (decide && (host_pick == HostW'(h))) begin
        deficit_next[h] = replenish ? refill_charged[class_pick[h]] : charged[class_pick[h]];
      end else if (!host_active[h]) begin
        deficit_next[h] = idle;
      end else if (decide && replenish) begin
        deficit_next[h] = refill;
      end else begin
        deficit_next[h] = current;
      end

      // continuation prefixes and the padding behind a paused segment
      deficit_next[h] = deficit_next[h] - deficit_t'({1'b0, charge_q[h]});
      if (deficit_next[h] < DeficitFloor) begin
        deficit_next[h] = DeficitFloor;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charge_q <= '0;
    end else begin
      charge_q <= pk_arb_charge;
    end
  end

  // open TLPs, closed by the packer at their last segment, nullify or drop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else begin
      for (int h = 0; h < NumHosts; h++) begin
        if (pk_arb_done[h]) begin
          open_q[h] <= 1'b0;
        end else if (decide && (host_pick == HostW'(h)) && !pick_complete && !pick_discard) begin
          open_q[h] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int h = 0; h < NumHosts; h++) begin
      if (decide && (host_pick == HostW'(h)) && !pick_complete) begin
        open_class_q[h] <= pick_class;
      end
    end
  end

  assign arb_open = open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deficit_q <= '0;
    end else begin
      deficit_q <= deficit_next;
    end
  end

  // pointers and starvation counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_ptr_q  <= '0;
      class_ptr_q <= '0;
    end else if (decide) begin
      host_ptr_q <= host_pick + 1'b1;
      class_ptr_q[host_pick] <= (pick_class == ClassW'(NumClasses - 1)) ? '0 : pick_class + 1'b1;
    end
  end

  always_comb begin
    for (int h = 0; h < NumHosts; h++) begin
      logic [15:0] counted;
      logic clear;
      counted = (wait_q[h] == '1) ? wait_q[h] : wait_q[h] + 1'b1;
      clear = !host_waiting[h] || (decide && (host_pick == HostW'(h)));
      wait_next[h] = clear ? '0 : counted;
      starving_next[h] = (cfg_starve_bound != '0) && !clear && (counted >= cfg_starve_bound);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q     <= '0;
      starving_q <= '0;
    end else begin
      wait_q     <= wait_next;
      starving_q <= starving_next;
    end
  end

  // grant outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_pk_valid <= 1'b0;
    end else if (decide) begin
      arb_pk_valid <= 1'b1;
    end else if (pk_arb_ready) begin
      arb_pk_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (decide) begin
      arb_pk_host    <= host_pick;
      arb_pk_entry   <= pick_entry;
      arb_pk_discard <= pick_discard;
      arb_pk_incomplete <= !pick_complete && !pick_discard;
    end
  end

  // the pop reaches the store with the grant outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_st_pop <= '0;
    end else begin
      arb_st_pop <= '0;
      if (decide) begin
        arb_st_pop[host_pick][pick_class] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_cm_grant_valid  <= 1'b0;
      arb_trk_grant_valid <= 1'b0;
      discard_valid_q     <= 1'b0;
      arb_hs_granted      <= '0;
    end else begin
      arb_hs_granted      <= '0;
      arb_cm_grant_valid  <= decide && !pick_discard;
      arb_trk_grant_valid <= decide && !pick_discard && (pick_class == ClassW'(CLASS_NP));
      discard_valid_q     <= decide && pick_discard;
      if (decide) begin
        arb_hs_granted[host_pick] <= !pick_discard;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (decide) begin
      arb_cm_grant_host   <= host_pick;
      arb_cm_grant_class  <= pick_class;
      arb_cm_grant_slots  <= pick_entry.data_slots;
      arb_trk_grant_host  <= host_pick;
      arb_trk_grant_idx   <= pick_entry.trk_idx;
      arb_trk_grant_hdr   <= np_need_hdr_pick[host_pick] - 1'b1;
      arb_trk_grant_slots <= np_need_slots_pick[host_pick];
      discard_host_q      <= host_pick;
      discard_idx_q       <= pick_entry.trk_idx;
      if ((pick_class == ClassW'(CLASS_NP)) && !pick_discard) begin
        arb_cm_resv_hdr   <= np_need_hdr_pick[host_pick] - 1'b1;
        arb_cm_resv_slots <= np_need_slots_pick[host_pick];
      end else begin
        arb_cm_resv_hdr   <= '0;
        arb_cm_resv_slots <= '0;
      end
    end
  end

  // A discard held here while the tracker clears the host would reach it with the new
  // generation, so it is dropped.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_trk_discard_valid <= 1'b0;
    end else begin
      arb_trk_discard_valid <= discard_valid_q && !hs_ctrl[discard_host_q].local_down;
    end
  end

  always_ff @(posedge clk) begin
    if (discard_valid_q) begin
      arb_trk_discard_host <= discard_host_q;
      arb_trk_discard_idx  <= discard_idx_q;
    end
  end

endmodule
