module lbn_link_rx
  import lbn_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       link_reset,
    input  logic                       tc_link_up,
    input  logic        [        15:0] cfg_ack_coalesce,
    input  logic        [         7:0] cfg_crc_retrain_limit,
    input  logic                       fifo_lrx_valid,
    output logic                       lrx_fifo_ready,
    input  logic        [   BeatW-1:0] fifo_lrx_beat,
    input  logic                       fifo_lrx_crc_ok,
    input  logic        [BeatIdxW-1:0] fifo_lrx_beat_idx,
    output logic                       lrx_dfr_valid,
    output logic        [   BeatW-1:0] lrx_dfr_beat,
    output logic        [BeatIdxW-1:0] lrx_dfr_beat_idx,
    output lrx_ltx_t                   lrx_ltx,
    output logic                       lrx_cm_upd_valid,
    output credit_upd_t [         1:0] lrx_cm_upd,
    output logic                       lrx_tc_retrain_req,
    output logic                       lrx_tc_far_retrain,
    output link_event_t                lrx_rg_event
);

  localparam int CountW = 16;
  localparam int BadRunW = 8;
  localparam logic [BeatIdxW-1:0] LastBeat = BeatIdxW'(FlitBeats - 1);

  /* verilator lint_off UNUSEDSIGNAL */
  // crc and reserved bits of slot 0 are not read here
  flit_hdr_t                  header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       flit_first;
  logic                       flit_good;
  logic                       flit_bad;
  logic                       flit_data;
  logic        [    SeqW-1:0] seq_distance;
  logic                       flit_accept;
  logic                       flit_gap;
  logic                       flit_duplicate;
  logic                       nak_raise;

  logic        [    SeqW-1:0] expected_seq_q;
  logic        [    SeqW-1:0] local_ack_seq_q;
  logic                       local_nak_q;
  logic        [  NakIdW-1:0] local_nak_id_q;
  logic        [  CountW-1:0] accept_count_q;
  logic                       ack_due_q;
  logic                       nak_due_q;
  logic        [ BadRunW-1:0] bad_run_q;
  logic                       retrain_req_q;

  logic                       far_ack_valid_q;
  logic        [    SeqW-1:0] far_ack_seq_q;
  logic                       far_nak_valid_q;
  logic        [  NakIdW-1:0] far_nak_id_q;
  logic                       far_retrain_q;
  logic                       upd_valid_q;
  credit_upd_t [         1:0] upd_q;
  link_event_t                event_q;

  logic                       deliver_q;
  logic                       dfr_valid_q;
  logic        [   BeatW-1:0] dfr_beat_q;
  logic        [BeatIdxW-1:0] dfr_beat_idx_q;

  // the fifo publishes whole flits and delivery never stalls
  assign lrx_fifo_ready = 1'b1;

  // classify at beat 0
  assign header = flit_hdr_t'(fifo_lrx_beat[SlotW-1:0]);
  assign flit_first = fifo_lrx_valid && (fifo_lrx_beat_idx == '0);
  assign flit_good = flit_first && fifo_lrx_crc_ok &&
      ((header.kind == FLIT_DATA) || (header.kind == FLIT_NOP));
  assign flit_bad = flit_first && !fifo_lrx_crc_ok;
  assign flit_data = flit_good && (header.kind == FLIT_DATA);

  // newer sequence numbers sit in the lower half of the space
  assign seq_distance = header.seq - expected_seq_q;
  assign flit_accept = flit_data && (seq_distance == '0);
  assign flit_gap = flit_data && (seq_distance != '0) && !seq_distance[SeqW-1];
  assign flit_duplicate = flit_data && seq_distance[SeqW-1];
  assign nak_raise = (flit_gap || flit_bad) && !local_nak_q;

  // sequence and nak state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_seq_q  <= '0;
      local_ack_seq_q <= '1;
      local_nak_q     <= 1'b0;
      local_nak_id_q  <= '0;
    end else if (link_reset) begin
      expected_seq_q  <= '0;
      local_ack_seq_q <= '1;
      local_nak_q     <= 1'b0;
      local_nak_id_q  <= '0;
    end else if (flit_accept) begin
      expected_seq_q  <= expected_seq_q + 1'b1;
      local_ack_seq_q <= expected_seq_q;
      local_nak_q     <= 1'b0;
    end else if (nak_raise) begin
      local_nak_q    <= 1'b1;
      local_nak_id_q <= local_nak_id_q + 1'b1;
    end
  end

  // ack coalescing by count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_count_q <= '0;
      ack_due_q      <= 1'b0;
      nak_due_q      <= 1'b0;
    end else if (link_reset) begin
      accept_count_q <= '0;
      ack_due_q      <= 1'b0;
      nak_due_q      <= 1'b0;
    end else begin
      nak_due_q <= nak_raise;
      ack_due_q <= 1'b0;
      if (flit_accept) begin
        if (accept_count_q + 1'b1 >= cfg_ack_coalesce) begin
          accept_count_q <= '0;
          ack_due_q      <= 1'b1;
        end else begin
          accept_count_q <= accept_count_q + 1'b1;
        end
      end
    end
  end

  // consecutive crc failures ask for a retrain
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_run_q     <= '0;
      retrain_req_q <= 1'b0;
    end else if (link_reset) begin
      bad_run_q     <= '0;
      retrain_req_q <= 1'b0;
    end else begin
      retrain_req_q <= 1'b0;
      if (flit_first && fifo_lrx_crc_ok) begin
        bad_run_q <= '0;
      end else if (flit_bad && (cfg_crc_retrain_limit != '0)) begin
        if (bad_run_q + 1'b1 >= cfg_crc_retrain_limit) begin
          bad_run_q     <= '0;
          retrain_req_q <= 1'b1;
        end else begin
          bad_run_q <= bad_run_q + 1'b1;
        end
      end
    end
  end

  // The far die holds the retrain bit over several flits, so only a rising bit
  // is a new request. Flits with the bit can still arrive after this die left
  // the link, so the last bit is cleared while the link is down and requests
  // are taken only while it is up.
  logic far_retrain_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_retrain_held_q <= 1'b0;
    end else if (link_reset || !tc_link_up) begin
      far_retrain_held_q <= 1'b0;
    end else if (flit_good) begin
      far_retrain_held_q <= header.retrain_req;
    end
  end

  // far slot 0 fields from every good flit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_ack_valid_q <= 1'b0;
      far_nak_valid_q <= 1'b0;
      far_retrain_q   <= 1'b0;
      upd_valid_q     <= 1'b0;
    end else begin
      far_ack_valid_q <= flit_good && !link_reset;
      far_nak_valid_q <= flit_good && header.nak && !link_reset;
      far_retrain_q   <= flit_good && header.retrain_req && !far_retrain_held_q && !link_reset &&
          tc_link_up;
      upd_valid_q <= flit_good && !link_reset;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_ack_seq_q <= '1;
      far_nak_id_q  <= '0;
      upd_q         <= '0;
    end else if (flit_good) begin
      far_ack_seq_q <= header.ack_seq;
      upd_q         <= {header.credit1, header.credit0};
      if (header.nak) begin
        far_nak_id_q <= header.nak_id;
      end
    end
  end

  // far nak events, each counted at the first good flit that carries its identifier
  logic              far_nak_new;
  logic [NakIdW-1:0] far_nak_seen_q;

  assign far_nak_new = flit_good && header.nak && (header.nak_id != far_nak_seen_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_nak_seen_q <= '0;
    end else if (link_reset) begin
      far_nak_seen_q <= '0;
    end else if (far_nak_new) begin
      far_nak_seen_q <= header.nak_id;
    end
  end

  // event pulses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q <= '0;
    end else begin
      event_q.crc_error <= flit_bad && !link_reset;
      event_q.seq_error <= flit_gap && !link_reset;
      event_q.nak_sent  <= nak_raise && !link_reset;
      event_q.replay    <= far_nak_new && !link_reset;
      event_q.duplicate <= flit_duplicate && !link_reset;
    end
  end

  // delivery of accepted flits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deliver_q      <= 1'b0;
      dfr_valid_q    <= 1'b0;
      dfr_beat_idx_q <= '0;
    end else if (link_reset) begin
      deliver_q   <= 1'b0;
      dfr_valid_q <= 1'b0;
    end else begin
      if (flit_first) begin
        deliver_q <= flit_accept;
      end else if (fifo_lrx_valid && (fifo_lrx_beat_idx == LastBeat)) begin
        deliver_q <= 1'b0;
      end
      dfr_valid_q <= flit_accept || (fifo_lrx_valid && !flit_first && deliver_q);
      if (fifo_lrx_valid) begin
        dfr_beat_idx_q <= fifo_lrx_beat_idx;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_lrx_valid) begin
      dfr_beat_q <= fifo_lrx_beat;
    end
  end

  assign lrx_dfr_valid = dfr_valid_q;
  assign lrx_dfr_beat = dfr_beat_q;
  assign lrx_dfr_beat_idx = dfr_beat_idx_q;

  assign lrx_ltx.ack_valid = far_ack_valid_q;
  assign lrx_ltx.ack_seq = far_ack_seq_q;
  assign lrx_ltx.nak_valid = far_nak_valid_q;
  assign lrx_ltx.nak_id = far_nak_id_q;
  assign lrx_ltx.local_ack_seq = local_ack_seq_q;
  assign lrx_ltx.local_nak = local_nak_q;
  assign lrx_ltx.local_nak_id = local_nak_id_q;
  assign lrx_ltx.ack_due = ack_due_q;
  assign lrx_ltx.nak_due = nak_due_q;

  assign lrx_cm_upd_valid = upd_valid_q;
  assign lrx_cm_upd = upd_q;
  assign lrx_tc_retrain_req = retrain_req_q;
  assign lrx_tc_far_retrain = far_retrain_q;
  assign lrx_rg_event = event_q;

endmodule
