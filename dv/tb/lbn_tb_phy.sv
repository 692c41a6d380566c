module lbn_tb_phy
  import lbn_pkg::*;
(
    input  logic                           clk,
    input  logic [NumLanes-1:0][LaneW-1:0] tx_data,
    input  logic [NumLanes-1:0]            tx_valid,
    output logic [NumLanes-1:0][LaneW-1:0] rx_data,
    output logic [NumLanes-1:0]            rx_valid
);

  localparam int HistoryWords = 128;

  typedef logic [NumLanes-1:0][LaneW-1:0] word_t;

  // knobs, written by the test
  int skew[NumLanes];
  int word_delay = 0;
  int stuck[NumLanes];
  bit valid_drop[NumLanes];
  int unsigned error_threshold = 0;
  int burst_words = 0;
  int burst_lanes = 4;
  bit enable_errors = 0;
  int unsigned burst_threshold = 0;
  int random_burst_words = 8;
  int random_burst_bits = 4;
  int unsigned spread_words = 0;
  int unsigned spread_count = 0;
  int unsigned spread_pick = 0;
  int unsigned burst_spread_words = 0;
  int unsigned burst_spread_count = 0;
  int unsigned burst_spread_pick = 0;

  // statistics
  int injected_words = 0;
  int injected_bits = 0;
  int bursts = 0;
  int lane_map[NumLanes];

  word_t history[HistoryWords] = '{default: '0};
  logic [NumLanes-1:0] history_valid[HistoryWords] = '{default: '0};
  int head = 0;
  word_t current_mask = '0;
  word_t current_word;
  word_t previous_word;
  logic [NumLanes-1:0] current_valid;

  initial begin
    for (int l = 0; l < NumLanes; l++) begin
      skew[l] = 0;
      stuck[l] = -1;
      valid_drop[l] = 0;
      lane_map[l] = l;
    end
  end

  // probability per word of one flipped bit, from a flit error rate over four words
  function automatic void set_flit_error_rate(input real rate);
    real per_word = rate / 4.0;
    error_threshold = (per_word <= 0.0) ? 0 : int'(per_word * 4294967295.0);
    enable_errors   = (error_threshold != 0);
  endfunction

  // one flipped bit in a random word of every block of 4 / rate words, so the rate holds over
  // any window of a few blocks and a short test cannot draw no error at all
  function automatic void set_flit_error_spread(input real rate);
    spread_words = (rate <= 0.0) ? 0 : int'(4.0 / rate);
    spread_count = 0;
    spread_pick  = (spread_words == 0) ? 0 : $urandom % spread_words;
  endfunction

  // bursts of several words at random, started so that the rate of hit flits is about the given
  // flit error rate (a burst of n words touches n / 4 + 1 flits on average)
  function automatic void set_burst_rate(input real rate, input int words, input int bits);
    real per_word = rate / 4.0 / (real'(words) / 4.0 + 1.0);
    random_burst_words = words;
    random_burst_bits = bits;
    burst_threshold = (per_word <= 0.0) ? 0 : int'(per_word * 4294967295.0);
  endfunction

  // one burst started at a random word of every block, the block sized so that the rate of hit
  // flits is about the given flit error rate, so a run longer than one block always gets a burst
  function automatic void set_burst_spread(input real rate, input int words, input int bits);
    real per_word = rate / 4.0 / (real'(words) / 4.0 + 1.0);
    random_burst_words = words;
    random_burst_bits = bits;
    burst_spread_words = (per_word <= 0.0) ? 0 : int'(1.0 / per_word);
    burst_spread_count = 0;
    burst_spread_pick  = (burst_spread_words == 0) ? 0 : $urandom % burst_spread_words;
  endfunction

  function automatic void start_burst(input int words, input int lanes);
    burst_words = words;
    burst_lanes = lanes;
    bursts++;
  endfunction

  function automatic void clear_faults();
    set_flit_error_rate(0.0);
    set_flit_error_spread(0.0);
    set_burst_spread(0.0, 8, 4);
    set_burst_rate(0.0, 8, 4);
    burst_words = 0;
    for (int l = 0; l < NumLanes; l++) begin
      stuck[l] = -1;
      valid_drop[l] = 0;
    end
  endfunction

  function automatic word_t next_mask();
    word_t mask = '0;
    if (burst_words == 0 && burst_threshold != 0 && $urandom < burst_threshold)
      start_burst(random_burst_words, random_burst_bits);
    if (burst_spread_words != 0) begin
      if (burst_spread_count == burst_spread_pick && burst_words == 0)
        start_burst(random_burst_words, random_burst_bits);
      burst_spread_count++;
      if (burst_spread_count == burst_spread_words) begin
        burst_spread_count = 0;
        burst_spread_pick  = $urandom % burst_spread_words;
      end
    end
    if (burst_words > 0) begin
      burst_words--;
      injected_words++;
      for (int i = 0; i < burst_lanes; i++) begin
        mask[$urandom%DataLanes][$urandom%LaneW] = 1'b1;
        injected_bits++;
      end
    end else if (enable_errors && $urandom < error_threshold) begin
      mask[$urandom%DataLanes][$urandom%LaneW] = 1'b1;
      injected_words++;
      injected_bits++;
    end
    if (spread_words != 0) begin
      if (spread_count == spread_pick) begin
        mask[$urandom%DataLanes][$urandom%LaneW] = 1'b1;
        injected_words++;
        injected_bits++;
      end
      spread_count++;
      if (spread_count == spread_words) begin
        spread_count = 0;
        spread_pick  = $urandom % spread_words;
      end
    end
    return mask;
  endfunction

  // flips one bit of a word already launched but not yet delivered, words_back 0 is the newest
  function automatic void flip_history(input int words_back, input int lane, input int bit_index);
    automatic int index = (head - words_back + HistoryWords) % HistoryWords;
    history[index][lane][bit_index] = ~history[index][lane][bit_index];
    injected_words++;
    injected_bits++;
  endfunction

  // word history, masks chosen as each word is launched
  always @(posedge clk) begin
    head <= (head + 1) % HistoryWords;
    history[(head+1)%HistoryWords] <= tx_data ^ current_mask;
    history_valid[(head+1)%HistoryWords] <= tx_valid;
    current_mask <= next_mask();
  end

  always_comb begin
    int index_now;
    int index_before;
    if (word_delay == 0) begin
      current_word  = tx_data ^ current_mask;
      current_valid = tx_valid;
      previous_word = history[head];
    end else begin
      index_now = (head - word_delay + 1 + HistoryWords) % HistoryWords;
      index_before = (index_now - 1 + HistoryWords) % HistoryWords;
      current_word = history[index_now];
      current_valid = history_valid[index_now];
      previous_word = history[index_before];
    end
    for (int l = 0; l < NumLanes; l++) begin
      automatic int source = lane_map[l];
      automatic logic [2*LaneW-1:0] pair = {current_word[source], previous_word[source]};
      rx_data[l]  = (skew[l] == 0) ? current_word[source] : LaneW'(pair >> (LaneW - skew[l]));
      rx_valid[l] = current_valid[source] && !valid_drop[l];
      if (stuck[l] == 0) rx_data[l] = '0;
      if (stuck[l] == 1) rx_data[l] = '1;
    end
  end

endmodule
