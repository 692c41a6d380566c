module lbn_regs_chk
  import lbn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                psel,
    input logic                penable,
    input logic                pwrite,
    input logic [ApbAddrW-1:0] paddr,
    input logic [ApbDataW-1:0] pwdata,
    input logic [         3:0] pstrb,
    input logic [         2:0] pprot,
    input logic [ApbDataW-1:0] prdata,
    input logic                pready,
    input logic                pslverr,
    input logic                irq,
    input logic [NumHosts-1:0] host_err_irq,

    input lbn_cfg_t                 cfg,
    input ring_cfg_t [NumHosts-1:0] cfg_ing_ring,
    input ring_cfg_t [NumHosts-1:0] cfg_egr_ring,
    input logic                     flit_boundary,

    input host_ctrl_t  [NumHosts-1:0]      hs_ctrl,
    input logic        [NumHosts-1:0]      rg_hs_quiesce_req,
    input logic        [NumHosts-1:0][1:0] hs_rg_state,
    input logic                            rg_tc_retrain_req,
    input phy_status_t                     tc_rg_status,

    input ing_event_t  [NumHosts-1:0] ing_rg_event,
    input tlp_hdr_t    [NumHosts-1:0] ing_rg_log_hdr,
    input trk_event_t  [NumHosts-1:0] trk_rg_event,
    input tlp_hdr_t                   trk_rg_log_hdr,
    input link_event_t                lrx_rg_event,
    input logic                       ltx_rg_replay,

    input logic                rg_mg_req_valid,
    input logic                mg_rg_req_ready,
    input logic                rg_mg_req_write,
    input logic [ApbAddrW-1:0] rg_mg_req_addr,
    input logic [ApbDataW-1:0] rg_mg_req_wdata,
    input logic [         3:0] rg_mg_req_strb,
    input logic                mg_rg_rsp_valid,
    input logic [ApbDataW-1:0] mg_rg_rsp_rdata,
    input logic                mg_rg_rsp_err,

    input logic                mg_rg_tgt_valid,
    input logic                rg_mg_tgt_ready,
    input logic                mg_rg_tgt_write,
    input logic [ApbAddrW-1:0] mg_rg_tgt_addr,
    input logic [ApbDataW-1:0] mg_rg_tgt_wdata,
    input logic [         3:0] mg_rg_tgt_strb,
    input logic                rg_mg_tgt_rsp_valid,
    input logic [ApbDataW-1:0] rg_mg_tgt_rsp_rdata,
    input logic                rg_mg_tgt_rsp_err
);

  // first edge skipped, flops still hold their random start values
  bit clk_armed_q = 1'b0;

  always @(posedge clk) clk_armed_q <= 1'b1;

  logic remote_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remote_open_q <= 1'b0;
    end else if (rg_mg_req_valid && mg_rg_req_ready) begin
      remote_open_q <= 1'b1;
    end else if (mg_rg_rsp_valid) begin
      remote_open_q <= 1'b0;
    end
  end

  // apb master rules
  m_penable_after_setup :
  assume property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);
  m_addr_from_setup :
  assume property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> $stable(paddr));
  m_hold_in_access :
  assume property (@(posedge clk) disable iff (!rst_n)
      psel && penable && !pready |=> psel && penable && $stable(
      {pwrite, paddr, pwdata, pstrb}
  ));

  // apb slave rules
  a_no_ready_in_reset :
  assert property (@(posedge clk) disable iff (!clk_armed_q) !rst_n |-> !pready);
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) pready |-> psel && penable);
  a_ready_pulse :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) pready |=> !pready);
  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) pslverr |-> pready);
  a_read_data_known :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) pready && !pwrite |-> !$isunknown(
      {prdata, pslverr}
  ));

  // remote request toward the management channel
  a_req_hold :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      rg_mg_req_valid && !mg_rg_req_ready |=> rg_mg_req_valid &&
      $stable(
      {rg_mg_req_write, rg_mg_req_addr, rg_mg_req_wdata, rg_mg_req_strb}
  ));
  a_req_local_half :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      rg_mg_req_valid |-> !rg_mg_req_addr[RemoteWindowBit]);
  a_req_one_open :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) remote_open_q |-> !rg_mg_req_valid);
  m_rsp_when_open :
  assume property (@(posedge clk) disable iff (!rst_n) mg_rg_rsp_valid |-> remote_open_q);

  // target access from the far die
  a_tgt_rsp_after_grant :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) rg_mg_tgt_rsp_valid == $past(
      mg_rg_tgt_valid && rg_mg_tgt_ready
  ));
  a_tgt_ready_needs_valid :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) rg_mg_tgt_ready |-> mg_rg_tgt_valid);

  // shadow commit
  a_cfg_at_boundary :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) !$stable(
      cfg
  ) |-> $past(
      flit_boundary
  ));

  for (genvar h = 0; h < NumHosts; h++) begin : g_host
    a_ring_at_reinit :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) !$stable(
        cfg_ing_ring[h]
    ) || !$stable(
        cfg_egr_ring[h]
    ) |-> hs_ctrl[h].reinit || $past(
        hs_ctrl[h].reinit
    ));
    a_quiesce_from_up :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
        rg_hs_quiesce_req[h] |-> $past(hs_rg_state[h]) == 2'd1);
  end

endmodule

bind lbn_regs lbn_regs_chk u_chk (.*);
