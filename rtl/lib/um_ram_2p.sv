// Two-port RAM wrapper, one write port and one read port on one clock
module um_ram_2p #(
    parameter int unsigned WORDS = 256,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned ADDRESS_WIDTH = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic                     clk,
    input  logic                     write_enable,
    input  logic [ADDRESS_WIDTH-1:0] write_address,
    input  logic [        WIDTH-1:0] write_data,
    input  logic [        WIDTH-1:0] write_mask,
    input  logic                     read_enable,
    input  logic [ADDRESS_WIDTH-1:0] read_address,
    output logic [        WIDTH-1:0] read_data
);

  // read_data follows a read enable by one cycle and holds until the next
  // read. A read of the address written in the same cycle returns the old
  // word in the model. The macro datasheet gives no conflict handling between
  // its ports, so the model's old-data result is the only behaviour users may
  // rely on and nothing about write-through is assumed.

`ifdef UM_SRAM_MACROS

  localparam int unsigned MACRO_WORDS = 256;
  localparam int unsigned MACRO_WIDTH = 32;
  localparam int unsigned MACRO_COUNT = WIDTH / MACRO_WIDTH;

  if (WORDS == MACRO_WORDS && WIDTH % MACRO_WIDTH == 0) begin : g_macros
    for (genvar slice = 0; slice < MACRO_COUNT; slice++) begin : g_slice
      // Port A writes, port B reads. Both *_DLY inputs must be tied high.
      RM_IHPSG13_2P_256x32_c2_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(write_enable),
          .A_WEN(write_enable),
          .A_REN(1'b0),
          .A_ADDR(write_address),
          .A_DIN(write_data[slice*MACRO_WIDTH+:MACRO_WIDTH]),
          .A_DLY(1'b1),
          // Port A only writes, so its read data is left open
          /* verilator lint_off PINCONNECTEMPTY */
          .A_DOUT(),
          /* verilator lint_on PINCONNECTEMPTY */
          .A_BM(write_mask[slice*MACRO_WIDTH+:MACRO_WIDTH]),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN('0),
          .A_BIST_BM('0),
          .B_CLK(clk),
          .B_MEN(read_enable),
          .B_WEN(1'b0),
          .B_REN(read_enable),
          .B_ADDR(read_address),
          .B_DIN('0),
          .B_DLY(1'b1),
          .B_DOUT(read_data[slice*MACRO_WIDTH+:MACRO_WIDTH]),
          .B_BM('0),
          .B_BIST_CLK(1'b0),
          .B_BIST_EN(1'b0),
          .B_BIST_MEN(1'b0),
          .B_BIST_WEN(1'b0),
          .B_BIST_REN(1'b0),
          .B_BIST_ADDR('0),
          .B_BIST_DIN('0),
          .B_BIST_BM('0)
      );
    end
  end else begin : g_unsupported
    $error("um_ram_2p: no SRAM macro tiling for WORDS=%0d WIDTH=%0d", WORDS, WIDTH);
  end

`else

  logic [WIDTH-1:0] memory[WORDS];

  always_ff @(posedge clk) begin
    if (write_enable) begin
      memory[write_address] <= (memory[write_address] & ~write_mask) | (write_data & write_mask);
    end
  end

  always_ff @(posedge clk) begin
    if (read_enable) begin
      read_data <= memory[read_address];
    end
  end

`endif

endmodule
