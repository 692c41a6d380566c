`timescale 1ps / 100fs

// Both flit fifos with the resets of the top, under resets of one domain at a
// time, each falling and rising at any point of the cycles.
module lbn_flit_fifo_reset_tb;

  localparam real CorePeriod = 1875.0;
  localparam real TxPeriod = 2000.0;
  localparam real RxPeriod = 2003.0;
  localparam int unsigned Seed = 32'h5eed_0a17;
  localparam int BeatW = 64;
  localparam int Beats = 4;
  localparam int Resets = 90;
  localparam int RecoverCycles = 400;
  localparam int WatchdogCycles = 400000;

  task automatic fail(input string reason);
    $display("FAIL lbn_flit_fifo_reset_tb: %s", reason);
    $fatal(1, reason);
  endtask

  // clocks, unrelated phases
  logic clk_core;
  logic clk_tx;
  logic clk_rx;

  initial begin
    clk_core = 1'b0;
    forever #(CorePeriod / 2.0) clk_core = ~clk_core;
  end

  initial begin
    clk_tx = 1'b0;
    #411.0;
    forever #(TxPeriod / 2.0) clk_tx = ~clk_tx;
  end

  // the forwarded receive clock can stop
  logic rx_clock_run;

  initial begin
    clk_rx = 1'b0;
    rx_clock_run = 1'b1;
    #1257.0;
    forever begin
      #(RxPeriod / 2.0);
      if (rx_clock_run || clk_rx) clk_rx = ~clk_rx;
    end
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk_core);
    fail("watchdog expired");
  end

  // resets as the top builds them
  logic rst_core_n;
  logic rst_tx_n;
  logic rst_rx_n;
  logic core_rst_n;
  logic tx_rst_n;
  logic rx_rst_n;

  lbn_rst_sync u_core_rst_sync (
      .clk      (clk_core),
      .rst_n_in (rst_core_n),
      .rst_n_out(core_rst_n)
  );

  lbn_rst_sync u_tx_rst_sync (
      .clk      (clk_tx),
      .rst_n_in (rst_tx_n),
      .rst_n_out(tx_rst_n)
  );

  lbn_rst_sync u_rx_rst_sync (
      .clk      (clk_rx),
      .rst_n_in (rst_rx_n),
      .rst_n_out(rx_rst_n)
  );

  // tx fifo, core to transmit word clock
  logic             tx_wr_valid;
  logic             tx_wr_ready;
  logic [BeatW-1:0] tx_wr_beat;
  logic             tx_wr_flit_space;
  logic             tx_rd_valid;
  logic             tx_rd_ready;
  logic [BeatW-1:0] tx_rd_beat;
  logic             tx_rd_side;
  logic [      1:0] tx_rd_beat_idx;
  logic             tx_rd_flit_avail;

  lbn_flit_fifo #(
      .BEAT_W(BeatW),
      .SIDE_W(1),
      .BEATS (Beats),
      .FLITS (3)
  ) u_tx_fifo (
      .wr_clk       (clk_core),
      .wr_rst_n     (core_rst_n),
      .wr_valid     (tx_wr_valid),
      .wr_ready     (tx_wr_ready),
      .wr_beat      (tx_wr_beat),
      .wr_side      (1'b0),
      .rd_clk       (clk_tx),
      .rd_rst_n     (tx_rst_n),
      .rd_valid     (tx_rd_valid),
      .rd_ready     (tx_rd_ready),
      .rd_beat      (tx_rd_beat),
      .rd_side      (tx_rd_side),
      .rd_beat_idx  (tx_rd_beat_idx),
      .wr_flit_space(tx_wr_flit_space),
      .rd_flit_avail(tx_rd_flit_avail)
  );

  // rx fifo, receive word clock to core
  logic             rx_wr_valid;
  logic             rx_wr_ready;
  logic [BeatW-1:0] rx_wr_beat;
  logic             rx_wr_side;
  logic             rx_wr_flit_space;
  logic             rx_rd_valid;
  logic             rx_rd_ready;
  logic [BeatW-1:0] rx_rd_beat;
  logic             rx_rd_side;
  logic [      1:0] rx_rd_beat_idx;
  logic             rx_rd_flit_avail;

  lbn_flit_fifo #(
      .BEAT_W(BeatW),
      .SIDE_W(1),
      .BEATS (Beats),
      .FLITS (3)
  ) u_rx_fifo (
      .wr_clk       (clk_rx),
      .wr_rst_n     (rx_rst_n),
      .wr_valid     (rx_wr_valid),
      .wr_ready     (rx_wr_ready),
      .wr_beat      (rx_wr_beat),
      .wr_side      (rx_wr_side),
      .rd_clk       (clk_core),
      .rd_rst_n     (core_rst_n),
      .rd_valid     (rx_rd_valid),
      .rd_ready     (rx_rd_ready),
      .rd_beat      (rx_rd_beat),
      .rd_side      (rx_rd_side),
      .rd_beat_idx  (rx_rd_beat_idx),
      .wr_flit_space(rx_wr_flit_space),
      .rd_flit_avail(rx_rd_flit_avail)
  );

  // Every output of a fifo side may move only at an edge of that side's clock,
  // unless the reset of that side's own domain is what moves it.
  realtime core_edge;
  realtime tx_edge;
  realtime rx_edge;
  int      core_moves;

  always @(posedge clk_core) core_edge = $realtime;
  always @(posedge clk_tx) tx_edge = $realtime;
  always @(posedge clk_rx) rx_edge = $realtime;

  initial core_moves = 0;

  always @(tx_wr_ready or tx_wr_flit_space or rx_rd_valid or rx_rd_beat_idx or rx_rd_flit_avail)
  begin
    if (rst_core_n && $realtime != core_edge) begin
      fail($sformatf(
           "core side of a fifo moved %0.1f ps after a core edge (tx ready %b space %b, rx valid %b)",
           $realtime - core_edge,
           tx_wr_ready,
           tx_wr_flit_space,
           rx_rd_valid
           ));
    end
    core_moves++;
  end

  // read data is only looked at under rd_valid
  always @(rx_rd_beat or rx_rd_side) begin
    if (rst_core_n && rx_rd_valid && $realtime != core_edge) begin
      fail($sformatf("rx fifo read data moved %0.1f ps after a core edge", $realtime - core_edge));
    end
  end

  always @(tx_rd_beat) begin
    if (rst_tx_n && tx_rd_valid && $realtime != tx_edge) begin
      fail($sformatf("tx fifo read data moved %0.1f ps after a transmit edge", $realtime - tx_edge
           ));
    end
  end

  always @(tx_rd_valid or tx_rd_beat_idx or tx_rd_flit_avail) begin
    if (rst_tx_n && $realtime != tx_edge) begin
      fail($sformatf(
           "transmit side of the tx fifo moved %0.1f ps after a transmit edge", $realtime - tx_edge
           ));
    end
  end

  always @(rx_wr_ready or rx_wr_flit_space) begin
    if (rst_rx_n && $realtime != rx_edge) begin
      fail($sformatf(
           "receive side of the rx fifo moved %0.1f ps after a receive edge", $realtime - rx_edge));
    end
  end

  // Writers send whole flits once there is room for one and drop the rest of a
  // flit that the fifo stops taking, as the link layer and the receiver do.
  // Beats carry a running flit id and the beat index.
  int tx_wr_id;
  int tx_wr_index;
  int tx_written;
  int rx_wr_id;
  int rx_wr_index;
  int rx_written;

  initial begin
    tx_wr_id = 0;
    tx_wr_index = 0;
    tx_written = 0;
    rx_wr_id = 0;
    rx_wr_index = 0;
    rx_written = 0;
  end

  always @(posedge clk_core) begin
    if (!core_rst_n) begin
      if (tx_wr_index != 0) tx_wr_id++;
      tx_wr_index = 0;
      tx_wr_valid <= 1'b0;
    end else begin
      if (tx_wr_valid && tx_wr_ready) begin
        tx_wr_index++;
        if (tx_wr_index == Beats) begin
          tx_written = tx_wr_id + 1;
          tx_wr_id++;
          tx_wr_index = 0;
        end
      end else if (tx_wr_valid) begin
        tx_wr_id++;
        tx_wr_index = 0;
      end
      if (tx_wr_index == 0) begin
        tx_wr_valid <= tx_wr_flit_space && ($urandom_range(4) != 0);
      end else begin
        tx_wr_valid <= 1'b1;
      end
      tx_wr_beat <= {32'(tx_wr_id), 32'(tx_wr_index)};
    end
  end

  always @(posedge clk_rx) begin
    if (!rx_rst_n) begin
      if (rx_wr_index != 0) rx_wr_id++;
      rx_wr_index = 0;
      rx_wr_valid <= 1'b0;
    end else begin
      if (rx_wr_valid && rx_wr_ready) begin
        rx_wr_index++;
        if (rx_wr_index == Beats) begin
          rx_written = rx_wr_id + 1;
          rx_wr_id++;
          rx_wr_index = 0;
        end
      end else if (rx_wr_valid) begin
        rx_wr_id++;
        rx_wr_index = 0;
      end
      if (rx_wr_index == 0) begin
        rx_wr_valid <= rx_wr_flit_space && ($urandom_range(4) != 0);
      end else begin
        rx_wr_valid <= 1'b1;
      end
      rx_wr_beat <= {32'(rx_wr_id), 32'(rx_wr_index)};
      rx_wr_side <= rx_wr_id[0];
    end
  end

  // Readers take whole flits, each written whole, in order and at most once.
  int tx_rd_id;
  int tx_rd_index;
  int tx_read;
  int tx_last_id;
  int rx_rd_id;
  int rx_rd_index;
  int rx_read;
  int rx_last_id;

  initial begin
    tx_rd_index = 0;
    tx_read = 0;
    tx_last_id = -1;
    rx_rd_index = 0;
    rx_read = 0;
    rx_last_id = -1;
    tx_rd_ready = 1'b0;
    rx_rd_ready = 1'b0;
  end

  function automatic string beat_error(input logic [BeatW-1:0] beat, input logic [1:0] beat_idx,
                                       input int index, input int written, input int id,
                                       input int last_id);
    if (int'(beat_idx) != index) return $sformatf("beat index %0d, expected %0d", beat_idx, index);
    if (index == 0 && id <= last_id) return $sformatf("flit %0d after flit %0d", id, last_id);
    if (index == 0 && id >= written) return $sformatf("flit %0d was never written whole", id);
    if (beat != {32'(id), 32'(index)})
      return $sformatf("beat %h inside flit %0d beat %0d", beat, id, index);
    return "";
  endfunction

  always @(posedge clk_tx) begin
    string error;
    if (!tx_rst_n) begin
      tx_rd_index = 0;
      tx_rd_ready <= 1'b0;
    end else begin
      if (tx_rd_index != 0 && !tx_rd_valid) fail("tx fifo: a flit stopped inside");
      if (tx_rd_valid && tx_rd_ready) begin
        if (tx_rd_index == 0) tx_rd_id = int'(tx_rd_beat[BeatW-1:32]);
        error =
            beat_error(tx_rd_beat, tx_rd_beat_idx, tx_rd_index, tx_written, tx_rd_id, tx_last_id);
        if (error != "") fail({"tx fifo: ", error});
        tx_last_id = tx_rd_id;
        tx_rd_index++;
        if (tx_rd_index == Beats) begin
          tx_rd_index = 0;
          tx_read++;
        end
      end
      tx_rd_ready <= 1'b1;
    end
  end

  always @(posedge clk_core) begin
    string error;
    if (!core_rst_n) begin
      rx_rd_index = 0;
      rx_rd_ready <= 1'b0;
    end else begin
      if (rx_rd_index != 0 && !rx_rd_valid) fail("rx fifo: a flit stopped inside");
      if (rx_rd_valid && rx_rd_ready) begin
        if (rx_rd_index == 0) rx_rd_id = int'(rx_rd_beat[BeatW-1:32]);
        error =
            beat_error(rx_rd_beat, rx_rd_beat_idx, rx_rd_index, rx_written, rx_rd_id, rx_last_id);
        if (error != "") fail({"rx fifo: ", error});
        rx_last_id = rx_rd_id;
        if (rx_rd_side != rx_rd_id[0]) fail("rx fifo: side band of another flit");
        rx_rd_index++;
        if (rx_rd_index == Beats) begin
          rx_rd_index = 0;
          rx_read++;
        end
      end
      rx_rd_ready <= ($urandom_range(3) != 0);
    end
  end

  // After a reset the old flits may be gone, the ids go on from the writer.
  task automatic expect_flow(input string what);
    int tx_before;
    int rx_before;
    tx_before = tx_read;
    rx_before = rx_read;
    repeat (RecoverCycles) @(posedge clk_core);
    if (tx_read - tx_before < 10 || rx_read - rx_before < 10) begin
      fail($sformatf(
           "%s: only %0d and %0d flits moved afterwards",
           what,
           tx_read - tx_before,
           rx_read - rx_before
           ));
    end
  endtask

  initial begin
    int domain;
    real offset;
    real width;
    string name;
    $display("lbn_flit_fifo_reset_tb seed %0h", Seed);
    void'($urandom(Seed));
    rst_core_n = 1'b1;
    rst_tx_n   = 1'b1;
    rst_rx_n   = 1'b1;
    #1.0;
    rst_core_n = 1'b0;
    rst_tx_n   = 1'b0;
    rst_rx_n   = 1'b0;
    #10000.0;
    rst_core_n = 1'b1;
    rst_tx_n   = 1'b1;
    rst_rx_n   = 1'b1;
    expect_flow("power-up");

    // one domain at a time, the reset falling between the core edges, and
    // short pulses that end before the next edge as well as long ones
    for (int i = 0; i < Resets; i++) begin
      domain = i % 3;
      @(posedge clk_core);
      offset = 20.0 + real'($urandom_range(1800));
      width = (i % 2 == 0) ? 10.0 + real'($urandom_range(1500)) :
          1.0 + real'($urandom_range(12000));
      #(offset);
      case (domain)
        0: begin
          name = "transmit reset";
          rst_tx_n = 1'b0;
        end
        1: begin
          name = "receive reset";
          rst_rx_n = 1'b0;
        end
        default: begin
          name = "core reset";
          rst_core_n = 1'b0;
        end
      endcase
      #(width);
      rst_core_n = 1'b1;
      rst_tx_n   = 1'b1;
      rst_rx_n   = 1'b1;
      expect_flow(name);
    end
    // A core reset while the receive clock is stopped must not let the core
    // read flits that the receive side has not yet dropped.
    rx_clock_run = 1'b0;
    repeat (20) @(posedge clk_core);
    #(20.0 + real'($urandom_range(1800)));
    rst_core_n = 1'b0;
    #(10.0 + real'($urandom_range(3000)));
    rst_core_n = 1'b1;
    repeat (300) begin
      @(posedge clk_core);
      if (rx_rd_valid) fail("rx fifo showed a flit while the receive clock was stopped");
    end
    rx_clock_run = 1'b1;
    expect_flow("core reset with the receive clock stopped");

    if (core_moves == 0) fail("no core side output moved");
    $display("lbn_flit_fifo_reset_tb: %0d resets of one domain, %0d and %0d flits read", Resets,
             tx_read, rx_read);
    $display("PASS lbn_flit_fifo_reset_tb");
    $finish;
  end

endmodule
