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

  logic [WIDTH-1:0] base;
  logic [  WIDTH:0] sum;

  // A clear in the cycle of an increment keeps the increment
  always_comb begin
    base = clear ? '0 : value;
    sum  = {1'b0, base} + (WIDTH + 1)'(amount);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      value <= '0;
    end else if (sum[WIDTH]) begin
      value <= '1;
    end else begin
      value <= sum[WIDTH-1:0];
    end
  end

endmodule
