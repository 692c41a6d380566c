module lbn_rx_tb;
  import lbn_pkg::*;
  timeunit 1ns; timeprecision 1ps;

  localparam int Seed = 2718;
  localparam int Watchdog = 400_000;
  localparam int NumItems = 3000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic link_reset = 1'b0;
  always #1 clk = !clk;

  host_ctrl_t [NumHosts-1:0] hs_ctrl;
  ring_cfg_t cfg_ring;
  logic lrx_dfr_valid;
  logic [BeatW-1:0] lrx_dfr_beat;
  logic [BeatIdxW-1:0] lrx_dfr_beat_idx;
  logic [NumHosts-1:0] dfr_eg_data_valid;
  logic [NumHosts-1:0][ClassW-1:0] dfr_eg_data_class;
  logic [NumHosts-1:0][2:0] dfr_eg_data_count;
  logic [NumHosts-1:0][BeatW-1:0] dfr_eg_data;
  logic [NumHosts-1:0] dfr_eg_hdr_valid;
  hdr_entry_t [NumHosts-1:0] dfr_eg_hdr;
  logic [NumHosts-1:0] dfr_eg_abort;
  logic [NumHosts-1:0] eg_dfr_ready;
  logic dfr_trk_req_valid;
  logic [HostW-1:0] dfr_trk_req_host;
  tlp_hdr_t dfr_trk_req_hdr;
  logic trk_dfr_rsp_valid;
  logic trk_dfr_rsp_match;
  tlp_hdr_t trk_dfr_rsp_hdr;
  logic trk_dfr_rsp_live;
  logic dfr_trk_req_open;
  logic dfr_trk_req_split;
  logic [NumHosts-1:0] dfr_trk_end;
  logic dfr_trk_null_valid;
  logic [HostW-1:0] dfr_trk_null_host;
  logic [NumHosts-1:0] trk_dfr_cut;
  logic dfr_cm_rel_valid;
  logic [HostW-1:0] dfr_cm_rel_host;
  logic [ClassW-1:0] dfr_cm_rel_class;
  logic [DataSlotsW-1:0] dfr_cm_rel_slots;
  logic dfr_hs_ctrl_valid;
  ctrl_msg_t dfr_hs_ctrl;
  logic dfr_mg_valid;
  mgmt_msg_t dfr_mg_msg;
  logic dfr_proto_err;
  int proto_errs = 0;
  int discontinued = 0;
  logic [NumHosts-1:0] host_egr_data_discontinue;

  logic [NumHosts-1:0] ing_eg_ur_valid;
  logic [NumHosts-1:0] eg_ing_ur_ready;
  tlp_hdr_t [NumHosts-1:0] ing_eg_ur_hdr;
  logic [NumHosts-1:0] trk_eg_ca_valid;
  logic [NumHosts-1:0] eg_trk_ca_ready;
  tlp_hdr_t [NumHosts-1:0] trk_eg_ca_hdr;
  logic [NumHosts-1:0][TrkIdxW-1:0] trk_eg_ca_idx;
  logic [NumHosts-1:0] trk_eg_ca_follows;
  logic [NumHosts-1:0] ing_eg_alloc_valid;
  logic [NumHosts-1:0][TrkIdxW-1:0] trk_eg_alloc_idx;
  logic [NumHosts-1:0] host_egr_hdr_valid;
  logic [NumHosts-1:0] host_egr_hdr_ready;
  tlp_hdr_t [NumHosts-1:0] host_egr_hdr;
  logic [NumHosts-1:0] host_egr_data_valid;
  logic [NumHosts-1:0] host_egr_data_ready;
  logic [NumHosts-1:0][PortDataW-1:0] host_egr_data;
  logic [NumHosts-1:0] host_egr_data_last;
  logic [NumHosts-1:0][NumClasses-1:0] host_egr_cred_hdr_inc;
  logic [NumHosts-1:0][NumClasses-1:0][PortCredIncW-1:0] host_egr_cred_data_inc;
  logic [NumHosts-1:0][NumClasses-1:0][PortCredHdrW-1:0] host_egr_cred_hdr_init;
  logic [NumHosts-1:0][NumClasses-1:0][PortCredDataW-1:0] host_egr_cred_data_init;
  logic [NumHosts-1:0] host_link_up;
  logic [NumHosts-1:0] eg_cm_rel_valid;
  logic [NumHosts-1:0][ClassW-1:0] eg_cm_rel_class;
  logic [NumHosts-1:0][DataSlotsW-1:0] eg_cm_rel_slots;
  logic [NumHosts-1:0][RingHdrW-1:0] eg_cm_cpl_free_hdr;
  logic [NumHosts-1:0][RingSlotW:0] eg_cm_cpl_free_data;
  logic [NumHosts-1:0] eg_hs_empty;

  logic [NumHosts-1:0][NumClasses-1:0][RingHdrW-1:0] free_hdr_peek;
  logic [NumHosts-1:0][NumClasses-1:0][RingSlotW:0] free_data_peek;

  lbn_deframer u_deframer (.*);

  for (genvar h = 0; h < NumHosts; h++) begin : g_host
    lbn_egress #(
        .HOST_ID(h)
    ) u_egress (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .link_reset             (link_reset),
        .cfg_ring               (cfg_ring),
        .hs_ctrl                (hs_ctrl[h]),
        .dfr_eg_data_valid      (dfr_eg_data_valid[h]),
        .dfr_eg_data_class      (dfr_eg_data_class[h]),
        .dfr_eg_data_count      (dfr_eg_data_count[h]),
        .dfr_eg_data            (dfr_eg_data[h]),
        .dfr_eg_hdr_valid       (dfr_eg_hdr_valid[h]),
        .dfr_eg_hdr             (dfr_eg_hdr[h]),
        .dfr_eg_abort           (dfr_eg_abort[h]),
        .eg_dfr_ready           (eg_dfr_ready[h]),
        .ing_eg_ur_valid        (ing_eg_ur_valid[h]),
        .eg_ing_ur_ready        (eg_ing_ur_ready[h]),
        .ing_eg_ur_hdr          (ing_eg_ur_hdr[h]),
        .trk_eg_ca_valid        (trk_eg_ca_valid[h]),
        .eg_trk_ca_ready        (eg_trk_ca_ready[h]),
        .trk_eg_ca_hdr          (trk_eg_ca_hdr[h]),
        .trk_eg_ca_idx          (trk_eg_ca_idx[h]),
        .trk_eg_ca_follows      (trk_eg_ca_follows[h]),
        .host_egr_hdr_valid     (host_egr_hdr_valid[h]),
        .host_egr_hdr_ready     (host_egr_hdr_ready[h]),
        .host_egr_hdr           (host_egr_hdr[h]),
        .host_egr_data_valid    (host_egr_data_valid[h]),
        .host_egr_data_ready    (host_egr_data_ready[h]),
        .host_egr_data          (host_egr_data[h]),
        .host_egr_data_last     (host_egr_data_last[h]),
        .host_egr_data_discontinue(host_egr_data_discontinue[h]),
        .host_egr_cred_hdr_inc  (host_egr_cred_hdr_inc[h]),
        .host_egr_cred_data_inc (host_egr_cred_data_inc[h]),
        .host_egr_cred_hdr_init (host_egr_cred_hdr_init[h]),
        .host_egr_cred_data_init(host_egr_cred_data_init[h]),
        .host_link_up           (host_link_up[h]),
        .host_hot_reset         (1'b0),
        .eg_cm_rel_valid        (eg_cm_rel_valid[h]),
        .eg_cm_rel_class        (eg_cm_rel_class[h]),
        .eg_cm_rel_slots        (eg_cm_rel_slots[h]),
        .eg_cm_cpl_free_hdr     (eg_cm_cpl_free_hdr[h]),
        .eg_cm_cpl_free_data    (eg_cm_cpl_free_data[h]),
        .eg_hs_empty            (eg_hs_empty[h])
    );

    assign free_hdr_peek[h]  = u_egress.st_free_hdr;
    assign free_data_peek[h] = u_egress.st_free_data;
  end

  // items of the slot stream
  typedef enum int {
    IT_TLP,
    IT_CTRL,
    IT_MGMT
  } item_kind_e;

  typedef struct {
    item_kind_e  kind;
    int          host;
    int          cls;
    bit          hdr_4dw;
    int          len_dw;
    tlp_hdr_t    hdr;
    tlp_hdr_t    out_hdr;
    bit          drop;
    bit          local_cpl;
    bit          nullified;
    bit          split;
    bit          directed;
    bit          cut;
    bit          marker;
    int          seq;
    logic [95:0] payload;
    int          beat;
    int          last_beat;
    logic [31:0] data[$];
    bit          live_set;
    bit          live;
    tlp_hdr_t    ahead[$];
  } item_t;

  item_t expected[NumHosts][$];
  item_t cpl_local[NumHosts][$];
  item_t messages[$];
  int host_seq[NumHosts];
  bit p_done[NumHosts][int];
  int p_order[NumHosts][$];
  longint cycle = 0;
  int delivered[NumHosts];
  int dropped_count[NumHosts][NumClasses];
  int dropped_slots[NumHosts][NumClasses];
  int got_drop_count[NumHosts][NumClasses];
  int got_drop_slots[NumHosts][NumClasses];
  int exp_rel_count[NumHosts][NumClasses];
  int exp_rel_slots[NumHosts][NumClasses];
  int got_rel_count[NumHosts][NumClasses];
  int got_rel_slots[NumHosts][NumClasses];
  int lookups_pending[$];
  int lookup_match[$];
  tlp_hdr_t lookup_hdr[$];
  int credit_hdr[NumHosts][NumClasses];
  int credit_data[NumHosts][NumClasses];
  bit credit_infinite_hdr[NumHosts][NumClasses];
  bit credit_infinite_data[NumHosts][NumClasses];
  int return_hdr[NumHosts][NumClasses];
  int return_data[NumHosts][NumClasses];
  int latency = -1;
  int link_hdr_used[NumHosts][NumClasses];
  int link_data_used[NumHosts][NumClasses];
  int link_hdr_limit[NumClasses];
  int link_data_limit[NumClasses];
  int reset_beat = -1;
  longint reset_cycle = -1;
  bit port_hold = 1'b0;
  bit credit_hold[NumHosts][NumClasses];
  bit quiet_after_reset = 1'b0;
  bit in_hand[NumHosts];
  int aborts = 0;
  bit cut_watch = 1'b0;
  int cut_aborts[NumHosts];
  item_t stale_pnp[NumHosts][$];
  bit port_log_on = 1'b0;
  bit down_cut_ok = 1'b0;
  bit loss_phase = 1'b0;
  int loss_aborts = 0;
  tlp_hdr_t port_log[NumHosts][$];

  function automatic void fail(input string reason);
    $display("FAIL lbn_rx_tb: %s (cycle %0d)", reason, cycle);
    $fatal(1, reason);
  endfunction

  function automatic int slots_of(input int len_dw);
    return (len_dw + 3) / 4;
  endfunction

  // tlp headers with random fields, relaxed ordering and id ordering off
  function automatic tlp_hdr_t random_hdr(input int cls, input bit hdr_4dw, input int len_dw);
    tlp_hdr_t hdr;
    tlp_dw0_t dw0;
    hdr = {$urandom, $urandom, $urandom, $urandom};
    if (!hdr_4dw) hdr[127:96] = '0;
    dw0 = hdr[31:0];
    if (len_dw != 0) dw0.fmt = hdr_4dw ? FmtData4Dw : FmtData3Dw;
    else dw0.fmt = hdr_4dw ? FmtNoData4Dw : FmtNoData3Dw;
    dw0.tlp_type = (cls == CLASS_CPL) ? TypeCpl : TypeMem;
    dw0.length = LenW'(len_dw);
    dw0.attr_ro = 1'b0;
    dw0.attr_ido = 1'b0;
    hdr[31:0] = dw0;
    if (cls == CLASS_CPL) hdr = with_tag(hdr, TagBase + $urandom_range(0, TrkEntries - 1));
    return hdr;
  endfunction

  // link tag of a completion, 256 + tracker entry
  function automatic tlp_hdr_t with_tag(input tlp_hdr_t hdr, input int tag);
    hdr[23] = tag[9];
    hdr[19] = tag[8];
    hdr[79:72] = tag[7:0];
    return hdr;
  endfunction

  function automatic int entry_of(input tlp_hdr_t link_hdr);
    return int'({link_hdr[23], link_hdr[79:72]});
  endfunction

  // a local completion with the requester ID and tag of a completion at the port
  function automatic tlp_hdr_t abort_for(input tlp_hdr_t cpl_out);
    tlp_hdr_t hdr;
    hdr = random_hdr(CLASS_CPL, 1'b0, 0);
    hdr[95:80] = cpl_out[95:80];
    hdr[79:72] = cpl_out[79:72];
    hdr[23] = cpl_out[23];
    hdr[19] = cpl_out[19];
    return hdr;
  endfunction

  // slot stream built from the packer rules
  logic [SlotW-1:0] slots[$];
  bit beat_prefix;
  int beat_owner[NumHosts];
  int cur_slot;

  function automatic void new_beat();
    beat_prefix = 1'b0;
    for (int h = 0; h < NumHosts; h++) beat_owner[h] = -1;
  endfunction

  function automatic void put_slot(input logic [SlotW-1:0] s, input int host, input int cls,
                                   input bit is_prefix);
    if (cur_slot % BeatSlots == 0) new_beat();
    if (cur_slot % FlitSlots == 0) begin
      slots.push_back({$urandom, $urandom, $urandom, $urandom});
      cur_slot++;
    end
    slots.push_back(s);
    cur_slot++;
    if (host >= 0) beat_owner[host] = cls;
    if (is_prefix) beat_prefix = 1'b1;
  endfunction

  function automatic void pad_beat();
    while (cur_slot % BeatSlots != 0) put_slot('0, -1, 0, 1'b0);
  endfunction

  function automatic void pad_flit();
    while (cur_slot % FlitSlots != 0) put_slot('0, -1, 0, 1'b0);
  endfunction

  function automatic void start_segment(input int host, input int cls);
    if (cur_slot % BeatSlots == 0) new_beat();
    if (beat_prefix || (host >= 0 && beat_owner[host] != -1 && beat_owner[host] != cls)) pad_beat();
  endfunction

  int prefix_beat;

  // cut-through segments: the open tlp of each host and the rates of the phase
  int seg_pct = 0;
  int null_pct = 0;
  int err_pct = 0;
  int open_idx[NumHosts] = '{default: -1};
  int open_sent[NumHosts];
  int exp_proto_errs = 0;
  int null_count[NumHosts][NumClasses];
  int null_slots[NumHosts][NumClasses];
  int segments = 0;
  int nullifies = 0;
  // completions the tracker cuts after their first segment, and what the tracker is told
  int cut_pct = 0;
  int cuts_sent = 0;
  bit bad_cpl_beat[int];
  logic [NumHosts-1:0] end_seen[int];
  int null_seen[int];
  longint cut_due[NumHosts][$];
  bit cut_gap[NumHosts];

  function automatic logic [SlotW-1:0] data_slot(input item_t it, input int j);
    logic [SlotW-1:0] s;
    s = '0;
    for (int k = 0; k < 4; k++) if (4 * j + k < it.len_dw) s[32*k+:32] = it.data[4*j+k];
    return s;
  endfunction

  // next segment of the host's open tlp: some of its data, the rest of it, or a nullify
  function automatic void emit_cont(input int h, input bit final_seg);
    prefix_t p;
    int idx;
    int left;
    int k;
    idx = open_idx[h];
    left = slots_of(gen_items[idx].len_dw) - open_sent[h];
    p = '0;
    p.kind = PFX_TLP;
    p.host = HostW'(h);
    p.tlp_class = ClassW'(gen_items[idx].cls);
    p.cont = 1'b1;
    // a cut lands before the next segment, two beats after the tracker saw the first
    if (cut_gap[h]) begin
      cut_gap[h] = 1'b0;
      pad_beat();
      repeat (2 * BeatSlots) put_slot('0, -1, 0, 1'b0);
      pad_beat();
    end
    start_segment(h, gen_items[idx].cls);
    if ($urandom_range(0, 99) < null_pct) begin
      p.nullify = 1'b1;
      put_slot({96'd0, p}, h, gen_items[idx].cls, 1'b1);
      gen_items[idx].nullified = 1'b1;
      gen_items[idx].marker = 1'b1;
      gen_items[idx].last_beat = (slots.size() - 1) / BeatSlots;
      open_idx[h] = -1;
      nullifies++;
      return;
    end
    k = final_seg ? left : $urandom_range(0, left);
    p.seg_end = (k == left);
    p.seg_slots = SegSlotsW'(k);
    put_slot({96'd0, p}, h, gen_items[idx].cls, 1'b1);
    for (int j = 0; j < k; j++) put_slot(data_slot(gen_items[idx], open_sent[h] + j), h,
                                         gen_items[idx].cls, 1'b0);
    open_sent[h] += k;
    segments++;
    if (p.seg_end) begin
      gen_items[idx].last_beat = (slots.size() - 1) / BeatSlots;
      open_idx[h] = -1;
    end else begin
      pad_beat();
    end
  endfunction

  // a segment the receiver must count and drop: a continuation for a host with nothing open,
  // or one naming another class than the open tlp; a stray nullify is dropped without a count
  function automatic void emit_bad_segment();
    prefix_t p;
    int h;
    int k;
    h = $urandom_range(0, NumHosts - 1);
    p = '0;
    p.kind = PFX_TLP;
    p.host = HostW'(h);
    p.cont = 1'b1;
    if (open_idx[h] < 0 && $urandom_range(0, 2) == 0) begin
      p.nullify = 1'b1;
      p.tlp_class = ClassW'($urandom_range(0, NumClasses - 1));
      start_segment(h, p.tlp_class);
      put_slot({96'd0, p}, h, p.tlp_class, 1'b1);
      if (p.tlp_class == CLASS_CPL) bad_cpl_beat[(slots.size() - 1) / BeatSlots] = 1'b1;
      return;
    end
    if (open_idx[h] < 0) p.tlp_class = ClassW'($urandom_range(0, NumClasses - 1));
    else p.tlp_class = ClassW'((gen_items[open_idx[h]].cls + $urandom_range(1, 2)) % NumClasses);
    k = $urandom_range(0, 3);
    p.seg_end = 1'b1;
    p.seg_slots = SegSlotsW'(k);
    start_segment(h, p.tlp_class);
    put_slot({96'd0, p}, h, p.tlp_class, 1'b1);
    if (p.tlp_class == CLASS_CPL) begin
      bad_cpl_beat[(slots.size() - 1) / BeatSlots] = 1'b1;
      bad_cpl_beat[(slots.size() - 1) / BeatSlots + 1] = 1'b1;
    end
    for (int j = 0; j < k; j++) put_slot({$urandom, $urandom, $urandom, $urandom}, h, p.tlp_class,
                                         1'b0);
    exp_proto_errs++;
  endfunction

  function automatic void emit_item(inout item_t it);
    prefix_t p;
    int first;
    p = '0;
    p.host = HostW'(it.host);
    if (it.kind == IT_TLP) begin
      p.kind = PFX_TLP;
      p.tlp_class = ClassW'(it.cls);
      p.hdr_4dw = it.hdr_4dw;
      p.length_dw = LenW'(it.len_dw);
      p.seg_end = 1'b1;
      p.seg_slots = SegSlotsW'(slots_of(it.len_dw));
      first = slots_of(it.len_dw);
      // posted and completion tlps may open, one per host, the rest of the tlp follows later
      if (it.cls != CLASS_NP && it.len_dw != 0 && open_idx[it.host] < 0
          && $urandom_range(0, 99) < seg_pct) begin
        first = $urandom_range(0, slots_of(it.len_dw) - 1);
        p.seg_end = 1'b0;
        p.seg_slots = SegSlotsW'(first);
        open_idx[it.host] = gen_items.size();
        open_sent[it.host] = first;
        if (it.cls == CLASS_CPL && !it.drop && $urandom_range(0, 99) < cut_pct) begin
          it.cut = 1'b1;
          it.nullified = 1'b1;
          cut_gap[it.host] = 1'b1;
        end
      end
      it.split = !p.seg_end;
      start_segment(it.host, it.cls);
      put_slot({it.hdr[95:0], p}, it.host, it.cls, 1'b1);
      prefix_beat = (slots.size() - 1) / BeatSlots;
      if (it.hdr_4dw) put_slot({96'd0, it.hdr[127:96]}, it.host, it.cls, 1'b0);
      for (int j = 0; j < first; j++) put_slot(data_slot(it, j), it.host, it.cls, 1'b0);
      if (!p.seg_end) pad_beat();
    end else begin
      p.kind = (it.kind == IT_CTRL) ? PFX_CTRL : PFX_MGMT;
      p.tlp_class = (it.kind == IT_MGMT) ? ClassW'(it.cls) : '0;
      start_segment(-1, 0);
      put_slot({it.payload, p}, -1, 0, 1'b1);
      prefix_beat = (slots.size() - 1) / BeatSlots;
    end
  endfunction

  // expected results per host port
  item_t gen_items[$];

  task automatic generate_stream(input int count, input int stray_pct, input int down_host);
    for (int n = 0; n < count; n++) begin
      item_t it;
      int r;
      for (int h = 0; h < NumHosts; h++)
        if (open_idx[h] >= 0 && $urandom_range(0, 99) < 30) emit_cont(h, 1'b0);
      if ($urandom_range(0, 99) < err_pct) emit_bad_segment();
      r = $urandom_range(0, 99);
      it.data.delete();
      it.drop = 1'b0;
      it.local_cpl = 1'b0;
      it.nullified = 1'b0;
      it.split = 1'b0;
      it.cut = 1'b0;
      it.marker = 1'b0;
      if (r < 4) begin
        it.kind = IT_CTRL;
        it.host = $urandom_range(0, NumHosts - 1);
        it.payload = {$urandom, $urandom, $urandom};
        it.payload[95:5] = '0;
        it.cls = 0;
      end else if (r < 8) begin
        it.kind = IT_MGMT;
        it.host = 0;
        it.cls = $urandom_range(0, 1);
        it.payload = {$urandom, $urandom, $urandom};
      end else begin
        it.kind = IT_TLP;
        it.host = $urandom_range(0, NumHosts - 1);
        it.cls = $urandom_range(0, NumClasses - 1);
        it.hdr_4dw = (it.cls != CLASS_CPL) && ($urandom_range(0, 1) != 0);
        case ($urandom_range(
            0, 3
        ))
          0: it.len_dw = 0;
          1: it.len_dw = $urandom_range(1, 8);
          2: it.len_dw = $urandom_range(1, 128);
          default: it.len_dw = 4 * $urandom_range(1, 32);
        endcase
        if (it.cls == CLASS_NP && it.len_dw > 1) it.len_dw = 1;
        it.hdr = random_hdr(it.cls, it.hdr_4dw, it.len_dw);
        it.out_hdr = it.hdr;
        for (int j = 0; j < it.len_dw; j++) it.data.push_back($urandom);
        if (it.cls == CLASS_CPL) begin
          if ($urandom_range(0, 99) < stray_pct) begin
            it.drop = 1'b1;
          end else begin
            it.out_hdr[23] = 1'($urandom);
            it.out_hdr[19] = 1'($urandom);
            it.out_hdr[79:72] = 8'($urandom);
          end
        end
        if (it.host == down_host) it.drop = 1'b1;
        // a later tlp of the open one's ring waits for its end
        if (open_idx[it.host] >= 0 && gen_items[open_idx[it.host]].cls == it.cls)
          emit_cont(it.host, 1'b1);
      end
      emit_item(it);
      it.beat = prefix_beat;
      it.last_beat = (slots.size() - 1) / BeatSlots;
      gen_items.push_back(it);
      if ($urandom_range(0, 19) == 0) pad_flit();
    end
    for (int h = 0; h < NumHosts; h++) if (open_idx[h] >= 0) emit_cont(h, 1'b1);
    pad_flit();
  endtask

  // link rx model, whole flits with gaps
  bit beat_gaps = 1'b1;
  int beat_on_port = -1;

  // the tracker sees a beat's end and nullify marker from stage 1, the cycle after it was taken
  always @(posedge clk) begin
    int taken;
    taken = (lrx_dfr_valid && !link_reset) ? beat_on_port : -1;
    #0.5;
    if (taken >= 0) begin
      if (dfr_trk_end != '0) end_seen[taken] = dfr_trk_end;
      if (dfr_trk_null_valid) null_seen[taken] = int'(dfr_trk_null_host);
    end
  end

  task automatic send_stream();
    int beat;
    int next_item;
    beat = 0;
    next_item = 0;
    while (slots.size() != 0) begin
      logic [BeatW-1:0] b;
      while (next_item < gen_items.size()
             && (gen_items[next_item].kind != IT_TLP || gen_items[next_item].beat < beat))
      next_item++;
      if (next_item < gen_items.size() && gen_items[next_item].beat == beat) begin
        item_t it;
        it = gen_items[next_item];
        while (link_hdr_used[it.host][it.cls] + 1 > link_hdr_limit[it.cls]
               || link_data_used[it.host][it.cls] + slots_of(
            it.len_dw
        ) > link_data_limit[it.cls]) begin
          @(posedge clk);
          #0.5;
        end
        link_hdr_used[it.host][it.cls]++;
        link_data_used[it.host][it.cls] += slots_of(it.len_dw);
        next_item++;
      end
      for (int k = 0; k < BeatSlots; k++) b[SlotW*k+:SlotW] = slots.pop_front();
      lrx_dfr_valid = 1'b1;
      lrx_dfr_beat = b;
      lrx_dfr_beat_idx = BeatIdxW'(beat % FlitBeats);
      beat_on_port = beat;
      #0.1;
      // the link restarts with this beat, which is never decoded
      if (beat == reset_beat) begin
        link_reset = 1'b1;
        @(posedge clk);
        reset_cycle = cycle;
        #0.25;
        link_reset = 1'b0;
        lrx_dfr_valid = 1'b0;
        for (int h = 0; h < NumHosts; h++) hs_ctrl[h].up = 1'b0;
        slots.delete();
        break;
      end
      @(posedge clk);
      #0.25;
      lrx_dfr_valid = 1'b0;
      beat++;
      if (beat_gaps && $urandom_range(0, 15) == 0) repeat ($urandom_range(1, 6)) @(posedge clk);
      if (beat_gaps && beat % FlitBeats == 0 && $urandom_range(0, 3) == 0) @(posedge clk);
      #0.5;
    end
  endtask

  // expected items in stream order, dispatched to the monitors
  task automatic register_items();
    foreach (gen_items[n]) begin
      item_t it;
      it = gen_items[n];
      if (it.kind == IT_TLP) begin
        if (it.drop) begin
          dropped_count[it.host][it.cls]++;
          dropped_slots[it.host][it.cls] += slots_of(it.len_dw);
        end else if (it.nullified) begin
          // delivered up to a discontinue beat or dropped whole, credits come back once
          it.seq = host_seq[it.host]++;
          expected[it.host].push_back(it);
          null_count[it.host][it.cls]++;
          null_slots[it.host][it.cls] += slots_of(it.len_dw);
        end else begin
          it.seq = host_seq[it.host]++;
          if (it.cls == CLASS_P) p_order[it.host].push_back(it.seq);
          expected[it.host].push_back(it);
          exp_rel_count[it.host][it.cls]++;
          exp_rel_slots[it.host][it.cls] += slots_of(it.len_dw);
        end
      end else begin
        messages.push_back(it);
      end
    end
  endtask

  // tracker model, answers two cycles after each completion lookup
  item_t cpl_lookups[$];
  logic [1:0] rsp_pipe;
  tlp_hdr_t rsp_hdr_pipe[2];
  logic rsp_match_pipe[2];
  logic rsp_live_pipe[2];

  // Completions of an entry that stays allocated after their lookup, since its last allocation
  // or abort. The header reaches the store 3 cycles after the lookup, so an abort taken from the
  // 4th cycle on must follow it at the port.
  typedef struct {
    tlp_hdr_t hdr;
    longint   ready;
  } pending_t;

  pending_t pending[NumHosts][TrkEntries][$];
  longint entry_seen[NumHosts][TrkEntries];
  // a completion of the entry's request was matched since its allocation
  bit entry_matched[NumHosts][TrkEntries];
  int live_pct = 70;
  int aborts_behind_own = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      for (int h = 0; h < NumHosts; h++) begin
        $display("host %0d: %0d tlps and %0d local completions outstanding", h, expected[h].size(),
                 cpl_local[h].size());
      end
      fail("watchdog");
    end
    rsp_pipe <= {rsp_pipe[0], 1'b0};
    rsp_hdr_pipe[1] <= rsp_hdr_pipe[0];
    rsp_match_pipe[1] <= rsp_match_pipe[0];
    rsp_live_pipe[1] <= rsp_live_pipe[0];
    if (dfr_trk_req_valid) begin
      item_t it;
      if (cpl_lookups.size() == 0) begin
        foreach (gen_items[k])
          if (gen_items[k].hdr[95:0] === dfr_trk_req_hdr[95:0])
            $display("  lookup of generated %0d: host %0d drop %0d beat %0d", k,
                     gen_items[k].host, gen_items[k].drop, gen_items[k].beat);
        fail($sformatf("unexpected completion lookup for host %0d", dfr_trk_req_host));
      end
      it = cpl_lookups.pop_front();
      if (dfr_trk_req_hdr[95:0] !== it.hdr[95:0] || int'(dfr_trk_req_host) != it.host)
        fail("completion lookup header or host");
      // items built by hand carry no beat numbers, only their split flag is known
      if ((!it.directed && dfr_trk_req_open !== (it.split || (it.last_beat != it.beat)))
          || dfr_trk_req_split !== it.split)
        fail($sformatf("completion lookup open %0d split %0d for a tlp in beats %0d to %0d",
                       dfr_trk_req_open, dfr_trk_req_split, it.beat, it.last_beat));
      // the tracker cuts at the earliest: stage 1, then a timeout in the next cycle
      if (it.cut) cut_due[it.host].push_back(cycle + 2);
      rsp_pipe[0] <= 1'b1;
      rsp_hdr_pipe[0] <= it.drop ? it.hdr : it.out_hdr;
      rsp_match_pipe[0] <= !it.drop;
      rsp_live_pipe[0] <= 1'b0;
      if (!it.drop) begin
        bit live;
        int e;
        pending_t pend;
        live = it.live_set ? it.live : ($urandom_range(0, 99) < live_pct);
        e = entry_of(it.hdr);
        entry_seen[it.host][e] = cycle;
        entry_matched[it.host][e] = 1'b1;
        rsp_live_pipe[0] <= live;
        pend.hdr = it.out_hdr;
        pend.ready = cycle + 4;
        // an entry freed by its lookup is allocated again before any abort of it
        if (live) pending[it.host][e].push_back(pend);
        else pending[it.host][e].delete();
      end
    end
  end

  always @(posedge clk) begin
    for (int h = 0; h < NumHosts; h++) begin
      trk_dfr_cut[h] <= (cut_due[h].size() != 0) && (cut_due[h][0] == cycle);
      if ((cut_due[h].size() != 0) && (cut_due[h][0] == cycle)) begin
        void'(cut_due[h].pop_front());
        cuts_sent++;
      end
    end
  end

  assign trk_dfr_rsp_valid = rsp_pipe[1];
  assign trk_dfr_rsp_hdr   = rsp_hdr_pipe[1];
  assign trk_dfr_rsp_match = rsp_match_pipe[1];
  assign trk_dfr_rsp_live  = rsp_live_pipe[1];

  // allocations of the ingress, one a cycle per host, each ends the entry's earlier request
  int alloc_queue[NumHosts][$];
  int allocs_done[NumHosts];

  always @(negedge clk) begin
    for (int h = 0; h < NumHosts; h++) begin
      ing_eg_alloc_valid[h] <= 1'b0;
      if (alloc_queue[h].size() != 0) begin
        ing_eg_alloc_valid[h] <= 1'b1;
        trk_eg_alloc_idx[h] <= TrkIdxW'(alloc_queue[h].pop_front());
      end
    end
  end

  always @(posedge clk) begin
    for (int h = 0; h < NumHosts; h++) begin
      if (ing_eg_alloc_valid[h]) begin
        pending[h][trk_eg_alloc_idx[h]].delete();
        entry_matched[h][trk_eg_alloc_idx[h]] = 1'b0;
        allocs_done[h]++;
      end
    end
  end

  // an entry whose last completion lookup is at least 8 cycles old
  function automatic bit entry_quiet(input int h, input int e);
    return cycle > entry_seen[h][e] + 8;
  endfunction

  task automatic allocate(input int h, input int e);
    int target;
    target = allocs_done[h] + alloc_queue[h].size() + 1;
    alloc_queue[h].push_back(e);
    while (allocs_done[h] < target) @(posedge clk);
    #0.5;
  endtask

  // A quiet entry with or without completions since its last allocation, -1 if none. No
  // completion of an aborted request follows its abort, so the entry must have none left in
  // the stream.
  function automatic int pick_entry(input int h, input bit with_pending);
    int found[$];
    bit later[TrkEntries];
    foreach (cpl_lookups[k])
      if (cpl_lookups[k].host == h && !cpl_lookups[k].drop)
        later[entry_of(cpl_lookups[k].hdr)] = 1'b1;
    for (int e = 0; e < TrkEntries; e++)
      if (entry_quiet(h, e) && !later[e] && ((pending[h][e].size() != 0) == with_pending))
        found.push_back(e);
    if (found.size() == 0) return -1;
    return found[$urandom_range(0, found.size() - 1)];
  endfunction

  // random allocations beside the traffic
  bit alloc_noise = 1'b0;

  always @(posedge clk) begin
    if (alloc_noise) begin
      for (int h = 0; h < NumHosts; h++) begin
        if ($urandom_range(0, 15) == 0) begin
          int e;
          e = $urandom_range(0, TrkEntries - 1);
          if (entry_quiet(h, e)) alloc_queue[h].push_back(e);
        end
      end
    end
  end

  // port monitors, headers then data beats per host
  item_t in_flight[NumHosts][$];
  int beat_pos[NumHosts];

  // Local completions may pass each other and the far completions of other requests, never a
  // far completion of their own request that was in the store when they were taken.
  function automatic int find_local(input int h, input tlp_hdr_t hdr);
    foreach (cpl_local[h][k]) if (cpl_local[h][k].out_hdr === hdr) return k;
    return -1;
  endfunction

  function automatic void check_header(input int h, input tlp_hdr_t hdr);
    int found;
    int local_at;
    local_at = find_local(h, hdr);
    if (local_at >= 0) begin
      foreach (cpl_local[h][local_at].ahead[a])
        foreach (expected[h][k])
          if (expected[h][k].out_hdr === cpl_local[h][local_at].ahead[a]
              && !expected[h][k].nullified)
            fail($sformatf("host %0d local completion %h passed completion %h of its own request",
                           h, hdr, expected[h][k].out_hdr));
      cpl_local[h].delete(local_at);
      if (!credit_infinite_hdr[h][CLASS_CPL]) begin
        if (credit_hdr[h][CLASS_CPL] < 1) fail("local completion sent without controller credit");
        credit_hdr[h][CLASS_CPL]--;
      end
      return_hdr[h][CLASS_CPL] += 1;
      delivered[h]++;
      return;
    end
    // one posted or non-posted tlp per host may already be at the port at the link reset
    if (in_hand[h]) begin
      in_hand[h] = 1'b0;
      for (int c = 0; c < CLASS_CPL; c++) begin
        int first;
        first = -1;
        foreach (stale_pnp[h][k]) if (first < 0 && stale_pnp[h][k].cls == c) first = k;
        if (first >= 0 && stale_pnp[h][first].out_hdr === hdr) begin
          item_t it;
          it = stale_pnp[h][first];
          stale_pnp[h].delete(first);
          return_hdr[h][it.cls] += 1;
          return_data[h][it.cls] += slots_of(it.len_dw);
          if (!credit_infinite_hdr[h][it.cls]) credit_hdr[h][it.cls]--;
          if (!credit_infinite_data[h][it.cls]) credit_data[h][it.cls] -= slots_of(it.len_dw);
          if (it.len_dw != 0) in_flight[h].push_back(it);
          delivered[h]++;
          return;
        end
      end
    end
    // only the oldest outstanding tlp of each class may appear, nullified ones may be skipped
    found = -1;
    for (int c = 0; c < NumClasses && found < 0; c++) begin
      bit stop;
      stop = 1'b0;
      foreach (expected[h][k]) begin
        if (!stop && found < 0 && expected[h][k].cls == c) begin
          if (expected[h][k].out_hdr === hdr) found = k;
          else if (!expected[h][k].nullified) stop = 1'b1;
        end
      end
    end
    if (found < 0) begin
      foreach (expected[h][k])
        if (k < 12) $display("  expected %0d: class %0d seq %0d nullified %0d len %0d hdr %h", k,
                             expected[h][k].cls, expected[h][k].seq, expected[h][k].nullified,
                             expected[h][k].len_dw, expected[h][k].out_hdr);
      foreach (expected[h][k])
        if (expected[h][k].out_hdr === hdr) $display("  matches expected %0d", k);
      foreach (cpl_local[h][k])
        $display("  local %0d: %h", k, cpl_local[h][k].out_hdr);
      foreach (gen_items[k])
        if (gen_items[k].hdr === hdr || gen_items[k].out_hdr === hdr)
          $display("  generated %0d: drop %0d nullified %0d cls %0d len %0d beat %0d", k,
                   gen_items[k].drop, gen_items[k].nullified, gen_items[k].cls,
                   gen_items[k].len_dw, gen_items[k].beat);
      fail($sformatf("host %0d header %h is not the next of its class", h, hdr));
    end
    for (int k = found - 1; k >= 0; k--) begin
      if (expected[h][k].cls == expected[h][found].cls) begin
        expected[h].delete(k);
        found--;
      end
    end
    begin
      item_t it;
      it = expected[h][found];
      if (it.nullified) begin
        if (it.cls == CLASS_P) p_order[h].delete(0);
      end else if (it.cls != CLASS_P) begin
        foreach (p_order[h][k])
        if (p_order[h][k] < it.seq)
          fail($sformatf("host %0d class %0d passed a posted write", h, it.cls));
      end else begin
        void'(p_order[h].pop_front());
      end
      if (!credit_infinite_hdr[h][it.cls]) begin
        if (credit_hdr[h][it.cls] < 1)
          fail($sformatf("host %0d class %0d header sent without controller credit", h, it.cls));
        credit_hdr[h][it.cls]--;
      end
      if (!credit_infinite_data[h][it.cls]) begin
        if (credit_data[h][it.cls] < slots_of(it.len_dw))
          fail("data sent without controller credit");
        credit_data[h][it.cls] -= slots_of(it.len_dw);
      end
      return_hdr[h][it.cls] += 1;
      return_data[h][it.cls] += slots_of(it.len_dw);
      expected[h].delete(found);
      if (it.len_dw != 0) in_flight[h].push_back(it);
      delivered[h]++;
    end
  endfunction

  function automatic void check_beat(input int h, input logic [PortDataW-1:0] data,
                                     input logic last, input logic discontinue);
    item_t it;
    int beats;
    if (in_flight[h].size() == 0) fail($sformatf("host %0d data beat without a header", h));
    it = in_flight[h][0];
    beats = (it.len_dw + 7) / 8;
    if (discontinue) begin
      if (!last || data !== '0) fail($sformatf("host %0d discontinue beat not last or not zero", h));
      if (!it.nullified) fail($sformatf("host %0d tlp %h discontinued", h, it.out_hdr));
      beat_pos[h] = 0;
      void'(in_flight[h].pop_front());
      discontinued++;
      return;
    end
    for (int k = 0; k < 8; k++) begin
      int j;
      j = 8 * beat_pos[h] + k;
      if (j < it.len_dw && data[32*k+:32] !== it.data[j])
        fail($sformatf("host %0d payload DW %0d is %h expected %h", h, j, data[32*k+:32], it.data[j]
             ));
    end
    beat_pos[h]++;
    if (last && it.nullified) fail($sformatf("host %0d nullified tlp ended good", h));
    if (last != (beat_pos[h] == beats))
      fail($sformatf("host %0d last marker on beat %0d of %0d", h, beat_pos[h], beats));
    if (last) begin
      beat_pos[h] = 0;
      void'(in_flight[h].pop_front());
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (quiet_after_reset && cycle > reset_cycle && (dfr_cm_rel_valid || (|eg_cm_rel_valid)))
        fail("credit release for a tlp of the old link");
      if (quiet_after_reset && cycle > reset_cycle + 1 && (dfr_hs_ctrl_valid || dfr_mg_valid))
        fail("message of the old link after the link reset");
      for (int h = 0; h < NumHosts; h++) begin
        if (dfr_proto_err && h == 0) proto_errs++;
        if (dfr_eg_abort[h]) begin
          // outside a link reset only a nullify takes data back
          if (reset_cycle >= 0 && cycle == reset_cycle + 3) aborts++;
          else if (cut_watch) cut_aborts[h]++;
          else if (loss_phase) loss_aborts++;
          else if (null_pct == 0 && !down_cut_ok) fail("abort away from a link reset or a nullify");
        end
        if (host_egr_hdr_valid[h] && host_egr_hdr_ready[h]) begin
          if (port_log_on) port_log[h].push_back(host_egr_hdr[h]);
          check_header(h, host_egr_hdr[h]);
        end
        if (host_egr_data_valid[h] && host_egr_data_ready[h])
          check_beat(h, host_egr_data[h], host_egr_data_last[h], host_egr_data_discontinue[h]);
        if (eg_cm_rel_valid[h]) begin
          link_hdr_used[h][eg_cm_rel_class[h]]--;
          link_data_used[h][eg_cm_rel_class[h]] -= eg_cm_rel_slots[h];
          got_rel_count[h][eg_cm_rel_class[h]]++;
          got_rel_slots[h][eg_cm_rel_class[h]] += eg_cm_rel_slots[h];
        end
        if (ing_eg_ur_valid[h] && eg_ing_ur_ready[h]) begin
          item_t it;
          it.out_hdr = ing_eg_ur_hdr[h];
          cpl_local[h].push_back(it);
        end
        if (trk_eg_ca_valid[h] && eg_trk_ca_ready[h]) begin
          item_t it;
          int e;
          e = int'(trk_eg_ca_idx[h]);
          it.out_hdr = trk_eg_ca_hdr[h];
          it.ahead.delete();
          foreach (pending[h][e][k]) if (pending[h][e][k].ready <= cycle)
            it.ahead.push_back(pending[h][e][k].hdr);
          if (it.ahead.size() != 0) aborts_behind_own++;
          pending[h][e].delete();
          cpl_local[h].push_back(it);
          // the entry goes to a new request before any later completion can name it
          alloc_queue[h].push_back(e);
        end
        if (dfr_eg_data_valid[h] && !eg_dfr_ready[h])
          fail("egress store without room for the deframer");
      end
      if (dfr_cm_rel_valid) begin
        link_hdr_used[dfr_cm_rel_host][dfr_cm_rel_class]--;
        link_data_used[dfr_cm_rel_host][dfr_cm_rel_class] -= dfr_cm_rel_slots;
        got_drop_count[dfr_cm_rel_host][dfr_cm_rel_class]++;
        got_drop_slots[dfr_cm_rel_host][dfr_cm_rel_class] += dfr_cm_rel_slots;
      end
      if (dfr_hs_ctrl_valid || dfr_mg_valid) begin
        item_t it;
        if (messages.size() == 0) fail("unexpected control or management message");
        it = messages.pop_front();
        if (dfr_hs_ctrl_valid) begin
          if (it.kind != IT_CTRL || int'(dfr_hs_ctrl.host) != it.host
              || dfr_hs_ctrl.payload !== it.payload)
            fail("control message differs");
        end else begin
          if (it.kind != IT_MGMT || dfr_mg_msg.is_resp != it.cls[0]
              || dfr_mg_msg.payload !== it.payload)
            fail("management message differs");
        end
      end
    end
  end

  // controller model, random ready and credit returns
  always @(negedge clk) begin
    logic [NumHosts-1:0] hdr_ready;
    logic [NumHosts-1:0] data_ready;
    logic [NumHosts-1:0][NumClasses-1:0] hdr_inc;
    logic [NumHosts-1:0][NumClasses-1:0][PortCredIncW-1:0] data_inc;
    hdr_inc  = '0;
    data_inc = '0;
    for (int h = 0; h < NumHosts; h++) begin
      hdr_ready[h]  = ($urandom_range(0, 3) != 0) && !port_hold;
      // the controller takes data only behind a header it has accepted
      data_ready[h] = ($urandom_range(0, 4) != 0) && (in_flight[h].size() != 0);
      for (int c = 0; c < NumClasses; c++) begin
        if (host_link_up[h] && !credit_hold[h][c] && $urandom_range(0, 7) == 0) begin
          if (return_hdr[h][c] > 0) begin
            hdr_inc[h][c] = 1'b1;
            return_hdr[h][c]--;
            credit_hdr[h][c]++;
          end
          if (return_data[h][c] > 0) begin
            int n;
            n = (return_data[h][c] > 63) ? 63 : return_data[h][c];
            data_inc[h][c] = PortCredIncW'(n);
            return_data[h][c] -= n;
            credit_data[h][c] += n;
          end
        end
      end
    end
    host_egr_hdr_ready <= hdr_ready;
    host_egr_data_ready <= data_ready;
    host_egr_cred_hdr_inc <= hdr_inc;
    host_egr_cred_data_inc <= data_inc;
  end

  // offer one local completion at a host's port and wait for its handshake
  task automatic offer_ur(input int h, input tlp_hdr_t hdr);
    bit taken;
    ing_eg_ur_valid[h] = 1'b1;
    ing_eg_ur_hdr[h]   = hdr;
    do begin
      @(negedge clk);
      taken = eg_ing_ur_ready[h];
      @(posedge clk);
    end while (!taken);
    #0.5 ing_eg_ur_valid[h] = 1'b0;
  endtask

  task automatic offer_ca(input int h, input tlp_hdr_t hdr, input int idx);
    bit taken;
    trk_eg_ca_valid[h] = 1'b1;
    trk_eg_ca_hdr[h]   = hdr;
    trk_eg_ca_idx[h]   = TrkIdxW'(idx);
    trk_eg_ca_follows[h] = entry_matched[h][idx];
    do begin
      @(negedge clk);
      taken = eg_trk_ca_ready[h];
      @(posedge clk);
    end while (!taken);
    #0.5 trk_eg_ca_valid[h] = 1'b0;
  endtask

  // The abort of an entry with completions since its allocation carries their requester ID and
  // tag, any other abort is for a request just allocated.
  task automatic offer_abort(input int h);
    int e;
    e = pick_entry(h, 1'b1);
    if (e >= 0 && $urandom_range(0, 1) != 0) begin
      offer_ca(h, abort_for(pending[h][e][$].hdr), e);
    end else begin
      e = pick_entry(h, 1'b0);
      if (e < 0) begin
        offer_ur(h, random_hdr(CLASS_CPL, 1'b0, 0));
      end else begin
        allocate(h, e);
        offer_ca(h, random_hdr(CLASS_CPL, 1'b0, 0), e);
      end
    end
  endtask

  task automatic inject_local(input int count);
    for (int n = 0; n < count; n++) begin
      int h;
      tlp_hdr_t hdr;
      h   = $urandom_range(0, NumHosts - 1);
      hdr = random_hdr(CLASS_CPL, 1'b0, 0);
      if ($urandom_range(0, 1) != 0) begin
        offer_ur(h, hdr);
      end else begin
        offer_abort(h);
      end
      repeat ($urandom_range(0, 40)) @(posedge clk);
      #0.5;
    end
  endtask

  // tlps still owed to the ports, a nullified one may never come
  function automatic int outstanding();
    int n = 0;
    for (int h = 0; h < NumHosts; h++) foreach (expected[h][k]) if (!expected[h][k].nullified) n++;
    return n;
  endfunction

  task automatic wait_idle();
    int quiet = 0;
    while (quiet < 50) begin
      @(posedge clk);
      if (&eg_hs_empty && outstanding() == 0 && cpl_local[0].size() + cpl_local[1].size()
          + cpl_local[2].size() + cpl_local[3].size() == 0)
        quiet++;
      else quiet = 0;
    end
    #0.5;
  endtask

  // the tracker hears of every completion whose data goes past its first beat at its last data
  // beat, and of every nullify marker of the completion class; protocol errors may add some
  task automatic check_tracker_events(input string name);
    logic [NumHosts-1:0] want_end[int];
    int want_null[int];
    foreach (gen_items[n]) begin
      item_t it;
      it = gen_items[n];
      if (it.kind != IT_TLP || it.cls != CLASS_CPL) continue;
      if (it.marker) begin
        if (want_null.exists(it.last_beat)) fail("two nullify markers in one beat");
        want_null[it.last_beat] = it.host;
      end else if (it.last_beat != it.beat) begin
        if (!want_end.exists(it.last_beat)) want_end[it.last_beat] = '0;
        want_end[it.last_beat][it.host] = 1'b1;
      end
    end
    foreach (want_end[b]) begin
      if (!end_seen.exists(b) || (end_seen[b] & want_end[b]) != want_end[b])
        fail($sformatf("%s: completion end in beat %0d not seen by the tracker", name, b));
    end
    foreach (end_seen[b]) begin
      logic [NumHosts-1:0] want;
      want = want_end.exists(b) ? want_end[b] : '0;
      if (end_seen[b] != want && !bad_cpl_beat.exists(b))
        fail($sformatf("%s: completion end %b in beat %0d, expected %b", name, end_seen[b], b,
                       want));
    end
    foreach (want_null[b]) begin
      if (!null_seen.exists(b) || null_seen[b] != want_null[b])
        fail($sformatf("%s: nullify marker in beat %0d not seen by the tracker", name, b));
    end
    foreach (null_seen[b]) begin
      if (!want_null.exists(b) && !bad_cpl_beat.exists(b))
        fail($sformatf("%s: nullify in beat %0d for the tracker, none sent", name, b));
    end
  endtask

  task automatic run_phase(input string name, input int count, input int stray_pct,
                           input int down_host);
    gen_items.delete();
    cur_slot = 0;
    generate_stream(count, stray_pct, down_host);
    foreach (gen_items[n]) begin
      if (gen_items[n].kind == IT_TLP && gen_items[n].cls == CLASS_CPL
          && gen_items[n].host != down_host)
        cpl_lookups.push_back(gen_items[n]);
    end
    register_items();
    for (int h = 0; h < NumHosts; h++) hs_ctrl[h].up = (h != down_host);
    end_seen.delete();
    null_seen.delete();
    alloc_noise = 1'b1;
    fork
      send_stream();
      inject_local(count / 40);
    join
    alloc_noise = 1'b0;
    wait_idle();
    check_tracker_events(name);
    bad_cpl_beat.delete();
    check_phase(name);
  endtask

  task automatic check_phase(input string name);
    if (cpl_lookups.size() != 0)
      fail($sformatf("%s: %0d completions never looked up", name, cpl_lookups.size()));
    if (messages.size() != 0) fail($sformatf("%s: %0d messages lost", name, messages.size()));
    for (int h = 0; h < NumHosts; h++) begin
      if (in_flight[h].size() != 0) fail($sformatf("%s: host %0d data missing", name, h));
      foreach (expected[h][k]) if (!expected[h][k].nullified) fail("tlp not delivered");
      expected[h].delete();
      for (int c = 0; c < NumClasses; c++) begin
        // a nullified tlp returns its credits from the deframer or from the egress, once
        if (got_rel_count[h][c] + got_drop_count[h][c] != exp_rel_count[h][c]
            + dropped_count[h][c] + null_count[h][c] || got_rel_slots[h][c] + got_drop_slots[h][c]
            != exp_rel_slots[h][c] + dropped_slots[h][c] + null_slots[h][c])
          fail($sformatf("%s: host %0d class %0d credits returned %0d/%0d expected %0d/%0d",
                         name, h, c, got_rel_count[h][c] + got_drop_count[h][c],
                         got_rel_slots[h][c] + got_drop_slots[h][c], exp_rel_count[h][c]
                         + dropped_count[h][c] + null_count[h][c], exp_rel_slots[h][c]
                         + dropped_slots[h][c] + null_slots[h][c]));
        if (got_rel_count[h][c] < exp_rel_count[h][c]
            || got_drop_count[h][c] < dropped_count[h][c])
          fail($sformatf("%s: host %0d class %0d releases below the delivered or dropped count",
                         name, h, c));
      end
    end
    for (int h = 0; h < NumHosts; h++) begin
      for (int c = 0; c < NumClasses; c++) begin
        if (null_count[h][c] == 0 && (got_rel_count[h][c] != exp_rel_count[h][c]
            || got_rel_slots[h][c] != exp_rel_slots[h][c]))
          fail($sformatf(
               "%s: host %0d class %0d egress releases %0d/%0d expected %0d/%0d",
               name,
               h,
               c,
               got_rel_count[h][c],
               got_rel_slots[h][c],
               exp_rel_count[h][c],
               exp_rel_slots[h][c]
               ));
        if (null_count[h][c] == 0 && (got_drop_count[h][c] != dropped_count[h][c]
            || got_drop_slots[h][c] != dropped_slots[h][c]))
          fail($sformatf(
               "%s: host %0d class %0d dropped %0d/%0d expected %0d/%0d",
               name,
               h,
               c,
               got_drop_count[h][c],
               got_drop_slots[h][c],
               dropped_count[h][c],
               dropped_slots[h][c]
               ));
      end
    end
    if (proto_errs != exp_proto_errs)
      fail($sformatf("%s: %0d protocol errors counted, %0d sent", name, proto_errs, exp_proto_errs));
    for (int h = 0; h < NumHosts; h++) begin
      for (int c = 0; c < NumClasses; c++) begin
        if (free_hdr_peek[h][c] != cfg_ring.hdr_size[c]
            || free_data_peek[h][c] != cfg_ring.data_size[c])
          fail($sformatf("%s: host %0d class %0d store space not restored", name, h, c));
      end
    end
    $display("%s: delivered %0d %0d %0d %0d", name, delivered[0], delivered[1], delivered[2],
             delivered[3]);
  endtask

  function automatic item_t host_up_item(input int host);
    item_t it;
    it.kind = IT_CTRL;
    it.host = host;
    it.cls = 0;
    it.payload = 96'(CTRL_HOST_UP);
    it.data.delete();
    it.drop = 1'b0;
    it.local_cpl = 1'b0;
    return it;
  endfunction

  function automatic item_t small_tlp(input int host, input int cls, input int len_dw,
                                      input bit drop);
    item_t it;
    it.kind = IT_TLP;
    it.host = host;
    it.cls = cls;
    it.hdr_4dw = 1'b0;
    it.len_dw = len_dw;
    it.hdr = random_hdr(cls, 1'b0, len_dw);
    it.out_hdr = it.hdr;
    it.drop = drop;
    it.local_cpl = 1'b0;
    it.data.delete();
    for (int j = 0; j < len_dw; j++) it.data.push_back($urandom);
    return it;
  endfunction

  // The far die sends its first TLPs right behind its HOST_UP. Host 2 is ready to go up on
  // that message and keeps them, host 3 is not and drops them, as it drops a completion that
  // arrives before its host is up.
  task automatic host_up_phase();
    item_t items[$];
    int cycles;
    gen_items.delete();
    cur_slot = 0;
    for (int h = 0; h < NumHosts; h++) begin
      hs_ctrl[h].up = (h < 2);
      hs_ctrl[h].up_armed = (h == 2);
    end
    items.push_back(host_up_item(2));
    items.push_back(small_tlp(2, CLASS_NP, 0, 1'b0));
    items.push_back(small_tlp(2, CLASS_P, 2, 1'b0));
    items.push_back(small_tlp(2, CLASS_CPL, 0, 1'b1));
    items.push_back(small_tlp(2, CLASS_P, 0, 1'b0));
    items.push_back(host_up_item(3));
    items.push_back(small_tlp(3, CLASS_P, 1, 1'b1));
    items.push_back(small_tlp(3, CLASS_NP, 0, 1'b1));
    foreach (items[n]) begin
      emit_item(items[n]);
      items[n].beat = prefix_beat;
      items[n].last_beat = (slots.size() - 1) / BeatSlots;
      gen_items.push_back(items[n]);
    end
    pad_flit();
    register_items();
    // back to back, so that the completion arrives before its host goes up
    beat_gaps = 1'b0;
    fork
      send_stream();
      // host state model, up two cycles after it takes the message
      while (!hs_ctrl[2].up) begin
        @(posedge clk);
        if (dfr_hs_ctrl_valid && dfr_hs_ctrl.host == 2 && dfr_hs_ctrl.payload.msg_type == CTRL_HOST_UP)
            begin
          repeat (2) @(posedge clk);
          #0.25;
          hs_ctrl[2].up = 1'b1;
          hs_ctrl[2].up_armed = 1'b0;
        end
      end
    join
    beat_gaps = 1'b1;
    cycles = 0;
    while (expected[2].size() != 0 && cycles < 2000) begin
      @(posedge clk);
      cycles++;
    end
    if (expected[2].size() != 0)
      fail($sformatf("host up: %0d of 3 TLPs behind HOST_UP lost", expected[2].size()));
    wait_idle();
    check_phase("host up");
    for (int h = 0; h < NumHosts; h++) begin
      hs_ctrl[h].up = 1'b1;
      hs_ctrl[h].up_armed = 1'b0;
    end
  endtask

  // the controller's link comes back with its initial credits
  task automatic restart_port(input int h);
    for (int c = 0; c < NumClasses; c++) begin
      credit_hdr[h][c] = int'(host_egr_cred_hdr_init[h][c]);
      credit_data[h][c] = int'(host_egr_cred_data_init[h][c]);
      return_hdr[h][c] = 0;
      return_data[h][c] = 0;
    end
    host_link_up[h] = 1'b1;
  endtask

  // Host 2 is armed by a HOST_UP and its own host goes down 1 to 5 cycles after the message is
  // taken, from 3 cycles on after its model was up for a moment with the port stopped. The TLPs
  // behind the message are dropped by the deframer or kept and then flushed by the egress. None
  // may reach the port, each returns its link credits once, by one path or the other, and the
  // store empties. Later phases would fail on any of them reaching the port.
  task automatic host_up_down_phase();
    int kept = 0;
    int kept_total = 0;
    for (int down_at = 1; down_at <= 5; down_at++) begin
      item_t items[$];
      int rel_before[NumClasses];
      int drop_before[NumClasses];
      int slots_before[NumClasses];
      int rel_slots_before[NumClasses];
      int drop_slots_before[NumClasses];
      int want_count[NumClasses];
      int want_slots[NumClasses];
      wait_idle();
      gen_items.delete();
      cur_slot = 0;
      for (int c = 0; c < NumClasses; c++) begin
        rel_before[c] = got_rel_count[2][c];
        drop_before[c] = got_drop_count[2][c];
        slots_before[c] = got_rel_slots[2][c] + got_drop_slots[2][c];
        rel_slots_before[c] = got_rel_slots[2][c];
        drop_slots_before[c] = got_drop_slots[2][c];
        want_count[c] = 0;
        want_slots[c] = 0;
      end
      hs_ctrl[2].up = 1'b0;
      hs_ctrl[2].up_armed = 1'b1;
      port_hold = 1'b1;
      // a write still arriving when the host goes down is cut with an abort
      down_cut_ok = 1'b1;
      items.push_back(host_up_item(2));
      items.push_back(small_tlp(2, CLASS_NP, 0, 1'b1));
      items.push_back(small_tlp(2, CLASS_P, 2, 1'b1));
      items.push_back(small_tlp(2, CLASS_P, 16, 1'b1));
      items.push_back(small_tlp(2, CLASS_NP, 1, 1'b1));
      items.push_back(small_tlp(2, CLASS_P, 0, 1'b1));
      foreach (items[n]) begin
        emit_item(items[n]);
        items[n].beat = prefix_beat;
        items[n].last_beat = (slots.size() - 1) / BeatSlots;
        gen_items.push_back(items[n]);
        if (items[n].kind == IT_CTRL) begin
          messages.push_back(items[n]);
        end else begin
          want_count[items[n].cls]++;
          want_slots[items[n].cls] += slots_of(items[n].len_dw);
        end
      end
      pad_flit();
      fork
        send_stream();
        begin
          bit taken;
          taken = 1'b0;
          while (!taken) begin
            @(posedge clk);
            taken = dfr_hs_ctrl_valid && dfr_hs_ctrl.host == 2
                && dfr_hs_ctrl.payload.msg_type == CTRL_HOST_UP;
          end
          for (int k = 1; k <= down_at; k++) begin
            @(posedge clk);
            #0.25;
            if (k == 2 && down_at > 2) begin
              hs_ctrl[2].up = 1'b1;
              hs_ctrl[2].up_armed = 1'b0;
            end
            if (k == down_at) begin
              hs_ctrl[2].up = 1'b0;
              hs_ctrl[2].up_armed = 1'b0;
              hs_ctrl[2].egr_flush = 1'b1;
              host_link_up[2] = 1'b0;
            end
          end
        end
      join
      repeat (30) @(posedge clk);
      #0.5;
      for (int c = 0; c < NumClasses; c++) kept += want_count[c] - (got_drop_count[2][c] - drop_before[c]);
      if (messages.size() != 0) fail("host down after HOST_UP: message lost");

      // the controller's link returns before DOWN_ACK, when the flush drains the kept TLPs
      // with their credits, or after the re-initialization, which empties the store
      if (down_at % 2 == 1) begin
        hs_ctrl[2].egr_flush = 1'b0;
        restart_port(2);
        while (!eg_hs_empty[2]) @(posedge clk);
        repeat (10) @(posedge clk);
        #0.5;
        for (int c = 0; c < NumClasses; c++) begin
          int got_count;
          int got_slots;
          got_count = got_rel_count[2][c] - rel_before[c] + got_drop_count[2][c] - drop_before[c];
          got_slots = got_rel_slots[2][c] + got_drop_slots[2][c] - slots_before[c];
          if (got_count != want_count[c] || got_slots != want_slots[c])
            fail($sformatf(
                 "host down after HOST_UP at %0d: class %0d credits %0d/%0d, expected %0d/%0d",
                 down_at, c, got_count, got_slots, want_count[c], want_slots[c]));
        end
        hs_ctrl[2].reinit = 1'b1;
        @(posedge clk);
        #0.5 hs_ctrl[2].reinit = 1'b0;
      end else begin
        int rel_at_reinit[NumClasses];
        hs_ctrl[2].reinit = 1'b1;
        @(posedge clk);
        #0.5 hs_ctrl[2].reinit = 1'b0;
        hs_ctrl[2].egr_flush = 1'b0;
        for (int c = 0; c < NumClasses; c++) rel_at_reinit[c] = got_rel_count[2][c];
        repeat (10) @(posedge clk);
        #0.5 restart_port(2);
        repeat (10) @(posedge clk);
        #0.5;
        for (int c = 0; c < NumClasses; c++) begin
          int got_count;
          int got_slots;
          got_count = got_rel_count[2][c] - rel_before[c] + got_drop_count[2][c] - drop_before[c];
          got_slots = got_rel_slots[2][c] + got_drop_slots[2][c] - slots_before[c];
          if (got_rel_count[2][c] != rel_at_reinit[c])
            fail($sformatf("host down after HOST_UP at %0d: release of a TLP from before the reinit",
                           down_at));
          if (got_count > want_count[c] || got_slots > want_slots[c])
            fail($sformatf("host down after HOST_UP at %0d: class %0d credits %0d/%0d, at most %0d/%0d",
                           down_at, c, got_count, got_slots, want_count[c], want_slots[c]));
        end
      end
      for (int c = 0; c < NumClasses; c++) begin
        if (free_hdr_peek[2][c] != cfg_ring.hdr_size[c]
            || free_data_peek[2][c] != cfg_ring.data_size[c])
          fail($sformatf("host down after HOST_UP at %0d: class %0d store space not restored",
                         down_at, c));
        exp_rel_count[2][c] += got_rel_count[2][c] - rel_before[c];
        dropped_count[2][c] += got_drop_count[2][c] - drop_before[c];
        exp_rel_slots[2][c] += got_rel_slots[2][c] - rel_slots_before[c];
        dropped_slots[2][c] += got_drop_slots[2][c] - drop_slots_before[c];
        link_hdr_used[2][c] = 0;
        link_data_used[2][c] = 0;
      end
      hs_ctrl[2].up = 1'b1;
      port_hold = 1'b0;
      down_cut_ok = 1'b0;
      $display("host down %0d cycles after HOST_UP: %0d of 5 TLPs kept, %s", down_at, kept,
               (down_at % 2 == 1) ? "flushed by the egress" : "cleared by the reinit");
      kept_total += kept;
      kept = 0;
    end
    if (kept_total == 0) fail("host down after HOST_UP: no TLP was kept into the egress");
  endtask

  // link reset with the port stopped, a segment cut in the middle and local completions queued
  task automatic link_reset_phase(input int count);
    int cut;
    gen_items.delete();
    cur_slot = 0;
    generate_stream(count, 0, -1);
    cut = -1;
    foreach (gen_items[n]) begin
      if (cut < 0 && n > count / 2 && gen_items[n].kind == IT_TLP && gen_items[n].cls != CLASS_NP
          && gen_items[n].last_beat >= gen_items[n].beat + 3)
        cut = n;
    end
    if (cut < 0) fail("link reset phase has no long tlp to cut");
    // The beats in stages 0 and 1 at the reset are discarded, and messages of the two beats
    // after them leave the deframer in the reset cycle or the next one.
    reset_beat = gen_items[cut].beat + 2;
    foreach (gen_items[n]) begin
      if (gen_items[n].kind == IT_TLP && gen_items[n].cls == CLASS_CPL
          && gen_items[n].beat < reset_beat - 1)
        cpl_lookups.push_back(gen_items[n]);
    end

    // what the old link leaves behind
    foreach (gen_items[n]) begin
      item_t it;
      it = gen_items[n];
      if (it.kind != IT_TLP) begin
        if (it.beat < reset_beat - 3) messages.push_back(it);
      end else if (it.last_beat < reset_beat - 1) begin
        it.seq = host_seq[it.host]++;
        if (it.cls == CLASS_CPL) expected[it.host].push_back(it);
        else stale_pnp[it.host].push_back(it);
      end else if (it.beat < reset_beat - 1) begin
        // cut by the reset after its header went to the store, it may start at the port and
        // then ends with a discontinue beat
        it.seq = host_seq[it.host]++;
        it.nullified = 1'b1;
        if (it.cls == CLASS_CPL) expected[it.host].push_back(it);
        else stale_pnp[it.host].push_back(it);
      end
    end
    for (int h = 0; h < NumHosts; h++) hs_ctrl[h].up = 1'b1;
    port_hold = 1'b1;
    fork
      send_stream();
      inject_local(8);
    join
    if (reset_cycle < 0) fail("link reset not reached");
    repeat (20) @(posedge clk);
    #0.5;
    quiet_after_reset = 1'b1;
    for (int h = 0; h < NumHosts; h++) begin
      in_hand[h] = 1'b1;
      p_order[h].delete();
    end
    port_hold = 1'b0;
    wait_idle();
    quiet_after_reset = 1'b0;
    $display("link reset: cut at beat %0d, delivered %0d %0d %0d %0d", reset_beat, delivered[0],
             delivered[1], delivered[2], delivered[3]);
    reset_beat  = -1;
    reset_cycle = -1;
    for (int h = 0; h < NumHosts; h++) expected[h].delete();
    if (cpl_lookups.size() != 0)
      fail($sformatf("link reset: %0d completions never looked up", cpl_lookups.size()));
    if (messages.size() != 0) fail("link reset: messages lost");
    if (aborts != 1) fail($sformatf("link reset: %0d aborts for one cut segment", aborts));
    begin
      int stale = 0;
      for (int h = 0; h < NumHosts; h++) stale += stale_pnp[h].size();
      if (stale == 0) fail("link reset: no posted or non-posted tlp was left to drop");
      $display("link reset: %0d tlps of the old link dropped", stale);
    end
    for (int h = 0; h < NumHosts; h++) begin
      if (in_flight[h].size() != 0) fail($sformatf("link reset: host %0d data missing", h));
      for (int c = 0; c < NumClasses; c++) begin
        if (free_hdr_peek[h][c] != cfg_ring.hdr_size[c]
            || free_data_peek[h][c] != cfg_ring.data_size[c])
          fail($sformatf("link reset: host %0d class %0d store space not restored", h, c));
        // credits restart from the ring sizes
        link_hdr_used[h][c]  = 0;
        link_data_used[h][c] = 0;
        got_rel_count[h][c]  = 0;
        got_rel_slots[h][c]  = 0;
        exp_rel_count[h][c]  = 0;
        exp_rel_slots[h][c]  = 0;
        got_drop_count[h][c] = 0;
        got_drop_slots[h][c] = 0;
        dropped_count[h][c]  = 0;
        dropped_slots[h][c]  = 0;
        null_count[h][c]     = 0;
        null_slots[h][c]     = 0;
      end
      stale_pnp[h].delete();
    end
  endtask

  // A reinit of host 1 while one of its TLPs is open on the link. The open TLP never ends good
  // at the port, its last segment is not written into the emptied store, and the TLPs that
  // follow, one of another class sent before that segment, arrive whole.
  function automatic item_t directed_item(input int cls, input int len_dw);
    item_t it;
    it.kind = IT_TLP;
    it.host = 1;
    it.cls = cls;
    it.hdr_4dw = 1'b0;
    it.len_dw = len_dw;
    it.hdr = random_hdr(cls, 1'b0, len_dw);
    it.out_hdr = it.hdr;
    it.drop = 1'b0;
    it.local_cpl = 1'b0;
    it.nullified = 1'b0;
    it.split = 1'b0;
    it.directed = 1'b1;
    it.data.delete();
    for (int j = 0; j < len_dw; j++) it.data.push_back($urandom);
    it.seq = host_seq[1]++;
    return it;
  endfunction

  function automatic void emit_whole(input item_t it);
    prefix_t p;
    p = '0;
    p.kind = PFX_TLP;
    p.host = HostW'(it.host);
    p.tlp_class = ClassW'(it.cls);
    p.hdr_4dw = it.hdr_4dw;
    p.length_dw = LenW'(it.len_dw);
    p.seg_end = 1'b1;
    p.seg_slots = SegSlotsW'(slots_of(it.len_dw));
    start_segment(it.host, it.cls);
    put_slot({it.hdr[95:0], p}, it.host, it.cls, 1'b1);
    if (it.hdr_4dw) put_slot({96'd0, it.hdr[127:96]}, it.host, it.cls, 1'b0);
    for (int j = 0; j < slots_of(it.len_dw); j++) put_slot(data_slot(it, j), it.host, it.cls, 1'b0);
    pad_flit();
  endfunction

  // With shared set, the last segment of the open TLP runs into a second beat, which also
  // carries the next TLP of its ring, so one store write holds the end of the old TLP and the
  // start of the new one. A posted next TLP has a 4 DW header, whose commit then comes with
  // old data only.
  task automatic reinit_phase(input int open_cls, input bit taken, input bit shared);
    item_t open_it;
    item_t other_it;
    item_t next_it;
    prefix_t p;
    int first;
    int rel_count[NumClasses];
    int rel_slots[NumClasses];
    int seen;
    gen_items.delete();
    cur_slot = 0;
    for (int c = 0; c < NumClasses; c++) begin
      rel_count[c] = got_rel_count[1][c];
      rel_slots[c] = got_rel_slots[1][c];
    end

    // first segment of the open tlp, the header and four data slots
    open_it = directed_item(open_cls, 64);
    open_it.nullified = 1'b1;
    open_it.split = 1'b1;
    other_it = directed_item(CLASS_NP, 1);
    next_it = directed_item(open_cls, 8);
    if (shared && open_cls == CLASS_P) begin
      next_it.hdr_4dw = 1'b1;
      next_it.hdr = random_hdr(open_cls, 1'b1, next_it.len_dw);
      next_it.out_hdr = next_it.hdr;
    end
    first = shared ? slots_of(open_it.len_dw) - 4 : 4;
    p = '0;
    p.kind = PFX_TLP;
    p.host = 1;
    p.tlp_class = ClassW'(open_cls);
    p.length_dw = LenW'(open_it.len_dw);
    p.seg_slots = SegSlotsW'(first);
    start_segment(1, open_cls);
    put_slot({open_it.hdr[95:0], p}, 1, open_cls, 1'b1);
    for (int j = 0; j < first; j++) put_slot(data_slot(open_it, j), 1, open_cls, 1'b0);
    pad_flit();
    expected[1].push_back(open_it);
    expected[1].push_back(other_it);
    expected[1].push_back(next_it);
    if (open_cls == CLASS_P) begin
      p_order[1].push_back(open_it.seq);
      p_order[1].push_back(next_it.seq);
    end
    if (open_cls == CLASS_CPL) begin
      cpl_lookups.push_back(open_it);
      cpl_lookups.push_back(next_it);
    end
    port_hold = !taken;
    seen = delivered[1];
    send_stream();
    if (taken) begin
      while (delivered[1] == seen) @(posedge clk);
      repeat (10) @(posedge clk);
    end else begin
      repeat (40) @(posedge clk);
    end
    #0.5 hs_ctrl[1].reinit = 1'b1;
    @(posedge clk);
    #0.5 hs_ctrl[1].reinit = 1'b0;
    port_hold = 1'b0;

    // a whole tlp of another class, the rest of the open one, then the next of its ring
    emit_whole(other_it);
    p = '0;
    p.kind = PFX_TLP;
    p.host = 1;
    p.tlp_class = ClassW'(open_cls);
    p.cont = 1'b1;
    p.seg_end = 1'b1;
    p.seg_slots = SegSlotsW'(slots_of(open_it.len_dw) - first);
    start_segment(1, open_cls);
    put_slot({96'd0, p}, 1, open_cls, 1'b1);
    for (int j = first; j < slots_of(open_it.len_dw); j++)
      put_slot(data_slot(open_it, j), 1, open_cls, 1'b0);
    if (!shared) pad_flit();
    else if (cur_slot % BeatSlots != 2) fail("reinit: last segment does not end mid-beat");
    emit_whole(next_it);
    for (int c = 0; c < NumClasses; c++) begin
      link_hdr_used[1][c] += (c == CLASS_NP || c == open_cls) ? 1 : 0;
    end
    link_data_used[1][CLASS_NP] += 1;
    link_data_used[1][open_cls] += slots_of(next_it.len_dw);
    exp_rel_count[1][CLASS_NP] += 1;
    exp_rel_slots[1][CLASS_NP] += 1;
    exp_rel_count[1][open_cls] += 1;
    exp_rel_slots[1][open_cls] += slots_of(next_it.len_dw);
    send_stream();
    wait_idle();
    p_order[1].delete();
    if (in_flight[1].size() != 0) fail("reinit: host 1 data missing");
    foreach (expected[1][k]) if (!expected[1][k].nullified) fail("reinit: tlp not delivered");
    expected[1].delete();
    if (cpl_lookups.size() != 0) fail("reinit: completions never looked up");
    for (int c = 0; c < NumClasses; c++) begin
      int want;
      want = (c == CLASS_NP || c == open_cls) ? 1 : 0;
      if (got_rel_count[1][c] - rel_count[c] != want)
        fail($sformatf("reinit: class %0d released %0d tlps, expected %0d", c,
                       got_rel_count[1][c] - rel_count[c], want));
      if (free_hdr_peek[1][c] != cfg_ring.hdr_size[c]
          || free_data_peek[1][c] != cfg_ring.data_size[c])
        fail($sformatf("reinit: class %0d store space not restored", c));
    end
    begin
      string how;
      how = taken ? "taken" : "held";
      if (shared) how = {how, ", its end sharing a beat with the next"};
      $display("reinit, open tlp %s: delivered %0d, %0d discontinued", how, delivered[1],
               discontinued);
    end
  endtask

  // At the end of a quiesce the host state pulses reinit in the cycle after it sees the egress
  // empty. A local completion offered around that cycle must still reach the port, and so must
  // one taken in the reinit cycle itself.
  // cycles until the local completions of die 1 have left, at most limit
  task automatic wait_local_out(input int limit, output int cycles);
    cycles = 0;
    while (cpl_local[1].size() != 0 && cycles < limit) begin
      @(posedge clk);
      cycles++;
    end
  endtask

  task automatic reinit_local_phase();
    int rel_count[NumClasses];
    for (int c = 0; c < NumClasses; c++) rel_count[c] = got_rel_count[1][c];
    for (int n = 0; n < 6; n++) begin
      bit use_ur;
      int offer_delay;
      int sample_delay;
      int cycles;
      use_ur = (n % 2 == 0);
      offer_delay = (n / 2 == 0) ? 1 : 0;
      sample_delay = (n / 2 == 2) ? 1 : 0;
      wait_idle();
      fork
        begin
          bit taken;
          repeat (offer_delay) @(posedge clk);
          #0.5;
          if (use_ur) begin
            ing_eg_ur_valid[1] = 1'b1;
            ing_eg_ur_hdr[1] = random_hdr(CLASS_CPL, 1'b0, 0);
          end else begin
            trk_eg_ca_valid[1] = 1'b1;
            trk_eg_ca_hdr[1] = random_hdr(CLASS_CPL, 1'b0, 0);
            trk_eg_ca_idx[1] = TrkIdxW'($urandom_range(0, TrkEntries - 1));
            trk_eg_ca_follows[1] = entry_matched[1][trk_eg_ca_idx[1]];
          end
          do begin
            @(negedge clk);
            taken = use_ur ? eg_ing_ur_ready[1] : eg_trk_ca_ready[1];
            @(posedge clk);
          end while (!taken);
          #0.5;
          ing_eg_ur_valid[1] = 1'b0;
          trk_eg_ca_valid[1] = 1'b0;
        end
        begin
          bit empty;
          repeat (sample_delay) @(posedge clk);
          do begin
            @(negedge clk);
            empty = eg_hs_empty[1];
            @(posedge clk);
          end while (!empty);
          #0.5 hs_ctrl[1].reinit = 1'b1;
          @(posedge clk);
          #0.5 hs_ctrl[1].reinit = 1'b0;
        end
      join
      wait_local_out(200, cycles);
      if (cpl_local[1].size() != 0)
        fail($sformatf("reinit: %s offered %0d cycles after the egress was first sampled lost",
                       use_ur ? "UR" : "CA", offer_delay - sample_delay));
    end
    wait_idle();
    for (int c = 0; c < NumClasses; c++) begin
      if (got_rel_count[1][c] != rel_count[c]) fail("reinit: link credit for a local completion");
      if (free_hdr_peek[1][c] != cfg_ring.hdr_size[c]
          || free_data_peek[1][c] != cfg_ring.data_size[c])
        fail($sformatf("reinit: class %0d store space not restored after local completions", c));
    end
    $display("reinit with local completions: delivered %0d", delivered[1]);
  endtask

  // A completion of host 1 is cut while the host writes in every cycle until the cut
  // completion's last segment, whose beat meets a header held from the beat before. The next
  // completion of the host follows in the very next beat, and the abort of the cut one must
  // reach the store ahead of it.
  task automatic cut_busy_phase();
    item_t cut_it;
    item_t long_it;
    item_t hdr4_it;
    item_t short_it;
    item_t next_it;
    item_t order[$];
    prefix_t p;
    int cycles;
    gen_items.delete();
    cur_slot = 0;
    for (int h = 0; h < NumHosts; h++) cut_aborts[h] = 0;

    cut_it = directed_item(CLASS_CPL, 16);
    cut_it.split = 1'b1;
    cut_it.cut = 1'b1;
    cut_it.nullified = 1'b1;
    long_it = directed_item(CLASS_P, 68);
    hdr4_it = directed_item(CLASS_P, 0);
    hdr4_it.hdr_4dw = 1'b1;
    hdr4_it.hdr = random_hdr(CLASS_P, 1'b1, 0);
    hdr4_it.out_hdr = hdr4_it.hdr;
    short_it = directed_item(CLASS_P, 0);
    next_it = directed_item(CLASS_CPL, 4);

    // first segment of the cut completion, one data slot
    p = '0;
    p.kind = PFX_TLP;
    p.host = 1;
    p.tlp_class = CLASS_CPL;
    p.length_dw = LenW'(cut_it.len_dw);
    p.seg_slots = 1;
    put_slot({cut_it.hdr[95:0], p}, 1, CLASS_CPL, 1'b1);
    cut_it.beat = (slots.size() - 1) / BeatSlots;
    put_slot(data_slot(cut_it, 0), 1, CLASS_CPL, 1'b0);
    pad_beat();

    // a write of 17 slots keeps host 1 busy and ends on the third slot of a beat
    p = '0;
    p.kind = PFX_TLP;
    p.host = 1;
    p.tlp_class = CLASS_P;
    p.length_dw = LenW'(long_it.len_dw);
    p.seg_end = 1'b1;
    p.seg_slots = SegSlotsW'(slots_of(long_it.len_dw));
    put_slot({long_it.hdr[95:0], p}, 1, CLASS_P, 1'b1);
    long_it.beat = (slots.size() - 1) / BeatSlots;
    for (int j = 0; j < slots_of(long_it.len_dw); j++)
      put_slot(data_slot(long_it, j), 1, CLASS_P, 1'b0);
    if (cur_slot % BeatSlots != BeatSlots - 1) fail("cut busy phase: write ends at the wrong slot");

    // a 4 DW header in the last slot, its fourth word and a short write in the next beat, so
    // that beat commits twice and one header waits a cycle
    p = '0;
    p.kind = PFX_TLP;
    p.host = 1;
    p.tlp_class = CLASS_P;
    p.hdr_4dw = 1'b1;
    p.seg_end = 1'b1;
    put_slot({hdr4_it.hdr[95:0], p}, 1, CLASS_P, 1'b1);
    hdr4_it.beat = (slots.size() - 1) / BeatSlots;
    put_slot({96'd0, hdr4_it.hdr[127:96]}, 1, CLASS_P, 1'b0);
    p.hdr_4dw = 1'b0;
    put_slot({short_it.hdr[95:0], p}, 1, CLASS_P, 1'b1);
    short_it.beat = (slots.size() - 1) / BeatSlots;
    pad_beat();

    // last segment of the cut completion, then the next completion at once
    p = '0;
    p.kind = PFX_TLP;
    p.host = 1;
    p.tlp_class = CLASS_CPL;
    p.cont = 1'b1;
    p.seg_end = 1'b1;
    p.seg_slots = SegSlotsW'(slots_of(cut_it.len_dw) - 1);
    put_slot({96'd0, p}, 1, CLASS_CPL, 1'b1);
    for (int j = 1; j < slots_of(cut_it.len_dw); j++)
      put_slot(data_slot(cut_it, j), 1, CLASS_CPL, 1'b0);
    cut_it.last_beat = (slots.size() - 1) / BeatSlots;
    p = '0;
    p.kind = PFX_TLP;
    p.host = 1;
    p.tlp_class = CLASS_CPL;
    p.length_dw = LenW'(next_it.len_dw);
    p.seg_end = 1'b1;
    p.seg_slots = SegSlotsW'(slots_of(next_it.len_dw));
    put_slot({next_it.hdr[95:0], p}, 1, CLASS_CPL, 1'b1);
    next_it.beat = (slots.size() - 1) / BeatSlots;
    if (next_it.beat != cut_it.last_beat + 1)
      fail("cut busy phase: next completion not in the beat after the cut one");
    for (int j = 0; j < slots_of(next_it.len_dw); j++)
      put_slot(data_slot(next_it, j), 1, CLASS_CPL, 1'b0);
    pad_flit();

    // the cut completion returns its credits once, from the egress
    order = '{cut_it, long_it, hdr4_it, short_it, next_it};
    foreach (order[n]) begin
      item_t it;
      it = order[n];
      if (n != 0) it.last_beat = it.beat;
      gen_items.push_back(it);
      expected[1].push_back(it);
      if (it.nullified) begin
        null_count[1][it.cls]++;
        null_slots[1][it.cls] += slots_of(it.len_dw);
      end else begin
        if (it.cls == CLASS_P) p_order[1].push_back(it.seq);
        exp_rel_count[1][it.cls]++;
        exp_rel_slots[1][it.cls] += slots_of(it.len_dw);
      end
    end
    cpl_lookups.push_back(cut_it);
    cpl_lookups.push_back(next_it);
    beat_gaps = 1'b0;
    cut_watch = 1'b1;
    send_stream();
    beat_gaps = 1'b1;

    cycles = 0;
    while (outstanding() != 0 && cycles < 5000) begin
      @(posedge clk);
      cycles++;
    end
    if (outstanding() != 0) fail("cut busy phase: a tlp behind the cut completion never arrived");
    wait_idle();
    cut_watch = 1'b0;
    if (cut_aborts[1] != 1)
      fail($sformatf("cut busy phase: %0d aborts for host 1, one cut", cut_aborts[1]));
    for (int h = 0; h < NumHosts; h++)
      if (h != 1 && cut_aborts[h] != 0) fail($sformatf("cut busy phase: abort for host %0d", h));
    p_order[1].delete();
    check_phase("cut abort before the next completion");
  endtask

  // The last continuation segment of a cut completion of host 1 runs from one beat into the
  // next, and the next completion of the host starts in that second beat and runs on into a
  // third. The cut comes in every cycle the tracker can send it, from the first cycle after the
  // lookup to the cycle after the end of the cut completion is reported. Ahead of the cut
  // completion's last segment either host 0 writes across the beat boundary, which puts that
  // segment in the middle of its beat, or host 1 writes, which makes the cut wait a cycle.
  int straddle_late_cuts = 0;
  int straddle_owed_cuts = 0;
  int straddle_runs = 0;
  logic straddle_end_q = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (trk_dfr_cut[1] && u_deframer.cut_hit[1] && straddle_end_q) straddle_late_cuts++;
      if (u_deframer.cut_owed_q[1] && u_deframer.cut_abort[1]) straddle_owed_cuts++;
      straddle_end_q <= dfr_trk_end[1];
    end
  end

  task automatic cut_straddle_run(input bit host1_busy, input int gap, input int cut_at);
    item_t cut_it;
    item_t mid_it;
    item_t next_it;
    item_t order[$];
    prefix_t p;
    int beats;
    int end_beat;
    int cycles;
    longint abort_cycle;
    longint commit_cycle;
    longint start;
    gen_items.delete();
    cur_slot = 0;
    for (int h = 0; h < NumHosts; h++) cut_aborts[h] = 0;

    cut_it = directed_item(CLASS_CPL, host1_busy ? 24 : 16);
    cut_it.split = 1'b1;
    cut_it.nullified = 1'b1;
    mid_it = directed_item(CLASS_P, host1_busy ? 12 : 20);
    if (!host1_busy) begin
      mid_it.host = 0;
      mid_it.seq  = host_seq[0]++;
    end
    next_it = directed_item(CLASS_CPL, 8);

    // beat 0, first segment of the cut completion with one data slot
    p = '0;
    p.kind = PFX_TLP;
    p.host = 1;
    p.tlp_class = CLASS_CPL;
    p.length_dw = LenW'(cut_it.len_dw);
    p.seg_slots = 1;
    put_slot({cut_it.hdr[95:0], p}, 1, CLASS_CPL, 1'b1);
    cut_it.beat = (slots.size() - 1) / BeatSlots;
    put_slot(data_slot(cut_it, 0), 1, CLASS_CPL, 1'b0);
    pad_beat();

    // beat 1, a whole write, which for host 0 runs two slots into beat 2
    p = '0;
    p.kind = PFX_TLP;
    p.host = HostW'(mid_it.host);
    p.tlp_class = CLASS_P;
    p.length_dw = LenW'(mid_it.len_dw);
    p.seg_end = 1'b1;
    p.seg_slots = SegSlotsW'(slots_of(mid_it.len_dw));
    put_slot({mid_it.hdr[95:0], p}, mid_it.host, CLASS_P, 1'b1);
    mid_it.beat = (slots.size() - 1) / BeatSlots;
    for (int j = 0; j < slots_of(mid_it.len_dw); j++)
      put_slot(data_slot(mid_it, j), mid_it.host, CLASS_P, 1'b0);
    mid_it.last_beat = (slots.size() - 1) / BeatSlots;

    // beats 2 and 3, last segment of the cut completion, then the next completion at once
    p = '0;
    p.kind = PFX_TLP;
    p.host = 1;
    p.tlp_class = CLASS_CPL;
    p.cont = 1'b1;
    p.seg_end = 1'b1;
    p.seg_slots = SegSlotsW'(slots_of(cut_it.len_dw) - 1);
    put_slot({96'd0, p}, 1, CLASS_CPL, 1'b1);
    if ((slots.size() - 1) / BeatSlots != 2)
      fail("cut straddle: last segment of the cut completion not in beat 2");
    for (int j = 1; j < slots_of(cut_it.len_dw); j++)
      put_slot(data_slot(cut_it, j), 1, CLASS_CPL, 1'b0);
    cut_it.last_beat = (slots.size() - 1) / BeatSlots;
    end_beat = cut_it.last_beat;
    p = '0;
    p.kind = PFX_TLP;
    p.host = 1;
    p.tlp_class = CLASS_CPL;
    p.length_dw = LenW'(next_it.len_dw);
    p.seg_end = 1'b1;
    p.seg_slots = SegSlotsW'(slots_of(next_it.len_dw));
    put_slot({next_it.hdr[95:0], p}, 1, CLASS_CPL, 1'b1);
    next_it.beat = (slots.size() - 1) / BeatSlots;
    for (int j = 0; j < slots_of(next_it.len_dw); j++)
      put_slot(data_slot(next_it, j), 1, CLASS_CPL, 1'b0);
    next_it.last_beat = (slots.size() - 1) / BeatSlots;
    if (end_beat != 3 || next_it.beat != 3 || next_it.last_beat != 4)
      fail("cut straddle: the next completion does not start in the cut one's last beat");
    pad_flit();

    order = '{cut_it, mid_it, next_it};
    foreach (order[n]) begin
      item_t it;
      it = order[n];
      gen_items.push_back(it);
      expected[it.host].push_back(it);
      link_hdr_used[it.host][it.cls] += 1;
      link_data_used[it.host][it.cls] += slots_of(it.len_dw);
      if (it.nullified) begin
        null_count[it.host][it.cls]++;
        null_slots[it.host][it.cls] += slots_of(it.len_dw);
      end else begin
        if (it.cls == CLASS_P) p_order[it.host].push_back(it.seq);
        exp_rel_count[it.host][it.cls]++;
        exp_rel_slots[it.host][it.cls] += slots_of(it.len_dw);
      end
    end
    cpl_lookups.push_back(cut_it);
    cpl_lookups.push_back(next_it);

    // beat k is in stage 1, where its lookup and end go to the tracker, in cycle k + 1, or
    // k + gap + 1 from the end beat on
    start = cycle;
    cut_due[1].push_back(start + longint'(cut_at));
    abort_cycle = -1;
    commit_cycle = -1;
    cut_watch = 1'b1;
    beats = slots.size() / BeatSlots;
    for (int k = 0; k < beats + gap + 8; k++) begin
      int b;
      b = (k < end_beat) ? k : ((k < end_beat + gap) ? -1 : k - gap);
      if (b >= 0 && b < beats) begin
        logic [BeatW-1:0] beat;
        for (int j = 0; j < BeatSlots; j++) beat[SlotW*j+:SlotW] = slots.pop_front();
        lrx_dfr_valid = 1'b1;
        lrx_dfr_beat = beat;
        lrx_dfr_beat_idx = BeatIdxW'(b % FlitBeats);
      end else begin
        lrx_dfr_valid = 1'b0;
      end
      @(posedge clk);
      #0.5;
      if (dfr_eg_abort[1] && abort_cycle < 0) abort_cycle = cycle;
      if (dfr_eg_hdr_valid[1] && dfr_eg_hdr[1].hdr[95:0] === next_it.out_hdr[95:0])
        commit_cycle = cycle;
    end
    lrx_dfr_valid = 1'b0;

    cycles = 0;
    while (outstanding() != 0 && cycles < 2000) begin
      @(posedge clk);
      cycles++;
    end
    if (outstanding() != 0) fail("cut straddle: a tlp behind the cut completion never arrived");
    wait_idle();
    cut_watch = 1'b0;
    if (cut_aborts[1] != 1)
      fail($sformatf("cut straddle: %0d aborts for host 1, one cut", cut_aborts[1]));
    for (int h = 0; h < NumHosts; h++)
      if (h != 1 && cut_aborts[h] != 0) fail($sformatf("cut straddle: abort for host %0d", h));
    if (abort_cycle < 0 || commit_cycle < 0 || abort_cycle >= commit_cycle)
      fail($sformatf("cut straddle: abort in cycle %0d, next completion committed in cycle %0d",
                     abort_cycle - start, commit_cycle - start));
    for (int h = 0; h < NumHosts; h++) p_order[h].delete();
    straddle_runs++;
    check_phase($sformatf("cut straddle, host %0d writing, gap %0d, cut in cycle %0d",
                          host1_busy ? 1 : 0, gap, cut_at));
  endtask

  task automatic cut_straddle_phase();
    straddle_late_cuts = 0;
    straddle_owed_cuts = 0;
    straddle_runs = 0;
    for (int busy = 0; busy < 2; busy++)
      for (int gap = 0; gap < 3; gap++)
        for (int cut_at = 3; cut_at <= 4 + gap; cut_at++) cut_straddle_run(busy[0], gap, cut_at);
    $display("cut straddle: %0d runs, %0d cuts one cycle after the end, %0d aborts held a cycle",
             straddle_runs, straddle_late_cuts, straddle_owed_cuts);
    if (straddle_late_cuts == 0) fail("cut straddle: no cut in the cycle after the end");
    if (straddle_owed_cuts == 0) fail("cut straddle: no abort waited for a write of the host");
  endtask

  // Host 2 loses its far host while one of its writes is open on the link, in the cycle after
  // a whole completion of the host was looked up. The tracker has settled that completion, so
  // the completion must reach the port, and only the open write is cut.
  task automatic cpl_before_loss_phase();
    item_t open_it;
    item_t cpl_it;
    item_t order[$];
    prefix_t p;
    int cycles;
    gen_items.delete();
    cur_slot = 0;
    for (int h = 0; h < NumHosts; h++) cut_aborts[h] = 0;

    open_it = directed_item(CLASS_P, 32);
    open_it.host = 2;
    open_it.split = 1'b1;
    open_it.nullified = 1'b1;
    cpl_it = directed_item(CLASS_CPL, 4);
    cpl_it.host = 2;

    p = '0;
    p.kind = PFX_TLP;
    p.host = 2;
    p.tlp_class = CLASS_P;
    p.length_dw = LenW'(open_it.len_dw);
    p.seg_slots = 1;
    put_slot({open_it.hdr[95:0], p}, 2, CLASS_P, 1'b1);
    open_it.beat = (slots.size() - 1) / BeatSlots;
    put_slot(data_slot(open_it, 0), 2, CLASS_P, 1'b0);
    pad_beat();

    p = '0;
    p.kind = PFX_TLP;
    p.host = 2;
    p.tlp_class = CLASS_CPL;
    p.length_dw = LenW'(cpl_it.len_dw);
    p.seg_end = 1'b1;
    p.seg_slots = 1;
    put_slot({cpl_it.hdr[95:0], p}, 2, CLASS_CPL, 1'b1);
    cpl_it.beat = (slots.size() - 1) / BeatSlots;
    cpl_it.last_beat = cpl_it.beat;
    put_slot(data_slot(cpl_it, 0), 2, CLASS_CPL, 1'b0);
    pad_beat();

    // the rest of the write comes after the loss and is passed over
    repeat (3) begin
      put_slot('0, -1, 0, 1'b0);
      pad_beat();
    end
    p = '0;
    p.kind = PFX_TLP;
    p.host = 2;
    p.tlp_class = CLASS_P;
    p.cont = 1'b1;
    p.seg_end = 1'b1;
    p.seg_slots = SegSlotsW'(slots_of(open_it.len_dw) - 1);
    put_slot({96'd0, p}, 2, CLASS_P, 1'b1);
    for (int j = 1; j < slots_of(open_it.len_dw); j++)
      put_slot(data_slot(open_it, j), 2, CLASS_P, 1'b0);
    open_it.last_beat = (slots.size() - 1) / BeatSlots;
    pad_flit();

    order = '{open_it, cpl_it};
    foreach (order[n]) begin
      gen_items.push_back(order[n]);
      if (order[n].nullified) begin
        null_count[2][order[n].cls]++;
        null_slots[2][order[n].cls] += slots_of(order[n].len_dw);
      end else begin
        exp_rel_count[2][order[n].cls]++;
        exp_rel_slots[2][order[n].cls] += slots_of(order[n].len_dw);
      end
      order[n].seq = host_seq[2]++;
      expected[2].push_back(order[n]);
    end
    cpl_lookups.push_back(cpl_it);
    beat_gaps = 1'b0;
    cut_watch = 1'b1;
    fork
      send_stream();
      begin
        do @(negedge clk);
        while (!(dfr_trk_req_valid && dfr_trk_req_hdr[95:0] === cpl_it.hdr[95:0]));
        @(posedge clk);
        #0.25;
        hs_ctrl[2].up = 1'b0;
        hs_ctrl[2].far_lost = 1'b1;
      end
    join
    beat_gaps = 1'b1;

    cycles = 0;
    while (outstanding() != 0 && cycles < 2000) begin
      @(posedge clk);
      cycles++;
    end
    if (outstanding() != 0)
      fail("loss after lookup phase: the completion looked up before the loss never arrived");
    wait_idle();
    cut_watch = 1'b0;
    if (cut_aborts[2] != 1)
      fail($sformatf("loss after lookup phase: %0d aborts for host 2, one open write",
                     cut_aborts[2]));
    for (int h = 0; h < NumHosts; h++)
      if (h != 2 && cut_aborts[h] != 0)
        fail($sformatf("loss after lookup phase: abort for host %0d", h));
    check_phase("far host lost after a completion lookup");
    hs_ctrl[2].far_lost = 1'b0;
    hs_ctrl[2].up = 1'b1;
  endtask

  // The far host of host 1 is lost a few cycles after the last beat of an open completion is
  // decoded. The tracker counts that beat unless the loss came first, so the completion must
  // arrive whole when the loss falls in a later cycle, and be cut when it falls in that cycle.
  task automatic far_lost_phase(input int lead);
    item_t it;
    int beats;
    int seen;
    gen_items.delete();
    cur_slot = 0;
    it = directed_item(CLASS_CPL, 16);
    it.nullified = (lead == 0);
    it.beat = 0;
    it.last_beat = 1;
    emit_whole(it);
    expected[1].push_back(it);
    cpl_lookups.push_back(it);
    link_hdr_used[1][CLASS_CPL] += 1;
    link_data_used[1][CLASS_CPL] += slots_of(it.len_dw);
    if (it.nullified) begin
      null_count[1][CLASS_CPL] += 1;
      null_slots[1][CLASS_CPL] += slots_of(it.len_dw);
    end else begin
      exp_rel_count[1][CLASS_CPL] += 1;
      exp_rel_slots[1][CLASS_CPL] += slots_of(it.len_dw);
    end
    loss_phase = 1'b1;
    loss_aborts = 0;
    seen = discontinued;

    // beats back to back, the loss counted from the beat that ends the completion
    beats = slots.size() / BeatSlots;
    for (int k = 0; k < beats + 4; k++) begin
      if (k < beats) begin
        logic [BeatW-1:0] b;
        for (int j = 0; j < BeatSlots; j++) b[SlotW*j+:SlotW] = slots.pop_front();
        lrx_dfr_valid = 1'b1;
        lrx_dfr_beat = b;
        lrx_dfr_beat_idx = BeatIdxW'(k % FlitBeats);
      end else begin
        lrx_dfr_valid = 1'b0;
      end
      // the loss meets the beats in stage 1, where their lookups and ends go to the tracker
      hs_ctrl[1].far_lost = (k == it.last_beat + lead + 1);
      if (k == it.last_beat + lead + 1) hs_ctrl[1].up = 1'b0;
      @(posedge clk);
      #0.5;
    end
    lrx_dfr_valid = 1'b0;
    hs_ctrl[1].far_lost = 1'b0;
    wait_idle();
    loss_phase = 1'b0;
    check_phase($sformatf("far host lost %0d cycles after the last beat", lead));
    if (lead == 0 && loss_aborts != 1)
      fail($sformatf("far host lost with the last beat: %0d aborts", loss_aborts));
    if (lead != 0 && (loss_aborts != 0 || discontinued != seen))
      fail($sformatf("far host lost %0d cycles after the last beat: completion cut", lead));
    hs_ctrl[1].up = 1'b1;
  endtask

  // The controller of host 1 starts with two P header credits and returns none for 3,000
  // cycles, while four 32-byte writes of requester 0x1100 arrive, so two of them wait in the
  // store. A Completer Abort and then a UR with IDO set and completer ID 0x1100 must each reach
  // the port within 40 cycles of being taken, ahead of the held writes.
  task automatic held_posted_phase();
    item_t writes[4];
    tlp_hdr_t ca;
    tlp_hdr_t ur;
    tlp_dw0_t dw0;
    int e;
    int cycles;
    int waiting;
    longint hold_start;
    logic [NumClasses-1:0][PortCredHdrW-1:0] saved_hdr_init;
    logic [NumClasses-1:0][PortCredDataW-1:0] saved_data_init;

    // controller link of host 1 back with two P credits, Cpl and P data infinite
    saved_hdr_init = host_egr_cred_hdr_init[1];
    saved_data_init = host_egr_cred_data_init[1];
    host_link_up[1] = 1'b0;
    repeat (4) @(posedge clk);
    #0.5;
    host_egr_cred_hdr_init[1][CLASS_P] = 2;
    host_egr_cred_data_init[1][CLASS_P] = 0;
    host_egr_cred_hdr_init[1][CLASS_CPL] = 0;
    host_egr_cred_data_init[1][CLASS_CPL] = 0;
    for (int c = 0; c < NumClasses; c++) begin
      credit_infinite_hdr[1][c] = (host_egr_cred_hdr_init[1][c] == 0);
      credit_infinite_data[1][c] = (host_egr_cred_data_init[1][c] == 0);
    end
    credit_hold[1][CLASS_P] = 1'b1;
    restart_port(1);
    repeat (4) @(posedge clk);
    #0.5;

    gen_items.delete();
    cur_slot = 0;
    foreach (writes[n]) begin
      writes[n] = directed_item(CLASS_P, 8);
      writes[n].hdr[63:48] = 16'h1100;
      writes[n].out_hdr = writes[n].hdr;
      emit_whole(writes[n]);
      gen_items.push_back(writes[n]);
      expected[1].push_back(writes[n]);
      p_order[1].push_back(writes[n].seq);
      exp_rel_count[1][CLASS_P]++;
      exp_rel_slots[1][CLASS_P] += slots_of(writes[n].len_dw);
    end
    send_stream();

    cycles = 0;
    while (expected[1].size() > 2 && cycles < 2000) begin
      @(posedge clk);
      cycles++;
    end
    if (expected[1].size() != 2) fail("held writes phase: the first two writes never left");
    hold_start = cycle;
    repeat (20) @(posedge clk);
    #0.5;

    ca = random_hdr(CLASS_CPL, 1'b0, 0);
    e = pick_entry(1, 1'b0);
    allocate(1, e);
    offer_ca(1, ca, e);
    wait_local_out(40, cycles);
    if (cpl_local[1].size() != 0)
      fail("held writes phase: Completer Abort held behind writes without controller credit");
    $display("held writes phase: Completer Abort out %0d cycles after it was taken", cycles);
    #0.5;

    ur = random_hdr(CLASS_CPL, 1'b0, 0);
    dw0 = ur[31:0];
    dw0.attr_ido = 1'b1;
    ur[31:0] = dw0;
    ur[63:48] = 16'h1100;
    offer_ur(1, ur);
    wait_local_out(40, cycles);
    if (cpl_local[1].size() != 0)
      fail("held writes phase: UR held behind writes without controller credit");
    $display("held writes phase: UR out %0d cycles after it was taken", cycles);

    // the writes wait for their credits, then leave in order
    while (cycle < hold_start + 3000) @(posedge clk);
    #0.5;
    waiting = 0;
    foreach (expected[1][k]) if (expected[1][k].cls == CLASS_P) waiting++;
    if (waiting != 2) fail($sformatf("held writes phase: %0d writes waiting, expected 2", waiting));
    credit_hold[1][CLASS_P] = 1'b0;
    wait_idle();
    check_phase("local completions beside writes without controller credit");

    // the earlier controller credits of host 1
    host_link_up[1] = 1'b0;
    repeat (4) @(posedge clk);
    #0.5;
    host_egr_cred_hdr_init[1] = saved_hdr_init;
    host_egr_cred_data_init[1] = saved_data_init;
    for (int c = 0; c < NumClasses; c++) begin
      credit_infinite_hdr[1][c] = (host_egr_cred_hdr_init[1][c] == 0);
      credit_infinite_data[1][c] = (host_egr_cred_data_init[1][c] == 0);
    end
    restart_port(1);
    repeat (4) @(posedge clk);
    #0.5;
  endtask

  // cycles until the local completion hdr of host h has left, at most limit
  task automatic wait_gone(input int h, input tlp_hdr_t hdr, input int limit, output int cycles);
    cycles = 0;
    while (find_local(h, hdr) >= 0 && cycles < limit) begin
      @(posedge clk);
      cycles++;
    end
    #0.5;
  endtask

  // Two writes of host 1 wait for P credits, and completions of three requests wait behind them:
  // two of request A, one of request B and the last one of request C, which frees its entry.
  // URs and the aborts of new requests, one on C's entry after it is allocated again, must
  // leave while the credits are held. The aborts of A and B wait until their own completions
  // have gone to the port.
  function automatic item_t held_cpl(input int entry, input bit live, input int len_dw);
    item_t it;
    it = directed_item(CLASS_CPL, len_dw);
    it.hdr = with_tag(it.hdr, TagBase + entry);
    it.out_hdr = it.hdr;
    it.live_set = 1'b1;
    it.live = live;
    return it;
  endfunction

  task automatic held_posted_cpl_phase();
    item_t writes[4];
    item_t cpls[4];
    int entry_a;
    int entry_b;
    int entry_c;
    int e;
    int cycles;
    int waiting;
    tlp_hdr_t abort_a;
    tlp_hdr_t abort_b;
    tlp_hdr_t hdr;
    logic [NumClasses-1:0][PortCredHdrW-1:0] saved_hdr_init;
    logic [NumClasses-1:0][PortCredDataW-1:0] saved_data_init;

    // controller link of host 1 back with two P credits, Cpl and P data infinite
    saved_hdr_init = host_egr_cred_hdr_init[1];
    saved_data_init = host_egr_cred_data_init[1];
    host_link_up[1] = 1'b0;
    repeat (4) @(posedge clk);
    #0.5;
    host_egr_cred_hdr_init[1][CLASS_P] = 2;
    host_egr_cred_data_init[1][CLASS_P] = 0;
    host_egr_cred_hdr_init[1][CLASS_CPL] = 0;
    host_egr_cred_data_init[1][CLASS_CPL] = 0;
    for (int c = 0; c < NumClasses; c++) begin
      credit_infinite_hdr[1][c] = (host_egr_cred_hdr_init[1][c] == 0);
      credit_infinite_data[1][c] = (host_egr_cred_data_init[1][c] == 0);
    end
    credit_hold[1][CLASS_P] = 1'b1;
    restart_port(1);
    repeat (4) @(posedge clk);
    #0.5;

    // requests A, B and C
    entry_a = pick_entry(1, 1'b0);
    allocate(1, entry_a);
    do entry_b = pick_entry(1, 1'b0); while (entry_b == entry_a);
    allocate(1, entry_b);
    do entry_c = pick_entry(1, 1'b0); while (entry_c == entry_a || entry_c == entry_b);
    allocate(1, entry_c);

    gen_items.delete();
    cur_slot = 0;
    foreach (writes[n]) begin
      writes[n] = directed_item(CLASS_P, 8);
      emit_whole(writes[n]);
      gen_items.push_back(writes[n]);
      expected[1].push_back(writes[n]);
      p_order[1].push_back(writes[n].seq);
      exp_rel_count[1][CLASS_P]++;
      exp_rel_slots[1][CLASS_P] += slots_of(writes[n].len_dw);
    end
    cpls[0] = held_cpl(entry_a, 1'b1, 16);
    cpls[1] = held_cpl(entry_a, 1'b1, 8);
    cpls[1].hdr[95:80] = cpls[0].hdr[95:80];
    cpls[1].hdr[79:72] = cpls[0].hdr[79:72];
    cpls[1].out_hdr = cpls[1].hdr;
    cpls[2] = held_cpl(entry_b, 1'b1, 4);
    cpls[3] = held_cpl(entry_c, 1'b0, 0);
    foreach (cpls[n]) begin
      emit_whole(cpls[n]);
      gen_items.push_back(cpls[n]);
      expected[1].push_back(cpls[n]);
      cpl_lookups.push_back(cpls[n]);
      exp_rel_count[1][CLASS_CPL]++;
      exp_rel_slots[1][CLASS_CPL] += slots_of(cpls[n].len_dw);
    end
    send_stream();

    cycles = 0;
    while (expected[1].size() > 6 && cycles < 2000) begin
      @(posedge clk);
      cycles++;
    end
    repeat (20) @(posedge clk);
    #0.5;
    if (expected[1].size() != 6)
      fail($sformatf("held completions phase: %0d tlps waiting, expected 6", expected[1].size()));

    // a UR while everything waits
    hdr = random_hdr(CLASS_CPL, 1'b0, 0);
    offer_ur(1, hdr);
    wait_gone(1, hdr, 40, cycles);
    if (find_local(1, hdr) >= 0) fail("held completions phase: UR held behind other completions");

    // the aborts of A and B are taken and wait
    abort_a = abort_for(cpls[1].out_hdr);
    offer_ca(1, abort_a, entry_a);
    abort_b = abort_for(cpls[2].out_hdr);
    offer_ca(1, abort_b, entry_b);

    // C's entry allocated again, its new abort must not wait for C's last completion
    allocate(1, entry_c);
    hdr = random_hdr(CLASS_CPL, 1'b0, 0);
    offer_ca(1, hdr, entry_c);
    wait_gone(1, hdr, 40, cycles);
    if (find_local(1, hdr) >= 0)
      fail("held completions phase: abort held behind the completion of an earlier request");
    $display("held completions phase: abort on a reused entry out %0d cycles after it was taken",
             cycles);

    // neither parked abort holds later local completions
    do e = pick_entry(1, 1'b0); while (e == entry_a || e == entry_b || e == entry_c);
    allocate(1, e);
    hdr = random_hdr(CLASS_CPL, 1'b0, 0);
    offer_ca(1, hdr, e);
    wait_gone(1, hdr, 40, cycles);
    if (find_local(1, hdr) >= 0)
      fail("held completions phase: abort held behind the aborts of other requests");
    hdr = random_hdr(CLASS_CPL, 1'b0, 0);
    offer_ur(1, hdr);
    wait_gone(1, hdr, 40, cycles);
    if (find_local(1, hdr) >= 0)
      fail("held completions phase: UR held behind the aborts of other requests");

    repeat (200) @(posedge clk);
    #0.5;
    if (find_local(1, abort_a) < 0 || find_local(1, abort_b) < 0)
      fail("held completions phase: abort left ahead of its own completion");
    if (cpl_local[1].size() != 2)
      fail($sformatf("held completions phase: %0d local completions left", cpl_local[1].size()));
    waiting = 0;
    foreach (expected[1][k]) if (expected[1][k].cls == CLASS_CPL) waiting++;
    if (waiting != 4) fail($sformatf("held completions phase: %0d completions waiting", waiting));

    // with P credits back, every completion and then its abort leaves
    credit_hold[1][CLASS_P] = 1'b0;
    wait_idle();
    p_order[1].delete();
    check_phase("aborts behind their own completions, writes without controller credit");

    host_link_up[1] = 1'b0;
    repeat (4) @(posedge clk);
    #0.5;
    host_egr_cred_hdr_init[1] = saved_hdr_init;
    host_egr_cred_data_init[1] = saved_data_init;
    for (int c = 0; c < NumClasses; c++) begin
      credit_infinite_hdr[1][c] = (host_egr_cred_hdr_init[1][c] == 0);
      credit_infinite_data[1][c] = (host_egr_cred_data_init[1][c] == 0);
    end
    restart_port(1);
    repeat (4) @(posedge clk);
    #0.5;
  endtask

  function automatic string tlp_name(input int cls);
    return (cls == CLASS_CPL) ? "completion" : "write";
  endfunction

  // A write or a completion of host 1 pauses after its header went out, with its last slots
  // still missing. A local completion offered meanwhile goes to the port at once and does not
  // wait for the rest, also from behind a completion of its own ring.
  task automatic local_beside_pause_phase(input int cls, input int missing);
    item_t it;
    prefix_t p;
    tlp_hdr_t ur;
    int first;
    int cycles;
    gen_items.delete();
    cur_slot = 0;
    it = directed_item(cls, 32);
    it.split = (cls == CLASS_CPL);
    first = slots_of(it.len_dw) - missing;

    p = '0;
    p.kind = PFX_TLP;
    p.host = 1;
    p.tlp_class = ClassW'(cls);
    p.length_dw = LenW'(it.len_dw);
    p.seg_slots = SegSlotsW'(first);
    start_segment(1, cls);
    put_slot({it.hdr[95:0], p}, 1, cls, 1'b1);
    it.beat = (slots.size() - 1) / BeatSlots;
    it.last_beat = it.beat;
    for (int j = 0; j < first; j++) put_slot(data_slot(it, j), 1, cls, 1'b0);
    pad_flit();
    gen_items.push_back(it);
    expected[1].push_back(it);
    if (cls == CLASS_P) p_order[1].push_back(it.seq);
    if (cls == CLASS_CPL) cpl_lookups.push_back(it);
    exp_rel_count[1][cls]++;
    exp_rel_slots[1][cls] += slots_of(it.len_dw);
    send_stream();

    // header taken and the first slots read, completion credit back from earlier phases
    cycles = 0;
    while ((in_flight[1].size() == 0 || return_hdr[1][CLASS_CPL] != 0) && cycles < 2000) begin
      @(posedge clk);
      cycles++;
    end
    if (in_flight[1].size() == 0) fail("pause phase: the paused header never left");
    repeat (20) @(posedge clk);
    #0.5;
    ur = random_hdr(CLASS_CPL, 1'b0, 0);
    offer_ur(1, ur);
    wait_local_out(40, cycles);
    if (cpl_local[1].size() != 0)
      fail($sformatf("pause phase: local completion held behind a %s missing %0d slots",
                     tlp_name(cls), missing));
    if (in_flight[1].size() == 0) fail("pause phase: the paused tlp ended before its last segment");
    $display("pause phase: local completion out %0d cycles after it was taken, %s missing %0d slots",
             cycles, tlp_name(cls), missing);
    #0.5;

    // the abort of the paused completion's own request waits for its last beat
    if (cls == CLASS_CPL) begin
      tlp_hdr_t ca;
      ca = random_hdr(CLASS_CPL, 1'b0, 0);
      ca[95:72] = it.out_hdr[95:72];
      ca[23] = it.out_hdr[23];
      ca[19] = it.out_hdr[19];
      offer_ca(1, ca, entry_of(it.hdr));
      repeat (40) @(posedge clk);
      #0.5;
      if (cpl_local[1].size() != 1 || in_flight[1].size() == 0)
        fail("pause phase: abort passed the paused completion of its own request");
    end

    // the rest of the paused tlp
    gen_items.delete();
    p = '0;
    p.kind = PFX_TLP;
    p.host = 1;
    p.tlp_class = ClassW'(cls);
    p.cont = 1'b1;
    p.seg_end = 1'b1;
    p.seg_slots = SegSlotsW'(missing);
    start_segment(1, cls);
    put_slot({96'd0, p}, 1, cls, 1'b1);
    for (int j = first; j < slots_of(it.len_dw); j++) put_slot(data_slot(it, j), 1, cls, 1'b0);
    pad_flit();
    send_stream();
    if (cls == CLASS_CPL) begin
      cycles = 0;
      while (cpl_local[1].size() != 0 && cycles < 2000) begin
        @(posedge clk);
        #0.1;
        cycles++;
      end
      if (cpl_local[1].size() != 0) fail("pause phase: abort never left");
    end
    wait_idle();
    p_order[1].delete();
    check_phase($sformatf("local completion beside a %s missing %0d slots", tlp_name(cls),
                          missing));
  endtask

  // header-only tlp on an idle link, beat in to header out
  task automatic measure_latency();
    item_t  it;
    longint start;
    gen_items.delete();
    cur_slot = 0;
    it.kind = IT_TLP;
    it.host = 2;
    it.cls = CLASS_P;
    it.hdr_4dw = 1'b0;
    it.len_dw = 0;
    it.hdr = random_hdr(CLASS_P, 1'b0, 0);
    it.out_hdr = it.hdr;
    it.drop = 1'b0;
    it.local_cpl = 1'b0;
    it.data.delete();
    emit_item(it);
    it.beat = prefix_beat;
    gen_items.push_back(it);
    pad_flit();
    register_items();
    start = cycle;
    fork
      send_stream();
      begin
        while (!host_egr_hdr_valid[2]) @(posedge clk);
        latency = int'(cycle - start);
      end
    join
    wait_idle();
    $display("latency from beat 0 to port header: %0d cycles", latency);
    if (latency > 7) fail("latency above the budget");
  endtask

  initial begin
    void'($urandom(Seed));
    $display("lbn_rx_tb seed %0d", Seed);
    hs_ctrl = '0;
    lrx_dfr_valid = 1'b0;
    lrx_dfr_beat = '0;
    lrx_dfr_beat_idx = '0;
    ing_eg_ur_valid = '0;
    trk_eg_ca_valid = '0;
    ing_eg_ur_hdr = '0;
    trk_eg_ca_hdr = '0;
    trk_eg_ca_idx = '0;
    trk_eg_ca_follows = '0;
    ing_eg_alloc_valid = '0;
    trk_eg_alloc_idx = '0;
    trk_dfr_cut = '0;
    host_link_up = '0;
    rsp_pipe = '0;
    cfg_ring.hdr_size[CLASS_P] = 64;
    cfg_ring.hdr_size[CLASS_NP] = 32;
    cfg_ring.hdr_size[CLASS_CPL] = 544;
    cfg_ring.data_size[CLASS_P] = 256;
    cfg_ring.data_size[CLASS_NP] = 64;
    cfg_ring.data_size[CLASS_CPL] = 704;
    // link credits cover the rings, less room kept for local completions
    for (int c = 0; c < NumClasses; c++) begin
      link_hdr_limit[c]  = int'(cfg_ring.hdr_size[c]) - ((c == CLASS_CPL) ? 64 : 0);
      link_data_limit[c] = int'(cfg_ring.data_size[c]);
    end
    for (int h = 0; h < NumHosts; h++) begin
      for (int c = 0; c < NumClasses; c++) begin
        int hi;
        int di;
        hi = ($urandom_range(0, 3) == 0) ? 0 : $urandom_range(1, 12);
        di = ($urandom_range(0, 3) == 0) ? 0 : $urandom_range(32, 200);
        host_egr_cred_hdr_init[h][c] = PortCredHdrW'(hi);
        host_egr_cred_data_init[h][c] = PortCredDataW'(di);
        credit_hdr[h][c] = hi;
        credit_data[h][c] = di;
        credit_infinite_hdr[h][c] = (hi == 0);
        credit_infinite_data[h][c] = (di == 0);
      end
      hs_ctrl[h].up = 1'b1;
    end
    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b1;
    repeat (4) @(posedge clk);
    #0.5 host_link_up = '1;
    repeat (4) @(posedge clk);
    #0.5;
    measure_latency();
    run_phase("all hosts up", NumItems, 0, -1);
    run_phase("stray completions", NumItems, 30, -1);
    run_phase("host 1 down", NumItems, 10, 1);
    seg_pct  = 40;
    null_pct = 15;
    err_pct  = 3;
    run_phase("segments", NumItems, 10, -1);
    run_phase("segments, host 2 down", NumItems, 10, 2);
    cut_pct  = 30;
    run_phase("segments, completions cut", NumItems, 10, -1);
    seg_pct  = 0;
    null_pct = 0;
    err_pct  = 0;
    cut_pct  = 0;
    $display("segments: %0d continuations, %0d nullified, %0d cut, %0d discontinued at the port",
             segments, nullifies, cuts_sent, discontinued);
    if (cuts_sent == 0) fail("no completion cut");
    reinit_phase(CLASS_P, 1'b0, 1'b0);
    reinit_phase(CLASS_CPL, 1'b1, 1'b0);
    reinit_local_phase();
    reinit_phase(CLASS_P, 1'b0, 1'b1);
    reinit_phase(CLASS_CPL, 1'b1, 1'b1);
    host_up_phase();
    host_up_down_phase();
    for (int lead = 0; lead < 4; lead++) far_lost_phase(lead);
    held_posted_phase();
    held_posted_cpl_phase();
    local_beside_pause_phase(CLASS_P, 2);
    local_beside_pause_phase(CLASS_P, 4);
    local_beside_pause_phase(CLASS_CPL, 2);
    local_beside_pause_phase(CLASS_CPL, 4);
    cut_busy_phase();
    cut_straddle_phase();
    cpl_before_loss_phase();
    link_reset_phase(80);
    run_phase("after link reset", NumItems, 10, -1);
    $display("aborts taken behind completions of their own request: %0d", aborts_behind_own);
    if (aborts_behind_own < 20) fail("too few aborts behind completions of their own request");
    $display("PASS lbn_rx_tb");
    $finish;
  end

endmodule
