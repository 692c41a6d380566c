`timescale 1ps / 1ps

module lbn_link_tx_tb;
  import lbn_pkg::*;

  import "DPI-C" function int unsigned lbn_zlib_crc32(
    input byte unsigned buf_data[],
    input int len
  );

  localparam int Sides = 2;
  localparam int unsigned Seed = 32'h1b5a_0d2d;
  localparam longint WatchdogCycles = 3_000_000;
  localparam int DrainCycles = 20000;
  localparam int WireDelayWords = 50;
  localparam int FlitBytes = 256;
  localparam int MessageBytes = 252;
  localparam int CrcByte = 12;
  localparam int PpmScale = 1_000_000;
  localparam int GoodputFlits = 100000;
  localparam int TxLatencyCycles = 6;
  localparam int RenumberFlits = 8;
  // six flit times of the phy model (4 word clocks of 2 ns) and 24 core cycles of 1.875 ns
  localparam int RetrainLeaveCycles = (6 * 4 * 2000 + 1874) / 1875 + 24;

  typedef logic [FlitBeats-1:0][BeatW-1:0] flit_t;

  typedef struct {
    longint due;
    flit_t  flit;
    bit     corrupt;
    bit     kind_idle;
  } wire_flit_t;

  // clocks and resets
  logic clk;
  logic word_clk;
  logic [Sides-1:0] core_rst_n;
  logic [Sides-1:0] tx_fifo_rst_n;
  logic [Sides-1:0] rx_fifo_rst_n;
  logic [Sides-1:0] tx_fifo_core_rst_n;
  logic [Sides-1:0] tx_fifo_word_rst_n;
  logic [Sides-1:0] rx_fifo_core_rst_n;
  logic [Sides-1:0] rx_fifo_word_rst_n;
  logic link_up;
  logic [Sides-1:0] link_reset;
  logic [Sides-1:0] replay_req;
  logic [Sides-1:0] retrain_req;
  logic [Sides-1:0] retrain_leave;

  // configuration
  logic [15:0] cfg_ack_coalesce;
  logic [15:0] cfg_ack_timer;
  logic [15:0] cfg_replay_timer;
  logic [7:0] cfg_crc_retrain_limit;

  // link tx side
  logic [Sides-1:0] pk_valid;
  logic [Sides-1:0] pk_ready;
  logic [Sides-1:0] pk_sof;
  logic [Sides-1:0][BeatW-1:0] pk_beat;
  lrx_ltx_t [Sides-1:0] rx_to_tx;
  credit_upd_t [Sides-1:0][1:0] cm_upd;
  logic [Sides-1:0] cm_upd_taken;
  logic [Sides-1:0] ltx_valid;
  logic [Sides-1:0] ltx_ready;
  logic [Sides-1:0] ltx_space;
  logic [Sides-1:0][BeatW-1:0] ltx_beat;
  logic [Sides-1:0] flit_boundary;
  logic [Sides-1:0] replay_event;

  // word domain
  logic [Sides-1:0] ptx_valid;
  logic [Sides-1:0] ptx_ready;
  logic [Sides-1:0][BeatW-1:0] ptx_beat;
  logic [Sides-1:0][BeatIdxW-1:0] ptx_idx;
  logic [Sides-1:0] ptx_avail;
  logic [Sides-1:0] prx_valid;
  logic [Sides-1:0] prx_ready;
  logic [Sides-1:0][BeatW-1:0] prx_beat;
  logic [Sides-1:0] prx_crc_ok;
  logic [Sides-1:0] prx_space;

  // link rx side
  logic [Sides-1:0] lrx_valid;
  logic [Sides-1:0] lrx_ready;
  logic [Sides-1:0][BeatW-1:0] lrx_beat;
  logic [Sides-1:0] lrx_crc_ok;
  logic [Sides-1:0][BeatIdxW-1:0] lrx_idx;
  logic [Sides-1:0] lrx_avail;
  logic [Sides-1:0] dfr_valid;
  logic [Sides-1:0][BeatW-1:0] dfr_beat;
  logic [Sides-1:0][BeatIdxW-1:0] dfr_idx;
  logic [Sides-1:0] cm_rx_valid;
  credit_upd_t [Sides-1:0][1:0] cm_rx;
  logic [Sides-1:0] crc_retrain;
  logic [Sides-1:0] far_retrain;
  link_event_t [Sides-1:0] link_events;

  for (genvar s = 0; s < Sides; s++) begin : g_side
    lbn_link_tx u_tx (
        .clk                (clk),
        .rst_n              (core_rst_n[s]),
        .link_reset         (link_reset[s]),
        .cfg_ack_coalesce   (cfg_ack_coalesce),
        .cfg_ack_timer      (cfg_ack_timer),
        .cfg_replay_timer   (cfg_replay_timer),
        .tc_link_up         (link_up),
        .tc_ltx_replay_req  (replay_req[s]),
        .rg_retrain_req     (retrain_req[s]),
        .ltx_tc_retrain_req (retrain_leave[s]),
        .pk_ltx_valid       (pk_valid[s]),
        .ltx_pk_ready       (pk_ready[s]),
        .pk_ltx_sof         (pk_sof[s]),
        .pk_ltx_beat        (pk_beat[s]),
        .lrx_ltx            (rx_to_tx[s]),
        .cm_ltx_upd         (cm_upd[s]),
        .ltx_cm_upd_taken   (cm_upd_taken[s]),
        .ltx_fifo_valid     (ltx_valid[s]),
        .fifo_ltx_ready     (ltx_ready[s]),
        .fifo_ltx_flit_space(ltx_space[s]),
        .ltx_fifo_beat      (ltx_beat[s]),
        .ltx_flit_boundary  (flit_boundary[s]),
        .ltx_rg_replay      (replay_event[s])
    );

    lbn_flit_fifo #(
        .BEAT_W(BeatW),
        .SIDE_W(1),
        .BEATS (FlitBeats),
        .FLITS (3)
    ) u_tx_fifo (
        .wr_clk       (clk),
        .wr_rst_n     (tx_fifo_core_rst_n[s]),
        .wr_valid     (ltx_valid[s]),
        .wr_ready     (ltx_ready[s]),
        .wr_beat      (ltx_beat[s]),
        .wr_side      (1'b0),
        .rd_clk       (word_clk),
        .rd_rst_n     (tx_fifo_word_rst_n[s]),
        .rd_valid     (ptx_valid[s]),
        .rd_ready     (ptx_ready[s]),
        .rd_beat      (ptx_beat[s]),
        .rd_side      (),
        .rd_beat_idx  (ptx_idx[s]),
        .wr_flit_space(ltx_space[s]),
        .rd_flit_avail(ptx_avail[s])
    );

    lbn_flit_fifo #(
        .BEAT_W(BeatW),
        .SIDE_W(1),
        .BEATS (FlitBeats),
        .FLITS (3)
    ) u_rx_fifo (
        .wr_clk       (word_clk),
        .wr_rst_n     (rx_fifo_word_rst_n[s]),
        .wr_valid     (prx_valid[s]),
        .wr_ready     (prx_ready[s]),
        .wr_beat      (prx_beat[s]),
        .wr_side      (prx_crc_ok[s]),
        .rd_clk       (clk),
        .rd_rst_n     (rx_fifo_core_rst_n[s]),
        .rd_valid     (lrx_valid[s]),
        .rd_ready     (lrx_ready[s]),
        .rd_beat      (lrx_beat[s]),
        .rd_side      (lrx_crc_ok[s]),
        .rd_beat_idx  (lrx_idx[s]),
        .wr_flit_space(prx_space[s]),
        .rd_flit_avail(lrx_avail[s])
    );

    lbn_link_rx u_rx (
        .clk                  (clk),
        .rst_n                (core_rst_n[s]),
        .link_reset           (link_reset[s]),
        .tc_link_up           (link_up),
        .cfg_ack_coalesce     (cfg_ack_coalesce),
        .cfg_crc_retrain_limit(cfg_crc_retrain_limit),
        .fifo_lrx_valid       (lrx_valid[s]),
        .lrx_fifo_ready       (lrx_ready[s]),
        .fifo_lrx_beat        (lrx_beat[s]),
        .fifo_lrx_crc_ok      (lrx_crc_ok[s]),
        .fifo_lrx_beat_idx    (lrx_idx[s]),
        .lrx_dfr_valid        (dfr_valid[s]),
        .lrx_dfr_beat         (dfr_beat[s]),
        .lrx_dfr_beat_idx     (dfr_idx[s]),
        .lrx_ltx              (rx_to_tx[s]),
        .lrx_cm_upd_valid     (cm_rx_valid[s]),
        .lrx_cm_upd           (cm_rx[s]),
        .lrx_tc_retrain_req   (crc_retrain[s]),
        .lrx_tc_far_retrain   (far_retrain[s]),
        .lrx_rg_event         (link_events[s])
    );
  end

  // test state
  longint cycle;
  longint word_cycle;
  bit traffic_on;
  int gap_max;
  int corrupt_ppm[Sides];
  int drop_ppm[Sides];
  bit block_all[Sides];
  int extra_delay[Sides];
  flit_t sent_q[Sides][$];
  wire_flit_t wire_q[Sides][$];
  longint flit_serial;
  longint delivered[Sides];
  longint sent_total[Sides];
  longint crc_checked;
  longint nop_seen;
  longint corrupt_marked[Sides];
  longint corrupt_written[Sides];
  longint crc_events[Sides];
  longint far_retrain_seen[Sides];
  longint retrain_leaves[Sides];
  longint retrain_bit_taken[Sides];
  longint retrain_bit_at_leave[Sides];
  bit first_flit_watch[Sides];
  bit first_flit_bit[Sides];
  longint crc_retrain_seen[Sides];
  longint replays[Sides];
  longint cov_nak_mid_replay;
  longint cov_timer_replay;
  longint cov_retrain_replay;
  longint cov_window_full;
  longint cov_wrap_full;
  longint cov_ack_skip;
  longint cov_output_abort;
  longint cov_duplicate;
  longint cov_nak_idle;
  longint forged_sent;
  longint dropped[Sides];
  int kind_idle_req[Sides];
  bit hold_retrain[Sides];
  logic [Sides-1:0] renumber_check;
  logic [SeqW-1:0] renumber_seq[Sides];
  int renumber_flits[Sides];
  int kind_idle_done[Sides];
  longint launch_cycle_q[Sides][$];
  logic [SeqW-1:0] first_seq[Sides];
  longint latency_min;
  longint latency_max;
  longint seq_errors[Sides];
  longint nak_replays[Sides];
  longint timer_replays[Sides];
  longint credit_serial[Sides];
  longint credit_seen[Sides];

  function automatic void fail(input string reason);
    $display("FAIL lbn_link_tx_tb: %s (cycle %0d)", reason, cycle);
    $fatal(1, reason);
  endfunction

  function automatic bit chance(input int ppm);
    return (ppm > 0) && ($urandom_range(PpmScale - 1, 0) < ppm);
  endfunction

  // clocks: core 533 MHz, word 500 MHz
  initial begin
    clk = 1'b0;
    forever begin
      #937 clk = 1'b1;
      #938 clk = 1'b0;
    end
  end

  initial begin
    word_clk = 1'b0;
    forever #1000 word_clk = ~word_clk;
  end

  // fifo resets fall together and rise in their own domains
  for (genvar s = 0; s < Sides; s++) begin : g_fifo_reset
    logic tx_core_q;
    logic tx_word_q;
    logic rx_core_q;
    logic rx_word_q;

    always @(posedge clk or negedge tx_fifo_rst_n[s]) begin
      if (!tx_fifo_rst_n[s]) tx_core_q <= 1'b0;
      else tx_core_q <= 1'b1;
    end

    always @(posedge word_clk or negedge tx_fifo_rst_n[s]) begin
      if (!tx_fifo_rst_n[s]) tx_word_q <= 1'b0;
      else tx_word_q <= 1'b1;
    end

    always @(posedge clk or negedge rx_fifo_rst_n[s]) begin
      if (!rx_fifo_rst_n[s]) rx_core_q <= 1'b0;
      else rx_core_q <= 1'b1;
    end

    always @(posedge word_clk or negedge rx_fifo_rst_n[s]) begin
      if (!rx_fifo_rst_n[s]) rx_word_q <= 1'b0;
      else rx_word_q <= 1'b1;
    end

    assign tx_fifo_core_rst_n[s] = tx_core_q;
    assign tx_fifo_word_rst_n[s] = tx_word_q;
    assign rx_fifo_core_rst_n[s] = rx_core_q;
    assign rx_fifo_word_rst_n[s] = rx_word_q;
  end

  // zlib crc over flit bytes 0 to 11 and 16 to 255
  function automatic int unsigned reference_crc(input flit_t flit);
    byte unsigned message[MessageBytes];
    for (int b = 0; b < FlitBytes; b++) begin
      if (b < CrcByte) begin
        message[b] = flit[b/64][8*(b%64)+:8];
      end else if (b >= CrcByte + 4) begin
        message[b-4] = flit[b/64][8*(b%64)+:8];
      end
    end
    return lbn_zlib_crc32(message, MessageBytes);
  endfunction

  // crc and slot 0 checks on every flit that leaves a die
  function automatic void check_flit(input int side, input flit_t flit);
    int unsigned expected;
    int unsigned carried;
    flit_hdr_t   header;
    expected = reference_crc(flit);
    carried  = flit[0][8*CrcByte+:32];
    if (carried !== expected) begin
      fail($sformatf("side %0d flit crc %08x, zlib gives %08x", side, carried, expected));
    end
    header = flit_hdr_t'(flit[0][SlotW-1:0]);
    if (header.kind != FLIT_DATA && header.kind != FLIT_NOP) begin
      fail($sformatf("side %0d sent flit kind %0d", side, header.kind));
    end
    if (header.rsvd != '0) begin
      fail("reserved slot 0 bits set");
    end
    if (header.kind == FLIT_NOP) begin
      if (flit[3:1] != '0 || flit[0][BeatW-1:SlotW] != '0) begin
        fail("nop flit carries payload");
      end
      nop_seen++;
    end
    crc_checked++;
  endfunction

  // phy transmit: one flit or one idle slot every four word clocks
  logic [1:0] word_phase_q;
  logic [Sides-1:0] ptx_busy_q;
  flit_t ptx_flit[Sides];

  assign ptx_ready = ptx_busy_q;

  always @(posedge word_clk) begin
    word_cycle   <= word_cycle + 1;
    word_phase_q <= word_phase_q + 1'b1;
    for (int s = 0; s < Sides; s++) begin
      if (!tx_fifo_word_rst_n[s]) begin
        ptx_busy_q[s] <= 1'b0;
      end else begin
        if (ptx_busy_q[s] && ptx_valid[s]) begin
          ptx_flit[s][ptx_idx[s]] = ptx_beat[s];
          if (ptx_idx[s] == 2'd3) begin
            wire_flit_t sent;
            check_flit(s, ptx_flit[s]);
            if (ptx_flit[s][0][25]) retrain_bit_taken[s]++;
            if (first_flit_watch[s]) begin
              first_flit_bit[s]   = ptx_flit[s][0][25];
              first_flit_watch[s] = 1'b0;
            end
            sent.flit = ptx_flit[s];
            if (hold_retrain[s]) begin
              // a far link layer that keeps the retrain bit set in every flit
              sent.flit[0][25] = 1'b1;
              sent.flit[0][8*CrcByte+:32] = reference_crc(sent.flit);
            end
            sent.due = word_cycle + WireDelayWords + extra_delay[s];
            sent.corrupt = chance(corrupt_ppm[s]);
            sent.kind_idle = 1'b0;
            if (kind_idle_done[s] != kind_idle_req[s] && ptx_flit[s][0][1:0] == FLIT_DATA) begin
              sent.corrupt   = 1'b1;
              sent.kind_idle = 1'b1;
              kind_idle_done[s]++;
            end
            if (sent.corrupt) corrupt_marked[s]++;
            if (!block_all[s] && !chance(drop_ppm[s])) begin
              wire_q[s].push_back(sent);
            end else begin
              dropped[s]++;
            end
          end
        end
        if (word_phase_q == 2'd3) begin
          ptx_busy_q[s] <= link_up && ptx_avail[s];
        end
      end
    end
  end

  // phy receive: whole flits into the rx fifo with the crc verdict
  logic [Sides-1:0] prx_busy_q;
  logic [Sides-1:0][1:0] prx_count_q;
  flit_t prx_flit_q[Sides];
  logic [Sides-1:0] prx_bad_q;

  assign prx_valid = prx_busy_q;
  always_comb begin
    for (int r = 0; r < Sides; r++) begin
      prx_beat[r]   = prx_flit_q[r][prx_count_q[r]];
      prx_crc_ok[r] = !prx_bad_q[r];
    end
  end

  always @(posedge word_clk) begin
    for (int r = 0; r < Sides; r++) begin
      automatic int s = Sides - 1 - r;
      automatic bit free_now;
      if (!rx_fifo_word_rst_n[r]) begin
        prx_busy_q[r]  <= 1'b0;
        prx_count_q[r] <= '0;
      end else begin
        free_now = !prx_busy_q[r] || (prx_ready[r] && prx_count_q[r] == 2'd3);
        if (prx_busy_q[r] && prx_ready[r]) begin
          prx_count_q[r] <= prx_count_q[r] + 1'b1;
          if (prx_count_q[r] == 2'd3) begin
            prx_busy_q[r] <= 1'b0;
          end
        end
        if (free_now && link_up && prx_space[r] && wire_q[s].size() > 0 &&
            wire_q[s][0].due <= word_cycle) begin
          wire_flit_t arriving;
          int flip_beat;
          int flip_bit;
          arriving = wire_q[s].pop_front();
          if (arriving.kind_idle) begin
            // the crc covers the kind, so the verdict is bad
            arriving.flit[0][1:0] = FLIT_IDLE;
            corrupt_written[r]++;
          end else if (arriving.corrupt) begin
            flip_beat = $urandom_range(FlitBeats - 1, 0);
            flip_bit = $urandom_range(BeatW - 1, 0);
            arriving.flit[flip_beat][flip_bit] = !arriving.flit[flip_beat][flip_bit];
            corrupt_written[r]++;
          end
          prx_flit_q[r]  <= arriving.flit;
          prx_bad_q[r]   <= arriving.corrupt;
          prx_busy_q[r]  <= 1'b1;
          prx_count_q[r] <= '0;
        end
      end
    end
  end

  // packer model, random flits with random gaps
  int pk_idx[Sides];
  int pk_gap[Sides];
  flit_t pk_flit[Sides];

  function automatic flit_t random_flit(input int side);
    flit_t flit;
    for (int b = 0; b < FlitBeats; b++) begin
      for (int w = 0; w < BeatW / 32; w++) begin
        flit[b][32*w+:32] = $urandom;
      end
    end
    flit[0][SlotW-1:0] = '0;
    flit[0][SlotW+:64] = {32'(side), 32'(flit_serial)};
    flit_serial++;
    return flit;
  endfunction

  always @(posedge clk) begin
    for (int s = 0; s < Sides; s++) begin
      // flits still owed are forgotten once the receiving die restarts
      if (!core_rst_n[Sides-1-s] || link_reset[Sides-1-s]) begin
        sent_q[s].delete();
      end
      if (!core_rst_n[s] || link_reset[s]) begin
        pk_valid[s] <= 1'b0;
        pk_sof[s]   <= 1'b0;
        pk_idx[s] = 0;
      end else if (pk_valid[s] && pk_ready[s]) begin
        if (pk_idx[s] == 0) begin
          sent_q[s].push_back(pk_flit[s]);
          sent_total[s]++;
        end
        if (pk_idx[s] == FlitBeats - 1) begin
          pk_idx[s] = 0;
          pk_gap[s] = (gap_max > 0 && $urandom_range(1, 0) == 1) ? $urandom_range(gap_max, 1) : 0;
          if (pk_gap[s] == 0 && traffic_on) begin
            pk_flit[s] = random_flit(s);
            pk_sof[s]  <= 1'b1;
            pk_beat[s] <= pk_flit[s][0];
          end else begin
            pk_valid[s] <= 1'b0;
          end
        end else begin
          pk_idx[s] = pk_idx[s] + 1;
          pk_sof[s]  <= 1'b0;
          pk_beat[s] <= pk_flit[s][pk_idx[s]];
        end
      end else if (!pk_valid[s]) begin
        if (pk_gap[s] > 0) begin
          pk_gap[s] = pk_gap[s] - 1;
        end else if (traffic_on) begin
          pk_flit[s] = random_flit(s);
          pk_valid[s] <= 1'b1;
          pk_sof[s]   <= 1'b1;
          pk_beat[s]  <= pk_flit[s][0];
        end
      end
    end
  end

  // credit fields carry a serial number that must arrive in order
  always_comb begin
    for (int s = 0; s < Sides; s++) begin
      cm_upd[s][0] = '0;
      cm_upd[s][0].valid = 1'b1;
      cm_upd[s][0].chan = 3'(s);
      cm_upd[s][0].hdr_limit = credit_serial[s][11:0];
      cm_upd[s][0].data_limit = credit_serial[s][23:12];
      cm_upd[s][1] = cm_upd[s][0];
      cm_upd[s][1].tlp_class = 2'd1;
    end
  end

  // delivery scoreboard and event counters
  flit_t dfr_flit[Sides];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int r = 0; r < Sides; r++) begin
      automatic int s = Sides - 1 - r;
      if (cm_upd_taken[r]) begin
        credit_serial[r]++;
      end
      if (!core_rst_n[r] || link_reset[r]) begin
        credit_seen[r] = -1;
      end else begin
        if (dfr_valid[r]) begin
          dfr_flit[r][dfr_idx[r]] = dfr_beat[r];
          if (dfr_idx[r] == 2'd3) begin
            flit_t expected;
            if (sent_q[s].size() == 0) begin
              fail($sformatf(
                   "side %0d delivered a flit that was never sent or was delivered twice", r));
            end
            expected = sent_q[s].pop_front();
            if (dfr_flit[r][3:1] != expected[3:1] ||
                dfr_flit[r][0][BeatW-1:SlotW] != expected[0][BeatW-1:SlotW]) begin
              fail($sformatf(
                   "side %0d delivered flit %0d out of order, expected %0d",
                   r,
                   dfr_flit[r][0][SlotW+:32],
                   expected[0][SlotW+:32]
                   ));
            end
            delivered[r]++;
          end
        end
        if (cm_rx_valid[r] && cm_rx[r][0].valid) begin
          automatic longint serial = longint'({cm_rx[r][0].data_limit, cm_rx[r][0].hdr_limit});
          if (cm_rx[r][0].chan != 3'(s) || cm_rx[r][1].tlp_class != 2'd1 ||
              cm_rx[r][1].hdr_limit != cm_rx[r][0].hdr_limit) begin
            fail("credit fields garbled");
          end
          if (serial <= credit_seen[r] || serial >= credit_serial[s]) begin
            fail($sformatf(
                 "credit update %0d after %0d, sender at %0d",
                 serial,
                 credit_seen[r],
                 credit_serial[s]
                 ));
          end
          credit_seen[r] = serial;
        end
      end
      if (link_events[r].crc_error) crc_events[r]++;
      if (link_events[r].duplicate) cov_duplicate++;
      if (link_events[r].seq_error) seq_errors[r]++;
      if (far_retrain[r]) far_retrain_seen[r]++;
      if (retrain_leave[r]) begin
        retrain_leaves[r]++;
        retrain_bit_at_leave[r] = retrain_bit_taken[r];
      end
      if (crc_retrain[r]) crc_retrain_seen[r]++;
      if (replay_event[r]) replays[r]++;
    end
  end

  // packer handshake to the first write of beat 0, for first transmissions only
  for (genvar s = 0; s < Sides; s++) begin : g_latency
    flit_hdr_t written_header;
    assign written_header = flit_hdr_t'(ltx_beat[s][SlotW-1:0]);

    always @(posedge clk) begin
      if (!core_rst_n[s] || link_reset[s]) begin
        launch_cycle_q[s].delete();
        first_seq[s] = '0;
      end else begin
        if (pk_valid[s] && pk_ready[s] && pk_sof[s]) begin
          launch_cycle_q[s].push_back(cycle);
        end
        if (renumber_check[s] && renumber_flits[s] < RenumberFlits && ltx_valid[s] &&
            ltx_ready[s] && !g_side[s].u_tx.out_active_q) begin
          if (written_header.seq != renumber_seq[s]) begin
            fail($sformatf(
                 "side %0d wrote a flit with sequence %0d after a link reset, expected %0d",
                 s,
                 written_header.seq,
                 renumber_seq[s]
                 ));
          end
          if (written_header.kind == FLIT_DATA) renumber_seq[s] = renumber_seq[s] + 1'b1;
          renumber_flits[s]++;
        end
        if (ltx_valid[s] && ltx_ready[s] && !g_side[s].u_tx.out_active_q &&
            written_header.kind == FLIT_DATA && written_header.seq == first_seq[s]) begin
          automatic longint latency = cycle - launch_cycle_q[s].pop_front();
          if (latency < latency_min) latency_min = latency;
          if (latency > latency_max) latency_max = latency;
          first_seq[s] = first_seq[s] + 1'b1;
        end
      end
    end
  end

  // coverage of the protocol corners, read from the link tx state
  always @(posedge clk) begin
    if (g_side[0].u_tx.replay_start && g_side[0].u_tx.replay_active_q && g_side[0].u_tx.nak_take)
      cov_nak_mid_replay++;
    if (g_side[1].u_tx.replay_start && g_side[1].u_tx.replay_active_q && g_side[1].u_tx.nak_take)
      cov_nak_mid_replay++;
    if (g_side[0].u_tx.replay_start && g_side[0].u_tx.replay_timer_expired) begin
      cov_timer_replay++;
      timer_replays[0]++;
    end
    if (g_side[1].u_tx.replay_start && g_side[1].u_tx.replay_timer_expired) begin
      cov_timer_replay++;
      timer_replays[1]++;
    end
    if (g_side[0].u_tx.replay_start && g_side[0].u_tx.nak_take) nak_replays[0]++;
    if (g_side[1].u_tx.replay_start && g_side[1].u_tx.nak_take) nak_replays[1]++;
    if (g_side[0].u_tx.replay_start && replay_req[0]) cov_retrain_replay++;
    if (g_side[1].u_tx.replay_start && replay_req[1]) cov_retrain_replay++;
    if (g_side[0].u_tx.outstanding_q == 7'd64) cov_window_full++;
    if (g_side[0].u_tx.launch_packer && g_side[0].u_tx.outstanding_q == 7'd63 &&
        g_side[0].u_tx.next_seq_q < g_side[0].u_tx.acked_seq_q + 10'd1)
      cov_wrap_full++;
    if (g_side[0].u_tx.replay_active_q && g_side[0].u_tx.ack_take &&
        g_side[0].u_tx.replay_offset < g_side[0].u_tx.ack_released)
      cov_ack_skip++;
    if (g_side[1].u_tx.replay_active_q && g_side[1].u_tx.ack_take &&
        g_side[1].u_tx.replay_offset < g_side[1].u_tx.ack_released)
      cov_ack_skip++;
    if (g_side[0].u_tx.out_active_q && !g_side[0].u_tx.out_drop_q && !ltx_ready[0])
      cov_output_abort++;
    if (g_side[1].u_tx.out_active_q && !g_side[1].u_tx.out_drop_q && !ltx_ready[1])
      cov_output_abort++;
    if (g_side[0].u_tx.nak_take && g_side[0].u_tx.outstanding_q == '0) cov_nak_idle++;
    if (g_side[1].u_tx.nak_take && g_side[1].u_tx.outstanding_q == '0) cov_nak_idle++;
  end

  // watchdog
  always @(posedge clk) begin
    if (cycle > WatchdogCycles) begin
      fail("watchdog expired");
    end
  end

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic set_errors(input int corrupt, input int drop);
    for (int s = 0; s < Sides; s++) begin
      corrupt_ppm[s] = corrupt;
      drop_ppm[s] = drop;
    end
  endtask

  // stop traffic and wait until every sent flit is delivered exactly once
  task automatic drain(input string phase);
    int waited = 0;
    traffic_on = 1'b0;
    wait_cycles(8);
    while (sent_q[0].size() != 0 || sent_q[1].size() != 0 || pk_valid != '0) begin
      wait_cycles(1);
      waited++;
      if (waited > DrainCycles) begin
        fail($sformatf(
             "%s: %0d and %0d flits never delivered", phase, sent_q[0].size(), sent_q[1].size()));
      end
    end
    // all acknowledged too
    while (g_side[0].u_tx.outstanding_q != '0 || g_side[1].u_tx.outstanding_q != '0) begin
      wait_cycles(1);
      waited++;
      if (waited > DrainCycles) begin
        fail($sformatf("%s: flits never acknowledged", phase));
      end
    end
    $display("  %s: drained, delivered %0d / %0d flits", phase, delivered[0], delivered[1]);
  endtask

  task automatic flush_wire();
    for (int s = 0; s < Sides; s++) begin
      wire_q[s].delete();
    end
  endtask

  task automatic pulse_fifo_reset(input logic [Sides-1:0] tx_mask, input logic [Sides-1:0] rx_mask);
    @(negedge clk);
    tx_fifo_rst_n = ~tx_mask;
    rx_fifo_rst_n = ~rx_mask;
    wait_cycles(4);
    @(negedge clk);
    tx_fifo_rst_n = '1;
    rx_fifo_rst_n = '1;
    wait_cycles(4);
  endtask

  // a software retrain request on one side, which must leave the link only after a whole flit
  // with the bit has gone to the phy, and within its bound
  task automatic request_retrain(input int side, input string phase);
    longint leaves_before;
    longint taken_before;
    longint start;
    leaves_before = retrain_leaves[side];
    taken_before  = retrain_bit_taken[side];
    @(negedge clk);
    retrain_req[side] = 1'b1;
    start = cycle;
    @(negedge clk);
    retrain_req[side] = 1'b0;
    while (retrain_leaves[side] == leaves_before && cycle - start < 4 * RetrainLeaveCycles) begin
      wait_cycles(1);
    end
    if (retrain_leaves[side] != leaves_before + 1) begin
      fail($sformatf("%s: retrain request never left the link", phase));
    end
    if (cycle - start > RetrainLeaveCycles) begin
      fail($sformatf("%s: link left %0d cycles after the request, bound %0d", phase, cycle - start,
                     RetrainLeaveCycles));
    end
    if (retrain_bit_at_leave[side] == taken_before) begin
      fail($sformatf("%s: link left before a flit with the retrain bit reached the phy", phase));
    end
    $display("  %s: link left %0d cycles after the request, %0d flits with the bit sent", phase,
             cycle - start, retrain_bit_at_leave[side] - taken_before);
    wait_cycles(400);
    if (retrain_leaves[side] != leaves_before + 1) begin
      fail($sformatf("%s: one request left the link %0d times", phase,
                     retrain_leaves[side] - leaves_before));
    end
  endtask

  // in-band retrain, the link layer keeps its state and replays
  task automatic retrain(input bit reset_fifos, input int down_cycles);
    @(negedge clk);
    link_up = 1'b0;
    wait_cycles(down_cycles);
    flush_wire();
    if (reset_fifos) begin
      pulse_fifo_reset('1, '1);
    end
    @(negedge clk);
    link_up = 1'b1;
    replay_req = '1;
    @(negedge clk);
    replay_req = '0;
  endtask

  // link restart, training discards the flits left in both tx fifos
  task automatic link_restart(input int down_cycles);
    @(negedge clk);
    link_up = 1'b0;
    wait_cycles(down_cycles);
    flush_wire();
    pulse_fifo_reset('1, '0);
    @(negedge clk);
    link_reset = '1;
    @(negedge clk);
    link_reset = '0;
    wait_cycles(4);
    @(negedge clk);
    link_up = 1'b1;
  endtask

  // core reset of side a in the middle of traffic
  task automatic core_reset_a(input int down_cycles);
    @(negedge clk);
    link_up = 1'b0;
    core_rst_n[0] = 1'b0;
    tx_fifo_rst_n[0] = 1'b0;
    rx_fifo_rst_n[0] = 1'b0;
    flush_wire();
    wait_cycles(down_cycles);
    pulse_fifo_reset(2'b10, 2'b00);
    @(negedge clk);
    link_reset[1] = 1'b1;
    @(negedge clk);
    link_reset[1] = 1'b0;
    core_rst_n[0] = 1'b1;
    tx_fifo_rst_n[0] = 1'b1;
    rx_fifo_rst_n[0] = 1'b1;
    wait_cycles(8);
    @(negedge clk);
    link_up = 1'b1;
  endtask

  // a nop with a good crc and an ack outside the window of the receiving link tx
  task automatic forge_ack(input int side, input logic [SeqW-1:0] ack_seq);
    wire_flit_t forged;
    flit_hdr_t  header;
    header = '0;
    header.kind = FLIT_NOP;
    header.ack_seq = ack_seq;
    forged.flit = '0;
    forged.flit[0][SlotW-1:0] = header;
    forged.flit[0][8*CrcByte+:32] = reference_crc(forged.flit);
    forged.due = word_cycle;
    forged.corrupt = 1'b0;
    forged.kind_idle = 1'b0;
    wire_q[side].push_back(forged);
    forged_sent++;
  endtask

  task automatic expect_nonzero(input string what, input longint count);
    if (count == 0) begin
      fail($sformatf("scenario never reached: %s", what));
    end
  endtask

  // goodput over a saturated link, both directions
  task automatic measure_goodput(input int ppm, output real goodput);
    longint start_word;
    longint start_delivered;
    longint start_errors;
    traffic_on = 1'b1;
    gap_max = 0;
    set_errors(ppm, 0);
    wait_cycles(2000);
    start_word = word_cycle;
    start_delivered = delivered[0] + delivered[1];
    start_errors = corrupt_written[0] + corrupt_written[1];
    while (delivered[0] + delivered[1] - start_delivered < 2 * GoodputFlits) begin
      wait_cycles(100);
    end
    goodput = real'(delivered[0] + delivered[1] - start_delivered) /
        (2.0 * real'(word_cycle - start_word) / real'(FlitBeats));
    set_errors(0, 0);
    $display("  goodput at %0d ppm: %0d flits, %0d corrupted, %.4f of the link", ppm,
             delivered[0] + delivered[1] - start_delivered,
             corrupt_written[0] + corrupt_written[1] - start_errors, goodput);
    drain($sformatf("goodput at %0d ppm", ppm));
  endtask

  initial begin
    real goodput_clean;
    real goodput_errors;
    longint crc_before[Sides];
    longint corrupt_before[Sides];
    longint replays_before;
    longint marked_before;
    longint dropped_before;
    longint seq_errors_before;
    longint nak_replays_before;
    longint timer_replays_before;
    logic [1:0] cut_beat;
    longint nop_before;
    longint far_before[Sides];
    int held_waited;

    void'($urandom(Seed));
    $display("lbn_link_tx_tb: seed %08x", Seed);
    cycle = 0;
    latency_min = WatchdogCycles;
    latency_max = 0;
    word_cycle = 0;
    word_phase_q = '0;
    flit_serial = 0;
    traffic_on = 1'b0;
    gap_max = 6;
    set_errors(0, 0);
    kind_idle_req = '{default: 0};
    hold_retrain = '{default: 1'b0};
    renumber_check = '0;
    kind_idle_done = '{default: 0};
    block_all = '{default: 1'b0};
    extra_delay = '{default: 0};
    credit_serial = '{default: 0};
    credit_seen = '{default: -1};
    // resets fall before the first clock edge so every asynchronous reset takes
    core_rst_n = '1;
    tx_fifo_rst_n = '1;
    rx_fifo_rst_n = '1;
    #100;
    core_rst_n = '0;
    tx_fifo_rst_n = '0;
    rx_fifo_rst_n = '0;
    link_up = 1'b0;
    link_reset = '0;
    replay_req = '0;
    retrain_req = '0;
    cfg_ack_coalesce = 16'd8;
    cfg_ack_timer = 16'd64;
    cfg_replay_timer = 16'd512;
    cfg_crc_retrain_limit = 8'd16;
    wait_cycles(5);
    @(negedge clk);
    core_rst_n = '1;
    tx_fifo_rst_n = '1;
    rx_fifo_rst_n = '1;
    wait_cycles(5);
    @(negedge clk);
    link_up = 1'b1;

    // clean traffic with random gaps
    traffic_on = 1'b1;
    wait_cycles(6000);
    drain("clean traffic");
    if (nop_seen == 0) fail("no nop flit seen while idle");

    // slot 0 retrain request reaches the far side, on an idle link and under full traffic
    request_retrain(0, "retrain bit, idle");
    traffic_on = 1'b1;
    gap_max = 0;
    wait_cycles(600);
    request_retrain(0, "retrain bit, traffic");
    drain("retrain bit");
    gap_max = 6;

    // Both dies go down as soon as b takes the request, so the last good flit b saw carried the
    // bit. A request made at once when the link is back, with no ack nop ahead of it, must still
    // reach b.
    cfg_ack_timer = 16'd0;
    wait_cycles(200);
    far_before = far_retrain_seen;
    @(negedge clk);
    retrain_req[0] = 1'b1;
    @(negedge clk);
    retrain_req[0] = 1'b0;
    held_waited = 0;
    while (far_retrain_seen[1] == far_before[1] && held_waited < 1000) begin
      wait_cycles(1);
      held_waited++;
    end
    if (!g_side[1].u_rx.far_retrain_held_q) fail("retrain bit: b holds no retrain bit");
    first_flit_watch[0] = 1'b1;
    retrain(1'b1, 40);
    request_retrain(0, "retrain bit, at link up");
    if (first_flit_watch[0] || !first_flit_bit[0]) begin
      fail("retrain bit: the first flit after the retrain did not carry the bit");
    end
    if (far_retrain_seen[1] != far_before[1] + 2) begin
      fail($sformatf("retrain bit: %0d requests seen at b across a retrain, expected 2",
                     far_retrain_seen[1] - far_before[1]));
    end
    cfg_ack_timer = 16'd64;
    drain("retrain bit at link up");
    if (far_retrain_seen[1] != 4 || far_retrain_seen[0] != 0 || retrain_leaves[1] != 0) begin
      fail($sformatf("four retrain requests seen %0d times at b", far_retrain_seen[1]));
    end

    // random corruption and loss in both directions
    crc_before = crc_events;
    corrupt_before = corrupt_written;
    traffic_on = 1'b1;
    set_errors(10000, 2000);
    wait_cycles(60000);
    set_errors(0, 0);
    drain("random errors");
    for (int r = 0; r < Sides; r++) begin
      if (crc_events[r] - crc_before[r] != corrupt_written[r] - corrupt_before[r]) begin
        fail($sformatf(
             "side %0d counted %0d crc errors for %0d corrupted flits",
             r,
             crc_events[r] - crc_before[r],
             corrupt_written[r] - corrupt_before[r]
             ));
      end
    end
    expect_nonzero("nak during a replay", cov_nak_mid_replay);
    expect_nonzero("duplicate dropped", cov_duplicate);
    if (crc_retrain_seen[0] + crc_retrain_seen[1] != 0) begin
      fail("retrain requested at a 1% error rate");
    end

    // one lost flit: the gap raises a nak and the sender replays before its timer
    traffic_on = 1'b1;
    gap_max = 0;
    wait_cycles(500);
    dropped_before = dropped[0];
    seq_errors_before = seq_errors[1];
    nak_replays_before = nak_replays[0];
    timer_replays_before = timer_replays[0];
    drop_ppm[0] = PpmScale;
    while (dropped[0] == dropped_before) wait_cycles(1);
    drop_ppm[0] = 0;
    drain("lost flit");
    if (seq_errors[1] == seq_errors_before) fail("lost flit raised no sequence error");
    if (nak_replays[0] != nak_replays_before + 1 || timer_replays[0] != timer_replays_before) begin
      fail("lost flit not recovered by exactly one nak replay");
    end

    // lost acks: the reverse direction goes silent, the window fills, the timer replays
    gap_max = 0;
    traffic_on = 1'b1;
    wait_cycles(500);
    block_all[1] = 1'b1;
    wait_cycles(3000);

    // acks return while a timer replay runs, so they release flits ahead of the replay pointer
    timer_replays_before = timer_replays[0];
    while (timer_replays[0] == timer_replays_before) wait_cycles(1);
    block_all[1] = 1'b0;
    drain("lost acks");
    expect_nonzero("replay buffer full", cov_window_full);
    expect_nonzero("replay timer expiry", cov_timer_replay);
    expect_nonzero("ack releases past the replay pointer", cov_ack_skip);

    // lost nak: one corrupted flit and every reply dropped for a while
    traffic_on = 1'b1;
    wait_cycles(500);
    marked_before  = corrupt_marked[0];
    corrupt_ppm[0] = PpmScale;
    while (corrupt_marked[0] == marked_before) wait_cycles(1);
    corrupt_ppm[0] = 0;
    block_all[1]   = 1'b1;
    wait_cycles(300);
    block_all[1] = 1'b0;
    drain("lost nak");

    // sequence wrap with the buffer full: a long reverse delay keeps 64 flits outstanding
    cfg_replay_timer = 16'd2000;
    extra_delay[1] = 600;
    traffic_on = 1'b1;
    gap_max = 0;
    wait_cycles(12000);
    drain("wrap with full buffer");
    extra_delay[1]   = 0;
    cfg_replay_timer = 16'd512;
    wait_cycles(1500);
    expect_nonzero("sequence wrap with the buffer full", cov_wrap_full);

    // acks outside the window are ignored
    traffic_on = 1'b1;
    gap_max = 2;
    set_errors(5000, 0);
    for (int i = 0; i < 40; i++) begin
      wait_cycles($urandom_range(200, 20));
      forge_ack(0, g_side[1].u_tx.acked_seq_q + SeqW'($urandom_range(900, 70)));
      forge_ack(1, g_side[0].u_tx.acked_seq_q - SeqW'($urandom_range(40, 1)));
    end
    set_errors(0, 0);
    drain("acks outside the window");

    // repeated crc failures request a retrain
    traffic_on = 1'b1;
    wait_cycles(300);
    corrupt_ppm[0] = PpmScale;
    wait_cycles(200);
    corrupt_ppm[0] = 0;
    drain("crc failure burst");
    if (crc_retrain_seen[1] == 0) fail("no retrain request after a burst of crc failures");

    // retrains in the middle of traffic and of replays
    traffic_on = 1'b1;
    gap_max = 3;
    set_errors(5000, 0);
    for (int i = 0; i < 12; i++) begin
      wait_cycles($urandom_range(1500, 100));
      if (i % 3 == 2) begin
        // transmit word domain reset that cuts a flit the link tx is writing
        cut_beat = 2'($urandom_range(3, 1));
        while (!(g_side[0].u_tx.out_active_q && g_side[0].u_tx.out_idx_q == cut_beat)) begin
          wait_cycles(1);
        end
        @(negedge clk);
        tx_fifo_rst_n[0] = 1'b0;
        @(negedge clk);
        tx_fifo_rst_n[0] = 1'b1;
      end
      retrain(i % 2 == 0, $urandom_range(300, 20));
    end
    set_errors(0, 0);
    drain("retrain");
    expect_nonzero("replay after retrain", cov_retrain_replay);
    expect_nonzero("flit cut by a tx fifo reset", cov_output_abort);

    // link restart and core reset in the middle of traffic
    for (int i = 0; i < 4; i++) begin
      traffic_on = 1'b1;
      set_errors(5000, 1000);
      wait_cycles($urandom_range(3000, 300));
      if (i % 2 == 0) begin
        link_restart($urandom_range(200, 20));
      end else begin
        core_reset_a($urandom_range(200, 20));
      end
      wait_cycles(2000);
      set_errors(0, 0);
      drain("reset");
    end

    // goodput with a 200 ns round trip on the wire
    replays_before = replays[0] + replays[1];
    measure_goodput(0, goodput_clean);
    if (replays[0] + replays[1] != replays_before) fail("replay on an error-free link");
    measure_goodput(100, goodput_errors);
    $display("  wire round trip %0d ns", 4 * WireDelayWords);
    $display("  goodput: %.4f of the link error free, %.4f at a 1e-4 flit error rate (loss %.3f%%)",
             goodput_clean, goodput_errors, 100.0 * (1.0 - goodput_errors / goodput_clean));
    if (goodput_clean < 0.97) fail("error-free goodput below 97% of the link");
    if (goodput_errors < 0.98 * goodput_clean) fail("goodput loss over 2% at 1e-4");

    // A data flit whose kind reads idle has a bad crc, so it must count as a
    // crc error and be replayed by one nak. The flits behind it still show
    // as sequence errors until the replay arrives.
    traffic_on = 1'b1;
    gap_max = 0;
    wait_cycles(500);
    crc_before = crc_events;
    nak_replays_before = nak_replays[0];
    timer_replays_before = timer_replays[0];
    kind_idle_req[0]++;
    while (kind_idle_done[0] != kind_idle_req[0]) wait_cycles(1);
    drain("kind read as idle");
    if (crc_events[1] != crc_before[1] + 1) begin
      fail($sformatf("kind read as idle: %0d crc errors, expected 1", crc_events[1] - crc_before[1]
           ));
    end
    if (nak_replays[0] != nak_replays_before + 1 || timer_replays[0] != timer_replays_before) begin
      fail("kind read as idle: not recovered by exactly one nak replay");
    end

    // A retrain bit that a sends in every flit is one request for each time
    // the link is up. The testbench retrains on the first far request, and
    // the bit still held after the retrain is exactly one more.
    traffic_on = 1'b1;
    wait_cycles(200);
    far_before = far_retrain_seen;
    hold_retrain[0] = 1'b1;
    for (int r = 0; r < 2; r++) begin
      held_waited = 0;
      while (far_retrain_seen[1] == far_before[1] + r && held_waited < 1000) begin
        wait_cycles(1);
        held_waited++;
      end
      wait_cycles(1000);
      if (far_retrain_seen[1] != far_before[1] + r + 1) begin
        fail($sformatf("held retrain bit: %0d requests seen at b in link period %0d, expected %0d",
                       far_retrain_seen[1] - far_before[1], r, r + 1));
      end
      if (r == 0) retrain(1'b0, 40);
    end
    hold_retrain[0] = 1'b0;
    wait_cycles(200);
    if (far_retrain_seen[1] != far_before[1] + 2 || far_retrain_seen[0] != far_before[0]) begin
      fail($sformatf(
           "held retrain bit: %0d requests seen at b, expected 2",
           far_retrain_seen[1] - far_before[1]
           ));
    end
    drain("held retrain bit");

    // A link reset in the cycle after a launch drops every flit still in the
    // pipe. After the reset the flits written to the tx fifo must number
    // from 0 again, so an older flit shows by its sequence number.
    traffic_on = 1'b1;
    gap_max = 0;
    wait_cycles(300);
    do
    @(negedge clk);
    while (!(g_side[0].u_tx.launch && g_side[0].u_tx.next_seq_q >= 10'd8 &&
             g_side[0].u_tx.next_seq_q < 10'd500));
    // the packer stays quiet while the link tx flushes the flit it cut
    @(negedge clk);
    traffic_on = 1'b0;
    link_up = 1'b0;
    link_reset = '1;
    renumber_check = '1;
    renumber_seq = '{default: '0};
    renumber_flits = '{default: 0};
    @(negedge clk);
    link_reset = '0;
    wait_cycles(40);
    flush_wire();
    pulse_fifo_reset('1, '1);
    @(negedge clk);
    link_up = 1'b1;
    traffic_on = 1'b1;
    while (renumber_flits[0] < RenumberFlits || renumber_flits[1] < RenumberFlits) begin
      wait_cycles(1);
    end
    renumber_check = '0;
    drain("link reset after a launch");

    // With the ack timer off and every ack sent, nothing asks for a nop
    cfg_ack_timer = 16'd0;
    held_waited   = 0;
    while (g_side[0].u_tx.sent_ack_seq_q != rx_to_tx[0].local_ack_seq ||
           g_side[1].u_tx.sent_ack_seq_q != rx_to_tx[1].local_ack_seq) begin
      wait_cycles(1);
      held_waited++;
      if (held_waited > DrainCycles) fail("last ack never sent with the ack timer off");
    end
    wait_cycles(100);
    nop_before = nop_seen;
    wait_cycles(1000);
    if (nop_seen != nop_before) begin
      fail($sformatf("%0d nop flits on a quiet link with the ack timer off", nop_seen - nop_before
           ));
    end
    cfg_ack_timer = 16'd64;

    $display("  packer to tx fifo: %0d cycles at least, %0d at most", latency_min, latency_max);
    if (latency_min > TxLatencyCycles) fail("link tx slower than its latency budget");
    $display("  flits checked against zlib: %0d, nop flits: %0d", crc_checked, nop_seen);
    $display("  replays %0d / %0d, nak mid-replay %0d, timer %0d, retrain %0d, ack skip %0d",
             replays[0], replays[1], cov_nak_mid_replay, cov_timer_replay, cov_retrain_replay,
             cov_ack_skip);
    $display("  window full cycles %0d, wrap with full buffer %0d, output aborts %0d, nak idle %0d",
             cov_window_full, cov_wrap_full, cov_output_abort, cov_nak_idle);
    $display("PASS lbn_link_tx_tb");
    $finish;
  end

endmodule
