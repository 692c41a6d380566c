module lbn_sync_handshake #(
    parameter int WIDTH = 8
) (
    input  logic             src_clk,
    input  logic             src_rst_n,
    input  logic             src_valid,
    output logic             src_ready,
    input  logic [WIDTH-1:0] src_data,
    input  logic             dst_clk,
    input  logic             dst_rst_n,
    output logic             dst_valid,
    output logic [WIDTH-1:0] dst_data
);

  logic             src_live_q;
  logic             src_req_q;
  logic [WIDTH-1:0] src_data_q;
  logic             dst_src_ack_s;
  logic             src_dst_req_s;
  logic             dst_ack_q;
  logic             dst_valid_q;
  logic [WIDTH-1:0] dst_data_q;
  logic             src_take;
  logic             dst_take;

  // source side
  assign src_ready = src_live_q && !src_req_q && !dst_src_ack_s;
  assign src_take  = src_valid && src_ready;

  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_live_q <= 1'b0;
    end else begin
      src_live_q <= 1'b1;
    end
  end

  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_req_q <= 1'b0;
    end else if (src_take) begin
      src_req_q <= 1'b1;
    end else if (dst_src_ack_s) begin
      src_req_q <= 1'b0;
    end
  end

  always_ff @(posedge src_clk) begin
    if (src_take) begin
      src_data_q <= src_data;
    end
  end

  lbn_sync_bit u_ack_sync (
      .clk  (src_clk),
      .rst_n(src_rst_n),
      .d    (dst_ack_q),
      .q    (dst_src_ack_s)
  );

  // destination side
  lbn_sync_bit u_req_sync (
      .clk  (dst_clk),
      .rst_n(dst_rst_n),
      .d    (src_req_q),
      .q    (src_dst_req_s)
  );

  assign dst_take = src_dst_req_s && !dst_ack_q;

  always_ff @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      dst_ack_q   <= 1'b0;
      dst_valid_q <= 1'b0;
    end else begin
      dst_ack_q   <= src_dst_req_s;
      dst_valid_q <= dst_take;
    end
  end

  // src_data_q is held from the request until the acknowledge returns, so
  // it is captured here without its own synchronizer
  always_ff @(posedge dst_clk) begin
    if (dst_take) begin
      dst_data_q <= src_data_q;
    end
  end

  assign dst_valid = dst_valid_q;
  assign dst_data  = dst_data_q;

endmodule
