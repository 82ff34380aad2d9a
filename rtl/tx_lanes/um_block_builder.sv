// Alignment block of one transmit lane: marker, lane number, parameters and CRC-8
module um_block_builder
  import um_pkg::*;
(
    input logic [1:0] lane_number,
    input param_block_t local_param,
    output logic [LANE_WIDTH-1:0] block
);

  align_block_t fields;
  logic [7:0] crc;
  // Reserved parameter bits are sent as zero
  logic unused_reserved;

  assign unused_reserved = ^local_param.reserved;

  always_comb begin
    fields              = '0;
    fields.marker       = BLOCK_MARKER;
    fields.lane_number  = lane_number;
    fields.state        = local_param.state;
    fields.ready        = local_param.ready;
    fields.lane_good    = local_param.lane_good;
    fields.expected_seq = local_param.expected_seq;
    fields.session      = local_param.session;
  end

  um_block_crc8 u_crc8 (
      .data(fields[55:0]),
      .crc
  );

  always_comb begin
    block = fields;
    block[63:56] = crc;
  end

endmodule
