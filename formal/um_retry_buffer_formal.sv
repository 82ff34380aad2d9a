// Proof top for the retry store alone. The replay controller is replaced by a window model
// that allows what the controller proof shows it does: A moves forward inside the window, N
// steps after each whole flit, both return to zero at a session end, and an offer lies in
// A..N-1.
module um_retry_buffer_formal
  import um_pkg::*;
#(
    parameter int unsigned SEQ_BITS = 4,
    parameter int unsigned RETRY_FLITS = 4,
    parameter int unsigned FLIT_BEATS = 2,
    parameter logic [BEAT_WIDTH-1:0] DATA_MASK = '1,
    parameter int unsigned CRC_DELAY = 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  write_valid,
    input logic                  write_first,
    input logic                  write_last,
    input logic [BEAT_WIDTH-1:0] write_data,
    input logic [          63:0] write_crc,
    input logic                  replay_pending,
    input logic [  SEQ_BITS-1:0] replay_seq,
    input logic                  replay_start,
    input logic                  replay_beat_ready,
    input logic [  SEQ_BITS-1:0] free_count,
    input logic                  session_end,
    input logic [  SEQ_BITS-1:0] track_choice
);

  localparam logic [SEQ_BITS-1:0] DEPTH = SEQ_BITS'(RETRY_FLITS);

  logic                  replay_beat_valid;
  logic [BEAT_WIDTH-1:0] replay_beat_data;
  logic                  replay_beat_last;
  logic                  slot_busy;
  logic                  full;
  logic [ CRC_DELAY-1:0] crc_due;
  logic                  write_crc_valid;

  // CRC of every written flit, CRC_DELAY cycles after its last beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      crc_due <= '0;
    end else begin
      crc_due <= CRC_DELAY'({crc_due, write_valid & write_last});
    end
  end

  assign write_crc_valid = crc_due[CRC_DELAY-1];

  // Window model
  logic [SEQ_BITS-1:0] oldest;
  logic [SEQ_BITS-1:0] next;
  logic [SEQ_BITS-1:0] window;
  logic [SEQ_BITS-1:0] freed;
  logic                write_open;
  logic                write_abandoned;

  assign window = next - oldest;
  assign freed  = (free_count <= window) ? free_count : window;
  assign full   = window == DEPTH || slot_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      oldest          <= '0;
      next            <= '0;
      write_open      <= 1'b0;
      write_abandoned <= 1'b0;
    end else begin
      if (session_end) begin
        oldest <= '0;
        next   <= '0;
      end else begin
        oldest <= oldest + freed;
        if (write_valid && write_last && !write_abandoned) begin
          next <= next + 1'b1;
        end
      end
      if (write_valid) begin
        write_open <= !write_last;
      end
      if (write_valid && write_last) begin
        write_abandoned <= 1'b0;
      end else if (session_end && (write_open || (write_valid && write_first))) begin
        write_abandoned <= 1'b1;
      end
    end
  end

  um_retry_buffer #(
      .SEQ_BITS(SEQ_BITS),
      .RETRY_FLITS(RETRY_FLITS),
      .FLIT_BEATS(FLIT_BEATS)
  ) u_dut (
      .clk,
      .rst_n,
      .write_valid,
      .write_first,
      .write_data,
      .next_seq(next),
      .write_crc_valid,
      .write_crc,
      .replay_pending,
      .replay_seq,
      .replay_start,
      .replay_beat_valid,
      .replay_beat_ready,
      .replay_beat_data,
      .replay_beat_last,
      .slot_busy
  );

  // The controller's offer lies inside the window (proved there as offer_inside_window)
  env_offer_inside_window :
  assume property (@(posedge clk) !rst_n || !replay_pending || (replay_seq - oldest) < window);

  um_replay_props #(
      .SEQ_BITS(SEQ_BITS),
      .RETRY_FLITS(RETRY_FLITS),
      .FLIT_BEATS(FLIT_BEATS),
      .CHECK_CONTROL(1'b0),
      .CHECK_DATA(1'b1),
      .CHECK_PROGRESS(1'b0),
      .CHECK_LEMMAS(1'b1),
      .WINDOW_MODEL(1'b1),
      .DATA_MASK(DATA_MASK)
  ) u_props (
      .clk,
      .rst_n,
      .write_valid,
      .write_first,
      .write_last,
      .write_data,
      .write_crc_valid,
      .write_crc,
      .next_seq(next),
      .full,
      .replay_pending,
      .replay_seq,
      .replay_start,
      .replay_beat_valid,
      .replay_beat_ready,
      .replay_beat_data,
      .replay_beat_last,
      .outstanding(7'(window)),
      .lc_valid(1'b0),
      .lc_kind(LC_NONE),
      .lc_seq('0),
      .link_up(1'b0),
      .far_expected_seq('0),
      .retrain(1'b0),
      .session_end,
      .timer_expired(1'b0),
      .track_choice,
      .controller_goback_active(1'b0),
      .controller_goback_next('0),
      .controller_goback_from('0),
      .controller_write_open(write_open),
      .controller_write_abandoned(write_abandoned),
      .offer_valid(1'b0),
      .offer_seq('0),
      .offer_goback(1'b0),
      .stored_count('0),
      .freed('0),
      .stored_write(1'b0),
      .buffer_write_seq(u_dut.write_seq),
      .buffer_write_beat(u_dut.write_beat),
      .buffer_stream_active(u_dut.stream_active),
      .buffer_stream_beat(u_dut.stream_beat)
  );

  // Where the followed flit's words are, for the induction of the replayed data
  um_retry_data_lemmas #(
      .SEQ_BITS(SEQ_BITS),
      .RETRY_FLITS(RETRY_FLITS),
      .FLIT_BEATS(FLIT_BEATS),
      .DATA_MASK(DATA_MASK)
  ) u_data_lemmas (
      .clk,
      .rst_n,
      .oldest_seq(oldest),
      .next_seq(next),
      .window_count(window),
      .write_open(u_props.write_open),
      .track_seq(u_props.track_seq),
      .track_writing(u_props.track_writing),
      .track_complete(u_props.track_complete),
      .track_crc_due(u_props.track_crc_due),
      .track_streamed(u_props.track_streamed),
      .stream_crc_due(u_props.stream_crc_due),
      .track_data(u_props.track_data),
      .stream_expect(u_props.stream_expect),
      .write_seq(u_dut.write_seq),
      .even_beat(u_dut.even_beat),
      .tail_push(u_dut.tail_push),
      .tail_valid(u_dut.tail_valid),
      .tail_crc_in(u_dut.tail_crc_in),
      .tail_address(u_dut.tail_address),
      .tail_data(u_dut.tail_data),
      .memory(u_dut.u_ram.u_data.memory),
      .stored_data(u_dut.u_ram.stored_data),
      .ram_read_data(u_dut.ram_read_data),
      .ring_data(u_dut.ring_data),
      .ring_filled(u_dut.ring_filled),
      .ring_head(u_dut.ring_head),
      .stream_active(u_dut.stream_active),
      .stream_seq(u_dut.stream_seq),
      .stream_issued(u_dut.stream_issued),
      .prefetch_seq(u_dut.prefetch_seq),
      .prefetch_issued(u_dut.prefetch_issued),
      .issued_valid(u_dut.issued_valid),
      .issued_prefetch(u_dut.issued_prefetch),
      .arriving_valid(u_dut.arriving_valid),
      .arriving_prefetch(u_dut.arriving_prefetch)
  );

`ifdef UM_FORMAL
  // No RAM upset
  // The proof script cuts the decode out of the wrapper, and its output is taken here as the
  // stored word in the followed bits, as a store without upsets returns it. The read stage, the
  // ring and the bypass stay in the proof, and the correction is left to the unit tests.
  env_read_clean :
  assume property (@(posedge clk)
      !rst_n || !u_dut.issued_valid
      || ((u_dut.u_ram.decoded_data ^ u_dut.u_ram.stored_data) & {2{DATA_MASK}}) == '0);
`endif

endmodule
