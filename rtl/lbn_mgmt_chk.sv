module lbn_mgmt_chk
  import lbn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        link_up,
    input logic        link_reset,
    input logic [15:0] cfg_retry_timer,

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
    input logic                rg_mg_tgt_rsp_err,

    input logic      dfr_mg_valid,
    input mgmt_msg_t dfr_mg_msg,
    input logic      mg_pk_valid,
    input logic      pk_mg_ready,
    input mgmt_msg_t mg_pk_msg,

    input logic cm_mg_credit_ok,
    input logic mg_cm_req_sent,
    input logic mg_cm_req_freed,

    input logic tgt_push,
    input logic tgt_push_ready,
    input logic rq_rsp_match
);

  // first edge skipped, flops still hold their random start values
  bit clk_armed_q = 1'b0;

  always @(posedge clk) clk_armed_q <= 1'b1;

  localparam int ElapsedW = 20;

  logic                open_q;
  logic                tgt_open_q;
  logic                sent_q;
  logic                reset_seen_q;
  logic [ElapsedW-1:0] elapsed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q     <= 1'b0;
      tgt_open_q <= 1'b0;
    end else begin
      if (rg_mg_req_valid && mg_rg_req_ready) begin
        open_q <= 1'b1;
      end else if (mg_rg_rsp_valid) begin
        open_q <= 1'b0;
      end
      if (mg_rg_tgt_valid && rg_mg_tgt_ready) begin
        tgt_open_q <= 1'b1;
      end else if (rg_mg_tgt_rsp_valid) begin
        tgt_open_q <= 1'b0;
      end
    end
  end

  // time since the first copy of the open access was sent
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q       <= 1'b0;
      reset_seen_q <= 1'b0;
      elapsed_q    <= '0;
    end else if (rg_mg_req_valid && mg_rg_req_ready) begin
      sent_q       <= 1'b0;
      reset_seen_q <= link_reset;
      elapsed_q    <= '0;
    end else begin
      if (mg_cm_req_sent) begin
        sent_q <= 1'b1;
      end
      if (link_reset) begin
        reset_seen_q <= 1'b1;
      end
      if (sent_q && (elapsed_q != '1)) begin
        elapsed_q <= elapsed_q + 1'b1;
      end
    end
  end

  // requester
  a_no_early_error :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      mg_rg_rsp_valid && mg_rg_rsp_err && sent_q && !reset_seen_q && !$past(
      rq_rsp_match
  ) |-> elapsed_q >= ElapsedW'(5 * 32'(cfg_retry_timer)));
  a_one_response :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) mg_rg_rsp_valid |-> open_q);
  a_no_accept_while_open :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      open_q && !mg_rg_rsp_valid |-> !mg_rg_req_ready);
  a_sent_with_credit :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) mg_cm_req_sent |-> $past(
      cm_mg_credit_ok
  ));
  a_sent_pulse :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) mg_cm_req_sent |=> !mg_cm_req_sent);

  // slot handshake toward the packer
  a_slot_hold :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      mg_pk_valid && !pk_mg_ready && !link_reset |=> mg_pk_valid && $stable(
      mg_pk_msg
  ));
  a_valid_known :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) !$isunknown(mg_pk_valid));
  a_slot_known :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) mg_pk_valid |-> !$isunknown(
      mg_pk_msg
  ));

  // target
  a_buffer_room :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) tgt_push |-> tgt_push_ready);
  a_tgt_hold :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      mg_rg_tgt_valid && !rg_mg_tgt_ready |=> mg_rg_tgt_valid &&
      $stable(
      {mg_rg_tgt_write, mg_rg_tgt_addr, mg_rg_tgt_wdata, mg_rg_tgt_strb}
  ));
  a_tgt_one_open :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) tgt_open_q |-> !mg_rg_tgt_valid);
  m_tgt_rsp_when_open :
  assume property (@(posedge clk) disable iff (!rst_n) rg_mg_tgt_rsp_valid |-> tgt_open_q);

endmodule

bind lbn_mgmt lbn_mgmt_chk u_chk (.*);
