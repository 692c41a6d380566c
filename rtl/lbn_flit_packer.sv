module lbn_flit_packer
  import lbn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic link_reset,

    input  logic                   arb_pk_valid,
    output logic                   pk_arb_ready,
    input  logic       [HostW-1:0] arb_pk_host,
    input  hdr_entry_t             arb_pk_entry,
    input  logic                   arb_pk_discard,
    input  logic                   arb_pk_incomplete,
    input  logic [NumHosts-1:0]    arb_open,
    output logic [NumHosts-1:0]    pk_arb_done,
    output logic [NumHosts-1:0][2:0] pk_arb_charge,

    output logic [NumHosts-1:0]                 pk_st_rd_req,
    output logic [NumHosts-1:0][    ClassW-1:0] pk_st_rd_class,
    output logic [NumHosts-1:0][ RingSlotW-1:0] pk_st_rd_ptr,
    output logic [NumHosts-1:0][           2:0] pk_st_rd_count,
    // read data arrives at a fixed latency, so the valid is only checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [NumHosts-1:0]                 st_pk_rd_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [NumHosts-1:0][     BeatW-1:0] st_pk_rd_data,
    output logic [NumHosts-1:0]                 pk_st_release,
    output logic [NumHosts-1:0][           1:0] pk_st_release_hdrs,
    output logic [NumHosts-1:0][    ClassW-1:0] pk_st_release_class,
    output logic [NumHosts-1:0][DataSlotsW-1:0] pk_st_release_slots,
    input  logic [NumHosts-1:0]                 st_pk_open_writing,
    input  logic [NumHosts-1:0]                 st_pk_open_nullified,
    input  logic [NumHosts-1:0][DataSlotsW-1:0] st_pk_open_written,

    input  logic      hs_pk_ctrl_valid,
    output logic      pk_hs_ctrl_ready,
    input  ctrl_msg_t hs_pk_ctrl,
    input  logic      mg_pk_valid,
    output logic      pk_mg_ready,
    input  mgmt_msg_t mg_pk_msg,

    output logic             pk_ltx_valid,
    input  logic             ltx_pk_ready,
    output logic             pk_ltx_sof,
    output logic [BeatW-1:0] pk_ltx_beat
);

  // two flits of output buffering let a whole flit be planned ahead of a stalled link tx
  localparam int OutDepth = 2 * FlitBeats;
  localparam int OutCountW = $clog2(OutDepth + 1);
  localparam int GrantDepth = 2;
  localparam int PosW = 3;
  localparam int SegW = DataSlotsW + 1;

  typedef struct packed {
    logic             discard;
    logic             incomplete;
    logic [HostW-1:0] host;
    hdr_entry_t       entry;
  } grant_t;

  typedef struct packed {
    logic                  valid;
    logic [HostW-1:0]      host;
    logic [ClassW-1:0]     tlp_class;
    logic [1:0]            hdrs;
    logic [DataSlotsW-1:0] slots;
  } release_t;

  typedef struct packed {
    logic                            valid;
    logic                            sof;
    logic [BeatSlots-1:0]            is_data;
    logic [BeatSlots-1:0][HostW-1:0] data_host;
    logic [BeatSlots-1:0][1:0]       data_idx;
    logic [BeatSlots-1:0][SlotW-1:0] fixed;
    release_t [1:0]                  rel;
  } plan_t;

  typedef enum logic [2:0] {
    NEW_NONE,
    NEW_CTRL,
    NEW_MGMT,
    NEW_TLP,
    NEW_CONT,
    NEW_NULL
  } new_kind_e;

  // grant queue with bypass
  grant_t                                    grant_in;
  grant_t                                    grant_fifo_data;
  grant_t                                    grant_head;
  logic                                      grant_fifo_valid;
  logic                                      grant_fifo_wr_valid;
  logic                                      grant_fifo_rd_ready;
  logic                                      grant_head_valid;
  logic                                      grant_take;
  logic      [$clog2(GrantDepth+1)-1:0]      grant_fifo_count;

  // control state
  logic                                      draining_q;
  logic      [            BeatIdxW-1:0]      flit_beat_q;
  logic                                      ctrl_held_q;
  ctrl_msg_t                                 ctrl_q;
  logic                                      ctrl_blocked;
  logic                                      mgmt_held_q;
  mgmt_msg_t                                 mgmt_q;

  // segment that continues into the next beat
  logic                                      cur_valid_q;
  logic      [               HostW-1:0]      cur_host_q;
  logic      [              ClassW-1:0]      cur_class_q;
  logic                                      cur_dw3_pending_q;
  logic      [                 DwW-1:0]      cur_dw3_q;
  logic      [          DataSlotsW-1:0]      cur_data_left_q;
  logic      [           RingSlotW-1:0]      cur_ptr_q;
  logic      [          DataSlotsW-1:0]      cur_slots_q;
  logic                                      cur_last_q;
  logic                                      cur_stop_q;

  // open TLPs waiting for data, one per host
  logic      [            NumHosts-1:0]      wait_valid_q;
  logic      [            NumHosts-1:0][    ClassW-1:0] wait_class_q;
  logic      [            NumHosts-1:0][ RingSlotW-1:0] wait_ptr_q;
  logic      [            NumHosts-1:0][DataSlotsW-1:0] wait_left_q;
  logic      [            NumHosts-1:0][DataSlotsW-1:0] wait_sent_q;
  logic      [            NumHosts-1:0][DataSlotsW-1:0] wait_avail;
  logic      [            NumHosts-1:0]      wait_null;
  logic      [            NumHosts-1:0]      wait_ready;
  logic      [            NumHosts-1:0]      wait_any;
  logic      [            NumHosts-1:0]      wait_free;
  logic      [            NumHosts-1:0]      wait_set;
  logic      [            NumHosts-1:0]      wait_clear;
  logic      [            NumHosts-1:0]      grant_dropped;
  logic      [            NumHosts-1:0]      plan_done;
  logic                                      sel_null;
  logic                                      sel_ready;
  logic                                      sel_any;
  logic      [               HostW-1:0]      sel_host;

  // planner
  logic                                      plan_beat;
  logic                                      out_room;
  logic                                      pending_any;
  logic      [                PosW-1:0]      base;
  logic      [                PosW-1:0]      beat_room;
  logic      [                SegW-1:0]      cur_left;
  logic      [                PosW-1:0]      cur_take;
  logic                                      cur_end;
  logic                                      cur_hdr_in;
  logic      [                PosW-1:0]      cur_data_in;
  logic      [                PosW-1:0]      free_pos;
  logic                                      open_new;
  new_kind_e                                 new_kind;
  logic                                      take_discard;
  logic                                      take_ctrl;
  logic                                      take_mgmt;
  logic                                      take_tlp;
  logic                                      take_cont;
  logic                                      take_null;
  logic                                      take_seg;
  logic                                      take_open;
  logic                                      same_host;
  logic                                      rules_ok;
  logic      [               HostW-1:0]      new_host;
  logic      [              ClassW-1:0]      new_class;
  logic      [           RingSlotW-1:0]      new_ptr;
  logic      [          DataSlotsW-1:0]      new_tlp_left;
  logic      [          DataSlotsW-1:0]      new_sent;
  logic      [          DataSlotsW-1:0]      first_avail;
  logic      [          DataSlotsW-1:0]      new_seg_slots;
  logic                                      new_last;
  logic                                      new_stop;
  logic      [                PosW-1:0]      new_room;
  logic      [                PosW-1:0]      new_hdr_slots;
  logic      [                SegW-1:0]      new_left;
  logic      [                PosW-1:0]      new_take;
  logic      [                PosW-1:0]      new_hdr_in;
  logic      [                PosW-1:0]      new_data_in;
  logic                                      new_end;
  logic      [                PosW-1:0]      new_idx_base;
  logic      [               SlotW-1:0]      new_first_slot;
  prefix_t                                   new_prefix;
  prefix_t                                   ctrl_prefix;
  prefix_t                                   mgmt_prefix;
  plan_t                                     plan;
  plan_t                                     plan_s1_q;
  plan_t                                     plan_s2_q;
  logic      [            NumHosts-1:0][2:0] charge;

  // output queue
  logic      [               BeatW-1:0]      beat_s2;
  // the flit start check reserves room, so the write side never waits
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                      out_wr_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                      out_rd_valid;
  logic                                      out_rd_ready;
  logic      [                 BeatW:0]      out_rd_data;
  logic      [           OutCountW-1:0]      out_count;

  // releases
  release_t  [            NumHosts-1:0]      rel_out;
  release_t  [            NumHosts-1:0]      rel_out_q;

  // grant queue
  assign grant_in = '{
          discard: arb_pk_discard,
          incomplete: arb_pk_incomplete,
          host: arb_pk_host,
          entry: arb_pk_entry
      };
  assign grant_head_valid = !draining_q && (grant_fifo_valid || arb_pk_valid);
  assign grant_head = grant_fifo_valid ? grant_fifo_data : grant_in;
  assign grant_fifo_wr_valid = arb_pk_valid && !draining_q && !(grant_take && !grant_fifo_valid);
  assign grant_fifo_rd_ready = draining_q || grant_take;

  lbn_sync_fifo #(
      .WIDTH($bits(grant_t)),
      .DEPTH(GrantDepth)
  ) u_grant_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(grant_fifo_wr_valid),
      .wr_ready(pk_arb_ready),
      .wr_data (grant_in),
      .rd_valid(grant_fifo_valid),
      .rd_ready(grant_fifo_rd_ready),
      .rd_data (grant_fifo_data),
      .count   (grant_fifo_count)
  );

  // grants dropped by a link reset close their open TLP as well
  always_comb begin
    grant_dropped = '0;
    if (draining_q && grant_fifo_valid && grant_fifo_data.incomplete) begin
      grant_dropped[grant_fifo_data.host] = 1'b1;
    end
    if (draining_q && arb_pk_valid && pk_arb_ready && arb_pk_incomplete) begin
      grant_dropped[arb_pk_host] = 1'b1;
    end
  end

  // message holding registers
  // No message is taken in a link-reset cycle or while draining, because both registers are
  // cleared then. The sender holds it until the drain ends.
  assign pk_hs_ctrl_ready = !ctrl_held_q && !link_reset && !draining_q;
  assign pk_mg_ready      = !mgmt_held_q && !link_reset && !draining_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_held_q <= 1'b0;
    end else if (link_reset || draining_q) begin
      ctrl_held_q <= 1'b0;
    end else if (hs_pk_ctrl_valid && pk_hs_ctrl_ready) begin
      ctrl_held_q <= 1'b1;
    end else if (take_ctrl) begin
      ctrl_held_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (hs_pk_ctrl_valid && pk_hs_ctrl_ready) begin
      ctrl_q <= hs_pk_ctrl;
    end
  end

  // A down, drained or stopped message waits only for a nullify marker of its host that is
  // already due. A paused open TLP holds back no message, because the one message register
  // serves every host.
  assign ctrl_blocked = arb_open[ctrl_q.host] && st_pk_open_nullified[ctrl_q.host]
      && ((ctrl_q.payload.msg_type == CTRL_HOST_DOWN) || (ctrl_q.payload.msg_type == CTRL_DRAINED)
          || (ctrl_q.payload.msg_type == CTRL_STOPPED));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mgmt_held_q <= 1'b0;
    end else if (link_reset || draining_q) begin
      mgmt_held_q <= 1'b0;
    end else if (mg_pk_valid && pk_mg_ready) begin
      mgmt_held_q <= 1'b1;
    end else if (take_mgmt) begin
      mgmt_held_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (mg_pk_valid && pk_mg_ready) begin
      mgmt_q <= mg_pk_msg;
    end
  end

  // data of the waiting TLPs that is in the store and not yet packed
  // A waiting TLP never shares a beat with another segment of its host, so its read stays alone.
  always_comb begin
    for (int h = 0; h < NumHosts; h++) begin
      logic [DataSlotsW:0] fresh;
      fresh = {1'b0, st_pk_open_written[h]} - {1'b0, wait_sent_q[h]};
      if (st_pk_open_writing[h]) begin
        wait_avail[h] = fresh[DataSlotsW] ? '0 :
            (DataSlotsW'(fresh) > wait_left_q[h]) ? wait_left_q[h] : DataSlotsW'(fresh);
      end else if (st_pk_open_nullified[h]) begin
        wait_avail[h] = '0;
      end else begin
        wait_avail[h] = wait_left_q[h];
      end
      wait_free[h]  = !(cur_valid_q && (cur_take != '0) && (cur_host_q == HostW'(h)));
      wait_null[h]  = wait_valid_q[h] && !st_pk_open_writing[h] && st_pk_open_nullified[h]
          && wait_free[h];
      wait_any[h]   = wait_valid_q[h] && (wait_avail[h] != '0) && wait_free[h];
      wait_ready[h] = wait_any[h] && ((wait_avail[h] >= DataSlotsW'(3))
          || (wait_avail[h] == wait_left_q[h]));
    end
  end

  always_comb begin
    sel_host = '0;
    for (int h = NumHosts - 1; h >= 0; h--) begin
      if (wait_any[h]) begin
        sel_host = HostW'(h);
      end
    end
    for (int h = NumHosts - 1; h >= 0; h--) begin
      if (wait_ready[h]) begin
        sel_host = HostW'(h);
      end
    end
    for (int h = NumHosts - 1; h >= 0; h--) begin
      if (wait_null[h]) begin
        sel_host = HostW'(h);
      end
    end
    sel_null  = |wait_null;
    sel_ready = |wait_ready;
    sel_any   = |wait_any;
  end

  // flit start
  assign out_room = (32'(out_count) + 32'(plan_s1_q.valid) + 32'(plan_s2_q.valid)) <=
      (OutDepth - FlitBeats);
  assign pending_any = cur_valid_q || (ctrl_held_q && !ctrl_blocked) || mgmt_held_q ||
      (grant_head_valid && !grant_head.discard) || sel_null || sel_any;
  assign plan_beat = !draining_q && !link_reset &&
      ((flit_beat_q != '0) || (pending_any && out_room));

  // continuing segment, a segment that stops before the end of its TLP pads its beat
  assign base = (flit_beat_q == '0) ? PosW'(1) : PosW'(0);
  assign beat_room = PosW'(BeatSlots) - base;
  assign cur_left = SegW'(cur_dw3_pending_q) + SegW'(cur_data_left_q);
  assign cur_end = cur_valid_q && (cur_left <= SegW'(beat_room));
  assign cur_take = !cur_valid_q ? '0 : cur_end ? PosW'(cur_left) : beat_room;
  assign cur_hdr_in = cur_valid_q && cur_dw3_pending_q;
  assign cur_data_in = cur_take - PosW'(cur_hdr_in);
  assign free_pos = base + cur_take;
  assign open_new = plan_beat && (!cur_valid_q || cur_end) && !(cur_end && cur_stop_q)
      && (free_pos < PosW'(BeatSlots));

  // next segment: messages, nullify markers, continuations with enough data, grants, then
  // any other continuation, which also goes ahead of a discard so that a flit it starts
  // carries it
  always_comb begin
    new_kind = NEW_NONE;
    if (ctrl_held_q && !ctrl_blocked) begin
      new_kind = NEW_CTRL;
    end else if (mgmt_held_q) begin
      new_kind = NEW_MGMT;
    end else if (sel_null) begin
      new_kind = NEW_NULL;
    end else if (sel_ready) begin
      new_kind = NEW_CONT;
    end else if (grant_head_valid && !(grant_head.discard && sel_any)) begin
      new_kind = NEW_TLP;
    end else if (sel_any) begin
      new_kind = NEW_CONT;
    end
  end

  // data in the store for the first segment of a grant that is still being written
  always_comb begin
    first_avail = grant_head.entry.data_slots;
    if (grant_head.incomplete) begin
      if (st_pk_open_writing[grant_head.host]) begin
        first_avail = (st_pk_open_written[grant_head.host] > grant_head.entry.data_slots) ?
            grant_head.entry.data_slots : st_pk_open_written[grant_head.host];
      end else if (st_pk_open_nullified[grant_head.host]) begin
        first_avail = '0;
      end
    end
  end

  always_comb begin
    if (new_kind == NEW_TLP) begin
      new_host      = grant_head.host;
      new_class     = grant_head.entry.tlp_class;
      new_ptr       = grant_head.entry.data_ptr;
      new_tlp_left  = grant_head.entry.data_slots;
      new_sent      = '0;
      new_seg_slots = first_avail;
      new_hdr_slots = grant_head.entry.hdr_4dw ? PosW'(2) : PosW'(1);
    end else begin
      new_host      = sel_host;
      new_class     = wait_class_q[sel_host];
      new_ptr       = wait_ptr_q[sel_host];
      new_tlp_left  = wait_left_q[sel_host];
      new_sent      = wait_sent_q[sel_host];
      new_seg_slots = (new_kind == NEW_NULL) ? '0 : wait_avail[sel_host];
      new_hdr_slots = PosW'(1);
    end
    new_last = (new_kind != NEW_NULL) && (new_seg_slots == new_tlp_left);
    new_stop = (new_kind != NEW_NULL) && !new_last;
  end

  assign new_room = PosW'(BeatSlots) - free_pos;
  assign new_left = SegW'(new_hdr_slots) + SegW'(new_seg_slots);
  assign new_end = new_left <= SegW'(new_room);
  assign new_take = new_end ? PosW'(new_left) : new_room;
  assign new_hdr_in = (new_hdr_slots < new_room) ? new_hdr_slots : new_room;
  assign new_data_in = new_take - new_hdr_in;

  // one class per host in a beat; two segments of one host and class are neighbours in
  // their ring, so their data comes from a single read
  assign same_host = cur_valid_q && (cur_take != '0) && (cur_host_q == new_host);
  assign rules_ok = !same_host || ((new_kind == NEW_TLP) && (cur_class_q == new_class));
  assign new_idx_base = (same_host && (cur_data_in != '0)) ? cur_data_in : '0;

  assign take_ctrl = open_new && (new_kind == NEW_CTRL);
  assign take_mgmt = open_new && (new_kind == NEW_MGMT);
  assign take_tlp  = open_new && (new_kind == NEW_TLP) && !grant_head.discard && rules_ok;
  assign take_cont = open_new && (new_kind == NEW_CONT) && rules_ok;
  assign take_null = open_new && (new_kind == NEW_NULL) && rules_ok;
  assign take_seg  = take_tlp || take_cont;
  assign take_open = take_tlp && grant_head.incomplete;

  // a discard only frees store space, after every earlier segment has released
  assign take_discard = (new_kind == NEW_TLP) && grant_head.discard &&
      ((open_new && rules_ok) || (!plan_beat && !cur_valid_q));
  assign grant_take = take_tlp || take_discard;

  always_comb begin
    new_prefix            = '0;
    new_prefix.kind       = PFX_TLP;
    new_prefix.host       = new_host;
    new_prefix.tlp_class  = new_class;
    new_prefix.seg_slots  = SegSlotsW'(new_seg_slots);
    new_prefix.seg_end    = new_last;
    if (new_kind == NEW_TLP) begin
      new_prefix.hdr_4dw   = grant_head.entry.hdr_4dw;
      new_prefix.length_dw = (grant_head.entry.data_slots == '0) ? '0 :
          grant_head.entry.length_dw;
      new_first_slot       = {grant_head.entry.hdr[95:0], new_prefix};
    end else begin
      new_prefix.cont      = 1'b1;
      new_prefix.nullify   = (new_kind == NEW_NULL);
      new_first_slot       = SlotW'(new_prefix);
    end
    ctrl_prefix           = '0;
    ctrl_prefix.kind      = PFX_CTRL;
    ctrl_prefix.host      = ctrl_q.host;
    mgmt_prefix           = '0;
    mgmt_prefix.kind      = PFX_MGMT;
    mgmt_prefix.tlp_class = ClassW'(mgmt_q.is_resp);
  end

  // beat plan
  always_comb begin
    plan       = '0;
    plan.valid = plan_beat;
    plan.sof   = plan_beat && (flit_beat_q == '0);

    for (int j = 0; j < BeatSlots; j++) begin
      if (!plan_beat || (PosW'(j) < base)) begin
        plan.fixed[j] = '0;
      end else if (PosW'(j) < base + PosW'(cur_hdr_in)) begin
        plan.fixed[j] = SlotW'(cur_dw3_q);
      end else if (PosW'(j) < free_pos) begin
        plan.is_data[j]   = 1'b1;
        plan.data_host[j] = cur_host_q;
        plan.data_idx[j]  = 2'(PosW'(j) - base - PosW'(cur_hdr_in));
      end else if (take_ctrl && (PosW'(j) == free_pos)) begin
        plan.fixed[j] = {ctrl_q.payload, ctrl_prefix};
      end else if (take_mgmt && (PosW'(j) == free_pos)) begin
        plan.fixed[j] = {mgmt_q.payload, mgmt_prefix};
      end else if ((take_seg || take_null) && (PosW'(j) == free_pos)) begin
        plan.fixed[j] = new_first_slot;
      end else if (take_tlp && (PosW'(j) < free_pos + new_hdr_in)) begin
        plan.fixed[j] = SlotW'(grant_head.entry.hdr[127:96]);
      end else if (take_seg && (PosW'(j) < free_pos + new_take)) begin
        plan.is_data[j]   = 1'b1;
        plan.data_host[j] = new_host;
        plan.data_idx[j]  = 2'(PosW'(j) - free_pos - new_hdr_in + new_idx_base);
      end
    end

    // releases in segment order, the header with the last segment
    plan.rel[0].valid     = plan_beat && cur_end && ((cur_slots_q != '0) || cur_last_q);
    plan.rel[0].host      = cur_host_q;
    plan.rel[0].tlp_class = cur_class_q;
    plan.rel[0].hdrs      = 2'(cur_last_q);
    plan.rel[0].slots     = cur_slots_q;
    plan.rel[1].host      = new_host;
    plan.rel[1].tlp_class = new_class;
    if (take_discard) begin
      plan.rel[1].valid = 1'b1;
      plan.rel[1].hdrs  = 2'd1;
      plan.rel[1].slots = grant_head.entry.data_slots;
    end else if (take_null) begin
      plan.rel[1].valid = 1'b1;
      plan.rel[1].hdrs  = 2'd1;
      plan.rel[1].slots = new_tlp_left;
    end else if (take_seg && new_end) begin
      plan.rel[1].valid = (new_seg_slots != '0) || new_last;
      plan.rel[1].hdrs  = 2'(new_last);
      plan.rel[1].slots = new_seg_slots;
    end
  end

  // deficit charge for continuation and nullify prefixes and the padding of a paused segment
  always_comb begin
    charge = '0;
    if (plan_beat && cur_end && cur_stop_q) begin
      charge[cur_host_q] = 3'(PosW'(BeatSlots) - free_pos);
    end
    if (take_cont || take_null) begin
      charge[new_host] = 3'd1;
    end
    if (take_seg && new_end && new_stop) begin
      charge[new_host] = charge[new_host] + 3'(PosW'(BeatSlots) - free_pos - new_take);
    end
  end

  assign pk_arb_charge = charge;

  // store reads, one per host and beat
  always_comb begin
    for (int h = 0; h < NumHosts; h++) begin
      pk_st_rd_req[h]   = 1'b0;
      pk_st_rd_class[h] = '0;
      pk_st_rd_ptr[h]   = '0;
      pk_st_rd_count[h] = '0;
      if (take_seg && (new_data_in != '0) && (new_host == HostW'(h))) begin
        pk_st_rd_req[h]   = 1'b1;
        pk_st_rd_class[h] = new_class;
        pk_st_rd_ptr[h]   = new_ptr;
        pk_st_rd_count[h] = new_data_in;
      end
      if (plan_beat && (cur_data_in != '0) && (cur_host_q == HostW'(h))) begin
        pk_st_rd_req[h]   = 1'b1;
        pk_st_rd_class[h] = cur_class_q;
        pk_st_rd_ptr[h]   = cur_ptr_q;
        pk_st_rd_count[h] = cur_data_in + ((take_seg && same_host) ? new_data_in : '0);
      end
    end
  end

  // planner state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flit_beat_q <= '0;
    end else if (link_reset) begin
      flit_beat_q <= '0;
    end else if (plan_beat) begin
      flit_beat_q <= flit_beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q <= 1'b0;
    end else if (link_reset) begin
      cur_valid_q <= 1'b0;
    end else if (take_seg && !new_end) begin
      cur_valid_q <= 1'b1;
    end else if (plan_beat && cur_end) begin
      cur_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take_seg && !new_end) begin
      cur_host_q        <= new_host;
      cur_class_q       <= new_class;
      cur_dw3_pending_q <= take_tlp && grant_head.entry.hdr_4dw && (new_hdr_in == PosW'(1));
      cur_dw3_q         <= grant_head.entry.hdr[127:96];
      cur_data_left_q   <= new_seg_slots - DataSlotsW'(new_data_in);
      cur_ptr_q         <= new_ptr + RingSlotW'(new_data_in);
      cur_slots_q       <= new_seg_slots;
      cur_last_q        <= new_last;
      cur_stop_q        <= new_stop;
    end else if (plan_beat && cur_valid_q && !cur_end) begin
      cur_dw3_pending_q <= 1'b0;
      cur_data_left_q   <= cur_data_left_q - DataSlotsW'(cur_data_in);
      cur_ptr_q         <= cur_ptr_q + RingSlotW'(cur_data_in);
    end
  end

  // waiting TLPs
  // A TLP waits from a segment that stops before its end until its last segment or nullify
  // marker. A link reset closes them without a nullify.
  always_comb begin
    wait_set   = '0;
    wait_clear = '0;
    plan_done  = '0;
    if (take_open || take_cont || take_null) begin
      if (new_stop) begin
        wait_set[new_host] = 1'b1;
      end else begin
        wait_clear[new_host] = 1'b1;
        plan_done[new_host]  = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_valid_q <= '0;
    end else if (link_reset) begin
      wait_valid_q <= '0;
    end else begin
      wait_valid_q <= (wait_valid_q | wait_set) & ~wait_clear;
    end
  end

  always_ff @(posedge clk) begin
    for (int h = 0; h < NumHosts; h++) begin
      if (wait_set[h]) begin
        wait_class_q[h] <= new_class;
        wait_ptr_q[h]   <= new_ptr + RingSlotW'(new_seg_slots);
        wait_left_q[h]  <= new_tlp_left - new_seg_slots;
        wait_sent_q[h]  <= new_sent + new_seg_slots;
      end
    end
  end

  assign pk_arb_done = plan_done | grant_dropped | (link_reset ? wait_valid_q : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      draining_q <= 1'b0;
    end else if (link_reset) begin
      draining_q <= 1'b1;
    end else if (draining_q && (out_count == '0) && (grant_fifo_count == '0)) begin
      draining_q <= 1'b0;
    end
  end

  // read latency stages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_s1_q <= '0;
      plan_s2_q <= '0;
    end else if (link_reset) begin
      plan_s1_q <= '0;
      plan_s2_q <= '0;
    end else begin
      plan_s1_q <= plan;
      plan_s2_q <= plan_s1_q;
    end
  end

  // beat assembly
  always_comb begin
    for (int j = 0; j < BeatSlots; j++) begin
      if (plan_s2_q.is_data[j]) begin
        beat_s2[j*SlotW+:SlotW] =
            st_pk_rd_data[plan_s2_q.data_host[j]][32'(plan_s2_q.data_idx[j])*SlotW+:SlotW];
      end else begin
        beat_s2[j*SlotW+:SlotW] = plan_s2_q.fixed[j];
      end
    end
  end

  lbn_sync_fifo #(
      .WIDTH(BeatW + 1),
      .DEPTH(OutDepth)
  ) u_out_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(plan_s2_q.valid),
      .wr_ready(out_wr_ready),
      .wr_data ({plan_s2_q.sof, beat_s2}),
      .rd_valid(out_rd_valid),
      .rd_ready(out_rd_ready),
      .rd_data (out_rd_data),
      .count   (out_count)
  );

  assign out_rd_ready = draining_q || ltx_pk_ready;
  assign pk_ltx_valid = out_rd_valid && !draining_q;
  assign pk_ltx_sof   = out_rd_data[BeatW];
  assign pk_ltx_beat  = out_rd_data[BeatW-1:0];

  // store release, one per host and beat
  // Both releases of a host in one beat are of one class, so they merge.
  always_comb begin
    for (int h = 0; h < NumHosts; h++) begin
      logic first;
      logic second;
      first = plan_s2_q.rel[0].valid && (plan_s2_q.rel[0].host == HostW'(h));
      second = plan_s2_q.rel[1].valid && (plan_s2_q.rel[1].host == HostW'(h));
      rel_out[h] = '0;
      rel_out[h].valid = first || second;
      rel_out[h].host = HostW'(h);
      rel_out[h].tlp_class = first ? plan_s2_q.rel[0].tlp_class : plan_s2_q.rel[1].tlp_class;
      rel_out[h].hdrs = (first ? plan_s2_q.rel[0].hdrs : 2'd0)
          + (second ? plan_s2_q.rel[1].hdrs : 2'd0);
      rel_out[h].slots = (first ? plan_s2_q.rel[0].slots : '0)
          + (second ? plan_s2_q.rel[1].slots : '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_out_q <= '0;
    end else if (link_reset) begin
      rel_out_q <= '0;
    end else begin
      rel_out_q <= rel_out;
    end
  end

  always_comb begin
    for (int h = 0; h < NumHosts; h++) begin
      pk_st_release[h]       = rel_out_q[h].valid;
      pk_st_release_hdrs[h]  = rel_out_q[h].hdrs;
      pk_st_release_class[h] = rel_out_q[h].tlp_class;
      pk_st_release_slots[h] = rel_out_q[h].slots;
    end
  end

endmodule
