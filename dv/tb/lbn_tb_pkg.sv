package lbn_tb_pkg;
  import lbn_pkg::*;

  localparam int NumDies = 2;
  localparam int CorePeriodPs = 1875;
  localparam int MaxReadBytes = 4096;
  localparam int BeatDw = PortDataW / DwW;

  // error log shared by every component
  int error_count = 0;
  int error_limit = 20;
  bit verbose = 0;
  string first_error = "";

  function automatic void tb_error(input string message);
    error_count++;
    if (first_error == "") first_error = message;
    $display("ERROR %0t: %s", $time, message);
  endfunction

  function automatic int unsigned urand_range(input int unsigned low, input int unsigned high);
    if (high <= low) return low;
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(input int percent);
    return int'($urandom % 100) < percent;
  endfunction

  // header fields
  function automatic logic [2:0] hdr_fmt(input tlp_hdr_t hdr);
    return hdr[31:29];
  endfunction

  function automatic logic [4:0] hdr_type(input tlp_hdr_t hdr);
    return hdr[28:24];
  endfunction

  function automatic bit hdr_has_data(input tlp_hdr_t hdr);
    return hdr[30];
  endfunction

  function automatic bit hdr_is_4dw(input tlp_hdr_t hdr);
    return hdr[29];
  endfunction

  function automatic int hdr_length_dw(input tlp_hdr_t hdr);
    return (hdr[9:0] == 10'd0) ? 1024 : int'(hdr[9:0]);
  endfunction

  function automatic bit hdr_ro(input tlp_hdr_t hdr);
    return hdr[13];
  endfunction

  function automatic bit hdr_ido(input tlp_hdr_t hdr);
    return hdr[18];
  endfunction

  function automatic bit hdr_ep(input tlp_hdr_t hdr);
    return hdr[14];
  endfunction

  // requester id of a request, completer id of a completion
  function automatic logic [15:0] hdr_id(input tlp_hdr_t hdr);
    return hdr[63:48];
  endfunction

  function automatic logic [3:0] hdr_first_be(input tlp_hdr_t hdr);
    return hdr[35:32];
  endfunction

  function automatic logic [3:0] hdr_last_be(input tlp_hdr_t hdr);
    return hdr[39:36];
  endfunction

  function automatic logic [63:0] hdr_addr(input tlp_hdr_t hdr);
    if (hdr_is_4dw(hdr)) return {hdr[95:64], hdr[127:98], 2'b00};
    return {32'd0, hdr[95:66], 2'b00};
  endfunction

  function automatic bit is_mem(input tlp_hdr_t hdr);
    return hdr_type(hdr) == TypeMem && hdr_fmt(hdr) != FmtPrefix;
  endfunction

  function automatic bit is_mrd(input tlp_hdr_t hdr);
    return is_mem(hdr) && !hdr_has_data(hdr);
  endfunction

  function automatic bit is_atomic(input tlp_hdr_t hdr);
    return hdr_type(hdr) inside {TypeFetchAdd, TypeSwap, TypeCas};
  endfunction

  function automatic bit is_cpl(input tlp_hdr_t hdr);
    return hdr_type(hdr) == TypeCpl;
  endfunction

  function automatic bit is_msg(input tlp_hdr_t hdr);
    return hdr_type(hdr) [4:3] == TypeMsgHi;
  endfunction

  // request tag, 10 bits with T9 and T8 in dw0
  function automatic logic [9:0] req_tag(input tlp_hdr_t hdr);
    return {hdr[23], hdr[19], hdr[47:40]};
  endfunction

  function automatic tlp_hdr_t set_req_tag(input tlp_hdr_t hdr, input logic [9:0] tag);
    tlp_hdr_t result = hdr;
    result[23] = tag[9];
    result[19] = tag[8];
    result[47:40] = tag[7:0];
    return result;
  endfunction

  function automatic logic [9:0] cpl_tag(input tlp_hdr_t hdr);
    return {hdr[23], hdr[19], hdr[79:72]};
  endfunction

  function automatic tlp_hdr_t set_cpl_tag(input tlp_hdr_t hdr, input logic [9:0] tag);
    tlp_hdr_t result = hdr;
    result[23] = tag[9];
    result[19] = tag[8];
    result[79:72] = tag[7:0];
    return result;
  endfunction

  function automatic logic [2:0] cpl_status(input tlp_hdr_t hdr);
    return hdr[47:45];
  endfunction

  function automatic int cpl_byte_count(input tlp_hdr_t hdr);
    return (hdr[43:32] == 12'd0) ? 4096 : int'(hdr[43:32]);
  endfunction

  function automatic logic [15:0] cpl_requester_id(input tlp_hdr_t hdr);
    return hdr[95:80];
  endfunction

  function automatic logic [6:0] cpl_lower_addr(input tlp_hdr_t hdr);
    return hdr[70:64];
  endfunction

  // class per the specification's type table, -1 when unsupported
  function automatic int tlp_class_of(input tlp_hdr_t hdr);
    logic [2:0] fmt = hdr_fmt(hdr);
    logic [4:0] kind = hdr_type(hdr);
    if (kind == TypeMem && fmt inside {FmtData3Dw, FmtData4Dw}) return CLASS_P;
    if (kind[4:3] == TypeMsgHi && fmt inside {FmtNoData4Dw, FmtData4Dw}) return CLASS_P;
    if (kind == TypeMem && fmt inside {FmtNoData3Dw, FmtNoData4Dw}) return CLASS_NP;
    if (kind inside {TypeIo, TypeCfg0, TypeCfg1} && fmt inside {FmtNoData3Dw, FmtData3Dw})
      return CLASS_NP;
    if (kind inside {TypeFetchAdd, TypeSwap, TypeCas} && fmt inside {FmtData3Dw, FmtData4Dw})
      return CLASS_NP;
    if (kind == TypeCpl && fmt inside {FmtNoData3Dw, FmtData3Dw}) return CLASS_CPL;
    return -1;
  endfunction

  function automatic string tlp_name(input tlp_hdr_t hdr);
    logic [2:0] fmt = hdr_fmt(hdr);
    case (hdr_type(
        hdr
    ))
      TypeMem: begin
        if (fmt == FmtPrefix) return "Prefix";
        return $sformatf("%s%0d", hdr_has_data(hdr) ? "MWr" : "MRd", hdr_is_4dw(hdr) ? 64 : 32);
      end
      TypeMemLk: return "MRdLk";
      TypeIo: return hdr_has_data(hdr) ? "IOWr" : "IORd";
      TypeCfg0: return hdr_has_data(hdr) ? "CfgWr0" : "CfgRd0";
      TypeCfg1: return hdr_has_data(hdr) ? "CfgWr1" : "CfgRd1";
      TypeCpl: return hdr_has_data(hdr) ? "CplD" : "Cpl";
      TypeCplLk: return "CplLk";
      TypeFetchAdd: return "FetchAdd";
      TypeSwap: return "Swap";
      TypeCas: return "CAS";
      default: begin
        if (is_msg(hdr)) return hdr_has_data(hdr) ? "MsgD" : "Msg";
        return $sformatf("fmt%03b_type%05b", fmt, hdr_type(hdr));
      end
    endcase
  endfunction

  // bytes enabled by the byte enables of a request, pcie rules
  function automatic int request_byte_count(input tlp_hdr_t hdr);
    int length = hdr_length_dw(hdr);
    logic [3:0] first = hdr_first_be(hdr);
    logic [3:0] last = hdr_last_be(hdr);
    int lead = 0;
    int trail = 0;
    if (length == 1) begin
      casez (first)
        4'b1??1: return 4;
        4'b01?1, 4'b1?10: return 3;
        4'b0011, 4'b0110, 4'b1100: return 2;
        default: return 1;
      endcase
    end
    for (int i = 0; i < 4 && !first[i]; i++) lead++;
    for (int i = 3; i >= 0 && !last[i]; i--) trail++;
    return length * 4 - lead - trail;
  endfunction

  // address of the first enabled byte of a memory request
  function automatic logic [63:0] request_first_byte(input tlp_hdr_t hdr);
    logic [63:0] addr = hdr_addr(hdr);
    logic [3:0] first = hdr_first_be(hdr);
    int lead = 0;
    for (int i = 0; i < 4 && !first[i]; i++) lead++;
    if (lead == 4) lead = 0;
    return addr + 64'(lead);
  endfunction

  function automatic int data_units(input int length_dw);
    return (length_dw + 3) / 4;
  endfunction

  // one tlp as seen at a host port
  class lbn_tb_tlp;
    static int unsigned next_uid = 0;
    int unsigned uid;
    tlp_hdr_t hdr;
    logic [DwW-1:0] payload[$];
    int beats;
    int die;
    int host;
    time ingress_time;
    time last_beat_time;
    time egress_valid_time;
    bit complete = 0;

    // ingress, the controller abandons it with discontinue on its last beat
    bit abandon = 0;
    int pause_beat = -1;
    int pause_cycles = 0;
    // the pause ends at this cycle of the controller instead, so pauses of several ports line up;
    // it is read in every cycle of the pause, so a test can set it after the pause has started
    longint resume_cycle = -1;

    // ingress, offered while host_far_link_up was low, so it belongs to a lost tunnel
    bit stale = 0;

    // ingress, a completion this controller owes for an NP it took
    bit owed = 0;

    // egress, the adapter ended it with discontinue
    bit cut = 0;

    // ingress, fills the DWs of the last beat past the Length, which the adapter ignores
    logic [DwW-1:0] tail_fill = '0;

    function new(input tlp_hdr_t hdr_value = '0);
      uid   = next_uid++;
      hdr   = hdr_value;
      beats = -1;
      die   = -1;
      host  = -1;
    endfunction

    function int data_beats();
      if (beats >= 0) return beats;
      if (!hdr_has_data(hdr)) return 0;
      return (hdr_length_dw(hdr) + BeatDw - 1) / BeatDw;
    endfunction

    function lbn_tb_tlp copy();
      lbn_tb_tlp result = new(hdr);
      result.payload = payload;
      result.beats = beats;
      result.die = die;
      result.host = host;
      result.ingress_time = ingress_time;
      result.abandon = abandon;
      result.pause_beat = pause_beat;
      result.pause_cycles = pause_cycles;
      result.resume_cycle = resume_cycle;
      result.tail_fill = tail_fill;
      return result;
    endfunction

    function logic [PortDataW-1:0] beat(input int index);
      logic [PortDataW-1:0] value = '0;
      for (int i = 0; i < BeatDw; i++) begin
        int dw = index * BeatDw + i;
        if (dw < payload.size()) value[i*DwW+:DwW] = payload[dw];
        else if (tail_fill != '0) value[i*DwW+:DwW] = tail_fill ^ DwW'(i);
      end
      return value;
    endfunction

    function string describe();
      string text = $sformatf(
          "%s len %0d",
          tlp_name(
              hdr
          ),
          hdr_has_data(
              hdr
          ) ? payload.size() : (is_cpl(
              hdr
          ) ? 0 : hdr_length_dw(
              hdr
          ))
      );
      text = {text, $sformatf(" hdr %032h", hdr)};
      return text;
    endfunction
  endclass

  // edge times of cycles with a given port condition, as intervals
  class lbn_tb_spans;
    time from_edge[$];
    time to_edge[$];

    function void note(input time now, input time previous_edge);
      if (to_edge.size() > 0 && to_edge[$] == previous_edge) begin
        to_edge[$] = now;
      end else begin
        from_edge.push_back(now);
        to_edge.push_back(now);
      end
      while (to_edge.size() > 100_000) begin
        void'(from_edge.pop_front());
        void'(to_edge.pop_front());
      end
    endfunction

    function bit between(input time first, input time last);
      for (int i = to_edge.size() - 1; i >= 0 && to_edge[i] >= first; i--)
      if (from_edge[i] <= last) return 1;
      return 0;
    endfunction
  endclass

  // knobs and statistics of one host controller model
  class lbn_tb_host_ctl;
    int die;
    int host;
    lbn_tb_tlp send_queue[$];

    int ing_valid_percent = 100;
    int egr_ready_percent = 100;
    int egr_cred_hdr_init[NumClasses] = '{0, 0, 0};
    int egr_cred_data_init[NumClasses] = '{0, 0, 0};
    int cred_release_delay = 4;
    int cpl_split_bytes = 64;
    int cpl_delay = 2;
    bit silent = 0;
    bit hold_completions = 0;
    bit hold_credits = 0;
    // egress credit returns held for single classes
    bit hold_class[NumClasses] = '{default: 0};
    // share of memory reads that this completer never answers, in percent
    int unanswered_percent = 0;
    // memory reads into these 4 KB pages, by page number, are never answered
    bit unanswered_pages[longint];
    bit hold_requests = 0;
    bit link_up = 0;
    bit hot_reset = 0;
    longint cycle = 0;

    // a link-down alone also resets the controller's transaction state
    bit reset_on_link_down = 0;
    // completions already queued are still presented after host_far_link_up falls, until
    // host_far_hot_reset rises
    bit present_until_far_reset = 0;
    // requests in the send queue are still presented while host_far_link_up is low
    bit present_in_far_loss = 0;
    // completions join the send queue behind the requests already in it, so none passes an
    // earlier posted request
    bit cpls_in_order = 0;
    // TLPs offered whatever host_far_link_up shows, ahead of the send queue
    lbn_tb_tlp window_queue[$];
    // completions still queued when the far host is lost are kept here instead of dropped
    bit keep_cpls = 0;
    lbn_tb_tlp kept_cpls[$];

    // completions this completer pauses or abandons, applied to the next ones it builds
    int cpl_pause_count = 0;
    int cpl_pause_beat = 1;
    int cpl_pause_cycles = 0;
    int cpl_abandon_count = 0;
    int cpl_abandon_skip = 0;
    int cpl_abandon_beat = 1;

    // ingress credits as seen by the controller
    int ing_cred_hdr[NumClasses];
    int ing_cred_data[NumClasses];
    bit ing_cred_infinite_hdr[NumClasses];
    bit ing_cred_infinite_data[NumClasses];
    bit ing_cred_valid = 0;

    // tags of this requester
    bit tag_busy[1024];
    int tags_outstanding = 0;

    // statistics
    longint egr_payload_bytes = 0;
    int egr_tlps = 0;
    int ing_tlps = 0;
    int held_cpls = 0;
    // tlps committed to the port whose header or data has not all been taken
    int port_pending = 0;
    int ing_abandoned = 0;
    int ing_paused = 0;
    longint ing_pause_cycles = 0;
    longint ing_pause_from = -1;
    longint ing_resumed_at = -1;
    int egr_cut = 0;
    int egr_open = 0;
    int egr_open_max = 0;
    int egr_reset_open = 0;
    bit measure = 0;
    longint measure_bytes = 0;
    time measure_first = 0;
    time measure_last = 0;

    function new(input int die_index, input int host_index);
      die  = die_index;
      host = host_index;
    endfunction

    function logic [15:0] requester_id();
      return {8'(8'h10 + 8 * die + host), 8'h00};
    endfunction

    // cycles in which the egress port offered no header and no data beat, as intervals of
    // edge times, kept for the completion deadline
    time idle_from[$];
    time idle_to[$];

    function void note_idle(input time now, input time previous_edge);
      if (idle_to.size() > 0 && idle_to[$] == previous_edge) begin
        idle_to[$] = now;
      end else begin
        idle_from.push_back(now);
        idle_to.push_back(now);
      end
      while (idle_to.size() > 100_000) begin
        void'(idle_from.pop_front());
        void'(idle_to.pop_front());
      end
    endfunction

    // idle cycles with a Cpl header credit, for the deadline of local completions, and those of
    // them with Cpl data credits for any completion and no posted TLP waiting for P credits,
    // for the deadline of far completions
    lbn_tb_spans open_spans = new();
    lbn_tb_spans clear_spans = new();

    // egress port state of the last cycles, printed with a late answer
    localparam int TraceDepth = 8192;
    int trace_state[TraceDepth];
    time trace_edge[TraceDepth];
    longint trace_count = 0;

    function void trace(input time now, input int state);
      trace_state[trace_count % TraceDepth] = state;
      trace_edge[trace_count % TraceDepth] = now;
      trace_count++;
    endfunction

    // runs of equal state between two edge times, in cycles relative to the edge mark
    function void trace_print(input time first, input time last, input time mark,
                              input int period);
      longint start = (trace_count > TraceDepth) ? trace_count - TraceDepth : 0;
      longint run_from = -1;
      for (longint i = start; i <= trace_count; i++) begin
        bit in_range = i < trace_count && trace_edge[i % TraceDepth] >= first &&
            trace_edge[i % TraceDepth] <= last;
        if (run_from >= 0 && (!in_range || trace_state[i % TraceDepth] !=
                                          trace_state[run_from % TraceDepth])) begin
          $display("  %0d..%0d %s",
                   longint'(trace_edge[run_from % TraceDepth] - mark) / period,
                   longint'(trace_edge[(i - 1) % TraceDepth] - mark) / period,
                   trace_text(trace_state[run_from % TraceDepth]));
          run_from = -1;
        end
        if (in_range && run_from < 0) run_from = i;
      end
    endfunction

    function string trace_text(input int state);
      string offer[4] = '{"P", "NP", "Cpl", "?"};
      string text = "";
      if (state[0]) text = {text, "hdr ", offer[state[10:9]], state[1] ? " taken" : " held"};
      else text = "no hdr";
      if (state[2]) text = {text, state[3] ? ", beat taken" : ", beat held"};
      text = {text, state[4] ? ", Cpl hdr credit" : ", no Cpl hdr credit"};
      if (!state[5]) text = {text, ", Cpl data short"};
      if (state[6]) text = {text, ", posted short of P credits"};
      if (state[11]) text = {text, ", far Cpl expected behind a posted TLP"};
      text = {text, $sformatf(", P credits %0d/%0d", state[19:12], state[27:20])};
      if (state[7]) text = {text, ", P returns held"};
      if (state[8]) text = {text, ", Cpl returns held"};
      return text;
    endfunction

    function bit idle_between(input time first, input time last);
      for (int i = idle_to.size() - 1; i >= 0 && idle_to[i] >= first; i--)
      if (idle_from[i] <= last) return 1;
      return 0;
    endfunction

    function int alloc_tag();
      int start = int'($urandom % 1024);
      for (int i = 0; i < 1024; i++) begin
        int tag = (start + i) % 1024;
        if (!tag_busy[tag]) begin
          tag_busy[tag] = 1;
          tags_outstanding++;
          return tag;
        end
      end
      return -1;
    endfunction

    function void free_tag(input int tag);
      if (tag_busy[tag]) tags_outstanding--;
      tag_busy[tag] = 0;
    endfunction

    function bit idle();
      return send_queue.size() == 0;
    endfunction
  endclass

  // request generators, sizes in bytes
  typedef enum int {
    GEN_MWR32,
    GEN_MWR64,
    GEN_MSG,
    GEN_MSGD,
    GEN_MRD32,
    GEN_MRD64,
    GEN_IORD,
    GEN_IOWR,
    GEN_CFGRD0,
    GEN_CFGWR0,
    GEN_CFGRD1,
    GEN_CFGWR1,
    GEN_FETCHADD,
    GEN_SWAP,
    GEN_CAS,
    GEN_MRDLK
  } gen_kind_e;

  localparam int NumGenKinds = 16;

  function automatic tlp_hdr_t make_dw0(input logic [2:0] fmt, input logic [4:0] kind,
                                        input int length_dw, input bit random_attr);
    tlp_hdr_t hdr = '0;
    hdr[31:29] = fmt;
    hdr[28:24] = kind;
    hdr[9:0]   = 10'(length_dw);
    if (random_attr) begin
      hdr[22:20] = 3'($urandom);
      hdr[18] = chance(20);
      hdr[13] = chance(20);
      hdr[12] = chance(20);
    end
    return hdr;
  endfunction

  function automatic logic [15:0] random_function_id(input logic [15:0] base_id);
    return {base_id[15:3], 3'($urandom)};
  endfunction

  // contiguous byte enables
  function automatic void random_be(input int length_dw, output logic [3:0] first,
                                    output logic [3:0] last);
    logic [3:0] single[10] = '{4'hf, 4'h1, 4'h2, 4'h4, 4'h8, 4'h3, 4'h6, 4'hc, 4'h7, 4'he};
    logic [3:0] heads [ 4] = '{4'hf, 4'he, 4'hc, 4'h8};
    logic [3:0] tails [ 4] = '{4'hf, 4'h7, 4'h3, 4'h1};
    if (length_dw == 1) begin
      first = chance(50) ? 4'hf : single[$urandom%10];
      last  = 4'h0;
    end else begin
      first = chance(50) ? 4'hf : heads[$urandom%4];
      last  = chance(50) ? 4'hf : tails[$urandom%4];
    end
  endfunction

  // dw aligned address whose request stays inside one 4 KB page
  function automatic logic [63:0] random_addr(input int bytes, input bit addr64);
    logic [63:0] page = addr64 ? {20'($urandom | 1), 32'($urandom), 12'h000} :
        {32'd0, 20'($urandom), 12'h000};
    int room = 4096 - bytes;
    int offset = (room <= 0) ? 0 : int'($urandom % (room + 1)) & ~3;
    return page | 64'(offset);
  endfunction

  function automatic tlp_hdr_t set_addr(input tlp_hdr_t hdr, input logic [63:0] addr);
    tlp_hdr_t result = hdr;
    if (hdr_is_4dw(hdr)) begin
      result[95:64]  = addr[63:32];
      result[127:96] = {addr[31:2], 2'b00};
    end else begin
      result[95:64] = {addr[31:2], 2'b00};
    end
    return result;
  endfunction

  function automatic void fill_payload(input lbn_tb_tlp tlp, input int length_dw);
    tlp.payload.delete();
    for (int i = 0; i < length_dw; i++) tlp.payload.push_back($urandom);
  endfunction

  // a request of the given kind, tag assigned when the host commits it
  function automatic lbn_tb_tlp make_request(input lbn_tb_host_ctl ctl, input gen_kind_e kind,
                                             input int bytes);
    lbn_tb_tlp tlp = new();
    tlp_hdr_t hdr;
    int length_dw = (bytes + 3) / 4;
    logic [15:0] id = random_function_id(ctl.requester_id());
    logic [3:0] first;
    logic [3:0] last;
    logic [63:0] addr;
    tlp.die  = ctl.die;
    tlp.host = ctl.host;
    case (kind)
      GEN_MWR32, GEN_MWR64, GEN_MRD32, GEN_MRD64, GEN_MRDLK: begin
        bit write = kind inside {GEN_MWR32, GEN_MWR64};
        bit addr64 = kind inside {GEN_MWR64, GEN_MRD64};
        hdr = make_dw0({1'b0, write, addr64}, (kind == GEN_MRDLK) ? TypeMemLk : TypeMem, length_dw,
                       1);
        if (write && chance(2)) hdr[14] = 1'b1;
        random_be(length_dw, first, last);
        hdr[63:32] = {id, 8'h00, last, first};
        addr = random_addr(length_dw * 4, addr64);
        hdr = set_addr(hdr, addr);
        if (write) fill_payload(tlp, length_dw);
      end
      GEN_MSG, GEN_MSGD: begin
        bit write = (kind == GEN_MSGD);
        logic [2:0] routing[4] = '{3'b000, 3'b010, 3'b011, 3'b100};
        hdr = make_dw0({1'b0, write, 1'b1}, {TypeMsgHi, routing[$urandom%4]}, write ? length_dw : 0,
                       1);
        hdr[63:32] = {id, 8'h00, write ? 8'h7f : 8'h7e};
        hdr[127:64] = {$urandom, $urandom};
        if (write) fill_payload(tlp, length_dw);
      end
      GEN_IORD, GEN_IOWR: begin
        bit write = (kind == GEN_IOWR);
        hdr = make_dw0({1'b0, write, 1'b0}, TypeIo, 1, 0);
        random_be(1, first, last);
        hdr[63:32] = {id, 8'h00, 4'h0, first};
        hdr = set_addr(hdr, {32'd0, $urandom & 32'hfffc});
        if (write) fill_payload(tlp, 1);
      end
      GEN_CFGRD0, GEN_CFGWR0, GEN_CFGRD1, GEN_CFGWR1: begin
        bit write = kind inside {GEN_CFGWR0, GEN_CFGWR1};
        bit type1 = kind inside {GEN_CFGRD1, GEN_CFGWR1};
        hdr = make_dw0({1'b0, write, 1'b0}, type1 ? TypeCfg1 : TypeCfg0, 1, 0);
        random_be(1, first, last);
        hdr[63:32] = {id, 8'h00, 4'h0, first};
        hdr[95:64] = {
          8'($urandom), 5'($urandom), 3'($urandom), 4'h0, 4'($urandom), 6'($urandom), 2'b00
        };
        if (write) fill_payload(tlp, 1);
      end
      default: begin
        bit addr64 = chance(50);
        logic [4:0] opcode = (kind == GEN_FETCHADD) ? TypeFetchAdd :
            (kind == GEN_SWAP) ? TypeSwap : TypeCas;
        hdr = make_dw0({1'b0, 1'b1, addr64}, opcode, length_dw, 1);
        hdr[63:32] = {id, 8'h00, 8'hff};
        if (length_dw == 1) hdr[39:32] = 8'h0f;
        addr = random_addr(length_dw * 4, addr64);
        addr = addr & ~64'(((kind == GEN_CAS) ? bytes / 2 : bytes) - 1);
        hdr  = set_addr(hdr, addr);
        fill_payload(tlp, length_dw);
      end
    endcase
    tlp.hdr = hdr;
    return tlp;
  endfunction

  function automatic bit gen_is_np(input gen_kind_e kind);
    return !(kind inside {GEN_MWR32, GEN_MWR64, GEN_MSG, GEN_MSGD});
  endfunction

  // every size the specification accepts for a kind
  function automatic int random_size(input gen_kind_e kind);
    case (kind)
      GEN_MWR32, GEN_MWR64, GEN_MSGD: return 4 * urand_range(1, MaxPayloadDw);
      GEN_MRD32, GEN_MRD64, GEN_MRDLK: return 4 * urand_range(1, MaxReadBytes / 4);
      GEN_FETCHADD, GEN_SWAP: return chance(50) ? 4 : 8;
      GEN_CAS: return 8 << ($urandom % 3);
      GEN_MSG: return 0;
      default: return 4;
    endcase
  endfunction

  lbn_tb_host_ctl host_ctl[NumDies][NumHosts];

  function automatic lbn_tb_host_ctl get_host(input int die, input int host);
    if (host_ctl[die][host] == null) host_ctl[die][host] = new(die, host);
    return host_ctl[die][host];
  endfunction

endpackage
