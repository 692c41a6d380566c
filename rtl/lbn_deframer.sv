module lbn_deframer
  import lbn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic link_reset,
    input host_ctrl_t [NumHosts-1:0] hs_ctrl,

    // accepted flit beats from the link
    input logic                lrx_dfr_valid,
    input logic [   BeatW-1:0] lrx_dfr_beat,
    input logic [BeatIdxW-1:0] lrx_dfr_beat_idx,

    // egress store write ports
    output logic       [NumHosts-1:0]             dfr_eg_data_valid,
    output logic       [NumHosts-1:0][ClassW-1:0] dfr_eg_data_class,
    output logic       [NumHosts-1:0][       2:0] dfr_eg_data_count,
    output logic       [NumHosts-1:0][ BeatW-1:0] dfr_eg_data,
    output logic       [NumHosts-1:0]             dfr_eg_hdr_valid,
    output hdr_entry_t [NumHosts-1:0]             dfr_eg_hdr,
    output logic       [NumHosts-1:0]             dfr_eg_abort,
    // ready and response valid are checked by assertions only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [NumHosts-1:0]             eg_dfr_ready,
    /* verilator lint_on UNUSEDSIGNAL */

    // completion lookup
    output logic                 dfr_trk_req_valid,
    output logic     [HostW-1:0] dfr_trk_req_host,
    output tlp_hdr_t             dfr_trk_req_hdr,
    output logic                 dfr_trk_req_open,
    output logic                 dfr_trk_req_split,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                 trk_dfr_rsp_valid,
    input  logic                 trk_dfr_rsp_match,
    input  tlp_hdr_t             trk_dfr_rsp_hdr,
    input  logic                 trk_dfr_rsp_live,
    /* verilator lint_on UNUSEDSIGNAL */

    // completions open on the link
    output logic [NumHosts-1:0] dfr_trk_end,
    output logic                dfr_trk_null_valid,
    output logic [   HostW-1:0] dfr_trk_null_host,
    input  logic [NumHosts-1:0] trk_dfr_cut,

    // credits of dropped tlps
    output logic                  dfr_cm_rel_valid,
    output logic [     HostW-1:0] dfr_cm_rel_host,
    output logic [    ClassW-1:0] dfr_cm_rel_class,
    output logic [DataSlotsW-1:0] dfr_cm_rel_slots,

    // control and management slots
    output logic      dfr_hs_ctrl_valid,
    output ctrl_msg_t dfr_hs_ctrl,
    output logic      dfr_mg_valid,
    output mgmt_msg_t dfr_mg_msg,

    // segments that break the open tlp rules
    output logic dfr_proto_err
);

  localparam int PosW = 3;
  localparam int LeftW = DataSlotsW;

  typedef struct packed {
    logic            cont_dw3;
    logic [PosW-1:0] cont_pos;
    logic [PosW-1:0] cont_n;
    logic            cont_end;
    logic            new_tlp;
    logic            new_ctrl;
    logic            new_mgmt;
    prefix_t         prefix;
    logic [PosW-1:0] prefix_pos;
    logic            dw3_here;
    logic [PosW-1:0] data_pos;
    logic [PosW-1:0] new_n;
    logic            new_end;
    logic            host_down;
    logic            lookup;
    logic [PosW-1:0] end_pos;
  } parse_t;

  // positions run to 4 so that an empty tail can be told apart, slots are 0 to 3
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SlotW-1:0] slot_of(input logic [BeatW-1:0] beat,
                                               input logic [PosW-1:0] pos);
    return beat[SlotW*pos[BeatIdxW-1:0]+:SlotW];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [PosW-1:0] min_pos(input logic [LeftW-1:0] left,
                                              input logic [PosW-1:0] room);
    return (left < LeftW'(room)) ? PosW'(left) : room;
  endfunction

  // segment position within the slot stream
  logic active_q;
  logic hdr3_q;
  logic [LeftW-1:0] left_q;
  logic [NumHosts-1:0] host_up_seen_q;
  logic parse_host_up;

  parse_t parse;
  logic [PosW-1:0] start_pos;
  logic [LeftW-1:0] cont_left;
  logic [PosW-1:0] free_pos;
  logic prefix_ok;
  logic [SlotW-1:0] prefix_slot;
  logic [LeftW-1:0] new_slots;
  logic [LeftW-1:0] new_left;
  logic new_hdr3;
  tlp_hdr_t new_hdr;
  logic [DwW-1:0] dw3_word;

  // stage 0, decode one beat
  always_comb begin
    parse = '0;
    start_pos = (lrx_dfr_beat_idx == '0) ? PosW'(1) : '0;

    parse.cont_dw3 = active_q && hdr3_q;
    parse.cont_pos = start_pos + PosW'(parse.cont_dw3);
    parse.cont_n = active_q ? min_pos(left_q, PosW'(BeatSlots) - parse.cont_pos) : '0;
    cont_left = left_q - LeftW'(parse.cont_n);
    parse.cont_end = active_q && (cont_left == '0);
    free_pos = parse.cont_pos + parse.cont_n;

    prefix_ok = (!active_q || parse.cont_end) && (free_pos < PosW'(BeatSlots));
    prefix_slot = slot_of(lrx_dfr_beat, free_pos);
    parse.prefix = prefix_slot[PrefixW-1:0];
    parse.prefix_pos = free_pos;
    parse.new_tlp = prefix_ok && (parse.prefix.kind == PFX_TLP);
    parse.new_ctrl = prefix_ok && (parse.prefix.kind == PFX_CTRL);
    parse.new_mgmt = prefix_ok && (parse.prefix.kind == PFX_MGMT);

    new_hdr3 = !parse.prefix.cont && parse.prefix.hdr_4dw && (free_pos == PosW'(BeatSlots - 1));
    parse.dw3_here = !parse.prefix.cont && parse.prefix.hdr_4dw && !new_hdr3;
    parse.data_pos = free_pos + PosW'(1) + PosW'(parse.dw3_here);
    new_slots = LeftW'(parse.prefix.seg_slots);
    parse.new_n = (parse.data_pos >= PosW'(BeatSlots)) ? '0 :
        min_pos(new_slots, PosW'(BeatSlots) - parse.data_pos);
    new_left = new_slots - LeftW'(parse.new_n);
    parse.new_end = !new_hdr3 && (new_left == '0);
    parse.host_down = !hs_ctrl[parse.prefix.host].up && !(host_up_seen_q[parse.prefix.host]
        && hs_ctrl[parse.prefix.host].up_armed && (parse.prefix.tlp_class != CLASS_CPL));
    parse.lookup = parse.new_tlp && !parse.prefix.cont && (parse.prefix.tlp_class == CLASS_CPL);

    // first slot that must be padding
    if (active_q && !parse.cont_end) begin
      parse.end_pos = PosW'(BeatSlots);
    end else if (parse.new_tlp) begin
      parse.end_pos = parse.new_end ? parse.data_pos + parse.new_n : PosW'(BeatSlots);
    end else if (parse.new_ctrl || parse.new_mgmt) begin
      parse.end_pos = free_pos + PosW'(1);
    end else begin
      parse.end_pos = free_pos;
    end

    dw3_word = DwW'(slot_of(lrx_dfr_beat, free_pos + PosW'(1)));
    new_hdr = '0;
    new_hdr[95:0] = prefix_slot[SlotW-1:PrefixW];
    if (parse.dw3_here) begin
      new_hdr[127:96] = dw3_word;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      hdr3_q   <= 1'b0;
      left_q   <= '0;
    end else if (link_reset) begin
      active_q <= 1'b0;
      hdr3_q   <= 1'b0;
      left_q   <= '0;
    end else if (lrx_dfr_valid) begin
      if (active_q && !parse.cont_end) begin
        hdr3_q <= 1'b0;
        left_q <= cont_left;
      end else if (parse.new_tlp && !parse.new_end) begin
        active_q <= 1'b1;
        hdr3_q   <= new_hdr3;
        left_q   <= new_left;
      end else begin
        active_q <= 1'b0;
        hdr3_q   <= 1'b0;
        left_q   <= '0;
      end
    end
  end

  // The host state takes a HOST_UP about five cycles after it is parsed here, and the far die
  // may send its first TLPs right behind it. A request or write that follows a HOST_UP of its
  // host is therefore kept while the host state is ready to go up on that message.
  assign parse_host_up = (prefix_slot[PrefixW+:$bits(ctrl_type_e)] == CTRL_HOST_UP);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_up_seen_q <= '0;
    end else if (link_reset) begin
      host_up_seen_q <= '0;
    end else if (lrx_dfr_valid && parse.new_ctrl) begin
      host_up_seen_q[parse.prefix.host] <= parse_host_up;
    end
  end

  // read by the bound checker

  /* verilator lint_off UNUSEDSIGNAL */

  logic [PosW-1:0] pad_from;
  logic lookup_s0;

  /* verilator lint_on UNUSEDSIGNAL */
  assign pad_from  = parse.end_pos;
  assign lookup_s0 = parse.lookup;

  // The tracker sees a completion's last data and its nullify marker in beat order with the
  // lookups, so a later completion of the same request meets the settled entry.
  logic act_cpl_q;
  logic act_tlp_end_q;
  logic [HostW-1:0] act_host_q;
  logic [NumHosts-1:0] trk_end_s0;
  logic trk_null_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_cpl_q <= 1'b0;
      act_tlp_end_q <= 1'b0;
      act_host_q <= '0;
    end else if (link_reset) begin
      act_cpl_q <= 1'b0;
    end else if (lrx_dfr_valid && !(active_q && !parse.cont_end)) begin
      act_cpl_q <= parse.new_tlp && !parse.new_end && (parse.prefix.tlp_class == CLASS_CPL);
      act_tlp_end_q <= parse.prefix.seg_end;
      act_host_q <= parse.prefix.host;
    end
  end

  always_comb begin
    for (int h = 0; h < NumHosts; h++) begin
      trk_end_s0[h] = (parse.cont_end && act_cpl_q && act_tlp_end_q
          && (act_host_q == HostW'(h))) || (parse.new_tlp && parse.prefix.cont
          && !parse.prefix.nullify && parse.prefix.seg_end && parse.new_end
          && (parse.prefix.tlp_class == CLASS_CPL) && (parse.prefix.host == HostW'(h)));
    end
  end

  assign trk_null_s0 = parse.new_tlp && parse.prefix.cont && parse.prefix.nullify
      && (parse.prefix.tlp_class == CLASS_CPL);

  // stages 1 to 3
  logic d1_valid_q;
  logic d2_valid_q;
  logic d3_valid_q;
  parse_t d1_parse_q;
  parse_t d2_parse_q;
  parse_t d3_parse_q;
  parse_t d1_parse;
  logic [BeatW-1:0] d1_beat_q;
  logic [BeatW-1:0] d2_beat_q;
  logic [BeatW-1:0] d3_beat_q;
  tlp_hdr_t d1_hdr_q;
  tlp_hdr_t d2_hdr_q;
  tlp_hdr_t d3_hdr_q;
  logic [NumHosts-1:0] d1_trk_end_q;
  logic d1_trk_null_q;
  logic d1_reset_q;
  logic d2_reset_q;
  logic old_link;
  logic d1_host_up;

  // The tracker operations of a beat leave from stage 1 registers, the parse is too deep to meet
  // the tracker's entry state in its own cycle. A link reset drops the beats of stages 0 and 1,
  // and the beats in stages 2 and 3 were looked up already, so they finish.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d1_valid_q <= 1'b0;
      d2_valid_q <= 1'b0;
      d3_valid_q <= 1'b0;
      d1_trk_end_q <= '0;
      d1_trk_null_q <= 1'b0;
      d1_reset_q <= 1'b0;
      d2_reset_q <= 1'b0;
    end else begin
      d1_valid_q <= lrx_dfr_valid && !link_reset;
      d2_valid_q <= d1_valid_q && !link_reset;
      d3_valid_q <= d2_valid_q;
      d1_trk_end_q <= (lrx_dfr_valid && !link_reset) ? trk_end_s0 : '0;
      d1_trk_null_q <= lrx_dfr_valid && !link_reset && trk_null_s0;
      d1_reset_q <= link_reset;
      d2_reset_q <= d1_reset_q;
    end
  end

  // a completion is looked up, and otherwise dropped, by the host state of its lookup cycle
  assign d1_host_up = hs_ctrl[d1_parse_q.prefix.host].up;

  always_comb begin
    d1_parse = d1_parse_q;
    if (d1_parse_q.prefix.tlp_class == CLASS_CPL) begin
      d1_parse.host_down = !d1_host_up;
      d1_parse.lookup = d1_parse_q.lookup && d1_host_up;
    end
  end

  assign dfr_trk_req_valid = d1_valid_q && d1_parse.lookup && !link_reset;
  assign dfr_trk_req_host = d1_parse_q.prefix.host;
  assign dfr_trk_req_hdr = d1_hdr_q;
  assign dfr_trk_req_open = !(d1_parse_q.new_end && d1_parse_q.prefix.seg_end);
  assign dfr_trk_req_split = !d1_parse_q.prefix.seg_end;
  assign dfr_trk_end = link_reset ? '0 : d1_trk_end_q;
  assign dfr_trk_null_valid = d1_trk_null_q && !link_reset;
  assign dfr_trk_null_host = d1_parse_q.prefix.host;

  // credit returns and messages of the old link are dropped
  assign old_link = link_reset || d1_reset_q;

  always_ff @(posedge clk) begin
    if (lrx_dfr_valid) begin
      d1_parse_q <= parse;
      d1_beat_q  <= lrx_dfr_beat;
      d1_hdr_q   <= new_hdr;
    end
    if (d1_valid_q) begin
      d2_parse_q <= d1_parse;
      d2_beat_q  <= d1_beat_q;
      d2_hdr_q   <= d1_hdr_q;
    end
    if (d2_valid_q) begin
      d3_parse_q <= d2_parse_q;
      d3_beat_q  <= d2_beat_q;
      d3_hdr_q   <= d2_hdr_q;
    end
  end

  // stage 3, segments against the open tlp of each host
  localparam int RelHdrW = 4;
  localparam int RelSlotW = DataSlotsW + RelHdrW - 1;
  localparam int NumRel = NumHosts * NumClasses;
  localparam int RelIdxW = $clog2(NumRel);

  // segment crossing into the next beat
  logic seg_active_q;
  logic seg_open_q;
  logic seg_write_q;
  logic seg_tlp_end_q;
  logic seg_split_q;
  logic [HostW-1:0] seg_host_q;
  logic [ClassW-1:0] seg_class_q;
  hdr_entry_t seg_entry_q;

  // tlp sent in more than one segment, at most one per host
  logic [NumHosts-1:0] open_q;
  logic [NumHosts-1:0] open_drop_q;
  logic [NumHosts-1:0][ClassW-1:0] open_class_q;
  logic [NumHosts-1:0][LeftW-1:0] open_left_q;

  /* verilator lint_off UNUSEDSIGNAL */

  parse_t w;

  /* verilator lint_on UNUSEDSIGNAL */
  logic kill_ok;
  logic [NumHosts-1:0] kill;
  logic [NumHosts-1:0] mid_open;
  logic [NumHosts-1:0] mid_drop;
  hdr_entry_t new_entry;
  hdr_entry_t cont_entry;
  logic [DwW-1:0] cont_dw3_word;
  logic cont_valid;
  logic cont_write;
  logic cont_tlp_end;
  logic cont_commit;
  logic new_valid;
  logic [HostW-1:0] new_host;
  logic [ClassW-1:0] new_class;
  logic is_first;
  logic is_cont;
  logic is_null;
  logic first_ok;
  logic first_opens;
  logic first_drop;
  logic cont_ok;
  logic null_ok;
  logic proto_err;
  logic new_write;
  logic new_tlp_end;
  logic new_split;
  logic new_commit;
  hdr_entry_t new_commit_entry;
  logic [BeatW-1:0] cont_data;
  logic [BeatW-1:0] new_data;
  logic [BeatW-1:0] cont_mask;

  function automatic logic [IdoHashW-1:0] id_hash(input logic [15:0] id);
    return id[15:12] ^ id[11:8] ^ id[7:4] ^ id[3:0];
  endfunction

  // a killed tlp frees its space at once; the reset cycles are left to the link reset itself
  assign kill_ok = !old_link && !d2_reset_q;

  // A loss is applied to the beats in stage 1 from its cycle on, as the tracker applies it to
  // the lookups and ends it sees from then. A completion whose lookup or end reached the tracker
  // before the loss is settled there, so its beat must still be written in full.
  logic [NumHosts-1:0] host_lost_s1;
  logic [NumHosts-1:0] host_lost_s2_q;
  logic [NumHosts-1:0] host_lost_s3_q;

  for (genvar h = 0; h < NumHosts; h++) begin : g_kill
    // a host armed by a received HOST_UP keeps the TLPs behind it until its own up rises
    assign host_lost_s1[h] = (!hs_ctrl[h].up && !(host_up_seen_q[h] && hs_ctrl[h].up_armed))
        || hs_ctrl[h].far_lost;
    assign kill[h] = kill_ok && host_lost_s3_q[h]
        && ((open_q[h] && !open_drop_q[h])
        || (seg_active_q && seg_write_q && (seg_host_q == HostW'(h))));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_lost_s2_q <= '0;
      host_lost_s3_q <= '0;
    end else begin
      host_lost_s2_q <= host_lost_s1;
      host_lost_s3_q <= host_lost_s2_q;
    end
  end

  // A completion cut by the tracker stops writing at once. Its abort waits for a cycle in which
  // the host writes and commits nothing and has no other tlp crossing into the next beat,
  // because an abort also ends every other tlp of the host that still misses data.
  // A header held from the beat before does not delay it. That tlp is whole unless its data
  // crosses into the next beat, and it must not push the abort behind the next completion of
  // the host, which may start in the beat after the cut one's last segment.
  logic [NumHosts-1:0] cut_hit;
  logic [NumHosts-1:0] cut_busy;
  logic [NumHosts-1:0] cut_abort;
  logic [NumHosts-1:0] cut_owed_q;
  // read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumHosts-1:0] cpl_emit;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar h = 0; h < NumHosts; h++) begin : g_cut
    logic cpl_writing;
    assign cpl_writing = (open_q[h] && !open_drop_q[h] && (open_class_q[h] == CLASS_CPL))
        || (seg_active_q && seg_write_q && (seg_host_q == HostW'(h)) && (seg_class_q == CLASS_CPL));
    assign cut_hit[h] = trk_dfr_cut[h] && kill_ok && cpl_writing;
    assign cut_abort[h] = (cut_owed_q[h] || cut_hit[h]) && !cut_busy[h] && kill_ok;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cut_owed_q[h] <= 1'b0;
      end else if (d2_reset_q || kill[h]) begin
        cut_owed_q[h] <= 1'b0;
      end else begin
        cut_owed_q[h] <= (cut_owed_q[h] || cut_hit[h]) && !cut_abort[h];
      end
    end
  end

  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    tlp_dw0_t dw0;
    /* verilator lint_on UNUSEDSIGNAL */
    w = d3_parse_q;

    // continuing segment
    cont_valid = d3_valid_q && seg_active_q;
    cont_dw3_word = DwW'(slot_of(d3_beat_q, w.cont_pos - PosW'(1)));
    cont_entry = seg_entry_q;
    if (w.cont_dw3) begin
      cont_entry.hdr[127:96] = cont_dw3_word;
    end
    cont_write = cont_valid && seg_write_q && !kill[seg_host_q]
        && !(cut_hit[seg_host_q] && (seg_class_q == CLASS_CPL));
    cont_tlp_end = cont_valid && seg_open_q && w.cont_end && seg_tlp_end_q;

    // the header goes to the store as soon as it is whole, a 4 DW header may end a beat later
    cont_commit = cont_write && w.cont_dw3;

    for (int h = 0; h < NumHosts; h++) begin
      mid_open[h] = open_q[h] && !(cont_tlp_end && (seg_host_q == HostW'(h)));
      mid_drop[h] = open_drop_q[h] || kill[h] || (cut_hit[h] && (open_class_q[h] == CLASS_CPL));
    end

    // segment starting in this beat
    new_valid = d3_valid_q && w.new_tlp;
    new_host = w.prefix.host;
    new_class = w.prefix.tlp_class;
    is_first = !w.prefix.cont;
    is_null = w.prefix.cont && w.prefix.nullify;
    is_cont = w.prefix.cont && !w.prefix.nullify;

    new_entry = '0;
    new_entry.hdr = d3_hdr_q;
    // the tracker entry of a matched completion, decoded from the link tag as the tracker does
    if (w.lookup) begin
      new_entry.hdr[95:0] = trk_dfr_rsp_hdr[95:0];
      new_entry.trk_idx   = {d3_hdr_q[23], d3_hdr_q[79:72]};
      new_entry.trk_live  = trk_dfr_rsp_live;
    end
    dw0 = new_entry.hdr[31:0];
    new_entry.tlp_class = new_class;
    new_entry.hdr_4dw = w.prefix.hdr_4dw;
    new_entry.length_dw = w.prefix.length_dw;
    new_entry.data_slots = data_slots_of(w.prefix.length_dw);
    new_entry.ro = (new_class == CLASS_CPL) && dw0.attr_ro;
    new_entry.ido = (new_class != CLASS_P) && dw0.attr_ido;
    new_entry.ido_hash = id_hash(new_entry.hdr[63:48]);

    // a whole tlp may pass the open one of its host, unless it is of the same ring
    first_ok = new_valid && is_first && (LeftW'(w.prefix.seg_slots) <= new_entry.data_slots)
        && (w.prefix.seg_end ? !(mid_open[new_host] && (open_class_q[new_host] == new_class))
        : !mid_open[new_host]);
    first_opens = first_ok && !w.prefix.seg_end;
    first_drop = w.host_down || (w.lookup && !trk_dfr_rsp_match) || kill[new_host];
    cont_ok = new_valid && is_cont && mid_open[new_host] && (open_class_q[new_host] == new_class)
        && (LeftW'(w.prefix.seg_slots) <= open_left_q[new_host]);
    null_ok = new_valid && is_null && mid_open[new_host] && (open_class_q[new_host] == new_class);
    proto_err = new_valid && !first_ok && !cont_ok && !null_ok && !(is_null && !mid_open[new_host]);

    new_write = (first_ok && !first_drop) || (cont_ok && !mid_drop[new_host]);
    new_tlp_end = (first_opens || cont_ok) && w.new_end && w.prefix.seg_end;
    new_split = w.prefix.hdr_4dw && !w.dw3_here;
    new_commit = first_ok && !first_drop && !new_split;
    new_commit_entry = new_entry;

    cont_data = d3_beat_q >> (SlotW * w.cont_pos[BeatIdxW-1:0]);
    new_data = d3_beat_q >> (SlotW * w.data_pos[BeatIdxW-1:0]);
    cont_mask = '0;
    for (int k = 0; k < BeatSlots; k++) begin
      if (PosW'(k) < w.cont_n) begin
        cont_mask[SlotW*k+:SlotW] = '1;
      end
    end
  end

  // slot counts of the beat, read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PosW-1:0] cont_count;
  logic [PosW-1:0] new_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cont_count = w.cont_n;
  assign new_count  = w.new_n;

  // read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic lookup_s3;
  /* verilator lint_on UNUSEDSIGNAL */

  assign lookup_s3 = new_valid && w.lookup;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_active_q <= 1'b0;
      seg_open_q <= 1'b0;
      seg_write_q <= 1'b0;
      seg_tlp_end_q <= 1'b0;
      seg_split_q <= 1'b0;
      seg_host_q <= '0;
      seg_class_q <= '0;
    end else if (d2_reset_q) begin
      seg_active_q <= 1'b0;
      seg_write_q  <= 1'b0;
      seg_split_q  <= 1'b0;
    end else if (d3_valid_q) begin
      if (seg_active_q && !w.cont_end) begin
        seg_write_q <= cont_write;
        seg_split_q <= 1'b0;
      end else if (new_valid && !w.new_end) begin
        seg_active_q <= 1'b1;
        seg_open_q <= first_opens || cont_ok;
        seg_write_q <= new_write;
        seg_tlp_end_q <= w.prefix.seg_end;
        seg_split_q <= new_write && is_first && new_split;
        seg_host_q <= new_host;
        seg_class_q <= new_class;
      end else begin
        seg_active_q <= 1'b0;
        seg_write_q  <= 1'b0;
        seg_split_q  <= 1'b0;
      end
    end else if (seg_active_q && (kill[seg_host_q]
        || (cut_hit[seg_host_q] && (seg_class_q == CLASS_CPL)))) begin
      seg_write_q <= 1'b0;
      seg_split_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (d3_valid_q && new_valid && !w.new_end && !(seg_active_q && !w.cont_end)) begin
      seg_entry_q <= new_entry;
    end
  end

  // open tlp per host
  for (genvar h = 0; h < NumHosts; h++) begin : g_open
    logic here;
    assign here = new_valid && (new_host == HostW'(h));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        open_q[h] <= 1'b0;
        open_drop_q[h] <= 1'b0;
        open_class_q[h] <= '0;
        open_left_q[h] <= '0;
      end else if (d2_reset_q) begin
        open_q[h] <= 1'b0;
        open_drop_q[h] <= 1'b0;
      end else if (here && first_opens) begin
        open_q[h] <= !new_tlp_end;
        open_drop_q[h] <= first_drop;
        open_class_q[h] <= new_class;
        open_left_q[h] <= new_entry.data_slots - LeftW'(w.prefix.seg_slots);
      end else if (here && cont_ok) begin
        open_q[h] <= !new_tlp_end;
        open_drop_q[h] <= mid_drop[h];
        open_left_q[h] <= open_left_q[h] - LeftW'(w.prefix.seg_slots);
      end else if (here && null_ok) begin
        open_q[h] <= 1'b0;
        open_drop_q[h] <= 1'b0;
      end else begin
        open_q[h] <= mid_open[h];
        open_drop_q[h] <= mid_drop[h];
      end
    end

  end

  // data, the packer keeps one host's segments in a beat in one class
  for (genvar h = 0; h < NumHosts; h++) begin : g_host
    logic cont_here;
    logic new_here;
    logic hold_valid_q;
    hdr_entry_t hold_q;
    logic [1:0] commits;
    logic emit_valid;
    hdr_entry_t emit_entry;

    assign cont_here = cont_write && (seg_host_q == HostW'(h)) && (w.cont_n != '0);
    assign new_here = new_write && (new_host == HostW'(h)) && (w.new_n != '0);
    assign cut_busy[h] = cont_here || new_here || (commits != '0)
        || (seg_active_q && (seg_host_q == HostW'(h)) && (seg_class_q != CLASS_CPL))
        || (new_valid && (new_host == HostW'(h)) && (new_class != CLASS_CPL) && !w.new_end);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        dfr_eg_data_valid[h] <= 1'b0;
      end else begin
        dfr_eg_data_valid[h] <= cont_here || new_here;
      end
    end

    always_ff @(posedge clk) begin
      if (cont_here || new_here) begin
        dfr_eg_data_class[h] <= cont_here ? seg_class_q : new_class;
        dfr_eg_data_count[h] <= 3'((cont_here ? w.cont_n : '0) + (new_here ? w.new_n : '0));
        if (cont_here) begin
          dfr_eg_data[h] <= (cont_data & cont_mask)
              | (new_here ? new_data << (SlotW * w.cont_n) : '0);
        end else begin
          dfr_eg_data[h] <= new_data;
        end
      end
    end

    // a beat can end one tlp and carry a whole short one, the second waits a cycle
    assign commits = {
      new_commit && (new_host == HostW'(h)), cont_commit && (seg_host_q == HostW'(h))
    };

    always_comb begin
      emit_valid = hold_valid_q || (commits != '0);
      if (hold_valid_q) begin
        emit_entry = hold_q;
      end else if (commits[0]) begin
        emit_entry = cont_entry;
      end else begin
        emit_entry = new_commit_entry;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_valid_q <= 1'b0;
        dfr_eg_hdr_valid[h] <= 1'b0;
      end else begin
        hold_valid_q <= hold_valid_q ? (commits != '0) : (commits == 2'b11);
        dfr_eg_hdr_valid[h] <= emit_valid;
      end
    end

    always_ff @(posedge clk) begin
      if (hold_valid_q && commits[0]) begin
        hold_q <= cont_entry;
      end else if ((hold_valid_q && commits[1]) || (commits == 2'b11)) begin
        hold_q <= new_commit_entry;
      end
      if (emit_valid) begin
        dfr_eg_hdr[h] <= emit_entry;
      end
    end

    assign cpl_emit[h] = emit_valid && (emit_entry.tlp_class == CLASS_CPL);

    // data written for a tlp that ends early or is cut by a link reset is taken back
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        dfr_eg_abort[h] <= 1'b0;
      end else begin
        dfr_eg_abort[h] <= (d2_reset_q && ((open_q[h] && !open_drop_q[h])
            || (seg_active_q && seg_write_q && (seg_host_q == HostW'(h))))) || kill[h]
            || (null_ok && (new_host == HostW'(h)) && !mid_drop[h]) || cut_abort[h];
      end
    end
  end

  // credit return, counted per host and class and sent one tlp a cycle
  logic [NumRel-1:0] rel_add;
  logic [NumRel-1:0][DataSlotsW-1:0] rel_add_slots;
  logic [NumRel-1:0] rel_add2;
  logic [NumRel-1:0][DataSlotsW-1:0] rel_add2_slots;
  logic [NumRel-1:0][RelHdrW-1:0] rel_hdrs_q;
  logic [NumRel-1:0][RelSlotW-1:0] rel_slots_q;
  logic [RelIdxW-1:0] rel_turn_q;
  logic rel_pick;
  logic [RelIdxW-1:0] rel_idx;
  logic [DataSlotsW-1:0] rel_take;
  logic [HostW-1:0] rel_host;
  logic [ClassW-1:0] rel_class;

  always_comb begin
    rel_add = '0;
    rel_add_slots = '0;
    rel_add2 = '0;
    rel_add2_slots = '0;
    for (int h = 0; h < NumHosts; h++) begin
      for (int c = 0; c < NumClasses; c++) begin
        if (kill[h] && seg_split_q && (seg_host_q == HostW'(h)) && (seg_class_q == ClassW'(c)))
        begin
          rel_add[h*NumClasses+c] = 1'b1;
          rel_add_slots[h*NumClasses+c] = seg_entry_q.data_slots;
        end
        if (first_ok && first_drop && (new_host == HostW'(h)) && (new_class == ClassW'(c))) begin
          rel_add2[h*NumClasses+c] = 1'b1;
          rel_add2_slots[h*NumClasses+c] = new_entry.data_slots;
        end
      end
    end

    rel_pick  = 1'b0;
    rel_idx   = '0;
    rel_host  = '0;
    rel_class = '0;
    for (int i = NumRel - 1; i >= 0; i--) begin
      if (rel_hdrs_q[i] != '0) begin
        rel_pick  = 1'b1;
        rel_idx   = RelIdxW'(i);
        rel_host  = HostW'(i / NumClasses);
        rel_class = ClassW'(i % NumClasses);
      end
    end
    for (int i = NumRel - 1; i >= 0; i--) begin
      if ((rel_hdrs_q[i] != '0) && (RelIdxW'(i) >= rel_turn_q)) begin
        rel_idx   = RelIdxW'(i);
        rel_host  = HostW'(i / NumClasses);
        rel_class = ClassW'(i % NumClasses);
      end
    end
    rel_take = (rel_slots_q[rel_idx] > RelSlotW'(MaxPayloadDw / 4)) ? DataSlotsW'(MaxPayloadDw / 4)
        : DataSlotsW'(rel_slots_q[rel_idx]);
    if (rel_hdrs_q[rel_idx] == RelHdrW'(1)) begin
      rel_take = DataSlotsW'(rel_slots_q[rel_idx]);
    end
  end

  for (genvar i = 0; i < NumRel; i++) begin : g_rel
    logic taken;
    assign taken = rel_pick && (rel_idx == RelIdxW'(i));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rel_hdrs_q[i]  <= '0;
        rel_slots_q[i] <= '0;
      end else if (old_link) begin
        rel_hdrs_q[i]  <= '0;
        rel_slots_q[i] <= '0;
      end else begin
        rel_hdrs_q[i] <= rel_hdrs_q[i] + RelHdrW'(rel_add[i]) + RelHdrW'(rel_add2[i])
            - RelHdrW'(taken);
        rel_slots_q[i] <= rel_slots_q[i] + RelSlotW'(rel_add_slots[i])
            + RelSlotW'(rel_add2_slots[i]) - (taken ? RelSlotW'(rel_take) : '0);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_turn_q <= '0;
      dfr_cm_rel_valid <= 1'b0;
      dfr_proto_err <= 1'b0;
    end else begin
      if (rel_pick) begin
        rel_turn_q <= (rel_idx == RelIdxW'(NumRel - 1)) ? '0 : rel_idx + 1'b1;
      end
      dfr_cm_rel_valid <= rel_pick && !old_link;
      dfr_proto_err <= proto_err && !old_link;
    end
  end

  always_ff @(posedge clk) begin
    if (rel_pick) begin
      dfr_cm_rel_host  <= rel_host;
      dfr_cm_rel_class <= rel_class;
      dfr_cm_rel_slots <= rel_take;
    end
  end

  // control and management slots, kept in order with the tlps around them
  logic [SlotPayloadW-1:0] message_payload;

  assign message_payload = SlotPayloadW'(slot_of(d3_beat_q, w.prefix_pos) >> PrefixW);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dfr_hs_ctrl_valid <= 1'b0;
      dfr_mg_valid <= 1'b0;
    end else begin
      dfr_hs_ctrl_valid <= d3_valid_q && w.new_ctrl && !old_link;
      dfr_mg_valid <= d3_valid_q && w.new_mgmt && !old_link;
    end
  end

  always_ff @(posedge clk) begin
    if (d3_valid_q && w.new_ctrl) begin
      dfr_hs_ctrl.host <= w.prefix.host;
      dfr_hs_ctrl.payload <= message_payload;
    end
    if (d3_valid_q && w.new_mgmt) begin
      dfr_mg_msg.is_resp <= w.prefix.tlp_class[0];
      dfr_mg_msg.payload <= message_payload;
    end
  end

endmodule
