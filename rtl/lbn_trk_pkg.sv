package lbn_trk_pkg;
  import lbn_pkg::*;

  // four scan lanes visit every entry four times per 512 cycles, in quarter-period time units
  localparam int ScanLanes = 4;
  localparam int ScanLaneW = $clog2(ScanLanes);
  localparam int ScanTsW = TsW + ScanLaneW;

  // allocation bucket, the half pass of the allocation counted modulo 16
  localparam int BucketW = 4;
  // four abort queues keep every bucket of one queue in increasing order
  localparam int AbortQueues = 4;
  localparam int AbortQueueW = $clog2(AbortQueues);
  // buckets compare in order while they lie fewer than this many apart
  localparam int BucketSpan = 8;

  typedef enum logic [3:0] {
    TRK_FREE       = 4'd0,
    TRK_QUEUED     = 4'd1,
    TRK_SENT       = 4'd2,
    TRK_PARTIAL    = 4'd3,
    TRK_EXPIRED    = 4'd4,
    TRK_QUARANTINE = 4'd5,
    TRK_LATE_OWED  = 4'd6,
    TRK_CLOSING    = 4'd7,
    TRK_ENDING     = 4'd8,
    TRK_ENDED      = 4'd9
  } trk_state_e;

  typedef enum logic [2:0] {
    OP_LOOKUP  = 3'd0,
    OP_DISCARD = 3'd1,
    OP_EXPIRE  = 3'd2,
    OP_LOST    = 3'd3,
    OP_NULL    = 3'd4
  } trk_op_e;

  // written once at allocation
  typedef struct packed {
    logic [TagW-1:0]       orig_tag;
    logic [15:0]           requester_id;
    logic [2:0]            tc;
    logic                  attr_ido;
    logic                  attr_ro;
    logic                  attr_ns;
    logic [6:0]            lower_addr;
    logic [ByteCountW-1:0] byte_count;
  } trk_static_t;

  // written once at grant
  typedef struct packed {
    logic [RingHdrW-1:0] resv_hdr;
    logic [RingSlotW:0]  resv_slots;
  } trk_grant_t;

  // written by the lookup pipeline, valid in PARTIAL and QUARANTINE
  typedef struct packed {
    logic [ByteCountW-1:0] remaining;
    logic [RingHdrW-1:0]   resv_hdr;
    logic [RingSlotW:0]    resv_slots;
  } trk_dyn_t;

  // the same word once a late completion met a timed-out entry before its abort left
  typedef struct packed {
    logic [ByteCountW-1:0]                      remaining;
    logic [ByteCountW-1:0]                      abort_bytes;
    logic [RingHdrW+RingSlotW+1-ByteCountW-1:0] unused;
  } trk_dyn_owed_t;

  // the operations one scan cycle wants, one per lane at the same offset
  typedef struct packed {
    logic                         gen;
    logic [ScanLanes-1:0]         lanes;
    logic [ScanLanes-1:0]         lost;
    logic [TrkIdxW-ScanLaneW-1:0] offset;
  } trk_scan_op_t;

  typedef struct packed {
    logic [BucketW-1:0] bucket;
    trk_scan_op_t       op;
  } trk_abort_op_t;

  // scan ram word, written at allocation
  typedef struct packed {
    logic [BucketW-1:0] bucket;
    logic [ScanTsW-1:0] stamp;
  } trk_scan_word_t;

  typedef struct packed {
    logic               gen;
    logic [TrkIdxW-1:0] idx;
  } trk_discard_t;

  // an entry whose push waited for its abort's take
  typedef struct packed {
    logic               gen;
    logic [TrkIdxW-1:0] idx;
  } trk_return_t;

  typedef struct packed {
    logic               gen;
    logic [TrkIdxW-1:0] idx;
    logic               follows;
    tlp_hdr_t           hdr;
  } trk_ca_t;

  // true when bucket a was allocated before bucket b, both within the span
  function automatic logic bucket_before(input logic [BucketW-1:0] a, input logic [BucketW-1:0] b);
    logic [BucketW-1:0] distance;
    distance = b - a;
    return (distance != '0) && (distance < BucketW'(BucketSpan));
  endfunction

  // the abort takes its fields from the request, not its byte count field
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic tlp_hdr_t ca_header(input trk_static_t entry,
                                         input logic [ByteCountW-1:0] remaining);
    tlp_dw0_t     dw0;
    tlp_cpl_dw1_t dw1;
    tlp_cpl_dw2_t dw2;
    dw0 = '0;
    dw0.fmt = FmtNoData3Dw;
    dw0.tlp_type = TypeCpl;
    dw0.tag9 = entry.orig_tag[9];
    dw0.tag8 = entry.orig_tag[8];
    dw0.tc = entry.tc;
    dw0.attr_ido = entry.attr_ido;
    dw0.attr_ro = entry.attr_ro;
    dw0.attr_ns = entry.attr_ns;
    dw1 = '0;
    dw1.status = CplStatusCa;
    // a byte count of 4096 is encoded as zero
    dw1.byte_count = remaining[11:0];
    dw2 = '0;
    dw2.requester_id = entry.requester_id;
    dw2.tag = entry.orig_tag[7:0];
    dw2.lower_addr = entry.lower_addr;
    return {32'd0, dw2, dw1, dw0};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
