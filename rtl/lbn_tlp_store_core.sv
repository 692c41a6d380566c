module lbn_tlp_store_core
  import lbn_pkg::*;
#(
    parameter int HDR_DEPTH = IngHdrDepth,
    parameter int DATA_SLOTS = IngDataSlots,
    parameter bit RO_EN = RoEnDefault,
    parameter bit IDO_EN = IdoEnDefault,
    parameter int PREFETCH = 2,
    // the pop comes from a register, so the eligibility shown counts the pop of this cycle
    parameter bit POP_REGISTERED = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // partition
    input ring_cfg_t cfg_ring,
    input logic      cfg_apply,
    input logic      flush,
    input logic      flush_all,

    // write
    input  logic                                      wr_data_valid,
    input  logic       [    ClassW-1:0]               wr_data_class,
    input  logic       [           2:0]               wr_data_count,
    input  logic       [     BeatW-1:0]               wr_data,
    input  logic                                      wr_hdr_valid,
    // data_ptr and stamp of the written entry are filled in here
    /* verilator lint_off UNUSEDSIGNAL */
    input  hdr_entry_t                                wr_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                      wr_abort,
    input  logic                                      wr_hdr_open,
    input  logic                                      wr_close,
    input  logic                                      wr_nullify,
    output logic                                      wr_discarded,
    output logic       [NumClasses-1:0][RingHdrW-1:0] free_hdr,
    output logic       [NumClasses-1:0][ RingSlotW:0] free_data,

    // heads
    output logic       [NumClasses-1:0] rd_head_valid,
    output logic       [NumClasses-1:0] rd_head_eligible,
    output logic       [NumClasses-1:0] rd_head_complete,
    output hdr_entry_t [NumClasses-1:0] rd_head,
    output logic       [NumClasses-1:0] rd_next_valid,
    output logic       [NumClasses-1:0] rd_next_eligible,
    output hdr_entry_t [NumClasses-1:0] rd_next,
    input  logic       [NumClasses-1:0] rd_pop,
    // the NP pop drops an expired request, read by the bound checker only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                        rd_pop_discard,
    /* verilator lint_on UNUSEDSIGNAL */

    // data slots of each head in the next cycle, without and with its pop
    output logic [NumClasses-1:0][DataSlotsW-1:0] rd_hold_slots,
    output logic [NumClasses-1:0][DataSlotsW-1:0] rd_pop_slots,

    // the last TLP popped while still being written
    output logic                  rd_open_writing,
    output logic                  rd_open_nullified,
    output logic [DataSlotsW-1:0] rd_open_written,

    // data read
    input  logic                 rd_data_req,
    input  logic [   ClassW-1:0] rd_data_class,
    input  logic [RingSlotW-1:0] rd_data_ptr,
    input  logic [          2:0] rd_data_count,
    output logic                 rd_data_valid,
    output logic [    BeatW-1:0] rd_data,

    // release
    input  logic                  rd_release,
    input  logic [           1:0] rd_release_hdrs,
    input  logic [    ClassW-1:0] rd_release_class,
    input  logic [DataSlotsW-1:0] rd_release_slots,
    output logic                  rel_valid,
    output logic [           1:0] rel_hdrs,
    output logic [    ClassW-1:0] rel_class,
    output logic [DataSlotsW-1:0] rel_slots,
    output logic                  empty
);

  localparam int HdrAddrW = $clog2(HDR_DEPTH);
  localparam int BankDepth = DATA_SLOTS / BeatSlots;
  localparam int RowW = $clog2(BankDepth);
  localparam int EntryW = $bits(hdr_entry_t);
  localparam int NumHashes = 1 << IdoHashW;

  // partition state
  logic                                        load_pending_q;
  logic                                        apply;
  logic                                        clear;
  logic       [NumClasses-1:0][  RingHdrW-1:0] hdr_size_q;
  logic       [NumClasses-1:0][   RingSlotW:0] data_size_q;
  logic       [NumClasses-1:0][  HdrAddrW-1:0] hdr_base_q;
  logic       [NumClasses-1:0][      RowW-1:0] row_base_q;
  logic       [NumClasses-1:0][   RingSlotW:0] data_size_cfg;

  // queues
  logic       [NumClasses-1:0]                 queue_write;
  logic       [NumClasses-1:0]                 queue_commit;
  logic       [NumClasses-1:0]                 queue_release;
  logic       [NumClasses-1:0][ RingSlotW-1:0] spec_tail;
  logic       [NumClasses-1:0][ RingSlotW-1:0] commit_tail;
  logic       [NumClasses-1:0][  RingHdrW-1:0] hdr_wr_ptr;
  logic       [NumClasses-1:0]                 queue_busy;
  logic       [NumClasses-1:0]                 ram_rd_req;
  logic       [NumClasses-1:0][  RingHdrW-1:0] ram_rd_ptr;
  logic       [NumClasses-1:0]                 ram_rd_grant;
  hdr_entry_t                                  commit_entry;
  hdr_entry_t                                  ram_rd_entry;
  logic       [NumClasses-1:0]                 read_turn_q;

  // TLP still being written
  logic       [NumClasses-1:0]                 queue_open_pop;
  logic       [NumClasses-1:0]                 queue_open_discard;
  logic       [NumClasses-1:0][DataSlotsW-1:0] queue_open_written;
  logic       [NumClasses-1:0]                 queue_close;
  logic       [NumClasses-1:0]                 queue_nullify;
  logic       [    ClassW-1:0]                 open_class_q;
  // read only by the ido filter
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [  IdoHashW-1:0]                 open_hash_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                        open_writing_q;
  logic                                        open_nullified_q;
  logic                                        posted_discard;

  // posted ordering state
  logic       [    StampW-1:0]                 posted_committed_q;
  logic       [    StampW-1:0]                 posted_popped_q;
  logic       [    StampW-1:0]                 posted_pending;
  logic       [    StampW-1:0]                 posted_popped_view;
  logic       [ NumHashes-1:0]                 ido_clear;
  logic                                        posted_commit;
  logic                                        posted_pop;

  // header ram
  logic                                        hdr_ram_wr_en;
  logic       [  HdrAddrW-1:0]                 hdr_ram_wr_addr;
  logic                                        hdr_ram_rd_en;
  logic       [  HdrAddrW-1:0]                 hdr_ram_rd_addr;
  logic       [    EntryW-1:0]                 hdr_ram_rd_data;

  // data banks
  logic       [ BeatSlots-1:0]                 bank_wr_en;
  logic       [ BeatSlots-1:0][      RowW-1:0] bank_wr_row;
  logic       [ BeatSlots-1:0][     SlotW-1:0] bank_wr_data;
  logic       [ BeatSlots-1:0][      RowW-1:0] bank_rd_row;
  logic       [ BeatSlots-1:0][     SlotW-1:0] bank_rd_data;
  logic       [ BeatSlots-1:0][     SlotW-1:0] write_slots;

  // data read pipeline
  logic                                        read_s1_q;
  logic       [    ClassW-1:0]                 read_class_s1_q;
  logic       [ RingSlotW-1:0]                 read_ptr_s1_q;
  logic       [           2:0]                 read_count_s1_q;
  logic                                        read_s2_q;
  logic       [  BeatIdxW-1:0]                 read_lane_s2_q;
  logic       [           2:0]                 read_count_s2_q;
  logic       [   RingSlotW:0]                 read_wrap_s1;
  logic       [ RingSlotW-1:0]                 read_index_s1;

  // partition, taken at reset and on cfg_apply
  // Data ring sizes are cut to whole rows of four slots so that every ring starts in bank 0
  // and a wrap never lands two slots of one access in the same bank.
  assign apply = load_pending_q || cfg_apply;
  assign clear = apply || flush || flush_all;

  for (genvar c = 0; c < NumClasses; c++) begin : g_size
    assign data_size_cfg[c] = {cfg_ring.data_size[c][RingSlotW:2], 2'b00};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_pending_q <= 1'b1;
      hdr_size_q     <= '0;
      data_size_q    <= '0;
      hdr_base_q     <= '0;
      row_base_q     <= '0;
    end else if (apply) begin
      load_pending_q <= 1'b0;
      hdr_size_q     <= cfg_ring.hdr_size;
      data_size_q    <= data_size_cfg;
      hdr_base_q[0]  <= '0;
      hdr_base_q[1]  <= HdrAddrW'(cfg_ring.hdr_size[0]);
      hdr_base_q[2]  <= HdrAddrW'(cfg_ring.hdr_size[0] + cfg_ring.hdr_size[1]);
      row_base_q[0]  <= '0;
      row_base_q[1]  <= RowW'(data_size_cfg[0] >> 2);
      row_base_q[2]  <= RowW'((data_size_cfg[0] + data_size_cfg[1]) >> 2);
    end
  end

  // class queues
  assign commit_entry = '{
          hdr: wr_hdr.hdr,
          tlp_class: wr_hdr.tlp_class,
          hdr_4dw: wr_hdr.hdr_4dw,
          length_dw: wr_hdr.length_dw,
          data_slots: wr_hdr.data_slots,
          data_ptr: commit_tail[wr_hdr.tlp_class],
          stamp: posted_committed_q,
          ro: wr_hdr.ro,
          ido: wr_hdr.ido,
          ido_hash: wr_hdr.ido_hash,
          trk_idx: wr_hdr.trk_idx,
          trk_live: wr_hdr.trk_live,
          local_cpl: wr_hdr.local_cpl
      };
  assign ram_rd_entry = hdr_entry_t'(hdr_ram_rd_data);

  for (genvar c = 0; c < NumClasses; c++) begin : g_queue
    assign queue_write[c]   = wr_data_valid && (wr_data_class == ClassW'(c));
    assign queue_commit[c]  = wr_hdr_valid && (wr_hdr.tlp_class == ClassW'(c));
    assign queue_release[c] = rd_release && (rd_release_class == ClassW'(c));
    assign queue_close[c]   = wr_close && (open_class_q == ClassW'(c));
    assign queue_nullify[c] = wr_nullify && (open_class_q == ClassW'(c));

    lbn_order_queue #(
        .TLP_CLASS(tlp_class_e'(c)),
        .RO_EN    (RO_EN),
        .IDO_EN   (IDO_EN),
        .PREFETCH (PREFETCH)
    ) u_queue (
        .clk           (clk),
        .rst_n         (rst_n),
        .clear         (apply),
        .flush         (flush),
        .flush_all     (flush_all),
        .hdr_size      (hdr_size_q[c]),
        .data_size     (data_size_q[c]),
        .data_write    (queue_write[c]),
        .data_count    (wr_data_count),
        .commit        (queue_commit[c]),
        .commit_open   (wr_hdr_open),
        .commit_slots  (wr_hdr.data_slots),
        .commit_entry  (commit_entry),
        .abort_write   (wr_abort),
        .open_close    (queue_close[c]),
        .open_nullify  (queue_nullify[c]),
        .open_pop      (queue_open_pop[c]),
        .open_discard  (queue_open_discard[c]),
        .open_written  (queue_open_written[c]),
        .spec_tail     (spec_tail[c]),
        .commit_tail   (commit_tail[c]),
        .hdr_wr_ptr    (hdr_wr_ptr[c]),
        .free_hdr      (free_hdr[c]),
        .free_data     (free_data[c]),
        .busy          (queue_busy[c]),
        .release_valid (queue_release[c]),
        .release_hdrs  (rd_release_hdrs),
        .release_slots (rd_release_slots),
        .ram_rd_req    (ram_rd_req[c]),
        .ram_rd_ptr    (ram_rd_ptr[c]),
        .ram_rd_grant  (ram_rd_grant[c]),
        .ram_rd_entry  (ram_rd_entry),
        .head_valid    (rd_head_valid[c]),
        .head_eligible (rd_head_eligible[c]),
        .head_complete (rd_head_complete[c]),
        .head          (rd_head[c]),
        .next_valid    (rd_next_valid[c]),
        .next_eligible (rd_next_eligible[c]),
        .next          (rd_next[c]),
        .pop           (rd_pop[c]),
        .hold_slots    (rd_hold_slots[c]),
        .pop_slots     (rd_pop_slots[c]),
        .posted_popped (posted_popped_view),
        .posted_pending(posted_pending),
        .ido_clear     (ido_clear)
    );
  end

  assign empty = !(|queue_busy);

  // the TLP being written and the last one popped before its end
  // A pop and an end in the same cycle leave the popped TLP closed or nullified, never writing.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_writing_q   <= 1'b0;
      open_nullified_q <= 1'b0;
    end else if (apply) begin
      open_writing_q   <= 1'b0;
      open_nullified_q <= 1'b0;
    end else if (flush) begin
      open_writing_q   <= 1'b0;
      open_nullified_q <= open_nullified_q || open_writing_q || (queue_open_pop != '0);
    end else if (queue_open_pop != '0) begin
      open_writing_q   <= !wr_close && !wr_nullify;
      open_nullified_q <= wr_nullify;
    end else if (open_writing_q && (wr_close || wr_nullify)) begin
      open_writing_q   <= 1'b0;
      open_nullified_q <= wr_nullify;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_hdr_valid && wr_hdr_open) begin
      open_class_q <= wr_hdr.tlp_class;
      open_hash_q  <= wr_hdr.ido_hash;
    end
  end

  // With a registered pop the reader sees the grant in the cycle of the pop, so an open pop
  // shows as writing at once. The arbiter grants no open TLP in the cycle of its end.
  if (POP_REGISTERED) begin : g_open_view
    assign rd_open_writing   = open_writing_q || (queue_open_pop != '0);
    assign rd_open_nullified = open_nullified_q && (queue_open_pop == '0);
  end else begin : g_open_flags
    assign rd_open_writing   = open_writing_q;
    assign rd_open_nullified = open_nullified_q;
  end
  assign rd_open_written = queue_open_written[open_class_q];
  assign wr_discarded = |queue_open_discard;
  assign posted_discard = queue_open_discard[CLASS_P];

  // posted counts for stamps
  assign posted_commit = queue_commit[CLASS_P];
  assign posted_pop = rd_pop[CLASS_P];
  assign posted_popped_view = POP_REGISTERED ? posted_popped_q + StampW'(posted_pop) :
                                               posted_popped_q;
  assign posted_pending = posted_committed_q - posted_popped_view;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      posted_committed_q <= '0;
      posted_popped_q    <= '0;
    end else if (clear) begin
      posted_committed_q <= '0;
      posted_popped_q    <= '0;
    end else begin
      if (posted_commit) begin
        posted_committed_q <= posted_committed_q + 1'b1;
      end else if (posted_discard) begin
        posted_committed_q <= posted_committed_q - 1'b1;
      end
      if (posted_pop) begin
        posted_popped_q <= posted_popped_q + 1'b1;
      end
    end
  end

  // ido filter
  if (IDO_EN) begin : g_ido
    logic [NumHashes-1:0][RingHdrW-1:0] pending_q;

    for (genvar k = 0; k < NumHashes; k++) begin : g_hash
      logic up;
      logic down;

      logic gone;

      assign up   = posted_commit && (wr_hdr.ido_hash == IdoHashW'(k));
      assign down = posted_pop && (rd_head[CLASS_P].ido_hash == IdoHashW'(k));
      assign gone = posted_discard && (open_hash_q == IdoHashW'(k));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pending_q[k] <= '0;
        end else if (clear) begin
          pending_q[k] <= '0;
        end else if (up || down || gone) begin
          pending_q[k] <= pending_q[k] + RingHdrW'(up) - RingHdrW'(down) - RingHdrW'(gone);
        end
      end

      if (POP_REGISTERED) begin : g_fold
        assign ido_clear[k] = (pending_q[k] == RingHdrW'(down));
      end else begin : g_plain
        assign ido_clear[k] = (pending_q[k] == '0);
      end
    end
  end else begin : g_no_ido
    assign ido_clear = '0;
  end

  // header ram
  // The read port goes round robin over the queues that still have room to prefetch.
  always_comb begin
    ram_rd_grant = '0;
    for (int i = NumClasses - 1; i >= 0; i--) begin
      if (ram_rd_req[i] && read_turn_q[i]) begin
        ram_rd_grant = '0;
        ram_rd_grant[i] = 1'b1;
      end
    end
    if (ram_rd_grant == '0) begin
      for (int i = NumClasses - 1; i >= 0; i--) begin
        if (ram_rd_req[i]) begin
          ram_rd_grant = '0;
          ram_rd_grant[i] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_turn_q <= '1;
    end else if (ram_rd_grant != '0) begin
      read_turn_q <= (read_turn_q & ~ram_rd_grant) == '0 ? ~ram_rd_grant :
                                                           read_turn_q & ~ram_rd_grant;
    end
  end

  always_comb begin
    hdr_ram_rd_addr = '0;
    for (int c = 0; c < NumClasses; c++) begin
      if (ram_rd_grant[c]) begin
        hdr_ram_rd_addr = hdr_base_q[c] + HdrAddrW'(ram_rd_ptr[c]);
      end
    end
  end

  assign hdr_ram_rd_en   = |ram_rd_grant;
  assign hdr_ram_wr_en   = wr_hdr_valid;
  assign hdr_ram_wr_addr = hdr_base_q[wr_hdr.tlp_class] + HdrAddrW'(hdr_wr_ptr[wr_hdr.tlp_class]);

  lbn_ram_1r1w #(
      .DEPTH(HDR_DEPTH),
      .WIDTH(EntryW)
  ) u_hdr_ram (
      .wr_clk (clk),
      .wr_en  (hdr_ram_wr_en),
      .wr_addr(hdr_ram_wr_addr),
      .wr_data(commit_entry),
      .wr_mask('1),
      .rd_clk (clk),
      .rd_en  (hdr_ram_rd_en),
      .rd_addr(hdr_ram_rd_addr),
      .rd_data(hdr_ram_rd_data)
  );

  // data write, slot i of the beat lands in bank (tail + i) mod 4
  always_comb begin
    logic [BeatIdxW-1:0] lane;
    logic [RowW-1:0] row;
    logic [RowW-1:0] rows;
    logic [BeatIdxW-1:0] slot;
    logic [RowW:0] row_sum;

    lane = spec_tail[wr_data_class][BeatIdxW-1:0];
    row  = RowW'(spec_tail[wr_data_class] >> BeatIdxW);
    rows = RowW'(data_size_q[wr_data_class] >> BeatIdxW);
    for (int j = 0; j < BeatSlots; j++) begin
      slot = BeatIdxW'(j) - lane;
      write_slots[j] = wr_data[SlotW*slot+:SlotW];
      bank_wr_en[j] = wr_data_valid && ({1'b0, slot} < wr_data_count);
      row_sum = {1'b0, row} + (RowW + 1)'(BeatIdxW'(j) < lane);
      if (row_sum == {1'b0, rows}) begin
        row_sum = '0;
      end
      bank_wr_row[j] = RowW'(row_sum) + row_base_q[wr_data_class];
    end
  end

  assign bank_wr_data = write_slots;

  // data read, request registered then banks read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_s1_q <= 1'b0;
      read_s2_q <= 1'b0;
    end else begin
      read_s1_q <= rd_data_req;
      read_s2_q <= read_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_data_req) begin
      read_class_s1_q <= rd_data_class;
      read_ptr_s1_q   <= rd_data_ptr;
      read_count_s1_q <= rd_data_count;
    end
    if (read_s1_q) begin
      read_lane_s2_q  <= read_index_s1[BeatIdxW-1:0];
      read_count_s2_q <= read_count_s1_q;
    end
  end

  // the reader may pass a pointer up to one TLP beyond the ring end
  assign read_wrap_s1 = {1'b0, read_ptr_s1_q};
  assign read_index_s1 = RingSlotW'((read_wrap_s1 >= data_size_q[read_class_s1_q]) ?
                                    read_wrap_s1 - data_size_q[read_class_s1_q] : read_wrap_s1);

  always_comb begin
    logic [BeatIdxW-1:0] lane;
    logic [RowW-1:0] row;
    logic [RowW-1:0] rows;
    logic [RowW:0] row_sum;

    lane = read_index_s1[BeatIdxW-1:0];
    row  = RowW'(read_index_s1 >> BeatIdxW);
    rows = RowW'(data_size_q[read_class_s1_q] >> BeatIdxW);
    for (int j = 0; j < BeatSlots; j++) begin
      row_sum = {1'b0, row} + (RowW + 1)'(BeatIdxW'(j) < lane);
      if (row_sum == {1'b0, rows}) begin
        row_sum = '0;
      end
      bank_rd_row[j] = RowW'(row_sum) + row_base_q[read_class_s1_q];
    end
  end

  for (genvar j = 0; j < BeatSlots; j++) begin : g_bank
    lbn_ram_1r1w #(
        .DEPTH(BankDepth),
        .WIDTH(SlotW)
    ) u_data_ram (
        .wr_clk (clk),
        .wr_en  (bank_wr_en[j]),
        .wr_addr(bank_wr_row[j]),
        .wr_data(bank_wr_data[j]),
        .wr_mask('1),
        .rd_clk (clk),
        .rd_en  (read_s1_q),
        .rd_addr(bank_rd_row[j]),
        .rd_data(bank_rd_data[j])
    );
  end

  // rotate bank outputs into request order, slots past the count read as zero
  always_comb begin
    logic [BeatIdxW-1:0] bank;
    for (int i = 0; i < BeatSlots; i++) begin
      bank = read_lane_s2_q + BeatIdxW'(i);
      rd_data[SlotW*i+:SlotW] = (3'(i) < read_count_s2_q) ? bank_rd_data[bank] : '0;
    end
  end

  assign rd_data_valid = read_s2_q;

  // release report
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_valid <= 1'b0;
    end else begin
      rel_valid <= rd_release;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_release) begin
      rel_hdrs  <= rd_release_hdrs;
      rel_class <= rd_release_class;
      rel_slots <= rd_release_slots;
    end
  end

endmodule
