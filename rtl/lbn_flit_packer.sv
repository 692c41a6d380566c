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
    output logic [NumHosts-1:0][    ClassW-1:0] pk_st_release_class,
    output logic [NumHosts-1:0][DataSlotsW-1:0] pk_st_release_slots,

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
    logic [HostW-1:0] host;
    hdr_entry_t       entry;
  } grant_t;

  typedef struct packed {
    logic                  valid;
    logic [HostW-1:0]      host;
    logic [ClassW-1:0]     tlp_class;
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

  typedef enum logic [1:0] {
    NEW_NONE,
    NEW_CTRL,
    NEW_MGMT,
    NEW_TLP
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
  logic                                      same_host;
  logic                                      rules_ok;
  logic      [                PosW-1:0]      new_room;
  logic      [                PosW-1:0]      new_hdr_slots;
  logic      [                SegW-1:0]      new_left;
  logic      [                PosW-1:0]      new_take;
  logic      [                PosW-1:0]      new_hdr_in;
  logic      [                PosW-1:0]      new_data_in;
  logic                                      new_end;
  logic      [                PosW-1:0]      new_idx_base;
  prefix_t                                   new_prefix;
  prefix_t                                   ctrl_prefix;
  prefix_t                                   mgmt_prefix;
  plan_t                                     plan;
  plan_t                                     plan_s1_q;
  plan_t                                     plan_s2_q;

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
  release_t  [            NumHosts-1:0][2:0] rel_queue;
  release_t  [            NumHosts-1:0]      rel_pending_q;
  release_t  [            NumHosts-1:0]      rel_pending_next;
  release_t  [            NumHosts-1:0]      rel_out;
  release_t  [            NumHosts-1:0]      rel_out_q;

  // grant queue
  assign grant_in = '{discard: arb_pk_discard, host: arb_pk_host, entry: arb_pk_entry};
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

  // message holding registers
  assign pk_hs_ctrl_ready = !ctrl_held_q;
  assign pk_mg_ready      = !mgmt_held_q;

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

  // flit start
  assign out_room = (32'(out_count) + 32'(plan_s1_q.valid) + 32'(plan_s2_q.valid)) <=
      (OutDepth - FlitBeats);
  assign pending_any = cur_valid_q || ctrl_held_q || mgmt_held_q ||
      (grant_head_valid && !grant_head.discard);
  assign plan_beat = !draining_q && !link_reset &&
      ((flit_beat_q != '0) || (pending_any && out_room));

  // continuing segment
  assign base = (flit_beat_q == '0) ? PosW'(1) : PosW'(0);
  assign beat_room = PosW'(BeatSlots) - base;
  assign cur_left = SegW'(cur_dw3_pending_q) + SegW'(cur_data_left_q);
  assign cur_end = cur_valid_q && (cur_left <= SegW'(beat_room));
  assign cur_take = !cur_valid_q ? '0 : cur_end ? PosW'(cur_left) : beat_room;
  assign cur_hdr_in = cur_valid_q && cur_dw3_pending_q;
  assign cur_data_in = cur_take - PosW'(cur_hdr_in);
  assign free_pos = base + cur_take;
  assign open_new = plan_beat && (!cur_valid_q || cur_end) && (free_pos < PosW'(BeatSlots));

  // next segment, messages ahead of tlps
  always_comb begin
    new_kind = NEW_NONE;
    if (ctrl_held_q) begin
      new_kind = NEW_CTRL;
    end else if (mgmt_held_q) begin
      new_kind = NEW_MGMT;
    end else if (grant_head_valid && !grant_head.discard) begin
      new_kind = NEW_TLP;
    end
  end

  assign new_room = PosW'(BeatSlots) - free_pos;
  assign new_hdr_slots = grant_head.entry.hdr_4dw ? PosW'(2) : PosW'(1);
  assign new_left = SegW'(new_hdr_slots) + SegW'(grant_head.entry.data_slots);
  assign new_end = new_left <= SegW'(new_room);
  assign new_take = new_end ? PosW'(new_left) : new_room;
  assign new_hdr_in = (new_hdr_slots < new_room) ? new_hdr_slots : new_room;
  assign new_data_in = new_take - new_hdr_in;

  // one class per host in a beat; two segments of one host and class are neighbours in
  // their ring, so their data comes from a single read
  assign same_host = cur_valid_q && (cur_take != '0) && (cur_host_q == grant_head.host);
  assign rules_ok = !same_host || (cur_class_q == grant_head.entry.tlp_class);
  assign new_idx_base = (same_host && (cur_data_in != '0)) ? cur_data_in : '0;

  assign take_ctrl = open_new && (new_kind == NEW_CTRL);
  assign take_mgmt = open_new && (new_kind == NEW_MGMT);
  assign take_tlp = open_new && (new_kind == NEW_TLP) && rules_ok;

  // a discard only frees store space, after every earlier segment has released
  assign take_discard = grant_head_valid && grant_head.discard && !ctrl_held_q && !mgmt_held_q &&
      (open_new || (!plan_beat && !cur_valid_q));
  assign grant_take = take_tlp || take_discard;

  always_comb begin
    new_prefix            = '0;
    new_prefix.kind       = PFX_TLP;
    new_prefix.host       = grant_head.host;
    new_prefix.tlp_class  = grant_head.entry.tlp_class;
    new_prefix.hdr_4dw    = grant_head.entry.hdr_4dw;
    new_prefix.length_dw  = (grant_head.entry.data_slots == '0) ? '0 : grant_head.entry.length_dw;
    new_prefix.seg_end    = 1'b1;
    new_prefix.seg_slots  = SegSlotsW'(grant_head.entry.data_slots);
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
      end else if (take_tlp && (PosW'(j) == free_pos)) begin
        plan.fixed[j] = {grant_head.entry.hdr[95:0], new_prefix};
      end else if (take_tlp && (PosW'(j) < free_pos + new_hdr_in)) begin
        plan.fixed[j] = SlotW'(grant_head.entry.hdr[127:96]);
      end else if (take_tlp && (PosW'(j) < free_pos + new_take)) begin
        plan.is_data[j]   = 1'b1;
        plan.data_host[j] = grant_head.host;
        plan.data_idx[j]  = 2'(PosW'(j) - free_pos - new_hdr_in + new_idx_base);
      end
    end

    // releases in segment order
    plan.rel[0].valid     = plan_beat && cur_end;
    plan.rel[0].host      = cur_host_q;
    plan.rel[0].tlp_class = cur_class_q;
    plan.rel[0].slots     = cur_slots_q;
    plan.rel[1].valid     = (take_tlp && new_end) || take_discard;
    plan.rel[1].host      = grant_head.host;
    plan.rel[1].tlp_class = grant_head.entry.tlp_class;
    plan.rel[1].slots     = grant_head.entry.data_slots;
  end

  // store reads, one per host and beat
  always_comb begin
    for (int h = 0; h < NumHosts; h++) begin
      pk_st_rd_req[h]   = 1'b0;
      pk_st_rd_class[h] = '0;
      pk_st_rd_ptr[h]   = '0;
      pk_st_rd_count[h] = '0;
      if (take_tlp && (new_data_in != '0) && (grant_head.host == HostW'(h))) begin
        pk_st_rd_req[h]   = 1'b1;
        pk_st_rd_class[h] = grant_head.entry.tlp_class;
        pk_st_rd_ptr[h]   = grant_head.entry.data_ptr;
        pk_st_rd_count[h] = new_data_in;
      end
      if (plan_beat && (cur_data_in != '0) && (cur_host_q == HostW'(h))) begin
        pk_st_rd_req[h]   = 1'b1;
        pk_st_rd_class[h] = cur_class_q;
        pk_st_rd_ptr[h]   = cur_ptr_q;
        pk_st_rd_count[h] = cur_data_in + ((take_tlp && same_host) ? new_data_in : '0);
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
    end else if (take_tlp && !new_end) begin
      cur_valid_q <= 1'b1;
    end else if (plan_beat && cur_end) begin
      cur_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take_tlp && !new_end) begin
      cur_host_q        <= grant_head.host;
      cur_class_q       <= grant_head.entry.tlp_class;
      cur_dw3_pending_q <= grant_head.entry.hdr_4dw && (new_hdr_in == PosW'(1));
      cur_dw3_q         <= grant_head.entry.hdr[127:96];
      cur_data_left_q   <= grant_head.entry.data_slots - DataSlotsW'(new_data_in);
      cur_ptr_q         <= grant_head.entry.data_ptr + RingSlotW'(new_data_in);
      cur_slots_q       <= grant_head.entry.data_slots;
    end else if (plan_beat && cur_valid_q && !cur_end) begin
      cur_dw3_pending_q <= 1'b0;
      cur_data_left_q   <= cur_data_left_q - DataSlotsW'(cur_data_in);
      cur_ptr_q         <= cur_ptr_q + RingSlotW'(cur_data_in);
    end
  end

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

  // store release, at most one per host and cycle
  always_comb begin
    for (int h = 0; h < NumHosts; h++) begin
      rel_out[h] = '0;
      rel_pending_next[h] = '0;
      rel_queue[h][0] = rel_pending_q[h];
      rel_queue[h][1]     = (plan_s2_q.rel[0].valid && (plan_s2_q.rel[0].host == HostW'(h))) ?
          plan_s2_q.rel[0] : '0;
      rel_queue[h][2]     = (plan_s2_q.rel[1].valid && (plan_s2_q.rel[1].host == HostW'(h))) ?
          plan_s2_q.rel[1] : '0;
      for (int k = 0; k < 3; k++) begin
        if (rel_queue[h][k].valid) begin
          if (!rel_out[h].valid) begin
            rel_out[h] = rel_queue[h][k];
          end else begin
            rel_pending_next[h] = rel_queue[h][k];
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_pending_q <= '0;
      rel_out_q     <= '0;
    end else if (link_reset) begin
      rel_pending_q <= '0;
      rel_out_q     <= '0;
    end else begin
      rel_pending_q <= rel_pending_next;
      rel_out_q     <= rel_out;
    end
  end

  always_comb begin
    for (int h = 0; h < NumHosts; h++) begin
      pk_st_release[h]       = rel_out_q[h].valid;
      pk_st_release_class[h] = rel_out_q[h].tlp_class;
      pk_st_release_slots[h] = rel_out_q[h].slots;
    end
  end

endmodule
