module lbn_arbiter
  import lbn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       [NumHosts-1:0][11:0] cfg_drr_quantum,
    input logic       [        15:0]       cfg_starve_bound,
    input host_ctrl_t [NumHosts-1:0]       hs_ctrl,

    input  logic       [NumHosts-1:0][NumClasses-1:0] st_arb_head_valid,
    input  logic       [NumHosts-1:0][NumClasses-1:0] st_arb_head_eligible,
    input  hdr_entry_t [NumHosts-1:0][NumClasses-1:0] st_arb_head,
    output logic       [NumHosts-1:0][NumClasses-1:0] arb_st_pop,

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

    output logic                      arb_pk_valid,
    input  logic                      pk_arb_ready,
    output logic       [   HostW-1:0] arb_pk_host,
    output hdr_entry_t                arb_pk_entry,
    output logic                      arb_pk_discard,
    output logic       [NumHosts-1:0] arb_hs_granted
);

  localparam int DeficitW = 14;
  localparam int CostW = DataSlotsW + 1;
  localparam int BlockDw = 16;
  localparam logic signed [DeficitW-1:0] DeficitFloor = -(DeficitW'(1) <<< (DeficitW - 2));

  typedef logic signed [DeficitW-1:0] deficit_t;

  // completion space per np head, one cycle ahead of the decision
  logic       [NumHosts-1:0]                 np_need_valid_q;
  logic       [NumHosts-1:0][   TrkIdxW-1:0] np_need_idx_q;
  logic       [NumHosts-1:0][  RingHdrW-1:0] np_need_hdr_q;
  logic       [NumHosts-1:0][   RingSlotW:0] np_need_slots_q;
  logic       [NumHosts-1:0][  RingHdrW-1:0] np_need_hdr;
  logic       [NumHosts-1:0][   RingSlotW:0] np_need_slots;

  // candidates
  logic       [NumHosts-1:0][NumClasses-1:0] head_ok;
  logic       [NumHosts-1:0][NumClasses-1:0] send_ok;
  logic       [NumHosts-1:0][NumClasses-1:0] can_go;
  logic       [NumHosts-1:0]                 np_expired;
  logic       [NumHosts-1:0]                 np_space_ok;
  logic       [NumHosts-1:0]                 host_can;
  logic       [NumHosts-1:0]                 host_waiting;
  logic       [NumHosts-1:0][    ClassW-1:0] class_pick;

  // drr and starvation state
  deficit_t   [NumHosts-1:0]                 deficit_q;
  deficit_t   [NumHosts-1:0]                 deficit_next;
  logic       [NumHosts-1:0][          15:0] wait_q;
  logic       [NumHosts-1:0][          15:0] wait_next;
  logic       [NumHosts-1:0]                 starving_q;
  logic       [NumHosts-1:0][    ClassW-1:0] class_ptr_q;
  logic       [   HostW-1:0]                 host_ptr_q;
  logic       [NumHosts-1:0]                 popped_q;
  logic       [NumHosts-1:0]                 host_active;

  // decision
  logic                                      out_free;
  logic                                      decide;
  logic                                      replenish;
  logic       [NumHosts-1:0]                 tier_starve;
  logic       [NumHosts-1:0]                 tier_credit;
  logic       [   HostW-1:0]                 host_pick;
  logic       [  ClassW-1:0]                 pick_class;
  hdr_entry_t                                pick_entry;
  logic                                      pick_discard;
  logic       [   CostW-1:0]                 pick_cost;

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

  always_comb begin
    for (int h = 0; h < NumHosts; h++) begin
      // only format, type and length of the request are read
      /* verilator lint_off UNUSEDSIGNAL */
      tlp_dw0_t dw0;
      /* verilator lint_on UNUSEDSIGNAL */
      logic [3:0] offset;
      dw0 = tlp_dw0_t'(st_arb_head[h][CLASS_NP].hdr[31:0]);
      offset = dw0.fmt[0] ? st_arb_head[h][CLASS_NP].hdr[101:98] :
          st_arb_head[h][CLASS_NP].hdr[69:66];
      cpl_need(dw0.fmt[1], dw0.tlp_type, dw0.length, offset, np_need_hdr[h], np_need_slots[h]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      np_need_valid_q <= '0;
    end else begin
      for (int h = 0; h < NumHosts; h++) begin
        np_need_valid_q[h] <= st_arb_head_valid[h][CLASS_NP] && !arb_st_pop[h][CLASS_NP];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int h = 0; h < NumHosts; h++) begin
      np_need_idx_q[h]   <= st_arb_head[h][CLASS_NP].trk_idx;
      np_need_hdr_q[h]   <= np_need_hdr[h];
      np_need_slots_q[h] <= np_need_slots[h];
    end
  end

  // which heads can go; a head popped last cycle is still shown by the store
  always_comb begin
    for (int h = 0; h < NumHosts; h++) begin
      np_expired[h] = trk_arb_expired[h][st_arb_head[h][CLASS_NP].trk_idx];
      np_space_ok[h] = np_need_valid_q[h] &&
          (np_need_idx_q[h] == st_arb_head[h][CLASS_NP].trk_idx) &&
          ((RingHdrW + 1)'(cm_arb_cpl_hdr_avail[h]) + (RingHdrW + 1)'(1) >=
           (RingHdrW + 1)'(np_need_hdr_q[h])) &&
          (cm_arb_cpl_data_avail[h] >= np_need_slots_q[h]);
      for (int c = 0; c < NumClasses; c++) begin
        head_ok[h][c] = st_arb_head_valid[h][c] && !arb_st_pop[h][c] && hs_ctrl[h].up &&
            !hs_ctrl[h].arb_hold[c];
        send_ok[h][c] = head_ok[h][c] && st_arb_head_eligible[h][c] &&
            (cm_arb_hdr_avail[h][c] != '0) &&
            (cm_arb_data_avail[h][c] >= CredDataW'(st_arb_head[h][c].data_slots));
      end
      send_ok[h][CLASS_NP] = send_ok[h][CLASS_NP] && !np_expired[h] && np_space_ok[h];
      can_go[h] = send_ok[h];
      can_go[h][CLASS_NP] = send_ok[h][CLASS_NP] || (head_ok[h][CLASS_NP] && np_expired[h]);
      host_can[h] = |can_go[h];
      host_waiting[h] = |(st_arb_head_valid[h] & st_arb_head_eligible[h]);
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
        if (can_go[h][c]) begin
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
    decide = out_free && (host_can != '0);
    pick_class = class_pick[host_pick];
    pick_entry = st_arb_head[host_pick][pick_class];
    pick_discard = (pick_class == ClassW'(CLASS_NP)) && np_expired[host_pick];
    pick_cost    = pick_discard ? '0 :
        CostW'(pick_entry.hdr_4dw ? 2 : 1) + CostW'(pick_entry.data_slots);
  end

  // a host stays active while its next head is being fetched after a pop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      popped_q <= '0;
    end else begin
      for (int h = 0; h < NumHosts; h++) begin
        popped_q[h] <= |arb_st_pop[h];
      end
    end
  end

  always_comb begin
    for (int h = 0; h < NumHosts; h++) begin
      host_active[h] = (|st_arb_head_valid[h]) || (|arb_st_pop[h]) || popped_q[h];
    end
  end

  // deficits
  always_comb begin
    for (int h = 0; h < NumHosts; h++) begin
      deficit_t value;
      deficit_t quantum;
      value   = deficit_q[h];
      quantum = deficit_t'({1'b0, cfg_drr_quantum[h]});
      if (!host_active[h]) begin
        value = (value > 0) ? '0 : value;
      end else if (decide && replenish) begin
        value = (value + quantum > quantum) ? quantum : value + quantum;
      end
      if (decide && (host_pick == HostW'(h))) begin
        value = value - deficit_t'({1'b0, pick_cost});
      end
      deficit_next[h] = (value < DeficitFloor) ? DeficitFloor : value;
    end
  end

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
      wait_next[h] = wait_q[h];
      if (!host_waiting[h] || (decide && (host_pick == HostW'(h)))) begin
        wait_next[h] = '0;
      end else if (wait_q[h] != '1) begin
        wait_next[h] = wait_q[h] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q     <= '0;
      starving_q <= '0;
    end else begin
      wait_q <= wait_next;
      for (int h = 0; h < NumHosts; h++) begin
        starving_q[h] <= (cfg_starve_bound != '0) && (wait_next[h] >= cfg_starve_bound);
      end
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
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_st_pop            <= '0;
      arb_cm_grant_valid    <= 1'b0;
      arb_trk_grant_valid   <= 1'b0;
      arb_trk_discard_valid <= 1'b0;
      arb_hs_granted        <= '0;
    end else begin
      arb_st_pop            <= '0;
      arb_hs_granted        <= '0;
      arb_cm_grant_valid    <= decide && !pick_discard;
      arb_trk_grant_valid   <= decide && !pick_discard && (pick_class == ClassW'(CLASS_NP));
      arb_trk_discard_valid <= decide && pick_discard;
      if (decide) begin
        arb_st_pop[host_pick][pick_class] <= 1'b1;
        arb_hs_granted[host_pick]         <= !pick_discard;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (decide) begin
      arb_cm_grant_host    <= host_pick;
      arb_cm_grant_class   <= pick_class;
      arb_cm_grant_slots   <= pick_entry.data_slots;
      arb_trk_grant_host   <= host_pick;
      arb_trk_grant_idx    <= pick_entry.trk_idx;
      arb_trk_grant_hdr    <= np_need_hdr_q[host_pick] - 1'b1;
      arb_trk_grant_slots  <= np_need_slots_q[host_pick];
      arb_trk_discard_host <= host_pick;
      arb_trk_discard_idx  <= pick_entry.trk_idx;
      if ((pick_class == ClassW'(CLASS_NP)) && !pick_discard) begin
        arb_cm_resv_hdr   <= np_need_hdr_q[host_pick] - 1'b1;
        arb_cm_resv_slots <= np_need_slots_q[host_pick];
      end else begin
        arb_cm_resv_hdr   <= '0;
        arb_cm_resv_slots <= '0;
      end
    end
  end

endmodule
