// Triplicated register with a majority vote
module um_vote_reg #(
    parameter int unsigned             WIDTH       = 1,
    parameter logic        [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             load,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q
);

  logic [WIDTH-1:0] copy0_q;
  logic [WIDTH-1:0] copy1_q;
  logic [WIDTH-1:0] copy2_q;
  logic [WIDTH-1:0] next;

  assign q    = (copy0_q & copy1_q) | (copy0_q & copy2_q) | (copy1_q & copy2_q);
  assign next = load ? d : q;

  // Three copies
  // Each copy takes the vote back when it is not loaded, so a single upset is gone after one
  // cycle. Synthesis would merge the copies into one flop, so make synth marks them keep.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy0_q <= RESET_VALUE;
      copy1_q <= RESET_VALUE;
      copy2_q <= RESET_VALUE;
    end else begin
      copy0_q <= next;
      copy1_q <= next;
      copy2_q <= next;
    end
  end

endmodule
