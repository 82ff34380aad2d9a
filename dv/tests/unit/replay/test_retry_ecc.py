"""Upsets of a retry slot in the RAM: one bit per group is corrected on the replay read, two are
replayed as read and end in REPLAY_STUCK."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from cocotb_run import run
from replay_model import stored_beats
from test_replay_stuck import RTL, TESTBENCH

ACK = 1
LINK_UP = 4
LINK_RETRAIN = 5
WIDTH_X4 = 3
SPACE = 1024
BEATS = 8
BEAT_BITS = 256
GROUP_BITS = 64
WORD_GROUPS = 8
# Escalations in a row without a freed flit that fail the link, as the specification gives it
RETRAIN_LIMIT = 4
WATCHDOG_US = 2000


class FarEnd:
    """Sequencer and link manager around um_replay_tb, with a far end that accepts a replayed flit
    exactly when it matches the flit as first sent, as the stored CRC makes it do, and ACKs the
    accepted flits in order."""

    def __init__(self, dut):
        self.dut = dut
        self.rng = random.Random(23)
        self.written = {}
        self.stream = None
        self.ack = None
        self.accepted = []
        self.rejected = []
        self.escalations = 0
        self.stuck_at = None

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        for name in ("write_valid", "write_first", "write_last", "replay_start",
                     "replay_beat_ready", "lc_valid", "link_up", "retrain", "session_end"):
            getattr(dut, name).value = 0
        dut.write_data.value = 0
        dut.lc_kind.value = 0
        dut.lc_seq.value = 0
        dut.far_expected_seq.value = 0
        dut.link_state.value = LINK_UP
        dut.tx_width.value = WIDTH_X4
        # the replay timer goes back to A every 100 cycles, and two go-backs escalate
        dut.replay_timeout.value = 100
        dut.round_trip_x4.value = 160
        dut.round_trip_x2.value = 208
        dut.round_trip_x1.value = 304
        dut.escalation_limit.value = 2
        await Timer(1, unit="ns")
        Clock(dut.clk, 10, unit="ns").start()
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def oldest(self):
        return int(self.dut.u_dut.u_controller.oldest.value)

    async def tick(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        assert not int(dut.fatal_other.value) and not int(dut.fatal_transmit_state.value)
        if int(dut.event_escalation.value):
            self.escalations += 1
        if int(dut.fatal_replay_stuck.value) and self.stuck_at is None:
            self.stuck_at = self.escalations

        # link control from the far end
        dut.lc_valid.value = 0
        if self.ack is not None:
            dut.lc_valid.value = 1
            dut.lc_kind.value = ACK
            dut.lc_seq.value = self.ack
            self.ack = None

        # replay stream at full rate, judged at its last beat
        dut.replay_start.value = 0
        dut.replay_beat_ready.value = 1
        if self.stream is not None:
            seq, beats = self.stream
            assert int(dut.replay_beat_valid.value), "replay beat missing inside a stream"
            beats.append(int(dut.replay_beat_data.value))
            if len(beats) == BEATS:
                self.judge(seq, beats)
                self.stream = None
        if self.stream is None and int(dut.replay_pending.value):
            dut.replay_start.value = 1
            self.stream = (int(dut.replay_seq.value), [])

    def judge(self, seq, beats):
        if beats == self.written[seq]:
            self.accepted.append(seq)
            if seq == self.oldest():
                self.ack = seq
        else:
            self.rejected.append((seq, beats))

    async def write_flits(self, count):
        dut = self.dut
        for _ in range(count):
            seq = int(dut.next_seq.value)
            data = [self.rng.getrandbits(BEAT_BITS) for _ in range(BEATS)]
            data[0] = (data[0] & ~(SPACE - 1)) | seq
            for beat in range(BEATS):
                dut.write_valid.value = 1
                dut.write_first.value = int(beat == 0)
                dut.write_last.value = int(beat == BEATS - 1)
                dut.write_data.value = data[beat]
                await self.tick()
            dut.write_valid.value = 0
            dut.write_first.value = 0
            dut.write_last.value = 0
            self.written[seq] = stored_beats(data)
        # the last word waits three cycles for its CRC
        for _ in range(8):
            await self.tick()

    async def flip(self, ram, address, bits):
        """Invert bits of one RAM word between two edges."""
        await Timer(1, unit="ns")
        memory = getattr(self.dut.u_dut.u_buffer.u_ram, ram).memory
        value = int(memory[address].value)
        for bit in bits:
            value ^= 1 << bit
        memory[address].value = value

    async def retrain_round(self):
        """Wait for the next escalation, then retrain and come up with the far end at A."""
        dut = self.dut
        count = self.escalations
        for _ in range(2000):
            await self.tick()
            if self.escalations > count:
                break
        assert self.escalations == count + 1, "no escalation"
        dut.link_state.value = LINK_RETRAIN
        dut.retrain.value = 1
        await self.tick()
        dut.retrain.value = 0
        for _ in range(20):
            await self.tick()
        dut.link_state.value = LINK_UP
        dut.link_up.value = 1
        dut.far_expected_seq.value = self.oldest()
        await self.tick()
        dut.link_up.value = 0


def address(seq, word):
    return (seq % 64) * (BEATS // 2) + word


def flipped(beats, word, bits):
    """The written beats with bits of one RAM word inverted."""
    beats = list(beats)
    for bit in bits:
        beat = 2 * word + bit // BEAT_BITS
        beats[beat] ^= 1 << (bit % BEAT_BITS)
    return beats


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def single_upsets_corrected(dut):
    far = FarEnd(dut)
    await far.start()
    await far.write_flits(4)

    # Flit 0: a header bit in word 0. Flit 1: one bit in each of the eight groups of word 1.
    # Flit 2: a stored CRC bit of word 3 (bit 400 is the CRC's first). Flit 3: a check bit.
    await far.flip("u_data", address(0, 0), [3])
    await far.flip("u_data", address(1, 1), [group * GROUP_BITS + 5 * group + 1
                                            for group in range(WORD_GROUPS)])
    await far.flip("u_data", address(2, 3), [400 + 17])
    await far.flip("u_check", address(3, 2), [6 * 8 + 2])

    # The replay timer goes back to A, and every replay is accepted and acknowledged in turn
    for _ in range(1500):
        await far.tick()
        if int(dut.outstanding.value) == 0 and far.stream is None:
            break
    assert not far.rejected, f"replays rejected: {[seq for seq, _ in far.rejected]}"
    assert far.accepted[:4] == [0, 1, 2, 3], f"accepted {far.accepted}"
    assert int(dut.outstanding.value) == 0, "flits left unacknowledged"
    assert far.escalations == 0 and far.stuck_at is None
    assert not int(dut.fatal_replay_stuck.value)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def double_upset_replayed_as_read(dut):
    far = FarEnd(dut)
    await far.start()
    await far.write_flits(3)

    # Two bits of group 2 in flit 0's word 2 (beat 4, bits 130 and 141)
    bits = [130, 141]
    await far.flip("u_data", address(0, 2), bits)

    # Every replay of flit 0 carries the two bits as read and is rejected, so A stands still
    for round_number in range(1, RETRAIN_LIMIT + 1):
        await far.retrain_round()
        stuck = int(dut.fatal_replay_stuck.value)
        assert stuck == (round_number == RETRAIN_LIMIT), (
            f"REPLAY_STUCK {stuck} after escalation {round_number}")
    assert far.stuck_at == RETRAIN_LIMIT
    assert 0 not in far.accepted and far.oldest() == 0
    replays = [beats for seq, beats in far.rejected if seq == 0]
    assert replays, "flit 0 was never replayed"
    expected = flipped(far.written[0], 2, bits)
    assert all(beats == expected for beats in replays), "a replay of flit 0 was changed by the read"


def test_retry_ecc():
    from cocotb_tools.runner import get_results

    results = run(name="retry_ecc", toplevel="um_replay_tb", rtl=RTL, sources=TESTBENCH,
                  testcase=["single_upsets_corrected", "double_upset_replayed_as_read"])
    _, failures = get_results(results)
    assert failures == 0, f"{failures} retry RAM upset cases failed"
