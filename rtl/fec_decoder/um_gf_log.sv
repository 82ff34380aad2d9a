// GF(2^8) logarithm ROM with a constant exponent offset
//
// The table is built at elaboration by a constant function from the field polynomial, so no
// generated file is involved. The output is (log(value) + OFFSET) mod 255. A zero input has no
// logarithm and reads zero, so callers qualify it with their own zero flag.
module um_gf_log
  import um_pkg::*;
#(
    parameter int unsigned OFFSET = 0
) (
    input  logic [7:0] value,
    output logic [7:0] log_value
);

  localparam int unsigned FIELD_ORDER = 255;

  typedef logic [255:0][7:0] log_table_t;

  function automatic log_table_t build_log_table();
    log_table_t table_value;
    logic [7:0] power;
    table_value = '0;
    power = 8'd1;
    for (int unsigned exponent = 0; exponent < FIELD_ORDER; exponent++) begin
      table_value[power] = 8'((exponent + OFFSET) % FIELD_ORDER);
      power = {power[6:0], 1'b0} ^ (power[7] ? GF_POLY[7:0] : 8'd0);
    end
    return table_value;
  endfunction

  localparam log_table_t LOG_TABLE = build_log_table();

  assign log_value = LOG_TABLE[value];

endmodule
