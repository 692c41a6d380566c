module lbn_cpl_tracker_tb #(
    // a nonzero value runs one case alone: 1 shared timestamp burst, 2 stray flood, 3 aborts
    // held at the port while the host allocates
    parameter int ONLY_CASE = 0
);
  import lbn_pkg::*;
  timeunit 1ns; timeprecision 1ps;

  localparam string Name = (ONLY_CASE == 1) ? "lbn_cpl_tracker_deadline_tb"
      : (ONLY_CASE == 2) ? "lbn_cpl_tracker_stray_tb"
      : (ONLY_CASE == 3) ? "lbn_cpl_tracker_reuse_tb" : "lbn_cpl_tracker_tb";

  localparam int Seed = 5150;
  localparam int Watchdog = 6_000_000;
  localparam int Period = ScanPeriodCycles;
  localparam int Lanes = lbn_trk_pkg::ScanLanes;
  localparam int LaneEntries = TrkEntries / Lanes;
  localparam int OffsetW = $clog2(LaneEntries);
  // the scan lanes visit every entry once per pass of this many cycles
  localparam int Visit = Period / Lanes;
  // the test time base steps 16 timeout units per pass and a request waits one step more
  localparam int TestUnitsPerPass = 16;
  // the port bound less its 192-cycle idle window and 32 cycles from the port to the store
  // write and from the tracker to the port
  localparam int PortWindow = 192;
  localparam int PathAllowance = 32;
  localparam int WorstTimeout = 6;
  // timeout to abort at the tracker output, port open and pipeline idle
  localparam int AbortDelayMax = 4;

  // a completion's share of the reservation may reach the credit manager only once the egress
  // store counts its data: deframer stage 2 and output register, egress input register and
  // store counters after the lookup or end in cycle t, and one more cycle for a held header
  localparam int ReleaseAfter = 6;

  typedef enum int {
    M_FREE,
    M_QUEUED,
    M_SENT,
    M_EXPIRED,
    M_QUARANTINE,
    M_CLOSING,
    M_ENDING,
    M_ENDED
  } m_state_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic link_reset = 1'b0;
  always #1 clk = !clk;

  logic       [NumHosts-1:0][       TsW-1:0] cfg_timeout;
  logic       [         9:0]                 cfg_expired_limit;
  logic                                      cfg_test_time;
  host_ctrl_t [NumHosts-1:0]                 hs_ctrl;

  logic       [NumHosts-1:0]                 ing_trk_alloc_valid;
  trk_alloc_t [NumHosts-1:0]                 ing_trk_alloc;
  logic       [NumHosts-1:0][   TrkIdxW-1:0] trk_ing_alloc_idx;
  logic       [NumHosts-1:0][     TrkIdxW:0] trk_ing_free_count;
  logic                                      arb_trk_grant_valid;
  logic       [   HostW-1:0]                 arb_trk_grant_host;
  logic       [ TrkIdxW-1:0]                 arb_trk_grant_idx;
  logic       [RingHdrW-1:0]                 arb_trk_grant_hdr;
  logic       [ RingSlotW:0]                 arb_trk_grant_slots;
  logic                                      arb_trk_discard_valid;
  logic       [   HostW-1:0]                 arb_trk_discard_host;
  logic       [ TrkIdxW-1:0]                 arb_trk_discard_idx;
  logic       [NumHosts-1:0][TrkEntries-1:0] trk_arb_expired;
  logic                                      dfr_trk_req_valid;
  logic       [   HostW-1:0]                 dfr_trk_req_host;
  tlp_hdr_t                                  dfr_trk_req_hdr;
  logic                                      dfr_trk_req_open;
  logic                                      dfr_trk_req_split;
  logic       [NumHosts-1:0]                 dfr_trk_end;
  logic                                      dfr_trk_null_valid;
  logic       [   HostW-1:0]                 dfr_trk_null_host;
  logic       [NumHosts-1:0]                 trk_dfr_cut;
  logic                                      trk_dfr_rsp_valid;
  logic                                      trk_dfr_rsp_match;
  logic                                      trk_dfr_rsp_live;
  tlp_hdr_t                                  trk_dfr_rsp_hdr;
  logic       [NumHosts-1:0]                 trk_eg_ca_valid;
  logic       [NumHosts-1:0]                 eg_trk_ca_ready;
  tlp_hdr_t   [NumHosts-1:0]                 trk_eg_ca_hdr;
  logic       [NumHosts-1:0][   TrkIdxW-1:0] trk_eg_ca_idx;
  logic       [NumHosts-1:0]                 trk_eg_ca_follows;
  logic                                      trk_cm_unreserve_valid;
  logic       [   HostW-1:0]                 trk_cm_unreserve_host;
  logic       [RingHdrW-1:0]                 trk_cm_unreserve_hdr;
  logic       [ RingSlotW:0]                 trk_cm_unreserve_slots;
  logic       [NumHosts-1:0]                 trk_hs_sent_empty;
  logic       [NumHosts-1:0]                 trk_hs_expired_over;
  logic       [NumHosts-1:0]                 trk_hs_quarantined;
  trk_event_t [NumHosts-1:0]                 trk_rg_event;
  tlp_hdr_t                                  trk_rg_log_hdr;

  lbn_cpl_tracker dut (.*);

  // the cycle a timeout is decided, read from the scan lanes, for the race and the worst case
  logic [NumHosts-1:0][Lanes-1:0] scan_decide;
  logic [NumHosts-1:0] scan_full;
  logic [NumHosts-1:0][Lanes-1:0][TrkIdxW-1:0] scan_idx;

  for (genvar g = 0; g < NumHosts; g++) begin : g_scan
    assign scan_full[g] = !dut.g_host[g].u_host.scan_op_wr_ready;
    for (genvar l = 0; l < Lanes; l++) begin : g_lane
      assign scan_decide[g][l] = dut.g_host[g].u_host.scan_set_pending[l];
      assign scan_idx[g][l] = TrkIdxW'(l * (TrkEntries / Lanes))
          + TrkIdxW'(dut.g_host[g].u_host.s1_ptr_q);
    end
  end

  // model, written from the tracker rules
  m_state_e m_state[NumHosts][TrkEntries];
  int m_tag[NumHosts][TrkEntries];
  int m_rid[NumHosts][TrkEntries];
  int m_tc[NumHosts][TrkEntries];
  int m_attr[NumHosts][TrkEntries];
  int m_la[NumHosts][TrkEntries];
  int m_addr[NumHosts][TrkEntries];
  int m_bc[NumHosts][TrkEntries];
  int m_resv_hdr[NumHosts][TrkEntries];
  int m_resv_slots[NumHosts][TrkEntries];
  longint m_alloc_cycle[NumHosts][TrkEntries];
  int m_ca_count[NumHosts][TrkEntries];
  int m_stall[NumHosts][TrkEntries];
  int m_blocked[NumHosts][TrkEntries];
  int m_busy[NumHosts][TrkEntries];
  longint m_decided[NumHosts][TrkEntries];
  int m_ahead[NumHosts][TrkEntries];
  int m_ca_bc[NumHosts][TrkEntries];
  int m_timeout[NumHosts][TrkEntries];
  bit m_test[NumHosts][TrkEntries];
  bit m_race[NumHosts][TrkEntries];
  bit m_doomed[NumHosts][TrkEntries];
  bit m_tag_used[NumHosts][1024];
  // abort owed for a nullified completion
  bit m_null[NumHosts][TrkEntries];
  // a completion of the request was matched since its allocation
  bit m_had_cpl[NumHosts][TrkEntries];
  // the request's abort is due and the port has not taken it yet
  bit m_ca_owed[NumHosts][TrkEntries];
  int follow_checks = 0;
  int alone_checks = 0;
  // the completion open on the link per host, as the tracker keeps it
  int o_idx[NumHosts] = '{default: -1};
  int o_bytes[NumHosts];
  int o_hdr[NumHosts];
  int o_slots[NumHosts];
  bit o_last[NumHosts];
  bit o_split[NumHosts];
  bit o_cut[NumHosts];
  int cuts[NumHosts];
  // every reservation release with its cycle
  typedef struct {
    longint cycle;
    int     hdr;
    int     slots;
  } release_t;
  release_t releases[NumHosts][$];

  longint reserved_hdr[NumHosts];
  longint reserved_slots[NumHosts];
  longint exp_unres_hdr[NumHosts];
  longint exp_unres_slots[NumHosts];
  longint got_unres_hdr[NumHosts];
  longint got_unres_slots[NumHosts];
  int exp_late[NumHosts];
  int exp_stray[NumHosts];
  int exp_timeout[NumHosts];
  int got_late[NumHosts];
  int got_stray[NumHosts];
  int got_timeout[NumHosts];
  // timeouts whose abort a local-down clear may have dropped after they counted
  int timeout_slack[NumHosts];
  int ca_seen[NumHosts];
  int race_ca[NumHosts];
  longint cycle = 0;
  int checks = 0;
  int log_checks = 0;
  int live_checks = 0;
  int freed_checks = 0;
  bit lost_mode[NumHosts];
  longint lost_from = 0;

  typedef struct {
    longint   due;
    bit       race;
    bit       match;
    // the entry stays taken after a matched lookup
    bit       live;
    tlp_hdr_t hdr;
    tlp_hdr_t req;
    int       host;
    int       idx;
  } rsp_exp_t;
  rsp_exp_t rsp_queue[$];
  bit last_race_match;
  int race_responses;
  int decisions = 0;
  int race_exact;
  int ca_delay_max = 0;
  bit ca_hold = 1'b0;
  bit ca_open = 1'b0;
  // hosts whose port holds aborts back while the others take one every cycle
  bit [NumHosts-1:0] ca_hold_hosts = '0;
  // one host's port holds aborts for HoldCycles from hold_start
  localparam int HoldCycles = 64;
  longint hold_start = -1;
  int hold_host = 0;
  // every timeout abort is checked against its deadline
  bit deadline_mode = 1'b0;
  int deadline_checked = 0;
  int deadline_late = 0;
  longint deadline_spare_min = 0;

  function automatic void fail(input string reason);
    $display("FAIL %s: %s (cycle %0d)", Name, reason, cycle);
    $fatal(1, reason);
  endfunction

  function automatic tlp_hdr_t make_cpl(input int rid, input int tag, input int status,
                                        input int bc, input int la, input int len_dw,
                                        input bit with_data);
    tlp_dw0_t     dw0;
    tlp_cpl_dw1_t dw1;
    tlp_cpl_dw2_t dw2;
    dw0 = '0;
    dw0.fmt = with_data ? FmtData3Dw : FmtNoData3Dw;
    dw0.tlp_type = TypeCpl;
    dw0.tag9 = tag[9];
    dw0.tag8 = tag[8];
    dw0.tc = 3'($urandom_range(0, 7));
    dw0.length = LenW'(len_dw);
    dw1 = '0;
    dw1.completer_id = 16'($urandom);
    dw1.status = 3'(status);
    dw1.byte_count = 12'(bc);
    dw2 = '0;
    dw2.requester_id = 16'(rid);
    dw2.tag = tag[7:0];
    dw2.lower_addr = 7'(la);
    return {32'd0, dw2, dw1, dw0};
  endfunction

  function automatic tlp_hdr_t with_tag(input tlp_hdr_t hdr, input int tag);
    tlp_hdr_t out;
    out = hdr;
    out[23] = tag[9];
    out[19] = tag[8];
    out[79:72] = tag[7:0];
    return out;
  endfunction

  function automatic int free_entries(input int h);
    int n = 0;
    for (int i = 0; i < TrkEntries; i++) if (m_state[h][i] == M_FREE) n++;
    return n;
  endfunction

  function automatic int count_state(input int h, input m_state_e s);
    int n = 0;
    for (int i = 0; i < TrkEntries; i++) if (m_state[h][i] == s) n++;
    return n;
  endfunction

  // drivers, all change after the falling edge
  task automatic idle_inputs();
    ing_trk_alloc_valid = '0;
    arb_trk_grant_valid = 1'b0;
    arb_trk_discard_valid = 1'b0;
    dfr_trk_req_valid = 1'b0;
    dfr_trk_req_open = 1'b0;
    dfr_trk_req_split = 1'b0;
    dfr_trk_end = '0;
    dfr_trk_null_valid = 1'b0;
  endtask

  task automatic step();
    @(posedge clk);
    #0.5;
    idle_inputs();
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) step();
  endtask

  function automatic int new_tag(input int h);
    int t;
    do t = $urandom_range(0, 1023); while (m_tag_used[h][t]);
    m_tag_used[h][t] = 1'b1;
    return t;
  endfunction

  // allocate on several hosts in one cycle, returns the indices
  task automatic alloc_hosts(input bit [NumHosts-1:0] hosts, input int byte_count,
                             output int idx[NumHosts]);
    for (int h = 0; h < NumHosts; h++) begin
      idx[h] = -1;
      if (hosts[h]) begin
        trk_alloc_t a;
        int i;
        if (trk_ing_free_count[h] == 0) fail("alloc with no free entry");
        i = int'(trk_ing_alloc_idx[h]);
        if (m_ca_owed[h][i])
          fail($sformatf("host %0d entry %0d handed out before the port took its abort", h, i));
        if (m_state[h][i] != M_FREE)
          fail($sformatf("host %0d entry %0d handed out while live", h, i));
        a = '0;
        a.orig_tag = TagW'(new_tag(h));
        a.requester_id = 16'($urandom);
        a.tc = 3'($urandom_range(0, 7));
        a.attr_ido = 1'($urandom);
        a.attr_ro = 1'($urandom);
        a.attr_ns = 1'($urandom);
        a.lower_addr = 7'($urandom);
        a.byte_count = ByteCountW'(byte_count);
        a.with_data = 1'b1;
        ing_trk_alloc_valid[h] = 1'b1;
        ing_trk_alloc[h] = a;
        m_state[h][i] = M_QUEUED;
        m_tag[h][i] = int'(a.orig_tag);
        m_rid[h][i] = int'(a.requester_id);
        m_tc[h][i] = int'(a.tc);
        m_attr[h][i] = {a.attr_ido, a.attr_ro, a.attr_ns};
        m_la[h][i] = int'(a.lower_addr);
        m_addr[h][i] = int'(a.lower_addr);
        m_bc[h][i] = byte_count;
        m_resv_hdr[h][i] = 1;
        m_resv_slots[h][i] = 0;
        m_alloc_cycle[h][i] = cycle;
        m_ca_count[h][i] = 0;
        m_had_cpl[h][i] = 0;
        m_stall[h][i] = 0;
        m_blocked[h][i] = 0;
        m_busy[h][i] = 0;
        m_decided[h][i] = -1;
        m_ahead[h][i] = 0;
        m_ca_bc[h][i] = -1;
        m_timeout[h][i] = int'(cfg_timeout[h]);
        m_test[h][i] = cfg_test_time;
        m_race[h][i] = 1'b0;
        reserved_hdr[h] += 1;
        idx[h] = i;
      end
    end
    step();
  endtask

  task automatic alloc_one(input int h, input int byte_count, output int i);
    int idx[NumHosts];
    alloc_hosts(NumHosts'(1 << h), byte_count, idx);
    i = idx[h];
  endtask

  task automatic grant(input int h, input int i, input int resv_hdr, input int resv_slots);
    if (m_state[h][i] != M_QUEUED) fail("test grants an entry that is not queued");
    if (trk_arb_expired[h][i])
      fail($sformatf(
           "grant of an expired entry, host %0d entry %0d allocated in cycle %0d, timeout decided in cycle %0d",
           h,
           i,
           m_alloc_cycle[h][i],
           m_decided[h][i]
           ));
    arb_trk_grant_valid = 1'b1;
    arb_trk_grant_host = HostW'(h);
    arb_trk_grant_idx = TrkIdxW'(i);
    arb_trk_grant_hdr = RingHdrW'(resv_hdr);
    arb_trk_grant_slots = (RingSlotW + 1)'(resv_slots);
    m_state[h][i] = M_SENT;
    m_resv_hdr[h][i] = 1 + resv_hdr;
    m_resv_slots[h][i] = resv_slots;
    reserved_hdr[h] += resv_hdr;
    reserved_slots[h] += resv_slots;
    step();
  endtask

  task automatic discard(input int h, input int i);
    if (m_state[h][i] != M_EXPIRED) fail("test discards an entry that is not expired");
    if (!trk_arb_expired[h][i]) fail($sformatf("expired bit missing for host %0d entry %0d", h, i));
    arb_trk_discard_valid = 1'b1;
    arb_trk_discard_host = HostW'(h);
    arb_trk_discard_idx = TrkIdxW'(i);
    m_state[h][i] = M_FREE;
    m_tag_used[h][m_tag[h][i]] = 1'b0;
    step();
  endtask

  function automatic void free_entry(input int h, input int i);
    m_state[h][i] = M_FREE;
    m_tag_used[h][m_tag[h][i]] = 1'b0;
  endfunction

  // the earliest timeout in cycles after the allocation, from the specification; the timeout is
  // decided in the Visit cycles after it
  function automatic longint timeout_base(input int timeout, input bit test);
    if (!test) return longint'(timeout) * Period;
    return longint'((timeout + TestUnitsPerPass - 1) / TestUnitsPerPass + 1) * Visit;
  endfunction

  // the abort must leave the tracker by this many cycles after the allocation
  function automatic longint abort_deadline(input int timeout, input bit test);
    return timeout_base(timeout, test) + Period - PortWindow - PathAllowance;
  endfunction

  // a timeout of the entry may be decided in this cycle or the next
  function automatic bit may_decide(input int h, input int i, input int timeout, input longint t);
    longint first;
    first = m_alloc_cycle[h][i] + timeout_base(timeout, m_test[h][i]) + 1;
    return (t + 1 >= first) && (t <= first + Visit - 1);
  endfunction

  // the open completion of a host ends good: its share goes, a last one ends its request
  function automatic void end_model(input int h);
    int i;
    if (o_idx[h] < 0) return;
    i = o_idx[h];
    exp_unres_hdr[h] += o_hdr[h];
    exp_unres_slots[h] += o_slots[h];
    m_resv_hdr[h][i] -= o_hdr[h];
    m_resv_slots[h][i] -= o_slots[h];
    if (m_state[h][i] == M_CLOSING || m_state[h][i] == M_ENDING) begin
      m_state[h][i] = M_ENDED;
      m_bc[h][i] = 0;
    end
    o_idx[h] = -1;
  endfunction

  // a nullify marker for the open completion of a host
  function automatic void null_model(input int h);
    int i;
    if (o_idx[h] < 0) return;
    i = o_idx[h];
    case (m_state[h][i])
      M_SENT: begin
        m_null[h][i]  = 1'b1;
        m_ca_bc[h][i] = m_bc[h][i] + o_bytes[h];
      end
      M_CLOSING: m_null[h][i] = 1'b1;
      M_ENDING:  free_entry(h, i);
      default:   ;
    endcase
    o_idx[h] = -1;
  endfunction

  task automatic end_cpl(input int h);
    end_model(h);
    dfr_trk_end[h] = 1'b1;
    step();
  endtask

  task automatic null_cpl(input int h);
    null_model(h);
    dfr_trk_null_valid = 1'b1;
    dfr_trk_null_host  = HostW'(h);
    step();
  endtask

  // model of one completion lookup; an open one has data after its first beat, and a split one
  // is sent in several segments
  task automatic lookup(input int h, input tlp_hdr_t hdr, input bit race, input bit open = 1'b0,
                        input bit split = 1'b0, input bit with_end = 1'b0);
    rsp_exp_t e;
    tlp_dw0_t dw0;
    tlp_cpl_dw1_t dw1;
    tlp_cpl_dw2_t dw2;
    int tag;
    int i;
    bit in_range;
    bit has_data;
    int len;
    int room;
    int own;
    bit last;
    dw0 = hdr[31:0];
    dw1 = hdr[63:32];
    dw2 = hdr[95:64];
    tag = {dw0.tag9, dw0.tag8, dw2.tag};
    in_range = (tag >= TagBase) && (tag < TagBase + TrkEntries);
    i = in_range ? tag - TagBase : 0;
    // the model cannot order a lookup against a timeout decided in this or the next cycle, so a
    // lookup that is not a race probe waits until the decision is known or cannot fall there
    if (!race && in_range && m_state[h][i] == M_SENT) begin
      while (m_decided[h][i] < 0 && (may_decide(h, i, m_timeout[h][i], cycle) ||
                                     may_decide(h, i, int'(cfg_timeout[h]), cycle))) step();
    end
    has_data = dw0.fmt[1];
    len = (dw0.length == 0) ? 1024 : int'(dw0.length);
    room = has_data ? len * 4 - int'(dw2.lower_addr[1:0]) : 0;
    own = has_data ? (len + 3) / 4 : 0;
    e.due = cycle + 2;
    e.race = race;
    e.match = 1'b0;
    e.live = 1'b0;
    e.hdr = hdr;
    e.req = hdr;
    e.host = h;
    e.idx = in_range ? i : -1;
    // the end of the open completion in the same beat goes first
    if (with_end) end_model(h);
    last = (dw1.status != CplStatusSc) || !has_data || (room >= m_bc[h][i]);
    // a race probe judges its live bit by the match the tracker gives
    if (race) e.live = open || !last;
    if (!race) begin
      if (in_range && (int'(dw2.requester_id) == m_rid[h][i]) && (m_state[h][i] == M_SENT)
          && (m_decided[h][i] >= 0)) begin
        // timed out before its abort left: late, and the reservation goes at once
        exp_late[h]++;
        if (m_ca_bc[h][i] < 0) m_ca_bc[h][i] = m_bc[h][i];
        exp_unres_hdr[h] += m_resv_hdr[h][i];
        exp_unres_slots[h] += m_resv_slots[h][i];
        m_resv_hdr[h][i] = 0;
        m_resv_slots[h][i] = 0;
        m_bc[h][i] = last ? 0 : m_bc[h][i] - room;
      end else if (in_range && (int'(dw2.requester_id) == m_rid[h][i])
                   && (m_state[h][i] == M_SENT)) begin
        e.match = 1'b1;
        m_had_cpl[h][i] = 1;
        e.live  = open || !last;
        e.hdr   = with_tag(hdr, m_tag[h][i]);
        if (open) begin
          if (o_idx[h] >= 0) fail("test opens a second completion on one host");
          o_idx[h]   = i;
          o_bytes[h] = room;
          o_hdr[h]   = (m_resv_hdr[h][i] > 0) ? 1 : 0;
          o_slots[h] = (own < m_resv_slots[h][i]) ? own : m_resv_slots[h][i];
          o_last[h]  = last;
          o_split[h] = split;
          o_cut[h]   = 1'b0;
          if (last) begin
            // the rest of the reservation goes at once, the completion's own share at its end
            exp_unres_hdr[h] += m_resv_hdr[h][i] - o_hdr[h];
            exp_unres_slots[h] += m_resv_slots[h][i] - o_slots[h];
            m_resv_hdr[h][i] = o_hdr[h];
            m_resv_slots[h][i] = o_slots[h];
            m_ca_bc[h][i] = m_bc[h][i];
            m_state[h][i] = M_CLOSING;
          end else begin
            m_bc[h][i] -= room;
          end
        end else if (last) begin
          exp_unres_hdr[h] += m_resv_hdr[h][i];
          exp_unres_slots[h] += m_resv_slots[h][i];
          free_entry(h, i);
        end else begin
          int uh;
          int us;
          uh = (m_resv_hdr[h][i] > 0) ? 1 : 0;
          us = (own < m_resv_slots[h][i]) ? own : m_resv_slots[h][i];
          exp_unres_hdr[h] += uh;
          exp_unres_slots[h] += us;
          m_resv_hdr[h][i] -= uh;
          m_resv_slots[h][i] -= us;
          m_bc[h][i] -= room;
        end
      end else if (in_range && (int'(dw2.requester_id) == m_rid[h][i])
                   && (m_state[h][i] == M_QUARANTINE)) begin
        exp_late[h]++;
        if (last) free_entry(h, i);
        else m_bc[h][i] -= room;
      end else begin
        exp_stray[h]++;
      end
    end
    rsp_queue.push_back(e);
    dfr_trk_req_valid = 1'b1;
    dfr_trk_req_host  = HostW'(h);
    dfr_trk_req_hdr   = hdr;
    dfr_trk_req_open  = open;
    dfr_trk_req_split = split;
    if (with_end) dfr_trk_end[h] = 1'b1;
    step();
  endtask

  // next completion for an entry, split at 64-byte boundaries now and then
  task automatic complete_part(input int h, input int i, input bit allow_split,
                               output bit was_last);
    int r;
    int a;
    int bytes;
    int len;
    r = m_bc[h][i];
    a = m_addr[h][i];
    bytes = r;
    if ((allow_split && ($urandom_range(
            0, 2
        ) != 0) && (r + (a % 64) > 64)) || (r + (a % 4) > MaxPayloadBytes)) begin
      bytes = 64 - (a % 64);
      while ((bytes + 64 < r) && (bytes + 64 + (a % 4) <= MaxPayloadBytes) && ($urandom_range(
          0, 1
      ) != 0))
      bytes += 64;
    end
    len = (bytes + (a % 4) + 3) / 4;
    was_last = (bytes == r);
    lookup(h, make_cpl(m_rid[h][i], TagBase + i, CplStatusSc, r, a, len, 1'b1), 1'b0);
    m_addr[h][i] = (a + bytes) % 128;
  endtask

  task automatic complete_all(input int h, input int i);
    bit last;
    do complete_part(h, i, 1'b1, last); while (!last);
  endtask

  task automatic late_drain(input int h, input int i);
    bit last;
    int n = 0;
    do begin
      complete_part(h, i, 1'b1, last);
      n++;
    end while (!last);
  endtask

  // monitors
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) fail("watchdog");
    if (rst_n) begin
      if (rsp_queue.size() != 0 && rsp_queue[0].due == cycle) begin
        rsp_exp_t e;
        e = rsp_queue.pop_front();
        if (!trk_dfr_rsp_valid) fail("no lookup response two cycles after the request");
        if (e.race) begin
          last_race_match = trk_dfr_rsp_match;
          if (trk_dfr_rsp_match && e.idx >= 0) m_had_cpl[e.host][e.idx] = 1;
          race_responses++;
          if (trk_dfr_rsp_live !== (trk_dfr_rsp_match && e.live))
            fail($sformatf("race probe live %0d with match %0d", trk_dfr_rsp_live, trk_dfr_rsp_match
                 ));
        end else begin
          if (trk_dfr_rsp_match !== e.match)
            fail($sformatf(
                 "match %0d expected %0d for host %0d entry %0d, decided in cycle %0d",
                 trk_dfr_rsp_match,
                 e.match,
                 e.host,
                 e.idx,
                 (e.idx >= 0) ? m_decided[e.host][e.idx] : -1
                 ));
          if (trk_dfr_rsp_hdr !== e.hdr) fail("response header differs");
          if (trk_dfr_rsp_live !== e.live)
            fail($sformatf(
                 "live %0d expected %0d for host %0d entry %0d",
                 trk_dfr_rsp_live,
                 e.live,
                 e.host,
                 e.idx
                 ));
          if (e.live) live_checks++;
          else if (e.match) freed_checks++;
        end
        // the register file takes the header in the cycle of the event
        if (trk_rg_event[e.host].late_cpl || trk_rg_event[e.host].stray_cpl) begin
          if (trk_rg_log_hdr !== e.req)
            fail($sformatf(
                 "logged header %h, the late or stray completion was %h", trk_rg_log_hdr, e.req));
          log_checks++;
        end
        checks++;
      end else if (trk_dfr_rsp_valid) begin
        fail("unexpected lookup response");
      end

      if (trk_cm_unreserve_valid) begin
        release_t r;
        got_unres_hdr[trk_cm_unreserve_host] += trk_cm_unreserve_hdr;
        got_unres_slots[trk_cm_unreserve_host] += trk_cm_unreserve_slots;
        r.cycle = cycle;
        r.hdr   = int'(trk_cm_unreserve_hdr);
        r.slots = int'(trk_cm_unreserve_slots);
        releases[trk_cm_unreserve_host].push_back(r);
      end

      // only a completion open in several segments is cut, and only after its timeout
      for (int h = 0; h < NumHosts; h++) begin
        if (trk_dfr_cut[h]) begin
          cuts[h]++;
          if (o_idx[h] < 0 || !o_split[h] || m_decided[h][o_idx[h]] < 0)
            fail($sformatf("host %0d cut with no timed out completion open in segments", h));
        end
      end

      // a sweep that still owes an abort keeps sent_empty low
      for (int h = 0; h < NumHosts; h++) begin
        if (lost_mode[h] && cycle >= lost_from && trk_hs_sent_empty[h]) begin
          for (int k = 0; k < TrkEntries; k++) begin
            if (m_doomed[h][k] && (m_state[h][k] == M_QUEUED || m_state[h][k] == M_SENT
                || m_state[h][k] == M_CLOSING))
              fail($sformatf("host %0d sent_empty while entry %0d awaits its abort", h, k));
          end
        end
      end

      // cycles the port held back an abort delay every abort still owed on that host
      for (int h = 0; h < NumHosts; h++) begin
        for (int l = 0; l < Lanes; l++) begin
          if (scan_decide[h][l]) begin
            int k;
            longint age;
            k   = int'(scan_idx[h][l]);
            age = cycle - m_alloc_cycle[h][k];
            if (m_decided[h][k] >= 0) fail("second timeout decision for one entry");
            m_decided[h][k] = cycle;
            // the timeout may be reprogrammed while entries are live, those are not judged
            if (m_timeout[h][k] == int'(cfg_timeout[h]) && m_test[h][k] == cfg_test_time
                && (age <= timeout_base(
                    m_timeout[h][k], m_test[h][k]
                ) || age > timeout_base(
                    m_timeout[h][k], m_test[h][k]
                ) + Visit))
              fail($sformatf(
                   "host %0d entry %0d timed out after %0d cycles, outside %0d to %0d",
                   h,
                   k,
                   age,
                   timeout_base(
                       m_timeout[h][k], m_test[h][k]
                   ) + 1,
                   timeout_base(
                       m_timeout[h][k], m_test[h][k]
                   ) + Visit
                   ));
            decisions++;
          end
        end
        if (trk_eg_ca_valid[h] && !eg_trk_ca_ready[h]) begin
          for (int k = 0; k < TrkEntries; k++)
          if (m_state[h][k] == M_QUEUED || m_state[h][k] == M_SENT) m_stall[h][k]++;
        end
        // an abort owed waits for a free pipeline cycle and, if the queue was full, a later visit
        for (int l = 0; l < Lanes; l++)
        if (scan_full[h] && m_decided[h][scan_idx[h][l]] >= 0 && m_ca_count[h][scan_idx[h][l]] == 0)
          m_blocked[h][scan_idx[h][l]]++;
        if ((dfr_trk_req_valid && dfr_trk_req_host == HostW'(h))
            || (arb_trk_discard_valid && arb_trk_discard_host == HostW'(h))) begin
          for (int k = 0; k < TrkEntries; k++)
          if (m_decided[h][k] >= 0 && m_ca_count[h][k] == 0) m_busy[h][k]++;
        end
      end

      for (int h = 0; h < NumHosts; h++) begin
        if (trk_rg_event[h].late_cpl) got_late[h]++;
        if (trk_rg_event[h].stray_cpl) got_stray[h]++;
        if (trk_rg_event[h].timeout) got_timeout[h]++;
        if (trk_eg_ca_valid[h] && eg_trk_ca_ready[h]) begin
          check_ca(h, trk_eg_ca_hdr[h], int'(trk_eg_ca_idx[h]), trk_eg_ca_follows[h]);
          m_ca_owed[h][int'(trk_eg_ca_idx[h])] = 1'b0;
        end
      end
    end
  end

  // a completer abort must belong to exactly one entry that is due for it
  function automatic void check_ca(input int h, input tlp_hdr_t hdr, input int ca_idx,
                                   input bit follows);
    tlp_dw0_t dw0;
    tlp_cpl_dw1_t dw1;
    tlp_cpl_dw2_t dw2;
    int tag;
    int i;
    longint age;
    dw0 = hdr[31:0];
    dw1 = hdr[63:32];
    dw2 = hdr[95:64];
    tag = {dw0.tag9, dw0.tag8, dw2.tag};
    i   = -1;
    for (int k = 0; k < TrkEntries; k++) begin
      if (m_tag[h][k] == tag && (m_state[h][k] == M_QUEUED || m_state[h][k] == M_SENT
          || m_state[h][k] == M_CLOSING))
        i = k;
    end
    if (i < 0) begin
      for (int k = 0; k < TrkEntries; k++)
      if (m_tag[h][k] == tag)
        $display(
            "host %0d entry %0d tag %0d: state %0d, allocated in cycle %0d, decided in %0d",
            h,
            k,
            tag,
            m_state[h][k],
            m_alloc_cycle[h][k],
            m_decided[h][k]
        );
      fail($sformatf("completer abort on host %0d for tag %0d with no live entry", h, tag));
    end
    if (m_ca_count[h][i] != 0) fail("second completer abort for one entry");
    // an abort follows a far completion exactly when one of its request was matched
    if (follows != m_had_cpl[h][i])
      fail($sformatf(
           "completer abort for host %0d entry %0d follows %0d, matched completion %0d",
           h,
           i,
           follows,
           m_had_cpl[h][i]
           ));
    if (m_had_cpl[h][i]) follow_checks++;
    else alone_checks++;
    if (ca_idx != i)
      fail($sformatf("completer abort for host %0d entry %0d names entry %0d", h, i, ca_idx));
    if (dw0.fmt != FmtNoData3Dw || dw0.tlp_type != TypeCpl || dw0.length != 0)
      fail("completer abort is not a Cpl without data");
    if (dw1.status != CplStatusCa || dw1.completer_id != 0 || dw1.bcm != 0)
      fail("completer abort status or completer ID");
    // a timeout cuts a completion open in segments, whose bytes then never arrive
    if (!lost_mode[h] && !m_null[h][i] && o_idx[h] == i && o_split[h] && !o_cut[h]
        && m_state[h][i] == M_SENT)
      m_ca_bc[h][i] = m_bc[h][i] + o_bytes[h];
    if (int'(dw1.byte_count) != (((m_ca_bc[h][i] >= 0) ? m_ca_bc[h][i] : m_bc[h][i]) % 4096))
      fail($sformatf(
           "completer abort byte count %0d, expected %0d",
           dw1.byte_count,
           ((m_ca_bc[h][i] >= 0) ? m_ca_bc[h][i] : m_bc[h][i]) % 4096
           ));
    if (int'(dw2.requester_id) != m_rid[h][i] || int'(dw2.lower_addr) != m_la[h][i])
      fail("completer abort requester ID or lower address");
    if (int'(dw0.tc) != m_tc[h][i] || {dw0.attr_ido, dw0.attr_ro, dw0.attr_ns} != 3'(m_attr[h][i]))
      fail("completer abort TC or attributes");
    if (hdr[127:96] != 0) fail("completer abort DW3 not zero");
    age = cycle - m_alloc_cycle[h][i];
    // aborts leave one at a time, so every other one that left meanwhile delays the rest
    for (int k = 0; k < TrkEntries; k++)
    if (k != i && m_decided[h][k] >= 0 && m_ca_count[h][k] == 0) m_ahead[h][k]++;
    m_ca_count[h][i]++;
    ca_seen[h]++;
    if (!lost_mode[h] && !m_null[h][i] && o_idx[h] == i && !o_split[h]) begin
      // a completion open in one segment keeps its share until its last beat
      exp_unres_hdr[h] += m_resv_hdr[h][i] - o_hdr[h];
      exp_unres_slots[h] += m_resv_slots[h][i] - o_slots[h];
      m_resv_hdr[h][i]   = o_hdr[h];
      m_resv_slots[h][i] = o_slots[h];
    end else begin
      exp_unres_hdr[h] += m_resv_hdr[h][i];
      exp_unres_slots[h] += m_resv_slots[h][i];
      m_resv_hdr[h][i]   = 0;
      m_resv_slots[h][i] = 0;
    end
    if (m_null[h][i]) begin
      // a nullified completion ends its request at once, later ones are late
      m_null[h][i]  = 1'b0;
      m_ca_bc[h][i] = -1;
      if (m_state[h][i] == M_CLOSING || m_bc[h][i] == 0) free_entry(h, i);
      else m_state[h][i] = M_QUARANTINE;
      return;
    end
    if (lost_mode[h]) begin
      if (!m_doomed[h][i]) fail("completer abort for an entry allocated after far_lost");
      free_entry(h, i);
    end else begin
      // a timeout raised after the decision leaves the abort due by the entry's own value
      if (age <= timeout_base(
              (m_timeout[h][i] < int'(cfg_timeout[h])) ? m_timeout[h][i] : int'(cfg_timeout[h]),
              cfg_test_time
          ))
        fail($sformatf(
             "timeout after %0d cycles, not later than %0d",
             age,
             timeout_base(
                 (m_timeout[h][i] < int'(cfg_timeout[h])) ? m_timeout[h][i] : int'(cfg_timeout[h]),
                 cfg_test_time
             )
             ));
      if (deadline_mode) begin
        longint spare;
        spare = abort_deadline(m_timeout[h][i], m_test[h][i]) - age;
        if (deadline_checked == 0 || spare < deadline_spare_min) deadline_spare_min = spare;
        deadline_checked++;
        if (spare < 0) begin
          deadline_late++;
          $display("late abort: host %0d entry %0d %0d cycles after its allocation, %0d late", h,
                   i, age, -spare);
        end
      end
      if (m_decided[h][i] < 0) fail("completer abort without a timeout decision");
      // an abort waits for the port, for lookups and discards, and for the aborts that left
      // before it
      if (age > m_decided[h][i] - m_alloc_cycle[h][i] + 12 + m_busy[h][i] + m_stall[h][i]
          + m_ahead[h][i] + longint'(m_blocked[h][i]) * Visit)
        fail($sformatf(
             "host %0d entry %0d abort %0d cycles after its timeout, stalled %0d, busy %0d, ahead %0d, blocked %0d",
             h,
             i,
             cycle - m_decided[h][i],
             m_stall[h][i],
             m_busy[h][i],
             m_ahead[h][i],
             m_blocked[h][i]
             ));
      if (m_stall[h][i] == 0 && m_busy[h][i] == 0 && m_blocked[h][i] == 0 && m_ahead[h][i] == 0
          && int'(cycle - m_decided[h][i]) > ca_delay_max)
        ca_delay_max = int'(cycle - m_decided[h][i]);
      exp_timeout[h]++;
      if (m_race[h][i]) race_ca[h]++;
      if (o_idx[h] == i && o_split[h] && !o_cut[h]) begin
        // the cut completion stays open on the link until its end or nullify segment
        o_cut[h] = 1'b1;
        o_hdr[h] = 0;
        o_slots[h] = 0;
        m_ca_bc[h][i] = -1;
        if (m_state[h][i] == M_CLOSING) m_state[h][i] = M_ENDING;
        else m_state[h][i] = M_QUARANTINE;
      end else if (m_state[h][i] == M_QUEUED) m_state[h][i] = M_EXPIRED;
      else if (m_ca_bc[h][i] >= 0 && m_bc[h][i] == 0) free_entry(h, i);
      else m_state[h][i] = M_QUARANTINE;
    end
  endfunction

  // quiet-point comparison of everything the model predicts
  task automatic checkpoint(input string where);
    if ($test$plusargs("trace")) $display("checkpoint %s in cycle %0d", where, cycle);
    wait_cycles(24);
    // ended entries go back to the free list at their next scan visit
    for (int h = 0; h < NumHosts; h++) begin
      if (count_state(h, M_ENDED) != 0) begin
        wait_cycles(Visit + 8);
        for (int k = 0; k < TrkEntries; k++) if (m_state[h][k] == M_ENDED) free_entry(h, k);
      end
    end
    for (int h = 0; h < NumHosts; h++) begin
      if (int'(trk_ing_free_count[h]) != free_entries(h))
        fail($sformatf(
             "%s: host %0d free count %0d expected %0d",
             where,
             h,
             trk_ing_free_count[h],
             free_entries(
                 h
             )
             ));
      if (trk_hs_sent_empty[h] != (count_state(h, M_SENT) + count_state(h, M_CLOSING) == 0))
        fail($sformatf("%s: host %0d sent_empty wrong", where, h));
      if (got_unres_hdr[h] != exp_unres_hdr[h] || got_unres_slots[h] != exp_unres_slots[h])
        fail($sformatf(
             "%s: host %0d unreserved %0d/%0d expected %0d/%0d",
             where,
             h,
             got_unres_hdr[h],
             got_unres_slots[h],
             exp_unres_hdr[h],
             exp_unres_slots[h]
             ));
      if (got_late[h] != exp_late[h] || got_stray[h] != exp_stray[h]
          || got_timeout[h] < exp_timeout[h] || got_timeout[h] > exp_timeout[h] + timeout_slack[h])
        fail($sformatf(
             "%s: host %0d events late %0d/%0d stray %0d/%0d timeout %0d/%0d",
             where,
             h,
             got_late[h],
             exp_late[h],
             got_stray[h],
             exp_stray[h],
             got_timeout[h],
             exp_timeout[h]
             ));
      // a timeout inside the slack counted before the clear dropped its abort
      if (timeout_slack[h] != 0) begin
        exp_timeout[h]   = got_timeout[h];
        timeout_slack[h] = 0;
      end
      for (int i = 0; i < TrkEntries; i++) begin
        if (trk_arb_expired[h][i] != (m_state[h][i] == M_EXPIRED))
          fail($sformatf("%s: host %0d entry %0d expired bit wrong", where, h, i));
      end
      if (count_state(h, M_FREE) == TrkEntries) begin
        if (exp_unres_hdr[h] != reserved_hdr[h] || exp_unres_slots[h] != reserved_slots[h])
          fail($sformatf("%s: host %0d reservations not back to zero", where, h));
      end
      checks++;
    end
  endtask

  task automatic reset_model();
    for (int h = 0; h < NumHosts; h++) begin
      for (int i = 0; i < TrkEntries; i++) m_state[h][i] = M_FREE;
      for (int t = 0; t < 1024; t++) m_tag_used[h][t] = 1'b0;
      reserved_hdr[h] = 0;
      reserved_slots[h] = 0;
      exp_unres_hdr[h] = 0;
      exp_unres_slots[h] = 0;
      got_unres_hdr[h] = 0;
      got_unres_slots[h] = 0;
      exp_late[h] = 0;
      exp_stray[h] = 0;
      exp_timeout[h] = 0;
      got_late[h] = 0;
      got_stray[h] = 0;
      got_timeout[h] = 0;
      lost_mode[h] = 1'b0;
    end
  endtask

  function automatic int pick_state(input int h, input m_state_e s);
    int list[$];
    for (int i = 0; i < TrkEntries; i++) if (m_state[h][i] == s && !m_race[h][i]) list.push_back(i);
    if (list.size() == 0) return -1;
    return list[$urandom_range(0, list.size()-1)];
  endfunction

  // random traffic with split, errored, stray and header-only completions
  task automatic random_traffic(input int ops);
    for (int n = 0; n < ops; n++) begin
      int h;
      int i;
      int kind;
      bit last;
      h = $urandom_range(0, NumHosts - 1);
      kind = $urandom_range(0, 9);
      if (kind <= 2 && trk_ing_free_count[h] != 0) begin
        alloc_one(h, $urandom_range(1, 4) * (($urandom_range(0, 1) != 0) ? 1 : $urandom_range(
                  1, 1024)), i);
      end else if (kind <= 4) begin
        // the arbiter sends no request whose timeout shows
        i = pick_state(h, M_QUEUED);
        if (i >= 0 && !trk_arb_expired[h][i])
          grant(h, i, $urandom_range(0, 8), $urandom_range(0, 40));
      end else if (kind <= 7) begin
        i = pick_state(h, M_SENT);
        if (i >= 0 && (cycle - m_alloc_cycle[h][i]) > 4) complete_part(h, i, 1'b1, last);
      end else if (kind == 8) begin
        i = pick_state(h, M_SENT);
        if (i >= 0 && (cycle - m_alloc_cycle[h][i]) > 4) begin
          case ($urandom_range(
              0, 2
          ))
            0:
            lookup(h, make_cpl(
                   m_rid[h][i], TagBase + i, CplStatusUr, m_bc[h][i], m_addr[h][i], 0, 1'b0), 1'b0);
            1: lookup(h, make_cpl(m_rid[h][i], TagBase + i, CplStatusSc, 4, 0, 0, 1'b0), 1'b0);
            default:
            lookup(h, make_cpl(m_rid[h][i] ^ 1, TagBase + i, CplStatusSc, m_bc[h][i], 0, 1, 1'b1),
                   1'b0);
          endcase
        end
      end else begin
        // out of range, free or unsent entries
        case ($urandom_range(
            0, 2
        ))
          0:
          lookup(h, make_cpl($urandom, $urandom_range(0, 255), CplStatusSc, 4, 0, 1, 1'b1), 1'b0);
          1:
          lookup(h, make_cpl($urandom, $urandom_range(768, 1023), CplStatusSc, 4, 0, 1, 1'b1),
                 1'b0);
          default: begin
            i = $urandom_range(0, TrkEntries - 1);
            if (m_state[h][i] != M_SENT && m_state[h][i] != M_QUARANTINE)
              lookup(h, make_cpl(m_rid[h][i], TagBase + i, CplStatusSc, 4, 0, 1, 1'b1), 1'b0);
          end
        endcase
      end
      if ($urandom_range(0, 3) == 0) step();
    end
  endtask

  task automatic drain_all();
    for (int h = 0; h < NumHosts; h++) begin
      for (int i = 0; i < TrkEntries; i++) begin
        // a request whose timeout shows is discarded once its abort has left
        if (m_state[h][i] == M_QUEUED && trk_arb_expired[h][i]) begin
          while (m_state[h][i] == M_QUEUED) step();
        end
        if (m_state[h][i] == M_QUEUED) grant(h, i, 1, 4);
        if (m_state[h][i] == M_SENT) complete_all(h, i);
        if (m_state[h][i] == M_QUARANTINE) late_drain(h, i);
        if (m_state[h][i] == M_EXPIRED) discard(h, i);
      end
    end
  endtask

  // ca ready toggles at random
  always @(negedge clk) begin
    if (ca_hold) eg_trk_ca_ready <= '0;
    else if (ca_open) begin
      eg_trk_ca_ready <= ~ca_hold_hosts;
      if (hold_start >= 0 && cycle >= hold_start && cycle < hold_start + HoldCycles)
        eg_trk_ca_ready[hold_host] <= 1'b0;
    end else eg_trk_ca_ready <= NumHosts'($urandom) | NumHosts'($urandom);
  end

  // every entry of every host times out within one scan period; the port holds every abort
  // back, or takes each at once, and host 0 gets a completion for each sent entry just after
  // its timeout bound, which must be late
  task automatic all_expire(input bit hold_port, input bit probe);
    int idx[NumHosts];
    int order[NumHosts][$];
    int late_before;
    longint last_alloc;
    bit last;
    ca_delay_max = 0;
    for (int h = 0; h < NumHosts; h++) cfg_timeout[h] = TsW'(WorstTimeout);
    for (int n = 0; n < TrkEntries; n++) begin
      alloc_hosts('1, 256, idx);
      for (int h = 0; h < NumHosts; h++) order[h].push_back(idx[h]);
    end
    last_alloc = cycle - 1;
    ca_hold = hold_port;
    ca_open = !hold_port;
    for (int h = 0; h < NumHosts; h++)
      foreach (order[h][k]) if (k % 4 != 3) grant(h, order[h][k], 3, 8);
    for (int k = 0; k < TrkEntries; k += 4) complete_part(1, order[1][k], 1'b1, last);
    if (cycle > last_alloc - TrkEntries + WorstTimeout * Period)
      fail("worst case set up too slowly");
    // completions that ended a request leave it out
    for (int h = 0; h < NumHosts; h++)
      for (int k = order[h].size() - 1; k >= 0; k--)
        if (m_state[h][order[h][k]] == M_FREE) order[h].delete(k);
    late_before = exp_late[0];
    if (probe) begin
      foreach (order[0][k]) begin
        int i = order[0][k];
        if (m_state[0][i] != M_SENT) continue;
        while (cycle <= m_alloc_cycle[0][i] + longint'(WorstTimeout) * Period + Visit) step();
        if (m_decided[0][i] < 0) fail("probe reached an entry with no timeout decided");
        lookup(0, make_cpl(
               m_rid[0][i],
               TagBase + i,
               CplStatusSc,
               m_bc[0][i],
               m_addr[0][i],
               (m_bc[0][i] + 3) / 4,
               1'b1
               ), 1'b0);
      end
    end
    while (cycle <= last_alloc + longint'(WorstTimeout) * Period + Visit + 2) step();
    for (int h = 0; h < NumHosts; h++)
      foreach (order[h][k])
        if (m_decided[h][order[h][k]] < 0)
          fail($sformatf("host %0d entry %0d not timed out within the bound", h, order[h][k]));
    if (probe && exp_late[0] - late_before < TrkEntries / 2)
      fail("too few completions probed the timeout bound");
    // the port takes an abort in every cycle from now on
    ca_hold = 1'b0;
    ca_open = 1'b1;
    wait_cycles(Period + 40);
    ca_open = 1'b0;
    for (int h = 0; h < NumHosts; h++)
      foreach (order[h][k])
        if (m_ca_count[h][order[h][k]] != 1)
          fail($sformatf(
               "host %0d entry %0d has %0d completer aborts",
               h,
               order[h][k],
               m_ca_count[h][order[h][k]]
               ));
    $display("all expire, port %s: %0d timeouts, abort at most %0d cycles after its timeout",
             hold_port ? "held" : "open", NumHosts * TrkEntries, ca_delay_max);
    if (!hold_port && ca_delay_max > AbortDelayMax)
      fail($sformatf("abort %0d cycles after its timeout with the port open", ca_delay_max));
    for (int h = 0; h < NumHosts; h++) cfg_timeout[h] = TsW'(100000);
    checkpoint("all expired");
    for (int h = 0; h < NumHosts; h++) begin
      foreach (order[h][k]) begin
        int i = order[h][k];
        if (m_state[h][i] == M_EXPIRED) discard(h, i);
        else if (m_state[h][i] == M_QUARANTINE) late_drain(h, i);
      end
    end
    checkpoint("all expired drained");
  endtask

  function automatic int owed_aborts(input int h);
    int n = 0;
    for (int k = 0; k < TrkEntries; k++)
    if (m_state[h][k] != M_FREE && m_decided[h][k] >= 0 && m_ca_count[h][k] == 0) n++;
    return n;
  endfunction

  // Every entry of every host is allocated in lane order 0, 128, 256, 384, 1, 129, ... from the
  // first cycle of a pass, so the four lanes decide their timeouts in the same cycles and each
  // host's queue builds up. Host 0's port holds aborts for 64 cycles while its queue is long,
  // and every host gets a stray completion every 48 cycles. Every abort must leave the tracker
  // by the deadline that the specification's port bound leaves for it.
  task automatic deadline_burst();
    int idx[NumHosts];
    int order[NumHosts][$];
    longint last_alloc;
    longint next_stray;
    int strays = 0;
    int held = 0;
    int peak = 0;
    for (int h = 0; h < NumHosts; h++)
      if (free_entries(h) != TrkEntries) fail("deadline burst needs an empty tracker");
    // the free list hands entries out in the order they were freed
    for (int n = 0; n < TrkEntries; n++) alloc_hosts('1, 64, idx);
    for (int h = 0; h < NumHosts; h++) for (int k = 0; k < TrkEntries; k++) grant(h, k, 1, 4);
    for (int o = 0; o < LaneEntries; o++)
      for (int l = 0; l < Lanes; l++)
        for (int h = 0; h < NumHosts; h++) complete_all(h, l * LaneEntries + o);
    checkpoint("deadline burst set up");

    for (int h = 0; h < NumHosts; h++) cfg_timeout[h] = TsW'(WorstTimeout);
    ca_open = 1'b1;
    deadline_mode = 1'b1;
    deadline_checked = 0;
    deadline_late = 0;
    hold_host = 0;
    hold_start = -1;
    while (dut.scan_ptr_q != '0) step();
    for (int n = 0; n < TrkEntries; n++) begin
      alloc_hosts('1, 256, idx);
      for (int h = 0; h < NumHosts; h++) begin
        if (idx[h] != (n % Lanes) * LaneEntries + n / Lanes)
          fail($sformatf("deadline burst: host %0d got entry %0d at allocation %0d", h, idx[h], n));
        order[h].push_back(idx[h]);
      end
    end
    last_alloc = cycle - 1;
    for (int k = 0; k < TrkEntries; k += 4) for (int h = 0; h < NumHosts; h++) grant(h, k, 2, 6);

    next_stray = cycle;
    while (cycle <= last_alloc + timeout_base(
        WorstTimeout, 1'b0
    ) + Period) begin
      if (cycle >= next_stray) begin
        for (int h = 0; h < NumHosts; h++) begin
          lookup(h, make_cpl($urandom, $urandom_range(0, 255), CplStatusSc, 4, 0, 1, 1'b1), 1'b0);
          strays++;
        end
        next_stray += 48;
      end else begin
        step();
      end
      if (owed_aborts(0) > peak) peak = owed_aborts(0);
      if (hold_start < 0 && owed_aborts(0) >= 32) hold_start = cycle + 1;
      if (hold_start >= 0 && cycle > hold_start && cycle <= hold_start + HoldCycles
          && trk_eg_ca_valid[0])
        held++;
    end
    wait_cycles(16);
    deadline_mode = 1'b0;
    hold_start = -1;
    ca_open = 1'b0;
    for (int h = 0; h < NumHosts; h++)
      foreach (order[h][k])
        if (m_ca_count[h][order[h][k]] != 1)
          fail($sformatf(
               "deadline burst: host %0d entry %0d has %0d completer aborts",
               h,
               order[h][k],
               m_ca_count[h][order[h][k]]
               ));
    $display(
        "deadline burst: %0d aborts checked, %0d late, least spare %0d cycles, %0d owed at the peak on host 0, held %0d cycles with an abort waiting, %0d strays",
        deadline_checked, deadline_late, deadline_spare_min, peak, held, strays);
    if (deadline_checked != NumHosts * TrkEntries)
      fail("deadline burst: not every abort was checked against its deadline");
    if (peak < 100 || held < HoldCycles / 2 || strays == 0)
      fail("deadline burst: the queue, the hold or the strays did not happen");
    if (deadline_late != 0) fail($sformatf("deadline burst: %0d aborts late", deadline_late));
    for (int h = 0; h < NumHosts; h++) cfg_timeout[h] = TsW'(100000);
    checkpoint("deadline burst");
    for (int h = 0; h < NumHosts; h++) begin
      foreach (order[h][k]) begin
        int i = order[h][k];
        if (m_state[h][i] == M_EXPIRED) discard(h, i);
        else if (m_state[h][i] == M_QUARANTINE) late_drain(h, i);
      end
    end
    checkpoint("deadline burst drained");
  endtask

  // Host 0 allocates one request per cycle over two passes, in the first to the offset the
  // pointer has just passed and in the second to the offset the pointer is at. All 255 share one
  // timestamp and time out in one pass, and host 0's port holds aborts for 64 cycles from the
  // start of that pass. Every abort must leave by its deadline with no allowance for the hold.
  // cases whose aborts missed the deadline, reported once both have run
  string late_cases[$];

  task automatic shared_stamp_burst();
    int order[$];
    int i;
    longint last_alloc;
    int held = 0;
    int peak = 0;
    if (free_entries(0) != TrkEntries) fail("shared timestamp burst needs an empty host 0");
    // the free list hands entries out in the order they were freed
    for (int n = 0; n < TrkEntries; n++) alloc_one(0, 64, i);
    for (int k = 0; k < TrkEntries; k++) grant(0, k, 1, 4);
    for (int k = 0; k < LaneEntries - 1; k++) order.push_back(k);
    for (int k = 0; k < LaneEntries; k++) order.push_back(LaneEntries + k);
    foreach (order[k]) complete_all(0, order[k]);
    for (int k = 0; k < TrkEntries; k++) if (m_state[0][k] == M_SENT) complete_all(0, k);
    checkpoint("shared timestamp burst set up");

    cfg_timeout[0] = TsW'(WorstTimeout);
    ca_open = 1'b1;
    deadline_mode = 1'b1;
    deadline_checked = 0;
    deadline_late = 0;
    hold_host = 0;
    hold_start = -1;
    while (dut.scan_ptr_q != OffsetW'(1)) step();
    foreach (order[n]) begin
      if (n == LaneEntries - 1) hold_start = cycle + longint'(WorstTimeout) * Period;
      alloc_one(0, 256, i);
      if (i != order[n])
        fail($sformatf("shared timestamp burst: entry %0d at allocation %0d", i, n));
    end
    last_alloc = cycle - 1;

    while (cycle <= last_alloc + timeout_base(
        WorstTimeout, 1'b0
    ) + Period) begin
      step();
      if (owed_aborts(0) > peak) peak = owed_aborts(0);
      if (cycle >= hold_start && cycle < hold_start + HoldCycles && trk_eg_ca_valid[0]) held++;
    end
    wait_cycles(16);
    deadline_mode = 1'b0;
    hold_start = -1;
    ca_open = 1'b0;
    foreach (order[k])
      if (m_ca_count[0][order[k]] != 1)
        fail($sformatf(
             "shared timestamp burst: entry %0d has %0d completer aborts",
             order[k],
             m_ca_count[0][order[k]]
             ));
    $display(
        "shared timestamp burst: %0d aborts checked, %0d late, least spare %0d cycles, %0d owed at the peak, held %0d cycles with an abort waiting",
        deadline_checked, deadline_late, deadline_spare_min, peak, held);
    if (deadline_checked != order.size())
      fail("shared timestamp burst: not every abort was checked against its deadline");
    if (peak < 100 || held < HoldCycles / 2)
      fail("shared timestamp burst: the queue or the hold did not happen");
    if (deadline_late != 0) late_cases.push_back("shared timestamp burst");
    cfg_timeout[0] = TsW'(100000);
    checkpoint("shared timestamp burst");
    foreach (order[k]) if (m_state[0][order[k]] == M_EXPIRED) discard(0, order[k]);
    checkpoint("shared timestamp burst drained");
  endtask

  // Host 0 gets a stray completion in every beat, alternately with a tag below the tracker's
  // range and with the tag of a free entry, while 128 of its requests time out. Every abort must
  // leave by its deadline.
  task automatic stray_flood();
    int order[$];
    int free_tags[$];
    int i;
    int tag;
    int strays = 0;
    int stray_before;
    longint last_alloc;
    if (free_entries(0) != TrkEntries) fail("stray flood needs an empty host 0");
    cfg_timeout[0] = TsW'(WorstTimeout);
    ca_open = 1'b1;
    deadline_mode = 1'b1;
    deadline_checked = 0;
    deadline_late = 0;
    for (int n = 0; n < LaneEntries; n++) begin
      alloc_one(0, 256, i);
      order.push_back(i);
    end
    last_alloc = cycle - 1;
    for (int k = 0; k < TrkEntries; k++)
      if (m_state[0][k] == M_FREE) free_tags.push_back(TagBase + k);
    stray_before = exp_stray[0];

    while (cycle <= last_alloc + timeout_base(
        WorstTimeout, 1'b0
    ) + Period) begin
      if (strays % 2 == 0) tag = $urandom_range(0, TagBase - 1);
      else tag = free_tags[$urandom_range(0, free_tags.size()-1)];
      lookup(0, make_cpl($urandom, tag, CplStatusSc, 4, 0, 1, 1'b1), 1'b0);
      strays++;
    end
    // aborts held back by the flood still leave, late
    while (owed_aborts(
        0
    ) != 0 && cycle <= last_alloc + timeout_base(
        WorstTimeout, 1'b0
    ) + 2 * Period)
      step();
    wait_cycles(16);
    deadline_mode = 1'b0;
    ca_open = 1'b0;
    foreach (order[k])
      if (m_ca_count[0][order[k]] != 1)
        fail($sformatf(
             "stray flood: entry %0d has %0d completer aborts", order[k], m_ca_count[0][order[k]]));
    $display("stray flood: %0d strays, %0d aborts checked, %0d late, least spare %0d cycles",
             strays, deadline_checked, deadline_late, deadline_spare_min);
    if (exp_stray[0] - stray_before != strays) fail("stray flood: a lookup was not modelled stray");
    if (deadline_checked != order.size())
      fail("stray flood: not every abort was checked against its deadline");
    if (deadline_late != 0) late_cases.push_back("stray flood");
    cfg_timeout[0] = TsW'(100000);
    checkpoint("stray flood");
    foreach (order[k]) if (m_state[0][order[k]] == M_EXPIRED) discard(0, order[k]);
    checkpoint("stray flood drained");
  endtask

  // Test time base: a different timeout on every host, allocations at every scan position, each
  // timeout checked against its window and the shortest against its 480 ns (256 cycle) minimum.
  task automatic test_window();
    int idx[NumHosts];
    int tmo[NumHosts] = '{11, 16, 17, 40};
    int entries[NumHosts][$];
    longint age_min[NumHosts];
    longint age_max[NumHosts];
    int passed[NumHosts];
    int ahead[NumHosts];
    longint last_alloc;
    cfg_test_time = 1'b1;
    for (int h = 0; h < NumHosts; h++) begin
      cfg_timeout[h] = TsW'(tmo[h]);
      passed[h] = 0;
      ahead[h] = 0;
    end
    ca_open = 1'b1;
    deadline_mode = 1'b1;
    deadline_checked = 0;
    deadline_late = 0;
    for (int n = 0; n < 2 * Visit; n++) begin
      int ptr;
      ptr = int'(dut.scan_ptr_q);
      alloc_hosts('1, 32, idx);
      for (int h = 0; h < NumHosts; h++) begin
        entries[h].push_back(idx[h]);
        if (idx[h] % LaneEntries < ptr) passed[h]++;
        else ahead[h]++;
      end
      if (n % 2 == 0) grant(n / 2 % NumHosts, idx[n/2%NumHosts], 1, 2);
    end
    last_alloc = cycle - 1;
    wait_cycles(int'(timeout_base(40, 1'b1)) + Period);
    deadline_mode = 1'b0;
    ca_open = 1'b0;
    for (int h = 0; h < NumHosts; h++) begin
      age_min[h] = -1;
      age_max[h] = -1;
      foreach (entries[h][k]) begin
        int i = entries[h][k];
        longint age;
        if (m_decided[h][i] < 0 || m_ca_count[h][i] != 1)
          fail($sformatf("test time base: host %0d entry %0d without its timeout", h, i));
        age = m_decided[h][i] - m_alloc_cycle[h][i];
        if (age <= timeout_base(tmo[h], 1'b1) || age > timeout_base(tmo[h], 1'b1) + Visit)
          fail($sformatf(
               "test time base: host %0d timeout %0d decided after %0d cycles", h, tmo[h], age));
        if (tmo[h] == 11 && age <= 256)
          fail($sformatf("test time base: timeout 11 after %0d cycles, before 480 ns", age));
        if (age_min[h] < 0 || age < age_min[h]) age_min[h] = age;
        if (age > age_max[h]) age_max[h] = age;
      end
      $display(
          "test time base: timeout %0d, %0d timeouts after %0d to %0d cycles (window %0d to %0d), %0d at passed offsets",
          tmo[h], entries[h].size(), age_min[h], age_max[h], timeout_base(tmo[h], 1'b1) + 1,
          timeout_base(tmo[h], 1'b1) + Visit, passed[h]);
      if (passed[h] == 0 || ahead[h] == 0)
        fail("test time base: allocations did not fall on both sides of the scan");
    end
    if (deadline_checked != NumHosts * 2 * Visit || deadline_late != 0)
      fail($sformatf("test time base: %0d aborts checked, %0d late", deadline_checked, deadline_late
           ));
    checkpoint("test time base");
    for (int h = 0; h < NumHosts; h++) begin
      foreach (entries[h][k]) begin
        int i = entries[h][k];
        if (m_state[h][i] == M_EXPIRED) discard(h, i);
        else if (m_state[h][i] == M_QUARANTINE) late_drain(h, i);
      end
    end
    cfg_test_time = 1'b0;
    for (int h = 0; h < NumHosts; h++) cfg_timeout[h] = TsW'(100000);
    checkpoint("test time base drained");
  endtask

  // completion of some bytes of an entry at its current address
  function automatic tlp_hdr_t part_hdr(input int h, input int i, input int bytes);
    int a;
    int len;
    a = m_addr[h][i];
    len = (bytes + (a % 4) + 3) / 4;
    m_addr[h][i] = (a + bytes) % 128;
    return make_cpl(m_rid[h][i], TagBase + i, CplStatusSc, m_bc[h][i], a, len, 1'b1);
  endfunction

  // every release of a host since the list was cleared must come late enough and add up
  task automatic check_releases(input int h, input longint earliest, input int hdr, input int slots,
                                input string what);
    int got_hdr = 0;
    int got_slots = 0;
    foreach (releases[h][k]) begin
      if (releases[h][k].cycle < earliest)
        fail($sformatf(
             "%s: host %0d released %0d/%0d in cycle %0d, before cycle %0d",
             what,
             h,
             releases[h][k].hdr,
             releases[h][k].slots,
             releases[h][k].cycle,
             earliest
             ));
      got_hdr += releases[h][k].hdr;
      got_slots += releases[h][k].slots;
    end
    if (got_hdr != hdr || got_slots != slots)
      fail(
          $sformatf(
          "%s: host %0d released %0d/%0d, expected %0d/%0d", what, h, got_hdr, got_slots, hdr, slots
          ));
  endtask

  task automatic wait_decided(input int h, input int i);
    while (m_decided[h][i] < 0) step();
  endtask

  // completions open on the link: release at the last beat, nullify, and timeout with a cut
  task automatic open_tests();
    int i;
    int j;
    int hdr0;
    int slots0;
    int ca_before;
    int cut_before;
    longint t;
    checkpoint("before open completions");

    // a whole completion gives its share back only once the store counts its data
    alloc_one(0, 128, i);
    grant(0, i, 2, 8);
    wait_cycles(30);
    releases[0].delete();
    hdr0 = int'(exp_unres_hdr[0]);
    slots0 = int'(exp_unres_slots[0]);
    t = cycle;
    lookup(0, part_hdr(0, i, 32), 1'b0);
    wait_cycles(20);
    check_releases(0, t + ReleaseAfter, int'(exp_unres_hdr[0]) - hdr0,
                   int'(exp_unres_slots[0]) - slots0, "whole completion");
    if (m_state[0][i] == M_SENT) complete_all(0, i);
    checkpoint("whole completion release");

    // an open completion holds its share until its last beat
    alloc_one(0, 256, i);
    grant(0, i, 3, 12);
    wait_cycles(30);
    releases[0].delete();
    lookup(0, part_hdr(0, i, 64), 1'b0, 1'b1, 1'b1);
    wait_cycles(25);
    if (releases[0].size() != 0) fail("open completion released its share before its last beat");
    hdr0 = int'(exp_unres_hdr[0]);
    slots0 = int'(exp_unres_slots[0]);
    t = cycle;
    end_cpl(0);
    wait_cycles(20);
    check_releases(0, t + ReleaseAfter, int'(exp_unres_hdr[0]) - hdr0,
                   int'(exp_unres_slots[0]) - slots0, "open completion");
    // the next completion of the same request arrives in the beat the open one ends
    lookup(0, part_hdr(0, i, 64), 1'b0, 1'b1, 1'b0);
    wait_cycles(3);
    lookup(0, part_hdr(0, i, 64), 1'b0, 1'b0, 1'b0, 1'b1);
    if (m_state[0][i] == M_SENT) complete_all(0, i);
    checkpoint("open completions good");

    // a last completion open on the link keeps its entry, and a completion for it is stray
    alloc_one(1, 256, i);
    grant(1, i, 3, 12);
    lookup(1, part_hdr(1, i, 256), 1'b0, 1'b1, 1'b1);
    if (m_state[1][i] != M_CLOSING) fail("test setup, last completion not open");
    lookup(1, make_cpl(m_rid[1][i], TagBase + i, CplStatusSc, 4, 0, 1, 1'b1), 1'b0);
    wait_cycles(4);
    if (trk_hs_sent_empty[1]) fail("sent_empty while a last completion is open");
    if (int'(trk_ing_free_count[1]) != free_entries(1))
      fail("open last completion freed its entry");
    end_cpl(1);
    checkpoint("open last completion");

    // nullify in the middle of a split read: one abort, the rest of the read is late
    alloc_one(2, 512, i);
    grant(2, i, 8, 32);
    lookup(2, part_hdr(2, i, 64 - (m_addr[2][i] % 64)), 1'b0);
    lookup(2, part_hdr(2, i, 64), 1'b0);
    lookup(2, part_hdr(2, i, 64), 1'b0);
    ca_before = ca_seen[2];
    lookup(2, part_hdr(2, i, 64), 1'b0, 1'b1, 1'b1);
    wait_cycles(5);
    null_cpl(2);
    wait_cycles(12);
    if (ca_seen[2] != ca_before + 1) fail("no completer abort for a nullified completion");
    if (m_state[2][i] != M_QUARANTINE) fail("nullified read not quarantined");
    j = exp_late[2];
    late_drain(2, i);
    if (exp_late[2] == j) fail("no late completion after the nullify");
    checkpoint("nullify split read");

    // nullify of a last completion ends the request and frees the entry
    alloc_one(2, 200, i);
    grant(2, i, 2, 13);
    ca_before = ca_seen[2];
    lookup(2, part_hdr(2, i, 200), 1'b0, 1'b1, 1'b1);
    null_cpl(2);
    wait_cycles(12);
    if (ca_seen[2] != ca_before + 1 || m_state[2][i] != M_FREE)
      fail("nullified last completion did not end its request");
    checkpoint("nullify last completion");

    // timeout while a completion is open in segments: the port cuts it and the abort counts
    // its bytes, its end segment later changes nothing
    cfg_timeout[3] = TsW'(2);
    alloc_one(3, 512, i);
    grant(3, i, 8, 32);
    lookup(3, part_hdr(3, i, 64 - (m_addr[3][i] % 64)), 1'b0, 1'b1, 1'b1);
    cut_before = cuts[3];
    ca_before  = ca_seen[3];
    while (ca_seen[3] == ca_before) step();
    if (cuts[3] != cut_before + 1) fail("timeout of an open completion without a cut");
    if (m_state[3][i] != M_QUARANTINE) fail("cut read not quarantined");
    wait_cycles(20);
    end_cpl(3);
    late_drain(3, i);
    checkpoint("cut open completion");

    // the same for a last completion, closed once by its end segment and once by a nullify
    for (int n = 0; n < 2; n++) begin
      alloc_one(3, 256, i);
      grant(3, i, 3, 16);
      lookup(3, part_hdr(3, i, 256), 1'b0, 1'b1, 1'b1);
      cut_before = cuts[3];
      ca_before  = ca_seen[3];
      while (ca_seen[3] == ca_before) step();
      if (cuts[3] != cut_before + 1) fail("timeout of an open last completion without a cut");
      if (m_state[3][i] != M_ENDING) fail("cut last completion not waiting for its end");
      wait_cycles(Period);
      if (int'(trk_ing_free_count[3]) != free_entries(3))
        fail("cut entry freed before its end segment");
      if (n == 0) end_cpl(3);
      else null_cpl(3);
      checkpoint("cut last completion");
    end

    // a completion sent in one segment is never cut: a last one ends its request when its last
    // beat arrives, one that is not last is aborted at its timeout for the bytes after it
    for (int n = 0; n < 2; n++) begin
      alloc_one(3, 256, i);
      grant(3, i, 3, 16);
      lookup(3, part_hdr(3, i, (n == 0) ? 256 : 64 - (m_addr[3][i] % 64)), 1'b0, 1'b1, 1'b0);
      cut_before = cuts[3];
      ca_before  = ca_seen[3];
      wait_decided(3, i);
      wait_cycles(Period + 20);
      if (cuts[3] != cut_before) fail("completion in one segment cut");
      if (ca_seen[3] != ca_before + n) fail("completion in one segment: wrong abort count");
      if (!trk_hs_sent_empty[3]) fail("sent_empty low after a timeout in one segment");
      end_cpl(3);
      if (n == 1) late_drain(3, i);
      checkpoint("timeout of a completion in one segment");
    end
    cfg_timeout[3] = TsW'(100000);
  endtask

  task automatic lose_far(input int h);
    lost_mode[h] = 1'b1;
    for (int k = 0; k < TrkEntries; k++) m_doomed[h][k] = (m_state[h][k] != M_FREE);
    hs_ctrl[h].far_lost = 1'b1;
    step();
    lost_from = cycle + 2;
    hs_ctrl[h].far_lost = 1'b0;
  endtask

  // The deframer judges every beat by the host state of the cycle it reported the beat in. An
  // end in stage 1 in the cycle of the loss therefore counts, and a completion looked up in
  // that cycle is cut, so its abort counts its bytes and its later end changes nothing.
  task automatic lost_open_tests();
    int i;
    int ca_before;
    for (int n = 0; n < 4; n++) begin
      bit at_lookup;
      bit is_last;
      int bytes;
      at_lookup = (n < 2);
      is_last   = (n % 2 == 1);
      alloc_one(2, 256, i);
      grant(2, i, 3, 16);
      wait_cycles(4);
      bytes = is_last ? 256 : 64 - (m_addr[2][i] % 64);
      ca_before = ca_seen[2];
      lookup(2, part_hdr(2, i, bytes), 1'b0, 1'b1, 1'b1);
      if (at_lookup) begin
        if (!is_last) m_ca_bc[2][i] = m_bc[2][i] + o_bytes[2];
        o_idx[2] = -1;
        lose_far(2);
        wait_cycles(2);
        end_cpl(2);
      end else begin
        wait_cycles(4);
        end_cpl(2);
        lose_far(2);
      end
      wait_cycles(Period + 24);
      lost_mode[2] = 1'b0;
      if (m_state[2][i] == M_ENDED) free_entry(2, i);
      if (m_state[2][i] != M_FREE)
        fail($sformatf("far host lost next to an open completion (case %0d): entry left", n));
      if (ca_seen[2] - ca_before != ((at_lookup || !is_last) ? 1 : 0))
        fail($sformatf(
             "far host lost next to an open completion (case %0d): %0d aborts",
             n,
             ca_seen[2] - ca_before
             ));
      checkpoint("far host lost next to an open completion");
    end
  endtask

  function automatic bit deciding(input int h, input int i);
    for (int l = 0; l < Lanes; l++) if (scan_decide[h][l] && int'(scan_idx[h][l]) == i) return 1'b1;
    return 1'b0;
  endfunction

  // The arbiter pops a request in the cycle in which the scan decides its timeout or in the next,
  // the first that shows the expired bit. A send reaches the entry ahead of its expire operation
  // and is quarantined by it, and a discard leaves the abort to that operation.
  task automatic pop_at_timeout();
    int i;
    int sends = 0;
    int discards = 0;
    logic [TsW-1:0] timeout_before;
    timeout_before = cfg_timeout[3];
    cfg_timeout[3] = TsW'(1);
    for (int n = 0; n < 16; n++) begin
      bit send;
      bit early;
      send  = (n % 2 == 0);
      // the arbiter discards only once the bit shows
      early = (n % 4 == 0);
      alloc_one(3, 32, i);
      while (!deciding(
          3, i
      )) begin
        if (trk_arb_expired[3][i]) fail("expired bit before the timeout decision");
        if (cycle - m_alloc_cycle[3][i] > 4 * Period) fail("timeout never decided");
        step();
      end
      if (trk_arb_expired[3][i]) fail("expired bit in the cycle of the timeout decision");
      if (!early) begin
        step();
        if (!trk_arb_expired[3][i]) fail("expired bit missing after the timeout decision");
      end
      if (m_ca_count[3][i] != 0) fail("abort left before the pop");
      if (send) begin
        arb_trk_grant_valid = 1'b1;
        arb_trk_grant_host = HostW'(3);
        arb_trk_grant_idx = TrkIdxW'(i);
        arb_trk_grant_hdr = RingHdrW'(2);
        arb_trk_grant_slots = (RingSlotW + 1)'(8);
        m_state[3][i] = M_SENT;
        m_resv_hdr[3][i] = 3;
        m_resv_slots[3][i] = 8;
        reserved_hdr[3] += 2;
        reserved_slots[3] += 8;
      end else begin
        arb_trk_discard_valid = 1'b1;
        arb_trk_discard_host  = HostW'(3);
        arb_trk_discard_idx   = TrkIdxW'(i);
      end
      step();
      while (m_ca_count[3][i] == 0) begin
        if (cycle - m_alloc_cycle[3][i] > 6 * Period) fail("no abort after a pop at the timeout");
        step();
      end
      if (send) begin
        if (m_state[3][i] != M_QUARANTINE) fail("send at the timeout not quarantined");
        late_drain(3, i);
        sends++;
      end else begin
        if (m_state[3][i] != M_EXPIRED) fail("discard at the timeout not expired in the model");
        free_entry(3, i);
        discards++;
      end
      wait_cycles($urandom_range(0, 9));
    end
    cfg_timeout[3] = timeout_before;
    checkpoint("pop at the timeout");
    $display("pop at the timeout: %0d sends quarantined, %0d discards aborted once", sends,
             discards);
  endtask

  // Host 1's port holds its aborts back while the host allocates until its free list is empty.
  // No entry whose abort waits at the port may be handed out, the free count must stay at zero
  // through the hold, and once the port has taken the aborts exactly those entries come back.
  localparam int ReuseHost = 1;
  int fill_list[$];
  int held_list[$];

  function automatic int owed_at_port(input int h);
    int n = 0;
    for (int k = 0; k < TrkEntries; k++) if (m_ca_owed[h][k]) n++;
    return n;
  endfunction

  task automatic fill_host(input int h);
    int i;
    while (trk_ing_free_count[h] != 0) begin
      alloc_one(h, 64, i);
      m_doomed[h][i] = 1'b0;
      fill_list.push_back(i);
    end
  endtask

  task automatic hold_empty(input int h, input string what);
    if (owed_at_port(h) == 0) fail($sformatf("%s: no abort waits at the port", what));
    repeat (2 * Period) begin
      step();
      if (trk_ing_free_count[h] != 0)
        fail($sformatf(
             "%s: host %0d free count %0d while %0d aborts wait at the port",
             what,
             h,
             trk_ing_free_count[h],
             owed_at_port(
                 h
             )
             ));
    end
  endtask

  task automatic release_port(input int h, input string what);
    longint start;
    ca_hold_hosts[h] = 1'b0;
    start = cycle;
    while (owed_at_port(h) != 0) begin
      if (cycle > start + 64)
        fail($sformatf("%s: %0d aborts not taken with the port open", what, owed_at_port(h)));
      step();
    end
  endtask

  // every other entry is taken, so the ones that come back are exactly those of the held aborts
  task automatic expect_back(input int h, input string what);
    int back[$];
    int i;
    checkpoint(what);
    while (trk_ing_free_count[h] != 0) begin
      alloc_one(h, 64, i);
      m_doomed[h][i] = 1'b0;
      back.push_back(i);
      fill_list.push_back(i);
    end
    back.sort();
    held_list.sort();
    if (back.size() != held_list.size())
      fail($sformatf("%s: %0d entries back, expected %0d", what, back.size(), held_list.size()));
    foreach (back[k])
      if (back[k] != held_list[k])
        fail($sformatf("%s: entry %0d back, expected %0d", what, back[k], held_list[k]));
    $display("%s: %0d entries held until their aborts left, %0d allocations meanwhile", what,
             held_list.size(), fill_list.size() - back.size());
  endtask

  task automatic drain_fill(input int h, input string what);
    foreach (fill_list[k]) begin
      int i = fill_list[k];
      if (m_state[h][i] == M_QUEUED) grant(h, i, 1, 4);
      if (m_state[h][i] == M_SENT) complete_all(h, i);
    end
    fill_list.delete();
    held_list.delete();
    checkpoint(what);
  endtask

  task automatic held_abort_reuse();
    int h = ReuseHost;
    int a;
    int b;
    int c;
    int x;
    int filler[3];
    int doomed[$];
    ca_open = 1'b1;
    fill_list.delete();
    held_list.delete();

    // a timeout discarded by the arbiter, a quarantine drained by late completions and a
    // nullified last completion, each ending its request before the port takes the abort
    ca_hold_hosts[h] = 1'b1;
    cfg_timeout[h] = TsW'(1);
    alloc_one(h, 64, a);
    alloc_one(h, 256, b);
    grant(h, b, 3, 12);
    wait_decided(h, a);
    wait_decided(h, b);
    m_ca_owed[h][a] = 1'b1;
    m_ca_owed[h][b] = 1'b1;
    cfg_timeout[h] = TsW'(100000);
    while (!trk_arb_expired[h][a]) step();
    arb_trk_discard_valid = 1'b1;
    arb_trk_discard_host = HostW'(h);
    arb_trk_discard_idx = TrkIdxW'(a);
    step();
    late_drain(h, b);
    alloc_one(h, 256, c);
    grant(h, c, 3, 12);
    lookup(h, part_hdr(h, c, 256), 1'b0, 1'b1, 1'b1);
    if (m_state[h][c] != M_CLOSING) fail("test setup, last completion not open");
    null_cpl(h);
    m_ca_owed[h][c] = 1'b1;
    wait_cycles(16);
    fill_host(h);
    hold_empty(h, "ended while held");
    release_port(h, "ended while held");
    if (m_state[h][a] != M_EXPIRED) fail("discarded request not expired at its abort");
    free_entry(h, a);
    held_list = '{a, b, c};
    expect_back(h, "ended while held");
    drain_fill(h, "ended while held drained");

    // Three unsent timeouts take the abort queue as far as scan operations may fill it, so the
    // expire operation of a sent request waits and a late completion makes it LATE_OWED. The
    // port then takes one abort, and the expire operation queues the abort of the late-owed
    // request, which ends it.
    ca_hold_hosts[h] = 1'b1;
    cfg_timeout[h] = TsW'(1);
    for (int k = 0; k < 3; k++) alloc_one(h, 64, filler[k]);
    wait_cycles(Visit + 8);
    alloc_one(h, 256, x);
    grant(h, x, 3, 12);
    for (int k = 0; k < 3; k++) begin
      wait_decided(h, filler[k]);
      m_ca_owed[h][filler[k]] = 1'b1;
    end
    wait_decided(h, x);
    m_ca_owed[h][x] = 1'b1;
    cfg_timeout[h] = TsW'(100000);
    wait_cycles(8);
    if (dut.g_host[ReuseHost].u_host.ca_count != 3) fail("test setup, abort queue not filled");
    late_drain(h, x);
    wait_cycles(2);
    if (dut.g_host[ReuseHost].u_host.state_q[x] != lbn_trk_pkg::TRK_LATE_OWED)
      fail("test setup, late-owed entry not reached");
    ca_hold_hosts[h] = 1'b0;
    step();
    ca_hold_hosts[h] = 1'b1;
    wait_cycles(16);
    if (m_ca_owed[h][x] == 0) fail("test setup, late-owed abort taken early");
    fill_host(h);
    hold_empty(h, "late-owed while held");
    release_port(h, "late-owed while held");
    for (int k = 0; k < 3; k++) discard(h, filler[k]);
    held_list = '{filler[0], filler[1], filler[2], x};
    expect_back(h, "late-owed while held");
    drain_fill(h, "late-owed while held drained");

    // a far-host loss sweeps queued, sent and partial entries while the port holds their aborts
    ca_hold_hosts[h] = 1'b1;
    for (int k = 0; k < 6; k++) begin
      alloc_one(h, 256, x);
      if (k % 3 != 0) grant(h, x, 3, 12);
      if (k % 3 == 2) lookup(h, part_hdr(h, x, 64 - (m_addr[h][x] % 64)), 1'b0);
      doomed.push_back(x);
    end
    lose_far(h);
    foreach (doomed[k]) m_ca_owed[h][doomed[k]] = 1'b1;
    wait_cycles(Period + 24);
    fill_host(h);
    hold_empty(h, "swept while held");
    release_port(h, "swept while held");
    lost_mode[h] = 1'b0;
    held_list = doomed;
    expect_back(h, "swept while held");
    drain_fill(h, "swept while held drained");
    ca_open = 1'b0;
  endtask

  task automatic run_tests();
    int ca_count_before;
    int owed_count_before;
    int grant_before;
    int grant_at;
    int idx[NumHosts];
    int i;
    int j;
    int entries[$];
    bit last;
    void'($urandom(Seed));
    $display("%s seed %0d", Name, Seed);
    idle_inputs();
    hs_ctrl = '0;
    for (int h = 0; h < NumHosts; h++) cfg_timeout[h] = TsW'(100000);
    cfg_expired_limit = 10'd0;
    cfg_test_time = 1'b0;
    arb_trk_grant_host = '0;
    arb_trk_grant_idx = '0;
    arb_trk_grant_hdr = '0;
    arb_trk_grant_slots = '0;
    arb_trk_discard_host = '0;
    arb_trk_discard_idx = '0;
    dfr_trk_req_host = '0;
    dfr_trk_req_hdr = '0;
    ing_trk_alloc = '0;
    reset_model();
    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b1;
    wait_cycles(4);
    checkpoint("after reset");
    if (ONLY_CASE == 3) begin
      held_abort_reuse();
      return;
    end
    if (ONLY_CASE != 0) begin
      if (ONLY_CASE == 1) shared_stamp_burst();
      else stray_flood();
      foreach (late_cases[k]) $display("%s: aborts late", late_cases[k]);
      if (late_cases.size() != 0) fail($sformatf("%0d deadline cases late", late_cases.size()));
      return;
    end
    // the far-host loss cases can also run first, before any traffic
    if ($test$plusargs("far_first")) lost_open_tests();

    // random traffic
    random_traffic(20000);
    checkpoint("random traffic");
    drain_all();
    checkpoint("random traffic drained");

    // 512 outstanding on every host at once, then completed in random order
    for (int n = 0; n < TrkEntries; n++) begin
      alloc_hosts('1, 64, idx);
      for (int h = 0; h < NumHosts; h++)
      if (m_state[h][idx[h]] != M_QUEUED) fail("full test alloc");
    end
    checkpoint("full tracker allocated");
    for (int h = 0; h < NumHosts; h++) begin
      if (trk_ing_free_count[h] != 0) fail("free count not zero with 512 outstanding");
      for (int k = 0; k < TrkEntries; k++) grant(h, k, 1, 4);
    end
    checkpoint("full tracker sent");
    for (int n = 0; n < NumHosts * TrkEntries; n++) begin
      int h;
      do begin
        h = $urandom_range(0, NumHosts - 1);
        i = pick_state(h, M_SENT);
      end while (i < 0);
      complete_all(h, i);
    end
    checkpoint("full tracker completed");

    all_expire(1'b1, 1'b1);
    all_expire(1'b0, 1'b0);
    deadline_burst();
    test_window();

    open_tests();

    // timeout of sent and unsent entries, quarantine and reuse
    for (int h = 0; h < NumHosts; h++) cfg_timeout[h] = TsW'(2 + h);
    cfg_expired_limit = 10'd6;
    entries.delete();
    for (int n = 0; n < 12; n++) begin
      int h = n % NumHosts;
      alloc_one(h, 256, i);
      if (n % 3 != 0) grant(h, i, 7, 16);
      entries.push_back(h * TrkEntries + i);
      wait_cycles($urandom_range(0, 200));
    end
    // new traffic during the wait, always fully completed
    repeat (40) begin
      int h = $urandom_range(0, NumHosts - 1);
      alloc_one(h, 128, i);
      grant(h, i, 2, 8);
      wait_cycles(20);
      complete_all(h, i);
      wait_cycles($urandom_range(0, 60));
    end
    wait_cycles(6 * Period + 100);
    checkpoint("timeouts fired");
    foreach (entries[k]) begin
      int h = entries[k] / TrkEntries;
      int e = entries[k] % TrkEntries;
      if (m_ca_count[h][e] != 1)
        fail($sformatf(
             "host %0d entry %0d state %0d without its completer abort, age %0d",
             h,
             e,
             m_state[h][e],
             cycle - m_alloc_cycle[h][e]
             ));
    end
    for (int h = 0; h < NumHosts; h++) begin
      if (trk_hs_expired_over[h] != (count_state(h, M_QUARANTINE) >= 6)) fail("expired_over wrong");
      if (trk_hs_quarantined[h] != (count_state(h, M_QUARANTINE) != 0)) fail("quarantined wrong");
    end
    cfg_expired_limit = 10'd2;
    wait_cycles(2);
    for (int h = 0; h < NumHosts; h++) begin
      if (trk_hs_expired_over[h] != (count_state(h, M_QUARANTINE) >= 2))
        fail("expired_over wrong at 2");
    end
    // quarantined entries must not be reused while many reads come and go
    repeat (3000) begin
      int h = $urandom_range(0, NumHosts - 1);
      if (trk_ing_free_count[h] != 0) begin
        alloc_one(h, 64, i);
        grant(h, i, 1, 4);
        complete_all(h, i);
      end
    end
    // unsent expired entries are discarded by the arbiter
    for (int h = 0; h < NumHosts; h++) begin
      for (int k = 0; k < TrkEntries; k++) if (m_state[h][k] == M_EXPIRED) discard(h, k);
    end
    checkpoint("discards");
    // late completions drain the quarantine, a further one is stray
    foreach (entries[k]) begin
      int h = entries[k] / TrkEntries;
      int e = entries[k] % TrkEntries;
      if (m_state[h][e] == M_QUARANTINE) begin
        int rid = m_rid[h][e];
        late_drain(h, e);
        if (m_state[h][e] != M_FREE) fail("quarantine not drained");
        lookup(h, make_cpl(rid, TagBase + e, CplStatusSc, 4, 0, 1, 1'b1), 1'b0);
      end
    end
    checkpoint("quarantine drained");
    cfg_expired_limit = 10'd0;

    // completion against its own timeout, every offset across the window
    cfg_timeout[1] = TsW'(1);
    race_responses = 0;
    race_exact = 0;
    for (int off = Period - 40; off < 2 * Period + 40; off++) begin
      int ca_before;
      longint start;
      longint p1;
      // every request is allocated when the scan reads its own offset, so its timeout falls at
      // the same age and one offset of the sweep meets it in the cycle of the timeout
      while (dut.scan_ptr_q != trk_ing_alloc_idx[1][OffsetW-1:0]) step();
      alloc_one(1, 8, i);
      start = cycle - 1;
      grant(1, i, 0, 1);
      m_race[1][i] = 1'b1;
      ca_before = race_ca[1];
      while (cycle < start + off) step();
      // the lookup decides in stage 1, one cycle after it is presented
      p1 = cycle + 1;
      lookup(1, make_cpl(m_rid[1][i], TagBase + i, CplStatusSc, 8, m_la[1][i], 3, 1'b1), 1'b1);
      wait_cycles(2 * Period + 40);
      if (m_decided[1][i] < 0 && !last_race_match) fail("race lost with no timeout decided");
      if (m_decided[1][i] >= 0 && (last_race_match != (p1 < m_decided[1][i])))
        fail($sformatf(
             "race at offset %0d: stage 1 in cycle %0d, timeout in cycle %0d, match %0d",
             off,
             p1,
             m_decided[1][i],
             last_race_match
             ));
      if (m_decided[1][i] == p1) race_exact++;
      if (last_race_match) begin
        if (race_ca[1] != ca_before)
          fail($sformatf("completion and timeout both won at offset %0d", off));
        exp_unres_hdr[1] += m_resv_hdr[1][i];
        exp_unres_slots[1] += m_resv_slots[1][i];
        free_entry(1, i);
      end else begin
        if (race_ca[1] != ca_before + 1) fail($sformatf("neither won at offset %0d", off));
        if (m_state[1][i] != M_QUARANTINE) fail("race loser not quarantined");
        exp_late[1]++;
        free_entry(1, i);
      end
      m_race[1][i] = 1'b0;
      if (off % 64 == 0) checkpoint("race");
    end
    checkpoint("race done");
    $display("race window: %0d offsets, %0d won by the timeout, %0d in the timeout's own cycle",
             race_responses, race_ca[1], race_exact);
    if (race_ca[1] == 0 || race_ca[1] == race_responses)
      fail("race sweep did not cover both outcomes");
    if (race_exact == 0) fail("no completion met its timeout in the same cycle");
    cfg_timeout[1] = TsW'(100000);

    pop_at_timeout();

    // far host lost, entries in every state
    cfg_timeout[2] = TsW'(1);
    for (int n = 0; n < 6; n++) begin
      alloc_one(2, 64, i);
      if (n % 2 == 0) grant(2, i, 1, 4);
    end
    wait_cycles(3 * Period);
    checkpoint("before far_lost setup");
    cfg_timeout[2] = TsW'(100000);
    for (int n = 0; n < 40; n++) begin
      alloc_one(2, 256, i);
      if (n % 4 != 0) grant(2, i, 5, 12);
      if (n % 4 == 2) complete_part(2, i, 1'b1, last);
    end
    random_traffic(500);
    checkpoint("before far_lost");
    lost_mode[2] = 1'b1;
    for (int k = 0; k < TrkEntries; k++) m_doomed[2][k] = (m_state[2][k] != M_FREE);
    hs_ctrl[2].far_lost = 1'b1;
    step();
    lost_from = cycle + 2;
    hs_ctrl[2].far_lost = 1'b0;
    // entries taken during the sweep must not be touched by it
    entries.delete();
    for (int n = 0; n < 24; n++) begin
      wait_cycles($urandom_range(0, 30));
      alloc_one(2, 64, i);
      m_doomed[2][i] = 1'b0;
      if (n % 2 == 0) grant(2, i, 1, 4);
      entries.push_back(i);
    end
    wait_cycles(3 * Period);
    lost_mode[2] = 1'b0;
    for (int k = 0; k < TrkEntries; k++) begin
      if (m_state[2][k] == M_EXPIRED || m_state[2][k] == M_QUARANTINE) free_entry(2, k);
      if (m_doomed[2][k] && m_state[2][k] != M_FREE)
        fail("far_lost left an entry without its completer abort");
    end
    if (free_entries(2) != TrkEntries - entries.size()) fail("far_lost freed a new entry");
    checkpoint("after far_lost");
    foreach (entries[k]) begin
      if (m_state[2][entries[k]] == M_QUEUED) grant(2, entries[k], 1, 4);
      complete_all(2, entries[k]);
    end
    checkpoint("after far_lost entries completed");

    // local host down, everything freed without completions
    for (int n = 0; n < 30; n++) begin
      alloc_one(3, 512, i);
      if (n % 3 != 0) grant(3, i, 8, 32);
      if (n % 3 == 2) complete_part(3, i, 1'b1, last);
    end
    alloc_one(3, 256, i);
    grant(3, i, 2, 8);
    lookup(3, part_hdr(3, i, 64), 1'b0, 1'b1, 1'b1);
    checkpoint("before local_down");
    ca_count_before = ca_seen[3];
    owed_count_before = owed_aborts(3);
    o_idx[3] = -1;
    for (int k = 0; k < TrkEntries; k++) begin
      if (m_state[3][k] != M_FREE) begin
        exp_unres_hdr[3] += m_resv_hdr[3][k];
        exp_unres_slots[3] += m_resv_slots[3][k];
        free_entry(3, k);
      end
    end
    // an abort still owed is dropped by the clear, and its timeout may have counted already
    timeout_slack[3] = owed_count_before;
    hs_ctrl[3].local_down = 1'b1;
    wait_cycles(3);
    hs_ctrl[3].local_down = 1'b0;
    checkpoint("after local_down");
    if (ca_seen[3] != ca_count_before) fail("completer abort after local_down");

    // link reset, entries in every state and one taken in the reset cycle
    drain_all();
    checkpoint("before link_reset setup");
    cfg_timeout[0] = TsW'(1);
    for (int n = 0; n < 8; n++) begin
      alloc_one(0, 256, i);
      if (n % 2 == 0) grant(0, i, 3, 8);
    end
    wait_cycles(3 * Period);
    cfg_timeout[0] = TsW'(100000);
    random_traffic(2000);
    for (int n = 0; n < 48; n++) begin
      int h = n % NumHosts;
      alloc_one(h, 256, i);
      if (n % 3 != 0) grant(h, i, 5, 12);
      if (n % 3 == 2) complete_part(h, i, 1'b1, last);
    end
    // a completion open on the link is cut by the reset and its abort counts its bytes
    alloc_one(3, 256, i);
    grant(3, i, 5, 12);
    lookup(3, part_hdr(3, i, 64), 1'b0, 1'b1, 1'b1);
    checkpoint("before link_reset");
    m_ca_bc[3][i] = m_bc[3][i] + o_bytes[3];
    o_idx[3] = -1;
    if (count_state(0, M_QUARANTINE) == 0 || count_state(0, M_EXPIRED) == 0)
      fail("link reset setup has no quarantined or expired entry");
    // grants at the pins in the cycle before the reset and in the reset cycle
    alloc_one(2, 64, grant_before);
    alloc_one(2, 64, grant_at);
    wait_cycles(4);
    for (int h = 0; h < NumHosts; h++) begin
      lost_mode[h] = 1'b1;
      for (int k = 0; k < TrkEntries; k++) m_doomed[h][k] = (m_state[h][k] != M_FREE);
    end
    grant(2, grant_before, 3, 8);
    link_reset = 1'b1;
    arb_trk_grant_valid = 1'b1;
    arb_trk_grant_host = HostW'(2);
    arb_trk_grant_idx = TrkIdxW'(grant_at);
    arb_trk_grant_hdr = RingHdrW'(3);
    arb_trk_grant_slots = (RingSlotW + 1)'(8);
    m_state[2][grant_at] = M_SENT;
    alloc_one(1, 64, i);
    link_reset = 1'b0;
    m_doomed[1][i] = 1'b1;
    lost_from = cycle + 2;
    // reservations made before the reset are gone from the credit manager
    for (int h = 0; h < NumHosts; h++) begin
      for (int k = 0; k < TrkEntries; k++) begin
        m_resv_hdr[h][k]   = 0;
        m_resv_slots[h][k] = 0;
      end
      reserved_hdr[h] = 0;
      reserved_slots[h] = 0;
      exp_unres_hdr[h] = 0;
      exp_unres_slots[h] = 0;
      got_unres_hdr[h] = 0;
      got_unres_slots[h] = 0;
    end
    entries.delete();
    for (int n = 0; n < 16; n++) begin
      int h = n % NumHosts;
      wait_cycles($urandom_range(0, 40));
      alloc_one(h, 64, i);
      m_doomed[h][i] = 1'b0;
      if (n % 2 == 0) grant(h, i, 1, 4);
      entries.push_back(h * TrkEntries + i);
    end
    wait_cycles(2 * Period);
    for (int h = 0; h < NumHosts; h++) begin
      lost_mode[h] = 1'b0;
      for (int k = 0; k < TrkEntries; k++) begin
        if (m_doomed[h][k] && (m_state[h][k] == M_EXPIRED || m_state[h][k] == M_QUARANTINE))
          free_entry(h, k);
        if (m_doomed[h][k] && m_state[h][k] != M_FREE)
          fail($sformatf("link reset left host %0d entry %0d without its completer abort", h, k));
        if (m_doomed[h][k] && m_ca_count[h][k] > 1) fail("two completer aborts after link reset");
        m_doomed[h][k] = 1'b0;
      end
    end
    checkpoint("after link_reset");
    foreach (entries[k]) begin
      int h = entries[k] / TrkEntries;
      int e = entries[k] % TrkEntries;
      if (m_state[h][e] == M_QUEUED) grant(h, e, 1, 4);
      complete_all(h, e);
    end
    checkpoint("after link_reset entries completed");
    // the host keeps no reservation of a grant made around the reset, so its clear releases
    // only what its entries hold
    drain_all();
    for (int k = 0; k < TrkEntries; k++) begin
      if (m_state[2][k] != M_FREE) begin
        exp_unres_hdr[2] += m_resv_hdr[2][k];
        exp_unres_slots[2] += m_resv_slots[2][k];
        free_entry(2, k);
      end
    end
    hs_ctrl[2].local_down = 1'b1;
    wait_cycles(3);
    hs_ctrl[2].local_down = 1'b0;
    checkpoint("local down after link_reset");
    random_traffic(4000);
    drain_all();
    checkpoint("end");
    // after the drain, so that no timeout of another host falls into its checkpoints
    lost_open_tests();

    if (log_checks == 0) fail("no late or stray completion logged");
    if (live_checks == 0 || freed_checks == 0) fail("live bit not seen both ways");
    if (follow_checks == 0) fail("no completer abort after a matched completion");
    if (alone_checks == 0) fail("no completer abort without a matched completion");
    $display("checks %0d, log checks %0d, live %0d, freed %0d, follows %0d, completer aborts %0d %0d %0d %0d",
             checks, log_checks, live_checks, freed_checks, follow_checks, ca_seen[0], ca_seen[1],
             ca_seen[2], ca_seen[3]);
  endtask

  initial begin
    run_tests();
    $display("PASS %s", Name);
    $finish;
  end

endmodule
