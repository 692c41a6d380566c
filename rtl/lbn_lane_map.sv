module lbn_lane_map
  import lbn_pkg::*;
  import lbn_phy_pkg::*;
#(
    parameter bit TO_PHYSICAL = 1'b0
) (
    input  lane_map_t                           map,
    input  logic      [NumLanes-1:0][LaneW-1:0] in_words,
    output logic      [NumLanes-1:0][LaneW-1:0] out_words
);

  localparam int HalfLanes = DataLanes / 2;

  if (TO_PHYSICAL) begin : g_to_physical

    // logical lane words onto physical lanes, the spare lane left for parity
    always_comb begin
      out_words = '0;
      for (int p = 0; p < NumLanes; p++) begin
        if (map.width_x8) begin
          if (!map.x8_upper && p < HalfLanes) begin
            out_words[p] = in_words[p];
          end else if (map.x8_upper && p >= HalfLanes && p < DataLanes) begin
            out_words[p] = in_words[p-HalfLanes];
          end
        end else if (map.spare_used) begin
          if (p < 32'(map.spare_for)) begin
            out_words[p] = in_words[p];
          end else if (p > 32'(map.spare_for)) begin
            out_words[p] = in_words[p-1];
          end
        end else if (p < DataLanes) begin
          out_words[p] = in_words[p];
        end
      end
    end

  end else begin : g_to_logical

    // physical lane words back to logical lanes 0 to 15
    always_comb begin
      out_words = '0;
      for (int i = 0; i < DataLanes; i++) begin
        if (map.width_x8) begin
          if (i < HalfLanes) begin
            out_words[i] = map.x8_upper ? in_words[i+HalfLanes] : in_words[i];
          end
        end else if (map.spare_used && i >= 32'(map.spare_for)) begin
          out_words[i] = in_words[i+1];
        end else begin
          out_words[i] = in_words[i];
        end
      end
    end

  end

endmodule
