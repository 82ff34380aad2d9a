// Single-error locator and value of one codeword
//
// The first stage, loaded with the final syndromes, registers the error value S0, the logarithms of S0 and S1 and their zero
// flags. The second stage, combinational from those registers, takes the codeword index of the
// error as (log S0 - log S1 + LENGTH - 1) mod 255, which is LENGTH - 1 - degree. The offset is
// folded into the log table of S0, so one subtraction is left for this stage.
module um_rs_locator
  import um_pkg::*;
#(
    parameter int unsigned CODEWORD = 0
) (
    input  logic       clk,
    input  logic       syndrome_valid,
    input  logic [7:0] syndrome_s0,
    input  logic [7:0] syndrome_s1,
    output logic       error_fixed,
    output logic       error_uncorrectable,
    output logic [7:0] error_index,
    output logic [7:0] error_position,
    output logic [7:0] error_value
);

  localparam int unsigned LENGTH = (FLIT_BYTES - CODEWORD + FEC_CODEWORDS - 1) / FEC_CODEWORDS;
  localparam logic [7:0] LAST_INDEX = 8'(LENGTH - 1);

  logic [7:0] log_s0_offset;
  logic [7:0] log_s1;
  logic       s0_zero;
  logic       s1_zero;
  logic [7:0] held_log_s0_offset;
  logic [7:0] held_log_s1;
  logic [7:0] held_s0;
  logic [8:0] index_difference;
  logic [7:0] index;
  logic       index_inside;
  logic       error_seen;

  // Logarithms
  um_gf_log #(
      .OFFSET(LENGTH - 1)
  ) u_log_s0 (
      .value    (syndrome_s0),
      .log_value(log_s0_offset)
  );

  um_gf_log #(
      .OFFSET(0)
  ) u_log_s1 (
      .value    (syndrome_s1),
      .log_value(log_s1)
  );

  always_ff @(posedge clk) begin
    if (syndrome_valid) begin
      s0_zero <= syndrome_s0 == 8'd0;
      s1_zero <= syndrome_s1 == 8'd0;
      held_log_s0_offset <= log_s0_offset;
      held_log_s1 <= log_s1;
      held_s0 <= syndrome_s0;
    end
  end

  // Index modulo 255: a borrow wraps by adding 255, which is subtracting one modulo 256
  assign index_difference = {1'b0, held_log_s0_offset} - {1'b0, held_log_s1};
  assign index = index_difference[8] ? index_difference[7:0] - 8'd1 : index_difference[7:0];
  assign index_inside = index <= LAST_INDEX;

  assign error_seen = !s0_zero && !s1_zero;
  assign error_fixed = error_seen && index_inside;
  assign error_uncorrectable = (s0_zero != s1_zero) || (error_seen && !index_inside);
  assign error_index = index;
  assign error_position = error_fixed ? index + (index << 1) + 8'(CODEWORD) : 8'd0;
  assign error_value = error_fixed ? held_s0 : 8'd0;

endmodule
