`timescale 1ps / 1ps

module lbn_flit_packer_tb;
  import lbn_pkg::*;

  localparam int ClkPeriod = 1875;
  localparam int unsigned Seed = 32'h1b4d_57a1;
  localparam int RingSlots = 256;
  localparam int NumRings = NumHosts * NumClasses;
  localparam longint WatchdogCycles = 600000;
  localparam int StallCycles = 4000;
  localparam int RandomTlps = 6000;
  localparam int ResetTlps = 1500;
  localparam int EfficiencyTlps = 100;
  localparam int LatencyBound = 3;
  localparam real LossBound = 0.01;

  class tlp_c;
    int           id;
    int           host;
    int           tlp_class;
    bit           hdr_4dw;
    int           length_dw;
    int           slots;
    int           ptr;
    bit           discard;
    logic [127:0] hdr;
    logic [127:0] data      [$];
    // cut-through: slots in the store, where the writer pauses or nullifies
    bit           incomplete;
    int           written;
    int           pause_at;
    int           pause_len;
    int           nullify_at;
    bit           nullified;
    bit           null_sent;
    int           released;
    int           dec_idx;
  endclass

  typedef enum int {
    WR_NONE,
    WR_WRITING,
    WR_CLOSED,
    WR_NULLIFIED
  } write_state_e;

  typedef enum int {
    GEN_IDLE,
    GEN_RANDOM,
    GEN_WRITES_4DW,
    GEN_WRITES_3DW
  } gen_mode_e;

  // dut ports
  logic                                      clk;
  logic                                      rst_n;
  logic                                      link_reset;
  logic                                      arb_pk_valid;
  logic                                      pk_arb_ready;
  logic       [   HostW-1:0]                 arb_pk_host;
  hdr_entry_t                                arb_pk_entry;
  logic                                      arb_pk_discard;
  logic                                      arb_pk_incomplete;
  logic       [NumHosts-1:0]                 arb_open;
  logic       [NumHosts-1:0]                 pk_arb_done;
  logic       [NumHosts-1:0][           2:0] pk_arb_charge;
  logic       [NumHosts-1:0][           1:0] pk_st_release_hdrs;
  logic       [NumHosts-1:0]                 st_pk_open_writing;
  logic       [NumHosts-1:0]                 st_pk_open_nullified;
  logic       [NumHosts-1:0][DataSlotsW-1:0] st_pk_open_written;
  logic       [NumHosts-1:0]                 pk_st_rd_req;
  logic       [NumHosts-1:0][    ClassW-1:0] pk_st_rd_class;
  logic       [NumHosts-1:0][ RingSlotW-1:0] pk_st_rd_ptr;
  logic       [NumHosts-1:0][           2:0] pk_st_rd_count;
  logic       [NumHosts-1:0]                 st_pk_rd_valid;
  logic       [NumHosts-1:0][     BeatW-1:0] st_pk_rd_data;
  logic       [NumHosts-1:0]                 pk_st_release;
  logic       [NumHosts-1:0][    ClassW-1:0] pk_st_release_class;
  logic       [NumHosts-1:0][DataSlotsW-1:0] pk_st_release_slots;
  logic                                      hs_pk_ctrl_valid;
  logic                                      pk_hs_ctrl_ready;
  ctrl_msg_t                                 hs_pk_ctrl;
  logic                                      mg_pk_valid;
  logic                                      pk_mg_ready;
  mgmt_msg_t                                 mg_pk_msg;
  logic                                      pk_ltx_valid;
  logic                                      ltx_pk_ready;
  logic                                      pk_ltx_sof;
  logic       [   BeatW-1:0]                 pk_ltx_beat;

  lbn_flit_packer u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .link_reset         (link_reset),
      .arb_pk_valid       (arb_pk_valid),
      .pk_arb_ready       (pk_arb_ready),
      .arb_pk_host        (arb_pk_host),
      .arb_pk_entry       (arb_pk_entry),
      .arb_pk_discard     (arb_pk_discard),
      .arb_pk_incomplete  (arb_pk_incomplete),
      .arb_open           (arb_open),
      .pk_arb_done        (pk_arb_done),
      .pk_arb_charge      (pk_arb_charge),
      .pk_st_rd_req       (pk_st_rd_req),
      .pk_st_rd_class     (pk_st_rd_class),
      .pk_st_rd_ptr       (pk_st_rd_ptr),
      .pk_st_rd_count     (pk_st_rd_count),
      .st_pk_rd_valid     (st_pk_rd_valid),
      .st_pk_rd_data      (st_pk_rd_data),
      .pk_st_release      (pk_st_release),
      .pk_st_release_class(pk_st_release_class),
      .pk_st_release_slots(pk_st_release_slots),
      .pk_st_release_hdrs (pk_st_release_hdrs),
      .st_pk_open_writing (st_pk_open_writing),
      .st_pk_open_nullified(st_pk_open_nullified),
      .st_pk_open_written (st_pk_open_written),
      .hs_pk_ctrl_valid   (hs_pk_ctrl_valid),
      .pk_hs_ctrl_ready   (pk_hs_ctrl_ready),
      .hs_pk_ctrl         (hs_pk_ctrl),
      .mg_pk_valid        (mg_pk_valid),
      .pk_mg_ready        (pk_mg_ready),
      .mg_pk_msg          (mg_pk_msg),
      .pk_ltx_valid       (pk_ltx_valid),
      .ltx_pk_ready       (ltx_pk_ready),
      .pk_ltx_sof         (pk_ltx_sof),
      .pk_ltx_beat        (pk_ltx_beat)
  );

  // test state
  logic                                pk_arb_ready_sampled;
  logic                                ctrl_ready_sampled;
  logic                                mgmt_ready_sampled;
  longint                              cycle;
  longint                              last_progress;
  int                                  next_id;
  int                                  tlps_done;
  int                                  msgs_done;
  int                                  tlps_made;
  int                                  tlp_budget;
  gen_mode_e                           gen_mode;
  int                                  grant_gap_pct;
  int                                  ready_low_pct;
  int                                  ctrl_pct;
  int                                  mgmt_pct;
  int                                  discard_pct;
  int                                  ctrl_budget;
  int                                  mgmt_budget;
  int                                  write_host;
  int                                  incomplete_pct;
  int                                  nullify_pct;
  int                                  pause_pct;
  int                                  pause_max;
  int                                  write_pct;

  // writer of the store and the arbiter's open TLPs
  tlp_c                                wr_tlp               [NumHosts];
  write_state_e                        wr_state             [NumHosts];
  int                                  wr_paused            [NumHosts];
  bit                                  open_ring            [NumRings];
  tlp_c                                tlp_by_id            [int];
  longint                              quiet_until;
  bit                                  grant_shown;
  bit                                  done_pending         [NumHosts];

  // decoded open TLPs and deficit charges
  tlp_c                                dec_open             [NumHosts];
  int                                  charge_seen          [NumHosts];
  int                                  charge_expect        [NumHosts];
  int                                  nullified_seen;
  int                                  cont_seen;
  int                                  incomplete_granted;
  bit                                  seg_stop;
  bit                                  pad_rest;

  // store model
  logic      [       127:0]            ring_mem             [NumRings] [RingSlots];
  int                                  ring_owner           [NumRings] [RingSlots];
  longint                              ring_read            [NumRings] [RingSlots];
  int                                  ring_head            [NumRings];
  int                                  ring_tail            [NumRings];
  tlp_c                                release_q            [NumRings] [        $];
  logic      [NumHosts-1:0]            read_valid_s1;
  logic      [NumHosts-1:0][BeatW-1:0] read_data_s1;

  // expected streams
  tlp_c                                grant_q              [       $];
  tlp_c                                tlp_expect           [       $];
  ctrl_msg_t                           ctrl_expect          [       $];
  tlp_c                                ctrl_after           [       $];
  ctrl_msg_t                           ctrl_directed        [       $];
  mgmt_msg_t                           mgmt_expect          [       $];
  bit                                  msgs_by_case;
  bit                                  ctrl_taken;
  bit                                  mgmt_taken;
  tlp_c                                seg_tlp;
  int                                  seg_left;
  bit                                  seg_dw3;
  int                                  seg_data_idx;
  int                                  beat_idx;
  int                                  burst_left;

  // measurements
  longint                              grant_cycle;
  longint                              latency_seen;
  int                                  used_slots;
  int                                  flits_seen;
  int                                  gap_cycles;
  bit                                  measure;
  bit                                  measure_started;

  function automatic int ring_of(input int host, input int tlp_class);
    return host * NumClasses + tlp_class;
  endfunction

  task automatic fail(input string reason);
    $display("FAIL lbn_flit_packer_tb: %s (cycle %0d)", reason, cycle);
    $fatal(1, reason);
  endtask

  function automatic logic [127:0] random_slot();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  task automatic clear_models();
    for (int r = 0; r < NumRings; r++) begin
      ring_head[r] = 0;
      ring_tail[r] = 0;
      release_q[r].delete();
      for (int s = 0; s < RingSlots; s++) begin
        ring_owner[r][s] = -1;
        ring_read[r][s]  = -1;
        ring_mem[r][s]   = random_slot();
      end
    end
    grant_q.delete();
    tlp_by_id.delete();
    for (int h = 0; h < NumHosts; h++) begin
      wr_tlp[h]        = null;
      wr_state[h]      = WR_NONE;
      wr_paused[h]     = 0;
      dec_open[h]      = null;
      charge_seen[h]   = 0;
      charge_expect[h] = 0;
      arb_open[h]      = 1'b0;
      done_pending[h]  = 1'b0;
    end
    for (int r = 0; r < NumRings; r++) begin
      open_ring[r] = 1'b0;
    end
    grant_shown = 1'b0;
    seg_stop    = 1'b0;
    pad_rest    = 1'b0;
    tlp_expect.delete();
    ctrl_expect.delete();
    ctrl_after.delete();
    ctrl_directed.delete();
    mgmt_expect.delete();
    seg_tlp      = null;
    seg_left     = 0;
    seg_dw3      = 1'b0;
    seg_data_idx = 0;
    beat_idx     = 0;
    burst_left   = 0;
  endtask

  // a tlp is placed in its class ring when it is made, as the ingress would
  function automatic tlp_c make_tlp(input int host, input int tlp_class, input bit hdr_4dw,
                                    input int length_dw, input bit with_data, input bit discard);
    tlp_c t;
    int   r;
    t           = new();
    t.id        = next_id;
    t.host      = host;
    t.tlp_class = tlp_class;
    t.hdr_4dw   = hdr_4dw;
    t.length_dw = length_dw;
    t.slots     = with_data ? (length_dw + 3) / 4 : 0;
    t.discard   = discard;
    t.hdr       = random_slot();
    t.incomplete = 1'b0;
    t.written    = t.slots;
    t.pause_at   = -1;
    t.pause_len  = 0;
    t.nullify_at = -1;
    t.nullified  = 1'b0;
    t.null_sent  = 1'b0;
    t.released   = 0;
    t.dec_idx    = 0;
    if (tlp_class != CLASS_NP && t.slots >= 3 && $urandom_range(99) < incomplete_pct) begin
      t.incomplete = 1'b1;
      t.written    = $urandom_range(t.slots - 1, 1);
      if ($urandom_range(99) < pause_pct) begin
        t.pause_at  = $urandom_range(t.slots - 1, t.written);
        t.pause_len = $urandom_range(pause_max, 1);
      end
      if ($urandom_range(99) < nullify_pct) begin
        t.nullify_at = $urandom_range(t.slots - 1, t.written);
      end
    end
    if (!hdr_4dw) begin
      t.hdr[127:96] = '0;
    end
    r = ring_of(host, tlp_class);
    if (RingSlots - (ring_tail[r] - ring_head[r]) < t.slots) begin
      return null;
    end
    t.ptr = ring_tail[r] % RingSlots;
    for (int s = 0; s < t.slots; s++) begin
      int slot;
      slot                = (ring_tail[r] + s) % RingSlots;
      ring_mem[r][slot]   = random_slot();
      ring_owner[r][slot] = t.id;
      ring_read[r][slot]  = -1;
      t.data.push_back(ring_mem[r][slot]);
    end
    ring_tail[r] += t.slots;
    tlp_by_id[t.id] = t;
    next_id++;
    return t;
  endfunction

  function automatic hdr_entry_t entry_of(input tlp_c t);
    hdr_entry_t e;
    e            = '0;
    e.hdr        = t.hdr;
    e.tlp_class  = ClassW'(t.tlp_class);
    e.hdr_4dw    = t.hdr_4dw;
    e.length_dw  = LenW'(t.length_dw);
    e.data_slots = DataSlotsW'(t.slots);
    e.data_ptr   = RingSlotW'(t.ptr);
    e.stamp      = StampW'($urandom());
    e.trk_idx    = TrkIdxW'($urandom());
    return e;
  endfunction

  // tlp generator
  task automatic generate_tlp();
    tlp_c t;
    int   host;
    int   tlp_class;
    int   length_dw;
    bit   with_data;
    bit   hdr_4dw;
    bit   discard;
    if (grant_q.size() >= 6 || tlps_made >= tlp_budget) begin
      return;
    end
    discard = 1'b0;
    case (gen_mode)
      GEN_RANDOM: begin
        host      = $urandom_range(NumHosts - 1);
        tlp_class = $urandom_range(NumClasses - 1);
        hdr_4dw   = $urandom_range(1);
        case ($urandom_range(
            9
        ))
          0, 1, 2: length_dw = $urandom_range(4, 1);
          3, 4:    length_dw = $urandom_range(16, 5);
          5, 6:    length_dw = $urandom_range(MaxPayloadDw, 17);
          default: length_dw = 64;
        endcase
        with_data = (tlp_class == CLASS_NP) ? ($urandom_range(9) == 0) : ($urandom_range(4) != 0);
        if (tlp_class == CLASS_NP && !with_data) begin
          length_dw = $urandom_range(1023);
        end
        discard = (tlp_class == CLASS_NP) && ($urandom_range(99) < discard_pct);
      end
      GEN_WRITES_4DW, GEN_WRITES_3DW: begin
        host       = write_host;
        write_host = (write_host + 1) % NumHosts;
        tlp_class  = CLASS_P;
        hdr_4dw    = (gen_mode == GEN_WRITES_4DW);
        length_dw  = 64;
        with_data  = 1'b1;
      end
      default: return;
    endcase
    t = make_tlp(host, tlp_class, hdr_4dw, length_dw, with_data, discard);
    if (t != null) begin
      grant_q.push_back(t);
      tlps_made++;
    end
  endtask

  // clock and cycle count
  initial begin
    clk = 1'b0;
    forever #(ClkPeriod / 2) clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      fail("watchdog expired");
    end
    if ((tlp_expect.size() != 0 || ctrl_expect.size() != 0 || mgmt_expect.size() != 0) &&
        (cycle - last_progress > StallCycles)) begin
      fail("no progress on the link");
    end
  end

  // store read port, two cycles
  always @(posedge clk) begin
    for (int h = 0; h < NumHosts; h++) begin
      logic [BeatW-1:0] data;
      data = {random_slot(), random_slot(), random_slot(), random_slot()};
      if (rst_n && pk_st_rd_req[h]) begin
        int r;
        r = ring_of(h, int'(pk_st_rd_class[h]));
        if (pk_st_rd_count[h] == 0 || pk_st_rd_count[h] > 4) begin
          fail($sformatf("host %0d read count %0d", h, pk_st_rd_count[h]));
        end
        for (int i = 0; i < int'(pk_st_rd_count[h]); i++) begin
          int slot;
          slot = (int'(pk_st_rd_ptr[h]) + i) % RingSlots;
          if (ring_owner[r][slot] < 0) begin
            fail($sformatf("host %0d class %0d read of free slot %0d", h, pk_st_rd_class[h], slot));
          end
          begin
            tlp_c o;
            int   idx;
            o   = tlp_by_id[ring_owner[r][slot]];
            idx = (slot - o.ptr + RingSlots) % RingSlots;
            if (idx >= o.written) begin
              fail($sformatf("tlp %0d slot %0d read before it was written (%0d written)", o.id,
                             idx, o.written));
            end
          end
          ring_read[r][slot]   = cycle;
          data[i*SlotW+:SlotW] = ring_mem[r][slot];
        end
      end
      read_valid_s1[h]  <= rst_n && pk_st_rd_req[h];
      read_data_s1[h]   <= data;
      st_pk_rd_valid[h] <= read_valid_s1[h];
      st_pk_rd_data[h]  <= read_data_s1[h];
    end
  end

  // store release port
  // A release covers the slots of the segments that ended in one beat, and its header count
  // says how many TLPs ended with it.
  always @(posedge clk) begin
    if (rst_n && !link_reset) begin
      for (int h = 0; h < NumHosts; h++) begin
        if (pk_st_release_hdrs[h] != 0 && !pk_st_release[h]) begin
          fail("release header count without a release");
        end
        if (pk_st_release[h]) begin
          int r;
          int left;
          int hdrs;
          r    = ring_of(h, int'(pk_st_release_class[h]));
          left = int'(pk_st_release_slots[h]);
          hdrs = int'(pk_st_release_hdrs[h]);
          if (hdrs == 0 && left == 0) begin
            fail("empty release");
          end
          while (hdrs > 0 || left > 0) begin
            tlp_c t;
            int   take;
            if (release_q[r].size() == 0) begin
              fail($sformatf(
                   "host %0d class %0d release with nothing granted", h, pk_st_release_class[h]));
            end
            t    = release_q[r][0];
            take = t.slots - t.released;
            if (hdrs == 0) begin
              if (left >= take) begin
                fail($sformatf("tlp %0d fully released without its header", t.id));
              end
              take = left;
            end else if (left < take) begin
              fail($sformatf("tlp %0d header released with %0d of %0d slots left", t.id, left,
                             take));
            end
            for (int s = t.released; s < t.released + take; s++) begin
              int slot;
              slot = (t.ptr + s) % RingSlots;
              if (!t.discard && !t.nullified &&
                  (ring_read[r][slot] < 0 || cycle - ring_read[r][slot] < 2)) begin
                fail($sformatf("tlp %0d released before its data was read", t.id));
              end
              ring_owner[r][slot] = -1;
              ring_mem[r][slot]   = random_slot();
            end
            t.released += take;
            left -= take;
            ring_head[r] += take;
            if (hdrs > 0) begin
              void'(release_q[r].pop_front());
              hdrs--;
            end
          end
        end
      end
    end
  end

  // writer: data of the granted incomplete TLPs reaches the store a slot or two at a time
  always @(posedge clk) begin
    for (int h = 0; h < NumHosts; h++) begin
      if (rst_n && !link_reset && wr_state[h] == WR_WRITING) begin
        tlp_c t;
        t = wr_tlp[h];
        if (t.pause_at >= 0 && t.written >= t.pause_at && t.pause_len > 0) begin
          t.pause_len--;
        end else if (t.nullify_at >= 0 && t.written >= t.nullify_at) begin
          wr_state[h] = WR_NULLIFIED;
          t.nullified = 1'b1;
        end else if ($urandom_range(99) < write_pct) begin
          t.written += $urandom_range(2, 1);
          if (t.written >= t.slots) begin
            t.written   = t.slots;
            wr_state[h] = WR_CLOSED;
          end
        end
      end
      st_pk_open_writing[h]   <= (wr_state[h] == WR_WRITING);
      st_pk_open_nullified[h] <= (wr_state[h] == WR_NULLIFIED);
      st_pk_open_written[h]   <= (wr_tlp[h] == null) ? '0 : DataSlotsW'(wr_tlp[h].written);
    end
  end

  // arbiter side: open TLPs close with the packer's done, charges add up
  always @(posedge clk) begin
    for (int h = 0; h < NumHosts; h++) begin
      if (rst_n && !link_reset) begin
        charge_seen[h] += int'(pk_arb_charge[h]);
      end
      if (rst_n && !link_reset && cycle >= quiet_until) begin
        if (pk_arb_done[h]) begin
          if (!arb_open[h] || done_pending[h]) begin
            fail($sformatf("host %0d done without an open TLP", h));
          end
          done_pending[h] = 1'b1;
        end
      end
    end
  end

  // input handshakes
  always @(posedge clk) begin
    if (rst_n && !link_reset) begin
      if (arb_pk_valid && pk_arb_ready) begin
        tlp_c t;
        t = grant_q.pop_front();
        grant_shown = 1'b0;
        release_q[ring_of(t.host, t.tlp_class)].push_back(t);
        if (!t.discard) begin
          tlp_expect.push_back(t);
        end
        if (grant_cycle < 0) begin
          grant_cycle = cycle;
        end
      end
      if (hs_pk_ctrl_valid && pk_hs_ctrl_ready && !msgs_by_case) begin
        int h;
        h = int'(hs_pk_ctrl.host);
        ctrl_expect.push_back(hs_pk_ctrl);
        // a nullify marker already due when the message is taken must go out first
        if ((hs_pk_ctrl.payload.msg_type inside {CTRL_HOST_DOWN, CTRL_DRAINED, CTRL_STOPPED}) &&
            arb_open[h] && st_pk_open_nullified[h] && wr_tlp[h] != null) begin
          ctrl_after.push_back(wr_tlp[h]);
        end else begin
          ctrl_after.push_back(null);
        end
      end
      if (mg_pk_valid && pk_mg_ready && !msgs_by_case) begin
        mgmt_expect.push_back(mg_pk_msg);
      end
    end
  end

  // messages driven by a case count as sent at any handshake, link-reset cycle included
  always @(posedge clk) begin
    if (rst_n && msgs_by_case) begin
      if (hs_pk_ctrl_valid && pk_hs_ctrl_ready) begin
        ctrl_expect.push_back(hs_pk_ctrl);
        ctrl_after.push_back(null);
        ctrl_taken = 1'b1;
      end
      if (mg_pk_valid && pk_mg_ready) begin
        mgmt_expect.push_back(mg_pk_msg);
        mgmt_taken = 1'b1;
      end
    end
  end

  // drivers, away from the sampling edge
  always @(negedge clk) begin
    for (int h = 0; h < NumHosts; h++) begin
      if (done_pending[h]) begin
        done_pending[h] = 1'b0;
        arb_open[h]     = 1'b0;
        open_ring[ring_of(h, wr_tlp[h].tlp_class)] = 1'b0;
      end
    end
    if (msgs_by_case) begin
      if (!rst_n || link_reset || grant_q.size() == 0) begin
        arb_pk_valid <= 1'b0;
      end else if (!arb_pk_valid || pk_arb_ready_sampled) begin
        arb_pk_valid   <= 1'b1;
        arb_pk_host    <= HostW'(grant_q[0].host);
        arb_pk_entry   <= entry_of(grant_q[0]);
        arb_pk_discard <= 1'b0;
        arb_pk_incomplete <= 1'b0;
      end
    end else if (!rst_n || link_reset) begin
      arb_pk_valid     <= 1'b0;
      hs_pk_ctrl_valid <= 1'b0;
      mg_pk_valid      <= 1'b0;
    end else if (gen_mode == GEN_IDLE && grant_q.size() == 0) begin
      arb_pk_valid <= 1'b0;
      mg_pk_valid  <= 1'b0;
      if (ctrl_directed.size() != 0 && (!hs_pk_ctrl_valid || ctrl_ready_sampled)) begin
        hs_pk_ctrl_valid <= 1'b1;
        hs_pk_ctrl       <= ctrl_directed.pop_front();
      end else if (!hs_pk_ctrl_valid || ctrl_ready_sampled) begin
        hs_pk_ctrl_valid <= 1'b0;
      end
    end else begin
      generate_tlp();
      if (!arb_pk_valid || pk_arb_ready_sampled) begin
        if (grant_q.size() != 0 && $urandom_range(99) >= grant_gap_pct &&
            grant_allowed(grant_q[0])) begin
          tlp_c t;
          t = grant_q[0];
          arb_pk_valid      <= 1'b1;
          arb_pk_host       <= HostW'(t.host);
          arb_pk_entry      <= entry_of(t);
          arb_pk_discard    <= t.discard;
          arb_pk_incomplete <= t.incomplete && (t.written < t.slots);
          if (t.incomplete && !grant_shown) begin
            if (t.written < t.slots) begin
              wr_tlp[t.host]   = t;
              wr_state[t.host] = WR_WRITING;
              st_pk_open_writing[t.host]   <= 1'b1;
              st_pk_open_nullified[t.host] <= 1'b0;
              st_pk_open_written[t.host]   <= DataSlotsW'(t.written);
              arb_open[t.host] = 1'b1;
              open_ring[ring_of(t.host, t.tlp_class)] = 1'b1;
              incomplete_granted++;
            end else begin
              t.incomplete = 1'b0;
            end
          end
          grant_shown = 1'b1;
        end else begin
          arb_pk_valid <= 1'b0;
        end
      end
      if (!hs_pk_ctrl_valid || ctrl_ready_sampled) begin
        if (ctrl_directed.size() != 0) begin
          hs_pk_ctrl_valid <= 1'b1;
          hs_pk_ctrl       <= ctrl_directed.pop_front();
        end else if (ctrl_budget > 0 && $urandom_range(999) < ctrl_pct) begin
          ctrl_msg_t m;
          m                  = '0;
          m.host             = HostW'($urandom());
          m.payload.msg_type = ctrl_type_e'($urandom_range(7, 1));
          m.payload.flag     = $urandom_range(1);
          m.payload.rsvd     = 91'($urandom());
          hs_pk_ctrl_valid <= 1'b1;
          hs_pk_ctrl       <= m;
          ctrl_budget--;
        end else begin
          hs_pk_ctrl_valid <= 1'b0;
        end
      end
      if (!mg_pk_valid || mgmt_ready_sampled) begin
        if (mgmt_budget > 0 && $urandom_range(999) < mgmt_pct) begin
          mgmt_msg_t m;
          m         = '0;
          m.is_resp = $urandom_range(1);
          m.payload = mgmt_payload_t'({$urandom(), $urandom(), $urandom()});
          mg_pk_valid <= 1'b1;
          mg_pk_msg   <= m;
          mgmt_budget--;
        end else begin
          mg_pk_valid <= 1'b0;
        end
      end
    end

    // the link tx may refuse only at a flit boundary
    if (burst_left > 0 || ($urandom_range(99) >= ready_low_pct)) begin
      ltx_pk_ready <= 1'b1;
    end else begin
      ltx_pk_ready <= 1'b0;
    end
  end

  // an incomplete TLP waits for its host to have none open, and nothing of a ring passes its
  // open TLP
  function automatic bit grant_allowed(input tlp_c t);
    if (open_ring[ring_of(t.host, t.tlp_class)]) begin
      return 1'b0;
    end
    if (t.incomplete && t.written < t.slots && arb_open[t.host]) begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    pk_arb_ready_sampled = pk_arb_ready;
    ctrl_ready_sampled   = pk_hs_ctrl_ready;
    mgmt_ready_sampled   = pk_mg_ready;
  end

  // flit decoder
  task automatic finish_tlp();
    tlps_done++;
    seg_tlp = null;
  endtask

  task automatic end_segment();
    if (seg_stop) begin
      pad_rest = 1'b1;
    end else if (seg_tlp != null) begin
      finish_tlp();
    end
    seg_tlp  = null;
    seg_stop = 1'b0;
  endtask

  always @(posedge clk) begin
    if (rst_n && !link_reset && measure && measure_started && !pk_ltx_valid && burst_left == 0 &&
        tlp_expect.size() != 0) begin
      gap_cycles++;
    end
    if (rst_n && !link_reset && burst_left > 0 && !pk_ltx_valid) begin
      fail("beat missing inside a flit");
    end
    if (rst_n && !link_reset && pk_ltx_valid && ltx_pk_ready) begin
      bit              has_prefix;
      bit              cont_tlp;
      int              cont_host;
      int              cont_class;
      logic    [127:0] slot;
      prefix_t         prefix;

      last_progress = cycle;
      if (pk_ltx_sof != (beat_idx == 0)) begin
        fail($sformatf("start of flit flag %0d at beat %0d", pk_ltx_sof, beat_idx));
      end
      if (pk_ltx_sof) begin
        if (seg_tlp == null && pk_ltx_beat[BeatW-1:SlotW] == '0) begin
          fail("flit started with nothing to send");
        end
        burst_left = 3;
        flits_seen += measure ? 1 : 0;
        if (measure) begin
          measure_started = 1'b1;
        end
        if (latency_seen < 0 && grant_cycle >= 0) begin
          latency_seen = cycle - grant_cycle;
        end
      end else begin
        burst_left--;
      end
      beat_idx   = (beat_idx + 1) % FlitBeats;
      has_prefix = 1'b0;
      pad_rest   = 1'b0;
      cont_tlp   = (seg_tlp != null);
      cont_host  = cont_tlp ? seg_tlp.host : -1;
      cont_class = cont_tlp ? seg_tlp.tlp_class : -1;

      for (int j = 0; j < BeatSlots; j++) begin
        slot   = pk_ltx_beat[j*SlotW+:SlotW];
        prefix = prefix_t'(slot[31:0]);
        if (j == 0 && pk_ltx_sof) begin
          if (slot != '0) begin
            fail("slot 0 of beat 0 is not left zero");
          end
        end else if (seg_tlp != null && seg_left > 0) begin
          if (seg_dw3) begin
            if (slot != {96'b0, seg_tlp.hdr[127:96]}) begin
              fail($sformatf("tlp %0d header slot 2 wrong", seg_tlp.id));
            end
            seg_dw3 = 1'b0;
          end else begin
            if (slot != seg_tlp.data[seg_data_idx]) begin
              fail($sformatf("tlp %0d data slot %0d wrong", seg_tlp.id, seg_data_idx));
            end
            seg_data_idx++;
          end
          used_slots++;
          seg_left--;
          if (seg_left == 0) begin
            end_segment();
          end
        end else if (has_prefix || pad_rest) begin
          if (slot != '0) begin
            fail($sformatf("second prefix or dirty pad in beat, slot %0d", j));
          end
          if (pad_rest) begin
            charge_expect[cont_host] += 1;
          end
        end else begin
          has_prefix = 1'b1;
          case (prefix.kind)
            PFX_NULL: begin
              if (slot != '0) begin
                fail("null prefix slot not zero");
              end
            end
            PFX_TLP: begin
              tlp_c t;
              if (prefix.rsvd != '0 || (prefix.seg_end && prefix.nullify)) begin
                fail($sformatf("prefix %h reserved bits or flags wrong", prefix));
              end
              if (!prefix.cont) begin
                if (tlp_expect.size() == 0) begin
                  fail("tlp on the link that was never granted");
                end
                t = tlp_expect.pop_front();
                if (int'(prefix.host) != t.host || int'(prefix.tlp_class) != t.tlp_class ||
                    prefix.hdr_4dw != t.hdr_4dw || prefix.nullify ||
                    int'(prefix.length_dw) != (t.slots != 0 ? t.length_dw : 0) ||
                    int'(prefix.seg_slots) > t.slots ||
                    prefix.seg_end != (int'(prefix.seg_slots) == t.slots) ||
                    (!t.incomplete && !prefix.seg_end)) begin
                  fail($sformatf("tlp %0d prefix %h wrong", t.id, prefix));
                end
                if (slot[127:32] != t.hdr[95:0]) begin
                  fail($sformatf("tlp %0d header slot wrong", t.id));
                end
                if (cont_tlp && cont_host == t.host && cont_class != t.tlp_class) begin
                  fail($sformatf("host %0d has two classes in one beat", t.host));
                end
                if (dec_open[t.host] != null && (!prefix.seg_end ||
                    dec_open[t.host].tlp_class == t.tlp_class)) begin
                  fail($sformatf("tlp %0d starts while host %0d has tlp %0d open", t.id, t.host,
                                 dec_open[t.host].id));
                end
                seg_dw3      = t.hdr_4dw;
                seg_data_idx = 0;
                seg_left     = (t.hdr_4dw ? 1 : 0) + int'(prefix.seg_slots);
              end else begin
                t = dec_open[prefix.host];
                if (t == null || int'(prefix.tlp_class) != t.tlp_class || prefix.hdr_4dw ||
                    prefix.length_dw != '0) begin
                  fail($sformatf("continuation or nullify %h with no open tlp", prefix));
                end
                if (slot[127:32] != '0) begin
                  fail($sformatf("tlp %0d continuation prefix slot not zero", t.id));
                end
                charge_expect[t.host] += 1;
                if (prefix.nullify) begin
                  if (!t.nullified || prefix.seg_slots != '0) begin
                    fail($sformatf("tlp %0d nullified by the packer alone", t.id));
                  end
                  t.null_sent = 1'b1;
                  nullified_seen++;
                end else if (prefix.seg_slots == '0 || int'(prefix.seg_slots) > t.slots - t.dec_idx
                             || prefix.seg_end != (int'(prefix.seg_slots) == t.slots - t.dec_idx)) begin
                  fail($sformatf("tlp %0d continuation %h wrong", t.id, prefix));
                end
                cont_seen++;
                seg_dw3      = 1'b0;
                seg_data_idx = t.dec_idx;
                seg_left     = int'(prefix.seg_slots);
              end
              used_slots++;
              seg_tlp  = t;
              seg_stop = !prefix.seg_end && !prefix.nullify;
              t.dec_idx += int'(prefix.seg_slots);
              if (prefix.cont || seg_stop) begin
                dec_open[t.host] = seg_stop ? t : null;
              end
              if (prefix.nullify) begin
                seg_tlp = null;
                finish_tlp();
              end else if (seg_left == 0) begin
                end_segment();
              end
              cont_host = t.host;
            end
            PFX_CTRL: begin
              ctrl_msg_t m;
              tlp_c      after;
              if (ctrl_expect.size() == 0) begin
                fail("ctrl slot never requested");
              end
              m = ctrl_expect.pop_front();
              after = ctrl_after.pop_front();
              if (prefix != prefix_t'({15'b0, 10'b0, 1'b0, 2'b0, m.host, PFX_CTRL}) ||
                  slot[127:32] != m.payload) begin
                fail("ctrl slot wrong");
              end
              if (after != null && !after.null_sent) begin
                fail($sformatf("host %0d message %0d ahead of the nullify marker of tlp %0d",
                               m.host, m.payload.msg_type, after.id));
              end
              msgs_done++;
            end
            default: begin
              mgmt_msg_t m;
              if (mgmt_expect.size() == 0) begin
                fail("mgmt slot never requested");
              end
              m = mgmt_expect.pop_front();
              if (prefix != prefix_t'({15'b0, 10'b0, 1'b0, 1'b0, m.is_resp, 2'b0, PFX_MGMT}) ||
                  slot[127:32] != m.payload) begin
                fail("mgmt slot wrong");
              end
              msgs_done++;
            end
          endcase
        end
      end
    end
  end

  // phases
  task automatic run_until_drained(input string phase);
    longint start;
    start = cycle;
    while (tlps_made < tlp_budget || grant_q.size() != 0 || tlp_expect.size() != 0 ||
           ctrl_budget > 0 || mgmt_budget > 0 || ctrl_expect.size() != 0 ||
           ctrl_directed.size() != 0 ||
           mgmt_expect.size() != 0 || hs_pk_ctrl_valid || mg_pk_valid || arb_pk_valid ||
           arb_open != '0) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    for (int h = 0; h < NumHosts; h++) begin
      if (dec_open[h] != null) begin
        fail($sformatf("%s: host %0d tlp %0d left open", phase, h, dec_open[h].id));
      end
      if (charge_seen[h] != charge_expect[h]) begin
        fail($sformatf("%s: host %0d charged %0d slots, its padding and prefixes take %0d",
                       phase, h, charge_seen[h], charge_expect[h]));
      end
    end
    for (int r = 0; r < NumRings; r++) begin
      if (release_q[r].size() != 0) begin
        fail($sformatf("%s: ring %0d has %0d tlps never released", phase, r, release_q[r].size()));
      end
    end
    $display("%s: %0d tlps and %0d messages in %0d cycles", phase, tlps_done, msgs_done,
             cycle - start);
    $display("%s: %0d granted incomplete, %0d continuations, %0d nullified", phase,
             incomplete_granted, cont_seen, nullified_seen);
  endtask

  task automatic start_phase(input gen_mode_e mode, input int tlps);
    tlp_budget = tlps;
    tlps_made  = 0;
    tlps_done  = 0;
    msgs_done  = 0;
    gen_mode   = mode;
    incomplete_granted = 0;
    cont_seen  = 0;
    nullified_seen = 0;
  endtask

  // grants offered while the packer drains after a link reset are dropped, so the sources
  // stay quiet for a while as the arbiter would
  task automatic apply_reset(input bit whole);
    @(negedge clk);
    gen_mode    = GEN_IDLE;
    ctrl_budget = 0;
    mgmt_budget = 0;
    if (whole) begin
      rst_n = 1'b0;
    end else begin
      link_reset = 1'b1;
    end
    @(negedge clk);
    link_reset = 1'b0;
    clear_models();
    quiet_until = cycle + 14;
    @(negedge clk);
    rst_n = 1'b1;
    repeat (16) @(negedge clk);
  endtask

  task automatic latency_case(input bit with_data);
    tlp_c t;
    repeat (30) @(posedge clk);
    grant_cycle = -1;
    latency_seen = -1;
    t = make_tlp(1, CLASS_P, 1'b0, 1, with_data, 1'b0);
    grant_q.push_back(t);
    while (latency_seen < 0) begin
      @(posedge clk);
    end
    $display("latency grant to beat 0 (%s): %0d cycles",
             with_data ? "one data slot" : "header only", latency_seen);
    if (latency_seen > LatencyBound) begin
      fail($sformatf("grant to beat 0 took %0d cycles", latency_seen));
    end
    repeat (10) @(posedge clk);
    if (tlp_expect.size() != 0) begin
      fail("idle flit was not closed at once");
    end
  endtask

  // a discarded request between two of the same host leaves a hole in the ring that the
  // second one must not be read across
  task automatic discard_gap_case();
    int length_dw;
    start_phase(GEN_IDLE, 0);
    for (int k = 0; k < 40; k++) begin
      length_dw = 4 * $urandom_range(6, 1) + $urandom_range(3);
      grant_q.push_back(make_tlp(2, CLASS_NP, k % 2, length_dw, 1'b1, 1'b0));
      grant_q.push_back(make_tlp(2, CLASS_NP, 1'b0, $urandom_range(8, 1), 1'b1, 1'b1));
      grant_q.push_back(make_tlp(2, CLASS_NP, 1'b1, $urandom_range(16, 1), 1'b1, 1'b0));
      while (grant_q.size() != 0) begin
        @(posedge clk);
      end
    end
    run_until_drained("discard gaps");
  endtask

  // one host pauses for a long time inside a 512-byte write while three others send at full
  // rate; the others must not wait for it
  task automatic paused_host_case();
    tlp_c t;
    int   done_before;
    int   during;
    start_phase(GEN_IDLE, 0);
    incomplete_pct = 100;
    pause_pct      = 100;
    nullify_pct    = 0;
    pause_max      = 1;
    write_pct      = 60;
    t = make_tlp(0, CLASS_P, 1'b1, MaxPayloadDw, 1'b1, 1'b0);
    t.written   = 2;
    t.pause_at  = 4;
    t.pause_len = 3500;
    grant_q.push_back(t);
    incomplete_pct = 0;
    repeat (100) @(posedge clk);
    if (dec_open[0] != t) begin
      fail("paused write did not start on the link");
    end
    done_before = tlps_done;
    for (int k = 0; k < 400; k++) begin
      int h;
      tlp_c w;
      h = 1 + (k % 3);
      w = make_tlp(h, CLASS_P, 1'b0, 64, 1'b1, 1'b0);
      while (w == null) begin
        @(posedge clk);
        w = make_tlp(h, CLASS_P, 1'b0, 64, 1'b1, 1'b0);
      end
      grant_q.push_back(w);
      while (grant_q.size() > 4) @(posedge clk);
    end
    during = tlps_done - done_before;
    if (dec_open[0] != t) begin
      fail("paused write ended during its pause");
    end
    if (during < 350) begin
      fail($sformatf("only %0d tlps of other hosts passed a paused host", during));
    end
    run_until_drained("paused host");
    if (t.dec_idx != t.slots) begin
      fail("paused write not completed after its pause");
    end
    pause_pct = 0;
  endtask

  // one host pauses inside a write while messages of every host pass, its own down, drained
  // and stopped messages included
  task automatic paused_messages_case();
    tlp_c t;
    int   msgs_before;
    start_phase(GEN_IDLE, 0);
    incomplete_pct = 100;
    pause_pct      = 100;
    nullify_pct    = 0;
    pause_max      = 1;
    write_pct      = 60;
    t = make_tlp(0, CLASS_P, 1'b1, MaxPayloadDw, 1'b1, 1'b0);
    t.written   = 2;
    t.pause_at  = 4;
    t.pause_len = 2000;
    grant_q.push_back(t);
    incomplete_pct = 0;
    repeat (100) @(posedge clk);
    if (dec_open[0] != t) begin
      fail("paused write did not start on the link");
    end
    msgs_before = msgs_done;
    for (int k = 0; k < 24; k++) begin
      ctrl_msg_t m;
      m      = '0;
      m.host = HostW'(k % NumHosts);
      case (k % 3)
        0: m.payload.msg_type = CTRL_HOST_DOWN;
        1: m.payload.msg_type = CTRL_DRAINED;
        default: m.payload.msg_type = CTRL_STOPPED;
      endcase
      ctrl_directed.push_back(m);
    end
    repeat (400) @(posedge clk);
    if (msgs_done - msgs_before != 24) begin
      fail($sformatf("%0d of 24 messages passed a paused host", msgs_done - msgs_before));
    end
    if (dec_open[0] != t) begin
      fail("paused write ended during its pause");
    end
    run_until_drained("messages past a paused host");
    pause_pct = 0;
  endtask

  // A nullify marker that is due goes out ahead of its host's down, drained or stopped
  // message. The link refuses new flits until both wait in the packer.
  task automatic nullify_message_case();
    for (int k = 0; k < 6; k++) begin
      tlp_c t;
      int   h;
      h = k % NumHosts;
      start_phase(GEN_IDLE, 0);
      incomplete_pct = 100;
      pause_pct      = 100;
      nullify_pct    = 0;
      pause_max      = 1;
      write_pct      = 60;
      t = make_tlp(h, CLASS_P, 1'b0, MaxPayloadDw, 1'b1, 1'b0);
      t.written   = 2;
      t.pause_at  = 4;
      t.pause_len = 100000;
      grant_q.push_back(t);
      incomplete_pct = 0;
      repeat (100) @(posedge clk);
      if (dec_open[h] != t) begin
        fail("paused write did not start on the link");
      end
      ready_low_pct = 100;
      repeat (3) begin
        tlp_c w;
        w = make_tlp((h + 1) % NumHosts, CLASS_P, 1'b0, 64, 1'b1, 1'b0);
        if (w != null) grant_q.push_back(w);
      end
      repeat (60) @(posedge clk);
      t.pause_len  = 0;
      t.nullify_at = t.written;
      repeat (5) @(posedge clk);
      begin
        ctrl_msg_t m;
        m      = '0;
        m.host = HostW'(h);
        case (k % 3)
          0: m.payload.msg_type = CTRL_HOST_DOWN;
          1: m.payload.msg_type = CTRL_DRAINED;
          default: m.payload.msg_type = CTRL_STOPPED;
        endcase
        ctrl_directed.push_back(m);
      end
      repeat (20) @(posedge clk);
      if (ctrl_after.size() == 0 || ctrl_after[$] != t) begin
        fail("message not taken while the nullify marker was due");
      end
      ready_low_pct = 0;
      run_until_drained("nullify ahead of a message");
    end
    pause_pct = 0;
  endtask

  // a TLP nullified before its first segment still sends its header, then the marker
  task automatic nullify_first_case();
    start_phase(GEN_IDLE, 0);
    incomplete_pct = 100;
    nullify_pct    = 100;
    pause_pct      = 0;
    for (int k = 0; k < 40; k++) begin
      tlp_c t;
      t = make_tlp(k % NumHosts, (k % 2 == 0) ? CLASS_P : CLASS_CPL, k % 3 == 0,
                   $urandom_range(MaxPayloadDw, 9), 1'b1, 1'b0);
      while (t == null) begin
        @(posedge clk);
        t = make_tlp(k % NumHosts, (k % 2 == 0) ? CLASS_P : CLASS_CPL, k % 3 == 0,
                     $urandom_range(MaxPayloadDw, 9), 1'b1, 1'b0);
      end
      t.nullify_at = t.written;
      grant_q.push_back(t);
      while (grant_q.size() > 2) @(posedge clk);
    end
    run_until_drained("nullify at first segment");
    if (nullified_seen != 40) begin
      fail($sformatf("%0d of 40 nullify markers", nullified_seen));
    end
    incomplete_pct = 0;
    nullify_pct    = 0;
  endtask

  // A CTRL and a MGMT message are offered in the link-reset cycle or in one of the cycles after
  // it, while the packer throws away two flits held back by the link tx. Each sender holds its
  // message until the packer takes it, and both must then leave exactly once.
  task automatic reset_message_case();
    int drain_cycles;
    start_phase(GEN_IDLE, 0);
    drain_cycles = 0;
    for (int offset = 0; offset <= 14; offset++) begin
      ctrl_msg_t c;
      mgmt_msg_t m;
      int        waited;
      c                  = '0;
      c.host             = HostW'(offset % NumHosts);
      c.payload.msg_type = CTRL_HOST_UP;
      c.payload.rsvd     = 91'(offset);
      m                  = '0;
      m.is_resp          = offset % 2;
      m.payload          = mgmt_payload_t'({$urandom(), $urandom(), $urandom()});

      // two flits of writes stuck behind the link tx
      msgs_by_case       = 1'b1;
      ready_low_pct      = 100;
      for (int k = 0; k < 12; k++) begin
        grant_q.push_back(make_tlp(k % NumHosts, CLASS_P, 1'b0, 16, 1'b1, 1'b0));
      end
      repeat (60) @(negedge clk);
      if (int'(u_dut.out_count) != 2 * FlitBeats) begin
        fail("link tx stall did not fill the output queue");
      end

      // link reset, message offered at the chosen cycle
      clear_models();
      link_reset  = 1'b1;
      quiet_until = cycle + 14;
      for (int k = 0; k <= offset; k++) begin
        if (k == offset) begin
          hs_pk_ctrl_valid = 1'b1;
          hs_pk_ctrl       = c;
          mg_pk_valid      = 1'b1;
          mg_pk_msg        = m;
          ctrl_taken       = 1'b0;
          mgmt_taken       = 1'b0;
        end
        @(negedge clk);
        link_reset = 1'b0;
        if (offset == 14 && u_dut.draining_q) begin
          drain_cycles++;
        end
      end
      ready_low_pct = 0;
      waited = 0;
      while (hs_pk_ctrl_valid || mg_pk_valid) begin
        if (ctrl_taken) begin
          hs_pk_ctrl_valid = 1'b0;
        end
        if (mgmt_taken) begin
          mg_pk_valid = 1'b0;
        end
        if (waited++ > 100) begin
          fail($sformatf("messages offered %0d cycles after a link reset never taken", offset));
        end
        @(negedge clk);
      end
      repeat (40) @(negedge clk);
      if (ctrl_expect.size() != 0 || mgmt_expect.size() != 0) begin
        fail($sformatf(
             "%0d ctrl and %0d mgmt messages taken %0d cycles after a link reset lost",
             ctrl_expect.size(),
             mgmt_expect.size(),
             offset
             ));
      end
      msgs_by_case = 1'b0;
      clear_models();
    end
    if (drain_cycles < 2 * FlitBeats) begin
      fail($sformatf("output queue drained in %0d cycles", drain_cycles));
    end
    $display("messages at a link reset: offsets 0 to 14, drain of %0d cycles", drain_cycles);
  endtask

  task automatic efficiency_case(input gen_mode_e mode);
    real loss;
    used_slots      = 0;
    flits_seen      = 0;
    gap_cycles      = 0;
    measure         = 1'b1;
    measure_started = 1'b0;
    write_host      = 0;
    grant_gap_pct   = 0;
    ready_low_pct   = 0;
    start_phase(mode, NumHosts * EfficiencyTlps);
    run_until_drained(mode == GEN_WRITES_4DW ? "writes 4dw" : "writes 3dw");
    measure = 1'b0;
    loss = 1.0 - real'(used_slots) / real'(flits_seen * (FlitSlots - 1));
    $display(
        "packing %s: %0d slots in %0d flits, efficiency %0.3f%%, loss %0.3f%%, bubbles %0d",
        mode == GEN_WRITES_4DW ? "256-byte writes, 4 dw header" : "256-byte writes, 3 dw header",
        used_slots, flits_seen, 100.0 * (1.0 - loss), 100.0 * loss, gap_cycles);
    if (loss > LossBound) begin
      fail($sformatf("packing loss %0.3f%% above %0.1f%%", 100.0 * loss, 100.0 * LossBound));
    end
  endtask

  initial begin
    void'($urandom(Seed));
    $display("lbn_flit_packer_tb seed 0x%08h", Seed);
    cycle            = 0;
    last_progress    = 0;
    next_id          = 0;
    tlps_done        = 0;
    msgs_done        = 0;
    tlps_made        = 0;
    tlp_budget       = 0;
    gen_mode         = GEN_IDLE;
    grant_gap_pct    = 0;
    ready_low_pct    = 0;
    ctrl_pct         = 0;
    mgmt_pct         = 0;
    discard_pct      = 0;
    ctrl_budget      = 0;
    mgmt_budget      = 0;
    write_host       = 0;
    grant_cycle      = -1;
    latency_seen     = 0;
    used_slots       = 0;
    flits_seen       = 0;
    gap_cycles       = 0;
    measure          = 1'b0;
    measure_started  = 1'b0;
    rst_n            = 1'b0;
    link_reset       = 1'b0;
    arb_pk_valid     = 1'b0;
    arb_pk_host      = '0;
    arb_pk_entry     = '0;
    arb_pk_discard   = 1'b0;
    arb_pk_incomplete = 1'b0;
    incomplete_pct   = 0;
    nullify_pct      = 0;
    pause_pct        = 0;
    pause_max        = 1;
    write_pct        = 50;
    quiet_until      = 0;
    hs_pk_ctrl_valid = 1'b0;
    hs_pk_ctrl       = '0;
    mg_pk_valid      = 1'b0;
    mg_pk_msg        = '0;
    msgs_by_case     = 1'b0;
    ctrl_taken       = 1'b0;
    mgmt_taken       = 1'b0;
    ltx_pk_ready     = 1'b1;
    st_pk_rd_valid   = '0;
    st_pk_open_writing   = '0;
    st_pk_open_nullified = '0;
    st_pk_open_written   = '0;
    st_pk_rd_data    = '0;
    read_valid_s1    = '0;
    read_data_s1     = '0;
    clear_models();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // idle latency
    start_phase(GEN_IDLE, 0);
    latency_case(1'b0);
    latency_case(1'b1);

    // random mix with backpressure and messages
    grant_gap_pct = 30;
    ready_low_pct = 40;
    ctrl_pct      = 20;
    mgmt_pct      = 20;
    discard_pct   = 5;
    ctrl_budget   = 300;
    mgmt_budget   = 300;
    start_phase(GEN_RANDOM, RandomTlps);
    run_until_drained("random mix");

    // dense random mix, no gaps
    grant_gap_pct = 0;
    ready_low_pct = 10;
    ctrl_budget   = 200;
    mgmt_budget   = 200;
    start_phase(GEN_RANDOM, RandomTlps);
    run_until_drained("dense mix");

    grant_gap_pct = 0;
    ready_low_pct = 0;
    discard_gap_case();
    reset_message_case();

    // link reset and core reset in mid-traffic
    for (int k = 0; k < 4; k++) begin
      ctrl_budget = 50;
      mgmt_budget = 50;
      start_phase(GEN_RANDOM, ResetTlps);
      repeat ($urandom_range(900, 200)) @(posedge clk);
      apply_reset(k % 2 == 1);
      ctrl_budget = 0;
      mgmt_budget = 0;
      start_phase(GEN_RANDOM, 400);
      run_until_drained(k % 2 == 1 ? "after core reset" : "after link reset");
    end

    // cut-through: incomplete grants, pauses, nullifies, continuations with messages
    grant_gap_pct  = 20;
    ready_low_pct  = 20;
    ctrl_budget    = 300;
    mgmt_budget    = 200;
    discard_pct    = 5;
    incomplete_pct = 50;
    nullify_pct    = 15;
    pause_pct      = 20;
    pause_max      = 300;
    write_pct      = 40;
    start_phase(GEN_RANDOM, RandomTlps / 2);
    run_until_drained("cut-through mix");
    if (incomplete_granted < 500 || cont_seen < 500 || nullified_seen < 50) begin
      fail("cut-through mix too thin");
    end

    // slow writers on every host, so continuations follow each other under the one prefix
    // per beat rule
    grant_gap_pct  = 0;
    ready_low_pct  = 0;
    incomplete_pct = 100;
    nullify_pct    = 0;
    pause_pct      = 0;
    write_pct      = 15;
    write_host     = 0;
    start_phase(GEN_WRITES_4DW, 200);
    run_until_drained("slow writers");

    paused_host_case();
    paused_messages_case();
    nullify_message_case();
    nullify_first_case();

    // link resets with TLPs open
    incomplete_pct = 60;
    nullify_pct    = 10;
    pause_pct      = 30;
    pause_max      = 400;
    write_pct      = 30;
    for (int k = 0; k < 4; k++) begin
      ctrl_budget = 20;
      mgmt_budget = 20;
      start_phase(GEN_RANDOM, ResetTlps);
      repeat ($urandom_range(900, 200)) @(posedge clk);
      apply_reset(k % 2 == 1);
      ctrl_budget = 0;
      mgmt_budget = 0;
      start_phase(GEN_RANDOM, 300);
      run_until_drained(k % 2 == 1 ? "open tlps, core reset" : "open tlps, link reset");
    end
    incomplete_pct = 0;
    nullify_pct    = 0;
    pause_pct      = 0;
    write_pct      = 50;

    // back-to-back 256-byte writes from four hosts
    ctrl_budget = 0;
    mgmt_budget = 0;
    discard_pct = 0;
    efficiency_case(GEN_WRITES_4DW);
    efficiency_case(GEN_WRITES_3DW);

    $display("PASS lbn_flit_packer_tb");
    $finish;
  end

endmodule
