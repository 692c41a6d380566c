`timescale 1ps / 1ps

// one die: phy tx and rx, both flit fifos, training control and a simple link layer
module lbn_phy_tb_end
  import lbn_pkg::*;
  import lbn_phy_pkg::*;
#(
    parameter int SIDE = 0,
    parameter bit LANE_REPAIR_EN = 1'b1
) (
    input  logic                                  clk_core,
    input  logic                                  clk_tx,
    input  logic                                  clk_rx,
    input  logic                                  rst_core_n,
    input  logic                                  rst_tx_n,
    input  logic                                  rst_rx_n,
    output logic        [NumLanes-1:0][LaneW-1:0] phy_tx_data,
    output logic        [NumLanes-1:0]            phy_tx_valid,
    input  logic        [NumLanes-1:0][LaneW-1:0] phy_rx_data,
    input  logic        [NumLanes-1:0]            phy_rx_valid,
    input  logic                                  traffic_en,
    input  int                                    gap_percent,
    input  logic        [    SeqW-1:0]            far_expect_seq,
    input  int                                    far_rewinds,
    output logic        [    SeqW-1:0]            expect_seq,
    output int                                    rewinds,
    output int                                    delivered,
    output int                                    bad_crc,
    output int                                    idles,
    output int                                    gaps,
    output int                                    link_resets,
    output int                                    replays,
    output logic                                  link_up,
    output phy_status_t                           status
);

  import "DPI-C" function int unsigned lbn_zlib_crc32(
    input byte unsigned buf_data[],
    input int len
  );

  localparam int FlitBytes = 256;
  localparam int MessageBytes = 252;
  localparam int SeqSpan = 1 << SeqW;
  localparam logic [31:0] IdleCrc = 32'hA190_A937;

  typedef logic [FlitBeats-1:0][BeatW-1:0] flit_t;

  task automatic fail(input string reason);
    $display("FAIL lbn_phy_tb: side %0d: %s", SIDE, reason);
    $fatal(1, reason);
  endtask

  // resets as the top builds them
  logic core_rst_n;
  logic tx_rst_n;
  logic rx_rst_n;

  lbn_rst_sync u_core_rst (
      .clk      (clk_core),
      .rst_n_in (rst_core_n),
      .rst_n_out(core_rst_n)
  );

  lbn_rst_sync u_tx_rst (
      .clk      (clk_tx),
      .rst_n_in (rst_tx_n),
      .rst_n_out(tx_rst_n)
  );

  lbn_rst_sync u_rx_rst (
      .clk      (clk_rx),
      .rst_n_in (rst_rx_n),
      .rst_n_out(rx_rst_n)
  );

  // design under test
  ptx_ctrl_t                tc_ptx_ctrl;
  ptx_stat_t                ptx_tc_stat;
  prx_stat_t                prx_tc_stat;
  logic                     tc_link_up;
  logic      [        15:0] far_retrain_count;
  logic                     tc_link_reset;
  logic                     tc_ltx_replay_req;
  logic                     ltx_fifo_valid;
  logic                     fifo_ltx_ready;
  logic                     fifo_ltx_flit_space;
  logic      [   BeatW-1:0] ltx_fifo_beat;
  logic                     fifo_ptx_valid;
  logic                     ptx_fifo_ready;
  logic      [   BeatW-1:0] fifo_ptx_beat;
  logic      [BeatIdxW-1:0] fifo_ptx_beat_idx;
  logic                     fifo_ptx_flit_avail;
  logic                     prx_fifo_valid;
  logic                     fifo_prx_ready;
  logic      [   BeatW-1:0] prx_fifo_beat;
  logic                     prx_fifo_crc_ok;
  logic                     fifo_prx_flit_space;
  logic                     fifo_lrx_valid;
  logic      [   BeatW-1:0] fifo_lrx_beat;
  logic                     fifo_lrx_crc_ok;
  logic      [BeatIdxW-1:0] fifo_lrx_beat_idx;

  lbn_flit_fifo #(
      .BEAT_W(BeatW),
      .SIDE_W(1),
      .BEATS (FlitBeats),
      .FLITS (3)
  ) u_tx_fifo (
      .wr_clk       (clk_core),
      .wr_rst_n     (core_rst_n),
      .wr_valid     (ltx_fifo_valid),
      .wr_ready     (fifo_ltx_ready),
      .wr_beat      (ltx_fifo_beat),
      .wr_side      (1'b0),
      .rd_clk       (clk_tx),
      .rd_rst_n     (tx_rst_n),
      .rd_valid     (fifo_ptx_valid),
      .rd_ready     (ptx_fifo_ready),
      .rd_beat      (fifo_ptx_beat),
      .rd_side      (),
      .rd_beat_idx  (fifo_ptx_beat_idx),
      .wr_flit_space(fifo_ltx_flit_space),
      .rd_flit_avail(fifo_ptx_flit_avail)
  );

  lbn_flit_fifo #(
      .BEAT_W(BeatW),
      .SIDE_W(1),
      .BEATS (FlitBeats),
      .FLITS (3)
  ) u_rx_fifo (
      .wr_clk       (clk_rx),
      .wr_rst_n     (rx_rst_n),
      .wr_valid     (prx_fifo_valid),
      .wr_ready     (fifo_prx_ready),
      .wr_beat      (prx_fifo_beat),
      .wr_side      (prx_fifo_crc_ok),
      .rd_clk       (clk_core),
      .rd_rst_n     (core_rst_n),
      .rd_valid     (fifo_lrx_valid),
      .rd_ready     (1'b1),
      .rd_beat      (fifo_lrx_beat),
      .rd_side      (fifo_lrx_crc_ok),
      .rd_beat_idx  (fifo_lrx_beat_idx),
      .wr_flit_space(fifo_prx_flit_space),
      .rd_flit_avail()
  );

  lbn_phy_tx #(
      .LANE_REPAIR_EN(LANE_REPAIR_EN)
  ) u_phy_tx (
      .clk                (clk_tx),
      .rst_n              (tx_rst_n),
      .tc_ptx_ctrl        (tc_ptx_ctrl),
      .ptx_tc_stat        (ptx_tc_stat),
      .fifo_ptx_valid     (fifo_ptx_valid),
      .ptx_fifo_ready     (ptx_fifo_ready),
      .fifo_ptx_beat      (fifo_ptx_beat),
      .fifo_ptx_beat_idx  (fifo_ptx_beat_idx),
      .fifo_ptx_flit_avail(fifo_ptx_flit_avail),
      .phy_tx_data        (phy_tx_data),
      .phy_tx_valid       (phy_tx_valid)
  );

  lbn_phy_rx #(
      .LANE_REPAIR_EN(LANE_REPAIR_EN)
  ) u_phy_rx (
      .clk                (clk_rx),
      .rst_n              (rx_rst_n),
      .tc_ptx_ctrl        (tc_ptx_ctrl),
      .prx_tc_stat        (prx_tc_stat),
      .phy_rx_data        (phy_rx_data),
      .phy_rx_valid       (phy_rx_valid),
      .prx_fifo_valid     (prx_fifo_valid),
      .fifo_prx_ready     (fifo_prx_ready),
      .prx_fifo_beat      (prx_fifo_beat),
      .prx_fifo_crc_ok    (prx_fifo_crc_ok),
      .fifo_prx_flit_space(fifo_prx_flit_space)
  );

  lbn_train_ctrl #(
      .LANE_REPAIR_EN(LANE_REPAIR_EN)
  ) u_train_ctrl (
      .clk               (clk_core),
      .rst_n             (core_rst_n),
      .tc_ptx_ctrl       (tc_ptx_ctrl),
      .ptx_tc_stat       (ptx_tc_stat),
      .prx_tc_stat       (prx_tc_stat),
      .lrx_tc_retrain_req     (1'b0),
      .lrx_tc_far_retrain     (1'b0),
      .ltx_tc_retrain_req     (1'b0),
      .tc_link_up             (tc_link_up),
      .tc_link_reset          (tc_link_reset),
      .tc_ltx_replay_req      (tc_ltx_replay_req),
      .tc_rg_status           (status),
      .tc_rg_far_retrain_count(far_retrain_count)
  );

  assign link_up = tc_link_up;

  // no flit here carries a far request, so none of the retrains may count as one
  always @(posedge clk_core) begin
    if (core_rst_n && far_retrain_count != '0) begin
      fail($sformatf("far retrain count %0d without a far request", far_retrain_count));
    end
  end

  // flit content, a function of the sending side and a running flit id
  function automatic logic [31:0] mix(input int unsigned side, input int unsigned id,
                                      input int unsigned word);
    logic [31:0] x;
    x = 32'h9E37_79B9 * (id + 1) ^ (32'h85EB_CA6B * (word + 7)) ^ (side ? 32'hC2B2_AE35 : 0);
    x = x ^ (x >> 15);
    x = x * 32'h2C1B_3C6D;
    x = x ^ (x >> 12);
    return x;
  endfunction

  function automatic int unsigned flit_crc(input flit_t flit);
    byte unsigned message[MessageBytes];
    int n = 0;
    for (int b = 0; b < FlitBytes; b++) begin
      if (b < 12 || b > 15) begin
        message[n] = flit[b/64][8*(b%64)+:8];
        n++;
      end
    end
    return lbn_zlib_crc32(message, MessageBytes);
  endfunction

  function automatic flit_t make_flit(input int unsigned side, input int unsigned id,
                                      input logic [SeqW-1:0] seq);
    flit_t     flit;
    flit_hdr_t hdr;
    for (int w = 0; w < FlitBeats * DataLanes; w++) begin
      flit[w/DataLanes][32*(w%DataLanes)+:32] = mix(side, id, w);
    end
    flit[0][SlotW+:32] = id;
    hdr = flit[0][SlotW-1:0];
    hdr.kind = FLIT_DATA;
    hdr.seq = seq;
    hdr.crc = '0;
    flit[0][SlotW-1:0] = hdr;
    hdr.crc = flit_crc(flit);
    flit[0][SlotW-1:0] = hdr;
    return flit;
  endfunction

  // sender, a stand-in for link tx with go-back-n on the far receiver's request
  int unsigned next_id;
  int unsigned base_id;
  int          beat_num;
  int          seen_far_rewinds;
  logic        rewind_pend;
  logic        restart_pend;
  flit_t       tx_flit;

  function automatic logic [SeqW-1:0] seq_of(input int unsigned id);
    return SeqW'(id - base_id);
  endfunction

  initial begin
    next_id = 0;
    base_id = 0;
    seen_far_rewinds = 0;
  end

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ltx_fifo_valid <= 1'b0;
      beat_num = 0;
      base_id = next_id;
      rewind_pend = 1'b0;
      restart_pend = 1'b0;
      seen_far_rewinds = far_rewinds;
    end else begin
      if (ltx_fifo_valid && fifo_ltx_ready) begin
        beat_num++;
        if (beat_num == FlitBeats) begin
          beat_num = 0;
          next_id++;
        end
      end else if (ltx_fifo_valid && beat_num != 0) begin
        // the fifo was reset under the flit, so it is sent again whole
        beat_num = 0;
      end
      if (tc_link_reset) begin
        restart_pend = 1'b1;
      end
      if (tc_ltx_replay_req || far_rewinds != seen_far_rewinds) begin
        rewind_pend = 1'b1;
        seen_far_rewinds = far_rewinds;
      end
      if (beat_num == 0) begin
        if (restart_pend) begin
          base_id = next_id;
          restart_pend = 1'b0;
          rewind_pend = 1'b0;
        end else if (rewind_pend) begin
          int unsigned back;
          back = int'(SeqW'(seq_of(next_id) - far_expect_seq));
          if (back > next_id - base_id) begin
            back = next_id - base_id;
          end
          next_id = next_id - back;
          rewind_pend = 1'b0;
        end
      end
      if (beat_num != 0) begin
        ltx_fifo_valid <= 1'b1;
        ltx_fifo_beat  <= tx_flit[beat_num];
      end else if (tc_link_up && traffic_en && fifo_ltx_flit_space && ($urandom_range(
              99
          ) >= gap_percent)) begin
        tx_flit = make_flit(SIDE, next_id, seq_of(next_id));
        ltx_fifo_valid <= 1'b1;
        ltx_fifo_beat  <= tx_flit[0];
      end else begin
        ltx_fifo_valid <= 1'b0;
      end
    end
  end

  // receiver, a stand-in for link rx
  flit_t       rx_flit;
  logic        expect_id_valid;
  int unsigned expect_id;

  initial begin
    delivered = 0;
    bad_crc = 0;
    idles = 0;
    gaps = 0;
    rewinds = 0;
    link_resets = 0;
    replays = 0;
  end

  always @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      expect_seq <= '0;
      expect_id_valid = 1'b0;
    end else begin
      if (tc_link_reset) begin
        link_resets++;
        expect_seq <= '0;
        expect_id_valid = 1'b0;
        if (tc_link_up) begin
          fail("link reset while the link is up");
        end
      end
      if (tc_ltx_replay_req) begin
        replays++;
      end
      if (fifo_lrx_valid) begin
        rx_flit[fifo_lrx_beat_idx] = fifo_lrx_beat;
        if (fifo_lrx_beat_idx == BeatIdxW'(FlitBeats - 1)) begin
          check_flit();
        end
      end
    end
  end

  task automatic check_flit();
    flit_hdr_t   hdr;
    logic        crc_match;
    int unsigned id;
    flit_t       expected;
    hdr = rx_flit[0][SlotW-1:0];
    crc_match = (flit_crc(rx_flit) == hdr.crc);
    if (fifo_lrx_crc_ok != crc_match) begin
      fail($sformatf("crc verdict %0d but zlib says %0d", fifo_lrx_crc_ok, crc_match));
    end
    if (!crc_match) begin
      bad_crc++;
      rewinds++;
      return;
    end
    if (hdr.kind == FLIT_IDLE) begin
      expected = '0;
      expected[0][1:0] = FLIT_IDLE;
      expected[0][8*12+:32] = IdleCrc;
      if (rx_flit != expected) begin
        fail("idle flit with a good crc differs from the idle pattern");
      end
      idles++;
      return;
    end
    if (hdr.kind != FLIT_DATA) begin
      fail($sformatf("flit of kind %0d reached the rx fifo", hdr.kind));
    end
    id = rx_flit[0][SlotW+:32];
    expected = make_flit(1 - SIDE, id, hdr.seq);
    if (expected != rx_flit) begin
      fail($sformatf("flit id %0d content differs from what was sent", id));
    end
    if (hdr.seq == expect_seq) begin
      if (expect_id_valid && id != expect_id) begin
        fail($sformatf("flit id %0d arrived, %0d expected", id, expect_id));
      end
      expect_id = id + 1;
      expect_id_valid = 1'b1;
      expect_seq <= expect_seq + 1'b1;
      delivered++;
    end else if (SeqW'(expect_seq - hdr.seq) < SeqW'(SeqSpan / 2)) begin
      // duplicate of an accepted flit
    end else begin
      gaps++;
      rewinds++;
    end
  endtask

endmodule

// two dies back to back through the lane model, with the test sequence for one build
module lbn_phy_tb_pair
  import lbn_pkg::*;
  import lbn_phy_pkg::*;
#(
    parameter bit LANE_REPAIR_EN = 1'b1,
    parameter int unsigned Seed = 32'h1A4B_0D2D
) (
    output logic done
);

  localparam int CoreHalf0 = 937;
  localparam int CoreHalf1 = 938;
  localparam int TxHalf0 = 1000;
  localparam int TxHalf1 = 999;
  localparam int WatchdogCycles = 3_000_000;
  localparam int TrainLimit = 20_000;
  localparam int SwapStallLimit = 4000;
  localparam int MaxSkew = 16;
  localparam int SodRetryCycles = 1024;

  task automatic fail(input string reason);
    $display("FAIL lbn_phy_tb: %s", reason);
    $fatal(1, reason);
  endtask

  function automatic string build_name();
    return LANE_REPAIR_EN ? "" : "no lane repair: ";
  endfunction

  // clocks and resets
  logic [1:0] clk_core;
  logic [1:0] clk_tx;
  logic [1:0] rst_core_n;
  logic [1:0] rst_tx_n;
  logic [1:0] rst_rx_n;

  // resets fall before the first clock edge so every flop sees them
  initial begin
    clk_core = '0;
    clk_tx = '0;
    rst_core_n = '1;
    rst_tx_n = '1;
    rst_rx_n = '1;
    #1;
    rst_core_n = '0;
    rst_tx_n   = '0;
    rst_rx_n   = '0;
    #100;
    fork
      forever #(CoreHalf0) clk_core[0] = !clk_core[0];
      forever #(CoreHalf1) clk_core[1] = !clk_core[1];
      forever #(TxHalf0) clk_tx[0] = !clk_tx[0];
      forever #(TxHalf1) clk_tx[1] = !clk_tx[1];
    join_none
  end

  // two dies
  logic        [1:0][NumLanes-1:0][LaneW-1:0] tx_data;
  logic        [1:0][NumLanes-1:0]            tx_valid;
  logic        [1:0][NumLanes-1:0][LaneW-1:0] rx_data;
  logic        [1:0][NumLanes-1:0]            rx_valid;
  logic        [1:0]                          traffic_en;
  int                                         gap_percent[2];
  logic        [1:0][    SeqW-1:0]            expect_seq;
  int                                         rewinds    [2];
  int                                         delivered  [2];
  int                                         bad_crc    [2];
  int                                         idles      [2];
  int                                         gaps       [2];
  int                                         link_resets[2];
  int                                         replays    [2];
  logic        [1:0]                          link_up;
  phy_status_t [1:0]                          status;

  for (genvar s = 0; s < 2; s++) begin : g_end
    lbn_phy_tb_end #(
        .SIDE          (s),
        .LANE_REPAIR_EN(LANE_REPAIR_EN)
    ) u_end (
        .clk_core      (clk_core[s]),
        .clk_tx        (clk_tx[s]),
        .clk_rx        (clk_tx[1-s]),
        .rst_core_n    (rst_core_n[s]),
        .rst_tx_n      (rst_tx_n[s]),
        .rst_rx_n      (rst_rx_n[s]),
        .phy_tx_data   (tx_data[s]),
        .phy_tx_valid  (tx_valid[s]),
        .phy_rx_data   (rx_data[s]),
        .phy_rx_valid  (rx_valid[s]),
        .traffic_en    (traffic_en[s]),
        .gap_percent   (gap_percent[s]),
        .far_expect_seq(expect_seq[1-s]),
        .far_rewinds   (rewinds[1-s]),
        .expect_seq    (expect_seq[s]),
        .rewinds       (rewinds[s]),
        .delivered     (delivered[s]),
        .bad_crc       (bad_crc[s]),
        .idles         (idles[s]),
        .gaps          (gaps[s]),
        .link_resets   (link_resets[s]),
        .replays       (replays[s]),
        .link_up       (link_up[s]),
        .status        (status[s])
    );
  end

  // lane model: serial bits, bit 0 first, delayed per lane and cut into words at the far clock
  int          lane_delay    [2] [NumLanes];
  logic        lane_stuck    [2] [NumLanes];
  logic        lane_drop     [2] [NumLanes];
  int unsigned error_rate    [2];
  int          kind_flip_req [2];
  int          kind_flip_done[2];
  int          sod_kill_req  [2];
  int          sod_kill_done [2];

  for (genvar d = 0; d < 2; d++) begin : g_dir
    logic [NumLanes-1:0][4*LaneW-1:0] history;
    logic                             first_word_q;
    logic                             sod_word_q;
    bit                               sod_killing = 1'b0;

    // lane 0 carries the kind field of beat 0 in x16 without the spare
    always @(posedge clk_tx[d]) begin
      first_word_q <= g_end[d].u_end.u_phy_tx.flit_start && g_end[d].u_end.u_phy_tx.flit_take;
      sod_word_q   <= int'(g_end[d].u_end.u_phy_tx.mode_q) == 1;
    end

    // the whole start-of-data set lost on every lane
    always @(posedge clk_tx[d]) begin
      if (sod_word_q && sod_kill_done[d] < sod_kill_req[d]) begin
        sod_killing = 1'b1;
      end else if (!sod_word_q && sod_killing) begin
        sod_killing = 1'b0;
        sod_kill_done[d]++;
      end
    end

    always @(posedge clk_tx[d]) begin
      for (int l = 0; l < NumLanes; l++) begin
        logic [4*LaneW-1:0] bits;
        logic [  LaneW-1:0] word;
        logic [  LaneW-1:0] sent;
        sent = tx_data[d][l];
        if (l == 0 && first_word_q && kind_flip_done[d] < kind_flip_req[d]) begin
          // data (01) becomes idle (10)
          sent[1:0] = sent[1:0] ^ 2'b11;
          kind_flip_done[d]++;
        end
        if (sod_word_q && sod_kill_done[d] < sod_kill_req[d]) begin
          sent = '0;
        end
        bits = {sent, history[l][4*LaneW-1:LaneW]};
        history[l] <= bits;
        word = bits[3*LaneW-lane_delay[d][l]+:LaneW];
        if (error_rate[d] != 0 && $urandom_range(error_rate[d] - 1) == 0) begin
          word[$urandom_range(LaneW-1)] ^= 1'b1;
        end
        if (lane_stuck[d][l]) begin
          word = '0;
        end
        rx_data[1-d][l]  <= word;
        rx_valid[1-d][l] <= tx_valid[d][l] && !lane_drop[d][l];
      end
    end
  end

  // Training words as sent: word 3 of every ordered set is the complement of word 1 on every
  // lane, and the info is true of the sending core within the latency of its crossing.
  localparam int InfoLatency = 16;

  logic [1:0] core_fresh;

  for (genvar d = 0; d < 2; d++) begin : g_train_words
    logic [3:0][NumLanes-1:0][LaneW-1:0] words;
    logic [3:0][NumLanes-1:0]            valids;
    logic [InfoLatency-1:0]              fresh_seen;
    logic [InfoLatency-1:0][3:0]         states_seen;
    logic                                link_up_q;
    int                                  sets;

    // fresh from the core reset until this core first brings the link up
    always @(posedge clk_core[d] or negedge rst_core_n[d]) begin
      if (!rst_core_n[d]) begin
        core_fresh[d] <= 1'b1;
        link_up_q     <= 1'b0;
      end else begin
        link_up_q <= link_up[d];
        if (link_up[d] && !link_up_q) begin
          core_fresh[d] <= 1'b0;
        end
      end
    end

    // training states allowed for the core state, one bit per code
    function automatic logic [3:0] states_of(input int core_state);
      case (core_state)
        0, 1, 2: return 4'b0001;
        3:       return 4'b0010;
        4:       return 4'b0100;
        5:       return 4'b1100;
        default: return 4'b0000;
      endcase
    endfunction

    initial sets = 0;

    always @(posedge clk_tx[d]) begin
      words       <= {tx_data[d], words[3:1]};
      valids      <= {tx_valid[d], valids[3:1]};
      fresh_seen  <= {fresh_seen[InfoLatency-2:0], core_fresh[d]};
      states_seen <= {states_seen[InfoLatency-2:0],
                      states_of(int'(g_end[d].u_end.u_train_ctrl.state_q))};
      for (int l = 0; l < NumLanes; l++) begin
        train_info_t info;
        logic [3:0]  allowed;
        if (valids[0][l] && valids[1][l] && valids[2][l] && valids[3][l] &&
            words[0][l] == TrainMarkerA &&
            words[2][l] == TrainMarkerB) begin
          info = train_info_t'(words[1][l]);
          allowed = '0;
          for (int i = 0; i < InfoLatency; i++) allowed |= states_seen[i];
          if (words[3][l] != ~words[1][l]) begin
            fail($sformatf("die %0d lane %0d: word 3 %h is not the complement of word 1 %h", d, l,
                           words[3][l], words[1][l]));
          end
          if (!(info.adv.fresh ? |fresh_seen : !(&fresh_seen))) begin
            fail($sformatf("die %0d lane %0d: info fresh %0d but the core has%s brought the link up",
                           d, l, info.adv.fresh, core_fresh[d] ? " not" : ""));
          end
          if (!allowed[info.adv.state]) begin
            fail($sformatf("die %0d lane %0d: info state %0d while the core is in state %0d", d, l,
                           info.adv.state, g_end[d].u_end.u_train_ctrl.state_q));
          end
          if (l == 0) sets++;
        end
      end
    end
  end

  // watchdog
  longint cycle;

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk_core[1]);
      cycle++;
      if (cycle > WatchdogCycles) begin
        fail("watchdog expired");
      end
    end
  end

  // helpers
  task automatic random_delays(input int base);
    for (int d = 0; d < 2; d++) begin
      for (int l = 0; l < NumLanes; l++) begin
        lane_delay[d][l] = base + $urandom_range(MaxSkew);
        lane_stuck[d][l] = 1'b0;
        lane_drop[d][l]  = 1'b0;
      end
      error_rate[d] = 0;
    end
  endtask

  task automatic wait_kind_flip(input int d);
    int waited;
    waited = 0;
    while (kind_flip_done[d] != kind_flip_req[d]) begin
      @(posedge clk_core[1]);
      waited++;
      if (waited > TrainLimit) begin
        fail("corrupted kind: no data flit was sent");
      end
    end
  endtask

  task automatic full_reset();
    traffic_en = '0;
    rst_core_n = '0;
    rst_tx_n   = '0;
    rst_rx_n   = '0;
    repeat (8) @(posedge clk_core[1]);
    rst_core_n = '1;
    rst_tx_n   = '1;
    rst_rx_n   = '1;
  endtask

  task automatic wait_up(input string what, output int cycles);
    cycles = 0;
    while (link_up != 2'b11) begin
      @(posedge clk_core[1]);
      cycles++;
      if (cycles > TrainLimit) begin
        fail($sformatf(
             "%s: link not up after %0d cycles (state %0d %0d)",
             what,
             cycles,
             g_end[0].u_end.u_train_ctrl.state_q,
             g_end[1].u_end.u_train_ctrl.state_q
             ));
      end
    end
  endtask

  task automatic run_traffic(input string what, input int flits);
    int start0;
    int start1;
    int waited;
    start0 = delivered[0];
    start1 = delivered[1];
    traffic_en = 2'b11;
    waited = 0;
    while (delivered[0] - start0 < flits || delivered[1] - start1 < flits) begin
      @(posedge clk_core[1]);
      waited++;
      if (waited > 40 * flits + 20000) begin
        fail($sformatf(
             "%s: traffic stalled at %0d and %0d flits",
             what,
             delivered[0] - start0,
             delivered[1] - start1
             ));
      end
    end
  endtask

  task automatic expect_clean(input string what, input int bad0, input int bad1);
    if (bad_crc[0] + gaps[0] != bad0 || bad_crc[1] + gaps[1] != bad1) begin
      fail($sformatf(
           "%s: %0d and %0d flits lost or corrupted on a clean link",
           what,
           bad_crc[0] + gaps[0] - bad0,
           bad_crc[1] + gaps[1] - bad1
           ));
    end
  endtask

  task automatic expect_x16(input string what);
    for (int s = 0; s < 2; s++) begin
      if (status[s].width_x8 || status[s].spare_used) begin
        fail($sformatf("%s: side %0d trained to a degraded map", what, s));
      end
    end
  endtask

  int up_cycles;
  int bad0;
  int bad1;
  int resets0;
  int resets1;
  int replays0;
  int replays1;
  int stall;

  // one retrain driven by a fault on a running link, returns the stall in core cycles
  task automatic fault_retrain(input string what, output int cycles);
    int waited;
    waited = 0;
    while (link_up == 2'b11) begin
      @(posedge clk_core[1]);
      waited++;
      if (waited > TrainLimit) begin
        fail($sformatf("%s: the fault never took the link down", what));
      end
    end
    wait_up(what, cycles);
    cycles += waited;
    repeat (4) @(posedge clk_core[1]);
    repeat (4) @(posedge clk_core[1]);
  endtask

  initial begin
    done = 1'b0;
    kind_flip_req = '{default: 0};
    kind_flip_done = '{default: 0};
    sod_kill_req = '{default: 0};
    sod_kill_done = '{default: 0};
    process::self().srandom(Seed);
    $display("lbn_phy_tb: %sseed %0h", build_name(), Seed);
    traffic_en     = '0;
    gap_percent[0] = 20;
    gap_percent[1] = 0;
    random_delays(0);
    #2;
    full_reset();
    if (LANE_REPAIR_EN) begin
      repair_sequence();
    end else begin
      no_repair_sequence();
    end
    if (g_train_words[0].sets == 0 || g_train_words[1].sets == 0) begin
      fail("no ordered set was checked");
    end
    done = 1'b1;
  end

  task automatic repair_sequence();
    int base;

    // bring-up and traffic
    wait_up("bring-up", up_cycles);
    $display("lbn_phy_tb: bring-up in %0d core cycles", up_cycles);
    expect_x16("bring-up");
    if (link_resets[0] != 1 || link_resets[1] != 1) begin
      fail("bring-up: link reset did not pulse once on each side");
    end
    bad0 = bad_crc[0] + gaps[0];
    bad1 = bad_crc[1] + gaps[1];
    run_traffic("bring-up", 400);
    expect_clean("bring-up", bad0, bad1);
    if (idles[0] == 0 || idles[1] == 0) begin
      fail("bring-up: no idle flit reached the link layer");
    end

    // A data flit whose kind turns into idle on the wire must arrive as a bad
    // flit and be replayed. A dropped flit would show only as sequence gaps,
    // which the flits already in flight behind a bad flit also cause.
    bad0 = bad_crc[0] + gaps[0];
    bad1 = bad_crc[1];
    kind_flip_req[0]++;
    wait_kind_flip(0);
    run_traffic("corrupted kind", 200);
    if (bad_crc[1] != bad1 + 1) begin
      fail($sformatf("corrupted kind: %0d bad flits at the far die, expected 1", bad_crc[1] - bad1
           ));
    end
    expect_clean("corrupted kind", bad0, bad_crc[1] + gaps[1]);
    $display("lbn_phy_tb: data flit with its kind corrupted into idle arrived as a bad flit");

    // A start-of-data set lost on its way to die 1 leaves die 1 waiting while
    // die 0 sends flits. Die 1 must retry after the start-of-data wait, not
    // after the whole training timeout.
    random_delays($urandom_range(LaneW - 1));
    sod_kill_req[0]++;
    full_reset();
    wait_up("lost start of data", stall);
    if (sod_kill_done[0] != sod_kill_req[0]) begin
      fail("lost start of data: no start-of-data set was removed");
    end
    $display("lbn_phy_tb: start-of-data set lost, link up after %0d core cycles", stall);
    if (stall > SodRetryCycles + 3 * up_cycles) begin
      fail($sformatf(
           "lost start of data: up after %0d cycles, limit %0d",
           stall,
           SodRetryCycles + 3 * up_cycles
           ));
    end
    expect_x16("lost start of data");
    bad0 = bad_crc[0] + gaps[0];
    bad1 = bad_crc[1] + gaps[1];
    run_traffic("lost start of data", 200);
    expect_clean("lost start of data", bad0, bad1);

    // every bit offset on every lane, skew spread 0 to 16 UI
    for (int t = 0; t < LaneW; t++) begin
      random_delays(t);
      for (int l = 0; l < NumLanes; l++) begin
        lane_delay[0][l] = t + l;
        lane_delay[1][l] = t + MaxSkew - l;
      end
      full_reset();
      wait_up($sformatf("offset %0d", t), up_cycles);
      expect_x16($sformatf("offset %0d", t));
      bad0 = bad_crc[0] + gaps[0];
      bad1 = bad_crc[1] + gaps[1];
      run_traffic($sformatf("offset %0d", t), 24);
      expect_clean($sformatf("offset %0d", t), bad0, bad1);
    end
    $display("lbn_phy_tb: 32 bit offsets on every lane, skew 0 to 16 UI");

    // stuck data lane, spare substitution with the stall measured
    base = $urandom_range(LaneW - 1);
    random_delays(base);
    full_reset();
    wait_up("spare", up_cycles);
    run_traffic("spare", 100);
    resets0 = link_resets[0];
    resets1 = link_resets[1];
    replays0 = replays[0];
    replays1 = replays[1];
    lane_stuck[0][5] = 1'b1;
    fault_retrain("spare", stall);
    $display("lbn_phy_tb: spare swap stalled the link for %0d core cycles", stall);
    if (stall >= SwapStallLimit) begin
      fail($sformatf("spare swap stall %0d cycles, limit %0d", stall, SwapStallLimit));
    end
    if (!status[1].spare_used || status[1].spare_for != 5 || status[1].width_x8) begin
      fail("spare: lane 5 not replaced by the spare");
    end
    if (status[0].spare_used || status[0].width_x8) begin
      fail("spare: the healthy direction changed its map");
    end
    if (link_resets[0] != resets0 || link_resets[1] != resets1) begin
      fail("spare: a retrain reset the link layer");
    end
    if (replays[0] == replays0 || replays[1] == replays1) begin
      fail($sformatf(
           "spare: no replay request after the retrain (%0d %0d, %0d %0d)",
           replays0,
           replays[0],
           replays1,
           replays[1]
           ));
    end
    bad0 = bad_crc[0] + gaps[0];
    bad1 = bad_crc[1] + gaps[1];
    run_traffic("spare", 200);
    expect_clean("spare", bad0, bad1);

    // dropped lane valid, spare substitution
    random_delays($urandom_range(LaneW - 1));
    full_reset();
    wait_up("valid drop", up_cycles);
    run_traffic("valid drop", 50);
    lane_drop[1][11] = 1'b1;
    fault_retrain("valid drop", stall);
    if (!status[0].spare_used || status[0].spare_for != 11) begin
      fail("valid drop: lane 11 not replaced by the spare");
    end
    run_traffic("valid drop", 100);

    // stuck spare: parity fails everywhere, x16 without parity afterwards
    random_delays($urandom_range(LaneW - 1));
    full_reset();
    wait_up("bad spare", up_cycles);
    run_traffic("bad spare", 50);
    lane_stuck[0][SpareLane] = 1'b1;
    fault_retrain("bad spare", stall);
    if (status[1].lane_good[SpareLane] || status[1].spare_used || status[1].width_x8) begin
      fail("bad spare: expected x16 with the spare marked bad");
    end
    resets1 = status[1].retrain_count;
    run_traffic("bad spare", 300);
    if (status[1].retrain_count != resets1 || link_up != 2'b11) begin
      fail("bad spare: the link retrained again without parity");
    end

    // two bad lanes in one half, x8 on the other half
    for (int c = 0; c < 2; c++) begin
      random_delays($urandom_range(LaneW - 1));
      full_reset();
      wait_up("x8", up_cycles);
      run_traffic("x8", 50);
      lane_stuck[0][c?9 : 2]  = 1'b1;
      lane_stuck[0][c?14 : 6] = 1'b1;
      fault_retrain("x8", stall);
      if (!status[1].width_x8 || status[1].x8_upper != (c == 0)) begin
        fail($sformatf("x8: expected the %s half", c ? "lower" : "upper"));
      end
      bad0 = bad_crc[0] + gaps[0];
      bad1 = bad_crc[1] + gaps[1];
      run_traffic("x8", 200);
      expect_clean("x8", bad0, bad1);
      $display("lbn_phy_tb: x8 on the %s half after %0d core cycles", c ? "lower" : "upper", stall);
    end

    // word domain resets alone: retrain, replay, link layer kept
    random_delays($urandom_range(LaneW - 1));
    full_reset();
    wait_up("word reset", up_cycles);
    run_traffic("word reset", 50);
    for (int c = 0; c < 2; c++) begin
      resets0  = link_resets[0];
      resets1  = link_resets[1];
      replays0 = replays[0];
      replays1 = replays[1];
      if (c == 0) begin
        rst_tx_n[0] = 1'b0;
      end else begin
        rst_rx_n[1] = 1'b0;
      end
      repeat (4) @(posedge clk_core[1]);
      rst_tx_n = '1;
      rst_rx_n = '1;
      fault_retrain(c ? "rx reset" : "tx reset", stall);
      if (link_resets[0] != resets0 || link_resets[1] != resets1) begin
        fail("word reset: the link layer was reset");
      end
      if (replays[0] == replays0 || replays[1] == replays1) begin
        fail("word reset: no replay request after the retrain");
      end
      expect_x16("word reset");
      run_traffic("word reset", 200);
      if (c == 0) begin
        $display("lbn_phy_tb: transmit domain reset, link back after %0d core cycles", stall);
      end else begin
        $display("lbn_phy_tb: receive domain reset, link back after %0d core cycles", stall);
      end
    end

    // core reset on one die: both link layers restart
    resets0 = link_resets[0];
    resets1 = link_resets[1];
    rst_core_n[0] = 1'b0;
    repeat (4) @(posedge clk_core[1]);
    rst_core_n[0] = 1'b1;
    fault_retrain("core reset", stall);
    if (link_resets[0] != resets0 + 1 || link_resets[1] != resets1 + 1) begin
      fail("core reset: link reset did not pulse once on each side");
    end
    run_traffic("core reset", 200);

    // random bit errors: flits may be lost, never reordered or corrupted
    error_rate[0] = 4000;
    error_rate[1] = 4000;
    run_traffic("bit errors", 1000);
    error_rate[0] = 0;
    error_rate[1] = 0;
    if (bad_crc[0] + bad_crc[1] == 0) begin
      fail("bit errors: no corrupted flit was seen");
    end
    if (status[0].lane_err == '0 && status[1].lane_err == '0) begin
      fail("bit errors: lane error counts did not move");
    end
    $display("lbn_phy_tb: bit errors, %0d and %0d bad flits recovered", bad_crc[0], bad_crc[1]);

  endtask

  // without lane repair a bad lane leaves the link down until it recovers
  task automatic no_repair_sequence();
    int down;
    wait_up("no lane repair: bring-up", up_cycles);
    expect_x16("no lane repair: bring-up");
    run_traffic("no lane repair: bring-up", 100);
    resets0 = link_resets[0];
    resets1 = link_resets[1];
    lane_stuck[0][5] = 1'b1;
    down = 0;
    while (link_up[1]) begin
      @(posedge clk_core[1]);
      down++;
      if (down > TrainLimit) begin
        fail("no lane repair: a stuck lane did not take the link down");
      end
    end
    repeat (3 * TrainLimit / 2) begin
      @(posedge clk_core[1]);
      if (link_up[1]) begin
        fail("no lane repair: the link came up with a stuck lane");
      end
      if (status[1].spare_used || status[1].width_x8) begin
        fail("no lane repair: a degraded map was chosen");
      end
    end
    if (status[1].retrain_count == 0) begin
      fail("no lane repair: retrain count did not move");
    end
    lane_stuck[0][5] = 1'b0;
    wait_up("no lane repair: recovery", up_cycles);
    expect_x16("no lane repair: recovery");
    if (link_resets[0] != resets0 || link_resets[1] != resets1) begin
      fail("no lane repair: a retrain reset the link layer");
    end
    run_traffic("no lane repair: recovery", 200);
    $display("lbn_phy_tb: no lane repair, stuck lane held the link down, recovered in %0d cycles",
             up_cycles);
  endtask

endmodule

module lbn_phy_tb;

  logic repair_done;
  logic plain_done;

  lbn_phy_tb_pair #(
      .LANE_REPAIR_EN(1'b1),
      .Seed          (32'h1A4B_0D2D)
  ) u_repair (
      .done(repair_done)
  );

  lbn_phy_tb_pair #(
      .LANE_REPAIR_EN(1'b0),
      .Seed          (32'h0C0F_FEE5)
  ) u_no_repair (
      .done(plain_done)
  );

  initial begin
    wait (repair_done && plain_done);
    $display("PASS lbn_phy_tb");
    $finish;
  end

endmodule
