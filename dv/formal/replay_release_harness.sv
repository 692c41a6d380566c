module lbn_replay_release_harness
  import lbn_pkg::*;
#(
    parameter int SEQ_W        = 4,
    parameter int REPLAY_FLITS = 4
) (
    input logic     clk,
    input logic     link_reset,
    input logic     tc_link_up,
    input logic     tc_ltx_replay_req,
    input logic     rg_retrain_req,
    input logic     pk_ltx_valid,
    input logic     pk_ltx_sof,
    input lrx_ltx_t lrx_ltx,
    input logic     fifo_ltx_ready,
    input logic     fifo_ltx_flit_space,
    input logic     channel_delivers
);

  localparam int SeqSpan = 1 << SEQ_W;
  localparam int OutstandingW = $clog2(REPLAY_FLITS + 1);
  localparam int CountW = SEQ_W + 1;

  typedef logic [SEQ_W-1:0] seq_t;

  // reset in the first cycle only, link resets come at any time
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  assign rst_n = !init_q;

  // The timers are left off. A free replay request and free ack and nak
  // due pulses already start replays and nop flits at any cycle.
  logic             ltx_pk_ready;
  logic             ltx_cm_upd_taken;
  logic             ltx_fifo_valid;
  logic [BeatW-1:0] ltx_fifo_beat;
  logic             ltx_flit_boundary;
  logic             ltx_rg_replay;

  lbn_link_tx #(
      .SEQ_W       (SEQ_W),
      .REPLAY_FLITS(REPLAY_FLITS)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .link_reset         (link_reset),
      .cfg_ack_coalesce   (16'd0),
      .cfg_ack_timer      (16'd0),
      .cfg_replay_timer   (16'd0),
      .tc_link_up         (tc_link_up),
      .tc_ltx_replay_req  (tc_ltx_replay_req),
      .rg_retrain_req     (rg_retrain_req),
      .pk_ltx_valid       (pk_ltx_valid),
      .ltx_pk_ready       (ltx_pk_ready),
      .pk_ltx_sof         (pk_ltx_sof),
      .pk_ltx_beat        ('0),
      .lrx_ltx            (lrx_ltx),
      .cm_ltx_upd         ('0),
      .ltx_cm_upd_taken   (ltx_cm_upd_taken),
      .ltx_fifo_valid     (ltx_fifo_valid),
      .fifo_ltx_ready     (fifo_ltx_ready),
      .fifo_ltx_flit_space(fifo_ltx_flit_space),
      .ltx_fifo_beat      (ltx_fifo_beat),
      .ltx_flit_boundary  (ltx_flit_boundary),
      .ltx_rg_replay      (ltx_rg_replay)
  );

  // window state of the design
  seq_t                    next_seq;
  seq_t                    acked_seq;
  seq_t                    replay_seq;
  seq_t                    far_ack_seq;
  logic                    far_ack_valid;
  logic                    launch_packer;
  logic                    launch_replay;
  logic [OutstandingW-1:0] outstanding;

  assign next_seq      = u_dut.next_seq_q;
  assign acked_seq     = u_dut.acked_seq_q;
  assign replay_seq    = u_dut.replay_seq_q;
  assign far_ack_seq   = u_dut.far_ack_seq_q;
  assign far_ack_valid = u_dut.far_ack_valid_q;
  assign launch_packer = u_dut.launch_packer;
  assign launch_replay = u_dut.launch_replay;
  assign outstanding   = u_dut.outstanding_q;

  // A launched flit reaches the far receiver or is lost. A corrupted flit
  // fails its crc there and counts as lost. The receiver takes only the
  // flit it expects next.
  seq_t sent_seq;
  logic accept;
  seq_t far_next_q;

  assign sent_seq = launch_packer ? next_seq : replay_seq;
  assign accept = (launch_packer || launch_replay) && channel_delivers && (sent_seq == far_next_q);

  // Acks come back in order and may be lost or repeated. A corrupted ack
  // fails its crc and counts as lost, so an ack never runs ahead of the
  // far receiver.
  seq_t ack_in;
  seq_t ack_floor_q;

  assign ack_in = seq_t'(lrx_ltx.ack_seq);

  always_comb begin
    if (rst_n && !link_reset && lrx_ltx.ack_valid) begin
      assume (seq_t'(ack_in - ack_floor_q) <= seq_t'(far_next_q - 1'b1 - ack_floor_q));
    end
  end

  // entries stored and not released
  logic [SeqSpan-1:0] live_q;
  logic [SeqSpan-1:0] live_now;
  logic [SeqSpan-1:0] released;
  logic [SeqSpan-1:0] window;
  seq_t               acked_prev_q;
  logic               restart_prev_q;
  logic               ack_valid_prev_q;
  seq_t               ack_seq_prev_q;
  logic               ack_in_window_prev_q;
  logic               checking;

  assign checking = rst_n && !restart_prev_q;

  always_comb begin
    for (int i = 0; i < SeqSpan; i++) begin
      released[i] = checking &&
          (seq_t'(seq_t'(i) - acked_prev_q - 1'b1) < seq_t'(acked_seq - acked_prev_q));
      live_now[i] = live_q[i] && !released[i];
      window[i] = CountW'(seq_t'(seq_t'(i) - acked_seq - 1'b1)) < CountW'(outstanding);
    end
  end

  always_ff @(posedge clk) begin
    acked_prev_q <= acked_seq;
    restart_prev_q <= !rst_n || link_reset;
    ack_valid_prev_q <= far_ack_valid;
    ack_seq_prev_q <= far_ack_seq;
    ack_in_window_prev_q <= !link_reset && far_ack_valid &&
        (seq_t'(far_ack_seq - acked_seq) != '0) &&
        (CountW'(seq_t'(far_ack_seq - acked_seq)) <= CountW'(outstanding));
    if (!rst_n || link_reset) begin
      far_next_q  <= '0;
      ack_floor_q <= '1;
      live_q      <= '0;
    end else begin
      if (accept) begin
        far_next_q <= far_next_q + 1'b1;
      end
      if (lrx_ltx.ack_valid) begin
        ack_floor_q <= ack_in;
      end
      for (int i = 0; i < SeqSpan; i++) begin
        live_q[i] <= live_now[i] || (launch_packer && next_seq == seq_t'(i));
      end
    end
  end

  // Released in order, exactly once, and only up to an ack the far receiver
  // sent. An ack inside the window must release up to its value.
  logic released_were_live;
  logic release_on_ack;
  logic window_ack_taken;
  logic release_received;
  logic oldest_first;
  logic store_free;
  logic pointers_in_window;

  assign released_were_live = (released & ~live_q) == '0;
  assign release_on_ack = (acked_seq == acked_prev_q) ||
      (ack_valid_prev_q && acked_seq == ack_seq_prev_q);
  assign window_ack_taken = !ack_in_window_prev_q || (acked_seq == ack_seq_prev_q);
  assign release_received =
      seq_t'(acked_seq - acked_prev_q) <= seq_t'(far_next_q - 1'b1 - acked_prev_q);
  assign oldest_first = (live_now == window) && (CountW'(outstanding) <= CountW'(REPLAY_FLITS));
  assign store_free = !launch_packer || !live_now[next_seq];

  // Where the pointers may stand. This makes the rules above inductive: the
  // far receiver, the last ack on the channel, the ack in the input register
  // and the replay pointer all stay inside the window of stored entries.
  assign pointers_in_window =
      (CountW'(seq_t'(next_seq - acked_seq - 1'b1)) == CountW'(outstanding)) &&
      (CountW'(seq_t'(far_next_q - acked_seq - 1'b1)) <= CountW'(outstanding)) &&
      (seq_t'(ack_floor_q - acked_seq) <= seq_t'(far_next_q - 1'b1 - acked_seq)) &&
      (!far_ack_valid || seq_t'(far_ack_seq - acked_seq) <= seq_t'(ack_floor_q - acked_seq)) &&
      (!u_dut.replay_active_q ||
       CountW'(seq_t'(replay_seq - acked_seq - 1'b1)) < CountW'(outstanding));

  always_comb begin
    if (checking) begin
      assert (released_were_live);
      assert (release_on_ack);
      assert (window_ack_taken);
      assert (release_received);
      assert (oldest_first);
      assert (store_free);
      assert (pointers_in_window);
    end
  end

endmodule
