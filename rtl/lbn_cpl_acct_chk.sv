module lbn_cpl_acct_chk
  import lbn_pkg::*;
(
    input logic clk,
    // the reset is sampled by the assertions and is asynchronous in the design
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic link_reset,

    input host_ctrl_t [NumHosts-1:0] hs_ctrl,

    // credit manager terms
    input logic [NumHosts-1:0][         7:0] ing_cm_np_promised,
    input logic [NumHosts-1:0]               ing_cm_np_write,
    input logic [NumHosts-1:0][RingHdrW-1:0] eg_cm_cpl_free_hdr,
    input logic                              arb_cm_grant_valid,
    input logic [   HostW-1:0]               arb_cm_grant_host,
    input logic [  ClassW-1:0]               arb_cm_grant_class,
    input logic [RingHdrW-1:0]               arb_cm_resv_hdr,
    input logic                              trk_cm_unreserve_valid,
    input logic [   HostW-1:0]               trk_cm_unreserve_host,
    input logic [RingHdrW-1:0]               trk_cm_unreserve_hdr,

    // entries on their way into the egress
    input logic       [NumHosts-1:0] dfr_eg_hdr_valid,
    input hdr_entry_t [NumHosts-1:0] dfr_eg_hdr,

    // taps in the ingress and the tracker
    input logic [NumHosts-1:0]                 ing_np_release,
    input logic [NumHosts-1:0][  RingHdrW-1:0] trk_resv_hdr,
    input logic [NumHosts-1:0]                 trk_rec_valid,
    input logic [NumHosts-1:0]                 trk_rec_live,
    input logic [NumHosts-1:0][  RingHdrW-1:0] trk_rec_hdr,
    input logic [NumHosts-1:0]                 trk_rsp_valid,
    input logic [NumHosts-1:0]                 trk_rsp_match,
    input logic [NumHosts-1:0][          15:0] trk_ca_count,
    input logic [NumHosts-1:0][TrkEntries-1:0] trk_abort_owed,
    input logic [NumHosts-1:0][TrkEntries-1:0] trk_header_kept
);

  // first edge skipped, flops still hold their random start values
  bit clk_armed_q = 1'b0;

  always @(posedge clk) clk_armed_q <= 1'b1;

  localparam int CountW = 16;
  localparam int SettleCycles = 16;
  localparam int SettleW = $clog2(SettleCycles + 1);

  // Cpl headers of matched far completions between the lookup response and the store write,
  // by age in cycles. The deframer writes one within two cycles of its response, so an older
  // one was dropped with its tlp and is forgotten.
  localparam int TransitAges = 4;

  // reservations as the credit manager applies them
  logic [NumHosts-1:0][CountW-1:0] resv_hdr_q;
  logic [NumHosts-1:0][CountW-1:0] resv_hdr_next;

  always_comb begin
    for (int h = 0; h < NumHosts; h++) begin
      resv_hdr_next[h] = resv_hdr_q[h] + CountW'(ing_cm_np_write[h]);
      if (arb_cm_grant_valid && (arb_cm_grant_host == HostW'(h))) begin
        resv_hdr_next[h] = resv_hdr_next[h] + CountW'(arb_cm_resv_hdr);
      end
      if (trk_cm_unreserve_valid && (trk_cm_unreserve_host == HostW'(h))) begin
        resv_hdr_next[h] = (resv_hdr_next[h] > CountW'(trk_cm_unreserve_hdr)) ?
            resv_hdr_next[h] - CountW'(trk_cm_unreserve_hdr) : '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resv_hdr_q <= '0;
    end else if (link_reset) begin
      resv_hdr_q <= '0;
    end else begin
      resv_hdr_q <= resv_hdr_next;
    end
  end

  // the checks start a while after the host is up and the link is steady
  logic [NumHosts-1:0][SettleW-1:0] settle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else begin
      for (int h = 0; h < NumHosts; h++) begin
        if (link_reset || !hs_ctrl[h].up || hs_ctrl[h].reinit) begin
          settle_q[h] <= '0;
        end else if (settle_q[h] != SettleW'(SettleCycles)) begin
          settle_q[h] <= settle_q[h] + 1'b1;
        end
      end
    end
  end

  for (genvar h = 0; h < NumHosts; h++) begin : g_host
    logic active;
    logic cpl_write;
    logic rsp_matched;
    logic np_sent;
    logic [TransitAges-1:0][CountW-1:0] transit_q;
    logic [TransitAges-1:0][CountW-1:0] transit_left;
    logic [CountW-1:0] transit;
    logic [CountW-1:0] rec_share;
    logic [CountW-1:0] tracker_resv;
    logic [CountW-1:0] counted;
    logic [CountW-1:0] spoken;
    logic [CountW-1:0] aborts_kept;

    assign active = clk_armed_q && rst_n && !link_reset && (settle_q[h] == SettleW'(SettleCycles));
    assign cpl_write = dfr_eg_hdr_valid[h] && (dfr_eg_hdr[h].tlp_class == CLASS_CPL);
    assign rsp_matched = trk_rsp_valid[h] && trk_rsp_match[h];
    assign np_sent = arb_cm_grant_valid && (arb_cm_grant_host == HostW'(h))
        && (arb_cm_grant_class == CLASS_NP);

    // a store write takes the oldest completion in transit
    always_comb begin
      logic taken;
      taken = !cpl_write;
      transit_left = transit_q;
      transit_left[0] = CountW'(rsp_matched);
      for (int age = TransitAges - 1; age >= 0; age--) begin
        if (!taken && (transit_left[age] != '0)) begin
          transit_left[age] = transit_left[age] - 1'b1;
          taken = 1'b1;
        end
      end
      transit = '0;
      for (int age = 0; age < TransitAges; age++) begin
        transit = transit + transit_left[age];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        transit_q <= '0;
      end else if (link_reset) begin
        transit_q <= '0;
      end else begin
        transit_q[0] <= '0;
        for (int age = 1; age < TransitAges; age++) begin
          transit_q[age] <= transit_left[age-1];
        end
      end
    end

    // The tracker's own total drops in the cycle after the operation that releases it. An open
    // completion keeps its share there until its end, although its header is written already.
    // An abort between its push and its take keeps one header there, which is taken out here
    // because the abort itself is counted.
    assign rec_share = (trk_rec_valid[h] && trk_rec_live[h]) ? CountW'(trk_rec_hdr[h]) : '0;
    assign aborts_kept = CountW'($countones(trk_abort_owed[h] & trk_header_kept[h]));
    assign tracker_resv = (CountW'(trk_resv_hdr[h]) > rec_share + aborts_kept) ?
        CountW'(trk_resv_hdr[h]) - rec_share - aborts_kept : '0;

    // Entries spoken for beyond those that the egress already counts, each counted once from
    // the cycle it moves: aborts from their push until the local count shows them, a written
    // header until the store count shows it, matched completions from the lookup response, and
    // NP reservations as the tracker holds them. A UR keeps its promise in the cycle it is
    // taken, and the egress counts it from the next.
    assign spoken = trk_ca_count[h] + CountW'(cpl_write) + transit
        + CountW'(ing_cm_np_promised[h]) + tracker_resv;

    // The same entries as the credit manager counts them. An abort is counted there through
    // the header that the tracker keeps for it until the take.
    assign counted = resv_hdr_next[h] + CountW'(ing_cm_np_promised[h]);

    a_cpl_entry_counted :
    assert property (@(posedge clk) disable iff (!active) counted >= spoken);
    a_cpl_credit_room :
    assert property (@(posedge clk) disable iff (!active)
        ing_np_release[h] |-> (spoken + 1'b1 <= CountW'(eg_cm_cpl_free_hdr[h])));
    a_cpl_send_room :
    assert property (@(posedge clk) disable iff (!active)
        np_sent && (arb_cm_resv_hdr != '0) |->
        (spoken + CountW'(arb_cm_resv_hdr) <= CountW'(eg_cm_cpl_free_hdr[h])));
  end

endmodule

bind lbn_d2d lbn_cpl_acct_chk u_cpl_acct_chk (
    .clk(clk_core),
    .rst_n(core_rst_n),
    .link_reset(tc_link_reset),
    .hs_ctrl(hs_ctrl),
    .ing_cm_np_promised(ing_cm_np_promised),
    .ing_cm_np_write(ing_cm_np_write),
    .eg_cm_cpl_free_hdr(eg_cm_cpl_free_hdr),
    .arb_cm_grant_valid(arb_cm_grant_valid),
    .arb_cm_grant_host(arb_cm_grant_host),
    .arb_cm_grant_class(arb_cm_grant_class),
    .arb_cm_resv_hdr(arb_cm_resv_hdr),
    .trk_cm_unreserve_valid(trk_cm_unreserve_valid),
    .trk_cm_unreserve_host(trk_cm_unreserve_host),
    .trk_cm_unreserve_hdr(trk_cm_unreserve_hdr),
    .dfr_eg_hdr_valid(dfr_eg_hdr_valid),
    .dfr_eg_hdr(dfr_eg_hdr),
    .ing_np_release({
      g_host[3].u_ingress.np_release,
      g_host[2].u_ingress.np_release,
      g_host[1].u_ingress.np_release,
      g_host[0].u_ingress.np_release
    }),
    .trk_resv_hdr({
      u_cpl_tracker.g_host[3].u_host.resv_total_hdr_q,
      u_cpl_tracker.g_host[2].u_host.resv_total_hdr_q,
      u_cpl_tracker.g_host[1].u_host.resv_total_hdr_q,
      u_cpl_tracker.g_host[0].u_host.resv_total_hdr_q
    }),
    .trk_rec_valid({
      u_cpl_tracker.g_host[3].u_host.rec_valid_q,
      u_cpl_tracker.g_host[2].u_host.rec_valid_q,
      u_cpl_tracker.g_host[1].u_host.rec_valid_q,
      u_cpl_tracker.g_host[0].u_host.rec_valid_q
    }),
    .trk_rec_live({
      u_cpl_tracker.g_host[3].u_host.rec_live_q,
      u_cpl_tracker.g_host[2].u_host.rec_live_q,
      u_cpl_tracker.g_host[1].u_host.rec_live_q,
      u_cpl_tracker.g_host[0].u_host.rec_live_q
    }),
    .trk_rec_hdr({
      u_cpl_tracker.g_host[3].u_host.rec_hdr_q,
      u_cpl_tracker.g_host[2].u_host.rec_hdr_q,
      u_cpl_tracker.g_host[1].u_host.rec_hdr_q,
      u_cpl_tracker.g_host[0].u_host.rec_hdr_q
    }),
    .trk_rsp_valid(u_cpl_tracker.rsp_valid),
    .trk_rsp_match(u_cpl_tracker.rsp_match),
    .trk_ca_count({
      16'(u_cpl_tracker.g_host[3].u_host.ca_count),
      16'(u_cpl_tracker.g_host[2].u_host.ca_count),
      16'(u_cpl_tracker.g_host[1].u_host.ca_count),
      16'(u_cpl_tracker.g_host[0].u_host.ca_count)
    }),
    .trk_abort_owed({
      u_cpl_tracker.g_host[3].u_host.abort_owed_q,
      u_cpl_tracker.g_host[2].u_host.abort_owed_q,
      u_cpl_tracker.g_host[1].u_host.abort_owed_q,
      u_cpl_tracker.g_host[0].u_host.abort_owed_q
    }),
    .trk_header_kept({
      u_cpl_tracker.g_host[3].u_host.header_kept_q,
      u_cpl_tracker.g_host[2].u_host.header_kept_q,
      u_cpl_tracker.g_host[1].u_host.header_kept_q,
      u_cpl_tracker.g_host[0].u_host.header_kept_q
    })
);
