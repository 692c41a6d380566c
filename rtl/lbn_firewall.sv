module lbn_firewall
  import lbn_pkg::*;
(
    input  logic     clk,
    input  fw_cfg_t  cfg,
    input  logic     hdr_load,
    // processing hint bits and most of dw0 play no part here
    /* verilator lint_off UNUSEDSIGNAL */
    input  tlp_hdr_t hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     verdict_load,
    output logic     reject
);

  /* verilator lint_off UNUSEDSIGNAL */
  tlp_dw0_t            dw0;
  tlp_req_dw1_t        dw1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                is_request;
  logic                is_memory;
  logic         [63:0] start_addr;
  logic         [12:0] span_bytes;

  logic                check_q;
  logic                check_window_q;
  logic                rid_ok_q;
  logic         [63:0] start_q;
  logic         [63:0] end_q;
  logic                window_ok;

  // requests: memory, io, cfg, messages and atomics
  assign dw0 = tlp_dw0_t'(hdr[31:0]);
  assign dw1 = tlp_req_dw1_t'(hdr[63:32]);

  always_comb begin
    is_memory = (dw0.tlp_type == TypeMem) || (dw0.tlp_type == TypeFetchAdd)
        || (dw0.tlp_type == TypeSwap) || (dw0.tlp_type == TypeCas);
    is_request = !dw0.fmt[2]
        && (is_memory || (dw0.tlp_type == TypeIo) || (dw0.tlp_type == TypeCfg0)
            || (dw0.tlp_type == TypeCfg1) || (dw0.tlp_type[4:3] == TypeMsgHi));
    start_addr = dw0.fmt[0] ? {hdr[95:64], hdr[127:98], 2'b00} : {32'h0, hdr[95:66], 2'b00};
    span_bytes = (dw0.length == '0) ? 13'd4096 : {1'b0, dw0.length, 2'b00};
  end

  // stage one: requester id and the covered dword range
  always_ff @(posedge clk) begin
    if (hdr_load) begin
      check_q        <= cfg.enable && is_request;
      check_window_q <= is_memory;
      rid_ok_q       <= (dw1.requester_id >= cfg.rid_lo) && (dw1.requester_id <= cfg.rid_hi);
      start_q        <= start_addr;
      end_q          <= start_addr + 64'(span_bytes) - 64'd1;
    end
  end

  // stage two: the range must sit inside one enabled window
  always_comb begin
    window_ok = 1'b0;
    for (int i = 0; i < FwWindows; i++) begin
      if (cfg.window[i].enable && (start_q >= cfg.window[i].base)
          && (end_q <= cfg.window[i].limit)) begin
        window_ok = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (verdict_load) begin
      reject <= check_q && (!rid_ok_q || (check_window_q && !window_ok));
    end
  end

endmodule
