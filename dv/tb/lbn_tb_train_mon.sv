module lbn_tb_train_mon
  import lbn_pkg::*;
  import lbn_tb_pkg::*;
#(
    parameter int DIE = 0
) (
    input logic                           clk,
    input logic                           rst_tx_n,
    input logic                           rst_core_n,
    input logic [NumLanes-1:0][LaneW-1:0] tx_data,
    input logic [NumLanes-1:0]            tx_valid
);

  localparam logic [31:0] MarkerA = 32'h24ed_e6a4;
  localparam logic [31:0] MarkerB = 32'h8a6a_63ec;
  localparam logic [13:0] InfoTag = 14'h0789;
  localparam logic [2:0] StateHunt = 3'd0;
  localparam logic [2:0] StateSod = 3'd3;
  localparam int SetWords = 4;
  localparam int NumStates = 4;
  localparam int ReportLimit = 4;

  // The spec gives no latency from the core to the lanes for `fresh`, so sets that start
  // within this many word clocks of a known change of the core's link state are not judged.
  localparam int ToleranceWords = 16;
  localparam int ResolveWords = 64;

  typedef struct {
    time start;
    logic [31:0] info;
  } pending_t;

  bit enabled = 0;

  // word history, index 0 is the oldest
  logic [NumLanes-1:0][LaneW-1:0] history[SetWords] = '{default: '0};
  logic [NumLanes-1:0] history_valid[SetWords] = '{default: '0};
  bit history_reset[SetWords] = '{default: 1'b1};
  time history_time[SetWords] = '{default: 0};
  time last_edge = 0;
  time word_ps = 0;

  // sender's training run
  bit restart_expected = 1;
  bit after_sod = 0;
  bit state_known = 0;
  logic [2:0] last_state = StateHunt;

  // sender's core, from its reset and the polled LINK_STATUS.LINK_UP
  bit core_up = 0;
  time up_time = 0;
  time low_time = 0;
  time reset_window_start = 0;
  time reset_window_end = 0;
  bit core_reset_last = 1;
  pending_t pending[$];

  // counts
  int sets_checked = 0;
  int sets_by_state[NumStates] = '{default: 0};
  int sets_in_reset = 0;
  int fresh_one_checked = 0;
  int fresh_zero_checked = 0;
  int fresh_unjudged = 0;
  int complement_sets = 0;
  int violations[string];

  initial enabled = $test$plusargs("train_mon");

  function automatic void violation(input string kind, input string detail);
    if (!violations.exists(kind)) violations[kind] = 0;
    violations[kind]++;
    if (violations[kind] == 1)
      tb_error($sformatf("die %0d training words: %s, %s", DIE, kind, detail));
    else if (violations[kind] <= ReportLimit)
      $display("%0t die %0d training words: %s again, %s", $time, DIE, kind, detail);
  endfunction

  // LINK_STATUS.LINK_UP read by the test, only the first rise after a core reset matters
  function automatic void link_poll(input bit link_up);
    if (core_up) return;
    if (link_up) begin
      core_up = 1;
      up_time = $time;
    end else begin
      low_time = $time;
    end
  endfunction

  function automatic void judge_fresh(input pending_t set);
    time tolerance = ToleranceWords * word_ps;
    bit  expected;
    if (core_up && set.start >= up_time + tolerance) expected = 0;
    else if (set.start + tolerance <= low_time
             && !(set.start >= reset_window_start && set.start < reset_window_end))
      expected = 1;
    else begin
      fresh_unjudged++;
      return;
    end
    if (expected) fresh_one_checked++;
    else fresh_zero_checked++;
    if (set.info[8] != expected)
      violation("fresh differs from the core's link history", $sformatf(
                "set at %0t carries %08h, fresh %0d expected", set.start, set.info, expected));
  endfunction

  function automatic void resolve(input bit all);
    while (pending.size() != 0) begin
      if (!all && pending[0].start + ResolveWords * word_ps > $time) break;
      judge_fresh(pending.pop_front());
    end
  endfunction

  function automatic string lane_list(input logic [NumLanes-1:0] mask);
    string text = "";
    for (int l = 0; l < NumLanes; l++) if (mask[l]) text = {text, $sformatf(" %0d", l)};
    return text;
  endfunction

  function automatic void check_set(input logic [NumLanes-1:0] found);
    logic [31:0] info = history[1][0];
    logic [2:0] state = info[7:5];
    logic [NumLanes-1:0] not_complement = '0;
    logic [NumLanes-1:0] bad_info = '0;
    logic [NumLanes-1:0] other_info = '0;
    logic [NumLanes-1:0] valid_low = '0;
    pending_t set;

    sets_checked++;
    if (state < NumStates) sets_by_state[state]++;
    else
      violation("reserved training state", $sformatf(
                "set at %0t carries %08h", history_time[0], info));

    // every lane carries the same set
    if (found != '1)
      violation("ordered set missing on some lanes", $sformatf("lanes%s", lane_list(~found)));
    for (int l = 0; l < NumLanes; l++) begin
      logic [31:0] word1 = history[1][l];
      if (!found[l]) continue;
      if (history[3][l] != ~word1) not_complement[l] = 1'b1;
      if (word1[31:18] != InfoTag || word1[4:0] != 5'(l)) bad_info[l] = 1'b1;
      if (word1[17:5] != info[17:5]) other_info[l] = 1'b1;
      for (int w = 0; w < SetWords; w++) if (!history_valid[w][l]) valid_low[l] = 1'b1;
    end
    if (not_complement != '0) begin
      complement_sets++;
      violation("word 3 is not the complement of word 1", $sformatf(
                "set at %0t, lane 0 words %08h and %08h, lanes%s",
                history_time[0],
                history[1][0],
                history[3][0],
                lane_list(
                    not_complement
                )
                ));
    end
    if (bad_info != '0)
      violation("wrong tag or lane number", $sformatf(
                "set at %0t, lanes%s", history_time[0], lane_list(bad_info)));
    if (other_info != '0)
      violation("info differs between lanes", $sformatf(
                "set at %0t, lanes%s", history_time[0], lane_list(other_info)));
    if (valid_low != '0)
      violation("valid low in a set", $sformatf(
                "set at %0t, lanes%s", history_time[0], lane_list(valid_low)));

    // training sequence of the sender
    if (restart_expected && state != StateHunt)
      violation("first set after a transmit reset is not TS_HUNT", $sformatf(
                "set at %0t carries %08h", history_time[0], info));
    if (after_sod && state != StateHunt)
      violation("set after TS_SOD is not TS_HUNT", $sformatf(
                "set at %0t carries %08h", history_time[0], info));
    if (state_known && !after_sod && state < last_state && state != StateHunt)
      violation("training state went back", $sformatf(
                "set at %0t carries %08h after state %0d", history_time[0], info, last_state));
    if (state != StateHunt && !info[17])
      violation("decision advertised without valid", $sformatf(
                "set at %0t carries %08h", history_time[0], info));
    restart_expected = 0;
    after_sod = (state == StateSod);
    state_known = 1;
    last_state = state;

    set.start = history_time[0];
    set.info = info;
    pending.push_back(set);
  endfunction

  always @(posedge clk) begin
    logic [NumLanes-1:0] found;
    bit in_reset;

    if (last_edge != 0) word_ps = $time - last_edge;
    last_edge = $time;

    for (int w = 0; w < SetWords - 1; w++) begin
      history[w] = history[w+1];
      history_valid[w] = history_valid[w+1];
      history_reset[w] = history_reset[w+1];
      history_time[w] = history_time[w+1];
    end
    history[SetWords-1] = tx_data;
    history_valid[SetWords-1] = tx_valid;
    history_reset[SetWords-1] = !rst_tx_n;
    history_time[SetWords-1] = $time;

    // core reset, sets sent before it are judged on what was known then
    if (!rst_core_n && core_reset_last) begin
      resolve(1);
      reset_window_start = $time;
      reset_window_end = core_up ? $time + ToleranceWords * word_ps : $time;
      core_up = 0;
    end
    if (!rst_core_n) low_time = $time;
    core_reset_last = rst_core_n;

    if (!rst_tx_n) begin
      restart_expected = 1;
      after_sod = 0;
      state_known = 0;
    end

    if (enabled) begin
      found = '0;
      for (int l = 0; l < NumLanes; l++)
      found[l] = (history[0][l] == MarkerA && history[2][l] == MarkerB);
      in_reset = 0;
      for (int w = 0; w < SetWords; w++) if (history_reset[w]) in_reset = 1;
      if (found != '0 && in_reset) sets_in_reset++;
      else if (found != '0) check_set(found);
      resolve(0);
    end
  end

  function automatic void report();
    string kinds = "";
    if (!enabled) return;
    resolve(1);
    foreach (violations[kind]) kinds = {kinds, $sformatf(", %s %0d", kind, violations[kind])};
    $display(
        "TRAIN die %0d: %0d sets checked (hunt %0d, decided %0d, ready %0d, sod %0d), %0d cut by reset",
        DIE, sets_checked, sets_by_state[0], sets_by_state[1], sets_by_state[2], sets_by_state[3],
        sets_in_reset);
    $display(
        "TRAIN die %0d: fresh judged %0d times as 1 and %0d times as 0, %0d sets near a change",
        DIE, fresh_one_checked, fresh_zero_checked, fresh_unjudged);
    $display("TRAIN die %0d: %0d sets with a bad complement%s", DIE, complement_sets, kinds);
    if (sets_checked == 0)
      tb_error($sformatf("die %0d training words: no ordered set checked", DIE));
  endfunction

endmodule
