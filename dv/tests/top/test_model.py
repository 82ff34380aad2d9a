"""Reference model checks: CRC, RS against reedsolo and galois, framing, lanes, replay rules."""

import random

import numpy as np
import pytest
import reedsolo

from model import crc as crc_module
from model import fec, flit, framing, lanes, references, replay
from model.flit import KIND_ACK, KIND_GOBACK, KIND_NAK, LinkControl

SEED = 20261220


@pytest.fixture(scope="module")
def galois_rs():
    return references.galois_rs()


@pytest.fixture(scope="module")
def codec():
    return reedsolo.RSCodec(nsym=2, fcr=0, prim=0x11D, generator=2, c_exp=8)


def random_flit(rng):
    payload = [rng.getrandbits(32) for _ in range(59)]
    control = LinkControl(rng.randrange(4), rng.randrange(1024), tuple(rng.randrange(32) for _ in range(4)))
    return flit.build_flit(rng.randrange(1024), rng.randrange(3), control, payload, rng.randrange(16))


def generic_crc8(data, poly=0x07):
    crc = 0
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = ((crc << 1) ^ poly) & 0xFF if crc & 0x80 else (crc << 1) & 0xFF
    return crc


# CRC


def test_crc64_xz_check_value():
    assert crc_module.crc64_xz(b"123456789") == 0x995DC9BBDF1939FA


def test_crc64_bitwise_agrees():
    rng = random.Random(SEED)
    for _ in range(20):
        data = bytes(rng.getrandbits(8) for _ in range(242))
        crc = (1 << 64) - 1
        for byte in data:
            crc ^= byte
            for _ in range(8):
                crc = (crc >> 1) ^ 0xC96C5795D7870F42 if crc & 1 else crc >> 1
        assert crc_module.crc64_xz(data) == crc ^ ((1 << 64) - 1)


def test_crc8_block():
    assert generic_crc8(b"123456789") == 0xF4
    rng = random.Random(SEED)
    for _ in range(200):
        value = rng.getrandbits(56)
        assert crc_module.crc8_block(value) == generic_crc8(value.to_bytes(7, "big"))


# Reed-Solomon


def test_rs_parity_against_reedsolo_and_galois(codec, galois_rs):
    field, code = galois_rs
    rng = random.Random(SEED)
    messages = {0: [], 1: [], 2: []}
    for _ in range(60):
        encoded = random_flit(rng)
        for index in range(3):
            positions = fec.CODEWORD_INDICES[index]
            codeword = [encoded[p] for p in positions]
            assert positions[-2:] == list(fec.CHECK_POSITIONS[index])
            assert list(codec.encode(bytes(codeword[:-2]))) == codeword
            messages[index].append(codeword)
    for index, rows in messages.items():
        array = np.array(rows)
        reference = code.encode(field(array[:, :-2]))
        assert np.array_equal(np.array(reference), array)


def test_codeword_lengths():
    assert [len(c) for c in fec.CODEWORD_INDICES] == [86, 85, 85]


def test_single_error_per_codeword_corrected(codec, galois_rs):
    field, code = galois_rs
    rng = random.Random(SEED + 1)
    for _ in range(40):
        clean = random_flit(rng)
        received = bytearray(clean)
        hits = []
        for index in range(3):
            if rng.random() < 0.8:
                position = rng.choice(fec.CODEWORD_INDICES[index])
                received[position] ^= rng.randrange(1, 256)
                hits.append(position)
        result = fec.rs_decode_flit(bytes(received))
        assert not result.any_uncorrectable
        assert result.flit == clean
        assert sorted(result.corrected_positions) == sorted(hits)
        for index in range(3):
            codeword = bytes(received[p] for p in fec.CODEWORD_INDICES[index])
            assert codec.decode(codeword)[1] == bytes(clean[p] for p in fec.CODEWORD_INDICES[index])
            decoded, count = code.decode(field(list(codeword)), output="codeword", errors=True)
            assert bytes(np.array(decoded).astype(np.uint8)) == bytes(
                clean[p] for p in fec.CODEWORD_INDICES[index]
            )


def test_double_errors_agree_with_references(codec, galois_rs):
    """Two errors in one codeword: our verdict and correction match galois and reedsolo."""
    field, code = galois_rs
    rng = random.Random(SEED + 2)
    outcomes = {"uncorrectable": 0, "miscorrected": 0}
    for _ in range(300):
        index = rng.randrange(3)
        length = len(fec.CODEWORD_INDICES[index])
        message = [rng.getrandbits(8) for _ in range(length - 2)]
        codeword = message + fec.rs_parity(message)
        first, second = rng.sample(range(length), 2)
        codeword[first] ^= rng.randrange(1, 256)
        codeword[second] ^= rng.randrange(1, 256)
        fixed, position, ok = fec.decode_codeword(codeword)
        decoded, count = code.decode(field(codeword), output="codeword", errors=True)
        try:
            reference = list(codec.decode(bytes(codeword))[1])
            reedsolo_ok = True
        except reedsolo.ReedSolomonError:
            reedsolo_ok = False
        # galois reports 0 errors and leaves the word alone when only one
        # syndrome is non-zero, so a non-codeword with count 0 is a failure
        galois_ok = int(count) > 0 or (int(count) == 0 and fec.syndromes(codeword) == (0, 0))
        assert ok == galois_ok
        assert ok == reedsolo_ok
        if ok:
            assert fixed == [int(v) for v in np.array(decoded)]
            assert fixed == reference
            outcomes["miscorrected"] += 1
        else:
            outcomes["uncorrectable"] += 1
    assert outcomes["uncorrectable"] and outcomes["miscorrected"]


def burst_positions(length, start, burst):
    return [start + i for i in range(burst)] if burst <= length else []


@pytest.mark.parametrize("width", [4, 2, 1])
def test_17_bit_bursts_every_offset_every_lane(width):
    rng = random.Random(SEED + width)
    clean = random_flit(rng)
    striped = lanes.stripe(clean, width)
    lane_bits = 64 * len(striped[0])
    for slot in range(width):
        for offset in range(lane_bits - 17 + 1):
            pattern = (1 | (1 << 16) | (rng.getrandbits(17))) & 0x1FFFF
            damaged = [list(words) for words in striped]
            stream = 0
            for index, word in enumerate(damaged[slot]):
                stream |= word << (64 * index)
            stream ^= pattern << offset
            damaged[slot] = [(stream >> (64 * i)) & lanes.MASK64 for i in range(len(striped[0]))]
            result = fec.rs_decode_flit(lanes.unstripe(damaged))
            assert not result.any_uncorrectable, (slot, offset)
            assert result.flit == clean, (slot, offset)


def test_24_bit_bursts():
    """Byte-aligned 24-bit bursts are corrected; some unaligned ones are not."""
    rng = random.Random(SEED + 24)
    clean = random_flit(rng)
    striped = lanes.stripe(clean, 4)
    failures = 0
    for offset in range(0, 512 - 24):
        damaged = [list(words) for words in striped]
        stream = sum(word << (64 * i) for i, word in enumerate(damaged[0]))
        stream ^= ((1 << 24) - 1) << offset
        damaged[0] = [(stream >> (64 * i)) & lanes.MASK64 for i in range(8)]
        result = fec.rs_decode_flit(lanes.unstripe(damaged))
        good = not result.any_uncorrectable and result.flit == clean
        if offset % 8 == 0:
            assert good, offset
        elif not good:
            failures += 1
    assert failures > 0


def test_judgement_crc_catches_miscorrection():
    rng = random.Random(SEED + 5)
    clean = random_flit(rng)
    seen_crc_error = False
    for _ in range(400):
        received = bytearray(clean)
        for position in rng.sample(fec.CODEWORD_INDICES[0], 2):
            received[position] ^= rng.randrange(1, 256)
        judgement = flit.check_flit(bytes(received))
        assert not judgement.good
        seen_crc_error |= judgement.crc_error
    assert seen_crc_error


# Flit fields


def test_flit_fields_round_trip():
    rng = random.Random(SEED + 6)
    for _ in range(50):
        payload = [rng.getrandbits(32) for _ in range(59)]
        control = LinkControl(rng.randrange(4), rng.randrange(1024), tuple(rng.randrange(32) for _ in range(4)))
        seq, kind, count = rng.randrange(1024), rng.randrange(4), rng.randrange(16)
        raw = flit.build_flit(seq, kind, control, payload, count)
        parsed = flit.parse_flit(raw)
        assert (parsed.seq, parsed.flit_type, parsed.records) == (seq, kind, count)
        assert parsed.link_control == control
        assert parsed.payload_dwords == payload
        assert parsed.crc_ok
        assert flit.check_flit(raw).good
    header = flit.flit_header(0x2AB, 1, 5)
    assert header == 0x2AB | (1 << 10) | (5 << 12)
    assert LinkControl(KIND_NAK, 5, (1, 2, 3, 4)).encode() == 2 | 5 << 2 | 1 << 12 | 2 << 17 | 3 << 22 | 4 << 27


# Framing


def random_messages(rng, count):
    return [
        (rng.randrange(4), [rng.getrandbits(32) for _ in range(rng.randint(2, 128))])
        for _ in range(count)
    ]


def run_round_trip(rng, messages, abort_rate=0.0, force_pad_rate=0.0, **params):
    encoder = framing.FramingEncoder(rng, **params)
    decoder = framing.FlitDecoder()
    delivered = [[] for _ in range(4)]
    pending = list(messages)
    flits = 0
    while True:
        while pending and rng.random() < 0.7:
            msg_class, dwords = pending.pop(0)
            abort_after = rng.randint(1, len(dwords)) if rng.random() < abort_rate else None
            encoder.offer(msg_class, dwords, abort_after)
        built = encoder.next_flit(force_pad=rng.random() < force_pad_rate)
        if built is None:
            if not pending:
                break
            continue
        records, payload = built
        raw = flit.build_flit(flits % 1024, flit.TYPE_PAYLOAD, LinkControl(KIND_ACK), payload, len(records))
        parsed = flit.parse_flit(raw)
        assert parsed.records == len(records)
        assert framing.read_directory(parsed.payload_dwords, parsed.records) == records
        for msg_class, dwords in decoder.decode(records, parsed.payload_dwords):
            delivered[msg_class].append(dwords)
        flits += 1
    for msg_class in range(4):
        assert delivered[msg_class] == encoder.ended[msg_class]
        sent = [d for c, d in messages if c == msg_class]
        expected = [d for d in sent if not any(d is a for a in encoder.aborted[msg_class])]
        assert encoder.ended[msg_class] == expected[: len(encoder.ended[msg_class])]
    return encoder, flits


@pytest.mark.parametrize("case", range(6))
def test_directory_round_trip(case):
    rng = random.Random(SEED + 100 + case)
    encoder, flits = run_round_trip(
        rng,
        random_messages(rng, 400),
        abort_rate=0.05,
        force_pad_rate=0.05,
        pause_rate=0.1 * (case % 3),
        switch_rate=0.15,
        pad_rate=0.03,
    )
    assert flits > 50
    assert sum(len(e) for e in encoder.ended) > 300


def test_directory_round_trip_short_messages():
    rng = random.Random(SEED + 7)
    messages = [(rng.randrange(4), [rng.getrandbits(32) for _ in range(2)]) for _ in range(300)]
    run_round_trip(rng, messages)


def test_pause_at_dword_57():
    encoder = framing.FramingEncoder(random.Random(1), pause_rate=0, switch_rate=0, pad_rate=0)
    message = list(range(1, 118))
    encoder.offer(0, message)
    decoder = framing.FlitDecoder()
    built = [encoder.next_flit() for _ in range(2)]
    assert built[0][0] == [framing.start(0)]
    assert built[1][0] == [framing.PAUSE, framing.position(57)]
    encoder.offer(1, [7, 8])
    third = encoder.next_flit()
    assert third[0][0] == framing.start(0)
    committed = []
    for records, payload in built + [third]:
        committed += decoder.decode(records, payload)
    assert committed[0] == (0, message)


def test_start_record_pauses_open_segment():
    decoder = framing.FlitDecoder()
    data = list(range(1, 60))
    first = framing.place_directory([framing.start(1), framing.position(1, 0)], data[:58])
    assert decoder.decode([framing.start(1), framing.position(1, 0)], first) == [(1, [1, 2])]
    assert decoder.open_segment == 0
    second = framing.place_directory([framing.start(2), framing.position(2, 3)], [9, 9, 9] + [0] * 55)
    assert decoder.decode([framing.start(2), framing.position(2, 3)], second) == [(2, [9, 9, 9])]
    assert decoder.messages[0] == list(range(3, 59))
    assert decoder.open_segment == 3


def place(records, dwords=()):
    return records, framing.place_directory(records, list(dwords) or [1] * 58)


ERROR_CASES = {
    "reserved": ([framing.start(0), framing.Record(0, 59)], framing.MALFORMED),
    "start_not_first": ([framing.start(0), framing.position(3), framing.start(1)], framing.MALFORMED),
    "out_of_order": ([framing.start(0), framing.position(10, 1), framing.position(5)], framing.MALFORMED),
    "beyond_area": ([framing.start(0), framing.position(58)], framing.MALFORMED),
    "pause_last": ([framing.start(0), framing.position(3, 1), framing.PAUSE], framing.MALFORMED),
    "pause_then_pad": ([framing.start(0), framing.position(3, 1), framing.PAUSE, framing.PAD], framing.MALFORMED),
    "pad_not_last": ([framing.start(0), framing.position(3, 1), framing.PAD, framing.position(9)], framing.MALFORMED),
    "pad_without_position": ([framing.start(0), framing.PAD], framing.MALFORMED),
    "pad_at_last": ([framing.start(0), framing.position(57, 1), framing.PAD], framing.MALFORMED),
    "short_message": ([framing.start(0), framing.position(0, 1), framing.position(57)], framing.BAD_LENGTH),
    "no_open_segment": ([framing.position(5, 1), framing.position(57)], framing.NO_MESSAGE),
    "no_records_no_open": ([], framing.NO_MESSAGE),
}


@pytest.mark.parametrize("name", sorted(ERROR_CASES))
def test_decoding_errors(name):
    records, cause = ERROR_CASES[name]
    decoder = framing.FlitDecoder()
    with pytest.raises(framing.DecodeError) as error:
        decoder.decode(*place(records))
    assert error.value.cause == cause
    assert decoder.messages == [None] * 4


def test_message_past_128_dwords():
    decoder = framing.FlitDecoder()
    decoder.decode(*place([framing.start(0)], [1] * 58))
    decoder.decode([], [1] * 59)
    with pytest.raises(framing.DecodeError) as error:
        decoder.decode([], [1] * 59)
    assert error.value.cause == framing.BAD_LENGTH


def test_abort_discards():
    decoder = framing.FlitDecoder()
    records = [framing.start(2), framing.ABORT, framing.position(4, 1), framing.position(57)]
    assert decoder.decode(*place(records)) == [(1, [1] * 53)]
    assert decoder.messages == [None] * 4


def test_pad_closes_flit():
    decoder = framing.FlitDecoder()
    records = [framing.start(3), framing.position(4, 0), framing.PAD]
    assert decoder.decode(*place(records, [5] * 5)) == [(3, [5] * 5)]
    assert decoder.open_segment is None


# Lanes


@pytest.mark.parametrize("width", [4, 2, 1])
def test_stripe_round_trip(width):
    rng = random.Random(SEED + 8)
    raw = random_flit(rng)
    striped = lanes.stripe(raw, width)
    assert len(striped) == width and len(striped[0]) == 32 // width
    assert striped[0][0] & 0xFF == raw[0]
    if width > 1:
        assert striped[1][0] & 0xFF == raw[1]
    assert lanes.unstripe(striped) == raw


def test_three_consecutive_lane_bytes_in_three_codewords():
    for width in (4, 2, 1):
        for slot in range(width):
            positions = [b * width + slot for b in range(256 // width)]
            for i in range(len(positions) - 2):
                assert len({p % 3 for p in positions[i : i + 3]}) == 3


def test_keystream_recurrence():
    for lane in range(4):
        words = lanes.keystream_words(lane)
        bits = [(words[i // 64] >> (i % 64)) & 1 for i in range(64 * 8)]
        seed = 0x15A3C6B ^ (lane << 22)
        assert bits[:25] == [(seed >> i) & 1 for i in range(25)]
        # Fibonacci LFSR written independently: state holds k[n..n+24]
        state = seed
        for n in range(len(bits) - 25):
            new = ((state >> 12) ^ (state >> 5) ^ (state >> 1) ^ state) & 1
            state = (state >> 1) | (new << 24)
            assert bits[n + 25] == new
    assert lanes.keystream_words(0) != lanes.keystream_words(1)


def test_align_block_fields():
    block = lanes.AlignBlock(lane=2, state=4, ready=1, lane_good=0b1011, expected_seq=777, session=1)
    word = block.encode()
    assert word & 0xFFFFFF == 0xC53A9E
    assert (word >> 24) & 3 == 2 and (word >> 26) & 7 == 4 and (word >> 29) & 1 == 1
    assert (word >> 30) & 0xF == 0b1011 and (word >> 34) & 0x3FF == 777 and (word >> 44) & 1 == 1
    assert lanes.AlignBlock.valid(word)
    assert lanes.AlignBlock.decode(word) == block
    assert not lanes.AlignBlock.valid(word ^ (1 << 40))


@pytest.mark.parametrize("width,active", [(4, [0, 1, 2, 3]), (2, [2, 3]), (1, [1])])
def test_lane_stream_round_trip(width, active):
    rng = random.Random(SEED + width)
    flits = [random_flit(rng) for _ in range(3 * 1024 * width // 32 + 5)]
    transmitter = lanes.LaneTransmitter(width, active, lanes.AlignBlock(state=4, session=1))
    deframer = lanes.Deframer()
    idle = sum(1 << lane for lane in range(4) if lane not in active)
    received = []
    # two periods of filler first so the lanes lock
    for cycle in lanes.LaneTransmitter(width, active).words([bytes(256)] * (2 * 1024 * width // 32)):
        deframer.push(cycle, idle)
    transmitter.position = deframer.locks[active[0]].position
    for cycle in transmitter.words(flits):
        for event in deframer.push(cycle, idle):
            if event[0] == "flit":
                received.append(event[1])
    assert received == flits


def test_block_lock_needs_two_blocks_and_misses_unlock():
    lock = lanes.BlockLock(miss_limit=2)
    block = lanes.AlignBlock(lane=1).encode()
    assert lock.push(block) is None
    for _ in range(1024):
        lock.push(0)
    assert lock.push(block)[0] == "block" and lock.locked and lock.lane_number == 1
    for _ in range(2):
        for _ in range(1024):
            lock.push(0)
        assert lock.push(0)[0] == "miss"
    assert not lock.locked


# Replay decisions


def test_receiver_selective_nak_once_and_ack_every_third():
    receiver = replay.ReceiverModel()
    for seq in range(5):
        assert receiver.good_payload(seq) == "accept"
    assert receiver.next_link_control() == (KIND_ACK, 4)
    # 5, 6, 7 lost; 8 arrives
    assert receiver.good_payload(8) == "hold"
    assert receiver.H == 9
    sent = [receiver.next_link_control() for _ in range(5)]
    assert sent == [(KIND_NAK, 5), (KIND_NAK, 6), (KIND_ACK, 4), (KIND_NAK, 7), (KIND_ACK, 4)]
    assert receiver.good_payload(9) == "hold"
    assert receiver.next_link_control() == (KIND_ACK, 4)
    for seq in (5, 6, 7):
        receiver.good_payload(seq)
    assert receiver.E == 10 and receiver.next_link_control() == (KIND_ACK, 9)


def test_receiver_bad_flits_nak_h_plus_k():
    receiver = replay.ReceiverModel(round_trip=160)
    for seq in range(3):
        receiver.good_payload(seq, now=0)
    assert receiver.bad_flit(now=10) == 3
    assert receiver.bad_flit(now=18) == 4
    receiver.good_payload(5, now=26)
    assert receiver.H == 6 and set(receiver.nak_time) == {3, 4}
    # the replay of 3 is bad a round trip later: NAK 3 again
    assert receiver.bad_flit(now=200) == 3
    # an idle announcing 5 clears nothing below it, announcing 4 would clear 4
    receiver.good_idle(6, now=210)
    assert 3 in receiver.nak_time


def test_receiver_idle_clears_marks_of_numbers_never_sent():
    receiver = replay.ReceiverModel()
    receiver.good_payload(0)
    receiver.bad_flit(now=5)  # NAKs 1, which was really an idle
    receiver.good_idle(1, now=13)
    assert 1 not in receiver.nak_time and not receiver.nak_queue
    assert not receiver.missing()


def test_receiver_overflow_goback_once_per_e():
    receiver = replay.ReceiverModel()
    receiver.good_payload(0)
    assert receiver.good_payload(40) == "overflow"
    assert receiver.good_payload(41) == "overflow"
    kinds = [receiver.next_link_control() for _ in range(3)]
    assert kinds.count((KIND_GOBACK, 1)) == 1
    assert receiver.good_payload(0) == "duplicate"


def test_receiver_nak_timer():
    receiver = replay.ReceiverModel(nak_timeout=512)
    receiver.good_payload(0, now=0)
    receiver.good_payload(2, now=8)
    assert receiver.next_link_control() == (KIND_NAK, 1)
    assert receiver.tick(300) is None
    assert receiver.tick(8 + 512) == 1


def test_receiver_goback_restarts_nak_timer():
    receiver = replay.ReceiverModel(nak_timeout=512)
    receiver.good_payload(0, now=0)
    assert receiver.bad_flit(now=8) == 1
    for seq in range(2, 33):
        assert receiver.good_payload(seq, now=8 * seq) == "hold"
    # 33 is 32 after R, so it overflows and raises a go-back NAK of 1
    assert receiver.good_payload(33, now=264) == "overflow"
    assert receiver.next_link_control() == (KIND_GOBACK, 1)
    assert receiver.tick(8 + 512) is None
    assert receiver.tick(264 + 511) is None
    assert receiver.tick(264 + 512) == 1


def test_transmitter_window_rules():
    tx = replay.TransmitterModel(round_trip=160)
    for _ in range(10):
        assert tx.next_flit(True)[0] == "payload"
    assert tx.receive(KIND_ACK, 3, now=0) == "freed" and tx.A == 4
    assert tx.receive(KIND_ACK, 3) == "nothing"
    assert tx.receive(KIND_ACK, 10) == "protocol_error"
    assert tx.receive(KIND_ACK, 500) == "protocol_error"
    assert tx.receive(KIND_ACK, 900) == "ignored"
    assert tx.receive(KIND_NAK, 6, now=10) == "queued"
    assert tx.receive(KIND_NAK, 6, now=12) == "repeat"
    assert tx.next_flit(True, now=20) == ("replay", 6)
    assert tx.receive(KIND_NAK, 6, now=100) == "repeat"
    assert tx.receive(KIND_NAK, 6, now=200) == "queued"
    assert tx.receive(KIND_GOBACK, 5, now=210) == "goback"
    assert tx.A == 5 and not tx.selective
    assert tx.receive(KIND_GOBACK, 5, now=215) == "repeat"
    assert [tx.next_flit(True)[1] for _ in range(5)] == [5, 6, 7, 8, 9]
    assert tx.next_flit(True) == ("payload", 10)
    assert tx.receive(KIND_NAK, 11) == "ignored"
    assert tx.counters["protocol_errors"] == 2 and tx.counters["ignored"] == 5


def test_transmitter_ack_at_or_after_n_across_the_wrap():
    tx = replay.TransmitterModel()
    tx.A = tx.N = 1000
    for _ in range(30):
        tx.next_flit(True)
    assert tx.N == 6
    for ack in (6, 7, 517):
        assert tx.receive(KIND_ACK, ack) == "protocol_error"

    # N + 512 is before N in the half-range sense
    assert tx.receive(KIND_ACK, 518) == "ignored"
    assert tx.receive(KIND_ACK, 999) == "nothing"
    assert tx.counters["protocol_errors"] == 3 and tx.counters["ignored"] == 1


def test_transmitter_repeats_counted_as_ignored():
    tx = replay.TransmitterModel(round_trip=160)
    for _ in range(8):
        tx.next_flit(True, now=0)
    assert tx.receive(KIND_NAK, 3, now=10) == "queued"
    assert tx.receive(KIND_NAK, 3, now=11) == "repeat"
    assert tx.next_flit(True, now=16) == ("replay", 3)
    assert tx.receive(KIND_NAK, 3, now=100) == "repeat"
    assert tx.receive(KIND_GOBACK, 2, now=110) == "goback"
    assert tx.receive(KIND_GOBACK, 2, now=118) == "repeat"
    assert tx.receive(KIND_ACK, 1, now=120) == "nothing"
    assert tx.counters["ignored"] == 3


def test_transmitter_nak_covered_by_goback():
    tx = replay.TransmitterModel(round_trip=160)
    for _ in range(30):
        tx.next_flit(True, now=0)
    assert tx.receive(KIND_GOBACK, 0, now=0) == "goback"
    assert [tx.next_flit(True, now=8 * seq)[1] for seq in range(25)] == list(range(25))

    # 25 to 29 are still to come, 1 left 192 cycles ago and is not covered any more
    assert tx.receive(KIND_NAK, 27, now=200) == "covered"
    assert tx.receive(KIND_NAK, 20, now=200) == "repeat"
    assert tx.receive(KIND_NAK, 1, now=200) == "queued"
    sent = [tx.next_flit(True, now=200 + 8 * i) for i in range(7)]
    assert sent == [("replay", seq) for seq in (25, 26, 27, 28, 29, 1)] + [("payload", 30)]
    assert tx.counters["ignored"] == 2 and tx.counters["replays_selective"] == 1


def test_transmitter_selective_replays_lowest_from_a():
    tx = replay.TransmitterModel()
    tx.A = tx.N = 1020
    for _ in range(10):
        tx.next_flit(True)
    for seq in (3, 1022, 1):
        assert tx.receive(KIND_NAK, seq) == "queued"
    assert [tx.next_flit(False)[1] for _ in range(3)] == [1022, 1, 3]
    assert tx.replay_count == 0


def test_transmitter_goback_nak_restarts_replay_timer():
    tx = replay.TransmitterModel(replay_timeout=1024)
    for _ in range(4):
        tx.next_flit(True, now=0)
    assert tx.receive(KIND_GOBACK, 2, now=600) == "goback"
    assert tx.tick(1024) is None
    assert tx.tick(1623) is None
    assert tx.tick(1624) == "timeout"

    # the go-back at link-up restarts it too
    tx.retrain()
    assert tx.link_up(2, now=2000) == "goback"
    assert tx.tick(3023) is None
    assert tx.tick(3024) == "timeout"


def test_transmitter_64_outstanding_and_wrap():
    tx = replay.TransmitterModel()
    tx.A = tx.N = 1000
    sent = [tx.next_flit(True) for _ in range(70)]
    assert [kind for kind, _ in sent].count("payload") == 64
    assert tx.outstanding == 64 and sent[-1] == ("idle", (1000 + 64) % 1024)
    assert tx.receive(KIND_GOBACK, 1020) == "goback"
    replayed = [tx.next_flit(True)[1] for _ in range(44)]
    assert replayed == [(1020 + i) % 1024 for i in range(44)]
    assert tx.receive(KIND_ACK, 5) == "freed" and tx.A == 6


def test_transmitter_timeout_and_escalation():
    tx = replay.TransmitterModel(replay_timeout=1024, escalate=3)
    tx.next_flit(True, now=0)
    assert tx.tick(1023) is None
    assert tx.tick(1024) == "timeout"
    tx.next_flit(True, now=1025)
    for now in (3000, 5000):
        tx.tick(now)
        tx.next_flit(False, now=now)
    assert tx.escalations == 1


def expire_and_replay(tx, now):
    """Lets the replay timer expire at `now` and sends the go-back that it starts."""
    assert tx.tick(now) == "timeout"
    while tx.goback_next is not None:
        assert tx.next_flit(False, now=now)[0] == "replay"


def test_transmitter_escalation_once_per_limit():
    tx = replay.TransmitterModel(replay_timeout=1024, escalate=2)
    for _ in range(3):
        tx.next_flit(True, now=0)
    for step in range(1, 21):
        expire_and_replay(tx, 1024 * step)
    assert tx.escalations == 1 and tx.replay_count == 15

    # an ACK that frees a flit clears the count
    assert tx.receive(KIND_ACK, 0, now=30_000) == "freed" and tx.replay_count == 0
    for step in range(1, 3):
        expire_and_replay(tx, 30_000 + 1024 * step)
    assert tx.escalations == 2


def test_link_up_goback_not_counted():
    tx = replay.TransmitterModel()
    for _ in range(8):
        tx.next_flit(True)
    tx.link_up(3)
    assert [tx.next_flit(False)[1] for _ in range(5)] == [3, 4, 5, 6, 7]
    assert tx.replay_count == 0 and tx.counters["replays_goback"] == 1
    assert tx.receive(KIND_GOBACK, 4) == "goback"
    assert tx.replay_count == 1


def test_link_up_far_expected_outside_window():
    tx = replay.TransmitterModel()
    for _ in range(8):
        tx.next_flit(True)
    for far_expected in (9, 1000):
        assert tx.link_up(far_expected) == "protocol_error"
        assert tx.A == 0 and tx.goback_next == 0
    assert tx.counters["protocol_errors"] == 2 and tx.counters["replays_goback"] == 2
    assert tx.link_up(8) == "nothing"
    assert tx.A == 8 and tx.goback_next is None and tx.counters["protocol_errors"] == 2


def test_replay_stuck_after_four_escalations_without_a_move():
    tx = replay.TransmitterModel(replay_timeout=1024, escalate=1)
    for _ in range(4):
        tx.next_flit(True, now=0)
    now = 0
    for escalation in range(1, 4):
        now += 1024
        expire_and_replay(tx, now)
        assert tx.escalations == escalation and tx.fatal is None
        tx.retrain()
        tx.link_up(0, now=now)

    # a go-back NAK that moves A restarts the run of escalations
    assert tx.receive(KIND_GOBACK, 1, now=now + 100) == "goback"
    assert tx.escalations == 4 and tx.fatal is None
    for _ in range(3):
        tx.retrain()
        tx.link_up(1, now=now)
        now += 1024
        assert tx.fatal is None
        expire_and_replay(tx, now)
    assert tx.escalations == 7 and tx.fatal == "REPLAY_STUCK"


def test_link_up_frees_before_far_expected():
    tx = replay.TransmitterModel()
    for _ in range(8):
        tx.next_flit(True)
    tx.link_up(5)
    assert tx.A == 5
    assert [tx.next_flit(False)[1] for _ in range(3)] == [5, 6, 7]


# Bad flits per lane


def bitwise_crc64_xz(data):
    crc = (1 << 64) - 1
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ 0xC96C5795D7870F42 if crc & 1 else crc >> 1
    return crc ^ ((1 << 64) - 1)


def reference_charge(codec, clean, errors, lane_map):
    """The lane charge worked out with reedsolo and a bitwise CRC, apart from the model."""
    received = bytearray(a ^ b for a, b in zip(clean, flit.error_pattern(errors)))
    corrected = bytearray(received)
    uncorrectable = False
    for index in range(3):
        positions = fec.CODEWORD_INDICES[index]
        try:
            fixed = codec.decode(bytes(received[p] for p in positions))[1]
        except reedsolo.ReedSolomonError:
            uncorrectable = True
            continue
        for position, value in zip(positions, fixed):
            corrected[position] = value
    changed = [position for position in range(256) if corrected[position] != received[position]]
    crc_ok = bitwise_crc64_xz(bytes(corrected[:242])) == int.from_bytes(corrected[242:250], "little")
    rejected = uncorrectable or not crc_ok
    lanes_changed = [0] * 4
    for position in changed:
        lanes_changed[lane_map[position % len(lane_map)]] += 1
    if rejected:
        return uncorrectable, not uncorrectable and not crc_ok, (0,) * 4, tuple(int(n > 0) for n in lanes_changed)
    return False, False, tuple(lanes_changed), (0,) * 4


@pytest.fixture(scope="module")
def clean_flit():
    return random_flit(random.Random(SEED + 30))


def test_lane_charge_burst_example(clean_flit):
    """Four bytes of 0x01 on lane 2 at x4 from lane byte 5: codeword 1 uncorrectable, lane 2 charged."""
    lane_map = [0, 1, 2, 3]
    errors = flit.lane_burst(lane_map, 2, 5, [0x01] * 4)
    assert sorted(errors) == [22, 26, 30, 34]
    judged = flit.judge_lanes(clean_flit, errors, lane_map)
    assert judged.codewords == [flit.CORRECTED, flit.UNCORRECTABLE, flit.CORRECTED]
    assert judged.counters() == {
        "UNCORRECTABLE": 1,
        "CRC_ERRORS": 0,
        "LANE_CORRECTED": (0, 0, 0, 0),
        "LANE_UNCORRECTABLE": (0, 0, 1, 0),
    }


def test_lane_charge_double_error_examples(clean_flit):
    """Two errors in codeword 0 and nothing else: charged to no lane when uncorrectable, and to the
    lane of the miscorrected byte otherwise."""
    lane_map = [0, 1, 2, 3]
    judged = flit.judge_lanes(clean_flit, {0: 0x01, 3: 0x01}, lane_map)
    assert judged.codewords == [flit.UNCORRECTABLE, flit.CLEAN, flit.CLEAN]
    assert judged.counters()["UNCORRECTABLE"] == 1 and judged.lane_uncorrectable == (0, 0, 0, 0)

    judged = flit.judge_lanes(clean_flit, {0: 0x03, 3: 0x05}, lane_map)
    assert judged.codewords == [flit.MISCORRECTED, flit.CLEAN, flit.CLEAN]
    assert judged.judgement.corrected_positions == [6]
    assert judged.counters() == {
        "UNCORRECTABLE": 0,
        "CRC_ERRORS": 1,
        "LANE_CORRECTED": (0, 0, 0, 0),
        "LANE_UNCORRECTABLE": (0, 0, 1, 0),
    }


def test_lane_charge_once_per_lane(clean_flit):
    """A CRC failure alone is charged to no lane, and with three bytes corrected on lane 1 it charges
    lane 1 once."""
    lane_map = [0, 1, 2, 3]
    alone = flit.judge_lanes(clean_flit, flit.crc_only_pattern(7), lane_map)
    assert alone.codewords == [flit.CLEAN, flit.UNDETECTED, flit.CLEAN]
    assert alone.judgement.crc_error and alone.lane_uncorrectable == (0, 0, 0, 0)
    pattern = bytearray(flit.crc_only_pattern(7))
    for position, value in flit.lane_burst(lane_map, 1, 20, [0x11, 0x22, 0x33]).items():
        pattern[position] ^= value
    judged = flit.judge_lanes(clean_flit, bytes(pattern), lane_map)
    assert judged.codewords == [flit.CORRECTED] * 3
    assert judged.judgement.crc_error and not judged.judgement.uncorrectable
    assert judged.changed_by_lane == (0, 3, 0, 0)
    assert judged.lane_uncorrectable == (0, 1, 0, 0) and judged.lane_corrected == (0, 0, 0, 0)


def test_lane_charge_good_flit_counts_corrections(clean_flit):
    lane_map = [0, 1, 2, 3]
    judged = flit.judge_lanes(clean_flit, flit.lane_burst(lane_map, 3, 40, [0xFF, 0x80, 0x01]), lane_map)
    assert judged.judgement.good and judged.judgement.flit == clean_flit
    assert judged.lane_corrected == (0, 0, 0, 3) and judged.lane_uncorrectable == (0, 0, 0, 0)
    clean = flit.judge_lanes(clean_flit, {}, lane_map)
    assert clean.codewords == [flit.CLEAN] * 3 and clean.counters()["LANE_CORRECTED"] == (0, 0, 0, 0)


def test_lane_charge_x2_on_lanes_2_3(clean_flit):
    """At x2 on lanes 2-3 slot 0 is lane 2: flit bytes 0 and 3 are on lanes 2 and 3."""
    lane_map = [2, 3]
    judged = flit.judge_lanes(clean_flit, {0: 0x01, 3: 0x01}, lane_map)
    assert judged.judgement.uncorrectable and judged.lane_uncorrectable == (0, 0, 0, 0)
    errors = flit.lane_burst(lane_map, 3, 5, [0x01] * 4)
    assert sorted(errors) == [11, 13, 15, 17]
    judged = flit.judge_lanes(clean_flit, errors, lane_map)
    # 11 and 17 share codeword 2, 13 and 15 are corrected on lane 3
    assert judged.codewords == [flit.CORRECTED, flit.CORRECTED, flit.UNCORRECTABLE]
    assert judged.lane_uncorrectable == (0, 0, 0, 1)


@pytest.mark.parametrize("lane_map", [[0, 1, 2, 3], [0, 1], [2, 3], [1]])
def test_lane_charge_against_reedsolo(codec, lane_map):
    """Random byte errors: the model's verdict and lane counts match reedsolo and a bitwise CRC."""
    rng = random.Random(SEED + 31 + len(lane_map))
    outcomes = {"good": 0, "uncorrectable": 0, "crc": 0, "several lanes": 0}
    for _ in range(300):
        clean = random_flit(rng)
        errors = {rng.randrange(256): rng.randrange(1, 256) for _ in range(rng.randint(1, 6))}
        judged = flit.judge_lanes(clean, errors, lane_map)
        uncorrectable, crc_error, corrected, charged = reference_charge(codec, clean, errors, lane_map)
        assert judged.judgement.uncorrectable == uncorrectable
        assert judged.judgement.crc_error == crc_error
        assert judged.lane_corrected == corrected
        assert judged.lane_uncorrectable == charged
        assert sum(charged) <= 3
        assert all(charged[lane] == 0 for lane in range(4) if lane not in lane_map)
        if not judged.rejected:
            outcomes["good"] += 1
        elif uncorrectable:
            outcomes["uncorrectable"] += 1
        else:
            outcomes["crc"] += 1
        outcomes["several lanes"] += sum(charged) > 1
    assert outcomes["good"] and outcomes["uncorrectable"] and outcomes["crc"]
    if len(lane_map) > 1:
        assert outcomes["several lanes"]
