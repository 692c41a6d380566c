module lbn_regs_events
  import lbn_pkg::*;
#(
    parameter int LINK_COUNTERS = 7,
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
    input logic        [NumHosts-1:0] ing_rg_late_beat,
    input trk_event_t  [NumHosts-1:0] trk_rg_event,
    input tlp_hdr_t                   trk_rg_log_hdr,
    input link_event_t                lrx_rg_event,
    input logic                       ltx_rg_replay,
    input logic                       dfr_rg_proto_err,

    input logic [LINK_COUNTERS-1:0]                    wr_link_count,
    input logic [     NumHosts-1:0][HOST_COUNTERS-1:0] wr_host_count,
    input logic [     NumHosts-1:0]                    wr_late_count,
    input logic                                        wr_irq_status,
    input logic                                        wr_irq_enable,
    input logic [     IRQ_BITS-1:0]                    wr_data,
    input logic [     IRQ_BITS-1:0]                    wr_mask,

    output logic       [LINK_COUNTERS-1:0][ LINK_COUNT_W-1:0]                   link_count,
    output logic       [     NumHosts-1:0][HOST_COUNTERS-1:0][HOST_COUNT_W-1:0] host_count,
    output logic       [     NumHosts-1:0][ HOST_COUNT_W-1:0]                   late_count,
    output logic       [     NumHosts-1:0]                                      ing_log_valid,
    output ing_event_t [     NumHosts-1:0]                                      ing_log_event,
    output tlp_hdr_t   [     NumHosts-1:0]                                      ing_log_hdr,
    output logic                                                                trk_log_valid,
    output logic       [        HostW-1:0]                                      trk_log_host,
    output logic                                                                trk_log_late,
    output logic                                                                trk_log_stray,
    output tlp_hdr_t                                                            trk_log_hdr,
    output logic       [     IRQ_BITS-1:0]                                      irq_status,
    output logic       [     IRQ_BITS-1:0]                                      irq_enable,
    output logic                                                                irq,
    output logic       [     NumHosts-1:0]                                      host_err_irq
);

  localparam int IrqLinkErr = NumHosts;
  localparam int IrqLinkDown = NumHosts + 1;

  logic       [     IRQ_BITS-1:0]                                      irq_status_q;
  logic       [     IRQ_BITS-1:0]                                      irq_enable_q;
  logic       [LINK_COUNTERS-1:0][ LINK_COUNT_W-1:0]                   link_count_q;
  logic       [     NumHosts-1:0][HOST_COUNTERS-1:0][HOST_COUNT_W-1:0] host_count_q;
  logic       [     NumHosts-1:0][ HOST_COUNT_W-1:0]                   late_count_q;
  logic       [     NumHosts-1:0]                                      ing_log_valid_q;
  ing_event_t [     NumHosts-1:0]                                      ing_log_event_q;
  tlp_hdr_t   [     NumHosts-1:0]                                      ing_log_hdr_q;
  logic                                                                trk_log_valid_q;
  logic       [        HostW-1:0]                                      trk_log_host_q;
  logic                                                                trk_log_late_q;
  logic                                                                trk_log_stray_q;
  tlp_hdr_t                                                            trk_log_hdr_q;
  logic                                                                link_up_q;
  logic       [LINK_COUNTERS-1:0]                                      link_event;
  logic       [     NumHosts-1:0][HOST_COUNTERS-1:0]                   host_event;

  // counter order follows the register map
  assign link_event = {
    dfr_rg_proto_err,
    lrx_rg_event.duplicate,
    lrx_rg_event.replay,
    ltx_rg_replay,
    lrx_rg_event.nak_sent,
    lrx_rg_event.seq_error,
    lrx_rg_event.crc_error
  };

  always_comb begin
    for (int h = 0; h < NumHosts; h++) begin
      host_event[h] = {
        trk_rg_event[h].timeout,
        trk_rg_event[h].stray_cpl,
        trk_rg_event[h].late_cpl,
        ing_rg_event[h].unsupported,
        ing_rg_event[h].firewall,
        ing_rg_event[h].poisoned,
        ing_rg_event[h].malformed
      };
    end
  end

  // interrupts, a new event wins over a clear in the same cycle
  logic [IRQ_BITS-1:0] irq_set;

  always_comb begin
    for (int h = 0; h < NumHosts; h++) begin
      irq_set[h] = (|ing_rg_event[h]) || (|trk_rg_event[h]);
    end
    irq_set[IrqLinkErr]  = lrx_rg_event.crc_error || lrx_rg_event.seq_error;
    irq_set[IrqLinkDown] = link_up_q && !link_up;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_up_q    <= 1'b0;
      irq_status_q <= '0;
      irq_enable_q <= '0;
    end else begin
      link_up_q <= link_up;
      if (wr_irq_status) begin
        irq_status_q <= (irq_status_q & ~(wr_data & wr_mask)) | irq_set;
      end else begin
        irq_status_q <= irq_status_q | irq_set;
      end
      if (wr_irq_enable) begin
        irq_enable_q <= (irq_enable_q & ~wr_mask) | (wr_data & wr_mask);
      end
    end
  end

  assign irq = |(irq_status_q & irq_enable_q);

  always_comb begin
    for (int h = 0; h < NumHosts; h++) begin
      host_err_irq[h] = irq_status_q[h] && irq_enable_q[h];
    end
  end

  // saturating counters, a write clears and an event in the same cycle counts one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_count_q <= '0;
    end else begin
      for (int i = 0; i < LINK_COUNTERS; i++) begin
        if (wr_link_count[i]) begin
          link_count_q[i] <= LINK_COUNT_W'(link_event[i]);
        end else if (link_event[i] && (link_count_q[i] != '1)) begin
          link_count_q[i] <= link_count_q[i] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_count_q <= '0;
    end else begin
      for (int h = 0; h < NumHosts; h++) begin
        for (int i = 0; i < HOST_COUNTERS; i++) begin
          if (wr_host_count[h][i]) begin
            host_count_q[h][i] <= HOST_COUNT_W'(host_event[h][i]);
          end else if (host_event[h][i] && (host_count_q[h][i] != '1)) begin
            host_count_q[h][i] <= host_count_q[h][i] + 1'b1;
          end
        end
      end
    end
  end

  // late beats are no error of the host, so they stay out of the interrupt
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_count_q <= '0;
    end else begin
      for (int h = 0; h < NumHosts; h++) begin
        if (wr_late_count[h]) begin
          late_count_q[h] <= HOST_COUNT_W'(ing_rg_late_beat[h]);
        end else if (ing_rg_late_beat[h] && (late_count_q[h] != '1)) begin
          late_count_q[h] <= late_count_q[h] + 1'b1;
        end
      end
    end
  end

  // error header logs keep the last event
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_log_valid_q <= '0;
      ing_log_event_q <= '0;
      ing_log_hdr_q   <= '0;
    end else begin
      for (int h = 0; h < NumHosts; h++) begin
        if (|ing_rg_event[h]) begin
          ing_log_valid_q[h] <= 1'b1;
          ing_log_event_q[h] <= ing_rg_event[h];
          ing_log_hdr_q[h]   <= ing_rg_log_hdr[h];
        end
      end
    end
  end

  logic             trk_log_event;
  logic [HostW-1:0] trk_log_pick;

  always_comb begin
    trk_log_event = 1'b0;
    trk_log_pick  = '0;
    for (int h = NumHosts - 1; h >= 0; h--) begin
      if (trk_rg_event[h].late_cpl || trk_rg_event[h].stray_cpl) begin
        trk_log_event = 1'b1;
        trk_log_pick  = HostW'(h);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_log_valid_q <= 1'b0;
      trk_log_host_q  <= '0;
      trk_log_late_q  <= 1'b0;
      trk_log_stray_q <= 1'b0;
      trk_log_hdr_q   <= '0;
    end else if (trk_log_event) begin
      trk_log_valid_q <= 1'b1;
      trk_log_host_q  <= trk_log_pick;
      trk_log_late_q  <= trk_rg_event[trk_log_pick].late_cpl;
      trk_log_stray_q <= trk_rg_event[trk_log_pick].stray_cpl;
      trk_log_hdr_q   <= trk_rg_log_hdr;
    end
  end

  assign link_count    = link_count_q;
  assign host_count    = host_count_q;
  assign late_count    = late_count_q;
  assign ing_log_valid = ing_log_valid_q;
  assign ing_log_event = ing_log_event_q;
  assign ing_log_hdr   = ing_log_hdr_q;
  assign trk_log_valid = trk_log_valid_q;
  assign trk_log_host  = trk_log_host_q;
  assign trk_log_late  = trk_log_late_q;
  assign trk_log_stray = trk_log_stray_q;
  assign trk_log_hdr   = trk_log_hdr_q;
  assign irq_status    = irq_status_q;
  assign irq_enable    = irq_enable_q;

endmodule
