module lbn_ingress
  import lbn_pkg::*;
#(
    // the host number only labels the instance
    /* verilator lint_off UNUSEDPARAM */
    parameter int HOST_ID = 0,
    /* verilator lint_on UNUSEDPARAM */
    parameter bit FIREWALL_EN = FirewallEnDefault
) (
    input logic clk,
    input logic rst_n,

    // host port
    input  logic                                         host_ing_hdr_valid,
    output logic                                         host_ing_hdr_ready,
    input  tlp_hdr_t                                     host_ing_hdr,
    input  logic                                         host_ing_data_valid,
    output logic                                         host_ing_data_ready,
    input  logic     [ PortDataW-1:0]                    host_ing_data,
    input  logic                                         host_ing_data_last,
    input  logic                                         host_ing_data_discontinue,
    output logic     [NumClasses-1:0]                    host_ing_cred_hdr_inc,
    output logic     [NumClasses-1:0][ PortCredIncW-1:0] host_ing_cred_data_inc,
    output logic     [NumClasses-1:0][ PortCredHdrW-1:0] host_ing_cred_hdr_init,
    output logic     [NumClasses-1:0][PortCredDataW-1:0] host_ing_cred_data_init,
    input  logic                                         host_link_up,
    input  logic                                         host_hot_reset,

    // configuration and control
    input logic       [2:0] cfg_max_payload,
    input fw_cfg_t          cfg_firewall,
    input ring_cfg_t        cfg_ring,
    // only the ingress fields of the control word and the NP ring space are used
    /* verilator lint_off UNUSEDSIGNAL */
    input host_ctrl_t       hs_ctrl,

    // store
    output logic                                      ing_st_data_valid,
    output logic       [    ClassW-1:0]               ing_st_data_class,
    output logic       [           2:0]               ing_st_data_count,
    output logic       [     BeatW-1:0]               ing_st_data,
    output logic                                      ing_st_hdr_valid,
    output hdr_entry_t                                ing_st_hdr,
    output logic                                      ing_st_abort,
    output logic                                      ing_st_hdr_open,
    output logic                                      ing_st_close,
    output logic                                      ing_st_nullify,
    input  logic                                      st_ing_discarded,
    output logic                                      ing_st_apply,
    output ring_cfg_t                                 ing_st_ring,
    input  logic       [NumClasses-1:0][RingHdrW-1:0] st_ing_free_hdr,
    input  logic       [NumClasses-1:0][ RingSlotW:0] st_ing_free_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                      st_ing_rel_valid,
    input  logic       [           1:0]               st_ing_rel_hdrs,
    input  logic       [    ClassW-1:0]               st_ing_rel_class,
    input  logic       [DataSlotsW-1:0]               st_ing_rel_slots,
    input  logic                                      st_ing_empty,

    // tracker and completion space
    output logic                      ing_trk_alloc_valid,
    output trk_alloc_t                ing_trk_alloc,
    input  logic       [ TrkIdxW-1:0] trk_ing_alloc_idx,
    input  logic       [   TrkIdxW:0] trk_ing_free_count,
    output logic       [         7:0] ing_cm_np_promised,
    output logic                      ing_cm_np_write,
    input  logic       [RingHdrW-1:0] cm_ing_cpl_hdr_free,

    // unsupported request completions to the local egress
    output logic     ing_eg_ur_valid,
    input  logic     eg_ing_ur_ready,
    output tlp_hdr_t ing_eg_ur_hdr,

    // drain timer and far hot reset
    input  logic hs_ing_abandon,
    output logic ing_hs_np_owed,
    input  logic hs_ing_far_reset,

    // status and events
    output logic       ing_hs_empty,
    output ing_event_t ing_rg_event,
    output tlp_hdr_t   ing_rg_log_hdr,
    output logic       ing_rg_late_beat
);

  localparam int BeatCountW = 8;
  localparam int TailCountW = 9;
  localparam int CreditSlotW = 9;
  localparam int PendHdrW = 11;
  localparam int PendDataW = 13;
  localparam int NpInitMax = 32;
  localparam int PromiseMax = 255;
  localparam int MaxCreditInc = (1 << PortCredIncW) - 1;
  localparam int PortDws = PortDataW / 32;

  typedef struct packed {
    tlp_hdr_t               hdr;
    logic [ClassW-1:0]      tlp_class;
    logic                   unsupported;
    logic                   malformed;
    logic                   with_data;
    logic [BeatCountW-1:0]  beats;
    logic [CreditSlotW-1:0] credit_slots;
    logic [DataSlotsW-1:0]  data_slots;
    logic [LenW-1:0]        length_dw;
    logic                   poisoned;
    logic [IdoHashW-1:0]    ido_hash;
    logic [ByteCountW-1:0]  byte_count;
    logic [6:0]             lower_addr;
    logic                   cpl_with_data;
  } tlp_info_t;

  typedef enum logic [1:0] {
    W_IDLE,
    W_RECV,
    W_FINISH
  } write_state_e;

  // headers are decoded in part
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [IdoHashW-1:0] id_hash(input logic [15:0] id);
    return id[15:12] ^ id[11:8] ^ id[7:4] ^ id[3:0];
  endfunction

  function automatic logic [1:0] low_zeros(input logic [3:0] be);
    if (be[0]) return 2'd0;
    if (be[1]) return 2'd1;
    if (be[2]) return 2'd2;
    return be[3] ? 2'd3 : 2'd0;
  endfunction

  function automatic logic [1:0] high_zeros(input logic [3:0] be);
    if (be[3]) return 2'd0;
    if (be[2]) return 2'd1;
    if (be[1]) return 2'd2;
    return 2'd3;
  endfunction

  // byte count of a memory read as a completer reports it
  function automatic logic [ByteCountW-1:0] read_bytes(
      input logic [LenW-1:0] length, input logic [3:0] first_be, input logic [3:0] last_be);
    logic [ByteCountW-1:0] total;
    if (length == LenW'(1)) begin
      if (first_be[3] && first_be[0]) return ByteCountW'(4);
      if ((first_be[2] && first_be[0]) || (first_be[3] && first_be[1])) return ByteCountW'(3);
      if (first_be == 4'b0011 || first_be == 4'b0110 || first_be == 4'b1100) begin
        return ByteCountW'(2);
      end
      return ByteCountW'(1);
    end
    total = (length == '0) ? ByteCountW'(4096) : {1'b0, length, 2'b00};
    return total - ByteCountW'(low_zeros(first_be)) - ByteCountW'(high_zeros(last_be));
  endfunction

  function automatic tlp_info_t decode(input tlp_hdr_t hdr, input logic [2:0] max_payload);
    tlp_info_t info;
    tlp_dw0_t dw0;
    tlp_req_dw1_t req;
    tlp_cpl_dw1_t cpl;
    logic [LenW:0] length;
    logic [LenW:0] payload_limit;
    logic is_mem;
    logic is_io;
    logic is_cfg;
    logic is_msg;
    logic is_cpl;
    logic is_fetch_swap;
    logic is_cas;
    logic [6:0] addr_low;
    logic [11:0] page_offset;

    dw0 = tlp_dw0_t'(hdr[31:0]);
    req = tlp_req_dw1_t'(hdr[63:32]);
    cpl = tlp_cpl_dw1_t'(hdr[63:32]);
    length = (dw0.length == '0) ? (LenW + 1)'(1024) : {1'b0, dw0.length};
    case (max_payload)
      3'd0: payload_limit = (LenW + 1)'(32);
      3'd1: payload_limit = (LenW + 1)'(64);
      default: payload_limit = (LenW + 1)'(MaxPayloadDw);
    endcase
    addr_low = dw0.fmt[0] ? hdr[102:96] : hdr[70:64];
    page_offset = dw0.fmt[0] ? hdr[107:96] : hdr[75:64];

    is_mem = (dw0.tlp_type == TypeMem);
    is_io = (dw0.tlp_type == TypeIo);
    is_cfg = (dw0.tlp_type == TypeCfg0) || (dw0.tlp_type == TypeCfg1);
    is_msg = (dw0.tlp_type[4:3] == TypeMsgHi);
    is_cpl = (dw0.tlp_type == TypeCpl);
    is_fetch_swap = (dw0.tlp_type == TypeFetchAdd) || (dw0.tlp_type == TypeSwap);
    is_cas = (dw0.tlp_type == TypeCas);

    info = '0;
    info.hdr = hdr;
    info.with_data = dw0.fmt[1];
    info.unsupported = dw0.fmt[2]
        || !(is_mem || is_io || is_cfg || is_msg || is_cpl || is_fetch_swap || is_cas);

    // class, also for unsupported types so that their credits go back to the right pool
    if (dw0.fmt[2]) begin
      info.tlp_class = CLASS_P;
    end else if (is_cpl || (dw0.tlp_type == TypeCplLk)) begin
      info.tlp_class = CLASS_CPL;
    end else if ((is_mem && !dw0.fmt[1]) || is_io || is_cfg || is_fetch_swap || is_cas
                 || (dw0.tlp_type == TypeMemLk)) begin
      info.tlp_class = CLASS_NP;
    end else begin
      info.tlp_class = CLASS_P;
    end

    // malformed header
    info.malformed = (dw0.fmt[1] && (length > payload_limit))
        || (is_mem && ({2'b00, page_offset[11:2]} + {1'b0, length} > 12'd1024))
        || ((is_io || is_cfg) && (length != (LenW + 1)'(1)))
        || ((is_io || is_cfg || is_cpl) && dw0.fmt[0])
        || (is_msg && !dw0.fmt[0])
        || ((is_fetch_swap || is_cas) && !dw0.fmt[1])
        || (is_fetch_swap && (length != (LenW + 1)'(1)) && (length != (LenW + 1)'(2)))
        || (is_cas && (length != (LenW + 1)'(2)) && (length != (LenW + 1)'(4))
            && (length != (LenW + 1)'(8)));

    // data geometry as the controller counted it
    if (dw0.fmt[1]) begin
      info.beats = BeatCountW'((length + (LenW + 1)'(7)) >> 3);
      info.credit_slots = CreditSlotW'((length + (LenW + 1)'(3)) >> 2);
      info.data_slots = data_slots_of(dw0.length);
      info.length_dw = dw0.length;
    end
    info.poisoned = dw0.ep;
    info.ido_hash = is_cpl ? id_hash(cpl.completer_id) : id_hash(req.requester_id);

    // completion expected for a non-posted request
    info.cpl_with_data = !(dw0.fmt[1] && (is_io || is_cfg));
    if (is_mem || (dw0.tlp_type == TypeMemLk)) begin
      info.byte_count = read_bytes(dw0.length, req.first_be, req.last_be);
      info.lower_addr = {addr_low[6:2], low_zeros(req.first_be)};
    end else if (is_fetch_swap) begin
      info.byte_count = ByteCountW'({length, 2'b00});
    end else if (is_cas) begin
      info.byte_count = ByteCountW'({length, 1'b0});
    end else begin
      info.byte_count = ByteCountW'(4);
    end
    return info;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // header pipeline: decode, then the write stage
  logic                                              load_pending_q;
  logic                                              hdr_ready_q;
  logic                                              data_ready_q;
  logic                                              hdr_fire;
  logic                                              data_fire;
  logic                                              decode_valid_q;
  tlp_info_t                                         decode_q;
  write_state_e                                      state_q;
  write_state_e                                      state_next;
  tlp_info_t                                         tlp_q;
  logic                                              fw_reject;
  logic         [ BeatCountW-1:0]                    beats_seen_q;
  logic         [ DataSlotsW-1:0]                    slots_left_q;
  logic                                              count_bad_q;
  logic                                              decode_advance;
  logic                                              last_beat;
  logic                                              beat_bad;
  logic                                              count_bad;
  logic                                              drop;
  logic                                              needs_ur;
  logic                                              finish_ready;
  logic                                              finish;
  logic                                              decode_valid_next;
  logic                                              flush;
  logic                                              host_down;

  // headers presented during a far host loss
  logic                                              loss_window;
  logic                                              loss_window_q;
  logic                                              stale_hdr_q;
  logic                                              stale_hdr_next;
  logic                                              stale_fire;
  logic                                              stale_fire_q;
  logic                                              stale_quiet;
  logic                                              stale_abort;
  logic                                              stale_quiet_np_q;
  logic                                              drain_late;
  logic                                              drain_late_q;
  tlp_info_t                                         port_info;
  logic                                              stale_behind_tails;
  logic         [     ClassW-1:0]                    fire_class_q;
  logic         [CreditSlotW-1:0]                    fire_slots_q;

  // cut-through of P and Cpl with more than one beat
  logic                                              committed_q;
  logic                                              nulled_q;
  logic                                              disc_q;
  logic         [ TailCountW-1:0]                    tails_q;
  logic         [ TailCountW-1:0]                    tails_next;
  logic                                              tail_drop;
  logic                                              tail_end;
  logic                                              discontinued;
  logic                                              storable;
  logic                                              length_end;
  logic                                              open_commit;
  logic                                              open_beat;
  logic                                              open_good_end;
  logic                                              open_null;
  logic                                              open_malformed;
  logic                                              open_done;
  logic                                              hdr_load;
  logic                                              st_hdr_open_q;
  logic                                              st_close_q;
  logic                                              st_nullify_q;
  logic                                              discard_credit_q;
  logic                                              np_disc_q;
  logic         [     ClassW-1:0]                    open_class_q;
  logic         [CreditSlotW-1:0]                    open_credit_q;
  logic         [     ClassW-1:0]                    discard_class_q;
  logic         [CreditSlotW-1:0]                    discard_slots_q;

  // outputs to the store, tracker and egress
  logic                                              st_data_valid_q;
  logic         [     ClassW-1:0]                    st_data_class_q;
  logic         [            2:0]                    st_data_count_q;
  logic         [  PortDataW-1:0]                    st_data_q;
  logic                                              st_hdr_valid_q;
  hdr_entry_t                                        st_hdr_q;
  logic                                              st_abort_q;
  logic                                              alloc_valid_q;
  trk_alloc_t                                        alloc_q;
  ing_event_t                                        event_q;
  ing_event_t                                        event_next;
  tlp_hdr_t                                          log_hdr_q;
  logic         [  PortDataW-1:0]                    beat_mask;
  logic                                              ur_push;
  logic                                              ur_push_ready;
  logic                                              ur_room;
  tlp_hdr_t                                          cpl_hdr;
  logic                                              cpl_push;
  logic         [            2:0]                    cpl_fill;
  logic                                              ur_pop;
  logic         [            2:0]                    ur_count;
  logic                                              ur_fifo_valid;
  logic                                              ur_valid;
  logic                                              ur_discard;
  logic                                              ur_drop;
  logic         [            2:0]                    stale_q;

  // completer aborts for nps cut off by a flush
  logic                                              cut_write_np;
  logic                                              cut_write_disc;
  logic                                              abort_write;
  logic                                              cut_decode_q;
  logic                                              cut_decode_np;
  logic                                              abort_decode;
  logic                                              tail_write_q;
  logic                                              tail_write_np_q;
  logic                                              tail_decode_np_q;
  logic                                              tail_decode_np;
  logic                                              tail_np_end;
  logic                                              tail_stale;
  logic                                              tail_stale_q;
  logic                                              tail_disc;
  logic                                              cut_write_owed;
  logic                                              cut_down_q;
  logic                                              down_write_np;
  logic                                              down_decode_np;
  logic         [            1:0]                    down_tail_np;
  logic                                              abort_tail_q;
  logic                                              abort_tail_decode_q;
  logic                                              abort_push;
  logic                                              abort_from_decode;
  logic         [            2:0]                    promise_back;

  // nps abandoned at the drain timer
  logic                                              abandon_write;
  logic                                              abandon_decode;
  logic                                              late_write_q;
  logic                                              late_decode_q;
  logic                                              late_abort_write_q;
  logic                                              late_abort_decode_q;
  logic                                              late_push;
  logic                                              late_push_decode;
  logic                                              late_beat;
  logic                                              late_beat_q;

  // credits
  logic         [ NumClasses-1:0][     PendHdrW-1:0] pend_hdr_q;
  logic         [ NumClasses-1:0][    PendDataW-1:0] pend_data_q;
  logic         [ NumClasses-1:0]                    hdr_inc_q;
  logic         [ NumClasses-1:0][ PortCredIncW-1:0] data_inc_q;
  logic         [ NumClasses-1:0][ PortCredHdrW-1:0] hdr_init_q;
  logic         [ NumClasses-1:0][PortCredDataW-1:0] data_init_q;
  logic         [            7:0]                    promised_q;
  logic                                              np_release;
  logic         [ NumClasses-1:0][     PendHdrW-1:0] pend_hdr_next;
  logic         [ NumClasses-1:0][    PendDataW-1:0] pend_data_next;
  logic         [ NumClasses-1:0]                    hdr_out;
  logic         [ NumClasses-1:0][ PortCredIncW-1:0] data_out;
  logic                                              np_release_q;
  logic                                              drop_credit_q;
  logic         [     ClassW-1:0]                    drop_class_q;
  logic         [CreditSlotW-1:0]                    drop_slots_q;
  logic                                              credit_load;
  logic                                              reload_hold_q;
  logic                                              reload_hold_next;
  logic                                              hdr_fire_q;
  logic         [            1:0]                    flush_q;
  logic                                              recover;
  logic         [ NumClasses-1:0][     PendHdrW-1:0] held_hdr_q;
  logic         [ NumClasses-1:0][    PendDataW-1:0] held_data_q;
  logic         [ NumClasses-1:0][     PendHdrW-1:0] lost_hdr;
  logic         [ NumClasses-1:0][    PendDataW-1:0] lost_data;
  ring_cfg_t                                         applied_ring_q;
  ring_cfg_t                                         load_ring;
  logic                                              ring_take;
  logic                                              apply_next;
  logic                                              apply_q;
  logic         [       TagW-1:0]                    new_tag;

  assign flush = hs_ctrl.ing_flush;
  assign host_down = !host_link_up || host_hot_reset;

  // The partition and the initial credits are taken while the host link is down and hold from
  // link-up, because the controller keeps the credits it was given until its link goes down.
  // A quiesce re-initialization leaves them alone. The store is given the partition only when it
  // changes, since a partition change empties it at once, while a flush keeps popped TLPs that
  // the packer has still to release.
  // A new partition also waits until the store is empty, so that no TLP popped before it is
  // released into it. The initial credits follow the partition the store holds, which stays the
  // old one when the link comes up first.
  // The reload and a closed port are held after link-up until TLPs popped before the link-down
  // have left the store, so their releases are dropped. The store's empty flag rises with the
  // report of the last release.
  // The store applies a partition in the cycle after it is chosen, because its clear is too
  // deep to follow the ring compare in one cycle. The ring and the credits are taken when it is
  // chosen, and the reload is held through the apply cycle, whose free counts are still old.
  assign apply_next = !load_pending_q && !host_link_up && (cfg_ring != applied_ring_q)
      && st_ing_empty && !st_data_valid_q && !st_hdr_valid_q;
  assign ring_take = load_pending_q || apply_next;
  assign credit_load = load_pending_q || !host_link_up || reload_hold_q || apply_q;
  assign reload_hold_next = credit_load && !st_ing_empty;
  assign load_ring = ring_take ? cfg_ring : applied_ring_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      applied_ring_q <= '0;
    end else if (ring_take) begin
      applied_ring_q <= cfg_ring;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_q <= 1'b0;
    end else begin
      apply_q <= apply_next;
    end
  end

  // the store loads its reset partition by itself
  assign ing_st_apply = apply_q;
  assign ing_st_ring  = load_pending_q ? cfg_ring : applied_ring_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_pending_q <= 1'b1;
    end else begin
      load_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reload_hold_q <= 1'b0;
    end else begin
      reload_hold_q <= reload_hold_next;
    end
  end

  // port handshakes
  assign hdr_fire = host_ing_hdr_valid && hdr_ready_q;
  assign data_fire = host_ing_data_valid && data_ready_q;
  assign host_ing_hdr_ready = hdr_ready_q;
  assign host_ing_data_ready = data_ready_q;

  // Headers presented from a far-lost pulse until the host is up again are taken and dropped
  // whole, also after the host is up, so that no TLP of the lost tunnel crosses in the next one.
  // A local down does not end the window, because the drain still ends with the far hot reset.
  // The header taken in the pulse cycle is cut off by the flush instead. A dropped NP that is
  // owed a Completer Abort gets it built from the decode register, so a stale header also waits
  // for room in the completion queue and for the abort of an abandoned NP.
  assign loss_window = hs_ctrl.far_lost || (loss_window_q && !hs_ctrl.ing_accept);
  assign stale_hdr_next = host_link_up && host_ing_hdr_valid && !hdr_fire
      && (loss_window || stale_hdr_q);
  assign stale_fire = hdr_fire && stale_hdr_q;

  // The far hot reset ends every request of the function, so an NP taken while it is up, while
  // completions are discarded, from the first end of the drain timer or after the window is
  // dropped like a P, without an abort. The queued completions are discarded from the cycle the
  // reset rises, which also catches the abort of an NP taken in the last cycle of the drain,
  // before the drain could see it. Closing at the timer keeps every owed beat of an answered NP
  // under the abandon of that timer. The window counts from the pulse cycle, because the ready
  // computed there must not let an NP that is owed its abort pass owed tails.
  assign drain_late = hs_ctrl.drain_late || drain_late_q;
  assign stale_quiet = hs_ing_far_reset || hs_ctrl.egr_flush || drain_late
      || !loss_window;
  assign stale_abort = stale_fire && (port_info.tlp_class == CLASS_NP) && !stale_quiet;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loss_window_q    <= 1'b0;
      stale_hdr_q      <= 1'b0;
      stale_fire_q     <= 1'b0;
      stale_quiet_np_q <= 1'b0;
      drain_late_q     <= 1'b0;
    end else begin
      loss_window_q    <= loss_window;
      stale_hdr_q      <= stale_hdr_next;
      stale_fire_q     <= stale_fire;
      stale_quiet_np_q <= stale_fire && (port_info.tlp_class == CLASS_NP) && !stale_abort;
      drain_late_q     <= loss_window_q && !hs_ctrl.ing_accept && drain_late;
    end
  end

  // decode stage
  assign decode_advance = decode_valid_q && !tail_drop
      && ((state_q == W_IDLE) || finish || open_done);
  assign decode_valid_next = (hdr_fire && !stale_fire) || (decode_valid_q && !decode_advance);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_valid_q <= 1'b0;
    end else if (flush) begin
      decode_valid_q <= 1'b0;
    end else begin
      decode_valid_q <= decode_valid_next;
    end
  end

  // a stale header without an abort leaves the decode register to the aborts that may still read it
  assign port_info = decode(host_ing_hdr, cfg_max_payload);

  always_ff @(posedge clk) begin
    if (hdr_fire && (!stale_fire || stale_abort)) begin
      decode_q <= port_info;
    end
    if (hdr_fire) begin
      fire_class_q <= port_info.tlp_class;
      fire_slots_q <= port_info.credit_slots;
    end
  end

  if (FIREWALL_EN) begin : g_firewall
    lbn_firewall u_firewall (
        .clk         (clk),
        .cfg         (cfg_firewall),
        .hdr_load    (hdr_fire),
        .hdr         (host_ing_hdr),
        .verdict_load(decode_advance),
        .reject      (fw_reject)
    );
  end else begin : g_no_firewall
    // the firewall configuration has no reader in this build
    /* verilator lint_off UNUSEDSIGNAL */
    fw_cfg_t firewall_unused;
    /* verilator lint_on UNUSEDSIGNAL */
    assign firewall_unused = cfg_firewall;
    assign fw_reject = 1'b0;
  end

  // write stage
  // Beats past the header length are taken but not stored, and a last beat that does not
  // match the header length turns the tlp into a malformed drop.
  assign last_beat = data_fire && host_ing_data_last && (state_q == W_RECV);
  assign beat_bad = data_fire && (slots_left_q == '0);
  assign count_bad = count_bad_q || beat_bad || (last_beat && (beats_seen_q + 1'b1 != tlp_q.beats));
  assign discontinued = disc_q || (last_beat && host_ing_data_discontinue);
  assign drop = tlp_q.unsupported || tlp_q.malformed || count_bad || fw_reject || discontinued;
  assign needs_ur = drop && !discontinued && (tlp_q.tlp_class == CLASS_NP);

  // A P or Cpl enters its ring with its first beat unless that beat ends it. An NP has one beat
  // at most and still enters whole, so a discontinued NP never takes a tracker entry.
  assign storable = !tlp_q.unsupported && !tlp_q.malformed && !fw_reject;
  assign length_end = data_fire && (slots_left_q != '0) && (slots_left_q <= DataSlotsW'(PortSlots));
  assign open_commit = (state_q == W_RECV) && data_fire && !committed_q && (beats_seen_q == '0)
      && (tlp_q.tlp_class != CLASS_NP) && storable && !host_ing_data_last && !length_end;
  assign open_beat = (state_q == W_RECV) && data_fire && committed_q && !nulled_q;
  assign open_good_end = open_beat && last_beat && !host_ing_data_discontinue
      && (beats_seen_q + 1'b1 == tlp_q.beats);
  assign open_null = open_beat && ((last_beat && !open_good_end)
      || (length_end && !host_ing_data_last));
  assign open_malformed = open_null && !(last_beat && host_ing_data_discontinue);
  assign open_done = committed_q && last_beat;

  // an np needs the tracker index of the previous allocation to have moved on
  assign finish_ready = (needs_ur ? ur_room : 1'b1)
      && !(!drop && (tlp_q.tlp_class == CLASS_NP) && alloc_valid_q);
  assign finish = finish_ready && !committed_q
      && (((state_q == W_RECV) && last_beat) || (state_q == W_FINISH));
  assign hdr_load = finish || open_commit;

  always_comb begin
    state_next = state_q;
    if (decode_advance) begin
      state_next = decode_q.with_data ? W_RECV : W_FINISH;
    end else if (finish || open_done) begin
      state_next = W_IDLE;
    end else if ((state_q == W_RECV) && last_beat) begin
      state_next = W_FINISH;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      committed_q <= 1'b0;
      nulled_q    <= 1'b0;
      disc_q      <= 1'b0;
    end else if (flush || decode_advance) begin
      committed_q <= 1'b0;
      nulled_q    <= 1'b0;
      disc_q      <= 1'b0;
    end else begin
      if (open_commit) begin
        committed_q <= 1'b1;
      end
      if (open_null) begin
        nulled_q <= 1'b1;
      end
      if (last_beat && host_ing_data_discontinue) begin
        disc_q <= 1'b1;
      end
    end
  end

  // tails owed at the port
  // The beats of every TLP with data that a flush cuts off are taken and dropped up to its last
  // marker, so that they are never read as the data of a later header. The first flush cycle can
  // cut off a TLP in the write stage and one more whose header is in the decode register or is
  // taken in that cycle. Only the P and Cpl headers of a far host loss are taken while a tail is
  // owed, and they add their tails behind those of the flush. The controller starts afresh after
  // a local down and never sends the rest of a TLP, so every tail is forgotten then.
  assign tail_drop = (tails_q != '0);
  assign tail_end  = tail_drop && host_ing_data_valid && data_ready_q && host_ing_data_last;

  always_comb begin
    // only the format of the header taken in this cycle is read
    /* verilator lint_off UNUSEDSIGNAL */
    tlp_dw0_t fire_dw0;
    /* verilator lint_on UNUSEDSIGNAL */
    fire_dw0 = tlp_dw0_t'(host_ing_hdr[31:0]);
    tails_next = tails_q - TailCountW'(tail_end)
        + TailCountW'(hdr_fire && fire_dw0.fmt[1] && (flush || stale_fire));
    if (flush) begin
      tails_next = tails_next + TailCountW'(cut_write_owed)
          + TailCountW'(decode_valid_q && decode_q.with_data);
    end
    if (host_down) begin
      tails_next = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tails_q <= '0;
    end else if (!host_link_up) begin
      tails_q <= '0;
    end else begin
      tails_q <= tails_next;
    end
  end

  // nps cut off by a flush
  // The aborts are built from tlp_q and decode_q up to a cycle after the last tail ends. Both
  // hold still until then, because no header is taken while a tail is owed. A tail that outlives
  // a discard of the completions belongs to a controller that was reset, so it is not answered.
  assign cut_write_owed = flush && (state_q == W_RECV) && !last_beat;
  assign cut_write_np = flush && (state_q != W_IDLE) && (tlp_q.tlp_class == CLASS_NP)
      && ((state_q == W_FINISH) || last_beat);
  assign abort_write = cut_write_np && !discontinued;
  assign cut_write_disc = cut_write_np && discontinued;
  assign cut_decode_np = cut_decode_q && (decode_q.tlp_class == CLASS_NP);
  assign abort_decode = cut_decode_np && !decode_q.with_data;
  assign tail_decode_np = tail_decode_np_q || (cut_decode_np && decode_q.with_data && !cut_down_q);
  assign tail_np_end = tail_end && (tail_write_q ? tail_write_np_q : tail_decode_np);
  assign tail_stale = tail_stale_q || ur_discard;
  assign tail_disc = tail_np_end && (host_ing_data_discontinue || tail_stale);

  // an np cut off or owed a tail at a local down gives its promise back at once
  assign down_write_np = cut_write_owed && host_down && (tlp_q.tlp_class == CLASS_NP);
  assign down_decode_np = cut_decode_np && decode_q.with_data && cut_down_q;
  assign down_tail_np = 2'(host_down && tail_write_np_q) + 2'(host_down && tail_decode_np);

  // An owed np that the drain timer abandons is answered at once, and its beats that still come
  // are dropped and counted. A tail that ends in the cycle of the abandon is answered as usual.
  assign ing_hs_np_owed = (tail_write_np_q || tail_decode_np) && !tail_stale_q && !host_down;
  assign abandon_write = hs_ing_abandon && tail_write_np_q && !tail_stale && !host_down
      && !(tail_end && tail_write_q);
  assign abandon_decode = hs_ing_abandon && tail_decode_np && !tail_stale && !host_down
      && !(tail_end && !tail_write_q);
  assign late_beat = tail_drop && data_fire && (tail_write_q ? late_write_q : late_decode_q);

  // the abort of a tail that ended goes first, then the write stage ahead of the decode register
  assign late_push = (late_abort_write_q || late_abort_decode_q)
      && !(abort_write || abort_decode || abort_tail_q);
  assign late_push_decode = !late_abort_write_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_write_q        <= 1'b0;
      late_decode_q       <= 1'b0;
      late_abort_write_q  <= 1'b0;
      late_abort_decode_q <= 1'b0;
      late_beat_q         <= 1'b0;
    end else if (!host_link_up) begin
      late_write_q        <= 1'b0;
      late_decode_q       <= 1'b0;
      late_abort_write_q  <= 1'b0;
      late_abort_decode_q <= 1'b0;
      late_beat_q         <= 1'b0;
    end else begin
      if (abandon_write) begin
        late_write_q <= 1'b1;
      end else if ((tail_end && tail_write_q) || host_down) begin
        late_write_q <= 1'b0;
      end
      if (abandon_decode) begin
        late_decode_q <= 1'b1;
      end else if ((tail_end && !tail_write_q) || host_down) begin
        late_decode_q <= 1'b0;
      end
      if (abandon_write) begin
        late_abort_write_q <= 1'b1;
      end else if (late_push) begin
        late_abort_write_q <= 1'b0;
      end
      if (abandon_decode) begin
        late_abort_decode_q <= 1'b1;
      end else if (late_push && late_push_decode) begin
        late_abort_decode_q <= 1'b0;
      end
      late_beat_q <= late_beat;
    end
  end

  assign ing_rg_late_beat = late_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_decode_q        <= 1'b0;
      cut_down_q          <= 1'b0;
      tail_write_q        <= 1'b0;
      tail_write_np_q     <= 1'b0;
      tail_decode_np_q    <= 1'b0;
      abort_tail_q        <= 1'b0;
      abort_tail_decode_q <= 1'b0;
      tail_stale_q        <= 1'b0;
    end else if (!host_link_up) begin
      cut_decode_q        <= 1'b0;
      cut_down_q          <= 1'b0;
      tail_write_q        <= 1'b0;
      tail_write_np_q     <= 1'b0;
      tail_decode_np_q    <= 1'b0;
      abort_tail_q        <= 1'b0;
      abort_tail_decode_q <= 1'b0;
      tail_stale_q        <= 1'b0;
    end else begin
      cut_decode_q <= (flush && (decode_valid_q || (hdr_fire && !stale_fire))) || stale_abort;
      cut_down_q   <= flush && host_down;
      if (host_down) begin
        tail_write_q    <= 1'b0;
        tail_write_np_q <= 1'b0;
      end else if (cut_write_owed) begin
        tail_write_q    <= 1'b1;
        tail_write_np_q <= tlp_q.tlp_class == CLASS_NP;
      end else if (tail_end && tail_write_q) begin
        tail_write_q    <= 1'b0;
        tail_write_np_q <= 1'b0;
      end else if (abandon_write) begin
        tail_write_np_q <= 1'b0;
      end
      tail_decode_np_q    <= tail_decode_np && !(tail_end && !tail_write_q) && !abandon_decode
          && !host_down;
      abort_tail_q <= tail_np_end && !host_ing_data_discontinue && !tail_stale;
      abort_tail_decode_q <= !tail_write_q;
      tail_stale_q <= tail_stale && (tails_next != '0);
    end
  end

  // the next TLP can open before the store reports the discard of this one
  always_ff @(posedge clk) begin
    if (open_commit) begin
      open_class_q  <= tlp_q.tlp_class;
      open_credit_q <= tlp_q.credit_slots;
    end
    if (open_null) begin
      discard_class_q <= open_class_q;
      discard_slots_q <= open_credit_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= W_IDLE;
      count_bad_q  <= 1'b0;
      beats_seen_q <= '0;
      slots_left_q <= '0;
    end else if (flush) begin
      state_q      <= W_IDLE;
      count_bad_q  <= 1'b0;
      beats_seen_q <= '0;
      slots_left_q <= '0;
    end else begin
      state_q <= state_next;
      if (decode_advance) begin
        count_bad_q  <= 1'b0;
        beats_seen_q <= '0;
        slots_left_q <= decode_q.data_slots;
      end else if (data_fire) begin
        count_bad_q <= count_bad;
        beats_seen_q <= (beats_seen_q == '1) ? beats_seen_q : beats_seen_q + 1'b1;
        slots_left_q <= (slots_left_q > DataSlotsW'(PortSlots)) ?
            slots_left_q - DataSlotsW'(PortSlots) : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (decode_advance) begin
      tlp_q <= decode_q;
    end
  end

  assign new_tag = TagW'(TagBase) + TagW'(trk_ing_alloc_idx);

  // A far host loss can outlast the beats of a TLP that it cut off (a paused write), so a stale
  // header without an abort is taken behind owed tails to keep it inside the window. A stale NP
  // that is still owed its abort waits for them, because the abort is tracked as the decode tail.
  assign stale_behind_tails = ((port_info.tlp_class != CLASS_NP) || stale_quiet)
      && (tails_next != '1);

  // ready for the next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_ready_q  <= 1'b0;
      data_ready_q <= 1'b0;
    end else begin
      hdr_ready_q  <= (hs_ctrl.ing_accept && !flush && !reload_hold_next && !decode_valid_next
          && (tails_next == '0) && (cpl_fill <= 3'd2))
          || (stale_hdr_next && !reload_hold_next && ((tails_next == '0) || stale_behind_tails)
              && (cpl_fill <= 3'd2) && !late_abort_write_q && !late_abort_decode_q);
      data_ready_q <= (hs_ctrl.ing_accept && !flush && !reload_hold_next && (state_next == W_RECV))
          || (host_link_up && (tails_next != '0));
    end
  end

  // events, logged with the header as the port carried it
  always_comb begin
    event_next = '0;
    event_next.unsupported = !flush && finish && !discontinued && tlp_q.unsupported;
    event_next.malformed = !flush && ((finish && !discontinued && !tlp_q.unsupported
        && (tlp_q.malformed || count_bad)) || open_malformed);
    event_next.firewall = !flush && finish && !discontinued && !tlp_q.unsupported
        && !tlp_q.malformed && !count_bad && fw_reject;
    event_next.poisoned = !flush && ((finish && !drop) || open_good_end) && tlp_q.poisoned;
  end

  // data words past the Length of the last beat
  always_comb begin
    beat_mask = '1;
    if (length_end && (tlp_q.length_dw[2:0] != '0)) begin
      for (int w = 0; w < PortDws; w++) begin
        if (3'(w) >= tlp_q.length_dw[2:0]) begin
          beat_mask[32*w+:32] = '0;
        end
      end
    end
  end

  // store writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_data_valid_q  <= 1'b0;
      st_hdr_valid_q   <= 1'b0;
      st_hdr_open_q    <= 1'b0;
      st_close_q       <= 1'b0;
      st_nullify_q     <= 1'b0;
      discard_credit_q <= 1'b0;
      st_abort_q       <= 1'b0;
      alloc_valid_q    <= 1'b0;
      event_q          <= '0;
      log_hdr_q        <= '0;
      drop_credit_q    <= 1'b0;
      np_disc_q        <= 1'b0;
    end else begin
      st_data_valid_q <= !flush && data_fire && (state_q == W_RECV) && !beat_bad && storable
          && !(committed_q && (nulled_q || open_null));
      st_hdr_valid_q <= !flush && ((finish && !drop) || open_commit);
      st_hdr_open_q <= !flush && open_commit;
      st_close_q <= !flush && open_good_end;
      st_nullify_q <= !flush && open_null;
      discard_credit_q <= st_ing_discarded;
      st_abort_q <= flush || (finish && drop);
      alloc_valid_q <= !flush && finish && !drop && (tlp_q.tlp_class == CLASS_NP);
      event_q <= event_next;
      drop_credit_q <= !flush && finish && drop;
      np_disc_q <= !flush && finish && discontinued && (tlp_q.tlp_class == CLASS_NP);
      if (event_next != '0) begin
        log_hdr_q <= tlp_q.hdr;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (data_fire) begin
      st_data_class_q <= tlp_q.tlp_class;
      st_data_count_q <= (slots_left_q >= DataSlotsW'(PortSlots)) ? 3'(PortSlots) : 3'd1;
      st_data_q       <= host_ing_data & beat_mask;
    end
    if (hdr_load) begin
      st_hdr_q <= '{
          hdr: tlp_q.hdr,
          tlp_class: tlp_q.tlp_class,
          hdr_4dw: tlp_q.hdr[29],
          length_dw: tlp_q.length_dw,
          data_slots: tlp_q.data_slots,
          data_ptr: '0,
          stamp: '0,
          ro: (tlp_q.tlp_class == CLASS_CPL) && tlp_q.hdr[13],
          ido: (tlp_q.tlp_class != CLASS_P) && tlp_q.hdr[18],
          ido_hash: tlp_q.ido_hash,
          trk_idx: trk_ing_alloc_idx,
          trk_live: 1'b0,
          local_cpl: 1'b0
      };
      if (tlp_q.tlp_class == CLASS_NP) begin
        st_hdr_q.hdr[23] <= new_tag[9];
        st_hdr_q.hdr[19] <= new_tag[8];
        st_hdr_q.hdr[47:40] <= new_tag[7:0];
      end
      alloc_q <= '{
          orig_tag: {tlp_q.hdr[23], tlp_q.hdr[19], tlp_q.hdr[47:40]},
          requester_id: tlp_q.hdr[63:48],
          tc: tlp_q.hdr[22:20],
          attr_ido: tlp_q.hdr[18],
          attr_ro: tlp_q.hdr[13],
          attr_ns: tlp_q.hdr[12],
          byte_count: tlp_q.byte_count,
          lower_addr: tlp_q.lower_addr,
          with_data: tlp_q.cpl_with_data
      };
      drop_class_q <= tlp_q.tlp_class;
      drop_slots_q <= tlp_q.with_data ? tlp_q.credit_slots : '0;
    end
  end

  assign ing_st_data_valid   = st_data_valid_q;
  assign ing_st_data_class   = st_data_class_q;
  assign ing_st_data_count   = st_data_count_q;
  assign ing_st_data         = {(BeatW - PortDataW)'(0), st_data_q};
  assign ing_st_hdr_valid    = st_hdr_valid_q;
  assign ing_st_hdr          = st_hdr_q;
  assign ing_st_abort        = st_abort_q;
  assign ing_st_hdr_open     = st_hdr_open_q;
  assign ing_st_close        = st_close_q;
  assign ing_st_nullify      = st_nullify_q;
  assign ing_trk_alloc_valid = alloc_valid_q;
  assign ing_trk_alloc       = alloc_q;
  assign ing_cm_np_write     = alloc_valid_q;
  assign ing_rg_event        = event_q;
  assign ing_rg_log_hdr      = log_hdr_q;

  // local completion, status UR for a dropped np and CA for one cut off by a flush
  assign abort_push = host_link_up && (abort_write || abort_decode || abort_tail_q || late_push);
  assign abort_from_decode = abort_decode || (abort_tail_q && abort_tail_decode_q)
      || (late_push && late_push_decode);

  always_comb begin
    // only the request fields of the completion are read
    /* verilator lint_off UNUSEDSIGNAL */
    tlp_info_t source;
    /* verilator lint_on UNUSEDSIGNAL */
    tlp_dw0_t dw0;
    tlp_cpl_dw1_t dw1;
    tlp_cpl_dw2_t dw2;
    source = abort_from_decode ? decode_q : tlp_q;
    dw0 = '0;
    dw0.fmt = FmtNoData3Dw;
    dw0.tlp_type = TypeCpl;
    dw0.tag9 = source.hdr[23];
    dw0.tc = source.hdr[22:20];
    dw0.tag8 = source.hdr[19];
    dw0.attr_ido = source.hdr[18];
    dw0.attr_ro = source.hdr[13];
    dw0.attr_ns = source.hdr[12];
    dw1 = '0;
    dw1.status = abort_push ? CplStatusCa : CplStatusUr;
    dw1.byte_count = source.byte_count[11:0];
    dw2 = '0;
    dw2.requester_id = source.hdr[63:48];
    dw2.tag = source.hdr[47:40];
    dw2.lower_addr = source.lower_addr;
    cpl_hdr = {32'h0, dw2, dw1, dw0};
  end

  assign ur_push = finish && needs_ur && !flush;
  assign cpl_push = ur_push || abort_push;

  // A UR is queued only while fewer than two completions wait and a header is taken only while
  // at most two wait, so the two aborts that one flush can add always find room.
  assign ur_room = ur_push_ready && (ur_count < 3'd2);
  assign cpl_fill = ur_count + 3'(cpl_push);

  // Queued completions are dropped while the egress discards this host's TLPs, the link is down
  // or the far hot reset is up, since they would reach a controller that no longer waits for
  // them. Entries queued before the end of that time are stale and dropped after it.
  assign ur_discard = hs_ctrl.egr_flush || !host_link_up || hs_ing_far_reset;
  assign ur_drop = ur_fifo_valid && (ur_discard || (stale_q != '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_q <= '0;
    end else if (ur_discard) begin
      stale_q <= ur_count + 3'(cpl_push && ur_push_ready) - 3'(ur_drop);
    end else begin
      stale_q <= stale_q - 3'(ur_drop);
    end
  end

  assign ur_valid = ur_fifo_valid && !ur_discard && (stale_q == '0);
  assign ing_eg_ur_valid = ur_valid;

  lbn_sync_fifo #(
      .WIDTH(HdrW),
      .DEPTH(4)
  ) u_ur_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(cpl_push),
      .wr_ready(ur_push_ready),
      .wr_data (cpl_hdr),
      .rd_valid(ur_fifo_valid),
      .rd_ready(eg_ing_ur_ready || ur_drop),
      .rd_data (ing_eg_ur_hdr),
      .count   (ur_count)
  );

  assign ur_pop = ur_valid && eg_ing_ur_ready;

  // initial credits follow the partition the store takes at the same moment
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_init_q  <= '0;
      data_init_q <= '0;
    end else if (credit_load) begin
      for (int c = 0; c < NumClasses; c++) begin
        hdr_init_q[c] <= (load_ring.hdr_size[c] > RingHdrW'(PromiseMax)) ?
            PortCredHdrW'(PromiseMax) : PortCredHdrW'(load_ring.hdr_size[c]);
        data_init_q[c] <= PortCredDataW'({load_ring.data_size[c][RingSlotW:2], 2'b00});
      end
      hdr_init_q[CLASS_NP] <= (load_ring.hdr_size[CLASS_NP] > RingHdrW'(NpInitMax)) ?
          PortCredHdrW'(NpInitMax) : PortCredHdrW'(load_ring.hdr_size[CLASS_NP]);
    end
  end

  assign host_ing_cred_hdr_init  = hdr_init_q;
  assign host_ing_cred_data_init = data_init_q;

  // credit release, np held back for the whole quiesce and p once the far die owes nothing
  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      logic held;
      logic rel_here;
      logic drop_here;
      logic discard_here;
      logic stale_here;
      held = ((ClassW'(c) == CLASS_NP) && hs_ctrl.stop_req_credits) ||
          ((ClassW'(c) == CLASS_P) && hs_ctrl.stop_posted_credits);
      rel_here = st_ing_rel_valid && (st_ing_rel_class == ClassW'(c));
      drop_here = drop_credit_q && (drop_class_q == ClassW'(c));
      discard_here = discard_credit_q && (discard_class_q == ClassW'(c));
      stale_here = stale_fire_q && (fire_class_q == ClassW'(c));

      data_out[c] = (pend_data_q[c] > PendDataW'(MaxCreditInc)) ? PortCredIncW'(MaxCreditInc) :
          PortCredIncW'(pend_data_q[c]);
      if (held) begin
        data_out[c] = '0;
      end
      pend_data_next[c] = pend_data_q[c] + (rel_here ? PendDataW'(st_ing_rel_slots) : '0)
          + (drop_here ? PendDataW'(drop_slots_q) : '0)
          + (discard_here ? PendDataW'(discard_slots_q) : '0) - PendDataW'(data_out[c])
          + lost_data[c] + (stale_here ? PendDataW'(fire_slots_q) : '0);

      // np header credits follow the promise rule instead
      hdr_out[c] = !held && (pend_hdr_q[c] != '0);
      pend_hdr_next[c] = pend_hdr_q[c] + (rel_here ? PendHdrW'(st_ing_rel_hdrs) : '0)
          + PendHdrW'(drop_here) + PendHdrW'(discard_here) - PendHdrW'(hdr_out[c]) + lost_hdr[c]
          + PendHdrW'(stale_here);
      if (ClassW'(c) == CLASS_NP) begin
        hdr_out[c] = np_release;
        pend_hdr_next[c] = '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_hdr_q  <= '0;
      pend_data_q <= '0;
      hdr_inc_q   <= '0;
      data_inc_q  <= '0;
    end else if (credit_load) begin
      pend_hdr_q  <= '0;
      pend_data_q <= '0;
      hdr_inc_q   <= '0;
      data_inc_q  <= '0;
    end else begin
      pend_hdr_q  <= pend_hdr_next;
      pend_data_q <= pend_data_next;
      hdr_inc_q   <= hdr_out;
      data_inc_q  <= data_out;
    end
  end

  assign host_ing_cred_hdr_inc = hdr_inc_q;
  assign host_ing_cred_data_inc = data_inc_q;

  // credits of tlps lost in a flush
  // While the host link stays up (a far host lost) the controller keeps the credits it was
  // given, so those of every TLP that the flush discards are returned. In the two cycles after
  // a flush cycle the store holds only popped TLPs and nothing new reaches it, so every credit
  // still taken that is neither in the store, in a release under way nor pending is returned.
  assign recover = (|flush_q) && !credit_load;

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      logic [PendHdrW:0] hdr_gap;
      logic [PendDataW:0] data_gap;
      logic rel_here;
      logic discard_here;
      rel_here = st_ing_rel_valid && (st_ing_rel_class == ClassW'(c));
      discard_here = discard_credit_q && (discard_class_q == ClassW'(c));
      hdr_gap = {1'b0, held_hdr_q[c]} - {1'b0, pend_hdr_q[c]}
          - (rel_here ? (PendHdrW + 1)'(st_ing_rel_hdrs) : '0) - (PendHdrW + 1)'(discard_here)
          - (PendHdrW + 1)'(applied_ring_q.hdr_size[c] - st_ing_free_hdr[c]);
      data_gap = {1'b0, held_data_q[c]} - {1'b0, pend_data_q[c]}
          - (rel_here ? (PendDataW + 1)'(st_ing_rel_slots) : '0)
          - (discard_here ? (PendDataW + 1)'(discard_slots_q) : '0)
          - (PendDataW + 1)'({applied_ring_q.data_size[c][RingSlotW:2], 2'b00}
                             - st_ing_free_data[c]);
      lost_hdr[c] = (recover && !hdr_gap[PendHdrW] && (ClassW'(c) != CLASS_NP)) ?
          hdr_gap[PendHdrW-1:0] : '0;
      lost_data[c] = (recover && !data_gap[PendDataW]) ? data_gap[PendDataW-1:0] : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_fire_q  <= 1'b0;
      flush_q     <= '0;
      held_hdr_q  <= '0;
      held_data_q <= '0;
    end else begin
      hdr_fire_q <= hdr_fire;
      flush_q    <= {flush_q[0], flush};
      for (int c = 0; c < NumClasses; c++) begin
        logic taken;
        taken = hdr_fire_q && (fire_class_q == ClassW'(c));
        held_hdr_q[c] <= '0;
        if (credit_load) begin
          held_data_q[c] <= '0;
        end else begin
          if (ClassW'(c) != CLASS_NP) begin
            held_hdr_q[c] <= held_hdr_q[c] + PendHdrW'(taken) - PendHdrW'(hdr_out[c]);
          end
          held_data_q[c] <= held_data_q[c] + (taken ? PendDataW'(fire_slots_q) : '0)
              - PendDataW'(data_out[c]);
        end
      end
    end
  end

  // np header credits
  // A credit goes out only with a tracker entry, an egress Cpl header and an NP ring entry
  // set aside for it. At most one leaves every other cycle, so that free counts registered
  // one cycle late in the tracker or credit manager cannot release the same space twice.
  // None leaves while the port is closed, because a controller that is not up would lose it.
  always_comb begin
    logic [RingHdrW+1:0] wanted;
    wanted = (RingHdrW + 2)'(promised_q) + 1'b1;
    np_release = !credit_load && hs_ctrl.ing_accept && !hs_ctrl.stop_req_credits && !np_release_q
        && (promised_q != 8'(PromiseMax))
        && (wanted <= (RingHdrW + 2)'(st_ing_free_hdr[CLASS_NP]))
        && (wanted <= (RingHdrW + 2)'(trk_ing_free_count))
        && (cm_ing_cpl_hdr_free != '0);
  end

  // a dropped or cut-off np keeps its promise until its completion enters the egress or is
  // discarded, a discontinued one or one without an abort gives it back at once
  assign promise_back = 3'(np_disc_q) + 3'(cut_write_disc) + 3'(tail_disc) + 3'(stale_quiet_np_q)
      + 3'(down_write_np) + 3'(down_decode_np) + 3'(down_tail_np);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      promised_q   <= '0;
      np_release_q <= 1'b0;
    end else if (credit_load) begin
      promised_q   <= (load_ring.hdr_size[CLASS_NP] > RingHdrW'(NpInitMax)) ? 8'(NpInitMax) :
          8'(load_ring.hdr_size[CLASS_NP]);
      np_release_q <= 1'b0;
    end else begin
      promised_q   <= promised_q + 8'(np_release) - 8'(alloc_valid_q) - 8'(ur_pop) - 8'(ur_drop)
          - 8'(promise_back);
      np_release_q <= np_release;
    end
  end

  assign ing_cm_np_promised = promised_q;

  assign ing_hs_empty = !decode_valid_q && (state_q == W_IDLE) && !st_data_valid_q
      && !st_hdr_valid_q && !st_nullify_q && !discard_credit_q && (ur_count == '0) && st_ing_empty
      && !cut_decode_q && !tail_write_np_q && !tail_decode_np_q && !abort_tail_q
      && !late_abort_write_q && !late_abort_decode_q;

endmodule
