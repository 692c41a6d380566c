`timescale 1ps / 1ps

module lbn_regs_tb;

  import lbn_pkg::*;

  localparam int CLK_PERIOD = 1875;
  localparam int WATCHDOG_CYCLES = 600000;
  localparam int APB_LIMIT = 20000;
  localparam int RETRY_TIMER = 150;
  localparam int RETRY_LIMIT = 4;
  localparam int MGMT_BUFFERS = 2;
  localparam int REMOTE_WRITES = 40;
  localparam int unsigned SEED = 32'h1ec5_0b2d;
  localparam int Dies = 2;
  localparam logic [1:0] HostUp = 2'd1;

  typedef enum {
    ACC_RO,
    ACC_RW,
    ACC_W1C,
    ACC_WO,
    ACC_WC
  } access_e;

  typedef struct {
    int              addr;
    string           name;
    access_e access;
    logic [31:0]     reset;
    logic [31:0]     mask;
  } reg_def_t;

  typedef struct {
    mgmt_msg_t msg;
    longint    due;
  } slot_t;

  logic                            clk;
  logic                            rst_n;
  longint                          cycle;

  // per-die connections, die 0 is driven by the testbench apb master
  logic                            psel         [Dies];
  logic                            penable      [Dies];
  logic                            pwrite       [Dies];
  logic        [ApbAddrW-1:0]      paddr        [Dies];
  logic        [ApbDataW-1:0]      pwdata       [Dies];
  logic        [         3:0]      pstrb        [Dies];
  logic        [ApbDataW-1:0]      prdata       [Dies];
  logic                            pready       [Dies];
  logic                            pslverr      [Dies];
  logic                            irq          [Dies];
  logic        [NumHosts-1:0]      host_err_irq [Dies];
  lbn_cfg_t                        cfg          [Dies];
  ring_cfg_t   [NumHosts-1:0]      cfg_ing_ring [Dies];
  ring_cfg_t   [NumHosts-1:0]      cfg_egr_ring [Dies];
  logic                            flit_boundary[Dies];
  host_ctrl_t  [NumHosts-1:0]      hs_ctrl      [Dies];
  logic        [NumHosts-1:0]      quiesce_req  [Dies];
  logic        [NumHosts-1:0][1:0] hs_state     [Dies];
  logic                            retrain_req  [Dies];
  phy_status_t                     tc_status    [Dies];
  logic        [            15:0]  far_count    [Dies];
  ing_event_t  [NumHosts-1:0]      ing_event    [Dies];
  tlp_hdr_t    [NumHosts-1:0]      ing_log_hdr  [Dies];
  trk_event_t  [NumHosts-1:0]      trk_event    [Dies];
  tlp_hdr_t                        trk_log_hdr  [Dies];
  link_event_t                     lrx_event    [Dies];
  logic                            ltx_replay   [Dies];
  logic                            proto_err    [Dies];
  logic                            link_up      [Dies];
  logic                            link_reset   [Dies];

  logic                            req_valid    [Dies];
  logic                            req_ready    [Dies];
  logic                            req_write    [Dies];
  logic        [ApbAddrW-1:0]      req_addr     [Dies];
  logic        [ApbDataW-1:0]      req_wdata    [Dies];
  logic        [         3:0]      req_strb     [Dies];
  logic                            rsp_valid    [Dies];
  logic        [ApbDataW-1:0]      rsp_rdata    [Dies];
  logic                            rsp_err      [Dies];
  logic                            tgt_valid    [Dies];
  logic                            tgt_ready    [Dies];
  logic                            tgt_write    [Dies];
  logic        [ApbAddrW-1:0]      tgt_addr     [Dies];
  logic        [ApbDataW-1:0]      tgt_wdata    [Dies];
  logic        [         3:0]      tgt_strb     [Dies];
  logic                            tgt_rsp_valid[Dies];
  logic        [ApbDataW-1:0]      tgt_rsp_rdata[Dies];
  logic                            tgt_rsp_err  [Dies];
  logic                            dfr_valid    [Dies];
  mgmt_msg_t                       dfr_msg      [Dies];
  logic                            pk_valid     [Dies];
  logic                            pk_ready     [Dies];
  mgmt_msg_t                       pk_msg       [Dies];
  logic                            credit_ok    [Dies];
  logic                            req_sent     [Dies];
  logic                            req_freed    [Dies];

  for (genvar d = 0; d < Dies; d++) begin : g_die
    lbn_regs u_regs (
        .clk                (clk),
        .rst_n              (rst_n),
        .psel               (psel[d]),
        .penable            (penable[d]),
        .pwrite             (pwrite[d]),
        .paddr              (paddr[d]),
        .pwdata             (pwdata[d]),
        .pstrb              (pstrb[d]),
        .pprot              (3'b000),
        .prdata             (prdata[d]),
        .pready             (pready[d]),
        .pslverr            (pslverr[d]),
        .irq                (irq[d]),
        .host_err_irq       (host_err_irq[d]),
        .cfg                (cfg[d]),
        .cfg_ing_ring       (cfg_ing_ring[d]),
        .cfg_egr_ring       (cfg_egr_ring[d]),
        .flit_boundary      (flit_boundary[d]),
        .hs_ctrl            (hs_ctrl[d]),
        .rg_hs_quiesce_req  (quiesce_req[d]),
        .hs_rg_state        (hs_state[d]),
        .rg_tc_retrain_req  (retrain_req[d]),
        .tc_rg_status       (tc_status[d]),
        .tc_rg_far_retrain_count(far_count[d]),
        .ing_rg_event       (ing_event[d]),
        .ing_rg_log_hdr     (ing_log_hdr[d]),
        .ing_rg_late_beat   ('0),
        .trk_rg_event       (trk_event[d]),
        .trk_rg_log_hdr     (trk_log_hdr[d]),
        .lrx_rg_event       (lrx_event[d]),
        .ltx_rg_replay      (ltx_replay[d]),
        .dfr_rg_proto_err   (proto_err[d]),
        .rg_mg_req_valid    (req_valid[d]),
        .mg_rg_req_ready    (req_ready[d]),
        .rg_mg_req_write    (req_write[d]),
        .rg_mg_req_addr     (req_addr[d]),
        .rg_mg_req_wdata    (req_wdata[d]),
        .rg_mg_req_strb     (req_strb[d]),
        .mg_rg_rsp_valid    (rsp_valid[d]),
        .mg_rg_rsp_rdata    (rsp_rdata[d]),
        .mg_rg_rsp_err      (rsp_err[d]),
        .mg_rg_tgt_valid    (tgt_valid[d]),
        .rg_mg_tgt_ready    (tgt_ready[d]),
        .mg_rg_tgt_write    (tgt_write[d]),
        .mg_rg_tgt_addr     (tgt_addr[d]),
        .mg_rg_tgt_wdata    (tgt_wdata[d]),
        .mg_rg_tgt_strb     (tgt_strb[d]),
        .rg_mg_tgt_rsp_valid(tgt_rsp_valid[d]),
        .rg_mg_tgt_rsp_rdata(tgt_rsp_rdata[d]),
        .rg_mg_tgt_rsp_err  (tgt_rsp_err[d])
    );

    lbn_mgmt u_mgmt (
        .clk                (clk),
        .rst_n              (rst_n),
        .link_up            (link_up[d]),
        .link_reset         (link_reset[d]),
        .cfg_retry_timer    (16'(RETRY_TIMER)),
        .rg_mg_req_valid    (req_valid[d]),
        .mg_rg_req_ready    (req_ready[d]),
        .rg_mg_req_write    (req_write[d]),
        .rg_mg_req_addr     (req_addr[d]),
        .rg_mg_req_wdata    (req_wdata[d]),
        .rg_mg_req_strb     (req_strb[d]),
        .mg_rg_rsp_valid    (rsp_valid[d]),
        .mg_rg_rsp_rdata    (rsp_rdata[d]),
        .mg_rg_rsp_err      (rsp_err[d]),
        .mg_rg_tgt_valid    (tgt_valid[d]),
        .rg_mg_tgt_ready    (tgt_ready[d]),
        .mg_rg_tgt_write    (tgt_write[d]),
        .mg_rg_tgt_addr     (tgt_addr[d]),
        .mg_rg_tgt_wdata    (tgt_wdata[d]),
        .mg_rg_tgt_strb     (tgt_strb[d]),
        .rg_mg_tgt_rsp_valid(tgt_rsp_valid[d]),
        .rg_mg_tgt_rsp_rdata(tgt_rsp_rdata[d]),
        .rg_mg_tgt_rsp_err  (tgt_rsp_err[d]),
        .dfr_mg_valid       (dfr_valid[d]),
        .dfr_mg_msg         (dfr_msg[d]),
        .mg_pk_valid        (pk_valid[d]),
        .pk_mg_ready        (pk_ready[d]),
        .mg_pk_msg          (pk_msg[d]),
        .cm_mg_credit_ok    (credit_ok[d]),
        .mg_cm_req_sent     (req_sent[d]),
        .mg_cm_req_freed    (req_freed[d])
    );
  end

  task automatic fail(input string reason);
    $display("FAIL lbn_regs_tb: %s (cycle %0d)", reason, cycle);
    $fatal(1, reason);
  endtask

  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2) clk = ~clk;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    fail("watchdog expired");
  end

  // management slot channel with loss; a lost request returns its credit so
  // that the credit count stays that of a link that delivers every slot
  slot_t chan          [Dies] [       $];
  int    drop_req_pct  [Dies];
  int    drop_rsp_pct  [Dies];
  int    requests_seen [Dies];
  int    requests_lost [Dies];
  int    responses_lost[Dies];
  int    credits_used  [Dies];
  int    credits_back  [Dies];
  int    quiesce_pulses[Dies] [NumHosts];
  int    retrain_pulses[Dies];
  bit    last_lost     [Dies] [       2];
  bit    hold_mgmt     [Dies];
  int    drop_rsp_next [Dies];
  bit    collided;

  always @(posedge clk) begin
    if (g_die[1].u_regs.apb_local && g_die[1].u_regs.mg_rg_tgt_valid) collided = 1'b1;
  end

  always_comb begin
    for (int d = 0; d < Dies; d++) begin
      credit_ok[d] = (MGMT_BUFFERS + credits_back[d] - credits_used[d]) > 0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int d = 0; d < Dies; d++) begin
        chan[d].delete();
        dfr_valid[d] <= 1'b0;
        dfr_msg[d]   <= '0;
        pk_ready[d]  <= 1'b0;
        credits_used[d] = 0;
        credits_back[d] = 0;
      end
    end else begin
      cycle <= cycle + 1;
      for (int d = 0; d < Dies; d++) begin
        if (req_sent[d]) credits_used[d]++;
        if (req_freed[1-d]) credits_back[d]++;
        if (credits_used[d] - credits_back[d] > MGMT_BUFFERS) fail("request credit overrun");
        if (retrain_req[d]) retrain_pulses[d]++;
        for (int h = 0; h < NumHosts; h++) begin
          if (quiesce_req[d][h]) quiesce_pulses[d][h]++;
        end

        if (pk_valid[d] && pk_ready[d]) begin
          // below 100 percent, no two slots in a row are lost in one direction
          bit lose;
          if (pk_msg[d].payload.rsvd_hi != '0 || pk_msg[d].payload.rsvd_mid != '0 ||
              pk_msg[d].payload.rsvd_lo != '0) begin
            fail($sformatf("die %0d sent a management %s with reserved bits set", d,
                           pk_msg[d].is_resp ? "response" : "request"));
          end
          if (!pk_msg[d].is_resp) begin
            requests_seen[d]++;
            lose = ($urandom_range(99) < drop_req_pct[d]) &&
                (drop_req_pct[d] >= 100 || !last_lost[d][0]);
            last_lost[d][0] = lose;
            if (lose) begin
              requests_lost[d]++;
              credits_back[d]++;
            end else begin
              chan[d].push_back('{msg: pk_msg[d], due: cycle + 3 + $urandom_range(20)});
            end
          end else begin
            lose = ($urandom_range(99) < drop_rsp_pct[d]) &&
                (drop_rsp_pct[d] >= 100 || !last_lost[d][1]);
            if (drop_rsp_next[d] > 0) begin
              lose = 1'b1;
              drop_rsp_next[d]--;
            end
            last_lost[d][1] = lose;
            if (lose) begin
              responses_lost[d]++;
            end else begin
              chan[d].push_back('{msg: pk_msg[d], due: cycle + 3 + $urandom_range(20)});
            end
          end
        end
        pk_ready[d]  <= ($urandom_range(3) != 0);

        dfr_valid[d] <= 1'b0;
        if (chan[1-d].size() > 0 && chan[1-d][0].due <= cycle && !hold_mgmt[d]) begin
          slot_t s;
          s = chan[1-d].pop_front();
          dfr_valid[d] <= 1'b1;
          dfr_msg[d]   <= s.msg;
        end
      end
    end
  end

  // far die apb traffic, so that target accesses meet local ones
  bit far_apb_on;
  int far_apb_reads;

  // apb master
  task automatic apb(input int d, input bit write, input int addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    int n = 0;
    psel[d]    <= 1'b1;
    penable[d] <= 1'b0;
    pwrite[d]  <= write;
    paddr[d]   <= 16'(addr);
    pwdata[d]  <= write ? wdata : 32'($urandom());
    pstrb[d]   <= write ? strb : 4'b0000;
    @(posedge clk);
    penable[d] <= 1'b1;
    do begin
      @(posedge clk);
      n++;
      if (n > APB_LIMIT) fail($sformatf("apb access to %04x never completes", addr));
    end while (!pready[d]);
    rdata = prdata[d];
    err   = pslverr[d];
    psel[d]    <= 1'b0;
    penable[d] <= 1'b0;
  endtask

  task automatic rd(input int addr, output logic [31:0] rdata, output logic err);
    apb(0, 1'b0, addr, '0, '0, rdata, err);
  endtask

  task automatic wr(input int addr, input logic [31:0] wdata, input logic [3:0] strb,
                    output logic err);
    logic [31:0] unused;
    apb(0, 1'b1, addr, wdata, strb, unused, err);
  endtask

  task automatic expect_read(input int addr, input logic [31:0] value, input string what);
    logic [31:0] rdata;
    logic err;
    rd(addr, rdata, err);
    if (err) fail($sformatf("%s: read of %04x gave PSLVERR", what, addr));
    if (rdata !== value)
      fail($sformatf("%s: read %04x = %08x, expected %08x", what, addr, rdata, value));
  endtask

  task automatic expect_write(input int addr, input logic [31:0] value, input logic [3:0] strb,
                              input bit want_err, input string what);
    logic err;
    wr(addr, value, strb, err);
    if (err !== want_err) fail($sformatf("%s: write of %04x gave PSLVERR %0b", what, addr, err));
  endtask

  always @(posedge clk) begin
    if (rst_n && far_apb_on && !psel[1]) begin
      fork
        begin
          logic [31:0] rdata;
          logic err;
          apb(1, 1'b0, 16'h0000, '0, '0, rdata, err);
          if (err || rdata !== 32'h4c42_4e44) fail("far local read disturbed by target access");
          far_apb_reads++;
        end
      join_none
    end
  end

  // register map as written in the register reference
  reg_def_t regs[$];
  logic [31:0] model[int];

  function automatic void add_reg(input int addr, input string name, input access_e access,
                                  input logic [31:0] reset, input logic [31:0] mask);
    regs.push_back('{addr: addr, name: name, access : access, reset: reset, mask: mask});
  endfunction

  function automatic int host_base(input int h);
    return 16'h0400 + 16'h0100 * h;
  endfunction

  function automatic void build_map();
    regs.delete();
    add_reg(16'h000, "ID", ACC_RO, 32'h4c42_4e44, '0);
    add_reg(16'h004, "VERSION", ACC_RO, 32'h0001_0000, '0);
    add_reg(16'h008, "LINK_STATUS", ACC_RO, 32'h0, '0);
    add_reg(16'h00c, "LANE_GOOD", ACC_RO, 32'h0, '0);
    add_reg(16'h010, "RETRAIN_COUNT", ACC_RO, 32'h0, '0);
    add_reg(16'h014, "LINK_CTRL", ACC_WO, 32'h0, 32'h1);
    add_reg(16'h018, "COMMIT", ACC_WO, 32'h0, 32'h1);
    add_reg(16'h01c, "COMMIT_STATUS", ACC_RO, 32'h0, '0);
    add_reg(16'h020, "IRQ_STATUS", ACC_W1C, 32'h0, 32'h3f);
    add_reg(16'h024, "IRQ_ENABLE", ACC_RW, 32'h0, 32'h3f);
    add_reg(16'h028, "FAR_RETRAIN_COUNT", ACC_RO, 32'h0, '0);
    for (int n = 0; n < NumLanes; n++) add_reg(16'h040 + 4 * n, "LANE_ERR", ACC_RO, 32'h0, '0);
    for (int n = 0; n < 6; n++) add_reg(16'h0a0 + 4 * n, "LINK_COUNT", ACC_WC, 32'h0, '1);
    add_reg(16'h0c0, "TRK_LOG_INFO", ACC_RO, 32'h0, '0);
    for (int n = 0; n < 4; n++) add_reg(16'h0c4 + 4 * n, "TRK_LOG_HDR", ACC_RO, 32'h0, '0);
    add_reg(16'h100, "STARVE_BOUND", ACC_RW, 32'd1024, 32'hffff);
    add_reg(16'h104, "MAX_PAYLOAD", ACC_RW, 32'd2, 32'h7);
    add_reg(16'h108, "ACK_COALESCE", ACC_RW, 32'd8, 32'hffff);
    add_reg(16'h10c, "ACK_TIMER", ACC_RW, 32'd32, 32'hffff);
    add_reg(16'h110, "REPLAY_TIMER", ACC_RW, 32'd512, 32'hffff);
    add_reg(16'h114, "CREDIT_REFRESH", ACC_RW, 32'd256, 32'hffff);
    add_reg(16'h118, "CRC_RETRAIN_LIMIT", ACC_RW, 32'd16, 32'hff);
    add_reg(16'h11c, "DRAIN_TIME", ACC_RW, 32'd4096, 32'hffff);
    add_reg(16'h120, "EXPIRED_LIMIT", ACC_RW, 32'd256, 32'h3ff);
    add_reg(16'h124, "TEST_CTRL", ACC_RW, 32'd0, 32'h1);
    for (int h = 0; h < NumHosts; h++) begin
      int b = host_base(h);
      add_reg(b + 16'h00, "HOST_STATE", ACC_RO, 32'h0, '0);
      add_reg(b + 16'h04, "HOST_CTRL", ACC_WO, 32'h0, 32'h1);
      add_reg(b + 16'h08, "LATE_BEAT_COUNT", ACC_WC, 32'h0, 32'hffff);
      for (int n = 0; n < 7; n++)
      add_reg(b + 16'h10 + 4 * n, "HOST_COUNT", ACC_WC, 32'h0, 32'hffff);
      add_reg(b + 16'h2c, "ING_LOG_INFO", ACC_RO, 32'h0, '0);
      for (int n = 0; n < 4; n++) add_reg(b + 16'h30 + 4 * n, "ING_LOG_HDR", ACC_RO, 32'h0, '0);
      add_reg(b + 16'h40, "DRR_QUANTUM", ACC_RW, 32'd64, 32'hfff);
      add_reg(b + 16'h44, "CPL_TIMEOUT", ACC_RW, 32'd10417, 32'h3_ffff);
      add_reg(b + 16'h50, "FW_CTRL", ACC_RW, 32'h0, 32'h7);
      add_reg(b + 16'h54, "FW_RID", ACC_RW, 32'hffff_0000, '1);
      for (int n = 0; n < 8; n++) add_reg(b + 16'h60 + 4 * n, "FW_WINDOW", ACC_RW, 32'h0, '1);
      add_reg(b + 16'h80, "ING_RING_P", ACC_RW, {16'd256, 16'd48}, 32'h07ff_03ff);
      add_reg(b + 16'h84, "ING_RING_NP", ACC_RW, {16'd64, 16'd32}, 32'h07ff_03ff);
      add_reg(b + 16'h88, "ING_RING_CPL", ACC_RW, {16'd192, 16'd48}, 32'h07ff_03ff);
      add_reg(b + 16'h8c, "EGR_RING_P", ACC_RW, {16'd256, 16'd64}, 32'h07ff_03ff);
      add_reg(b + 16'h90, "EGR_RING_NP", ACC_RW, {16'd64, 16'd32}, 32'h07ff_03ff);
      add_reg(b + 16'h94, "EGR_RING_CPL", ACC_RW, {16'd704, 16'd544}, 32'h07ff_03ff);
    end
  endfunction

  // every ring keeps at least one header entry and four data slots
  function automatic bit is_ring(input int addr);
    for (int h = 0; h < NumHosts; h++)
      if (addr >= host_base(h) + 16'h80 && addr <= host_base(h) + 16'h94) return 1'b1;
    return 1'b0;
  endfunction

  // the egress Cpl ring holds the credits of the largest ingress NP ring (128 headers), the 64
  // completions of a 4 KB read and one more header, and the 256 slots of that read
  localparam int CplRingHdrMin = 128 + 64 + 1;
  localparam int CplRingDataMin = 4096 / 16;

  function automatic bit is_egr_cpl_ring(input int addr);
    for (int h = 0; h < NumHosts; h++) if (addr == host_base(h) + 16'h94) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit ring_refused(input int addr, input logic [31:0] value);
    if (is_egr_cpl_ring(addr) && ((int'(value[9:0]) < CplRingHdrMin) ||
                                  (int'(value[26:16]) < CplRingDataMin)))
      return 1'b1;
    return is_ring(addr) && ((value[9:0] == '0) || (value[26:18] == '0) || (value[17:16] != '0));
  endfunction

  function automatic bit mapped(input int addr);
    foreach (regs[i]) if (regs[i].addr == addr) return 1'b1;
    return 1'b0;
  endfunction

  // expected values of status registers from the driven inputs
  function automatic logic [31:0] status_value(input int addr);
    phy_status_t s = tc_status[0];
    if (addr == 16'h008) begin
      return {
        19'd0, s.spare_for, 3'd0, s.spare_used, s.x8_upper, s.width_x8, s.training, s.link_up
      };
    end
    if (addr == 16'h00c) return 32'(s.lane_good);
    if (addr == 16'h010) return 32'(s.retrain_count);
    if (addr == 16'h028) return 32'(far_count[0]);
    if (addr >= 16'h040 && addr < 16'h040 + 4 * NumLanes) return 32'(s.lane_err[(addr-16'h040)/4]);
    for (int h = 0; h < NumHosts; h++) begin
      if (addr == host_base(h)) begin
        return {
          19'd0,
          hs_ctrl[0][h].stop_posted_credits,
          hs_ctrl[0][h].arb_hold,
          hs_ctrl[0][h].stop_req_credits,
          hs_ctrl[0][h].egr_flush,
          hs_ctrl[0][h].ing_flush,
          hs_ctrl[0][h].ing_accept,
          hs_ctrl[0][h].up,
          2'd0,
          hs_state[0][h]
        };
      end
    end
    return 32'hxxxx_xxxx;
  endfunction

  function automatic bit is_status(input int addr);
    if (addr == 16'h008 || addr == 16'h00c || addr == 16'h010 || addr == 16'h028) return 1'b1;
    if (addr >= 16'h040 && addr < 16'h040 + 4 * NumLanes) return 1'b1;
    for (int h = 0; h < NumHosts; h++) if (addr == host_base(h)) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic [31:0] expected_value(input reg_def_t r);
    if (is_status(r.addr)) return status_value(r.addr);
    if (r.access == ACC_WO) return 32'h0;
    return model[r.addr];
  endfunction

  function automatic logic [31:0] strobe_mask(input logic [3:0] strb);
    logic [31:0] m;
    for (int b = 0; b < 4; b++) m[8*b+:8] = {8{strb[b]}};
    return m;
  endfunction

  // configuration expected from the register model
  function automatic lbn_cfg_t cfg_model();
    lbn_cfg_t c;
    c.starve_bound       = model[16'h100][15:0];
    c.max_payload        = model[16'h104][2:0];
    c.ack_coalesce_count = model[16'h108][15:0];
    c.ack_timer          = model[16'h10c][15:0];
    c.replay_timer       = model[16'h110][15:0];
    c.credit_refresh     = model[16'h114][15:0];
    c.crc_retrain_limit  = model[16'h118][7:0];
    c.drain_time         = model[16'h11c][15:0];
    c.expired_limit      = model[16'h120][9:0];
    c.trk_test_time      = model[16'h124][0];
    for (int h = 0; h < NumHosts; h++) begin
      int b = host_base(h);
      c.drr_quantum[h]     = model[b+16'h40][11:0];
      c.cpl_timeout[h]     = model[b+16'h44][TsW-1:0];
      c.firewall[h].enable = model[b+16'h50][0];
      c.firewall[h].rid_lo = model[b+16'h54][15:0];
      c.firewall[h].rid_hi = model[b+16'h54][31:16];
      for (int w = 0; w < FwWindows; w++) begin
        c.firewall[h].window[w].enable = model[b+16'h50][1+w];
        c.firewall[h].window[w].base   = {model[b+16'h64+16*w], model[b+16'h60+16*w]};
        c.firewall[h].window[w].limit  = {model[b+16'h6c+16*w], model[b+16'h68+16*w]};
      end
    end
    return c;
  endfunction

  function automatic ring_cfg_t ring_model(input int h, input bit egress);
    ring_cfg_t r;
    int b = host_base(h) + (egress ? 16'h8c : 16'h80);
    for (int c = 0; c < NumClasses; c++) begin
      r.hdr_size[c]  = model[b+4*c][9:0];
      r.data_size[c] = model[b+4*c][26:16];
    end
    return r;
  endfunction

  task automatic reset_model();
    model.delete();
    foreach (regs[i]) model[regs[i].addr] = regs[i].reset;
  endtask

  task automatic drive_idle_inputs();
    for (int d = 0; d < Dies; d++) begin
      psel[d]          <= 1'b0;
      penable[d]       <= 1'b0;
      pwrite[d]        <= 1'b0;
      paddr[d]         <= '0;
      pwdata[d]        <= '0;
      pstrb[d]         <= '0;
      flit_boundary[d] <= 1'b0;
      hs_ctrl[d]       <= '0;
      hs_state[d]      <= {NumHosts{HostUp}};
      ing_event[d]     <= '0;
      ing_log_hdr[d]   <= '0;
      trk_event[d]     <= '0;
      trk_log_hdr[d]   <= '0;
      lrx_event[d]     <= '0;
      ltx_replay[d]    <= 1'b0;
      proto_err[d]     <= 1'b0;
      link_reset[d]    <= 1'b0;
    end
  endtask

  task automatic randomize_status();
    phy_status_t s;
    s.link_up       = 1'b1;
    s.training      = 1'($urandom());
    s.width_x8      = 1'($urandom());
    s.x8_upper      = 1'($urandom());
    s.spare_used    = 1'($urandom());
    s.spare_for     = 5'($urandom());
    s.lane_good     = 17'($urandom());
    s.retrain_count = 16'($urandom());
    for (int n = 0; n < NumLanes; n++) s.lane_err[n] = 16'($urandom());
    tc_status[0] <= s;
    far_count[0] <= 16'($urandom());
    for (int h = 0; h < NumHosts; h++) begin
      hs_state[0][h]                 <= 2'($urandom());
      hs_ctrl[0][h].up               <= 1'($urandom());
      hs_ctrl[0][h].ing_accept       <= 1'($urandom());
      hs_ctrl[0][h].ing_flush        <= 1'($urandom());
      hs_ctrl[0][h].egr_flush        <= 1'($urandom());
      hs_ctrl[0][h].stop_req_credits <= 1'($urandom());
      hs_ctrl[0][h].stop_posted_credits <= 1'($urandom());
      hs_ctrl[0][h].arb_hold         <= 3'($urandom());
    end
    @(posedge clk);
  endtask

  task automatic check_all(input string what);
    foreach (regs[i]) begin
      expect_read(regs[i].addr, expected_value(regs[i]), $sformatf("%s %s", what, regs[i].name));
    end
  endtask

  // tests
  task automatic test_reset_values();
    reset_model();
    randomize_status();
    check_all("reset value");
    if (cfg[0] !== cfg_model()) fail("reset: cfg is not the default");
    for (int h = 0; h < NumHosts; h++) begin
      if (cfg_ing_ring[0][h] !== ring_model(
              h, 1'b0
          ) || cfg_egr_ring[0][h] !== ring_model(
              h, 1'b1
          )) begin
        fail("reset: partitions are not the default");
      end
    end
    $display("reset values: %0d registers", regs.size());
  endtask

  task automatic test_access_types();
    int writes = 0;
    foreach (regs[i]) begin
      reg_def_t r = regs[i];
      logic [31:0] value = $urandom();
      logic [3:0] strb = 4'($urandom_range(1, 15));
      logic [31:0] m = strobe_mask(strb);
      if (r.access == ACC_RW) begin
        logic [31:0] merged = value & r.mask;
        bit refused = ring_refused(r.addr, merged);
        expect_write(r.addr, value, 4'hf, refused, "rw full");
        if (!refused) model[r.addr] = merged;
        expect_read(r.addr, model[r.addr], {"rw ", r.name});
        value = $urandom();
        merged = ((model[r.addr] & ~m) | (value & m)) & r.mask;
        refused = ring_refused(r.addr, merged);
        expect_write(r.addr, value, strb, refused, "rw strobe");
        if (!refused) model[r.addr] = merged;
        expect_read(r.addr, model[r.addr], {"rw strobe ", r.name});
        writes++;
      end else if (r.access == ACC_RO) begin
        expect_write(r.addr, value, 4'hf, 1'b1, {"ro ", r.name});
        expect_read(r.addr, expected_value(r), {"ro unchanged ", r.name});
      end else if (r.access == ACC_WC) begin
        expect_write(r.addr, value, 4'hf, 1'b0, {"wc ", r.name});
        expect_read(r.addr, 32'h0, {"wc ", r.name});
      end
    end
    // a write with no strobes changes nothing
    expect_write(16'h100, 32'hffff_ffff, 4'h0, 1'b0, "no strobe");
    expect_read(16'h100, model[16'h100], "no strobe");
    $display("access types: %0d read-write registers", writes);
  endtask

  task automatic test_unmapped();
    int tried = 0;
    logic [31:0] rdata;
    logic err;
    while (tried < 300) begin
      int addr = $urandom_range(16'h7fff);
      if (tried < 40) addr = (addr & ~3) | $urandom_range(1, 3);
      if (tried >= 40 && tried < 80) addr = (addr & 16'h07fc);
      if (mapped(addr)) continue;
      rd(addr, rdata, err);
      if (!err) fail($sformatf("unmapped read of %04x without PSLVERR", addr));
      wr(addr, $urandom(), 4'hf, err);
      if (!err) fail($sformatf("unmapped write of %04x without PSLVERR", addr));
      tried++;
    end
    check_all("after unmapped writes");
    $display("unmapped: %0d addresses", tried);
  endtask

  task automatic test_first_cycle();
    logic [31:0] rdata;
    // pready stays low while in reset, even with an access pending
    rst_n      <= 1'b0;
    psel[0]    <= 1'b1;
    penable[0] <= 1'b1;
    pwrite[0]  <= 1'b0;
    paddr[0]   <= 16'h0004;
    repeat (4) begin
      @(posedge clk);
      if (pready[0]) fail("pready high in reset");
    end
    // setup phase in the first cycle after reset
    penable[0] <= 1'b0;
    rst_n      <= 1'b1;
    @(posedge clk);
    penable[0] <= 1'b1;
    do @(posedge clk); while (!pready[0]);
    if (pslverr[0] || prdata[0] !== 32'h0001_0000) fail("first access after reset");
    psel[0]    <= 1'b0;
    penable[0] <= 1'b0;

    // write in the first cycle after reset, with the access phase already there
    rst_n      <= 1'b0;
    @(posedge clk);
    psel[0]    <= 1'b1;
    penable[0] <= 1'b1;
    pwrite[0]  <= 1'b1;
    paddr[0]   <= 16'h0440;
    pwdata[0]  <= 32'd99;
    pstrb[0]   <= 4'hf;
    @(posedge clk);
    rst_n <= 1'b1;
    do @(posedge clk); while (!pready[0]);
    if (pslverr[0]) fail("first write after reset");
    psel[0]    <= 1'b0;
    penable[0] <= 1'b0;
    @(posedge clk);
    reset_model();
    model[16'h0440] = 32'd99;
    expect_read(16'h0440, 32'd99, "first write after reset");
    $display("first cycle after reset: read and write complete");
  endtask

  task automatic test_commit();
    lbn_cfg_t before_cfg;
    logic [31:0] rdata;
    logic err;
    // new shadow values everywhere
    foreach (regs[i]) begin
      if (regs[i].access == ACC_RW && regs[i].addr >= 16'h100 && regs[i].addr != 16'h024) begin
        logic [31:0] value = $urandom() & regs[i].mask;
        bit refused;
        // a new partition that the registers take, so that its commit can be seen
        if (is_ring(regs[i].addr)) begin
          value[17:16] = '0;
          if (value[26:18] == '0) value[18] = 1'b1;
          if (value[9:0] == '0) value[0] = 1'b1;
        end
        if (is_egr_cpl_ring(regs[i].addr)) begin
          if (int'(value[9:0]) < CplRingHdrMin) value[9:0] = 10'(CplRingHdrMin + value[5:0]);
          if (int'(value[26:16]) < CplRingDataMin) value[26:16] = 11'(CplRingDataMin + 4 * value[21:18]);
        end
        refused = ring_refused(regs[i].addr, value);
        expect_write(regs[i].addr, value, 4'hf, refused, "shadow");
        if (!refused) model[regs[i].addr] = value;
      end
    end
    before_cfg = cfg[0];
    repeat (5) @(posedge clk);
    if (cfg[0] !== before_cfg) fail("commit: cfg changed without a commit");
    flit_boundary[0] <= 1'b1;
    @(posedge clk);
    flit_boundary[0] <= 1'b0;
    @(posedge clk);
    if (cfg[0] !== before_cfg) fail("commit: cfg changed at a boundary without a commit");
    expect_write(16'h018, 32'h1, 4'hf, 1'b0, "commit");
    expect_read(16'h01c, 32'h1, "commit pending");
    repeat (20) @(posedge clk);
    if (cfg[0] !== before_cfg) fail("commit: cfg changed before the flit boundary");
    flit_boundary[0] <= 1'b1;
    @(posedge clk);
    flit_boundary[0] <= 1'b0;
    @(posedge clk);
    if (cfg[0] !== cfg_model()) fail("commit: cfg is not the shadow copy after the boundary");
    expect_read(16'h01c, 32'h0, "commit done");

    // partitions wait for the host's reinit
    for (int h = 0; h < NumHosts; h++) begin
      if (cfg_ing_ring[0][h] === ring_model(h, 1'b0))
        fail("commit: ingress partition applied early");
      if (cfg_egr_ring[0][h] === ring_model(h, 1'b1))
        fail("commit: egress partition applied early");
    end
    for (int h = 0; h < NumHosts; h++) begin
      hs_ctrl[0][h].reinit <= 1'b1;
      #1;
      if (cfg_ing_ring[0][h] !== ring_model(
              h, 1'b0
          ) || cfg_egr_ring[0][h] !== ring_model(
              h, 1'b1
          )) begin
        fail("commit: partition not shown during reinit");
      end
      @(posedge clk);
      hs_ctrl[0][h].reinit <= 1'b0;
      @(posedge clk);
      for (int g = 0; g < NumHosts; g++) begin
        bit applied = (g <= h);
        if ((cfg_ing_ring[0][g] === ring_model(
                g, 1'b0
            )) != applied || (cfg_egr_ring[0][g] === ring_model(
                g, 1'b1
            )) != applied) begin
          fail($sformatf("commit: reinit of host %0d moved the partition of host %0d", h, g));
        end
      end
    end
    $display("shadow commit: applied at the flit boundary, partitions at reinit");
  endtask

  typedef struct {
    int offset;
    logic [31:0] value;
    logic [3:0] strb;
    bit refused;
  } ring_case_t;

  // ring writes that leave no header entry, or data slots that are not a nonzero multiple of 4,
  // are refused
  task automatic test_ring_refused();
    logic [31:0] rdata;
    logic err;
    ring_case_t cases[$];
    cases.push_back('{16'h84, 32'h0000_0010, 4'hf, 1'b1});
    cases.push_back('{16'h80, 32'h0003_0030, 4'hf, 1'b1});
    cases.push_back('{16'h88, 32'h00c0_0000, 4'hf, 1'b1});
    cases.push_back('{16'h8c, 32'h0000_0000, 4'h1, 1'b1});
    cases.push_back('{16'h8c, 32'h0002_0000, 4'hc, 1'b1});
    cases.push_back('{16'h90, 32'h0000_0000, 4'hc, 1'b1});
    cases.push_back('{16'h94, 32'hf800_fc00, 4'hf, 1'b1});
    cases.push_back('{16'h8c, 32'h0102_0040, 4'hf, 1'b1});
    cases.push_back('{16'h80, 32'h0000_0000, 4'h0, 1'b0});
    cases.push_back('{16'h84, 32'h0004_0001, 4'hf, 1'b0});
    cases.push_back('{16'h88, 32'h0000_0000, 4'h2, 1'b0});
    for (int h = 0; h < NumHosts; h++) begin
      for (int a = host_base(h) + 16'h80; a <= host_base(h) + 16'h94; a += 4) begin
        logic [31:0] start = is_egr_cpl_ring(a) ? 32'h0100_00c1 : 32'h0100_0020;
        expect_write(a, start, 4'hf, 1'b0, "ring start value");
        model[a] = start;
      end
      foreach (cases[i]) begin
        int addr = host_base(h) + cases[i].offset;
        logic [31:0] m = strobe_mask(cases[i].strb);
        logic [31:0] merged = ((model[addr] & ~m) | (cases[i].value & m)) & 32'h07ff_03ff;
        if (ring_refused(addr, merged) != cases[i].refused)
          fail($sformatf("ring case %0d: the model disagrees with the listed result", i));
        expect_write(addr, cases[i].value, cases[i].strb, cases[i].refused,
                     $sformatf("ring case %0d", i));
        if (!cases[i].refused) model[addr] = merged;
        expect_read(addr, model[addr], $sformatf("ring case %0d", i));
      end
    end

    // a refused remote write leaves the far register alone
    remote(1'b0, host_base(1) + 16'h84, '0, rdata, err);
    if (err) fail("remote read of a ring register");
    begin
      logic [31:0] kept = rdata;
      remote(1'b1, host_base(1) + 16'h84, 32'h0000_0010, rdata, err);
      if (!err) fail("remote ring write without data slots not refused");
      remote(1'b0, host_base(1) + 16'h84, '0, rdata, err);
      if (err || rdata !== kept) fail("remote refused ring write changed the register");
    end

    // the partition committed after refused writes is the one that stayed
    expect_write(16'h018, 32'h1, 4'hf, 1'b0, "commit after refused ring writes");
    flit_boundary[0] <= 1'b1;
    @(posedge clk);
    flit_boundary[0] <= 1'b0;
    @(posedge clk);
    for (int h = 0; h < NumHosts; h++) begin
      hs_ctrl[0][h].reinit <= 1'b1;
      #1;
      if (cfg_ing_ring[0][h] !== ring_model(h, 1'b0) || cfg_egr_ring[0][h] !== ring_model(h, 1'b1))
        fail($sformatf("host %0d: committed partition differs from the registers kept", h));
      @(posedge clk);
      hs_ctrl[0][h].reinit <= 1'b0;
      @(posedge clk);
    end
    $display("ring partitions: %0d cases per host, refused writes leave the partition", cases.size());
  endtask

  // EGR_RING_CPL below 193 headers or 256 slots after the strobe merge is refused, the other
  // rings keep their one header and four slots
  task automatic test_cpl_ring_minimum();
    logic [31:0] rdata;
    logic err;
    ring_case_t cases[$];
    cases.push_back('{16'h94, {16'd256, 16'd193}, 4'hf, 1'b0});
    cases.push_back('{16'h94, {16'd256, 16'd192}, 4'hf, 1'b1});
    cases.push_back('{16'h94, {16'd252, 16'd193}, 4'hf, 1'b1});
    cases.push_back('{16'h94, {16'd252, 16'd192}, 4'hf, 1'b1});
    cases.push_back('{16'h94, {16'd0, 16'd192}, 4'h3, 1'b1});
    cases.push_back('{16'h94, {16'd252, 16'd0}, 4'hc, 1'b1});
    cases.push_back('{16'h94, {16'd260, 16'd0}, 4'hc, 1'b0});
    cases.push_back('{16'h94, {16'd0, 16'd544}, 4'h3, 1'b0});
    cases.push_back('{16'h94, {16'd704, 16'd34}, 4'hf, 1'b1});
    cases.push_back('{16'h94, {16'd704, 16'd97}, 4'hf, 1'b1});
    cases.push_back('{16'h94, {16'd1024, 16'd1023}, 4'hf, 1'b0});
    cases.push_back('{16'h80, {16'd4, 16'd1}, 4'hf, 1'b0});
    cases.push_back('{16'h84, {16'd4, 16'd1}, 4'hf, 1'b0});
    cases.push_back('{16'h88, {16'd4, 16'd1}, 4'hf, 1'b0});
    cases.push_back('{16'h8c, {16'd4, 16'd1}, 4'hf, 1'b0});
    cases.push_back('{16'h90, {16'd4, 16'd1}, 4'hf, 1'b0});
    cases.push_back('{16'h8c, {16'd252, 16'd192}, 4'hf, 1'b0});
    cases.push_back('{16'h88, {16'd252, 16'd192}, 4'hf, 1'b0});
    cases.push_back('{16'h94, {16'd704, 16'd544}, 4'hf, 1'b0});
    for (int h = 0; h < NumHosts; h++) begin
      foreach (cases[i]) begin
        int addr = host_base(h) + cases[i].offset;
        logic [31:0] m = strobe_mask(cases[i].strb);
        logic [31:0] merged = ((model[addr] & ~m) | (cases[i].value & m)) & 32'h07ff_03ff;
        if (ring_refused(addr, merged) != cases[i].refused)
          fail($sformatf("cpl ring case %0d: the model disagrees with the listed result", i));
        expect_write(addr, cases[i].value, cases[i].strb, cases[i].refused,
                     $sformatf("cpl ring case %0d, host %0d, %08x", i, h, merged));
        if (!cases[i].refused) model[addr] = merged;
        expect_read(addr, model[addr], $sformatf("cpl ring case %0d, host %0d", i, h));
      end
    end

    // the far die refuses the same write
    remote(1'b1, host_base(2) + 16'h94, {16'd256, 16'd192}, rdata, err);
    if (!err) fail("remote EGR_RING_CPL write of 192 headers not refused");
    remote(1'b0, host_base(2) + 16'h94, '0, rdata, err);
    if (err || rdata !== {16'd704, 16'd544}) fail("remote refused EGR_RING_CPL write changed it");

    // only the kept values reach the committed partition
    expect_write(16'h018, 32'h1, 4'hf, 1'b0, "commit after EGR_RING_CPL writes");
    flit_boundary[0] <= 1'b1;
    @(posedge clk);
    flit_boundary[0] <= 1'b0;
    @(posedge clk);
    for (int h = 0; h < NumHosts; h++) begin
      hs_ctrl[0][h].reinit <= 1'b1;
      #1;
      if (cfg_egr_ring[0][h] !== ring_model(h, 1'b1) ||
          cfg_egr_ring[0][h].hdr_size[CLASS_CPL] < CplRingHdrMin ||
          cfg_egr_ring[0][h].data_size[CLASS_CPL] < CplRingDataMin)
        fail($sformatf("host %0d: committed Cpl ring %0d/%0d", h,
                       cfg_egr_ring[0][h].hdr_size[CLASS_CPL],
                       cfg_egr_ring[0][h].data_size[CLASS_CPL]));
      @(posedge clk);
      hs_ctrl[0][h].reinit <= 1'b0;
      @(posedge clk);
    end
    $display("egress Cpl ring minimum: %0d cases per host", cases.size());
  endtask

  // the tracker test time base follows TEST_CTRL through the shadow commit
  task automatic test_test_time();
    logic [31:0] rdata;
    logic err;
    for (int pass = 0; pass < 2; pass++) begin
      bit value = !cfg[0].trk_test_time;
      expect_write(16'h124, {31'($urandom()), value}, 4'h1, 1'b0, "test time");
      model[16'h124] = {31'h0, value};
      expect_read(16'h124, {31'h0, value}, "test time");
      repeat (5) @(posedge clk);
      if (cfg[0].trk_test_time !== !value) fail("test time: applied before the commit");
      expect_write(16'h018, 32'h1, 4'hf, 1'b0, "test time commit");
      flit_boundary[0] <= 1'b1;
      @(posedge clk);
      flit_boundary[0] <= 1'b0;
      @(posedge clk);
      if (cfg[0].trk_test_time !== value) fail("test time: not applied at the flit boundary");
      if (cfg[0] !== cfg_model()) fail("test time: other configuration moved");
    end
    rd(16'h124, rdata, err);
    if (err || rdata !== model[16'h124]) fail("test time: TEST_CTRL read back");
    $display("test time: TEST_CTRL.TRK_TEST_TIME toggled twice through commits");
  endtask

  task automatic pulse_events(input int count, input int h, input int which);
    repeat (count) begin
      case (which)
        0: ing_event[0][h].malformed <= 1'b1;
        1: ing_event[0][h].poisoned <= 1'b1;
        2: ing_event[0][h].firewall <= 1'b1;
        3: ing_event[0][h].unsupported <= 1'b1;
        4: trk_event[0][h].late_cpl <= 1'b1;
        5: trk_event[0][h].stray_cpl <= 1'b1;
        default: trk_event[0][h].timeout <= 1'b1;
      endcase
      @(posedge clk);
      ing_event[0][h] <= '0;
      trk_event[0][h] <= '0;
      @(posedge clk);
    end
    ing_event[0][h] <= '0;
    trk_event[0][h] <= '0;
    @(posedge clk);
  endtask

  task automatic test_counters();
    int counts[NumHosts][7];
    int link_counts[7];
    // host counters follow the event order of the register map
    for (int h = 0; h < NumHosts; h++) begin
      for (int n = 0; n < 7; n++) begin
        counts[h][n] = $urandom_range(1, 9);
        pulse_events(counts[h][n], h, n);
      end
    end
    for (int h = 0; h < NumHosts; h++) begin
      for (int n = 0; n < 7; n++) begin
        expect_read(host_base(h) + 16'h10 + 4 * n, counts[h][n], "host counter");
      end
    end
    for (int n = 0; n < 7; n++) begin
      link_counts[n] = $urandom_range(1, 9);
      repeat (link_counts[n]) begin
        case (n)
          0: lrx_event[0].crc_error <= 1'b1;
          1: lrx_event[0].seq_error <= 1'b1;
          2: lrx_event[0].nak_sent <= 1'b1;
          3: ltx_replay[0] <= 1'b1;
          4: lrx_event[0].replay <= 1'b1;
          5: lrx_event[0].duplicate <= 1'b1;
          default: proto_err[0] <= 1'b1;
        endcase
        @(posedge clk);
        lrx_event[0]  <= '0;
        ltx_replay[0] <= 1'b0;
        proto_err[0]  <= 1'b0;
        @(posedge clk);
      end
    end
    for (int n = 0; n < 7; n++) expect_read(16'h0a0 + 4 * n, link_counts[n], "link counter");

    // saturation at 16 bits
    ing_event[0][2].poisoned <= 1'b1;
    repeat (70000) @(posedge clk);
    ing_event[0][2].poisoned <= 1'b0;
    @(posedge clk);
    expect_read(host_base(2) + 16'h14, 32'hffff, "saturation");

    // a clear and an event in one cycle leave a count of one
    fork
      begin
        expect_write(host_base(1) + 16'h10, 32'h0, 4'h1, 1'b0, "clear");
      end
      begin
        ing_event[0][1].malformed <= 1'b1;
        repeat (3) @(posedge clk);
        ing_event[0][1].malformed <= 1'b0;
      end
    join
    begin
      logic [31:0] rdata;
      logic err;
      rd(host_base(1) + 16'h10, rdata, err);
      if (err || rdata > 2) fail($sformatf("clear with events: count %0d", rdata));
    end
    $display("counters: host and link counts, saturation, clear");
  endtask

  task automatic test_irq_and_logs();
    tlp_hdr_t hdr;
    logic [31:0] rdata;
    logic err;
    expect_write(16'h020, 32'h3f, 4'hf, 1'b0, "irq clear");
    expect_read(16'h020, 32'h0, "irq clear");
    expect_write(16'h024, 32'h3f, 4'hf, 1'b0, "irq enable");
    if (irq[0] || host_err_irq[0] != 0) fail("irq raised with no event");

    hdr = {$urandom(), $urandom(), $urandom(), $urandom()};
    ing_event[0][3].firewall <= 1'b1;
    ing_log_hdr[0][3] <= hdr;
    @(posedge clk);
    ing_event[0][3] <= '0;
    @(posedge clk);
    @(posedge clk);
    if (!irq[0] || host_err_irq[0] != 4'b1000) fail("host error irq");
    expect_read(host_base(3) + 16'h2c, 32'h8000_0004, "ingress log info");
    for (int n = 0; n < 4; n++)
      expect_read(host_base(3) + 16'h30 + 4 * n, hdr[32*n+:32], "ingress log");

    hdr = {$urandom(), $urandom(), $urandom(), $urandom()};
    trk_event[0][1].stray_cpl <= 1'b1;
    trk_log_hdr[0] <= hdr;
    @(posedge clk);
    trk_event[0][1] <= '0;
    @(posedge clk);
    expect_read(16'h0c0, 32'h8000_0021, "tracker log info");
    for (int n = 0; n < 4; n++) expect_read(16'h0c4 + 4 * n, hdr[32*n+:32], "tracker log");
    expect_read(16'h020, 32'h0a, "irq status");

    lrx_event[0].crc_error <= 1'b1;
    @(posedge clk);
    lrx_event[0] <= '0;
    tc_status[0].link_up <= 1'b0;
    @(posedge clk);
    @(posedge clk);
    expect_read(16'h020, 32'h3a, "irq status link");
    expect_write(16'h020, 32'h0000_0008, 4'hf, 1'b0, "irq w1c");
    expect_read(16'h020, 32'h32, "irq w1c one bit");
    expect_write(16'h024, 32'h0, 4'hf, 1'b0, "irq disable");
    if (irq[0] || host_err_irq[0] != 0) fail("irq with all disabled");
    expect_write(16'h020, 32'h3f, 4'hf, 1'b0, "irq clear");
    tc_status[0].link_up <= 1'b1;

    // control pulses
    retrain_pulses[0] = 0;
    expect_write(16'h014, 32'h1, 4'hf, 1'b0, "retrain");
    expect_write(16'h014, 32'h1, 4'h2, 1'b0, "retrain without strobe");
    for (int h = 0; h < NumHosts; h++) quiesce_pulses[0][h] = 0;
    hs_state[0][2] <= HostUp;
    expect_write(host_base(2) + 16'h04, 32'h1, 4'hf, 1'b0, "quiesce");
    repeat (3) @(posedge clk);
    if (retrain_pulses[0] != 1) fail("retrain request pulses");
    if (quiesce_pulses[0][2] != 1 || quiesce_pulses[0][0] != 0) fail("quiesce request pulses");

    // a quiesce asked for outside UP is refused, a write that asks for none is not
    for (int state = 0; state < 4; state++) begin
      if (state == HostUp) continue;
      hs_state[0][2] <= 2'(state);
      quiesce_pulses[0][2] = 0;
      expect_write(host_base(2) + 16'h04, 32'h1, 4'hf, 1'b1, "quiesce outside UP");
      expect_write(host_base(2) + 16'h04, 32'hffff_fffe, 4'hf, 1'b0, "no quiesce outside UP");
      expect_write(host_base(2) + 16'h04, 32'h1, 4'he, 1'b0, "quiesce bit without strobe");
      repeat (3) @(posedge clk);
      if (quiesce_pulses[0][2] != 0) fail($sformatf("quiesce started from state %0d", state));
    end
    hs_state[0][2] <= HostUp;
    $display("interrupts, logs and control pulses");
  endtask

  // remote window
  task automatic remote(input bit write, input int addr, input logic [31:0] wdata,
                        output logic [31:0] rdata, output logic err);
    apb(0, write, 16'h8000 | addr, wdata, 4'hf, rdata, err);
  endtask

  task automatic test_remote();
    logic [31:0] rdata;
    logic err;
    longint start;
    int quiesce_expected[NumHosts];
    int retrains_expected;

    // plain read and write
    remote(1'b0, 16'h000, '0, rdata, err);
    if (err || rdata !== 32'h4c42_4e44) fail("remote read of the far ID");
    remote(1'b1, 16'h440, 32'd123, rdata, err);
    if (err) fail("remote write");
    remote(1'b0, 16'h440, '0, rdata, err);
    if (err || rdata !== 32'd123) fail("remote read back");
    remote(1'b0, 16'h7000, '0, rdata, err);
    if (!err) fail("remote unmapped address without PSLVERR");
    remote(1'b1, 16'h000, 32'h1, rdata, err);
    if (!err) fail("remote write to a read-only register without PSLVERR");
    hs_state[1][3] <= 2'd0;
    quiesce_pulses[1][3] = 0;
    remote(1'b1, host_base(3) + 16'h04, 32'h1, rdata, err);
    if (!err || quiesce_pulses[1][3] != 0) fail("remote quiesce of a DOWN host not refused");
    hs_state[1][3] <= HostUp;

    // lossy channel, every write applied once
    for (int h = 0; h < NumHosts; h++) begin
      quiesce_pulses[1][h] = 0;
      quiesce_expected[h]  = 0;
    end
    retrain_pulses[1] = 0;
    retrains_expected = 0;
    drop_req_pct[0] = 25;
    drop_rsp_pct[1] = 40;
    far_apb_on = 1'b1;
    for (int i = 0; i < REMOTE_WRITES; i++) begin
      int h = $urandom_range(NumHosts - 1);
      logic [31:0] value = $urandom() & 32'hfff;
      if (i % 3 == 0) begin
        remote(1'b1, 16'h014, 32'h1, rdata, err);
        retrains_expected++;
      end else if (i % 3 == 1) begin
        remote(1'b1, host_base(h) + 16'h04, 32'h1, rdata, err);
        quiesce_expected[h]++;
      end else begin
        remote(1'b1, host_base(h) + 16'h40, value, rdata, err);
        if (!err) begin
          remote(1'b0, host_base(h) + 16'h40, '0, rdata, err);
          if (!err && rdata !== value) fail("lossy remote read back");
        end
      end
      if (err) fail($sformatf("lossy remote access %0d failed", i));
    end
    far_apb_on = 1'b0;
    repeat (50) @(posedge clk);
    if (retrain_pulses[1] != retrains_expected) begin
      fail($sformatf(
           "remote retrain writes applied %0d times, expected %0d",
           retrain_pulses[1],
           retrains_expected
           ));
    end
    for (int h = 0; h < NumHosts; h++) begin
      if (quiesce_pulses[1][h] != quiesce_expected[h])
        fail("remote quiesce writes not applied once");
    end
    if (requests_lost[0] == 0 || responses_lost[1] == 0) fail("lossy channel lost nothing");
    $display("remote: %0d lossy writes (%0d requests, %0d responses lost), far reads %0d",
             REMOTE_WRITES, requests_lost[0], responses_lost[1], far_apb_reads);

    // nothing comes back: PSLVERR after the retries
    drop_req_pct[0] = 100;
    requests_seen[0] = 0;
    start = cycle;
    remote(1'b0, 16'h000, '0, rdata, err);
    if (!err) fail("remote access with no response did not fail");
    if (requests_seen[0] != RETRY_LIMIT + 1) begin
      fail($sformatf("%0d request attempts, expected %0d", requests_seen[0], RETRY_LIMIT + 1));
    end
    if (cycle - start < (RETRY_LIMIT + 1) * RETRY_TIMER) fail("retries faster than the timer");
    drop_req_pct[0] = 0;
    drop_rsp_pct[1] = 0;

    // link down: error at once
    link_up[0] <= 1'b0;
    @(posedge clk);
    start = cycle;
    requests_seen[0] = 0;
    remote(1'b0, 16'h000, '0, rdata, err);
    if (!err || cycle - start > 10 || requests_seen[0] != 0)
      fail("remote access with the link down");
    link_up[0] <= 1'b1;
    @(posedge clk);
    remote(1'b0, 16'h004, '0, rdata, err);
    if (err || rdata !== 32'h0001_0000) fail("remote access after the link returned");
    $display("remote: PSLVERR after %0d attempts and at once with the link down", RETRY_LIMIT + 1);
  endtask

  // a remote access meets a local one on the same register, and a remote write is
  // repeated twice after its responses are lost
  task automatic test_collision();
    logic [31:0] rdata;
    logic err;
    int met[2];
    for (int order = 0; order < 2; order++) begin
      met[order] = 0;
      for (int offset = 0; offset < 8; offset++) begin
        logic [31:0] remote_value = 32'($urandom_range(1, 2047));
        logic [31:0] local_value = remote_value + 32'd2048;
        logic remote_err;
        logic local_err;
        bit remote_done;

        // the side served last goes second when both ask in one cycle
        if (order == 0) begin
          apb(1, 1'b0, 16'h0000, '0, '0, rdata, err);
        end else begin
          remote(1'b0, 16'h000, '0, rdata, err);
        end
        hold_mgmt[1] = 1'b1;
        collided = 1'b0;
        remote_done = 1'b0;
        fork
          begin
            logic [31:0] unused;
            remote(1'b1, 16'h440, remote_value, unused, remote_err);
            remote_done = 1'b1;
          end
        join_none
        while (chan[0].size() == 0 || chan[0][0].due > cycle) @(posedge clk);
        @(posedge clk);
        hold_mgmt[1] = 1'b0;
        repeat (offset) @(posedge clk);
        apb(1, 1'b1, 16'h0440, local_value, 4'hf, rdata, local_err);
        while (!remote_done) @(posedge clk);
        if (remote_err || local_err) fail("collision: access failed");
        apb(1, 1'b0, 16'h0440, '0, '0, rdata, err);
        if (collided) begin
          met[order]++;
          if (rdata !== (order == 0 ? local_value : remote_value)) begin
            fail($sformatf("collision: %s first, register holds %0d (remote %0d, local %0d)",
                           order == 0 ? "remote" : "local", rdata, remote_value, local_value));
          end
        end else if (rdata !== remote_value && rdata !== local_value) begin
          fail("collision: register holds neither write");
        end
      end
      if (met[order] == 0) fail($sformatf("collision: no same-cycle meeting in order %0d", order));
    end

    // two retries of one write: the write is applied once and answered
    for (int h = 0; h < NumHosts; h++) quiesce_pulses[1][h] = 0;
    requests_seen[0] = 0;
    drop_rsp_next[1] = 2;
    remote(1'b1, host_base(2) + 16'h04, 32'h1, rdata, err);
    repeat (50) @(posedge clk);
    if (err) fail("repeated write: PSLVERR");
    if (requests_seen[0] != 3) fail($sformatf("repeated write: %0d attempts", requests_seen[0]));
    if (quiesce_pulses[1][2] != 1) begin
      fail($sformatf("repeated write applied %0d times", quiesce_pulses[1][2]));
    end
    $display("collision: %0d and %0d same-cycle meetings, repeated write applied once", met[0],
             met[1]);
  endtask

  // A retrain keeps the link layer, so a request already on the lanes is replayed after it.
  // The far die holds the first copy until the link is back. The retry that comes due while the
  // link is down must wait, and the write must be applied once with no PSLVERR. With the link
  // kept down the access ends after five timer periods, and a link reset at the return ends
  // it at the reset.
  task automatic test_retrain();
    logic [31:0] rdata;
    logic err;
    longint sent;
    longint ended;
    bit done;
    for (int offset = 0; offset <= 12; offset += 6) begin
      int h = offset % NumHosts;
      for (int k = 0; k < NumHosts; k++) quiesce_pulses[1][k] = 0;
      requests_seen[0] = 0;
      hold_mgmt[1] = 1'b1;
      done = 1'b0;
      fork
        begin
          remote(1'b1, host_base(h) + 16'h04, 32'h1, rdata, err);
          done = 1'b1;
        end
      join_none
      while (requests_seen[0] == 0) @(posedge clk);
      sent = cycle;
      repeat (offset) @(posedge clk);
      link_up[0] <= 1'b0;
      link_up[1] <= 1'b0;
      repeat (RETRY_TIMER + 60) @(posedge clk);
      if (done) fail($sformatf("retrain at %0d: access ended while the link was down", offset));
      link_up[0] <= 1'b1;
      link_up[1] <= 1'b1;
      hold_mgmt[1] = 1'b0;
      while (!done) @(posedge clk);
      if (err) fail($sformatf("retrain at %0d: PSLVERR after %0d cycles", offset, cycle - sent));
      repeat (50) @(posedge clk);
      if (quiesce_pulses[1][h] != 1) begin
        fail($sformatf("retrain at %0d: write applied %0d times", offset, quiesce_pulses[1][h]));
      end
      if (requests_seen[0] != 2) begin
        fail($sformatf("retrain at %0d: %0d copies sent, expected 2", offset, requests_seen[0]));
      end
    end

    // link down for good, no link reset
    hold_mgmt[1] = 1'b1;
    requests_seen[0] = 0;
    done = 1'b0;
    fork
      begin
        remote(1'b0, 16'h004, '0, rdata, err);
        done = 1'b1;
      end
    join_none
    while (requests_seen[0] == 0) @(posedge clk);
    sent = cycle;
    link_up[0] <= 1'b0;
    link_up[1] <= 1'b0;
    while (!done) @(posedge clk);
    if (!err || cycle - sent < (RETRY_LIMIT + 1) * RETRY_TIMER) begin
      fail($sformatf("link kept down: access ended after %0d cycles, error %0d", cycle - sent, err
           ));
    end
    link_up[0] <= 1'b1;
    link_up[1] <= 1'b1;
    hold_mgmt[1] = 1'b0;
    repeat (100) @(posedge clk);
    $display("retrain: link kept down, PSLVERR after %0d cycles", cycle - sent);

    // link reset when the link returns, with a retry waiting
    hold_mgmt[1] = 1'b1;
    requests_seen[0] = 0;
    done = 1'b0;
    fork
      begin
        remote(1'b1, 16'h014, 32'h1, rdata, err);
        done  = 1'b1;
        ended = cycle;
      end
    join_none
    while (requests_seen[0] == 0) @(posedge clk);
    link_up[0] <= 1'b0;
    link_up[1] <= 1'b0;
    repeat (RETRY_TIMER + 60) @(posedge clk);
    if (done) fail("retrain and link reset: access ended while the link was down");
    link_reset[0] <= 1'b1;
    link_reset[1] <= 1'b1;
    sent = cycle;
    @(posedge clk);
    link_reset[0] <= 1'b0;
    link_reset[1] <= 1'b0;
    link_up[0] <= 1'b1;
    link_up[1] <= 1'b1;
    chan[0].delete();
    chan[1].delete();
    for (int d = 0; d < Dies; d++) begin
      credits_used[d] = 0;
      credits_back[d] = 0;
    end
    hold_mgmt[1] = 1'b0;
    while (!done) @(posedge clk);
    if (!err || ended - sent > 4) begin
      fail($sformatf(
           "retrain and link reset: access ended %0d cycles after the reset, error %0d",
           ended - sent,
           err
           ));
    end
    repeat (10) @(posedge clk);
    remote(1'b0, 16'h004, '0, rdata, err);
    if (err || rdata !== 32'h0001_0000) fail("retrain: remote access afterwards");
    $display("retrain: replayed copy answered, write applied once, link reset ends a retry");
  endtask

  // a link reset ends a waiting access with an error and leaves both sides usable
  task automatic test_link_reset();
    logic [31:0] rdata;
    logic err;
    bit done = 1'b0;
    drop_rsp_pct[1] = 100;
    fork
      begin
        remote(1'b1, 16'h014, 32'h1, rdata, err);
        if (!err) fail("link reset: waiting access did not fail");
        done = 1'b1;
      end
      begin
        repeat (RETRY_TIMER + 40) @(posedge clk);
        if (done) fail("link reset: access ended before the reset");
        link_reset[0] <= 1'b1;
        link_reset[1] <= 1'b1;
        @(posedge clk);
        link_reset[0] <= 1'b0;
        link_reset[1] <= 1'b0;
        chan[0].delete();
        chan[1].delete();
        for (int d = 0; d < Dies; d++) begin
          credits_used[d] = 0;
          credits_back[d] = 0;
        end
      end
    join
    drop_rsp_pct[1] = 0;
    repeat (10) @(posedge clk);
    for (int i = 0; i < 4; i++) begin
      remote(1'b0, 16'h004, '0, rdata, err);
      if (err || rdata !== 32'h0001_0000) fail("link reset: remote access afterwards");
    end
    $display("link reset: waiting access failed, channel usable afterwards");
  endtask

  initial begin
    logic [31:0] rdata;
    logic err;
    $display("lbn_regs_tb seed %0d", SEED);
    void'($urandom(SEED));
    cycle = 0;
    far_apb_on = 1'b0;
    far_apb_reads = 0;
    rst_n = 1'b0;
    for (int d = 0; d < Dies; d++) begin
      link_up[d] = 1'b1;
      tc_status[d] = '0;
      tc_status[d].link_up = 1'b1;
      far_count[d] = '0;
      drop_req_pct[d] = 0;
      hold_mgmt[d] = 1'b0;
      drop_rsp_next[d] = 0;
      drop_rsp_pct[d] = 0;
      requests_seen[d] = 0;
      requests_lost[d] = 0;
      responses_lost[d] = 0;
      retrain_pulses[d] = 0;
      for (int h = 0; h < NumHosts; h++) quiesce_pulses[d][h] = 0;
    end
    drive_idle_inputs();
    build_map();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    test_reset_values();
    test_cpl_ring_minimum();
    test_access_types();
    test_unmapped();
    test_first_cycle();
    test_commit();
    test_ring_refused();
    test_test_time();
    test_counters();
    test_irq_and_logs();
    test_remote();
    test_collision();
    test_retrain();
    test_link_reset();

    $display("PASS lbn_regs_tb");
    $finish;
  end

endmodule
