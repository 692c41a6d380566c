module lbn_cpl_tracker
  import lbn_pkg::*;
#(
    parameter  int ENTRIES = TrkEntries,
    localparam int IdxW    = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,
    input logic link_reset,

    input logic       [NumHosts-1:0][TsW-1:0] cfg_timeout,
    input logic       [         9:0]          cfg_expired_limit,
    input logic                               cfg_test_time,
    input host_ctrl_t [NumHosts-1:0]          hs_ctrl,

    // allocation at ingress
    input  logic       [NumHosts-1:0]           ing_trk_alloc_valid,
    input  trk_alloc_t [NumHosts-1:0]           ing_trk_alloc,
    output logic       [NumHosts-1:0][IdxW-1:0] trk_ing_alloc_idx,
    output logic       [NumHosts-1:0][  IdxW:0] trk_ing_free_count,

    // grant and discard at the arbiter
    input  logic                             arb_trk_grant_valid,
    input  logic [   HostW-1:0]              arb_trk_grant_host,
    input  logic [    IdxW-1:0]              arb_trk_grant_idx,
    input  logic [RingHdrW-1:0]              arb_trk_grant_hdr,
    input  logic [ RingSlotW:0]              arb_trk_grant_slots,
    input  logic                             arb_trk_discard_valid,
    input  logic [   HostW-1:0]              arb_trk_discard_host,
    input  logic [    IdxW-1:0]              arb_trk_discard_idx,
    output logic [NumHosts-1:0][ENTRIES-1:0] trk_arb_expired,

    // completion lookup
    input  logic                 dfr_trk_req_valid,
    input  logic     [HostW-1:0] dfr_trk_req_host,
    input  tlp_hdr_t             dfr_trk_req_hdr,
    input  logic                 dfr_trk_req_open,
    input  logic                 dfr_trk_req_split,
    output logic                 trk_dfr_rsp_valid,
    output logic                 trk_dfr_rsp_match,
    output logic                 trk_dfr_rsp_live,
    output tlp_hdr_t             trk_dfr_rsp_hdr,

    // completions open on the link
    input  logic [NumHosts-1:0] dfr_trk_end,
    input  logic                dfr_trk_null_valid,
    input  logic [   HostW-1:0] dfr_trk_null_host,
    output logic [NumHosts-1:0] trk_dfr_cut,

    // completer abort to the egress
    output logic     [NumHosts-1:0]           trk_eg_ca_valid,
    input  logic     [NumHosts-1:0]           eg_trk_ca_ready,
    output tlp_hdr_t [NumHosts-1:0]           trk_eg_ca_hdr,
    output logic     [NumHosts-1:0][IdxW-1:0] trk_eg_ca_idx,
    output logic     [NumHosts-1:0]           trk_eg_ca_follows,

    // reservation release
    output logic                trk_cm_unreserve_valid,
    output logic [   HostW-1:0] trk_cm_unreserve_host,
    output logic [RingHdrW-1:0] trk_cm_unreserve_hdr,
    output logic [ RingSlotW:0] trk_cm_unreserve_slots,

    // status and events
    output logic       [NumHosts-1:0] trk_hs_sent_empty,
    output logic       [NumHosts-1:0] trk_hs_expired_over,
    output logic       [NumHosts-1:0] trk_hs_quarantined,
    output trk_event_t [NumHosts-1:0] trk_rg_event,
    output tlp_hdr_t                  trk_rg_log_hdr
);

  localparam int OffsetW = IdxW - lbn_trk_pkg::ScanLaneW;
  localparam int ScanTsW = lbn_trk_pkg::ScanTsW;

  // shared scan position within each lane, and time in passes of a quarter period
  logic [OffsetW-1:0] scan_ptr_q;
  logic [ScanTsW-1:0] scan_now_q;
  logic [ScanTsW-1:0] scan_next;

  assign scan_next = scan_now_q + (cfg_test_time ? ScanTsW'(TestTimeStep) : ScanTsW'(1));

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
        scan_now_q <= scan_next;
      end
    end
  end

  // Grants are registered per host, because their index and sizes arrive late from the arbiter
  // and fan out to every entry. A host applies a grant one cycle after the arbiter sends it.
  logic [NumHosts-1:0]               arb_grant_valid_q;
  logic [NumHosts-1:0]               arb_grant_valid_qq;
  logic [NumHosts-1:0][    IdxW-1:0] arb_grant_idx_q;
  logic [NumHosts-1:0][RingHdrW-1:0] arb_grant_hdr_q;
  logic [NumHosts-1:0][ RingSlotW:0] arb_grant_slots_q;
  logic [NumHosts-1:0]               arb_grant_load;
  logic [NumHosts-1:0]               host_sent_empty;

  for (genvar h = 0; h < NumHosts; h++) begin : g_grant
    assign arb_grant_load[h] = arb_trk_grant_valid && (arb_trk_grant_host == HostW'(h));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        arb_grant_valid_q[h]  <= 1'b0;
        arb_grant_valid_qq[h] <= 1'b0;
      end else begin
        // the credit manager drops a grant of the reset cycle, and the sweep aborts its entry
        arb_grant_valid_q[h]  <= arb_grant_load[h] && !link_reset;
        arb_grant_valid_qq[h] <= arb_grant_valid_q[h];
      end
    end

    always_ff @(posedge clk) begin
      if (arb_grant_load[h]) begin
        arb_grant_idx_q[h]   <= arb_trk_grant_idx;
        arb_grant_hdr_q[h]   <= arb_trk_grant_hdr;
        arb_grant_slots_q[h] <= arb_trk_grant_slots;
      end
    end

    // a host counts its grant two cycles after the register takes it
    assign trk_hs_sent_empty[h] = host_sent_empty[h] && !arb_grant_valid_q[h]
        && !arb_grant_valid_qq[h];
  end

  logic     [NumHosts-1:0]               rsp_valid;
  logic     [NumHosts-1:0]               rsp_match;
  logic     [NumHosts-1:0]               rsp_live;
  tlp_hdr_t [NumHosts-1:0]               rsp_hdr;
  logic     [NumHosts-1:0][RingHdrW-1:0] unres_hdr;
  logic     [NumHosts-1:0][ RingSlotW:0] unres_slots;
  logic     [NumHosts-1:0]               unres_take;
  logic     [   HostW-1:0]               unres_turn_q;

  for (genvar h = 0; h < NumHosts; h++) begin : g_host
    lbn_trk_host #(
        .ENTRIES(ENTRIES)
    ) u_host (
        .clk              (clk),
        .rst_n            (rst_n),
        .link_reset       (link_reset),
        .far_lost         (hs_ctrl[h].far_lost),
        .local_down       (hs_ctrl[h].local_down),
        .cfg_timeout      (cfg_timeout[h]),
        .cfg_test_time    (cfg_test_time),
        .cfg_expired_limit(cfg_expired_limit),
        .scan_ptr         (scan_ptr_q),
        .scan_now         (scan_now_q),
        .scan_next        (scan_next),
        .alloc_valid      (ing_trk_alloc_valid[h]),
        .alloc            (ing_trk_alloc[h]),
        .alloc_idx        (trk_ing_alloc_idx[h]),
        .free_count       (trk_ing_free_count[h]),
        .grant_valid      (arb_grant_valid_q[h]),
        .grant_idx        (arb_grant_idx_q[h]),
        .grant_hdr        (arb_grant_hdr_q[h]),
        .grant_slots      (arb_grant_slots_q[h]),
        .discard_valid    (arb_trk_discard_valid && (arb_trk_discard_host == HostW'(h))),
        .discard_idx      (arb_trk_discard_idx),
        .expired          (trk_arb_expired[h]),
        .lookup_valid     (dfr_trk_req_valid && (dfr_trk_req_host == HostW'(h))),
        .lookup_hdr       (dfr_trk_req_hdr),
        .lookup_open      (dfr_trk_req_open),
        .lookup_split     (dfr_trk_req_split),
        .rsp_valid        (rsp_valid[h]),
        .rsp_match        (rsp_match[h]),
        .rsp_live         (rsp_live[h]),
        .rsp_hdr          (rsp_hdr[h]),
        .end_valid        (dfr_trk_end[h]),
        .null_valid       (dfr_trk_null_valid && (dfr_trk_null_host == HostW'(h))),
        .cut              (trk_dfr_cut[h]),
        .ca_valid         (trk_eg_ca_valid[h]),
        .ca_ready         (eg_trk_ca_ready[h]),
        .ca_hdr           (trk_eg_ca_hdr[h]),
        .ca_idx           (trk_eg_ca_idx[h]),
        .ca_follows       (trk_eg_ca_follows[h]),
        .unres_hdr        (unres_hdr[h]),
        .unres_slots      (unres_slots[h]),
        .unres_take       (unres_take[h]),
        .sent_empty       (host_sent_empty[h]),
        .expired_over     (trk_hs_expired_over[h]),
        .quarantined      (trk_hs_quarantined[h]),
        .event_pulse      (trk_rg_event[h])
    );

    assign unres_take[h] = (unres_turn_q == HostW'(h))
        && ((unres_hdr[h] != '0) || (unres_slots[h] != '0));
  end

  // one lookup per cycle, so at most one host answers
  always_comb begin
    trk_dfr_rsp_valid = |rsp_valid;
    trk_dfr_rsp_match = 1'b0;
    trk_dfr_rsp_live  = 1'b0;
    trk_dfr_rsp_hdr   = '0;
    for (int h = 0; h < NumHosts; h++) begin
      if (rsp_valid[h]) begin
        trk_dfr_rsp_match = rsp_match[h];
        trk_dfr_rsp_live  = rsp_live[h];
        trk_dfr_rsp_hdr   = rsp_hdr[h];
      end
    end
  end

  // The late and stray pulses leave the hosts with their lookup responses, so the register file
  // takes the header from the response of the same cycle and keeps it.
  assign trk_rg_log_hdr = trk_dfr_rsp_hdr;

  // reservation release, hosts take turns and each accumulates meanwhile
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unres_turn_q <= '0;
      trk_cm_unreserve_valid <= 1'b0;
      trk_cm_unreserve_host <= '0;
      trk_cm_unreserve_hdr <= '0;
      trk_cm_unreserve_slots <= '0;
    end else begin
      unres_turn_q <= unres_turn_q + 1'b1;
      trk_cm_unreserve_valid <= |unres_take && !link_reset;
      trk_cm_unreserve_host <= unres_turn_q;
      trk_cm_unreserve_hdr <= unres_hdr[unres_turn_q];
      trk_cm_unreserve_slots <= unres_slots[unres_turn_q];
    end
  end

endmodule
