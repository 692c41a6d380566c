`timescale 1ps / 1ps

module lbn_ingress_flush_tb;
  import lbn_pkg::*;

  localparam int ClkPeriod = 1875;
  localparam int FlushCycles = 8;
  localparam int CaseCycles = 200;

  typedef enum int {
    AT_HANDSHAKE,
    AT_DECODE,
    AT_BEAT,
    AT_OFFSET
  } flush_point_e;

  // what a non-posted request must end with
  typedef enum int {
    END_ENTRY,
    END_ABORT,
    END_UR,
    END_NONE
  } np_end_e;

  logic                                           clk;
  logic                                           rst_n;
  logic                                           hdr_valid;
  logic                                           hdr_ready;
  tlp_hdr_t                                       hdr;
  logic                                           data_valid;
  logic                                           data_ready;
  logic       [ PortDataW-1:0]                    data;
  logic                                           data_last;
  logic                                           data_disc;
  logic       [NumClasses-1:0]                    cred_hdr_inc;
  logic       [NumClasses-1:0][ PortCredIncW-1:0] cred_data_inc;
  logic       [NumClasses-1:0][ PortCredHdrW-1:0] cred_hdr_init;
  logic       [NumClasses-1:0][PortCredDataW-1:0] cred_data_init;
  ring_cfg_t                                      cfg_ring;
  host_ctrl_t                                     hs_ctrl;
  logic                                           st_data_valid;
  logic       [    ClassW-1:0]                    st_data_class;
  logic       [           2:0]                    st_data_count;
  logic       [     BeatW-1:0]                    st_data;
  logic                                           st_hdr_valid;
  hdr_entry_t                                     st_hdr;
  logic                                           st_abort;
  logic                                           st_hdr_open;
  logic                                           st_close;
  logic                                           st_nullify;
  logic                                           st_apply;
  logic       [NumClasses-1:0][     RingHdrW-1:0] free_hdr;
  logic       [NumClasses-1:0][      RingSlotW:0] free_data;
  logic                                           alloc_valid;
  trk_alloc_t                                     alloc;
  logic       [           7:0]                    promised;
  logic                                           np_write;
  logic                                           ur_valid;
  logic                                           ur_ready;
  tlp_hdr_t                                       ur_hdr;
  logic                                           hs_empty;
  ing_event_t                                     event_pulse;
  tlp_hdr_t                                       log_hdr;
  logic                                           abandon;
  logic                                           np_owed;
  logic                                           late_beat;
  logic                                           far_reset;

  lbn_ingress #(
      .FIREWALL_EN(1'b0)
  ) u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .host_ing_hdr_valid       (hdr_valid),
      .host_ing_hdr_ready       (hdr_ready),
      .host_ing_hdr             (hdr),
      .host_ing_data_valid      (data_valid),
      .host_ing_data_ready      (data_ready),
      .host_ing_data            (data),
      .host_ing_data_last       (data_last),
      .host_ing_data_discontinue(data_disc),
      .host_ing_cred_hdr_inc    (cred_hdr_inc),
      .host_ing_cred_data_inc   (cred_data_inc),
      .host_ing_cred_hdr_init   (cred_hdr_init),
      .host_ing_cred_data_init  (cred_data_init),
      .host_link_up             (link_up),
      .host_hot_reset           (hot_reset),
      .cfg_max_payload          (3'd2),
      .cfg_firewall             ('0),
      .cfg_ring                 (cfg_ring),
      .hs_ctrl                  (hs_ctrl),
      .ing_st_data_valid        (st_data_valid),
      .ing_st_data_class        (st_data_class),
      .ing_st_data_count        (st_data_count),
      .ing_st_data              (st_data),
      .ing_st_hdr_valid         (st_hdr_valid),
      .ing_st_hdr               (st_hdr),
      .ing_st_abort             (st_abort),
      .ing_st_hdr_open          (st_hdr_open),
      .ing_st_close             (st_close),
      .ing_st_nullify           (st_nullify),
      .st_ing_discarded         (1'b0),
      .ing_st_apply             (st_apply),
      .ing_st_ring              (),
      .st_ing_free_hdr          (free_hdr),
      .st_ing_free_data         (free_data),
      .st_ing_rel_valid         (1'b0),
      .st_ing_rel_hdrs          ('0),
      .st_ing_rel_class         ('0),
      .st_ing_rel_slots         ('0),
      .st_ing_empty             (1'b1),
      .ing_trk_alloc_valid      (alloc_valid),
      .ing_trk_alloc            (alloc),
      .trk_ing_alloc_idx        ('0),
      .trk_ing_free_count       ((TrkIdxW + 1)'(TrkEntries)),
      .ing_cm_np_promised       (promised),
      .ing_cm_np_write          (np_write),
      .cm_ing_cpl_hdr_free      ('1),
      .ing_eg_ur_valid          (ur_valid),
      .eg_ing_ur_ready          (ur_ready),
      .ing_eg_ur_hdr            (ur_hdr),
      .hs_ing_abandon           (abandon),
      .hs_ing_far_reset         (far_reset),
      .ing_hs_np_owed           (np_owed),
      .ing_hs_empty             (hs_empty),
      .ing_rg_event             (event_pulse),
      .ing_rg_log_hdr           (log_hdr),
      .ing_rg_late_beat         (late_beat)
  );

  // controller model: headers in order, the beats of a TLP once its header is taken, after a
  // gap of that many cycles
  typedef struct {
    tlp_hdr_t hdr;
    int       beats;
    bit       np;
    bit       disc;
    int       gap;
  } tlp_t;

  // requests seen at the port, by tag, with how each ended
  typedef struct {
    tlp_t hdr_tlp;
    int   entries;
    int   aborts;
    int   urs;
    int   beats;
    bit   abort_first;
    bit   reset_ended;
  } np_seen_t;

  tlp_t   hdr_q     [$];
  tlp_t   beat_q    [$];
  int     beat_idx;
  longint cycle;
  int     taken;
  int     beats_taken;
  int     flush_left;
  bit     armed;
  flush_point_e arm_point;
  int     arm_count;
  int     arm_hdrs;
  int     malformed_seen;
  logic   [7:0] stored_tag [$];
  logic   [7:0] beat_tag   [$];
  int     data_hold;
  longint taken_at;
  np_seen_t np_seen [logic [7:0]];
  int     np_credits;
  int     strange_cpl;
  bit     down_flush;
  int     abandon_after;
  int     abandon_left;
  int     late_beats;
  int     owed_cycles;
  bit     manual_ctrl;
  bit     far_reset_q;
  int     closed_taken;
  logic   link_up;
  logic   hot_reset;
  int     hot_at;
  int     hot_cycles;
  int     hot_wait;
  int     hot_left;
  int     hdr_spent [NumClasses];
  int     data_spent[NumClasses];
  int     hdr_back  [NumClasses];
  int     data_back [NumClasses];
  logic   [PortDataW-1:0] beat_data[$];
  tlp_hdr_t event_hdr[$];
  ing_event_t event_seen[$];
  int     edge_tag;
  bit     edge_hit;
  longint last_np_at;
  logic   [7:0] last_np_tag;

  // a memory write whose tag also marks every data word
  function automatic tlp_t mwr(input int length_dw, input logic [7:0] tag);
    tlp_t     t;
    tlp_dw0_t dw0;
    dw0          = '0;
    dw0.fmt      = FmtData3Dw;
    dw0.tlp_type = TypeMem;
    dw0.length   = LenW'(length_dw);
    t.hdr        = '0;
    t.hdr[31:0]  = dw0;
    t.hdr[63:32] = {16'h0100, tag, 8'hff};
    t.hdr[95:64] = 32'h0002_0000;
    t.beats      = (length_dw + 7) / 8;
    t.np         = 1'b0;
    t.disc       = 1'b0;
    t.gap        = 0;
    return t;
  endfunction

  // a write whose beats wait that many cycles after its header
  function automatic tlp_t mwr_paused(input int length_dw, input logic [7:0] tag, input int gap);
    tlp_t t;
    t     = mwr(length_dw, tag);
    t.gap = gap;
    return t;
  endfunction

  // a 4-byte read with the first byte disabled, so its completion carries 3 bytes at 0x45
  function automatic tlp_t mrd(input logic [7:0] tag);
    tlp_t t;
    t.hdr        = '0;
    t.hdr[31:24] = 8'h00;
    t.hdr[22:20] = 3'd2;
    t.hdr[13]    = 1'b1;
    t.hdr[9:0]   = 10'd1;
    t.hdr[63:32] = {16'h0b17, tag, 8'h0e};
    t.hdr[95:64] = 32'h0002_0044;
    t.beats      = 0;
    t.np         = 1'b1;
    t.disc       = 1'b0;
    t.gap        = 0;
    return t;
  endfunction

  // an 8-byte FetchAdd in one beat
  function automatic tlp_t fetch_add(input logic [7:0] tag, input int gap, input bit disc);
    tlp_t t;
    t.hdr        = '0;
    t.hdr[31:24] = 8'h4c;
    t.hdr[9:0]   = 10'd2;
    t.hdr[63:32] = {16'h0b18, tag, 8'hff};
    t.hdr[95:64] = 32'h0003_0008;
    t.beats      = 1;
    t.np         = 1'b1;
    t.disc       = disc;
    t.gap        = gap;
    return t;
  endfunction

  // a configuration read of two DW, which is malformed and gets a UR
  function automatic tlp_t bad_cfg_rd(input logic [7:0] tag);
    tlp_t t;
    t.hdr        = '0;
    t.hdr[31:24] = 8'h04;
    t.hdr[9:0]   = 10'd2;
    t.hdr[63:32] = {16'h0b19, tag, 8'h0f};
    t.hdr[95:64] = 32'h0100_0010;
    t.beats      = 0;
    t.np         = 1'b1;
    t.disc       = 1'b0;
    t.gap        = 0;
    return t;
  endfunction

  // a completion with data for a read of the far host, its tag in DW2 and in every data word
  function automatic tlp_t cpl_data(input int length_dw, input logic [7:0] tag);
    tlp_t     t;
    tlp_dw0_t dw0;
    dw0          = '0;
    dw0.fmt      = FmtData3Dw;
    dw0.tlp_type = TypeCpl;
    dw0.length   = LenW'(length_dw);
    t.hdr        = '0;
    t.hdr[31:0]  = dw0;
    t.hdr[63:32] = {16'h0c00, 4'h0, 12'(4 * length_dw)};
    t.hdr[95:64] = {16'h0100, tag, 8'h00};
    t.beats      = (length_dw + 7) / 8;
    t.np         = 1'b0;
    t.disc       = 1'b0;
    t.gap        = 0;
    return t;
  endfunction

  // a write with EP set and a nonzero DW3, which a 3 DW header carries but does not use
  function automatic tlp_t mwr_poisoned(input int length_dw, input logic [7:0] tag);
    tlp_t t;
    t             = mwr(length_dw, tag);
    t.hdr[14]     = 1'b1;
    t.hdr[127:96] = 32'h5a5a_0000 | 32'(tag);
    return t;
  endfunction

  // class and data credits as the controller counts them
  function automatic int class_of(input tlp_hdr_t h);
    if (h[28:24] == TypeCpl) return int'(CLASS_CPL);
    if (h[28:24] == 5'b01100) return int'(CLASS_NP);
    if (h[28:24] == TypeMem && !h[30]) return int'(CLASS_NP);
    return int'(CLASS_P);
  endfunction

  function automatic int credit_slots_of(input tlp_hdr_t h);
    int length;
    if (!h[30]) return 0;
    length = (h[9:0] == '0) ? 1024 : int'(h[9:0]);
    return (length + 3) / 4;
  endfunction

  // completion that the adapter itself returns for a request: no data, completer ID 0, the
  // requester's ID, tag, traffic class and attributes, the bytes the request asked for, and the
  // address of its first byte for a memory read
  function automatic tlp_hdr_t local_cpl(input tlp_hdr_t req, input logic [2:0] status);
    tlp_hdr_t c;
    int bytes;
    int lower;
    logic [3:0] first_be;
    bytes = 4;
    lower = 0;
    if (req[28:24] == 5'b00000 && !req[30]) begin
      first_be = req[35:32];
      bytes = 4;
      for (int b = 0; b < 4 && !first_be[b]; b++) begin
        bytes--;
        lower++;
      end
      for (int b = 3; b >= 0 && !first_be[b]; b--) bytes--;
      lower += int'(req[70:66]) * 4;
    end else if (req[28:24] == 5'b01100) begin
      bytes = int'(req[9:0]) * 4;
    end
    c = '0;
    c[28:24] = 5'b01010;
    c[23]    = req[23];
    c[22:20] = req[22:20];
    c[19]    = req[19];
    c[18]    = req[18];
    c[13:12] = req[13:12];
    c[47:45] = status;
    c[43:32] = 12'(bytes);
    c[95:80] = req[63:48];
    c[79:72] = req[47:40];
    c[70:64] = 7'(lower);
    return c;
  endfunction

  task automatic fail(input string reason);
    $display("FAIL lbn_ingress_flush_tb: %s (cycle %0d)", reason, cycle);
    $fatal(1, reason);
  endtask

  initial begin
    clk = 1'b0;
    forever #(ClkPeriod / 2) clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      // an np taken in the last cycle before the far hot reset rises is ended by it
      if (far_reset && !far_reset_q && last_np_at == cycle - 1 && np_seen.exists(last_np_tag))
        np_seen[last_np_tag].reset_ended = 1;
      far_reset_q = far_reset;
      if (hdr_valid && hdr_ready) begin
        tlp_t t;
        t = hdr_q.pop_front();
        if (t.np) begin
          bit ended;
          ended = far_reset || hs_ctrl.egr_flush || hs_ctrl.drain_late;
          np_seen[t.hdr[47:40]] = '{hdr_tlp: t, entries: 0, aborts: 0, urs: 0, beats: 0,
                                    abort_first: 0, reset_ended: ended};
          np_credits--;
          last_np_at  = cycle;
          last_np_tag = t.hdr[47:40];
          if (edge_tag == int'(t.hdr[47:40])) edge_hit = 1'b1;
        end
        if (t.gap != 0) data_hold = t.gap;
        if (t.beats != 0) beat_q.push_back(t);
        if (class_of(t.hdr) != int'(CLASS_NP)) hdr_spent[class_of(t.hdr)]++;
        if (manual_ctrl && !hs_ctrl.ing_accept) closed_taken++;
        data_spent[class_of(t.hdr)] += credit_slots_of(t.hdr);
        taken++;
        taken_at = cycle;
      end
      if (cred_hdr_inc[CLASS_NP]) np_credits++;
      for (int c = 0; c < NumClasses; c++) begin
        if (cred_hdr_inc[c] && c != int'(CLASS_NP)) hdr_back[c]++;
        data_back[c] += int'(cred_data_inc[c]);
      end
      if (alloc_valid) begin
        if (np_seen.exists(alloc.orig_tag[7:0])) np_seen[alloc.orig_tag[7:0]].entries++;
        else strange_cpl++;
      end
      if (ur_valid && ur_ready) begin
        logic [7:0] tag;
        tag = ur_hdr[79:72];
        if (!np_seen.exists(tag)) begin
          strange_cpl++;
        end else if (ur_hdr === local_cpl(np_seen[tag].hdr_tlp.hdr, CplStatusCa)) begin
          np_seen[tag].aborts++;
        end else if (ur_hdr === local_cpl(np_seen[tag].hdr_tlp.hdr, CplStatusUr)) begin
          np_seen[tag].urs++;
        end else begin
          $display("completion %h for tag %h, abort would be %h", ur_hdr, tag,
                   local_cpl(np_seen[tag].hdr_tlp.hdr, CplStatusCa));
          strange_cpl++;
        end
      end
      if (data_valid && data_ready) begin
        logic [7:0] tag;
        tag = beat_q[0].hdr[47:40];
        if (beat_q[0].np && np_seen.exists(tag)) begin
          if (np_seen[tag].beats == 0) np_seen[tag].abort_first = (np_seen[tag].aborts != 0);
          np_seen[tag].beats++;
        end
        beats_taken++;
        beat_idx++;
        if (beat_idx == beat_q[0].beats) begin
          void'(beat_q.pop_front());
          beat_idx = 0;
        end
      end
      if (st_hdr_valid) stored_tag.push_back(st_hdr.hdr[47:40]);
      if (st_data_valid) beat_tag.push_back(st_data[31:24]);
      if (st_data_valid) beat_data.push_back(st_data[PortDataW-1:0]);
      if (event_pulse != '0) begin
        event_hdr.push_back(log_hdr);
        event_seen.push_back(event_pulse);
      end
      if (event_pulse.malformed) malformed_seen++;
      if (late_beat) late_beats++;
      if (np_owed) owed_cycles++;
    end
  end

  always @(negedge clk) begin
    bit beat_on;
    if (data_hold > 0) data_hold--;
    beat_on = (beat_q.size() != 0) && (data_hold == 0);
    hdr_valid  <= (hdr_q.size() != 0);
    hdr        <= (hdr_q.size() != 0) ? hdr_q[0].hdr : '0;
    data_valid <= beat_on;
    data_last  <= beat_on && (beat_idx + 1 == beat_q[0].beats);
    data_disc  <= beat_on && (beat_idx + 1 == beat_q[0].beats) && beat_q[0].disc;
    data       <= beat_on ? {8{beat_q[0].hdr[47:40], 8'(beat_idx), 16'h0}} : '0;

    // the flush starts in the cycle that the state of the port meets the armed point
    if (armed && rst_n) begin
      if ((arm_point == AT_HANDSHAKE && hdr_q.size() == 1 && taken == arm_hdrs - 1 && hdr_ready)
          || (arm_point == AT_DECODE && taken == arm_hdrs && u_dut.decode_valid_q)
          || (arm_point == AT_BEAT && taken == arm_hdrs && !u_dut.decode_valid_q
              && beats_taken == arm_count)
          || (arm_point == AT_OFFSET && taken == arm_hdrs && cycle == taken_at + arm_count)) begin
        armed = 1'b0;
        flush_left = (abandon_after > 0) ? abandon_after + 4 :
            (abandon_after < 0) ? 3 * FlushCycles : FlushCycles;
        abandon_left = abandon_after;
        hot_wait = hot_at;
        hot_left = hot_cycles;
      end
    end
    abandon <= 1'b0;
    if (abandon_left > 0) begin
      abandon_left--;
      abandon <= (abandon_left == 0);
    end else if (abandon_after < 0 && flush_left > 0 && beat_on && data_ready
                 && (beat_idx + 1 == beat_q[0].beats)) begin
      // abandon in the cycle that the owed last beat is taken
      abandon <= 1'b1;
      abandon_after = 0;
    end
    // the far host loss cases drive the control word themselves
    if (!manual_ctrl) begin
      if (flush_left > 0) begin
        flush_left--;
        hs_ctrl.ing_flush  <= 1'b1;
        hs_ctrl.egr_flush  <= down_flush;
        hs_ctrl.ing_accept <= 1'b0;
      end else begin
        hs_ctrl.ing_flush  <= 1'b0;
        hs_ctrl.egr_flush  <= 1'b0;
        hs_ctrl.ing_accept <= 1'b1;
      end
    end

    // A local hot reset inside the flush closes the port, and the controller model forgets every
    // header and beat it still owed, as a controller that starts afresh.
    hot_reset <= 1'b0;
    if (hot_left > 0 && hot_wait > 0) begin
      hot_wait--;
    end else if (hot_left > 0) begin
      hot_left--;
      hot_reset <= 1'b1;
      down_flush = 1'b1;
      hs_ctrl.egr_flush <= 1'b1;
      hdr_q.delete();
      beat_q.delete();
      beat_idx  = 0;
      data_hold = 0;
      hdr_valid  <= 1'b0;
      data_valid <= 1'b0;
      data_last  <= 1'b0;
      data_disc  <= 1'b0;
    end
  end

  // reset the port and the controller model
  task automatic restart(input bit hold_cpl, input bit local_down, input int abandon_at);
    rst_n <= 1'b0;
    hdr_q.delete();
    beat_q.delete();
    stored_tag.delete();
    beat_tag.delete();
    beat_data.delete();
    event_hdr.delete();
    event_seen.delete();
    np_seen.delete();
    beat_idx       = 0;
    taken          = 0;
    beats_taken    = 0;
    flush_left     = 0;
    armed          = 1'b0;
    malformed_seen = 0;
    data_hold      = 0;
    strange_cpl    = 0;
    down_flush     = local_down;
    ur_ready       = !hold_cpl;
    abandon_after  = abandon_at;
    abandon_left   = 0;
    late_beats     = 0;
    owed_cycles    = 0;
    link_up        = 1'b1;
    hot_reset      = 1'b0;
    hot_wait       = 0;
    hot_left       = 0;
    closed_taken   = 0;
    far_reset      = 1'b0;
    far_reset_q    = 1'b0;
    edge_tag       = -1;
    edge_hit       = 1'b0;
    last_np_at     = -10;
    for (int c = 0; c < NumClasses; c++) begin
      hdr_spent[c]  = 0;
      data_spent[c] = 0;
      hdr_back[c]   = 0;
      data_back[c]  = 0;
    end
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;
    repeat (3) @(negedge clk);
    np_credits = int'(cred_hdr_init[CLASS_NP]);
  endtask

  // A far host loss opens the port's loss window for drain + down cycles: flush and a closed
  // far tunnel for the drain, which ends once the ingress is empty from cycle drain on, then the
  // far hot reset with the flush over. With edge_at set the drain ends instead in the cycle in
  // which the NP of that tag is taken, and with late_at set its timer ends in that cycle. Every TLP presented in the window must be dropped whole,
  // with no store write, event, tracker entry or UR and with its credits back, also when it is
  // taken after the window. An NP among them gets exactly one Completer Abort, unless it was
  // discontinued, or taken in the last cycle before the far hot reset, with it high, after the
  // drain timer or with the completions discarded, where the reset ends it. A local link-down does not end the window:
  // with link_drop 1 the link goes down and up in the hot reset part, with 2 it is down when
  // the loss comes, and the late TLPs presented after the link-up must be dropped as well.
  // Without a link-down every TLP of the window must be taken before the port opens, also
  // behind the beats of a write that are still owed.
  task automatic run_loss_case(input string name, input tlp_t window[$], input int present_at,
                               input int drain, input int down, input int link_drop,
                               input tlp_t late[$], input int edge_at = -1,
                               input int late_at = -1);
    int down_at;
    bit drained;
    restart(0, 0, 0);
    edge_tag = edge_at;
    drained = 1'b0;
    manual_ctrl = 1'b1;
    hs_ctrl.up <= 1'b1;
    hs_ctrl.ing_accept <= 1'b1;
    repeat (4) @(negedge clk);
    if (link_drop == 2) begin
      link_up <= 1'b0;
      hs_ctrl.egr_flush <= 1'b1;
      hs_ctrl.ing_flush <= 1'b1;
      hs_ctrl.ing_accept <= 1'b0;
      hs_ctrl.up <= 1'b0;
      repeat (3) @(negedge clk);
    end

    hs_ctrl.far_lost   <= 1'b1;
    hs_ctrl.ing_flush  <= 1'b1;
    hs_ctrl.ing_accept <= 1'b0;
    hs_ctrl.up         <= 1'b0;
    down_at = (link_drop == 1) ? drain + 3 : -4;
    for (int i = 1; i <= drain + down; i++) begin
      @(negedge clk);
      hs_ctrl.far_lost <= 1'b0;
      if (i == present_at) foreach (window[j]) hdr_q.push_back(window[j]);
      if (i == late_at) hs_ctrl.drain_late <= 1'b1;
      if (!drained && ((edge_at < 0) ? (i >= drain && hs_empty) : edge_hit)) begin
        hs_ctrl.ing_flush  <= 1'b0;
        hs_ctrl.drain_late <= 1'b0;
        far_reset          <= 1'b1;
        drained = 1'b1;
      end
      if (i == down_at) begin
        link_up <= 1'b0;
        hs_ctrl.egr_flush <= 1'b1;
        hdr_q.delete();
        beat_q.delete();
        beat_idx  = 0;
        data_hold = 0;
      end

      // the controller takes fresh credits at its link-up
      if (link_drop != 0 && i == down_at + 7) begin
        link_up <= 1'b1;
        for (int c = 0; c < NumClasses; c++) begin
          hdr_spent[c]  = 0;
          data_spent[c] = 0;
          hdr_back[c]   = 0;
          data_back[c]  = 0;
        end
      end
      if (link_drop != 0 && i == down_at + 9) np_credits = int'(cred_hdr_init[CLASS_NP]);
      if (link_drop != 0 && i == down_at + 10) foreach (late[j]) hdr_q.push_back(late[j]);
    end
    if (!drained) fail($sformatf("%s: the drain never ended", name));
    hs_ctrl.ing_accept <= 1'b1;
    hs_ctrl.up         <= 1'b1;
    hs_ctrl.egr_flush  <= 1'b0;
    far_reset          <= 1'b0;
    if (link_drop == 0 && closed_taken != window.size()) begin
      fail($sformatf("%s: %0d of %0d headers taken before the port opened", name, closed_taken,
                     window.size()));
    end
    repeat (10) @(negedge clk);
    hdr_q.push_back(mwr(8, 8'hb0));
    repeat (CaseCycles) @(negedge clk);
    manual_ctrl = 1'b0;

    if (beat_q.size() != 0 || hdr_q.size() != 0) fail($sformatf("%s: port did not drain", name));
    if (stored_tag.size() != 1 || stored_tag[0] != 8'hb0) begin
      fail($sformatf("%s: %0d headers stored, first tag %h", name, stored_tag.size(),
                     stored_tag.size() != 0 ? stored_tag[0] : 8'h00));
    end
    if (beat_tag.size() != 1 || beat_tag[0] != 8'hb0) begin
      fail($sformatf("%s: %0d beats stored, first of tag %h", name, beat_tag.size(),
                     beat_tag.size() != 0 ? beat_tag[0] : 8'h00));
    end
    if (event_seen.size() != 0) fail($sformatf("%s: %0d ingress events", name, event_seen.size()));
    if (strange_cpl != 0) fail($sformatf("%s: %0d allocations or completions for no request", name,
                                         strange_cpl));
    foreach (np_seen[tag]) begin
      int want_aborts;
      want_aborts = int'(!np_seen[tag].hdr_tlp.disc && !np_seen[tag].reset_ended);
      if (np_seen[tag].entries != 0 || np_seen[tag].aborts != want_aborts
          || np_seen[tag].urs != 0) begin
        fail($sformatf("%s: request %h has %0d entries, %0d aborts and %0d URs, not %0d aborts",
                       name, tag, np_seen[tag].entries, np_seen[tag].aborts, np_seen[tag].urs,
                       want_aborts));
      end
    end

    // the stored TLPs keep their credits, since nothing releases them here
    for (int c = 0; c < NumClasses; c++) begin
      int hdr_held;
      int data_held;
      hdr_held  = (c == int'(CLASS_P)) ? 1 : 0;
      data_held = (c == int'(CLASS_P)) ? 2 : 0;
      if (c != int'(CLASS_NP) && hdr_spent[c] - hdr_back[c] != hdr_held) begin
        fail($sformatf("%s: class %0d header credits, %0d taken and %0d returned", name, c,
                       hdr_spent[c], hdr_back[c]));
      end
      if (data_spent[c] - data_back[c] != data_held) begin
        fail($sformatf("%s: class %0d data credits, %0d taken and %0d returned", name, c,
                       data_spent[c], data_back[c]));
      end
    end
    if (np_credits != int'(promised)) begin
      fail($sformatf("%s: the controller holds %0d NP header credits, the promise is %0d", name,
                     np_credits, promised));
    end
    $display("%s: no TLP of the loss window was stored", name);
  endtask

  // Data words past the Length of the last beat must reach the store as zero.
  task automatic run_mask_case(input string name, input tlp_t t);
    int length;
    int dw;
    restart(0, 0, 0);
    hdr_q.push_back(t);
    repeat (40) @(negedge clk);
    length = (t.hdr[9:0] == '0) ? 1024 : int'(t.hdr[9:0]);
    if (beat_data.size() != t.beats) fail($sformatf("%s: %0d beats stored, expected %0d", name,
                                                    beat_data.size(), t.beats));
    dw = 0;
    foreach (beat_data[b]) begin
      for (int j = 0; j < PortDataW / 32; j++) begin
        logic [31:0] want;
        want = (dw < length) ? {t.hdr[47:40], 8'(b), 16'h0} : 32'h0;
        if (beat_data[b][32*j+:32] !== want) begin
          fail($sformatf("%s: beat %0d DW %0d stored as %h, expected %h", name, b, j,
                         beat_data[b][32*j+:32], want));
        end
        dw++;
      end
    end
    $display("%s: nothing past the Length was stored", name);
  endtask

  // The header log reads zero after reset and holds the whole header, DW3 included, of every
  // TLP that raises an ingress event.
  task automatic run_log_case(input string name, input tlp_t t, input ing_event_t want);
    restart(0, 0, 0);
    if (log_hdr !== '0) fail($sformatf("%s: header log reads %h after reset", name, log_hdr));
    hdr_q.push_back(t);
    repeat (40) @(negedge clk);
    if (event_seen.size() != 1 || event_seen[0] != want) begin
      fail($sformatf("%s: %0d events, first %b, expected %b", name, event_seen.size(),
                     event_seen.size() != 0 ? event_seen[0] : '0, want));
    end
    if (event_hdr[0] !== t.hdr) begin
      fail($sformatf("%s: header log %h at the event, expected %h", name, event_hdr[0], t.hdr));
    end
    $display("%s: the header log holds the TLP", name);
  endtask

  // Headers cut off by the flush are sent before it, the header of tag 8'hb0 after it. That one
  // must reach the store alone with its own beat. Every request among the cut headers must end
  // as listed: with a tracker entry, exactly one completer abort, its UR, or nothing.
  task automatic run_case(input string name, input tlp_t cut[$], input flush_point_e point,
                          input int count, input np_end_e ends[$], input bit hold_cpl,
                          input bit local_down);
    run_abandon_case(name, cut, point, count, ends, hold_cpl, local_down, 0, 0);
  endtask

  // With abandon_at above 0 the drain timer abandons the owed requests that many cycles after
  // the flush starts, and below 0 in the cycle that an owed last beat is taken. The flush then
  // lasts until a few cycles after it, as in a drain. Every request must end as listed, the
  // abandoned ones with their abort before their first beat, and the beats taken after the
  // abandon must be counted as late.
  task automatic run_abandon_case(input string name, input tlp_t cut[$],
                                  input flush_point_e point, input int count,
                                  input np_end_e ends[$], input bit hold_cpl,
                                  input bit local_down, input int abandon_at,
                                  input int want_late);
    int guard;
    restart(hold_cpl, local_down, abandon_at);

    // flush in the cycle that the last header is taken, while it is in the decode register,
    // after that many beats of the TLP in the write stage, or that many cycles after the last
    // header was taken
    arm_point = point;
    arm_count = count;
    arm_hdrs  = cut.size();
    armed     = 1'b1;
    foreach (cut[i]) hdr_q.push_back(cut[i]);
    guard = 0;
    while (armed) begin
      @(negedge clk);
      if (++guard == CaseCycles) fail($sformatf("%s: flush point never reached", name));
    end
    repeat (FlushCycles + 2) @(negedge clk);
    while (flush_left > 0) @(negedge clk);
    ur_ready = 1'b1;
    stored_tag.delete();
    beat_tag.delete();
    malformed_seen = 0;

    hdr_q.push_back(mwr(8, 8'hb0));
    repeat (CaseCycles) @(negedge clk);
    if (beat_q.size() != 0 || hdr_q.size() != 0) fail($sformatf("%s: port did not drain", name));
    if (stored_tag.size() != 1 || stored_tag[0] != 8'hb0) begin
      fail($sformatf("%s: %0d headers stored after the flush, first tag %h", name,
                     stored_tag.size(), stored_tag.size() != 0 ? stored_tag[0] : 8'h00));
    end
    if (beat_tag.size() != 1 || beat_tag[0] != 8'hb0) begin
      fail($sformatf("%s: %0d beats stored after the flush, first of tag %h", name,
                     beat_tag.size(), beat_tag.size() != 0 ? beat_tag[0] : 8'h00));
    end
    if (malformed_seen != 0) fail($sformatf("%s: malformed event after the flush", name));

    // how each request ended
    if (strange_cpl != 0) fail($sformatf("%s: %0d allocations or completions for no request", name,
                                         strange_cpl));
    foreach (cut[i]) begin
      np_seen_t seen;
      int want_entries;
      int want_aborts;
      int want_urs;
      if (!cut[i].np) continue;
      if (!np_seen.exists(cut[i].hdr[47:40])) fail($sformatf("%s: request %h never taken", name,
                                                              cut[i].hdr[47:40]));
      seen = np_seen[cut[i].hdr[47:40]];
      want_entries = int'(ends[i] == END_ENTRY);
      want_aborts = int'(ends[i] == END_ABORT);
      want_urs = int'(ends[i] == END_UR);
      if (seen.entries != want_entries || seen.aborts != want_aborts || seen.urs != want_urs) begin
        fail($sformatf("%s: request %h has %0d entries, %0d aborts and %0d URs, expected %s",
                       name, cut[i].hdr[47:40], seen.entries, seen.aborts, seen.urs,
                       ends[i].name()));
      end
    end
    foreach (cut[i]) begin
      if (!cut[i].np || cut[i].beats == 0 || abandon_at <= 0 || ends[i] != END_ABORT) continue;
      if (!np_seen[cut[i].hdr[47:40]].abort_first)
        fail($sformatf("%s: request %h got its abort after its first beat", name,
                       cut[i].hdr[47:40]));
    end
    if (abandon_after < 0) fail($sformatf("%s: the owed beat was never taken in a flush", name));
    if (late_beats != want_late)
      fail($sformatf("%s: %0d late beats counted, expected %0d", name, late_beats, want_late));
    if (abandon_at != 0 && !local_down && owed_cycles == 0)
      fail($sformatf("%s: no owed request was reported to the drain", name));
    if (local_down && owed_cycles != 0)
      fail($sformatf("%s: a request of a reset controller was reported as owed", name));
    if (np_credits != int'(promised)) begin
      fail($sformatf("%s: the controller holds %0d NP header credits, the promise is %0d", name,
                     np_credits, promised));
    end
    $display("%s: the next TLP is stored with its own beat, every request ended as expected",
             name);
  endtask

  // A local hot reset of that many cycles comes that many cycles into a flush. Every TLP that
  // it cuts off must be forgotten, with its owed beats, and the next TLP stored with its own beat.
  task automatic run_hot_case(input string name, input tlp_t cut[$], input flush_point_e point,
                              input int count, input np_end_e ends[$], input int at,
                              input int cycles);
    hot_at = at;
    hot_cycles = cycles;
    run_abandon_case(name, cut, point, count, ends, 0, (at == 0), 0, 0);
    hot_cycles = 0;
  endtask

  initial begin
    tlp_t one[$];
    tlp_t two[$];
    np_end_e no_np[$];
    cycle      = 0;
    armed      = 1'b0;
    hot_at     = 0;
    hot_cycles = 0;
    hot_reset  = 1'b0;
    flush_left = 0;
    down_flush = 1'b0;
    rst_n      = 1'b0;
    abandon    = 1'b0;
    abandon_after = 0;
    abandon_left = 0;
    hdr_valid  = 1'b0;
    hdr        = '0;
    data_valid = 1'b0;
    data       = '0;
    data_last  = 1'b0;
    data_disc  = 1'b0;
    ur_ready   = 1'b1;
    hs_ctrl    = '0;
    hs_ctrl.up = 1'b1;
    hs_ctrl.ing_accept = 1'b1;
    for (int c = 0; c < NumClasses; c++) begin
      cfg_ring.hdr_size[c]  = RingHdrW'(16);
      cfg_ring.data_size[c] = (RingSlotW + 1)'(64);
      free_hdr[c]           = RingHdrW'(16);
      free_data[c]          = (RingSlotW + 1)'(64);
    end

    one = '{mwr(16, 8'ha0)};
    two = '{mwr(32, 8'ha0), mwr(16, 8'ha1)};
    no_np = '{END_NONE, END_NONE};
    run_case("flush as the header is taken", one, AT_HANDSHAKE, 0, no_np, 0, 0);
    run_case("flush with the header in decode", one, AT_DECODE, 0, no_np, 0, 0);
    run_case("flush before the first beat", one, AT_BEAT, 0, no_np, 0, 0);
    run_case("flush after the first beat", one, AT_BEAT, 1, no_np, 0, 0);
    run_case("flush with a TLP in the write stage and the next in decode", two, AT_DECODE, 0,
             no_np, 0, 0);
    run_case("flush as the next header is taken behind a TLP in the write stage", two,
             AT_HANDSHAKE, 0, no_np, 0, 0);

    // A header-only request reaches the store write three cycles after it is taken. A flush
    // before that write cuts it off and must answer it, a flush in or after it leaves it to the
    // tracker.
    run_case("read cut off as it is taken", '{mrd(8'hc0)}, AT_HANDSHAKE, 0, '{END_ABORT}, 0, 0);
    for (int offset = 1; offset <= 4; offset++) begin
      run_case($sformatf("read cut off %0d cycles after it is taken", offset), '{mrd(8'hc0)},
               AT_OFFSET, offset, '{(offset <= 2) ? END_ABORT : END_ENTRY}, 0, 0);
    end

    // requests behind a write in the write stage
    run_case("read in decode behind a write", '{mwr(32, 8'ha0), mrd(8'hc1)}, AT_DECODE, 0,
             '{END_NONE, END_ABORT}, 0, 0);
    run_case("read taken in the flush cycle behind a write", '{mwr(32, 8'ha0), mrd(8'hc1)},
             AT_HANDSHAKE, 0, '{END_NONE, END_ABORT}, 0, 0);
    run_case("FetchAdd in decode behind a write", '{mwr(32, 8'ha0), fetch_add(8'hc2, 0, 0)},
             AT_DECODE, 0, '{END_NONE, END_ABORT}, 0, 0);

    // a FetchAdd whose beat is taken in the flush cycle, two cycles after its header
    run_case("FetchAdd cut off as its beat is taken", '{fetch_add(8'hc2, 0, 0)}, AT_OFFSET, 2,
             '{END_ABORT}, 0, 0);
    run_case("discontinued FetchAdd cut off as its beat is taken", '{fetch_add(8'hc2, 0, 1)},
             AT_OFFSET, 2, '{END_NONE}, 0, 0);

    // requests whose data beat is still owed are answered when it arrives
    run_case("FetchAdd waiting for its beat", '{fetch_add(8'hc2, 6, 0)}, AT_BEAT, 0,
             '{END_ABORT}, 0, 0);
    run_case("discontinued FetchAdd waiting for its beat", '{fetch_add(8'hc2, 6, 1)}, AT_BEAT, 0,
             '{END_NONE}, 0, 0);
    run_case("two FetchAdds waiting for their beats",
             '{fetch_add(8'hc2, 6, 0), fetch_add(8'hc3, 0, 0)}, AT_DECODE, 0,
             '{END_ABORT, END_ABORT}, 0, 0);
    run_case("discontinued FetchAdd and a FetchAdd waiting for their beats",
             '{fetch_add(8'hc2, 6, 1), fetch_add(8'hc3, 0, 0)}, AT_DECODE, 0,
             '{END_NONE, END_ABORT}, 0, 0);
    run_case("FetchAdd waiting for its beat and a read in decode",
             '{fetch_add(8'hc2, 6, 0), mrd(8'hc3)}, AT_DECODE, 0, '{END_ABORT, END_ABORT}, 0, 0);
    run_case("FetchAdd waiting for its beat and a read taken in the flush cycle",
             '{fetch_add(8'hc2, 6, 0), mrd(8'hc3)}, AT_HANDSHAKE, 0, '{END_ABORT, END_ABORT}, 0,
             0);

    // Two URs wait for the egress, so the third malformed request cannot queue its UR and
    // stays in the write stage with a read behind it. Both are cut off, and all four
    // completions must come out once the egress takes them.
    run_case("two URs queued, a malformed request and a read cut off",
             '{bad_cfg_rd(8'hc4), bad_cfg_rd(8'hc5), bad_cfg_rd(8'hc6), mrd(8'hc7)}, AT_DECODE,
             0, '{END_UR, END_UR, END_ABORT, END_ABORT}, 1, 0);

    // with the local host down too the egress discards them, so nothing is answered, not even
    // after a tail that ends once the local host is back
    run_case("read cut off with the local host down", '{mrd(8'hc0)}, AT_OFFSET, 1, '{END_NONE},
             0, 1);
    run_case("UR queued and a read cut off with the local host down",
             '{bad_cfg_rd(8'hc4), bad_cfg_rd(8'hc5), mrd(8'hc7)}, AT_DECODE, 0,
             '{END_NONE, END_NONE, END_NONE}, 1, 1);
    run_case("FetchAdd waiting for its beat past the local host down", '{fetch_add(8'hc2, 14, 0)},
             AT_BEAT, 0, '{END_NONE}, 0, 1);

    // a local hot reset forgets the beats still owed, also those of a flush before it
    run_hot_case("hot reset after the first beat", one, AT_BEAT, 1, no_np, 0, 1);
    run_hot_case("hot reset with a TLP in the write stage and the next in decode", two, AT_DECODE,
                 0, no_np, 0, 1);
    run_hot_case("hot reset with a FetchAdd waiting for its beat", '{fetch_add(8'hc2, 6, 0)},
                 AT_BEAT, 0, '{END_NONE}, 0, 1);
    run_hot_case("hot reset with two FetchAdds waiting for their beats",
                 '{fetch_add(8'hc2, 6, 0), fetch_add(8'hc3, 0, 0)}, AT_DECODE, 0,
                 '{END_NONE, END_NONE}, 0, 3);
    run_hot_case("hot reset behind a flush with a paused write and a write in decode",
                 '{mwr_paused(32, 8'ha0, 30), mwr(16, 8'ha1)}, AT_DECODE, 0, no_np, 3, 1);
    run_hot_case("hot reset behind a flush with two FetchAdds waiting for their beats",
                 '{fetch_add(8'hc2, 30, 0), fetch_add(8'hc3, 0, 0)}, AT_DECODE, 0,
                 '{END_NONE, END_NONE}, 3, 2);

    // the drain timer abandons requests whose beat is still owed
    run_abandon_case("FetchAdd abandoned before its beat", '{fetch_add(8'hc2, 40, 0)}, AT_BEAT,
                     0, '{END_ABORT}, 0, 0, 6, 1);
    run_abandon_case("discontinued FetchAdd abandoned before its beat",
                     '{fetch_add(8'hc2, 40, 1)}, AT_BEAT, 0, '{END_ABORT}, 0, 0, 6, 1);
    run_abandon_case("two FetchAdds abandoned before their beats",
                     '{fetch_add(8'hc2, 40, 0), fetch_add(8'hc3, 0, 0)}, AT_DECODE, 0,
                     '{END_ABORT, END_ABORT}, 0, 0, 6, 2);
    run_abandon_case("two FetchAdds abandoned with both aborts held by the egress",
                     '{fetch_add(8'hc2, 40, 0), fetch_add(8'hc3, 0, 0)}, AT_DECODE, 0,
                     '{END_ABORT, END_ABORT}, 1, 0, 6, 2);
    run_abandon_case("write with a paused beat and a FetchAdd behind it abandoned",
                     '{mwr_paused(32, 8'ha0, 30), fetch_add(8'hc3, 0, 0)}, AT_DECODE, 0,
                     '{END_NONE, END_ABORT}, 0, 0, 6, 1);
    run_abandon_case("FetchAdd whose beat is taken in the abandon cycle",
                     '{fetch_add(8'hc2, 12, 0)}, AT_BEAT, 0, '{END_ABORT}, 0, 0, -1, 0);
    run_abandon_case("discontinued FetchAdd whose beat is taken in the abandon cycle",
                     '{fetch_add(8'hc2, 12, 1)}, AT_BEAT, 0, '{END_NONE}, 0, 0, -1, 0);
    run_abandon_case("FetchAdd past the local host down is not abandoned",
                     '{fetch_add(8'hc2, 40, 0)}, AT_BEAT, 0, '{END_NONE}, 0, 1, 6, 0);
    // the ingress port during a far host loss
    run_loss_case("completions, a read, a write and a FetchAdd presented in a far drain",
                  '{cpl_data(16, 8'hd0), mrd(8'hc8), mwr(8, 8'ha8), fetch_add(8'hc9, 0, 0),
                    cpl_data(3, 8'hd1), fetch_add(8'hcc, 3, 1), mrd(8'hcd)}, 2, 30, 20, 0, '{});
    run_loss_case("write whose beats come after the loss window, and a read behind it",
                  '{mwr_paused(16, 8'ha9, 70), mrd(8'hca)}, 2, 20, 20, 0, '{});
    run_loss_case("write whose beats come after the loss window, a write and completions behind it",
                  '{mwr_paused(16, 8'hab, 70), mwr(8, 8'hac), cpl_data(12, 8'hd5),
                    cpl_data(1, 8'hd6)}, 2, 20, 20, 0, '{});
    run_loss_case("completions presented in the far hot reset after the drain",
                  '{cpl_data(8, 8'hd2), cpl_data(1, 8'hd3)}, 16, 12, 40, 0, '{});
    run_loss_case("TLPs presented after a local link-down in the far hot reset",
                  '{mwr(8, 8'ha8)}, 2, 12, 30, 1, '{mwr(8, 8'haa), mrd(8'hcb), cpl_data(4, 8'hd4)});
    run_loss_case("far host loss with the local link down, TLPs presented after its link-up",
                  '{}, 0, 20, 20, 2, '{mwr(8, 8'haa), mrd(8'hcb), cpl_data(4, 8'hd4)});
    run_loss_case("read taken in the cycle the drain ends, and a read behind it",
                  '{mrd(8'he0), mrd(8'he1)}, 4, 30, 30, 0, '{}, 8'he0);
    run_loss_case("FetchAdd taken in the cycle the drain ends, its beat after the far hot reset",
                  '{fetch_add(8'he2, 4, 0)}, 4, 30, 30, 0, '{}, 8'he2);
    run_loss_case("read taken after the drain timer behind a FetchAdd waiting for its beat",
                  '{fetch_add(8'he5, 40, 0), mrd(8'he6)}, 4, 60, 30, 0, '{}, -1, 12);
    run_loss_case("read and FetchAdd presented in the far hot reset behind a paused write",
                  '{mwr_paused(16, 8'had, 70), mrd(8'he3), fetch_add(8'he4, 0, 0)}, 16, 12, 40,
                  0, '{});

    // unused data words of the last beat
    run_mask_case("3 DW write of 3 DW", mwr(3, 8'ha3));
    run_mask_case("write of 11 DW", mwr(11, 8'ha4));
    run_mask_case("FetchAdd of 2 DW", fetch_add(8'hc4, 0, 0));

    // header log
    run_log_case("poisoned 3 DW write of one beat", mwr_poisoned(4, 8'ha5),
                 '{malformed: 1'b0, poisoned: 1'b1, firewall: 1'b0, unsupported: 1'b0});
    run_log_case("poisoned write committed at its first beat", mwr_poisoned(24, 8'ha6),
                 '{malformed: 1'b0, poisoned: 1'b1, firewall: 1'b0, unsupported: 1'b0});
    run_log_case("malformed configuration read", bad_cfg_rd(8'hc6),
                 '{malformed: 1'b1, poisoned: 1'b0, firewall: 1'b0, unsupported: 1'b0});
    $display("PASS lbn_ingress_flush_tb");
    $finish;
  end

endmodule
