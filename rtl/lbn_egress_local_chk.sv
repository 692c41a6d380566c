module lbn_egress_local_chk
  import lbn_pkg::*;
#(
    parameter int QUEUE_DEPTH = EgrHdrDepth,
    parameter int ENTRIES = TrkEntries,
    parameter int PARK_SLOTS = 1024,
    localparam int IdxW = $clog2(ENTRIES),
    localparam int CountW = RingHdrW + 2,
    localparam int ParkSlotW = $clog2(PARK_SLOTS),
    localparam int QueueCountW = $clog2(QUEUE_DEPTH) + 3
) (
    input logic                       clk,
    // the reset is sampled by the assertions and is asynchronous in the unit
    /* verilator lint_off SYNCASYNCNET */
    input logic                       rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic                       reinit,
    input logic                       ur_valid,
    input logic                       ur_ready,
    input logic                       ca_valid,
    input logic                       ca_ready,
    input logic     [       IdxW-1:0] ca_idx,
    input logic                       ca_follows,
    input logic                       far_hdr_write,
    input logic                       cpl_write,
    input logic     [       IdxW-1:0] cpl_write_idx,
    input logic                       cpl_write_live,
    input logic                       cpl_pop,
    input logic                       direct_valid,
    // only the upper dw of a head is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input tlp_hdr_t                   direct_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       direct_pop,
    input logic                       released_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input tlp_hdr_t                   released_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       released_pop,
    input logic     [     CountW-1:0] count,
    input logic                       empty,
    input logic                       valid_s1_q,
    input logic                       park_s1,
    input logic     [  ParkSlotW-1:0] park_slot_s1,
    input logic                       direct_push_s1,
    input logic     [ PARK_SLOTS-1:0] slot_valid_q,
    input logic                       release_q,
    input logic     [     CountW-1:0] parked_q,
    input logic     [QueueCountW-1:0] direct_count,
    input logic     [QueueCountW-1:0] released_count
);

  // first edge skipped, flops still hold their random start values
  /* verilator lint_off PROCASSINIT */
  bit clk_armed_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) clk_armed_q <= 1'b1;

  logic take_ca;

  assign take_ca = ca_valid && ca_ready;

  // ring sequences and per-entry records counted again from the ports
  int unsigned wr_seq_q;
  int unsigned rd_seq_q;
  bit rec_valid_q[ENTRIES];
  int unsigned rec_seq_q[ENTRIES];
  bit abort_s1_q;
  bit rec_valid_s1_q;
  int unsigned rec_seq_s1_q;
  int unsigned slot_seq_q[PARK_SLOTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_seq_q <= 0;
      rd_seq_q <= 0;
      for (int e = 0; e < ENTRIES; e++) begin
        rec_valid_q[e] <= 1'b0;
      end
    end else begin
      if (reinit) begin
        wr_seq_q <= 0;
        rd_seq_q <= 0;
        for (int e = 0; e < ENTRIES; e++) begin
          rec_valid_q[e] <= 1'b0;
        end
      end else begin
        wr_seq_q <= wr_seq_q + (cpl_write ? 1 : 0);
        rd_seq_q <= rd_seq_q + (cpl_pop ? 1 : 0);
        if (cpl_write && cpl_write_live) begin
          rec_valid_q[cpl_write_idx] <= 1'b1;
          rec_seq_q[cpl_write_idx]   <= wr_seq_q;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    abort_s1_q <= take_ca;
    rec_valid_s1_q <= rec_valid_q[ca_idx] && ca_follows && !reinit;
    rec_seq_s1_q <= rec_seq_q[ca_idx];
    if (park_s1) begin
      slot_seq_q[park_slot_s1] <= rec_seq_s1_q;
    end
  end

  // inputs as the unit expects them
  a_cpl_write_is_far :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) cpl_write |-> far_hdr_write);

  a_direct_pop_valid :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) direct_pop |-> direct_valid);

  a_released_pop_valid :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      released_pop |-> released_valid);

  // takes
  a_take_not_over_far_write :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      far_hdr_write |-> !ur_ready && !ca_ready);

  // a ready is the take itself
  a_ur_ready_valid :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) ur_ready |-> ur_valid);

  a_ca_ready_valid :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) ca_ready |-> ca_valid);

  a_one_take :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) !(ur_ready && ca_ready));

  // queues
  a_direct_not_full :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      direct_push_s1 |-> direct_count < QueueCountW'(QUEUE_DEPTH));

  a_released_not_full :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      release_q |-> released_count < QueueCountW'(QUEUE_DEPTH));

  a_direct_upper_zero :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      direct_valid |-> direct_hdr[HdrW-1:96] == '0);

  a_released_upper_zero :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      released_valid |-> released_hdr[HdrW-1:96] == '0);

  // stage 1 goes to exactly one place, and parks only behind a completion still in the ring
  a_park_rule :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      valid_s1_q |-> park_s1 == (abort_s1_q && rec_valid_s1_q && !reinit
      && (int'(rec_seq_s1_q - rd_seq_q - (cpl_pop ? 1 : 0)) >= 0)));

  a_park_or_direct :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      (park_s1 || direct_push_s1) == valid_s1_q && !(park_s1 && direct_push_s1));

  // park slots
  a_park_slot :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      park_s1 |-> park_slot_s1 == ParkSlotW'(rec_seq_s1_q));

  a_park_free_slot :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      park_s1 |-> !slot_valid_q[park_slot_s1]);

  a_parked_count :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) int'(parked_q) == $countones(
      slot_valid_q
  ));

  a_release_exact :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) $past(
      rst_n
  ) |-> release_q == $past(
      cpl_pop && slot_valid_q[ParkSlotW'(rd_seq_q)]
  ));

  a_release_seq :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      cpl_pop && slot_valid_q[ParkSlotW'(rd_seq_q)] |-> slot_seq_q[ParkSlotW'(rd_seq_q)] == rd_seq_q);

  // held count
  a_count :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      int'(count) == int'(valid_s1_q) + int'(direct_count) + int'(released_count)
      + int'(parked_q) + int'(release_q));

  a_empty :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) empty == (count == '0));

  // the ring is empty again after a reinit, so no pop can be owed to a parked abort
  a_reinit_unparks :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      reinit |=> parked_q == '0 && slot_valid_q == '0);

endmodule

bind lbn_egress_local lbn_egress_local_chk #(
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .ENTRIES    (ENTRIES),
    .PARK_SLOTS (PARK_SLOTS)
) u_chk (.*);
