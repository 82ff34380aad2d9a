// Testbench probe on the receive checker to hold buffer and hold buffer to unpacker interfaces
module um_hold_probe
  import um_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Flits written by the receive checker
    input logic write_valid,
    input logic write_first,
    input logic [SEQ_WIDTH-1:0] write_seq,

    // Flits released to the unpacker
    input logic release_valid,
    input logic release_ready,
    input logic release_first,
    input logic release_last,
    input logic [BEAT_WIDTH-1:0] release_data,

    output logic [SEQ_WIDTH:0] occupancy,
    output logic release_start,
    output logic [BEAT_WIDTH-1:0] release_beat
);

  // A flit counts from its first written beat to its last released beat. It is keyed by
  // sequence number, so a flit written twice counts once.
  logic [SEQ_SPACE-1:0] present;
  logic [SEQ_WIDTH-1:0] release_seq;
  logic [SEQ_WIDTH-1:0] first_seq;
  logic written;
  logic released;

  assign first_seq = release_data[SEQ_WIDTH-1:0];
  assign written = write_valid && write_first && !present[write_seq];
  assign released = release_valid && release_ready && release_last && present[release_seq];
  assign release_start = release_valid && release_ready && release_first;
  assign release_beat = release_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      present <= '0;
      release_seq <= '0;
      occupancy <= '0;
    end else begin
      if (release_start) release_seq <= first_seq;
      if (written) present[write_seq] <= 1'b1;
      if (released) present[release_seq] <= 1'b0;
      occupancy <= occupancy + (SEQ_WIDTH + 1)'(written) - (SEQ_WIDTH + 1)'(released);
    end
  end

endmodule
