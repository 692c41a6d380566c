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
      FLIT_NOP:  flits_nop++;
      FLIT_DATA: flits_data++;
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
