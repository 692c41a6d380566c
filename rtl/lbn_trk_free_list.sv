module lbn_trk_free_list #(
    parameter  int ENTRIES = lbn_pkg::TrkEntries,
    localparam int IdxW    = $clog2(ENTRIES)
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic            clear,
    input  logic            push_valid,
    input  logic [IdxW-1:0] push_idx,
    input  logic            pop,
    output logic            head_valid,
    output logic [IdxW-1:0] head_idx,
    output logic [  IdxW:0] free_count
);

  localparam int PrefetchDepth = 2;
  localparam logic [IdxW:0] AllFresh = (IdxW + 1)'(ENTRIES);
  localparam logic [IdxW:0] FreshStart = (IdxW + 1)'(PrefetchDepth);

  // fresh indices are handed out before the ram, so no fill is needed after reset
  logic [IdxW:0] fresh_q;
  logic [IdxW-1:0] wr_ptr_q;
  logic [IdxW-1:0] rd_ptr_q;
  logic [IdxW:0] ram_count_q;
  logic inflight_q;
  logic [IdxW-1:0] ram_rd_data;
  logic [PrefetchDepth-1:0][IdxW-1:0] prefetch_q;
  logic [1:0] prefetch_count_q;
  logic [1:0] kept;
  logic [1:0] space;
  logic take_arrival;
  logic take_direct;
  logic take_fresh;
  logic issue_read;
  logic ram_push;
  logic [PrefetchDepth-1:0][IdxW-1:0] prefetch_next;
  logic [1:0] prefetch_count_next;

  assign head_valid = (prefetch_count_q != 2'd0);
  assign head_idx = prefetch_q[0];
  assign free_count = (AllFresh - fresh_q) + ram_count_q + (IdxW + 1)'(inflight_q)
      + (IdxW + 1)'(prefetch_count_q);

  // refill order: ram arrival, direct push, fresh index, new ram read
  always_comb begin
    kept = prefetch_count_q - 2'(pop && head_valid);
    space = 2'(PrefetchDepth) - kept;
    take_arrival = inflight_q;
    take_direct = push_valid && (ram_count_q == '0) && (space > 2'(take_arrival));
    take_fresh = (fresh_q != AllFresh) && (space > 2'(take_arrival) + 2'(take_direct));
    issue_read = (ram_count_q != '0)
        && (space > 2'(take_arrival) + 2'(take_direct) + 2'(take_fresh));
    ram_push = push_valid && !take_direct;
  end

  always_comb begin
    prefetch_next = prefetch_q;
    prefetch_count_next = kept;
    if (pop && head_valid) begin
      prefetch_next[0] = prefetch_q[1];
    end
    if (take_arrival) begin
      prefetch_next[prefetch_count_next[0]] = ram_rd_data;
      prefetch_count_next = prefetch_count_next + 2'd1;
    end
    if (take_direct) begin
      prefetch_next[prefetch_count_next[0]] = push_idx;
      prefetch_count_next = prefetch_count_next + 2'd1;
    end
    if (take_fresh) begin
      prefetch_next[prefetch_count_next[0]] = fresh_q[IdxW-1:0];
      prefetch_count_next = prefetch_count_next + 2'd1;
    end
  end

  // the prefetch starts full, so free_count never counts an index the head cannot give yet
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefetch_q <= {IdxW'(1), IdxW'(0)};
      prefetch_count_q <= 2'(PrefetchDepth);
      inflight_q <= 1'b0;
      fresh_q <= FreshStart;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      ram_count_q <= '0;
    end else if (clear) begin
      prefetch_q <= {IdxW'(1), IdxW'(0)};
      prefetch_count_q <= 2'(PrefetchDepth);
      inflight_q <= 1'b0;
      fresh_q <= FreshStart;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      ram_count_q <= '0;
    end else begin
      prefetch_q <= prefetch_next;
      prefetch_count_q <= prefetch_count_next;
      inflight_q <= issue_read;
      if (take_fresh) begin
        fresh_q <= fresh_q + 1'b1;
      end
      if (ram_push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (issue_read) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      ram_count_q <= ram_count_q + (IdxW + 1)'(ram_push) - (IdxW + 1)'(issue_read);
    end
  end

  lbn_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(IdxW)
  ) u_ram (
      .wr_clk (clk),
      .wr_en  (ram_push),
      .wr_addr(wr_ptr_q),
      .wr_data(push_idx),
      .wr_mask({IdxW{1'b1}}),
      .rd_clk (clk),
      .rd_en  (issue_read),
      .rd_addr(rd_ptr_q),
      .rd_data(ram_rd_data)
  );

endmodule
