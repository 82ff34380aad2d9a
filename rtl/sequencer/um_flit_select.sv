// Flit boundary decision and beat fetch of the transmit sequencer.
// We count the beats the distributor is still owed and predict, from the width of the
// slot on the lanes, the earliest cycle its next slot can start. The next flit is chosen
// DECISION_LEAD cycles before that, so replay offers and link control are sampled as late
// as the pipeline allows. The chosen flit is then fetched one beat per cycle from the replay
// stream, from the packer (written to the retry buffer on the way) or from the local
// idle and control generator. The owed count is set again whenever a first beat leaves
// and cleared whenever nothing is in flight, so an upset of the framing state costs at
// most a few slots, and a flush on retrain drops everything that has not been sent.
// Packer beats carry parity from the packer's ingress, which is checked on the beat
// that enters the CRC pipeline.
module um_flit_select
  import um_pkg::*;
(
    input logic clk,
    input logic rst_n,

          um_flit_if.sink       flit_in,
          um_retry_if.sequencer retry,
    input tx_mode_e             tx_mode,
    input link_width_e          tx_width,
    input logic                 flush,

    // Beats leaving on beat_out
    input logic beat_taken,
    input logic first_taken,
    input logic buffer_empty,

    // Entry stage, into the CRC pipeline
    output logic                  entry_valid,
    output logic                  entry_first,
    output logic [BEAT_WIDTH-1:0] entry_data,
    output logic                  parity_error,

    // Entry stage one cycle later, into the output buffer
    output logic                        beat_valid,
    output logic                        beat_first,
    output logic                        beat_last,
    output flit_type_e                  beat_type,
    output logic                        beat_replay,
    output logic       [BEAT_WIDTH-1:0] beat_data,

    // CRC of a packer flit is ready, to be stored in its retry slot
    output logic crc_store,

    // Drop the flit that was chosen but has not started
    output logic discard,

    // Beats still to enter the output buffer
    output logic fetching
);

  // Beat 0 is in the output buffer three cycles after the decision. The fourth cycle is
  // margin for one bubble in a replay stream, which the CRC of beat 7 would otherwise
  // turn into a hole at x4.
  localparam int unsigned DECISION_LEAD = 4;

  // Half a flit owed means the previous flit has started, so only the newest flit can
  // be waiting for its first beat to be taken
  localparam int unsigned OWED_LIMIT = BEATS_PER_FLIT / 2;
  localparam int unsigned OWED_WIDTH = 5;
  localparam int unsigned DUE_WIDTH = 7;
  localparam int unsigned LINK_CTRL_LOW = LINK_CTRL_BYTE * 8;
  localparam int unsigned LINK_CTRL_WIDTH = LINK_CTRL_BYTES * 8;
  localparam int unsigned TAIL_LOW = (CRC_BYTE % BEAT_BYTES) * 8;
  localparam int unsigned FEC_LOW = (FEC_BYTE % BEAT_BYTES) * 8;
  localparam logic [BEAT_INDEX_WIDTH-1:0] LAST_BEAT = BEAT_INDEX_WIDTH'(BEATS_PER_FLIT - 1);
  localparam logic [OWED_WIDTH-1:0] FLIT_BEATS = OWED_WIDTH'(BEATS_PER_FLIT);
  localparam int unsigned LINK_CTRL_GROUP = LINK_CTRL_LOW / PARITY_GROUP_WIDTH;
  localparam int unsigned LINK_CTRL_GROUPS = LINK_CTRL_WIDTH / PARITY_GROUP_WIDTH;
  localparam int unsigned TAIL_GROUP = TAIL_LOW / PARITY_GROUP_WIDTH;

  typedef enum logic [1:0] {
    SOURCE_LOCAL  = 2'd0,
    SOURCE_PACKER = 2'd1,
    SOURCE_REPLAY = 2'd2
  } source_e;

  // Framing fields that every source leaves zero, cleared here as well. A replay keeps the
  // CRC that its first transmission stored in the slot.
  function automatic logic [BEAT_WIDTH-1:0] clear_framing(
      input logic [BEAT_WIDTH-1:0] data, input logic first, input logic last, input logic keep_crc);
    logic [BEAT_WIDTH-1:0] cleared;
    cleared = data;
    if (first) begin
      cleared[LINK_CTRL_LOW+:LINK_CTRL_WIDTH] = '0;
    end
    if (last && keep_crc) begin
      cleared[BEAT_WIDTH-1:FEC_LOW] = '0;
    end else if (last) begin
      cleared[BEAT_WIDTH-1:TAIL_LOW] = '0;
    end
    return cleared;
  endfunction

  // Parity of the cleared fields, which the CRC never sees from the packer
  function automatic logic [BEAT_PARITY_WIDTH-1:0] clear_parity(
      input logic [BEAT_PARITY_WIDTH-1:0] parity, input logic first, input logic last);
    logic [BEAT_PARITY_WIDTH-1:0] cleared;
    cleared = parity;
    if (first) begin
      cleared[LINK_CTRL_GROUP+:LINK_CTRL_GROUPS] = '0;
    end
    if (last) begin
      cleared[BEAT_PARITY_WIDTH-1:TAIL_GROUP] = '0;
    end
    return cleared;
  endfunction

  // The staged beat belongs to a packer flit
  logic                                 beat_new;

  // Decision state
  logic         [       OWED_WIDTH-1:0] owed;
  logic         [       OWED_WIDTH-1:0] owed_next;
  logic         [        DUE_WIDTH-1:0] due;
  logic         [        DUE_WIDTH-1:0] due_next;
  logic         [        DUE_WIDTH-1:0] discard_cycles;
  logic         [                  1:0] pace_shift;
  logic         [                  1:0] slot_shift;
  logic                                 staged_valid;
  flit_type_e                           staged_type;
  logic                                 decide;
  logic                                 armed;
  logic                                 armed_on_replay;
  logic                                 window_open_next;
  logic                                 fetch_free_next;
  logic                                 replay_ends_next;
  logic                                 flits_mode;
  logic                                 packer_ready;
  logic                                 pick_replay;
  logic                                 pick_packer;
  source_e                              pick_source;
  flit_type_e                           pick_type;

  // Fetch state
  logic                                 fetch_active;
  source_e                              fetch_source;
  logic         [ BEAT_INDEX_WIDTH-1:0] fetch_count;
  logic                                 fetch_active_next;
  source_e                              fetch_source_next;
  logic         [ BEAT_INDEX_WIDTH-1:0] fetch_count_next;
  flit_type_e                           fetch_type;
  logic                                 fetch_new;
  logic                                 fetch_drop;
  logic                                 in_flight;
  logic                                 entry_last;
  logic                                 entry_drop;
  logic                                 source_valid;
  logic         [       BEAT_WIDTH-1:0] source_data;
  flit_header_t                         local_header;

  // Packer beats and retry writes
  logic                                 packer_active;
  logic         [ BEAT_INDEX_WIDTH-1:0] packer_count;
  logic         [ BEAT_INDEX_WIDTH-1:0] packer_index;
  logic                                 packer_start;
  logic                                 packer_take;
  logic         [       BEAT_WIDTH-1:0] packer_beat;
  logic         [BEAT_PARITY_WIDTH-1:0] packer_parity;
  logic                                 hold_valid;
  logic         [       BEAT_WIDTH-1:0] hold_data;
  logic         [BEAT_PARITY_WIDTH-1:0] hold_parity;

  // Registered entry
  logic                                 stage_valid;
  logic                                 stage_drop;
  logic                                 stage_newest;

  // Entry
  always_comb begin
    case (fetch_source)
      SOURCE_REPLAY: begin
        source_valid = retry.replay_beat_valid;
        source_data  = retry.replay_beat_data;
      end
      SOURCE_PACKER: begin
        source_valid = hold_valid;
        source_data  = hold_data;
      end
      default: begin
        source_valid = 1'b1;
        source_data  = '0;
        if (fetch_count == '0) begin
          source_data[$bits(flit_header_t)-1:0] = local_header;
        end
      end
    endcase
  end

  assign entry_valid = fetch_active & source_valid;
  assign entry_first = fetch_count == '0;
  assign entry_last = fetch_count == LAST_BEAT;
  assign entry_data = clear_framing(
      source_data, entry_first, entry_last, fetch_source == SOURCE_REPLAY
  );
  assign entry_drop = fetch_drop | discard | flush;

  // Parity check of packer beats on the CRC input
  assign parity_error = entry_valid & (fetch_source == SOURCE_PACKER) & (beat_parity(
      entry_data
  ) != hold_parity);
  assign retry.replay_beat_ready = rst_n & fetch_active & (fetch_source == SOURCE_REPLAY);

  // Boundary decision. The pace is that of the slot on the lanes, which keeps the width it
  // started with, so a wider link does not pull the next decision into a slower slot.
  always_comb begin
    case (tx_width)
      WIDTH_X4: pace_shift = 2'd0;
      WIDTH_X2: pace_shift = 2'd1;
      default:  pace_shift = 2'd2;
    endcase
    if (!first_taken) begin
      pace_shift = slot_shift;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_shift <= '0;
    end else if (first_taken) begin
      slot_shift <= pace_shift;
    end
  end

  // The decision is set up a cycle ahead in two flops, one for a free fetch and one for a
  // fetch that waits only for the last beat of a replay. The replay valid is applied last,
  // because it arrives late and would otherwise reach the packer and retry ports through
  // the whole fetch logic. Every register that a decision loads is reset, so the reset
  // term is left to the two port strobes below.
  assign decide = ~flush & (armed | (armed_on_replay & retry.replay_beat_valid));
  assign flits_mode = tx_mode == TX_MODE_FLITS;
  assign packer_ready = flit_in.valid & ~retry.full;
  assign pick_replay = flits_mode & retry.replay_pending;
  assign pick_packer = flits_mode & ~retry.replay_pending & packer_ready;

  always_comb begin
    if (!flits_mode) begin
      pick_source = SOURCE_LOCAL;
      pick_type   = FLIT_CONTROL;
    end else if (retry.replay_pending) begin
      pick_source = SOURCE_REPLAY;
      pick_type   = FLIT_PAYLOAD;
    end else if (packer_ready) begin
      pick_source = SOURCE_PACKER;
      pick_type   = FLIT_PAYLOAD;
    end else begin
      pick_source = SOURCE_LOCAL;
      pick_type   = FLIT_IDLE;
    end
  end

  // No port takes a transfer while in reset, and the first cycle after it is ordinary
  assign retry.replay_start = rst_n & decide & pick_replay;

  // Idle and payload flits are only dropped when the mode leaves FLITS, control flits
  // wait in the buffer for the next CONTROL or FLITS slot
  assign discard = staged_valid & (staged_type != FLIT_CONTROL) & ~flits_mode;

  // Packer beats, written to the retry buffer in the cycle they are taken. The strobes
  // are written out with the packer valid and the reset term in their last gate, because
  // both arrive late and would otherwise pass through the decision logic.
  assign packer_start = ~flush & flits_mode & ~retry.replay_pending & ~retry.full
      & (armed | (armed_on_replay & retry.replay_beat_valid));
  assign packer_index = packer_active ? packer_count : '0;

  assign flit_in.ready = rst_n & (packer_active | (packer_start & flit_in.valid));
  assign packer_take = rst_n & flit_in.valid & (packer_active | packer_start);

  always_comb begin
    packer_beat = clear_framing(flit_in.data, packer_index == '0, packer_index == LAST_BEAT, 1'b0);
    packer_parity = clear_parity(flit_in.parity, packer_index == '0, packer_index == LAST_BEAT);
    if (packer_index == '0) begin
      packer_beat[SEQ_WIDTH-1:0] = retry.next_seq;
      packer_parity[0] = packer_parity[0] ^ (^retry.next_seq);
    end
  end

  assign retry.write_valid = packer_take;
  assign retry.write_first = rst_n & flit_in.valid
      & (packer_active ? (packer_count == '0) : packer_start);
  assign retry.write_last = rst_n & flit_in.valid & packer_active & (packer_count == LAST_BEAT);
  assign retry.write_data = packer_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packer_active <= 1'b0;
      packer_count  <= '0;
      hold_valid    <= 1'b0;
    end else begin
      hold_valid <= packer_take;
      if (packer_take) begin
        packer_active <= packer_index != LAST_BEAT;
        packer_count  <= packer_index + 1'b1;
      end
    end
  end

  // Loaded in every cycle, because it is read only in the cycle after a take. An enable
  // would hang every data flop on the packer strobe, which also drives the retry ports.
  always_ff @(posedge clk) begin
    hold_data   <= packer_beat;
    hold_parity <= packer_parity;
  end

  // Fetch
  always_comb begin
    fetch_active_next = fetch_active & ~(entry_valid & entry_last);
    fetch_source_next = fetch_source;
    fetch_count_next  = entry_valid ? fetch_count + 1'b1 : fetch_count;
    if (decide) begin
      fetch_active_next = 1'b1;
      fetch_source_next = pick_source;
      fetch_count_next  = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_active <= 1'b0;
      fetch_source <= SOURCE_LOCAL;
      fetch_count  <= '0;
      fetch_type   <= FLIT_CONTROL;
      fetch_new    <= 1'b0;
      fetch_drop   <= 1'b0;
      local_header <= '0;
    end else begin
      fetch_active <= fetch_active_next;
      fetch_source <= fetch_source_next;
      fetch_count  <= fetch_count_next;
      if (decide) begin
        fetch_type <= pick_type;
        fetch_new <= pick_packer;
        fetch_drop <= 1'b0;
        local_header <= '{
            record_count: '0,
            flit_type: pick_type,
            seq: (pick_type == FLIT_IDLE) ? retry.next_seq : '0
        };
      end else if (discard || flush) begin
        fetch_drop <= 1'b1;
      end
    end
  end

  // Beats owed to the distributor and the earliest start of the next slot. No flit can
  // be decided while one waits for its first beat to be taken, so seven beats are owed
  // after every first beat.
  assign fetching = fetch_active | stage_valid;
  assign discard_cycles = DUE_WIDTH'(BEATS_PER_FLIT) << pace_shift;
  assign in_flight = fetching | ~buffer_empty;

  always_comb begin
    owed_next = owed;
    if (!in_flight) begin
      owed_next = '0;
    end else if (first_taken) begin
      owed_next = FLIT_BEATS - 1'b1;
    end else if (beat_taken && owed != '0) begin
      owed_next = owed - 1'b1;
    end
    if (discard) begin
      owed_next = (owed_next > FLIT_BEATS) ? owed_next - FLIT_BEATS : '0;
    end
    if (decide) begin
      owed_next = owed_next + FLIT_BEATS;
    end
    if (beat_taken) begin
      due_next = ((DUE_WIDTH'(owed_next) + 1'b1) << pace_shift) - 1'b1;
    end else begin
      due_next = (due == '0) ? '0 : due - 1'b1;
      // A discarded flit takes its beats out of the cycles due
      if (discard) begin
        due_next = (due_next > discard_cycles) ? due_next - discard_cycles : '0;
      end
    end
  end

  // Decision flops, from the next counts and fetch state. A flush clears both counts.
  assign window_open_next = flush | ((owed_next <= OWED_WIDTH'(OWED_LIMIT))
      & (due_next <= DUE_WIDTH'(DECISION_LEAD)));
  assign fetch_free_next = ~fetch_active_next | ((fetch_count_next == LAST_BEAT)
      & ((fetch_source_next == SOURCE_PACKER) ? packer_take : (fetch_source_next != SOURCE_REPLAY)));
  assign replay_ends_next = fetch_active_next & (fetch_count_next == LAST_BEAT)
      & (fetch_source_next == SOURCE_REPLAY);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed           <= 1'b1;
      armed_on_replay <= 1'b0;
    end else begin
      armed           <= window_open_next & fetch_free_next;
      armed_on_replay <= window_open_next & replay_ends_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      owed         <= '0;
      due          <= '0;
      staged_valid <= 1'b0;
      staged_type  <= FLIT_CONTROL;
    end else begin
      owed <= owed_next;
      due  <= due_next;
      if (decide) begin
        staged_valid <= 1'b1;
        staged_type  <= pick_type;
      end else if (first_taken || discard) begin
        staged_valid <= 1'b0;
      end
    end
  end

  // Registered entry. A beat that entered in a decision cycle ends the previous flit,
  // every other beat belongs to the newest flit and goes with it on a discard.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid  <= 1'b0;
      stage_drop   <= 1'b0;
      stage_newest <= 1'b0;
      beat_first   <= 1'b0;
      beat_last    <= 1'b0;
      beat_type    <= FLIT_CONTROL;
      beat_new     <= 1'b0;
      beat_replay  <= 1'b0;
    end else begin
      stage_valid  <= entry_valid;
      stage_drop   <= entry_drop;
      stage_newest <= ~decide;
      beat_first   <= entry_first;
      beat_last    <= entry_last;
      beat_type    <= fetch_type;
      beat_new     <= fetch_new;
      beat_replay  <= fetch_source == SOURCE_REPLAY;
    end
  end

  always_ff @(posedge clk) begin
    if (entry_valid) begin
      beat_data <= entry_data;
    end
  end

  assign beat_valid = stage_valid & ~stage_drop & ~(discard & stage_newest) & ~flush;

  // Every packer flit is in the retry buffer whole, dropped or not, so its CRC is stored too
  assign crc_store  = stage_valid & beat_last & beat_new;

endmodule
