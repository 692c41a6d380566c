module lbn_regs
  import lbn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                psel,
    input  logic                penable,
    input  logic                pwrite,
    input  logic [ApbAddrW-1:0] paddr,
    input  logic [ApbDataW-1:0] pwdata,
    input  logic [         3:0] pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // protection attributes are accepted and ignored
    input  logic [         2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [ApbDataW-1:0] prdata,
    output logic                pready,
    output logic                pslverr,
    output logic                irq,
    output logic [NumHosts-1:0] host_err_irq,

    output lbn_cfg_t                 cfg,
    output ring_cfg_t [NumHosts-1:0] cfg_ing_ring,
    output ring_cfg_t [NumHosts-1:0] cfg_egr_ring,
    input  logic                     flit_boundary,

    /* verilator lint_off UNUSEDSIGNAL */
    // the pulse fields of hs_ctrl are not reported
    input  host_ctrl_t  [NumHosts-1:0]      hs_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        [NumHosts-1:0]      rg_hs_quiesce_req,
    input  logic        [NumHosts-1:0][1:0] hs_rg_state,
    output logic                            rg_tc_retrain_req,
    input  phy_status_t                     tc_rg_status,
    input  logic        [        15:0]      tc_rg_far_retrain_count,

    input ing_event_t  [NumHosts-1:0] ing_rg_event,
    input tlp_hdr_t    [NumHosts-1:0] ing_rg_log_hdr,
    input logic        [NumHosts-1:0] ing_rg_late_beat,
    input trk_event_t  [NumHosts-1:0] trk_rg_event,
    input tlp_hdr_t                   trk_rg_log_hdr,
    input link_event_t                lrx_rg_event,
    input logic                       ltx_rg_replay,
    input logic                       dfr_rg_proto_err,

    output logic                rg_mg_req_valid,
    input  logic                mg_rg_req_ready,
    output logic                rg_mg_req_write,
    output logic [ApbAddrW-1:0] rg_mg_req_addr,
    output logic [ApbDataW-1:0] rg_mg_req_wdata,
    output logic [         3:0] rg_mg_req_strb,
    input  logic                mg_rg_rsp_valid,
    input  logic [ApbDataW-1:0] mg_rg_rsp_rdata,
    input  logic                mg_rg_rsp_err,

    input  logic                mg_rg_tgt_valid,
    output logic                rg_mg_tgt_ready,
    input  logic                mg_rg_tgt_write,
    input  logic [ApbAddrW-1:0] mg_rg_tgt_addr,
    input  logic [ApbDataW-1:0] mg_rg_tgt_wdata,
    input  logic [         3:0] mg_rg_tgt_strb,
    output logic                rg_mg_tgt_rsp_valid,
    output logic [ApbDataW-1:0] rg_mg_tgt_rsp_rdata,
    output logic                rg_mg_tgt_rsp_err
);

  localparam logic [31:0] IdValue = 32'h4c42_4e44;
  localparam logic [31:0] VersionValue = 32'h0001_0000;

  // global registers
  localparam logic [7:0] OffId = 8'h00;
  localparam logic [7:0] OffVersion = 8'h04;
  localparam logic [7:0] OffLinkStatus = 8'h08;
  localparam logic [7:0] OffLaneGood = 8'h0c;
  localparam logic [7:0] OffRetrainCount = 8'h10;
  localparam logic [7:0] OffLinkCtrl = 8'h14;
  localparam logic [7:0] OffCommit = 8'h18;
  localparam logic [7:0] OffCommitStatus = 8'h1c;
  localparam logic [7:0] OffIrqStatus = 8'h20;
  localparam logic [7:0] OffIrqEnable = 8'h24;
  localparam logic [7:0] OffFarRetrainCount = 8'h28;
  localparam logic [7:0] OffLaneErr = 8'h40;
  localparam logic [7:0] OffLinkCount = 8'ha0;
  localparam logic [7:0] OffTrkLogInfo = 8'hc0;
  localparam logic [7:0] OffTrkLogHdr = 8'hc4;

  // per-host registers, block at 0x400 + 0x100 * host
  localparam logic [7:0] OffHostState = 8'h00;
  localparam logic [7:0] OffHostCtrl = 8'h04;
  localparam logic [7:0] OffLateBeatCount = 8'h08;
  localparam logic [1:0] HostStateUp = 2'd1;
  localparam logic [7:0] OffHostCount = 8'h10;
  localparam logic [7:0] OffIngLogInfo = 8'h2c;
  localparam logic [7:0] OffIngLogHdr = 8'h30;

  localparam int LinkCounters = 7;
  localparam int HostCounters = 7;
  localparam int LinkCountW = 32;
  localparam int HostCountW = 16;
  localparam int IrqBits = 6;

  // shadow configuration words, global block at 0x100
  localparam int GlobalWords = 10;
  localparam int GwStarve = 0;
  localparam int GwMaxPayload = 1;
  localparam int GwAckCoalesce = 2;
  localparam int GwAckTimer = 3;
  localparam int GwReplayTimer = 4;
  localparam int GwCreditRefresh = 5;
  localparam int GwCrcRetrain = 6;
  localparam int GwDrainTime = 7;
  localparam int GwExpiredLimit = 8;
  localparam int GwTestCtrl = 9;

  localparam logic [31:0] GlobalReset[GlobalWords] = '{
      32'd1024,
      32'd2,
      32'd8,
      32'd32,
      32'd512,
      32'd256,
      32'd16,
      32'd4096,
      32'd256,
      32'd0
  };
  localparam logic [31:0] GlobalMask[GlobalWords] = '{
      32'hffff,
      32'h7,
      32'hffff,
      32'hffff,
      32'hffff,
      32'hffff,
      32'hff,
      32'hffff,
      32'h3ff,
      32'h1
  };

  // shadow configuration words in each host block
  localparam int HostWords = 18;
  localparam int HwQuantum = 0;
  localparam int HwTimeout = 1;
  localparam int HwFwCtrl = 2;
  localparam int HwFwRid = 3;
  localparam int HwFwWindow = 4;
  localparam int HwIngRing = 12;
  localparam int HwEgrRing = 15;

  localparam logic [7:0] HostWordOffset[HostWords] = '{
      8'h40,
      8'h44,
      8'h50,
      8'h54,
      8'h60,
      8'h64,
      8'h68,
      8'h6c,
      8'h70,
      8'h74,
      8'h78,
      8'h7c,
      8'h80,
      8'h84,
      8'h88,
      8'h8c,
      8'h90,
      8'h94
  };
  localparam logic [31:0] HostReset[HostWords] = '{
      32'd64,
      32'd10417,
      32'h0,
      32'hffff_0000,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      {16'd256, 16'd48},
      {16'd64, 16'd32},
      {16'd192, 16'd48},
      {16'd256, 16'd64},
      {16'd64, 16'd32},
      {16'd704, 16'd544}
  };
  localparam logic [31:0] RingMask = 32'h07ff_03ff;
  localparam logic [31:0] HostMask[HostWords] = '{
      32'hfff,
      32'h3_ffff,
      32'h7,
      32'hffff_ffff,
      32'hffff_ffff,
      32'hffff_ffff,
      32'hffff_ffff,
      32'hffff_ffff,
      32'hffff_ffff,
      32'hffff_ffff,
      32'hffff_ffff,
      32'hffff_ffff,
      RingMask,
      RingMask,
      RingMask,
      RingMask,
      RingMask,
      RingMask
  };

  typedef logic [GlobalWords-1:0][31:0] global_words_t;
  typedef logic [HostWords-1:0][31:0] host_words_t;

  function automatic global_words_t global_reset_words();
    global_words_t words;
    for (int i = 0; i < GlobalWords; i++) begin
      words[i] = GlobalReset[i];
    end
    return words;
  endfunction

  function automatic host_words_t host_reset_words();
    host_words_t words;
    for (int i = 0; i < HostWords; i++) begin
      words[i] = HostReset[i];
    end
    return words;
  endfunction

  function automatic lbn_cfg_t cfg_of(input global_words_t gw,
                                      input host_words_t [NumHosts-1:0] hw);
    lbn_cfg_t c;
    c.starve_bound       = gw[GwStarve][15:0];
    c.max_payload        = gw[GwMaxPayload][2:0];
    c.ack_coalesce_count = gw[GwAckCoalesce][15:0];
    c.ack_timer          = gw[GwAckTimer][15:0];
    c.replay_timer       = gw[GwReplayTimer][15:0];
    c.credit_refresh     = gw[GwCreditRefresh][15:0];
    c.crc_retrain_limit  = gw[GwCrcRetrain][7:0];
    c.drain_time         = gw[GwDrainTime][15:0];
    c.expired_limit      = gw[GwExpiredLimit][9:0];
    c.trk_test_time      = gw[GwTestCtrl][0];
    for (int h = 0; h < NumHosts; h++) begin
      c.drr_quantum[h]     = hw[h][HwQuantum][11:0];
      c.cpl_timeout[h]     = hw[h][HwTimeout][TsW-1:0];
      c.firewall[h].enable = hw[h][HwFwCtrl][0];
      c.firewall[h].rid_lo = hw[h][HwFwRid][15:0];
      c.firewall[h].rid_hi = hw[h][HwFwRid][31:16];
      for (int w = 0; w < FwWindows; w++) begin
        c.firewall[h].window[w].enable = hw[h][HwFwCtrl][1+w];
        c.firewall[h].window[w].base   = {hw[h][HwFwWindow+4*w+1], hw[h][HwFwWindow+4*w]};
        c.firewall[h].window[w].limit  = {hw[h][HwFwWindow+4*w+3], hw[h][HwFwWindow+4*w+2]};
      end
    end
    return c;
  endfunction

  function automatic ring_cfg_t ring_of(input host_words_t hw, input int first);
    ring_cfg_t r;
    for (int c = 0; c < NumClasses; c++) begin
      r.hdr_size[c]  = hw[first+c][RingHdrW-1:0];
      r.data_size[c] = hw[first+c][16+RingSlotW:16];
    end
    return r;
  endfunction

  // apb and far-die requests share one access port
  typedef enum logic [1:0] {
    RM_IDLE,
    RM_REQ,
    RM_WAIT
  } remote_state_e;

  remote_state_e                remote_state_q;
  logic                         pready_q;
  logic          [ApbDataW-1:0] prdata_q;
  logic                         pslverr_q;
  logic                         apb_access;
  logic                         apb_local;
  logic                         tgt_busy_q;
  logic                         tgt_first_q;
  logic                         grant_apb;
  logic                         grant_tgt;

  logic                         acc_valid;
  logic                         acc_write;
  logic          [ApbAddrW-1:0] acc_addr;
  logic          [ApbDataW-1:0] acc_wdata;
  logic          [         3:0] acc_strb;
  logic          [ApbDataW-1:0] acc_rdata;
  logic                         acc_err;
  logic          [ApbDataW-1:0] byte_mask;
  logic                         wr;
  logic          [ApbAddrW-1:0] apb_addr_q;

  // The address is taken from a register loaded in the setup phase, where APB already holds it
  // stable, so the decode and the write strobes start from a flop. The register is not reset,
  // because an access phase can already be present in the first cycle after reset.
  always_ff @(posedge clk) begin
    if (psel) begin
      apb_addr_q <= paddr;
    end
  end

  assign apb_access = psel && penable && !pready_q;
  assign apb_local  = apb_access && !apb_addr_q[RemoteWindowBit] && (remote_state_q == RM_IDLE);
  assign grant_tgt  = mg_rg_tgt_valid && !tgt_busy_q && (tgt_first_q || !apb_local);
  assign grant_apb  = apb_local && !grant_tgt;

  assign acc_valid  = grant_apb || grant_tgt;
  assign acc_write  = grant_tgt ? mg_rg_tgt_write : pwrite;
  assign acc_addr   = grant_tgt ? mg_rg_tgt_addr : apb_addr_q;
  assign acc_wdata  = grant_tgt ? mg_rg_tgt_wdata : pwdata;
  assign acc_strb   = grant_tgt ? mg_rg_tgt_strb : pstrb;
  assign wr         = acc_valid && acc_write;

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      byte_mask[8*b+:8] = {8{acc_strb[b]}};
    end
  end

  assign rg_mg_tgt_ready = grant_tgt;

  // alternate priority when both sides ask in one cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tgt_first_q <= 1'b0;
      tgt_busy_q  <= 1'b0;
    end else begin
      if (grant_apb) begin
        tgt_first_q <= 1'b1;
      end else if (grant_tgt) begin
        tgt_first_q <= 1'b0;
      end
      tgt_busy_q <= grant_tgt;
    end
  end

  // address decode
  logic       dec_global;
  logic       dec_global_cfg;
  logic       dec_host;
  logic [1:0] dec_host_idx;
  logic [7:0] dec_off;

  assign dec_off        = acc_addr[7:0];
  assign dec_global     = (acc_addr[15:8] == 8'h00);
  assign dec_global_cfg = (acc_addr[15:8] == 8'h01);
  assign dec_host       = (acc_addr[15:10] == 6'b000001);
  assign dec_host_idx   = acc_addr[9:8];

  // storage
  global_words_t                                                      global_words_q;
  host_words_t   [    NumHosts-1:0]                                   host_words_q;
  logic                                                               commit_pending_q;
  logic          [     IrqBits-1:0]                                   irq_status;
  logic          [     IrqBits-1:0]                                   irq_enable;
  logic          [LinkCounters-1:0][  LinkCountW-1:0]                 link_count;
  logic          [    NumHosts-1:0][HostCounters-1:0][HostCountW-1:0] host_count;
  logic          [    NumHosts-1:0][  HostCountW-1:0]                 late_count;
  logic          [    NumHosts-1:0]                                   ing_log_valid;
  ing_event_t    [    NumHosts-1:0]                                   ing_log_event;
  tlp_hdr_t      [    NumHosts-1:0]                                   ing_log_hdr;
  logic                                                               trk_log_valid;
  logic          [       HostW-1:0]                                   trk_log_host;
  logic                                                               trk_log_late;
  logic                                                               trk_log_stray;
  tlp_hdr_t                                                           trk_log_hdr;

  // register read and access check
  logic                                                               hit;
  logic                                                               read_only;
  logic          [             4:0]                                   host_word_idx;
  logic                                                               host_word_hit;
  logic          [             1:0]                                   trk_log_word;

  assign trk_log_word = dec_off[3:2] - 2'd1;

  always_comb begin
    host_word_hit = 1'b0;
    host_word_idx = '0;
    for (int i = 0; i < HostWords; i++) begin
      if (dec_off == HostWordOffset[i]) begin
        host_word_hit = 1'b1;
        host_word_idx = 5'(i);
      end
    end
  end

  always_comb begin
    acc_rdata = '0;
    hit       = 1'b0;
    read_only = 1'b0;
    if (acc_addr[1:0] != 2'b00) begin
      hit = 1'b0;
    end else if (dec_global) begin
      hit       = 1'b1;
      read_only = 1'b1;
      unique case (dec_off)
        OffId:                  acc_rdata = IdValue;
        OffVersion:             acc_rdata = VersionValue;
        OffLinkStatus: begin
          acc_rdata[0]    = tc_rg_status.link_up;
          acc_rdata[1]    = tc_rg_status.training;
          acc_rdata[2]    = tc_rg_status.width_x8;
          acc_rdata[3]    = tc_rg_status.x8_upper;
          acc_rdata[4]    = tc_rg_status.spare_used;
          acc_rdata[12:8] = tc_rg_status.spare_for;
        end
        OffLaneGood:            acc_rdata[NumLanes-1:0] = tc_rg_status.lane_good;
        OffRetrainCount:        acc_rdata[15:0] = tc_rg_status.retrain_count;
        OffLinkCtrl, OffCommit: read_only = 1'b0;
        OffCommitStatus:        acc_rdata[0] = commit_pending_q;
        OffIrqStatus: begin
          acc_rdata[IrqBits-1:0] = irq_status;
          read_only              = 1'b0;
        end
        OffIrqEnable: begin
          acc_rdata[IrqBits-1:0] = irq_enable;
          read_only              = 1'b0;
        end
        OffFarRetrainCount:     acc_rdata[15:0] = tc_rg_far_retrain_count;
        OffTrkLogInfo: begin
          acc_rdata[31]  = trk_log_valid;
          acc_rdata[5]   = trk_log_stray;
          acc_rdata[4]   = trk_log_late;
          acc_rdata[1:0] = trk_log_host;
        end
        default: begin
          if ((dec_off >= OffLaneErr) && (dec_off < OffLaneErr + 8'(4 * NumLanes))) begin
            acc_rdata[LaneErrW-1:0] = tc_rg_status.lane_err[5'(dec_off[7:2]-OffLaneErr[7:2])];
          end else if ((dec_off >= OffLinkCount) &&
                       (dec_off < OffLinkCount + 8'(4 * LinkCounters))) begin
            acc_rdata = link_count[3'(dec_off[7:2]-OffLinkCount[7:2])];
            read_only = 1'b0;
          end else if ((dec_off >= OffTrkLogHdr) && (dec_off < OffTrkLogHdr + 8'd16)) begin
            acc_rdata = trk_log_hdr[32*trk_log_word+:32];
          end else begin
            hit = 1'b0;
          end
        end
      endcase
    end else if (dec_global_cfg) begin
      if (acc_addr[7:2] < 6'(GlobalWords)) begin
        hit       = 1'b1;
        acc_rdata = global_words_q[4'(acc_addr[5:2])];
      end
    end else if (dec_host) begin
      hit       = 1'b1;
      read_only = 1'b1;
      if (host_word_hit) begin
        acc_rdata = host_words_q[dec_host_idx][host_word_idx];
        read_only = 1'b0;
      end else if (dec_off == OffHostState) begin
        acc_rdata[1:0]  = hs_rg_state[dec_host_idx];
        acc_rdata[4]    = hs_ctrl[dec_host_idx].up;
        acc_rdata[5]    = hs_ctrl[dec_host_idx].ing_accept;
        acc_rdata[6]    = hs_ctrl[dec_host_idx].ing_flush;
        acc_rdata[7]    = hs_ctrl[dec_host_idx].egr_flush;
        acc_rdata[8]    = hs_ctrl[dec_host_idx].stop_req_credits;
        acc_rdata[11:9] = hs_ctrl[dec_host_idx].arb_hold;
        acc_rdata[12]   = hs_ctrl[dec_host_idx].stop_posted_credits;
      end else if (dec_off == OffHostCtrl) begin
        read_only = 1'b0;
      end else if (dec_off == OffLateBeatCount) begin
        acc_rdata[HostCountW-1:0] = late_count[dec_host_idx];
        read_only = 1'b0;
      end else if ((dec_off >= OffHostCount) &&
                   (dec_off < OffHostCount + 8'(4 * HostCounters))) begin
        acc_rdata[HostCountW-1:0] = host_count[dec_host_idx][3'(dec_off[7:2]-OffHostCount[7:2])];
        read_only = 1'b0;
      end else if (dec_off == OffIngLogInfo) begin
        acc_rdata[31] = ing_log_valid[dec_host_idx];
        acc_rdata[0]  = ing_log_event[dec_host_idx].malformed;
        acc_rdata[1]  = ing_log_event[dec_host_idx].poisoned;
        acc_rdata[2]  = ing_log_event[dec_host_idx].firewall;
        acc_rdata[3]  = ing_log_event[dec_host_idx].unsupported;
      end else if ((dec_off >= OffIngLogHdr) && (dec_off < OffIngLogHdr + 8'd16)) begin
        acc_rdata = ing_log_hdr[dec_host_idx][32*dec_off[3:2]+:32];
      end else begin
        hit = 1'b0;
      end
    end
  end

  // a quiesce starts only from UP, and a request in any other state is refused
  logic quiesce_refused;

  assign quiesce_refused = acc_write && dec_host && (dec_off == OffHostCtrl) && acc_wdata[0] &&
      acc_strb[0] && (hs_rg_state[dec_host_idx] != HostStateUp);
  // a ring partition keeps at least one header entry and a nonzero multiple of four data slots
  logic                ring_word;
  logic                egr_cpl_word;
  logic [RingHdrW-1:0] ring_hdr_merged;
  logic [ RingSlotW:0] ring_data_merged;
  logic                egr_cpl_small;
  logic                ring_refused;

  assign ring_word = dec_host && host_word_hit && (host_word_idx >= 5'(HwIngRing)) &&
      (host_word_idx < 5'(HwEgrRing + NumClasses));
  assign ring_hdr_merged =
      (host_words_q[dec_host_idx][host_word_idx][RingHdrW-1:0] & ~byte_mask[RingHdrW-1:0]) |
      (acc_wdata[RingHdrW-1:0] & byte_mask[RingHdrW-1:0]);
  assign ring_data_merged =
      (host_words_q[dec_host_idx][host_word_idx][16+RingSlotW:16] & ~byte_mask[16+RingSlotW:16]) |
      (acc_wdata[16+RingSlotW:16] & byte_mask[16+RingSlotW:16]);
  // the egress Cpl ring also keeps the floor of the NP credit rule
  assign egr_cpl_word = ring_word && (host_word_idx == 5'(HwEgrRing + int'(CLASS_CPL)));
  assign egr_cpl_small = egr_cpl_word && ((ring_hdr_merged < RingHdrW'(EgrCplHdrMin)) ||
      (ring_data_merged < (RingSlotW + 1)'(EgrCplSlotsMin)));
  assign ring_refused = acc_write && ring_word && ((ring_hdr_merged == '0) ||
      (ring_data_merged[RingSlotW:2] == '0) || (ring_data_merged[1:0] != '0) || egr_cpl_small);

  assign acc_err = !hit || (acc_write && read_only) || quiesce_refused || ring_refused;

  // write strobes per register group
  logic                                      wr_ok;
  logic                                      wr_link_ctrl;
  logic                                      wr_commit;
  logic                                      wr_irq_status;
  logic                                      wr_irq_enable;
  logic [LinkCounters-1:0]                   wr_link_count;
  logic [ GlobalWords-1:0]                   wr_global;
  logic [    NumHosts-1:0]                   wr_host_ctrl;
  logic [    NumHosts-1:0][   HostWords-1:0] wr_host_word;
  logic [    NumHosts-1:0][HostCounters-1:0] wr_host_count;
  logic [    NumHosts-1:0]                   wr_late_count;

  assign wr_ok         = wr && !acc_err;
  assign wr_link_ctrl  = wr_ok && dec_global && (dec_off == OffLinkCtrl);
  assign wr_commit     = wr_ok && dec_global && (dec_off == OffCommit);
  assign wr_irq_status = wr_ok && dec_global && (dec_off == OffIrqStatus);
  assign wr_irq_enable = wr_ok && dec_global && (dec_off == OffIrqEnable);

  always_comb begin
    for (int i = 0; i < LinkCounters; i++) begin
      wr_link_count[i] = wr_ok && dec_global && (dec_off == OffLinkCount + 8'(4 * i));
    end
    for (int i = 0; i < GlobalWords; i++) begin
      wr_global[i] = wr_ok && dec_global_cfg && (acc_addr[7:2] == 6'(i));
    end
    for (int h = 0; h < NumHosts; h++) begin
      wr_host_ctrl[h] = wr_ok && dec_host && (dec_host_idx == 2'(h)) && (dec_off == OffHostCtrl);
      wr_late_count[h] = wr_ok && dec_host && (dec_host_idx == 2'(h)) &&
                         (dec_off == OffLateBeatCount);
      for (int i = 0; i < HostWords; i++) begin
        wr_host_word[h][i] = wr_ok && dec_host && (dec_host_idx == 2'(h)) &&
                             host_word_hit && (host_word_idx == 5'(i));
      end
      for (int i = 0; i < HostCounters; i++) begin
        wr_host_count[h][i] = wr_ok && dec_host && (dec_host_idx == 2'(h)) &&
                              (dec_off == OffHostCount + 8'(4 * i));
      end
    end
  end

  // shadow words
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      global_words_q <= global_reset_words();
    end else begin
      for (int i = 0; i < GlobalWords; i++) begin
        if (wr_global[i]) begin
          global_words_q[i] <= ((global_words_q[i] & ~byte_mask) | (acc_wdata & byte_mask)) &
                               GlobalMask[i];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int h = 0; h < NumHosts; h++) begin
        host_words_q[h] <= host_reset_words();
      end
    end else begin
      for (int h = 0; h < NumHosts; h++) begin
        for (int i = 0; i < HostWords; i++) begin
          if (wr_host_word[h][i]) begin
            host_words_q[h][i] <= ((host_words_q[h][i] & ~byte_mask) | (acc_wdata & byte_mask)) &
                                  HostMask[i];
          end
        end
      end
    end
  end

  // shadow commit at a flit boundary
  lbn_cfg_t                   cfg_q;
  ring_cfg_t   [NumHosts-1:0] ing_ring_commit_q;
  ring_cfg_t   [NumHosts-1:0] egr_ring_commit_q;
  ring_cfg_t   [NumHosts-1:0] ing_ring_q;
  ring_cfg_t   [NumHosts-1:0] egr_ring_q;
  logic                       commit_now;
  host_words_t [NumHosts-1:0] host_words_reset;

  assign commit_now = commit_pending_q && flit_boundary;

  always_comb begin
    for (int h = 0; h < NumHosts; h++) begin
      host_words_reset[h] = host_reset_words();
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_pending_q <= 1'b0;
    end else if (wr_commit && acc_wdata[0] && acc_strb[0]) begin
      commit_pending_q <= 1'b1;
    end else if (flit_boundary) begin
      commit_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= cfg_of(global_reset_words(), host_words_reset);
    end else if (commit_now) begin
      cfg_q <= cfg_of(global_words_q, host_words_q);
    end
  end

  // partitions change at the host's reinit pulse, and the new value is driven
  // in that cycle because the stores and the credit manager sample it there
  for (genvar h = 0; h < NumHosts; h++) begin : g_ring
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ing_ring_commit_q[h] <= ring_of(host_reset_words(), HwIngRing);
        egr_ring_commit_q[h] <= ring_of(host_reset_words(), HwEgrRing);
      end else if (commit_now) begin
        ing_ring_commit_q[h] <= ring_of(host_words_q[h], HwIngRing);
        egr_ring_commit_q[h] <= ring_of(host_words_q[h], HwEgrRing);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ing_ring_q[h] <= ring_of(host_reset_words(), HwIngRing);
        egr_ring_q[h] <= ring_of(host_reset_words(), HwEgrRing);
      end else if (hs_ctrl[h].reinit) begin
        ing_ring_q[h] <= ing_ring_commit_q[h];
        egr_ring_q[h] <= egr_ring_commit_q[h];
      end
    end

    assign cfg_ing_ring[h] = hs_ctrl[h].reinit ? ing_ring_commit_q[h] : ing_ring_q[h];
    assign cfg_egr_ring[h] = hs_ctrl[h].reinit ? egr_ring_commit_q[h] : egr_ring_q[h];
  end

  assign cfg = cfg_q;

  // control pulses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_tc_retrain_req <= 1'b0;
      rg_hs_quiesce_req <= '0;
    end else begin
      rg_tc_retrain_req <= wr_link_ctrl && acc_wdata[0] && acc_strb[0];
      for (int h = 0; h < NumHosts; h++) begin
        rg_hs_quiesce_req[h] <= wr_host_ctrl[h] && acc_wdata[0] && acc_strb[0];
      end
    end
  end

  // counters, logs and interrupts
  lbn_regs_events #(
      .LINK_COUNTERS(LinkCounters),
      .HOST_COUNTERS(HostCounters),
      .LINK_COUNT_W (LinkCountW),
      .HOST_COUNT_W (HostCountW),
      .IRQ_BITS     (IrqBits)
  ) u_events (
      .clk             (clk),
      .rst_n           (rst_n),
      .link_up         (tc_rg_status.link_up),
      .ing_rg_event    (ing_rg_event),
      .ing_rg_log_hdr  (ing_rg_log_hdr),
      .ing_rg_late_beat(ing_rg_late_beat),
      .trk_rg_event    (trk_rg_event),
      .trk_rg_log_hdr  (trk_rg_log_hdr),
      .lrx_rg_event    (lrx_rg_event),
      .ltx_rg_replay   (ltx_rg_replay),
      .dfr_rg_proto_err(dfr_rg_proto_err),
      .wr_link_count   (wr_link_count),
      .wr_host_count   (wr_host_count),
      .wr_late_count   (wr_late_count),
      .wr_irq_status   (wr_irq_status),
      .wr_irq_enable   (wr_irq_enable),
      .wr_data         (acc_wdata[IrqBits-1:0]),
      .wr_mask         (byte_mask[IrqBits-1:0]),
      .link_count      (link_count),
      .host_count      (host_count),
      .late_count      (late_count),
      .ing_log_valid   (ing_log_valid),
      .ing_log_event   (ing_log_event),
      .ing_log_hdr     (ing_log_hdr),
      .trk_log_valid   (trk_log_valid),
      .trk_log_host    (trk_log_host),
      .trk_log_late    (trk_log_late),
      .trk_log_stray   (trk_log_stray),
      .trk_log_hdr     (trk_log_hdr),
      .irq_status      (irq_status),
      .irq_enable      (irq_enable),
      .irq             (irq),
      .host_err_irq    (host_err_irq)
  );

  // remote window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remote_state_q <= RM_IDLE;
    end else begin
      unique case (remote_state_q)
        RM_IDLE: begin
          if (apb_access && apb_addr_q[RemoteWindowBit]) begin
            remote_state_q <= RM_REQ;
          end
        end
        RM_REQ: begin
          if (mg_rg_req_ready) begin
            remote_state_q <= RM_WAIT;
          end
        end
        RM_WAIT: begin
          if (mg_rg_rsp_valid) begin
            remote_state_q <= RM_IDLE;
          end
        end
        default: remote_state_q <= RM_IDLE;
      endcase
    end
  end

  assign rg_mg_req_valid = (remote_state_q == RM_REQ);
  assign rg_mg_req_write = pwrite;
  assign rg_mg_req_addr  = {1'b0, apb_addr_q[RemoteWindowBit-1:0]};
  assign rg_mg_req_wdata = pwdata;
  assign rg_mg_req_strb  = pstrb;

  // apb completion, pready is low while in reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready_q  <= 1'b0;
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end else begin
      pready_q <= 1'b0;
      if (grant_apb) begin
        pready_q  <= 1'b1;
        prdata_q  <= pwrite ? '0 : acc_rdata;
        pslverr_q <= acc_err;
      end else if ((remote_state_q == RM_WAIT) && mg_rg_rsp_valid) begin
        pready_q  <= 1'b1;
        prdata_q  <= pwrite ? '0 : mg_rg_rsp_rdata;
        pslverr_q <= mg_rg_rsp_err;
      end
    end
  end

  assign pready  = pready_q;
  assign prdata  = prdata_q;
  assign pslverr = pready_q && pslverr_q;

  // far-die access response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_mg_tgt_rsp_valid <= 1'b0;
      rg_mg_tgt_rsp_rdata <= '0;
      rg_mg_tgt_rsp_err   <= 1'b0;
    end else begin
      rg_mg_tgt_rsp_valid <= grant_tgt;
      if (grant_tgt) begin
        rg_mg_tgt_rsp_rdata <= mg_rg_tgt_write ? '0 : acc_rdata;
        rg_mg_tgt_rsp_err   <= acc_err;
      end
    end
  end

endmodule
