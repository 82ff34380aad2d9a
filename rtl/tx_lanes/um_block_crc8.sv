// CRC-8 (0x07, init zero) of an alignment block, bit 55 first.
// Shared by the block builder and the receive lane lock.
module um_block_crc8
  import um_pkg::*;
(
    input  logic [55:0] data,
    output logic [ 7:0] crc
);

  always_comb begin
    logic feedback;
    crc = '0;
    for (int i = 55; i >= 0; i--) begin
      feedback = crc[7] ^ data[i];
      crc = {crc[6:0], 1'b0};
      if (feedback) begin
        crc = crc ^ BLOCK_CRC8_POLY;
      end
    end
  end

endmodule
