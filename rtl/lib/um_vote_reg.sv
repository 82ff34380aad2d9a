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

  logic [WIDTH-1:0] copy_q[3];
  logic [WIDTH-1:0] vote;

  assign vote = (copy_q[0] & copy_q[1]) | (copy_q[0] & copy_q[2]) | (copy_q[1] & copy_q[2]);
  assign q    = vote;

  // Three copies
  // Each copy takes the vote back when it is not loaded, so a single upset is gone after one
  // cycle. The keep stops synthesis from merging the copies into one flop.
  for (genvar index = 0; index < 3; index++) begin : g_copy
    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        copy_q[index] <= RESET_VALUE;
      end else begin
        copy_q[index] <= load ? d : vote;
      end
    end
  end

endmodule
