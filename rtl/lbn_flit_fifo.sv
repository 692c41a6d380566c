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
    input  logic                     rd_flush,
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

  logic [BEAT_W-1:0] mem          [FLITS] [BEATS];
  logic [SIDE_W-1:0] side_mem     [FLITS];

  logic              wr_live_q;
  logic              wr_side_rst_n;
  logic [    BW-1:0] wr_beat_q;
  logic [    SW-1:0] wr_slot_q;
  logic [    PW-1:0] wr_flit_q;
  logic [    PW-1:0] wr_gray_q;
  logic [    PW-1:0] rd_wr_gray_s;
  logic [    PW-1:0] wr_used;
  logic              wr_take;
  logic              wr_last;

  logic [    BW-1:0] rd_beat_q;
  logic [    SW-1:0] rd_slot_q;
  logic [    PW-1:0] rd_flit_q;
  logic [    PW-1:0] rd_gray_q;
  logic [    PW-1:0] wr_rd_gray_s;
  logic              rd_take;
  logic              rd_last;
  logic              rd_flush_now;
  logic              rd_flush_req;
  logic              rd_flush_held_q;

  // The write side stays in reset while the reader finishes a flit under a flush. Its reset can
  // end before that flit does, and it would then refill slots the reader has not yet left. The
  // flush input must come from a reset synchronizer, because it drives this reset unregistered.
  lbn_rst_sync u_wr_hold_sync (
      .clk      (wr_clk),
      .rst_n_in (wr_rst_n && !rd_flush_req),
      .rst_n_out(wr_side_rst_n)
  );

  // write side occupancy
  assign wr_used = wr_flit_q - gray_to_bin(rd_wr_gray_s);
  assign wr_ready = wr_live_q && (wr_used < Capacity);
  assign wr_flit_space = wr_live_q && (wr_used + PW'(wr_beat_q != '0) < Capacity);

  assign wr_take = wr_valid && wr_ready;
  assign wr_last = (wr_beat_q == LastBeat);

  always_ff @(posedge wr_clk or negedge wr_side_rst_n) begin
    if (!wr_side_rst_n) begin
      wr_live_q <= 1'b0;
    end else begin
      wr_live_q <= 1'b1;
    end
  end

  always_ff @(posedge wr_clk or negedge wr_side_rst_n) begin
    if (!wr_side_rst_n) begin
      wr_beat_q <= '0;
      wr_slot_q <= '0;
      wr_flit_q <= '0;
      wr_gray_q <= '0;
    end else if (wr_take) begin
      if (wr_last) begin
        wr_beat_q <= '0;
        wr_slot_q <= (wr_slot_q == LastSlot) ? '0 : wr_slot_q + 1'b1;
        wr_flit_q <= wr_flit_q + 1'b1;
        wr_gray_q <= bin_to_gray(wr_flit_q + 1'b1);
      end else begin
        wr_beat_q <= wr_beat_q + 1'b1;
      end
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
      .rst_n(wr_side_rst_n),
      .d    (rd_gray_q),
      .q    (rd_wr_gray_s)
  );

  // read side
  // A flush waits for the flit being read, because the reader has already accepted it at
  // beat 0. It is kept until then, as the flush input can fall first after a short reset.
  always_ff @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_flush_held_q <= 1'b0;
    end else begin
      rd_flush_held_q <= rd_flush_req && (rd_beat_q != '0);
    end
  end

  assign rd_flush_req = rd_flush || rd_flush_held_q;
  assign rd_flush_now = rd_flush_req && (rd_beat_q == '0);
  assign rd_valid = (rd_beat_q != '0) || (!rd_flush_req && (gray_to_bin(wr_rd_gray_s) != rd_flit_q));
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
      rd_gray_q <= '0;
    end else if (rd_flush_now) begin
      rd_beat_q <= '0;
      rd_slot_q <= '0;
      rd_flit_q <= '0;
      rd_gray_q <= '0;
    end else if (rd_take) begin
      if (rd_last) begin
        rd_beat_q <= '0;
        rd_slot_q <= (rd_slot_q == LastSlot) ? '0 : rd_slot_q + 1'b1;
        rd_flit_q <= rd_flit_q + 1'b1;
        rd_gray_q <= bin_to_gray(rd_flit_q + 1'b1);
      end else begin
        rd_beat_q <= rd_beat_q + 1'b1;
      end
    end
  end

endmodule
