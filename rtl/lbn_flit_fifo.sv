module lbn_flit_fifo #(
    parameter int BEAT_W = 512,
    parameter int SIDE_W = 1,
    parameter int BEATS  = 4,
    parameter int FLITS  = 3
) (
    input  logic                     wr_clk,
    input  logic                     wr_rst_n,
    input  logic                     wr_valid,
    output logic                     wr_ready,
    input  logic [       BEAT_W-1:0] wr_beat,
    input  logic [       SIDE_W-1:0] wr_side,
    input  logic                     rd_clk,
    input  logic                     rd_rst_n,
    output logic                     rd_valid,
    input  logic                     rd_ready,
    output logic [       BEAT_W-1:0] rd_beat,
    output logic [       SIDE_W-1:0] rd_side,
    output logic [$clog2(BEATS)-1:0] rd_beat_idx,
    output logic                     wr_flit_space,
    output logic                     rd_flit_avail
);

  localparam int BW = $clog2(BEATS);
  localparam int SW = (FLITS > 1) ? $clog2(FLITS) : 1;
  localparam int PW = $clog2(FLITS) + 1;
  localparam logic [BW-1:0] LastBeat = BW'(BEATS - 1);
  localparam logic [SW-1:0] LastSlot = SW'(FLITS - 1);
  localparam logic [PW-1:0] Capacity = PW'(FLITS);
  localparam int CatchStages = 6;
  localparam int TailEdges = 3;
  localparam int QuietEdges = 3;
  localparam int QuietW = $clog2(QuietEdges);
  localparam logic [QuietW-1:0] LastQuiet = QuietW'(QuietEdges - 1);

  if (BEATS < 2) begin : g_beats_check
    $error("lbn_flit_fifo needs BEATS >= 2");
  end

  function automatic logic [PW-1:0] bin_to_gray(input logic [PW-1:0] bin);
    return bin ^ (bin >> 1);
  endfunction

  function automatic logic [PW-1:0] gray_to_bin(input logic [PW-1:0] gray);
    logic [PW-1:0] bin;
    bin[PW-1] = gray[PW-1];
    for (int i = PW - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  logic [   BEAT_W-1:0] mem                [FLITS] [BEATS];
  logic [   SIDE_W-1:0] side_mem           [FLITS];

  logic                 wr_rd_rst_caught_n;
  logic                 wr_rd_alive_s;
  logic                 wr_peer_rst;
  logic [TailEdges-1:0] wr_tail_q;
  logic                 wr_flush;
  logic                 wr_busy_q;
  logic                 wr_rd_busy_s;
  logic                 wr_busy_seen_q;
  logic [   QuietW-1:0] wr_quiet_q;
  logic                 wr_open_q;
  logic [       BW-1:0] wr_beat_q;
  logic [       SW-1:0] wr_slot_q;
  logic [       PW-1:0] wr_flit_q;
  logic [       PW-1:0] wr_gray_q;
  logic [       PW-1:0] rd_wr_gray_s;
  logic [       PW-1:0] wr_used;
  logic                 wr_take;
  logic                 wr_last;

  logic                 rd_wr_rst_caught_n;
  logic                 rd_wr_alive_s;
  logic                 rd_peer_rst;
  logic [TailEdges-1:0] rd_tail_q;
  logic                 rd_flush;
  logic                 rd_wr_busy_s;
  logic                 rd_busy_seen_q;
  logic [   QuietW-1:0] rd_quiet_q;
  logic                 rd_open_q;
  logic                 rd_busy_q;
  logic [       BW-1:0] rd_beat_q;
  logic [       SW-1:0] rd_slot_q;
  logic [       PW-1:0] rd_flit_q;
  logic [       PW-1:0] rd_gray_q;
  logic [       PW-1:0] wr_rd_gray_s;
  logic                 rd_take;
  logic                 rd_last;
  logic                 rd_flush_now;
  logic                 rd_flush_req;
  logic                 rd_flush_held_q;

  // reset of the other side, as a flush of this one
  // The catcher is the only flop here reset from the other domain. It only
  // stretches a short reset for the synchronizer behind it.
  lbn_rst_sync #(
      .STAGES(CatchStages)
  ) u_rd_rst_catch (
      .clk      (wr_clk),
      .rst_n_in (rd_rst_n),
      .rst_n_out(wr_rd_rst_caught_n)
  );

  lbn_sync_bit u_rd_alive_sync (
      .clk  (wr_clk),
      .rst_n(wr_rst_n),
      .d    (wr_rd_rst_caught_n),
      .q    (wr_rd_alive_s)
  );

  lbn_rst_sync #(
      .STAGES(CatchStages)
  ) u_wr_rst_catch (
      .clk      (rd_clk),
      .rst_n_in (wr_rst_n),
      .rst_n_out(rd_wr_rst_caught_n)
  );

  lbn_sync_bit u_wr_alive_sync (
      .clk  (rd_clk),
      .rst_n(rd_rst_n),
      .d    (rd_wr_rst_caught_n),
      .q    (rd_wr_alive_s)
  );

  assign wr_peer_rst = !wr_rd_alive_s;
  assign rd_peer_rst = !rd_wr_alive_s;

  // A flush outlasts the other side's reset by a few edges, until the pointer
  // that side clears after its reset has crossed.
  always_ff @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_tail_q <= '1;
      wr_busy_q <= 1'b1;
    end else begin
      wr_tail_q <= {wr_tail_q[TailEdges-2:0], wr_peer_rst};
      wr_busy_q <= wr_flush;
    end
  end

  always_ff @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_tail_q <= '1;
    end else begin
      rd_tail_q <= {rd_tail_q[TailEdges-2:0], rd_peer_rst};
    end
  end

  assign wr_flush = wr_peer_rst || (wr_tail_q != '0);
  assign rd_flush = rd_peer_rst || (rd_tail_q != '0);

  // After its own reset a side clears the pointer it shows the other side
  // only once that side is seen busy, and opens once it has then seen it idle
  // for a few edges, so a pointer jump to zero is never counted.
  lbn_sync_bit u_rd_busy_sync (
      .clk  (wr_clk),
      .rst_n(wr_rst_n),
      .d    (rd_busy_q),
      .q    (wr_rd_busy_s)
  );

  lbn_sync_bit u_wr_busy_sync (
      .clk  (rd_clk),
      .rst_n(rd_rst_n),
      .d    (wr_busy_q),
      .q    (rd_wr_busy_s)
  );

  always_ff @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_busy_seen_q <= 1'b0;
      wr_quiet_q     <= '0;
      wr_open_q      <= 1'b0;
    end else if (!wr_open_q) begin
      if (wr_rd_busy_s) begin
        wr_busy_seen_q <= 1'b1;
        wr_quiet_q     <= '0;
      end else if (wr_busy_seen_q) begin
        wr_quiet_q <= wr_quiet_q + 1'b1;
        wr_open_q  <= (wr_quiet_q == LastQuiet);
      end
    end
  end

  always_ff @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_busy_seen_q <= 1'b0;
      rd_quiet_q     <= '0;
      rd_open_q      <= 1'b0;
    end else if (!rd_open_q) begin
      if (rd_wr_busy_s) begin
        rd_busy_seen_q <= 1'b1;
        rd_quiet_q     <= '0;
      end else if (rd_busy_seen_q) begin
        rd_quiet_q <= rd_quiet_q + 1'b1;
        rd_open_q  <= (rd_quiet_q == LastQuiet);
      end
    end
  end

  // write side occupancy
  assign wr_used = wr_flit_q - gray_to_bin(rd_wr_gray_s);
  assign wr_ready = wr_open_q && !wr_flush && (wr_used < Capacity);
  assign wr_flit_space = wr_open_q && !wr_flush && (wr_used + PW'(wr_beat_q != '0) < Capacity);

  assign wr_take = wr_valid && wr_ready;
  assign wr_last = (wr_beat_q == LastBeat);

  always_ff @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_beat_q <= '0;
      wr_slot_q <= '0;
      wr_flit_q <= '0;
    end else if (wr_flush) begin
      wr_beat_q <= '0;
      wr_slot_q <= '0;
      wr_flit_q <= '0;
    end else if (wr_take) begin
      if (wr_last) begin
        wr_beat_q <= '0;
        wr_slot_q <= (wr_slot_q == LastSlot) ? '0 : wr_slot_q + 1'b1;
        wr_flit_q <= wr_flit_q + 1'b1;
      end else begin
        wr_beat_q <= wr_beat_q + 1'b1;
      end
    end
  end

  // A side in its own reset holds the pointer it shows, because a jump to zero
  // taken then can reach the other side an edge before that side's flush.
  always_ff @(posedge wr_clk) begin
    if ((wr_flush && wr_open_q) || (wr_busy_seen_q && !wr_open_q)) begin
      wr_gray_q <= '0;
    end else if (wr_take && wr_last) begin
      wr_gray_q <= bin_to_gray(wr_flit_q + 1'b1);
    end
  end

  // storage
  always_ff @(posedge wr_clk) begin
    if (wr_take) begin
      mem[wr_slot_q][wr_beat_q] <= wr_beat;
    end
  end

  always_ff @(posedge wr_clk) begin
    if (wr_take && wr_last) begin
      side_mem[wr_slot_q] <= wr_side;
    end
  end

  // flit pointer crossings
  lbn_sync_bit #(
      .WIDTH(PW)
  ) u_wr_gray_sync (
      .clk  (rd_clk),
      .rst_n(rd_rst_n),
      .d    (wr_gray_q),
      .q    (wr_rd_gray_s)
  );

  lbn_sync_bit #(
      .WIDTH(PW)
  ) u_rd_gray_sync (
      .clk  (wr_clk),
      .rst_n(wr_rst_n),
      .d    (rd_gray_q),
      .q    (rd_wr_gray_s)
  );

  // read side
  // A flush waits for the flit being read, because the reader has already accepted it at
  // beat 0. It is kept until then, as the flush can fall first after a short reset.
  always_ff @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_flush_held_q <= 1'b0;
      rd_busy_q       <= 1'b1;
    end else begin
      rd_flush_held_q <= rd_flush_req && (rd_beat_q != '0);
      rd_busy_q       <= rd_flush_req;
    end
  end

  assign rd_flush_req = rd_flush || rd_flush_held_q;
  assign rd_flush_now = rd_flush_req && (rd_beat_q == '0);
  assign rd_valid = rd_open_q && ((rd_beat_q != '0) || (!rd_flush_req && (gray_to_bin(
      wr_rd_gray_s
  ) != rd_flit_q)));
  assign rd_flit_avail = rd_valid;
  assign rd_beat = mem[rd_slot_q][rd_beat_q];
  assign rd_side = side_mem[rd_slot_q];
  assign rd_beat_idx = rd_beat_q;

  assign rd_take = rd_valid && rd_ready;
  assign rd_last = (rd_beat_q == LastBeat);

  always_ff @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_beat_q <= '0;
      rd_slot_q <= '0;
      rd_flit_q <= '0;
    end else if (rd_flush_now) begin
      rd_beat_q <= '0;
      rd_slot_q <= '0;
      rd_flit_q <= '0;
    end else if (rd_take) begin
      if (rd_last) begin
        rd_beat_q <= '0;
        rd_slot_q <= (rd_slot_q == LastSlot) ? '0 : rd_slot_q + 1'b1;
        rd_flit_q <= rd_flit_q + 1'b1;
      end else begin
        rd_beat_q <= rd_beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge rd_clk) begin
    if ((rd_flush_now && rd_open_q) || (rd_busy_seen_q && !rd_open_q)) begin
      rd_gray_q <= '0;
    end else if (rd_take && rd_last) begin
      rd_gray_q <= bin_to_gray(rd_flit_q + 1'b1);
    end
  end

endmodule
