// Additive lane keystream, x^25 + x^12 + x^5 + x + 1, 64 bits per word.
// The transmitter and the receive aligner both use this module, one instance per lane number.
module um_scrambler
  import um_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic restart,
    // Seeds the keystream at a restart
    input logic [1:0] lane_number,
    output logic [LANE_WIDTH-1:0] keystream
);

  localparam int unsigned EXPANDED_BITS = LANE_WIDTH + SCRAMBLER_DEGREE;

  // Bits k[n .. n+88] from the 25 bits k[n .. n+24]
  function automatic logic [EXPANDED_BITS-1:0] expand(input logic [SCRAMBLER_DEGREE-1:0] start);
    logic [EXPANDED_BITS-1:0] bits;
    bits = '0;
    bits[SCRAMBLER_DEGREE-1:0] = start;
    for (int n = SCRAMBLER_DEGREE; n < EXPANDED_BITS; n++) begin
      bits[n] = bits[n-13] ^ bits[n-20] ^ bits[n-24] ^ bits[n-25];
    end
    return bits;
  endfunction

  logic [SCRAMBLER_DEGREE-1:0] seed;
  logic [SCRAMBLER_DEGREE-1:0] state;
  logic [   EXPANDED_BITS-1:0] expanded;

  assign seed      = SCRAMBLER_SEED_BASE ^ {1'b0, lane_number, 22'd0};
  assign expanded  = expand(state);
  assign keystream = expanded[LANE_WIDTH-1:0];

  // The state always belongs to the word in flight, so a restart loads the seed for the next one
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= seed;
    end else if (restart) begin
      state <= seed;
    end else begin
      state <= expanded[EXPANDED_BITS-1:LANE_WIDTH];
    end
  end

endmodule
