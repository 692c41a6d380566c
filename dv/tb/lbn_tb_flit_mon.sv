module lbn_tb_flit_mon
  import lbn_pkg::*;
  import lbn_tb_pkg::*;
#(
    parameter int DIE = 0
) (
    input logic                           clk,
    input logic [NumLanes-1:0][LaneW-1:0] tx_data,
    input logic [NumLanes-1:0]            tx_valid
);

  import "DPI-C" function int unsigned lbn_zlib_crc32(
    input byte unsigned buf_data[],
    input int len
  );

  localparam logic [31:0] MarkerA = 32'h24ed_e6a4;
  localparam logic [31:0] MarkerB = 32'h8a6a_63ec;
  localparam logic [31:0] IdleCrc = 32'ha190_a937;
  localparam logic [13:0] InfoTag = 14'h0789;
  localparam logic [2:0] StateSod = 3'd3;
  localparam int NoSpare = -1;
  localparam int MapUnknown = -2;

  typedef enum int {
    MON_HUNT,
    MON_INFO,
    MON_MARKER_B,
    MON_COMPLEMENT,
    MON_FLITS
  } mon_state_e;

  mon_state_e state = MON_HUNT;
  logic [31:0] info_word = '0;
  bit sod_seen = 0;
  int word_index = 0;
  logic [NumLanes-1:0][LaneW-1:0] words[FlitBeats] = '{default: '0};
  int spare_for = MapUnknown;

  int flits_data = 0;
  int flits_nop = 0;
  int flits_idle = 0;
  int flits_bad = 0;
  int trainings = 0;

  // last good flit, for tests that decode segments
  byte unsigned good_flit[256];
  event flit_good;

  // link layer view, kept across retrains
  int newest_seq = -1;
  int last_seq = -1;
  int last_ack = -1;
  bit in_replay = 0;
  int replays = 0;
  int nested_replays = 0;
  int wraps = 0;
  int wrap_replays = 0;
  int nak_events = 0;
  int last_nak_id = -1;
  int seq_state[1024];
  bit seq_state_known[1024];
  time mark_time = 0;
  int replayed_tlps[NumHosts];
  int split_starts = 0;
  time replay_start_time = 0;

  // tlps of fresh flits that continue into the next flit, by class and header size
  int boundary_tlps[NumClasses][2] = '{default: 0};
  bit open_known[NumHosts] = '{default: 0};
  int open_seq[NumHosts];
  int open_class[NumHosts];
  int open_4dw[NumHosts];

  // cut-through segments of fresh flits
  int cont_segments = 0;
  int nullify_markers = 0;
  int open_first_segments = 0;
  event flit_cont;

  function automatic int lanes_with(input logic [31:0] value);
    int count = 0;
    for (int l = 0; l < DataLanes; l++) if (tx_data[l] == value) count++;
    return count;
  endfunction

  function automatic int valid_lanes();
    int count = 0;
    for (int l = 0; l < NumLanes; l++) if (tx_valid[l]) count++;
    return count;
  endfunction

  // flit bytes under a lane map, logical lane l carries bytes 4l to 4l+3 of each beat
  function automatic void assemble(input int spare, output byte unsigned flit[256]);
    for (int beat = 0; beat < FlitBeats; beat++) begin
      for (int l = 0; l < DataLanes; l++) begin
        int physical = (spare >= 0 && l >= spare) ? l + 1 : l;
        for (int j = 0; j < 4; j++) flit[64*beat+4*l+j] = words[beat][physical][8*j+:8];
      end
    end
  endfunction

  function automatic bit crc_good(input byte unsigned flit[256]);
    byte unsigned message[252];
    logic [31:0] stored;
    for (int i = 0; i < 12; i++) message[i] = flit[i];
    for (int i = 16; i < 256; i++) message[i-4] = flit[i];
    stored = {flit[15], flit[14], flit[13], flit[12]};
    return lbn_zlib_crc32(message, 252) == stored;
  endfunction

  function automatic void reset_link();
    newest_seq = -1;
    last_seq = -1;
    last_ack = -1;
    in_replay = 0;
    last_nak_id = -1;
    foreach (seq_state_known[i]) seq_state_known[i] = 0;
    foreach (open_known[h]) open_known[h] = 0;
  endfunction

  function automatic void mark();
    mark_time = $time;
    foreach (replayed_tlps[h]) replayed_tlps[h] = 0;
  endfunction

  // byte of beat 0 under the current map, used before the flit is complete
  function automatic byte unsigned first_beat_byte(input int index);
    int logical = index / 4;
    int physical = (spare_for >= 0 && logical >= spare_for) ? logical + 1 : logical;
    return words[0][physical][8*(index%4)+:8];
  endfunction

  // a data flit that opens with the rest of a tlp from the previous flit
  function automatic void first_word();
    logic [15:0] header = {first_beat_byte(1), first_beat_byte(0)};
    int seq = int'(header[11:2]);
    if (header[1:0] != FLIT_DATA || !seq_state_known[seq] || seq_state[seq] == 0) return;
    split_starts++;
  endfunction

  // segment starts per host, the parse state at a flit start is kept per sequence number
  function automatic void parse_segments(input byte unsigned flit[256], input int seq,
                                         input bit replayed);
    int remaining = seq_state_known[seq] ? seq_state[seq] : 0;
    bit cont_seen = 0;
    int last_host = -1;
    bit last_first = 0;
    for (int slot = 1; slot < 16; slot++) begin
      logic [31:0] prefix;
      if (remaining > 0) begin
        remaining--;
        continue;
      end
      prefix = {flit[16*slot+3], flit[16*slot+2], flit[16*slot+1], flit[16*slot]};
      // a null prefix pads the rest of the beat
      if (prefix == '0) begin
        slot = slot | 3;
        continue;
      end
      if (prefix[1:0] == PFX_TLP) begin
        remaining = segment_slots(prefix);
        if (replayed && $time >= mark_time) replayed_tlps[prefix[3:2]]++;
        if (!replayed) begin
          if (prefix[17]) cont_segments++;
          if (prefix[19]) nullify_markers++;
          if (!prefix[17] && !prefix[18] && !prefix[19] && prefix[25:20] != '0)
            open_first_segments++;
        end
        if (prefix[17] && !prefix[19]) cont_seen = 1;
        if (!replayed) boundary_segment(prefix, seq);
        last_host  = int'(prefix[3:2]);
        last_first = !prefix[17];
      end
    end
    // the last segment runs past slot 15
    if (!replayed && remaining > 0 && last_first && open_known[last_host]) begin
      boundary_tlps[open_class[last_host]][open_4dw[last_host]]++;
      open_known[last_host] = 0;
    end
    seq_state[(seq+1)%1024] = remaining;
    seq_state_known[(seq+1)%1024] = 1;
    if (cont_seen && !replayed) ->flit_cont;
  endfunction

  // a first segment opens the tlp of its host, a continuation in a later flit crosses the boundary
  function automatic void boundary_segment(input logic [31:0] prefix, input int seq);
    int host = int'(prefix[3:2]);
    if (!prefix[17]) begin
      open_known[host] = 1;
      open_seq[host]   = seq;
      open_class[host] = int'(prefix[5:4]);
      open_4dw[host]   = int'(prefix[6]);
    end else if (prefix[19]) begin
      open_known[host] = 0;
    end else if (open_known[host] && open_seq[host] != seq) begin
      boundary_tlps[open_class[host]][open_4dw[host]]++;
      open_known[host] = 0;
    end
  endfunction

  // slots after the prefix slot, a prefix without segment fields carries its whole length
  function automatic int segment_slots(input logic [31:0] prefix);
    int header = prefix[17] ? 0 : int'(prefix[6]);
    if (prefix[25:17] == '0) return header + (int'(prefix[16:7]) + 3) / 4;
    return header + int'(prefix[25:20]);
  endfunction

  // sequence, replay, ack and nak tracking of one good flit
  function automatic void link_view(input byte unsigned flit[256]);
    logic [31:0] header = {flit[3], flit[2], flit[1], flit[0]};
    int seq = int'(header[11:2]);
    int nak_id = int'(header[24:23]);
    bit replayed = 0;
    last_ack = int'(header[21:12]);
    if (header[22] && nak_id != last_nak_id) nak_events++;
    if (header[22]) last_nak_id = nak_id;
    if (header[1:0] != FLIT_DATA) return;
    if (newest_seq < 0 || (!in_replay && seq == (newest_seq + 1) % 1024)) begin
      if (newest_seq == 1023 && seq == 0) wraps++;
      newest_seq = seq;
    end else begin
      if (seq != (last_seq + 1) % 1024) begin
        if (in_replay) nested_replays++;
        if (seq > newest_seq) wrap_replays++;
        replays++;
        in_replay = 1;
        replay_start_time = $time;
      end
      replayed = 1;
      if (seq == newest_seq) in_replay = 0;
    end
    last_seq = seq;
    parse_segments(flit, seq, replayed);
  endfunction

  // an idle flit fits several maps, so a flit that fails the current map tries all others
  function automatic void check_flit();
    byte unsigned flit[256];
    bit good = 0;
    if (spare_for != MapUnknown) begin
      assemble(spare_for, flit);
      good = crc_good(flit);
    end
    for (int spare = NoSpare; spare < DataLanes && !good; spare++) begin
      assemble(spare, flit);
      if (crc_good(flit)) begin
        good = 1;
        spare_for = spare;
      end
    end
    if (!good) begin
      flits_bad++;
      tb_error($sformatf("die %0d transmitter: flit with a bad CRC on the lanes", DIE));
      if (flits_bad <= 2)
        for (int beat = 0; beat < FlitBeats; beat++)
        for (int l = 0; l < NumLanes; l++)
        $display("  word %0d lane %0d %08h valid %0d", beat, l, words[beat][l], tx_valid[l]);
      return;
    end
    good_flit = flit;
    ->flit_good;
    case (flit[0][1:0])
      FLIT_NOP: begin
        flits_nop++;
        link_view(flit);
      end
      FLIT_DATA: begin
        flits_data++;
        link_view(flit);
      end
      FLIT_IDLE: begin
        bit clean = ({flit[15], flit[14], flit[13], flit[12]} == IdleCrc) && flit[0] == 8'h02;
        for (int i = 1; i < 256; i++) if ((i < 12 || i > 15) && flit[i] != 8'h00) clean = 0;
        if (!clean) tb_error($sformatf("die %0d transmitter: malformed idle flit", DIE));
        flits_idle++;
      end
      default:   tb_error($sformatf("die %0d transmitter: reserved flit kind", DIE));
    endcase
  endfunction

  // frames flits after the start-of-data ordered set, reframes on every retrain
  always @(posedge clk) begin
    if (lanes_with(MarkerA) > DataLanes / 2) begin
      state = MON_INFO;
    end else begin
      case (state)
        MON_INFO: begin
          info_word = tx_data[1];
          state = (info_word[31:18] == InfoTag) ? MON_MARKER_B : MON_HUNT;
        end
        MON_MARKER_B: state = (lanes_with(MarkerB) > DataLanes / 2) ? MON_COMPLEMENT : MON_HUNT;
        MON_COMPLEMENT: begin
          state = MON_HUNT;
          if (tx_data[1] == ~info_word && info_word[7:5] == StateSod) begin
            state = MON_FLITS;
            word_index = 0;
            spare_for = MapUnknown;
            trainings++;
            $display("%0t die %0d transmitter starts flits, decision for the far transmitter %05h",
                     $time, DIE, info_word[17:9]);
          end
        end
        MON_FLITS: begin
          if (valid_lanes() < DataLanes) begin
            state = MON_HUNT;
          end else begin
            words[word_index] = tx_data;
            if (word_index == 0) first_word();
            word_index++;
            if (word_index == FlitBeats) begin
              word_index = 0;
              check_flit();
            end
          end
        end
        default: ;
      endcase
    end
  end

  function automatic void report();
    $display("die %0d lanes: %0d trainings, flits data %0d nop %0d idle %0d bad %0d, spare for %0d",
             DIE, trainings, flits_data, flits_nop, flits_idle, flits_bad, spare_for);
    if (flits_data + flits_nop + flits_idle == 0)
      tb_error($sformatf("die %0d lanes: the monitor framed no flit", DIE));
  endfunction

endmodule
