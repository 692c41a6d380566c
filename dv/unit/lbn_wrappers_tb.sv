`timescale 1ps / 100fs

module lbn_wrappers_tb;

  localparam real CorePeriod = 1875.0;
  localparam real WordPeriod = 2000.0;
  localparam int WatchdogCycles = 400000;
  localparam int unsigned Seed = 32'h0b1a_d2d5;

  localparam int RamOps = 20000;
  localparam int FifoOps = 20000;
  localparam int SyncCycles = 2000;
  localparam int HandshakeWords = 2000;
  localparam int FlitCount = 3000;
  localparam int CutFlits = 6;
  localparam int CutWaitCycles = 2000;

  localparam int NumRam2 = 2;
  localparam int NumSyncFifo = 4;
  localparam int NumSyncBit = 2;
  localparam int NumRstSync = 2;
  localparam int NumHandshake = 2;
  localparam int NumFlitFifo = 2;

  localparam int Ram2Depths[NumRam2] = '{128, 80};
  localparam int Ram2Widths[NumRam2] = '{64, 24};
  localparam int SyncFifoDepths[NumSyncFifo] = '{4, 3, 1, 5};
  localparam int SyncBitStages[NumSyncBit] = '{2, 3};
  localparam int RstSyncStages[NumRstSync] = '{2, 3};

  logic clk_core;
  logic clk_word;
  logic rst_n;

  logic [NumRam2-1:0] ram2_done;
  logic ram1_done;
  logic [NumSyncFifo-1:0] sync_fifo_done;
  logic [NumSyncBit-1:0] sync_bit_done;
  logic [NumRstSync-1:0] rst_sync_done;
  logic [NumHandshake-1:0] handshake_done;
  logic [NumFlitFifo-1:0] flit_fifo_done;
  logic flit_cut_done;

  task automatic fail(input string reason);
    $display("FAIL lbn_wrappers_tb: %s", reason);
    $fatal(1, reason);
  endtask

  // clocks, unrelated phases
  initial begin
    clk_core = 1'b0;
    forever #(CorePeriod / 2.0) clk_core = ~clk_core;
  end

  initial begin
    clk_word = 1'b0;
    #333.0;
    forever #(WordPeriod / 2.0) clk_word = ~clk_word;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk_core);
    fail("watchdog expired");
  end

  initial begin
    $display("lbn_wrappers_tb seed %0d", Seed);
    void'($urandom(Seed));
    rst_n = 1'b1;
    #1.0 rst_n = 1'b0;
    repeat (4) @(posedge clk_core);
    rst_n <= 1'b1;
  end

  initial begin
    wait (&{ram2_done, ram1_done, sync_fifo_done, sync_bit_done, rst_sync_done, handshake_done,
            flit_fifo_done, flit_cut_done});
    $display("PASS lbn_wrappers_tb");
    $finish;
  end

  // 1r1w ram, random masked writes and reads on one clock
  for (genvar g = 0; g < NumRam2; g++) begin : g_ram2
    localparam int DEPTH = Ram2Depths[g];
    localparam int WIDTH = Ram2Widths[g];
    localparam int AW = $clog2(DEPTH);

    logic done;
    assign ram2_done[g] = done;

    logic             wr_en;
    logic [   AW-1:0] wr_addr;
    logic [WIDTH-1:0] wr_data;
    logic [WIDTH-1:0] wr_mask;
    logic             rd_en;
    logic [   AW-1:0] rd_addr;
    logic [WIDTH-1:0] rd_data;

    logic [WIDTH-1:0] model         [DEPTH];
    logic [WIDTH-1:0] known         [DEPTH];
    logic [WIDTH-1:0] expect_data;
    logic [WIDTH-1:0] expect_known;
    logic             read_pending;
    logic [   AW-1:0] next_addr;
    int               ops;
    int               reads_checked;

    lbn_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .wr_clk (clk_word),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .wr_mask(wr_mask),
        .rd_clk (clk_word),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data)
    );

    initial begin
      wr_en = 1'b0;
      rd_en = 1'b0;
      wr_addr = '0;
      rd_addr = '0;
      wr_data = '0;
      wr_mask = '0;
      read_pending = 1'b0;
      ops = 0;
      reads_checked = 0;
      done = 1'b0;
      for (int a = 0; a < DEPTH; a++) known[a] = '0;
    end

    always @(posedge clk_word) begin
      // result of the read taken at the previous edge
      if (read_pending) begin
        if ((rd_data & expect_known) !== (expect_data & expect_known)) begin
          fail($sformatf(
               "ram_1r1w %0d read %h, expected %h (known %h)", g, rd_data, expect_data, expect_known
               ));
        end
        reads_checked++;
      end

      // model this edge, read before write
      read_pending <= rd_en;
      if (rd_en) begin
        expect_data  <= model[rd_addr];
        expect_known <= known[rd_addr];
      end
      if (wr_en) begin
        model[wr_addr] = (model[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
        known[wr_addr] = known[wr_addr] | wr_mask;
      end

      // next request
      if (rst_n && ops < RamOps) begin
        ops++;
        next_addr = AW'($urandom_range(DEPTH - 1));
        wr_en   <= ($urandom_range(3) != 0);
        wr_addr <= next_addr;
        wr_data <= WIDTH'({$urandom(), $urandom()});
        wr_mask <= (ops < RamOps / 4) ? '1 : WIDTH'({$urandom(), $urandom()});
        rd_en   <= ($urandom_range(2) != 0);
        rd_addr <= ($urandom_range(3) == 0) ? next_addr : AW'($urandom_range(DEPTH - 1));
      end else begin
        wr_en <= 1'b0;
        rd_en <= 1'b0;
        if (ops == RamOps && !read_pending && !rd_en) begin
          if (reads_checked < RamOps / 2) begin
            fail($sformatf("ram_1r1w %0d checked only %0d reads", g, reads_checked));
          end
          if (!done) $display("ram_1r1w %0d: %0d reads checked", g, reads_checked);
          done <= 1'b1;
        end
      end
    end
  end

  // 1rw ram at the replay buffer shape
  if (1) begin : g_ram1
    localparam int DEPTH = 256;
    localparam int WIDTH = 512;
    localparam int AW = $clog2(DEPTH);

    logic done;
    assign ram1_done = done;

    logic             en;
    logic             wr;
    logic [   AW-1:0] addr;
    logic [WIDTH-1:0] wr_data;
    logic [WIDTH-1:0] rd_data;

    logic [WIDTH-1:0] model         [DEPTH];
    logic             known         [DEPTH];
    logic [WIDTH-1:0] expect_data;
    logic             expect_known;
    logic [WIDTH-1:0] last_read;
    logic             read_pending;
    logic             have_read;
    int               ops;
    int               reads_checked;

    lbn_ram_1rw #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk    (clk_core),
        .en     (en),
        .wr     (wr),
        .addr   (addr),
        .wr_data(wr_data),
        .rd_data(rd_data)
    );

    initial begin
      en = 1'b0;
      wr = 1'b0;
      addr = '0;
      wr_data = '0;
      read_pending = 1'b0;
      have_read = 1'b0;
      ops = 0;
      reads_checked = 0;
      done = 1'b0;
      for (int a = 0; a < DEPTH; a++) known[a] = 1'b0;
    end

    always @(posedge clk_core) begin
      // read result, or the old word held
      if (read_pending) begin
        if (expect_known && rd_data !== expect_data) begin
          fail($sformatf("ram_1rw read at op %0d differs from the model", ops));
        end
        last_read = rd_data;
        have_read = 1'b1;
        reads_checked += expect_known;
      end else if (have_read && rd_data !== last_read) begin
        fail($sformatf("ram_1rw rd_data changed without a read at op %0d", ops));
      end

      read_pending <= en && !wr;
      if (en && !wr) begin
        expect_data  <= model[addr];
        expect_known <= known[addr];
      end
      if (en && wr) begin
        model[addr] = wr_data;
        known[addr] = 1'b1;
      end

      if (rst_n && ops < RamOps) begin
        ops++;
        en   <= ($urandom_range(4) != 0);
        wr   <= (ops < DEPTH) || ($urandom_range(1) == 0);
        addr <= (ops < DEPTH) ? AW'(ops) : AW'($urandom_range(DEPTH - 1));
        for (int w = 0; w < WIDTH / 32; w++) wr_data[32*w+:32] <= $urandom();
      end else begin
        en <= 1'b0;
        if (ops == RamOps && !read_pending && !en) begin
          if (reads_checked < RamOps / 4) begin
            fail($sformatf("ram_1rw checked only %0d reads", reads_checked));
          end
          if (!done) $display("ram_1rw: %0d reads checked", reads_checked);
          done <= 1'b1;
        end
      end
    end
  end

  // sync fifo against a reference queue
  for (genvar g = 0; g < NumSyncFifo; g++) begin : g_sync_fifo
    localparam int DEPTH = SyncFifoDepths[g];
    localparam int WIDTH = 32;
    localparam int CW = $clog2(DEPTH + 1);

    logic done;
    assign sync_fifo_done[g] = done;

    logic             fifo_rst_n;
    logic             wr_valid;
    logic             wr_ready;
    logic [WIDTH-1:0] wr_data;
    logic             rd_valid;
    logic             rd_ready;
    logic [WIDTH-1:0] rd_data;
    logic [   CW-1:0] count;

    logic [WIDTH-1:0] queue      [$];
    int               ops;
    int               popped;
    int               write_bias;
    int               read_bias;

    lbn_sync_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_fifo (
        .clk     (clk_core),
        .rst_n   (fifo_rst_n),
        .wr_valid(wr_valid),
        .wr_ready(wr_ready),
        .wr_data (wr_data),
        .rd_valid(rd_valid),
        .rd_ready(rd_ready),
        .rd_data (rd_data),
        .count   (count)
    );

    initial begin
      fifo_rst_n = 1'b1;
      wr_valid = 1'b0;
      rd_ready = 1'b0;
      wr_data = '0;
      ops = 0;
      popped = 0;
      write_bias = 2;
      read_bias = 2;
      done = 1'b0;
      #1.0 fifo_rst_n = 1'b0;
    end

    always @(posedge clk_core) begin
      if (!fifo_rst_n) begin
        if (wr_ready || rd_valid) fail($sformatf("sync_fifo %0d open during reset", g));
      end else begin
        // outputs against the queue
        if (rd_valid !== (queue.size() != 0)) begin
          fail($sformatf("sync_fifo %0d rd_valid %b with %0d entries", g, rd_valid, queue.size()));
        end
        if (int'(count) != queue.size()) begin
          fail($sformatf("sync_fifo %0d count %0d, expected %0d", g, count, queue.size()));
        end
        if (rd_valid && rd_data !== queue[0]) begin
          fail($sformatf("sync_fifo %0d head %h, expected %h", g, rd_data, queue[0]));
        end
        if (wr_ready && queue.size() == DEPTH) begin
          fail($sformatf("sync_fifo %0d ready while full", g));
        end

        if (rd_valid && rd_ready) begin
          void'(queue.pop_front());
          popped++;
        end
        if (wr_valid && wr_ready) queue.push_back(wr_data);
      end

      // reset once in mid traffic
      fifo_rst_n <= rst_n && (ops != FifoOps / 2);
      if (ops == FifoOps / 2) queue.delete();

      // traffic phases: balanced, fill, drain
      if (ops % 500 == 0) begin
        write_bias = $urandom_range(4);
        read_bias  = $urandom_range(4);
      end
      if (ops < FifoOps) begin
        ops++;
        if (!(wr_valid && !wr_ready) || $urandom_range(7) == 0) begin
          wr_valid <= ($urandom_range(4) < write_bias + 1);
          wr_data  <= $urandom();
        end
        rd_ready <= ($urandom_range(4) < read_bias + 1);
      end else begin
        wr_valid <= 1'b0;
        rd_ready <= 1'b1;
        if (queue.size() == 0 && !wr_valid) begin
          if (popped < FifoOps / 8)
            fail($sformatf("sync_fifo %0d moved only %0d words", g, popped));
          if (!done) $display("sync_fifo %0d: %0d words checked", g, popped);
          done <= 1'b1;
        end
      end
    end
  end

  // bit synchronizer in one clock, q is d delayed by STAGES edges
  for (genvar g = 0; g < NumSyncBit; g++) begin : g_sync_bit
    localparam int STAGES = SyncBitStages[g];
    localparam int WIDTH = 3 + g;
    localparam logic [WIDTH-1:0] ResetValue = WIDTH'(5 * g);

    logic done;
    assign sync_bit_done[g] = done;

    logic             sync_rst_n;
    logic [WIDTH-1:0] d;
    logic [WIDTH-1:0] q;
    logic [WIDTH-1:0] history    [$];
    int               cycles;

    lbn_sync_bit #(
        .WIDTH(WIDTH),
        .STAGES(STAGES),
        .RESET_VALUE(ResetValue)
    ) u_sync (
        .clk  (clk_word),
        .rst_n(sync_rst_n),
        .d    (d),
        .q    (q)
    );

    initial begin
      sync_rst_n = 1'b1;
      d = '1;
      cycles = 0;
      done = 1'b0;
      #1.0 sync_rst_n = 1'b0;
    end

    always @(posedge clk_word) begin
      if (!sync_rst_n) begin
        if (q !== ResetValue) fail($sformatf("sync_bit %0d q %h in reset", g, q));
        history.delete();
      end else begin
        if (history.size() < STAGES) begin
          if (q !== ResetValue) fail($sformatf("sync_bit %0d q %h before data arrived", g, q));
        end else if (q !== history[history.size()-STAGES]) begin
          fail($sformatf("sync_bit %0d q %h, expected %h", g, q, history[history.size()-STAGES]));
        end
        history.push_back(d);
        if (history.size() > STAGES) void'(history.pop_front());
      end

      cycles++;
      d <= WIDTH'($urandom());
      sync_rst_n <= !(cycles == SyncCycles / 2);
      if (cycles == SyncCycles) done <= 1'b1;
    end
  end

  // reset synchronizer, with the clock stopped and between edges
  for (genvar g = 0; g < NumRstSync; g++) begin : g_rst_sync
    localparam int STAGES = RstSyncStages[g];

    logic done;
    assign rst_sync_done[g] = done;

    logic clk_gated;
    logic clock_on;
    logic rst_n_in;
    logic rst_n_out;

    assign clk_gated = clk_core && clock_on;

    lbn_rst_sync #(
        .STAGES(STAGES)
    ) u_sync (
        .clk      (clk_gated),
        .rst_n_in (rst_n_in),
        .rst_n_out(rst_n_out)
    );

    initial begin
      int edges;
      done = 1'b0;
      clock_on = 1'b1;
      rst_n_in = 1'b1;
      #1.0 rst_n_in = 1'b0;
      for (int round = 0; round < 20; round++) begin
        // release between edges, count edges until rst_n_out rises
        @(negedge clk_core);
        #($urandom_range(800) + 0.3);
        rst_n_in = 1'b1;
        #1.0;
        if (rst_n_out !== 1'b0) fail($sformatf("rst_sync %0d released without a clock edge", g));
        edges = 0;
        while (rst_n_out !== 1'b1) begin
          @(posedge clk_core);
          #1.0;
          edges++;
          if (edges > STAGES)
            fail($sformatf("rst_sync %0d not released after %0d edges", g, edges));
        end
        if (edges != STAGES) begin
          fail($sformatf("rst_sync %0d released after %0d edges, expected %0d", g, edges, STAGES));
        end
        repeat ($urandom_range(5)) @(posedge clk_core);

        // assertion must not wait for the clock
        if (round % 2 == 1) begin
          @(negedge clk_core);
          clock_on = 1'b0;
        end
        #($urandom_range(1500) + 0.7);
        rst_n_in = 1'b0;
        #1.0;
        if (rst_n_out !== 1'b0) fail($sformatf("rst_sync %0d output not asserted at once", g));
        #3000.0;
        if (rst_n_out !== 1'b0) fail($sformatf("rst_sync %0d output released early", g));
        @(negedge clk_core);
        clock_on = 1'b1;
      end
      done = 1'b1;
    end
  end

  // handshake synchronizer, core to word and word to core
  for (genvar g = 0; g < NumHandshake; g++) begin : g_handshake
    localparam int WIDTH = 12;

    logic done;
    assign handshake_done[g] = done;

    logic             src_clk;
    logic             dst_clk;
    logic             raw_rst_n;
    logic             src_rst_n;
    logic             dst_rst_n;
    logic             src_valid;
    logic             src_ready;
    logic [WIDTH-1:0] src_data;
    logic             dst_valid;
    logic [WIDTH-1:0] dst_data;

    logic [WIDTH-1:0] queue      [$];
    int               sent;
    int               received;
    logic             reset_done;

    assign src_clk = (g == 0) ? clk_core : clk_word;
    assign dst_clk = (g == 0) ? clk_word : clk_core;

    lbn_rst_sync u_src_rst (
        .clk      (src_clk),
        .rst_n_in (raw_rst_n),
        .rst_n_out(src_rst_n)
    );

    lbn_rst_sync u_dst_rst (
        .clk      (dst_clk),
        .rst_n_in (raw_rst_n),
        .rst_n_out(dst_rst_n)
    );

    lbn_sync_handshake #(
        .WIDTH(WIDTH)
    ) u_handshake (
        .src_clk  (src_clk),
        .src_rst_n(src_rst_n),
        .src_valid(src_valid),
        .src_ready(src_ready),
        .src_data (src_data),
        .dst_clk  (dst_clk),
        .dst_rst_n(dst_rst_n),
        .dst_valid(dst_valid),
        .dst_data (dst_data)
    );

    initial begin
      raw_rst_n = 1'b1;
      src_valid = 1'b0;
      src_data = '0;
      sent = 0;
      received = 0;
      reset_done = 1'b0;
      done = 1'b0;
      #1.0 raw_rst_n = 1'b0;
      #5000.0;
      raw_rst_n = 1'b1;

      // both sides reset together while a word is in flight
      wait (sent == HandshakeWords / 2);
      @(posedge src_clk);
      #400.3;
      raw_rst_n = 1'b0;
      queue.delete();
      #4000.0;
      raw_rst_n  = 1'b1;
      reset_done = 1'b1;
    end

    always @(posedge src_clk) begin
      if (!src_rst_n) begin
        if (src_ready) fail($sformatf("handshake %0d ready in reset", g));
        src_valid <= 1'b0;
      end else begin
        if (src_valid && src_ready) begin
          queue.push_back(src_data);
          sent++;
        end
        if (sent < HandshakeWords) begin
          if (!(src_valid && !src_ready)) begin
            src_valid <= ($urandom_range(3) != 0);
            src_data  <= WIDTH'($urandom());
          end
        end else begin
          src_valid <= 1'b0;
        end
      end
    end

    always @(posedge dst_clk) begin
      if (dst_rst_n && dst_valid) begin
        if (queue.size() == 0) fail($sformatf("handshake %0d delivered a word never sent", g));
        if (dst_data !== queue[0]) begin
          fail($sformatf("handshake %0d delivered %h, expected %h", g, dst_data, queue[0]));
        end
        void'(queue.pop_front());
        received++;
      end
      if (reset_done && sent == HandshakeWords && queue.size() == 0 && !dst_valid) begin
        if (received < HandshakeWords - 1) begin
          fail($sformatf("handshake %0d delivered only %0d words", g, received));
        end
        if (!done) $display("handshake %0d: %0d words checked", g, received);
        done <= 1'b1;
      end
    end
  end

  // dual-clock flit fifo, core to word and word to core
  for (genvar g = 0; g < NumFlitFifo; g++) begin : g_flit_fifo
    localparam int BeatW = 512;
    localparam int SideW = 4;
    localparam int BEATS = 4;
    localparam int FLITS = 3;
    localparam int BW = $clog2(BEATS);
    localparam int ResetCount = 3;
    localparam int StallCycles = 60;

    logic done;
    assign flit_fifo_done[g] = done;

    typedef struct {
      logic [BEATS-1:0][BeatW-1:0] beats;
      logic [SideW-1:0]            side;
    } flit_t;

    logic              wr_clk;
    logic              rd_clk;
    logic              raw_rst_n;
    logic              wr_rst_n;
    logic              rd_rst_n;
    logic              wr_valid;
    logic              wr_ready;
    logic  [BeatW-1:0] wr_beat;
    logic  [SideW-1:0] wr_side;
    logic              rd_valid;
    logic              rd_ready;
    logic  [BeatW-1:0] rd_beat;
    logic  [SideW-1:0] rd_side;
    logic  [   BW-1:0] rd_beat_idx;
    logic              wr_flit_space;
    logic              rd_flit_avail;

    flit_t             queue          [$];
    flit_t             partial;
    int                wr_index;
    int                rd_index;
    int                written;
    int                checked;
    int                resets;
    logic              burst_mode;
    logic              burst;
    logic              stalling;
    int                stall_cycles;
    int                stall_resets;
    int                stalls_checked;
    int                next_stall;
    logic              rd_rst_seen;

    assign wr_clk = (g == 0) ? clk_core : clk_word;
    assign rd_clk = (g == 0) ? clk_word : clk_core;

    lbn_rst_sync u_wr_rst (
        .clk      (wr_clk),
        .rst_n_in (raw_rst_n),
        .rst_n_out(wr_rst_n)
    );

    lbn_rst_sync u_rd_rst (
        .clk      (rd_clk),
        .rst_n_in (raw_rst_n),
        .rst_n_out(rd_rst_n)
    );

    lbn_flit_fifo #(
        .BEAT_W(BeatW),
        .SIDE_W(SideW),
        .BEATS (BEATS),
        .FLITS (FLITS)
    ) u_fifo (
        .wr_clk       (wr_clk),
        .wr_rst_n     (wr_rst_n),
        .wr_valid     (wr_valid),
        .wr_ready     (wr_ready),
        .wr_beat      (wr_beat),
        .wr_side      (wr_side),
        .rd_clk       (rd_clk),
        .rd_rst_n     (rd_rst_n),
        .rd_valid     (rd_valid),
        .rd_ready     (rd_ready),
        .rd_beat      (rd_beat),
        .rd_side      (rd_side),
        .rd_beat_idx  (rd_beat_idx),
        .wr_flit_space(wr_flit_space),
        .rd_flit_avail(rd_flit_avail)
    );

    // both sides reset together, between clock edges, in mid traffic
    initial begin
      raw_rst_n = 1'b1;
      resets = 0;
      #1.0 raw_rst_n = 1'b0;
      #5000.0;
      raw_rst_n = 1'b1;
      for (int i = 1; i <= ResetCount; i++) begin
        wait (written >= i * FlitCount / (ResetCount + 1));
        repeat ($urandom_range(7)) @(posedge wr_clk);
        #($urandom_range(900) + 0.3);
        raw_rst_n = 1'b0;
        queue.delete();
        resets++;
        #($urandom_range(6000) + 100.0);
        raw_rst_n = 1'b1;
      end
    end

    // writer
    initial begin
      wr_valid = 1'b0;
      wr_beat = '0;
      wr_side = '0;
      wr_index = 0;
      written = 0;
      burst_mode = 1'b0;
      burst = 1'b0;
      stalling = 1'b0;
      stall_cycles = 0;
      stall_resets = 0;
      stalls_checked = 0;
      next_stall = FlitCount / 5;
    end

    always @(posedge wr_clk) begin
      if (!wr_rst_n) begin
        if (wr_ready || wr_flit_space) fail($sformatf("flit_fifo %0d open during reset", g));
        wr_valid <= 1'b0;
        wr_index = 0;
        burst = 1'b0;
      end else begin
        if (burst && wr_valid && !wr_ready) begin
          fail($sformatf("flit_fifo %0d stalled a flit started with wr_flit_space", g));
        end
        if (wr_valid && wr_ready) begin
          partial.beats[wr_index] = wr_beat;
          if (wr_index == BEATS - 1) begin
            partial.side = wr_side;
            queue.push_back(partial);
            written++;
            wr_index = 0;
            burst = 1'b0;
          end else begin
            wr_index++;
          end
        end

        // a long read stall must leave exactly FLITS flits stored
        if (stall_cycles > 0) begin
          stall_cycles--;
          if (stall_cycles == 0 && resets == stall_resets) begin
            if (queue.size() != FLITS || wr_index != 0 || wr_ready || wr_flit_space) begin
              fail($sformatf(
                   "flit_fifo %0d holds %0d flits after a read stall, expected %0d",
                   g,
                   queue.size(),
                   FLITS
                   ));
            end
            stalls_checked++;
          end
        end else if (written >= next_stall && written + FLITS + 1 < FlitCount) begin
          stall_cycles = StallCycles;
          stall_resets = resets;
          next_stall += FlitCount / 5;
        end
        stalling = (stall_cycles > 0);

        // next beat, held until taken
        if (!(wr_valid && !wr_ready)) begin
          if (wr_index == 0) burst_mode = ($urandom_range(1) == 0);
          if (written >= FlitCount) begin
            wr_valid <= 1'b0;
          end else if (stalling) begin
            wr_valid <= 1'b1;
          end else if (burst_mode && wr_index == 0) begin
            wr_valid <= wr_flit_space;
            burst = wr_flit_space;
          end else if (burst_mode || burst) begin
            wr_valid <= 1'b1;
          end else begin
            wr_valid <= ($urandom_range(2) != 0);
          end
          for (int w = 0; w < BeatW / 32; w++) wr_beat[32*w+:32] <= $urandom();
          wr_side <= SideW'($urandom());
        end
      end
    end

    // reader
    initial begin
      rd_ready = 1'b0;
      rd_index = 0;
      checked = 0;
      rd_rst_seen = 1'b0;
      done = 1'b0;
    end

    always @(posedge rd_clk) begin
      if (!rd_rst_n) begin
        rd_index = 0;
        rd_rst_seen = 1'b1;
      end else begin
        if (rd_rst_seen && rd_valid) begin
          fail($sformatf("flit_fifo %0d rd_valid in the first cycle after reset", g));
        end
        rd_rst_seen = 1'b0;
        if (rd_flit_avail !== rd_valid) fail($sformatf("flit_fifo %0d rd_flit_avail differs", g));
        if (rd_valid) begin
          if (queue.size() == 0) fail($sformatf("flit_fifo %0d shows a flit not fully written", g));
          if (int'(rd_beat_idx) != rd_index) begin
            fail($sformatf("flit_fifo %0d beat index %0d, expected %0d", g, rd_beat_idx, rd_index));
          end
          if (rd_beat !== queue[0].beats[rd_index]) begin
            fail($sformatf("flit_fifo %0d flit %0d beat %0d data differs", g, checked, rd_index));
          end
          if (rd_side !== queue[0].side) begin
            fail($sformatf(
                 "flit_fifo %0d flit %0d beat %0d side %h, expected %h",
                 g,
                 checked,
                 rd_index,
                 rd_side,
                 queue[0].side
                 ));
          end
          if (rd_ready) begin
            if (rd_index == BEATS - 1) begin
              void'(queue.pop_front());
              checked++;
              rd_index = 0;
            end else begin
              rd_index++;
            end
          end
        end
      end

      rd_ready <= !stalling && ($urandom_range(3) != 0);

      if (written >= FlitCount && resets == ResetCount && queue.size() == 0 && !rd_valid) begin
        if (checked < FlitCount - ResetCount * FLITS) begin
          fail($sformatf("flit_fifo %0d checked only %0d flits", g, checked));
        end
        if (stalls_checked < 2) begin
          fail($sformatf("flit_fifo %0d checked only %0d full stalls", g, stalls_checked));
        end
        if (!done)
          $display(
              "flit_fifo %0d: %0d flits checked, %0d full stalls, %0d resets",
              g,
              checked,
              stalls_checked,
              resets
          );
        done <= 1'b1;
      end
    end
  end

  // Flit fifo as the top wires it: each side is reset by the reset of its own
  // domain through its own synchronizer. A flit left half written must never
  // leave, and whole flits must follow. A reset of the writer alone flushes the
  // reader, which the rx fifo sees on a receive reset, and a reset of the
  // reader alone flushes the writer.
  localparam int CutBeatW = 64;

  logic                cut_core_rst_n;
  logic                cut_word_rst_n;
  logic                cut_wr_rst_n;
  logic                cut_rd_rst_n;
  logic                cut_wr_valid;
  logic                cut_wr_ready;
  logic [CutBeatW-1:0] cut_wr_beat;
  logic                cut_rd_valid;
  logic [CutBeatW-1:0] cut_rd_beat;
  logic [         1:0] cut_rd_beat_idx;
  logic                cut_wr_flit_space;
  logic                cut_rd_flit_avail;
  logic                cut_rd_ready;
  int                  cut_wr_left;
  int                  cut_wr_index;
  int                  cut_wr_id;
  int                  cut_rd_index;
  int                  cut_read;
  int                  cut_queue         [$];

  lbn_rst_sync u_cut_wr_rst (
      .clk      (clk_core),
      .rst_n_in (cut_core_rst_n),
      .rst_n_out(cut_wr_rst_n)
  );

  lbn_rst_sync u_cut_rd_rst (
      .clk      (clk_word),
      .rst_n_in (cut_word_rst_n),
      .rst_n_out(cut_rd_rst_n)
  );

  lbn_flit_fifo #(
      .BEAT_W(CutBeatW),
      .SIDE_W(1),
      .BEATS (4),
      .FLITS (3)
  ) u_cut_fifo (
      .wr_clk       (clk_core),
      .wr_rst_n     (cut_wr_rst_n),
      .wr_valid     (cut_wr_valid),
      .wr_ready     (cut_wr_ready),
      .wr_beat      (cut_wr_beat),
      .wr_side      (1'b0),
      .rd_clk       (clk_word),
      .rd_rst_n     (cut_rd_rst_n),
      .rd_valid     (cut_rd_valid),
      .rd_ready     (cut_rd_ready),
      .rd_beat      (cut_rd_beat),
      .rd_side      (),
      .rd_beat_idx  (cut_rd_beat_idx),
      .wr_flit_space(cut_wr_flit_space),
      .rd_flit_avail(cut_rd_flit_avail)
  );

  // writer, beats carry the flit id and the beat index
  always @(posedge clk_core) begin
    if (!cut_wr_rst_n) begin
      if (cut_wr_ready || cut_wr_flit_space) fail("cut flit fifo open during reset");
      if (cut_wr_index != 0) cut_wr_id++;
      cut_wr_index = 0;
      cut_wr_left  = 0;
      cut_wr_valid <= 1'b0;
    end else if (cut_wr_index != 0 && !cut_wr_ready) begin
      // a flush under a flit drops it, as the link layer does
      cut_wr_id++;
      cut_wr_index = 0;
      cut_wr_left  = 0;
      cut_wr_valid <= 1'b0;
    end else begin
      if (cut_wr_valid && cut_wr_ready) begin
        cut_wr_left--;
        cut_wr_index++;
        if (cut_wr_index == 4) begin
          cut_queue.push_back(cut_wr_id);
          cut_wr_id++;
          cut_wr_index = 0;
        end
      end
      cut_wr_valid <= (cut_wr_left > 0);
      cut_wr_beat  <= {32'(cut_wr_id), 32'(cut_wr_index)};
    end
  end

  // reader, every beat must belong to the oldest whole flit written
  always @(posedge clk_word) begin
    if (!cut_rd_rst_n) begin
      if (cut_rd_index != 0 && cut_word_rst_n) fail("cut flit fifo reader reset inside a flit");
      cut_rd_index = 0;
    end else if (!cut_rd_valid && cut_rd_index != 0) begin
      fail($sformatf("cut flit fifo stopped after beat %0d of a flit", cut_rd_index - 1));
    end else if (cut_rd_valid && cut_rd_ready) begin
      if (cut_queue.size() == 0) fail("cut flit fifo let a flit out that was never written whole");
      if (int'(cut_rd_beat_idx) != cut_rd_index) begin
        fail($sformatf("cut flit fifo beat index %0d, expected %0d", cut_rd_beat_idx, cut_rd_index
             ));
      end
      if (cut_rd_beat != {32'(cut_queue[0]), 32'(cut_rd_index)}) begin
        fail($sformatf(
             "cut flit fifo beat %h, expected flit %0d beat %0d",
             cut_rd_beat,
             cut_queue[0],
             cut_rd_index
             ));
      end
      cut_rd_index++;
      if (cut_rd_index == 4) begin
        void'(cut_queue.pop_front());
        cut_read++;
        cut_rd_index = 0;
      end
    end
  end

  task automatic cut_wait_open(input string what);
    int waited;
    waited = 0;
    wait (cut_wr_rst_n && cut_rd_rst_n);
    while (!cut_wr_flit_space) begin
      @(posedge clk_core);
      waited++;
      if (waited > 40) fail($sformatf("cut flit fifo: writer still closed %s", what));
    end
  endtask

  task automatic cut_whole_flits(input string what, input int count);
    int target;
    int waited;
    @(negedge clk_core);
    if (!cut_wr_flit_space) fail($sformatf("cut flit fifo: no room for a whole flit %s", what));
    target = cut_read + count;
    cut_wr_left = 4 * count;
    waited = 0;
    while (cut_read != target) begin
      @(posedge clk_core);
      waited++;
      if (waited > CutWaitCycles) begin
        fail($sformatf(
             "cut flit fifo: %0d of %0d whole flits read %s",
             count - (target - cut_read),
             count,
             what
             ));
      end
    end
  endtask

  initial begin
    int read_before;
    cut_core_rst_n = 1'b1;
    cut_word_rst_n = 1'b1;
    cut_wr_left = 0;
    cut_wr_index = 0;
    cut_wr_id = 0;
    cut_rd_index = 0;
    cut_read = 0;
    cut_rd_ready = 1'b1;
    flit_cut_done = 1'b0;
    #1.0;
    cut_core_rst_n = 1'b0;
    cut_word_rst_n = 1'b0;
    #5000.0;
    cut_core_rst_n = 1'b1;
    cut_word_rst_n = 1'b1;
    cut_wait_open("after reset");

    for (int d = 0; d < 2; d++) begin
      cut_whole_flits("before the cut", CutFlits);

      // one or three beats of the next flit, then the writer stops
      @(negedge clk_core);
      cut_wr_left = 1 + 2 * d;
      while (cut_wr_left != 0) @(posedge clk_core);
      read_before = cut_read;
      repeat (50) @(posedge clk_word);
      if (cut_read != read_before || cut_rd_valid) fail("cut flit fifo showed a partial flit");

      // reset from the core side, then from the word clock side
      #($urandom_range(900) + 0.3);
      if (d == 0) cut_core_rst_n = 1'b0;
      else cut_word_rst_n = 1'b0;
      #($urandom_range(4000) + 100.0);
      cut_core_rst_n = 1'b1;
      cut_word_rst_n = 1'b1;
      cut_wait_open(d == 0 ? "after a core reset" : "after a word clock reset");
      if (cut_queue.size() != 0) fail("cut flit fifo: a whole flit was still queued at the reset");
      cut_whole_flits(d == 0 ? "after a core reset" : "after a word clock reset", CutFlits);
    end

    // a core reset while whole flits stream, the flit being read goes out whole
    for (int k = 0; k < 4; k++) begin
      @(negedge clk_core);
      cut_wr_left = 4 * CutFlits;
      repeat (4 + 3 * k) @(posedge clk_core);
      do @(posedge clk_word); while (cut_rd_index != 1 + k % 3);
      #($urandom_range(1200) + 0.3);
      cut_core_rst_n = 1'b0;
      #($urandom_range(4000) + 100.0);
      cut_core_rst_n = 1'b1;
      cut_wait_open("after a core reset while streaming");
      repeat (20) @(posedge clk_word);
      if (cut_rd_index != 0) fail("cut flit fifo left a flit unfinished at a core reset");
      // whole flits not yet started are dropped by the reset like the partial one
      cut_queue.delete();
      cut_whole_flits("after a core reset while streaming", CutFlits);
    end

    // a writer reset far shorter than the rest of a stalled read: the flush must wait for the
    // flit's end although its request is gone, and no older flit may follow
    for (int k = 0; k < 3; k++) begin
      @(negedge clk_core);
      cut_wr_left = 4 * CutFlits;
      do @(negedge clk_word); while (cut_rd_index != 1 + k);
      cut_rd_ready = 1'b0;
      read_before = cut_read;
      #($urandom_range(1500) + 0.3);
      cut_core_rst_n = 1'b0;
      #($urandom_range(300) + 20.0);
      cut_core_rst_n = 1'b1;
      wait (cut_wr_rst_n && cut_rd_rst_n && !u_cut_fifo.rd_flush);
      repeat (8) @(posedge clk_word);
      @(negedge clk_word);
      cut_rd_ready = 1'b1;
      repeat (40) @(posedge clk_word);
      if (cut_rd_index != 0) fail("cut flit fifo left a stalled flit unfinished at a short reset");
      if (cut_read != read_before + 1) begin
        fail($sformatf("cut flit fifo read %0d flits after a short reset under a stalled read",
                       cut_read - read_before));
      end
      cut_queue.delete();
      cut_whole_flits("after a short core reset under a stalled read", CutFlits);
    end
    $display(
        "flit_fifo cut: partial flits of 1 and 3 beats dropped by a core and a word clock reset, flits being read at a core reset finished, a flush outlived a short reset");
    flit_cut_done = 1'b1;
  end

endmodule
