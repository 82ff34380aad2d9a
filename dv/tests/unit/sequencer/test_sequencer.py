"""Sequencer and CRC generator against Python models of its neighbours."""

import os
import random
from collections import deque

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from cocotb_run import run
from sequencer_model import (
    BLOCK_PERIOD,
    CRC_BYTE,
    CRC_DELAY,
    FEC_BYTE,
    FLIT_BEATS,
    FLIT_CONTROL,
    FLIT_IDLE,
    FLIT_PAYLOAD,
    FLIT_SENT_BIT,
    MODE_CONTROL,
    MODE_FILLER,
    MODE_FLITS,
    MODE_OFF,
    SEQ_SPACE,
    WIDTH_X1,
    WIDTH_X2,
    WIDTH_X4,
    Distributor,
    ReplaySide,
    crc64_xz,
    group_parity,
    header_fields,
    join_beats,
    link_ctrl_value,
    packer_flit,
    split_beats,
    with_seq,
    with_stored_crc,
)

WATCHDOG_US = 2000
# Seed of mode_changes and a log of its schedule, for sweeps outside CI
MODE_SEED = int(os.environ.get("SEQUENCER_MODE_SEED", "61"))
MODE_TRACE = bool(os.environ.get("SEQUENCER_MODE_TRACE"))
# Slot start at which seed 79 of mode_changes finds no beat (known issues)
SHORT_FILLER_HOLE = 807
CLOCK_STARTED = False
DECISION_TO_VALID = 4
LC_BYTES = slice(2, 6)
# Link control chosen to beat 0 on the lanes. The receive checker's unit test measures its
# 2 cycles up to the changed offer, and this test the rest.
LC_STEP_BUDGET = 3
RECEIVER_LC_CYCLES = 2


class ShortFillerHole(AssertionError):
    """The slot start one cycle into CONTROL, after two cycles of FILLER, found no beat on beat_out."""


class Entry:
    """One flit from its boundary decision to its last beat on beat_out."""

    def __init__(self, kind, cycle, mode, beats=None, seq=None):
        self.kind = kind
        self.decided = cycle
        self.mode = mode
        self.beats = beats
        self.seq = seq
        self.valid_cycle = None
        self.dropped = False
        self.started = False
        self.steady = False


class Env:
    def __init__(self, dut, seed, width=WIDTH_X4, packer_rate=0.8, gap_max=3, bubble_rate=0.0,
                 ack_rate=0.3, offer_rate=0.02, bubble_spacing=0):
        self.dut = dut
        self.rng = random.Random(seed)
        self.width = width
        self.mode = MODE_FLITS
        # the sequencer and the distributor act on the mode and width of the cycle before
        self.driven = (self.mode, self.width)
        self.seen_mode, self.seen_width = self.driven
        self.packer_rate = packer_rate
        self.gap_max = gap_max
        self.replay = ReplaySide(self.rng, bubble_rate, ack_rate, offer_rate, bubble_spacing)
        self.cycle = 0
        self.last_decide = None
        self.reset_low = False
        self.schedule = None
        self.distributor = Distributor(self.rng.randrange(BLOCK_PERIOD))
        self.lc_driven = None
        # one-cycle link manager commands, set by a schedule
        self.retrain = False
        self.session_end = False
        # slot start of a hole that the known issues list, and the listed failures seen
        self.listed_hole = None
        self.listed = []
        self.clear()
        self.stats = {"flits": 0, "kinds": {}, "valid_latency": [], "take_latency": [], "holes": 0,
                      "replays": 0, "full_cycles": 0, "discards": 0, "first_cycle_takes": 0,
                      "pauses_in_flit": 0, "departures": []}

    def clear(self):
        self.packer_current = None
        self.packer_beat = 0
        self.packer_gap = 0
        self.packer_force = False
        self.expected = deque()
        self.out_beats = []
        self.out_first_cycle = None
        self.out_entry = None
        self.lc = (1, 0, 0)
        self.lc_before = self.lc
        self.previous_take = None
        self.lc_report_at = None
        self.crc_due = deque()
        # Numbers of payload flits written in this session that have not been on the lanes
        self.unsent = set()

    # Inputs of one cycle
    def drive(self):
        dut = self.dut
        rng = self.rng
        if self.schedule:
            self.mode, self.width = self.schedule(self.cycle, self.mode, self.width)
        dut.rst_n.value = 0 if self.reset_low else 1
        dut.tx_mode.value = self.mode
        dut.tx_width.value = self.width
        dut.retrain.value = int(self.retrain)
        dut.session_end.value = int(self.session_end)
        self.retrain = False
        self.session_end = False
        self.seen_mode, self.seen_width = self.driven
        self.driven = (self.mode, self.width)

        # distributor
        ready = False
        if not self.reset_low:
            if self.cycle == self.listed_hole and self.listed_slot_empty():
                # The lanes leave a slot with no beat on offer to filler. Only this slot start
                # does so, and every other one takes a beat, so a hole there fails the run.
                text = f"no beat on beat_out at the slot start at cycle {self.cycle}"
                self.listed.append(ShortFillerHole(text))
                dut._log.error(f"{text}, sent as filler (known issues)")
            else:
                ready = self.distributor.ready(self.cycle, self.seen_mode, self.seen_width)
        dut.beat_ready.value = int(ready)
        self.ready = ready

        # packer
        if self.packer_current is None and not self.reset_low:
            if self.packer_force or (self.packer_gap == 0 and rng.random() < self.packer_rate):
                self.packer_current = packer_flit(rng)
                self.packer_beat = 0
                self.packer_force = False
            elif self.packer_gap:
                self.packer_gap -= 1
        if self.packer_current is not None:
            beats = split_beats(self.packer_current)
            dut.flit_valid.value = 1
            dut.flit_data.value = beats[self.packer_beat]
            dut.flit_parity.value = group_parity(beats[self.packer_beat])
            dut.flit_last.value = int(self.packer_beat == FLIT_BEATS - 1)
        else:
            dut.flit_valid.value = 0
            dut.flit_data.value = 0
            dut.flit_parity.value = 0
            dut.flit_last.value = 0

        # retry buffer and replay controller
        replay = self.replay
        if not self.reset_low:
            replay.step()
        dut.next_seq.value = replay.next_seq
        dut.retry_full.value = int(replay.full())
        dut.replay_pending.value = int(bool(replay.offers))
        dut.replay_seq.value = replay.offers[0] if replay.offers else 0
        beat = replay.beat(self.cycle)
        self.replay_beat = beat
        dut.replay_beat_valid.value = int(beat is not None)
        dut.replay_beat_data.value = beat[1] if beat else 0
        dut.replay_beat_last.value = int(beat is not None and beat[0] == FLIT_BEATS - 1)

        # link control and credit counters, changing under the sequencer, which places
        # those of the cycle before
        self.lc_before = self.lc
        if self.lc_driven is not None:
            # a new value in every cycle, so the link control of a beat 0 names the cycle that offered it
            self.lc = (1 + self.cycle % 3, self.cycle % SEQ_SPACE, (self.cycle // SEQ_SPACE) & 0xFFFFF)
            self.lc_driven[link_ctrl_value(*self.lc)] = self.cycle
        elif rng.random() < 0.5:
            self.lc = (rng.randrange(1, 4), rng.randrange(SEQ_SPACE), rng.getrandbits(20))
        dut.lc_kind.value = self.lc[0]
        dut.lc_seq.value = self.lc[1]
        dut.grant_counter.value = self.lc[2]

    def listed_slot_empty(self):
        """A slot starts in this cycle and the registered offer has no beat for it."""
        starts = not self.distributor.takes and self.distributor.slot_start(self.cycle, self.seen_width) \
            and self.seen_mode in (MODE_CONTROL, MODE_FLITS)
        return starts and not int(self.dut.beat_valid.value)

    # Outputs of the same cycle, and the handshakes at its closing edge
    def sample(self):
        dut = self.dut
        replay = self.replay
        flit_ready = int(dut.flit_ready.value)
        write_valid = int(dut.write_valid.value)
        write_first = int(dut.write_first.value)
        write_last = int(dut.write_last.value)
        replay_start = int(dut.replay_start.value)
        beat_valid = int(dut.beat_valid.value)
        beat_first = int(dut.beat_first.value)
        lc_taken = int(dut.lc_taken.value)
        events = int(dut.events.value)
        crc_valid = int(dut.write_crc_valid.value)
        if self.reset_low:
            assert not (flit_ready or write_valid or replay_start or beat_valid or lc_taken or crc_valid
                        or int(dut.replay_beat_ready.value)), f"transfer offered in reset, cycle {self.cycle}"
            self.lc_report_at = None
            return

        assert not int(dut.transmit_state.value), f"parity alarm without an upset, cycle {self.cycle}"

        # link control taken at a beat 0, reported in the next cycle
        assert lc_taken == int(self.lc_report_at == self.cycle), f"tx_lc.taken at cycle {self.cycle}"

        # stored CRC of each new flit, a fixed time after its last beat
        due = bool(self.crc_due) and self.crc_due[0][0] == self.cycle
        assert crc_valid == int(due), f"stored CRC valid {crc_valid} at cycle {self.cycle}"
        if due:
            assert int(dut.write_crc.value) == self.crc_due.popleft()[1], f"stored CRC at cycle {self.cycle}"

        if replay.full():
            self.stats["full_cycles"] += 1

        # boundary decision, observed at the decision strobe
        decide = int(dut.u_dut.u_select.decide.value)
        if decide:
            self.last_decide = self.cycle
            pending = bool(replay.offers)
            packer = self.packer_current is not None and not replay.full()
            if self.seen_mode != MODE_FLITS:
                kind = "control"
            elif pending:
                kind = "replay"
            elif packer:
                kind = "new"
            else:
                kind = "idle"
            assert replay_start == (kind == "replay"), f"replay_start at cycle {self.cycle}, expected {kind}"
            assert write_first == (kind == "new"), f"payload choice at cycle {self.cycle}, expected {kind}"
            entry = Entry(kind, self.cycle, self.seen_mode)
            entry.steady = bool(self.distributor.takes)
            if kind == "replay":
                entry.seq = replay.offers[0]
                entry.beats = list(replay.store[entry.seq])
                replay.offers.popleft()
                replay.start(entry.seq)
                self.stats["replays"] += 1
            elif kind == "new":
                entry.seq = replay.next_seq
                entry.beats = split_beats(with_seq(self.packer_current, replay.next_seq))
            elif kind == "idle":
                entry.seq = replay.next_seq
            self.expected.append(entry)
        else:
            assert not replay_start and not write_first, f"transfer without a decision, cycle {self.cycle}"

        # packer beats and retry writes
        if self.packer_current is not None and flit_ready:
            beats = split_beats(self.packer_current)
            assert write_valid, "packer beat taken without a retry write"
            assert write_first == (self.packer_beat == 0)
            assert write_last == (self.packer_beat == FLIT_BEATS - 1)
            if self.packer_beat == 0:
                self.writing = (replay.next_seq, [])
                self.unsent.add(replay.next_seq)
                expected = split_beats(with_seq(self.packer_current, replay.next_seq))[0]
            else:
                expected = beats[self.packer_beat]
            assert int(dut.write_data.value) == expected, f"retry write beat {self.packer_beat}"
            self.writing[1].append(expected)
            self.packer_beat += 1
            if self.packer_beat == FLIT_BEATS:
                stored, crc = with_stored_crc(self.writing[1])
                replay.store[self.writing[0]] = stored
                self.crc_due.append((self.cycle + CRC_DELAY, crc))
                replay.advance = True
                self.packer_current = None
                self.packer_gap = self.rng.randrange(self.gap_max + 1)
        else:
            assert not write_valid, f"retry write without a packer beat, cycle {self.cycle}"

        # replay beats
        if self.replay_beat is not None and int(dut.replay_beat_ready.value):
            replay.beat_taken()

        # a flit chosen but not started is dropped when the mode leaves FLITS
        if self.seen_mode != MODE_FLITS:
            for entry in self.expected:
                if not entry.started and entry.kind != "control" and not entry.dropped:
                    entry.dropped = True
                    self.stats["discards"] += 1

        # beat 0 latency, from the decision to its first cycle valid on beat_out, counted only
        # while the mode lets the flit start
        if self.seen_mode not in (MODE_CONTROL, MODE_FLITS):
            for entry in self.expected:
                if entry.valid_cycle is None:
                    entry.mode = None
        if beat_valid and beat_first:
            for entry in self.expected:
                if not entry.started and not entry.dropped:
                    if entry.valid_cycle is None:
                        entry.valid_cycle = self.cycle
                    break

        # distributor takes
        if self.ready:
            self.distributor.took()
            if not beat_valid:
                self.stats["holes"] += 1
                raise AssertionError(f"hole on beat_out at cycle {self.cycle}")
            self.take_beat(events)
            self.previous_take = self.cycle
        else:
            assert not (events >> FLIT_SENT_BIT) & 1
        assert events & ~(1 << FLIT_SENT_BIT) == 0, "event outside the sequencer's field"

    def take_beat(self, events):
        dut = self.dut
        first = int(dut.beat_first.value)
        last = int(dut.beat_last.value)
        data = int(dut.beat_data.value)
        assert first == (len(self.out_beats) == 0), f"first flag at cycle {self.cycle}"
        assert last == (len(self.out_beats) == FLIT_BEATS - 1), f"last flag at cycle {self.cycle}"
        if first:
            while self.expected and self.expected[0].dropped:
                self.expected.popleft()
            assert self.expected, f"flit sent without a decision, cycle {self.cycle}"
            entry = self.expected.popleft()
            entry.started = True
            self.out_entry = entry
            self.out_first_cycle = self.cycle
            self.out_lc = self.lc_before
            self.out_mode = self.distributor.slot_mode
            self.out_next_seq = self.replay.next_seq
            carries = entry.kind != "control"
            if carries:
                self.lc_report_at = self.cycle + 1
            if carries and self.lc_driven is not None:
                offered = self.lc_driven.get(data >> (8 * LC_BYTES.start) & 0xFFFFFFFF)
                assert offered is not None, f"link control of no offer in the beat 0 at cycle {self.cycle}"
                self.stats["lc_step"].append(self.cycle - offered)
            # FLITS_SENT leaves out replays, and a flit whose number has never been on the
            # lanes is no replay, so a payload flit counts the first time its beat 0 leaves
            sent = (events >> FLIT_SENT_BIT) & 1
            payload = entry.kind in ("new", "replay")
            first_time = payload and entry.seq in self.unsent
            assert sent == int(first_time), (
                f"flit_sent {sent} for the {entry.kind} flit {entry.seq} at cycle {self.cycle}, "
                f"{'never' if first_time else 'already'} on the lanes")
            if first_time:
                self.unsent.discard(entry.seq)
            if payload:
                self.stats["departures"].append((self.cycle, entry.seq, entry.kind, sent))
            if entry.valid_cycle is not None and entry.mode in (MODE_CONTROL, MODE_FLITS):
                self.stats["valid_latency"].append(entry.valid_cycle - entry.decided)
            pace = {WIDTH_X4: 1, WIDTH_X2: 2, WIDTH_X1: 4}.get(self.width, 4)
            back_to_back = self.previous_take is not None and self.cycle - self.previous_take <= pace + 1
            if entry.steady and back_to_back:
                self.stats["take_latency"].append(self.cycle - entry.decided)
        else:
            assert not (events >> FLIT_SENT_BIT) & 1
        self.out_beats.append(data)
        if last:
            self.check_flit()
            self.out_beats = []

    def check_flit(self):
        entry = self.out_entry
        flit = join_beats(self.out_beats)
        seq, flit_type, records = header_fields(flit)
        assert int.from_bytes(flit[CRC_BYTE:FEC_BYTE], "little") == crc64_xz(flit[:CRC_BYTE]), (
            f"CRC of the {entry.kind} flit taken at cycle {self.out_first_cycle}")
        assert flit[FEC_BYTE:] == bytes(6), "FEC bytes not zero"
        lc = int.from_bytes(flit[LC_BYTES], "little")
        self.stats["flits"] += 1
        self.stats["kinds"][entry.kind] = self.stats["kinds"].get(entry.kind, 0) + 1
        if entry.kind == "control":
            assert flit_type == FLIT_CONTROL and seq == 0 and records == 0 and lc == 0
            assert flit[6:CRC_BYTE] == bytes(CRC_BYTE - 6)
            assert self.out_mode in (MODE_CONTROL, MODE_FLITS)
            return
        assert self.out_mode == MODE_FLITS, f"{entry.kind} flit in a slot of mode {self.out_mode}"
        assert lc == link_ctrl_value(*self.out_lc), f"link control of the flit at {self.out_first_cycle}"
        if entry.kind == "idle":
            assert flit_type == FLIT_IDLE and records == 0
            assert seq == entry.seq == self.out_next_seq, f"idle seq {seq}, N {self.out_next_seq}"
            assert flit[6:CRC_BYTE] == bytes(CRC_BYTE - 6)
            return
        expected = join_beats(entry.beats)
        assert flit_type == FLIT_PAYLOAD and seq == entry.seq
        assert flit[:2] == expected[:2] and flit[6:CRC_BYTE] == expected[6:CRC_BYTE], (
            f"{entry.kind} flit {entry.seq} body")

    async def start(self, cycles_in_reset=3, training=True):
        global CLOCK_STARTED
        if not CLOCK_STARTED:
            # reset low by the first rising edge
            self.dut.rst_n.value = 0
            Clock(self.dut.clk, 10, unit="ns").start()
            CLOCK_STARTED = True
        training = training and self.schedule is None
        target = self.mode
        if training:
            # filler from the reset on, then control flits, then the mode under test, as the
            # link manager does. The sequencer reads the mode of the last reset cycle in the
            # first cycle after it.
            self.mode = MODE_FILLER
        await self.reset(cycles_in_reset)
        if training:
            await self.run(self.rng.randrange(20, 60))
            self.mode = MODE_CONTROL
            await self.run(self.rng.randrange(50, 200))
            self.mode = target

    async def tick(self, upset=None):
        await FallingEdge(self.dut.clk)
        self.drive()
        if upset:
            upset()
        await ReadOnly()
        self.sample()
        self.cycle += 1

    async def reset(self, cycles):
        self.reset_low = True
        self.replay.reset()
        self.clear()
        for _ in range(cycles):
            await self.tick()
        self.reset_low = False
        # the distributor leaves reset with the sequencer, its first slot a few cycles on
        self.distributor = Distributor(self.cycle + 3)

    async def run(self, cycles):
        for _ in range(cycles):
            await self.tick()

    def raise_listed(self):
        """Raises the first failure that the known issues list, once every other check has passed."""
        if self.listed:
            raise self.listed[0]

    def finish(self, min_flits=50):
        stats = self.stats
        self.dut._log.info(f"stats: flits {stats['flits']} kinds {stats['kinds']} replays {stats['replays']} "
                           f"discards {stats['discards']} full cycles {stats['full_cycles']}")
        if stats["valid_latency"]:
            self.dut._log.info(f"decision to beat 0 valid: max {max(stats['valid_latency'])}, "
                               f"decision to beat 0 taken: "
                               f"{ {v: stats['take_latency'].count(v) for v in set(stats['take_latency'])} }")
        assert stats["holes"] == 0
        assert stats["flits"] >= min_flits, f"only {stats['flits']} flits"
        assert all(latency <= DECISION_TO_VALID for latency in stats["valid_latency"])
        assert all(DECISION_TO_VALID <= latency <= DECISION_TO_VALID + 1 for latency in stats["take_latency"])


def reference_crc_check():
    assert crc64_xz(b"123456789") == 0x995DC9BBDF1939FA


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def flits_x4_random(dut):
    reference_crc_check()
    env = Env(dut, seed=11, ack_rate=0.06, offer_rate=0.03)
    await env.start()
    await env.run(6000)
    env.finish(min_flits=600)
    assert env.stats["kinds"].get("replay", 0) > 20 and env.stats["kinds"].get("new", 0) > 200
    assert len(set(env.stats["take_latency"])) >= 1


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def flits_x2_x1(dut):
    for seed, width in ((21, WIDTH_X2), (22, WIDTH_X1)):
        env = Env(dut, seed=seed, width=width, bubble_rate=0.3, ack_rate=0.04, offer_rate=0.05)
        await env.start()
        await env.run(5000)
        env.finish(min_flits=100)
        assert env.stats["kinds"].get("replay", 0) > 20


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def back_to_back_and_late_packer(dut):
    # gap 0 and rate 1: the packer is always ready; then rare, late flits
    env = Env(dut, seed=31, packer_rate=1.0, gap_max=0, offer_rate=0.0, ack_rate=0.9)
    await env.start()
    await env.run(2500)
    assert env.stats["kinds"].get("idle", 0) <= 2, "idle flits while the packer was ready"
    env.packer_rate = 0.02
    env.gap_max = 40
    await env.run(2500)
    env.finish(min_flits=500)
    assert env.stats["kinds"].get("idle", 0) > 50


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def full_retry_window(dut):
    env = Env(dut, seed=41, packer_rate=1.0, gap_max=0, offer_rate=0.0, ack_rate=0.0)
    await env.start()
    await env.run(1500)
    assert env.replay.full(), "window never filled"
    assert env.stats["full_cycles"] > 500
    assert env.stats["kinds"].get("new", 0) == 64
    env.replay.ack_rate = 0.5
    await env.run(1500)
    env.finish(min_flits=200)
    assert env.stats["kinds"].get("new", 0) > 120


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def replay_offers_change(dut):
    # offers appear, change and retire under the sequencer, replay beats with bubbles
    env = Env(dut, seed=51, offer_rate=0.2, ack_rate=0.05, bubble_rate=0.0)
    await env.start()
    await env.run(4000)
    env.finish(min_flits=400)
    assert env.stats["kinds"].get("replay", 0) > 150


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def replay_bubble_x4(dut):
    # At x4 the fetch cannot catch up with the distributor, so the decision lead's spare
    # cycle absorbs one replay bubble per block period
    env = Env(dut, seed=52, offer_rate=0.3, ack_rate=0.05, bubble_rate=0.5, bubble_spacing=BLOCK_PERIOD)
    await env.start()
    await env.run(3000)
    # after a bubble the decisions run one cycle late until the next block
    env.stats["take_latency"] = [latency for latency in env.stats["take_latency"] if latency != 3]
    env.finish(min_flits=300)
    assert env.replay.last_bubble > 2 * BLOCK_PERIOD, "no bubble in the last block period"
    assert env.stats["kinds"].get("replay", 0) > 100


def legal_mode_schedule(rng, mean_hold):
    """tx_mode as the link manager moves it: lock, check, up, retrain, disable."""
    state = {"until": 0}
    successors = {
        MODE_OFF: [MODE_FILLER],
        MODE_FILLER: [MODE_CONTROL, MODE_CONTROL, MODE_OFF],
        MODE_CONTROL: [MODE_FLITS, MODE_FLITS, MODE_FILLER],
        MODE_FLITS: [MODE_FILLER, MODE_FILLER, MODE_OFF],
    }

    def schedule(cycle, mode, width):
        if cycle < state["until"]:
            return mode, width
        state["until"] = cycle + rng.randrange(1, 2 * mean_hold)
        if mode in (MODE_CONTROL, MODE_FLITS):
            return rng.choice(successors[mode]), width
        new_mode = rng.choice(successors[mode])
        # the width only changes while no flits are sent
        if new_mode == MODE_CONTROL:
            # training keeps blocks going for a while before check
            state["until"] = cycle + rng.randrange(1, 2 * mean_hold)
            return mode if rng.random() < 0.3 else new_mode, rng.choice((WIDTH_X4, WIDTH_X2, WIDTH_X1))
        return new_mode, width

    return schedule


async def random_mode_changes(dut, seed, listed_hole=None):
    env = Env(dut, seed=seed, offer_rate=0.05, ack_rate=0.1)
    env.listed_hole = listed_hole
    env.mode = MODE_OFF
    env.stats["width_grows_in_slot"] = 0
    env.stats["discard_then_x4_control"] = 0
    schedule = legal_mode_schedule(env.rng, mean_hold=60)
    flits_end = {"cycle": None, "discards": 0}

    def traced(cycle, mode, width):
        new = schedule(cycle, mode, width)
        if new[1] > width and env.distributor.takes:
            env.stats["width_grows_in_slot"] += 1

        # CONTROL at x4 within one x1 flit time of a FLITS end that discarded a flit
        if mode == MODE_FLITS and new[0] != MODE_FLITS:
            flits_end.update(cycle=cycle, discards=env.stats["discards"])
        if new[0] == MODE_CONTROL and mode != MODE_CONTROL and new[1] == WIDTH_X4 \
                and flits_end["cycle"] is not None and cycle - flits_end["cycle"] < 4 * FLIT_BEATS \
                and env.stats["discards"] > flits_end["discards"]:
            env.stats["discard_then_x4_control"] += 1

        if MODE_TRACE and new != (mode, width):
            dut._log.info("cycle %d mode %d width %d", cycle, *new)
        return new

    env.schedule = traced
    await env.start()
    await env.run(24000)
    env.finish(min_flits=300)
    kinds = env.stats["kinds"]
    assert kinds.get("control", 0) > 50 and kinds.get("idle", 0) + kinds.get("new", 0) > 100
    assert env.stats["discards"] > 10
    env.raise_listed()
    return env


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def mode_changes(dut):
    await random_mode_changes(dut, MODE_SEED)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def mode_changes_width_grows(dut):
    # Seed 66 moves x1 to x4 four cycles after CONTROL ends, with an x1 control flit still on
    # the lanes, which overflowed the output buffer while decisions were paced by the new width
    env = await random_mode_changes(dut, 66)
    assert env.stats["width_grows_in_slot"] > 0, "the width never grew during a slot"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def mode_changes_discard_before_control(dut):
    # Seed 63 discards a flit when FLITS ends and enters CONTROL at x4 after a short FILLER.
    # The discarded flit's beats were left in the cycles due, so the first control slot found
    # no flit.
    env = await random_mode_changes(dut, 63)
    assert env.stats["discard_then_x4_control"] > 0, "no x4 CONTROL soon after a discard"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def mode_changes_short_filler(dut):
    # Seed 79 leaves FLITS for two cycles of FILLER and enters CONTROL at x1. The idle flit
    # chosen in FLITS is discarded, and no control flit can be fetched before the slot start at
    # cycle 807. That slot goes out as filler and the run goes on to its end.
    await random_mode_changes(dut, 79, listed_hole=SHORT_FILLER_HOLE)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def discard_after_decision(dut):
    # FLITS ends in the cycle after a decision, while the previous flit's last beat is
    # still on its way into the output buffer
    env = Env(dut, seed=65, offer_rate=0.05)
    await env.start()
    state = {"since": 0}

    def schedule(cycle, mode, width):
        state["since"] += 1
        if mode == MODE_FLITS and state["since"] > 40 and env.last_decide == cycle - 1:
            state["since"] = 0
            return MODE_FILLER, width
        if mode == MODE_FILLER and state["since"] > 30:
            state["since"] = 0
            return MODE_CONTROL, width
        if mode == MODE_CONTROL and state["since"] > 30:
            state["since"] = 0
            return MODE_FLITS, width
        return mode, width

    env.schedule = schedule
    await env.run(5000)
    env.finish(min_flits=200)
    assert env.stats["discards"] > 20


async def retrain_on_waiting_new_flit(env, limit=3000):
    """Retrain in a cycle in which the beat 0 of a new flit waits on beat_out and no slot takes
    it, so the retrain reaches the sequencer with that beat still at the head of its output
    buffer. The mode leaves FLITS in the same cycle, as the link manager moves it. Returns the
    flit's entry and the cycle of the retrain."""
    dut = env.dut
    found = {}

    def schedule(cycle, mode, width):
        if found or mode != MODE_FLITS or env.driven[0] != MODE_FLITS:
            return mode, width
        if not (int(dut.beat_valid.value) and int(dut.beat_first.value)):
            return mode, width
        if env.distributor.takes or env.distributor.slot_start(cycle, env.driven[1]) or env.replay.stream:
            return mode, width
        head = next((entry for entry in env.expected if not entry.started and not entry.dropped), None)
        if head is None or head.kind != "new":
            return mode, width
        found.update(entry=head, cycle=cycle)
        env.retrain = True
        return MODE_FILLER, width

    env.schedule = schedule
    for _ in range(limit):
        await env.tick()
        if found:
            break
    env.schedule = None
    assert found, f"no new flit waited on beat_out outside a slot start in {limit} cycles"
    return found["entry"], found["cycle"]


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def flushed_flit_first_in_goback(dut):
    # A retrain flushes a new flit whose beat 0 waits in the output buffer. Its number first
    # reaches the lanes in the go-back at link-up, so FLITS_SENT counts it there, exactly once,
    # and counts none of the replays of numbers that had left before it
    env = Env(dut, seed=91, width=WIDTH_X1, ack_rate=0.1, offer_rate=0.01)
    env.replay.retire_rate = 0.0
    await env.start()
    rounds = []
    for _ in range(4):
        await env.run(env.rng.randrange(300, 900))

        # acks held from a few flits before the retrain until the flushed flit has been
        # replayed twice, and no new offers from the retrain on
        env.replay.ack_hold = 1 << 20
        await env.run(200)
        entry, retrain_cycle = await retrain_on_waiting_new_flit(env)
        env.replay.offers.clear()
        env.replay.offer_rate = 0.0
        flushes = 0
        for _ in range(env.rng.randrange(20, 60)):
            await env.tick()
            flushes += int(dut.u_dut.u_merge.flush.value)
        assert flushes == 1, f"{flushes} output buffer flushes after the retrain at cycle {retrain_cycle}"
        assert entry.dropped and not entry.started, f"new flit {entry.seq} was not dropped"
        assert entry.seq in env.unsent, f"flit {entry.seq} was on the lanes before the retrain"
        env.mode = MODE_CONTROL
        await env.run(env.rng.randrange(50, 200))

        # link-up, with a go-back from the far end's expected number a few flits before the
        # flushed one, all of which left before the retrain
        replay = env.replay
        outstanding = (entry.seq - replay.oldest) % SEQ_SPACE
        assert outstanding < replay.outstanding(), f"flit {entry.seq} freed before it was sent"
        behind = min(env.rng.randrange(1, 5), outstanding)
        start = (entry.seq - behind) % SEQ_SPACE
        replay.oldest = start
        replay.offers = deque((start + i) % SEQ_SPACE for i in range((replay.next_seq - start) % SEQ_SPACE))
        assert replay.offers[-1] == entry.seq, "a new flit was written after the flushed one"
        env.mode = MODE_FLITS

        def leaves():
            return sum(1 for cycle, number, _, _ in env.stats["departures"]
                       if number == entry.seq and cycle > retrain_cycle)

        for _ in range(2000):
            await env.tick()
            if leaves() == 1 and not replay.offers:
                break
        else:
            raise AssertionError(f"go-back from {start} not sent in 2,000 cycles")

        # a selective replay of the flushed flit, now that it has left
        replay.offers.append(entry.seq)
        for _ in range(2000):
            await env.tick()
            if leaves() == 2:
                break
        else:
            raise AssertionError(f"selective replay of {entry.seq} not sent in 2,000 cycles")
        replay.ack_hold = 0
        replay.offer_rate = 0.01
        rounds.append((entry.seq, retrain_cycle, behind))

    await env.run(600)
    env.finish(min_flits=150)
    departures = env.stats["departures"]
    for seq, retrain_cycle, behind in rounds:
        times = [(kind, sent) for cycle, number, kind, sent in departures if number == seq and cycle > retrain_cycle]
        assert len(times) >= 2 and times[0][0] == "replay", f"flit {seq} left as {times}"
        assert [sent for _, sent in times] == [1] + [0] * (len(times) - 1), (
            f"flit_sent for flit {seq}, flushed at cycle {retrain_cycle}: {times}")
        earlier = [(cycle, number, sent) for cycle, number, kind, sent in departures
                   if cycle > retrain_cycle and (seq - number) % SEQ_SPACE in range(1, behind + 1)]
        assert len(earlier) >= behind and not any(sent for _, _, sent in earlier), (
            f"replays before flit {seq}: {earlier}")
    assert sum(behind for _, _, behind in rounds) >= len(rounds), "go-backs with no flit that had left"
    dut._log.info(f"flushed and replayed: {rounds}")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def session_end_restarts_count(dut):
    # Numbers start again from 0 after a session end, and each new flit of the next session
    # counts in FLITS_SENT when it first leaves
    env = Env(dut, seed=95, ack_rate=0.1, offer_rate=0.02)
    await env.start()
    for round_index in range(3):
        await env.run(env.rng.randrange(400, 1200))
        last = env.replay.next_seq
        assert last > 0, f"no payload flit before session end {round_index}"

        # the session ends outside FLITS, with no packer flit part-written
        env.mode = MODE_FILLER
        await env.run(40)
        assert (env.packer_current is None or env.packer_beat == 0) and not env.crc_due
        env.session_end = True
        env.replay.reset()
        env.unsent.clear()
        await env.tick()
        await env.run(env.rng.randrange(20, 60))
        env.mode = MODE_CONTROL
        await env.run(env.rng.randrange(50, 200))
        env.mode = MODE_FLITS
        since = env.cycle
        await env.run(600)
        counted = [number for cycle, number, kind, sent in env.stats["departures"]
                   if cycle > since and kind == "new" and sent]
        assert counted[:8] == list(range(8)), (
            f"new flits counted after session end {round_index} (numbers up to {last - 1} before): "
            f"{counted[:8]}")
    env.finish(min_flits=400)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def control_mode_only(dut):
    env = Env(dut, seed=71)
    env.mode = MODE_CONTROL
    for width in (WIDTH_X4, WIDTH_X1, WIDTH_X2):
        env.width = width
        await env.start()
        await env.run(1200)
        assert set(env.stats["kinds"]) == {"control"}
        env.mode = MODE_FILLER
        await env.run(60)
        env.mode = MODE_CONTROL
    env.finish(min_flits=150)
    assert env.replay.next_seq == 0, "payload flit written in CONTROL mode"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def reset_under_traffic(dut):
    env = Env(dut, seed=81, offer_rate=0.05)
    await env.start()
    for round_index in range(8):
        await env.run(env.rng.randrange(200, 900))
        await env.reset(env.rng.randrange(1, 4))
        # a packer beat offered in the first cycle after reset is taken in that cycle
        env.packer_force = True
        await env.tick()
        assert int(dut.write_first.value) == 1, f"first-cycle packer beat not taken, round {round_index}"
        env.stats["first_cycle_takes"] += 1
    await env.run(500)
    env.finish(min_flits=300)
    assert env.stats["first_cycle_takes"] == 8


# pytest entry points, one build shared by the cocotb tests
RTL = [
    "um_pkg.sv",
    "lib/um_vote_reg.sv",
    "if/um_flit_if.sv",
    "if/um_retry_if.sv",
    "if/um_tx_lc_if.sv",
    "if/um_credit_if.sv",
    "if/um_tx_beat_if.sv",
    "if/um_link_status_if.sv",
    "sequencer/um_crc64_table_pkg.sv",
    "sequencer/um_crc64_pipe.sv",
    "sequencer/um_flit_select.sv",
    "sequencer/um_lc_merge.sv",
    "sequencer/um_sequencer.sv",
]
TESTBENCH = [
    "dv/checkers/um_reset_seen.sv",
    "dv/checkers/um_sequencer_checker.sv",
    "dv/tests/unit/sequencer/um_sequencer_tb.sv",
]


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def reset_at_stored_crc(dut):
    """Resets whose first cycle is the stored CRC strobe of a flit, or one or two cycles before it.
    No strobe may show in reset, and the flits after each reset are checked as usual."""
    env = Env(dut, seed=83, offer_rate=0.05)
    await env.start()
    placed = 0
    for lead in range(CRC_DELAY):
        for _ in range(3):
            await env.run(env.rng.randrange(50, 200))
            for _ in range(2000):
                if env.crc_due and env.crc_due[0][0] == env.cycle + lead:
                    break
                await env.tick()
            else:
                raise AssertionError(f"no flit closed in 2,000 cycles (lead {lead})")
            await env.reset(env.rng.randrange(1, 4))
            placed += 1
    await env.run(500)
    env.finish(min_flits=100)
    assert placed == 3 * CRC_DELAY


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def taken_report_copy_flipped(dut):
    """One copy of the taken report flips, 12 times in a report cycle and 12 times between.

    The vote must keep tx_lc.taken exactly on the cycle after each beat 0 with link control."""
    env = Env(dut, seed=31, ack_rate=0.06, offer_rate=0.03)
    await env.start()
    report = dut.u_dut.u_merge.u_link_ctrl_taken
    flips = {"report": 0, "between": 0}

    def upset():
        kind = "report" if env.lc_report_at == env.cycle else "between"
        if flips[kind] >= 12 or (kind == "between" and env.rng.random() > 0.05):
            return
        handle = getattr(report, f"copy{(flips['report'] + flips['between']) % 3}_q")
        handle.value = int(handle.value) ^ 1
        flips[kind] += 1

    for _ in range(6000):
        await env.tick(upset)
    env.finish(min_flits=600)
    assert flips == {"report": 12, "between": 12}, flips


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def link_ctrl_copy_flipped(dut):
    """One copy of the link-control register flips a random bit in the cycle a beat 0 leaves.

    The vote must keep the link control of every flit exactly as the model expects, over 24
    flips spread over the three copies."""
    env = Env(dut, seed=35, ack_rate=0.06, offer_rate=0.05)
    await env.start()
    register = dut.u_dut.u_merge.u_link_ctrl
    flips = {"count": 0}

    def upset():
        if not (env.distributor.takes and env.distributor.takes[0] == env.cycle
                and len(env.out_beats) == 0):
            return
        if flips["count"] >= 24:
            return
        handle = getattr(register, f"copy{flips['count'] % 3}_q")
        handle.value = int(handle.value) ^ (1 << env.rng.randrange(32))
        flips["count"] += 1

    for _ in range(6000):
        await env.tick(upset)
    env.finish(min_flits=600)
    assert flips["count"] == 24, flips


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def link_ctrl_to_beat0(dut):
    """Cycles from a change of the offered link control to the beat 0 that carries it.

    Together with the receive checker's share this is the link-control step of the latency
    table, which must stay within its budget."""
    env = Env(dut, seed=37, ack_rate=0.06, offer_rate=0.03)
    env.lc_driven = {}
    env.stats["lc_step"] = []
    await env.start()
    await env.run(4000)
    env.finish(min_flits=400)
    steps = env.stats["lc_step"]
    counts = {step: steps.count(step) for step in sorted(set(steps))}
    figure = RECEIVER_LC_CYCLES + max(steps)
    dut._log.info(f"offer change to beat 0 taken: {counts} over {len(steps)} flits, link control "
                  f"chosen to beat 0 on the lanes: {RECEIVER_LC_CYCLES} + {max(steps)} = {figure} "
                  f"cycles, budget {LC_STEP_BUDGET}")
    assert len(steps) >= 300, f"only {len(steps)} flits with link control"
    assert len(counts) == 1, f"offer change to beat 0 varies: {counts}"
    assert figure <= LC_STEP_BUDGET, f"link control step {figure} cycles, budget {LC_STEP_BUDGET}"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def command_copies_flipped(dut):
    """One copy of the mode or width flips at slot starts, mid-flit and during replays.

    Every bit of every copy is flipped at each of these points under packer and replay
    traffic at x4 and x1, and the model must still match exactly."""
    targets = [(register, copy, bit) for register in ("u_mode_seen", "u_width_seen")
               for copy in range(3) for bit in (0, 1)]
    for seed, width in ((33, WIDTH_X4), (34, WIDTH_X1)):
        env = Env(dut, seed=seed, width=width, ack_rate=0.06, offer_rate=0.05)
        await env.start()
        flips = {"slot start": 0, "mid-flit": 0, "replay": 0}
        state = {"target": 0}

        def upset():
            if env.distributor.takes and env.distributor.takes[0] == env.cycle \
                    and len(env.out_beats) == 0:
                point = "slot start"
            elif len(env.out_beats) == FLIT_BEATS // 2:
                point = "mid-flit"
            elif env.replay.stream:
                point = "replay"
            else:
                return
            if flips[point] >= 2 * len(targets) or env.rng.random() > 0.1:
                return
            register, copy, bit = targets[state["target"] % len(targets)]
            handle = getattr(getattr(dut.u_dut, register), f"copy{copy}_q")
            handle.value = int(handle.value) ^ (1 << bit)
            state["target"] += 1
            flips[point] += 1

        for _ in range(8000):
            await env.tick(upset)
        env.finish(min_flits=150)
        assert all(count >= len(targets) for count in flips.values()), flips
        assert env.stats["kinds"].get("replay", 0) > 10


@pytest.mark.parametrize(
    "testcase",
    [
        "flits_x4_random",
        "flits_x2_x1",
        "back_to_back_and_late_packer",
        "full_retry_window",
        "replay_offers_change",
        "replay_bubble_x4",
        "mode_changes",
        "mode_changes_width_grows",
        "mode_changes_discard_before_control",
        pytest.param(
            "mode_changes_short_filler",
            marks=pytest.mark.xfail(
                raises=ShortFillerHole,
                strict=True,
                reason="a slot start two cycles after FLITS ends finds no beat (known issues)",
            ),
        ),
        "discard_after_decision",
        "flushed_flit_first_in_goback",
        "session_end_restarts_count",
        "control_mode_only",
        "reset_under_traffic",
        "reset_at_stored_crc",
        "taken_report_copy_flipped",
        "link_ctrl_copy_flipped",
        "link_ctrl_to_beat0",
        "command_copies_flipped",
    ],
)
def test_sequencer(testcase):
    run(
        name="sequencer",
        toplevel="um_sequencer_tb",
        rtl=RTL,
        sources=TESTBENCH,
        testcase=testcase,
        shared=True,
        listed=ShortFillerHole if testcase == "mode_changes_short_filler" else None,
    )


if __name__ == "__main__":
    pytest.main([__file__])
