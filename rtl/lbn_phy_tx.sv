module lbn_phy_tx
  import lbn_pkg::*;
  import lbn_phy_pkg::*;
#(
    parameter bit LANE_REPAIR_EN = LaneRepairEnDefault
) (
    input  logic                                clk,
    input  logic                                rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // receive fields of the shared control are for the receive domain
    input  ptx_ctrl_t                           tc_ptx_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    output ptx_stat_t                           ptx_tc_stat,
    input  logic                                fifo_ptx_valid,
    output logic                                ptx_fifo_ready,
    input  logic      [   BeatW-1:0]            fifo_ptx_beat,
    input  logic      [BeatIdxW-1:0]            fifo_ptx_beat_idx,
    input  logic                                fifo_ptx_flit_avail,
    output logic      [NumLanes-1:0][LaneW-1:0] phy_tx_data,
    output logic      [NumLanes-1:0]            phy_tx_valid
);

  localparam int HalfLanes = DataLanes / 2;
  localparam int FlitWordW = 3;
  localparam logic [FlitWordW-1:0] LastWordX16 = 3'd3;
  localparam logic [FlitWordW-1:0] LastWordX8 = 3'd7;
  localparam logic [SetIdxW-1:0] LastSetWord = 2'd3;

  typedef enum logic [1:0] {
    TX_TRAIN = 2'd0,
    TX_SOD   = 2'd1,
    TX_DATA  = 2'd2
  } tx_mode_e;

  // control from the core, taken when the synchronized request moves
  logic                 ctrl_req_s;
  logic                 ctrl_ack_q;
  logic                 ctrl_data_q;
  train_state_e         ctrl_state_q;
  lane_decision_t       ctrl_decision_q;
  lane_map_t            ctrl_map_q;
  logic                 armed_q;
  lane_map_t            map_q;
  lane_map_t            map;
  logic                 fresh_s;
  logic           [2:0] warm_q;
  logic                 warm;
  logic                 ctrl_take;

  lbn_sync_bit u_req_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (tc_ptx_ctrl.req),
      .q    (ctrl_req_s)
  );

  lbn_sync_bit u_fresh_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (tc_ptx_ctrl.fresh),
      .q    (fresh_s)
  );

  // The synchronizers show the core only from the second edge after reset, so
  // the lanes stay invalid until then. A command found pending at that point
  // was issued before this reset and is acknowledged without being taken.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      warm_q <= '0;
    end else begin
      warm_q <= {warm_q[1:0], 1'b1};
    end
  end

  assign warm      = warm_q[1];
  assign ctrl_take = (ctrl_req_s != ctrl_ack_q) && warm_q[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_ack_q <= 1'b0;
    end else if (ctrl_req_s != ctrl_ack_q) begin
      ctrl_ack_q <= ctrl_req_s;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_data_q     <= 1'b0;
      ctrl_state_q    <= TS_HUNT;
      ctrl_decision_q <= '0;
      ctrl_map_q      <= '0;
    end else if (ctrl_take) begin
      ctrl_data_q     <= tc_ptx_ctrl.tx_data;
      ctrl_state_q    <= tc_ptx_ctrl.tx_state;
      ctrl_decision_q <= tc_ptx_ctrl.decision;
      ctrl_map_q      <= tc_ptx_ctrl.tx_map;
    end
  end

  // After a reset of this domain alone the core may still be asking for data.
  // Flits start only after a training command has been taken since reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
    end else if (ctrl_take && !tc_ptx_ctrl.tx_data) begin
      armed_q <= 1'b1;
    end
  end

  // mode and word counters
  tx_mode_e                 mode_q;
  logic     [  SetIdxW-1:0] set_word_q;
  logic     [FlitWordW-1:0] flit_word_q;
  logic                     flit_real_q;
  logic     [FlitWordW-1:0] last_word;
  logic                     flit_start;
  logic                     flit_take;
  logic                     flit_real;
  logic                     flit_end;

  // A retrain can move the map while a flit is on the lanes, so the map of
  // word 0 is kept to the end of the flit.
  always_comb begin
    map = ((mode_q == TX_DATA) && (flit_word_q != '0)) ? map_q : ctrl_map_q;
    if (!LANE_REPAIR_EN) begin
      map = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_q <= '0;
    end else begin
      map_q <= map;
    end
  end

  assign last_word  = map.width_x8 ? LastWordX8 : LastWordX16;
  assign flit_start = (mode_q == TX_DATA) && (flit_word_q == '0);
  assign flit_take  = fifo_ptx_flit_avail && fifo_ptx_valid && (fifo_ptx_beat_idx == '0);
  assign flit_real  = flit_start ? flit_take : flit_real_q;
  assign flit_end   = (mode_q == TX_DATA) && (flit_word_q == last_word);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q      <= TX_TRAIN;
      set_word_q  <= '0;
      flit_word_q <= '0;
      flit_real_q <= 1'b0;
    end else begin
      case (mode_q)
        TX_TRAIN: begin
          set_word_q <= set_word_q + SetIdxW'(warm);
          if (set_word_q == LastSetWord && ctrl_data_q && armed_q) begin
            mode_q <= TX_SOD;
          end
        end
        TX_SOD: begin
          set_word_q <= set_word_q + 1'b1;
          if (set_word_q == LastSetWord) begin
            mode_q      <= TX_DATA;
            flit_word_q <= '0;
          end
        end
        default: begin
          flit_real_q <= flit_real;
          if (flit_end) begin
            flit_word_q <= '0;
            if (!ctrl_data_q) begin
              mode_q     <= TX_TRAIN;
              set_word_q <= '0;
            end
          end else begin
            flit_word_q <= flit_word_q + 1'b1;
          end
        end
      endcase
    end
  end

  // beat selection
  logic      [BeatIdxW-1:0]            beat_idx;
  logic                                beat_half;
  logic                                beat_ok;
  flit_hdr_t                           idle_hdr;
  logic      [   BeatW-1:0]            beat;
  logic      [NumLanes-1:0][LaneW-1:0] logical_words;
  logic      [NumLanes-1:0][LaneW-1:0] lane_words;

  assign beat_idx  = map.width_x8 ? flit_word_q[2:1] : flit_word_q[1:0];
  assign beat_half = map.width_x8 && flit_word_q[0];
  assign beat_ok   = flit_real && fifo_ptx_valid && (fifo_ptx_beat_idx == beat_idx);

  always_comb begin
    idle_hdr      = '0;
    idle_hdr.kind = FLIT_IDLE;
    idle_hdr.crc  = IdleFlitCrc;
  end

  always_comb begin
    beat = '0;
    if (beat_ok) begin
      beat = fifo_ptx_beat;
    end else if (!flit_real && beat_idx == '0) begin
      beat[SlotW-1:0] = idle_hdr;
    end
  end

  // A beat that went missing mid-flit (the fifo was reset) goes out as zeros,
  // so the far crc check drops the flit.
  always_comb begin
    if (mode_q != TX_DATA) begin
      ptx_fifo_ready = fifo_ptx_valid;
    end else begin
      ptx_fifo_ready = beat_ok && (!map.width_x8 || beat_half);
    end
  end

  // striping
  always_comb begin
    logical_words = '0;
    for (int l = 0; l < DataLanes; l++) begin
      if (!map.width_x8) begin
        logical_words[l] = beat[LaneW*l+:LaneW];
      end else if (l < HalfLanes) begin
        logical_words[l] = beat_half ? beat[LaneW*(l+HalfLanes)+:LaneW] : beat[LaneW*l+:LaneW];
      end
    end
  end

  lbn_lane_map #(
      .TO_PHYSICAL(1'b1)
  ) u_lane_map (
      .map      (map),
      .in_words (logical_words),
      .out_words(lane_words)
  );

  // training words
  function automatic logic [LaneW-1:0] train_word(input logic [SetIdxW-1:0] set_word,
                                                  input train_info_t info);
    case (set_word)
      2'd0:    return TrainMarkerA;
      2'd1:    return info;
      2'd2:    return TrainMarkerB;
      default: return ~info;
    endcase
  endfunction

  // advertisement held from word 0 to the end of the set
  train_adv_t                 set_adv_q;
  train_info_t [NumLanes-1:0] info;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_adv_q <= '0;
    end else if (mode_q != TX_DATA && set_word_q == '0) begin
      set_adv_q.decision <= ctrl_decision_q;
      set_adv_q.fresh    <= fresh_s;
      set_adv_q.state    <= (mode_q == TX_SOD) ? TS_SOD : ctrl_state_q;
    end
  end

  always_comb begin
    for (int p = 0; p < NumLanes; p++) begin
      info[p].tag  = TrainTag;
      info[p].adv  = set_adv_q;
      info[p].lane = LaneIdxW'(p);
    end
  end

  // output words and spare parity
  logic [NumLanes-1:0][LaneW-1:0] tx_data_d;
  logic [NumLanes-1:0]            tx_valid_d;

  always_comb begin
    tx_data_d = lane_words;
    tx_valid_d = data_lanes_of(map);
    tx_valid_d[SpareLane] = 1'b1;
    if (mode_q != TX_DATA) begin
      tx_valid_d = {NumLanes{warm}};
      for (int p = 0; p < NumLanes; p++) begin
        tx_data_d[p] = train_word(set_word_q, info[p]);
      end
    end else if (!map.spare_used) begin
      for (int p = 0; p < DataLanes; p++) begin
        tx_data_d[SpareLane][2*p]   = ^(lane_words[p] & 32'h5555_5555);
        tx_data_d[SpareLane][2*p+1] = ^(lane_words[p] & 32'hAAAA_AAAA);
      end
    end
  end

  always_ff @(posedge clk) begin
    phy_tx_data <= tx_data_d;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phy_tx_valid <= '0;
    end else begin
      phy_tx_valid <= tx_valid_d;
    end
  end

  assign ptx_tc_stat.ctrl_ack = ctrl_ack_q;
  assign ptx_tc_stat.sending  = (mode_q == TX_DATA);

endmodule
