module lbn_tlp_store_harness
  import lbn_pkg::*;
#(
    parameter string NAME = "ingress",
    parameter int HDR_DEPTH = IngHdrDepth,
    parameter int DATA_SLOTS = IngDataSlots,
    parameter bit RO_EN = 1'b1,
    parameter bit IDO_EN = 1'b1,
    parameter int unsigned SEED = 1,
    parameter int PREFETCH = 2,
    parameter bit POP_REGISTERED = 1'b0,
    parameter int CYCLES = 50000,
    parameter int HOLD_CYCLES = 14000
) (
    input  logic clk,
    output logic done
);

  localparam int NumHashes = 1 << IdoHashW;
  localparam int MaxSlots = 32;
  localparam int HeadLagLimit = 3;
  localparam int StallLimit = 4000;

  class tlp_c;
    hdr_entry_t         entry;
    longint             stamp;
    logic       [127:0] slots     [$];
    int                 read_next;
  endclass

  typedef struct {
    longint       due;
    int           count;
    logic [511:0] data;
  } read_expect_t;

  // dut
  logic                                      rst_n;
  ring_cfg_t                                 cfg_ring;
  logic                                      cfg_apply;
  logic                                      flush;
  logic                                      flush_all;
  logic                                      wr_data_valid;
  logic       [    ClassW-1:0]               wr_data_class;
  logic       [           2:0]               wr_data_count;
  logic       [     BeatW-1:0]               wr_data;
  logic                                      wr_hdr_valid;
  hdr_entry_t                                wr_hdr;
  logic                                      wr_abort;
  logic       [NumClasses-1:0][RingHdrW-1:0] free_hdr;
  logic       [NumClasses-1:0][ RingSlotW:0] free_data;
  logic       [NumClasses-1:0]               rd_head_valid;
  logic       [NumClasses-1:0]               rd_head_eligible;
  hdr_entry_t [NumClasses-1:0]               rd_head;
  logic       [NumClasses-1:0]               rd_next_valid;
  logic       [NumClasses-1:0]               rd_next_eligible;
  hdr_entry_t [NumClasses-1:0]               rd_next;
  logic       [NumClasses-1:0]               rd_pop;
  logic                                      rd_data_req;
  logic       [    ClassW-1:0]               rd_data_class;
  logic       [ RingSlotW-1:0]               rd_data_ptr;
  logic       [           2:0]               rd_data_count;
  logic                                      rd_data_valid;
  logic       [     BeatW-1:0]               rd_data;
  logic                                      rd_release;
  logic       [    ClassW-1:0]               rd_release_class;
  logic       [DataSlotsW-1:0]               rd_release_slots;
  logic                                      rel_valid;
  logic       [    ClassW-1:0]               rel_class;
  logic       [DataSlotsW-1:0]               rel_slots;
  logic                                      empty;

  // the default depth goes through the wrapper the egress uses
  if (PREFETCH == 2) begin : g_wrapper
    lbn_tlp_store #(
        .HDR_DEPTH (HDR_DEPTH),
        .DATA_SLOTS(DATA_SLOTS),
        .RO_EN     (RO_EN),
        .IDO_EN    (IDO_EN)
    ) u_dut (
        .clk             (clk),
        .rst_n           (rst_n),
        .cfg_ring        (cfg_ring),
        .cfg_apply       (cfg_apply),
        .flush           (flush),
        .wr_data_valid   (wr_data_valid),
        .wr_data_class   (wr_data_class),
        .wr_data_count   (wr_data_count),
        .wr_data         (wr_data),
        .wr_hdr_valid    (wr_hdr_valid),
        .wr_hdr          (wr_hdr),
        .wr_abort        (wr_abort),
        .free_hdr        (free_hdr),
        .free_data       (free_data),
        .rd_head_valid   (rd_head_valid),
        .rd_head_eligible(rd_head_eligible),
        .rd_head         (rd_head),
        .rd_pop          (rd_pop),
        .rd_data_req     (rd_data_req),
        .rd_data_class   (rd_data_class),
        .rd_data_ptr     (rd_data_ptr),
        .rd_data_count   (rd_data_count),
        .rd_data_valid   (rd_data_valid),
        .rd_data         (rd_data),
        .rd_release      (rd_release),
        .rd_release_class(rd_release_class),
        .rd_release_slots(rd_release_slots),
        .rel_valid       (rel_valid),
        .rel_class       (rel_class),
        .rel_slots       (rel_slots),
        .empty           (empty)
    );

    assign rd_next_valid    = '0;
    assign rd_next_eligible = '0;
    assign rd_next          = '0;
  end else begin : g_core
    // the cut-through ports are driven by the ingress, here every TLP is committed whole
    /* verilator lint_off UNUSEDSIGNAL */
    logic                  discarded;
    logic [NumClasses-1:0] head_complete;
    logic                  open_writing;
    logic                  open_nullified;
    logic [DataSlotsW-1:0] open_written;
    logic [           1:0] rel_hdrs;
    /* verilator lint_on UNUSEDSIGNAL */

    lbn_tlp_store_core #(
        .HDR_DEPTH     (HDR_DEPTH),
        .DATA_SLOTS    (DATA_SLOTS),
        .RO_EN         (RO_EN),
        .IDO_EN        (IDO_EN),
        .PREFETCH      (PREFETCH),
        .POP_REGISTERED(POP_REGISTERED)
    ) u_dut (
        .clk              (clk),
        .rst_n            (rst_n),
        .cfg_ring         (cfg_ring),
        .cfg_apply        (cfg_apply),
        .flush            (flush),
        .flush_all        (flush_all),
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
        .rd_open_writing  (open_writing),
        .rd_open_nullified(open_nullified),
        .rd_open_written  (open_written),
        .rd_head          (rd_head),
        .rd_next_valid    (rd_next_valid),
        .rd_next_eligible (rd_next_eligible),
        .rd_next          (rd_next),
        .rd_pop           (rd_pop),
        .rd_pop_discard   (1'b0),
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
        .rel_hdrs         (rel_hdrs),
        .rel_class        (rel_class),
        .rel_slots        (rel_slots),
        .empty            (empty)
    );
  end

  // reference model, written from the store rules
  int                 hdr_size                     [NumClasses];
  int                 data_size                    [NumClasses];
  int                 hdr_used                     [NumClasses];
  int                 data_used                    [NumClasses];
  int                 spec_slots                   [NumClasses];
  int                 commit_tail                  [NumClasses];
  int                 spec_tail                    [NumClasses];
  int                 pop_tail                     [NumClasses];
  tlp_c               committed                    [NumClasses] [$];
  tlp_c               popped                       [NumClasses] [$];
  longint             posted_committed;
  longint             posted_popped;
  int                 ido_pending                  [ NumHashes];
  read_expect_t       reads                        [         $];
  longint             cycle;
  longint             quiet_until;
  bit                 expect_rel;
  logic         [1:0] expect_rel_class;
  int                 expect_rel_slots;
  bit                 expect_head                  [NumClasses];
  int                 head_lag                     [NumClasses];
  int                 max_head_lag;
  longint             last_pop_cycle;
  int                 last_pop_class;

  // writer
  tlp_c               current;
  int                 current_class;
  int                 current_slots;
  int                 abort_at;

  // statistics
  int                 pops                         [NumClasses];
  int                 commits;
  int                 aborts;
  int                 data_checks;
  int                 next_checks;
  int                 fold_checks;
  int                 fold_passes;
  int                 alias_waits;
  longint             max_behind;
  int                 ro_passes;
  int                 ido_passes;
  int                 held_back;
  int                 resets;
  int                 flushes;
  int                 flushes_with_popped = 0;
  int                 full_flushes;
  int                 full_flushes_with_popped = 0;
  int                 applies;
  int                 lane_seen                    [         4];
  bit                 hold_ordered;

  task automatic fail(input string reason);
    $display("FAIL lbn_tlp_store_tb: %s: cycle %0d: %s", NAME, cycle, reason);
    $fatal(1, reason);
  endtask

  function automatic int pick(input int lo, input int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(input int percent);
    return ($urandom % 100) < percent;
  endfunction

  // partitions: defaults for the ingress and egress sizes, else random small rings
  function automatic ring_cfg_t random_partition(input int kind);
    ring_cfg_t cfg;
    int hdr_left;
    int data_left;
    if (kind == 0 && HDR_DEPTH == IngHdrDepth) begin
      cfg.hdr_size  = {10'd48, 10'd32, 10'd48};
      cfg.data_size = {11'd192, 11'd64, 11'd256};
      return cfg;
    end
    if (kind == 0) begin
      cfg.hdr_size  = {10'd544, 10'd32, 10'd64};
      cfg.data_size = {11'd704, 11'd64, 11'd256};
      return cfg;
    end
    hdr_left  = HDR_DEPTH;
    data_left = DATA_SLOTS;
    for (int c = 0; c < NumClasses; c++) begin
      int h;
      int d;
      h = pick(1, (kind == 1) ? 6 : hdr_left / 3);
      d = pick(MaxSlots, (kind == 1) ? 48 : data_left / 3);
      // sizes off a multiple of four test the rounding
      cfg.hdr_size[c] = RingHdrW'(h);
      cfg.data_size[c] = (RingSlotW + 1)'(d);
      hdr_left -= h;
      data_left -= d;
    end
    return cfg;
  endfunction

  function automatic void model_clear();
    for (int c = 0; c < NumClasses; c++) begin
      hdr_used[c] = 0;
      data_used[c] = 0;
      spec_slots[c] = 0;
      commit_tail[c] = 0;
      spec_tail[c] = 0;
      pop_tail[c] = 0;
      committed[c].delete();
      popped[c].delete();
      expect_head[c] = 0;
      head_lag[c] = 0;
    end
    posted_committed = 0;
    posted_popped = 0;
    for (int k = 0; k < NumHashes; k++) ido_pending[k] = 0;
    reads.delete();
    quiet_until = cycle + 3;
    expect_rel = 0;
    current = null;
  endfunction

  // a flush drops what was not popped, and popped entries are still read and released
  function automatic void model_flush();
    if (popped[0].size() + popped[1].size() + popped[2].size() != 0) flushes_with_popped++;
    for (int c = 0; c < NumClasses; c++) begin
      hdr_used[c]  = popped[c].size();
      data_used[c] = 0;
      foreach (popped[c][i]) data_used[c] += popped[c][i].slots.size();
      spec_slots[c]  = 0;
      commit_tail[c] = pop_tail[c];
      spec_tail[c]   = pop_tail[c];
      committed[c].delete();
      expect_head[c] = 0;
      head_lag[c] = 0;
    end
    posted_committed = 0;
    posted_popped = 0;
    for (int k = 0; k < NumHashes; k++) ido_pending[k] = 0;
    quiet_until = cycle + 3;
    current = null;
  endfunction

  // a full flush, as at a link reset, drops the popped entries too and they are never released
  function automatic void model_flush_all();
    if (popped[0].size() + popped[1].size() + popped[2].size() != 0) full_flushes_with_popped++;
    model_flush();
    for (int c = 0; c < NumClasses; c++) begin
      popped[c].delete();
      hdr_used[c]  = 0;
      data_used[c] = 0;
    end
  endfunction

  function automatic void model_apply(input ring_cfg_t cfg);
    for (int c = 0; c < NumClasses; c++) begin
      hdr_size[c]  = int'(cfg.hdr_size[c]);
      data_size[c] = int'(cfg.data_size[c]) & ~3;
    end
    model_clear();
  endfunction

  function automatic bit model_eligible(input int c, input tlp_c t, output bit by_attr);
    by_attr = 0;
    if (c == CLASS_P) return 1;
    if (RO_EN && c == CLASS_CPL && t.entry.ro) by_attr = 1;
    if (IDO_EN && t.entry.ido && ido_pending[t.entry.ido_hash] == 0) by_attr = 1;
    return by_attr || (t.stamp <= posted_popped);
  endfunction

  task automatic drive_idle();
    cfg_apply        <= 1'b0;
    flush            <= 1'b0;
    flush_all        <= 1'b0;
    wr_data_valid    <= 1'b0;
    wr_data_class    <= '0;
    wr_data_count    <= '0;
    wr_data          <= '0;
    wr_hdr_valid     <= 1'b0;
    wr_hdr           <= '0;
    wr_abort         <= 1'b0;
    rd_pop           <= '0;
    rd_data_req      <= 1'b0;
    rd_data_class    <= '0;
    rd_data_ptr      <= '0;
    rd_data_count    <= '0;
    rd_release       <= 1'b0;
    rd_release_class <= '0;
    rd_release_slots <= '0;
  endtask

  // eligibility shown for an entry against the model, a stamp a full window behind may look
  // pending
  task automatic check_eligible(input int c, input tlp_c t, input logic shown, input string what);
    bit by_attr;
    bit model_ok;
    model_ok = model_eligible(c, t, by_attr);
    if (shown && !model_ok) begin
      fail($sformatf(
           "class %0d %s eligible ahead of posted stamp %0d popped %0d",
           c,
           what,
           t.stamp,
           posted_popped
           ));
    end
    if (!shown && model_ok && (by_attr || (posted_popped - t.stamp < 1024))) begin
      fail($sformatf(
           "class %0d %s not eligible, stamp %0d popped %0d", c, what, t.stamp, posted_popped));
    end
  endtask

  // With a registered pop the store shows the eligibility after the pop in the cycle of the pop.
  // The model has popped already, so the popped class shows its new head as the entry behind.
  task automatic check_fold(input int popped_class);
    bit young;
    // a posted commit of this cycle is younger than every entry shown and not in the store yet
    young = wr_hdr_valid && (wr_hdr.tlp_class == CLASS_P);
    if (young) ido_pending[wr_hdr.ido_hash]--;
    for (int c = 0; c < NumClasses; c++) begin
      if (c == popped_class) begin
        if (rd_next_valid[c] && committed[c].size() != 0) begin
          check_eligible(c, committed[c][0], rd_next_eligible[c], "entry behind a popped head");
          fold_checks++;
        end
      end else if (rd_head_valid[c] && committed[c].size() != 0) begin
        bit by_attr;
        if (model_eligible(
                c, committed[c][0], by_attr
            ) && !by_attr && (committed[c][0].stamp == posted_popped)) begin
          fold_passes++;
        end
        check_eligible(c, committed[c][0], rd_head_eligible[c], "head beside a pop");
        fold_checks++;
      end
    end
    if (young) ido_pending[wr_hdr.ido_hash]++;
  endtask

  // outputs after the last edge against the model
  task automatic check_outputs();
    bit due_found;
    for (int c = 0; c < NumClasses; c++) begin
      if (int'(free_hdr[c]) != hdr_size[c] - hdr_used[c]) begin
        fail($sformatf(
             "class %0d free_hdr %0d, expected %0d", c, free_hdr[c], hdr_size[c] - hdr_used[c]));
      end
      if (int'(free_data[c]) != data_size[c] - data_used[c]) begin
        fail($sformatf(
             "class %0d free_data %0d, expected %0d", c, free_data[c], data_size[c] - data_used[c]
             ));
      end
      if (rd_head_valid[c]) begin
        bit   by_attr;
        bit   model_ok;
        tlp_c t;
        head_lag[c] = 0;
        if (committed[c].size() == 0) fail($sformatf("class %0d head valid on an empty ring", c));
        t = committed[c][0];
        if (rd_head[c] !== t.entry) begin
          fail($sformatf("class %0d head %h, expected %h", c, rd_head[c], t.entry));
        end
        if (rd_next_valid[c]) begin
          next_checks++;
          if (committed[c].size() < 2)
            fail($sformatf("class %0d next valid behind a lone head", c));
          else if (rd_next[c] !== committed[c][1].entry) begin
            fail($sformatf("class %0d next %h, expected %h", c, rd_next[c], committed[c][1].entry));
          end else begin
            check_eligible(c, committed[c][1], rd_next_eligible[c], "next");
          end
        end
        model_ok = model_eligible(c, t, by_attr);
        if (rd_head_eligible[c] && !model_ok) begin
          fail($sformatf(
               "class %0d head eligible ahead of posted stamp %0d popped %0d",
               c,
               t.stamp,
               posted_popped
               ));
        end
        if (!rd_head_eligible[c] && model_ok) begin
          // only a stamp that fell a full window behind may look pending
          if (by_attr || (posted_popped - t.stamp < 1024)) begin
            fail($sformatf(
                 "class %0d head not eligible, stamp %0d popped %0d", c, t.stamp, posted_popped));
          end
          alias_waits++;
        end
      end else if (committed[c].size() != 0) begin
        head_lag[c]++;
        if (expect_head[c]) fail($sformatf("class %0d commit to an empty ring not visible", c));
        if (head_lag[c] > max_head_lag) max_head_lag = head_lag[c];
        if (head_lag[c] > HeadLagLimit) fail($sformatf("class %0d head late", c));
      end
      expect_head[c] = 0;
    end
    if (empty != (hdr_used[0] + hdr_used[1] + hdr_used[2] + data_used[0] + data_used[1]
                  + data_used[2] == 0)) begin
      fail("empty flag");
    end

    due_found = 0;
    if (reads.size() != 0 && reads[0].due == cycle) begin
      read_expect_t r;
      r = reads.pop_front();
      due_found = 1;
      if (!rd_data_valid) fail("read data missing");
      if (rd_data !== r.data) fail($sformatf("read data %h, expected %h", rd_data, r.data));
      data_checks++;
    end
    if (!due_found && rd_data_valid && cycle > quiet_until) fail("read data without a request");

    if (expect_rel) begin
      if (!rel_valid || rel_class != expect_rel_class || int'(rel_slots) != expect_rel_slots) begin
        fail("release report");
      end
    end else if (rel_valid && cycle > quiet_until) begin
      fail("release report without a release");
    end
    expect_rel = 0;
  endtask

  task automatic writer_step(input int phase);
    bit wrote;
    wrote = 0;
    if (current == null && chance(phase == 1 ? 95 : 70)) begin
      current = new();
      current.entry = '0;
      if (phase == 1 && chance(80)) current_class = CLASS_P;
      else current_class = pick(0, 2);
      current_slots = chance(30) ? 0 : pick(1, MaxSlots);
      if (phase == 1) current_slots = chance(70) ? 0 : pick(1, 4);
      if (current_slots > data_size[current_class]) current_slots = 0;
      // while NP and Cpl are held, do not let the single writer block on their rings
      if (phase == 1 && current_class != CLASS_P
          && (int'(free_hdr[current_class]) < 2
              || int'(free_data[current_class]) < current_slots + 8)) begin
        current_class = CLASS_P;
      end
      abort_at = chance(10) ? pick(0, current_slots) : -1;
      current.entry.hdr = {$urandom, $urandom, $urandom, $urandom};
      current.entry.tlp_class = current_class[1:0];
      current.entry.hdr_4dw = chance(50);
      current.entry.length_dw = LenW'(current_slots * 4 - pick(0, 3) * (current_slots != 0));
      current.entry.data_slots = DataSlotsW'(current_slots);
      current.entry.ro = chance(30);
      current.entry.ido = chance(30);
      current.entry.ido_hash = IdoHashW'(pick(0, 3));
      current.entry.trk_idx = TrkIdxW'($urandom);
      current.entry.local_cpl = chance(10);
      current.read_next = 0;
    end
    if (current == null) return;

    // data beat
    if (current.slots.size() < current_slots && chance(75)) begin
      int n;
      n = pick(1, 4);
      if (n > current_slots - current.slots.size()) n = current_slots - current.slots.size();
      if (int'(free_data[current_class]) >= n) begin
        logic [511:0] beat;
        beat = {
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom
        };
        wr_data_valid <= 1'b1;
        wr_data_class <= current_class[1:0];
        wr_data_count <= 3'(n);
        wr_data       <= beat;
        lane_seen[spec_tail[current_class]%4]++;
        for (int i = 0; i < n; i++) current.slots.push_back(beat[128*i+:128]);
        spec_tail[current_class] = (spec_tail[current_class] + n) % data_size[current_class];
        data_used[current_class] += n;
        spec_slots[current_class] += n;
        wrote = 1;
      end
    end

    // abort, same cycle as a write or alone
    if (abort_at >= 0 && current.slots.size() >= abort_at && chance(50)) begin
      wr_abort <= 1'b1;
      for (int c = 0; c < NumClasses; c++) begin
        data_used[c] -= spec_slots[c];
        spec_slots[c] = 0;
        spec_tail[c]  = commit_tail[c];
      end
      aborts++;
      current = null;
      return;
    end

    // commit, possibly with the last beat
    if (current.slots.size() == current_slots && abort_at < 0 && (!wrote || chance(
            50
        )) && int'(free_hdr[current_class]) > 0) begin
      int c;
      c = current_class;
      current.entry.data_ptr = RingSlotW'(commit_tail[c]);
      current.entry.stamp = StampW'(posted_committed);
      current.stamp = posted_committed;
      wr_hdr_valid <= 1'b1;
      wr_hdr <= current.entry;
      wr_hdr.data_ptr <= '0;
      wr_hdr.stamp <= '0;
      if (committed[c].size() == 0) expect_head[c] = 1;
      committed[c].push_back(current);
      commit_tail[c] = (commit_tail[c] + current_slots) % data_size[c];
      spec_slots[c] -= current_slots;
      hdr_used[c]++;
      if (c == CLASS_P) begin
        posted_committed++;
        ido_pending[current.entry.ido_hash]++;
      end
      commits++;
      current = null;
    end
  endtask

  task automatic reader_step(input int phase);
    int candidates[$];
    // pop one eligible head, as the arbiter would
    for (int c = 0; c < NumClasses; c++) begin
      if (rd_head_valid[c] && rd_head_eligible[c]) begin
        if (phase == 1 && hold_ordered && c != CLASS_P) continue;
        // a registered pop leaves the ring alone in the next cycle, as the arbiter does
        if (POP_REGISTERED && (last_pop_class == c) && (last_pop_cycle == cycle - 1)) continue;
        candidates.push_back(c);
      end
    end
    if (candidates.size() != 0 && chance(phase == 2 ? 25 : 60)) begin
      int   c;
      tlp_c t;
      c = candidates[pick(0, candidates.size()-1)];
      t = committed[c].pop_front();
      if (c != CLASS_P && posted_popped - t.stamp > max_behind)
        max_behind = posted_popped - t.stamp;
      if (c != CLASS_P && t.stamp > posted_popped) begin
        if (RO_EN && c == CLASS_CPL && t.entry.ro) ro_passes++;
        else ido_passes++;
      end
      rd_pop[c] <= 1'b1;
      popped[c].push_back(t);
      pop_tail[c] = (int'(t.entry.data_ptr) + t.slots.size()) % data_size[c];
      if (c == CLASS_P) begin
        posted_popped++;
        ido_pending[t.entry.ido_hash]--;
      end
      pops[c]++;
      last_pop_cycle = cycle;
      last_pop_class = c;
    end

    // data read of a popped tlp, in chunks or at a random offset
    begin
      int c;
      c = pick(0, 2);
      foreach (popped[c][i]) begin
        tlp_c t;
        t = popped[c][i];
        if (t.read_next < t.slots.size() && chance(70)) begin
          int offset;
          int n;
          logic [511:0] expect_data;
          offset = chance(20) ? pick(0, t.slots.size() - 1) : t.read_next;
          n = pick(1, 4);
          if (n > t.slots.size() - offset) n = t.slots.size() - offset;
          expect_data = '0;
          for (int k = 0; k < n; k++) expect_data[128*k+:128] = t.slots[offset+k];
          rd_data_req   <= 1'b1;
          rd_data_class <= c[1:0];
          rd_data_ptr   <= RingSlotW'(int'(t.entry.data_ptr) + offset);
          rd_data_count <= 3'(n);
          reads.push_back('{due: cycle + 2, count: n, data: expect_data});
          if (offset == t.read_next) t.read_next += n;
          break;
        end
      end
    end

    // release the oldest popped tlp of a class once read
    begin
      int c;
      c = pick(0, 2);
      if (popped[c].size() != 0 && popped[c][0].read_next >= popped[c][0].slots.size() && chance(
              60
          )) begin
        tlp_c t;
        t = popped[c].pop_front();
        rd_release       <= 1'b1;
        rd_release_class <= c[1:0];
        rd_release_slots <= DataSlotsW'(t.slots.size());
        hdr_used[c]--;
        data_used[c] -= t.slots.size();
        expect_rel = 1;
        expect_rel_class = c[1:0];
        expect_rel_slots = t.slots.size();
      end
    end
  endtask

  task automatic do_reset();
    rst_n <= 1'b0;
    drive_idle();
    repeat (3) @(negedge clk);
    cycle += 3;
    model_apply(cfg_ring);
    rst_n <= 1'b1;
    // the partition is taken in the first cycle after reset
    @(negedge clk);
    cycle++;
  endtask

  initial begin
    int phase;
    ring_cfg_t next_cfg;
    done = 1'b0;
    cycle = 0;
    max_head_lag = 0;
    hold_ordered = 0;
    void'($urandom(SEED));
    $display("lbn_tlp_store_tb: %s seed %0d", NAME, SEED);
    cfg_ring = random_partition(0);
    // start released so that the first reset is an edge
    rst_n = 1'b1;
    drive_idle();
    #1;
    do_reset();

    while (cycle < CYCLES) begin
      @(negedge clk);
      cycle++;
      drive_idle();
      // a registered pop is still on its port until the idle values land
      if (POP_REGISTERED) #1;
      check_outputs();

      // phase 1 holds NP and Cpl back while posted traffic wraps the stamps
      phase = 0;
      if (cycle > 2000 && cycle < 2000 + HOLD_CYCLES) phase = 1;
      else if (cycle % 5000 < 1500) phase = 2;
      hold_ordered = (phase == 1) && (cycle < 2000 + HOLD_CYCLES - 200);
      if (hold_ordered) begin
        for (int c = 1; c < NumClasses; c++) held_back += committed[c].size() != 0;
      end

      if (cycle - last_pop_cycle > StallLimit) fail("no pop for too long");

      // rare events: reset, flush, new partition
      if (phase != 1 && chance(1) && chance(5)) begin
        cfg_ring = random_partition(pick(0, 2));
        do_reset();
        last_pop_cycle = cycle;
        resets++;
        continue;
      end
      if (phase != 1 && chance(1) && chance(8)) begin
        flush <= 1'b1;
        model_flush();
        flushes++;
        continue;
      end
      if (PREFETCH != 2 && phase != 1 && chance(1) && chance(8)) begin
        flush_all <= 1'b1;
        model_flush_all();
        full_flushes++;
        continue;
      end
      if (phase != 1 && chance(1) && chance(8)) begin
        next_cfg = random_partition(pick(0, 2));
        cfg_ring = next_cfg;
        cfg_apply <= 1'b1;
        model_apply(next_cfg);
        applies++;
        continue;
      end
      // an unapplied partition must not change anything
      if (chance(1)) cfg_ring = random_partition(pick(1, 2));

      writer_step(phase);
      reader_step(phase);
      if (POP_REGISTERED) begin
        #1;
        for (int c = 0; c < NumClasses; c++) begin
          if (rd_pop[c]) check_fold(c);
        end
      end
    end

    if (data_checks < 1000 || commits < 2000 || aborts < 20) fail("too little traffic");
    if (pops[1] < 200 || pops[2] < 200) fail("too few NP or Cpl pops");
    if (held_back < 1000) fail("ordering hold never engaged");
    if (max_behind < 2100) fail("stamps never wrapped behind a waiting entry");
    if (RO_EN && ro_passes == 0) fail("no relaxed-ordering pass seen");
    if (IDO_EN && ido_passes == 0) fail("no IDO pass seen");
    if (!RO_EN && ro_passes != 0) fail("relaxed ordering used while disabled");
    if (resets == 0 || flushes == 0 || applies == 0) fail("reset, flush or apply not exercised");
    if (PREFETCH != 2 && full_flushes_with_popped == 0)
      fail("no full flush met a popped entry still to be released");
    if (flushes_with_popped == 0) fail("no flush met a popped entry still to be released");
    for (int k = 0; k < 4; k++) if (lane_seen[k] == 0) fail("a write alignment never seen");
    if (PREFETCH > 2 && next_checks < 1000) fail("the entry behind the head was rarely shown");
    if (POP_REGISTERED && (fold_checks < 1000 || fold_passes == 0)) begin
      fail("the eligibility after a pop was rarely checked");
    end
    $display("%s: commits %0d aborts %0d pops %0d/%0d/%0d reads %0d ro %0d ido %0d", NAME, commits,
             aborts, pops[0], pops[1], pops[2], data_checks, ro_passes, ido_passes);
    $display("%s: resets %0d flushes %0d applies %0d head lag max %0d alias waits %0d behind %0d",
             NAME, resets, flushes, applies, max_head_lag, alias_waits, max_behind);
    $display("%s: prefetch %0d, entry behind the head checked %0d times", NAME, PREFETCH,
             next_checks);
    if (POP_REGISTERED) begin
      $display("%s: registered pop, %0d checks beside a pop, %0d heads released by it", NAME,
               fold_checks, fold_passes);
    end
    $display("%s: %0d flushes with popped entries still to be released", NAME, flushes_with_popped);
    $display("%s: %0d full flushes, %0d with popped entries", NAME, full_flushes,
             full_flushes_with_popped);
    done = 1'b1;
  end

endmodule
