module lbn_credit_mgr_chk
  import lbn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic link_reset,

    input host_ctrl_t [NumHosts-1:0] hs_ctrl,
    input ring_cfg_t  [NumHosts-1:0] cfg_egr_ring,
    input logic       [        15:0] cfg_credit_refresh,

    input logic              lrx_cm_upd_valid,
    input credit_upd_t [1:0] lrx_cm_upd,

    input logic                  arb_cm_grant_valid,
    input logic [     HostW-1:0] arb_cm_grant_host,
    input logic [    ClassW-1:0] arb_cm_grant_class,
    input logic [DataSlotsW-1:0] arb_cm_grant_slots,
    input logic [  RingHdrW-1:0] arb_cm_resv_hdr,
    input logic [   RingSlotW:0] arb_cm_resv_slots,

    input logic [NumHosts-1:0][NumClasses-1:0][ CredHdrW-1:0] cm_arb_hdr_avail,
    input logic [NumHosts-1:0][NumClasses-1:0][CredDataW-1:0] cm_arb_data_avail,
    input logic [NumHosts-1:0][  RingHdrW-1:0]                cm_arb_cpl_hdr_avail,
    input logic [NumHosts-1:0][   RingSlotW:0]                cm_arb_cpl_data_avail,

    input logic [NumHosts-1:0][         7:0] ing_cm_np_promised,
    input logic [NumHosts-1:0]               ing_cm_np_write,
    input logic [NumHosts-1:0][RingHdrW-1:0] cm_ing_cpl_hdr_free,

    input logic [NumHosts-1:0][RingHdrW-1:0] eg_cm_cpl_free_hdr,
    input logic [NumHosts-1:0][ RingSlotW:0] eg_cm_cpl_free_data,

    input logic                trk_cm_unreserve_valid,
    input logic [   HostW-1:0] trk_cm_unreserve_host,
    input logic [RingHdrW-1:0] trk_cm_unreserve_hdr,
    input logic [ RingSlotW:0] trk_cm_unreserve_slots,

    input logic [NumHosts-1:0]                 eg_cm_rel_valid,
    input logic [NumHosts-1:0][    ClassW-1:0] eg_cm_rel_class,
    input logic [NumHosts-1:0][DataSlotsW-1:0] eg_cm_rel_slots,

    input logic                  dfr_cm_rel_valid,
    input logic [     HostW-1:0] dfr_cm_rel_host,
    input logic [    ClassW-1:0] dfr_cm_rel_class,
    input logic [DataSlotsW-1:0] dfr_cm_rel_slots,

    input credit_upd_t [1:0] cm_ltx_upd,
    input logic              ltx_cm_upd_taken,

    input logic cm_mg_credit_ok,
    input logic mg_cm_req_sent,
    input logic mg_cm_req_freed
);

  // first edge skipped, flops still hold their random start values
  bit clk_armed_q = 1'b0;

  always @(posedge clk) clk_armed_q <= 1'b1;

  localparam int CountW = 16;

  // reservations rebuilt from the ports
  logic [NumHosts-1:0][CountW-1:0] resv_hdr_q;
  logic [NumHosts-1:0][CountW-1:0] resv_slots_q;
  logic [NumHosts-1:0][CountW-1:0] resv_hdr_add;
  logic [NumHosts-1:0][CountW-1:0] resv_slots_add;
  logic [NumHosts-1:0]             unreserve_here;

  always_comb begin
    for (int h = 0; h < NumHosts; h++) begin
      resv_hdr_add[h]   = resv_hdr_q[h] + CountW'(ing_cm_np_write[h]);
      resv_slots_add[h] = resv_slots_q[h];
      if (arb_cm_grant_valid && (arb_cm_grant_host == HostW'(h))) begin
        resv_hdr_add[h]   = resv_hdr_add[h] + CountW'(arb_cm_resv_hdr);
        resv_slots_add[h] = resv_slots_add[h] + CountW'(arb_cm_resv_slots);
      end
      unreserve_here[h] = trk_cm_unreserve_valid && (trk_cm_unreserve_host == HostW'(h));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resv_hdr_q   <= '0;
      resv_slots_q <= '0;
    end else if (link_reset) begin
      resv_hdr_q   <= '0;
      resv_slots_q <= '0;
    end else begin
      for (int h = 0; h < NumHosts; h++) begin
        resv_hdr_q[h] <= resv_hdr_add[h] - (unreserve_here[h] ? CountW'(trk_cm_unreserve_hdr) : '0);
        resv_slots_q[h] <= resv_slots_add[h] -
            (unreserve_here[h] ? CountW'(trk_cm_unreserve_slots) : '0);
      end
    end
  end

  // count that a later NP credit may spend, from the inputs of the cycle the ingress figure is
  // formed in
  logic [NumHosts-1:0][CountW:0] ing_settled;

  always_comb begin
    for (int h = 0; h < NumHosts; h++) begin
      ing_settled[h] = (CountW + 1)'(eg_cm_cpl_free_hdr[h]) - (CountW + 1)'(resv_hdr_add[h])
          + (unreserve_here[h] ? (CountW + 1)'(trk_cm_unreserve_hdr) : '0)
          - (CountW + 1)'(ing_cm_np_promised[h]);
    end
  end

  for (genvar h = 0; h < NumHosts; h++) begin : g_host
    // The ingress gives a later NP credit only on a nonzero figure, so every such credit leaves
    // the completions of the largest read and one header unspoken.
    a_read_spare :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || link_reset)
        (cm_ing_cpl_hdr_free[h] != '0) |->
        !$past(
        ing_settled[h][CountW]
    ) && ($past(
        ing_settled[h]
    ) > (CountW + 1)'(CplHdrReadSpare)));

    a_reservation_within_ring :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || link_reset)
        (resv_hdr_q[h] <= CountW'(cfg_egr_ring[h].hdr_size[CLASS_CPL])) &&
        (resv_slots_q[h] <= CountW'(cfg_egr_ring[h].data_size[CLASS_CPL])));

    // the ingress reloads its opening credits while the host is down, whatever is reserved
    a_promise_within_ring :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || link_reset)
        hs_ctrl[h].up |->
        (resv_hdr_q[h] + CountW'(ing_cm_np_promised[h]) <=
         CountW'(cfg_egr_ring[h].hdr_size[CLASS_CPL])));
    a_unreserve_covered :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || link_reset)
        unreserve_here[h] |-> (CountW'(trk_cm_unreserve_hdr) <= resv_hdr_add[h]) &&
        (CountW'(trk_cm_unreserve_slots) <= resv_slots_add[h]));
    a_cpl_avail_within_free :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || link_reset)
        (cm_arb_cpl_hdr_avail[h] <= $past(
        eg_cm_cpl_free_hdr[h]
    )) && (cm_arb_cpl_data_avail[h] <= $past(
        eg_cm_cpl_free_data[h]
    )));

    // a muted host neither sends an update nor holds credit
    a_mute_silent :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || link_reset) $past(
        hs_ctrl[h].credit_mute
    ) |-> !(cm_ltx_upd[0].valid && (cm_ltx_upd[0].chan == CredChanW'(h))) &&
        !(cm_ltx_upd[1].valid && (cm_ltx_upd[1].chan == CredChanW'(h))));
    a_mute_no_credit :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || link_reset) $past(
        hs_ctrl[h].credit_mute
    ) |-> (cm_arb_hdr_avail[h] == '0) && (cm_arb_data_avail[h] == '0));
  end

  a_update_fields :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || link_reset)
      ltx_cm_upd_taken && cm_ltx_upd[0].valid && cm_ltx_upd[1].valid |->
      (cm_ltx_upd[0].chan <= CredChanW'(CredChanMgmt)) &&
      (cm_ltx_upd[1].chan <= CredChanW'(CredChanMgmt)) &&
      (cm_ltx_upd[0].tlp_class < ClassW'(NumClasses)) &&
      (cm_ltx_upd[1].tlp_class < ClassW'(NumClasses)));
  a_distinct_fields :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || link_reset)
      ltx_cm_upd_taken && cm_ltx_upd[0].valid && cm_ltx_upd[1].valid |->
      {cm_ltx_upd[0].chan, cm_ltx_upd[0].tlp_class} != {cm_ltx_upd[1].chan, cm_ltx_upd[1].tlp_class});
  a_mgmt_credit :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || link_reset)
      mg_cm_req_sent |-> cm_mg_credit_ok);

endmodule

bind lbn_credit_mgr lbn_credit_mgr_chk u_chk (.*);
