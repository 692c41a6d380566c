module lbn_ingress_harness
  import lbn_pkg::*;
#(
    parameter string NAME = "firewall",
    parameter bit FIREWALL_EN = 1'b1,
    parameter int unsigned SEED = 1,
    parameter int PHASES = 12,
    parameter int PHASE_CYCLES = 6000
) (
    input  logic clk,
    output logic done
);

  localparam int TrkTotal = 40;
  localparam int CplHdrTotal = 44;
  localparam int StallLimit = 3000;

  typedef enum int {
    OUT_ACCEPT,
    OUT_MALFORMED,
    OUT_UNSUPPORTED,
    OUT_FIREWALL,
    OUT_DISCONTINUED
  } outcome_e;

  typedef enum int {
    K_MWR,
    K_MRD,
    K_IORD,
    K_IOWR,
    K_CFGRD,
    K_CFGWR,
    K_FETCHADD,
    K_SWAP,
    K_CAS,
    K_MSG,
    K_MSGD,
    K_CPL,
    K_CPLD,
    K_MRDLK,
    K_CPLLK,
    K_PREFIX,
    K_RESERVED,
    K_KINDS
  } kind_e;

  class tlp_c;
    kind_e           kind;
    tlp_hdr_t        hdr;
    int              length;
    bit              with_data;
    logic     [31:0] payload       [$];
    int              beats_to_send;
    outcome_e        outcome;
    int              cls;
    int              credit_cls;
    int              credit_slots;
    bit              poisoned;
    int              trk_idx;
    int              byte_count;
    int              lower_addr;
    bit              cpl_data;
    int              data_ptr;
    string           fault;
    // cut-through: a multi-beat P or Cpl with a good header enters its ring at its first beat
    bit              discontinue;
    bit              opens;
    bit              open_pop;
    bit              flushed;
    int              released;
    longint          pop_cycle;
    // a request that a flush with the link up may cut off, and one that it did
    bit              cut_ok;
    bit              must_abort;
    bit              event_seen;
    bit              ur_seen;
  endclass

  // dut and store
  logic                                           rst_n;
  logic                                           link_reset;
  logic                                           host_ing_hdr_valid;
  logic                                           host_ing_hdr_ready;
  tlp_hdr_t                                       host_ing_hdr;
  logic                                           host_ing_data_valid;
  logic                                           host_ing_data_ready;
  logic       [ PortDataW-1:0]                    host_ing_data;
  logic                                           host_ing_data_last;
  logic                                           host_ing_data_discontinue;
  logic       [NumClasses-1:0]                    host_ing_cred_hdr_inc;
  logic       [NumClasses-1:0][ PortCredIncW-1:0] host_ing_cred_data_inc;
  logic       [NumClasses-1:0][ PortCredHdrW-1:0] host_ing_cred_hdr_init;
  logic       [NumClasses-1:0][PortCredDataW-1:0] host_ing_cred_data_init;
  logic                                           host_link_up;
  logic                                           ing_st_apply;
  ring_cfg_t                                      ing_st_ring;
  logic       [           2:0]                    cfg_max_payload;
  fw_cfg_t                                        cfg_firewall;
  ring_cfg_t                                      cfg_ring;
  host_ctrl_t                                     hs_ctrl;
  logic                                           ing_st_data_valid;
  logic       [    ClassW-1:0]                    ing_st_data_class;
  logic       [           2:0]                    ing_st_data_count;
  logic       [     BeatW-1:0]                    ing_st_data;
  logic                                           ing_st_hdr_valid;
  hdr_entry_t                                     ing_st_hdr;
  logic                                           ing_st_abort;
  logic                                           ing_st_hdr_open;
  logic                                           ing_st_close;
  logic                                           ing_st_nullify;
  logic                                           st_ing_discarded;
  logic       [           1:0]                    st_ing_rel_hdrs;
  logic       [NumClasses-1:0]                    rd_head_complete;
  logic       [NumClasses-1:0]                    rd_next_valid;
  hdr_entry_t [NumClasses-1:0]                    rd_next;
  logic                                           rd_open_writing;
  logic                                           rd_open_nullified;
  logic       [DataSlotsW-1:0]                    rd_open_written;
  logic       [           1:0]                    rd_release_hdrs;
  logic       [NumClasses-1:0][     RingHdrW-1:0] st_ing_free_hdr;
  logic       [NumClasses-1:0][      RingSlotW:0] st_ing_free_data;
  logic                                           st_ing_rel_valid;
  logic       [    ClassW-1:0]                    st_ing_rel_class;
  logic       [DataSlotsW-1:0]                    st_ing_rel_slots;
  logic                                           st_ing_empty;
  logic                                           ing_trk_alloc_valid;
  trk_alloc_t                                     ing_trk_alloc;
  logic       [   TrkIdxW-1:0]                    trk_ing_alloc_idx;
  logic       [     TrkIdxW:0]                    trk_ing_free_count;
  logic       [           7:0]                    ing_cm_np_promised;
  logic                                           ing_cm_np_write;
  logic       [  RingHdrW-1:0]                    cm_ing_cpl_hdr_free;
  logic                                           ing_eg_ur_valid;
  logic                                           eg_ing_ur_ready;
  tlp_hdr_t                                       ing_eg_ur_hdr;
  logic                                           ing_hs_empty;
  ing_event_t                                     ing_rg_event;
  tlp_hdr_t                                       ing_rg_log_hdr;
  logic       [NumClasses-1:0]                    rd_head_valid;
  logic       [NumClasses-1:0]                    rd_head_eligible;
  hdr_entry_t [NumClasses-1:0]                    rd_head;
  logic       [NumClasses-1:0]                    rd_pop;
  logic                                           rd_data_req;
  logic       [    ClassW-1:0]                    rd_data_class;
  logic       [ RingSlotW-1:0]                    rd_data_ptr;
  logic       [           2:0]                    rd_data_count;
  logic                                           rd_data_valid;
  logic       [     BeatW-1:0]                    rd_data;
  logic                                           rd_release;
  logic       [    ClassW-1:0]                    rd_release_class;
  logic       [DataSlotsW-1:0]                    rd_release_slots;

  lbn_ingress #(
      .HOST_ID    (1),
      .FIREWALL_EN(FIREWALL_EN)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .host_ing_hdr_valid     (host_ing_hdr_valid),
      .host_ing_hdr_ready     (host_ing_hdr_ready),
      .host_ing_hdr           (host_ing_hdr),
      .host_ing_data_valid    (host_ing_data_valid),
      .host_ing_data_ready    (host_ing_data_ready),
      .host_ing_data          (host_ing_data),
      .host_ing_data_last     (host_ing_data_last),
      .host_ing_data_discontinue(host_ing_data_discontinue),
      .host_ing_cred_hdr_inc  (host_ing_cred_hdr_inc),
      .host_ing_cred_data_inc (host_ing_cred_data_inc),
      .host_ing_cred_hdr_init (host_ing_cred_hdr_init),
      .host_ing_cred_data_init(host_ing_cred_data_init),
      .host_link_up           (host_link_up),
      .host_hot_reset         (1'b0),
      .cfg_max_payload        (cfg_max_payload),
      .cfg_firewall           (cfg_firewall),
      .cfg_ring               (cfg_ring),
      .hs_ctrl                (hs_ctrl),
      .ing_st_data_valid      (ing_st_data_valid),
      .ing_st_data_class      (ing_st_data_class),
      .ing_st_data_count      (ing_st_data_count),
      .ing_st_data            (ing_st_data),
      .ing_st_hdr_valid       (ing_st_hdr_valid),
      .ing_st_hdr             (ing_st_hdr),
      .ing_st_abort           (ing_st_abort),
      .ing_st_hdr_open        (ing_st_hdr_open),
      .ing_st_close           (ing_st_close),
      .ing_st_nullify         (ing_st_nullify),
      .st_ing_discarded       (st_ing_discarded),
      .ing_st_apply           (ing_st_apply),
      .ing_st_ring            (ing_st_ring),
      .st_ing_free_hdr        (st_ing_free_hdr),
      .st_ing_free_data       (st_ing_free_data),
      .st_ing_rel_valid       (st_ing_rel_valid),
      .st_ing_rel_hdrs        (st_ing_rel_hdrs),
      .st_ing_rel_class       (st_ing_rel_class),
      .st_ing_rel_slots       (st_ing_rel_slots),
      .st_ing_empty           (st_ing_empty),
      .ing_trk_alloc_valid    (ing_trk_alloc_valid),
      .ing_trk_alloc          (ing_trk_alloc),
      .trk_ing_alloc_idx      (trk_ing_alloc_idx),
      .trk_ing_free_count     (trk_ing_free_count),
      .ing_cm_np_promised     (ing_cm_np_promised),
      .ing_cm_np_write        (ing_cm_np_write),
      .cm_ing_cpl_hdr_free    (cm_ing_cpl_hdr_free),
      .ing_eg_ur_valid        (ing_eg_ur_valid),
      .eg_ing_ur_ready        (eg_ing_ur_ready),
      .ing_eg_ur_hdr          (ing_eg_ur_hdr),
      .hs_ing_abandon         (1'b0),
      .hs_ing_far_reset       (1'b0),
      .ing_hs_np_owed         (),
      .ing_hs_empty           (ing_hs_empty),
      .ing_rg_event           (ing_rg_event),
      .ing_rg_log_hdr         (ing_rg_log_hdr),
      .ing_rg_late_beat       ()
  );

  lbn_tlp_store_core #(
      .HDR_DEPTH (IngHdrDepth),
      .DATA_SLOTS(IngDataSlots),
      .RO_EN     (1'b1),
      .IDO_EN    (1'b1),
      .PREFETCH  (2)
  ) u_store (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_ring        (ing_st_ring),
      .cfg_apply       (ing_st_apply),
      .flush           (hs_ctrl.ing_flush),
      .flush_all       (link_reset),
      .wr_data_valid   (ing_st_data_valid),
      .wr_data_class   (ing_st_data_class),
      .wr_data_count   (ing_st_data_count),
      .wr_data         (ing_st_data),
      .wr_hdr_valid    (ing_st_hdr_valid),
      .wr_hdr          (ing_st_hdr),
      .wr_abort        (ing_st_abort),
      .wr_hdr_open     (ing_st_hdr_open),
      .wr_close        (ing_st_close),
      .wr_nullify      (ing_st_nullify),
      .wr_discarded    (st_ing_discarded),
      .free_hdr        (st_ing_free_hdr),
      .free_data       (st_ing_free_data),
      .rd_head_valid   (rd_head_valid),
      .rd_head_eligible(rd_head_eligible),
      .rd_head_complete(rd_head_complete),
      .rd_head         (rd_head),
      .rd_next_valid   (rd_next_valid),
      .rd_next         (rd_next),
      .rd_pop          (rd_pop),
      .rd_pop_discard  (1'b0),
      .rd_open_writing (rd_open_writing),
      .rd_open_nullified(rd_open_nullified),
      .rd_open_written (rd_open_written),
      .rd_data_req     (rd_data_req),
      .rd_data_class   (rd_data_class),
      .rd_data_ptr     (rd_data_ptr),
      .rd_data_count   (rd_data_count),
      .rd_data_valid   (rd_data_valid),
      .rd_data         (rd_data),
      .rd_release      (rd_release),
      .rd_release_hdrs (rd_release_hdrs),
      .rd_release_class(rd_release_class),
      .rd_release_slots(rd_release_slots),
      .rel_valid       (st_ing_rel_valid),
      .rel_hdrs        (st_ing_rel_hdrs),
      .rel_class       (st_ing_rel_class),
      .rel_slots       (st_ing_rel_slots),
      .empty           (st_ing_empty)
  );

  // A request of the window taken once the port is open again is ended by the far hot reset
  // that fell then, so it gets no abort.
  always @(posedge clk) begin
    if (rst_n && host_ing_hdr_valid && host_ing_hdr_ready && hs_ctrl.ing_accept) begin
      foreach (np_open[i]) begin
        if (np_open[i].must_abort && np_open[i].hdr === host_ing_hdr) begin
          np_open[i].must_abort = 0;
          np_open.delete(i);
          loss_aborts--;
          loss_late++;
          break;
        end
      end
    end
  end

  // test state
  longint   cycle;
  int       max_payload_dw;
  bit       fw_on;

  // controller model
  tlp_c     to_send         [         $];
  tlp_c     hdr_pending     [         $];
  tlp_c     data_pending    [         $];
  int       data_beat;
  int       cred_hdr        [NumClasses];
  int       cred_data       [NumClasses];
  int       init_hdr        [NumClasses];
  int       init_data       [NumClasses];
  bit       hdr_driven;
  bit       data_driven;

  // expected results
  tlp_c     expect_class    [NumClasses] [$];
  tlp_c     expect_np       [         $];
  tlp_c     expect_drop     [         $];
  // every non-posted request taken and not discontinued, until its allocation or completion
  tlp_c     np_open         [         $];
  int       expect_poisoned;
  int       seen_poisoned;

  // tracker and completion space models
  int       trk_free        [         $];
  int       trk_used;
  int       cpl_used;
  longint   trk_return      [         $];
  int       trk_return_idx  [         $];
  longint   cpl_return      [         $];

  // arbiter model
  tlp_c     popped          [NumClasses] [$];
  int       read_next       [NumClasses];
  typedef struct {
    longint due;
    tlp_c   t;
    int     offset;
    int     count;
  } read_expect_t;
  read_expect_t reads            [      $];
  bit           stop_prev;
  bit           posted_prev;
  tlp_c         open_recent      [      $];
  int           discontinue_pct = 0;
  int           incomplete_pct = 0;
  int           discontinued;
  int           open_pops;
  int           open_nullified;
  int           open_discards;

  // statistics
  int           kinds_accepted   [K_KINDS];
  int           outcomes         [      4];
  int           faults_seen      [string];
  int           urs;
  int           aborts;
  int           allocs;
  int           max_promised;
  int           promise_limited;
  int           held_cycles;
  int           posted_flow;
  int           resets;
  int           host_resets;
  int           quiesce_inits = 0;
  int           far_flushes = 0;
  int           full_flushes = 0;
  int           flushes_with_popped = 0;
  int           up_flushes = 0;
  int           up_flush_lost = 0;
  int           link_resets = 0;
  int           link_resets_writing = 0;
  int           link_resets_popped_open = 0;
  bit           hold_headers = 0;
  bit           loss_drop = 0;
  int           loss_tlps = 0;
  int           loss_aborts = 0;
  int           loss_late = 0;
  tlp_c         held_old         [      $];
  int           held_link_ups = 0;
  int           held_ready_checks = 0;
  int           data_checks;
  int           ready_low_checks;
  longint       last_progress;

  task automatic fail(input string reason);
    $display(
        "queues: expect %0d/%0d/%0d send %0d hdr %0d data %0d beat %0d cred %0d/%0d %0d/%0d %0d/%0d",
        expect_class[0].size(), expect_class[1].size(), expect_class[2].size(), to_send.size(),
        hdr_pending.size(), data_pending.size(), data_beat, cred_hdr[0], cred_data[0], cred_hdr[1],
        cred_data[1], cred_hdr[2], cred_data[2]);
    $display("dut: state %0d decode %0d hv %b dv %b hr %b dr %b heads %b elig %b", u_dut.state_q,
             u_dut.decode_valid_q, host_ing_hdr_valid, host_ing_data_valid, host_ing_hdr_ready,
             host_ing_data_ready, rd_head_valid, rd_head_eligible);
    $display("FAIL lbn_ingress_tb: %s: cycle %0d: %s", NAME, cycle, reason);
    $fatal(1, reason);
  endtask

  function automatic int pick(input int lo, input int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(input int percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic logic [3:0] id_hash(input logic [15:0] id);
    return id[3:0] ^ id[7:4] ^ id[11:8] ^ id[15:12];
  endfunction

  // first and last enabled byte positions of a request, from the byte enables
  function automatic void byte_span(input int length, input logic [3:0] first_be,
                                    input logic [3:0] last_be, output int first, output int last);
    first = 0;
    for (int i = 3; i >= 0; i--) if (first_be[i]) first = i;
    if (length == 1) begin
      last = 0;
      for (int i = 0; i < 4; i++) if (first_be[i]) last = i;
      if (first_be == 0) last = 0;
    end else begin
      last = 4 * (length - 1);
      for (int i = 0; i < 4; i++) if (last_be[i]) last = 4 * (length - 1) + i;
    end
  endfunction

  // firewall rule: requester id range, memory range inside one enabled window
  function automatic bit fw_rejects(input tlp_c t);
    logic [15:0] rid;
    logic [63:0] start;
    logic [63:0] stop;
    bit memory;
    bit request;
    bit covered;
    if (!FIREWALL_EN || !cfg_firewall.enable) return 0;
    memory  = t.kind inside {K_MWR, K_MRD, K_FETCHADD, K_SWAP, K_CAS};
    request = memory || (t.kind inside {K_IORD, K_IOWR, K_CFGRD, K_CFGWR, K_MSG, K_MSGD});
    if (!request) return 0;
    rid = t.hdr[63:48];
    if (rid < cfg_firewall.rid_lo || rid > cfg_firewall.rid_hi) return 1;
    if (!memory) return 0;
    start = t.hdr[29] ? {t.hdr[95:64], t.hdr[127:98], 2'b00} : {32'h0, t.hdr[95:66], 2'b00};
    stop = start + 64'(t.length * 4) - 1;
    covered = 0;
    for (int i = 0; i < FwWindows; i++) begin
      if (cfg_firewall.window[i].enable && start >= cfg_firewall.window[i].base
          && stop <= cfg_firewall.window[i].limit) begin
        covered = 1;
      end
    end
    return !covered;
  endfunction

  function automatic logic [63:0] pick_address(input int bytes, input bit wide);
    logic [63:0] addr;
    int offset;
    int w;
    // mostly near a window edge, so that both outcomes come up
    w = pick(0, FwWindows - 1);
    if (chance(60)) begin
      addr = chance(50) ? cfg_firewall.window[w].base : cfg_firewall.window[w].limit;
      addr = addr + 64'(pick(-600, 600));
    end else begin
      addr = {$urandom, $urandom};
    end
    if (!wide) addr[63:32] = '0;
    addr[1:0] = '0;
    // keep inside one 4 KB page unless a crossing is wanted
    offset = int'(addr[11:0]);
    if (offset + bytes > 4096) addr[11:0] = 12'(4096 - bytes) & 12'hffc;
    return addr;
  endfunction

  function automatic tlp_c make_tlp();
    tlp_c t;
    tlp_dw0_t dw0;
    logic [15:0] rid;
    logic [9:0] tag;
    logic [3:0] first_be;
    logic [3:0] last_be;
    logic [63:0] addr;
    bit wide;
    int fault;
    int first;
    int last;

    t = new();
    t.kind = kind_e'(pick(0, K_KINDS - 1));
    if (chance(50)) t.kind = kind_e'(pick(0, K_CPLD));
    t.fault = "";
    dw0 = '0;
    dw0.tc = 3'($urandom);
    dw0.attr_ido = chance(40);
    dw0.attr_ro = chance(40);
    dw0.attr_ns = chance(20);
    t.poisoned = chance(8);
    dw0.ep = t.poisoned;
    rid = chance(50) ? 16'(pick(int'(cfg_firewall.rid_lo) - 3, int'(cfg_firewall.rid_hi) + 3)) :
        16'($urandom);
    tag = 10'($urandom);
    dw0.tag9 = tag[9];
    dw0.tag8 = tag[8];
    wide = chance(50);
    t.length = 1;
    first_be = 4'hf;
    last_be = 4'h0;

    case (t.kind)
      K_MWR, K_MRD: begin
        t.length = chance(20) ? pick(1, 2) : pick(1, (t.kind == K_MWR) ? max_payload_dw : 256);
        dw0.fmt = {1'b0, t.kind == K_MWR, wide};
        dw0.tlp_type = TypeMem;
      end
      K_IORD, K_IOWR: begin
        dw0.fmt = {1'b0, t.kind == K_IOWR, 1'b0};
        dw0.tlp_type = TypeIo;
        wide = 0;
      end
      K_CFGRD, K_CFGWR: begin
        dw0.fmt = {1'b0, t.kind == K_CFGWR, 1'b0};
        dw0.tlp_type = chance(50) ? TypeCfg0 : TypeCfg1;
        wide = 0;
      end
      K_FETCHADD, K_SWAP: begin
        t.length = pick(1, 2);
        dw0.fmt = {1'b0, 1'b1, wide};
        dw0.tlp_type = (t.kind == K_FETCHADD) ? TypeFetchAdd : TypeSwap;
      end
      K_CAS: begin
        t.length = 2 << pick(0, 2);
        dw0.fmt = {1'b0, 1'b1, wide};
        dw0.tlp_type = TypeCas;
      end
      K_MSG, K_MSGD: begin
        t.length = (t.kind == K_MSGD) ? pick(1, max_payload_dw) : 1;
        dw0.fmt = {1'b0, t.kind == K_MSGD, 1'b1};
        dw0.tlp_type = {2'b10, 3'($urandom)};
        wide = 1;
      end
      K_CPL, K_CPLD: begin
        t.length = (t.kind == K_CPLD) ? pick(1, max_payload_dw) : 1;
        dw0.fmt = {1'b0, t.kind == K_CPLD, 1'b0};
        dw0.tlp_type = TypeCpl;
        wide = 0;
      end
      K_MRDLK: begin
        t.length = pick(1, 8);
        dw0.fmt = FmtNoData3Dw;
        dw0.tlp_type = TypeMemLk;
        wide = 0;
      end
      K_CPLLK: begin
        dw0.fmt = FmtData3Dw;
        dw0.tlp_type = TypeCplLk;
        wide = 0;
      end
      K_PREFIX: begin
        dw0.fmt = FmtPrefix;
        dw0.tlp_type = 5'($urandom);
      end
      default: begin
        dw0.fmt = {1'b0, 2'($urandom)};
        dw0.tlp_type = chance(50) ? 5'b00011 : {2'b11, 3'($urandom)};
      end
    endcase

    // at most one fault per tlp
    fault = chance(30) ? pick(0, 9) : -1;
    if (fault == 0 && dw0.fmt[1]) begin
      t.length = max_payload_dw + pick(1, 8);
      t.fault  = "payload";
    end else if (fault == 1 && t.kind inside {K_MWR, K_MRD}) begin
      if (t.length == 1) t.length = 2;
      t.fault = "4k";
    end else if (fault == 2 && t.kind inside {K_IORD, K_IOWR, K_CFGRD, K_CFGWR}) begin
      t.length = 2;
      t.fault  = "iolen";
    end else if (fault == 3 && t.kind inside {K_FETCHADD, K_SWAP, K_CAS}) begin
      t.length = (t.kind == K_CAS) ? (chance(50) ? 1 : 16) : 4;
      t.fault  = "atomic size";
    end else if (fault == 4 && t.kind inside {K_FETCHADD, K_SWAP, K_CAS}) begin
      dw0.fmt[1] = 1'b0;
      t.fault = "atomic no data";
    end else if (fault == 5 && dw0.fmt[1] && t.length > 8) begin
      t.fault = "few beats";
    end else if (fault == 6 && dw0.fmt[1]) begin
      t.fault = "many beats";
    end else if (fault == 7
                 && t.kind inside {K_IORD, K_IOWR, K_CFGRD, K_CFGWR, K_CPL, K_CPLD}) begin
      dw0.fmt[0] = 1'b1;
      wide = 1;
      t.fault = "4dw";
    end else if (fault == 8 && t.kind inside {K_MSG, K_MSGD}) begin
      dw0.fmt[0] = 1'b0;
      wide = 0;
      t.fault = "3dw message";
    end
    dw0.length = LenW'(t.length);

    // dw1 onwards
    if (t.length == 1) begin
      first_be = chance(80) ? 4'($urandom) : 4'hf;
      last_be  = 4'h0;
    end else begin
      first_be = 4'($urandom) | 4'b1000;
      last_be  = 4'($urandom) | 4'b0001;
    end
    t.hdr = '0;
    t.hdr[31:0] = dw0;
    if (t.kind inside {K_CPL, K_CPLD, K_CPLLK}) begin
      t.hdr[63:32] = {16'($urandom), 3'($urandom), 1'b0, 12'($urandom)};
      t.hdr[95:64] = {rid, tag[7:0], 1'b0, 7'($urandom)};
    end else begin
      t.hdr[63:32] = {rid, tag[7:0], last_be, first_be};
      addr = pick_address(t.length * 4, wide);
      if (t.fault == "4k") addr[11:0] = 12'(4096 - 4 * pick(1, t.length - 1));
      if (dw0.fmt[0]) begin
        t.hdr[95:64]  = addr[63:32];
        t.hdr[127:96] = {addr[31:2], 2'b00};
      end else begin
        t.hdr[95:64] = {addr[31:2], 2'b00};
      end
      if (t.kind inside {K_CFGRD, K_CFGWR, K_MSG, K_MSGD}) begin
        t.hdr[127:64] = {$urandom, $urandom};
        if (!dw0.fmt[0]) t.hdr[127:96] = '0;
      end
    end

    // payload and beats
    t.with_data = dw0.fmt[1];
    if (t.with_data) begin
      for (int i = 0; i < t.length; i++) t.payload.push_back($urandom);
      t.beats_to_send = (t.length + 7) / 8;
      if (t.fault == "few beats") t.beats_to_send -= pick(1, t.beats_to_send - 1);
      if (t.fault == "many beats") t.beats_to_send += pick(1, 2);
    end else begin
      t.beats_to_send = 0;
    end

    // a discontinued TLP may stop early, never late
    t.discontinue = t.with_data && (t.fault != "many beats") && chance(discontinue_pct);
    if (t.discontinue && chance(50)) t.beats_to_send = pick(1, t.beats_to_send);

    // classes for credits and the store
    if (t.kind inside {K_CPL, K_CPLD, K_CPLLK}) t.credit_cls = CLASS_CPL;
    else if (t.kind inside {K_MRD, K_IORD, K_IOWR, K_CFGRD, K_CFGWR, K_FETCHADD, K_SWAP, K_CAS,
                            K_MRDLK})
      t.credit_cls = CLASS_NP;
    else t.credit_cls = CLASS_P;
    t.cls = t.credit_cls;
    t.credit_slots = t.with_data ? (t.length + 3) / 4 : 0;

    // expected outcome
    if (t.kind inside {K_MRDLK, K_CPLLK, K_PREFIX, K_RESERVED}) t.outcome = OUT_UNSUPPORTED;
    else if (t.fault != "") t.outcome = OUT_MALFORMED;
    else if (fw_rejects(t)) t.outcome = OUT_FIREWALL;
    else t.outcome = OUT_ACCEPT;
    t.opens = (t.cls != CLASS_NP) && t.with_data && (t.length > 8) && (t.beats_to_send >= 2)
        && !(t.kind inside {K_MRDLK, K_CPLLK, K_PREFIX, K_RESERVED}) && !fw_rejects(t)
        && (t.fault inside {"", "few beats", "many beats"});
    if (t.discontinue) t.outcome = OUT_DISCONTINUED;
    t.open_pop = 0;
    t.flushed = 0;
    t.released = 0;
    t.cut_ok = 0;
    t.must_abort = 0;
    t.event_seen = 0;
    t.ur_seen = 0;

    // completion the requester expects
    byte_span(t.length, first_be, last_be, first, last);
    t.cpl_data   = !(t.kind inside {K_IOWR, K_CFGWR});
    t.lower_addr = 0;
    if (t.kind inside {K_MRD, K_MRDLK}) begin
      t.byte_count = last - first + 1;
      addr = dw0.fmt[0] ? {32'h0, t.hdr[127:96]} : {32'h0, t.hdr[95:64]};
      t.lower_addr = int'(addr[6:2]) * 4 + first;
    end else if (t.kind inside {K_FETCHADD, K_SWAP}) begin
      t.byte_count = t.length * 4;
    end else if (t.kind == K_CAS) begin
      t.byte_count = t.length * 2;
    end else begin
      t.byte_count = 4;
    end
    return t;
  endfunction

  function automatic tlp_hdr_t ur_of(input tlp_c t, input logic [2:0] status = 3'b001);
    tlp_hdr_t h;
    h = '0;
    h[31:29] = 3'b000;
    h[28:24] = 5'b01010;
    h[23] = t.hdr[23];
    h[22:20] = t.hdr[22:20];
    h[19] = t.hdr[19];
    h[18] = t.hdr[18];
    h[13:12] = t.hdr[13:12];
    h[63:48] = 16'h0000;
    h[47:45] = status;
    h[43:32] = 12'(t.byte_count);
    h[95:80] = t.hdr[63:48];
    h[79:72] = t.hdr[47:40];
    h[70:64] = 7'(t.lower_addr);
    return h;
  endfunction

  function automatic hdr_entry_t entry_of(input tlp_c t);
    hdr_entry_t e;
    logic [9:0] tag;
    e = '0;
    e.hdr = t.hdr;
    e.tlp_class = 2'(t.cls);
    e.hdr_4dw = t.hdr[29];
    e.length_dw = t.with_data ? LenW'(t.length) : '0;
    e.data_slots = t.with_data ? DataSlotsW'((t.length + 3) / 4) : '0;
    e.ro = (t.cls == CLASS_CPL) && t.hdr[13];
    e.ido = (t.cls != CLASS_P) && t.hdr[18];
    e.ido_hash = (t.cls == CLASS_CPL) ? id_hash(t.hdr[63:48]) : id_hash(t.hdr[63:48]);
    if (t.cls == CLASS_NP) begin
      tag = 10'(256 + t.trk_idx);
      e.hdr[23] = tag[9];
      e.hdr[19] = tag[8];
      e.hdr[47:40] = tag[7:0];
      e.trk_idx = TrkIdxW'(t.trk_idx);
    end
    return e;
  endfunction

  function automatic void models_reset();
    int pool[$];
    to_send.delete();
    hdr_pending.delete();
    data_pending.delete();
    data_beat = 0;
    for (int c = 0; c < NumClasses; c++) begin
      expect_class[c].delete();
      popped[c].delete();
      read_next[c] = 0;
    end
    expect_np.delete();
    expect_drop.delete();
    np_open.delete();
    expect_poisoned = 0;
    seen_poisoned   = 0;
    reads.delete();
    // a small tracker with indices spread over the whole range
    trk_free.delete();
    for (int i = 0; i < TrkEntries; i++) pool.push_back(i);
    pool.shuffle();
    for (int i = 0; i < TrkTotal; i++) trk_free.push_back(pool[i]);
    trk_used = 0;
    cpl_used = 0;
    trk_return.delete();
    trk_return_idx.delete();
    cpl_return.delete();
    hdr_driven  = 0;
    data_driven = 0;
    open_recent.delete();
  endfunction

  task automatic drive_idle();
    host_ing_hdr_valid  <= 1'b0;
    host_ing_data_valid <= 1'b0;
    host_ing_data_last  <= 1'b0;
    host_ing_data_discontinue <= 1'b0;
    rd_pop              <= '0;
    rd_data_req         <= 1'b0;
    rd_release          <= 1'b0;
    eg_ing_ur_ready     <= 1'b0;
    hs_ctrl.ing_flush   <= 1'b0;
    hs_ctrl.far_lost    <= 1'b0;
    hs_ctrl.reinit      <= 1'b0;
    host_link_up        <= 1'b1;
    link_reset          <= 1'b0;
  endtask

  task automatic port_idle();
    host_ing_hdr_valid  <= 1'b0;
    host_ing_data_valid <= 1'b0;
    host_ing_data_last  <= 1'b0;
  endtask

  // the controller takes its initial credits at link-up
  task automatic sample_init();
    for (int c = 0; c < NumClasses; c++) begin
      int want_hdr;
      int want_data;
      init_hdr[c] = int'(host_ing_cred_hdr_init[c]);
      init_data[c] = int'(host_ing_cred_data_init[c]);
      want_hdr = int'(cfg_ring.hdr_size[c]);
      if (c == CLASS_NP && want_hdr > 32) want_hdr = 32;
      want_data = int'(cfg_ring.data_size[c]) & ~3;
      if (init_hdr[c] != want_hdr || init_data[c] != want_data) begin
        fail($sformatf(
             "class %0d initial credits %0d/%0d, expected %0d/%0d",
             c,
             init_hdr[c],
             init_data[c],
             want_hdr,
             want_data
             ));
      end
      cred_hdr[c]  = init_hdr[c];
      cred_data[c] = init_data[c];
    end
  endtask

  task automatic hard_reset();
    rst_n <= 1'b0;
    drive_idle();
    models_reset();
    @(negedge clk);
    cycle++;
    if (host_ing_hdr_ready || host_ing_data_ready) fail("port ready during reset");
    ready_low_checks++;
    @(negedge clk);
    cycle++;
    rst_n <= 1'b1;
    @(negedge clk);
    cycle++;
    sample_init();
    last_progress = cycle;
  endtask

  // popped tlps are read and released to the end, a flush does not take them back
  task automatic release_popped();
    int guard;
    guard = 0;
    while ((popped[0].size() + popped[1].size() + popped[2].size() != 0 || reads.size() != 0)
           && guard < 500) begin
      @(negedge clk);
      cycle++;
      drive_idle();
      drive_tracker();
      arbiter_step(0);
      guard++;
    end
    if (guard == 500) fail("popped tlps not released");
    // the release reports and their credits settle before the port goes down
    repeat (4) begin
      @(negedge clk);
      cycle++;
      drive_idle();
      drive_tracker();
    end
  endtask

  // a TLP popped before its end is nullified by the flush that takes its host down
  task automatic flush_open();
    bit any_open;
    any_open = 0;
    for (int c = 0; c < NumClasses; c++) begin
      foreach (popped[c][i]) if (popped[c][i].open_pop) any_open = 1;
    end
    if (any_open) begin
      for (int c = 0; c < NumClasses; c++) begin
        foreach (popped[c][i]) popped[c][i].flushed = 1;
      end
      repeat (3) begin
        @(negedge clk);
        cycle++;
        drive_idle();
        drive_tracker();
        hs_ctrl.ing_flush <= 1'b1;
        arbiter_step(0);
      end
      for (int c = 0; c < NumClasses; c++) expect_class[c].delete();
    end
  endtask

  // host down: the port stops, queued tlps are flushed and credits start over at link-up
  task automatic host_reset();
    // the pops and releases driven in this cycle still reach the store
    hs_ctrl.ing_accept <= 1'b0;
    port_idle();
    flush_open();
    release_popped();
    models_reset();
    hs_ctrl.ing_flush <= 1'b1;
    host_link_up      <= 1'b0;
    @(negedge clk);
    cycle++;
    drive_idle();
    host_link_up <= 1'b1;
    @(negedge clk);
    cycle++;
    sample_init();
    hs_ctrl.ing_accept <= 1'b1;
    last_progress = cycle;
  endtask

  // host down and up while popped tlps are still to be released: the controller gets the whole
  // ring, the port stays closed until they have left the store and their credits stay out
  task automatic host_reset_held();
    tlp_c         kept      [NumClasses][$];
    int           kept_next [NumClasses];
    read_expect_t kept_reads[$];
    hs_ctrl.ing_accept <= 1'b0;
    port_idle();
    flush_open();
    for (int c = 0; c < NumClasses; c++) begin
      kept[c] = popped[c];
      kept_next[c] = read_next[c];
    end
    kept_reads = reads;
    models_reset();
    for (int c = 0; c < NumClasses; c++) begin
      popped[c] = kept[c];
      read_next[c] = kept_next[c];
      foreach (kept[c][i]) held_old.push_back(kept[c][i]);
    end
    reads = kept_reads;
    hs_ctrl.ing_flush <= 1'b1;
    host_link_up      <= 1'b0;
    @(negedge clk);
    cycle++;
    drive_idle();
    drive_tracker();
    arbiter_step(0);
    @(negedge clk);
    cycle++;
    drive_idle();
    drive_tracker();
    sample_init();
    if (popped[0].size() + popped[1].size() + popped[2].size() != 0) held_link_ups++;
    arbiter_step(0);
    hs_ctrl.ing_accept <= 1'b1;
    last_progress = cycle;
  endtask

  // the port stays closed while a tlp popped before the last link-down is in the store
  task automatic held_step();
    tlp_c left[$];
    foreach (held_old[i]) begin
      bit found;
      found = 0;
      for (int c = 0; c < NumClasses; c++) begin
        foreach (popped[c][j]) if (popped[c][j] == held_old[i]) found = 1;
      end
      if (found) left.push_back(held_old[i]);
    end
    held_old = left;
    if (held_old.size() != 0) begin
      held_ready_checks++;
      if (host_ing_hdr_ready) fail("port ready while TLPs popped before the link-down remain");
    end
  endtask

  // quiesce re-initialization with a new partition: the port keeps its credits and the store
  // keeps its rings until the next link-up
  task automatic quiesce_reinit();
    ring_cfg_t next_cfg;
    next_cfg = random_partition(chance(50));
    while (next_cfg == cfg_ring) next_cfg = random_partition(1);
    cfg_ring = next_cfg;
    hs_ctrl.reinit <= 1'b1;
    quiesce_inits++;
  endtask

  task automatic check_init_kept();
    for (int c = 0; c < NumClasses; c++) begin
      if (int'(host_ing_cred_hdr_init[c]) != init_hdr[c] ||
          int'(host_ing_cred_data_init[c]) != init_data[c]) begin
        fail($sformatf("class %0d initial credits changed while the link was up", c));
      end
    end
  endtask

  // far host down: every queued tlp is dropped, completions included, and nothing of them is
  // popped afterwards; tlps popped before the flush are still read and released
  task automatic far_host_flush();
    hs_ctrl.ing_accept <= 1'b0;
    port_idle();
    @(negedge clk);
    cycle++;
    drive_idle();
    if (rd_head_valid == '1) full_flushes++;
    arbiter_step(100);
    @(negedge clk);
    cycle++;
    drive_idle();
    arbiter_step(0);
    if (popped[0].size() + popped[1].size() + popped[2].size() != 0) flushes_with_popped++;
    for (int c = 0; c < NumClasses; c++) begin
      expect_class[c].delete();
      foreach (popped[c][i]) popped[c][i].flushed = 1;
    end
    hs_ctrl.ing_flush <= 1'b1;
    repeat (10) begin
      @(negedge clk);
      cycle++;
      drive_idle();
      hs_ctrl.ing_flush <= 1'b1;
      drive_tracker();
      arbiter_step(0);
    end
    hs_ctrl.ing_flush <= 1'b0;
    release_popped();
    repeat (20) begin
      @(negedge clk);
      cycle++;
      drive_idle();
      drive_tracker();
      if (rd_head_valid != '0) fail("a flushed tlp came back to the head");
    end
    if (!st_ing_empty) begin
      fail($sformatf("store not empty after a far host flush and the last release, free %p %p",
                     st_ing_free_hdr, st_ing_free_data));
    end
    far_flushes++;
    host_reset();
    host_resets++;
  endtask

  // one cycle with the controller, tracker and credit models running and no pops
  task automatic quiet_step();
    @(negedge clk);
    cycle++;
    drive_idle();
    drive_tracker();
    tracker_step();
    event_step();
    credit_step(0, 0);
    controller_step(loss_drop);
    arbiter_step(0);
  endtask

  // After a flush with the link up, a dropped request without its drop event was cut off before
  // its check, and it and every accepted request still without an allocation are owed a
  // completer abort.
  task automatic flush_cut_requests();
    foreach (expect_drop[i]) begin
      if (expect_drop[i].ur_seen) fail("UR for a request without its drop event");
      expect_drop[i].must_abort = 1;
    end
    expect_np.delete();
    expect_drop.delete();
  endtask

  // From the cycle after the far-lost pulse the controller offers new TLPs again. The port must
  // take and drop every one of them, with no store write or event, and return their credits.
  // Every NP among them that was not discontinued gets one Completer Abort. The window ends
  // once the port is quiet, before the host is up again.
  task automatic start_loss_traffic();
    loss_drop    = 1;
    hold_headers = 0;
  endtask

  task automatic end_loss_traffic();
    int guard;
    loss_drop    = 0;
    hold_headers = 1;
    guard = 0;
    while (hdr_pending.size() != 0 || data_pending.size() != 0) begin
      quiet_step();
      if (++guard == 2000) fail("TLPs of a far host loss were not taken");
    end
  endtask

  // Far host lost while the local link stays up. The controller keeps its credits, so those of
  // every tlp the flush drops, in the store or still in the ingress pipeline, must come back.
  task automatic far_flush_link_up();
    int guard;
    int lost_tlps;
    int allocated;
    hold_headers = 1;
    guard = 0;
    while ((hdr_pending.size() != 0 || data_pending.size() != 0) && guard < 2000) begin
      quiet_step();
      guard++;
    end
    if (guard == 2000) fail("port never went quiet before the flush");

    // the last tlp may still be in the decode or write stage
    foreach (np_open[i]) np_open[i].cut_ok = 1;
    hs_ctrl.ing_accept <= 1'b0;
    hs_ctrl.ing_flush  <= 1'b1;
    hs_ctrl.far_lost   <= 1'b1;
    start_loss_traffic();
    repeat (10) begin
      quiet_step();
      hs_ctrl.ing_flush <= 1'b1;
    end
    repeat (4) quiet_step();

    // the tracker answers the flushed nps that had entries
    allocated = expect_class[CLASS_NP].size() - expect_np.size();
    for (int i = 0; i < allocated; i++) begin
      trk_return.push_back(cycle + pick(5, 50));
      trk_return_idx.push_back(expect_class[CLASS_NP][i].trk_idx);
    end
    lost_tlps = expect_drop.size();
    for (int c = 0; c < NumClasses; c++) begin
      lost_tlps += expect_class[c].size();
      expect_class[c].delete();
    end
    flush_cut_requests();
    up_flush_lost += lost_tlps;

    guard = 0;
    while (popped[0].size() + popped[1].size() + popped[2].size() + reads.size() != 0) begin
      quiet_step();
      if (++guard == 500) fail("popped tlps not released after a flush with the link up");
    end
    expect_poisoned = seen_poisoned;
    end_loss_traffic();

    // the port opens again, no tlp is sent until every credit is back
    hs_ctrl.ing_accept <= 1'b1;
    guard = 0;
    forever begin
      bit back;
      quiet_step();
      back = (cred_hdr[CLASS_NP] == int'(ing_cm_np_promised)) && (trk_return.size() == 0)
          && (np_open.size() == 0);
      for (int c = 0; c < NumClasses; c++) begin
        if (c != CLASS_NP && cred_hdr[c] != init_hdr[c]) back = 0;
        if (cred_data[c] != init_data[c]) back = 0;
      end
      if (back) break;
      if (++guard == 3000) begin
        fail($sformatf(
             "credits not back after a flush with the link up: P %0d/%0d of %0d/%0d, NP %0d/%0d (promise %0d), Cpl %0d/%0d of %0d/%0d, %0d requests without an allocation or completion",
             cred_hdr[0], cred_data[0], init_hdr[0], init_data[0], cred_hdr[1], cred_data[1],
             ing_cm_np_promised, cred_hdr[2], cred_data[2], init_hdr[2], init_data[2],
             np_open.size()));
      end
    end
    hold_headers = 0;
    up_flushes++;
    last_progress = cycle;
  endtask

  // one cycle of traffic with new headers and pops
  task automatic traffic_step(input int pop_percent);
    @(negedge clk);
    cycle++;
    drive_idle();
    drive_tracker();
    tracker_step();
    event_step();
    credit_step(0, 0);
    controller_step(1);
    arbiter_step(pop_percent);
  endtask

  // Link reset with the host link up, preferably while an open TLP is still written at the port.
  // The packer releases nothing popped before it, and the flush of the drain that follows one
  // cycle later must leave the store empty and return every credit.
  task automatic link_reset_flush(input int pop_percent);
    int guard;
    int lost_tlps;
    int allocated;
    bit writing;
    writing = 0;
    for (int attempt = 0; attempt < 40 && !writing; attempt++) begin
      hold_headers = 0;
      repeat (pick(1, 40)) traffic_step(pop_percent);
      hold_headers = 1;
      guard = 0;
      while (hdr_pending.size() != 0 || data_pending.size() > 1 ||
             (data_pending.size() == 1 && data_beat == 0)) begin
        traffic_step(pop_percent);
        if (++guard == 2000) fail("port never settled before the link reset");
      end
      writing = (data_pending.size() == 1) && data_pending[0].opens;
    end
    if (writing) link_resets_writing++;

    traffic_step(pop_percent);
    if (rd_open_writing) link_resets_popped_open++;
    link_reset <= 1'b1;
    for (int c = 0; c < NumClasses; c++) begin
      popped[c].delete();
      read_next[c] = 0;
    end
    reads.delete();
    foreach (np_open[i]) np_open[i].cut_ok = 1;
    repeat (10) begin
      quiet_step();
      hs_ctrl.ing_accept <= 1'b0;
      hs_ctrl.ing_flush  <= 1'b1;
      if (!loss_drop) begin
        hs_ctrl.far_lost <= 1'b1;
        start_loss_traffic();
      end
    end
    repeat (4) quiet_step();

    allocated = expect_class[CLASS_NP].size() - expect_np.size();
    for (int i = 0; i < allocated; i++) begin
      trk_return.push_back(cycle + pick(5, 50));
      trk_return_idx.push_back(expect_class[CLASS_NP][i].trk_idx);
    end
    lost_tlps = expect_drop.size();
    for (int c = 0; c < NumClasses; c++) begin
      lost_tlps += expect_class[c].size();
      expect_class[c].delete();
    end
    flush_cut_requests();
    expect_poisoned = seen_poisoned;
    if (!st_ing_empty) begin
      fail($sformatf("store not empty after a link reset, free %p %p", st_ing_free_hdr,
                     st_ing_free_data));
    end
    end_loss_traffic();

    hs_ctrl.ing_accept <= 1'b1;
    guard = 0;
    forever begin
      bit back;
      quiet_step();
      back = (cred_hdr[CLASS_NP] == int'(ing_cm_np_promised)) && (trk_return.size() == 0)
          && (np_open.size() == 0);
      for (int c = 0; c < NumClasses; c++) begin
        if (c != CLASS_NP && cred_hdr[c] != init_hdr[c]) back = 0;
        if (cred_data[c] != init_data[c]) back = 0;
      end
      if (back) break;
      if (++guard == 3000) begin
        fail($sformatf(
             "credits not back after a link reset: P %0d/%0d of %0d/%0d, NP %0d/%0d (promise %0d), Cpl %0d/%0d of %0d/%0d, %0d requests without an allocation or completion",
             cred_hdr[0], cred_data[0], init_hdr[0], init_data[0], cred_hdr[1], cred_data[1],
             ing_cm_np_promised, cred_hdr[2], cred_data[2], init_hdr[2], init_data[2],
             np_open.size()));
      end
    end
    hold_headers = 0;
    link_resets++;
    last_progress = cycle;
  endtask

  task automatic tracker_step();
    int promised;
    promised = int'(ing_cm_np_promised);
    if (promised > max_promised) max_promised = promised;

    // the promise rule against the real occupancy
    if (promised + trk_used > TrkTotal) fail("NP credits promised beyond free tracker entries");
    if (promised + cpl_used > CplHdrTotal) fail("NP credits promised beyond egress Cpl headers");
    // after a link-up with popped tlps held the promise is the whole ring, which is free again
    // before the port opens
    if (held_old.size() == 0 && promised > int'(st_ing_free_hdr[CLASS_NP]))
      fail("NP credits promised beyond the NP ring");
    if (promised == TrkTotal - trk_used || promised == CplHdrTotal - cpl_used) promise_limited++;

    if (ing_trk_alloc_valid) begin
      tlp_c t;
      trk_alloc_t want;
      if (!ing_cm_np_write) fail("tracker allocation without np write");
      if (trk_free.size() == 0) fail("tracker allocation with no free entry");
      if (expect_np.size() == 0) fail("unexpected tracker allocation");
      t = expect_np.pop_front();
      begin
        int index;
        index = -1;
        foreach (np_open[i]) begin
          if (np_open[i] == t) begin
            index = i;
            break;
          end
          if (np_open[i].outcome == OUT_ACCEPT) fail("allocation passed an earlier request");
        end
        if (index < 0) fail("allocation for a request that already ended");
        np_open.delete(index);
      end
      t.trk_idx = trk_free.pop_front();
      if (!ing_st_hdr_valid || ing_st_hdr.tlp_class != CLASS_NP)
        fail("allocation without NP write");
      if (int'(ing_st_hdr.trk_idx) != t.trk_idx) fail("tracker index not the free-list head");
      want.orig_tag = {t.hdr[23], t.hdr[19], t.hdr[47:40]};
      want.requester_id = t.hdr[63:48];
      want.tc = t.hdr[22:20];
      want.attr_ido = t.hdr[18];
      want.attr_ro = t.hdr[13];
      want.attr_ns = t.hdr[12];
      want.byte_count = ByteCountW'(t.byte_count);
      want.lower_addr = 7'(t.lower_addr);
      want.with_data = t.cpl_data;
      if (ing_trk_alloc !== want)
        fail($sformatf("allocation %h, expected %h", ing_trk_alloc, want));
      trk_used++;
      cpl_used++;
      allocs++;
    end else if (ing_cm_np_write) begin
      fail("np write without allocation");
    end

    // completions return tracker entries and completion space
    while (trk_return.size() != 0 && trk_return[0] <= cycle) begin
      void'(trk_return.pop_front());
      trk_free.push_back(trk_return_idx.pop_front());
      trk_used--;
      cpl_used--;
    end
    while (cpl_return.size() != 0 && cpl_return[0] <= cycle) begin
      void'(cpl_return.pop_front());
      cpl_used--;
    end

    // unsupported request completions into the egress
    eg_ing_ur_ready <= 1'b0;
    if (chance(70)) begin
      eg_ing_ur_ready <= 1'b1;
      if (ing_eg_ur_valid) begin
        tlp_c t;
        // Completions come in request order, and every earlier accepted request has had its
        // allocation by then. A dropped request gets its UR, and a request that a flush with the
        // link up cut off before its allocation or drop event gets a completer abort instead.
        if (np_open.size() == 0) fail("unexpected local completion");
        t = np_open.pop_front();
        if (ing_eg_ur_hdr === ur_of(t, CplStatusUr) && t.outcome != OUT_ACCEPT) begin
          if (t.must_abort) fail("UR for a request that the flush cut off");
          t.ur_seen = 1;
          urs++;
        end else if (ing_eg_ur_hdr === ur_of(t, CplStatusCa) && t.cut_ok && !t.event_seen) begin
          aborts++;
        end else begin
          fail($sformatf("local completion %h for a %s request, expected %h%s", ing_eg_ur_hdr,
                         t.outcome.name(), ur_of(t, CplStatusUr),
                         t.cut_ok ? " or its completer abort" : ""));
        end
        cpl_used++;
        cpl_return.push_back(cycle + pick(5, 60));
      end
    end
  endtask

  // tracker outputs as registered values
  task automatic drive_tracker();
    int free;
    trk_ing_free_count <= (TrkIdxW + 1)'(trk_free.size());
    trk_ing_alloc_idx  <= (trk_free.size() != 0) ? TrkIdxW'(trk_free[0]) : '0;
    free = CplHdrTotal - cpl_used - int'(ing_cm_np_promised);
    cm_ing_cpl_hdr_free <= (free > 0) ? RingHdrW'(free) : '0;
  endtask

  task automatic event_step();
    int pulses;
    pulses = int'(ing_rg_event.malformed) + int'(ing_rg_event.unsupported)
        + int'(ing_rg_event.firewall);
    if (pulses > 1) fail("more than one drop event in a cycle");
    if (pulses == 1) begin
      tlp_c t;
      outcome_e kind;
      if (expect_drop.size() == 0) fail("unexpected drop event");
      t = expect_drop.pop_front();
      t.event_seen = 1;
      kind = ing_rg_event.malformed ? OUT_MALFORMED :
             ing_rg_event.unsupported ? OUT_UNSUPPORTED : OUT_FIREWALL;
      if (kind != t.outcome)
        fail($sformatf("drop event %s for a %s tlp (%s)", kind.name(), t.outcome.name(), t.fault));
      if (ing_rg_log_hdr !== t.hdr) fail("logged header");
      last_progress = cycle;
    end
    if (ing_rg_event.poisoned) begin
      seen_poisoned++;
      if (seen_poisoned > expect_poisoned) fail("unexpected poisoned event");
    end
  endtask

  task automatic credit_step(input bit stop, input bit stop_posted);
    for (int c = 0; c < NumClasses; c++) begin
      if (stop_prev && c == CLASS_NP
          && (host_ing_cred_hdr_inc[c] || host_ing_cred_data_inc[c] != '0)) begin
        fail("NP credit released while stopped");
      end
      if (posted_prev && c == CLASS_P
          && (host_ing_cred_hdr_inc[c] || host_ing_cred_data_inc[c] != '0)) begin
        fail("P credit released while held");
      end
      if (stop_prev && !posted_prev && c == CLASS_P
          && (host_ing_cred_hdr_inc[c] || host_ing_cred_data_inc[c] != '0)) begin
        posted_flow++;
      end
      cred_hdr[c] += int'(host_ing_cred_hdr_inc[c]);
      cred_data[c] += int'(host_ing_cred_data_inc[c]);
      if (cred_hdr[c] > init_hdr[c] && c != CLASS_NP)
        fail("header credits above the initial value");
      if (cred_data[c] > init_data[c]) fail("data credits above the initial value");
    end
    stop_prev = stop;
    posted_prev = stop_posted;
  endtask

  task automatic controller_step(input bit generate_more);
    // new tlps
    // a tlp larger than the whole ring could never be sent
    if (generate_more && to_send.size() < 4) begin
      tlp_c t;
      t = make_tlp();
      if (t.credit_slots <= init_data[t.credit_cls]) to_send.push_back(t);
    end

    // header channel, credits taken when the header is offered
    // a transfer happens at the next edge when valid is driven and ready is high now
    host_ing_hdr_valid <= 1'b0;
    if (!hdr_driven && !hold_headers && to_send.size() != 0 && hdr_pending.size() == 0) begin
      tlp_c t;
      t = to_send[0];
      if (cred_hdr[t.credit_cls] >= 1 && cred_data[t.credit_cls] >= t.credit_slots) begin
        void'(to_send.pop_front());
        cred_hdr[t.credit_cls]--;
        cred_data[t.credit_cls] -= t.credit_slots;
        hdr_pending.push_back(t);
        if (loss_drop) begin
          loss_tlps++;
          if (t.credit_cls == CLASS_NP && !t.discontinue) begin
            t.cut_ok     = 1;
            t.must_abort = 1;
            np_open.push_back(t);
            loss_aborts++;
          end
        end else if (t.outcome == OUT_ACCEPT) begin
          expect_class[t.cls].push_back(t);
          if (t.cls == CLASS_NP) expect_np.push_back(t);
          if (t.cls == CLASS_NP) np_open.push_back(t);
          if (t.poisoned) expect_poisoned++;
          kinds_accepted[t.kind]++;
        end else if (t.outcome == OUT_DISCONTINUED) begin
          discontinued++;
        end else begin
          expect_drop.push_back(t);
          if (t.credit_cls == CLASS_NP) np_open.push_back(t);
          if (t.fault != "") faults_seen[t.fault]++;
        end
        if (!loss_drop) outcomes[t.outcome]++;
      end
    end
    host_ing_hdr <= {$urandom, $urandom, $urandom, $urandom};
    if (hdr_pending.size() != 0 && (hdr_driven || chance(80))) begin
      tlp_c t;
      t = hdr_pending[0];
      host_ing_hdr_valid <= 1'b1;
      host_ing_hdr <= t.hdr;
      hdr_driven = 1;
      if (host_ing_hdr_ready) begin
        void'(hdr_pending.pop_front());
        hdr_driven = 0;

        if (t.with_data) data_pending.push_back(t);
        last_progress = cycle;
      end
    end

    // data channel, beats in tlp order
    host_ing_data_valid <= 1'b0;
    host_ing_data_last  <= 1'b0;
    if (data_pending.size() != 0 && (data_driven || chance(85))) begin
      tlp_c t;
      logic [255:0] beat;
      t = data_pending[0];
      for (int j = 0; j < 8; j++) begin
        beat[32*j+:32] = (data_beat * 8 + j < t.length) ? t.payload[data_beat*8+j] :
                                                          32'hdead_0000 + 32'(data_beat * 8 + j);
      end
      host_ing_data_valid <= 1'b1;
      host_ing_data_last <= (data_beat + 1 == t.beats_to_send);
      host_ing_data_discontinue <= (data_beat + 1 == t.beats_to_send) && t.discontinue;
      host_ing_data <= beat;
      data_driven = 1;
      if (host_ing_data_ready) begin
        data_driven = 0;
        if (data_beat == 0 && t.opens) begin
          open_recent.push_back(t);
          if (open_recent.size() > 3) void'(open_recent.pop_front());
        end
        data_beat++;
        if (data_beat == t.beats_to_send) begin
          void'(data_pending.pop_front());
          data_beat = 0;
        end
      end
    end
  endtask

  task automatic arbiter_step(input int pop_percent);
    int candidates[$];
    bit any_open;
    // data read results
    if (reads.size() != 0 && reads[0].due == cycle) begin
      read_expect_t r;
      r = reads.pop_front();
      if (!rd_data_valid) fail("store read missing");
      for (int k = 0; k < r.count; k++) begin
        for (int i = 0; i < 4; i++) begin
          int dw;
          dw = 4 * (r.offset + k) + i;
          if (dw < r.t.length && rd_data[128*k+32*i+:32] !== r.t.payload[dw]) begin
            fail($sformatf("payload dw %0d of %s", dw, r.t.kind.name()));
          end
          if (dw >= r.t.length && rd_data[128*k+32*i+:32] !== '0) begin
            fail($sformatf("dw %0d past the length of %s reads %h", dw, r.t.kind.name(),
                           rd_data[128*k+32*i+:32]));
          end
        end
      end
      data_checks++;
    end

    // a ring with a popped TLP still open pops nothing behind it, and one TLP is open at most
    any_open = 0;
    for (int c = 0; c < NumClasses; c++) begin
      foreach (popped[c][i]) if (popped[c][i].open_pop) any_open = 1;
    end
    for (int c = 0; c < NumClasses; c++) begin
      bit ring_open;
      ring_open = 0;
      foreach (popped[c][i]) if (popped[c][i].open_pop) ring_open = 1;
      if (rd_head_valid[c] && rd_head_eligible[c] && !ring_open
          && (rd_head_complete[c] || (!any_open && chance(incomplete_pct))))
        candidates.push_back(c);
    end
    if (candidates.size() != 0 && chance(pop_percent)) begin
      int c;
      tlp_c t;
      hdr_entry_t want;
      hdr_entry_t got;
      c = candidates[pick(0, candidates.size()-1)];
      got = rd_head[c];
      got.data_ptr = '0;
      got.stamp = '0;
      if (c != CLASS_NP) got.trk_idx = '0;
      if (!rd_head_complete[c]) begin
        // the incomplete head is one of the last TLPs whose data started on the port
        t = null;
        foreach (open_recent[i]) if (entry_of(open_recent[i]) === got) t = open_recent[i];
        if (t == null) fail($sformatf("class %0d incomplete entry %h not open on the port", c, got));
        if (t.outcome == OUT_ACCEPT) begin
          if (expect_class[c].size() == 0 || expect_class[c][0] != t)
            fail("incomplete head out of order");
          void'(expect_class[c].pop_front());
        end
        t.open_pop = 1;
        t.pop_cycle = cycle;
        open_pops++;
      end else begin
        if (expect_class[c].size() == 0) fail($sformatf("class %0d tlp not expected", c));
        t = expect_class[c].pop_front();
        want = entry_of(t);
        if (got !== want)
          fail($sformatf("class %0d entry %h, expected %h (%s)", c, got, want, t.kind.name()));
      end
      rd_pop[c] <= 1'b1;
      t.data_ptr = int'(rd_head[c].data_ptr);
      t.released = 0;
      popped[c].push_back(t);
      if (c == CLASS_NP) begin
        trk_return.push_back(cycle + pick(10, 200));
        trk_return_idx.push_back(t.trk_idx);
      end
      last_progress = cycle;
    end

    // read the data of the oldest popped tlp of one class, then release it; a TLP popped
    // before its end is read as far as it is written and released segment by segment
    begin
      int c;
      c = pick(0, 2);
      if (popped[c].size() != 0) begin
        tlp_c t;
        int   slots;
        int   avail;
        bit   ended;
        t = popped[c][0];
        slots = t.with_data ? (t.length + 3) / 4 : 0;
        avail = slots;
        ended = 1;
        // the store shows the open state of a popped TLP from the cycle after its pop
        if (t.open_pop && cycle == t.pop_cycle) begin
          avail = read_next[c];
          ended = 0;
        end else if (t.open_pop) begin
          if (rd_open_writing) begin
            avail = int'(rd_open_written);
            ended = 0;
          end else if (rd_open_nullified) begin
            avail = read_next[c];
          end else if (t.outcome != OUT_ACCEPT) begin
            fail($sformatf("a %s TLP that must end nullified was closed (%s, %0d of %0d beats)",
                           t.outcome.name(), t.fault, t.beats_to_send, (t.length + 7) / 8));
          end
        end
        if (t.open_pop && cycle != t.pop_cycle && !rd_open_writing && rd_open_nullified && t.outcome == OUT_ACCEPT
            && !t.flushed) begin
          fail("a good TLP was nullified");
        end
        if (read_next[c] < avail) begin
          int n;
          n = pick(1, 4);
          if (n > avail - read_next[c]) n = avail - read_next[c];
          rd_data_req   <= 1'b1;
          rd_data_class <= 2'(c);
          rd_data_ptr   <= RingSlotW'(t.data_ptr + read_next[c]);
          rd_data_count <= 3'(n);
          reads.push_back('{due: cycle + 2, t: t, offset: read_next[c], count: n});
          read_next[c] += n;
        end else if (ended && chance(70)) begin
          void'(popped[c].pop_front());
          if (t.open_pop && rd_open_nullified) open_nullified++;
          read_next[c] = 0;
          rd_release       <= 1'b1;
          rd_release_hdrs  <= 2'd1;
          rd_release_class <= 2'(c);
          rd_release_slots <= DataSlotsW'(slots - t.released);
        end else if (!ended && read_next[c] > t.released && chance(30)) begin
          rd_release       <= 1'b1;
          rd_release_hdrs  <= 2'd0;
          rd_release_class <= 2'(c);
          rd_release_slots <= DataSlotsW'(read_next[c] - t.released);
          t.released = read_next[c];
        end
      end
    end
  endtask

  function automatic fw_cfg_t random_firewall(input bit enable);
    fw_cfg_t f;
    f.enable = enable;
    f.rid_lo = 16'($urandom);
    f.rid_hi = f.rid_lo + 16'(pick(0, 4000));
    if (f.rid_hi < f.rid_lo) f.rid_hi = 16'hffff;
    for (int i = 0; i < FwWindows; i++) begin
      f.window[i].enable = chance(85);
      f.window[i].base   = {(i == 0) ? 32'h0 : $urandom, $urandom & 32'hffff_f000};
      f.window[i].limit  = f.window[i].base + 64'(pick(4096, 1 << 20)) - 1;
    end
    return f;
  endfunction

  function automatic ring_cfg_t random_partition(input bit shrink);
    ring_cfg_t r;
    if (!shrink) begin
      r.hdr_size  = {10'd48, 10'd32, 10'd48};
      r.data_size = {11'd192, 11'd64, 11'd256};
    end else begin
      r.hdr_size  = {10'(pick(2, 10)), 10'(pick(2, 40)), 10'(pick(2, 10))};
      r.data_size = {11'(pick(32, 64)), 11'(pick(8, 64)), 11'(pick(32, 64))};
    end
    return r;
  endfunction

  initial begin
    void'($urandom(SEED));
    $display("lbn_ingress_tb: %s seed %0d", NAME, SEED);
    done = 1'b0;
    cycle = 0;
    stop_prev = 0;
    posted_prev = 0;
    max_promised = 0;
    hs_ctrl = '0;
    host_link_up = 1'b1;
    hs_ctrl.up = 1'b1;
    hs_ctrl.ing_accept = 1'b1;
    cfg_max_payload = 3'd2;
    max_payload_dw = 128;
    cfg_firewall = random_firewall(FIREWALL_EN);
    cfg_ring = random_partition(0);
    trk_ing_alloc_idx = '0;
    trk_ing_free_count = '0;
    cm_ing_cpl_hdr_free = '0;
    rd_data_class = '0;
    rd_data_ptr = '0;
    rd_data_count = '0;
    rd_release_class = '0;
    rd_release_slots = '0;
    rd_release_hdrs = '0;
    host_ing_hdr = '0;
    host_ing_data = '0;
    // start released so that the first reset is an edge
    rst_n = 1'b1;
    #1;
    hard_reset();

    for (int phase = 0; phase < PHASES; phase++) begin
      int pop_percent;
      bit abrupt;
      bit stop;
      bit stop_posted;
      bit accept_off;
      bit flushed;
      bit up_flushed;
      bit held_reset;
      flushed = 0;
      up_flushed = 0;
      held_reset = 0;
      pop_percent = (phase % 3 == 1) ? 15 : 60;
      incomplete_pct = (phase % 2 == 0) ? 60 : 0;
      discontinue_pct = 6;
      abrupt = (phase % 4 == 3);
      for (int n = 0; n < PHASE_CYCLES; n++) begin
        @(negedge clk);
        cycle++;
        drive_idle();
        drive_tracker();
        stop = (phase % 4 == 2) && (n % 1500 > 800);
        stop_posted = stop && (n % 1500 > 1100);
        accept_off = (phase % 5 == 4) && (n % 700 > 550);
        hs_ctrl.stop_req_credits <= stop;
        hs_ctrl.stop_posted_credits <= stop_posted;
        if (stop) held_cycles++;
        hs_ctrl.ing_accept <= !accept_off;
        if (accept_off && n % 700 > 552 && (host_ing_hdr_ready || host_ing_data_ready)) begin
          fail("port ready while ingress accept is low");
        end
        held_step();
        tracker_step();
        event_step();
        credit_step(stop, stop_posted);
        controller_step(n < PHASE_CYCLES - 1500);
        // pops pause before a far host flush so that every class queues up
        if ((phase % 4 == 1) && !flushed && n >= PHASE_CYCLES / 2) arbiter_step(0);
        else if ((phase % 4 == 0) && !up_flushed && n >= PHASE_CYCLES / 2) arbiter_step(0);
        else arbiter_step(n < PHASE_CYCLES - 1500 ? pop_percent : 70);
        if (cycle - last_progress > StallLimit) fail("no progress");
        if (!abrupt && (phase % 2 == 0) && n == PHASE_CYCLES / 3) quiesce_reinit();
        check_init_kept();
        if ((phase % 4 == 1) && !flushed && n >= PHASE_CYCLES / 2 &&
            ((rd_head_valid == '1) || n == PHASE_CYCLES / 2 + 1000)) begin
          // far host lost, preferably with every class queued
          far_host_flush();
          flushed = 1;
          stop_prev = 0;
          posted_prev = 0;
        end
        if ((phase % 4 == 2) && n == PHASE_CYCLES / 2 + 200) begin
          link_reset_flush(pop_percent);
          stop_prev = 0;
          posted_prev = 0;
        end
        if ((phase % 4 == 0) && !up_flushed && n >= PHASE_CYCLES / 2 &&
            ((rd_head_valid == '1) || n == PHASE_CYCLES / 2 + 1000)) begin
          far_flush_link_up();
          up_flushed = 1;
          stop_prev = 0;
          posted_prev = 0;
        end
        if ((phase % 6 == 5) && !held_reset && n >= PHASE_CYCLES / 4 &&
            ((popped[0].size() + popped[1].size() + popped[2].size() > 1) ||
             n == PHASE_CYCLES / 4 + 1000)) begin
          host_reset_held();
          held_reset = 1;
          host_resets++;
          stop_prev = 0;
          posted_prev = 0;
        end
        if (abrupt && n == PHASE_CYCLES / 2) begin
          // reset in mid-traffic
          if (phase % 8 == 3) begin
            hard_reset();
            resets++;
          end else begin
            host_reset();
            host_resets++;
          end
          stop_prev = 0;
          posted_prev = 0;
        end
      end

      // drained: every credit is back and nothing is left
      for (int c = 0; c < NumClasses; c++) begin
        if (expect_class[c].size() != 0)
          fail($sformatf("class %0d tlps never reached the store", c));
        if (c != CLASS_NP && cred_hdr[c] != init_hdr[c])
          fail($sformatf("class %0d header credits", c));
        if (cred_data[c] != init_data[c])
          fail($sformatf("class %0d data credits %0d of %0d", c, cred_data[c], init_data[c]));
      end
      if (cred_hdr[CLASS_NP] != int'(ing_cm_np_promised))
        fail($sformatf(
             "NP header credits %0d differ from promise %0d", cred_hdr[CLASS_NP], ing_cm_np_promised
             ));
      if (expect_drop.size() != 0 || np_open.size() != 0 || expect_np.size() != 0) begin
        fail("drops, allocations or local completions missing");
      end
      if (seen_poisoned != expect_poisoned) fail("poisoned count");
      if (!ing_hs_empty) fail("ingress not empty when drained");

      // next phase settings, applied while idle through a host reset
      cfg_max_payload = 3'(pick(0, 2));
      max_payload_dw = 32 << cfg_max_payload;
      cfg_firewall = random_firewall(FIREWALL_EN && chance(80));
      fw_on = cfg_firewall.enable;
      cfg_ring = random_partition(phase % 3 == 1);
      host_reset();
      host_resets++;
    end

    foreach (kinds_accepted[k]) begin
      if (k < K_MRDLK && kinds_accepted[k] == 0) fail($sformatf("no %s accepted", kind_e'(k)));
    end
    if (outcomes[OUT_MALFORMED] < 50 || outcomes[OUT_UNSUPPORTED] < 20) fail("too few drops");
    if (FIREWALL_EN && outcomes[OUT_FIREWALL] < 20) fail("too few firewall drops");
    if (!FIREWALL_EN && outcomes[OUT_FIREWALL] != 0) fail("firewall drop without a firewall");
    if (faults_seen.size() < 9) fail("a malformed case was never sent");
    if (promise_limited < 100) fail("the NP promise limit was never reached");
    if (urs < 20 || data_checks < 1000) fail("too little traffic");
    if (quiesce_inits == 0 || far_flushes == 0) fail("quiesce re-initialization or far flush not run");
    if (full_flushes == 0) fail("no far flush met a P, an NP and a Cpl queued together");
    if (flushes_with_popped == 0) fail("no far flush met a popped tlp still to be released");
    if (up_flushes == 0 || up_flush_lost == 0) fail("no flush with the link up dropped a tlp");
    if (loss_tlps < 10 || loss_aborts == 0) fail("too few TLPs offered during a far host loss");
    if (held_cycles < 100 || ready_low_checks == 0)
      fail("credit hold or reset ready never checked");
    if (posted_flow == 0) fail("no P credit released while only NP credits were held");
    if (link_resets == 0 || link_resets_writing == 0)
      fail("no link reset met an open TLP still written at the port");
    if (held_link_ups == 0 || held_ready_checks == 0)
      fail("no link-up met TLPs popped before the link-down");
    if (discontinued < 20 || open_pops < 50 || open_nullified < 5)
      fail("too few discontinued TLPs or TLPs popped before their end");
    $display("%s: outcomes accept %0d malformed %0d unsupported %0d firewall %0d", NAME,
             outcomes[0], outcomes[1], outcomes[2], outcomes[3]);
    $display("%s: allocs %0d urs %0d reads %0d max promised %0d at limit %0d resets %0d/%0d", NAME,
             allocs, urs, data_checks, max_promised, promise_limited, resets, host_resets);
    $display("%s: %0d completer aborts for requests cut off by a flush with the link up", NAME,
             aborts);
    $display("%s: quiesce re-initializations %0d, far host flushes %0d, %0d with every class queued",
             NAME, quiesce_inits, far_flushes, full_flushes);
    $display("%s: %0d far host flushes with popped tlps still to be released", NAME,
             flushes_with_popped);
    $display("%s: %0d flushes with the link up dropped %0d tlps, every credit came back", NAME,
             up_flushes, up_flush_lost);
    $display("%s: %0d TLPs offered during a far host loss were dropped, %0d NPs aborted, %0d taken as the port opened",
             NAME, loss_tlps, loss_aborts, loss_late);
    $display("%s: %0d discontinued, %0d popped before their end, %0d of them nullified", NAME,
             discontinued, open_pops, open_nullified);
    $display("%s: %0d link-ups with popped tlps held, port closed for %0d cycles", NAME,
             held_link_ups, held_ready_checks);
    $display("%s: %0d link resets, %0d with an open TLP at the port, %0d with it popped", NAME,
             link_resets, link_resets_writing, link_resets_popped_open);
    done = 1'b1;
  end

endmodule
