module lbn_order_queue
  import lbn_pkg::*;
#(
    parameter tlp_class_e TLP_CLASS = CLASS_P,
    parameter bit RO_EN = RoEnDefault,
    parameter bit IDO_EN = IdoEnDefault,
    parameter int PREFETCH = 2
) (
    input logic clk,
    input logic rst_n,

    // partition
    input logic                clear,
    input logic                flush,
    input logic                flush_all,
    input logic [RingHdrW-1:0] hdr_size,
    input logic [ RingSlotW:0] data_size,

    // write side
    input  logic                        data_write,
    input  logic       [           2:0] data_count,
    input  logic                        commit,
    input  logic                        commit_open,
    input  logic       [DataSlotsW-1:0] commit_slots,
    input  hdr_entry_t                  commit_entry,
    input  logic                        abort_write,
    input  logic                        open_close,
    input  logic                        open_nullify,
    output logic                        open_pop,
    output logic                        open_discard,
    output logic       [DataSlotsW-1:0] open_written,
    output logic       [ RingSlotW-1:0] spec_tail,
    output logic       [ RingSlotW-1:0] commit_tail,
    output logic       [  RingHdrW-1:0] hdr_wr_ptr,
    output logic       [  RingHdrW-1:0] free_hdr,
    output logic       [   RingSlotW:0] free_data,
    output logic                        busy,

    // release
    input logic                  release_valid,
    input logic [           1:0] release_hdrs,
    input logic [DataSlotsW-1:0] release_slots,

    // header ram read
    output logic                      ram_rd_req,
    output logic       [RingHdrW-1:0] ram_rd_ptr,
    input  logic                      ram_rd_grant,
    input  hdr_entry_t                ram_rd_entry,

    // head
    output logic       head_valid,
    output logic       head_eligible,
    output logic       head_complete,
    output hdr_entry_t head,
    output logic       next_valid,
    output logic       next_eligible,
    output hdr_entry_t next,
    input  logic       pop,

    // data slots of the head in the next cycle, without and with a pop
    output logic [DataSlotsW-1:0] hold_slots,
    output logic [DataSlotsW-1:0] pop_slots,

    // ordering state of the store
    input logic [       StampW-1:0] posted_popped,
    input logic [       StampW-1:0] posted_pending,
    input logic [(1<<IdoHashW)-1:0] ido_clear
);

  localparam int PrefetchDepth = PREFETCH;
  localparam int CountW = $clog2(PREFETCH + 1);

  logic       [ RingSlotW-1:0] spec_tail_q;
  logic       [ RingSlotW-1:0] commit_tail_q;
  logic       [   RingSlotW:0] spec_count_q;
  logic       [   RingSlotW:0] data_used_q;
  logic       [  RingHdrW-1:0] hdr_wr_q;
  logic       [  RingHdrW-1:0] hdr_rd_q;
  logic       [  RingHdrW-1:0] hdr_used_q;
  logic       [  RingHdrW-1:0] unread_q;
  hdr_entry_t                  buffer_q         [PrefetchDepth];
  logic       [    CountW-1:0] buffer_count_q;
  logic                        inflight_q;
  logic                        ordered_q;
  logic                        open_q;
  logic                        open_popped_q;
  logic       [DataSlotsW-1:0] open_slots_q;
  logic       [DataSlotsW-1:0] open_written_q;
  logic                        open_at_head;
  logic                        pre_write;
  logic       [   RingSlotW:0] uncommit_diff;
  logic       [ RingSlotW-1:0] uncommit_tail;
  logic                        drop_push;
  logic       [  RingHdrW-1:0] out_hdr_q;
  logic       [   RingSlotW:0] out_slots_q;
  logic       [  RingHdrW-1:0] pop_hdr_q;
  logic       [ RingSlotW-1:0] pop_data_q;
  logic       [  RingHdrW-1:0] out_hdr_next;
  logic       [   RingSlotW:0] out_slots_next;
  logic       [  RingHdrW-1:0] pop_hdr_next;
  logic       [ RingSlotW-1:0] pop_data_next;
  logic       [   RingSlotW:0] pop_data_sum;

  logic       [   RingSlotW:0] spec_sum;
  logic       [   RingSlotW:0] commit_sum;
  logic       [ RingSlotW-1:0] spec_tail_next;
  logic       [ RingSlotW-1:0] commit_tail_next;
  logic       [   RingSlotW:0] spec_added;
  logic       [   RingSlotW:0] spec_committed;
  logic       [   RingSlotW:0] spec_left;
  logic                        issue;
  logic                        prefetch_room;
  logic                        bypass;
  logic                        push;
  hdr_entry_t                  push_entry;
  logic       [    CountW-1:0] count_after_pop;
  logic       [    StampW-1:0] stamp_distance;
  logic                        order_ok;
  logic                        ro_ok;
  logic                        ido_ok;
  logic       [    StampW-1:0] next_distance;
  logic                        next_order_ok;
  logic                        next_ro_ok;
  logic                        next_ido_ok;

  function automatic logic [RingHdrW-1:0] hdr_prev(input logic [RingHdrW-1:0] ptr,
                                                   input logic [RingHdrW-1:0] size);
    return (ptr == '0) ? size - 1'b1 : ptr - 1'b1;
  endfunction

  function automatic logic [RingHdrW-1:0] hdr_next(input logic [RingHdrW-1:0] ptr,
                                                   input logic [RingHdrW-1:0] size);
    return (ptr + 1'b1 == size) ? '0 : ptr + 1'b1;
  endfunction

  // popped and not yet released, kept through a flush because the reader still releases them
  // The pop selects after the adders, because in the egress it carries the late port handshake.
  logic [RingHdrW-1:0] out_hdr_kept;
  logic [ RingSlotW:0] out_slots_kept;

  assign out_hdr_kept = out_hdr_q - (release_valid ? RingHdrW'(release_hdrs) : '0);
  assign out_slots_kept = out_slots_q - (release_valid ? (RingSlotW + 1)'(release_slots) : '0);
  assign out_hdr_next = pop ? out_hdr_kept + 1'b1 : out_hdr_kept;
  assign out_slots_next = pop ? out_slots_kept + (RingSlotW + 1)'(head.data_slots) : out_slots_kept;
  assign pop_hdr_next = pop ? hdr_next(pop_hdr_q, hdr_size) : pop_hdr_q;
  assign pop_data_sum = {1'b0, head.data_ptr} + (RingSlotW + 1)'(head.data_slots);
  assign pop_data_next = !pop ? pop_data_q : RingSlotW'((pop_data_sum >= data_size) ?
                                                        pop_data_sum - data_size : pop_data_sum);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_hdr_q   <= '0;
      out_slots_q <= '0;
      pop_hdr_q   <= '0;
      pop_data_q  <= '0;
    end else if (clear) begin
      out_hdr_q   <= '0;
      out_slots_q <= '0;
      pop_hdr_q   <= '0;
      pop_data_q  <= '0;
    end else begin
      out_hdr_q   <= flush_all ? '0 : out_hdr_next;
      out_slots_q <= flush_all ? '0 : out_slots_next;
      pop_hdr_q   <= pop_hdr_next;
      pop_data_q  <= pop_data_next;
    end
  end

  // data ring pointers
  // Writes up to the commit are speculative. A commit with more data to come allocates the whole
  // TLP at once, and its later writes fill that allocation behind the committed tail.
  assign pre_write = data_write && !open_q;
  assign spec_sum = {1'b0, spec_tail_q} + (RingSlotW + 1)'(data_write ? data_count : 3'd0);
  assign commit_sum = {1'b0, commit_tail_q} + (RingSlotW + 1)'(commit ? commit_slots : '0);
  assign spec_tail_next = RingSlotW'((spec_sum >= data_size) ? spec_sum - data_size : spec_sum);
  assign commit_tail_next = RingSlotW'((commit_sum >= data_size) ? commit_sum - data_size :
                                                                    commit_sum);

  assign spec_added = spec_count_q + (RingSlotW + 1)'(pre_write ? data_count : 3'd0);
  assign spec_committed = (RingSlotW + 1)'(commit ? commit_slots : '0);
  assign spec_left = (commit && commit_open) ? '0 : spec_added - spec_committed;

  // a nullified TLP that was never popped leaves the ring as if it had not been committed
  assign uncommit_diff = {1'b0, commit_tail_q} - (RingSlotW + 1)'(open_slots_q);
  assign uncommit_tail = RingSlotW'(uncommit_diff[RingSlotW] ? uncommit_diff + data_size :
                                                               uncommit_diff);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spec_tail_q   <= '0;
      commit_tail_q <= '0;
      spec_count_q  <= '0;
      data_used_q   <= '0;
    end else if (clear) begin
      spec_tail_q   <= '0;
      commit_tail_q <= '0;
      spec_count_q  <= '0;
      data_used_q   <= '0;
    end else if (flush || flush_all) begin
      spec_tail_q   <= pop_data_next;
      commit_tail_q <= pop_data_next;
      spec_count_q  <= '0;
      data_used_q   <= flush_all ? '0 : out_slots_next;
    end else if (open_discard) begin
      commit_tail_q <= uncommit_tail;
      spec_tail_q <= uncommit_tail;
      spec_count_q <= '0;
      data_used_q   <= data_used_q - (RingSlotW + 1)'(open_slots_q)
          - (RingSlotW + 1)'(release_valid ? release_slots : '0);
    end else if (data_write || commit || abort_write || release_valid || open_nullify) begin
      commit_tail_q <= commit_tail_next;
      spec_tail_q <= (abort_write || open_nullify) ? commit_tail_next : spec_tail_next;
      spec_count_q <= abort_write ? '0 : spec_left;
      data_used_q <= data_used_q + (RingSlotW + 1)'(pre_write ? data_count : 3'd0)
          + ((commit && commit_open) ? (RingSlotW + 1)'(commit_slots) - spec_added : '0)
          - (abort_write ? spec_left : '0)
          - (RingSlotW + 1)'(release_valid ? release_slots : '0);
    end
  end

  // the TLP still being written, always the last one committed
  assign open_at_head = open_q && !open_popped_q && (unread_q == '0) && !inflight_q
      && (buffer_count_q == CountW'(1));
  assign open_pop = pop && open_at_head;
  assign open_discard = open_nullify && open_q && !open_popped_q && !open_pop && !clear && !flush
      && !flush_all;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q         <= 1'b0;
      open_popped_q  <= 1'b0;
      open_slots_q   <= '0;
      open_written_q <= '0;
    end else if (clear || flush || flush_all) begin
      open_q         <= 1'b0;
      open_popped_q  <= 1'b0;
      open_written_q <= '0;
    end else if (commit && commit_open) begin
      open_q         <= 1'b1;
      open_popped_q  <= 1'b0;
      open_slots_q   <= commit_slots;
      open_written_q <= DataSlotsW'(spec_added);
    end else if (open_close || open_nullify) begin
      open_q        <= 1'b0;
      open_popped_q <= 1'b0;
    end else begin
      if (open_pop) begin
        open_popped_q <= 1'b1;
      end
      if (data_write && open_q) begin
        open_written_q <= open_written_q + DataSlotsW'(data_count);
      end
    end
  end

  assign open_written = open_written_q;

  assign spec_tail = spec_tail_q;
  assign commit_tail = commit_tail_q;
  assign free_data = data_size - data_used_q;

  // header ring pointers
  assign prefetch_room = ({1'b0, buffer_count_q} + (CountW + 1)'(inflight_q)) <
      (CountW + 1)'(PrefetchDepth);
  assign ram_rd_req = (unread_q != '0) && prefetch_room && !open_nullify;
  assign ram_rd_ptr = hdr_rd_q;
  assign issue = ram_rd_req && ram_rd_grant;
  assign bypass = commit && (unread_q == '0) && !inflight_q
      && ((buffer_count_q < CountW'(PrefetchDepth)) || pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_wr_q   <= '0;
      hdr_rd_q   <= '0;
      hdr_used_q <= '0;
      unread_q   <= '0;
      inflight_q <= 1'b0;
    end else if (clear) begin
      hdr_wr_q   <= '0;
      hdr_rd_q   <= '0;
      hdr_used_q <= '0;
      unread_q   <= '0;
      inflight_q <= 1'b0;
    end else if (flush || flush_all) begin
      hdr_wr_q   <= pop_hdr_next;
      hdr_rd_q   <= pop_hdr_next;
      hdr_used_q <= flush_all ? '0 : out_hdr_next;
      unread_q   <= '0;
      inflight_q <= 1'b0;
    end else begin
      inflight_q <= issue;
      if (commit) begin
        hdr_wr_q <= hdr_next(hdr_wr_q, hdr_size);
      end else if (open_discard) begin
        hdr_wr_q <= hdr_prev(hdr_wr_q, hdr_size);
      end
      if (issue || bypass) begin
        hdr_rd_q <= hdr_next(hdr_rd_q, hdr_size);
      end else if (open_discard && (unread_q == '0)) begin
        hdr_rd_q <= hdr_prev(hdr_rd_q, hdr_size);
      end
      if (commit || release_valid || open_discard) begin
        hdr_used_q <= hdr_used_q + RingHdrW'(commit)
            - (release_valid ? RingHdrW'(release_hdrs) : '0) - RingHdrW'(open_discard);
      end
      if ((commit && !bypass) || issue || (open_discard && (unread_q != '0))) begin
        unread_q <= unread_q + RingHdrW'(commit && !bypass) - RingHdrW'(issue)
            - RingHdrW'(open_discard && (unread_q != '0));
      end
    end
  end

  assign hdr_wr_ptr      = hdr_wr_q;
  assign free_hdr        = hdr_size - hdr_used_q;
  assign busy            = (hdr_used_q != '0) || (data_used_q != '0);

  // head prefetch
  assign drop_push       = open_discard && (unread_q == '0) && inflight_q;
  assign push            = (inflight_q && !drop_push) || bypass;
  assign push_entry      = inflight_q ? ram_rd_entry : commit_entry;
  assign count_after_pop = buffer_count_q - CountW'(pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_count_q <= '0;
    end else if (clear || flush || flush_all) begin
      buffer_count_q <= '0;
    end else if (push || pop || open_discard) begin
      buffer_count_q <= count_after_pop + CountW'(push)
          - CountW'(open_discard && (unread_q == '0) && !inflight_q);
    end
  end

  // the entries carry no control state, so they are not reset
  always_ff @(posedge clk) begin
    for (int i = 0; i < PrefetchDepth; i++) begin
      if (push && (CountW'(i) == count_after_pop)) begin
        buffer_q[i] <= push_entry;
      end else if (pop && (i + 1 < PrefetchDepth)) begin
        buffer_q[i] <= buffer_q[i+1];
      end
    end
  end

  // A push lands at the head only when the buffer is empty after the pop, and without a push
  // the head is not valid in the next cycle, so the push condition is not needed here.
  logic [DataSlotsW-1:0] push_slots;

  assign push_slots = inflight_q ? ram_rd_entry.data_slots : commit_entry.data_slots;
  assign hold_slots = (buffer_count_q == '0) ? push_slots : buffer_q[0].data_slots;
  assign pop_slots = (buffer_count_q == CountW'(1)) ? push_slots : buffer_q[1].data_slots;

  assign head_valid = (buffer_count_q != '0);
  assign head = buffer_q[0];
  assign head_complete = !open_at_head;
  assign next_valid = (buffer_count_q > CountW'(1));
  assign next = buffer_q[1];

  // eligibility
  // A distance of zero or beyond the posted backlog means every earlier P has left. Aliasing
  // after a stamp wrap can only report a ready entry as waiting, and the flag below keeps a
  // head that was once ready from going back.
  assign stamp_distance = head.stamp - posted_popped;
  assign order_ok = (stamp_distance == '0) || (stamp_distance > posted_pending);
  assign ro_ok = RO_EN && head.ro && (TLP_CLASS == CLASS_CPL);
  assign ido_ok = IDO_EN && head.ido && ido_clear[head.ido_hash];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ordered_q <= 1'b0;
    end else if (clear || flush || flush_all || pop || (open_discard && open_at_head)) begin
      ordered_q <= 1'b0;
    end else if (head_valid && order_ok) begin
      ordered_q <= 1'b1;
    end
  end

  assign head_eligible = head_valid
      && ((TLP_CLASS == CLASS_P) || ordered_q || order_ok || ro_ok || ido_ok);

  // the entry behind the head, without the ready flag of the head
  assign next_distance = next.stamp - posted_popped;
  assign next_order_ok = (next_distance == '0) || (next_distance > posted_pending);
  assign next_ro_ok = RO_EN && next.ro && (TLP_CLASS == CLASS_CPL);
  assign next_ido_ok = IDO_EN && next.ido && ido_clear[next.ido_hash];
  assign next_eligible = next_valid
      && ((TLP_CLASS == CLASS_P) || next_order_ok || next_ro_ok || next_ido_ok);

endmodule
