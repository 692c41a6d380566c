module trk_exactly_once
  import lbn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic link_reset,
    input logic far_lost,
    input logic local_down,
    input logic alloc_valid,
    input trk_alloc_t alloc_req,
    input logic grant_valid,
    input logic [2:0] grant_idx,
    input logic [RingHdrW-1:0] grant_hdr,
    input logic [RingSlotW:0] grant_slots,
    input logic discard_valid,
    input logic [2:0] discard_idx,
    input logic lookup_valid,
    input tlp_hdr_t lookup_hdr,
    input logic ca_ready,
    input logic unres_take
);

  localparam int Entries = 8;
  localparam int IdxW = 3;
  localparam int IncW = 3;
  localparam int Incs = 1 << IncW;
  localparam int Timeout = 2;
  // half a scan period past the timeout, then a pass of the scan and the abort queue
  localparam int AgeBound = Timeout * Entries + Entries / 2;
  localparam int QuietBound = 24;
  localparam int AgeW = 6;
  // format bit 1, tag 9 and 8, length bits 1:0, status, requester ID bit 0, tag bits 2:0 and
  // lower address bits 1:0 of a completion header
  localparam trk_alloc_t AllocFields = '{
      orig_tag: '0,
      requester_id: 16'h0001,
      tc: '0,
      attr_ido: 1'b0,
      attr_ro: 1'b0,
      attr_ns: 1'b0,
      byte_count: ByteCountW'(15),
      lower_addr: 7'h03,
      with_data: 1'b1
  };
  localparam tlp_hdr_t LookupFields = {32'd0, 32'h0001_0703, 32'h0000_E000, 32'h4088_0003};

  // scan position within each lane and time in half periods, as the tracker drives them
  logic [IdxW-2:0] scan_ptr_q;
  logic [lbn_trk_pkg::ScanTsW-1:0] scan_now_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_ptr_q <= '0;
      scan_now_q <= '0;
    end else if (link_reset) begin
      scan_ptr_q <= '0;
      scan_now_q <= '0;
    end else begin
      scan_ptr_q <= scan_ptr_q + 1'b1;
      if (scan_ptr_q == '1) begin
        scan_now_q <= scan_now_q + 1'b1;
      end
    end
  end

  // one host of the tracker at eight entries
  trk_alloc_t alloc;
  logic [IdxW-1:0] alloc_idx;
  logic [IdxW:0] free_count;
  logic [Entries-1:0] expired;
  logic rsp_valid;
  logic rsp_match;
  tlp_hdr_t rsp_hdr;
  logic ca_valid;
  tlp_hdr_t ca_hdr;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RingHdrW-1:0] unres_hdr;
  logic [RingSlotW:0] unres_slots;
  logic sent_empty;
  logic expired_over;
  trk_event_t events;
  /* verilator lint_on UNUSEDSIGNAL */

  // ghost state: open requests per entry and incarnation, the original tag carries both
  logic [Entries-1:0][Incs-1:0] open_q;
  logic [Entries-1:0][IncW-1:0] inc_q;
  logic [Entries-1:0][ByteCountW-1:0] rem_q;
  logic [Entries-1:0][AgeW-1:0] age_q;
  logic [Entries-1:0] queued_q;
  logic [Entries-1:0] queued_old_q;
  logic [7:0] quiet_q;
  logic far_lost_q;
  logic local_down_q;
  logic down_edge;
  logic lost_edge;
  logic [1:0] clear_recent_q;
  logic [1:0] settle_q;
  logic [3:0] down_gap_q;
  logic [1:0] lookup_pipe_q;
  tlp_hdr_t [1:0] lookup_hdr_q;
  logic init_q = 1'b1;

  always_comb begin
    alloc = alloc_req;
    alloc.orig_tag = TagW'({inc_q[alloc_idx] + 1'b1, alloc_idx});
  end

  lbn_trk_host #(
      .ENTRIES(Entries)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .link_reset       (link_reset),
      .far_lost         (far_lost),
      .local_down       (local_down),
      .cfg_timeout      (TsW'(Timeout)),
      .cfg_expired_limit(10'd0),
      .scan_ptr         (scan_ptr_q),
      .scan_now         (scan_now_q),
      .scan_next        (scan_now_q + 1'b1),
      .alloc_valid      (alloc_valid),
      .alloc            (alloc),
      .alloc_idx        (alloc_idx),
      .free_count       (free_count),
      .grant_valid      (grant_valid),
      .grant_idx        (grant_idx),
      .grant_hdr        (grant_hdr),
      .grant_slots      (grant_slots),
      .discard_valid    (discard_valid),
      .discard_idx      (discard_idx),
      .expired          (expired),
      .lookup_valid     (lookup_valid),
      .lookup_hdr       (lookup_hdr),
      .rsp_valid        (rsp_valid),
      .rsp_match        (rsp_match),
      .rsp_hdr          (rsp_hdr),
      .ca_valid         (ca_valid),
      .ca_ready         (ca_ready),
      .ca_hdr           (ca_hdr),
      .unres_hdr        (unres_hdr),
      .unres_slots      (unres_slots),
      .unres_take       (unres_take),
      .sent_empty       (sent_empty),
      .expired_over     (expired_over),
      .event_pulse      (events)
  );

  // environment: one reset, then the rules of the ingress and the arbiter
  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb begin
    if (init_q) begin
      assume (!rst_n);
      assume (!alloc_valid && !grant_valid && !discard_valid && !lookup_valid);
    end else begin
      assume (rst_n);
    end
    // the free list fills its prefetch registers in the cycles after a reset or a clear
    if (alloc_valid) begin
      assume ((free_count != '0) && (settle_q == '0));
    end
    // fields the tracker does not decide on are held at zero, and requester IDs, byte
    // counts and reservations are kept small, to keep the proof tractable
    assume ((alloc_req & AllocFields) == alloc_req);
    assume ((grant_hdr < RingHdrW'(4)) && (grant_slots < (RingSlotW + 1)'(4)));
    assume ((lookup_hdr & LookupFields) == lookup_hdr);
    // a host goes down again only after the aborts of its last clear have drained, since
    // the abort queue tells its entries apart by a one-bit generation
    if (down_edge) begin
      assume (down_gap_q == '0);
    end
    // the arbiter sees a request at least two cycles after its allocation
    if (grant_valid) begin
      assume (queued_q[grant_idx] && queued_old_q[grant_idx] && !expired[grant_idx]);
    end
    if (discard_valid) begin
      assume (queued_q[discard_idx] && expired[discard_idx]);
    end
  end

  assign lost_edge = far_lost && !far_lost_q;
  assign down_edge = local_down && !local_down_q;

  // completion fields of the lookup answered now
  tlp_hdr_t req;
  /* verilator lint_off UNUSEDSIGNAL */
  tlp_dw0_t req_dw0;
  tlp_cpl_dw1_t req_dw1;
  tlp_cpl_dw2_t req_dw2;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LenW:0] req_len;
  logic [ByteCountW-1:0] req_room;
  logic [IdxW-1:0] rsp_idx;
  logic [IncW-1:0] rsp_inc;
  logic [IdxW-1:0] ca_idx;
  logic [IncW-1:0] ca_inc;
  logic rsp_last;
  logic matched;

  always_comb begin
    req = lookup_hdr_q[1];
    req_dw0 = req[31:0];
    req_dw1 = req[63:32];
    req_dw2 = req[95:64];
    req_len = (req_dw0.length == '0) ? (LenW + 1)'(1024) : {1'b0, req_dw0.length};
    req_room = req_dw0.fmt[1] ? ({req_len, 2'b00} - ByteCountW'(req_dw2.lower_addr[1:0])) : '0;
    rsp_idx = rsp_hdr[74:72];
    rsp_inc = rsp_hdr[77:75];
    ca_idx = ca_hdr[74:72];
    ca_inc = ca_hdr[77:75];
    rsp_last = (req_dw1.status != CplStatusSc) || !req_dw0.fmt[1] || (req_room >= rem_q[rsp_idx]);
    matched = rsp_valid && rsp_match;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= '0;
      inc_q <= '0;
      queued_q <= '0;
      queued_old_q <= '0;
      quiet_q <= '0;
      far_lost_q <= 1'b0;
      local_down_q <= 1'b0;
      lookup_pipe_q <= '0;
      clear_recent_q <= '0;
      settle_q <= 2'd3;
      down_gap_q <= '0;
    end else begin
      down_gap_q <= down_edge ? 4'd8 : ((down_gap_q != '0) ? down_gap_q - 1'b1 : down_gap_q);
      settle_q <= down_edge ? 2'd3 : ((settle_q != '0) ? settle_q - 1'b1 : settle_q);
      far_lost_q <= far_lost;
      local_down_q <= local_down;
      lookup_pipe_q <= {lookup_pipe_q[0], lookup_valid};
      lookup_hdr_q <= {lookup_hdr_q[0], lookup_hdr};
      queued_old_q <= queued_q;
      clear_recent_q <= {clear_recent_q[0], down_edge};

      if (ca_ready && !lookup_valid && !discard_valid && !link_reset && !lost_edge && !local_down)
      begin
        quiet_q <= (quiet_q == '1) ? quiet_q : quiet_q + 1'b1;
      end else begin
        quiet_q <= '0;
      end

      for (int i = 0; i < Entries; i++) begin
        if (age_q[i] != '1) age_q[i] <= age_q[i] + 1'b1;
      end

      // an abort or a last completion ends its request
      if (ca_valid && ca_ready) open_q[ca_idx][ca_inc] <= 1'b0;
      if (matched && rsp_last) open_q[rsp_idx][rsp_inc] <= 1'b0;
      if (matched && !rsp_last) rem_q[rsp_idx] <= rem_q[rsp_idx] - req_room;

      if (grant_valid) queued_q[grant_idx] <= 1'b0;
      if (discard_valid) queued_q[discard_idx] <= 1'b0;
      if (link_reset || lost_edge) queued_q <= '0;

      if (alloc_valid) begin
        open_q[alloc_idx][inc_q[alloc_idx]+1'b1] <= 1'b1;
        inc_q[alloc_idx] <= inc_q[alloc_idx] + 1'b1;
        rem_q[alloc_idx] <= alloc_req.byte_count;
        age_q[alloc_idx] <= '0;
        queued_q[alloc_idx] <= !link_reset && !lost_edge;
      end

      // a host that goes down forgets its requests
      if (down_edge) begin
        open_q   <= '0;
        queued_q <= '0;
      end
    end
  end

  // properties
  always_ff @(posedge clk) begin
    if (rst_n && !init_q && !down_edge) begin
      // the incarnation count is wide enough for every request still open
      if (alloc_valid) assert (!open_q[alloc_idx][inc_q[alloc_idx]+1'b1]);

      // at most one abort per request, never after its last completion
      if (ca_valid && ca_ready) begin
        assert (open_q[ca_idx][ca_inc]);
        assert (ca_hdr[47:45] == CplStatusCa);
      end

      // a completion is delivered only to the open request of its entry, so a late one never
      if (matched && (clear_recent_q == '0)) begin
        assert (open_q[rsp_idx][rsp_inc]);
        assert (rsp_inc == inc_q[rsp_idx]);
        assert (rsp_idx == req[74:72]);
      end

      // every request ends: once aborts are taken and the pipeline has been idle long enough,
      // no request past its timeout bound is still open
      for (int i = 0; i < Entries; i++) begin
        for (int k = 0; k < Incs; k++) begin
          if (open_q[i][k] && (quiet_q >= QuietBound)
              && ((IncW'(k) != inc_q[i]) || (age_q[i] >= AgeW'(AgeBound + QuietBound)))) begin
            assert (1'b0);
          end
        end
      end
      assert (rsp_valid == lookup_pipe_q[1]);
    end
  end

endmodule
