module lbn_top_tb;
  import lbn_pkg::*;
  import lbn_tb_pkg::*;
  import lbn_tb_scoreboard::*;

  // clocks and resets
  logic clk_core[NumDies] = '{default: 1'b0};
  logic clk_tx[NumDies] = '{default: 1'b0};
  logic rst_core_n[NumDies] = '{default: 1'b1};
  logic rst_tx_n[NumDies] = '{default: 1'b1};
  logic rst_rx_n[NumDies] = '{default: 1'b1};

  // host ports
  logic [NumHosts-1:0] host_ing_hdr_valid[NumDies];
  logic [NumHosts-1:0] host_ing_hdr_ready[NumDies];
  tlp_hdr_t [NumHosts-1:0] host_ing_hdr[NumDies];
  logic [NumHosts-1:0] host_ing_data_valid[NumDies];
  logic [NumHosts-1:0] host_ing_data_ready[NumDies];
  logic [NumHosts-1:0][PortDataW-1:0] host_ing_data[NumDies];
  logic [NumHosts-1:0] host_ing_data_last[NumDies];
  logic [NumHosts-1:0] host_ing_data_discontinue[NumDies];
  logic [NumHosts-1:0][NumClasses-1:0] host_ing_cred_hdr_inc[NumDies];
  logic [NumHosts-1:0][NumClasses-1:0][PortCredIncW-1:0] host_ing_cred_data_inc[NumDies];
  logic [NumHosts-1:0][NumClasses-1:0][PortCredHdrW-1:0] host_ing_cred_hdr_init[NumDies];
  logic [NumHosts-1:0][NumClasses-1:0][PortCredDataW-1:0] host_ing_cred_data_init[NumDies];
  logic [NumHosts-1:0] host_egr_hdr_valid[NumDies];
  logic [NumHosts-1:0] host_egr_hdr_ready[NumDies];
  tlp_hdr_t [NumHosts-1:0] host_egr_hdr[NumDies];
  logic [NumHosts-1:0] host_egr_data_valid[NumDies];
  logic [NumHosts-1:0] host_egr_data_ready[NumDies];
  logic [NumHosts-1:0][PortDataW-1:0] host_egr_data[NumDies];
  logic [NumHosts-1:0] host_egr_data_last[NumDies];
  logic [NumHosts-1:0] host_egr_data_discontinue[NumDies];
  logic [NumHosts-1:0][NumClasses-1:0] host_egr_cred_hdr_inc[NumDies];
  logic [NumHosts-1:0][NumClasses-1:0][PortCredIncW-1:0] host_egr_cred_data_inc[NumDies];
  logic [NumHosts-1:0][NumClasses-1:0][PortCredHdrW-1:0] host_egr_cred_hdr_init[NumDies];
  logic [NumHosts-1:0][NumClasses-1:0][PortCredDataW-1:0] host_egr_cred_data_init[NumDies];
  logic [NumHosts-1:0] host_link_up[NumDies];
  logic [NumHosts-1:0] host_hot_reset[NumDies];
  logic [NumHosts-1:0] host_far_link_up[NumDies];
  logic [NumHosts-1:0] host_far_hot_reset[NumDies];
  logic [NumHosts-1:0] host_err_irq[NumDies];

  // phy and apb
  logic [NumLanes-1:0][LaneW-1:0] phy_tx_data[NumDies];
  logic [NumLanes-1:0] phy_tx_valid[NumDies];
  logic [NumLanes-1:0][LaneW-1:0] phy_rx_data[NumDies];
  logic [NumLanes-1:0] phy_rx_valid[NumDies];
  logic psel[NumDies] = '{default: 1'b0};
  logic penable[NumDies] = '{default: 1'b0};
  logic pwrite[NumDies] = '{default: 1'b0};
  logic [ApbAddrW-1:0] paddr[NumDies] = '{default: '0};
  logic [ApbDataW-1:0] pwdata[NumDies] = '{default: '0};
  logic [3:0] pstrb[NumDies] = '{default: '0};
  logic [2:0] pprot[NumDies] = '{default: '0};
  logic [ApbDataW-1:0] prdata[NumDies];
  logic pready[NumDies];
  logic pslverr[NumDies];
  logic irq[NumDies];

  string test_name = "smoke";
  int seed = 1;
  longint watchdog_cycles = 400_000;
  longint core_cycles = 0;
  int core_high_ps[NumDies] = '{937, 938};
  int core_low_ps[NumDies] = '{938, 938};

  for (genvar d = 0; d < NumDies; d++) begin : g_die
    lbn_d2d u_d2d (
        .clk_core               (clk_core[d]),
        .rst_core_n             (rst_core_n[d]),
        .clk_tx                 (clk_tx[d]),
        .rst_tx_n               (rst_tx_n[d]),
        .clk_rx                 (clk_tx[1-d]),
        .rst_rx_n               (rst_rx_n[d]),
        .host_ing_hdr_valid     (host_ing_hdr_valid[d]),
        .host_ing_hdr_ready     (host_ing_hdr_ready[d]),
        .host_ing_hdr           (host_ing_hdr[d]),
        .host_ing_data_valid    (host_ing_data_valid[d]),
        .host_ing_data_ready    (host_ing_data_ready[d]),
        .host_ing_data          (host_ing_data[d]),
        .host_ing_data_last     (host_ing_data_last[d]),
        .host_ing_data_discontinue(host_ing_data_discontinue[d]),
        .host_ing_cred_hdr_inc  (host_ing_cred_hdr_inc[d]),
        .host_ing_cred_data_inc (host_ing_cred_data_inc[d]),
        .host_ing_cred_hdr_init (host_ing_cred_hdr_init[d]),
        .host_ing_cred_data_init(host_ing_cred_data_init[d]),
        .host_egr_hdr_valid     (host_egr_hdr_valid[d]),
        .host_egr_hdr_ready     (host_egr_hdr_ready[d]),
        .host_egr_hdr           (host_egr_hdr[d]),
        .host_egr_data_valid    (host_egr_data_valid[d]),
        .host_egr_data_ready    (host_egr_data_ready[d]),
        .host_egr_data          (host_egr_data[d]),
        .host_egr_data_last     (host_egr_data_last[d]),
        .host_egr_data_discontinue(host_egr_data_discontinue[d]),
        .host_egr_cred_hdr_inc  (host_egr_cred_hdr_inc[d]),
        .host_egr_cred_data_inc (host_egr_cred_data_inc[d]),
        .host_egr_cred_hdr_init (host_egr_cred_hdr_init[d]),
        .host_egr_cred_data_init(host_egr_cred_data_init[d]),
        .host_link_up           (host_link_up[d]),
        .host_hot_reset         (host_hot_reset[d]),
        .host_far_link_up       (host_far_link_up[d]),
        .host_far_hot_reset     (host_far_hot_reset[d]),
        .host_err_irq           (host_err_irq[d]),
        .phy_tx_data            (phy_tx_data[d]),
        .phy_tx_valid           (phy_tx_valid[d]),
        .phy_rx_data            (phy_rx_data[d]),
        .phy_rx_valid           (phy_rx_valid[d]),
        .psel                   (psel[d]),
        .penable                (penable[d]),
        .pwrite                 (pwrite[d]),
        .paddr                  (paddr[d]),
        .pwdata                 (pwdata[d]),
        .pstrb                  (pstrb[d]),
        .pprot                  (pprot[d]),
        .prdata                 (prdata[d]),
        .pready                 (pready[d]),
        .pslverr                (pslverr[d]),
        .irq                    (irq[d])
    );

    // lanes from this die to the other one
    lbn_tb_phy u_phy (
        .clk     (clk_tx[d]),
        .tx_data (phy_tx_data[d]),
        .tx_valid(phy_tx_valid[d]),
        .rx_data (phy_rx_data[1-d]),
        .rx_valid(phy_rx_valid[1-d])
    );

    lbn_tb_flit_mon #(
        .DIE(d)
    ) u_mon (
        .clk     (clk_tx[d]),
        .tx_data (phy_tx_data[d]),
        .tx_valid(phy_tx_valid[d])
    );

    lbn_tb_train_mon #(
        .DIE(d)
    ) u_train (
        .clk       (clk_tx[d]),
        .rst_tx_n  (rst_tx_n[d]),
        .rst_core_n(rst_core_n[d]),
        .tx_data   (phy_tx_data[d]),
        .tx_valid  (phy_tx_valid[d])
    );

    for (genvar h = 0; h < NumHosts; h++) begin : g_host
      lbn_tb_host #(
          .DIE (d),
          .HOST(h)
      ) u_host (
          .clk               (clk_core[d]),
          .rst_n             (rst_core_n[d]),
          .ing_hdr_valid     (host_ing_hdr_valid[d][h]),
          .ing_hdr_ready     (host_ing_hdr_ready[d][h]),
          .ing_hdr           (host_ing_hdr[d][h]),
          .ing_data_valid    (host_ing_data_valid[d][h]),
          .ing_data_ready    (host_ing_data_ready[d][h]),
          .ing_data          (host_ing_data[d][h]),
          .ing_data_last     (host_ing_data_last[d][h]),
          .ing_data_discontinue(host_ing_data_discontinue[d][h]),
          .ing_cred_hdr_inc  (host_ing_cred_hdr_inc[d][h]),
          .ing_cred_data_inc (host_ing_cred_data_inc[d][h]),
          .ing_cred_hdr_init (host_ing_cred_hdr_init[d][h]),
          .ing_cred_data_init(host_ing_cred_data_init[d][h]),
          .egr_hdr_valid     (host_egr_hdr_valid[d][h]),
          .egr_hdr_ready     (host_egr_hdr_ready[d][h]),
          .egr_hdr           (host_egr_hdr[d][h]),
          .egr_data_valid    (host_egr_data_valid[d][h]),
          .egr_data_ready    (host_egr_data_ready[d][h]),
          .egr_data          (host_egr_data[d][h]),
          .egr_data_last     (host_egr_data_last[d][h]),
          .egr_data_discontinue(host_egr_data_discontinue[d][h]),
          .egr_cred_hdr_inc  (host_egr_cred_hdr_inc[d][h]),
          .egr_cred_data_inc (host_egr_cred_data_inc[d][h]),
          .egr_cred_hdr_init (host_egr_cred_hdr_init[d][h]),
          .egr_cred_data_init(host_egr_cred_data_init[d][h]),
          .link_up           (host_link_up[d][h]),
          .hot_reset         (host_hot_reset[d][h]),
          .far_link_up       (host_far_link_up[d][h]),
          .far_hot_reset     (host_far_hot_reset[d][h]),
          .err_irq           (host_err_irq[d][h])
      );
    end
  end

  // clocks, die B runs slightly slower and out of phase
  for (genvar d = 0; d < NumDies; d++) begin : g_clk
    initial begin
      clk_core[d] = 1'b0;
      #(d * 411);
      forever begin
        #(core_low_ps[d]) clk_core[d] = 1'b1;
        #(core_high_ps[d]) clk_core[d] = 1'b0;
      end
    end

    initial begin
      clk_tx[d] = 1'b0;
      #(100 + d * 733);
      forever begin
        #1000 clk_tx[d] = 1'b1;
        #1000 clk_tx[d] = 1'b0;
      end
    end
  end

  // watchdog and error limit
  always @(posedge clk_core[0]) begin
    core_cycles++;
    if (core_cycles > watchdog_cycles)
      finish_test($sformatf("watchdog at %0d cycles", core_cycles));
    if (error_count >= error_limit) finish_test("error limit reached");
  end

  // the first edge is not checked, because flops whose asynchronous reset saw
  // no edge at time 0 hold their random initial state until that edge
  for (genvar d = 0; d < NumDies; d++) begin : g_reset_check
    bit first_edge_done = 0;
    always @(posedge clk_core[d]) begin
      if (first_edge_done && !rst_core_n[d] && pready[d] === 1'b1)
        tb_error($sformatf("die %0d: pready high with rst_core_n low", d));
      first_edge_done = 1;
    end
  end

  import "DPI-C" function int unsigned lbn_zlib_crc32(
    input byte unsigned buf_data[],
    input int len
  );

  localparam real ThroughputTarget = 205.0;
  localparam int LatencyTarget = 48;
  localparam int StallTarget = 4000;

  // register offsets
  localparam logic [ApbAddrW-1:0] RegId = 16'h0000;
  localparam logic [ApbAddrW-1:0] RegLinkStatus = 16'h0008;
  localparam logic [ApbAddrW-1:0] RegLaneGood = 16'h000c;
  localparam logic [ApbAddrW-1:0] RegRetrainCount = 16'h0010;
  localparam logic [ApbAddrW-1:0] RegCommit = 16'h0018;
  localparam logic [ApbAddrW-1:0] RegCrcErrCount = 16'h00a0;
  localparam logic [ApbAddrW-1:0] RegReplayCount = 16'h00ac;
  localparam logic [ApbAddrW-1:0] RegHostBase = 16'h0400;
  localparam logic [ApbAddrW-1:0] RegHostStride = 16'h0100;
  localparam logic [ApbAddrW-1:0] RegUnsupportedCount = 16'h001c;
  localparam logic [ApbAddrW-1:0] RegMalformedCount = 16'h0010;
  localparam logic [ApbAddrW-1:0] RegStrayCplCount = 16'h0024;
  localparam logic [ApbAddrW-1:0] RegTimeoutCount = 16'h0028;
  localparam logic [ApbAddrW-1:0] RegCplTimeout = 16'h0044;
  localparam logic [ApbAddrW-1:0] RegFwWin0BaseLo = 16'h0060;
  localparam logic [ApbAddrW-1:0] RegRemote = 16'h8000;
  localparam logic [ApbDataW-1:0] IdValue = 32'h4c42_4e44;

  lbn_tb_sb sb;
  bit finished = 0;
  bit test_found = 0;
  bit apb_busy[NumDies] = '{default: 1'b0};

  function automatic string verdict(input bit met);
    if (met) return "met";
    return "missed";
  endfunction

  function automatic void finish_test(input string reason);
    if (finished) return;
    finished = 1;
    if (reason == "" && error_count == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %s (seed %0d)", test_name, (reason != "") ? reason : first_error, seed);
      $fatal(1, "test failed");
    end
  endfunction

  task automatic wait_core(input int die, input int cycles = 1);
    repeat (cycles) begin
      if (die == 0) @(posedge clk_core[0]);
      else @(posedge clk_core[1]);
    end
  endtask

  // apb4 master, one access at a time
  task automatic apb_access(input int die, input bit write, input logic [ApbAddrW-1:0] addr,
                            input logic [ApbDataW-1:0] data, output logic [ApbDataW-1:0] rdata,
                            output bit err);
    int cycles = 0;
    while (apb_busy[die]) wait_core(die);
    apb_busy[die] = 1;
    wait_core(die);
    psel[die] <= 1'b1;
    penable[die] <= 1'b0;
    pwrite[die] <= write;
    paddr[die] <= addr;
    pwdata[die] <= data;
    pstrb[die] <= 4'hf;
    pprot[die] <= 3'd0;
    wait_core(die);
    penable[die] <= 1'b1;
    do begin
      wait_core(die);
      cycles++;
    end while (!pready[die] && cycles < 100_000);
    rdata = prdata[die];
    err   = pslverr[die];
    psel[die] <= 1'b0;
    penable[die] <= 1'b0;
    apb_busy[die] = 0;
    if (cycles >= 100_000)
      tb_error($sformatf("die %0d: apb access to %04h never ready", die, addr));
  endtask

  task automatic apb_write(input int die, input logic [ApbAddrW-1:0] addr,
                           input logic [ApbDataW-1:0] data);
    logic [ApbDataW-1:0] unused;
    bit err;
    apb_access(die, 1'b1, addr, data, unused, err);
    if (err) tb_error($sformatf("die %0d: apb write %04h slverr", die, addr));
  endtask

  task automatic apb_read(input int die, input logic [ApbAddrW-1:0] addr,
                          output logic [ApbDataW-1:0] data);
    bit err;
    apb_access(die, 1'b0, addr, '0, data, err);
    if (err) tb_error($sformatf("die %0d: apb read %04h slverr", die, addr));
  endtask

  // crc definition of the flit format against zlib
  function automatic logic [31:0] crc32_bitwise(input byte unsigned message[252]);
    logic [31:0] crc = 32'hffff_ffff;
    foreach (message[i]) begin
      crc ^= 32'(message[i]);
      for (int b = 0; b < 8; b++) crc = crc[0] ? (crc >> 1) ^ 32'hedb8_8320 : crc >> 1;
    end
    return ~crc;
  endfunction

  function automatic logic [31:0] flit_crc(input byte unsigned flit[256]);
    byte unsigned message[252];
    for (int i = 0; i < 12; i++) message[i] = flit[i];
    for (int i = 16; i < 256; i++) message[i-4] = flit[i];
    return lbn_zlib_crc32(message, 252);
  endfunction

  function automatic void crc_self_test();
    byte unsigned check[9];
    byte unsigned flit[256];
    byte unsigned message[252];
    logic [31:0] crc;
    foreach (check[i]) check[i] = 8'h31 + 8'(i);
    if (lbn_zlib_crc32(check, 9) != 32'hcbf4_3926) tb_error("zlib crc32 check value");
    foreach (flit[i]) flit[i] = 8'($urandom);
    flit[0] = 8'h01;
    crc = flit_crc(flit);
    for (int i = 0; i < 12; i++) message[i] = flit[i];
    for (int i = 16; i < 256; i++) message[i-4] = flit[i];
    if (crc32_bitwise(message) != crc) tb_error("flit crc differs between zlib and bitwise model");
    for (int i = 0; i < 4; i++) flit[12+i] = crc[8*i+:8];
    if (flit_crc(flit) != crc) tb_error("flit crc depends on its own field");
    foreach (flit[i]) flit[i] = 8'h00;
    flit[0] = 8'h02;
    if (flit_crc(flit) != 32'ha190_a937) tb_error("idle flit crc differs from 0xA190A937");
  endfunction

  // resets and link bring-up
  task automatic assert_all_resets();
    for (int d = 0; d < NumDies; d++) begin
      rst_core_n[d] = 1'b0;
      rst_tx_n[d]   = 1'b0;
      rst_rx_n[d]   = 1'b0;
      for (int h = 0; h < NumHosts; h++) begin
        lbn_tb_host_ctl target = get_host(d, h);
        target.link_up = 0;
      end
    end
  endtask

  task automatic bring_up(input int limit_cycles = 200_000);
    int cycles = 0;
    #20000;
    for (int d = 0; d < NumDies; d++) begin
      rst_tx_n[d] = 1'b1;
      rst_rx_n[d] = 1'b1;
    end
    #3000;
    rst_core_n[0] = 1'b1;
    #1300;
    rst_core_n[1] = 1'b1;
    wait_core(0, 10);
    for (int d = 0; d < NumDies; d++)
      for (int h = 0; h < NumHosts; h++) begin
        lbn_tb_host_ctl target = get_host(d, h);
        target.link_up = 1;
      end
    while (!(&host_far_link_up[0] && &host_far_link_up[1])) begin
      wait_core(0);
      cycles++;
      if (cycles > limit_cycles) begin
        finish_test($sformatf(
                    "tunnels not up after %0d cycles (far_link_up A %b B %b)",
                    limit_cycles,
                    host_far_link_up[0],
                    host_far_link_up[1]
                    ));
      end
    end
    $display("tunnels up at %0t after %0d cycles", $time, cycles);
    wait_core(0, 4);
  endtask

  function automatic bit hosts_idle();
    for (int d = 0; d < NumDies; d++)
    for (int h = 0; h < NumHosts; h++) begin
      lbn_tb_host_ctl ctl = get_host(d, h);
      if (ctl.send_queue.size() != 0 || ctl.held_cpls != 0) return 0;
    end
    return 1;
  endfunction

  // wait until everything sent has arrived, then check the model is empty
  task automatic drain(input int limit_cycles = 200_000);
    int cycles = 0;
    while (!(hosts_idle() && sb.pending() == 0) && cycles < limit_cycles) begin
      wait_core(0, 100);
      cycles += 100;
    end
    wait_core(0, 200);
    sb.final_check();
    if (cycles >= limit_cycles)
      tb_error($sformatf("drain timeout after %0d cycles, %0d items pending", cycles, sb.pending()
               ));
  endtask

  // weighted mix of every request kind the specification accepts
  function automatic gen_kind_e random_kind(input int bad_percent);
    int weights[NumGenKinds] = '{15, 15, 3, 4, 12, 12, 3, 3, 3, 3, 2, 2, 4, 4, 4, 0};
    int total = 0;
    int pick;
    if (chance(bad_percent)) return GEN_MRDLK;
    foreach (weights[i]) total += weights[i];
    pick = int'($urandom % total);
    foreach (weights[i]) begin
      if (pick < weights[i]) return gen_kind_e'(i);
      pick -= weights[i];
    end
    return GEN_MWR32;
  endfunction

  function automatic int read_size();
    int roll = int'($urandom % 100);
    if (roll < 50) return 4 * urand_range(1, 16);
    if (roll < 85) return 4 * urand_range(1, 128);
    return 4 * urand_range(1, 1024);
  endfunction

  // malformed requests without data, dropped with a UR
  function automatic lbn_tb_tlp make_bad_request(input lbn_tb_host_ctl ctl);
    lbn_tb_tlp tlp;
    case ($urandom % 3)
      0: tlp = make_request(ctl, GEN_MRDLK, 4 * urand_range(1, 16));
      1: begin
        tlp = make_request(ctl, GEN_MRD32, 64);
        tlp.hdr[75:66] = 10'h3fc;
      end
      default: begin
        tlp = make_request(ctl, GEN_IORD, 4);
        tlp.hdr[9:0] = 10'd2;
      end
    endcase
    return tlp;
  endfunction

  task automatic queue_random(input int die, input int host, input int count,
                              input int bad_percent);
    lbn_tb_host_ctl ctl = get_host(die, host);
    repeat (count) begin
      gen_kind_e kind = random_kind(0);
      int bytes = random_size(kind);
      if (kind inside {GEN_MRD32, GEN_MRD64}) bytes = read_size();
      if (chance(bad_percent)) ctl.send_queue.push_back(make_bad_request(ctl));
      else ctl.send_queue.push_back(make_request(ctl, kind, bytes));
    end
  endtask

  task automatic randomize_host(input int die, input int host);
    lbn_tb_host_ctl ctl = get_host(die, host);
    ctl.ing_valid_percent = int'(urand_range(60, 100));
    ctl.egr_ready_percent = int'(urand_range(30, 100));
    ctl.cred_release_delay = int'(urand_range(0, 40));
    ctl.cpl_delay = int'(urand_range(1, 30));
    ctl.cpl_split_bytes = 64 << ($urandom % 4);
    for (int c = 0; c < NumClasses; c++) begin
      if (chance(50)) begin
        ctl.egr_cred_hdr_init[c]  = 0;
        ctl.egr_cred_data_init[c] = 0;
      end else begin
        ctl.egr_cred_hdr_init[c]  = int'(urand_range(4, 64));
        ctl.egr_cred_data_init[c] = int'(urand_range(32, 512));
      end
    end
  endtask


  function automatic logic [ApbAddrW-1:0] host_reg(input int host,
                                                   input logic [ApbAddrW-1:0] offset);
    return RegHostBase + ApbAddrW'(host) * RegHostStride + offset;
  endfunction

  function automatic int count_class(input int die, input int cls);
    int total = 0;
    for (int h = 0; h < NumHosts; h++) total += sb.received_class[die][h][cls];
    return total;
  endfunction

  // one host without egress credits must not slow the others
  task automatic test_isolation();
    real baseline;
    real blocked;
    int count = 400;
    lbn_tb_host_ctl blocked_host = get_host(1, 0);
    set_word_delay(50);
    for (int h = 0; h < NumHosts; h++) begin
      lbn_tb_host_ctl target = get_host(1, h);
      target.cred_release_delay = 2;
    end
    blocked_host.egr_cred_hdr_init[CLASS_P]  = 4;
    blocked_host.egr_cred_data_init[CLASS_P] = 64;
    bring_up();

    queue_writes(0, 4'he, count, GEN_MWR64, 256);
    measure_throughput(1, 4'he, longint'(count) * 3 * 256, baseline);
    drain();

    blocked_host.hold_credits = 1;
    queue_writes(0, 4'h1, count, GEN_MWR64, 256);
    wait_core(0, 2000);
    queue_writes(0, 4'he, count, GEN_MWR64, 256);
    measure_throughput(1, 4'he, longint'(count) * 3 * 256, blocked);
    $display("THROUGHPUT %0.1f Gb/s hosts 1 to 3 alone, %0.1f Gb/s with host 0 blocked", baseline,
             blocked);
    if (blocked < 0.95 * baseline)
      tb_error($sformatf(
               "hosts 1 to 3 slowed from %0.1f to %0.1f Gb/s by a blocked host 0", baseline, blocked
               ));

    blocked_host.hold_credits = 0;
    drain();
  endtask

  // 512 requests outstanding on every host, completions held by the far side
  task automatic test_np_2048(input int max_bytes);
    int per_host = 512;
    int extra = 8;
    int cycles = 0;
    for (int h = 0; h < NumHosts; h++) begin
      lbn_tb_host_ctl target = get_host(1, h);
      target.hold_completions = 1;
    end
    bring_up();
    cpl_ring_tracker_rings(4'hf, 0);
    for (int h = 0; h < NumHosts; h++) begin
      lbn_tb_host_ctl ctl = get_host(0, h);
      repeat (per_host + extra)
      ctl.send_queue.push_back(
          make_request(ctl, chance(50) ? GEN_MRD32 : GEN_MRD64, 4 * urand_range(1, max_bytes / 4)));
    end
    while (count_class(
        1, CLASS_NP
    ) < NumHosts * per_host && cycles < 200_000) begin
      wait_core(0, 100);
      cycles += 100;
    end
    wait_core(0, 5000);
    for (int h = 0; h < NumHosts; h++) begin
      int seen = sb.received_class[1][h][CLASS_NP];
      if (seen != per_host)
        tb_error($sformatf(
                 "host %0d: %0d requests at the far port with completions held, expected %0d",
                 h,
                 seen,
                 per_host
                 ));
    end
    $display("%0d requests outstanding across the four hosts", count_class(1, CLASS_NP));
    for (int h = 0; h < NumHosts; h++) begin
      lbn_tb_host_ctl target = get_host(1, h);
      target.hold_completions = 0;
    end
    drain();
  endtask

  // one read size per host with completions held, each host stops where the next read no
  // longer fits and never books more than its completion ring and tracker hold
  task automatic test_np_capacity();
    int cpl_ring_hdr = 544;
    int cpl_ring_slots = 704;
    int cpl_hdr_kept = 2;
    int length_dw[NumHosts] = '{1, 16, 16, 8};
    int dw_offset[NumHosts] = '{0, 0, 1, 12};
    int count[NumHosts] = '{TrkEntries + 8, 240, 200, 330};
    int cycles = 0;
    int settled = 0;
    int last_seen = -1;
    for (int h = 0; h < NumHosts; h++) begin
      lbn_tb_host_ctl target = get_host(1, h);
      target.hold_completions = 1;
    end
    bring_up();
    for (int h = 0; h < NumHosts; h++) begin
      lbn_tb_host_ctl ctl = get_host(0, h);
      repeat (count[h]) begin
        lbn_tb_tlp tlp = make_request(ctl, chance(50) ? GEN_MRD32 : GEN_MRD64, 4 * length_dw[h]);
        logic [63:0] addr = hdr_addr(tlp.hdr) & ~64'hfff;
        addr |= 64'(urand_range(0, 62) * 64 + dw_offset[h] * 4);
        tlp.hdr = set_addr(tlp.hdr, addr);
        ctl.send_queue.push_back(tlp);
      end
    end
    // settled once nothing more reaches the far ports for a while
    while (settled < 5000 && cycles < 200_000) begin
      wait_core(0, 100);
      cycles += 100;
      if (count_class(1, CLASS_NP) == last_seen) settled += 100;
      else settled = 0;
      last_seen = count_class(1, CLASS_NP);
    end
    for (int h = 0; h < NumHosts; h++) begin
      lbn_tb_host_ctl ctl = get_host(0, h);
      int seen = sb.received_class[1][h][CLASS_NP];
      int queued = sb.np_count[0][h] - seen;
      int held = queued + ctl.ing_cred_hdr[CLASS_NP];
      int cpl_count;
      int cpl_slots;
      int hdr_free;
      int slots_free;
      sb.ref_model.read_cpl_need(length_dw[h], dw_offset[h], cpl_count, cpl_slots);
      hdr_free = cpl_ring_hdr - held - cpl_count * seen;
      slots_free = cpl_ring_slots - cpl_slots * seen;
      $display("host %0d: reads of %0d bytes at dw %0d, %0d outstanding, %0d held (%0d queued)",
               h, 4 * length_dw[h], dw_offset[h], seen, held, queued);
      $display("host %0d: %0d completion headers and %0d slots left free", h, hdr_free,
               slots_free);
      if (hdr_free < 0 || slots_free < 0 || seen + held > TrkEntries)
        tb_error($sformatf("host %0d: %0d reads outstanding and %0d held overbook the ring or tracker",
                           h, seen, held));
      if (queued > 0 && hdr_free >= cpl_count - 1 + cpl_hdr_kept && slots_free >= cpl_slots)
        tb_error($sformatf("host %0d: %0d reads queued while the next one fits (%0d headers free)",
                           h, queued, hdr_free));
      // later NP credits stop when the read spare alone is left unspoken
      if (queued == 0 && seen + held != TrkEntries && hdr_free > cpl_ring_read_spare() &&
          sb.np_count[0][h] != count[h])
        tb_error($sformatf("host %0d: %0d of %0d reads accepted with tracker entries and %0d headers left",
                           h, sb.np_count[0][h], count[h], hdr_free));
    end
    for (int h = 0; h < NumHosts; h++) begin
      lbn_tb_host_ctl target = get_host(1, h);
      target.hold_completions = 0;
    end
    drain();
    for (int h = 0; h < NumHosts; h++) begin
      if (sb.np_count[0][h] != count[h] || sb.received_class[1][h][CLASS_NP] != count[h])
        tb_error($sformatf("host %0d: %0d requests accepted and %0d delivered of %0d", h,
                           sb.np_count[0][h], sb.received_class[1][h][CLASS_NP], count[h]));
      if (sb.ur_count[0][h] != 0)
        tb_error($sformatf("host %0d: %0d requests refused", h, sb.ur_count[0][h]));
    end
  endtask

  // stray completions are dropped and their credits come back
  task automatic test_stray_cpl();
    lbn_tb_host_ctl ctl = get_host(0, 1);
    lbn_tb_host_ctl requester = get_host(1, 1);
    logic [ApbDataW-1:0] value;
    int init_hdr;
    int init_data;
    bring_up();
    init_hdr  = ctl.ing_cred_hdr[CLASS_CPL];
    init_data = ctl.ing_cred_data[CLASS_CPL];
    for (int i = 0; i < 100; i++) begin
      lbn_tb_tlp cpl = new();
      int length_dw = int'(urand_range(0, 16));
      cpl.die = 0;
      cpl.host = 1;
      cpl.hdr[31:29] = (length_dw > 0) ? FmtData3Dw : FmtNoData3Dw;
      cpl.hdr[28:24] = TypeCpl;
      cpl.hdr[9:0] = 10'(length_dw);
      cpl.hdr[63:48] = ctl.requester_id();
      cpl.hdr[43:32] = 12'(length_dw * 4);
      cpl.hdr[95:80] = requester.requester_id();
      cpl.hdr = set_cpl_tag(cpl.hdr, 10'(urand_range(TagBase, TagBase + TrkEntries - 1)));
      fill_payload(cpl, length_dw);
      ctl.send_queue.push_back(cpl);
    end
    drain(50_000);
    if (sb.stray_count[0][1] != 100)
      tb_error($sformatf("reference model counted %0d strays", sb.stray_count[0][1]));
    if (ctl.ing_cred_hdr[CLASS_CPL] != init_hdr || ctl.ing_cred_data[CLASS_CPL] != init_data)
      tb_error($sformatf(
               "Cpl ingress credits %0d/%0d after the strays, %0d/%0d at link-up",
               ctl.ing_cred_hdr[CLASS_CPL],
               ctl.ing_cred_data[CLASS_CPL],
               init_hdr,
               init_data
               ));
    apb_read(1, host_reg(1, RegStrayCplCount), value);
    if (value[15:0] != 16'd100)
      tb_error($sformatf("STRAY_CPL_COUNT reads %0d, expected 100", value));

    repeat (400) begin
      gen_kind_e kind = chance(50) ? GEN_MRD32 : GEN_MRD64;
      requester.send_queue.push_back(make_request(requester, kind, read_size()));
    end
    drain(200_000);
  endtask

  // remote register accesses between back-to-back traffic
  task automatic remote_accesses(input int die, input int count);
    logic [ApbDataW-1:0] value;
    logic [ApbDataW-1:0] local_value;
    bit err;
    for (int i = 0; i < count; i++) begin
      int host = int'($urandom % NumHosts);
      logic [ApbAddrW-1:0] offset = host_reg(host, RegFwWin0BaseLo);
      logic [ApbDataW-1:0] data = $urandom;
      case ($urandom % 4)
        0: begin
          apb_read(die, RegRemote | RegId, value);
          if (value != IdValue) tb_error($sformatf("die %0d: remote ID reads %08h", die, value));
        end
        1: begin
          apb_write(die, RegRemote | offset, data);
          apb_read(die, RegRemote | offset, value);
          apb_read(1 - die, offset, local_value);
          if (value != data || local_value != data)
            tb_error($sformatf(
                     "die %0d: remote write %08h at %04h reads back %08h, far %08h",
                     die,
                     data,
                     offset,
                     value,
                     local_value
                     ));
        end
        2: begin
          apb_access(die, 1'b1, RegRemote | RegId, data, value, err);
          if (!err) tb_error($sformatf("die %0d: remote write to the RO ID without PSLVERR", die));
        end
        default: begin
          apb_access(die, 1'b0, RegRemote | 16'h7ff0, '0, value, err);
          if (!err) tb_error($sformatf("die %0d: remote read of a hole without PSLVERR", die));
        end
      endcase
    end
  endtask

  task automatic test_mgmt_ctrl_mix();
    bring_up();
    for (int d = 0; d < NumDies; d++) for (int h = 0; h < NumHosts; h++) queue_random(d, h, 150, 0);
    fork
      remote_accesses(0, 40);
      remote_accesses(1, 40);
    join
    drain(250_000);
  endtask

  // one reset domain alone in mid-traffic
  task automatic test_reset(input string domain);
    logic [ApbDataW-1:0] value;
    bit err;
    int cycles = 0;
    sb.allow_loss(domain == "core");
    for (int d = 0; d < NumDies; d++)
      for (int h = 0; h < NumHosts; h++) begin
        lbn_tb_host_ctl target = get_host(d, h);
        randomize_host(d, h);
        for (int c = 0; c < NumClasses; c++) begin
          target.egr_cred_hdr_init[c]  = 0;
          target.egr_cred_data_init[c] = 0;
        end
      end
    bring_up();
    for (int d = 0; d < NumDies; d++) for (int h = 0; h < NumHosts; h++) queue_random(d, h, 300, 0);
    wait_core(0, 3000);

    // assert away from the clock edge to avoid a race with the port models
    #(500);
    if (domain == "core") begin
      rst_core_n[0] = 1'b0;
      sb.core_reset(0);
      for (int h = 0; h < NumHosts; h++) begin
        lbn_tb_host_ctl target = get_host(0, h);
        target.link_up = 0;
      end
    end else if (domain == "tx") begin
      rst_tx_n[0] = 1'b0;
    end else begin
      rst_rx_n[0] = 1'b0;
    end
    wait_core(0, 20);
    #(333);
    if (domain == "core") rst_core_n[0] = 1'b1;
    else if (domain == "tx") rst_tx_n[0] = 1'b1;
    else rst_rx_n[0] = 1'b1;

    // apb access in the first cycle after the synchronized reset ends
    wait_core(0, 1);
    apb_access(0, 1'b0, RegId, '0, value, err);
    if (err || value != IdValue)
      tb_error($sformatf("first APB read after %s reset: %08h, slverr %0d", domain, value, err));

    // the controllers of a reset die see their link come back and read fresh credits
    if (domain == "core")
      for (int h = 0; h < NumHosts; h++) begin
        lbn_tb_host_ctl target = get_host(0, h);
        target.link_up = 1;
      end

    if (domain == "core") begin
      while (!(&host_far_link_up[0] && &host_far_link_up[1]) && cycles < 100_000) begin
        wait_core(0);
        cycles++;
      end
      $display("tunnels back %0d cycles after the core reset", cycles);
      if (cycles >= 100_000) tb_error("tunnels did not come back after the core reset");
    end
    drain(250_000);

    // fresh traffic once every tunnel is back, nothing may be lost now
    sb.allow_loss(0);
    for (int d = 0; d < NumDies; d++) for (int h = 0; h < NumHosts; h++) sb.far_up(d, h);
    for (int d = 0; d < NumDies; d++) for (int h = 0; h < NumHosts; h++) queue_random(d, h, 100, 0);
    drain(250_000);
    apb_read(0, RegRetrainCount, value);
    $display("die A retrain count %0d", value);
  endtask

  // flit errors at the specification's rate and in bursts
  task automatic test_error_rate();
    logic [ApbDataW-1:0] value;
    int crc_errors = 0;
    for (int d = 0; d < NumDies; d++) for (int h = 0; h < NumHosts; h++) randomize_host(d, h);
    bring_up();
    g_die[0].u_phy.set_flit_error_rate(1e-4);
    g_die[1].u_phy.set_flit_error_rate(1e-4);
    for (int d = 0; d < NumDies; d++) for (int h = 0; h < NumHosts; h++) queue_random(d, h, 300, 0);
    for (int i = 0; i < 4; i++) begin
      wait_core(0, 3000);
      if (i % 2 == 0) g_die[0].u_phy.start_burst(8, 4);
      else g_die[1].u_phy.start_burst(8, 4);
    end
    drain(250_000);
    g_die[0].u_phy.set_flit_error_rate(0.0);
    g_die[1].u_phy.set_flit_error_rate(0.0);
    for (int d = 0; d < NumDies; d++) begin
      apb_read(d, RegCrcErrCount, value);
      crc_errors += int'(value);
      $display("die %0d: %0d CRC errors seen, %0d words corrupted toward it", d, value,
               (d == 0) ? g_die[1].u_phy.injected_words : g_die[0].u_phy.injected_words);
    end
    if (crc_errors == 0) tb_error("no CRC error counted although bursts were injected");
  endtask

  // a stuck lane in mid-traffic, the spare takes its place
  task automatic test_lane_swap();
    logic [ApbDataW-1:0] value;
    logic [ApbDataW-1:0] status_b;
    longint last_bytes;
    time last_change;
    time longest_gap = 0;
    time start;
    for (int d = 0; d < NumDies; d++)
      for (int h = 0; h < NumHosts; h++) begin
        lbn_tb_host_ctl target = get_host(d, h);
        target.cred_release_delay = 2;
      end
    bring_up();
    queue_writes(0, 4'hf, 800, GEN_MWR32, 256);
    wait_core(0, 2000);
    g_die[0].u_phy.stuck[5] = 0;
    start = $time;
    last_bytes = egress_bytes(1, 4'hf);
    last_change = $time;
    while (!hosts_idle() && $time - start < 200_000_000) begin
      wait_core(1);
      if (egress_bytes(1, 4'hf) != last_bytes) begin
        if ($time - last_change > longest_gap) longest_gap = $time - last_change;
        last_bytes  = egress_bytes(1, 4'hf);
        last_change = $time;
      end
    end
    drain();
    $display("STALL lane_swap %0d cycles (target %0d, %s)", longest_gap / CorePeriodPs,
             StallTarget, verdict(longest_gap / CorePeriodPs < StallTarget));
    apb_read(0, RegLinkStatus, value);
    apb_read(1, RegLinkStatus, status_b);
    $display("LINK_STATUS die A %08h, die B %08h", value, status_b);
    if (!(value[4] && value[12:8] == 5'd5) && !(status_b[4] && status_b[12:8] == 5'd5))
      tb_error($sformatf(
               "LINK_STATUS %08h and %08h, neither has the spare for lane 5", value, status_b));
  endtask

  // silent far host, every request ends with one completer abort in time
  task automatic test_cpl_timeout();
    lbn_tb_host_ctl ctl = get_host(0, 2);
    lbn_tb_host_ctl silent_host = get_host(1, 2);
    logic [ApbDataW-1:0] value;
    int timeout_units = 11;
    silent_host.silent  = 1;
    sb.far_silent[0][2] = 1;
    bring_up();
    apb_write(0, host_reg(2, RegCplTimeout), timeout_units);
    apb_write(0, RegCommit, 1);
    wait_core(0, 200);
    sb.ca_min = time'(timeout_units * ScanPeriodCycles) * CorePeriodPs;
    sb.ca_window = time'((timeout_units + 1) * ScanPeriodCycles + 200) * CorePeriodPs;
    repeat (40) begin
      gen_kind_e kind = random_kind(0);
      while (!gen_is_np(kind) || kind == GEN_MRDLK) kind = random_kind(0);
      ctl.send_queue.push_back(
          make_request(
          ctl, kind, (kind inside {GEN_MRD32, GEN_MRD64}) ? read_size() : random_size(kind)));
    end
    drain(200_000);
    apb_read(0, host_reg(2, RegTimeoutCount), value);
    if (value[15:0] != 16'd40) tb_error($sformatf("TIMEOUT_COUNT reads %0d, expected 40", value));
  endtask

  // one host through hot reset under full traffic, the others keep their rate
  task automatic test_hot_reset();
    real baseline;
    real during;
    int count = 600;
    int cycles = 0;
    lbn_tb_host_ctl ctl = get_host(0, 1);
    set_word_delay(50);
    bring_up();

    queue_writes(0, 4'hf, count, GEN_MWR32, 256);
    measure_throughput(1, 4'hd, longint'(count) * 3 * 256, baseline);
    drain();

    sb.loss_allowed[0][1] = 1;
    sb.loss_allowed[1][1] = 1;
    queue_random(0, 1, 400, 0);
    queue_random(1, 1, 400, 0);
    queue_writes(0, 4'hd, count, GEN_MWR32, 256);
    fork
      measure_throughput(1, 4'hd, longint'(count) * 3 * 256, during);
      begin
        wait_core(0, 1500);
        ctl.hot_reset = 1;
        ctl.link_up   = 0;
        wait_core(0, 300);
        ctl.hot_reset = 0;
        ctl.link_up   = 1;
      end
    join
    $display("THROUGHPUT %0.1f Gb/s hosts 0, 2 and 3 steady, %0.1f Gb/s while host 1 resets",
             baseline, during);
    if (during < 0.95 * baseline)
      tb_error($sformatf(
               "hosts 0, 2 and 3 slowed from %0.1f to %0.1f Gb/s by the hot reset", baseline, during
               ));
    while (!(host_far_link_up[0][1] && host_far_link_up[1][1]) && cycles < 100_000) begin
      wait_core(0);
      cycles++;
    end
    $display("host 1 tunnel back %0d cycles after its hot reset ended", cycles);
    if (cycles >= 100_000) tb_error("host 1 tunnel did not come back after its hot reset");
    drain(250_000);

    // host 1 again, strictly checked
    sb.allow_loss(0);
    sb.far_up(0, 1);
    sb.far_up(1, 1);
    queue_random(0, 1, 200, 0);
    queue_random(1, 1, 200, 0);
    drain(250_000);
  endtask

  // tests
  task automatic test_smoke();
    bring_up();
    for (int d = 0; d < NumDies; d++) begin
      for (int h = 0; h < NumHosts; h++) begin
        lbn_tb_host_ctl ctl = get_host(d, h);
        ctl.send_queue.push_back(make_request(ctl, GEN_MWR64, 64));
        ctl.send_queue.push_back(make_request(ctl, GEN_MRD32, 64));
      end
    end
    drain(50_000);
    for (int d = 0; d < NumDies; d++)
      for (int h = 0; h < NumHosts; h++)
        for (int c = 0; c < NumClasses; c++)
          if (sb.received_class[d][h][c] == 0)
            tb_error($sformatf("die %0d host %0d received no TLP of class %0d", d, h, c));
  endtask

  task automatic test_traffic_random(input int count);
    for (int d = 0; d < NumDies; d++) for (int h = 0; h < NumHosts; h++) randomize_host(d, h);
    bring_up();
    for (int d = 0; d < NumDies; d++)
      for (int h = 0; h < NumHosts; h++) queue_random(d, h, count, 2);
    drain(250_000);
  endtask

  function automatic longint egress_bytes(input int die, input int host_mask);
    longint total = 0;
    for (int h = 0; h < NumHosts; h++)
    if (host_mask[h]) total += get_host(die, h).egr_payload_bytes;
    return total;
  endfunction

  // payload rate at the far ports between 10% and 90% of the bytes sent
  task automatic measure_throughput(input int die, input int host_mask, input longint expected,
                                    output real gbps);
    longint base = egress_bytes(die, host_mask);
    longint start_bytes = -1;
    time start_time = 0;
    int cycles = 0;
    gbps = 0.0;
    while (cycles < 200_000) begin
      longint done = egress_bytes(die, host_mask) - base;
      wait_core(die);
      cycles++;
      if (start_bytes < 0 && done >= expected / 10) begin
        start_bytes = done;
        start_time  = $time;
      end
      if (start_bytes >= 0 && done >= expected * 9 / 10) begin
        gbps = real'(done - start_bytes) * 8.0 / (real'($time - start_time) / 1000.0);
        return;
      end
    end
    tb_error("throughput measurement did not complete");
  endtask

  task automatic queue_writes(input int die, input int host_mask, input int count,
                              input gen_kind_e kind, input int bytes);
    for (int h = 0; h < NumHosts; h++) begin
      if (!host_mask[h]) continue;
      repeat (count)
      get_host(die, h).send_queue.push_back(make_request(get_host(die, h), kind, bytes));
    end
  endtask

  task automatic set_word_delay(input int words);
    g_die[0].u_phy.word_delay = words;
    g_die[1].u_phy.word_delay = words;
  endtask

  task automatic restart_all();
    sb.allow_loss(1);
    assert_all_resets();
    bring_up();
    sb.allow_loss(0);
  endtask

  task automatic test_perf();
    real gbps;
    gen_kind_e kinds[NumGenKinds];
    int count = 600;

    // throughput, 200 ns round trip
    set_word_delay(50);
    bring_up();
    foreach (kinds[i]) kinds[i] = gen_kind_e'(i);
    for (int header = 0; header < 2; header++) begin
      queue_writes(0, 4'hf, count, header ? GEN_MWR64 : GEN_MWR32, 256);
      measure_throughput(1, 4'hf, longint'(count) * 4 * 256, gbps);
      $display("THROUGHPUT %0.1f Gb/s %0d DW headers die A to B (target %0.0f, %s)", gbps,
               header ? 4 : 3, ThroughputTarget, verdict(gbps >= ThroughputTarget));
      drain();
    end

    // latency, idle link at zero delay
    set_word_delay(0);
    restart_all();
    sb.latency_min.delete();
    sb.latency_max.delete();
    sb.latency_samples.delete();
    for (int k = 0; k < NumGenKinds - 1; k++) begin
      gen_kind_e kind = gen_kind_e'(k);
      int sizes[$];
      case (kind)
        GEN_MWR32, GEN_MWR64, GEN_MSGD: sizes = '{4, 64, 256, 512};
        GEN_MRD32, GEN_MRD64: sizes = '{4, 64, 512, 4096};
        GEN_FETCHADD, GEN_SWAP: sizes = '{4, 8};
        GEN_CAS: sizes = '{8, 16, 32};
        GEN_MSG: sizes = '{0};
        default: sizes = '{4};
      endcase
      foreach (sizes[i]) begin
        lbn_tb_host_ctl ctl = get_host(0, 0);
        lbn_tb_tlp tlp = make_request(ctl, kind, sizes[i]);
        if (kind inside {GEN_MRD32, GEN_MRD64}) begin
          tlp.hdr[35:32] = 4'hf;
          tlp.hdr[39:36] = (sizes[i] > 4) ? 4'hf : 4'h0;
        end
        ctl.send_queue.push_back(tlp);
        drain(50_000);
        wait_core(0, 50);
      end
    end
    begin
      int worst = 0;
      string keys[$];
      foreach (sb.latency_min[key]) keys.push_back(key);
      foreach (keys[i]) begin
        $display("LATENCY %s %0d", keys[i], sb.latency_min[keys[i]]);
        if (sb.latency_min[keys[i]] > worst) worst = sb.latency_min[keys[i]];
      end
      $display("LATENCY worst %0d cycles (target %0d, %s)", worst, LatencyTarget, verdict(
               worst <= LatencyTarget));
      if (keys.size() == 0) tb_error("no latency sample");
    end
  endtask

  // tests of the recovery, reconfiguration, option, cut-through, corner, edge, audit, far-loss,
  // cycle-alignment, training-word, loss-window and completion ring areas
`include "lbn_top_tests_recovery.svh"
`include "lbn_top_tests_reconfig.svh"
`include "lbn_top_tests_options.svh"
`include "lbn_top_tests_cut.svh"
`include "lbn_top_tests_corner.svh"
`include "lbn_top_tests_edge.svh"
`include "lbn_top_tests_audit.svh"
`include "lbn_top_tests_farnp.svh"
`include "lbn_top_tests_align.svh"
`include "lbn_top_tests_repair.svh"
`include "lbn_top_tests_localq.svh"
`include "lbn_top_tests_train.svh"
`include "lbn_top_tests_farloss.svh"
`include "lbn_top_tests_storm.svh"
`include "lbn_top_tests_lqedge.svh"
`include "lbn_top_tests_cplring.svh"
`include "lbn_top_tests_ring.svh"
// the cover points read the dies' internal signals, which a netlist does not keep
`ifndef LBN_GATE_LEVEL
`include "lbn_top_tb_cover.svh"
`endif

  initial begin
    sb = get_sb();
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    verbose = $test$plusargs("verbose");
    void'($urandom(seed));
    $display("SEED %0d test %s", seed, test_name);

    // the resets fall at 1 ps, before the first clock edge, because an
    // asynchronous reset held low from time 0 has no edge and leaves the
    // random initial state in the flops until their first clock
    #1 assert_all_resets();
    crc_self_test();

    // every test sits in its own fork branch, which Verilator compiles as a
    // separate function; with all tests inlined into this process one C++
    // function of 200,000 lines set the build time
    case (test_name)
      "smoke": fork test_smoke(); join
      "traffic_random": fork test_traffic_random(1500); join
      "perf": fork test_perf(); join
      "isolation": fork test_isolation(); join
      "np_2048": fork test_np_2048(4); join
      "np_2048_mixed": fork test_np_capacity(); join
      "stray_cpl": fork test_stray_cpl(); join
      "mgmt_ctrl_mix": fork test_mgmt_ctrl_mix(); join
      "reset_core": fork test_reset("core"); join
      "reset_tx": fork test_reset("tx"); join
      "reset_rx": fork test_reset("rx"); join
      "error_rate": fork test_error_rate(); join
      "lane_swap": fork test_lane_swap(); join
      "cpl_timeout": fork test_cpl_timeout(); join
      "hot_reset": fork test_hot_reset(); join
      default: begin
        fork run_recovery_test(test_name, test_found); join
        if (!test_found) fork run_corner_test(test_name, test_found); join
        if (!test_found) fork run_cut_test(test_name, test_found); join
        if (!test_found) fork run_reconfig_test(test_name, test_found); join
        if (!test_found) fork run_options_test(test_name, test_found); join
        if (!test_found) fork run_edge_test(test_name, test_found); join
        if (!test_found) fork run_audit_test(test_name, test_found); join
        if (!test_found) fork run_farnp_test(test_name, test_found); join
        if (!test_found) fork run_align_test(test_name, test_found); join
        if (!test_found) fork run_repair_test(test_name, test_found); join
        if (!test_found) fork run_localq_test(test_name, test_found); join
        if (!test_found) fork run_train_test(test_name, test_found); join
        if (!test_found) fork run_farloss_test(test_name, test_found); join
        if (!test_found) fork run_storm_test(test_name, test_found); join
        if (!test_found) fork run_lqedge_test(test_name, test_found); join
        if (!test_found) fork run_cplring_test(test_name, test_found); join
        if (!test_found) fork run_ring_test(test_name, test_found); join
        if (!test_found) finish_test($sformatf("unknown test %s", test_name));
      end
    endcase

    sb.summary();
    g_die[0].u_mon.report();
    g_die[1].u_mon.report();
    finish_test("");
  end

endmodule
