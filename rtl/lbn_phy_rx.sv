module lbn_phy_rx
  import lbn_pkg::*;
  import lbn_phy_pkg::*;
#(
    parameter bit LANE_REPAIR_EN = LaneRepairEnDefault
) (
    input  logic                                clk,
    input  logic                                rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // transmit fields of the shared control are for the transmit domain
    input  ptx_ctrl_t                           tc_ptx_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    output prx_stat_t                           prx_tc_stat,
    input  logic      [NumLanes-1:0][LaneW-1:0] phy_rx_data,
    input  logic      [NumLanes-1:0]            phy_rx_valid,
    output logic                                prx_fifo_valid,
    input  logic                                fifo_prx_ready,
    output logic      [   BeatW-1:0]            prx_fifo_beat,
    output logic                                prx_fifo_crc_ok,
    input  logic                                fifo_prx_flit_space
);

  localparam int HalfLanes = DataLanes / 2;
  localparam int FlitWordW = 3;
  localparam int HuntTimerW = $clog2(HuntWords + 1);
  localparam int CheckTimerW = $clog2(LaneCheckWords + 1);
  localparam int CheckErrW = $clog2(LaneErrLimit + 1);
  localparam logic [FlitWordW-1:0] LastWordX16 = 3'd3;
  localparam logic [FlitWordW-1:0] LastWordX8 = 3'd7;
  localparam logic [LaneErrW-1:0] LaneErrMax = '1;

  typedef enum logic [2:0] {
    R_IDLE     = 3'd0,
    R_HUNT     = 3'd1,
    R_DESKEW   = 3'd2,
    R_CHECK    = 3'd3,
    R_DONE     = 3'd4,
    R_WAIT_SOD = 3'd5,
    R_FRAME    = 3'd6
  } rx_state_e;

  // control from the core
  logic      ctrl_req_s;
  logic      ctrl_ack_q;
  rx_cmd_e   cmd_q;
  lane_map_t ctrl_map_q;
  logic      parity_check_q;
  lane_map_t map;

  lbn_sync_bit u_req_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (tc_ptx_ctrl.req),
      .q    (ctrl_req_s)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_ack_q     <= 1'b0;
      cmd_q          <= RX_IDLE;
      ctrl_map_q     <= '0;
      parity_check_q <= 1'b0;
    end else if (ctrl_req_s != ctrl_ack_q) begin
      ctrl_ack_q     <= ctrl_req_s;
      cmd_q          <= tc_ptx_ctrl.rx_cmd;
      ctrl_map_q     <= tc_ptx_ctrl.rx_map;
      parity_check_q <= tc_ptx_ctrl.rx_parity_check;
    end
  end

  always_comb begin
    map = ctrl_map_q;
    if (!LANE_REPAIR_EN) begin
      map = '0;
    end
  end

  // per-lane alignment
  rx_state_e                             state_q;
  logic      [ SetIdxW-1:0]              phase_q;
  logic      [NumLanes-1:0]              valid_q;
  logic      [NumLanes-1:0][  LaneW-1:0] aligned;
  logic      [NumLanes-1:0]              locked;
  logic      [NumLanes-1:0][SetIdxW-1:0] marker_phase;
  logic                                  hunt;

  assign hunt = (state_q != R_IDLE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '0;
      valid_q <= '0;
    end else begin
      phase_q <= phase_q + 1'b1;
      valid_q <= phy_rx_valid;
    end
  end

  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    lbn_lane_align u_align (
        .clk         (clk),
        .rst_n       (rst_n),
        .hunt        (hunt),
        .phase       (phase_q),
        .lane_valid  (valid_q[l]),
        .lane_word   (phy_rx_data[l]),
        .aligned_word(aligned[l]),
        .locked      (locked[l]),
        .marker_phase(marker_phase[l])
    );
  end

  // deskew, lanes one word early wait in a second word register
  logic [NumLanes-1:0][     LaneW-1:0] aligned_prev_q;
  logic [NumLanes-1:0][     LaneW-1:0] deskewed;
  logic [NumLanes-1:0]                 skew_q;
  logic [NumLanes-1:0]                 in_range_q;
  logic [ SetIdxW-1:0]                 ref_phase_q;
  logic [ SetIdxW-1:0]                 set_word;
  logic [         3:0][LaneCountW-1:0] phase_count_q;
  logic                                deskew_step_q;

  always_ff @(posedge clk) begin
    aligned_prev_q <= aligned;
  end

  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      deskewed[l] = skew_q[l] ? aligned_prev_q[l] : aligned[l];
    end
  end

  // marker a reaches the deskewed words one cycle after the latest lane saw it
  assign set_word = phase_q - ref_phase_q - 1'b1;

  logic [SetIdxW-1:0] best_phase;

  always_comb begin
    logic [  LaneCountW:0] best_score;
    logic [  LaneCountW:0] score;
    logic [LaneCountW-1:0] best_early;
    best_phase = '0;
    best_score = '0;
    best_early = '0;
    for (int r = 0; r < 4; r++) begin
      score = {1'b0, phase_count_q[r]} + {1'b0, phase_count_q[SetIdxW'(r-1)]};
      if (score > best_score ||
          (score == best_score && phase_count_q[SetIdxW'(r-1)] < best_early)) begin
        best_phase = SetIdxW'(r);
        best_score = score;
        best_early = phase_count_q[SetIdxW'(r-1)];
      end
    end
  end

  logic [3:0][NumLanes-1:0] at_phase;

  always_comb begin
    for (int r = 0; r < 4; r++) begin
      for (int l = 0; l < NumLanes; l++) begin
        at_phase[r][l] = locked[l] && (marker_phase[l] == SetIdxW'(r));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_count_q <= '0;
      deskew_step_q <= 1'b0;
      ref_phase_q   <= '0;
      skew_q        <= '0;
      in_range_q    <= '0;
    end else if (state_q == R_DESKEW) begin
      deskew_step_q <= !deskew_step_q;
      if (!deskew_step_q) begin
        for (int r = 0; r < 4; r++) begin
          phase_count_q[r] <= count_lanes(at_phase[r]);
        end
      end else begin
        ref_phase_q <= best_phase;
        for (int l = 0; l < NumLanes; l++) begin
          in_range_q[l] <= locked[l] &&
              (marker_phase[l] == best_phase || marker_phase[l] == best_phase - 1'b1);
          skew_q[l] <= locked[l] && (marker_phase[l] == best_phase - 1'b1);
        end
      end
    end else if (state_q == R_IDLE) begin
      in_range_q <= '0;
      skew_q     <= '0;
    end
  end

  // training word checks on the deskewed lanes
  train_info_t [NumLanes-1:0] info_q;
  logic        [NumLanes-1:0] info_ok;
  logic        [NumLanes-1:0] word_err;

  always_ff @(posedge clk) begin
    if (set_word == 2'd1) begin
      info_q <= deskewed;
    end
  end

  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      info_ok[l] = (deskewed[l] == ~info_q[l]) && (info_q[l].tag == TrainTag) &&
          (info_q[l].lane == LaneIdxW'(l));
      case (set_word)
        2'd0:    word_err[l] = (deskewed[l] != TrainMarkerA);
        2'd1:    word_err[l] = 1'b0;
        2'd2:    word_err[l] = (deskewed[l] != TrainMarkerB);
        default: word_err[l] = !info_ok[l];
      endcase
      word_err[l] = word_err[l] || !valid_q[l];
    end
  end

  // lane check window
  logic                                  check_run_q;
  logic [CheckTimerW-1:0]                check_timer_q;
  logic [   NumLanes-1:0][CheckErrW-1:0] check_err_q;
  logic [   NumLanes-1:0]                lane_good_q;
  logic                                  check_done_q;
  logic                                  check_end;

  assign check_end = check_run_q && (check_timer_q == CheckTimerW'(LaneCheckWords - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_run_q   <= 1'b0;
      check_timer_q <= '0;
      check_err_q   <= '0;
      lane_good_q   <= '0;
      check_done_q  <= 1'b0;
    end else if (state_q != R_CHECK) begin
      check_run_q   <= 1'b0;
      check_timer_q <= '0;
      check_err_q   <= '0;
      if (state_q == R_IDLE) begin
        check_done_q <= 1'b0;
      end
    end else begin
      if (!check_run_q && set_word == 2'd0) begin
        check_run_q <= 1'b1;
      end
      if (check_run_q || set_word == 2'd0) begin
        check_timer_q <= check_timer_q + 1'b1;
        for (int l = 0; l < NumLanes; l++) begin
          if (word_err[l] && check_err_q[l] != CheckErrW'(LaneErrLimit)) begin
            check_err_q[l] <= check_err_q[l] + 1'b1;
          end
        end
      end
      if (check_end) begin
        for (int l = 0; l < NumLanes; l++) begin
          lane_good_q[l] <= in_range_q[l] && valid_q[l] &&
              (check_err_q[l] + CheckErrW'(word_err[l]) < CheckErrW'(LaneErrLimit));
        end
        check_done_q <= 1'b1;
      end
    end
  end

  // far advertisement, majority over lanes whose set checked out
  logic                      vote_run_q;
  logic       [NumLanes-1:0] vote_ok_q;
  logic       [NumLanes-1:0] vote_range_q;
  train_adv_t [NumLanes-1:0] vote_adv_q;
  logic                      far_valid_q;
  train_adv_t                far_adv_q;
  logic                      training;

  assign training = (state_q == R_CHECK) || (state_q == R_DONE) || (state_q == R_WAIT_SOD);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vote_run_q   <= 1'b0;
      vote_ok_q    <= '0;
      vote_range_q <= '0;
    end else begin
      vote_run_q   <= training && (set_word == 2'd3);
      vote_ok_q    <= info_ok & in_range_q;
      vote_range_q <= in_range_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < NumLanes; l++) begin
      vote_adv_q[l] <= info_q[l].adv;
    end
  end

  logic [$bits(train_adv_t)-1:0][NumLanes-1:0] vote_ones;

  always_comb begin
    for (int b = 0; b < $bits(train_adv_t); b++) begin
      for (int l = 0; l < NumLanes; l++) begin
        vote_ones[b][l] = vote_ok_q[l] && vote_adv_q[l][b];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_valid_q <= 1'b0;
      far_adv_q   <= '0;
    end else if (state_q == R_IDLE) begin
      far_valid_q <= 1'b0;
    end else if (vote_run_q && majority(vote_ok_q, vote_range_q)) begin
      far_valid_q <= 1'b1;
      for (int b = 0; b < $bits(train_adv_t); b++) begin
        far_adv_q[b] <= majority(vote_ones[b], vote_ok_q);
      end
    end
  end

  // start of data, majority of the lanes in the new map
  logic [NumLanes-1:0] used_lanes;
  logic [NumLanes-1:0] sod_lane;
  logic                sod_seen;

  assign used_lanes = data_lanes_of(map);

  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      sod_lane[l] = used_lanes[l] && info_ok[l] && (info_q[l].adv.state == TS_SOD);
    end
  end

  assign sod_seen = (set_word == 2'd3) && majority(sod_lane, used_lanes);

  // receive state
  logic [HuntTimerW-1:0] hunt_timer_q;
  logic [ FlitWordW-1:0] frame_word_q;
  logic [ FlitWordW-1:0] last_word;
  logic                  all_locked;

  assign last_word  = map.width_x8 ? LastWordX8 : LastWordX16;
  assign all_locked = &(locked | ~valid_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= R_IDLE;
      hunt_timer_q <= '0;
      frame_word_q <= '0;
    end else begin
      case (state_q)
        R_IDLE: begin
          hunt_timer_q <= '0;
          if (cmd_q == RX_HUNT) begin
            state_q <= R_HUNT;
          end
        end
        R_HUNT: begin
          if (|locked) begin
            hunt_timer_q <= hunt_timer_q + 1'b1;
          end
          if (cmd_q == RX_IDLE) begin
            state_q <= R_IDLE;
          end else if (|locked && (all_locked || hunt_timer_q == HuntTimerW'(HuntWords - 1))) begin
            state_q <= R_DESKEW;
          end
        end
        R_DESKEW: begin
          if (deskew_step_q) begin
            state_q <= R_CHECK;
          end
        end
        R_CHECK: begin
          if (cmd_q == RX_IDLE) begin
            state_q <= R_IDLE;
          end else if (check_end) begin
            state_q <= R_DONE;
          end
        end
        R_DONE: begin
          if (cmd_q == RX_IDLE) begin
            state_q <= R_IDLE;
          end else if (cmd_q == RX_DATA) begin
            state_q <= R_WAIT_SOD;
          end
        end
        R_WAIT_SOD: begin
          frame_word_q <= '0;
          if (cmd_q == RX_IDLE) begin
            state_q <= R_IDLE;
          end else if (cmd_q == RX_HUNT) begin
            state_q <= R_DONE;
          end else if (sod_seen) begin
            state_q <= R_FRAME;
          end
        end
        default: begin
          if (frame_word_q == last_word) begin
            frame_word_q <= '0;
            if (cmd_q != RX_DATA) begin
              state_q <= R_IDLE;
            end
          end else begin
            frame_word_q <= frame_word_q + 1'b1;
          end
        end
      endcase
    end
  end

  // lane map into logical lanes
  /* verilator lint_off UNUSEDSIGNAL */
  // the map leaves the spare position of its logical side empty
  logic [ NumLanes-1:0][LaneW-1:0] logical_words;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [DataLanes-1:0][LaneW-1:0] logical_q;
  logic                            word_valid_q;
  logic [FlitWordW-1:0]            word_idx_q;

  lbn_lane_map #(
      .TO_PHYSICAL(1'b0)
  ) u_lane_map (
      .map      (map),
      .in_words (deskewed),
      .out_words(logical_words)
  );

  always_ff @(posedge clk) begin
    logical_q <= logical_words[DataLanes-1:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid_q <= 1'b0;
      word_idx_q   <= '0;
    end else begin
      word_valid_q <= (state_q == R_FRAME);
      word_idx_q   <= frame_word_q;
    end
  end

  // beats, x8 pairs two word clocks
  logic [HalfLanes-1:0][LaneW-1:0] half_q;
  logic [    BeatW-1:0]            beat;
  logic                            beat_valid;
  logic [ BeatIdxW-1:0]            beat_idx;

  always_ff @(posedge clk) begin
    if (word_valid_q && !word_idx_q[0]) begin
      half_q <= logical_q[HalfLanes-1:0];
    end
  end

  always_comb begin
    if (map.width_x8) begin
      beat       = {logical_q[HalfLanes-1:0], half_q};
      beat_valid = word_valid_q && word_idx_q[0];
      beat_idx   = word_idx_q[2:1];
    end else begin
      beat       = logical_q[DataLanes-1:0];
      beat_valid = word_valid_q;
      beat_idx   = word_idx_q[1:0];
    end
  end

  // crc fold and fifo write, one cycle behind so the last beat carries the verdict
  logic                  crc_valid;
  logic      [     31:0] crc;
  logic      [     31:0] crc_rx_q;
  logic      [BeatW-1:0] beat_q;
  logic                  beat_valid_q;
  logic                  beat_keep_q;
  logic                  beat_first_q;
  logic                  flit_keep_q;
  logic                  flit_lost_q;
  logic                  beat_keep;
  /* verilator lint_off UNUSEDSIGNAL */
  // only the crc is read here
  flit_hdr_t             beat_hdr;
  /* verilator lint_on UNUSEDSIGNAL */

  lbn_crc32 u_crc32 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_valid),
      .in_first (beat_idx == '0),
      .in_data  (beat),
      .out_valid(crc_valid),
      .out_crc  (crc)
  );

  // Idle flits are written like any other. The link layer drops one only
  // when its crc is good, so a real flit with a corrupted kind is never lost.
  assign beat_hdr  = beat[SlotW-1:0];
  assign beat_keep = (beat_idx == '0) ? fifo_prx_flit_space : flit_keep_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
      beat_keep_q  <= 1'b0;
      beat_first_q <= 1'b0;
      flit_keep_q  <= 1'b0;
    end else begin
      beat_valid_q <= beat_valid;
      if (beat_valid) begin
        beat_keep_q  <= beat_keep;
        beat_first_q <= (beat_idx == '0);
        flit_keep_q  <= beat_keep;
      end
    end
  end

  // A core reset empties the fifo under a flit being written. The rest of
  // that flit is dropped so the fifo never holds a flit cut in two.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flit_lost_q <= 1'b0;
    end else if (beat_valid_q && beat_keep_q) begin
      if (beat_first_q) begin
        flit_lost_q <= !fifo_prx_ready;
      end else if (!fifo_prx_ready) begin
        flit_lost_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      beat_q <= beat;
      if (beat_idx == '0) begin
        crc_rx_q <= beat_hdr.crc;
      end
    end
  end

  assign prx_fifo_valid = beat_valid_q && beat_keep_q && fifo_prx_ready &&
      (beat_first_q || !flit_lost_q);
  assign prx_fifo_beat = beat_q;
  assign prx_fifo_crc_ok = crc_valid && (crc == crc_rx_q);

  // link watch while framing
  logic                 framing;
  logic [DataLanes-1:0] parity_err;
  logic                 parity_excess;
  logic                 lane_lost;
  logic                 train_seen;

  assign framing = (state_q == R_FRAME);

  lbn_phy_rx_watch u_watch (
      .clk          (clk),
      .rst_n        (rst_n),
      .framing      (framing),
      .idle         (state_q == R_IDLE),
      .map          (map),
      .parity_check (parity_check_q),
      .lane_valid   (valid_q),
      .lane_words   (deskewed),
      .parity_err   (parity_err),
      .parity_excess(parity_excess),
      .lane_lost    (lane_lost),
      .train_seen   (train_seen)
  );

  // running per-lane error counts
  logic [NumLanes-1:0][LaneErrW-1:0] lane_err_q;
  logic [NumLanes-1:0]               lane_hit;

  always_comb begin
    lane_hit = '0;
    for (int l = 0; l < NumLanes; l++) begin
      lane_hit[l] = state_q == R_CHECK && check_run_q && word_err[l];
    end
    if (framing) begin
      lane_hit[DataLanes-1:0] = lane_hit[DataLanes-1:0] | parity_err;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_err_q <= '0;
    end else begin
      for (int l = 0; l < NumLanes; l++) begin
        if (lane_hit[l] && lane_err_q[l] != LaneErrMax) begin
          lane_err_q[l] <= lane_err_q[l] + 1'b1;
        end
      end
    end
  end

  // The snapshot echoes a request only once the state has followed it. A flit
  // in progress holds the state for up to eight words, so the echo waits too.
  logic       ctrl_applied_q;
  logic [2:0] ctrl_ack_hist_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_applied_q  <= 1'b0;
      ctrl_ack_hist_q <= '0;
    end else begin
      if (state_q != R_FRAME || cmd_q == RX_DATA) begin
        ctrl_applied_q <= ctrl_ack_q;
      end
      ctrl_ack_hist_q <= {ctrl_ack_hist_q[1:0], ctrl_applied_q};
    end
  end

  // status snapshot, reloaded once the core has taken the last one
  logic      snap_ack_s;
  logic      snap_req_q;
  logic      snap_load_q;
  prx_snap_t snap_q;

  lbn_sync_bit u_snap_ack_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (tc_ptx_ctrl.rx_snap_ack),
      .q    (snap_ack_s)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_req_q  <= 1'b0;
      snap_load_q <= 1'b0;
      snap_q      <= '0;
    end else if (snap_load_q) begin
      snap_req_q  <= !snap_req_q;
      snap_load_q <= 1'b0;
    end else if (snap_ack_s == snap_req_q) begin
      snap_load_q          <= 1'b1;
      snap_q.ctrl_ack      <= ctrl_ack_hist_q[2];
      snap_q.receiving     <= framing;
      snap_q.train_seen    <= train_seen;
      snap_q.lane_lost     <= lane_lost;
      snap_q.parity_excess <= parity_excess;
      snap_q.check_done    <= check_done_q;
      snap_q.lane_good     <= lane_good_q;
      snap_q.far_valid     <= far_valid_q;
      snap_q.far_adv       <= far_adv_q;
      snap_q.lane_err      <= lane_err_q;
    end
  end

  assign prx_tc_stat.snap_req = snap_req_q;
  assign prx_tc_stat.snap     = snap_q;

endmodule
