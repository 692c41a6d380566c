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
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                 trk_dfr_rsp_valid,
    input  logic                 trk_dfr_rsp_match,
    input  tlp_hdr_t             trk_dfr_rsp_hdr,
    /* verilator lint_on UNUSEDSIGNAL */

    // credits of dropped tlps
    output logic                  dfr_cm_rel_valid,
    output logic [     HostW-1:0] dfr_cm_rel_host,
    output logic [    ClassW-1:0] dfr_cm_rel_class,
    output logic [DataSlotsW-1:0] dfr_cm_rel_slots,

    // control and management slots
    output logic      dfr_hs_ctrl_valid,
    output ctrl_msg_t dfr_hs_ctrl,
    output logic      dfr_mg_valid,
    output mgmt_msg_t dfr_mg_msg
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

    new_hdr3 = parse.prefix.hdr_4dw && (free_pos == PosW'(BeatSlots - 1));
    parse.dw3_here = parse.prefix.hdr_4dw && !new_hdr3;
    parse.data_pos = free_pos + PosW'(1) + PosW'(parse.dw3_here);
    new_slots = data_slots_of(parse.prefix.length_dw);
    parse.new_n = (parse.data_pos >= PosW'(BeatSlots)) ? '0 :
        min_pos(new_slots, PosW'(BeatSlots) - parse.data_pos);
    new_left = new_slots - LeftW'(parse.new_n);
    parse.new_end = !new_hdr3 && (new_left == '0);
    parse.host_down = !hs_ctrl[parse.prefix.host].up && !(host_up_seen_q[parse.prefix.host]
        && hs_ctrl[parse.prefix.host].up_armed && (parse.prefix.tlp_class != CLASS_CPL));
    parse.lookup = lrx_dfr_valid && parse.new_tlp && !parse.host_down
        && (parse.prefix.tlp_class == CLASS_CPL);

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

  /* verilator lint_on UNUSEDSIGNAL */
  assign pad_from = parse.end_pos;

  // completions are looked up at once, the answer meets the beat in stage 2
  assign dfr_trk_req_valid = parse.lookup && !link_reset;
  assign dfr_trk_req_host = parse.prefix.host;
  assign dfr_trk_req_hdr = new_hdr;

  // stages 1 and 2
  logic d1_valid_q;
  logic d2_valid_q;
  parse_t d1_parse_q;
  parse_t d2_parse_q;
  logic [BeatW-1:0] d1_beat_q;
  logic [BeatW-1:0] d2_beat_q;
  tlp_hdr_t d1_hdr_q;
  tlp_hdr_t d2_hdr_q;
  logic d1_reset_q;
  logic d2_reset_q;
  logic old_link;

  // beats already looked up finish, the beat of the reset cycle is dropped
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d1_valid_q <= 1'b0;
      d2_valid_q <= 1'b0;
      d1_reset_q <= 1'b0;
      d2_reset_q <= 1'b0;
    end else begin
      d1_valid_q <= lrx_dfr_valid && !link_reset;
      d2_valid_q <= d1_valid_q;
      d1_reset_q <= link_reset;
      d2_reset_q <= d1_reset_q;
    end
  end

  // credit returns and messages of the old link are dropped
  assign old_link = link_reset || d1_reset_q;

  always_ff @(posedge clk) begin
    if (lrx_dfr_valid) begin
      d1_parse_q <= parse;
      d1_beat_q  <= lrx_dfr_beat;
      d1_hdr_q   <= new_hdr;
    end
    if (d1_valid_q) begin
      d2_parse_q <= d1_parse_q;
      d2_beat_q  <= d1_beat_q;
      d2_hdr_q   <= d1_hdr_q;
    end
  end

  // stage 2, store writes
  logic seg_active_q;
  logic seg_drop_q;
  logic [HostW-1:0] seg_host_q;
  hdr_entry_t seg_entry_q;

  /* verilator lint_off UNUSEDSIGNAL */

  parse_t w;

  /* verilator lint_on UNUSEDSIGNAL */
  hdr_entry_t new_entry;
  logic new_drop;
  logic cont_valid;
  logic cont_commit;
  logic cont_release;
  logic new_commit;
  logic new_release;
  logic [BeatW-1:0] cont_data;
  logic [BeatW-1:0] new_data;
  logic [BeatW-1:0] cont_mask;
  hdr_entry_t cont_entry;
  logic [DwW-1:0] cont_dw3_word;

  function automatic logic [IdoHashW-1:0] id_hash(input logic [15:0] id);
    return id[15:12] ^ id[11:8] ^ id[7:4] ^ id[3:0];
  endfunction

  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    tlp_dw0_t dw0;
    /* verilator lint_on UNUSEDSIGNAL */
    w = d2_parse_q;
    cont_valid = d2_valid_q && seg_active_q;

    cont_dw3_word = DwW'(slot_of(d2_beat_q, w.cont_pos - PosW'(1)));
    cont_entry = seg_entry_q;
    if (w.cont_dw3) begin
      cont_entry.hdr[127:96] = cont_dw3_word;
    end
    cont_commit = cont_valid && w.cont_end && !seg_drop_q;
    cont_release = cont_valid && w.cont_end && seg_drop_q;

    new_entry = '0;
    new_entry.hdr = d2_hdr_q;
    if (w.lookup) begin
      new_entry.hdr[95:0] = trk_dfr_rsp_hdr[95:0];
    end
    dw0 = new_entry.hdr[31:0];
    new_entry.tlp_class = w.prefix.tlp_class;
    new_entry.hdr_4dw = w.prefix.hdr_4dw;
    new_entry.length_dw = w.prefix.length_dw;
    new_entry.data_slots = data_slots_of(w.prefix.length_dw);
    new_entry.ro = (w.prefix.tlp_class == CLASS_CPL) && dw0.attr_ro;
    new_entry.ido = (w.prefix.tlp_class != CLASS_P) && dw0.attr_ido;
    new_entry.ido_hash = id_hash(new_entry.hdr[63:48]);
    new_drop = w.host_down || (w.lookup && !trk_dfr_rsp_match);
    new_commit = d2_valid_q && w.new_tlp && w.new_end && !new_drop;
    new_release = d2_valid_q && w.new_tlp && w.new_end && new_drop;

    cont_data = d2_beat_q >> (SlotW * w.cont_pos[BeatIdxW-1:0]);
    new_data = d2_beat_q >> (SlotW * w.data_pos[BeatIdxW-1:0]);
    cont_mask = '0;
    for (int k = 0; k < BeatSlots; k++) begin
      if (PosW'(k) < w.cont_n) begin
        cont_mask[SlotW*k+:SlotW] = '1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_active_q <= 1'b0;
      seg_drop_q   <= 1'b0;
      seg_host_q   <= '0;
    end else if (d2_reset_q) begin
      seg_active_q <= 1'b0;
    end else if (d2_valid_q) begin
      if (seg_active_q && !w.cont_end) begin
        seg_active_q <= 1'b1;
      end else if (w.new_tlp && !w.new_end) begin
        seg_active_q <= 1'b1;
        seg_drop_q   <= new_drop;
        seg_host_q   <= w.prefix.host;
      end else begin
        seg_active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (d2_valid_q) begin
      if (seg_active_q && !w.cont_end) begin
        seg_entry_q <= cont_entry;
      end else if (w.new_tlp && !w.new_end) begin
        seg_entry_q <= new_entry;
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

    assign cont_here = cont_valid && !seg_drop_q && (seg_host_q == HostW'(h)) && (w.cont_n != '0);
    assign new_here = d2_valid_q && w.new_tlp && !new_drop && (w.prefix.host == HostW'(h))
        && (w.new_n != '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        dfr_eg_data_valid[h] <= 1'b0;
      end else begin
        dfr_eg_data_valid[h] <= cont_here || new_here;
      end
    end

    always_ff @(posedge clk) begin
      if (cont_here || new_here) begin
        dfr_eg_data_class[h] <= cont_here ? seg_entry_q.tlp_class : w.prefix.tlp_class;
        dfr_eg_data_count[h] <= 3'((cont_here ? w.cont_n : '0) + (new_here ? w.new_n : '0));
        if (cont_here) begin
          dfr_eg_data[h] <= (cont_data & cont_mask)
              | (new_here ? new_data << (SlotW * w.cont_n) : '0);
        end else begin
          dfr_eg_data[h] <= new_data;
        end
      end
    end

    // a beat can end one tlp and carry a whole header-only one, the second waits a cycle
    assign commits = {
      new_commit && (w.prefix.host == HostW'(h)), cont_commit && (seg_host_q == HostW'(h))
    };

    always_comb begin
      emit_valid = hold_valid_q || (commits != '0);
      if (hold_valid_q) begin
        emit_entry = hold_q;
      end else if (commits[0]) begin
        emit_entry = cont_entry;
      end else begin
        emit_entry = new_entry;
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
        hold_q <= new_entry;
      end
      if (emit_valid) begin
        dfr_eg_hdr[h] <= emit_entry;
      end
    end

    // the segment cut by a link reset loses the data it has written
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        dfr_eg_abort[h] <= 1'b0;
      end else begin
        dfr_eg_abort[h] <= d2_reset_q && seg_active_q && !seg_drop_q && (seg_host_q == HostW'(h));
      end
    end
  end

  // credit return for dropped tlps
  logic rel_hold_valid_q;
  logic [HostW-1:0] rel_hold_host_q;
  logic [ClassW-1:0] rel_hold_class_q;
  logic [DataSlotsW-1:0] rel_hold_slots_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_hold_valid_q <= 1'b0;
      dfr_cm_rel_valid <= 1'b0;
    end else begin
      rel_hold_valid_q <= !old_link && (rel_hold_valid_q ? (cont_release || new_release)
          : (cont_release && new_release));
      dfr_cm_rel_valid <= !old_link && (rel_hold_valid_q || cont_release || new_release);
    end
  end

  always_ff @(posedge clk) begin
    if (rel_hold_valid_q) begin
      dfr_cm_rel_host  <= rel_hold_host_q;
      dfr_cm_rel_class <= rel_hold_class_q;
      dfr_cm_rel_slots <= rel_hold_slots_q;
    end else if (cont_release) begin
      dfr_cm_rel_host  <= seg_host_q;
      dfr_cm_rel_class <= seg_entry_q.tlp_class;
      dfr_cm_rel_slots <= seg_entry_q.data_slots;
    end else begin
      dfr_cm_rel_host  <= w.prefix.host;
      dfr_cm_rel_class <= w.prefix.tlp_class;
      dfr_cm_rel_slots <= new_entry.data_slots;
    end
    if (rel_hold_valid_q ? cont_release : (cont_release && new_release)) begin
      rel_hold_host_q  <= rel_hold_valid_q ? seg_host_q : w.prefix.host;
      rel_hold_class_q <= rel_hold_valid_q ? seg_entry_q.tlp_class : w.prefix.tlp_class;
      rel_hold_slots_q <= rel_hold_valid_q ? seg_entry_q.data_slots : new_entry.data_slots;
    end else if (rel_hold_valid_q && new_release) begin
      rel_hold_host_q  <= w.prefix.host;
      rel_hold_class_q <= w.prefix.tlp_class;
      rel_hold_slots_q <= new_entry.data_slots;
    end
  end

  // control and management slots, kept in order with the tlps around them
  logic [SlotPayloadW-1:0] message_payload;

  assign message_payload = SlotPayloadW'(slot_of(d2_beat_q, w.prefix_pos) >> PrefixW);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dfr_hs_ctrl_valid <= 1'b0;
      dfr_mg_valid <= 1'b0;
    end else begin
      dfr_hs_ctrl_valid <= d2_valid_q && w.new_ctrl && !old_link;
      dfr_mg_valid <= d2_valid_q && w.new_mgmt && !old_link;
    end
  end

  always_ff @(posedge clk) begin
    if (d2_valid_q && w.new_ctrl) begin
      dfr_hs_ctrl.host <= w.prefix.host;
      dfr_hs_ctrl.payload <= message_payload;
    end
    if (d2_valid_q && w.new_mgmt) begin
      dfr_mg_msg.is_resp <= w.prefix.tlp_class[0];
      dfr_mg_msg.payload <= message_payload;
    end
  end

endmodule
