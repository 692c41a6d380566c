module lbn_lane_align
  import lbn_pkg::*;
  import lbn_phy_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               hunt,
    input  logic [SetIdxW-1:0] phase,
    input  logic               lane_valid,
    input  logic [  LaneW-1:0] lane_word,
    output logic [  LaneW-1:0] aligned_word,
    output logic               locked,
    output logic [SetIdxW-1:0] marker_phase
);

  localparam int OffsetW = 5;
  localparam int ConfirmMarkers = 4;
  localparam int ConfirmW = 3;

  typedef enum logic [1:0] {
    AL_SEEK   = 2'd0,
    AL_VERIFY = 2'd1,
    AL_LOCKED = 2'd2
  } align_state_e;

  // two-word window, bit 0 of the older word first on the wire
  logic [  LaneW-1:0] word_q;
  logic [  LaneW-1:0] prev_q;
  logic [2*LaneW-1:0] window;

  always_ff @(posedge clk) begin
    word_q <= lane_word;
    prev_q <= word_q;
  end

  assign window = {word_q, prev_q};

  // marker a at every offset at once
  logic [  LaneW-1:0] match_a;
  logic               seen_a;
  logic [OffsetW-1:0] seen_offset;

  always_comb begin
    seen_a      = 1'b0;
    seen_offset = '0;
    for (int o = 0; o < LaneW; o++) begin
      match_a[o] = (window[o+:LaneW] == TrainMarkerA);
    end
    for (int o = LaneW - 1; o >= 0; o--) begin
      if (match_a[o]) begin
        seen_a      = 1'b1;
        seen_offset = OffsetW'(o);
      end
    end
  end

  // hunt: a marker then three more at the same offset, b and a alternating
  align_state_e                state_q;
  logic         [ OffsetW-1:0] offset_q;
  logic         [ SetIdxW-1:0] marker_phase_q;
  logic         [ConfirmW-1:0] confirm_q;
  logic         [   LaneW-1:0] extract;
  logic         [ SetIdxW-1:0] since_marker;
  logic                        expect_word;
  logic                        expect_hit;

  assign extract = window[{1'b0, offset_q}+:LaneW];
  assign since_marker = phase - marker_phase_q;
  assign expect_word = (since_marker == 2'd0) || (since_marker == 2'd2);
  assign expect_hit   = (since_marker == 2'd0) ? (extract == TrainMarkerA)
                                               : (extract == TrainMarkerB);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= AL_SEEK;
      offset_q       <= '0;
      marker_phase_q <= '0;
      confirm_q      <= '0;
    end else if (!hunt) begin
      state_q <= AL_SEEK;
    end else begin
      case (state_q)
        AL_SEEK: begin
          if (seen_a && lane_valid) begin
            state_q        <= AL_VERIFY;
            offset_q       <= seen_offset;
            marker_phase_q <= phase;
            confirm_q      <= '0;
          end
        end
        AL_VERIFY: begin
          if (!lane_valid) begin
            state_q <= AL_SEEK;
          end else if (expect_word) begin
            if (!expect_hit) begin
              state_q <= AL_SEEK;
            end else if (confirm_q == ConfirmW'(ConfirmMarkers - 1)) begin
              state_q <= AL_LOCKED;
            end else begin
              confirm_q <= confirm_q + 1'b1;
            end
          end
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    aligned_word <= extract;
  end

  assign locked       = (state_q == AL_LOCKED);
  assign marker_phase = marker_phase_q;

endmodule
