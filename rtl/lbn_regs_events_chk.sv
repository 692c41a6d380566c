module lbn_regs_events_chk
  import lbn_pkg::*;
#(
    parameter int LINK_COUNTERS = 6,
    parameter int HOST_COUNTERS = 7,
    parameter int LINK_COUNT_W = 32,
    parameter int HOST_COUNT_W = 16,
    parameter int IRQ_BITS = 6
) (
    input logic clk,
    input logic rst_n,

    input logic                       link_up,
    input ing_event_t  [NumHosts-1:0] ing_rg_event,
    input tlp_hdr_t    [NumHosts-1:0] ing_rg_log_hdr,
    input trk_event_t  [NumHosts-1:0] trk_rg_event,
    input tlp_hdr_t                   trk_rg_log_hdr,
    input link_event_t                lrx_rg_event,
    input logic                       ltx_rg_replay,

    input logic [LINK_COUNTERS-1:0]                    wr_link_count,
    input logic [     NumHosts-1:0][HOST_COUNTERS-1:0] wr_host_count,
    input logic [     NumHosts-1:0]                    ing_rg_late_beat,
    input logic [     NumHosts-1:0]                    wr_late_count,
    input logic                                        wr_irq_status,
    input logic                                        wr_irq_enable,
    input logic [     IRQ_BITS-1:0]                    wr_data,
    input logic [     IRQ_BITS-1:0]                    wr_mask,

    input logic       [LINK_COUNTERS-1:0][ LINK_COUNT_W-1:0]                   link_count,
    input logic       [     NumHosts-1:0][HOST_COUNTERS-1:0][HOST_COUNT_W-1:0] host_count,
    input logic       [     NumHosts-1:0][ HOST_COUNT_W-1:0]                   late_count,
    input logic       [     NumHosts-1:0]                                      ing_log_valid,
    input ing_event_t [     NumHosts-1:0]                                      ing_log_event,
    input tlp_hdr_t   [     NumHosts-1:0]                                      ing_log_hdr,
    input logic                                                                trk_log_valid,
    input logic       [        HostW-1:0]                                      trk_log_host,
    input logic                                                                trk_log_late,
    input logic                                                                trk_log_stray,
    input tlp_hdr_t                                                            trk_log_hdr,
    input logic       [     IRQ_BITS-1:0]                                      irq_status,
    input logic       [     IRQ_BITS-1:0]                                      irq_enable,
    input logic                                                                irq,
    input logic       [     NumHosts-1:0]                                      host_err_irq
);

  // first edge skipped, flops still hold their random start values
  bit clk_armed_q = 1'b0;

  always @(posedge clk) clk_armed_q <= 1'b1;

  // counters saturate and never wrap
  for (genvar i = 0; i < LINK_COUNTERS; i++) begin : g_link
    a_link_no_wrap :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) !wr_link_count[i] && ($past(
        link_count[i]
    ) == '1) |=> link_count[i] == '1);
    a_link_step :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) !$past(
        wr_link_count[i]
    ) |-> link_count[i] - $past(
        link_count[i]
    ) <= 1);
  end

  for (genvar h = 0; h < NumHosts; h++) begin : g_host
    for (genvar i = 0; i < HOST_COUNTERS; i++) begin : g_count
      a_host_step :
      assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) !$past(
          wr_host_count[h][i]
      ) |-> host_count[h][i] - $past(
          host_count[h][i]
      ) <= 1);
    end
    a_late_step :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) !$past(
        wr_late_count[h]
    ) |-> late_count[h] - $past(
        late_count[h]
    ) == HOST_COUNT_W'($past(
        ing_rg_late_beat[h]
    ) && ($past(
        late_count[h]
    ) != '1)));
  end

  a_irq :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) irq == |(irq_status & irq_enable));
  a_log_after_event :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) $rose(
      trk_log_valid
  ) |-> $past(
      |trk_rg_event
  ));

endmodule

bind lbn_regs_events lbn_regs_events_chk #(
    .LINK_COUNTERS(LINK_COUNTERS),
    .HOST_COUNTERS(HOST_COUNTERS),
    .LINK_COUNT_W (LINK_COUNT_W),
    .HOST_COUNT_W (HOST_COUNT_W),
    .IRQ_BITS     (IRQ_BITS)
) u_chk (.*);
