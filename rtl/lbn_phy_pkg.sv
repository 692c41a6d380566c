package lbn_phy_pkg;

  import lbn_pkg::*;

  // training ordered set, four words per lane: marker a, info, marker b, ~info
  localparam int SetIdxW = 2;
  localparam logic [LaneW-1:0] TrainMarkerA = 32'h24ED_E6A4;
  localparam logic [LaneW-1:0] TrainMarkerB = 32'h8A6A_63EC;
  localparam int TrainTagW = 14;
  localparam logic [TrainTagW-1:0] TrainTag = 14'h0789;

  // receiver windows, in word clocks
  localparam int HuntWords = 128;
  localparam int LaneCheckWords = 256;
  localparam int LaneErrLimit = 4;
  localparam int ParityWindowWords = 4096;
  localparam int ParityErrLimit = 16;

  // zlib crc32 of the 252 crc bytes of an idle flit (byte 0 = 8'h02, the rest zero)
  localparam logic [31:0] IdleFlitCrc = 32'hA190_A937;

  typedef enum logic [2:0] {
    TS_HUNT    = 3'd0,
    TS_DECIDED = 3'd1,
    TS_READY   = 3'd2,
    TS_SOD     = 3'd3
  } train_state_e;

  typedef enum logic [1:0] {
    RX_IDLE = 2'd0,
    RX_HUNT = 2'd1,
    RX_DATA = 2'd2
  } rx_cmd_e;

  typedef struct packed {
    logic                width_x8;
    logic                x8_upper;
    logic                spare_used;
    logic [LaneIdxW-1:0] spare_for;
  } lane_map_t;

  typedef struct packed {
    logic      valid;
    lane_map_t map;
  } lane_decision_t;

  // fields a transmitter advertises in every info word
  typedef struct packed {
    lane_decision_t decision;
    logic           fresh;
    train_state_e   state;
  } train_adv_t;

  typedef struct packed {
    logic [TrainTagW-1:0] tag;
    train_adv_t           adv;
    logic [LaneIdxW-1:0]  lane;
  } train_info_t;

  // core to both word domains, fields settle one cycle before req toggles, fresh is a level
  typedef struct packed {
    logic           req;
    logic           rx_snap_ack;
    logic           tx_data;
    train_state_e   tx_state;
    logic           fresh;
    lane_decision_t decision;
    lane_map_t      tx_map;
    rx_cmd_e        rx_cmd;
    lane_map_t      rx_map;
    logic           rx_parity_check;
  } ptx_ctrl_t;

  // transmit word domain to core, independent levels
  typedef struct packed {
    logic ctrl_ack;
    logic sending;
  } ptx_stat_t;

  // receive word domain snapshot, held until the core returns snap_req
  typedef struct packed {
    logic                              ctrl_ack;
    logic                              receiving;
    logic                              train_seen;
    logic                              lane_lost;
    logic                              parity_excess;
    logic                              check_done;
    logic [NumLanes-1:0]               lane_good;
    logic                              far_valid;
    train_adv_t                        far_adv;
    logic [NumLanes-1:0][LaneErrW-1:0] lane_err;
  } prx_snap_t;

  typedef struct packed {
    logic      snap_req;
    prx_snap_t snap;
  } prx_stat_t;

  // physical lanes carrying flit words under a map, the spare included when substituted
  function automatic logic [NumLanes-1:0] data_lanes_of(input lane_map_t map);
    logic [NumLanes-1:0] lanes;
    if (map.width_x8) begin
      lanes = map.x8_upper ? NumLanes'(17'h0_FF00) : NumLanes'(17'h0_00FF);
    end else begin
      lanes = NumLanes'(17'h0_FFFF);
      if (map.spare_used && map.spare_for < LaneIdxW'(DataLanes)) begin
        lanes[map.spare_for] = 1'b0;
        lanes[SpareLane]     = 1'b1;
      end
    end
    return lanes;
  endfunction

  localparam int LaneCountW = LaneIdxW + 1;

  function automatic logic [LaneCountW-1:0] count_lanes(input logic [NumLanes-1:0] lanes);
    logic [LaneCountW-1:0] total;
    total = '0;
    for (int l = 0; l < NumLanes; l++) begin
      total = total + LaneCountW'(lanes[l]);
    end
    return total;
  endfunction

  // more than half of the voters
  function automatic logic majority(input logic [NumLanes-1:0] votes,
                                    input logic [NumLanes-1:0] voters);
    return {1'b0, count_lanes(votes)} > ({1'b0, count_lanes(voters)} >> 1);
  endfunction

  // spare lane bits of one data lane: {odd bits, even bits}
  function automatic logic [1:0] lane_parity(input logic [LaneW-1:0] word);
    return {^(word & 32'hAAAA_AAAA), ^(word & 32'h5555_5555)};
  endfunction

endpackage
