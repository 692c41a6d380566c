module lbn_link_tx_chk
  import lbn_pkg::*;
#(
    parameter  int SEQ_W        = SeqW,
    parameter  int REPLAY_FLITS = ReplayFlits,
    localparam int OutstandingW = $clog2(REPLAY_FLITS + 1)
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    link_reset,
    input logic        [     15:0] cfg_ack_coalesce,
    input logic        [     15:0] cfg_ack_timer,
    input logic        [     15:0] cfg_replay_timer,
    input logic                    tc_link_up,
    input logic                    tc_ltx_replay_req,
    input logic                    rg_retrain_req,
    input logic                    ltx_tc_retrain_req,
    input logic                    pk_ltx_valid,
    input logic                    ltx_pk_ready,
    input logic                    pk_ltx_sof,
    input logic        [BeatW-1:0] pk_ltx_beat,
    input lrx_ltx_t                lrx_ltx,
    input credit_upd_t [      1:0] cm_ltx_upd,
    input logic                    ltx_cm_upd_taken,
    input logic                    ltx_fifo_valid,
    input logic                    fifo_ltx_ready,
    input logic                    fifo_ltx_flit_space,
    input logic        [BeatW-1:0] ltx_fifo_beat,
    input logic                    ltx_flit_boundary,
    input logic                    ltx_rg_replay,

    // internal state
    input logic [       SEQ_W-1:0] acked_seq_q,
    input logic [       SEQ_W-1:0] next_seq_q,
    input logic [       SEQ_W-1:0] far_ack_seq_q,
    input logic                    far_ack_valid_q,
    input logic                    launch_packer,
    input logic [OutstandingW-1:0] outstanding_q,
    input logic                    buf_wr_valid,
    input logic                    buf_rd_valid,
    input logic                    issue_active_q,
    input logic                    issue_packer,
    input logic                    issue_flush_q,
    input logic                    built_valid_q,
    input logic                    beat_fifo_ready,
    input logic                    beat_fifo_valid,
    input logic                    crc_valid,
    input logic                    crc_fifo_ready,
    input logic                    out_active_q,
    input logic [             1:0] out_idx_q,
    input logic                    out_start,
    input logic [             3:0] beat_fifo_count,
    input logic [             1:0] crc_fifo_count,
    input logic [             1:0] ahead_q,
    input logic                    launch_replay,
    input logic [       SEQ_W-1:0] replay_seq_q,
    input logic                    retrain_q,
    input logic [             2:0] retrain_sent_q
);

  // first edge skipped, flops still hold their random start values
  bit clk_armed_q = 1'b0;

  always @(posedge clk) clk_armed_q <= 1'b1;

  // go-back-n resends only flits that are not yet acknowledged
  a_replay_unacked :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      launch_replay |-> (SEQ_W'(replay_seq_q - acked_seq_q - 1'b1)
      < SEQ_W'(next_seq_q - acked_seq_q - 1'b1)));

  localparam logic [1:0] LastBeat = 2'd3;

  logic [       SEQ_W-1:0] acked_prev_q;
  logic [OutstandingW-1:0] outstanding_prev_q;
  logic                    link_reset_prev_q;
  logic [       SEQ_W-1:0] acked_step;

  always_ff @(posedge clk) begin
    acked_prev_q       <= acked_seq_q;
    outstanding_prev_q <= outstanding_q;
    link_reset_prev_q  <= link_reset;
  end

  assign acked_step = acked_seq_q - acked_prev_q;

  // packer side
  m_packer_beats_follow :
  assume property (@(posedge clk) disable iff (!rst_n || link_reset)
      issue_packer && !issue_flush_q |-> pk_ltx_valid && !pk_ltx_sof);
  m_packer_starts_with_sof :
  assume property (@(posedge clk) disable iff (!rst_n || link_reset)
      pk_ltx_valid && ltx_pk_ready && !issue_active_q |-> pk_ltx_sof);
  m_inputs_known :
  assume property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {link_reset, tc_link_up, tc_ltx_replay_req, pk_ltx_valid, fifo_ltx_flit_space}
  ));

  // window and ack release
  a_window_bound :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      outstanding_q <= OutstandingW'(REPLAY_FLITS));
  a_ack_release_in_order :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      !link_reset_prev_q && (acked_seq_q != acked_prev_q) |->
      (acked_step <= SEQ_W'(outstanding_prev_q)) &&
      (outstanding_q <= outstanding_prev_q - OutstandingW'(acked_step) + OutstandingW'(1)));

  // Replay entries by sequence number, stored at launch and released when the
  // acked pointer passes them. The replay release proof checks the same rules
  // at 4-bit sequence numbers.
  localparam int SeqSpan = 1 << SEQ_W;
  localparam int CountW = SEQ_W + 1;

  logic [SeqSpan-1:0] live_q;
  logic [ CountW-1:0] live_count_q;
  logic               restart_prev_q;
  logic               ack_valid_prev_q;
  logic [  SEQ_W-1:0] ack_seq_prev_q;
  logic               ack_in_window_prev_q;
  logic               release_check;
  logic [  SEQ_W-1:0] release_step;
  logic               released_were_live;
  logic               window_live;

  assign release_check = rst_n && !restart_prev_q;
  assign release_step  = release_check ? acked_step : '0;

  always_comb begin
    released_were_live = 1'b1;
    window_live = 1'b1;
    for (int k = 0; k < REPLAY_FLITS; k++) begin
      if (SEQ_W'(k) < release_step) begin
        released_were_live &= live_q[SEQ_W'(acked_prev_q+SEQ_W'(k)+1'b1)];
      end
      window_live &= live_q[SEQ_W'(acked_seq_q+SEQ_W'(k)+1'b1)] ==
          (OutstandingW'(k) < outstanding_q);
    end
  end

  always_ff @(posedge clk) begin
    restart_prev_q <= !rst_n || link_reset;
    ack_valid_prev_q <= far_ack_valid_q;
    ack_seq_prev_q <= far_ack_seq_q;
    ack_in_window_prev_q <= !link_reset && far_ack_valid_q && (far_ack_seq_q != acked_seq_q) &&
        (SEQ_W'(far_ack_seq_q - acked_seq_q) <= SEQ_W'(outstanding_q));
    if (!rst_n || link_reset) begin
      live_q       <= '0;
      live_count_q <= '0;
    end else begin
      for (int k = 0; k < REPLAY_FLITS; k++) begin
        if (SEQ_W'(k) < release_step) begin
          live_q[SEQ_W'(acked_prev_q+SEQ_W'(k)+1'b1)] <= 1'b0;
        end
      end
      if (launch_packer) begin
        live_q[next_seq_q] <= 1'b1;
      end
      live_count_q <= live_count_q - CountW'(release_step) + CountW'(launch_packer);
    end
  end

  // released exactly once, in order, and only up to an ack just received,
  // and an ack inside the window releases up to its value
  a_release_once :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !release_check) released_were_live);
  a_release_on_ack :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !release_check)
      (acked_seq_q != acked_prev_q) |-> ack_valid_prev_q && (acked_seq_q == ack_seq_prev_q));
  a_window_ack_taken :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !release_check)
      ack_in_window_prev_q |-> (acked_seq_q == ack_seq_prev_q));
  a_release_oldest_first :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !release_check)
      window_live && (live_count_q == CountW'(outstanding_q) + CountW'(release_step)));
  a_store_free_entry :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !release_check)
      launch_packer |-> !live_q[next_seq_q]);
  a_ready_held_in_flit :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) issue_packer |-> ltx_pk_ready);

  // replay buffer port
  a_ram_single_port :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) !(buf_wr_valid && buf_rd_valid));

  // internal fifos
  a_beat_fifo_room :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) built_valid_q |-> beat_fifo_ready);
  a_crc_fifo_room :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) crc_valid |-> crc_fifo_ready);
  a_ahead_bound :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      (ahead_q <= 2'd2) && (crc_fifo_count <= ahead_q));
  a_whole_flit_before_start :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) out_start |-> beat_fifo_count >= 4'd4);
  a_beat_ready_for_output :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) out_active_q |-> beat_fifo_valid);

  // output beats 1 to 3 follow beat 0 on the next cycles
  a_output_back_to_back :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      out_start |=> out_active_q && (out_idx_q == 2'd1) ##1 out_active_q && (out_idx_q == 2'd2)
      ##1 out_active_q && (out_idx_q == LastBeat));
  a_output_space :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      ltx_fifo_valid && !out_active_q |-> fifo_ltx_flit_space);
  a_output_known :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) !$isunknown(
      {ltx_fifo_valid, ltx_pk_ready}
  ));
  a_header_known :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      ltx_fifo_valid && !out_active_q |-> !$isunknown(
      ltx_fifo_beat[SlotW-1:0]
  ));
  // a retrain request leaves the link only with the fourth flit that carries the bit
  flit_hdr_t fifo_header;

  assign fifo_header = flit_hdr_t'(ltx_fifo_beat[SlotW-1:0]);

  a_retrain_leave_with_bit :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) ltx_tc_retrain_req |-> $past(
      tc_link_up && retrain_q && ltx_fifo_valid && !out_active_q &&
      fifo_header.retrain_req && retrain_sent_q == 3'd3
  ));
  a_retrain_closes :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      ltx_tc_retrain_req |-> !retrain_q && retrain_sent_q == '0);
  a_retrain_closed_while_down :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) !tc_link_up |=> !retrain_q);
  a_retrain_count_bounded :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) retrain_sent_q <= 3'd3);

  a_nothing_sent_while_down :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      !tc_link_up |-> !(pk_ltx_valid && ltx_pk_ready && !issue_active_q));

endmodule

bind lbn_link_tx lbn_link_tx_chk #(
    .SEQ_W       (SEQ_W),
    .REPLAY_FLITS(REPLAY_FLITS)
) u_chk (.*);
