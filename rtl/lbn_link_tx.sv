module lbn_link_tx
  import lbn_pkg::*;
#(
    parameter int SEQ_W        = SeqW,
    parameter int REPLAY_FLITS = ReplayFlits
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    link_reset,
    input  logic        [     15:0] cfg_ack_coalesce,
    input  logic        [     15:0] cfg_ack_timer,
    input  logic        [     15:0] cfg_replay_timer,
    input  logic                    tc_link_up,
    input  logic                    tc_ltx_replay_req,
    input  logic                    rg_retrain_req,
    output logic                    ltx_tc_retrain_req,
    input  logic                    pk_ltx_valid,
    output logic                    ltx_pk_ready,
    input  logic                    pk_ltx_sof,
    input  logic        [BeatW-1:0] pk_ltx_beat,
    input  lrx_ltx_t                lrx_ltx,
    input  credit_upd_t [      1:0] cm_ltx_upd,
    output logic                    ltx_cm_upd_taken,
    output logic                    ltx_fifo_valid,
    input  logic                    fifo_ltx_ready,
    input  logic                    fifo_ltx_flit_space,
    output logic        [BeatW-1:0] ltx_fifo_beat,
    output logic                    ltx_flit_boundary,
    output logic                    ltx_rg_replay
);

  localparam int ReplayIdxW = $clog2(REPLAY_FLITS);
  localparam int OutstandingW = $clog2(REPLAY_FLITS + 1);
  localparam int TimerW = 16;
  localparam int CrcW = 32;
  localparam int CrcLsb = 96;
  localparam int BeatFifoDepth = 8;
  localparam int CrcFifoDepth = 2;
  localparam int AheadW = 2;
  localparam logic [AheadW-1:0] MaxAhead = AheadW'(2);
  localparam logic [BeatIdxW-1:0] LastBeat = BeatIdxW'(FlitBeats - 1);
  localparam logic [OutstandingW-1:0] WindowFlits = OutstandingW'(REPLAY_FLITS);
  localparam logic [TimerW-1:0] TimerMax = '1;
  localparam int TxFifoFlits = 3;
  localparam int RetrainCountW = $clog2(TxFifoFlits + 2);
  localparam logic [RetrainCountW-1:0] RetrainFlits = RetrainCountW'(TxFifoFlits + 1);

  typedef enum logic [1:0] {
    SRC_PACKER = 2'd0,
    SRC_REPLAY = 2'd1,
    SRC_NOP    = 2'd2
  } source_e;

  // sequence window
  logic      [                  SEQ_W-1:0] next_seq_q;
  logic      [                  SEQ_W-1:0] acked_seq_q;
  logic      [           OutstandingW-1:0] outstanding_q;
  logic      [           OutstandingW-1:0] outstanding_next;
  logic      [                  SEQ_W-1:0] acked_seq_next;
  logic                                    far_ack_valid_q;
  logic      [                  SEQ_W-1:0] far_ack_seq_q;
  logic                                    far_nak_valid_q;
  logic      [                 NakIdW-1:0] far_nak_id_q;
  logic      [                 NakIdW-1:0] acted_nak_id_q;
  logic      [                  SEQ_W-1:0] ack_released;
  logic                                    ack_take;
  logic                                    nak_take;

  // replay control
  logic                                    replay_active_q;
  logic      [                  SEQ_W-1:0] replay_seq_q;
  logic      [                 TimerW-1:0] replay_timer_q;
  logic                                    replay_timer_expired;
  logic                                    replay_start;
  logic      [                  SEQ_W-1:0] replay_seq_launched;
  logic      [                  SEQ_W-1:0] replay_offset;
  logic      [                  SEQ_W-1:0] replay_seq_next;

  // flit issue
  logic                                    issue_active_q;
  source_e                                 issue_source_q;
  logic      [               BeatIdxW-1:0] issue_idx_q;
  logic      [                  SEQ_W-1:0] issue_seq_q;
  logic                                    issue_flush_q;
  logic                                    replay_tail_q;
  logic                                    launch_open;
  logic                                    packer_open;
  logic                                    launch_packer;
  logic                                    launch_replay;
  logic                                    launch_nop;
  logic                                    launch;
  logic                                    issue_packer;
  logic                                    issue_replay;
  logic                                    packer_beat_take;
  logic                                    issue_step;

  logic                                    buf_wr_valid;
  logic      [             ReplayIdxW-1:0] buf_wr_slot;
  logic      [               BeatIdxW-1:0] buf_wr_beat_idx;
  logic                                    buf_rd_valid;
  logic      [             ReplayIdxW-1:0] buf_rd_slot;
  logic      [               BeatIdxW-1:0] buf_rd_beat_idx;
  logic      [                  BeatW-1:0] buf_rd_beat;
  logic                                    buf_valid_q;
  logic      [               BeatIdxW-1:0] buf_idx_q;
  logic      [                  SEQ_W-1:0] buf_seq_q;

  // slot 0 build
  logic                                    beat_valid;
  logic      [               BeatIdxW-1:0] beat_idx;
  source_e                                 beat_source;
  logic      [                  SEQ_W-1:0] beat_seq;
  logic      [                  BeatW-1:0] beat_raw;
  logic                                    header_build;
  flit_hdr_t                               header;
  logic                                    built_valid_q;
  logic      [               BeatIdxW-1:0] built_idx_q;
  logic      [                  BeatW-1:0] built_beat_q;

  // nop triggers
  logic                                    due_q;
  logic                                    retrain_q;
  logic      [          RetrainCountW-1:0] retrain_sent_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // only the retrain bit of the outgoing header is read
  flit_hdr_t                               out_header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                    retrain_out;
  logic                                    retrain_leave;
  logic                                    retrain_leave_q;
  logic                                    ack_many_q;
  logic      [                   SeqW-1:0] sent_ack_seq_q;
  logic      [                   SeqW-1:0] ack_unsent;
  logic      [                 TimerW-1:0] idle_timer_q;
  logic                                    nop_wanted;

  // crc and output
  logic                                    crc_valid;
  logic      [                   CrcW-1:0] crc_value;
  logic                                    beat_fifo_valid;
  logic      [                  BeatW-1:0] beat_fifo_head;
  logic                                    beat_fifo_pop;
  logic                                    crc_fifo_valid;
  logic      [                   CrcW-1:0] crc_fifo_head;
  /* verilator lint_off UNUSEDSIGNAL */
  // fifo space and occupancy are read by the checker only
  logic                                    beat_fifo_ready;
  logic                                    crc_fifo_ready;
  logic      [$clog2(BeatFifoDepth+1)-1:0] beat_fifo_count;
  logic      [ $clog2(CrcFifoDepth+1)-1:0] crc_fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [                 AheadW-1:0] ahead_q;
  logic      [                 AheadW-1:0] drop_count_q;
  logic                                    out_active_q;
  logic      [               BeatIdxW-1:0] out_idx_q;
  logic                                    out_drop_q;
  logic                                    out_start;
  logic                                    out_start_drop;

  // far ack and nak, registered as they arrive
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_ack_valid_q <= 1'b0;
      far_nak_valid_q <= 1'b0;
    end else begin
      far_ack_valid_q <= lrx_ltx.ack_valid && !link_reset;
      far_nak_valid_q <= lrx_ltx.nak_valid && !link_reset;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_ack_seq_q <= '0;
      far_nak_id_q  <= '0;
    end else begin
      if (lrx_ltx.ack_valid) begin
        far_ack_seq_q <= SEQ_W'(lrx_ltx.ack_seq);
      end
      if (lrx_ltx.nak_valid) begin
        far_nak_id_q <= lrx_ltx.nak_id;
      end
    end
  end

  // ack release, an ack outside the window is ignored
  assign ack_released = far_ack_seq_q - acked_seq_q;
  assign ack_take = far_ack_valid_q && (ack_released != '0) &&
      (ack_released <= SEQ_W'(outstanding_q));
  assign acked_seq_next = ack_take ? far_ack_seq_q : acked_seq_q;
  assign outstanding_next = outstanding_q + OutstandingW'(launch_packer) -
      (ack_take ? OutstandingW'(ack_released) : '0);

  assign nak_take = far_nak_valid_q && (far_nak_id_q != acted_nak_id_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_seq_q     <= '0;
      acked_seq_q    <= '1;
      outstanding_q  <= '0;
      acted_nak_id_q <= '0;
    end else if (link_reset) begin
      next_seq_q     <= '0;
      acked_seq_q    <= '1;
      outstanding_q  <= '0;
      acted_nak_id_q <= '0;
    end else begin
      if (launch_packer) begin
        next_seq_q <= next_seq_q + 1'b1;
      end
      acked_seq_q   <= acked_seq_next;
      outstanding_q <= outstanding_next;
      if (nak_take) begin
        acted_nak_id_q <= far_nak_id_q;
      end
    end
  end

  // replay start and pointer
  assign replay_timer_expired = (cfg_replay_timer != '0) && (replay_timer_q >= cfg_replay_timer);
  assign replay_start = !link_reset && (outstanding_next != '0) &&
      (nak_take || replay_timer_expired || tc_ltx_replay_req);

  // entries released under the replay pointer are skipped
  assign replay_seq_launched = launch_replay ? replay_seq_q + 1'b1 : replay_seq_q;
  assign replay_offset = replay_seq_launched - acked_seq_q - 1'b1;
  assign replay_seq_next = (ack_take && (replay_offset < ack_released)) ?
      far_ack_seq_q + 1'b1 : replay_seq_launched;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_active_q <= 1'b0;
      replay_seq_q    <= '0;
    end else if (link_reset) begin
      replay_active_q <= 1'b0;
      replay_seq_q    <= '0;
    end else if (replay_start) begin
      replay_active_q <= 1'b1;
      replay_seq_q    <= acked_seq_next + 1'b1;
    end else if (replay_active_q) begin
      replay_active_q <= (replay_seq_next != next_seq_q);
      replay_seq_q    <= replay_seq_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_timer_q <= '0;
    end else if (link_reset || replay_start || ack_take || (outstanding_q == '0)) begin
      replay_timer_q <= '0;
    end else if (tc_link_up && (replay_timer_q != TimerMax)) begin
      replay_timer_q <= replay_timer_q + 1'b1;
    end
  end

  assign ltx_rg_replay = replay_start;

  // launch one flit at a time
  assign launch_open = tc_link_up && !link_reset && !issue_active_q && (ahead_q < MaxAhead);
  assign packer_open = launch_open && !replay_active_q && !replay_tail_q &&
      (outstanding_q < WindowFlits);
  assign launch_packer = packer_open && pk_ltx_valid && pk_ltx_sof;
  assign launch_replay = launch_open && replay_active_q;
  assign launch_nop = launch_open && !replay_active_q && !replay_tail_q && nop_wanted &&
      !launch_packer;
  assign launch = launch_packer || launch_replay || launch_nop;

  assign issue_packer = issue_active_q && (issue_source_q == SRC_PACKER);
  assign issue_replay = issue_active_q && (issue_source_q == SRC_REPLAY);
  assign packer_beat_take = issue_packer && (pk_ltx_valid || issue_flush_q);
  assign issue_step = packer_beat_take || (issue_active_q && !issue_packer);

  assign ltx_pk_ready = packer_open || issue_packer;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_active_q <= 1'b0;
      issue_source_q <= SRC_PACKER;
      issue_idx_q    <= '0;
      issue_seq_q    <= '0;
      issue_flush_q  <= 1'b0;
      replay_tail_q  <= 1'b0;
    end else begin
      replay_tail_q <= issue_replay && (issue_idx_q == LastBeat);
      if (launch) begin
        issue_active_q <= 1'b1;
        issue_source_q <= launch_replay ? SRC_REPLAY : (launch_packer ? SRC_PACKER : SRC_NOP);
        issue_idx_q    <= BeatIdxW'(1);
        issue_seq_q    <= launch_replay ? replay_seq_q : next_seq_q;
        issue_flush_q  <= 1'b0;
      end else if (issue_step) begin
        issue_active_q <= (issue_idx_q != LastBeat);
        issue_idx_q    <= issue_idx_q + 1'b1;
      end
      if (link_reset && issue_active_q) begin
        issue_flush_q <= 1'b1;
      end
    end
  end

  // replay buffer, written by new flits and read by replays
  assign buf_wr_valid = launch_packer || (packer_beat_take && pk_ltx_valid);
  assign buf_wr_slot = launch_packer ? next_seq_q[ReplayIdxW-1:0] : issue_seq_q[ReplayIdxW-1:0];
  assign buf_wr_beat_idx = launch_packer ? '0 : issue_idx_q;

  assign buf_rd_valid = launch_replay || issue_replay;
  assign buf_rd_slot = launch_replay ? replay_seq_q[ReplayIdxW-1:0] : issue_seq_q[ReplayIdxW-1:0];
  assign buf_rd_beat_idx = launch_replay ? '0 : issue_idx_q;

  lbn_replay_buf u_replay_buf (
      .clk        (clk),
      .wr_valid   (buf_wr_valid),
      .wr_slot    (buf_wr_slot),
      .wr_beat_idx(buf_wr_beat_idx),
      .wr_beat    (pk_ltx_beat),
      .rd_valid   (buf_rd_valid),
      .rd_slot    (buf_rd_slot),
      .rd_beat_idx(buf_rd_beat_idx),
      .rd_beat    (buf_rd_beat)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_valid_q <= 1'b0;
      buf_idx_q   <= '0;
      buf_seq_q   <= '0;
    end else begin
      buf_valid_q <= buf_rd_valid;
      if (buf_rd_valid) begin
        buf_idx_q <= buf_rd_beat_idx;
        buf_seq_q <= launch_replay ? replay_seq_q : issue_seq_q;
      end
    end
  end

  // beat select, replayed beats arrive one cycle after their read
  always_comb begin
    beat_valid  = 1'b0;
    beat_idx    = issue_idx_q;
    beat_source = issue_source_q;
    beat_seq    = issue_seq_q;
    beat_raw    = '0;
    if (buf_valid_q) begin
      beat_valid  = 1'b1;
      beat_idx    = buf_idx_q;
      beat_source = SRC_REPLAY;
      beat_seq    = buf_seq_q;
      beat_raw    = buf_rd_beat;
    end else if (launch_packer || launch_nop) begin
      beat_valid  = 1'b1;
      beat_idx    = '0;
      beat_source = launch_packer ? SRC_PACKER : SRC_NOP;
      beat_seq    = next_seq_q;
      beat_raw    = launch_packer ? pk_ltx_beat : '0;
    end else if (issue_active_q && (issue_source_q == SRC_NOP)) begin
      beat_valid = 1'b1;
    end else if (packer_beat_take) begin
      beat_valid = 1'b1;
      beat_raw   = pk_ltx_valid ? pk_ltx_beat : '0;
    end
  end

  // slot 0 carries the state current when the flit leaves
  assign header_build = beat_valid && (beat_idx == '0);

  always_comb begin
    header             = '0;
    header.kind        = (beat_source == SRC_NOP) ? FLIT_NOP : FLIT_DATA;
    header.seq         = SeqW'(beat_seq);
    header.ack_seq     = lrx_ltx.local_ack_seq;
    header.nak         = lrx_ltx.local_nak;
    header.nak_id      = lrx_ltx.local_nak_id;
    header.retrain_req = retrain_q;
    header.credit0     = cm_ltx_upd[0];
    header.credit1     = cm_ltx_upd[1];
  end

  assign ltx_cm_upd_taken = header_build;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      built_valid_q <= 1'b0;
      built_idx_q   <= '0;
    end else begin
      built_valid_q <= beat_valid;
      if (beat_valid) begin
        built_idx_q <= beat_idx;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      built_beat_q <= header_build ? {beat_raw[BeatW-1:SlotW], header} : beat_raw;
    end
  end

  // nop triggers
  assign ack_unsent = lrx_ltx.local_ack_seq - sent_ack_seq_q;
  assign nop_wanted = due_q || retrain_q || ack_many_q ||
      ((cfg_ack_timer != '0) && (idle_timer_q >= cfg_ack_timer));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_q          <= 1'b0;
      retrain_q      <= 1'b0;
      ack_many_q     <= 1'b0;
      sent_ack_seq_q <= '1;
      idle_timer_q   <= '0;
    end else if (link_reset) begin
      due_q          <= 1'b0;
      retrain_q      <= 1'b0;
      ack_many_q     <= 1'b0;
      sent_ack_seq_q <= '1;
      idle_timer_q   <= '0;
    end else begin
      due_q <= !header_build && (due_q || lrx_ltx.ack_due || lrx_ltx.nak_due);
      // the request is dropped once the link is down, since the far die then
      // joins from the training words
      retrain_q <= tc_link_up && !retrain_leave && (retrain_q || rg_retrain_req);
      ack_many_q <= !header_build && (ack_unsent != '0) &&
          (TimerW'(ack_unsent) >= cfg_ack_coalesce);
      if (header_build) begin
        sent_ack_seq_q <= lrx_ltx.local_ack_seq;
        idle_timer_q   <= '0;
      end else if (tc_link_up && (idle_timer_q != TimerMax)) begin
        idle_timer_q <= idle_timer_q + 1'b1;
      end
    end
  end

  // crc over the built flit, beat 0 waits for it
  lbn_crc32 u_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (built_valid_q),
      .in_first (built_idx_q == '0),
      .in_data  (built_beat_q),
      .out_valid(crc_valid),
      .out_crc  (crc_value)
  );

  lbn_sync_fifo #(
      .WIDTH(BeatW),
      .DEPTH(BeatFifoDepth)
  ) u_beat_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(built_valid_q),
      .wr_ready(beat_fifo_ready),
      .wr_data (built_beat_q),
      .rd_valid(beat_fifo_valid),
      .rd_ready(beat_fifo_pop),
      .rd_data (beat_fifo_head),
      .count   (beat_fifo_count)
  );

  lbn_sync_fifo #(
      .WIDTH(CrcW),
      .DEPTH(CrcFifoDepth)
  ) u_crc_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(crc_valid),
      .wr_ready(crc_fifo_ready),
      .wr_data (crc_value),
      .rd_valid(crc_fifo_valid),
      .rd_ready(out_start),
      .rd_data (crc_fifo_head),
      .count   (crc_fifo_count)
  );

  // output, a whole flit at a time
  assign out_start_drop = (drop_count_q != '0);
  assign out_start = !out_active_q && !link_reset && crc_fifo_valid && beat_fifo_valid &&
      (out_start_drop || fifo_ltx_flit_space);
  assign beat_fifo_pop = out_start || out_active_q;

  assign ltx_fifo_valid = out_start ? !out_start_drop : (out_active_q && !out_drop_q);
  assign ltx_fifo_beat = out_active_q ? beat_fifo_head :
      {beat_fifo_head[BeatW-1:CrcLsb+CrcW], crc_fifo_head, beat_fifo_head[CrcLsb-1:0]};

  // a stall inside a flit means the fifo was reset, so the rest of the flit is dropped
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_active_q <= 1'b0;
      out_idx_q    <= '0;
      out_drop_q   <= 1'b0;
    end else if (out_start) begin
      out_active_q <= 1'b1;
      out_idx_q    <= BeatIdxW'(1);
      out_drop_q   <= out_start_drop;
    end else if (out_active_q) begin
      out_active_q <= (out_idx_q != LastBeat);
      out_idx_q    <= out_idx_q + 1'b1;
      out_drop_q   <= out_drop_q || !fifo_ltx_ready;
    end
  end

  // The link is left only after the fourth flit with the retrain bit starts into
  // the tx fifo. The fifo holds three flits, so the first one is on the lanes.
  assign out_header = flit_hdr_t'(beat_fifo_head[SlotW-1:0]);
  assign retrain_out = out_start && !out_start_drop && out_header.retrain_req;
  assign retrain_leave = retrain_q && retrain_out && (retrain_sent_q == RetrainFlits - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retrain_sent_q <= '0;
    end else if (link_reset || !retrain_q || retrain_leave) begin
      retrain_sent_q <= '0;
    end else if (retrain_out) begin
      retrain_sent_q <= retrain_sent_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retrain_leave_q <= 1'b0;
    end else begin
      retrain_leave_q <= retrain_leave;
    end
  end

  assign ltx_tc_retrain_req = retrain_leave_q;

  // flits launched and not yet started at the output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_q <= '0;
    end else if (launch != out_start) begin
      ahead_q <= launch ? ahead_q + 1'b1 : ahead_q - 1'b1;
    end
  end

  // flits already in the pipe at a link reset are never sent
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_count_q <= '0;
    end else if (link_reset) begin
      drop_count_q <= ahead_q;
    end else if (out_start && out_start_drop) begin
      drop_count_q <= drop_count_q - 1'b1;
    end
  end

  assign ltx_flit_boundary = launch || (!tc_link_up && !issue_active_q);

endmodule
