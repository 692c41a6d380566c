module lbn_cpl_tracker_chk
  import lbn_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      link_reset,
    input logic       [NumHosts-1:0][       TsW-1:0] cfg_timeout,
    input logic       [         9:0]                 cfg_expired_limit,
    input host_ctrl_t [NumHosts-1:0]                 hs_ctrl,
    input logic       [NumHosts-1:0]                 ing_trk_alloc_valid,
    input trk_alloc_t [NumHosts-1:0]                 ing_trk_alloc,
    input logic       [NumHosts-1:0][   TrkIdxW-1:0] trk_ing_alloc_idx,
    input logic       [NumHosts-1:0][     TrkIdxW:0] trk_ing_free_count,
    input logic                                      arb_trk_grant_valid,
    input logic       [   HostW-1:0]                 arb_trk_grant_host,
    input logic       [ TrkIdxW-1:0]                 arb_trk_grant_idx,
    input logic       [RingHdrW-1:0]                 arb_trk_grant_hdr,
    input logic       [ RingSlotW:0]                 arb_trk_grant_slots,
    input logic                                      arb_trk_discard_valid,
    input logic       [   HostW-1:0]                 arb_trk_discard_host,
    input logic       [ TrkIdxW-1:0]                 arb_trk_discard_idx,
    input logic       [NumHosts-1:0][TrkEntries-1:0] trk_arb_expired,
    input logic                                      dfr_trk_req_valid,
    input logic       [   HostW-1:0]                 dfr_trk_req_host,
    input tlp_hdr_t                                  dfr_trk_req_hdr,
    input logic                                      dfr_trk_req_open,
    input logic                                      dfr_trk_req_split,
    input logic                                      dfr_trk_null_valid,
    input logic                                      trk_dfr_rsp_valid,
    input logic                                      trk_dfr_rsp_match,
    input logic                                      trk_dfr_rsp_live,
    input tlp_hdr_t                                  trk_dfr_rsp_hdr,
    input logic       [NumHosts-1:0]                 trk_eg_ca_valid,
    input logic       [NumHosts-1:0]                 eg_trk_ca_ready,
    input tlp_hdr_t   [NumHosts-1:0]                 trk_eg_ca_hdr,
    input logic       [NumHosts-1:0][   TrkIdxW-1:0] trk_eg_ca_idx,
    input logic                                      trk_cm_unreserve_valid,
    input logic       [   HostW-1:0]                 trk_cm_unreserve_host,
    input logic       [RingHdrW-1:0]                 trk_cm_unreserve_hdr,
    input logic       [ RingSlotW:0]                 trk_cm_unreserve_slots,
    input logic       [NumHosts-1:0]                 trk_hs_sent_empty,
    input logic       [NumHosts-1:0]                 trk_hs_expired_over,
    input trk_event_t [NumHosts-1:0]                 trk_rg_event,
    input tlp_hdr_t                                  trk_rg_log_hdr,
    input logic       [NumHosts-1:0]                 arb_grant_valid_q
);

  // first edge skipped, flops still hold their random start values
  bit clk_armed_q = 1'b0;

  always @(posedge clk) clk_armed_q <= 1'b1;

  // lookups answer after exactly two cycles
  a_rsp_latency :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) trk_dfr_rsp_valid == $past(
      dfr_trk_req_valid, 2
  ));

  // one prefix per beat, so a nullify marker never meets a lookup
  a_null_alone :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      !(dfr_trk_req_valid && dfr_trk_null_valid));

  a_split_is_open :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      dfr_trk_req_valid && dfr_trk_req_split |-> dfr_trk_req_open);

  a_live_matched :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      trk_dfr_rsp_live |-> trk_dfr_rsp_valid && trk_dfr_rsp_match);

  a_match_tag_range :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) $past(
      dfr_trk_req_valid, 2
  ) && !($past(
      dfr_trk_req_hdr[23], 2
  ) ^ $past(
      dfr_trk_req_hdr[19], 2
  )) |-> !trk_dfr_rsp_match);

  logic [NumHosts-1:0][TrkEntries-1:0] expired_seen_q;

  always_ff @(posedge clk) expired_seen_q <= trk_arb_expired;

  for (genvar h = 0; h < NumHosts; h++) begin : g_host
    a_free_count_max :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
        trk_ing_free_count[h] <= (TrkIdxW + 1)'(TrkEntries));

    a_alloc_when_free :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
        ing_trk_alloc_valid[h] |-> trk_ing_free_count[h] != '0);

    a_ca_stable :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || link_reset || hs_ctrl[h].local_down)
        trk_eg_ca_valid[h] && !eg_trk_ca_ready[h] |=> trk_eg_ca_valid[h] && $stable(
        trk_eg_ca_hdr[h]
    ) && $stable(
        trk_eg_ca_idx[h]
    ));

    // the entry of the abort at the port is not handed out again
    a_alloc_not_at_port :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
        ing_trk_alloc_valid[h] && trk_eg_ca_valid[h] |-> trk_ing_alloc_idx[h] != trk_eg_ca_idx[h]);

    a_ca_is_abort :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
        trk_eg_ca_valid[h] |-> trk_eg_ca_hdr[h][47:45] == CplStatusCa);

    // The bit may rise in the grant cycle itself, since it rises when the timeout is decided.
    // The expire operation then comes after the registered grant is applied.
    a_no_grant_of_expired :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
        arb_trk_grant_valid && (arb_trk_grant_host == HostW'(h))
        |-> !expired_seen_q[h][arb_trk_grant_idx]);

    // the host is down long before its clear, so no grant is left to lose there
    a_no_grant_at_clear :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
        arb_grant_valid_q[h] |-> !hs_ctrl[h].local_down);
  end

endmodule

bind lbn_cpl_tracker lbn_cpl_tracker_chk u_chk (.*);
