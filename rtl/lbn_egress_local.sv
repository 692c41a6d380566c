module lbn_egress_local
  import lbn_pkg::*;
#(
    parameter int QUEUE_DEPTH = EgrHdrDepth,
    parameter int ENTRIES = TrkEntries,
    parameter int PARK_SLOTS = 1024,
    localparam int IdxW = $clog2(ENTRIES),
    localparam int CountW = RingHdrW + 2
) (
    input logic clk,
    input logic rst_n,
    input logic reinit,

    // locally made completions, headers without data keep their upper dw at zero
    input  logic                ur_valid,
    output logic                ur_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  tlp_hdr_t            ur_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                ca_valid,
    output logic                ca_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  tlp_hdr_t            ca_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [IdxW-1:0] ca_idx,
    input  logic                ca_follows,

    // far header writes and the Cpl ring
    input logic            far_hdr_write,
    input logic            cpl_write,
    input logic [IdxW-1:0] cpl_write_idx,
    input logic            cpl_write_live,
    input logic            cpl_pop,

    // heads
    output logic     direct_valid,
    output tlp_hdr_t direct_hdr,
    input  logic     direct_pop,
    output logic     released_valid,
    output tlp_hdr_t released_hdr,
    input  logic     released_pop,

    output logic [CountW-1:0] count,
    output logic              empty
);

  localparam int RingSeqW = 32;
  localparam int LocalW = 96;
  localparam int ParkSlotW = $clog2(PARK_SLOTS);
  localparam int QueueCountW = $clog2(QUEUE_DEPTH) + 3;

  typedef logic [RingSeqW-1:0] seq_t;
  typedef logic [LocalW-1:0] local_hdr_t;

  typedef struct packed {
    logic       is_abort;
    local_hdr_t hdr;
  } take_t;

  // ring sequence numbers
  seq_t wr_seq_q;
  seq_t rd_seq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_seq_q <= '0;
      rd_seq_q <= '0;
    end else if (reinit) begin
      wr_seq_q <= '0;
      rd_seq_q <= '0;
    end else begin
      if (cpl_write) begin
        wr_seq_q <= wr_seq_q + 1'b1;
      end
      if (cpl_pop) begin
        rd_seq_q <= rd_seq_q + 1'b1;
      end
    end
  end

  // Last far completion per tracker entry. A record is never cleared when its entry is reused,
  // because an abort uses it only when its own request matched a completion, whose write then
  // replaced the record of the entry's earlier request.
  logic [ENTRIES-1:0] rec_valid_q;
  logic record;
  logic take_ur;
  logic take_ca;
  seq_t rec_seq_s1;

  assign record = cpl_write && cpl_write_live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid_q <= '0;
    end else if (reinit) begin
      rec_valid_q <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (record && (cpl_write_idx == IdxW'(e))) begin
          rec_valid_q[e] <= 1'b1;
        end
      end
    end
  end

  lbn_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(RingSeqW)
  ) u_rec_seq (
      .wr_clk (clk),
      .wr_en  (record),
      .wr_addr(cpl_write_idx),
      .wr_data(wr_seq_q),
      .wr_mask({RingSeqW{1'b1}}),
      .rd_clk (clk),
      .rd_en  (take_ca),
      .rd_addr(ca_idx),
      .rd_data(rec_seq_s1)
  );

  // take, one a cycle, alternating when both wait
  logic ur_turn_q;
  logic direct_room_q;
  logic take_free;

  assign take_free = !far_hdr_write && direct_room_q;
  assign take_ur   = take_free && ur_valid && (ur_turn_q || !ca_valid);
  assign take_ca   = take_free && ca_valid && !take_ur;
  assign ur_ready  = take_ur;
  assign ca_ready  = take_ca;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ur_turn_q <= 1'b0;
    end else if (take_ur || take_ca) begin
      ur_turn_q <= !take_ur;
    end
  end

  // stage 1
  logic  valid_s1_q;
  logic  rec_valid_s1_q;
  take_t take_s1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
    end else begin
      valid_s1_q <= take_ur || take_ca;
    end
  end

  always_ff @(posedge clk) begin
    if (take_ur) begin
      take_s1_q.is_abort <= 1'b0;
      take_s1_q.hdr <= ur_hdr[LocalW-1:0];
    end else if (take_ca) begin
      take_s1_q.is_abort <= 1'b1;
      take_s1_q.hdr <= ca_hdr[LocalW-1:0];
      // a reinit clears the records and restarts the sequences under an abort taken with it
      rec_valid_s1_q <= rec_valid_q[ca_idx] && ca_follows && !reinit;
    end
  end

  // Both differences are formed before the pop is known, because the pop comes late from the
  // pick. The sum with the inverted count is the difference less one.
  seq_t wait_diff_s1;
  seq_t wait_diff_pop_s1;
  logic waiting_s1;
  logic park_s1;
  logic direct_push_s1;
  logic [ParkSlotW-1:0] park_slot_s1;

  assign wait_diff_s1 = rec_seq_s1 - rd_seq_q;
  assign wait_diff_pop_s1 = rec_seq_s1 + ~rd_seq_q;
  assign waiting_s1 = cpl_pop ? !wait_diff_pop_s1[RingSeqW-1] : !wait_diff_s1[RingSeqW-1];
  assign park_s1 = valid_s1_q && take_s1_q.is_abort && rec_valid_s1_q && waiting_s1 && !reinit;
  assign direct_push_s1 = valid_s1_q && !park_s1;
  assign park_slot_s1 = rec_seq_s1[ParkSlotW-1:0];

  // park slots, keyed by the gating sequence
  logic [PARK_SLOTS-1:0] slot_valid_q;
  logic [ParkSlotW-1:0] pop_slot;
  logic release_hit;
  logic release_q;
  local_hdr_t park_rd_data;

  assign pop_slot = rd_seq_q[ParkSlotW-1:0];
  assign release_hit = cpl_pop && slot_valid_q[pop_slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
    end else if (reinit) begin
      slot_valid_q <= '0;
    end else begin
      for (int s = 0; s < PARK_SLOTS; s++) begin
        if (park_s1 && (park_slot_s1 == ParkSlotW'(s))) begin
          slot_valid_q[s] <= 1'b1;
        end else if (release_hit && (pop_slot == ParkSlotW'(s))) begin
          slot_valid_q[s] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q <= 1'b0;
    end else begin
      release_q <= release_hit;
    end
  end

  lbn_ram_1r1w #(
      .DEPTH(PARK_SLOTS),
      .WIDTH(LocalW)
  ) u_park (
      .wr_clk (clk),
      .wr_en  (park_s1),
      .wr_addr(park_slot_s1),
      .wr_data(take_s1_q.hdr),
      .wr_mask({LocalW{1'b1}}),
      .rd_clk (clk),
      .rd_en  (release_hit),
      .rd_addr(pop_slot),
      .rd_data(park_rd_data)
  );

  // queues
  logic direct_ready;
  local_hdr_t direct_data;
  logic released_ready;
  local_hdr_t released_data;
  // The second head and the write ready have no reader here, because the room is counted ahead.
  // The counts are read by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [QueueCountW-1:0] direct_count;
  logic [QueueCountW-1:0] released_count;
  logic direct_next_valid;
  local_hdr_t direct_next_data;
  logic released_next_valid;
  local_hdr_t released_next_data;
  logic direct_wr_ready;
  logic released_wr_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  lbn_ram_fifo #(
      .WIDTH(LocalW),
      .DEPTH(QUEUE_DEPTH)
  ) u_direct (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_valid     (direct_push_s1),
      .wr_ready     (direct_wr_ready),
      .wr_data      (take_s1_q.hdr),
      .rd_valid     (direct_valid),
      .rd_ready     (direct_ready),
      .rd_data      (direct_data),
      .rd_next_valid(direct_next_valid),
      .rd_next_data (direct_next_data),
      .count        (direct_count)
  );

  lbn_ram_fifo #(
      .WIDTH(LocalW),
      .DEPTH(QUEUE_DEPTH)
  ) u_released (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_valid     (release_q),
      .wr_ready     (released_wr_ready),
      .wr_data      (park_rd_data),
      .rd_valid     (released_valid),
      .rd_ready     (released_ready),
      .rd_data      (released_data),
      .rd_next_valid(released_next_valid),
      .rd_next_data (released_next_data),
      .count        (released_count)
  );

  assign direct_ready = direct_pop;
  assign released_ready = released_pop;
  assign direct_hdr = HdrW'(direct_data);
  assign released_hdr = HdrW'(released_data);

  // direct room, stage 1 counted as if it goes direct
  localparam int HeldW = $clog2(QUEUE_DEPTH + 1) + 1;

  logic [HeldW-1:0] direct_held_q;
  logic [HeldW-1:0] direct_held_next;
  logic direct_leave;

  assign direct_leave = direct_pop && direct_valid;
  assign direct_held_next = direct_held_q + HeldW'(take_ur || take_ca) - HeldW'(direct_leave)
      - HeldW'(park_s1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      direct_held_q <= '0;
      direct_room_q <= 1'b1;
    end else begin
      direct_held_q <= direct_held_next;
      direct_room_q <= direct_held_next < HeldW'(QUEUE_DEPTH);
    end
  end

  // held count
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_next;
  logic [CountW-1:0] parked_q;
  logic empty_q;

  // A reinit in a flush empties the ring under the parked aborts, which are then dropped. The
  // queued ones still leave through the flush.
  assign count_next = count_q + CountW'(take_ur || take_ca) - CountW'(direct_leave)
      - CountW'(released_pop && released_valid) - (reinit ? parked_q : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q  <= '0;
      empty_q  <= 1'b1;
      parked_q <= '0;
    end else begin
      count_q  <= count_next;
      empty_q  <= count_next == '0;
      parked_q <= reinit ? '0 : parked_q + CountW'(park_s1) - CountW'(release_hit);
    end
  end

  assign count = count_q;
  assign empty = empty_q;

endmodule
