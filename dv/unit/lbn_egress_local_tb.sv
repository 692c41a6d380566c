`timescale 1ps / 1ps

module lbn_egress_local_tb #(
    // 1 runs only the case of entries handed on after their aborts were taken and answered
    parameter bit ANSWERED_CASE = 1'b0
);
  import lbn_pkg::*;

  localparam string Name = ANSWERED_CASE ? "lbn_egress_local_answered_tb" : "lbn_egress_local_tb";

  localparam int ClkPeriod = 1875;
  localparam longint WatchdogCycles = 3_000_000;
  localparam int unsigned DefaultSeed = 32'h5e1f_0c4a;
  localparam int Entries = TrkEntries;
  localparam int IdxW = $clog2(Entries);
  localparam int DirectDepth = EgrHdrDepth;
  localparam int Direct = 0;
  localparam int Released = 1;
  localparam int RingDepth = EgrHdrDepth;
  localparam int CountW = RingHdrW + 2;
  // a new request crosses the link and back before its first completion
  localparam int AnswerGap = 8;
  localparam int FirstCplDelay = 12;
  // a take or the pop that frees a parked abort to its head valid: stage 1 or the slot read,
  // the queue write and the queue read
  localparam int OfferBound = 3;
  localparam int RandomCycles = 60_000;
  localparam int DrainLimit = 20_000;
  localparam int ShownPerCase = 6;
  localparam int MaxErrors = 200;

  typedef enum int {
    E_FREE,
    E_LIVE,
    E_ABORTING
  } entry_state_e;

  typedef enum int {
    POP_NONE,
    POP_ALL,
    POP_RANDOM,
    POP_SCHEDULED
  } pop_mode_e;

  typedef struct {
    int          serial;
    bit          is_abort;
    int          idx;
    int          gen;
    logic [95:0] hdr;
    longint      take_cycle;
    bit          held;
    longint      hold_seq;
    int          holding;
    bit          classified;
    bit          direct;
    longint      ready_cycle;
    longint      pops_at_ready;
    longint      stalls_at_ready;
    bit          offered;
  } item_t;

  typedef struct {
    int     idx;
    int     gen;
    bit     live;
    longint seq;
  } ring_t;

  typedef struct {
    logic [HdrW-1:0] hdr;
    int              idx;
    int              gen;
    bit              follows;
  } local_req_t;

  typedef struct {
    int idx;
    bit old_request;
    bit live;
  } write_req_t;

  // dut ports
  logic                  clk;
  logic                  rst_n = 1'b0;
  logic                  reinit;
  logic                  ur_valid;
  logic                  ur_ready;
  tlp_hdr_t              ur_hdr;
  logic                  ca_valid;
  logic                  ca_ready;
  tlp_hdr_t              ca_hdr;
  logic     [  IdxW-1:0] ca_idx;
  logic                  ca_follows;
  logic                  far_hdr_write;
  logic                  cpl_write;
  logic     [  IdxW-1:0] cpl_write_idx;
  logic                  cpl_write_live;
  logic                  cpl_pop;
  logic                  alloc_valid;
  logic     [  IdxW-1:0] alloc_idx;
  logic                  direct_valid;
  tlp_hdr_t              direct_hdr;
  logic                  direct_pop;
  logic                  released_valid;
  tlp_hdr_t              released_hdr;
  logic                  released_pop;
  logic     [CountW-1:0] count;
  logic                  empty;
  logic     [       1:0] head_enable;
  logic                  pick_one;
  logic                  prefer_released;

  // the pick pops one head a cycle under pick_one, else each head on its own
  assign direct_pop = direct_valid & head_enable[Direct]
      & !(pick_one & prefer_released & released_valid & head_enable[Released]);
  assign released_pop = released_valid & head_enable[Released]
      & !(pick_one & !prefer_released & direct_valid & head_enable[Direct]);

  lbn_egress_local u_local (
      .clk           (clk),
      .rst_n         (rst_n),
      .reinit        (reinit),
      .ur_valid      (ur_valid),
      .ur_ready      (ur_ready),
      .ur_hdr        (ur_hdr),
      .ca_valid      (ca_valid),
      .ca_ready      (ca_ready),
      .ca_hdr        (ca_hdr),
      .ca_idx        (ca_idx),
      .ca_follows    (ca_follows),
      .far_hdr_write (far_hdr_write),
      .cpl_write     (cpl_write),
      .cpl_write_idx (cpl_write_idx),
      .cpl_write_live(cpl_write_live),
      .cpl_pop       (cpl_pop),
      .direct_valid  (direct_valid),
      .direct_hdr    (direct_hdr),
      .direct_pop    (direct_pop),
      .released_valid(released_valid),
      .released_hdr  (released_hdr),
      .released_pop  (released_pop),
      .count         (count),
      .empty         (empty)
  );

  initial begin
    clk = 1'b0;
    forever #(ClkPeriod / 2) clk = ~clk;
  end

  // random numbers
  longint unsigned rng_state;

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[47:16];
  endfunction

  function automatic int rand_below(input int n);
    return (n <= 1) ? 0 : int'(rand32() % n);
  endfunction

  function automatic bit chance(input int permille);
    return rand_below(1000) < permille;
  endfunction

  // run state
  longint cycle = 0;
  string case_name = "setup";
  int errors = 0;
  int case_errors = 0;
  int failed_cases = 0;
  int passed_cases = 0;
  string failed_list[$];

  function automatic void error(input string what);
    errors++;
    case_errors++;
    if (case_errors <= ShownPerCase)
      $display("FAIL %s: %s: %s (cycle %0d)", Name, case_name, what, cycle);
    else if (case_errors == ShownPerCase + 1)
      $display("  %s: further errors of this case are counted only", case_name);
    if (errors >= MaxErrors) $fatal(1, "too many errors");
  endfunction

  function automatic void tb_bug(input string what);
    $display("FAIL %s: testbench broke its own traffic rule: %s (cycle %0d)", Name, what, cycle);
    $fatal(1, what);
  endfunction

  // reference model
  item_t items[int];
  ring_t ring[$];
  int gate_of[longint];
  int direct_order[$];
  int released_order[$];
  longint ring_seq;
  int held_count;
  int direct_held;
  int stage1_serial;
  longint head_pops[2];
  longint head_stalls[2];
  int waiting_head[2];
  longint total_head_pops = 0;
  bit trace = 1'b0;
  bit count_wrong = 1'b0;
  bit empty_wrong = 1'b0;
  int last_take_kind;
  bit last_take_contended;
  int contended_takes;

  // tracker entries as the environment sees them
  entry_state_e entry_state[Entries];
  int entry_gen[Entries];
  longint entry_alloc_cycle[Entries];
  int entry_in_ring[Entries];
  // completions looked up for the current request, counted when the write is decided
  int entry_matched[Entries];
  int entry_held[Entries];
  int entry_waiting_abort[Entries];
  int entry_aborted_gen[Entries];
  int live_list[$];
  int recent_free[$];

  // environment queues and knobs
  local_req_t ur_fifo[$];
  local_req_t ca_fifo[$];
  write_req_t write_fifo[$];
  int alloc_fifo[$];
  bit pop_at[longint];
  int next_serial = 1;
  int reset_cycles = 4;
  bit reinit_request = 1'b0;
  int reinits_done = 0;
  bit random_traffic = 1'b0;
  bit quiet = 1'b0;
  bit reuse_while_held = 1'b0;
  bit old_writes_allowed = 1'b0;
  pop_mode_e pop_mode = POP_ALL;
  int pop_permille = 1000;
  int head_permille = 1000;
  bit one_pick = 1'b0;
  int ur_permille = 0;
  int abort_permille = 0;
  int write_permille = 0;
  int other_hdr_permille = 0;
  int alloc_permille = 0;
  int last_permille = 300;
  int max_live = 64;
  int free_permille = 0;
  int free_at_abort_permille = 0;
  int pending_write_gen;
  bit pending_write_old;
  bit pending_write_live;

  // measured values and coverage
  int direct_latency_min = 1 << 30;
  int direct_latency_max = -1;
  int release_latency_min = 1 << 30;
  int release_latency_max = -1;
  int aborts_by_holding[4];
  int releases_seen;
  int pop_race_direct;
  int max_count_seen;
  int full_refusals;
  int handover_takes;

  function automatic logic [HdrW-1:0] make_hdr(input int serial, input logic [2:0] status);
    tlp_dw0_t dw0;
    tlp_cpl_dw1_t dw1;
    logic [31:0] dw2;
    dw0 = '0;
    dw0.fmt = FmtNoData3Dw;
    dw0.tlp_type = TypeCpl;
    dw0.tc = 3'(rand32());
    dw1.completer_id = serial[15:0];
    dw1.status = status;
    dw1.bcm = 1'b0;
    dw1.byte_count = serial[27:16];
    dw2 = rand32();
    // the upper dw is unused by a 3-dw completion and must read back as zero
    return {rand32(), dw0, dw1, dw2};
  endfunction

  function automatic string kind_of(input bit is_abort);
    return is_abort ? "abort" : "ur";
  endfunction

  function automatic int serial_of(input logic [HdrW-1:0] hdr);
    return int'({hdr[43:32], hdr[63:48]});
  endfunction

  function automatic void clear_model();
    items.delete();
    ring.delete();
    gate_of.delete();
    direct_order.delete();
    released_order.delete();
    ring_seq = 0;
    held_count = 0;
    direct_held = 0;
    stage1_serial = -1;
    head_pops = '{0, 0};
    head_stalls = '{0, 0};
    waiting_head = '{-1, -1};
    last_take_kind = -1;
    last_take_contended = 1'b0;
    for (int e = 0; e < Entries; e++) begin
      entry_state[e] = E_FREE;
      entry_gen[e] = 0;
      entry_alloc_cycle[e] = -1000;
      entry_in_ring[e] = 0;
      entry_matched[e] = 0;
      entry_held[e] = 0;
      entry_waiting_abort[e] = 0;
      entry_aborted_gen[e] = -1;
    end
    live_list.delete();
    recent_free.delete();
    ur_fifo.delete();
    ca_fifo.delete();
    write_fifo.delete();
    alloc_fifo.delete();
    pop_at.delete();
  endfunction

  function automatic void describe_outstanding(input int limit);
    int shown = 0;
    string kind;
    string where;
    foreach (items[s]) begin
      kind  = kind_of(items[s].is_abort);
      where = !items[s].classified ? "stage 1" : items[s].direct ? "direct" : "parked";
      if (shown < limit)
        $display(
            "  outstanding %s serial %0d entry %0d taken %0d holding %0d ready %0d %s",
            kind,
            s,
            items[s].idx,
            items[s].take_cycle,
            items[s].holding,
            items[s].ready_cycle,
            where
        );
      shown++;
    end
  endfunction

  // heads of the unit
  task automatic check_head(input int queue, input logic valid, input tlp_hdr_t hdr,
                            input logic pop);
    int serial;
    int latency;
    longint allowed;
    longint pops_since;
    longint stalls_since;
    string name;
    string other;
    string kind;
    int idx;
    name  = queue == Direct ? "direct" : "released";
    other = queue == Direct ? "released" : "direct";
    if (valid !== 1'b1) begin
      if (valid !== 1'b0) error($sformatf("%s_valid unknown", name));
      if (waiting_head[queue] >= 0)
        error($sformatf("%s head %0d withdrawn without a pop", name, waiting_head[queue]));
      waiting_head[queue] = -1;
      return;
    end
    serial = serial_of(hdr);
    if (waiting_head[queue] >= 0 && waiting_head[queue] != serial)
      error($sformatf(
            "%s head changed from %0d to %0d without a pop", name, waiting_head[queue], serial));
    waiting_head[queue] = -1;
    if (hdr[HdrW-1:96] !== '0) error($sformatf("%s_hdr upper dw %h", name, hdr[HdrW-1:96]));
    if (!items.exists(serial) || items[serial].hdr !== hdr[95:0]) begin
      error($sformatf("%s head %h is not held (duplicate or corrupt)", name, hdr[95:0]));
      return;
    end
    kind = kind_of(items[serial].is_abort);
    idx  = items[serial].idx;
    if (items[serial].ready_cycle < 0 || cycle <= items[serial].ready_cycle) begin
      error($sformatf(
            "abort %0d of entry %0d at the %s head before ring seq %0d popped",
            serial,
            idx,
            name,
            items[serial].hold_seq
            ));
    end else if (!items[serial].classified || items[serial].direct != (queue == Direct)) begin
      error($sformatf(
            "%s %0d of entry %0d at the %s head, expected at the %s head",
            kind,
            serial,
            idx,
            name,
            other
            ));
    end else if (!items[serial].offered) begin
      items[serial].offered = 1'b1;
      latency = int'(cycle - items[serial].ready_cycle);
      pops_since = head_pops[queue] - items[serial].pops_at_ready;
      stalls_since = head_stalls[queue] - items[serial].stalls_at_ready;
      allowed = OfferBound + 2 * pops_since + stalls_since;
      if (latency > allowed)
        error($sformatf(
              "%s %0d of entry %0d at the %s head %0d cycles after it was free to go,%s",
              kind,
              serial,
              idx,
              name,
              latency,
              $sformatf(
                  " bound %0d (%0d pops, %0d stalls between)", allowed, pops_since, stalls_since
              )
              ));
      else if (pops_since == 0 && stalls_since == 0) begin
        if (items[serial].held && !items[serial].direct) begin
          if (latency < release_latency_min) release_latency_min = latency;
          if (latency > release_latency_max) release_latency_max = latency;
        end else if (!items[serial].held) begin
          if (latency < direct_latency_min) direct_latency_min = latency;
          if (latency > direct_latency_max) direct_latency_max = latency;
        end
      end
    end
    if (pop !== 1'b1) begin
      head_stalls[queue]++;
      waiting_head[queue] = serial;
      return;
    end

    // popped
    if (queue == Direct) begin
      if (direct_order.size() == 0 || direct_order[0] != serial)
        error($sformatf(
              "direct queue order: popped serial %0d, expected %0d",
              serial,
              direct_order.size() ? direct_order[0] : -1
              ));
      foreach (direct_order[k])
      if (direct_order[k] == serial) begin
        direct_order.delete(k);
        break;
      end
    end else begin
      if (released_order.size() == 0 || released_order[0] != serial)
        error($sformatf(
              "released queue order: popped serial %0d, expected %0d",
              serial,
              released_order.size() ? released_order[0] : -1
              ));
      foreach (released_order[k])
      if (released_order[k] == serial) begin
        released_order.delete(k);
        break;
      end
    end
    if (items[serial].classified && items[serial].direct) direct_held--;
    items.delete(serial);
    held_count--;
    head_pops[queue]++;
    total_head_pops++;
  endtask

  // takes of the unit
  task automatic check_takes(output int taken);
    int holding_bucket;
    bit ur_take;
    bit ca_take;
    bit contended;
    local_req_t req;
    item_t it;
    taken = -1;
    if (far_hdr_write === 1'b1 && (ur_ready !== 1'b0 || ca_ready !== 1'b0))
      error("ur_ready or ca_ready high with a far header write");
    ur_take = ur_valid && ur_ready === 1'b1;
    ca_take = ca_valid && ca_ready === 1'b1;
    if (ur_take && ca_take) begin
      // the abort is dropped from the model, its later offer is reported as well
      error("ur and abort taken in one cycle");
      void'(ca_fifo.pop_front());
      ca_take = 1'b0;
    end
    if (!ur_take && !ca_take) begin
      if ((ur_valid || ca_valid) && far_hdr_write !== 1'b1
          && direct_held + (stage1_serial >= 0) >= DirectDepth)
        full_refusals++;
      return;
    end
    if (direct_held + (stage1_serial >= 0) >= DirectDepth)
      error($sformatf(
            "take with %0d in the direct queue and %0d in stage 1", direct_held, stage1_serial >= 0
            ));

    // alternation when both wait
    contended = ur_valid && ca_valid;
    if (contended) begin
      contended_takes++;
      if (last_take_contended && last_take_kind == int'(ca_take))
        error($sformatf("%s taken twice in a row while the other waited", kind_of(ca_take)));
    end
    last_take_kind = int'(ca_take);
    last_take_contended = contended;

    if (ur_take) req = ur_fifo.pop_front();
    else req = ca_fifo.pop_front();
    it = '{default: 0};
    it.serial = serial_of(req.hdr);
    it.is_abort = ca_take;
    it.idx = ca_take ? req.idx : -1;
    it.hdr = req.hdr[95:0];
    it.take_cycle = cycle;
    it.ready_cycle = cycle;
    it.hold_seq = -1;
    it.pops_at_ready = head_pops[Direct];
    it.stalls_at_ready = head_stalls[Direct];
    if (ca_take) begin
      if (ca_idx !== IdxW'(req.idx) || ca_hdr !== req.hdr || ca_follows !== req.follows)
        tb_bug("abort port changed while waiting");
      it.gen = req.gen;
      foreach (ring[k])
      if (ring[k].idx == req.idx && ring[k].gen == it.gen) begin
        it.holding++;
        it.hold_seq = ring[k].seq;
      end
      holding_bucket = it.holding < 3 ? it.holding : 3;
      aborts_by_holding[holding_bucket]++;
      if (it.holding > 0) begin
        it.held = 1'b1;
        it.ready_cycle = -1;
        if (gate_of.exists(it.hold_seq)) tb_bug("two aborts behind one completion");
        gate_of[it.hold_seq] = it.serial;
        entry_held[req.idx]++;
      end
      entry_aborted_gen[req.idx] = it.gen;
      entry_waiting_abort[req.idx]--;
      if (entry_gen[req.idx] != req.gen) handover_takes++;
      if (entry_state[req.idx] == E_ABORTING && entry_gen[req.idx] == req.gen)
        entry_state[req.idx] = E_FREE;
    end else if (ur_hdr !== req.hdr) tb_bug("ur port changed while waiting");
    items[it.serial] = it;
    held_count++;
    taken = it.serial;
  endtask

  // cpl ring, allocations and reinit
  task automatic track_ring();
    ring_t r;
    int serial;
    if (cpl_pop) begin
      if (ring.size() == 0) tb_bug("pop of an empty cpl ring");
      r = ring.pop_front();
      if (r.gen == entry_gen[r.idx]) entry_in_ring[r.idx]--;
      if (gate_of.exists(r.seq)) begin
        serial = gate_of[r.seq];
        gate_of.delete(r.seq);
        if (items.exists(serial)) begin
          items[serial].ready_cycle = cycle;
          items[serial].pops_at_ready = head_pops[items[serial].classified];
          items[serial].stalls_at_ready = head_stalls[items[serial].classified];
          if (items[serial].classified) begin
            released_order.push_back(serial);
            releases_seen++;
          end
        end
        entry_held[r.idx]--;
      end
    end

    if (cpl_write) begin
      if (far_hdr_write !== 1'b1) tb_bug("cpl_write without far_hdr_write");
      r.idx  = int'(cpl_write_idx);
      r.gen  = pending_write_gen;
      r.live = cpl_write_live;
      r.seq  = ring_seq++;
      if (r.live != pending_write_live) tb_bug("cpl_write_live");
      if (r.gen == entry_aborted_gen[r.idx]) tb_bug("far completion after its own abort");
      if (!pending_write_old && cycle <= entry_alloc_cycle[r.idx] + AnswerGap)
        tb_bug("far completion of a request just allocated");
      ring.push_back(r);
      if (r.gen == entry_gen[r.idx]) entry_in_ring[r.idx]++;
      if (ring.size() > RingDepth) tb_bug("cpl ring overflow");
    end

    if (alloc_valid) begin
      if (entry_held[alloc_idx] != 0 && !reuse_while_held)
        tb_bug("entry reused while its abort waits");
      if (cpl_write && cpl_write_idx == alloc_idx) tb_bug("write and allocation of one entry");
      entry_gen[alloc_idx]++;
      entry_in_ring[alloc_idx] = 0;
      entry_alloc_cycle[alloc_idx] = cycle;
    end

    if (reinit) begin
      if (held_count != 0 || stage1_serial >= 0) tb_bug("reinit while not empty");
      ring.delete();
      gate_of.delete();
      for (int e = 0; e < Entries; e++) entry_in_ring[e] = 0;
      reinits_done++;
    end
  endtask

  // stage 1 of the take a cycle ago
  function automatic void classify_stage1();
    if (stage1_serial < 0 || !items.exists(stage1_serial)) return;
    items[stage1_serial].classified = 1'b1;
    if (items[stage1_serial].ready_cycle >= 0) begin
      items[stage1_serial].direct = 1'b1;
      direct_order.push_back(stage1_serial);
      direct_held++;
      if (items[stage1_serial].held) pop_race_direct++;
    end
  endfunction

  task automatic monitor();
    int taken;
    // a mismatch is reported when it starts
    if (count !== CountW'(held_count)) begin
      if (!count_wrong) error($sformatf("count %0d, model holds %0d", count, held_count));
      count_wrong = 1'b1;
    end else count_wrong = 1'b0;
    if (empty !== (held_count == 0)) begin
      if (!empty_wrong) error($sformatf("empty %b with %0d held", empty, held_count));
      empty_wrong = 1'b1;
    end else empty_wrong = 1'b0;
    if (held_count > max_count_seen) max_count_seen = held_count;
    check_head(Direct, direct_valid, direct_hdr, direct_pop);
    check_head(Released, released_valid, released_hdr, released_pop);
    check_takes(taken);
    if (trace && taken >= 0)
      $display(
          "trace %0d: take serial %0d entry %0d holding %0d seq %0d",
          cycle,
          taken,
          items[taken].idx,
          items[taken].holding,
          items[taken].hold_seq
      );
    if (trace && direct_valid && direct_pop)
      $display("trace %0d: direct pop serial %0d", cycle, serial_of(direct_hdr));
    if (trace && released_valid && released_pop)
      $display("trace %0d: released pop serial %0d", cycle, serial_of(released_hdr));
    if (trace && cpl_pop) $display("trace %0d: cpl pop entry %0d", cycle, ring[0].idx);
    if (trace && cpl_write)
      $display("trace %0d: cpl write entry %0d live %0d", cycle, cpl_write_idx, cpl_write_live);
    if (trace && reinit) $display("trace %0d: reinit", cycle);
    if (trace && alloc_valid) $display("trace %0d: alloc entry %0d", cycle, alloc_idx);
    track_ring();
    classify_stage1();
    stage1_serial = taken;
  endtask

  // environment
  function automatic void live_remove(input int e);
    foreach (live_list[k])
    if (live_list[k] == e) begin
      live_list.delete(k);
      break;
    end
  endfunction

  // a new request of an entry is not answered while the abort of the previous one waits for
  // its take, that case is left to its own directed test
  function automatic int pick_write_entry();
    int e;
    for (int probe = 0; probe < 8 && live_list.size() > 0; probe++) begin
      e = live_list[rand_below(live_list.size())];
      if (cycle + 1 >= entry_alloc_cycle[e] + FirstCplDelay && entry_waiting_abort[e] == 0)
        return e;
    end
    return -1;
  endfunction

  // mostly timeouts, long after the allocation, and now and then a sweep that may come a
  // few cycles after it
  function automatic int pick_abort_entry();
    int want;
    int e;
    int fallback = -1;
    bit sweep;
    want  = rand_below(4);
    sweep = chance(100);
    for (int probe = 0; probe < 12 && live_list.size() > 0; probe++) begin
      e = live_list[rand_below(live_list.size())];
      if (!sweep && cycle + 1 < entry_alloc_cycle[e] + FirstCplDelay) continue;
      if (entry_in_ring[e] == want || (want == 3 && entry_in_ring[e] > 3)) return e;
      fallback = e;
    end
    return fallback;
  endfunction

  // a nearly empty free list hands out the entry freed last
  function automatic int pick_free_entry();
    int e;
    while (recent_free.size() > 0 && chance(
        700
    )) begin
      e = recent_free.pop_back();
      if (entry_state[e] == E_FREE && (entry_held[e] == 0 || reuse_while_held)) return e;
    end
    for (int probe = 0; probe < 16; probe++) begin
      e = rand_below(Entries);
      if (entry_state[e] == E_FREE && (entry_held[e] == 0 || reuse_while_held)) return e;
    end
    return -1;
  endfunction

  function automatic void push_ur();
    local_req_t req;
    req.hdr = make_hdr(next_serial++, CplStatusUr);
    req.idx = -1;
    ur_fifo.push_back(req);
  endfunction

  // With free_now the entry is handed on before the abort is taken. The tracker keeps the entry
  // until the take, and the random phases use this only to stress the egress.
  function automatic void push_abort(input int e, input bit free_now = 1'b0);
    local_req_t req;
    req.hdr = make_hdr(next_serial++, CplStatusCa);
    req.idx = e;
    req.gen = entry_gen[e];
    req.follows = entry_matched[e] != 0;
    ca_fifo.push_back(req);
    entry_waiting_abort[e]++;
    entry_state[e] = free_now ? E_FREE : E_ABORTING;
    if (free_now) recent_free.push_back(e);
    live_remove(e);
  endfunction

  task automatic drive();
    bit do_write;
    bit do_pop;
    bit do_alloc;
    bit do_reinit;
    int write_idx;
    int a_idx;
    int e;
    longint next = cycle + 1;

    do_write = 1'b0;
    do_alloc = 1'b0;
    do_reinit = 1'b0;
    write_idx = 0;
    a_idx = 0;
    pending_write_old = 1'b0;
    pending_write_live = 1'b1;

    // reinit once the unit is drained
    if (reinit_request && held_count == 0 && stage1_serial < 0 && ur_fifo.size() == 0
        && ca_fifo.size() == 0 && !ur_valid && !ca_valid)
      do_reinit = 1'b1;

    // random traffic
    if (random_traffic && !do_reinit) begin
      if (!quiet && ur_fifo.size() < 6 && chance(ur_permille)) push_ur();
      if (!quiet && ca_fifo.size() < 6 && chance(abort_permille)) begin
        e = pick_abort_entry();
        if (e >= 0) push_abort(e, chance(free_at_abort_permille));
      end
      if (live_list.size() < max_live && chance(alloc_permille)) begin
        e = pick_free_entry();
        if (e >= 0) begin
          do_alloc = 1'b1;
          a_idx = e;
        end
      end
      if (chance(write_permille) && ring.size() < RingDepth) begin
        e = pick_write_entry();
        if (e >= 0 && !(do_alloc && e == a_idx)) begin
          do_write = 1'b1;
          write_idx = e;
          pending_write_gen = entry_gen[e];
          entry_matched[e]++;
          // the last completion frees its entry at the lookup and is not recorded
          if (chance(last_permille)) begin
            pending_write_live = 1'b0;
            entry_state[e] = E_FREE;
            live_remove(e);
          end
        end
      end
      // an entry freed later than its last lookup (nullify, quarantine end)
      if (chance(free_permille) && live_list.size() > 0) begin
        e = live_list[rand_below(live_list.size())];
        if (!(do_write && e == write_idx)) begin
          entry_state[e] = E_FREE;
          live_remove(e);
        end
      end
    end

    // directed traffic
    if (!do_reinit && !do_alloc && alloc_fifo.size() > 0) begin
      do_alloc = 1'b1;
      a_idx = alloc_fifo.pop_front();
    end
    if (!do_reinit && !do_write && write_fifo.size() > 0 && ring.size() < RingDepth) begin
      write_req_t w;
      w = write_fifo.pop_front();
      do_write = 1'b1;
      write_idx = w.idx;
      pending_write_old = w.old_request;
      pending_write_live = w.live;
      pending_write_gen = entry_gen[w.idx] - (w.old_request ? 1 : 0);
      if (w.old_request && !old_writes_allowed) tb_bug("old request write outside its case");
    end
    if (do_alloc) begin
      entry_matched[a_idx] = 0;
      entry_state[a_idx] = E_LIVE;
      entry_alloc_cycle[a_idx] = next;
      live_list.push_back(a_idx);
    end

    // pops of the cpl ring
    case (pop_mode)
      POP_NONE: do_pop = 1'b0;
      POP_ALL: do_pop = 1'b1;
      POP_RANDOM: do_pop = chance(pop_permille);
      default: do_pop = pop_at.exists(next);
    endcase
    do_pop = do_pop && ring.size() > 0 && !do_reinit;

    reinit <= do_reinit;
    if (do_reinit) reinit_request = 1'b0;
    cpl_write <= do_write;
    cpl_write_idx <= IdxW'(write_idx);
    cpl_write_live <= do_write ? pending_write_live : rand32() % 2 == 0;
    far_hdr_write <= do_write || (!do_reinit && chance(other_hdr_permille));
    cpl_pop <= do_pop;
    alloc_valid <= do_alloc;
    alloc_idx <= IdxW'(a_idx);
    ur_valid <= ur_fifo.size() > 0 && !do_reinit;
    ur_hdr <= ur_fifo.size() > 0 ? ur_fifo[0].hdr : {rand32(), rand32(), rand32(), rand32()};
    ca_valid <= ca_fifo.size() > 0 && !do_reinit;
    ca_hdr <= ca_fifo.size() > 0 ? ca_fifo[0].hdr : {rand32(), rand32(), rand32(), rand32()};
    ca_idx <= ca_fifo.size() > 0 ? IdxW'(ca_fifo[0].idx) : IdxW'(rand32());
    ca_follows <= ca_fifo.size() > 0 ? ca_fifo[0].follows : rand32() % 2 == 0;
    head_enable <= {chance(head_permille), chance(head_permille)};
    pick_one <= one_pick;
    prefer_released <= rand32() % 2 == 0;
  endtask

  task automatic drive_idle();
    reinit <= 1'b0;
    cpl_write <= 1'b0;
    cpl_write_idx <= '0;
    cpl_write_live <= 1'b0;
    far_hdr_write <= 1'b0;
    cpl_pop <= 1'b0;
    alloc_valid <= 1'b0;
    alloc_idx <= '0;
    ur_valid <= 1'b0;
    ur_hdr <= '0;
    ca_valid <= 1'b0;
    ca_hdr <= '0;
    ca_idx <= '0;
    ca_follows <= 1'b0;
    head_enable <= '0;
    pick_one <= 1'b0;
    prefer_released <= 1'b0;
  endtask

  always @(posedge clk) begin
    if (cycle > WatchdogCycles) begin
      $display("FAIL %s: watchdog in case %s (cycle %0d)", Name, case_name, cycle);
      $fatal(1, "watchdog");
    end
    if (reset_cycles > 0) begin
      reset_cycles--;
      rst_n <= 1'b0;
      clear_model();
      drive_idle();
    end else begin
      if (rst_n) monitor();
      rst_n <= 1'b1;
      drive();
    end
    cycle++;
  end

  // sequencer helpers, all run between clock edges
  task automatic step(input int n = 1);
    repeat (n) @(negedge clk);
  endtask

  function automatic void quiet_knobs();
    random_traffic = 1'b0;
    quiet = 1'b0;
    reuse_while_held = 1'b0;
    old_writes_allowed = 1'b0;
    pop_mode = POP_NONE;
    head_permille = 1000;
    one_pick = 1'b0;
    free_permille = 0;
    free_at_abort_permille = 0;
    other_hdr_permille = 0;
  endfunction

  task automatic start_case(input string name);
    quiet_knobs();
    case_name = name;
    case_errors = 0;
    reset_cycles = 4;
    step(8);
  endtask

  function automatic bit idle();
    return ur_fifo.size() == 0 && ca_fifo.size() == 0 && write_fifo.size() == 0
        && alloc_fifo.size() == 0 && held_count == 0 && stage1_serial < 0 && ring.size() == 0;
  endfunction

  task automatic wait_until_idle(input int limit, output bit ok);
    int waited = 0;
    ok = 1'b0;
    while (waited < limit) begin
      if (idle()) begin
        ok = 1'b1;
        return;
      end
      step();
      waited++;
    end
  endtask

  task automatic end_case();
    bit ok;
    random_traffic = 1'b0;
    pop_mode = POP_ALL;
    head_permille = 1000;
    other_hdr_permille = 0;
    wait_until_idle(DrainLimit, ok);
    if (!ok) begin
      error($sformatf(
            "not drained: %0d local completions held, %0d urs and %0d aborts not taken",
            held_count,
            ur_fifo.size(),
            ca_fifo.size()
            ));
      describe_outstanding(8);
    end
    step(4);
    if (case_errors == 0) begin
      passed_cases++;
      $display("case %s: ok", case_name);
    end else begin
      failed_cases++;
      failed_list.push_back(case_name);
      $display("case %s: %0d errors", case_name, case_errors);
    end
  endtask

  task automatic alloc_entries(input int first, input int number);
    for (int e = first; e < first + number; e++) alloc_fifo.push_back(e);
    while (alloc_fifo.size() > 0) step();
    step();
  endtask

  task automatic write_cpl(input int e, input bit old_request = 1'b0, input bit live = 1'b1);
    write_req_t w;
    w.idx = e;
    w.old_request = old_request;
    w.live = live;
    if (!old_request) entry_matched[e]++;
    write_fifo.push_back(w);
  endtask

  task automatic wait_writes();
    while (write_fifo.size() > 0) step();
    step();
  endtask

  task automatic wait_takes(input int limit);
    int waited = 0;
    while ((ur_fifo.size() > 0 || ca_fifo.size() > 0) && waited < limit) begin
      step();
      waited++;
    end
    if (ur_fifo.size() > 0 || ca_fifo.size() > 0)
      error($sformatf(
            "%0d urs and %0d aborts not taken within %0d cycles",
            ur_fifo.size(),
            ca_fifo.size(),
            limit
            ));
    step();
  endtask

  // every local completion held must be out within the bound, no cpl pop needed
  task automatic expect_only_held_left(input int limit, input int held_left);
    int waited = 0;
    while (held_count > held_left && waited < limit) begin
      step();
      waited++;
    end
    if (held_count != held_left) begin
      error($sformatf(
            "%0d local completions held after %0d cycles without cpl pops, expected %0d",
            held_count,
            limit,
            held_left
            ));
      describe_outstanding(6);
    end
  endtask

  task automatic request_reinit();
    int waited = 0;
    reinit_request = 1'b1;
    while (reinit_request && waited < 200) begin
      step();
      waited++;
    end
    if (reinit_request) begin
      error($sformatf("no reinit within 200 cycles, %0d local completions held", held_count));
      reinit_request = 1'b0;
    end
  endtask

  // directed cases
  task automatic case_direct_without_pops();
    start_case("direct_without_pops");
    alloc_entries(0, 16);
    step(FirstCplDelay);
    for (int k = 0; k < 40; k++) write_cpl(k % 4);
    wait_writes();
    // urs and aborts of entries with nothing in the ring go out with the ring stalled
    for (int k = 0; k < 10; k++) begin
      push_ur();
      push_abort(4 + k);
      if (k % 4 == 3) step(20);
    end
    wait_takes(200);
    expect_only_held_left(20, 0);
    // one at a time for the latency
    for (int k = 0; k < 6; k++) begin
      push_ur();
      step(10);
    end
    expect_only_held_left(10, 0);
    end_case();
  endtask

  task automatic case_held_by_own_completions();
    start_case("held_by_own_completions");
    alloc_entries(10, 12);
    step(FirstCplDelay);
    // entries 10..12 get 1..3 completions, interleaved with other entries
    for (int k = 0; k < 3; k++) begin
      write_cpl(20);
      write_cpl(10 + k);
      write_cpl(21);
      if (k >= 1) write_cpl(11);
      if (k >= 2) write_cpl(12);
    end
    write_cpl(21);
    wait_writes();
    push_abort(10);
    push_abort(11);
    push_abort(12);
    push_abort(13);
    push_ur();
    wait_takes(50);
    step(100);
    if (held_count != 3) error($sformatf("%0d held with the ring stalled, expected 3", held_count));
    // pop one at a time, each abort leaves only after its own last completion
    pop_mode = POP_SCHEDULED;
    for (int k = 0; k < 14; k++) begin
      pop_at[cycle+1+8*k] = 1'b1;
    end
    step(130);
    if (held_count != 0) error($sformatf("%0d held after every completion popped", held_count));
    end_case();
  endtask

  task automatic case_pop_race();
    start_case("pop_race");
    alloc_entries(30, 10);
    step(FirstCplDelay);
    for (int offset = -1; offset <= 4; offset++) begin
      int e = 31 + offset;
      write_cpl(e);
      wait_writes();
      step(3);
      pop_mode = POP_SCHEDULED;
      pop_at[cycle+2+offset] = 1'b1;
      step();
      push_abort(e);
      step(20);
      if (held_count != 0)
        error($sformatf(
              "abort with its completion popped %0d cycles from the take still held", offset));
    end
    // two completions, the last one popping in stage 1
    write_cpl(38);
    write_cpl(38);
    wait_writes();
    step(3);
    pop_at[cycle+2] = 1'b1;
    pop_at[cycle+3] = 1'b1;
    step();
    push_abort(38);
    step(20);
    end_case();
  endtask

  task automatic case_write_then_abort();
    start_case("write_then_abort");
    alloc_entries(40, 4);
    step(FirstCplDelay);
    // the abort is valid in the cycle of the write or in the next one, and is taken in the
    // cycle after the write either way
    for (int k = 0; k < 4; k++) begin
      write_cpl(40 + k);
      if (k % 2) step();
      push_abort(40 + k);
      step(k + 2);
    end
    wait_takes(50);
    step(50);
    if (held_count != 4) error($sformatf("%0d held with the ring stalled, expected 4", held_count));
    end_case();
  endtask

  task automatic case_old_completion_after_alloc();
    start_case("old_completion_after_alloc");
    old_writes_allowed = 1'b1;
    alloc_entries(50, 6);
    step(FirstCplDelay);
    for (int k = 0; k < 6; k++) write_cpl(50 + k);
    wait_writes();

    // the last completion of the old request lands 1 to 3 cycles after the entry is handed on
    for (int k = 0; k < 3; k++) begin
      entry_state[50+k] = E_FREE;
      live_remove(50 + k);
      alloc_fifo.push_back(50 + k);
      step();
      step(k);
      write_cpl(50 + k, 1'b1, 1'b0);
      step(4);
    end
    // the same with a completion of the new request as well
    for (int k = 3; k < 6; k++) begin
      entry_state[50+k] = E_FREE;
      live_remove(50 + k);
      alloc_fifo.push_back(50 + k);
      step();
      step(k - 3);
      write_cpl(50 + k, 1'b1, 1'b0);
      step(4);
    end
    step(FirstCplDelay);
    for (int k = 3; k < 6; k++) write_cpl(50 + k);
    wait_writes();
    step(10);

    // new requests aborted: 50..52 owe nothing, 53..55 wait for their own completion
    for (int k = 0; k < 6; k++) push_abort(50 + k);
    wait_takes(50);
    expect_only_held_left(20, 3);
    pop_mode = POP_ALL;
    step(40);
    end_case();
  endtask

  task automatic case_direct_full();
    bit ready_seen;
    start_case("direct_full");
    head_permille = 0;
    alloc_entries(60, 20);
    step(FirstCplDelay);
    for (int k = 0; k < 5; k++) write_cpl(60 + k);
    wait_writes();
    for (int k = 0; k < 5; k++) push_abort(60 + k);
    wait_takes(50);
    other_hdr_permille = 300;
    for (int k = 0; k < DirectDepth + 60; k++) push_ur();
    for (int k = 0; k < 10; k++) push_abort(65 + k);
    step(2 * DirectDepth);
    if (held_count != DirectDepth + 5)
      error($sformatf(
            "%0d held with the direct queue full, expected %0d", held_count, DirectDepth + 5));
    ready_seen = 1'b0;
    for (int k = 0; k < 50; k++) begin
      if (ur_ready === 1'b1 || ca_ready === 1'b1) ready_seen = 1'b1;
      step();
    end
    if (ready_seen) error("take ready with the direct queue full");
    head_permille = 1000;
    wait_takes(3 * DirectDepth);
    pop_mode = POP_ALL;
    end_case();
  endtask

  task automatic case_released_full();
    start_case("released_full");
    head_permille = 0;
    reuse_while_held = 1'b1;
    alloc_entries(0, Entries);
    step(FirstCplDelay);
    for (int e = 0; e < Entries; e++) write_cpl(e);
    wait_writes();
    for (int e = 0; e < Entries; e++) push_abort(e);
    wait_takes(2 * Entries);
    step(20);
    if (held_count != Entries) error($sformatf("%0d parked, expected %0d", held_count, Entries));
    // reused entries park more aborts than there are entries, up to a full ring
    alloc_entries(0, RingDepth - Entries);
    step(FirstCplDelay);
    for (int e = 0; e < RingDepth - Entries; e++) write_cpl(e);
    wait_writes();
    for (int e = 0; e < RingDepth - Entries; e++) push_abort(e);
    wait_takes(2 * Entries);
    step(20);
    if (held_count != RingDepth)
      error($sformatf("%0d parked, expected %0d", held_count, RingDepth));
    for (int k = 0; k < DirectDepth; k++) push_ur();
    wait_takes(2 * DirectDepth);
    step(20);
    // every parked abort moves to the released queue with both heads stalled
    pop_mode = POP_ALL;
    step(RingDepth + 40);
    if (held_count != RingDepth + DirectDepth)
      error($sformatf(
            "%0d held after the releases, expected %0d", held_count, RingDepth + DirectDepth));
    if (released_order.size() != RingDepth)
      error($sformatf("model released %0d", released_order.size()));
    step(20);
    one_pick = 1'b1;
    head_permille = 1000;
    end_case();
  endtask

  task automatic case_reinit();
    bit ok;
    start_case("reinit");
    alloc_entries(100, 16);
    step(FirstCplDelay);
    for (int k = 0; k < 12; k++) write_cpl(100 + k % 6);
    wait_writes();
    pop_mode = POP_SCHEDULED;
    pop_at[cycle+2] = 1'b1;
    pop_at[cycle+3] = 1'b1;
    step(6);
    push_ur();
    wait_takes(20);
    expect_only_held_left(20, 0);

    // the ring still holds completions of 100..105, the unit is empty
    request_reinit();
    step(2);
    if (ring.size() != 0) tb_bug("ring not emptied by reinit");

    // records before the reinit are gone, the sequence counters restart
    for (int k = 0; k < 10; k++) write_cpl(110 + k % 3);
    wait_writes();
    for (int k = 0; k < 6; k++) push_abort(100 + k);
    push_abort(110);
    push_abort(113);
    wait_takes(50);
    expect_only_held_left(30, 1);
    pop_mode = POP_ALL;
    wait_until_idle(200, ok);
    if (!ok) error("not drained after the reinit");

    // a second reinit with completions left in the ring after a release
    pop_mode = POP_NONE;
    alloc_entries(120, 4);
    step(FirstCplDelay);
    for (int k = 0; k < 4; k++) write_cpl(120 + k);
    wait_writes();
    push_abort(120);
    wait_takes(20);
    step(20);
    if (held_count != 1) error($sformatf("%0d held before the release, expected 1", held_count));
    pop_mode = POP_SCHEDULED;
    pop_at[cycle+1] = 1'b1;
    expect_only_held_left(10, 0);
    request_reinit();
    push_abort(121);
    wait_takes(20);
    expect_only_held_left(20, 0);
    end_case();
  endtask

  task automatic case_alternation();
    start_case("alternation");
    alloc_entries(130, 40);
    step(FirstCplDelay);
    contended_takes = 0;
    for (int k = 0; k < 30; k++) begin
      push_ur();
      push_abort(130 + k);
    end
    other_hdr_permille = 200;
    wait_takes(200);
    if (contended_takes < 20) error($sformatf("only %0d takes with both waiting", contended_takes));
    end_case();
  endtask

  // an abort of a request on a reused entry must not wait for the previous request's
  // completions, also when it comes a few cycles after the allocation (a sweep)
  task automatic case_early_abort_after_reuse();
    start_case("early_abort_after_reuse");
    alloc_entries(200, 4);
    step(FirstCplDelay);
    // 200 and 201 end with a whole last completion, 202 and 203 are freed after their
    // completions were written
    write_cpl(200, 1'b0, 1'b0);
    write_cpl(201, 1'b0, 1'b0);
    write_cpl(202);
    write_cpl(203);
    write_cpl(203);
    wait_writes();
    for (int k = 0; k < 4; k++) begin
      entry_state[200+k] = E_FREE;
      live_remove(200 + k);
      alloc_fifo.push_back(200 + k);
      step(2 + 2 * k);
      push_abort(200 + k);
      step(20);
    end
    wait_takes(20);
    expect_only_held_left(20, 0);
    end_case();
  endtask

  // entries reused while the abort of their previous request is still parked
  task automatic case_reuse_while_parked();
    start_case("reuse_while_parked");
    reuse_while_held = 1'b1;
    alloc_entries(300, 2);
    step(FirstCplDelay);
    write_cpl(301);
    write_cpl(300);
    wait_writes();
    push_abort(300);
    wait_takes(20);
    step(10);
    alloc_entries(300, 1);
    step(FirstCplDelay);
    write_cpl(300);
    wait_writes();
    push_abort(300);
    wait_takes(20);
    step(10);
    // a third request on the same entry, aborted with nothing in the ring
    alloc_entries(300, 1);
    step(FirstCplDelay);
    push_abort(300);
    wait_takes(20);
    step(20);
    if (held_count != 2) error($sformatf("%0d held with the ring stalled, expected 2", held_count));
    pop_mode = POP_SCHEDULED;
    for (int k = 0; k < 3; k++) pop_at[cycle+1+10*k] = 1'b1;
    step(40);
    end_case();
  endtask

  // random traffic
  task automatic random_phase(input int cycles, input int profile);
    longint stop_at = cycle + cycles;
    longint next_change = cycle;
    longint next_reinit = cycle + 3000 + rand_below(4000);
    int choice;
    random_traffic = 1'b1;
    quiet = 1'b0;
    reuse_while_held = 1'b1;
    pop_mode = POP_RANDOM;
    while (cycle < stop_at) begin
      if (cycle >= next_change && !quiet) begin
        next_change = cycle + 50 + rand_below(profile == 2 ? 3000 : 800);
        choice = rand_below(6);
        case (choice)
          0: pop_permille = 0;
          1: pop_permille = 100;
          2: pop_permille = 500;
          3: pop_permille = 900;
          default: pop_permille = 1000;
        endcase
        choice = rand_below(profile == 1 ? 3 : 5);
        case (choice)
          0: head_permille = 0;
          1: head_permille = 300;
          2: head_permille = 700;
          default: head_permille = 1000;
        endcase
        ur_permille = (profile == 3) ? 400 : 20 + rand_below(120);
        abort_permille = (profile == 3) ? 400 : 20 + rand_below(150);
        write_permille = 100 + rand_below(500);
        other_hdr_permille = rand_below(250);
        alloc_permille = 50 + rand_below(200);
        last_permille = 100 + rand_below(500);
        max_live = (profile == 3) ? 400 : 16 + rand_below(100);
        free_permille = rand_below(20);
        free_at_abort_permille = rand_below(2) ? 0 : rand_below(600);
        one_pick = rand_below(2);
      end
      if (cycle >= next_reinit && !quiet) begin
        // drain, reinit while empty, go on
        quiet = 1'b1;
        pop_permille = 1000;
        head_permille = 1000;
        reinit_request = 1'b1;
      end
      if (quiet && !reinit_request) begin
        quiet = 1'b0;
        next_reinit = cycle + 3000 + rand_below(6000);
        next_change = cycle;
      end
      step();
    end
    random_traffic = 1'b0;
    quiet = 1'b0;
    reinit_request = 1'b0;
  endtask

  // The entry of an aborted request is handed on while the abort waits for a full direct
  // queue. This is the egress's own margin, since the tracker hands the entry on only after the
  // take, so the new request is never answered before it.
  task automatic case_abort_after_handover();
    start_case("abort_after_handover");
    reuse_while_held = 1'b1;
    alloc_entries(400, 4);
    step(FirstCplDelay);
    for (int k = 0; k < 4; k++) write_cpl(400 + k);
    wait_writes();

    // fill the direct queue, then abort with the entries freed at once
    head_permille = 0;
    for (int k = 0; k < DirectDepth; k++) push_ur();
    wait_takes(2 * DirectDepth);
    for (int k = 0; k < 4; k++) push_abort(400 + k, 1'b1);
    step(5);
    alloc_entries(400, 4);
    head_permille = 1000;
    wait_takes(2 * DirectDepth);
    expect_only_held_left(2 * DirectDepth, 4);

    // the old completions pop first and free the aborts of their own requests
    pop_mode = POP_SCHEDULED;
    for (int k = 0; k < 4; k++) pop_at[cycle+1+10*k] = 1'b1;
    step(45);
    if (held_count != 0) error($sformatf("%0d held after their completions popped", held_count));
    end_case();
  endtask

  // The aborts wait for a full direct queue with their entries still taken, and the entries are
  // handed on once the aborts are taken. The new requests are answered before the old
  // completions pop, and every abort must wait for its own request's completion only.
  task automatic case_handover_after_take();
    start_case("handover_after_take");
    reuse_while_held = 1'b1;
    alloc_entries(400, 4);
    step(FirstCplDelay);
    for (int k = 0; k < 4; k++) write_cpl(400 + k);
    wait_writes();

    head_permille = 0;
    for (int k = 0; k < DirectDepth; k++) push_ur();
    wait_takes(2 * DirectDepth);
    for (int k = 0; k < 4; k++) push_abort(400 + k);
    step(100);
    if (ca_fifo.size() != 4) error($sformatf("%0d aborts taken with the direct queue full",
                                             4 - ca_fifo.size()));
    head_permille = 1000;
    wait_takes(2 * DirectDepth);
    expect_only_held_left(2 * DirectDepth, 4);

    // a new request is answered no sooner than a link round trip
    for (int k = 0; k < 4; k++)
      if (entry_waiting_abort[400+k] != 0 || entry_state[400+k] != E_FREE)
        tb_bug("entry handed on before its abort was taken");
    alloc_entries(400, 4);
    step(100);
    for (int k = 0; k < 4; k++) write_cpl(400 + k);
    wait_writes();

    // the old completions pop first and free the aborts of their own requests
    pop_mode = POP_SCHEDULED;
    for (int k = 0; k < 4; k++) pop_at[cycle+1+10*k] = 1'b1;
    step(45);
    if (held_count != 0) error($sformatf("%0d held after their completions popped", held_count));

    // the new requests are aborted in turn and wait for their own completions
    for (int k = 0; k < 4; k++) push_abort(400 + k);
    wait_takes(20);
    step(10);
    if (held_count != 4)
      error($sformatf("%0d held behind the new completions, expected 4", held_count));
    for (int k = 0; k < 4; k++) pop_at[cycle+1+10*k] = 1'b1;
    step(45);
    if (held_count != 0) error($sformatf("%0d held after their completions popped", held_count));
    end_case();
  endtask

  // a reset with both queues, the park slots and the ring in use
  task automatic case_reset_under_traffic();
    start_case("reset_under_traffic");
    random_phase(3000, 3);
    random_traffic = 1'b1;
    pop_mode = POP_NONE;
    head_permille = 0;
    step(400);
    random_traffic = 1'b0;
    step(4);
    if (held_count < 50) error($sformatf("only %0d held before the reset", held_count));
    reset_cycles = 4;
    step(8);
    if (count !== '0 || empty !== 1'b1) error("count or empty after the reset");
    random_phase(6000, 0);
    end_case();
  endtask

  task automatic case_random(input int cycles);
    int profile_cycles;
    start_case("random");
    for (int k = 0; k < 4; k++) aborts_by_holding[k] = 0;
    releases_seen  = 0;
    handover_takes = 0;
    profile_cycles = cycles / 4;
    for (int profile = 0; profile < 4; profile++) random_phase(profile_cycles, profile);
    $display("random: aborts with 0/1/2/3+ completions in the ring %0d/%0d/%0d/%0d",
             aborts_by_holding[0], aborts_by_holding[1], aborts_by_holding[2],
             aborts_by_holding[3]);
    $display(
        "random: %0d released, %0d reinits, %0d refusals for a full direct queue, count up to %0d",
        releases_seen, reinits_done, full_refusals, max_count_seen);
    for (int k = 0; k < 4; k++)
      if (aborts_by_holding[k] < 20)
        error($sformatf("%0d aborts with %0d in the ring", aborts_by_holding[k], k));
    if (releases_seen < 50) error($sformatf("only %0d parked aborts released", releases_seen));
    if (reinits_done < 2) error($sformatf("only %0d reinits", reinits_done));
    $display("random: %0d aborts taken after their entry was handed on", handover_takes);
    if (handover_takes < 10) error($sformatf("only %0d aborts after a handover", handover_takes));
    end_case();
  endtask

  initial begin
    int unsigned seed;
    int cycles;
    string only;
    if (!$value$plusargs("seed=%d", seed)) seed = DefaultSeed;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = RandomCycles;
    if (!$value$plusargs("case=%s", only)) only = "";
    if (ANSWERED_CASE) only = "handover_after_take";
    trace = $test$plusargs("trace");
    rng_state = {32'h9e37_79b9, seed} ^ 64'h2545_f491_4f6c_dd1d;
    repeat (4) void'(rand32());
    $display("%s: seed %0d", Name, seed);
    clear_model();

    if (only == "" || only == "direct_without_pops") case_direct_without_pops();
    if (only == "" || only == "held_by_own_completions") case_held_by_own_completions();
    if (only == "" || only == "pop_race") case_pop_race();
    if (only == "" || only == "write_then_abort") case_write_then_abort();
    if (only == "" || only == "old_completion_after_alloc") case_old_completion_after_alloc();
    if (only == "" || only == "alternation") case_alternation();
    if (only == "" || only == "reinit") case_reinit();
    if (only == "" || only == "direct_full") case_direct_full();
    if (only == "" || only == "released_full") case_released_full();
    if (only == "" || only == "random") case_random(cycles);
    if (only == "" || only == "early_abort_after_reuse") case_early_abort_after_reuse();
    if (only == "" || only == "reuse_while_parked") case_reuse_while_parked();
    if (only == "" || only == "reset_under_traffic") case_reset_under_traffic();
    if (only == "" || only == "abort_after_handover") case_abort_after_handover();
    if (only == "" || only == "handover_after_take") case_handover_after_take();

    $display("aborts whose completion popped in the take or stage 1 cycle: %0d", pop_race_direct);
    $display(
        "latency from take to head_valid %0d to %0d cycles, from the freeing pop %0d to %0d cycles",
        direct_latency_min, direct_latency_max, release_latency_min, release_latency_max);
    if (passed_cases + failed_cases == 0) begin
      $display("FAIL %s: no case selected by +case=%s", Name, only);
      $fatal(1, "no case");
    end
    if (errors != 0) begin
      $display("FAIL %s: %0d errors in %0d of %0d cases", Name, errors, failed_cases,
               passed_cases + failed_cases);
      foreach (failed_list[k]) $display("  failed case %s", failed_list[k]);
      $fatal(1, "errors");
    end
    $display("PASS %s (%0d cases, %0d local completions checked)", Name, passed_cases,
             total_head_pops);
    $finish;
  end

endmodule
