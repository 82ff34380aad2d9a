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

  logic [WIDTH-1:0] copies[3];
  logic [WIDTH-1:0] vote;

  assign vote = (copies[0] & copies[1]) | (copies[0] & copies[2]) | (copies[1] & copies[2]);
  assign q    = vote;

  // Three copies
  // Each copy takes the vote back when it is not loaded, so a single upset is gone after one
  // cycle. Each copy is its own signal with a keep on its flops. Held in one unpacked array,
  // Yosys turned the copies into a memory and merged them back into one register.
  for (genvar index = 0; index < 3; index++) begin : g_copy
    logic [WIDTH-1:0] copy_q;

    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        copy_q <= RESET_VALUE;
      end else begin
        copy_q <= load ? d : vote;
      end
    end

    assign copies[index] = copy_q;
  end

endmodule
