`timescale 1ps / 100fs

module lbn_crc32_tb;

  import "DPI-C" function int unsigned lbn_zlib_crc32(
    input byte unsigned buf_data[],
    input int len
  );

  localparam int ClkPeriod = 1875;
  localparam int FlitBytes = 256;
  localparam int BeatBytes = 64;
  localparam int MsgBytes = 252;
  localparam int WatchdogCycles = 200000;
  localparam int RandomFlits = 3000;
  localparam int BitSamples = 300;
  localparam int unsigned Seed = 32'h5eed_c0c3;

  typedef struct {
    longint      cycle;
    int unsigned crc;
  } expect_t;

  logic                clk;
  logic                rst_n;
  logic                in_valid;
  logic                in_first;
  logic        [511:0] in_data;
  logic                out_valid;
  logic        [ 31:0] out_crc;

  logic                tb_last;
  int unsigned         tb_crc;
  longint              cycle;
  expect_t             expected  [$];
  int                  checked;

  lbn_crc32 u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_first (in_first),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_crc  (out_crc)
  );

  task automatic fail(input string reason);
    $display("FAIL lbn_crc32_tb: %s", reason);
    $fatal(1, reason);
  endtask

  initial begin
    clk = 1'b0;
    forever #(ClkPeriod / 2.0) clk = ~clk;
  end

  // reference from zlib over bytes 0 to 11 and 16 to 255
  function automatic int unsigned reference_crc(input byte unsigned flit[FlitBytes]);
    byte unsigned message[MsgBytes];
    int n = 0;
    for (int b = 0; b < FlitBytes; b++) begin
      if (b < 12 || b > 15) begin
        message[n] = flit[b];
        n++;
      end
    end
    return lbn_zlib_crc32(message, MsgBytes);
  endfunction

  task automatic idle_cycles(input int count);
    repeat (count) begin
      @(posedge clk);
      in_valid <= 1'b0;
      in_first <= 1'b0;
      tb_last  <= 1'b0;
      in_data  <= {16{$urandom()}};
    end
  endtask

  // drive the first beats_to_send beats, with up to max_gap idle cycles before each
  task automatic send_flit(input byte unsigned flit[FlitBytes], input int max_gap,
                           input int beats_to_send);
    int unsigned crc = reference_crc(flit);
    for (int beat = 0; beat < beats_to_send; beat++) begin
      if (max_gap > 0) idle_cycles($urandom_range(max_gap));
      @(posedge clk);
      in_valid <= 1'b1;
      in_first <= (beat == 0);
      tb_last  <= (beat == 3);
      tb_crc   <= crc;
      for (int b = 0; b < BeatBytes; b++) begin
        in_data[8*b+:8] <= flit[BeatBytes*beat+b];
      end
    end
  endtask

  task automatic fill_flit(output byte unsigned flit[FlitBytes], input byte unsigned value);
    for (int b = 0; b < FlitBytes; b++) flit[b] = value;
  endtask

  task automatic random_flit(output byte unsigned flit[FlitBytes]);
    for (int b = 0; b < FlitBytes; b++) flit[b] = 8'($urandom());
  endtask

  // result monitor
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (in_valid && tb_last) begin
        expected.push_back('{cycle: cycle + 1, crc: tb_crc});
      end
      if (expected.size() > 0 && expected[0].cycle < cycle) begin
        fail($sformatf("no out_valid at cycle %0d", expected[0].cycle));
      end
      if (out_valid) begin
        if (expected.size() == 0 || expected[0].cycle != cycle) begin
          fail($sformatf("unexpected out_valid at cycle %0d", cycle));
        end
        if (out_crc !== expected[0].crc) begin
          fail($sformatf("crc %08x, expected %08x at cycle %0d", out_crc, expected[0].crc, cycle));
        end
        void'(expected.pop_front());
        checked++;
      end
    end
  end

  initial begin
    cycle = 0;
    repeat (WatchdogCycles) @(posedge clk);
    fail("watchdog expired");
  end

  initial begin
    byte unsigned flit[FlitBytes];
    byte unsigned check_string[9];
    int bit_position;
    int checked_before;

    $display("lbn_crc32_tb seed %0d", Seed);
    void'($urandom(Seed));
    checked  = 0;
    rst_n    = 1'b1;
    in_valid = 1'b0;
    in_first = 1'b0;
    tb_last  = 1'b0;
    tb_crc   = '0;
    in_data  = '0;

    // the reference itself against the standard check value
    foreach (check_string[i]) check_string[i] = 8'("123456789" >> (8 * (8 - i)));
    if (lbn_zlib_crc32(check_string, 9) != 32'hCBF43926) begin
      fail("zlib reference does not give cbf43926 for 123456789");
    end

    #1.0 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    idle_cycles(2);

    // constant flits
    fill_flit(flit, 8'h00);
    send_flit(flit, 0, 4);
    fill_flit(flit, 8'hff);
    send_flit(flit, 0, 4);
    fill_flit(flit, 8'h5a);
    send_flit(flit, 2, 4);

    // single bits, including the skipped crc bytes
    for (int i = 0; i < BitSamples; i++) begin
      if (i < 128) bit_position = 64 + i;
      else if (i < 160) bit_position = 8 * BeatBytes * ((i - 128) / 8) + 511 - ((i - 128) % 8);
      else bit_position = $urandom_range(FlitBytes * 8 - 1);
      fill_flit(flit, 8'h00);
      flit[bit_position/8][bit_position%8] = 1'b1;
      send_flit(flit, i % 2, 4);
    end

    // random flits with random gaps and back to back
    for (int i = 0; i < RandomFlits; i++) begin
      random_flit(flit);
      send_flit(flit, (i % 3 == 0) ? 0 : 3, 4);
    end

    // abandoned partial flits must give no result
    for (int i = 0; i < 50; i++) begin
      random_flit(flit);
      send_flit(flit, i % 2, 1 + (i % 3));
      random_flit(flit);
      send_flit(flit, i % 2, 4);
    end

    // reset in the middle of a flit drops it
    random_flit(flit);
    send_flit(flit, 0, 2);
    @(posedge clk);
    in_valid <= 1'b0;
    rst_n    <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    random_flit(flit);
    send_flit(flit, 0, 4);

    idle_cycles(4);
    if (expected.size() != 0) fail("results still outstanding");
    checked_before = 3 + BitSamples + RandomFlits + 50 + 1;
    if (checked != checked_before) begin
      fail($sformatf("%0d results checked, expected %0d", checked, checked_before));
    end
    $display("PASS lbn_crc32_tb (%0d flits checked)", checked);
    $finish;
  end

endmodule
