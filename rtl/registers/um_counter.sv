// Saturating statistics counter, cleared by a register write
module um_counter #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned AMOUNT_WIDTH = 1
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    clear,
    input  logic [AMOUNT_WIDTH-1:0] amount,
    output logic [       WIDTH-1:0] value
);

  logic [WIDTH:0] sum;

  assign sum = {1'b0, value} + (WIDTH + 1)'(amount);

  // A clear in the cycle of an increment keeps the increment. The clear selects after the adder,
  // which keeps the register write decode off the carry chain.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      value <= '0;
    end else if (clear) begin
      value <= WIDTH'(amount);
    end else if (sum[WIDTH]) begin
      value <= '1;
    end else begin
      value <= sum[WIDTH-1:0];
    end
  end

endmodule
