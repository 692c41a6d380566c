`timescale 1ps / 1ps

module lbn_ingress_flush_tb;
  import lbn_pkg::*;

  localparam int ClkPeriod = 1875;
  localparam int FlushCycles = 8;
  localparam int CaseCycles = 200;

  typedef enum int {
    AT_HANDSHAKE,
    AT_DECODE,
    AT_BEAT
  } flush_point_e;

  logic                                           clk;
  logic                                           rst_n;
  logic                                           hdr_valid;
  logic                                           hdr_ready;
  tlp_hdr_t                                       hdr;
  logic                                           data_valid;
  logic                                           data_ready;
  logic       [ PortDataW-1:0]                    data;
  logic                                           data_last;
  logic       [NumClasses-1:0]                    cred_hdr_inc;
  logic       [NumClasses-1:0][ PortCredIncW-1:0] cred_data_inc;
  logic       [NumClasses-1:0][ PortCredHdrW-1:0] cred_hdr_init;
  logic       [NumClasses-1:0][PortCredDataW-1:0] cred_data_init;
  ring_cfg_t                                      cfg_ring;
  host_ctrl_t                                     hs_ctrl;
  logic                                           st_data_valid;
  logic       [    ClassW-1:0]                    st_data_class;
  logic       [           2:0]                    st_data_count;
  logic       [     BeatW-1:0]                    st_data;
  logic                                           st_hdr_valid;
  hdr_entry_t                                     st_hdr;
  logic                                           st_abort;
  logic                                           st_hdr_open;
  logic                                           st_close;
  logic                                           st_nullify;
  logic                                           st_apply;
  logic       [NumClasses-1:0][     RingHdrW-1:0] free_hdr;
  logic       [NumClasses-1:0][      RingSlotW:0] free_data;
  logic                                           alloc_valid;
  trk_alloc_t                                     alloc;
  logic       [           7:0]                    promised;
  logic                                           np_write;
  logic                                           ur_valid;
  tlp_hdr_t                                       ur_hdr;
  logic                                           hs_empty;
  ing_event_t                                     event_pulse;
  tlp_hdr_t                                       log_hdr;

  lbn_ingress #(
      .FIREWALL_EN(1'b0)
  ) u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .host_ing_hdr_valid       (hdr_valid),
      .host_ing_hdr_ready       (hdr_ready),
      .host_ing_hdr             (hdr),
      .host_ing_data_valid      (data_valid),
      .host_ing_data_ready      (data_ready),
      .host_ing_data            (data),
      .host_ing_data_last       (data_last),
      .host_ing_data_discontinue(1'b0),
      .host_ing_cred_hdr_inc    (cred_hdr_inc),
      .host_ing_cred_data_inc   (cred_data_inc),
      .host_ing_cred_hdr_init   (cred_hdr_init),
      .host_ing_cred_data_init  (cred_data_init),
      .host_link_up             (1'b1),
      .cfg_max_payload          (3'd2),
      .cfg_firewall             ('0),
      .cfg_ring                 (cfg_ring),
      .hs_ctrl                  (hs_ctrl),
      .ing_st_data_valid        (st_data_valid),
      .ing_st_data_class        (st_data_class),
      .ing_st_data_count        (st_data_count),
      .ing_st_data              (st_data),
      .ing_st_hdr_valid         (st_hdr_valid),
      .ing_st_hdr               (st_hdr),
      .ing_st_abort             (st_abort),
      .ing_st_hdr_open          (st_hdr_open),
      .ing_st_close             (st_close),
      .ing_st_nullify           (st_nullify),
      .st_ing_discarded         (1'b0),
      .ing_st_apply             (st_apply),
      .st_ing_free_hdr          (free_hdr),
      .st_ing_free_data         (free_data),
      .st_ing_rel_valid         (1'b0),
      .st_ing_rel_hdrs          ('0),
      .st_ing_rel_class         ('0),
      .st_ing_rel_slots         ('0),
      .st_ing_empty             (1'b1),
      .ing_trk_alloc_valid      (alloc_valid),
      .ing_trk_alloc            (alloc),
      .trk_ing_alloc_idx        ('0),
      .trk_ing_free_count       ((TrkIdxW + 1)'(TrkEntries)),
      .ing_cm_np_promised       (promised),
      .ing_cm_np_write          (np_write),
      .cm_ing_cpl_hdr_free      ('1),
      .ing_eg_ur_valid          (ur_valid),
      .eg_ing_ur_ready          (1'b1),
      .ing_eg_ur_hdr            (ur_hdr),
      .ing_hs_empty             (hs_empty),
      .ing_rg_event             (event_pulse),
      .ing_rg_log_hdr           (log_hdr)
  );

  // controller model: headers in order, the beats of a TLP once its header is taken
  typedef struct {
    tlp_hdr_t hdr;
    int       beats;
  } tlp_t;

  tlp_t   hdr_q     [$];
  tlp_t   beat_q    [$];
  int     beat_idx;
  longint cycle;
  int     taken;
  int     beats_taken;
  int     flush_left;
  bit     armed;
  flush_point_e arm_point;
  int     arm_count;
  int     arm_hdrs;
  int     malformed_seen;
  logic   [7:0] stored_tag [$];
  logic   [7:0] beat_tag   [$];

  // a memory write whose tag also marks every data word
  function automatic tlp_t mwr(input int length_dw, input logic [7:0] tag);
    tlp_t     t;
    tlp_dw0_t dw0;
    dw0          = '0;
    dw0.fmt      = FmtData3Dw;
    dw0.tlp_type = TypeMem;
    dw0.length   = LenW'(length_dw);
    t.hdr        = '0;
    t.hdr[31:0]  = dw0;
    t.hdr[63:32] = {16'h0100, tag, 8'hff};
    t.hdr[95:64] = 32'h0002_0000;
    t.beats      = (length_dw + 7) / 8;
    return t;
  endfunction

  task automatic fail(input string reason);
    $display("FAIL lbn_ingress_flush_tb: %s (cycle %0d)", reason, cycle);
    $fatal(1, reason);
  endtask

  initial begin
    clk = 1'b0;
    forever #(ClkPeriod / 2) clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (hdr_valid && hdr_ready) begin
        beat_q.push_back(hdr_q.pop_front());
        taken++;
      end
      if (data_valid && data_ready) begin
        beats_taken++;
        beat_idx++;
        if (beat_idx == beat_q[0].beats) begin
          void'(beat_q.pop_front());
          beat_idx = 0;
        end
      end
      if (st_hdr_valid) stored_tag.push_back(st_hdr.hdr[47:40]);
      if (st_data_valid) beat_tag.push_back(st_data[31:24]);
      if (event_pulse.malformed) malformed_seen++;
    end
  end

  always @(negedge clk) begin
    hdr_valid  <= (hdr_q.size() != 0);
    hdr        <= (hdr_q.size() != 0) ? hdr_q[0].hdr : '0;
    data_valid <= (beat_q.size() != 0);
    data_last  <= (beat_q.size() != 0) && (beat_idx + 1 == beat_q[0].beats);
    data       <= (beat_q.size() != 0) ? {8{beat_q[0].hdr[47:40], 8'(beat_idx), 16'h0}} : '0;

    // the flush starts in the cycle that the state of the port meets the armed point
    if (armed && rst_n) begin
      if ((arm_point == AT_HANDSHAKE && hdr_q.size() == 1 && taken == arm_hdrs - 1 && hdr_ready)
          || (arm_point == AT_DECODE && taken == arm_hdrs && u_dut.decode_valid_q)
          || (arm_point == AT_BEAT && taken == arm_hdrs && !u_dut.decode_valid_q
              && beats_taken == arm_count)) begin
        armed = 1'b0;
        flush_left = FlushCycles;
      end
    end
    if (flush_left > 0) begin
      flush_left--;
      hs_ctrl.ing_flush  <= 1'b1;
      hs_ctrl.ing_accept <= 1'b0;
    end else begin
      hs_ctrl.ing_flush  <= 1'b0;
      hs_ctrl.ing_accept <= 1'b1;
    end
  end

  task automatic start_flush();
    flush_left = FlushCycles;
  endtask

  // Headers cut off by the flush are sent before it, the header of tag 8'hb0 after it. That one
  // must reach the store alone with its own beat.
  task automatic run_case(input string name, input tlp_t cut[$], input flush_point_e point,
                          input int count);
    int guard;
    rst_n <= 1'b0;
    hdr_q.delete();
    beat_q.delete();
    stored_tag.delete();
    beat_tag.delete();
    beat_idx       = 0;
    taken          = 0;
    beats_taken    = 0;
    flush_left     = 0;
    armed          = 1'b0;
    malformed_seen = 0;
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;
    repeat (3) @(negedge clk);
    // flush in the cycle that the last header is taken, while it is in the decode register, or
    // after that many beats of the TLP in the write stage
    arm_point = point;
    arm_count = count;
    arm_hdrs  = cut.size();
    armed     = 1'b1;
    foreach (cut[i]) hdr_q.push_back(cut[i]);
    guard = 0;
    while (armed) begin
      @(negedge clk);
      if (++guard == CaseCycles) fail($sformatf("%s: flush point never reached", name));
    end
    repeat (FlushCycles + 2) @(negedge clk);
    stored_tag.delete();
    beat_tag.delete();
    malformed_seen = 0;

    hdr_q.push_back(mwr(8, 8'hb0));
    repeat (CaseCycles) @(negedge clk);
    if (beat_q.size() != 0 || hdr_q.size() != 0) fail($sformatf("%s: port did not drain", name));
    if (stored_tag.size() != 1 || stored_tag[0] != 8'hb0) begin
      fail($sformatf("%s: %0d headers stored after the flush, first tag %h", name,
                     stored_tag.size(), stored_tag.size() != 0 ? stored_tag[0] : 8'h00));
    end
    if (beat_tag.size() != 1 || beat_tag[0] != 8'hb0) begin
      fail($sformatf("%s: %0d beats stored after the flush, first of tag %h", name,
                     beat_tag.size(), beat_tag.size() != 0 ? beat_tag[0] : 8'h00));
    end
    if (malformed_seen != 0) fail($sformatf("%s: malformed event after the flush", name));
    $display("%s: the next TLP is stored with its own beat", name);
  endtask

  initial begin
    tlp_t one[$];
    tlp_t two[$];
    cycle      = 0;
    armed      = 1'b0;
    flush_left = 0;
    rst_n      = 1'b0;
    hdr_valid  = 1'b0;
    hdr        = '0;
    data_valid = 1'b0;
    data       = '0;
    data_last  = 1'b0;
    hs_ctrl    = '0;
    hs_ctrl.up = 1'b1;
    hs_ctrl.ing_accept = 1'b1;
    for (int c = 0; c < NumClasses; c++) begin
      cfg_ring.hdr_size[c]  = RingHdrW'(16);
      cfg_ring.data_size[c] = (RingSlotW + 1)'(64);
      free_hdr[c]           = RingHdrW'(16);
      free_data[c]          = (RingSlotW + 1)'(64);
    end

    one = '{mwr(16, 8'ha0)};
    two = '{mwr(32, 8'ha0), mwr(16, 8'ha1)};
    run_case("flush as the header is taken", one, AT_HANDSHAKE, 0);
    run_case("flush with the header in decode", one, AT_DECODE, 0);
    run_case("flush before the first beat", one, AT_BEAT, 0);
    run_case("flush after the first beat", one, AT_BEAT, 1);
    run_case("flush with a TLP in the write stage and the next in decode", two, AT_DECODE, 0);
    run_case("flush as the next header is taken behind a TLP in the write stage", two,
             AT_HANDSHAKE, 0);
    $display("PASS lbn_ingress_flush_tb");
    $finish;
  end

endmodule
