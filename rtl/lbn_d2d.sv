module lbn_d2d
  import lbn_pkg::*;
#(
    parameter bit LANE_REPAIR_EN = LaneRepairEnDefault,
    parameter bit FIREWALL_EN = FirewallEnDefault,
    parameter bit IDO_EN = IdoEnDefault,
    parameter bit RO_EN = RoEnDefault
) (
    input logic clk_core,
    input logic rst_core_n,
    input logic clk_tx,
    input logic rst_tx_n,
    input logic clk_rx,
    input logic rst_rx_n,

    // host ingress
    input  logic     [NumHosts-1:0]                                     host_ing_hdr_valid,
    output logic     [NumHosts-1:0]                                     host_ing_hdr_ready,
    input  tlp_hdr_t [NumHosts-1:0]                                     host_ing_hdr,
    input  logic     [NumHosts-1:0]                                     host_ing_data_valid,
    output logic     [NumHosts-1:0]                                     host_ing_data_ready,
    input  logic     [NumHosts-1:0][         PortDataW-1:0]             host_ing_data,
    input  logic     [NumHosts-1:0]                                     host_ing_data_last,
    input  logic     [NumHosts-1:0]                                     host_ing_data_discontinue,
    output logic     [NumHosts-1:0][        NumClasses-1:0]             host_ing_cred_hdr_inc,
    output logic     [NumHosts-1:0][        NumClasses-1:0][PortCredIncW-1:0] host_ing_cred_data_inc,
    output logic     [NumHosts-1:0][        NumClasses-1:0][PortCredHdrW-1:0] host_ing_cred_hdr_init,
    output logic     [NumHosts-1:0][        NumClasses-1:0][PortCredDataW-1:0] host_ing_cred_data_init,

    // host egress
    output logic     [NumHosts-1:0]                                     host_egr_hdr_valid,
    input  logic     [NumHosts-1:0]                                     host_egr_hdr_ready,
    output tlp_hdr_t [NumHosts-1:0]                                     host_egr_hdr,
    output logic     [NumHosts-1:0]                                     host_egr_data_valid,
    input  logic     [NumHosts-1:0]                                     host_egr_data_ready,
    output logic     [NumHosts-1:0][         PortDataW-1:0]             host_egr_data,
    output logic     [NumHosts-1:0]                                     host_egr_data_last,
    output logic     [NumHosts-1:0]                                     host_egr_data_discontinue,
    input  logic     [NumHosts-1:0][        NumClasses-1:0]             host_egr_cred_hdr_inc,
    input  logic     [NumHosts-1:0][        NumClasses-1:0][PortCredIncW-1:0] host_egr_cred_data_inc,
    input  logic     [NumHosts-1:0][        NumClasses-1:0][PortCredHdrW-1:0] host_egr_cred_hdr_init,
    input  logic     [NumHosts-1:0][        NumClasses-1:0][PortCredDataW-1:0] host_egr_cred_data_init,

    // host status
    input  logic [NumHosts-1:0] host_link_up,
    input  logic [NumHosts-1:0] host_hot_reset,
    output logic [NumHosts-1:0] host_far_link_up,
    output logic [NumHosts-1:0] host_far_hot_reset,
    output logic [NumHosts-1:0] host_err_irq,

    // phy
    output logic [NumLanes-1:0][LaneW-1:0] phy_tx_data,
    output logic [NumLanes-1:0]            phy_tx_valid,
    input  logic [NumLanes-1:0][LaneW-1:0] phy_rx_data,
    input  logic [NumLanes-1:0]            phy_rx_valid,

    // apb
    input  logic                psel,
    input  logic                penable,
    input  logic                pwrite,
    input  logic [ApbAddrW-1:0] paddr,
    input  logic [ApbDataW-1:0] pwdata,
    input  logic [         3:0] pstrb,
    input  logic [         2:0] pprot,
    output logic [ApbDataW-1:0] prdata,
    output logic                pready,
    output logic                pslverr,
    output logic                irq
);

  // resets
  logic core_rst_n;
  logic tx_rst_n;
  logic rx_rst_n;

  lbn_rst_sync u_core_rst_sync (
      .clk      (clk_core),
      .rst_n_in (rst_core_n),
      .rst_n_out(core_rst_n)
  );

  lbn_rst_sync u_tx_rst_sync (
      .clk      (clk_tx),
      .rst_n_in (rst_tx_n),
      .rst_n_out(tx_rst_n)
  );

  lbn_rst_sync u_rx_rst_sync (
      .clk      (clk_rx),
      .rst_n_in (rst_rx_n),
      .rst_n_out(rx_rst_n)
  );

  // configuration and control plane
  lbn_cfg_t                                   cfg;
  ring_cfg_t     [NumHosts-1:0]               cfg_ing_ring;
  ring_cfg_t     [NumHosts-1:0]               cfg_egr_ring;
  host_ctrl_t    [NumHosts-1:0]               hs_ctrl;
  host_stat_t    [NumHosts-1:0]               hs_stat;
  logic          [NumHosts-1:0]               rg_hs_quiesce_req;
  logic          [NumHosts-1:0][1:0]          hs_rg_state;
  logic                                       rg_tc_retrain_req;
  logic                                       ltx_tc_retrain_req;
  phy_status_t                                tc_rg_status;
  logic          [15:0]                       tc_rg_far_retrain_count;
  ing_event_t    [NumHosts-1:0]               ing_rg_event;
  logic          [NumHosts-1:0]               ing_rg_late_beat;
  logic          [NumHosts-1:0]               ing_hs_np_owed;
  logic          [NumHosts-1:0]               hs_ing_abandon;
  tlp_hdr_t      [NumHosts-1:0]               ing_rg_log_hdr;
  trk_event_t    [NumHosts-1:0]               trk_rg_event;
  tlp_hdr_t                                   trk_rg_log_hdr;
  link_event_t                                lrx_rg_event;
  logic                                       ltx_rg_replay;
  logic                                       ltx_flit_boundary;

  // training and link state
  logic                                       tc_link_up;
  logic                                       tc_link_reset;
  logic                                       tc_ltx_replay_req;
  logic                                       lrx_tc_retrain_req;
  logic                                       lrx_tc_far_retrain;
  lbn_phy_pkg::ptx_ctrl_t                     tc_ptx_ctrl;
  lbn_phy_pkg::prx_stat_t                     prx_tc_stat;
  lbn_phy_pkg::ptx_stat_t                     ptx_tc_stat;

  // ingress to store
  logic          [NumHosts-1:0]               ing_st_data_valid;
  logic          [NumHosts-1:0][ClassW-1:0]   ing_st_data_class;
  logic          [NumHosts-1:0][2:0]          ing_st_data_count;
  logic          [NumHosts-1:0][BeatW-1:0]    ing_st_data;
  logic          [NumHosts-1:0]               ing_st_hdr_valid;
  hdr_entry_t    [NumHosts-1:0]               ing_st_hdr;
  logic          [NumHosts-1:0]               ing_st_abort;
  logic          [NumHosts-1:0]               ing_st_hdr_open;
  logic          [NumHosts-1:0]               ing_st_close;
  logic          [NumHosts-1:0]               ing_st_nullify;
  logic          [NumHosts-1:0]               st_ing_discarded;
  logic          [NumHosts-1:0][1:0]          st_ing_rel_hdrs;
  logic          [NumHosts-1:0]               ing_st_apply;
  ring_cfg_t     [NumHosts-1:0]               ing_st_ring;
  logic          [NumHosts-1:0]               st_ing_rel_valid;
  logic          [NumHosts-1:0][ClassW-1:0]   st_ing_rel_class;
  logic          [NumHosts-1:0][DataSlotsW-1:0] st_ing_rel_slots;
  logic          [NumHosts-1:0]               st_ing_empty;
  logic [NumHosts-1:0][NumClasses-1:0][RingHdrW-1:0] st_ing_free_hdr;
  logic [NumHosts-1:0][NumClasses-1:0][RingSlotW:0] st_ing_free_data;

  // store to arbiter and packer
  logic       [NumHosts-1:0][NumClasses-1:0] st_arb_head_valid;
  logic       [NumHosts-1:0][NumClasses-1:0] st_arb_head_eligible;
  logic       [NumHosts-1:0][NumClasses-1:0] st_arb_head_complete;
  logic       [NumHosts-1:0][NumClasses-1:0] st_arb_next_eligible;
  logic       [NumHosts-1:0]                 st_pk_open_writing;
  logic       [NumHosts-1:0]                 st_pk_open_nullified;
  logic       [NumHosts-1:0][DataSlotsW-1:0] st_pk_open_written;
  logic       [NumHosts-1:0][1:0]            pk_st_release_hdrs;
  logic                                      arb_pk_incomplete;
  logic       [NumHosts-1:0]                 pk_arb_done;
  logic       [NumHosts-1:0][2:0]            pk_arb_charge;
  logic       [NumHosts-1:0]                 arb_open;
  hdr_entry_t [NumHosts-1:0][NumClasses-1:0] st_arb_head;
  logic       [NumHosts-1:0][NumClasses-1:0] st_arb_next_valid;
  hdr_entry_t [NumHosts-1:0][NumClasses-1:0] st_arb_next;
  logic       [NumHosts-1:0][NumClasses-1:0] arb_st_pop;
  // the ingress pick has no use for the head slots of the next cycle
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [NumHosts-1:0][NumClasses-1:0][DataSlotsW-1:0] st_ing_hold_slots;
  logic       [NumHosts-1:0][NumClasses-1:0][DataSlotsW-1:0] st_ing_pop_slots;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [NumHosts-1:0]                 pk_st_rd_req;
  logic       [NumHosts-1:0][ClassW-1:0]     pk_st_rd_class;
  logic       [NumHosts-1:0][RingSlotW-1:0]  pk_st_rd_ptr;
  logic       [NumHosts-1:0][2:0]            pk_st_rd_count;
  logic       [NumHosts-1:0]                 st_pk_rd_valid;
  logic       [NumHosts-1:0][BeatW-1:0]      st_pk_rd_data;
  logic       [NumHosts-1:0]                 pk_st_release;
  logic       [NumHosts-1:0][ClassW-1:0]     pk_st_release_class;
  logic       [NumHosts-1:0][DataSlotsW-1:0] pk_st_release_slots;

  // arbiter
  logic                                      arb_pk_valid;
  logic                                      pk_arb_ready;
  logic       [HostW-1:0]                    arb_pk_host;
  hdr_entry_t                                arb_pk_entry;
  logic                                      arb_pk_discard;
  logic                                      arb_cm_grant_valid;
  logic       [HostW-1:0]                    arb_cm_grant_host;
  logic       [ClassW-1:0]                   arb_cm_grant_class;
  logic       [DataSlotsW-1:0]               arb_cm_grant_slots;
  logic       [RingHdrW-1:0]                 arb_cm_resv_hdr;
  logic       [RingSlotW:0]                  arb_cm_resv_slots;
  logic                                      arb_trk_grant_valid;
  logic       [HostW-1:0]                    arb_trk_grant_host;
  logic       [TrkIdxW-1:0]                  arb_trk_grant_idx;
  logic       [RingHdrW-1:0]                 arb_trk_grant_hdr;
  logic       [RingSlotW:0]                  arb_trk_grant_slots;
  logic                                      arb_trk_discard_valid;
  logic       [HostW-1:0]                    arb_trk_discard_host;
  logic       [TrkIdxW-1:0]                  arb_trk_discard_idx;
  logic       [NumHosts-1:0]                 arb_hs_granted;

  // credit manager
  logic [NumHosts-1:0][NumClasses-1:0][CredHdrW-1:0]  cm_arb_hdr_avail;
  logic [NumHosts-1:0][NumClasses-1:0][CredDataW-1:0] cm_arb_data_avail;
  logic [NumHosts-1:0][RingHdrW-1:0]                  cm_arb_cpl_hdr_avail;
  logic [NumHosts-1:0][RingSlotW:0]                   cm_arb_cpl_data_avail;
  logic [NumHosts-1:0][7:0]                           ing_cm_np_promised;
  logic [NumHosts-1:0]                                ing_cm_np_write;
  logic [NumHosts-1:0][RingHdrW-1:0]                  cm_ing_cpl_hdr_free;
  credit_upd_t [1:0]                                  cm_ltx_upd;
  logic                                               ltx_cm_upd_taken;
  logic                                               lrx_cm_upd_valid;
  credit_upd_t [1:0]                                  lrx_cm_upd;
  logic                                               cm_mg_credit_ok;
  logic                                               mg_cm_req_sent;
  logic                                               mg_cm_req_freed;

  // tracker
  logic       [NumHosts-1:0]                 ing_trk_alloc_valid;
  trk_alloc_t [NumHosts-1:0]                 ing_trk_alloc;
  logic       [NumHosts-1:0][TrkIdxW-1:0]    trk_ing_alloc_idx;
  logic       [NumHosts-1:0][TrkIdxW:0]      trk_ing_free_count;
  logic       [NumHosts-1:0][TrkEntries-1:0] trk_arb_expired;
  logic                                      dfr_trk_req_valid;
  logic       [HostW-1:0]                    dfr_trk_req_host;
  tlp_hdr_t                                  dfr_trk_req_hdr;
  logic                                      dfr_trk_req_open;
  logic                                      dfr_trk_req_split;
  logic       [NumHosts-1:0]                 dfr_trk_end;
  logic                                      dfr_trk_null_valid;
  logic       [HostW-1:0]                    dfr_trk_null_host;
  logic       [NumHosts-1:0]                 trk_dfr_cut;
  logic                                      trk_dfr_rsp_valid;
  logic                                      trk_dfr_rsp_match;
  logic                                      trk_dfr_rsp_live;
  tlp_hdr_t                                  trk_dfr_rsp_hdr;
  logic       [NumHosts-1:0]                 trk_eg_ca_valid;
  logic       [NumHosts-1:0]                 eg_trk_ca_ready;
  tlp_hdr_t   [NumHosts-1:0]                 trk_eg_ca_hdr;
  logic       [NumHosts-1:0][TrkIdxW-1:0]    trk_eg_ca_idx;
  logic       [NumHosts-1:0]                 trk_eg_ca_follows;
  logic                                      trk_cm_unreserve_valid;
  logic       [HostW-1:0]                    trk_cm_unreserve_host;
  logic       [RingHdrW-1:0]                 trk_cm_unreserve_hdr;
  logic       [RingSlotW:0]                  trk_cm_unreserve_slots;
  logic       [NumHosts-1:0]                 trk_hs_sent_empty;
  logic       [NumHosts-1:0]                 trk_hs_expired_over;
  logic       [NumHosts-1:0]                 trk_hs_quarantined;

  // unsupported requests to the local egress
  logic     [NumHosts-1:0] ing_eg_ur_valid;
  logic     [NumHosts-1:0] eg_ing_ur_ready;
  tlp_hdr_t [NumHosts-1:0] ing_eg_ur_hdr;

  // packer and link tx
  logic                     hs_pk_ctrl_valid;
  logic                     pk_hs_ctrl_ready;
  ctrl_msg_t                hs_pk_ctrl;
  logic                     mg_pk_valid;
  logic                     pk_mg_ready;
  mgmt_msg_t                mg_pk_msg;
  logic                     pk_ltx_valid;
  logic                     ltx_pk_ready;
  logic                     pk_ltx_sof;
  logic      [BeatW-1:0]    pk_ltx_beat;
  lrx_ltx_t                 lrx_ltx;
  logic                     ltx_fifo_valid;
  logic                     fifo_ltx_ready;
  logic                     fifo_ltx_flit_space;
  logic      [BeatW-1:0]    ltx_fifo_beat;
  logic                     fifo_ptx_valid;
  logic                     ptx_fifo_ready;
  logic      [BeatW-1:0]    fifo_ptx_beat;
  logic      [BeatIdxW-1:0] fifo_ptx_beat_idx;
  // the tx fifo carries no side band and the link rx reads beats by valid
  /* verilator lint_off UNUSEDSIGNAL */
  logic                     fifo_ptx_side_unused;
  logic                     fifo_lrx_flit_avail;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     fifo_ptx_flit_avail;

  // phy rx to link rx
  logic                  prx_fifo_valid;
  logic                  fifo_prx_ready;
  logic [BeatW-1:0]      prx_fifo_beat;
  logic                  prx_fifo_crc_ok;
  logic                  fifo_prx_flit_space;
  logic                  fifo_lrx_valid;
  logic                  lrx_fifo_ready;
  logic [BeatW-1:0]      fifo_lrx_beat;
  logic                  fifo_lrx_crc_ok;
  logic [BeatIdxW-1:0]   fifo_lrx_beat_idx;

  // link rx, deframer and egress
  logic                                      lrx_dfr_valid;
  logic       [BeatW-1:0]                    lrx_dfr_beat;
  logic       [BeatIdxW-1:0]                 lrx_dfr_beat_idx;
  logic       [NumHosts-1:0]                 dfr_eg_data_valid;
  logic       [NumHosts-1:0][ClassW-1:0]     dfr_eg_data_class;
  logic       [NumHosts-1:0][2:0]            dfr_eg_data_count;
  logic       [NumHosts-1:0][BeatW-1:0]      dfr_eg_data;
  logic       [NumHosts-1:0]                 dfr_eg_hdr_valid;
  hdr_entry_t [NumHosts-1:0]                 dfr_eg_hdr;
  logic       [NumHosts-1:0]                 dfr_eg_abort;
  logic       [NumHosts-1:0]                 eg_dfr_ready;
  logic                                      dfr_rg_proto_err;
  logic                                      dfr_cm_rel_valid;
  logic       [HostW-1:0]                    dfr_cm_rel_host;
  logic       [ClassW-1:0]                   dfr_cm_rel_class;
  logic       [DataSlotsW-1:0]               dfr_cm_rel_slots;
  logic       [NumHosts-1:0]                 eg_cm_rel_valid;
  logic       [NumHosts-1:0][ClassW-1:0]     eg_cm_rel_class;
  logic       [NumHosts-1:0][DataSlotsW-1:0] eg_cm_rel_slots;
  logic       [NumHosts-1:0][RingHdrW-1:0]   eg_cm_cpl_free_hdr;
  logic       [NumHosts-1:0][RingSlotW:0]    eg_cm_cpl_free_data;
  logic       [NumHosts-1:0]                 eg_hs_empty;
  logic                                      dfr_hs_ctrl_valid;
  ctrl_msg_t                                 dfr_hs_ctrl;
  logic                                      dfr_mg_valid;
  mgmt_msg_t                                 dfr_mg_msg;

  // register access between apb, management channel and register file
  logic                rg_mg_req_valid;
  logic                mg_rg_req_ready;
  logic                rg_mg_req_write;
  logic [ApbAddrW-1:0] rg_mg_req_addr;
  logic [ApbDataW-1:0] rg_mg_req_wdata;
  logic [         3:0] rg_mg_req_strb;
  logic                mg_rg_rsp_valid;
  logic [ApbDataW-1:0] mg_rg_rsp_rdata;
  logic                mg_rg_rsp_err;
  logic                mg_rg_tgt_valid;
  logic                rg_mg_tgt_ready;
  logic                mg_rg_tgt_write;
  logic [ApbAddrW-1:0] mg_rg_tgt_addr;
  logic [ApbDataW-1:0] mg_rg_tgt_wdata;
  logic [         3:0] mg_rg_tgt_strb;
  logic                rg_mg_tgt_rsp_valid;
  logic [ApbDataW-1:0] rg_mg_tgt_rsp_rdata;
  logic                rg_mg_tgt_rsp_err;

  // Host status is registered at the port, so the flushes and the egress counters start from a
  // flop. The channels stay idle while the host is down at the port or in the register, so no
  // transfer is made in the cycle before the units see the change.
  logic [NumHosts-1:0] host_link_up_q;
  logic [NumHosts-1:0] host_hot_reset_q;
  logic [NumHosts-1:0] host_port_open;
  logic [NumHosts-1:0] ing_hdr_valid;
  logic [NumHosts-1:0] ing_hdr_ready;
  logic [NumHosts-1:0] ing_data_valid;
  logic [NumHosts-1:0] ing_data_ready;
  logic [NumHosts-1:0] eg_hdr_valid;
  logic [NumHosts-1:0] eg_hdr_ready;
  logic [NumHosts-1:0] eg_data_valid;
  logic [NumHosts-1:0] eg_data_ready;

  always_ff @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      host_link_up_q   <= '0;
      host_hot_reset_q <= '0;
    end else begin
      host_link_up_q   <= host_link_up;
      host_hot_reset_q <= host_hot_reset;
    end
  end

  assign host_port_open = host_link_up & ~host_hot_reset & host_link_up_q & ~host_hot_reset_q;
  assign ing_hdr_valid = host_ing_hdr_valid & host_port_open;
  assign ing_data_valid = host_ing_data_valid & host_port_open;
  assign host_ing_hdr_ready = ing_hdr_ready & host_port_open;
  assign host_ing_data_ready = ing_data_ready & host_port_open;
  assign host_egr_hdr_valid = eg_hdr_valid & host_port_open;
  assign host_egr_data_valid = eg_data_valid & host_port_open;
  assign eg_hdr_ready = host_egr_hdr_ready & host_port_open;
  assign eg_data_ready = host_egr_data_ready & host_port_open;

  // per-host units
  for (genvar h = 0; h < NumHosts; h++) begin : g_host
    lbn_ingress #(
        .HOST_ID    (h),
        .FIREWALL_EN(FIREWALL_EN)
    ) u_ingress (
        .clk                    (clk_core),
        .rst_n                  (core_rst_n),
        .host_ing_hdr_valid     (ing_hdr_valid[h]),
        .host_ing_hdr_ready     (ing_hdr_ready[h]),
        .host_ing_hdr           (host_ing_hdr[h]),
        .host_ing_data_valid    (ing_data_valid[h]),
        .host_ing_data_ready    (ing_data_ready[h]),
        .host_ing_data          (host_ing_data[h]),
        .host_ing_data_last     (host_ing_data_last[h]),
        .host_ing_data_discontinue(host_ing_data_discontinue[h]),
        .host_ing_cred_hdr_inc  (host_ing_cred_hdr_inc[h]),
        .host_ing_cred_data_inc (host_ing_cred_data_inc[h]),
        .host_ing_cred_hdr_init (host_ing_cred_hdr_init[h]),
        .host_ing_cred_data_init(host_ing_cred_data_init[h]),
        .host_link_up           (host_link_up_q[h]),
        .host_hot_reset         (host_hot_reset_q[h]),
        .cfg_max_payload        (cfg.max_payload),
        .cfg_firewall           (cfg.firewall[h]),
        .cfg_ring               (cfg_ing_ring[h]),
        .hs_ctrl                (hs_ctrl[h]),
        .ing_st_data_valid      (ing_st_data_valid[h]),
        .ing_st_data_class      (ing_st_data_class[h]),
        .ing_st_data_count      (ing_st_data_count[h]),
        .ing_st_data            (ing_st_data[h]),
        .ing_st_hdr_valid       (ing_st_hdr_valid[h]),
        .ing_st_hdr             (ing_st_hdr[h]),
        .ing_st_abort           (ing_st_abort[h]),
        .ing_st_hdr_open        (ing_st_hdr_open[h]),
        .ing_st_close           (ing_st_close[h]),
        .ing_st_nullify         (ing_st_nullify[h]),
        .st_ing_discarded       (st_ing_discarded[h]),
        .ing_st_apply           (ing_st_apply[h]),
        .ing_st_ring            (ing_st_ring[h]),
        .st_ing_free_hdr        (st_ing_free_hdr[h]),
        .st_ing_free_data       (st_ing_free_data[h]),
        .st_ing_rel_valid       (st_ing_rel_valid[h]),
        .st_ing_rel_hdrs        (st_ing_rel_hdrs[h]),
        .st_ing_rel_class       (st_ing_rel_class[h]),
        .st_ing_rel_slots       (st_ing_rel_slots[h]),
        .st_ing_empty           (st_ing_empty[h]),
        .ing_trk_alloc_valid    (ing_trk_alloc_valid[h]),
        .ing_trk_alloc          (ing_trk_alloc[h]),
        .trk_ing_alloc_idx      (trk_ing_alloc_idx[h]),
        .trk_ing_free_count     (trk_ing_free_count[h]),
        .ing_cm_np_promised     (ing_cm_np_promised[h]),
        .ing_cm_np_write        (ing_cm_np_write[h]),
        .cm_ing_cpl_hdr_free    (cm_ing_cpl_hdr_free[h]),
        .ing_eg_ur_valid        (ing_eg_ur_valid[h]),
        .eg_ing_ur_ready        (eg_ing_ur_ready[h]),
        .ing_eg_ur_hdr          (ing_eg_ur_hdr[h]),
        .hs_ing_abandon         (hs_ing_abandon[h]),
        .ing_hs_np_owed         (ing_hs_np_owed[h]),
        .hs_ing_far_reset       (host_far_hot_reset[h]),
        .ing_hs_empty           (hs_stat[h].ing_empty),
        .ing_rg_event           (ing_rg_event[h]),
        .ing_rg_log_hdr         (ing_rg_log_hdr[h]),
        .ing_rg_late_beat       (ing_rg_late_beat[h])
    );

    lbn_tlp_store_core #(
        .HDR_DEPTH (IngHdrDepth),
        .DATA_SLOTS(IngDataSlots),
        .RO_EN     (RO_EN),
        .IDO_EN    (IDO_EN),
        .PREFETCH  (IngPrefetch),
        .POP_REGISTERED(1'b1)
    ) u_ing_store (
        .clk               (clk_core),
        .rst_n             (core_rst_n),
        .cfg_ring          (ing_st_ring[h]),
        .cfg_apply         (ing_st_apply[h]),
        .flush             (hs_ctrl[h].ing_flush),
        .flush_all         (tc_link_reset),
        .wr_data_valid     (ing_st_data_valid[h]),
        .wr_data_class     (ing_st_data_class[h]),
        .wr_data_count     (ing_st_data_count[h]),
        .wr_data           (ing_st_data[h]),
        .wr_hdr_valid      (ing_st_hdr_valid[h]),
        .wr_hdr            (ing_st_hdr[h]),
        .wr_abort          (ing_st_abort[h]),
        .wr_hdr_open       (ing_st_hdr_open[h]),
        .wr_close          (ing_st_close[h]),
        .wr_nullify        (ing_st_nullify[h]),
        .wr_discarded      (st_ing_discarded[h]),
        .free_hdr          (st_ing_free_hdr[h]),
        .free_data         (st_ing_free_data[h]),
        .rd_head_valid     (st_arb_head_valid[h]),
        .rd_head_eligible  (st_arb_head_eligible[h]),
        .rd_head_complete  (st_arb_head_complete[h]),
        .rd_open_writing   (st_pk_open_writing[h]),
        .rd_open_nullified (st_pk_open_nullified[h]),
        .rd_open_written   (st_pk_open_written[h]),
        .rd_head           (st_arb_head[h]),
        .rd_next_valid     (st_arb_next_valid[h]),
        .rd_next_eligible  (st_arb_next_eligible[h]),
        .rd_next           (st_arb_next[h]),
        .rd_pop            (arb_st_pop[h]),
        .rd_pop_discard    (arb_st_pop[h][CLASS_NP] && arb_pk_discard && (arb_pk_host == HostW'(h))),
        .rd_hold_slots     (st_ing_hold_slots[h]),
        .rd_pop_slots      (st_ing_pop_slots[h]),
        .rd_data_req       (pk_st_rd_req[h]),
        .rd_data_class     (pk_st_rd_class[h]),
        .rd_data_ptr       (pk_st_rd_ptr[h]),
        .rd_data_count     (pk_st_rd_count[h]),
        .rd_data_valid     (st_pk_rd_valid[h]),
        .rd_data           (st_pk_rd_data[h]),
        .rd_release        (pk_st_release[h]),
        .rd_release_hdrs   (pk_st_release_hdrs[h]),
        .rd_release_class  (pk_st_release_class[h]),
        .rd_release_slots  (pk_st_release_slots[h]),
        .rel_valid         (st_ing_rel_valid[h]),
        .rel_hdrs          (st_ing_rel_hdrs[h]),
        .rel_class         (st_ing_rel_class[h]),
        .rel_slots         (st_ing_rel_slots[h]),
        .empty             (st_ing_empty[h])
    );

    lbn_egress #(
        .HOST_ID(h),
        .RO_EN  (RO_EN),
        .IDO_EN (IDO_EN)
    ) u_egress (
        .clk                    (clk_core),
        .rst_n                  (core_rst_n),
        .link_reset             (tc_link_reset),
        .cfg_ring               (cfg_egr_ring[h]),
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
        .host_egr_hdr_valid     (eg_hdr_valid[h]),
        .host_egr_hdr_ready     (eg_hdr_ready[h]),
        .host_egr_hdr           (host_egr_hdr[h]),
        .host_egr_data_valid    (eg_data_valid[h]),
        .host_egr_data_ready    (eg_data_ready[h]),
        .host_egr_data          (host_egr_data[h]),
        .host_egr_data_last     (host_egr_data_last[h]),
        .host_egr_data_discontinue(host_egr_data_discontinue[h]),
        .host_egr_cred_hdr_inc  (host_egr_cred_hdr_inc[h]),
        .host_egr_cred_data_inc (host_egr_cred_data_inc[h]),
        .host_egr_cred_hdr_init (host_egr_cred_hdr_init[h]),
        .host_egr_cred_data_init(host_egr_cred_data_init[h]),
        .host_link_up           (host_link_up_q[h]),
        .host_hot_reset         (host_hot_reset_q[h]),
        .eg_cm_rel_valid        (eg_cm_rel_valid[h]),
        .eg_cm_rel_class        (eg_cm_rel_class[h]),
        .eg_cm_rel_slots        (eg_cm_rel_slots[h]),
        .eg_cm_cpl_free_hdr     (eg_cm_cpl_free_hdr[h]),
        .eg_cm_cpl_free_data    (eg_cm_cpl_free_data[h]),
        .eg_hs_empty            (eg_hs_empty[h])
    );

    assign hs_stat[h].egr_empty        = eg_hs_empty[h];
    assign hs_stat[h].trk_sent_empty   = trk_hs_sent_empty[h];
    assign hs_stat[h].granted          = arb_hs_granted[h];
    assign hs_stat[h].open_tlp         = arb_open[h];
    assign hs_stat[h].trk_expired_over = trk_hs_expired_over[h];
    assign hs_stat[h].trk_quarantine   = trk_hs_quarantined[h];
  end

  // credits and arbitration
  lbn_credit_mgr u_credit_mgr (
      .clk                   (clk_core),
      .rst_n                 (core_rst_n),
      .link_reset            (tc_link_reset),
      .hs_ctrl               (hs_ctrl),
      .cfg_egr_ring          (cfg_egr_ring),
      .cfg_credit_refresh    (cfg.credit_refresh),
      .lrx_cm_upd_valid      (lrx_cm_upd_valid),
      .lrx_cm_upd            (lrx_cm_upd),
      .arb_cm_grant_valid    (arb_cm_grant_valid),
      .arb_cm_grant_host     (arb_cm_grant_host),
      .arb_cm_grant_class    (arb_cm_grant_class),
      .arb_cm_grant_slots    (arb_cm_grant_slots),
      .arb_cm_resv_hdr       (arb_cm_resv_hdr),
      .arb_cm_resv_slots     (arb_cm_resv_slots),
      .cm_arb_hdr_avail      (cm_arb_hdr_avail),
      .cm_arb_data_avail     (cm_arb_data_avail),
      .cm_arb_cpl_hdr_avail  (cm_arb_cpl_hdr_avail),
      .cm_arb_cpl_data_avail (cm_arb_cpl_data_avail),
      .ing_cm_np_promised    (ing_cm_np_promised),
      .ing_cm_np_write       (ing_cm_np_write),
      .cm_ing_cpl_hdr_free   (cm_ing_cpl_hdr_free),
      .eg_cm_cpl_free_hdr    (eg_cm_cpl_free_hdr),
      .eg_cm_cpl_free_data   (eg_cm_cpl_free_data),
      .trk_cm_unreserve_valid(trk_cm_unreserve_valid),
      .trk_cm_unreserve_host (trk_cm_unreserve_host),
      .trk_cm_unreserve_hdr  (trk_cm_unreserve_hdr),
      .trk_cm_unreserve_slots(trk_cm_unreserve_slots),
      .eg_cm_rel_valid       (eg_cm_rel_valid),
      .eg_cm_rel_class       (eg_cm_rel_class),
      .eg_cm_rel_slots       (eg_cm_rel_slots),
      .dfr_cm_rel_valid      (dfr_cm_rel_valid),
      .dfr_cm_rel_host       (dfr_cm_rel_host),
      .dfr_cm_rel_class      (dfr_cm_rel_class),
      .dfr_cm_rel_slots      (dfr_cm_rel_slots),
      .cm_ltx_upd            (cm_ltx_upd),
      .ltx_cm_upd_taken      (ltx_cm_upd_taken),
      .cm_mg_credit_ok       (cm_mg_credit_ok),
      .mg_cm_req_sent        (mg_cm_req_sent),
      .mg_cm_req_freed       (mg_cm_req_freed)
  );

  lbn_arbiter u_arbiter (
      .clk                  (clk_core),
      .rst_n                (core_rst_n),
      .link_reset           (tc_link_reset),
      .cfg_drr_quantum      (cfg.drr_quantum),
      .cfg_starve_bound     (cfg.starve_bound),
      .hs_ctrl              (hs_ctrl),
      .st_arb_head_valid    (st_arb_head_valid),
      .st_arb_head_eligible (st_arb_head_eligible),
      .st_arb_head_complete (st_arb_head_complete),
      .st_arb_head          (st_arb_head),
      .st_arb_next_valid    (st_arb_next_valid),
      .st_arb_next_eligible (st_arb_next_eligible),
      .st_arb_next          (st_arb_next),
      .arb_st_pop           (arb_st_pop),
      .ing_arb_close        (ing_st_close),
      .ing_arb_nullify      (ing_st_nullify),
      .cm_arb_hdr_avail     (cm_arb_hdr_avail),
      .cm_arb_data_avail    (cm_arb_data_avail),
      .cm_arb_cpl_hdr_avail (cm_arb_cpl_hdr_avail),
      .cm_arb_cpl_data_avail(cm_arb_cpl_data_avail),
      .arb_cm_grant_valid   (arb_cm_grant_valid),
      .arb_cm_grant_host    (arb_cm_grant_host),
      .arb_cm_grant_class   (arb_cm_grant_class),
      .arb_cm_grant_slots   (arb_cm_grant_slots),
      .arb_cm_resv_hdr      (arb_cm_resv_hdr),
      .arb_cm_resv_slots    (arb_cm_resv_slots),
      .trk_arb_expired      (trk_arb_expired),
      .arb_trk_grant_valid  (arb_trk_grant_valid),
      .arb_trk_grant_host   (arb_trk_grant_host),
      .arb_trk_grant_idx    (arb_trk_grant_idx),
      .arb_trk_grant_hdr    (arb_trk_grant_hdr),
      .arb_trk_grant_slots  (arb_trk_grant_slots),
      .arb_trk_discard_valid(arb_trk_discard_valid),
      .arb_trk_discard_host (arb_trk_discard_host),
      .arb_trk_discard_idx  (arb_trk_discard_idx),
      .arb_pk_valid         (arb_pk_valid),
      .pk_arb_ready         (pk_arb_ready),
      .arb_pk_host          (arb_pk_host),
      .arb_pk_entry         (arb_pk_entry),
      .arb_pk_discard       (arb_pk_discard),
      .arb_pk_incomplete    (arb_pk_incomplete),
      .pk_arb_done          (pk_arb_done),
      .pk_arb_charge        (pk_arb_charge),
      .arb_open             (arb_open),
      .arb_hs_granted       (arb_hs_granted)
  );

  lbn_flit_packer u_flit_packer (
      .clk                (clk_core),
      .rst_n              (core_rst_n),
      .link_reset         (tc_link_reset),
      .arb_pk_valid       (arb_pk_valid),
      .pk_arb_ready       (pk_arb_ready),
      .arb_pk_host        (arb_pk_host),
      .arb_pk_entry       (arb_pk_entry),
      .arb_pk_discard     (arb_pk_discard),
      .arb_pk_incomplete  (arb_pk_incomplete),
      .arb_open           (arb_open),
      .pk_arb_done        (pk_arb_done),
      .pk_arb_charge      (pk_arb_charge),
      .pk_st_rd_req       (pk_st_rd_req),
      .pk_st_rd_class     (pk_st_rd_class),
      .pk_st_rd_ptr       (pk_st_rd_ptr),
      .pk_st_rd_count     (pk_st_rd_count),
      .st_pk_rd_valid     (st_pk_rd_valid),
      .st_pk_rd_data      (st_pk_rd_data),
      .pk_st_release      (pk_st_release),
      .pk_st_release_class(pk_st_release_class),
      .pk_st_release_slots(pk_st_release_slots),
      .pk_st_release_hdrs (pk_st_release_hdrs),
      .st_pk_open_writing (st_pk_open_writing),
      .st_pk_open_nullified(st_pk_open_nullified),
      .st_pk_open_written (st_pk_open_written),
      .hs_pk_ctrl_valid   (hs_pk_ctrl_valid),
      .pk_hs_ctrl_ready   (pk_hs_ctrl_ready),
      .hs_pk_ctrl         (hs_pk_ctrl),
      .mg_pk_valid        (mg_pk_valid),
      .pk_mg_ready        (pk_mg_ready),
      .mg_pk_msg          (mg_pk_msg),
      .pk_ltx_valid       (pk_ltx_valid),
      .ltx_pk_ready       (ltx_pk_ready),
      .pk_ltx_sof         (pk_ltx_sof),
      .pk_ltx_beat        (pk_ltx_beat)
  );

  // link layer
  lbn_link_tx u_link_tx (
      .clk                (clk_core),
      .rst_n              (core_rst_n),
      .link_reset         (tc_link_reset),
      .cfg_ack_coalesce   (cfg.ack_coalesce_count),
      .cfg_ack_timer      (cfg.ack_timer),
      .cfg_replay_timer   (cfg.replay_timer),
      .tc_link_up         (tc_link_up),
      .tc_ltx_replay_req  (tc_ltx_replay_req),
      .rg_retrain_req     (rg_tc_retrain_req),
      .ltx_tc_retrain_req (ltx_tc_retrain_req),
      .pk_ltx_valid       (pk_ltx_valid),
      .ltx_pk_ready       (ltx_pk_ready),
      .pk_ltx_sof         (pk_ltx_sof),
      .pk_ltx_beat        (pk_ltx_beat),
      .lrx_ltx            (lrx_ltx),
      .cm_ltx_upd         (cm_ltx_upd),
      .ltx_cm_upd_taken   (ltx_cm_upd_taken),
      .ltx_fifo_valid     (ltx_fifo_valid),
      .fifo_ltx_ready     (fifo_ltx_ready),
      .fifo_ltx_flit_space(fifo_ltx_flit_space),
      .ltx_fifo_beat      (ltx_fifo_beat),
      .ltx_flit_boundary  (ltx_flit_boundary),
      .ltx_rg_replay      (ltx_rg_replay)
  );

  lbn_flit_fifo #(
      .BEAT_W(BeatW),
      .SIDE_W(1),
      .BEATS (FlitBeats),
      .FLITS (3)
  ) u_tx_fifo (
      .wr_clk       (clk_core),
      .wr_rst_n     (core_rst_n),
      .wr_valid     (ltx_fifo_valid),
      .wr_ready     (fifo_ltx_ready),
      .wr_beat      (ltx_fifo_beat),
      .wr_side      (1'b0),
      .rd_clk       (clk_tx),
      .rd_rst_n     (tx_rst_n),
      .rd_valid     (fifo_ptx_valid),
      .rd_ready     (ptx_fifo_ready),
      .rd_beat      (fifo_ptx_beat),
      .rd_side      (fifo_ptx_side_unused),
      .rd_beat_idx  (fifo_ptx_beat_idx),
      .wr_flit_space(fifo_ltx_flit_space),
      .rd_flit_avail(fifo_ptx_flit_avail)
  );

  lbn_link_rx u_link_rx (
      .clk                  (clk_core),
      .rst_n                (core_rst_n),
      .link_reset           (tc_link_reset),
      .tc_link_up           (tc_link_up),
      .cfg_ack_coalesce     (cfg.ack_coalesce_count),
      .cfg_crc_retrain_limit(cfg.crc_retrain_limit),
      .fifo_lrx_valid       (fifo_lrx_valid),
      .lrx_fifo_ready       (lrx_fifo_ready),
      .fifo_lrx_beat        (fifo_lrx_beat),
      .fifo_lrx_crc_ok      (fifo_lrx_crc_ok),
      .fifo_lrx_beat_idx    (fifo_lrx_beat_idx),
      .lrx_dfr_valid        (lrx_dfr_valid),
      .lrx_dfr_beat         (lrx_dfr_beat),
      .lrx_dfr_beat_idx     (lrx_dfr_beat_idx),
      .lrx_ltx              (lrx_ltx),
      .lrx_cm_upd_valid     (lrx_cm_upd_valid),
      .lrx_cm_upd           (lrx_cm_upd),
      .lrx_tc_retrain_req   (lrx_tc_retrain_req),
      .lrx_tc_far_retrain   (lrx_tc_far_retrain),
      .lrx_rg_event         (lrx_rg_event)
  );

  lbn_flit_fifo #(
      .BEAT_W(BeatW),
      .SIDE_W(1),
      .BEATS (FlitBeats),
      .FLITS (3)
  ) u_rx_fifo (
      .wr_clk       (clk_rx),
      .wr_rst_n     (rx_rst_n),
      .wr_valid     (prx_fifo_valid),
      .wr_ready     (fifo_prx_ready),
      .wr_beat      (prx_fifo_beat),
      .wr_side      (prx_fifo_crc_ok),
      .rd_clk       (clk_core),
      .rd_rst_n     (core_rst_n),
      .rd_valid     (fifo_lrx_valid),
      .rd_ready     (lrx_fifo_ready),
      .rd_beat      (fifo_lrx_beat),
      .rd_side      (fifo_lrx_crc_ok),
      .rd_beat_idx  (fifo_lrx_beat_idx),
      .wr_flit_space(fifo_prx_flit_space),
      .rd_flit_avail(fifo_lrx_flit_avail)
  );

  // phy side and training
  lbn_phy_tx #(
      .LANE_REPAIR_EN(LANE_REPAIR_EN)
  ) u_phy_tx (
      .clk              (clk_tx),
      .rst_n            (tx_rst_n),
      .tc_ptx_ctrl      (tc_ptx_ctrl),
      .ptx_tc_stat      (ptx_tc_stat),
      .fifo_ptx_valid   (fifo_ptx_valid),
      .ptx_fifo_ready   (ptx_fifo_ready),
      .fifo_ptx_beat    (fifo_ptx_beat),
      .fifo_ptx_beat_idx(fifo_ptx_beat_idx),
      .fifo_ptx_flit_avail(fifo_ptx_flit_avail),
      .phy_tx_data      (phy_tx_data),
      .phy_tx_valid     (phy_tx_valid)
  );

  lbn_phy_rx #(
      .LANE_REPAIR_EN(LANE_REPAIR_EN)
  ) u_phy_rx (
      .clk                (clk_rx),
      .rst_n              (rx_rst_n),
      .tc_ptx_ctrl        (tc_ptx_ctrl),
      .prx_tc_stat        (prx_tc_stat),
      .phy_rx_data        (phy_rx_data),
      .phy_rx_valid       (phy_rx_valid),
      .prx_fifo_valid     (prx_fifo_valid),
      .fifo_prx_ready     (fifo_prx_ready),
      .prx_fifo_beat      (prx_fifo_beat),
      .prx_fifo_crc_ok    (prx_fifo_crc_ok),
      .fifo_prx_flit_space(fifo_prx_flit_space)
  );

  lbn_train_ctrl #(
      .LANE_REPAIR_EN(LANE_REPAIR_EN)
  ) u_train_ctrl (
      .clk               (clk_core),
      .rst_n             (core_rst_n),
      .tc_ptx_ctrl       (tc_ptx_ctrl),
      .ptx_tc_stat       (ptx_tc_stat),
      .prx_tc_stat       (prx_tc_stat),
      .lrx_tc_retrain_req(lrx_tc_retrain_req),
      .lrx_tc_far_retrain(lrx_tc_far_retrain),
      .ltx_tc_retrain_req(ltx_tc_retrain_req),
      .tc_link_up        (tc_link_up),
      .tc_link_reset     (tc_link_reset),
      .tc_ltx_replay_req (tc_ltx_replay_req),
      .tc_rg_status      (tc_rg_status),
      .tc_rg_far_retrain_count(tc_rg_far_retrain_count)
  );

  // receive side
  lbn_deframer u_deframer (
      .clk              (clk_core),
      .rst_n            (core_rst_n),
      .link_reset       (tc_link_reset),
      .hs_ctrl          (hs_ctrl),
      .lrx_dfr_valid    (lrx_dfr_valid),
      .lrx_dfr_beat     (lrx_dfr_beat),
      .lrx_dfr_beat_idx (lrx_dfr_beat_idx),
      .dfr_eg_data_valid(dfr_eg_data_valid),
      .dfr_eg_data_class(dfr_eg_data_class),
      .dfr_eg_data_count(dfr_eg_data_count),
      .dfr_eg_data      (dfr_eg_data),
      .dfr_eg_hdr_valid (dfr_eg_hdr_valid),
      .dfr_eg_hdr       (dfr_eg_hdr),
      .dfr_eg_abort     (dfr_eg_abort),
      .eg_dfr_ready     (eg_dfr_ready),
      .dfr_trk_req_valid(dfr_trk_req_valid),
      .dfr_trk_req_host (dfr_trk_req_host),
      .dfr_trk_req_hdr  (dfr_trk_req_hdr),
      .dfr_trk_req_open (dfr_trk_req_open),
      .dfr_trk_req_split(dfr_trk_req_split),
      .trk_dfr_rsp_valid(trk_dfr_rsp_valid),
      .trk_dfr_rsp_match(trk_dfr_rsp_match),
      .trk_dfr_rsp_live (trk_dfr_rsp_live),
      .trk_dfr_rsp_hdr  (trk_dfr_rsp_hdr),
      .dfr_trk_end      (dfr_trk_end),
      .dfr_trk_null_valid(dfr_trk_null_valid),
      .dfr_trk_null_host(dfr_trk_null_host),
      .trk_dfr_cut      (trk_dfr_cut),
      .dfr_cm_rel_valid (dfr_cm_rel_valid),
      .dfr_cm_rel_host  (dfr_cm_rel_host),
      .dfr_cm_rel_class (dfr_cm_rel_class),
      .dfr_cm_rel_slots (dfr_cm_rel_slots),
      .dfr_hs_ctrl_valid(dfr_hs_ctrl_valid),
      .dfr_hs_ctrl      (dfr_hs_ctrl),
      .dfr_mg_valid     (dfr_mg_valid),
      .dfr_mg_msg       (dfr_mg_msg),
      .dfr_proto_err    (dfr_rg_proto_err)
  );

  lbn_cpl_tracker u_cpl_tracker (
      .clk                   (clk_core),
      .rst_n                 (core_rst_n),
      .link_reset            (tc_link_reset),
      .cfg_timeout           (cfg.cpl_timeout),
      .cfg_expired_limit     (cfg.expired_limit),
      .cfg_test_time         (cfg.trk_test_time),
      .hs_ctrl               (hs_ctrl),
      .ing_trk_alloc_valid   (ing_trk_alloc_valid),
      .ing_trk_alloc         (ing_trk_alloc),
      .trk_ing_alloc_idx     (trk_ing_alloc_idx),
      .trk_ing_free_count    (trk_ing_free_count),
      .arb_trk_grant_valid   (arb_trk_grant_valid),
      .arb_trk_grant_host    (arb_trk_grant_host),
      .arb_trk_grant_idx     (arb_trk_grant_idx),
      .arb_trk_grant_hdr     (arb_trk_grant_hdr),
      .arb_trk_grant_slots   (arb_trk_grant_slots),
      .arb_trk_discard_valid (arb_trk_discard_valid),
      .arb_trk_discard_host  (arb_trk_discard_host),
      .arb_trk_discard_idx   (arb_trk_discard_idx),
      .trk_arb_expired       (trk_arb_expired),
      .dfr_trk_req_valid     (dfr_trk_req_valid),
      .dfr_trk_req_host      (dfr_trk_req_host),
      .dfr_trk_req_hdr       (dfr_trk_req_hdr),
      .dfr_trk_req_open      (dfr_trk_req_open),
      .dfr_trk_req_split     (dfr_trk_req_split),
      .trk_dfr_rsp_valid     (trk_dfr_rsp_valid),
      .trk_dfr_rsp_match     (trk_dfr_rsp_match),
      .trk_dfr_rsp_live      (trk_dfr_rsp_live),
      .trk_dfr_rsp_hdr       (trk_dfr_rsp_hdr),
      .dfr_trk_end           (dfr_trk_end),
      .dfr_trk_null_valid    (dfr_trk_null_valid),
      .dfr_trk_null_host     (dfr_trk_null_host),
      .trk_dfr_cut           (trk_dfr_cut),
      .trk_eg_ca_valid       (trk_eg_ca_valid),
      .eg_trk_ca_ready       (eg_trk_ca_ready),
      .trk_eg_ca_hdr         (trk_eg_ca_hdr),
      .trk_eg_ca_idx         (trk_eg_ca_idx),
      .trk_eg_ca_follows     (trk_eg_ca_follows),
      .trk_cm_unreserve_valid(trk_cm_unreserve_valid),
      .trk_cm_unreserve_host (trk_cm_unreserve_host),
      .trk_cm_unreserve_hdr  (trk_cm_unreserve_hdr),
      .trk_cm_unreserve_slots(trk_cm_unreserve_slots),
      .trk_hs_sent_empty     (trk_hs_sent_empty),
      .trk_hs_expired_over   (trk_hs_expired_over),
      .trk_hs_quarantined    (trk_hs_quarantined),
      .trk_rg_event          (trk_rg_event),
      .trk_rg_log_hdr        (trk_rg_log_hdr)
  );

  // control plane
  lbn_host_state u_host_state (
      .clk               (clk_core),
      .rst_n             (core_rst_n),
      .link_up           (tc_link_up),
      .link_reset        (tc_link_reset),
      .cfg_drain_time    (cfg.drain_time),
      .host_link_up      (host_link_up_q),
      .host_hot_reset    (host_hot_reset_q),
      .host_far_link_up  (host_far_link_up),
      .host_far_hot_reset(host_far_hot_reset),
      .hs_ctrl           (hs_ctrl),
      .hs_stat           (hs_stat),
      .ing_hs_np_owed    (ing_hs_np_owed),
      .hs_ing_abandon    (hs_ing_abandon),
      .dfr_hs_ctrl_valid (dfr_hs_ctrl_valid),
      .dfr_hs_ctrl       (dfr_hs_ctrl),
      .hs_pk_ctrl_valid  (hs_pk_ctrl_valid),
      .pk_hs_ctrl_ready  (pk_hs_ctrl_ready),
      .hs_pk_ctrl        (hs_pk_ctrl),
      .rg_hs_quiesce_req (rg_hs_quiesce_req),
      .hs_rg_state       (hs_rg_state)
  );

  lbn_regs u_regs (
      .clk                (clk_core),
      .rst_n              (core_rst_n),
      .psel               (psel),
      .penable            (penable),
      .pwrite             (pwrite),
      .paddr              (paddr),
      .pwdata             (pwdata),
      .pstrb              (pstrb),
      .pprot              (pprot),
      .prdata             (prdata),
      .pready             (pready),
      .pslverr            (pslverr),
      .irq                (irq),
      .host_err_irq       (host_err_irq),
      .cfg                (cfg),
      .cfg_ing_ring       (cfg_ing_ring),
      .cfg_egr_ring       (cfg_egr_ring),
      .flit_boundary      (ltx_flit_boundary),
      .hs_ctrl            (hs_ctrl),
      .rg_hs_quiesce_req  (rg_hs_quiesce_req),
      .hs_rg_state        (hs_rg_state),
      .rg_tc_retrain_req  (rg_tc_retrain_req),
      .tc_rg_status       (tc_rg_status),
      .tc_rg_far_retrain_count(tc_rg_far_retrain_count),
      .ing_rg_event       (ing_rg_event),
      .ing_rg_log_hdr     (ing_rg_log_hdr),
      .ing_rg_late_beat   (ing_rg_late_beat),
      .trk_rg_event       (trk_rg_event),
      .trk_rg_log_hdr     (trk_rg_log_hdr),
      .lrx_rg_event       (lrx_rg_event),
      .dfr_rg_proto_err   (dfr_rg_proto_err),
      .ltx_rg_replay      (ltx_rg_replay),
      .rg_mg_req_valid    (rg_mg_req_valid),
      .mg_rg_req_ready    (mg_rg_req_ready),
      .rg_mg_req_write    (rg_mg_req_write),
      .rg_mg_req_addr     (rg_mg_req_addr),
      .rg_mg_req_wdata    (rg_mg_req_wdata),
      .rg_mg_req_strb     (rg_mg_req_strb),
      .mg_rg_rsp_valid    (mg_rg_rsp_valid),
      .mg_rg_rsp_rdata    (mg_rg_rsp_rdata),
      .mg_rg_rsp_err      (mg_rg_rsp_err),
      .mg_rg_tgt_valid    (mg_rg_tgt_valid),
      .rg_mg_tgt_ready    (rg_mg_tgt_ready),
      .mg_rg_tgt_write    (mg_rg_tgt_write),
      .mg_rg_tgt_addr     (mg_rg_tgt_addr),
      .mg_rg_tgt_wdata    (mg_rg_tgt_wdata),
      .mg_rg_tgt_strb     (mg_rg_tgt_strb),
      .rg_mg_tgt_rsp_valid(rg_mg_tgt_rsp_valid),
      .rg_mg_tgt_rsp_rdata(rg_mg_tgt_rsp_rdata),
      .rg_mg_tgt_rsp_err  (rg_mg_tgt_rsp_err)
  );

  lbn_mgmt u_mgmt (
      .clk                (clk_core),
      .rst_n              (core_rst_n),
      .link_up            (tc_link_up),
      .link_reset         (tc_link_reset),
      .cfg_retry_timer    (cfg.replay_timer),
      .rg_mg_req_valid    (rg_mg_req_valid),
      .mg_rg_req_ready    (mg_rg_req_ready),
      .rg_mg_req_write    (rg_mg_req_write),
      .rg_mg_req_addr     (rg_mg_req_addr),
      .rg_mg_req_wdata    (rg_mg_req_wdata),
      .rg_mg_req_strb     (rg_mg_req_strb),
      .mg_rg_rsp_valid    (mg_rg_rsp_valid),
      .mg_rg_rsp_rdata    (mg_rg_rsp_rdata),
      .mg_rg_rsp_err      (mg_rg_rsp_err),
      .mg_rg_tgt_valid    (mg_rg_tgt_valid),
      .rg_mg_tgt_ready    (rg_mg_tgt_ready),
      .mg_rg_tgt_write    (mg_rg_tgt_write),
      .mg_rg_tgt_addr     (mg_rg_tgt_addr),
      .mg_rg_tgt_wdata    (mg_rg_tgt_wdata),
      .mg_rg_tgt_strb     (mg_rg_tgt_strb),
      .rg_mg_tgt_rsp_valid(rg_mg_tgt_rsp_valid),
      .rg_mg_tgt_rsp_rdata(rg_mg_tgt_rsp_rdata),
      .rg_mg_tgt_rsp_err  (rg_mg_tgt_rsp_err),
      .dfr_mg_valid       (dfr_mg_valid),
      .dfr_mg_msg         (dfr_mg_msg),
      .mg_pk_valid        (mg_pk_valid),
      .pk_mg_ready        (pk_mg_ready),
      .mg_pk_msg          (mg_pk_msg),
      .cm_mg_credit_ok    (cm_mg_credit_ok),
      .mg_cm_req_sent     (mg_cm_req_sent),
      .mg_cm_req_freed    (mg_cm_req_freed)
  );

endmodule
