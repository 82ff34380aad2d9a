// Width and lane sets from the two advertised receive masks. The width is
// the narrower of the two masks' widths, and each direction takes its lanes
// at that width from the mask of its own receiver, so both ends agree.
module um_lane_choice
  import um_pkg::*;
(
    input logic [NUM_LANES-1:0] own_mask,
    input logic [NUM_LANES-1:0] far_mask,

    output link_width_e                 width,
    output lane_map_t                   tx_lanes,
    output lane_map_t                   rx_lanes,
    output logic        [NUM_LANES-1:0] tx_active,
    output logic        [NUM_LANES-1:0] rx_active
);

  function automatic link_width_e mask_width(input logic [NUM_LANES-1:0] mask);
    if (&mask) begin
      return WIDTH_X4;
    end
    if ((&mask[1:0]) || (&mask[3:2])) begin
      return WIDTH_X2;
    end
    if (|mask) begin
      return WIDTH_X1;
    end
    return WIDTH_NONE;
  endfunction

  // Slots ascend by lane. Unused slots read lane 0.
  function automatic lane_map_t lanes_at(input logic [NUM_LANES-1:0] mask,
                                         input link_width_e link_width);
    lane_map_t map;
    map = '0;
    map.width = link_width;
    case (link_width)
      WIDTH_X4: begin
        for (int slot = 0; slot < NUM_LANES; slot++) begin
          map.lane[slot] = 2'(slot);
        end
      end
      WIDTH_X2: begin
        if (&mask[1:0]) begin
          map.lane[0] = 2'd0;
          map.lane[1] = 2'd1;
        end else begin
          map.lane[0] = 2'd2;
          map.lane[1] = 2'd3;
        end
      end
      WIDTH_X1: begin
        casez (mask)
          4'b???1: map.lane[0] = 2'd0;
          4'b??10: map.lane[0] = 2'd1;
          4'b?100: map.lane[0] = 2'd2;
          default: map.lane[0] = 2'd3;
        endcase
      end
      default: map.width = WIDTH_NONE;
    endcase
    return map;
  endfunction

  function automatic logic [NUM_LANES-1:0] map_lanes(input lane_map_t map);
    logic [NUM_LANES-1:0] lanes;
    lanes = '0;
    case (map.width)
      WIDTH_X4: lanes = '1;
      WIDTH_X2: begin
        lanes[map.lane[0]] = 1'b1;
        lanes[map.lane[1]] = 1'b1;
      end
      WIDTH_X1: lanes[map.lane[0]] = 1'b1;
      default:  lanes = '0;
    endcase
    return lanes;
  endfunction

  link_width_e own_width;
  link_width_e far_width;

  always_comb begin
    own_width = mask_width(own_mask);
    far_width = mask_width(far_mask);
    width = (own_width < far_width) ? own_width : far_width;
    tx_lanes = lanes_at(far_mask, width);
    rx_lanes = lanes_at(own_mask, width);
    tx_active = map_lanes(tx_lanes);
    rx_active = map_lanes(rx_lanes);
  end

endmodule
