// Two-port RAM wrapper with SECDED check bits per 64-bit group.
// Each group of write_data gets eight check bits from um_secded_encode, which are written
// beside it in a check RAM of their own, so the macro build tiles data and check bits alike
// (one 256x32 macro holds the check bits of 256 data bits). The read side decodes every group
// after the RAM's read data, and READ_STAGE = 1 puts a register between the RAM and the decode.
module um_ram_2p_ecc
  import um_secded_pkg::*;
#(
    parameter int unsigned WORDS = 256,
    parameter int unsigned WIDTH = 64,
    parameter int unsigned READ_STAGE = 0,
    localparam int unsigned ADDRESS_WIDTH = (WORDS > 1) ? $clog2(WORDS) : 1,
    localparam int unsigned GROUPS = WIDTH / SECDED_DATA_WIDTH
) (
    input  logic                     clk,
    input  logic                     write_enable,
    input  logic [ADDRESS_WIDTH-1:0] write_address,
    input  logic [        WIDTH-1:0] write_data,
    input  logic [        WIDTH-1:0] write_mask,
    input  logic                     read_enable,
    input  logic [ADDRESS_WIDTH-1:0] read_address,
    output logic [        WIDTH-1:0] read_data,
    output logic [       GROUPS-1:0] read_corrected,
    output logic [       GROUPS-1:0] read_uncorrectable
);

  // read_data and the flags follow a read enable by 1 + READ_STAGE cycles and hold until the
  // next read lands. The flags of a group whose word was never written are meaningless. The
  // write mask must be all ones or all zeros within each group, because a partial group write
  // would need a read-modify-write that we do not do. A corrected word is not written back.

  localparam int unsigned CHECK_BITS = GROUPS * SECDED_CHECK_WIDTH;
  localparam int unsigned CHECK_SLICE = 32;
  localparam int unsigned CHECK_STORE_WIDTH = (CHECK_BITS + CHECK_SLICE - 1) / CHECK_SLICE
      * CHECK_SLICE;

  if (WIDTH % SECDED_DATA_WIDTH != 0 || WIDTH == 0) begin : g_bad_width
    $error("um_ram_2p_ecc: WIDTH=%0d is not a multiple of %0d", WIDTH, SECDED_DATA_WIDTH);
  end
  if (READ_STAGE > 1) begin : g_bad_stage
    $error("um_ram_2p_ecc: READ_STAGE=%0d, only 0 and 1 exist", READ_STAGE);
  end

  logic [CHECK_STORE_WIDTH-1:0] write_check;
  logic [CHECK_STORE_WIDTH-1:0] write_check_mask;
  logic [            WIDTH-1:0] stored_data;
  // Check slices above CHECK_BITS stay unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CHECK_STORE_WIDTH-1:0] stored_check;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [            WIDTH-1:0] decode_data;
  logic [       CHECK_BITS-1:0] decode_check;

  // Encode
  for (genvar group = 0; group < GROUPS; group++) begin : g_encode
    um_secded_encode u_encode (
        .data (write_data[group*SECDED_DATA_WIDTH+:SECDED_DATA_WIDTH]),
        .check(write_check[group*SECDED_CHECK_WIDTH+:SECDED_CHECK_WIDTH])
    );

    assign write_check_mask[group*SECDED_CHECK_WIDTH+:SECDED_CHECK_WIDTH] = {
      SECDED_CHECK_WIDTH{write_mask[group*SECDED_DATA_WIDTH]}
    };
  end

  if (CHECK_STORE_WIDTH > CHECK_BITS) begin : g_check_padding
    assign write_check[CHECK_STORE_WIDTH-1:CHECK_BITS] = '0;
    assign write_check_mask[CHECK_STORE_WIDTH-1:CHECK_BITS] = '0;
  end

  // Store
  um_ram_2p #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_data (
      .clk,
      .write_enable,
      .write_address,
      .write_data,
      .write_mask,
      .read_enable,
      .read_address,
      .read_data(stored_data)
  );

  um_ram_2p #(
      .WORDS(WORDS),
      .WIDTH(CHECK_STORE_WIDTH)
  ) u_check (
      .clk,
      .write_enable,
      .write_address,
      .write_data(write_check),
      .write_mask(write_check_mask),
      .read_enable,
      .read_address,
      .read_data (stored_check)
  );

  // Read stage
  // The stage takes the RAM's words ahead of the decode, because the macros' read access
  // leaves too little of the period at the slow corner for the decode as well. It loads in
  // every cycle and needs no enable, because the RAM's read data holds between reads.
  if (READ_STAGE == 1) begin : g_stage
    always_ff @(posedge clk) begin
      decode_data  <= stored_data;
      decode_check <= stored_check[CHECK_BITS-1:0];
    end
  end else begin : g_direct
    assign decode_data  = stored_data;
    assign decode_check = stored_check[CHECK_BITS-1:0];
  end

  // Decode
  for (genvar group = 0; group < GROUPS; group++) begin : g_decode
    um_secded_decode u_decode (
        .data(decode_data[group*SECDED_DATA_WIDTH+:SECDED_DATA_WIDTH]),
        .check(decode_check[group*SECDED_CHECK_WIDTH+:SECDED_CHECK_WIDTH]),
        .corrected_data(read_data[group*SECDED_DATA_WIDTH+:SECDED_DATA_WIDTH]),
        .single_error(read_corrected[group]),
        .double_error(read_uncorrectable[group])
    );
  end

endmodule
