`timescale 1ps / 100fs

module lbn_ram_macro_tb;

  localparam real CorePeriod = 1875.0;
  localparam real WordPeriod = 2000.0;
  localparam int WatchdogCycles = 200000;
  localparam int unsigned Seed = 32'h5a7e_0c11;
  localparam int Ops = 12000;

  // 1r1w shapes: store headers, data banks, tracker columns, a partial tile
  localparam int NumTwoPort = 5;
  localparam int TwoPortDepths[NumTwoPort] = '{640, 256, 512, 128, 100};
  localparam int TwoPortWidths[NumTwoPort] = '{192, 128, 9, 64, 80};
  localparam bit TwoPortSplitClocks[NumTwoPort] = '{1'b0, 1'b1, 1'b0, 1'b0, 1'b1};

  // 1rw shapes: replay buffer, two tile rows with a padded column, a partial tile
  localparam int NumOnePort = 3;
  localparam int OnePortDepths[NumOnePort] = '{256, 512, 64};
  localparam int OnePortWidths[NumOnePort] = '{512, 300, 100};

  logic clk_core;
  logic clk_word;
  logic run;

  logic [NumTwoPort-1:0] two_port_done;
  logic [NumOnePort-1:0] one_port_done;

  task automatic fail(input string reason);
    $display("FAIL lbn_ram_macro_tb: %s", reason);
    $fatal(1, reason);
  endtask

  function automatic logic [511:0] random_word();
    logic [511:0] word;
    for (int w = 0; w < 16; w++) word[32*w+:32] = $urandom();
    return word;
  endfunction

  // clocks, unrelated phases
  initial begin
    clk_core = 1'b0;
    forever #(CorePeriod / 2.0) clk_core = ~clk_core;
  end

  initial begin
    clk_word = 1'b0;
    #411.0;
    forever #(WordPeriod / 2.0) clk_word = ~clk_word;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk_core);
    fail("watchdog expired");
  end

  initial begin
    $display("lbn_ram_macro_tb seed %0d", Seed);
    void'($urandom(Seed));
    run = 1'b0;
    repeat (3) @(posedge clk_core);
    run <= 1'b1;
  end

  initial begin
    wait (&{two_port_done, one_port_done});
    $display("PASS lbn_ram_macro_tb");
    $finish;
  end

  // 1r1w ram against a masked-write model
  for (genvar g = 0; g < NumTwoPort; g++) begin : g_two_port
    localparam int DEPTH = TwoPortDepths[g];
    localparam int WIDTH = TwoPortWidths[g];
    localparam int AW = $clog2(DEPTH);

    logic                wr_clk;
    logic                rd_clk;
    logic                wr_en;
    logic    [   AW-1:0] wr_addr;
    logic    [WIDTH-1:0] wr_data;
    logic    [WIDTH-1:0] wr_mask;
    logic                rd_en;
    logic    [   AW-1:0] rd_addr;
    logic    [WIDTH-1:0] rd_data;

    logic    [WIDTH-1:0] model        [DEPTH];
    logic    [WIDTH-1:0] known        [DEPTH];
    realtime             written_at   [DEPTH];
    logic    [WIDTH-1:0] expect_data;
    logic    [WIDTH-1:0] expect_known;
    logic    [WIDTH-1:0] last_read;
    logic                read_pending;
    logic                have_read;
    int                  writes;
    int                  reads;
    int                  checked;
    int                  held;
    logic                done;

    assign wr_clk = clk_core;
    assign rd_clk = TwoPortSplitClocks[g] ? clk_word : clk_core;
    assign two_port_done[g] = done;

    lbn_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .wr_clk (wr_clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .wr_mask(wr_mask),
        .rd_clk (rd_clk),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data)
    );

    // fails to build unless the array is tiled
    logic tile_fresh;
    assign tile_fresh = u_ram.g_tiles.rd_fresh_q;

    initial begin
      wr_en = 1'b0;
      rd_en = 1'b0;
      wr_addr = '0;
      rd_addr = '0;
      wr_data = '0;
      wr_mask = '0;
      read_pending = 1'b0;
      have_read = 1'b0;
      writes = 0;
      reads = 0;
      checked = 0;
      held = 0;
      done = 1'b0;
      for (int a = 0; a < DEPTH; a++) begin
        known[a] = '0;
        written_at[a] = -1.0;
      end
    end

    // writer
    always @(posedge wr_clk) begin
      if (wr_en) begin
        model[wr_addr] = (model[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
        known[wr_addr] = known[wr_addr] | wr_mask;
        written_at[wr_addr] = $realtime;
      end

      if (run && writes < Ops) begin
        writes++;
        wr_en   <= ($urandom_range(3) != 0);
        wr_addr <= AW'($urandom_range(DEPTH - 1));
        wr_data <= WIDTH'(random_word());
        wr_mask <= (writes < Ops / 4) ? '1 : WIDTH'(random_word());
      end else begin
        wr_en <= 1'b0;
      end
    end

    // reader, old word when the write lands on the same edge
    always @(posedge rd_clk) begin
      if (run && tile_fresh !== read_pending) begin
        fail($sformatf("1r1w %0dx%0d tile read flag differs from the request", DEPTH, WIDTH));
      end
      if (read_pending) begin
        if ((rd_data & expect_known) !== (expect_data & expect_known)) begin
          fail($sformatf(
               "1r1w %0dx%0d read %h, expected %h (known %h)",
               DEPTH,
               WIDTH,
               rd_data,
               expect_data,
               expect_known
               ));
        end
        last_read = rd_data;
        have_read = 1'b1;
        checked++;
      end else if (have_read) begin
        if (rd_data !== last_read) begin
          fail($sformatf("1r1w %0dx%0d rd_data changed without a read", DEPTH, WIDTH));
        end
        held++;
      end

      read_pending <= rd_en;
      if (rd_en) begin
        expect_data  <= model[rd_addr];
        expect_known <= (written_at[rd_addr] == $realtime) ? '0 : known[rd_addr];
      end

      if (run && reads < Ops) begin
        reads++;
        rd_en   <= ($urandom_range(2) != 0);
        rd_addr <= ($urandom_range(3) == 0) ? wr_addr : AW'($urandom_range(DEPTH - 1));
      end else begin
        rd_en <= 1'b0;
        if (reads == Ops && writes == Ops && !read_pending && !rd_en && !done) begin
          if (checked < Ops / 2 || held < Ops / 8) begin
            fail($sformatf(
                 "1r1w %0dx%0d checked only %0d reads and %0d holds", DEPTH, WIDTH, checked, held));
          end
          $display("1r1w %0dx%0d: %0d reads, %0d holds checked", DEPTH, WIDTH, checked, held);
          done <= 1'b1;
        end
      end
    end
  end

  // 1rw ram against a word model
  for (genvar g = 0; g < NumOnePort; g++) begin : g_one_port
    localparam int DEPTH = OnePortDepths[g];
    localparam int WIDTH = OnePortWidths[g];
    localparam int AW = $clog2(DEPTH);

    logic             en;
    logic             wr;
    logic [   AW-1:0] addr;
    logic [WIDTH-1:0] wr_data;
    logic [WIDTH-1:0] rd_data;

    logic [WIDTH-1:0] model        [DEPTH];
    logic             known        [DEPTH];
    logic [WIDTH-1:0] expect_data;
    logic             expect_known;
    logic [WIDTH-1:0] last_read;
    logic             read_pending;
    logic             have_read;
    int               ops;
    int               checked;
    int               held;
    logic             done;

    assign one_port_done[g] = done;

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

    // fails to build unless the array is tiled
    logic tile_fresh;
    assign tile_fresh = u_ram.g_tiles.rd_fresh_q;

    initial begin
      en = 1'b0;
      wr = 1'b0;
      addr = '0;
      wr_data = '0;
      read_pending = 1'b0;
      have_read = 1'b0;
      ops = 0;
      checked = 0;
      held = 0;
      done = 1'b0;
      for (int a = 0; a < DEPTH; a++) known[a] = 1'b0;
    end

    always @(posedge clk_core) begin
      if (run && tile_fresh !== read_pending) begin
        fail($sformatf("1rw %0dx%0d tile read flag differs from the request", DEPTH, WIDTH));
      end
      if (read_pending) begin
        if (expect_known && rd_data !== expect_data) begin
          fail($sformatf("1rw %0dx%0d read differs from the model at op %0d", DEPTH, WIDTH, ops));
        end
        last_read = rd_data;
        have_read = 1'b1;
        checked += int'(expect_known);
      end else if (have_read) begin
        if (rd_data !== last_read) begin
          fail($sformatf("1rw %0dx%0d rd_data changed without a read at op %0d", DEPTH, WIDTH, ops
               ));
        end
        held++;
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

      if (run && ops < Ops) begin
        ops++;
        en      <= ($urandom_range(4) != 0);
        wr      <= (ops < DEPTH) || ($urandom_range(1) == 0);
        addr    <= (ops < DEPTH) ? AW'(ops) : AW'($urandom_range(DEPTH - 1));
        wr_data <= WIDTH'(random_word());
      end else begin
        en <= 1'b0;
        if (ops == Ops && !read_pending && !en && !done) begin
          if (checked < Ops / 4 || held < Ops / 8) begin
            fail($sformatf(
                 "1rw %0dx%0d checked only %0d reads and %0d holds", DEPTH, WIDTH, checked, held));
          end
          $display("1rw %0dx%0d: %0d reads, %0d holds checked", DEPTH, WIDTH, checked, held);
          done <= 1'b1;
        end
      end
    end
  end

endmodule
