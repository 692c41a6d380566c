package lbn_tb_scoreboard;
  import lbn_pkg::*;
  import lbn_tb_pkg::*;
  import lbn_tb_ref::*;

  localparam int CplTimeoutReset = 10417;
  localparam int RegHostBlock = 'h400;
  localparam int RegHostStride = 'h100;
  localparam int RegCplTimeoutOffset = 'h44;
  localparam int RegCommitOffset = 'h018;
  localparam int RegTestCtrl = 'h124;
  // an np with data enters the store with its last beat, which the scoreboard does not see
  localparam int DataEntrySlack = 64;
  // the last cycles of the deadline in which an idle requester port means a late answer
  localparam int DeadlineIdleCycles = 192;

  typedef enum int {
    EXP_EXACT,
    EXP_NP,
    EXP_UR
  } expect_kind_e;

  // non-posted request, tracked from its requester
  class lbn_tb_np;
    lbn_tb_tlp req;
    int die;
    int host;
    int orig_tag;
    int link_tag = -1;
    int remaining;
    int link_remaining;
    logic [63:0] next_byte;
    bit link_closed = 0;
    bit done = 0;
    bit got_cpl = 0;
    bit lost = 0;
    bit nullified = 0;
    // offered in a loss window, so host_far_hot_reset may end it without a completion
    bit may_end = 0;
    time lost_time;
    time deadline;
    // offer time of the last completion from the far die delivered for it
    time far_cpl_time = 0;
  endclass

  class lbn_tb_expect;
    lbn_tb_tlp sent;
    tlp_hdr_t hdr;
    expect_kind_e kind;
    lbn_tb_np np;
    bit optional = 0;
    // never delivered good, at most ended with discontinue
    bit abandon = 0;
  endclass

  class lbn_tb_sb;
    lbn_tb_ref_model ref_model;
    lbn_tb_expect ordered[NumDies][NumHosts][$];
    lbn_tb_expect local_cpl[NumDies][NumHosts][$];
    lbn_tb_np np_by_tag[NumDies][NumHosts][int];
    lbn_tb_np np_by_link[NumDies][NumHosts][int];

    int sent_count[NumDies][NumHosts];
    int forwarded_count[NumDies][NumHosts];
    int dropped_count[NumDies][NumHosts];
    int ur_count[NumDies][NumHosts];
    int ca_count[NumDies][NumHosts];
    int stray_count[NumDies][NumHosts];
    int received_count[NumDies][NumHosts];
    int received_class[NumDies][NumHosts][NumClasses];
    int np_count[NumDies][NumHosts];
    bit far_silent[NumDies][NumHosts];
    bit tunnel_down[NumDies][NumHosts];
    bit loss_allowed[NumDies][NumHosts];
    int lost_count[NumDies][NumHosts];
    int passed_posted[NumDies][NumHosts][NumClasses];
    int abandoned_count[NumDies][NumHosts];
    int abandoned_unseen[NumDies][NumHosts];
    int nullified_cpls[NumDies][NumHosts];
    int cut_count[NumDies][NumHosts];
    int cut_abandoned[NumDies][NumHosts];
    int cut_lost[NumDies][NumHosts];
    int cut_timeout[NumDies][NumHosts];
    int timeout_aborts[NumDies][NumHosts];
    int nullify_aborts[NumDies][NumHosts];
    longint host_latency_sum[NumDies][NumHosts];
    int host_latency_count[NumDies][NumHosts];
    int host_latency_max[NumDies][NumHosts];
    time ca_window = 0;
    time ca_min = 0;

    // a completion of a request taken before the requester's last down or core reset must
    // not reach the requester's port
    bit down_cpl_check = 0;
    time down_time[NumDies][NumHosts];

    // completion timeouts as programmed over apb, followed by every test
    int cpl_timeout_shadow[NumDies][NumHosts];
    int cpl_timeout_units[NumDies][NumHosts];
    bit test_time_shadow[NumDies];
    bit test_time_base[NumDies];
    int answered_in_time = 0;
    int answered_after_min = 0;
    int deadline_misses = 0;
    int deadline_port_busy = 0;

    // latency samples, keyed by tlp name and size
    int latency_min[string];
    int latency_max[string];
    int latency_samples[string];

    function new();
      ref_model = new();
      for (int d = 0; d < NumDies; d++) reset_timeouts(d);
      for (int d = 0; d < NumDies; d++) for (int h = 0; h < NumHosts; h++) down_time[d][h] = 0;
    endfunction

    function void reset_timeouts(input int die);
      test_time_shadow[die] = 0;
      test_time_base[die] = 0;
      for (int h = 0; h < NumHosts; h++) begin
        cpl_timeout_shadow[die][h] = CplTimeoutReset;
        cpl_timeout_units[die][h]  = CplTimeoutReset;
      end
    endfunction

    // apb writes that change the completion timeout, local or through the remote window
    function void register_write(input int die, input logic [ApbAddrW-1:0] addr,
                                 input logic [ApbDataW-1:0] data);
      int target = addr[RemoteWindowBit] ? 1 - die : die;
      int offset = int'(addr[RemoteWindowBit-1:0]);
      if (offset >= RegHostBlock && offset < RegHostBlock + NumHosts * RegHostStride &&
          offset % RegHostStride == RegCplTimeoutOffset)
        cpl_timeout_shadow[target][(offset-RegHostBlock)/RegHostStride] = int'(data[17:0]);
      if (offset == RegTestCtrl) test_time_shadow[target] = data[0];
      if (offset == RegCommitOffset && data[0]) begin
        cpl_timeout_units[target] = cpl_timeout_shadow[target];
        test_time_base[target] = test_time_shadow[target];
      end
    endfunction

    function int core_period_ps(input int die);
      return (die == 0) ? CorePeriodPs : CorePeriodPs + 1;
    endfunction

    // latest answer of a request, from its entry at the requester's port
    function time answer_deadline(input lbn_tb_tlp tlp);
      longint cycles = ref_model.timeout_max_cycles(
          cpl_timeout_units[tlp.die][tlp.host], test_time_base[tlp.die]);
      if (hdr_has_data(tlp.hdr)) cycles += DataEntrySlack;
      return tlp.ingress_time + time'(cycles) * core_period_ps(tlp.die);
    endfunction

    // header handshake at an ingress port
    function void ingress(input lbn_tb_tlp tlp);
      string reason;
      outcome_e outcome = ref_model.check(tlp, reason);
      int cls = tlp_class_of(tlp.hdr);
      int far_die = 1 - tlp.die;
      lbn_tb_np np;
      lbn_tb_expect expect_item;

      sent_count[tlp.die][tlp.host]++;
      if (verbose)
        $display(
            "%0t ingress die %0d host %0d uid %0d %s -> %s %s",
            $time,
            tlp.die,
            tlp.host,
            tlp.uid,
            tlp.describe(),
            outcome.name(),
            reason
        );

      // a discontinued np takes no tracker entry and is never answered
      if ((cls == CLASS_NP || outcome == OUT_DROP_UR) && outcome != OUT_ABANDON) begin
        np = new();
        np.req = tlp;
        np.die = tlp.die;
        np.host = tlp.host;
        np.orig_tag = int'(req_tag(tlp.hdr));
        np.remaining = ref_model.expected_byte_count(tlp.hdr);
        np.link_remaining = np.remaining;
        np.next_byte = request_first_byte(tlp.hdr);
        np.deadline = answer_deadline(tlp);
        if (np_by_tag[tlp.die][tlp.host].exists(np.orig_tag))
          tb_error($sformatf(
                   "die %0d host %0d: testbench reused tag %0d", tlp.die, tlp.host, np.orig_tag));
        np_by_tag[tlp.die][tlp.host][np.orig_tag] = np;
        np_count[tlp.die][tlp.host]++;
        // taken while the far host is lost, so the port drops it and answers it with an abort
        if (tunnel_down[tlp.die][tlp.host]) begin
          np.lost      = 1;
          np.lost_time = $time;
        end
      end

      if (outcome == OUT_ABANDON || (outcome == OUT_DROP && reason == "malformed: data beats")) begin
        abandoned(tlp, cls);
        return;
      end

      if (outcome == OUT_DROP) begin
        dropped_count[tlp.die][tlp.host]++;
        return;
      end

      if (outcome == OUT_DROP_UR) begin
        expect_item = new();
        expect_item.sent = tlp;
        expect_item.kind = EXP_UR;
        expect_item.np = np;
        local_cpl[tlp.die][tlp.host].push_back(expect_item);
        dropped_count[tlp.die][tlp.host]++;
        return;
      end

      expect_item = new();
      expect_item.sent = tlp;
      expect_item.hdr = tlp.hdr;
      expect_item.kind = (cls == CLASS_NP) ? EXP_NP : EXP_EXACT;
      expect_item.np = np;

      // completion crossing back, matched at the tracker of the requester die
      if (cls == CLASS_CPL) begin
        lbn_tb_np request;
        int tag = int'(cpl_tag(tlp.hdr));
        if (!np_by_link[far_die][tlp.host].exists(
                tag
            ) || np_by_link[far_die][tlp.host][tag].link_closed || hdr_id(
                np_by_link[far_die][tlp.host][tag].req.hdr
            ) != cpl_requester_id(
                tlp.hdr
            )) begin
          stray_count[tlp.die][tlp.host]++;
          return;
        end
        request = np_by_link[far_die][tlp.host][tag];
        expect_item.hdr = set_cpl_tag(tlp.hdr, 10'(request.orig_tag));
        expect_item.np = request;
        if (cpl_status(tlp.hdr) != CplStatusSc) begin
          request.link_closed = 1;
        end else begin
          request.link_remaining -= cpl_bytes(tlp.hdr);
          if (request.link_remaining <= 0) request.link_closed = 1;
        end
        if (request.link_closed) np_by_link[far_die][tlp.host].delete(tag);
      end

      // offered while the far host was lost, so the port may drop it and abort an np
      if (tlp.stale && np != null) begin
        np.lost      = 1;
        np.may_end   = 1;
        np.lost_time = $time;
      end
      if (tunnel_down[tlp.die][tlp.host] || tlp.stale) expect_item.optional = 1;
      ordered[far_die][tlp.host].push_back(expect_item);
      forwarded_count[tlp.die][tlp.host]++;
    endfunction

    // a tlp ended by its controller or by a data count that disagrees with its length; it is
    // never delivered good but may reach the far port ended with discontinue, a completion
    // ends its request at once
    function void abandoned(input lbn_tb_tlp tlp, input int cls);
      int far_die = 1 - tlp.die;
      lbn_tb_expect expect_item;
      abandoned_count[tlp.die][tlp.host]++;
      if (cls == CLASS_NP) return;
      expect_item = new();
      expect_item.sent = tlp;
      expect_item.hdr = tlp.hdr;
      expect_item.kind = EXP_EXACT;
      expect_item.abandon = 1;
      expect_item.optional = 1;
      if (cls == CLASS_CPL) begin
        lbn_tb_np request;
        int tag = int'(cpl_tag(tlp.hdr));
        if (!np_by_link[far_die][tlp.host].exists(tag) ||
            np_by_link[far_die][tlp.host][tag].link_closed ||
            hdr_id(np_by_link[far_die][tlp.host][tag].req.hdr) != cpl_requester_id(tlp.hdr)) begin
          stray_count[tlp.die][tlp.host]++;
          return;
        end
        request = np_by_link[far_die][tlp.host][tag];
        request.nullified = 1;
        request.link_closed = 1;
        np_by_link[far_die][tlp.host].delete(tag);
        nullified_cpls[tlp.die][tlp.host]++;
        expect_item.hdr = set_cpl_tag(tlp.hdr, 10'(request.orig_tag));
        expect_item.np = request;
      end
      ordered[far_die][tlp.host].push_back(expect_item);
    endfunction

    // the request may have been timed out by the tracker
    function bit timed_out(input lbn_tb_np np);
      longint cycles = ref_model.timeout_min_cycles(
          cpl_timeout_units[np.die][np.host], test_time_base[np.die]);
      return $time >= np.req.ingress_time + time'(cycles) * core_period_ps(np.die);
    endfunction

    // bytes of the request answered by one successful completion
    // a successful completion without data ends a write request
    function int cpl_bytes(input tlp_hdr_t hdr);
      int lower = int'(cpl_lower_addr(hdr)) & 3;
      int carried = hdr_length_dw(hdr) * 4 - lower;
      if (!hdr_has_data(hdr)) return cpl_byte_count(hdr);
      if (carried >= cpl_byte_count(hdr)) return cpl_byte_count(hdr);
      return carried;
    endfunction

    function bit payload_equal(input lbn_tb_tlp a, input lbn_tb_tlp b);
      if (a.payload.size() != b.payload.size()) return 0;
      foreach (a.payload[i]) if (a.payload[i] !== b.payload[i]) return 0;
      return 1;
    endfunction

    function tlp_hdr_t mask_req_tag(input tlp_hdr_t hdr);
      return set_req_tag(hdr, '0);
    endfunction

    function bit expect_matches(input lbn_tb_expect expect_item, input lbn_tb_tlp obs);
      if (expect_item.kind == EXP_NP) begin
        if (mask_req_tag(obs.hdr) !== mask_req_tag(expect_item.hdr)) return 0;
      end else if (obs.hdr !== expect_item.hdr) begin
        return 0;
      end
      return payload_equal(obs, expect_item.sent);
    endfunction

    // complete tlp at an egress port
    function void egress(input int die, input int host, input lbn_tb_tlp obs);
      int index = -1;
      received_count[die][host]++;
      if (verbose)
        $display(
            "%0t egress die %0d host %0d %s (valid since %0t)",
            $time,
            die,
            host,
            obs.describe(),
            obs.egress_valid_time
        );
      if (tlp_class_of(obs.hdr) >= 0) received_class[die][host][tlp_class_of(obs.hdr)]++;

      foreach (ordered[die][host][i]) begin
        if (expect_matches(ordered[die][host][i], obs)) begin
          index = i;
          break;
        end
      end

      if (index >= 0) begin
        lbn_tb_expect found = ordered[die][host][index];
        if (verbose) $display("%0t egress die %0d host %0d is uid %0d", $time, die, host, found.sent.uid);
        if (found.abandon)
          tb_error($sformatf(
                   "die %0d host %0d: %s (uid %0d) delivered good although its sender ended it",
                   die,
                   host,
                   found.sent.describe(),
                   found.sent.uid
                   ));
        stale_cpl(die, host, index, obs, 0);
        check_order(die, host, index, obs.egress_valid_time);
        ordered[die][host].delete(index);
        record_latency(found.sent, obs);
        if (found.kind == EXP_NP) far_np(die, host, found, obs);
        if (found.kind == EXP_EXACT && is_cpl(
                obs.hdr
            ) && !(found.optional && !np_by_tag[die][host].exists(
                int'(cpl_tag(obs.hdr))
            )))
          requester_cpl(die, host, obs);
        return;
      end

      if (is_cpl(obs.hdr)) begin
        foreach (local_cpl[die][host][i]) begin
          lbn_tb_expect item = local_cpl[die][host][i];
          if (ref_model.local_cpl_mismatch(
                  obs.hdr, item.np.req.hdr, CplStatusUr, ref_model.ur_byte_count(item.np.req.hdr)
              ) == "" && obs.payload.size() == 0) begin
            local_cpl[die][host].delete(i);
            ur_count[die][host]++;
            requester_cpl(die, host, obs, 1);
            return;
          end
        end
        if (completer_abort(die, host, obs)) return;
      end

      tb_error(
          $sformatf(
          "die %0d host %0d: unexpected %s%s", die, host, obs.describe(), where_else(die, host, obs)
          ));
    endfunction

    function void stale_cpl(input int die, input int host, input int index, input lbn_tb_tlp obs,
                            input bit cut);
      lbn_tb_expect found = ordered[die][host][index];
      if (!down_cpl_check || !is_cpl(obs.hdr) || found.np == null) return;
      if (found.np.req.ingress_time >= down_time[die][host]) return;

      // a newer request's completion can equal the stale one in header and data
      foreach (ordered[die][host][i]) begin
        lbn_tb_expect other = ordered[die][host][i];
        if (i == index || other.np == null || other.np.req.ingress_time < down_time[die][host])
          continue;
        if (cut ? cut_matches(other, obs) : expect_matches(other, obs)) return;
      end
      tb_error($sformatf(
               "die %0d host %0d: %s of a request taken at %0t reached the port after the host's down at %0t",
               die,
               host,
               obs.describe(),
               found.np.req.ingress_time,
               down_time[die][host]
               ));
    endfunction

    // header order, every earlier tlp still pending must be one the found one may pass
    function void check_order(input int die, input int host, input int index, input time offered);
      lbn_tb_expect found = ordered[die][host][index];
      begin
        bit passed = 0;
        for (int j = 0; j < index; j++) begin
          lbn_tb_expect earlier = ordered[die][host][j];
          if (earlier.optional || unsent_expired(earlier) || late_cpl(earlier, offered)) continue;
          if (tlp_class_of(earlier.sent.hdr) == CLASS_P && tlp_class_of(found.sent.hdr) != CLASS_P)
            passed = 1;
          if (!ref_model.may_pass(found.sent.hdr, earlier.sent.hdr)) begin
            tb_error($sformatf(
                     "die %0d host %0d: order, %s (uid %0d) passed earlier %s (uid %0d, %s)",
                     die,
                     host,
                     tlp_name(
                         found.sent.hdr
                     ),
                     found.sent.uid,
                     tlp_name(
                         earlier.sent.hdr
                     ),
                     earlier.sent.uid,
                     (tlp_class_of(
                         found.sent.hdr
                     ) == tlp_class_of(
                         earlier.sent.hdr
                     )) ? "same class, lost or reordered" : "not allowed to pass"
                     ));
            if (verbose && earlier.np != null)
              $display("%0t order: uid %0d answers request uid %0d (tag %0d, link tag %0d) taken at %0t, timed out from %0t, done %0d",
                       $time, earlier.sent.uid, earlier.np.req.uid, earlier.np.orig_tag,
                       earlier.np.link_tag, earlier.np.req.ingress_time,
                       earlier.np.req.ingress_time + time'(ref_model.timeout_min_cycles(
                           cpl_timeout_units[earlier.np.die][earlier.np.host],
                           test_time_base[earlier.np.die])) * core_period_ps(earlier.np.die),
                       earlier.np.done);
            break;
          end
        end
        if (passed) passed_posted[die][host][tlp_class_of(found.sent.hdr)]++;
      end
    endfunction

    // The timeout of an NP runs from its ingress store write, and one that times out before
    // it is sent may be dropped there, so it no longer holds back the NPs behind it.
    function bit unsent_expired(input lbn_tb_expect item);
      return item.kind == EXP_NP && item.np != null && (item.np.done || timed_out(item.np));
    endfunction

    // An earlier completion reaches the requester's tracker before the one found, so before
    // that one is offered. If its request may have timed out by then, it may have been dropped
    // as late.
    function bit late_cpl(input lbn_tb_expect item, input time offered);
      longint cycles;
      if (item.kind != EXP_EXACT || item.np == null || !is_cpl(item.sent.hdr)) return 0;
      cycles = ref_model.timeout_min_cycles(cpl_timeout_units[item.np.die][item.np.host],
                                            test_time_base[item.np.die]);
      return offered >= item.np.req.ingress_time + time'(cycles) * core_period_ps(item.np.die);
    endfunction

    // the sent payload starts with every DW seen before the discontinue beat
    function bit cut_matches(input lbn_tb_expect expect_item, input lbn_tb_tlp obs);
      int sent_dw = expect_item.sent.data_beats() * BeatDw;
      if (expect_item.sent.payload.size() < sent_dw) sent_dw = expect_item.sent.payload.size();
      if (expect_item.kind == EXP_NP) begin
        if (mask_req_tag(obs.hdr) !== mask_req_tag(expect_item.hdr)) return 0;
      end else if (obs.hdr !== expect_item.hdr) begin
        return 0;
      end
      if (obs.payload.size() > sent_dw) return 0;
      foreach (obs.payload[i]) if (obs.payload[i] !== expect_item.sent.payload[i]) return 0;
      return 1;
    endfunction

    // tlp ended with discontinue at an egress port, header taken and its data discarded
    function void egress_cut(input int die, input int host, input lbn_tb_tlp obs);
      int index = -1;
      lbn_tb_expect found;
      cut_count[die][host]++;
      if (verbose)
        $display("%0t egress die %0d host %0d discontinued after %0d DW, %s", $time, die, host,
                 obs.payload.size(), obs.describe());
      foreach (ordered[die][host][i]) begin
        if (cut_matches(ordered[die][host][i], obs)) begin
          index = i;
          break;
        end
      end
      if (index < 0) begin
        tb_error($sformatf(
                 "die %0d host %0d: unexpected %s ended with discontinue after %0d DW%s",
                 die,
                 host,
                 obs.describe(),
                 obs.payload.size(),
                 where_else(die, host, obs)
                 ));
        return;
      end
      found = ordered[die][host][index];
      stale_cpl(die, host, index, obs, 1);
      if (found.abandon) begin
        cut_abandoned[die][host]++;
      end else if (found.optional) begin
        cut_lost[die][host]++;
      end else if (is_cpl(found.hdr) && found.np != null && timed_out(found.np)) begin
        cut_timeout[die][host]++;
      end else begin
        tb_error($sformatf(
                 "die %0d host %0d: %s (uid %0d) ended with discontinue after %0d DW with its sender, both hosts and the link up",
                 die,
                 host,
                 found.sent.describe(),
                 found.sent.uid,
                 obs.payload.size()
                 ));
      end
      check_order(die, host, index, obs.egress_valid_time);
      ordered[die][host].delete(index);
    endfunction

    // a synthesized completer abort for a lost or timed out request
    function bit completer_abort(input int die, input int host, input lbn_tb_tlp obs);
      int tag = int'(cpl_tag(obs.hdr));
      lbn_tb_np np;
      string mismatch;
      if (cpl_status(obs.hdr) != CplStatusCa || !np_by_tag[die][host].exists(tag)) return 0;
      np = np_by_tag[die][host][tag];
      if (!np.lost && !far_silent[die][host] && !np.nullified && !timed_out(np)) return 0;
      mismatch = ref_model.local_cpl_mismatch(obs.hdr, np.req.hdr, CplStatusCa, np.remaining);
      if (mismatch != "") begin
        tb_error($sformatf(
                 "die %0d host %0d: completer abort for tag %0d, %s", die, host, tag, mismatch));
        return 1;
      end
      if (np.nullified) nullify_aborts[die][host]++;
      else if (!np.lost) timeout_aborts[die][host]++;
      if (!np.lost && !np.nullified && $time < np.req.ingress_time + ca_min)
        tb_error($sformatf(
                 "die %0d host %0d: completer abort for tag %0d after only %0t",
                 die,
                 host,
                 tag,
                 $time - np.req.ingress_time
                 ));
      if (!np.lost && !np.nullified && ca_window != 0 && $time > np.req.ingress_time + ca_window)
        tb_error($sformatf(
                 "die %0d host %0d: completer abort for tag %0d after %0t",
                 die,
                 host,
                 tag,
                 $time - np.req.ingress_time
                 ));
      ca_count[die][host]++;
      for (int i = ordered[die][host].size() - 1; i >= 0; i--)
      if (ordered[die][host][i].np == np) ordered[die][host].delete(i);
      // a request that the far host loss cut off at the ingress before its UR is aborted instead
      if (np.lost) begin
        for (int i = local_cpl[die][host].size() - 1; i >= 0; i--)
        if (local_cpl[die][host][i].np == np) local_cpl[die][host].delete(i);
      end
      if (np.link_tag >= 0 && np_by_link[die][host].exists(
              np.link_tag
          ) && np_by_link[die][host][np.link_tag] == np)
        np_by_link[die][host].delete(np.link_tag);
      np.link_closed = 1;
      requester_cpl(die, host, obs, 1);
      return 1;
    endfunction

    // np seen at the far port with its rewritten tag
    function void far_np(input int die, input int host, input lbn_tb_expect item,
                         input lbn_tb_tlp obs);
      int requester_die = 1 - die;
      int tag = int'(req_tag(obs.hdr));
      if (tag < TagBase || tag >= TagBase + TrkEntries || tag[9:8] == 2'b00)
        tb_error($sformatf("die %0d host %0d: np tag %0d outside 256..767", die, host, tag));
      if (np_by_link[requester_die][host].exists(tag))
        tb_error($sformatf(
                 "die %0d host %0d: np tag %0d already outstanding (uid %0d)",
                 die,
                 host,
                 tag,
                 np_by_link[requester_die][host][tag].req.uid
                 ));
      item.np.link_tag = tag;
      if (!np_by_tag[requester_die][host].exists(
              item.np.orig_tag
          ) || np_by_tag[requester_die][host][item.np.orig_tag] != item.np)
        return;
      np_by_link[requester_die][host][tag] = item.np;
    endfunction

    // pcie completion rules at the requester
    function void requester_cpl(input int die, input int host, input lbn_tb_tlp obs,
                                input bit local_made = 0);
      int tag = int'(cpl_tag(obs.hdr));
      lbn_tb_np np;
      int bytes;
      if (!np_by_tag[die][host].exists(tag)) begin
        tb_error($sformatf(
                 "die %0d host %0d: completion for tag %0d with no request", die, host, tag));
        return;
      end
      np = np_by_tag[die][host][tag];
      if (cpl_requester_id(obs.hdr) != hdr_id(np.req.hdr))
        tb_error(
            $sformatf(
            "die %0d host %0d: completion requester id %04h", die, host, cpl_requester_id(obs.hdr)
            ));
      np.got_cpl = 1;
      if (!local_made) np.far_cpl_time = obs.egress_valid_time;
      if (cpl_status(obs.hdr) != CplStatusSc) begin
        check_deadline(np, obs, local_made);
        close_np(np);
        return;
      end
      if (cpl_byte_count(obs.hdr) != np.remaining)
        tb_error($sformatf(
                 "die %0d host %0d: tag %0d byte count %0d, %0d remain",
                 die,
                 host,
                 tag,
                 cpl_byte_count(
                     obs.hdr
                 ),
                 np.remaining
                 ));
      if (is_mem(np.req.hdr) && cpl_lower_addr(obs.hdr) != (np.next_byte & 64'h7f))
        tb_error($sformatf(
                 "die %0d host %0d: tag %0d lower address %02h, expected %02h",
                 die,
                 host,
                 tag,
                 cpl_lower_addr(
                     obs.hdr
                 ),
                 np.next_byte & 64'h7f
                 ));
      bytes = cpl_bytes(obs.hdr);
      if (hdr_has_data(
              obs.hdr
          ) && cpl_bytes(
              obs.hdr
          ) == cpl_byte_count(
              obs.hdr
          ) && hdr_length_dw(
              obs.hdr
          ) != (int'(cpl_lower_addr(
              obs.hdr
          ) & 3) + bytes + 3) / 4)
        tb_error($sformatf(
                 "die %0d host %0d: tag %0d last completion length %0d",
                 die,
                 host,
                 tag,
                 hdr_length_dw(
                     obs.hdr
                 )
                 ));
      np.remaining -= bytes;
      np.next_byte += 64'(bytes);
      if (np.remaining <= 0) begin
        check_deadline(np, obs, local_made);
        close_np(np);
      end
    endfunction

    // the answer that ends a request is offered by its timeout plus one scan period
    function void check_deadline(input lbn_tb_np np, input lbn_tb_tlp obs, input bit local_made);
      lbn_tb_host_ctl port = get_host(np.die, np.host);
      // a span edge closes its cycle, so the last cycles of the bound end at these edges
      time first = np.deadline - time'(DeadlineIdleCycles - 1) * core_period_ps(np.die);
      bit free;
      if (ca_min != 0 && cpl_status(obs.hdr) == CplStatusSc &&
          obs.egress_valid_time >= np.req.ingress_time + ca_min)
        answered_after_min++;
      if (obs.egress_valid_time <= np.deadline) begin
        answered_in_time++;
        return;
      end
      // A port occupied by earlier tlps through the end of the bound holds the answer back.
      // Waiting far completions occupy it only for far completions and for a local one queued
      // behind a completion of its own request.
      if (local_made && np.far_cpl_time < first)
        free = port.open_spans.between(first, np.deadline);
      else free = port.clear_spans.between(first, np.deadline);
      if (verbose) begin
        $display("%0t deadline die %0d host %0d tag %0d uid %0d %s, last beat at %0d, offered at %0d, port %s, cycles from the bound:",
                 $time, np.die, np.host, np.orig_tag, np.req.uid, local_made ? "local" : "far",
                 hdr_has_data(np.req.hdr) ?
                     (longint'(np.req.last_beat_time) - longint'(np.req.ingress_time)) / core_period_ps(np.die) : 0,
                 (obs.egress_valid_time - np.deadline) / core_period_ps(np.die),
                 free ? "free" : "busy");
        port.trace_print(first - 8 * core_period_ps(np.die), obs.egress_valid_time,
                         np.deadline, core_period_ps(np.die));
      end
      if (!free) begin
        deadline_port_busy++;
        return;
      end
      deadline_misses++;
      tb_error($sformatf(
               "die %0d host %0d: tag %0d answered %0d cycles after its entry, %0d allowed (%s)",
               np.die,
               np.host,
               np.orig_tag,
               (obs.egress_valid_time - np.req.ingress_time) / core_period_ps(np.die),
               (np.deadline - np.req.ingress_time) / core_period_ps(np.die),
               obs.describe()
               ));
    endfunction

    // data slots of the first posted TLP still expected at a port, -1 with none
    function int posted_slots(input int die, input int host);
      foreach (ordered[die][host][i]) begin
        lbn_tb_expect item = ordered[die][host][i];
        if (item.optional || tlp_class_of(item.sent.hdr) != CLASS_P) continue;
        return hdr_has_data(item.sent.hdr) ? data_units(hdr_length_dw(item.sent.hdr)) : 0;
      end
      return -1;
    endfunction

    // a far completion still expected at the port behind a posted TLP
    function bit cpl_behind_posted(input int die, input int host);
      bit posted = 0;
      foreach (ordered[die][host][i]) begin
        lbn_tb_expect item = ordered[die][host][i];
        if (item.optional) continue;
        if (tlp_class_of(item.sent.hdr) == CLASS_P) posted = 1;
        else if (posted && tlp_class_of(item.sent.hdr) == CLASS_CPL) return 1;
      end
      return 0;
    endfunction

    function void close_np(input lbn_tb_np np);
      np.done = 1;
      np_by_tag[np.die][np.host].delete(np.orig_tag);
      get_host(np.die, np.host).free_tag(np.orig_tag);
    endfunction

    // far host lost, every request toward it may end with a completer abort
    function void far_lost(input int die, input int host);
      if (!loss_allowed[die][host]) begin
        tb_error($sformatf("die %0d host %0d: tunnel went down", die, host));
        return;
      end
      tunnel_down[die][host] = 1;
      foreach (ordered[die][host][i]) ordered[die][host][i].optional = 1;
      foreach (ordered[1-die][host][i]) ordered[1-die][host][i].optional = 1;
      foreach (np_by_tag[die][host][tag]) begin
        if (!np_by_tag[die][host][tag].lost) begin
          np_by_tag[die][host][tag].lost = 1;
          np_by_tag[die][host][tag].lost_time = $time;
        end
      end
    endfunction

    // An NP taken in a loss window in the last cycle before host_far_hot_reset rises, or while
    // it is high, is ended by that reset. It is closed here, so an abort for it is unexpected.
    function void far_reset_ended(input int die, input int host, input int tag);
      lbn_tb_np np;
      if (!np_by_tag[die][host].exists(tag)) return;
      np = np_by_tag[die][host][tag];
      if (!np.lost || np.link_tag >= 0) return;
      for (int d = 0; d < NumDies; d++)
      for (int i = ordered[d][host].size() - 1; i >= 0; i--)
      if (ordered[d][host][i].np == np) ordered[d][host].delete(i);
      for (int i = local_cpl[die][host].size() - 1; i >= 0; i--)
      if (local_cpl[die][host][i].np == np) local_cpl[die][host].delete(i);
      close_np(np);
    endfunction

    function void allow_loss(input bit allow);
      for (int d = 0; d < NumDies; d++)
      for (int h = 0; h < NumHosts; h++) loss_allowed[d][h] = allow;
    endfunction

    // local host in hot reset, it forgets its requests and both directions may lose TLPs
    // The link tags of its requests go too, because the adapter frees them at DOWN_ACK and may
    // give them to new requests after the rejoin.
    function void host_reset(input int die, input int host);
      foreach (ordered[die][host][i]) ordered[die][host][i].optional = 1;
      foreach (ordered[1-die][host][i]) ordered[1-die][host][i].optional = 1;
      local_cpl[die][host].delete();
      foreach (np_by_tag[die][host][tag]) get_host(die, host).free_tag(tag);
      np_by_tag[die][host].delete();
      np_by_link[die][host].delete();
      tunnel_down[die][host]   = 1;
      tunnel_down[1-die][host] = 1;
      down_time[die][host] = $time;
    endfunction

    function void far_up(input int die, input int host);
      tunnel_down[die][host] = 0;
    endfunction

    // core reset of a die, its own requests and tracker are gone
    function void core_reset(input int die);
      reset_timeouts(die);
      for (int h = 0; h < NumHosts; h++) begin
        for (int i = ordered[die][h].size() - 1; i >= 0; i--) begin
          if (is_cpl(ordered[die][h][i].hdr)) ordered[die][h].delete(i);
          else ordered[die][h][i].optional = 1;
        end
        foreach (ordered[1-die][h][i]) ordered[1-die][h][i].optional = 1;
        local_cpl[die][h].delete();
        foreach (np_by_tag[die][h][tag]) get_host(die, h).free_tag(tag);
        np_by_tag[die][h].delete();
        np_by_link[die][h].delete();
        tunnel_down[die][h]   = 1;
        tunnel_down[1-die][h] = 1;
        down_time[die][h] = $time;
      end
    endfunction

    function string where_else(input int die, input int host, input lbn_tb_tlp obs);
      foreach (ordered[die][host][i]) begin
        lbn_tb_expect item = ordered[die][host][i];
        if ((item.kind == EXP_NP) ? mask_req_tag(item.hdr) === mask_req_tag(obs.hdr) :
            item.hdr === obs.hdr) begin
          int first_diff = -1;
          foreach (obs.payload[j])
          if (j < item.sent.payload.size() && obs.payload[j] !== item.sent.payload[j]) begin
            first_diff = j;
            break;
          end
          return $sformatf(
              ", header of uid %0d but payload differs (%0d DW sent, %0d seen, first difference at DW %0d: %08h sent, %08h seen)",
              item.sent.uid,
              item.sent.payload.size(),
              obs.payload.size(),
              first_diff,
              (first_diff >= 0) ? item.sent.payload[first_diff] : 0,
              (first_diff >= 0) ? obs.payload[first_diff] : 0
          );
        end
      end
      for (int d = 0; d < NumDies; d++) begin
        for (int h = 0; h < NumHosts; h++) begin
          if (d == die && h == host) continue;
          foreach (ordered[d][h][i])
          if (expect_matches(ordered[d][h][i], obs))
            return $sformatf(", expected at die %0d host %0d (crossed)", d, h);
        end
      end
      return "";
    endfunction

    // idle-link latency is the smallest sample, split completions queue behind each other
    function void record_latency(input lbn_tb_tlp sent, input lbn_tb_tlp obs);
      int bytes = sent.payload.size() * 4;
      int cycles = int'((obs.egress_valid_time - sent.ingress_time) / CorePeriodPs);
      string key;
      if (is_mrd(sent.hdr)) bytes = request_byte_count(sent.hdr);
      else if (!hdr_has_data(sent.hdr) && !is_cpl(sent.hdr) && !is_msg(sent.hdr))
        bytes = hdr_length_dw(sent.hdr) * 4;
      key = $sformatf("%s %0d", tlp_name(sent.hdr), bytes);
      if (!latency_samples.exists(key) || cycles < latency_min[key]) latency_min[key] = cycles;
      if (!latency_samples.exists(key) || cycles > latency_max[key]) latency_max[key] = cycles;
      latency_samples[key]++;
      if (obs.die >= 0 && obs.host >= 0) begin
        host_latency_sum[obs.die][obs.host] += longint'(cycles);
        host_latency_count[obs.die][obs.host]++;
        if (cycles > host_latency_max[obs.die][obs.host])
          host_latency_max[obs.die][obs.host] = cycles;
      end
    endfunction

    function void latency_clear();
      for (int d = 0; d < NumDies; d++)
      for (int h = 0; h < NumHosts; h++) begin
        host_latency_sum[d][h] = 0;
        host_latency_count[d][h] = 0;
        host_latency_max[d][h] = 0;
      end
    endfunction

    function int pending();
      int total = 0;
      for (int d = 0; d < NumDies; d++)
      for (int h = 0; h < NumHosts; h++) begin
        total += local_cpl[d][h].size();
        foreach (np_by_tag[d][h][tag]) if (!np_by_tag[d][h][tag].may_end) total++;
        foreach (ordered[d][h][i])
        if (!ordered[d][h][i].optional && !unsent_expired(ordered[d][h][i])) total++;
      end
      return total;
    endfunction

    function void final_check();
      for (int d = 0; d < NumDies; d++) begin
        for (int h = 0; h < NumHosts; h++) begin
          for (int i = ordered[d][h].size() - 1; i >= 0; i--) begin
            if (ordered[d][h][i].optional || unsent_expired(ordered[d][h][i])) begin
              if (ordered[d][h][i].abandon) abandoned_unseen[d][h]++;
              else lost_count[d][h]++;
              ordered[d][h].delete(i);
            end
          end
          foreach (ordered[d][h][i]) begin
            tb_error($sformatf(
                     "die %0d host %0d: never received %s (uid %0d from die %0d)",
                     d,
                     h,
                     ordered[d][h][i].sent.describe(),
                     ordered[d][h][i].sent.uid,
                     ordered[d][h][i].sent.die
                     ));
            if (i >= 4) break;
          end
          foreach (local_cpl[d][h][i]) begin
            tb_error($sformatf(
                     "die %0d host %0d: no UR for %s", d, h, local_cpl[d][h][i].sent.describe()));
            if (i >= 4) break;
          end
          foreach (np_by_tag[d][h][tag]) begin
            if (np_by_tag[d][h][tag].may_end) continue;
            tb_error($sformatf(
                     "die %0d host %0d: request tag %0d never completed (%s)",
                     d,
                     h,
                     tag,
                     np_by_tag[d][h][tag].req.describe()
                     ));
            break;
          end
        end
      end
    endfunction

    function void summary();
      for (int d = 0; d < NumDies; d++)
      for (int h = 0; h < NumHosts; h++)
      $display(
          "die %0d host %0d: sent %0d (np %0d) forwarded %0d dropped %0d stray %0d abandoned %0d, received %0d (ur %0d ca %0d) cut %0d, lost by reset %0d",
          d,
          h,
          sent_count[d][h],
          np_count[d][h],
          forwarded_count[d][h],
          dropped_count[d][h],
          stray_count[d][h],
          abandoned_count[d][h],
          received_count[d][h],
          ur_count[d][h],
          ca_count[d][h],
          cut_count[d][h],
          lost_count[d][h]
      );
    endfunction
  endclass

  lbn_tb_sb sb;

  function automatic lbn_tb_sb get_sb();
    if (sb == null) sb = new();
    return sb;
  endfunction

endpackage
