module lbn_ram_fifo #(
    parameter  int WIDTH = 16,
    parameter  int DEPTH = 512,
    localparam int PtrW  = $clog2(DEPTH),
    localparam int CW    = PtrW + 3
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             wr_valid,
    output logic             wr_ready,
    input  logic [WIDTH-1:0] wr_data,
    output logic             rd_valid,
    input  logic             rd_ready,
    output logic [WIDTH-1:0] rd_data,
    output logic             rd_next_valid,
    output logic [WIDTH-1:0] rd_next_data,
    output logic [   CW-1:0] count
);

  localparam int PrefetchDepth = 2;

  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [PtrW:0] ram_count_q;
  logic inflight_q;
  logic [WIDTH-1:0] ram_rd_data;
  logic [PrefetchDepth-1:0][WIDTH-1:0] head_q;
  logic [PrefetchDepth-1:0][WIDTH-1:0] head_next;
  logic [1:0] head_count_q;
  logic [1:0] head_count_next;
  logic [1:0] kept;
  logic [1:0] space;
  logic push;
  logic pop;
  logic take_arrival;
  logic take_direct;
  logic issue_read;
  logic ram_push;
  logic [PtrW-1:0] wr_ptr_next;
  logic [PtrW-1:0] rd_ptr_next;

  // pointers wrap at the depth, which need not be a power of two
  if (DEPTH == 2 ** PtrW) begin : g_wrap_pow2
    assign wr_ptr_next = wr_ptr_q + 1'b1;
    assign rd_ptr_next = rd_ptr_q + 1'b1;
  end else begin : g_wrap_depth
    assign wr_ptr_next = (wr_ptr_q == PtrW'(DEPTH - 1)) ? '0 : wr_ptr_q + 1'b1;
    assign rd_ptr_next = (rd_ptr_q == PtrW'(DEPTH - 1)) ? '0 : rd_ptr_q + 1'b1;
  end

  // the ram alone sets the room, the prefetch registers and a read in flight come on top
  assign wr_ready = (ram_count_q != (PtrW + 1)'(DEPTH));
  assign rd_valid = (head_count_q != 2'd0);
  assign rd_data = head_q[0];
  assign count = CW'(ram_count_q) + CW'(inflight_q) + CW'(head_count_q);
  assign push = wr_valid && wr_ready;

  // the word at the head in the next cycle if the head is taken now, or if there is none
  assign rd_next_valid = (head_count_q == 2'd2) || inflight_q || (push && (ram_count_q == '0));
  assign rd_next_data = (head_count_q == 2'd2) ? head_q[1] : (inflight_q ? ram_rd_data : wr_data);
  assign pop = rd_valid && rd_ready;

  // refill order: ram arrival, direct push, new ram read
  always_comb begin
    kept = head_count_q - 2'(pop);
    space = 2'(PrefetchDepth) - kept;
    take_arrival = inflight_q;
    take_direct = push && (ram_count_q == '0) && (space > 2'(take_arrival));
    issue_read = (ram_count_q != '0) && (space > 2'(take_arrival) + 2'(take_direct));
    ram_push = push && !take_direct;
  end

  always_comb begin
    head_next = head_q;
    head_count_next = kept;
    if (pop) begin
      head_next[0] = head_q[1];
    end
    if (take_arrival) begin
      head_next[head_count_next[0]] = ram_rd_data;
      head_count_next = head_count_next + 2'd1;
    end
    if (take_direct) begin
      head_next[head_count_next[0]] = wr_data;
      head_count_next = head_count_next + 2'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_count_q <= '0;
      inflight_q <= 1'b0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      ram_count_q <= '0;
    end else begin
      head_count_q <= head_count_next;
      inflight_q   <= issue_read;
      if (ram_push) begin
        wr_ptr_q <= wr_ptr_next;
      end
      if (issue_read) begin
        rd_ptr_q <= rd_ptr_next;
      end
      ram_count_q <= ram_count_q + (PtrW + 1)'(ram_push) - (PtrW + 1)'(issue_read);
    end
  end

  always_ff @(posedge clk) begin
    head_q <= head_next;
  end

  lbn_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .wr_clk (clk),
      .wr_en  (ram_push),
      .wr_addr(wr_ptr_q),
      .wr_data(wr_data),
      .wr_mask({WIDTH{1'b1}}),
      .rd_clk (clk),
      .rd_en  (issue_read),
      .rd_addr(rd_ptr_q),
      .rd_data(ram_rd_data)
  );

endmodule
