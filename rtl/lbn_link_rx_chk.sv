module lbn_link_rx_chk
  import lbn_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       link_reset,
    input logic                       tc_link_up,
    input logic        [        15:0] cfg_ack_coalesce,
    input logic        [         7:0] cfg_crc_retrain_limit,
    input logic                       fifo_lrx_valid,
    input logic                       lrx_fifo_ready,
    input logic        [   BeatW-1:0] fifo_lrx_beat,
    input logic                       fifo_lrx_crc_ok,
    input logic        [BeatIdxW-1:0] fifo_lrx_beat_idx,
    input logic                       lrx_dfr_valid,
    input logic        [   BeatW-1:0] lrx_dfr_beat,
    input logic        [BeatIdxW-1:0] lrx_dfr_beat_idx,
    input lrx_ltx_t                   lrx_ltx,
    input logic                       lrx_cm_upd_valid,
    input credit_upd_t [         1:0] lrx_cm_upd,
    input logic                       lrx_tc_retrain_req,
    input logic                       lrx_tc_far_retrain,
    input link_event_t                lrx_rg_event
);

  // first edge skipped, flops still hold their random start values
  bit clk_armed_q = 1'b0;

  always @(posedge clk) clk_armed_q <= 1'b1;

  localparam logic [BeatIdxW-1:0] LastBeat = BeatIdxW'(FlitBeats - 1);

  flit_hdr_t            delivered_header;
  logic      [SeqW-1:0] delivered_seq_q;

  assign delivered_header = flit_hdr_t'(lrx_dfr_beat[SlotW-1:0]);

  // last sequence number handed to the deframer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delivered_seq_q <= '1;
    end else if (link_reset) begin
      delivered_seq_q <= '1;
    end else if (lrx_dfr_valid && (lrx_dfr_beat_idx == '0)) begin
      delivered_seq_q <= delivered_header.seq;
    end
  end

  m_whole_flits :
  assume property (@(posedge clk) disable iff (!rst_n)
      fifo_lrx_valid && (fifo_lrx_beat_idx != LastBeat) |=>
      fifo_lrx_valid && (fifo_lrx_beat_idx == $past(
      fifo_lrx_beat_idx
  ) + 1'b1));
  m_inputs_known :
  assume property (@(posedge clk) disable iff (!rst_n) !$isunknown({link_reset, fifo_lrx_valid}));

  a_always_ready :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) lrx_fifo_ready);
  a_accepted_seq_in_order :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || link_reset)
      lrx_dfr_valid && (lrx_dfr_beat_idx == '0) |->
      (delivered_header.kind == FLIT_DATA) && (delivered_header.seq == delivered_seq_q + 1'b1));
  a_delivery_back_to_back :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || link_reset)
      lrx_dfr_valid && (lrx_dfr_beat_idx != LastBeat) |=>
      lrx_dfr_valid && (lrx_dfr_beat_idx == $past(
      lrx_dfr_beat_idx
  ) + 1'b1));
  a_ack_matches_delivery :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || link_reset)
      lrx_dfr_valid && (lrx_dfr_beat_idx == '0) |-> lrx_ltx.local_ack_seq == delivered_header.seq);
  a_nak_due_sets_nak :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) lrx_ltx.nak_due |-> lrx_ltx.local_nak);
  a_replay_with_nak :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) lrx_rg_event.replay |->
      lrx_ltx.nak_valid);
  a_far_retrain_while_up :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) lrx_tc_far_retrain |-> $past(
      tc_link_up
  ));
  a_outputs_known :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) !$isunknown(
      {lrx_dfr_valid, lrx_ltx, lrx_cm_upd_valid, lrx_tc_retrain_req}
  ));

endmodule

bind lbn_link_rx lbn_link_rx_chk u_chk (.*);
