module lbn_flit_packer_chk
  import lbn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic link_reset,

    input logic                   arb_pk_valid,
    input logic                   pk_arb_ready,
    input logic       [HostW-1:0] arb_pk_host,
    input hdr_entry_t             arb_pk_entry,
    input logic                   arb_pk_discard,
    input logic                   arb_pk_incomplete,

    input logic [NumHosts-1:0]                 pk_st_rd_req,
    input logic [NumHosts-1:0][    ClassW-1:0] pk_st_rd_class,
    input logic [NumHosts-1:0][ RingSlotW-1:0] pk_st_rd_ptr,
    input logic [NumHosts-1:0][           2:0] pk_st_rd_count,
    input logic [NumHosts-1:0]                 st_pk_rd_valid,
    input logic [NumHosts-1:0][     BeatW-1:0] st_pk_rd_data,
    input logic [NumHosts-1:0]                 pk_st_release,
    input logic [NumHosts-1:0][    ClassW-1:0] pk_st_release_class,
    input logic [NumHosts-1:0][DataSlotsW-1:0] pk_st_release_slots,
    input logic [NumHosts-1:0][           1:0] pk_st_release_hdrs,

    input logic      hs_pk_ctrl_valid,
    input logic      pk_hs_ctrl_ready,
    input ctrl_msg_t hs_pk_ctrl,
    input logic      mg_pk_valid,
    input logic      pk_mg_ready,
    input mgmt_msg_t mg_pk_msg,

    input logic             pk_ltx_valid,
    input logic             ltx_pk_ready,
    input logic             pk_ltx_sof,
    input logic [BeatW-1:0] pk_ltx_beat,

    // planner state
    input logic                take_open,
    input logic [   HostW-1:0] new_host,
    input logic [NumHosts-1:0] wait_valid_q,
    input logic                draining_q
);

  // first edge skipped, flops still hold their random start values
  bit clk_armed_q = 1'b0;

  always @(posedge clk) clk_armed_q <= 1'b1;

  localparam int SegW = 8;

  logic                beat_fire;
  logic [BeatIdxW-1:0] beat_idx_q;
  logic [    SegW-1:0] seg_left_q;
  logic [    SegW-1:0] seg_left;
  logic                seg_tlp_q;
  logic                seg_tlp;
  logic [   HostW-1:0] seg_host_q;
  logic [   HostW-1:0] seg_host;
  logic [  ClassW-1:0] seg_class_q;
  logic [  ClassW-1:0] seg_class;
  logic                bad_slot0;
  logic                bad_second_prefix;
  logic                bad_null;
  logic                bad_class;
  logic [NumHosts-1:0] open_q;
  logic [NumHosts-1:0] open_next;
  logic [NumHosts-1:0][ClassW-1:0] open_class_q;
  logic [NumHosts-1:0][ClassW-1:0] open_class_next;
  logic                bad_second_open;
  logic                bad_ring_order;
  logic                bad_cont;
  logic                bad_flags;

  assign beat_fire = pk_ltx_valid && ltx_pk_ready;

  // decode the slot stream the way the deframer does
  always_comb begin
    logic    has_prefix;
    logic    cont_tlp;
    prefix_t prefix;
    logic [SlotW-1:0] slot;
    seg_left          = seg_left_q;
    seg_tlp           = seg_tlp_q;
    seg_host          = seg_host_q;
    seg_class         = seg_class_q;
    has_prefix        = 1'b0;
    cont_tlp          = seg_tlp_q && (seg_left_q != '0);
    bad_slot0         = 1'b0;
    bad_second_prefix = 1'b0;
    bad_null          = 1'b0;
    bad_class         = 1'b0;
    bad_second_open   = 1'b0;
    bad_ring_order    = 1'b0;
    bad_cont          = 1'b0;
    bad_flags         = 1'b0;
    open_next         = open_q;
    open_class_next   = open_class_q;
    for (int j = 0; j < BeatSlots; j++) begin
      slot   = pk_ltx_beat[j*SlotW+:SlotW];
      prefix = prefix_t'(slot[PrefixW-1:0]);
      if ((j == 0) && pk_ltx_sof) begin
        bad_slot0 = (slot != '0);
      end else if (seg_left != '0) begin
        seg_left = seg_left - 1'b1;
      end else if (has_prefix) begin
        bad_second_prefix = bad_second_prefix || (slot != '0);
      end else begin
        has_prefix = 1'b1;
        seg_tlp    = 1'b0;
        if (prefix.kind == PFX_NULL) begin
          bad_null = (slot != '0);
        end else if (prefix.kind == PFX_TLP) begin
          seg_tlp   = 1'b1;
          seg_left  = SegW'(prefix.cont ? 1'b0 : prefix.hdr_4dw) + SegW'(prefix.seg_slots);
          bad_class = cont_tlp && (seg_host_q == prefix.host) && (seg_class_q != prefix.tlp_class);
          seg_host  = prefix.host;
          seg_class = prefix.tlp_class;

          // segments of one host as the far die sees them
          bad_flags = (prefix.seg_end && prefix.nullify) || (prefix.nullify && !prefix.cont)
              || (prefix.nullify && (prefix.seg_slots != '0))
              || (prefix.cont && ((prefix.length_dw != '0) || prefix.hdr_4dw))
              || (!prefix.cont && !prefix.seg_end
                  && (prefix.seg_slots >= SegSlotsW'(data_slots_of(prefix.length_dw))))
              || (!prefix.cont && prefix.seg_end && (prefix.length_dw != '0)
                  && (prefix.seg_slots != SegSlotsW'(data_slots_of(prefix.length_dw))));
          if (prefix.cont) begin
            bad_cont = !open_next[prefix.host]
                || (open_class_next[prefix.host] != prefix.tlp_class);
            if (prefix.seg_end || prefix.nullify) begin
              open_next[prefix.host] = 1'b0;
            end
          end else begin
            bad_ring_order = open_next[prefix.host]
                && (open_class_next[prefix.host] == prefix.tlp_class);
            if (!prefix.seg_end) begin
              bad_second_open = open_next[prefix.host];
              open_next[prefix.host] = 1'b1;
              open_class_next[prefix.host] = prefix.tlp_class;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_idx_q  <= '0;
      seg_left_q  <= '0;
      seg_tlp_q   <= 1'b0;
      seg_host_q  <= '0;
      seg_class_q <= '0;
      open_q      <= '0;
    end else if (link_reset) begin
      open_q      <= '0;
      beat_idx_q  <= '0;
      seg_left_q  <= '0;
      seg_tlp_q   <= 1'b0;
      seg_host_q  <= '0;
      seg_class_q <= '0;
    end else if (beat_fire) begin
      open_q       <= open_next;
      open_class_q <= open_class_next;
      beat_idx_q  <= beat_idx_q + 1'b1;
      seg_left_q  <= seg_left;
      seg_tlp_q   <= seg_tlp;
      seg_host_q  <= seg_host;
      seg_class_q <= seg_class;
    end
  end

  // output framing
  a_slot0_zero :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || link_reset) beat_fire |-> !bad_slot0);
  a_one_prefix_per_beat :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || link_reset)
      beat_fire |-> !bad_second_prefix && !bad_null);
  a_one_class_per_host_in_beat :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || link_reset) beat_fire |-> !bad_class);
  a_segment_flags :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || link_reset)
      beat_fire |-> !bad_flags);
  a_one_open_per_host :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || link_reset)
      beat_fire |-> !bad_second_open);
  a_ring_in_order :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || link_reset)
      beat_fire |-> !bad_ring_order);
  a_continuation_open :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || link_reset)
      beat_fire |-> !bad_cont);
  a_incomplete_grant_alone :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || link_reset)
      take_open |-> !wait_valid_q[new_host]);

  a_sof_position :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || link_reset)
      beat_fire |-> (pk_ltx_sof == (beat_idx_q == '0)));
  a_flit_back_to_back :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || link_reset)
      beat_fire && pk_ltx_sof |=> pk_ltx_valid && !pk_ltx_sof ##1 pk_ltx_valid && !pk_ltx_sof
      ##1 pk_ltx_valid && !pk_ltx_sof);
  a_beat_held :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || link_reset)
      pk_ltx_valid && !ltx_pk_ready |=> pk_ltx_valid && $stable(
      pk_ltx_beat
  ) && $stable(
      pk_ltx_sof
  ));
  a_no_message_taken_in_drain :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      link_reset || draining_q |-> !pk_hs_ctrl_ready && !pk_mg_ready);
  a_known_outputs :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) !$isunknown(
      {pk_ltx_valid, pk_arb_ready, pk_hs_ctrl_ready, pk_mg_ready, pk_st_rd_req, pk_st_release}
  ));

  // store reads and releases
  for (genvar h = 0; h < NumHosts; h++) begin : g_host
    a_read_count :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
        pk_st_rd_req[h] |-> (pk_st_rd_count[h] != '0) && (pk_st_rd_count[h] <= 3'(BeatSlots)));
    a_release_headers :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
        (pk_st_release_hdrs[h] != '0) |-> pk_st_release[h]);
    m_read_latency :
    assume property (@(posedge clk) disable iff (!rst_n || link_reset)
        pk_st_rd_req[h] |-> ##2 st_pk_rd_valid[h]);
  end

  // neighbours
  m_ltx_burst :
  assume property (@(posedge clk) disable iff (!rst_n || link_reset)
      beat_fire && pk_ltx_sof |=> ltx_pk_ready ##1 ltx_pk_ready ##1 ltx_pk_ready);
  m_grant_held :
  assume property (@(posedge clk) disable iff (!rst_n || link_reset)
      arb_pk_valid && !pk_arb_ready |=> arb_pk_valid &&
      $stable(
      {arb_pk_host, arb_pk_entry, arb_pk_discard}
  ));
  m_ctrl_held :
  assume property (@(posedge clk) disable iff (!rst_n || link_reset)
      hs_pk_ctrl_valid && !pk_hs_ctrl_ready |=> hs_pk_ctrl_valid && $stable(
      hs_pk_ctrl
  ));
  m_mgmt_held :
  assume property (@(posedge clk) disable iff (!rst_n || link_reset)
      mg_pk_valid && !pk_mg_ready |=> mg_pk_valid && $stable(
      mg_pk_msg
  ));
  m_entry_shape :
  assume property (@(posedge clk) disable iff (!rst_n)
      arb_pk_valid |-> (arb_pk_entry.data_slots == ((arb_pk_entry.data_slots == '0) ? '0 :
      data_slots_of(
      arb_pk_entry.length_dw
  ))));

endmodule

bind lbn_flit_packer lbn_flit_packer_chk u_chk (.*);
