"""Ingress crossing against the ingress model: clock ratios, port and core resets, sessions."""

import functools
import random
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent.parent / "top"))

import modelpath  # noqa: E402,F401
from clocks import drive_clock, period_ps  # noqa: E402
from ingress_bench import FULL_KEEP, Source, index_of, message_of  # noqa: E402
from model.port_ingress import (  # noqa: E402
    ABORT_BEAT,
    FIFO_DEPTH,
    Beat,
    CrossingError,
    IngressModel,
    beat_parity,
)

from cocotb_run import run  # noqa: E402

SEED = 6640
CORE_MHZ = 80.0
CORE_PS = period_ps(CORE_MHZ)
WATCHDOG_US = 400
# Both clocks first rise here rather than at 0 ps, where Verilator may settle the design and a
# bound checker at different times
CLOCK_START_PS = 1000


class Tied:
    """Two clock inputs driven as one, so their edges fall in the same time step."""

    def __init__(self, *signals):
        self.signals = signals

    @property
    def value(self):
        return self.signals[0].value

    @value.setter
    def value(self, level):
        for signal in self.signals:
            signal.value = level


# Environments of the running case, whose models raise their deferred failures at its end
ENVS = []


def crossing_test(body):
    @functools.wraps(body)
    async def case(dut):
        ENVS.clear()
        await body(dut)
        for env in ENVS:
            env.finish()

    return cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")(case)


class Env:
    """Clocks, source, sink and the model around one um_ingress_crossing."""

    def __init__(self, dut, seed, port_mhz, phase_ps=0, ppm=0.0, jitter=0.0, tied=False):
        ENVS.append(self)
        self.dut = dut
        self.tied = tied
        self.rng = random.Random(seed)
        self.port_mhz = port_mhz
        self.phase_ps = phase_ps
        self.ppm = ppm
        self.jitter = jitter
        self.model = IngressModel(log=dut._log.info)
        self.source = Source(random.Random(seed + 1))
        self.sink_rng = random.Random(seed + 2)
        self.delivered = []
        self.port_clock = None

        # Stimulus, read at every falling edge for the coming cycle
        self.core_reset_low = True
        self.core_reset_pulse = 0
        self.port_reset_low = True
        self.port_reset_pulse = 0
        self.session = False
        self.sink_ready = 1.0
        self.script = None

        self.port_edges = 0
        self.core_edges = 0
        self.port_reset_changes = [(0, 0)]
        self.port_reset_checks = 0
        # Drive tvalid the other way for a picosecond in every port cycle, to see that tready
        # does not follow it
        self.probe_ready = False
        self.ready_probes = 0

    # Clocks and coroutines

    def start(self, port_clock_delay_ps=None):
        dut = self.dut
        dut.rst_n.value = 0
        dut.session.value = 0
        dut.core_tready.value = 0
        dut.s_rst_n.value = 0
        dut.s_tvalid.value = 0
        dut.s_tdata.value = 0
        dut.s_tkeep.value = 0
        dut.s_tlast.value = 0
        dut.clk.value = 0
        dut.s_clk.value = 0
        core_clock = Tied(dut.clk, dut.s_clk) if self.tied else dut.clk
        cocotb.start_soon(drive_clock(core_clock, CORE_MHZ, CLOCK_START_PS,
                                      rng=random.Random(self.rng.random())))
        if not self.tied and port_clock_delay_ps is None:
            self.start_port_clock()
        elif not self.tied:
            cocotb.start_soon(self._late_port_clock(port_clock_delay_ps))
        cocotb.start_soon(self._core_side())
        cocotb.start_soon(self._port_side())

    async def _late_port_clock(self, delay_ps):
        await Timer(delay_ps, unit="ps")
        self.start_port_clock()

    def start_port_clock(self):
        self.port_clock = cocotb.start_soon(
            drive_clock(self.dut.s_clk, self.port_mhz, CLOCK_START_PS + self.phase_ps, self.ppm,
                        self.jitter, random.Random(self.rng.random())))

    def stop_port_clock(self):
        self.port_clock.cancel()
        self.port_clock = None

    def port_period(self):
        return period_ps(self.port_mhz, self.ppm)

    async def _core_side(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            reset_low = self.core_reset_low or self.core_reset_pulse > 0
            if self.core_reset_pulse:
                self.core_reset_pulse -= 1
            session = self.session
            ready = not reset_low and self.sink_rng.random() < self.sink_ready
            dut.rst_n.value = 0 if reset_low else 1
            dut.session.value = int(session)
            dut.core_tready.value = int(ready)

            await ReadOnly()
            valid = int(dut.core_tvalid.value)
            pending = int(dut.core_pending.value)
            fault = int(dut.core_fault.value)
            in_reset = int(dut.core_port_reset.value)
            beat = None
            if valid and ready:
                data = int(dut.core_tdata.value)
                beat = Beat(data, int(dut.core_tkeep.value), bool(int(dut.core_tlast.value)))
                parity = int(dut.core_parity.value)

            await RisingEdge(dut.clk)
            now = round(get_sim_time(unit="ps"))
            self.core_edges += 1
            self.model.core_edge(now, reset_low, session, bool(pending), beat)
            if beat is not None:
                self.delivered.append(beat)
                if parity != beat_parity(beat.data):
                    raise CrossingError(f"parity {parity:#06x} of {beat} at {now} ps")
            if fault and not self.model.flush_pending():
                raise CrossingError(f"core_fault at {now} ps with no upset planted")
            self._check_port_reset_status(now, in_reset)

    def _check_port_reset_status(self, now, in_reset):
        # The synchronizer may take up to four core cycles and two port cycles
        changed, level = self.port_reset_changes[-1]
        settle = 4 * CORE_PS + 2 * self.port_period()
        if now - changed > settle and self.port_edges > 4:
            self.port_reset_checks += 1
            if in_reset != (0 if level else 1):
                raise CrossingError(f"core_port_reset {in_reset} at {now} ps, s_rst_n {level} "
                                    f"since {changed} ps")

    async def _port_side(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.s_clk)
            reset_low = self.port_reset_low or self.port_reset_pulse > 0
            if self.port_reset_pulse:
                self.port_reset_pulse -= 1
            if int(dut.s_rst_n.value) != (0 if reset_low else 1):
                self.port_reset_changes.append((round(get_sim_time(unit="ps")), 0 if reset_low else 1))
            dut.s_rst_n.value = 0 if reset_low else 1
            offer = self.source.cycle(reset_low)
            if self.probe_ready:
                dut.s_tvalid.value = int(offer is None)
                await Timer(1, unit="ps")
                probed = int(dut.s_tready.value)
            dut.s_tvalid.value = int(offer is not None)
            if offer is not None:
                dut.s_tdata.value = offer.data
                dut.s_tkeep.value = offer.keep
                dut.s_tlast.value = int(offer.last)

            await ReadOnly()
            ready = int(dut.s_tready.value)
            if self.probe_ready:
                self.ready_probes += 1
                if probed != ready:
                    raise CrossingError(f"tready follows tvalid at {get_sim_time(unit='ps')} ps")

            await RisingEdge(dut.s_clk)
            now = round(get_sim_time(unit="ps"))
            self.port_edges += 1
            self.model.port_edge(now, reset_low, bool(ready), offer is not None, offer)
            if offer is not None and ready and not reset_low and offer is self.source.offer:
                self.source.taken()
            if self.script is not None:
                try:
                    next(self.script)
                except StopIteration:
                    self.script = None

    # Steps of a test

    async def core_cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def port_cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.s_clk)

    async def wait_for(self, condition, limit_ns=20000, what="condition"):
        waited = 0
        while not condition():
            await Timer(100, unit="ns")
            waited += 100
            if waited > limit_ns:
                raise CrossingError(f"{what} not reached in {limit_ns} ns")

    async def run_script(self, script, limit_ns=40000):
        self.script = script
        await self.wait_for(lambda: self.script is None, limit_ns, "end of the script")

    async def power_on(self, port_clock_delay_ps=None):
        """The power-on rule: rst_n low for four core cycles, the port reset low from the port
        clock's first edge and through the fourth port edge after the reset edge."""
        self.start(port_clock_delay_ps)
        await self.core_cycles(4)
        self.core_reset_low = False
        if port_clock_delay_ps is None:
            await self.port_cycles(8)
        else:
            await self.wait_for(lambda: self.port_edges >= 6, 10 * port_clock_delay_ps // 1000)
        self.port_reset_low = False
        await self.wait_for(lambda: not self.model.flush_pending(), 20000, "end of the first flush")

    async def start_traffic(self, quiet=True):
        """Power-on, then a confirmed session. A quiet source sends only what a case queues."""
        if quiet:
            self.source.stopped = True
            self.source.idle = 0.0
        await self.power_on()
        self.session = True
        await Timer(round(8 * self.port_period()), unit="ps")

    async def settle(self, limit_ns=40000):
        """Ends every reset, confirms the session, stops new messages and checks that every beat
        the port took reached the sink."""
        self.core_reset_low = False
        self.port_reset_low = False
        self.session = True
        self.source.stopped = True
        self.sink_ready = 1.0
        if self.port_clock is None:
            self.start_port_clock()
        await self.wait_for(lambda: not self.model.flush_pending(), limit_ns, "end of the flush")
        await self.wait_for(lambda: self.source.offer is None and not self.source.beats, limit_ns,
                            "the source's last message taken")
        await Timer(round(20 * self.port_period() + 20 * CORE_PS), unit="ps")
        left = self.model.pending_beats()
        if left:
            raise CrossingError(f"{len(left)} beats taken at the port never reached the sink, "
                                f"first {left[0]}")
        stats = self.model.stats
        self.dut._log.info(f"{stats}, port reset status checked {self.port_reset_checks} times")

    def finish(self):
        self.model.finish()


def messages(beats):
    return [("abort", 0) if beat == ABORT_BEAT else (message_of(beat), index_of(beat)) for beat in beats]


def whole(message, length):
    return [(message, index) for index in range(length)]


def fresh(env):
    """Marks the delivered stream so far, so a case checks only what follows."""
    return len(env.delivered)


# Clock ratios


async def traffic(env, microseconds):
    """Random messages with a sink whose share of ready cycles is drawn again and again."""
    env.probe_ready = True
    env.source.idle = 0.1
    env.source.lengths = (1, 16)
    await env.start_traffic(quiet=False)
    end = get_sim_time(unit="ns") + microseconds * 1000
    while get_sim_time(unit="ns") < end:
        env.sink_ready = env.rng.choice([0.0, 0.3, 0.7, 1.0, 1.0])
        await Timer(env.rng.randrange(200, 1500), unit="ns")
    await env.settle()
    assert env.model.stats.delivered > 200
    assert env.model.stats.fifo_full_seen > 0, "the FIFO was never full"
    assert env.ready_probes > 500


@crossing_test
async def ratio_40(dut):
    await traffic(Env(dut, SEED, 40), 20)


@crossing_test
async def ratio_60(dut):
    await traffic(Env(dut, SEED + 1, 60), 20)


@crossing_test
async def ratio_80_phase_offset(dut):
    await traffic(Env(dut, SEED + 2, 80, phase_ps=4100), 20)


@crossing_test
async def ratio_80_plus_100_ppm(dut):
    await traffic(Env(dut, SEED + 3, 80, ppm=100), 20)


@crossing_test
async def ratio_80_tied_to_clk(dut):
    await traffic(Env(dut, SEED + 6, CORE_MHZ, tied=True), 20)


@crossing_test
async def ratio_100(dut):
    await traffic(Env(dut, SEED + 4, 100), 20)


@crossing_test
async def ratio_160(dut):
    await traffic(Env(dut, SEED + 5, 160), 20)


async def random_resets(env, segments):
    env.source.lengths = (1, 16)
    await env.start_traffic(quiet=False)
    rng = env.rng
    for _ in range(segments):
        choice = rng.random()
        if choice < 0.12:
            env.port_reset_pulse = rng.randint(1, 6)
        elif choice < 0.2:
            env.core_reset_pulse = rng.choice([1, 1, 3, 5])
            env.session = rng.random() < 0.3
        elif choice < 0.3:
            env.session = not env.session
        elif choice < 0.4:
            env.sink_ready = rng.choice([0.0, 0.1, 1.0])
        else:
            env.sink_ready = rng.uniform(0.2, 1.0)
        await Timer(rng.randrange(100, 800), unit="ns")
    await env.settle()
    stats = env.model.stats
    assert stats.flushes >= 2 and stats.port_resets >= 2 and stats.delivered > 100


def random_env(dut, seed):
    rng = random.Random(seed)
    return Env(dut, seed, rng.uniform(40, 160), phase_ps=rng.randrange(12500), jitter=0.02)


@crossing_test
async def random_ratio_jitter_resets_0(dut):
    await random_resets(random_env(dut, SEED + 10), 50)


@crossing_test
async def random_ratio_jitter_resets_1(dut):
    await random_resets(random_env(dut, SEED + 11), 50)


@crossing_test
async def random_ratio_jitter_resets_2(dut):
    await random_resets(random_env(dut, SEED + 12), 50)


@crossing_test
async def random_ratio_jitter_resets_3(dut):
    await random_resets(random_env(dut, SEED + 13), 50)


@crossing_test
async def random_ratio_jitter_resets_4(dut):
    await random_resets(random_env(dut, SEED + 14), 80)


@crossing_test
async def random_ratio_jitter_resets_5(dut):
    await random_resets(random_env(dut, SEED + 15), 80)


@crossing_test
async def random_ratio_jitter_resets_6(dut):
    await random_resets(random_env(dut, SEED + 16), 80)


@crossing_test
async def random_ratio_jitter_resets_7(dut):
    await random_resets(random_env(dut, SEED + 17), 80)


# Port resets alone


async def port_reset_at_each_beat(env, length=4):
    """A port reset in the cycle in which each beat is offered, and in the cycle after TLAST,
    with the next message's first beat offered in the first cycle after the reset."""
    await env.start_traffic()
    source = env.source
    aborts = 0
    for position in range(length + 1):
        mark = fresh(env)
        first = source.message + 1

        def script(position=position):
            # At beat 0 the message is queued with the reset, so the source offers it whole
            # after the reset
            source.queue_message(length)
            while len(source.taken_of(first)) < position:
                yield
            cycles = 1 + position % 3
            env.port_reset_pulse = cycles
            for _ in range(cycles):
                yield
            source.queue_message(2)

        await env.run_script(script())
        await env.settle()
        cut = 0 < position < length
        expected = whole(first, position if cut else length)
        expected += [("abort", 0)] if cut else []
        expected += whole(first + 1, 2)
        assert messages(env.delivered[mark:]) == expected, f"reset at beat {position}"
        aborts += cut
        assert env.model.stats.aborts == aborts
    assert env.model.stats.ordinary_checks >= 2, "first cycles after the resets not judged"


@crossing_test
async def port_reset_at_each_beat_40(dut):
    await port_reset_at_each_beat(Env(dut, SEED + 20, 40))


@crossing_test
async def port_reset_at_each_beat_160(dut):
    await port_reset_at_each_beat(Env(dut, SEED + 21, 160))


@crossing_test
async def port_reset_idle(dut):
    env = Env(dut, SEED + 22, 80, phase_ps=3000)
    await env.start_traffic()
    for cycles in (1, 3, 6):
        mark = fresh(env)
        env.source.garbage_in_reset = cycles != 3

        def script(cycles=cycles):
            env.port_reset_pulse = cycles
            for _ in range(cycles):
                yield
            env.source.queue_message(2)

        await env.run_script(script())
        await env.settle()
        assert messages(env.delivered[mark:]) == whole(env.source.message, 2)
    assert env.model.stats.aborts == 0
    assert env.model.stats.ordinary_checks == 3


@crossing_test
async def port_reset_with_full_fifo_waits_for_room(dut):
    env = Env(dut, SEED + 23, 80)
    await env.start_traffic()
    source = env.source
    first = source.queue_message(12)
    env.sink_ready = 0.0
    await env.port_cycles(40)
    # The model judges a ninth beat at the end of the run
    held = len(source.taken_of(first))
    assert held >= 8, f"took {held} beats with the FIFO free"
    env.port_reset_pulse = 1
    await env.port_cycles(2)
    second = source.queue_message(2)
    await env.port_cycles(20)
    assert len(source.taken_beats) == held, "a beat taken while the marker waits for room"
    await env.settle()
    assert messages(env.delivered) == whole(first, held) + [("abort", 0)] + whole(second, 2)


@crossing_test
async def port_reset_twice_while_marker_waits(dut):
    env = Env(dut, SEED + 24, 80)
    await env.start_traffic()
    source = env.source
    first = source.queue_message(12)
    env.sink_ready = 0.0
    await env.port_cycles(40)
    held = len(source.taken_of(first))
    env.port_reset_pulse = 1
    await env.port_cycles(4)
    env.port_reset_pulse = 2
    await env.port_cycles(4)
    second = source.queue_message(2)
    await env.port_cycles(20)
    assert len(source.taken_beats) == held, "a beat taken while the marker waits for room"
    await env.settle()
    assert messages(env.delivered) == whole(first, held) + [("abort", 0)] + whole(second, 2)


async def ninth_beat_after_source_pause(env):
    """The sink holds tready low and the source pauses after its eighth beat. The port still
    holds the full nine beats once the source offers again."""
    await env.start_traffic()
    source = env.source
    env.sink_ready = 0.0
    for pause in (1, 2, 3):
        mark = fresh(env)
        before = len(source.taken_beats)
        first = source.queue_message(8)
        second = first + 1

        def script(pause=pause):
            while len(source.taken_of(first)) < 8:
                yield
            for _ in range(pause):
                yield
            source.queue_message(6)

        env.script = script()
        await env.wait_for(lambda: env.script is None, 4000, "the second message")
        await env.port_cycles(40)
        held = len(source.taken_beats) - before
        assert held == FIFO_DEPTH, f"{held} beats held after a pause of {pause} cycles"
        env.sink_ready = 1.0
        await env.settle()
        assert messages(env.delivered[mark:]) == whole(first, 8) + whole(second, 6)
        env.sink_ready = 0.0


@crossing_test
async def ninth_beat_after_source_pause_80(dut):
    await ninth_beat_after_source_pause(Env(dut, SEED + 25, 80))


@crossing_test
async def ninth_beat_after_source_pause_160(dut):
    await ninth_beat_after_source_pause(Env(dut, SEED + 26, 160))


# Core resets


async def core_reset_mid_message(env, reset_cycles):
    await env.start_traffic()
    source = env.source
    first = source.queue_message(16)

    def script():
        while len(source.taken_of(first)) < 5:
            yield
        env.core_reset_pulse = reset_cycles
        env.session = False
        yield
        while not env.model.flush_pending():
            yield
        while env.model.flush_pending():
            yield
        source.queue_message(3)
        # The drain does not wait for a session
        while len(source.taken_of(first)) < 16:
            yield
        env.session = True

    await env.run_script(script())
    await env.settle()
    delivered = messages(env.delivered)
    assert delivered[-3:] == whole(first + 1, 3)
    assert all(pair[0] == first for pair in delivered[:-3])
    stats = env.model.stats
    assert stats.drained > 0 and stats.lost_at_port <= 4


@crossing_test
async def core_reset_1_cycle_mid_message_drains_source(dut):
    await core_reset_mid_message(Env(dut, SEED + 30, 40), 1)


@crossing_test
async def core_reset_3_cycles_mid_message_drains_source(dut):
    await core_reset_mid_message(Env(dut, SEED + 31, 40), 3)


@crossing_test
async def core_reset_3_cycles_mid_message_drains_source_160(dut):
    await core_reset_mid_message(Env(dut, SEED + 32, 160), 3)


@crossing_test
async def one_cycle_core_reset_at_40mhz(dut):
    env = Env(dut, SEED + 33, 40)
    await env.start_traffic()
    env.source.stopped = False
    for _ in range(4):
        env.core_reset_pulse = 1
        await env.core_cycles(3)
        assert env.model.flush_pending()
        await env.wait_for(lambda: not env.model.flush_pending(), 5000, "end of the flush")
        await Timer(env.rng.randrange(100, 900), unit="ns")
    await env.settle()
    assert env.model.stats.flushes == 5


@crossing_test
async def two_core_resets_one_cycle_apart(dut):
    env = Env(dut, SEED + 34, 40)
    env.source.lengths = (2, 10)
    await env.start_traffic(quiet=False)
    await Timer(700, unit="ns")
    env.core_reset_pulse = 1
    await env.core_cycles(2)
    env.core_reset_pulse = 1
    await env.core_cycles(2)
    await env.settle()
    assert env.model.stats.flushes == 2


@crossing_test
async def one_cycle_resets_at_160mhz(dut):
    env = Env(dut, SEED + 35, 160, jitter=0.02)
    env.source.lengths = (1, 8)
    await env.start_traffic(quiet=False)
    for _ in range(12):
        if env.rng.random() < 0.5:
            env.core_reset_pulse = 1
        else:
            env.port_reset_pulse = 1
        await Timer(env.rng.randrange(30, 400), unit="ns")
    await env.settle()


# Sessions


@crossing_test
async def session_end_keeps_waiting_messages(dut):
    env = Env(dut, SEED + 40, 80)
    await env.start_traffic()
    source = env.source
    env.sink_ready = 0.0
    first = source.queue_message(2)
    for _ in range(2):
        source.queue_message(2)
    await env.port_cycles(20)
    env.session = False
    await env.core_cycles(2)
    env.sink_ready = 1.0
    await env.core_cycles(30)
    assert messages(env.delivered) == whole(first, 2) + whole(first + 1, 2) + whole(first + 2, 2)
    await env.settle()


@crossing_test
async def marker_passes_while_session_is_down(dut):
    env = Env(dut, SEED + 41, 80)
    await env.start_traffic()
    source = env.source
    first = source.queue_message(12)

    def script():
        while len(source.taken_of(first)) < 3:
            yield
        env.session = False
        for _ in range(10):
            yield
        env.port_reset_pulse = 2

    await env.run_script(script())
    await env.core_cycles(40)
    taken = len(source.taken_of(first))
    assert taken < 12
    assert messages(env.delivered) == whole(first, taken) + [("abort", 0)]
    await env.settle()


@crossing_test
async def port_reset_after_bad_keep_still_aborts(dut):
    env = Env(dut, SEED + 42, 80)
    await env.start_traffic()
    source = env.source
    first = source.queue_message(5)
    bad = source.beats[1]
    source.beats[1] = Beat(bad.data, 0x0000FFFF, False)

    def script():
        while len(source.taken_of(first)) < 3:
            yield
        env.port_reset_pulse = 1

    await env.run_script(script())
    await env.settle()
    assert env.delivered[1].keep == 0x0000FFFF
    assert messages(env.delivered) == whole(first, 3) + [("abort", 0)]


# Resets that overlap


@crossing_test
async def s_axis_core_reset_then_port_reset_before_drain(dut):
    env = Env(dut, SEED + 50, 40)
    await env.start_traffic()
    source = env.source
    first = source.queue_message(16)

    def script():
        while len(source.taken_of(first)) < 3:
            yield
        env.core_reset_pulse = 1
        env.session = False
        yield
        while not env.model.flush_pending():
            yield
        while env.model.flush_pending():
            yield
        while not env.model.draining:
            yield
        while len(source.taken_of(first)) < 10:
            yield
        env.port_reset_pulse = 1
        yield
        source.queue_message(4)
        for _ in range(12):
            yield
        env.session = True

    await env.run_script(script())
    await env.settle()
    assert messages(env.delivered)[-4:] == whole(first + 1, 4)
    assert env.model.stats.aborts == 0


@crossing_test
async def s_axis_core_reset_then_port_reset_during_flush(dut):
    env = Env(dut, SEED + 51, 40)
    await env.start_traffic()
    source = env.source
    first = source.queue_message(8)

    def script():
        while len(source.taken_of(first)) < 3:
            yield
        env.core_reset_pulse = 1
        env.session = False
        yield
        yield
        env.port_reset_pulse = 4
        for _ in range(4):
            yield
        source.queue_message(4)
        assert env.model.flush_pending(), "flush done before the port reset ended"
        while env.model.flush_pending():
            yield
        assert not env.model.draining
        for _ in range(8):
            yield
        env.session = True

    await env.run_script(script())
    await env.settle()
    assert messages(env.delivered)[-4:] == whole(first + 1, 4)
    assert env.model.stats.drained == 0


# Stopped port clock


@crossing_test
async def stopped_port_clock(dut):
    env = Env(dut, SEED + 60, 60)
    await env.start_traffic()
    source = env.source
    first = source.queue_message(12)
    await env.wait_for(lambda: len(source.taken_of(first)) >= 5, 2000, "five beats taken")
    env.stop_port_clock()

    # The core side hands over what the FIFO holds and then waits. A beat taken in the last
    # port cycle may wait in the port register for the next port edge.
    await env.core_cycles(100)
    taken = len(source.taken_of(first))
    assert messages(env.delivered) in (whole(first, taken), whole(first, taken - 1))
    env.start_port_clock()
    await env.wait_for(lambda: len(source.taken_of(first)) == 12, 2000, "the message resumed")
    await env.core_cycles(40)
    assert messages(env.delivered) == whole(first, 12)

    # A core reset while the clock is stopped keeps the flush pending until it runs again
    second = source.queue_message(12)
    await env.wait_for(lambda: len(source.taken_of(second)) >= 4, 2000, "four beats taken")
    env.stop_port_clock()
    env.core_reset_pulse = 1
    env.session = False
    await env.core_cycles(400)
    assert env.model.flush_pending()
    assert int(dut.core_pending.value) == 1
    env.session = True
    env.start_port_clock()
    await env.settle()
    assert messages(env.delivered)[:12] == whole(first, 12)
    assert all(pair[0] == second for pair in messages(env.delivered)[12:])


# Power-on


async def power_on_case(env, port_clock_delay_ps=None):
    env.source.lengths = (1, 6)
    await env.power_on(port_clock_delay_ps)
    env.session = True
    await Timer(3000, unit="ns")
    await env.settle()
    assert env.model.stats.delivered > 20


@crossing_test
async def power_on_port_clock_with_core_160(dut):
    await power_on_case(Env(dut, SEED + 70, 160))


@crossing_test
async def power_on_port_clock_with_core_40(dut):
    await power_on_case(Env(dut, SEED + 71, 40))


@crossing_test
async def power_on_port_clock_after_reset_160(dut):
    await power_on_case(Env(dut, SEED + 72, 160), port_clock_delay_ps=1_000_000)


@crossing_test
async def power_on_port_clock_after_reset_40(dut):
    await power_on_case(Env(dut, SEED + 73, 40), port_clock_delay_ps=1_000_000)


# pytest side

FILELISTS = ["ports/um_ingress.f"]
CHECKERS = [
    "dv/checkers/um_reset_seen.sv",
    "dv/checkers/um_async_fifo_checker.sv",
    "dv/checkers/um_port_flush_checker.sv",
    "dv/checkers/um_ingress_crossing_checker.sv",
]
DEFINES = {"UM_SYNC_RANDOM_DELAY": 1}

CASES = [
    "ratio_40",
    "ratio_60",
    "ratio_80_phase_offset",
    "ratio_80_plus_100_ppm",
    "ratio_80_tied_to_clk",
    "ratio_100",
    "ratio_160",
    "random_ratio_jitter_resets_0",
    "random_ratio_jitter_resets_1",
    "random_ratio_jitter_resets_2",
    "random_ratio_jitter_resets_3",
    "random_ratio_jitter_resets_4",
    "random_ratio_jitter_resets_5",
    "random_ratio_jitter_resets_6",
    "random_ratio_jitter_resets_7",
    "port_reset_at_each_beat_40",
    "port_reset_at_each_beat_160",
    "port_reset_idle",
    "port_reset_with_full_fifo_waits_for_room",
    "port_reset_twice_while_marker_waits",
    "ninth_beat_after_source_pause_80",
    "ninth_beat_after_source_pause_160",
    "core_reset_1_cycle_mid_message_drains_source",
    "core_reset_3_cycles_mid_message_drains_source",
    "core_reset_3_cycles_mid_message_drains_source_160",
    "one_cycle_core_reset_at_40mhz",
    "two_core_resets_one_cycle_apart",
    "one_cycle_resets_at_160mhz",
    "session_end_keeps_waiting_messages",
    "marker_passes_while_session_is_down",
    "port_reset_after_bad_keep_still_aborts",
    "s_axis_core_reset_then_port_reset_before_drain",
    "s_axis_core_reset_then_port_reset_during_flush",
    "stopped_port_clock",
    "power_on_port_clock_with_core_160",
    "power_on_port_clock_with_core_40",
    "power_on_port_clock_after_reset_160",
    "power_on_port_clock_after_reset_40",
]

# Cases that fail because the design breaks a rule, each with the failure that the run raises
# last and its reason
LISTED = {}


def case_param(name):
    if name in LISTED:
        failure, reason = LISTED[name]
        return pytest.param(name, marks=pytest.mark.xfail(raises=failure, strict=True, reason=reason))
    return name


@pytest.mark.parametrize("case", [case_param(name) for name in CASES])
def test_ingress_crossing_alone(case):
    # Every case starts its own simulation, so each begins from power-on values
    run(name="ingress_crossing_alone", toplevel="um_ingress_crossing", filelists=FILELISTS,
        sources=CHECKERS, defines=DEFINES, testcase=case, shared=True,
        listed=LISTED[case][0] if case in LISTED else None)
