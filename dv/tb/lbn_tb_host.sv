module lbn_tb_host
  import lbn_pkg::*;
  import lbn_tb_pkg::*;
  import lbn_tb_scoreboard::*;
#(
    parameter int DIE  = 0,
    parameter int HOST = 0
) (
    input logic clk,
    input logic rst_n,

    output logic                                         ing_hdr_valid,
    input  logic                                         ing_hdr_ready,
    output tlp_hdr_t                                     ing_hdr,
    output logic                                         ing_data_valid,
    input  logic                                         ing_data_ready,
    output logic     [ PortDataW-1:0]                    ing_data,
    output logic                                         ing_data_last,
    output logic                                         ing_data_discontinue,
    input  logic     [NumClasses-1:0]                    ing_cred_hdr_inc,
    input  logic     [NumClasses-1:0][ PortCredIncW-1:0] ing_cred_data_inc,
    input  logic     [NumClasses-1:0][ PortCredHdrW-1:0] ing_cred_hdr_init,
    input  logic     [NumClasses-1:0][PortCredDataW-1:0] ing_cred_data_init,

    input  logic                                         egr_hdr_valid,
    output logic                                         egr_hdr_ready,
    input  tlp_hdr_t                                     egr_hdr,
    input  logic                                         egr_data_valid,
    output logic                                         egr_data_ready,
    input  logic     [ PortDataW-1:0]                    egr_data,
    input  logic                                         egr_data_last,
    input  logic                                         egr_data_discontinue,
    output logic     [NumClasses-1:0]                    egr_cred_hdr_inc,
    output logic     [NumClasses-1:0][ PortCredIncW-1:0] egr_cred_data_inc,
    output logic     [NumClasses-1:0][ PortCredHdrW-1:0] egr_cred_hdr_init,
    output logic     [NumClasses-1:0][PortCredDataW-1:0] egr_cred_data_init,

    output logic link_up,
    output logic hot_reset,
    input  logic far_link_up,
    input  logic far_hot_reset,
    input  logic err_irq
);

  typedef struct {
    logic [PortDataW-1:0] data;
    logic last;
    logic discontinue;
  } beat_t;

  typedef struct {
    longint due;
    int cls;
    int hdr;
    int data;
  } release_t;

  lbn_tb_host_ctl ctl;
  lbn_tb_sb sb;
  longint cycle = 0;

  // ingress state
  lbn_tb_tlp hdr_pending[$];
  lbn_tb_tlp data_pending[$];
  lbn_tb_tlp cpl_queue[$];
  longint cpl_due[$];
  int data_beat = 0;
  int pause_left = 0;
  bit pause_held = 0;
  bit pause_open = 0;
  int link_up_cycles = 0;
  logic [NumClasses-1:0][PortCredHdrW-1:0] ing_hdr_init_seen = '0;
  logic [NumClasses-1:0][PortCredDataW-1:0] ing_data_init_seen = '0;

  // egress state
  lbn_tb_tlp egr_wait_data[$];
  lbn_tb_tlp egr_order[$];
  beat_t beat_buffer[$];
  time hdr_valid_since = 0;
  bit hdr_valid_seen = 0;
  int egr_hdr_avail[NumClasses];
  int egr_data_avail[NumClasses];
  release_t releases[$];
  int release_hdr[NumClasses] = '{default: 0};
  int release_data[NumClasses] = '{default: 0};
  bit far_hot_reset_q = 0;
  int last_np_tag = -1;
  longint last_np_cycle = -1;
  bit far_link_up_q = 0;
  bit rst_n_q = 0;
  bit tunnel_seen = 0;
  bit port_flushed = 0;
  bit hot_reset_q = 0;
  bit link_up_q = 0;
  bit far_draining = 0;
  bit far_window = 0;
  bit egr_beat_held = 0;
  beat_t egr_beat_offered;

  initial begin
    ctl = get_host(DIE, HOST);
    sb  = get_sb();
    ing_hdr_valid = 1'b0;
    ing_hdr = '0;
    ing_data_valid = 1'b0;
    ing_data = '0;
    ing_data_last = 1'b0;
    ing_data_discontinue = 1'b0;
    egr_hdr_ready = 1'b0;
    egr_data_ready = 1'b0;
    egr_cred_hdr_inc = '0;
    egr_cred_data_inc = '0;
    egr_cred_hdr_init = '0;
    egr_cred_data_init = '0;
    link_up = 1'b0;
    hot_reset = 1'b0;
  end

  function automatic int credit_class(input tlp_hdr_t hdr);
    int cls = tlp_class_of(hdr);
    if (cls >= 0) return cls;
    if (hdr_type(hdr) == TypeCplLk) return CLASS_CPL;
    if (hdr_has_data(hdr)) return CLASS_P;
    return CLASS_NP;
  endfunction

  function automatic bit ing_credit_ok(input lbn_tb_tlp tlp);
    int cls = credit_class(tlp.hdr);
    int slots = hdr_has_data(tlp.hdr) ? data_units(hdr_length_dw(tlp.hdr)) : 0;
    if (!ctl.ing_cred_infinite_hdr[cls] && ctl.ing_cred_hdr[cls] < 1) return 0;
    if (!ctl.ing_cred_infinite_data[cls] && ctl.ing_cred_data[cls] < slots) return 0;
    return 1;
  endfunction

  function automatic void ing_credit_take(input lbn_tb_tlp tlp);
    int cls = credit_class(tlp.hdr);
    int slots = hdr_has_data(tlp.hdr) ? data_units(hdr_length_dw(tlp.hdr)) : 0;
    if (!ctl.ing_cred_infinite_hdr[cls]) ctl.ing_cred_hdr[cls] -= 1;
    if (!ctl.ing_cred_infinite_data[cls]) ctl.ing_cred_data[cls] -= slots;
  endfunction

  function automatic bit cpl_credit_ready();
    return ctl.egr_cred_hdr_init[CLASS_CPL] == 0 || egr_hdr_avail[CLASS_CPL] > 0;
  endfunction

  // room for the largest completion with data
  function automatic bit cpl_data_ready();
    return ctl.egr_cred_data_init[CLASS_CPL] == 0 ||
        egr_data_avail[CLASS_CPL] >= data_units(MaxPayloadDw);
  endfunction

  // a posted TLP for this port lacks P credits, so far completions may wait behind it
  function automatic bit posted_blocked();
    int slots;
    bit hdr_short = ctl.egr_cred_hdr_init[CLASS_P] != 0 && egr_hdr_avail[CLASS_P] < 1;
    bit data_short = ctl.egr_cred_data_init[CLASS_P] != 0 &&
        egr_data_avail[CLASS_P] < data_units(MaxPayloadDw);
    if (!hdr_short && !data_short) return 0;
    slots = sb.posted_slots(DIE, HOST);
    if (slots < 0) return 0;
    return hdr_short || egr_data_avail[CLASS_P] < slots;
  endfunction

  function automatic int port_state();
    int state = 0;
    int cls = tlp_class_of(egr_hdr);
    state[0] = egr_hdr_valid;
    state[1] = egr_hdr_ready;
    state[2] = egr_data_valid;
    state[3] = egr_data_ready;
    state[4] = cpl_credit_ready();
    state[5] = cpl_data_ready();
    state[6] = posted_blocked();
    state[7] = ctl.hold_class[CLASS_P] || ctl.hold_credits;
    state[8] = ctl.hold_class[CLASS_CPL] || ctl.hold_credits;
    if (egr_hdr_valid)
      state[10:9] = (cls == CLASS_P) ? 2'd0 : (cls == CLASS_NP) ? 2'd1 : (cls == CLASS_CPL) ? 2'd2 : 2'd3;
    state[11] = verbose && sb.cpl_behind_posted(DIE, HOST);
    state[19:12] = 8'((egr_hdr_avail[CLASS_P] > 255) ? 255 : egr_hdr_avail[CLASS_P]);
    state[27:20] = 8'((egr_data_avail[CLASS_P] > 255) ? 255 : egr_data_avail[CLASS_P]);
    return state;
  endfunction

  // commit one tlp to the port, tags of requests assigned here
  function automatic bit try_commit(input lbn_tb_tlp tlp);
    if (!ing_credit_ok(tlp)) return 0;
    if (tlp_class_of(tlp.hdr) == CLASS_NP || hdr_type(tlp.hdr) == TypeMemLk) begin
      int tag = ctl.alloc_tag();
      if (tag < 0) return 0;
      tlp.hdr = set_req_tag(tlp.hdr, 10'(tag));
    end
    ing_credit_take(tlp);
    hdr_pending.push_back(tlp);
    if (tlp.data_beats() > 0) data_pending.push_back(tlp);
    return 1;
  endfunction

  // completer side, answers from a memory model
  function automatic logic [31:0] memory_dw(input logic [63:0] addr);
    return 32'(addr[63:2] * 64'h9e37_79b9) ^ 32'h5a5a_0000 ^ 32'(DIE << 8 | HOST);
  endfunction

  function automatic lbn_tb_tlp make_cpl(input tlp_hdr_t req, input logic [2:0] status,
                                         input int byte_count, input logic [6:0] lower,
                                         input int length_dw, input logic [63:0] dw_addr);
    lbn_tb_tlp cpl = new();
    tlp_hdr_t  hdr = '0;
    hdr[31:29] = (length_dw > 0) ? FmtData3Dw : FmtNoData3Dw;
    hdr[28:24] = TypeCpl;
    hdr[22:20] = req[22:20];
    hdr[18] = req[18];
    hdr[13:12] = req[13:12];
    hdr[9:0] = 10'(length_dw);
    hdr[63:48] = random_function_id(ctl.requester_id());
    hdr[47:45] = status;
    hdr[43:32] = 12'(byte_count);
    hdr[95:80] = hdr_id(req);
    hdr[70:64] = lower;
    hdr = set_cpl_tag(hdr, req_tag(req));
    cpl.hdr = hdr;
    cpl.die = DIE;
    cpl.host = HOST;
    cpl.owed = 1;
    for (int i = 0; i < length_dw; i++) cpl.payload.push_back(memory_dw(dw_addr + 64'(4 * i)));
    return cpl;
  endfunction

  function automatic void answer(input tlp_hdr_t req);
    lbn_tb_tlp cpls[$];
    if (is_mrd(req)) begin
      int total = request_byte_count(req);
      logic [63:0] addr = request_first_byte(req);
      logic [63:0] stop = addr + 64'(total);
      int remaining = total;
      int split = ctl.cpl_split_bytes;
      while (remaining > 0) begin
        logic [63:0] boundary = ((addr / 64'(split)) + 1) * 64'(split);
        logic [63:0] chunk_end = (boundary < stop) ? boundary : stop;
        logic [63:0] dw_start = addr & ~64'd3;
        int length_dw = int'((chunk_end - dw_start + 3) / 4);
        cpls.push_back(make_cpl(req, CplStatusSc, remaining, addr[6:0], length_dw, dw_start));
        remaining -= int'(chunk_end - addr);
        addr = chunk_end;
      end
    end else if (is_atomic(req)) begin
      int bytes = (hdr_type(req) == TypeCas) ? hdr_length_dw(req) * 2 : hdr_length_dw(req) * 4;
      cpls.push_back(make_cpl(
                     req, CplStatusSc, bytes, hdr_addr(req) & 64'h7f, bytes / 4, hdr_addr(req)));
    end else if (hdr_has_data(req)) begin
      cpls.push_back(make_cpl(req, CplStatusSc, 4, 7'd0, 0, 64'd0));
    end else begin
      cpls.push_back(make_cpl(req, CplStatusSc, 4, 7'd0, 1, hdr_addr(req)));
    end
    foreach (cpls[i]) begin
      int natural = cpls[i].data_beats();
      if (natural > 0 && ctl.cpl_abandon_count > 0) begin
        if (ctl.cpl_abandon_skip > 0) begin
          ctl.cpl_abandon_skip--;
        end else begin
          ctl.cpl_abandon_count--;
          cpls[i].abandon = 1;
          cpls[i].beats = (ctl.cpl_abandon_beat + 1 < natural) ? ctl.cpl_abandon_beat + 1 : natural;
        end
      end
      // a pause goes to the abandoned completion while one is planned
      if (cpls[i].data_beats() > ctl.cpl_pause_beat && ctl.cpl_pause_beat > 0 &&
          ctl.cpl_pause_count > 0 && (cpls[i].abandon || ctl.cpl_abandon_count == 0)) begin
        ctl.cpl_pause_count--;
        cpls[i].pause_beat = ctl.cpl_pause_beat;
        cpls[i].pause_cycles = ctl.cpl_pause_cycles;
      end
      cpl_queue.push_back(cpls[i]);
      cpl_due.push_back(cycle + longint'(ctl.cpl_delay));
    end
  endfunction

  // checks on a whole tlp leaving the adapter
  function automatic void egress_done(input lbn_tb_tlp obs);
    int cls = tlp_class_of(obs.hdr);
    string where = $sformatf("die %0d host %0d", DIE, HOST);

    if (cls < 0) begin
      tb_error($sformatf("%s: egress with unsupported fmt/type %s", where, obs.describe()));
      return;
    end
    if (!hdr_is_4dw(obs.hdr) && obs.hdr[127:96] != 32'd0)
      tb_error($sformatf("%s: 3 DW header with nonzero DW3 %s", where, obs.describe()));
    if (hdr_has_data(obs.hdr) && hdr_length_dw(obs.hdr) > MaxPayloadDw)
      tb_error($sformatf("%s: payload above 512 bytes %s", where, obs.describe()));

    // discarded whole, its credits go back as for any tlp taken
    if (obs.cut) begin
      ctl.egr_cut++;
      sb.egress_cut(DIE, HOST, obs);
      releases.push_back('{cycle + longint'(ctl.cred_release_delay), cls, 1,
                         hdr_has_data(obs.hdr) ? data_units(hdr_length_dw(obs.hdr)) : 0});
      return;
    end

    ctl.egr_tlps++;
    ctl.egr_payload_bytes += longint'(obs.payload.size() * 4);
    if (ctl.measure) begin
      if (ctl.measure_bytes == 0) ctl.measure_first = $time;
      ctl.measure_bytes += longint'(obs.payload.size() * 4);
      ctl.measure_last = $time;
    end

    sb.egress(DIE, HOST, obs);

    releases.push_back('{cycle + longint'(ctl.cred_release_delay), cls, 1,
                       hdr_has_data(obs.hdr) ? data_units(obs.payload.size()) : 0});

    if (cls == CLASS_NP && !ctl.silent && !far_hot_reset &&
        !(is_mrd(obs.hdr) && ctl.unanswered_percent > 0 && chance(ctl.unanswered_percent)) &&
        !(is_mrd(obs.hdr) && ctl.unanswered_pages.exists(longint'(hdr_addr(obs.hdr) >> 12))))
      answer(obs.hdr);
  endfunction

  function automatic void egress_beats();
    while (egr_wait_data.size() > 0 && beat_buffer.size() > 0) begin
      lbn_tb_tlp obs = egr_wait_data[0];
      beat_t beat = beat_buffer.pop_front();
      int length = hdr_length_dw(obs.hdr);
      int index = obs.payload.size();
      int last_index = length - 1;

      // the adapter ended the tlp early, this extra beat carries no data
      if (beat.last && beat.discontinue) begin
        if (beat.data != '0)
          tb_error($sformatf(
                   "die %0d host %0d: discontinue beat with nonzero data after %0d DW of %s",
                   DIE,
                   HOST,
                   index,
                   obs.describe()
                   ));
        obs.cut = 1;
        obs.complete = 1;
        void'(egr_wait_data.pop_front());
        continue;
      end

      for (int i = 0; i < BeatDw && index + i <= last_index; i++)
      obs.payload.push_back(beat.data[i*DwW+:DwW]);
      if (obs.payload.size() == length) begin
        int used = length - index;
        if (!beat.last)
          tb_error(
              $sformatf(
              "die %0d host %0d: data_last missing on final beat of %s", DIE, HOST, obs.describe()
              ));
        if (used < BeatDw && (beat.data >> (used * DwW)) != '0)
          tb_error(
              $sformatf(
              "die %0d host %0d: unused bytes of last beat not zero, %s", DIE, HOST, obs.describe()
              ));
        void'(egr_wait_data.pop_front());
        obs.complete = 1;
      end else if (beat.last) begin
        tb_error($sformatf(
                 "die %0d host %0d: data_last after %0d of %0d DW, %s",
                 DIE,
                 HOST,
                 obs.payload.size(),
                 length,
                 obs.describe()
                 ));
        void'(egr_wait_data.pop_front());
        obs.complete = 1;
      end
    end

    // tlps leave in header order, a header may pass the data of the one before
    while (egr_order.size() > 0 && egr_order[0].complete) egress_done(egr_order.pop_front());
  endfunction

  // Requests not yet taken go back to the controller, everything else at the port is lost. A
  // hot reset with the link up keeps the adapter's egress credit counts, so the credits owed for
  // every TLP the port had taken are still returned, those cut off by the reset included.
  function automatic void port_reset(input bit keep_credits = 0);
    for (int i = hdr_pending.size() - 1; i >= 0; i--) begin
      automatic lbn_tb_tlp tlp = hdr_pending[i];
      if (is_cpl(tlp.hdr)) continue;
      if (tlp_class_of(tlp.hdr) == CLASS_NP || hdr_type(tlp.hdr) == TypeMemLk)
        ctl.free_tag(int'(req_tag(tlp.hdr)));
      // its discontinued beat may already have gone, and it is never sent again
      if (tlp.abandon) continue;
      tlp.stale = 0;
      ctl.send_queue.push_front(tlp);
    end
    if (verbose && data_pending.size() > 0)
      $display(
          "%0t die %0d host %0d: port reset with %0d of %0d beats of uid %0d sent",
          $time,
          DIE,
          HOST,
          data_beat,
          data_pending[0].data_beats(),
          data_pending[0].uid
      );
    if (ctl.egr_open != 0) ctl.egr_reset_open++;
    if (keep_credits) begin
      foreach (egr_order[i]) begin
        automatic int cls = tlp_class_of(egr_order[i].hdr);
        if (cls < 0) continue;
        releases.push_back('{cycle + longint'(ctl.cred_release_delay), cls, 1,
                           hdr_has_data(egr_order[i].hdr) ?
                           data_units(hdr_length_dw(egr_order[i].hdr)) : 0});
      end
    end
    hdr_pending.delete();
    data_pending.delete();
    data_beat = 0;
    pause_left = 0;
    pause_held = 0;
    pause_open = 0;
    port_flushed = 1;
    cpl_queue.delete();
    cpl_due.delete();
    egr_wait_data.delete();
    egr_order.delete();
    beat_buffer.delete();
    egr_beat_held = 0;
    ctl.egr_open = 0;
    hdr_valid_seen = 0;
    if (!keep_credits) begin
      releases.delete();
      for (int c = 0; c < NumClasses; c++) begin
        release_hdr[c]  = 0;
        release_data[c] = 0;
      end
    end
  endfunction

  // The far host's hot reset ends every request this function took before it. Completions
  // already committed to the port stay, because the adapter takes and drops them until
  // host_far_link_up rises.
  function automatic void far_reset_cpls();
    if (ctl.keep_cpls) foreach (cpl_queue[i]) ctl.kept_cpls.push_back(cpl_queue[i]);
    cpl_queue.delete();
    cpl_due.delete();
    for (int i = ctl.send_queue.size() - 1; i >= 0; i--)
      if (ctl.send_queue[i].owed) ctl.send_queue.delete(i);
  endfunction

  time previous_edge = 0;

  always @(posedge clk) begin
    cycle++;
    ctl.cycle = cycle;
    if (!egr_hdr_valid && !egr_data_valid) ctl.note_idle($time, previous_edge);
    if (!egr_hdr_valid && !egr_data_valid && cpl_credit_ready()) begin
      ctl.open_spans.note($time, previous_edge);
      if (!posted_blocked() && cpl_data_ready()) ctl.clear_spans.note($time, previous_edge);
    end
    ctl.trace($time, port_state());
    previous_edge = $time;

    // nothing transfers while the core is in reset
    if (!rst_n && rst_n_q === 1'b1) begin
      if ((ing_hdr_valid && ing_hdr_ready) || (ing_data_valid && ing_data_ready))
        tb_error($sformatf("die %0d host %0d: ingress transfer with rst_core_n low", DIE, HOST));
    end
    if (!rst_n && cycle > 1 && (egr_hdr_valid || egr_data_valid))
      tb_error($sformatf("die %0d host %0d: egress valid with rst_core_n low", DIE, HOST));

    if (!rst_n && rst_n_q) port_reset();
    rst_n_q = rst_n;

    // link up and credit sampling
    if (!rst_n || !ctl.link_up) begin
      link_up_cycles = 0;
      ctl.ing_cred_valid = 0;
    end else begin
      link_up_cycles++;
    end
    if (link_up_cycles == 1) begin
      for (int c = 0; c < NumClasses; c++) begin
        egr_hdr_avail[c]  = ctl.egr_cred_hdr_init[c];
        egr_data_avail[c] = ctl.egr_cred_data_init[c];
      end
    end
    // the adapter may still load its initial credits in the first cycle of link-up, so they
    // are read as they stand in the second
    if (link_up_cycles == 3) begin
      for (int c = 0; c < NumClasses; c++) begin
        ctl.ing_cred_hdr[c] = int'(ing_cred_hdr_init[c]);
        ctl.ing_cred_data[c] = int'(ing_cred_data_init[c]);
        ctl.ing_cred_infinite_hdr[c] = (ing_cred_hdr_init[c] == '0);
        ctl.ing_cred_infinite_data[c] = (ing_cred_data_init[c] == '0);
      end
      ing_hdr_init_seen  = ing_cred_hdr_init;
      ing_data_init_seen = ing_cred_data_init;
      ctl.ing_cred_valid = 1;
    end else if (ctl.ing_cred_valid && (ing_cred_hdr_init != ing_hdr_init_seen ||
                                        ing_cred_data_init != ing_data_init_seen)) begin
      tb_error($sformatf("die %0d host %0d: ingress credit init changed while up", DIE, HOST));
      ing_hdr_init_seen  = ing_cred_hdr_init;
      ing_data_init_seen = ing_cred_data_init;
    end

    // a request taken in the last cycle before the far hot reset rises is ended by it too
    if (far_hot_reset && !far_hot_reset_q && last_np_cycle == cycle - 1)
      sb.far_reset_ended(DIE, HOST, last_np_tag);

    // ingress handshakes
    if (far_window && ing_hdr_valid && hdr_pending.size() > 0 && !far_link_up)
      hdr_pending[0].stale = 1;
    if (ing_hdr_valid && ing_hdr_ready && hdr_pending.size() == 0) begin
      tb_error($sformatf("die %0d host %0d: header taken while none was offered", DIE, HOST));
    end else if (ing_hdr_valid && ing_hdr_ready) begin
      automatic lbn_tb_tlp tlp = hdr_pending.pop_front();
      tlp.ingress_time = $time;
      ctl.ing_tlps++;
      sb.ingress(tlp);
      if (tlp.abandon && tlp_class_of(tlp.hdr) == CLASS_NP) ctl.free_tag(int'(req_tag(tlp.hdr)));
      // a request taken while the far function is held in reset is ended by that reset
      if (!tlp.abandon && tlp_class_of(tlp.hdr) == CLASS_NP) begin
        if (far_hot_reset) sb.far_reset_ended(DIE, HOST, int'(req_tag(tlp.hdr)));
        last_np_tag   = int'(req_tag(tlp.hdr));
        last_np_cycle = cycle;
      end
    end
    if (ing_data_valid && ing_data_ready && data_pending.size() == 0) begin
      tb_error($sformatf("die %0d host %0d: data beat taken while none was offered", DIE, HOST));
    end else if (ing_data_valid && ing_data_ready) begin
      data_beat++;
      if (data_beat == data_pending[0].data_beats()) begin
        data_pending[0].last_beat_time = $time;
        if (data_pending[0].abandon) ctl.ing_abandoned++;
        void'(data_pending.pop_front());
        data_beat = 0;
      end else if (data_beat == data_pending[0].pause_beat) begin
        if (data_pending[0].resume_cycle >= 0) pause_held = data_pending[0].resume_cycle > cycle;
        else if (data_pending[0].pause_cycles > 0) pause_left = data_pending[0].pause_cycles;
        if (pause_held || pause_left > 0) begin
          ctl.ing_paused++;
          ctl.ing_pause_from = cycle;
          pause_open = 1;
        end
      end
    end
    if (ctl.ing_cred_valid) begin
      for (int c = 0; c < NumClasses; c++) begin
        ctl.ing_cred_hdr[c] += int'(ing_cred_hdr_inc[c]);
        ctl.ing_cred_data[c] += int'(ing_cred_data_inc[c]);
      end
    end

    // far host status
    if (tunnel_seen && ((far_hot_reset && !far_hot_reset_q) || (!far_link_up && far_link_up_q)))
        begin
      tunnel_seen = 0;
      far_window = ctl.link_up && !ctl.hot_reset;
      sb.far_lost(DIE, HOST);
      far_draining = ctl.present_until_far_reset && !far_hot_reset;
      if (!far_draining) begin
        if (ctl.keep_cpls) foreach (cpl_queue[i]) ctl.kept_cpls.push_back(cpl_queue[i]);
        cpl_queue.delete();
        cpl_due.delete();
      end
    end
    if (far_draining && (far_hot_reset || far_link_up || !rst_n)) begin
      far_draining = 0;
      cpl_queue.delete();
      cpl_due.delete();
    end
    if (far_hot_reset && !far_hot_reset_q) far_reset_cpls();
    if ((far_link_up && !far_link_up_q) || !rst_n) far_window = 0;
    if (far_link_up && !far_link_up_q && rst_n) begin
      tunnel_seen = 1;
      sb.far_up(DIE, HOST);
    end
    far_hot_reset_q = far_hot_reset;
    far_link_up_q   = far_link_up;

    // egress credits returned at this edge
    if (link_up_cycles > 1) begin
      for (int c = 0; c < NumClasses; c++) begin
        if (egr_cred_hdr_inc[c]) egr_hdr_avail[c]++;
        egr_data_avail[c] += int'(egr_cred_data_inc[c]);
      end
    end

    // egress handshakes
    if (egr_hdr_valid && !hdr_valid_seen) begin
      hdr_valid_seen  = 1;
      hdr_valid_since = $time;
    end
    // an offered beat stays until taken, except in hot reset
    if (egr_beat_held && rst_n && !hot_reset && !ctl.hot_reset &&
        (!egr_data_valid || egr_data != egr_beat_offered.data ||
         egr_data_last != egr_beat_offered.last ||
         egr_data_discontinue != egr_beat_offered.discontinue))
      tb_error($sformatf("die %0d host %0d: egress data beat withdrawn or changed before taken",
                         DIE, HOST));
    if (rst_n && egr_data_valid && egr_data_discontinue && !egr_data_last)
      tb_error($sformatf("die %0d host %0d: egress discontinue on a beat without data_last",
                         DIE, HOST));
    egr_beat_held = egr_data_valid && !egr_data_ready;
    egr_beat_offered = '{egr_data, egr_data_last, egr_data_discontinue};

    // beats pair with headers by order, a beat may come before its header; a controller in hot
    // reset drops whatever it still takes, so no beat of an abandoned tlp pairs with a later header
    if (egr_data_valid && egr_data_ready && !ctl.hot_reset)
      beat_buffer.push_back('{egr_data, egr_data_last, egr_data_discontinue});
    if (egr_hdr_valid && egr_hdr_ready && ctl.hot_reset) hdr_valid_seen = 0;
    if (egr_hdr_valid && egr_hdr_ready && !ctl.hot_reset) begin
      automatic lbn_tb_tlp obs = new(egr_hdr);
      automatic int cls = tlp_class_of(egr_hdr);
      obs.die = DIE;
      obs.host = HOST;
      obs.egress_valid_time = hdr_valid_since;
      hdr_valid_seen = 0;
      if (cls >= 0) begin
        automatic int slots = hdr_has_data(egr_hdr) ? data_units(hdr_length_dw(egr_hdr)) : 0;
        if (ctl.egr_cred_hdr_init[cls] != 0) begin
          if (egr_hdr_avail[cls] < 1)
            tb_error(
                $sformatf(
                "die %0d host %0d: egress %s without a header credit", DIE, HOST, tlp_name(egr_hdr)
                ));
          egr_hdr_avail[cls]--;
        end
        if (ctl.egr_cred_data_init[cls] != 0 && slots > 0) begin
          if (egr_data_avail[cls] < slots)
            tb_error($sformatf(
                     "die %0d host %0d: egress %s without data credits (%0d < %0d)",
                     DIE,
                     HOST,
                     tlp_name(
                         egr_hdr
                     ),
                     egr_data_avail[cls],
                     slots
                     ));
          egr_data_avail[cls] -= slots;
        end
      end
      egr_order.push_back(obs);
      if (hdr_has_data(egr_hdr)) egr_wait_data.push_back(obs);
      else obs.complete = 1;
    end
    egress_beats();
    ctl.egr_open = (egr_wait_data.size() > 0 && egr_wait_data[0].payload.size() > 0) ? 1 : 0;

    // the port still transfers in the cycle the controller enters hot reset
    if ((ctl.hot_reset && !hot_reset_q) ||
        (ctl.reset_on_link_down && !ctl.link_up && link_up_q && !ctl.hot_reset)) begin
      port_reset(ctl.hot_reset && ctl.link_up && link_up_q);
      sb.host_reset(DIE, HOST);
    end

    // the adapter clears its egress credit counts when the link goes down
    if (ctl.hot_reset && !ctl.link_up && link_up_q) begin
      releases.delete();
      for (int c = 0; c < NumClasses; c++) begin
        release_hdr[c]  = 0;
        release_data[c] = 0;
      end
    end
    hot_reset_q = ctl.hot_reset;
    link_up_q   = ctl.link_up;

    // egress credit release
    if (!ctl.hold_credits) begin
      for (int i = 0; i < releases.size() && releases[i].due <= cycle;) begin
        automatic release_t item = releases[i];
        if (ctl.hold_class[item.cls]) begin
          i++;
          continue;
        end
        release_hdr[item.cls] += item.hdr;
        release_data[item.cls] += item.data;
        releases.delete(i);
      end
    end
    for (int c = 0; c < NumClasses; c++) begin
      automatic int data_step = (release_data[c] > 63) ? 63 : release_data[c];
      egr_cred_hdr_inc[c]  <= (release_hdr[c] > 0 && ctl.egr_cred_hdr_init[c] != 0);
      egr_cred_data_inc[c] <= (ctl.egr_cred_data_init[c] != 0) ? PortCredIncW'(data_step) : '0;
      if (release_hdr[c] > 0) release_hdr[c]--;
      release_data[c] -= data_step;
    end

    if (ctl.cpls_in_order) begin
      while (cpl_queue.size() > 0) begin
        ctl.send_queue.push_back(cpl_queue.pop_front());
        void'(cpl_due.pop_front());
      end
    end

    // commit completions ahead of requests
    if (ctl.ing_cred_valid && (far_link_up || far_draining) && !ctl.hot_reset) begin
      while (cpl_queue.size() > 0 && cpl_due[0] <= cycle && !ctl.hold_completions &&
             hdr_pending.size() < 4) begin
        if (!try_commit(cpl_queue[0])) break;
        void'(cpl_queue.pop_front());
        void'(cpl_due.pop_front());
      end
    end
    if (ctl.ing_cred_valid && !ctl.hot_reset) begin
      while (ctl.window_queue.size() > 0 && hdr_pending.size() < 4) begin
        if (!try_commit(ctl.window_queue[0])) break;
        void'(ctl.window_queue.pop_front());
      end
    end
    if (ctl.ing_cred_valid && (far_link_up || ctl.present_in_far_loss) && !ctl.hot_reset &&
        !ctl.hold_requests) begin
      while (ctl.send_queue.size() > 0 && hdr_pending.size() < 4) begin
        if (!try_commit(ctl.send_queue[0])) break;
        void'(ctl.send_queue.pop_front());
      end
    end
    ctl.held_cpls = cpl_queue.size();
    ctl.port_pending = hdr_pending.size() + data_pending.size();

    // drive ingress, a flushed port withdraws what it offered
    if (port_flushed) begin
      ing_hdr_valid  <= 1'b0;
      ing_data_valid <= 1'b0;
      ing_data_last  <= 1'b0;
      ing_data_discontinue <= 1'b0;
      port_flushed = 0;
    end else begin
      if (!(ing_hdr_valid && !ing_hdr_ready)) begin
        if (hdr_pending.size() > 0 && chance(ctl.ing_valid_percent)) begin
          ing_hdr_valid <= 1'b1;
          ing_hdr <= hdr_pending[0].hdr;
        end else begin
          ing_hdr_valid <= 1'b0;
        end
      end
      if (!(ing_data_valid && !ing_data_ready)) begin
        if (pause_held && cycle >= data_pending[0].resume_cycle) pause_held = 0;
        if (pause_left > 0 || pause_held) begin
          if (pause_left > 0) pause_left--;
          ctl.ing_pause_cycles++;
          ing_data_valid <= 1'b0;
          ing_data_last <= 1'b0;
          ing_data_discontinue <= 1'b0;
        end else if (data_pending.size() > 0 && chance(ctl.ing_valid_percent)) begin
          automatic bit last = (data_beat == data_pending[0].data_beats() - 1);
          if (pause_open) ctl.ing_resumed_at = cycle;
          pause_open = 0;
          ing_data_valid <= 1'b1;
          ing_data <= data_pending[0].beat(data_beat);
          ing_data_last <= last;
          ing_data_discontinue <= last && data_pending[0].abandon;
        end else begin
          ing_data_valid <= 1'b0;
          ing_data_last  <= 1'b0;
          ing_data_discontinue <= 1'b0;
        end
      end
    end

    // drive egress, a controller in hot reset or link-down takes nothing
    egr_hdr_ready <= ctl.link_up && !ctl.hot_reset && chance(ctl.egr_ready_percent);
    egr_data_ready <= ctl.link_up && !ctl.hot_reset && chance(ctl.egr_ready_percent);
    link_up <= ctl.link_up;
    hot_reset <= ctl.hot_reset;
    for (int c = 0; c < NumClasses; c++) begin
      egr_cred_hdr_init[c]  <= PortCredHdrW'(ctl.egr_cred_hdr_init[c]);
      egr_cred_data_init[c] <= PortCredDataW'(ctl.egr_cred_data_init[c]);
    end
  end

endmodule
