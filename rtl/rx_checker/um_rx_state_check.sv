// Receive state cross-check. The receiver rules and the hold buffer each keep their own view of
// the window, E and the held numbers here and R and the stored slots there, and an upset in
// either can leave a flit acknowledged that will never be released. Every cycle we check that
// R <= E <= H within one window and that the stored slots are exactly those from R up to E plus
// the held ones, leaving out the slot being written. A disagreement is kept as a fault until the
// session ends.
module um_rx_state_check
  import um_pkg::*;
  import um_rx_check_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    session_end,
    input  logic                    skip,
    input  logic    [SEQ_WIDTH-1:0] expected_seq,
    input  logic    [SEQ_WIDTH-1:0] highest_seq,
    input  window_t                 held,
    input  logic    [SEQ_WIDTH-1:0] release_seq,
    input  window_t                 slot_valid,
    input  logic                    release_active,
    input  logic                    write_busy,
    input  slot_t                   write_slot,
    output logic                    fault
);

  localparam logic [SEQ_WIDTH-1:0] WINDOW_SEQ = SEQ_WIDTH'(WINDOW);

  logic    [SEQ_WIDTH-1:0] behind;
  logic    [SEQ_WIDTH-1:0] ahead;
  window_t                 accepted;
  window_t                 present;
  window_t                 settled;
  window_t                 disagree;
  logic                    mismatch;

  // Window order
  assign behind = expected_seq - release_seq;
  assign ahead = highest_seq - expected_seq;

  // Slots as each side sees them
  assign accepted = window_range(slot_t'(release_seq), length_t'(behind));
  assign present = slot_valid | (release_active ? slot_bit(slot_t'(release_seq)) : '0);
  assign settled = write_busy ? ~slot_bit(write_slot) : '1;
  assign disagree = (present ^ (accepted | held)) & settled;

  assign mismatch = behind > WINDOW_SEQ || ahead > WINDOW_SEQ || disagree != '0;

  always_ff @(posedge clk) begin
    if (!rst_n || session_end) begin
      fault <= 1'b0;
    end else if (mismatch && !skip) begin
      fault <= 1'b1;
    end
  end

endmodule
