// Check bits of the (72,64) Hsiao SECDED code
module um_secded_encode
  import um_secded_pkg::*;
(
    input  logic [ SECDED_DATA_WIDTH-1:0] data,
    output logic [SECDED_CHECK_WIDTH-1:0] check
);

  always_comb begin
    check = '0;
    for (int unsigned bit_index = 0; bit_index < SECDED_DATA_WIDTH; bit_index++) begin
      if (data[bit_index]) begin
        check = check ^ SECDED_COLUMNS[bit_index];
      end
    end
  end

endmodule
