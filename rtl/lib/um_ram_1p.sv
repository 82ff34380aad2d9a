// Single-port RAM wrapper with per-bit write mask and one-cycle read latency
module um_ram_1p #(
    parameter int unsigned WORDS = 256,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned ADDRESS_WIDTH = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic                     clk,
    input  logic                     enable,
    input  logic                     write_enable,
    input  logic [ADDRESS_WIDTH-1:0] address,
    input  logic [        WIDTH-1:0] write_data,
    input  logic [        WIDTH-1:0] write_mask,
    output logic [        WIDTH-1:0] read_data
);

  // An access with enable high either writes the masked bits (write_enable
  // high) or reads the word into read_data on the next edge. A write does not
  // change read_data, and read_data holds its value until the next read.

`ifdef UM_SRAM_MACROS

  localparam int unsigned MACRO_WORDS = 256;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned MACRO_COUNT = WIDTH / MACRO_WIDTH;

  if (WORDS == MACRO_WORDS && WIDTH % MACRO_WIDTH == 0) begin : g_macros
    logic read_enable;

    assign read_enable = enable & ~write_enable;

    for (genvar slice = 0; slice < MACRO_COUNT; slice++) begin : g_slice
      RM_IHPSG13_1P_256x64_c2_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(enable),
          .A_WEN(write_enable),
          .A_REN(read_enable),
          .A_ADDR(address),
          .A_DIN(write_data[slice*MACRO_WIDTH+:MACRO_WIDTH]),
          .A_DLY(1'b1),
          .A_DOUT(read_data[slice*MACRO_WIDTH+:MACRO_WIDTH]),
          .A_BM(write_mask[slice*MACRO_WIDTH+:MACRO_WIDTH]),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN('0),
          .A_BIST_BM('0)
      );
    end
  end else begin : g_unsupported
    $error("um_ram_1p: no SRAM macro tiling for WORDS=%0d WIDTH=%0d", WORDS, WIDTH);
  end

`else

  logic [WIDTH-1:0] memory[WORDS];

  always_ff @(posedge clk) begin
    if (enable && write_enable) begin
      memory[address] <= (memory[address] & ~write_mask) | (write_data & write_mask);
    end
  end

  always_ff @(posedge clk) begin
    if (enable && !write_enable) begin
      read_data <= memory[address];
    end
  end

`endif

endmodule
