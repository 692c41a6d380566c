module lbn_phy_rx_watch
  import lbn_pkg::*;
  import lbn_phy_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 framing,
    input  logic                                 idle,
    input  lane_map_t                            map,
    input  logic                                 parity_check,
    input  logic      [ NumLanes-1:0]            lane_valid,
    input  logic      [ NumLanes-1:0][LaneW-1:0] lane_words,
    output logic      [DataLanes-1:0]            parity_err,
    output logic                                 parity_excess,
    output logic                                 lane_lost,
    output logic                                 train_seen
);

  localparam int ParityTimerW = $clog2(ParityWindowWords);
  localparam int ParityErrW = $clog2(ParityErrLimit + 1);

  logic [NumLanes-1:0] used_lanes;
  logic [NumLanes-1:0] watched_lanes;
  logic                spare_parity;

  assign used_lanes   = data_lanes_of(map);
  assign spare_parity = parity_check && !map.spare_used;

  always_comb begin
    watched_lanes = used_lanes;
    watched_lanes[SpareLane] = watched_lanes[SpareLane] || spare_parity;
    for (int p = 0; p < DataLanes; p++) begin
      parity_err[p] = framing && spare_parity && used_lanes[p] &&
          (lane_parity(lane_words[p]) != lane_words[SpareLane][2*p+:2]);
    end
  end

  // parity errors per lane over a fixed window
  logic [ParityTimerW-1:0]                 parity_timer_q;
  logic [   DataLanes-1:0][ParityErrW-1:0] parity_count_q;
  logic                                    parity_excess_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_timer_q  <= '0;
      parity_count_q  <= '0;
      parity_excess_q <= 1'b0;
    end else if (!framing) begin
      parity_timer_q <= '0;
      parity_count_q <= '0;
      if (idle) begin
        parity_excess_q <= 1'b0;
      end
    end else begin
      parity_timer_q <= parity_timer_q + 1'b1;
      for (int p = 0; p < DataLanes; p++) begin
        if (parity_timer_q == '1) begin
          parity_count_q[p] <= '0;
        end else if (parity_err[p] && parity_count_q[p] != ParityErrW'(ParityErrLimit)) begin
          parity_count_q[p] <= parity_count_q[p] + 1'b1;
        end
        if (parity_count_q[p] == ParityErrW'(ParityErrLimit)) begin
          parity_excess_q <= 1'b1;
        end
      end
    end
  end

  // lost lane valid
  logic lane_lost_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_lost_q <= 1'b0;
    end else if (idle) begin
      lane_lost_q <= 1'b0;
    end else if (framing && |(watched_lanes & ~lane_valid)) begin
      lane_lost_q <= 1'b1;
    end
  end

  // far training sets: marker a, marker b two words later, marker a again
  logic [NumLanes-1:0] marker_a_lanes;
  logic [NumLanes-1:0] marker_b_lanes;
  logic                marker_a_seen;
  logic                marker_b_seen;
  logic [         3:0] marker_a_hist_q;
  logic [         1:0] marker_b_hist_q;
  logic                train_seen_q;

  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      marker_a_lanes[l] = used_lanes[l] && (lane_words[l] == TrainMarkerA);
      marker_b_lanes[l] = used_lanes[l] && (lane_words[l] == TrainMarkerB);
    end
  end

  assign marker_a_seen = majority(marker_a_lanes, used_lanes);
  assign marker_b_seen = majority(marker_b_lanes, used_lanes);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marker_a_hist_q <= '0;
      marker_b_hist_q <= '0;
      train_seen_q    <= 1'b0;
    end else if (!framing) begin
      marker_a_hist_q <= '0;
      marker_b_hist_q <= '0;
      if (idle) begin
        train_seen_q <= 1'b0;
      end
    end else begin
      marker_a_hist_q <= {marker_a_hist_q[2:0], marker_a_seen};
      marker_b_hist_q <= {marker_b_hist_q[0], marker_b_seen};
      if (marker_a_seen && marker_b_hist_q[1] && marker_a_hist_q[3]) begin
        train_seen_q <= 1'b1;
      end
    end
  end

  assign parity_excess = parity_excess_q;
  assign lane_lost     = lane_lost_q;
  assign train_seen    = train_seen_q;

endmodule
