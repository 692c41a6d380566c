package lbn_pkg;

  // constants shared by all units, not every build uses every one
  /* verilator lint_off UNUSEDPARAM */

  // build options
`ifdef LBN_NO_LANE_REPAIR
  localparam bit LaneRepairEnDefault = 1'b0;
`else
  localparam bit LaneRepairEnDefault = 1'b1;
`endif
`ifdef LBN_NO_FIREWALL
  localparam bit FirewallEnDefault = 1'b0;
`else
  localparam bit FirewallEnDefault = 1'b1;
`endif
`ifdef LBN_NO_IDO
  localparam bit IdoEnDefault = 1'b0;
`else
  localparam bit IdoEnDefault = 1'b1;
`endif
`ifdef LBN_NO_RO
  localparam bit RoEnDefault = 1'b0;
`else
  localparam bit RoEnDefault = 1'b1;
`endif

  // hosts and classes
  localparam int NumHosts = 4;
  localparam int HostW = 2;
  localparam int NumClasses = 3;
  localparam int ClassW = 2;

  typedef enum logic [ClassW-1:0] {
    CLASS_P   = 2'd0,
    CLASS_NP  = 2'd1,
    CLASS_CPL = 2'd2
  } tlp_class_e;

  // host port
  localparam int DwW = 32;
  localparam int HdrW = 128;
  localparam int PortDataW = 256;
  localparam int PortSlots = 2;
  localparam int MaxPayloadBytes = 512;
  localparam int MaxPayloadDw = 128;
  localparam int LenW = 10;
  localparam int PortCredHdrW = 8;
  localparam int PortCredDataW = 12;
  localparam int PortCredIncW = 6;

  // flit geometry
  localparam int SlotW = 128;
  localparam int SlotBytes = 16;
  localparam int FlitSlots = 16;
  localparam int FlitBeats = 4;
  localparam int BeatSlots = 4;
  localparam int BeatW = 512;
  localparam int BeatIdxW = 2;
  localparam int SlotIdxW = 4;
  localparam int PrefixW = 32;
  localparam int SlotPayloadW = 96;

  // lanes
  localparam int DataLanes = 16;
  localparam int NumLanes = 17;
  localparam int SpareLane = 16;
  localparam int LaneW = 32;
  localparam int LaneIdxW = 5;
  localparam int LaneErrW = 16;

  // link layer
  localparam int SeqW = 10;
  localparam int NakIdW = 2;
  localparam int ReplayFlits = 64;
  localparam int ReplayBeats = 256;

  // link credits, cumulative and compared modulo 2**width
  localparam int CredHdrW = 12;
  localparam int CredDataW = 12;
  localparam int CredChanW = 3;
  localparam int CredChanMgmt = 4;
  localparam int NumCredChans = 13;

  // stores, per host
  localparam int IngHdrDepth = 128;
  localparam int IngDataSlots = 512;
  // entries each ingress ring holds in flops for back-to-back grants
  localparam int IngPrefetch = 4;
  localparam int EgrHdrDepth = 640;
  localparam int EgrDataSlots = 1024;
  localparam int RingHdrW = 10;
  localparam int RingSlotW = 10;
  localparam int StampW = 11;
  localparam int IdoHashW = 4;
  localparam int DataSlotsW = 6;

  // egress Cpl ring floor
  // A later NP header credit leaves room for every completion of the largest read (4 KB at the
  // 64-byte completion boundary) plus one header. The registers refuse a ring that cannot also
  // hold a whole ingress store of NP credits, because a quiesce can shrink the ring under credits
  // already given.
  localparam int LargestReadBytes = 4096;
  localparam int LargestReadCpls = LargestReadBytes / 64;
  localparam int CplHdrReadSpare = LargestReadCpls + 1;
  localparam int EgrCplHdrMin = IngHdrDepth + CplHdrReadSpare;
  localparam int EgrCplSlotsMin = LargestReadBytes / SlotBytes;

  // completion tracker
  localparam int TrkEntries = 512;
  localparam int TrkIdxW = 9;
  localparam int TagW = 10;
  localparam int TagBase = 256;
  localparam int TsW = 18;
  localparam int ScanPeriodCycles = 512;
  localparam int TestTimeStep = 64;
  localparam int ByteCountW = 13;

  // registers
  localparam int ApbAddrW = 16;
  localparam int ApbDataW = 32;
  localparam int RemoteWindowBit = 15;

  // tlp header fields, dw n at bits [32n+31:32n], byte 0 of a dw at [31:24]
  typedef logic [HdrW-1:0] tlp_hdr_t;

  typedef struct packed {
    logic [2:0]      fmt;
    logic [4:0]      tlp_type;
    logic            tag9;
    logic [2:0]      tc;
    logic            tag8;
    logic            attr_ido;
    logic            ln;
    logic            th;
    logic            td;
    logic            ep;
    logic            attr_ro;
    logic            attr_ns;
    logic [1:0]      at;
    logic [LenW-1:0] length;
  } tlp_dw0_t;

  typedef struct packed {
    logic [15:0] requester_id;
    logic [7:0]  tag;
    logic [3:0]  last_be;
    logic [3:0]  first_be;
  } tlp_req_dw1_t;

  typedef struct packed {
    logic [15:0] completer_id;
    logic [2:0]  status;
    logic        bcm;
    logic [11:0] byte_count;
  } tlp_cpl_dw1_t;

  typedef struct packed {
    logic [15:0] requester_id;
    logic [7:0]  tag;
    logic        rsvd;
    logic [6:0]  lower_addr;
  } tlp_cpl_dw2_t;

  localparam logic [2:0] FmtNoData3Dw = 3'b000;
  localparam logic [2:0] FmtNoData4Dw = 3'b001;
  localparam logic [2:0] FmtData3Dw = 3'b010;
  localparam logic [2:0] FmtData4Dw = 3'b011;
  localparam logic [2:0] FmtPrefix = 3'b100;

  localparam logic [4:0] TypeMem = 5'b00000;
  localparam logic [4:0] TypeMemLk = 5'b00001;
  localparam logic [4:0] TypeIo = 5'b00010;
  localparam logic [4:0] TypeCfg0 = 5'b00100;
  localparam logic [4:0] TypeCfg1 = 5'b00101;
  localparam logic [4:0] TypeCpl = 5'b01010;
  localparam logic [4:0] TypeCplLk = 5'b01011;
  localparam logic [4:0] TypeFetchAdd = 5'b01100;
  localparam logic [4:0] TypeSwap = 5'b01101;
  localparam logic [4:0] TypeCas = 5'b01110;
  localparam logic [1:0] TypeMsgHi = 2'b10;

  localparam logic [2:0] CplStatusSc = 3'b000;
  localparam logic [2:0] CplStatusUr = 3'b001;
  localparam logic [2:0] CplStatusCa = 3'b100;

  // tunnel prefix, first 32 bits of a slot
  typedef enum logic [1:0] {
    PFX_NULL = 2'd0,
    PFX_TLP  = 2'd1,
    PFX_CTRL = 2'd2,
    PFX_MGMT = 2'd3
  } pfx_kind_e;

  // data slots of one segment, 0 to a whole maximum-size TLP
  localparam int SegSlotsW = 6;

  typedef struct packed {
    logic [5:0]           rsvd;
    logic [SegSlotsW-1:0] seg_slots;
    logic                 nullify;
    logic                 seg_end;
    logic                 cont;
    logic [LenW-1:0]      length_dw;
    logic                 hdr_4dw;
    logic [ClassW-1:0]    tlp_class;
    logic [HostW-1:0]     host;
    pfx_kind_e            kind;
  } prefix_t;

  // flit header, slot 0
  typedef enum logic [1:0] {
    FLIT_NOP  = 2'd0,
    FLIT_DATA = 2'd1,
    FLIT_IDLE = 2'd2,
    FLIT_RSVD = 2'd3
  } flit_kind_e;

  typedef struct packed {
    logic                 rsvd;
    logic [CredDataW-1:0] data_limit;
    logic [CredHdrW-1:0]  hdr_limit;
    logic                 epoch;
    logic [ClassW-1:0]    tlp_class;
    logic [CredChanW-1:0] chan;
    logic                 valid;
  } credit_upd_t;

  typedef struct packed {
    logic [31:0]       crc;
    credit_upd_t       credit1;
    credit_upd_t       credit0;
    logic [5:0]        rsvd;
    logic              retrain_req;
    logic [NakIdW-1:0] nak_id;
    logic              nak;
    logic [SeqW-1:0]   ack_seq;
    logic [SeqW-1:0]   seq;
    flit_kind_e        kind;
  } flit_hdr_t;

  // ctrl slot payload
  typedef enum logic [3:0] {
    CTRL_NONE      = 4'd0,
    CTRL_HOST_UP   = 4'd1,
    CTRL_HOST_DOWN = 4'd2,
    CTRL_DOWN_ACK  = 4'd3,
    CTRL_QUIESCE   = 4'd4,
    CTRL_DRAINED   = 4'd5,
    CTRL_STOPPED   = 4'd6,
    CTRL_RESUME    = 4'd7,
    CTRL_ANSWERED  = 4'd8
  } ctrl_type_e;

  typedef struct packed {
    logic [89:0] rsvd;
    logic        epoch;
    logic        flag;
    ctrl_type_e  msg_type;
  } ctrl_payload_t;

  typedef struct packed {
    logic [HostW-1:0] host;
    ctrl_payload_t    payload;
  } ctrl_msg_t;

  // mgmt slot payload
  localparam int MgmtTagW = 4;

  typedef struct packed {
    logic [31:0]         rsvd_hi;
    logic [ApbDataW-1:0] data;
    logic [ApbAddrW-1:0] addr;
    logic [3:0]          rsvd_mid;
    logic [3:0]          strb;
    logic [MgmtTagW-1:0] tag;
    logic [2:0]          rsvd_lo;
    logic                write_or_err;
  } mgmt_payload_t;

  typedef struct packed {
    logic          is_resp;
    mgmt_payload_t payload;
  } mgmt_msg_t;

  // header store entry
  typedef struct packed {
    tlp_hdr_t              hdr;
    logic [ClassW-1:0]     tlp_class;
    logic                  hdr_4dw;
    logic [LenW-1:0]       length_dw;
    logic [DataSlotsW-1:0] data_slots;
    logic [RingSlotW-1:0]  data_ptr;
    logic [StampW-1:0]     stamp;
    logic                  ro;
    logic                  ido;
    logic [IdoHashW-1:0]   ido_hash;
    logic [TrkIdxW-1:0]    trk_idx;
    logic                  trk_live;
    logic                  local_cpl;
  } hdr_entry_t;

  // ring partition, sizes per class, bases follow in class order
  typedef struct packed {
    logic [NumClasses-1:0][RingHdrW-1:0] hdr_size;
    logic [NumClasses-1:0][RingSlotW:0]  data_size;
  } ring_cfg_t;

  // tracker allocation at ingress
  typedef struct packed {
    logic [TagW-1:0]       orig_tag;
    logic [15:0]           requester_id;
    logic [2:0]            tc;
    logic                  attr_ido;
    logic                  attr_ro;
    logic                  attr_ns;
    logic [ByteCountW-1:0] byte_count;
    logic [6:0]            lower_addr;
    logic                  with_data;
  } trk_alloc_t;

  // firewall window
  localparam int FwWindows = 2;

  typedef struct packed {
    logic        enable;
    logic [63:0] base;
    logic [63:0] limit;
  } fw_window_t;

  typedef struct packed {
    logic                       enable;
    logic [15:0]                rid_lo;
    logic [15:0]                rid_hi;
    fw_window_t [FwWindows-1:0] window;
  } fw_cfg_t;

  // active configuration, applied at a flit boundary
  typedef struct packed {
    logic [NumHosts-1:0][11:0]    drr_quantum;
    logic [15:0]                  starve_bound;
    logic [NumHosts-1:0][TsW-1:0] cpl_timeout;
    fw_cfg_t [NumHosts-1:0]       firewall;
    logic [2:0]                   max_payload;
    logic [15:0]                  ack_coalesce_count;
    logic [15:0]                  ack_timer;
    logic [15:0]                  replay_timer;
    logic [15:0]                  credit_refresh;
    logic [7:0]                   crc_retrain_limit;
    logic [15:0]                  drain_time;
    logic [9:0]                   expired_limit;
    logic                         trk_test_time;
  } lbn_cfg_t;

  // link and lane status
  typedef struct packed {
    logic                              link_up;
    logic                              training;
    logic                              width_x8;
    logic                              x8_upper;
    logic                              spare_used;
    logic [LaneIdxW-1:0]               spare_for;
    logic [NumLanes-1:0]               lane_good;
    logic [15:0]                       retrain_count;
    logic [NumLanes-1:0][LaneErrW-1:0] lane_err;
  } phy_status_t;

  // per-host control from the host state manager
  typedef struct packed {
    logic                  up;
    logic                  up_armed;
    logic                  ing_accept;
    logic                  ing_flush;
    logic                  egr_flush;
    logic                  stop_req_credits;
    logic                  stop_posted_credits;
    logic [NumClasses-1:0] arb_hold;
    logic                  reinit;
    logic                  epoch_load;
    logic                  epoch;
    logic                  credit_mute;
    logic                  far_lost;
    logic                  local_down;
    logic                  drain_late;
  } host_ctrl_t;

  // per-host status to the host state manager
  typedef struct packed {
    logic open_tlp;
    logic ing_empty;
    logic egr_empty;
    logic trk_sent_empty;
    logic granted;
    logic trk_expired_over;
    logic trk_quarantine;
  } host_stat_t;

  // event pulses for counters and logs
  typedef struct packed {
    logic malformed;
    logic poisoned;
    logic firewall;
    logic unsupported;
  } ing_event_t;

  typedef struct packed {
    logic late_cpl;
    logic stray_cpl;
    logic timeout;
  } trk_event_t;

  typedef struct packed {
    logic crc_error;
    logic seq_error;
    logic nak_sent;
    logic replay;
    logic duplicate;
  } link_event_t;

  // link rx to link tx
  typedef struct packed {
    logic              ack_valid;
    logic [SeqW-1:0]   ack_seq;
    logic              nak_valid;
    logic [NakIdW-1:0] nak_id;
    logic [SeqW-1:0]   local_ack_seq;
    logic              local_nak;
    logic [NakIdW-1:0] local_nak_id;
    logic              ack_due;
    logic              nak_due;
  } lrx_ltx_t;

  function automatic logic [DataSlotsW-1:0] data_slots_of(input logic [LenW-1:0] length_dw);
    return DataSlotsW'((length_dw + LenW'(3)) >> 2);
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
