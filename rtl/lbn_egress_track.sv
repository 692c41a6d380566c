module lbn_egress_track
  import lbn_pkg::*;
#(
    parameter int HDR_DEPTH = EgrHdrDepth,
    parameter int CUM_W = RingSlotW + 3
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic [NumClasses-1:0][RingHdrW-1:0] cfg_hdr_size,
    input logic                                cfg_apply,

    // store writes, as the store sees them
    input logic                  wr_data_valid,
    input logic [    ClassW-1:0] wr_data_class,
    input logic [           2:0] wr_data_count,
    input logic                  wr_hdr_valid,
    input logic [    ClassW-1:0] wr_hdr_class,
    input logic [DataSlotsW-1:0] wr_hdr_slots,
    input logic                  wr_abort,

    // heads
    input logic [NumClasses-1:0]                 pop,
    input logic [NumClasses-1:0][DataSlotsW-1:0] head_slots,
    input logic [NumClasses-1:0][DataSlotsW-1:0] hold_slots,
    input logic [NumClasses-1:0][DataSlotsW-1:0] pop_slots,

    output logic [NumClasses-1:0]            head_first,
    output logic [NumClasses-1:0]            head_done,
    output logic [NumClasses-1:0]            head_dead,
    output logic [NumClasses-1:0][CUM_W-1:0] head_start,
    output logic [NumClasses-1:0][CUM_W-1:0] written,
    output logic [NumClasses-1:0][CUM_W-1:0] written_next,
    output logic [NumClasses-1:0]            dying,
    output logic [NumClasses-1:0][CUM_W-1:0] backlog,
    output logic [NumClasses-1:0]            short_left,
    output logic [NumClasses-1:0]            head_dead_read
);

  localparam int HdrAddrW = $clog2(HDR_DEPTH);

  // positions count slots since the last partition load, modulo 2**CUM_W
  logic load_pending_q;
  logic apply;
  logic [NumClasses-1:0][RingHdrW-1:0] hdr_size_q;
  logic [NumClasses-1:0][HdrAddrW-1:0] hdr_base_q;
  logic [NumClasses-1:0][RingHdrW-1:0] commit_ptr_q;
  logic [NumClasses-1:0][RingHdrW-1:0] pop_ptr_q;
  logic [NumClasses-1:0][CUM_W-1:0] committed_q;
  logic [NumClasses-1:0][CUM_W-1:0] written_q;
  logic [NumClasses-1:0][CUM_W-1:0] popped_q;
  logic [HDR_DEPTH-1:0] dead_q;

  logic [NumClasses-1:0] commit;
  logic [NumClasses-1:0][CUM_W-1:0] committed_next;
  logic [NumClasses-1:0][RingHdrW-1:0] commit_ptr_next;
  logic [NumClasses-1:0][RingHdrW-1:0] last_ptr;
  logic [NumClasses-1:0][RingHdrW-1:0] last_ptr_q;

  function automatic logic [RingHdrW-1:0] ptr_next(input logic [RingHdrW-1:0] ptr,
                                                   input logic [RingHdrW-1:0] size);
    return (ptr + 1'b1 == size) ? '0 : ptr + 1'b1;
  endfunction

  // the store takes its partition on the same two events
  assign apply = load_pending_q || cfg_apply;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_pending_q <= 1'b1;
      hdr_size_q <= '0;
      hdr_base_q <= '0;
    end else if (apply) begin
      load_pending_q <= 1'b0;
      hdr_size_q <= cfg_hdr_size;
      hdr_base_q[0] <= '0;
      hdr_base_q[1] <= HdrAddrW'(cfg_hdr_size[0]);
      hdr_base_q[2] <= HdrAddrW'(cfg_hdr_size[0] + cfg_hdr_size[1]);
    end
  end

  // An abort counts the missing slots of the last tlp from the link as written, as the store
  // does, and that tlp is dead if any were missing.
  // The backlog is taken before the write, and the write count, which comes late from the void
  // skip, only selects one of the compares against 0 to 4.
  logic [NumClasses-1:0][2:0] wrote;
  logic [NumClasses-1:0][BeatSlots:0] backlog_over;

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      commit[c] = wr_hdr_valid && (wr_hdr_class == ClassW'(c));
      committed_next[c] = committed_q[c] + (commit[c] ? CUM_W'(wr_hdr_slots) : '0);
      backlog[c] = committed_next[c] - written_q[c];
      for (int k = 0; k <= BeatSlots; k++) begin
        backlog_over[c][k] = $signed(backlog[c]) > $signed(CUM_W'(k));
      end
      wrote[c] = (wr_data_valid && (wr_data_class == ClassW'(c))) ? wr_data_count : '0;
      short_left[c] = backlog_over[c][wrote[c]];
      dying[c] = wr_abort && short_left[c];
      written_next[c] = wr_abort ? committed_next[c] : written_q[c] + CUM_W'(wrote[c]);
      commit_ptr_next[c] = commit[c] ? ptr_next(commit_ptr_q[c], hdr_size_q[c]) : commit_ptr_q[c];
      last_ptr[c] = commit[c] ? commit_ptr_q[c] : last_ptr_q[c];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_ptr_q <= '0;
      last_ptr_q <= '0;
      pop_ptr_q <= '0;
      committed_q <= '0;
      written_q <= '0;
      popped_q <= '0;
    end else if (apply) begin
      commit_ptr_q <= '0;
      last_ptr_q <= '0;
      pop_ptr_q <= '0;
      committed_q <= '0;
      written_q <= '0;
      popped_q <= '0;
    end else begin
      commit_ptr_q <= commit_ptr_next;
      last_ptr_q <= last_ptr;
      committed_q <= committed_next;
      written_q <= written_next;
      for (int c = 0; c < NumClasses; c++) begin
        if (pop[c]) begin
          pop_ptr_q[c] <= ptr_next(pop_ptr_q[c], hdr_size_q[c]);
          popped_q[c]  <= popped_q[c] + CUM_W'(head_slots[c]);
        end
      end
    end
  end

  // one flag per header entry, cleared when the entry is written and so never read stale
  always_ff @(posedge clk) begin
    for (int c = 0; c < NumClasses; c++) begin
      if (commit[c]) begin
        dead_q[hdr_base_q[c]+HdrAddrW'(commit_ptr_q[c])] <= 1'b0;
      end
    end
    for (int c = 0; c < NumClasses; c++) begin
      if (dying[c]) begin
        dead_q[hdr_base_q[c]+HdrAddrW'(last_ptr[c])] <= 1'b1;
      end
    end
  end

  // A head goes to the port once its first port beat is in the store. Both flags are registered
  // for the pick: they are formed for the next cycle's head with and without a pop, from the
  // written count of the next cycle, and the pop selects.
  function automatic logic [CUM_W-1:0] first_need(input logic [DataSlotsW-1:0] slots);
    return (slots < DataSlotsW'(PortSlots)) ? CUM_W'(slots) : CUM_W'(PortSlots);
  endfunction

  logic [NumClasses-1:0] head_first_q;
  logic [NumClasses-1:0] head_done_q;
  logic [NumClasses-1:0] first_hold;
  logic [NumClasses-1:0] first_pop;
  logic [NumClasses-1:0] done_hold;
  logic [NumClasses-1:0] done_pop;

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      logic [CUM_W-1:0] avail_hold;
      logic [CUM_W-1:0] avail_pop;
      avail_hold = written_next[c] - popped_q[c];
      avail_pop = avail_hold - CUM_W'(head_slots[c]);
      first_hold[c] = $signed(avail_hold) >= $signed(first_need(hold_slots[c]));
      first_pop[c] = $signed(avail_pop) >= $signed(first_need(pop_slots[c]));
      done_hold[c] = $signed(avail_hold) >= $signed(CUM_W'(hold_slots[c]));
      done_pop[c] = $signed(avail_pop) >= $signed(CUM_W'(pop_slots[c]));
      head_dead_read[c] = dead_q[hdr_base_q[c]+HdrAddrW'(pop_ptr_q[c])];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_first_q <= '0;
      head_done_q  <= '0;
    end else if (apply) begin
      head_first_q <= '0;
      head_done_q  <= '0;
    end else begin
      head_first_q <= (pop & first_pop) | (~pop & first_hold);
      head_done_q  <= (pop & done_pop) | (~pop & done_hold);
    end
  end

  assign head_first = head_first_q;
  assign head_done  = head_done_q;

  // The dead flag of each head is registered so that the pick does not wait for the flag array.
  // Both the current and the next entry are read, the flag writes of the cycle are forwarded and
  // the pop chooses. After a partition load the ring is empty until a commit clears its flag.
  logic [NumClasses-1:0] head_dead_q;

  for (genvar c = 0; c < NumClasses; c++) begin : g_dead
    logic [RingHdrW-1:0] next_ptr;
    logic dead_cur;
    logic dead_next;

    assign next_ptr = ptr_next(pop_ptr_q[c], hdr_size_q[c]);

    always_comb begin
      dead_cur = dead_q[hdr_base_q[c]+HdrAddrW'(pop_ptr_q[c])];
      if (dying[c] && (last_ptr[c] == pop_ptr_q[c])) begin
        dead_cur = 1'b1;
      end else if (commit[c] && (commit_ptr_q[c] == pop_ptr_q[c])) begin
        dead_cur = 1'b0;
      end
      dead_next = dead_q[hdr_base_q[c]+HdrAddrW'(next_ptr)];
      if (dying[c] && (last_ptr[c] == next_ptr)) begin
        dead_next = 1'b1;
      end else if (commit[c] && (commit_ptr_q[c] == next_ptr)) begin
        dead_next = 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_dead_q[c] <= 1'b0;
      end else if (apply) begin
        head_dead_q[c] <= 1'b0;
      end else begin
        head_dead_q[c] <= pop[c] ? dead_next : dead_cur;
      end
    end
  end

  assign head_dead = head_dead_q;

  assign head_start = popped_q;
  assign written = written_q;

endmodule
