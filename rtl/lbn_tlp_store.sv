module lbn_tlp_store
  import lbn_pkg::*;
#(
    parameter int HDR_DEPTH = IngHdrDepth,
    parameter int DATA_SLOTS = IngDataSlots,
    parameter bit RO_EN = RoEnDefault,
    parameter bit IDO_EN = IdoEnDefault
) (
    input logic clk,
    input logic rst_n,

    // partition
    input ring_cfg_t cfg_ring,
    input logic      cfg_apply,
    input logic      flush,

    // write
    input  logic                                      wr_data_valid,
    input  logic       [    ClassW-1:0]               wr_data_class,
    input  logic       [           2:0]               wr_data_count,
    input  logic       [     BeatW-1:0]               wr_data,
    input  logic                                      wr_hdr_valid,
    input  hdr_entry_t                                wr_hdr,
    input  logic                                      wr_abort,
    output logic       [NumClasses-1:0][RingHdrW-1:0] free_hdr,
    output logic       [NumClasses-1:0][ RingSlotW:0] free_data,

    // heads
    output logic       [NumClasses-1:0]                 rd_head_valid,
    output logic       [NumClasses-1:0]                 rd_head_eligible,
    output hdr_entry_t [NumClasses-1:0]                 rd_head,
    input  logic       [NumClasses-1:0]                 rd_pop,
    output logic       [NumClasses-1:0][DataSlotsW-1:0] rd_hold_slots,
    output logic       [NumClasses-1:0][DataSlotsW-1:0] rd_pop_slots,

    // data read
    input  logic                 rd_data_req,
    input  logic [   ClassW-1:0] rd_data_class,
    input  logic [RingSlotW-1:0] rd_data_ptr,
    input  logic [          2:0] rd_data_count,
    output logic                 rd_data_valid,
    output logic [    BeatW-1:0] rd_data,

    // release
    input  logic                  rd_release,
    input  logic [    ClassW-1:0] rd_release_class,
    input  logic [DataSlotsW-1:0] rd_release_slots,
    output logic                  rel_valid,
    output logic [    ClassW-1:0] rel_class,
    output logic [DataSlotsW-1:0] rel_slots,
    output logic                  empty
);

  // the second head has no reader here
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [NumClasses-1:0] next_valid;
  logic       [NumClasses-1:0] next_eligible;
  hdr_entry_t [NumClasses-1:0] next;
  logic       [NumClasses-1:0] head_complete;
  logic                        discarded;
  logic                        open_writing;
  logic                        open_nullified;
  logic       [DataSlotsW-1:0] open_written;
  logic       [           1:0] release_hdrs;
  /* verilator lint_on UNUSEDSIGNAL */

  // every TLP is committed whole here and released with its last slot

  lbn_tlp_store_core #(
      .HDR_DEPTH (HDR_DEPTH),
      .DATA_SLOTS(DATA_SLOTS),
      .RO_EN     (RO_EN),
      .IDO_EN    (IDO_EN),
      .PREFETCH  (2)
  ) u_core (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_ring         (cfg_ring),
      .cfg_apply        (cfg_apply),
      .flush            (flush),
      .flush_all        (1'b0),
      .wr_data_valid    (wr_data_valid),
      .wr_data_class    (wr_data_class),
      .wr_data_count    (wr_data_count),
      .wr_data          (wr_data),
      .wr_hdr_valid     (wr_hdr_valid),
      .wr_hdr           (wr_hdr),
      .wr_abort         (wr_abort),
      .wr_hdr_open      (1'b0),
      .wr_close         (1'b0),
      .wr_nullify       (1'b0),
      .wr_discarded     (discarded),
      .free_hdr         (free_hdr),
      .free_data        (free_data),
      .rd_head_valid    (rd_head_valid),
      .rd_head_eligible (rd_head_eligible),
      .rd_head_complete (head_complete),
      .rd_head          (rd_head),
      .rd_next_valid    (next_valid),
      .rd_next_eligible (next_eligible),
      .rd_next          (next),
      .rd_pop           (rd_pop),
      .rd_pop_discard   (1'b0),
      .rd_hold_slots    (rd_hold_slots),
      .rd_pop_slots     (rd_pop_slots),
      .rd_open_writing  (open_writing),
      .rd_open_nullified(open_nullified),
      .rd_open_written  (open_written),
      .rd_data_req      (rd_data_req),
      .rd_data_class    (rd_data_class),
      .rd_data_ptr      (rd_data_ptr),
      .rd_data_count    (rd_data_count),
      .rd_data_valid    (rd_data_valid),
      .rd_data          (rd_data),
      .rd_release       (rd_release),
      .rd_release_hdrs  (2'd1),
      .rd_release_class (rd_release_class),
      .rd_release_slots (rd_release_slots),
      .rel_valid        (rel_valid),
      .rel_hdrs         (release_hdrs),
      .rel_class        (rel_class),
      .rel_slots        (rel_slots),
      .empty            (empty)
  );

endmodule
