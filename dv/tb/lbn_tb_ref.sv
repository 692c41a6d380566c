package lbn_tb_ref;
  import lbn_pkg::*;
  import lbn_tb_pkg::*;

  typedef enum int {
    OUT_FORWARD,
    OUT_DROP,
    OUT_DROP_UR,
    OUT_ABANDON
  } outcome_e;

  typedef struct {
    bit enable;
    logic [63:0] base;
    logic [63:0] limit;
  } window_t;

  typedef struct {
    bit enable;
    logic [15:0] rid_lo;
    logic [15:0] rid_hi;
    window_t window[FwWindows];
  } firewall_t;

  class lbn_tb_ref_model;
    int max_payload_bytes = MaxPayloadBytes;
    bit ro_en = RoEnDefault;
    bit ido_en = IdoEnDefault;
    bit firewall_built = FirewallEnDefault;
    firewall_t firewall[NumDies][NumHosts];

    // ingress checks, in the order of the specification's table
    function outcome_e check(input lbn_tb_tlp tlp, output string reason);
      tlp_hdr_t hdr = tlp.hdr;
      int cls = tlp_class_of(hdr);
      int length = hdr_length_dw(hdr);
      bit np = (cls == CLASS_NP);
      outcome_e fail = np ? OUT_DROP_UR : OUT_DROP;
      reason = "";

      if (cls < 0) begin
        reason = "unsupported";
        if (hdr_type(hdr) == TypeMemLk && hdr_fmt(hdr) inside {FmtNoData3Dw, FmtNoData4Dw})
          return OUT_DROP_UR;
        return OUT_DROP;
      end

      // a discontinued tlp is never malformed and never delivered
      if (tlp.abandon) begin
        reason = "discontinued by its controller";
        return OUT_ABANDON;
      end

      if (hdr_has_data(hdr) && tlp.data_beats() != (length + BeatDw - 1) / BeatDw) begin
        reason = "malformed: data beats";
        return fail;
      end

      if (hdr_has_data(hdr) && length * 4 > max_payload_bytes) begin
        reason = "malformed: above max payload";
        return fail;
      end

      if (is_mem(hdr) && int'(hdr_addr(hdr) & 64'hfff) + length * 4 > 4096) begin
        reason = "malformed: 4 KB crossing";
        return fail;
      end

      if (hdr_type(hdr) inside {TypeIo, TypeCfg0, TypeCfg1} && length != 1) begin
        reason = "malformed: io or cfg length";
        return OUT_DROP_UR;
      end

      if (hdr_type(hdr) inside {TypeFetchAdd, TypeSwap} && !(length inside {1, 2})) begin
        reason = "malformed: atomic operand";
        return OUT_DROP_UR;
      end
      if (hdr_type(hdr) == TypeCas && !(length inside {2, 4, 8})) begin
        reason = "malformed: atomic operand";
        return OUT_DROP_UR;
      end

      if (cls != CLASS_CPL && !firewall_pass(tlp)) begin
        reason = "firewall";
        return fail;
      end

      return OUT_FORWARD;
    endfunction

    function bit firewall_pass(input lbn_tb_tlp tlp);
      firewall_t config_value;
      logic [63:0] first;
      logic [63:0] last;
      if (!firewall_built) return 1;
      config_value = firewall[tlp.die][tlp.host];
      if (!config_value.enable) return 1;
      if (hdr_id(tlp.hdr) < config_value.rid_lo || hdr_id(tlp.hdr) > config_value.rid_hi) return 0;
      if (!(is_mem(tlp.hdr) || is_atomic(tlp.hdr))) return 1;
      first = hdr_addr(tlp.hdr);
      last  = first + 64'(hdr_length_dw(tlp.hdr) * 4) - 64'd1;
      foreach (config_value.window[i]) begin
        if (config_value.window[i].enable && first >= config_value.window[i].base &&
            last <= config_value.window[i].limit)
          return 1;
      end
      return 0;
    endfunction

    // ordering, later may leave ahead of an earlier one still in flight
    function bit may_pass(input tlp_hdr_t later, input tlp_hdr_t earlier);
      int later_class = tlp_class_of(later);
      int earlier_class = tlp_class_of(earlier);
      if (later_class == earlier_class) return 0;
      if (later_class == CLASS_P) return 1;
      if (earlier_class != CLASS_P) return 1;
      if (ro_en && later_class == CLASS_CPL && hdr_ro(later)) return 1;
      if (ido_en && hdr_ido(later) && hdr_id(later) != hdr_id(earlier)) return 1;
      return 0;
    endfunction

    // byte count a completer reports for the whole request
    function int expected_byte_count(input tlp_hdr_t req);
      if (is_mem(req) || hdr_type(req) == TypeMemLk) return request_byte_count(req);
      if (is_atomic(req)) begin
        if (hdr_type(req) == TypeCas) return hdr_length_dw(req) * 2;
        return hdr_length_dw(req) * 4;
      end
      return 4;
    endfunction

    function logic [6:0] expected_lower_addr(input tlp_hdr_t req);
      return request_first_byte(req) & 64'h7f;
    endfunction

    // adapter generated completion (ur or ca) against its request
    function string local_cpl_mismatch(input tlp_hdr_t obs, input tlp_hdr_t req,
                                       input logic [2:0] status, input int byte_count);
      if (hdr_fmt(obs) != FmtNoData3Dw || hdr_type(obs) != TypeCpl) return "not a Cpl without data";
      if (cpl_status(obs) != status) return $sformatf("status %0d", cpl_status(obs));
      if (hdr_id(obs) != 16'd0) return "completer id not 0";
      if (cpl_requester_id(obs) != hdr_id(req)) return "requester id";
      if (cpl_tag(obs) != req_tag(req)) return "tag";
      if (cpl_byte_count(obs) != byte_count)
        return $sformatf("byte count %0d", cpl_byte_count(obs));
      if (is_mem(req) || hdr_type(req) == TypeMemLk) begin
        if (cpl_lower_addr(obs) != expected_lower_addr(req)) return "lower address";
      end
      return "";
    endfunction

    // completion timeout in core cycles from the entry of a request, and the deadline of its
    // answer one scan period later; the test time base advances a quarter of TestTimeStep units
    // every quarter scan period and times out one step past the programmed value
    function longint timeout_min_cycles(input int units, input bit test_time);
      int step = TestTimeStep / 4;
      if (!test_time) return longint'(units) * ScanPeriodCycles;
      return longint'((units + step - 1) / step + 1) * (ScanPeriodCycles / 4);
    endfunction

    function longint timeout_max_cycles(input int units, input bit test_time);
      return timeout_min_cycles(units, test_time) + ScanPeriodCycles;
    endfunction

    // reads of L dw at dw offset a in their 64-byte block that one host can have sent and
    // outstanding, with Q requests queued and an egress Cpl ring of H headers and D slots
    // worst-case completions of a memory read, 64-byte completion boundary
    function void read_cpl_need(input int length_dw, input int dw_offset, output int count,
                                output int slots);
      count = (dw_offset + length_dw + 15) / 16;
      if (count == 1) slots = (length_dw + 3) / 4;
      else
        slots = (4 - dw_offset / 4) + ((dw_offset + length_dw - 1) % 16) / 4 + 1 + 4 * (count - 2);
    endfunction

    // ur completion for a request dropped at ingress, an atomic reports its operand size
    function int ur_byte_count(input tlp_hdr_t req);
      if (is_mrd(req) || hdr_type(req) == TypeMemLk) return request_byte_count(req);
      if (is_atomic(req)) begin
        if (hdr_type(req) == TypeCas) return hdr_length_dw(req) * 2;
        return hdr_length_dw(req) * 4;
      end
      return 4;
    endfunction
  endclass

endpackage
