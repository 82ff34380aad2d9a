"""Top-level tests: one link looped back, and two links through the lane channel."""

import fcntl
import os
import sys
import time
from pathlib import Path

import cocotb
import pytest

HERE = Path(__file__).resolve().parent
if str(HERE) not in sys.path:
    sys.path.insert(0, str(HERE))

import modelpath  # noqa: E402,F401

from channel import forge_link_control  # noqa: E402
from env import LONG, LENGTH, REG_CTRL, REG_ID, RESET_DELAY, Env, TestFailure  # noqa: E402
from model.flit import KIND_ACK, KIND_GOBACK, KIND_NAK, TYPE_CONTROL, TYPE_IDLE, TYPE_PAYLOAD  # noqa: E402
from model.replay import at_or_after, seq_add, seq_diff  # noqa: E402

# UM_TOP_SEED moves the traffic and channel seeds of every top-level case, for sweeps outside CI
SEED = int(os.environ.get("UM_TOP_SEED", "20261220"))
RESET_OFFSET = int(os.environ.get("UM_RESET_OFFSET", "0"))
THROUGHPUT_SIZES = (64, 68, 100, 132, 196, 228, 260, 512)
RAW_BYTES_PER_CYCLE = 4 * 8
RELEASE_LIMIT = 160
APB_WAIT_LIMIT = 4
FIRST_CYCLE_BYTES = 32
FIRST_CYCLE_LIMIT = 40_000
PERF = os.environ.get("UM_PERF") == "1"


class SelectiveShareShortfall(TestFailure):
    """Fewer than 95% of the replays at a bit error rate of 1e-4 were selective."""


def log_length(dut):
    dut._log.info(f"run length: {LENGTH} (set UM_TOP_LENGTH=long for the full length)")


# Loopback


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def loop_bringup_traffic(dut):
    """One link talking to itself: it locks on its own blocks, checks, goes up and delivers
    every class's messages back to its own outputs in order."""
    log_length(dut)
    env = Env(dut, mode="loop", seed=SEED)
    await env.start(max_cycles=120_000)
    took = await env.wait_link_up()
    dut._log.info(f"loopback up after {took} cycles")
    env.a.set_backpressure(0.2, env.rng)
    await env.traffic(env.a, 40 if LONG else 12)
    await env.drain(limit=60_000)
    dut._log.info(env.summary())
    env.check()


# Pair bring-up and error-free traffic


async def pair_up(dut, offset=0, seed=SEED, max_cycles=150_000, **channel):
    env = Env(dut, mode="pair", seed=seed, **channel)
    await env.start(release_a=0, release_b=offset, max_cycles=max_cycles)
    took = await env.wait_link_up(limit=25_000 + offset)
    dut._log.info(f"link up {took} cycles after the first release (B released {offset} cycles after A)")
    return env


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def pair_bringup(dut):
    """Sides released from reset UM_RESET_OFFSET cycles apart come up and pass traffic both ways."""
    log_length(dut)
    env = await pair_up(
        dut,
        offset=RESET_OFFSET,
        skew=((0, 5, 16, 9), (16, 0, 3, 11)),
        reversed_lanes=(True, False),
    )
    identity = await env.a.read(REG_ID)
    if identity != 0x554D4C4C:
        env.fail(f"ID reads {identity:#x}")
    await env.traffic(env.a, 6)
    await env.traffic(env.b, 6)
    await env.drain(limit=40_000)
    dut._log.info(env.summary())
    env.check()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def pair_traffic_x4(dut):
    """Random 8-512 byte messages on all classes both ways, source pauses and output backpressure."""
    log_length(dut)
    env = await pair_up(dut, skew=((3, 0, 12, 7), (0, 16, 2, 5)))
    for side in (env.a, env.b):
        side.set_backpressure(0.3, env.rng)
        side.set_source_pauses(0.2, env.rng)
    count = 60 if LONG else 20
    await env.traffic(env.a, count)
    await env.traffic(env.b, count)
    await env.drain(limit=200_000)
    if env.mon_ab.counts["bad"] or env.mon_ab.counts["replayed"] or env.mon_ba.counts["replayed"]:
        env.fail(f"replays on an error-free channel: {env.summary()}")
    dut._log.info(env.summary())
    env.check()


async def first_cycle_access(env, side, message):
    """Reset `side` and offer an APB read and a one-beat AXI message in the first cycle after reset.
    Both must wait with ready low while the block is still in reset. The read must then complete,
    and the message is taken once when the new session opens ingress."""
    from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

    dut = env.dut
    apb = side.apb.bus
    stream = side.sources[0].bus
    await side.sources[0].wait()
    await FallingEdge(dut.clk)
    side.rst_n.value = 0
    env.in_reset[side.name] = True
    await env.cycles(10)
    await FallingEdge(dut.clk)
    side.rst_n.value = 1
    env.in_reset[side.name] = False

    # The source only drives after a clock edge, so the testbench drives the message itself. The
    # source then leaves tvalid alone until the handshake and takes over from there.
    stream.tdata.value = int.from_bytes(message, "little")
    stream.tkeep.value = (1 << len(message)) - 1
    stream.tlast.value = 1
    stream.tvalid.value = 1
    side.queued[0] += 1
    taken = cocotb.start_soon(watch_first_message(env, side, message))

    # setup phase in the first cycle after reset
    apb.psel.value = 1
    apb.penable.value = 0
    apb.pwrite.value = 0
    apb.paddr.value = REG_ID

    # Access phase from the second cycle
    read_at = None
    data = None
    for cycle in range(RESET_DELAY + APB_WAIT_LIMIT):
        await ReadOnly()
        if cycle > 0 and int(apb.pready.value):
            read_at = cycle
            data = apb.prdata.value.to_unsigned()
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        if read_at is not None:
            break
        apb.penable.value = 1
    apb.psel.value = 0
    apb.penable.value = 0

    dut._log.info(f"first-cycle read done in cycle {read_at} after reset")
    if read_at is None:
        env.fail(f"APB read offered in the first cycle after reset has no pready in {RESET_DELAY + APB_WAIT_LIMIT} cycles")
    elif read_at < RESET_DELAY:
        env.fail(f"APB read completed in cycle {read_at} after reset, before the block left reset")
    elif data != 0x554D4C4C:
        env.fail(f"ID read in the first cycle after reset returns {data:#x}")
    return taken


async def watch_first_message(env, side, message, limit=FIRST_CYCLE_LIMIT):
    """Watch the message offered in the first cycle after reset until its handshake."""
    from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

    dut = env.dut
    stream = side.sources[0].bus
    for cycle in range(limit):
        await ReadOnly()
        ready = int(stream.tready.value)
        if cycle < RESET_DELAY and ready:
            env.fail(f"s_axis0_tready high in cycle {cycle} after reset, before the block left reset")
        if ready and int(stream.tvalid.value):
            side.sent[0].append(message)
            dut._log.info(f"message offered in the first cycle after reset taken in cycle {cycle}")
            return cycle
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
    env.fail(f"message offered in the first cycle after reset not taken in {limit} cycles")
    return None


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def pair_reset_under_traffic(dut):
    """Reset B under traffic, then an APB access and an AXI message offered in the first cycle after."""
    log_length(dut)
    env = await pair_up(dut)
    env.a.gaps_allowed = env.b.gaps_allowed = 1
    await env.traffic(env.a, 10)
    await env.traffic(env.b, 10)
    await env.cycles(1500)
    first = env.message(env.rng, FIRST_CYCLE_BYTES)
    taken = await first_cycle_access(env, env.b, first)
    await env.cycles(2 * 1025)
    await env.wait_link_up(since=env.up_flits())
    await env.traffic(env.a, 6)
    await env.traffic(env.b, 6)
    await taken
    await env.drain(limit=80_000)
    copies = env.a.delivered[0].count(first)
    if copies != 1:
        env.fail(f"message offered in the first cycle after reset delivered {copies} times")
    dut._log.info(env.summary())
    env.check()


async def measure(env, sizes, classes, warm, window):
    """Saturate A->B with messages of `size` bytes and return delivered bytes per raw lane byte."""
    side = env.a
    start_bytes = len(env.b.delivered_bytes)
    per_class = max(4, (window + warm) * RAW_BYTES_PER_CYCLE // (sizes * len(classes)) + 8)
    await env.traffic(side, per_class, sizes=(sizes,), classes=classes)
    await env.cycles(warm)
    begin = env.cycle
    await env.cycles(window)
    end = env.cycle
    delivered = sum(n for cycle, n in env.b.delivered_bytes[start_bytes:] if begin < cycle <= end)
    await env.drain(limit=100_000)
    return delivered / (RAW_BYTES_PER_CYCLE * (end - begin))


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def pair_throughput(dut):
    """Error-free x4 throughput at each message size on all classes, and one class at 64 bytes."""
    log_length(dut)
    env = await pair_up(dut, max_cycles=400_000)
    warm, window = (2000, 8000) if LONG else (1000, 2500)
    results = {}
    for size in THROUGHPUT_SIZES:
        results[size] = await measure(env, size, (0, 1, 2, 3), warm, window)
        dut._log.info(f"make test ({LENGTH}): x4 {size}-byte messages on all classes: {100 * results[size]:.1f}% of raw")
    single = await measure(env, 64, (0,), warm, window)
    dut._log.info(
        f"make test ({LENGTH}): x4 64-byte messages on class 0 alone: {100 * single:.1f}% of raw "
        "(the specification states about 84%)"
    )
    lines = " ".join(f"{size}B={100 * value:.1f}%" for size, value in results.items())
    dut._log.info(f"make test ({LENGTH}): throughput summary {lines}, single class 64B={100 * single:.1f}%")
    write_result("throughput", f"{lines} single64={100 * single:.1f}% window={window}")
    for size, value in results.items():
        if value < 0.90:
            env.fail(f"x4 {size}-byte throughput {100 * value:.1f}% is below the 90% target")
    env.check()


def write_result(name, text):
    path = Path(os.environ.get("UM_TOP_RESULTS", HERE.parent.parent.parent / "build" / "top" / "results.txt"))
    path.parent.mkdir(parents=True, exist_ok=True)
    with open(path, "a", encoding="utf-8") as handle:
        handle.write(f"{name} ({LENGTH}): {text}\n")


# Errors, replays and lane faults


def corrupt_codeword(monitor, info, codeword=0, count=2):
    """Make the flit uncorrectable: `count` byte errors in one codeword, on the channel."""
    active = info["active"]
    width = len(active)
    for position in (codeword, codeword + 3)[:count]:
        slot = position % width
        lane_byte = position // width
        cycle = info["cycles"][lane_byte // 8]
        monitor.channel.add_mask(cycle, active[slot], 0xFF << (8 * (lane_byte % 8)))


class FlitCorrupter:
    """Corrupts payload flit `seq` on its first `times` transmissions, counting only once the direction
    has sent `after` new payload flits (so that a number can be picked after the wrap)."""

    def __init__(self, seq, times=1, after=0):
        self.seq = seq
        self.times = times
        self.after = after
        self.hits = []

    def __call__(self, monitor, info):
        parsed = info["parsed"]
        if monitor.counts["new_payload"] < self.after:
            return
        if parsed.flit_type == TYPE_PAYLOAD and parsed.seq == self.seq and len(self.hits) < self.times:
            corrupt_codeword(monitor, info)
            self.hits.append(info["cycles"][-1] + 40)


def replay_arrivals(monitor, seq):
    return [t for s, t in monitor.payload_log if s == seq]


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def pair_uncorrectable_flit(dut):
    """One uncorrectable payload flit in steady traffic: one selective replay, whose first beat leaves
    B's hold buffer within 160 cycles of the lost copy's last word at B's PHY inputs."""
    log_length(dut)
    env = await pair_up(dut)
    _, probe = env.watch_hold()
    corrupter = FlitCorrupter(seq=40)
    env.mon_ab.policies.append(corrupter)
    env.mon_ab.payload_log = []
    env.mon_ab.policies.append(lambda m, info: m.payload_log.append((info["parsed"].seq, info["cycles"][-1] + 40))
                               if info["parsed"].flit_type == TYPE_PAYLOAD else None)
    await env.traffic(env.a, 30, sizes=(64, 256))
    await env.drain(limit=60_000)
    arrivals = replay_arrivals(env.mon_ab, 40)
    released = [latency for seq, latency in probe.latencies if seq == 40]
    if len(corrupter.hits) != 1 or len(arrivals) != 2:
        env.fail(f"flit 40 sent {len(arrivals)} times, corrupted {len(corrupter.hits)} times, expected 2 and 1")
    elif len(released) != 1:
        env.fail(f"the replay of flit 40 was seen leaving B's hold buffer {len(released)} times, expected once")
    else:
        latency = released[0]
        lane = arrivals[1] - arrivals[0]
        dut._log.info(
            f"make test ({LENGTH}): replay of flit 40 released {latency} cycles after the lost copy's last "
            f"word at B's PHY inputs ({lane} lane to lane)"
        )
        write_result("replay_latency", f"{latency} cycles to the released beat, {lane} lane to lane")
        if latency > RELEASE_LIMIT:
            env.fail(f"replay of flit 40 released {latency} cycles after the lost copy, limit {RELEASE_LIMIT}")
    if env.mon_ab.counts["gobacks_delivered"] or env.mon_ba.counts["gobacks"]:
        env.fail("go-back NAK for a single lost flit")
    env.check()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def pair_corrupted_replay(dut):
    """The replay of a lost flit is corrupted too: at most one go-back, no retrain, streams intact."""
    log_length(dut)
    env = await pair_up(dut)
    corrupter = FlitCorrupter(seq=50, times=2)
    env.mon_ab.policies.append(corrupter)
    await env.traffic(env.a, 40, sizes=(64, 512))
    await env.traffic(env.b, 10)
    await env.drain(limit=80_000)
    if len(corrupter.hits) != 2:
        env.fail(f"flit 50 corrupted {len(corrupter.hits)} times, expected 2")
    if env.mon_ba.counts["gobacks"] > 1:
        env.fail(f"{env.mon_ba.counts['gobacks']} go-back NAKs for one corrupted replay")
    retrains = (await env.a.counters())["RETRAINS"]
    if retrains:
        env.fail(f"{retrains} retrains for one corrupted replay")
    dut._log.info(env.summary())
    env.check()


class BurstSweep:
    """One 17-bit burst per payload flit, sweeping every bit offset of every lane."""

    def __init__(self, step=1, length=17):
        self.offset = 0
        self.lane = 0
        self.step = step
        self.length = length
        self.done = False
        self.count = 0

    def __call__(self, monitor, info):
        if self.done or info["parsed"].flit_type != TYPE_PAYLOAD:
            return
        active = info["active"]
        cycles = info["cycles"]
        bits = 64 * len(cycles)
        pattern = (1 << self.length) - 1
        stream = pattern << self.offset
        for index, cycle in enumerate(cycles):
            mask = (stream >> (64 * index)) & ((1 << 64) - 1)
            if mask:
                monitor.channel.add_mask(cycle, active[self.lane], mask)
        self.count += 1
        self.offset += self.step
        if self.offset > bits - self.length:
            self.offset = 0
            self.lane += 1
            if self.lane == len(active):
                self.done = True


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def pair_bursts_17(dut):
    """17-bit bursts at every offset of every lane at x4 are corrected: no NAK, no replay."""
    log_length(dut)
    env = await pair_up(dut, max_cycles=400_000)
    sweep = BurstSweep(step=1 if LONG else 5)
    env.mon_ab.policies.append(sweep)
    while not sweep.done:
        await env.traffic(env.a, 8, sizes=(256, 512))
        await env.cycles(1500)
        if env.failures:
            break
    await env.drain(limit=60_000)
    dut._log.info(f"{sweep.count} bursts (offset step {sweep.step}); {env.summary()}")
    if env.mon_ab.counts["bad"]:
        env.fail(f"{env.mon_ab.counts['bad']} flits judged bad by the model")
    if env.mon_ab.counts["replayed"] or env.mon_ba.counts["naks"] or env.mon_ba.counts["gobacks"]:
        env.fail(f"replay on corrected bursts: {env.summary()}")
    env.check()


class Feeder:
    """Keeps every class of both sides supplied with messages of one size."""

    def __init__(self, env, size, depth=4):
        self.env = env
        self.size = size
        self.depth = depth
        self.running = True
        cocotb.start_soon(self._run())

    async def _run(self):
        env = self.env
        while self.running:
            for side in (env.a, env.b):
                for msg_class in range(4):
                    while side.sources[msg_class].count() < self.depth:
                        env.send(side, msg_class, env.rng.randbytes(self.size))
            await env.cycles(16)


class Window:
    """Delivered bytes and monitor counts of both directions between two points of a run."""

    def __init__(self, env):
        self.env = env
        self.begin = env.cycle
        self.marks = [len(env.b.delivered_bytes), len(env.a.delivered_bytes)]
        self.counts_before = [dict(env.mon_ab.counts), dict(env.mon_ba.counts)]
        self.counts_after = None

    def close(self):
        env = self.env
        self.end = env.cycle
        self.cycles = self.end - self.begin
        self.throughput = []
        for side, mark in zip((env.b, env.a), self.marks):
            delivered = sum(n for cycle, n in side.delivered_bytes[mark:] if self.begin < cycle <= self.end)
            self.throughput.append(delivered / (RAW_BYTES_PER_CYCLE * self.cycles))
        self.counts_after = [dict(env.mon_ab.counts), dict(env.mon_ba.counts)]
        return self

    def count(self, direction, name):
        """`name` counted by the monitor of one direction (0 for A->B) in the window, or so far while it
        is open."""
        now = (self.env.mon_ab.counts, self.env.mon_ba.counts)[direction]
        if self.counts_after is not None:
            now = self.counts_after[direction]
        return now[name] - self.counts_before[direction].get(name, 0)

    def replays(self, direction):
        return self.count(direction, "selective_replays") + self.count(direction, "goback_replays")


def percentile(values, share):
    ordered = sorted(values)
    return ordered[min(len(ordered) - 1, int(share * len(ordered)))] if ordered else None


async def ber_run(env, size, clean_cycles, noisy_done, noisy_limit, step=1000):
    """Saturates both directions with `size`-byte messages on every class, measures an error-free
    window of `clean_cycles`, then a window at a bit error rate of 1e-4 on every lane both ways that
    runs in steps until `noisy_done(window)` or `noisy_limit` cycles. Returns both windows and how far
    each side's counters moved over the noisy one (the register reads add a few cycles at each end)."""
    probes = env.watch_hold()
    feeder = Feeder(env, size)
    await env.cycles(2000)
    clean = Window(env)
    await env.cycles(clean_cycles)
    clean.close()

    env.ab.set_bit_error_rate(1e-4)
    env.ba.set_bit_error_rate(1e-4)
    await env.cycles(2000)
    before = (await env.a.counters(), await env.b.counters())
    for probe in probes:
        probe.restart()
        probe.latencies.clear()
    noisy = Window(env)
    env.mon_ab.trace_note(f"window open, counters A {before[0]} B {before[1]}")
    while not noisy_done(noisy) and env.cycle - noisy.begin < noisy_limit:
        await env.cycles(step)
    noisy.close()
    noisy.hold = {probe.name: (probe.peak, probe.mean, probe.samples) for probe in probes}
    env.mon_ab.trace_note("window closed")
    after = (await env.a.counters(), await env.b.counters())
    env.mon_ab.trace_note(f"counters A {after[0]} B {after[1]}")
    counters = tuple({name: end[name] - start[name] for name in end} for start, end in zip(before, after))

    feeder.running = False
    env.ab.set_bit_error_rate(0)
    env.ba.set_bit_error_rate(0)
    await env.drain(limit=200_000)
    return clean, noisy, counters


def ber_report(env, clean, noisy, counters, pooled):
    """Lines of text per direction, the failures against the targets and, apart from them, those
    against the selective share. With `pooled` the share is checked over both directions together,
    otherwise in each direction."""
    lines = []
    failures = []
    shortfalls = []
    names = ("A->B", "B->A")
    for direction, (name, probe) in enumerate(zip(names, (env.probes[1], env.probes[0]))):
        transmitter = counters[direction]
        receiver = counters[1 - direction]
        selective = noisy.count(direction, "selective_replays")
        goback = noisy.count(direction, "goback_replays")
        replays = selective + goback
        share = selective / replays if replays else None
        ratio = noisy.throughput[direction] / clean.throughput[direction]
        latencies = [latency for _, latency in probe.latencies]
        peak, mean, samples = noisy.hold[probe.name]
        lines += [
            f"{name}: throughput error-free {100 * clean.throughput[direction]:.2f}% of raw over "
            f"{clean.cycles} cycles, at 1e-4 {100 * noisy.throughput[direction]:.2f}% over {noisy.cycles} "
            f"cycles, {100 * ratio:.1f}% of error-free (target 90%)",
            f"{name}: flits {noisy.count(direction, 'flits')}, bad {noisy.count(direction, 'bad')}, "
            f"uncorrectable {noisy.count(direction, 'uncorrectable')}, CRC errors "
            f"{noisy.count(direction, 'crc_errors')}, corrected bytes {noisy.count(direction, 'corrected_bytes')}",
            f"{name}: replays selective {selective}, go-back {goback} ({noisy.count(direction, 'goback_flits')} "
            f"flits), selective share "
            + (f"{100 * share:.1f}%" if share is not None else "undefined")
            + f" (target 95%); NAKs sent selective {noisy.count(1 - direction, 'naks')}, go-back "
            f"{noisy.count(1 - direction, 'gobacks')}",
            f"{name}: design counters REPLAYS_SELECTIVE {transmitter['REPLAYS_SELECTIVE']}, REPLAYS_GOBACK "
            f"{transmitter['REPLAYS_GOBACK']}, REPLAY_TIMEOUTS {transmitter['REPLAY_TIMEOUTS']}, NAKS_SENT "
            f"{receiver['NAKS_SENT']}, GOBACKS_SENT {receiver['GOBACKS_SENT']}, UNCORRECTABLE "
            f"{receiver['UNCORRECTABLE']}, CRC_ERRORS {receiver['CRC_ERRORS']}, HOLD_OVERFLOWS "
            f"{receiver['HOLD_OVERFLOWS']}, RETRAINS {receiver['RETRAINS']}",
            f"{name}: hold buffer at {probe.name} largest {peak} flits, mean {mean:.2f} over {samples} cycles",
        ]
        if latencies:
            lines.append(
                f"{name}: release latency of {len(latencies)} flits lost in the window, lost copy's last word at "
                f"the PHY inputs to the replay's first released beat: median {percentile(latencies, 0.5)}, 99th "
                f"percentile {percentile(latencies, 0.99)}, largest {max(latencies)}, smallest {min(latencies)} "
                f"cycles, {sum(1 for value in latencies if value > RELEASE_LIMIT)} above {RELEASE_LIMIT}"
            )
        else:
            lines.append(f"{name}: no release latency measured")
        if ratio < 0.90:
            failures.append(f"{name} throughput at 1e-4 is {100 * ratio:.1f}% of error-free, target 90%")
        if not pooled and share is not None and share < 0.95:
            shortfalls.append(f"{name}: only {100 * share:.1f}% of replays selective, target 95%")
        if probe.unknown:
            failures.append(f"{name}: {probe.unknown} released flits not known to the model")
    selective = sum(noisy.count(direction, "selective_replays") for direction in (0, 1))
    replays = noisy.replays(0) + noisy.replays(1)
    share = selective / replays if replays else None
    lines.append(
        f"both directions: {replays} replays, {selective} selective, share "
        + (f"{100 * share:.1f}%" if share is not None else "undefined")
    )
    if pooled and share is not None and share < 0.95:
        shortfalls.append(f"only {100 * share:.1f}% of the replays of both directions selective, target 95%")
    return lines, failures, shortfalls


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def pair_ber_1e4(dut):
    """Random bit errors at 1e-4 per lane both ways, traffic on all classes both ways: each direction keeps
    90% of its error-free throughput and 95% of the replays are selective."""
    log_length(dut)
    env = await pair_up(dut, max_cycles=600_000)
    for monitor in (env.mon_ab, env.mon_ba):
        monitor.replay_timeout = REPLAY_TIMEOUT
    clean, noisy, counters = await ber_run(
        env, 256, 20_000 if LONG else 6_000, lambda window: False, 120_000 if LONG else 40_000
    )
    lines, failures, shortfalls = ber_report(env, clean, noisy, counters, pooled=True)
    for line in lines:
        dut._log.info(f"make test ({LENGTH}): {line}")
    replays = noisy.replays(0) + noisy.replays(1)
    write_result("ber_1e-4", f"{replays} replays; " + "; ".join(lines))
    # At 20 replays a single go-back already sits at the 95% limit, so a share taken from fewer
    # says nothing. We ask for twice that over both directions, which is also why the share is
    # pooled here. The 40,000-cycle window gives about 60.
    if replays < BER_REPLAY_FLOOR:
        env.fail(f"{replays} replays over both directions, fewer than the {BER_REPLAY_FLOOR} the share needs")
    for text in failures:
        env.fail(text)
    # A share below the target is raised apart, and only once every other check has passed
    for text in shortfalls:
        env.fail_listed(SelectiveShareShortfall, text)
    await env.cycles(500)
    env.check_replay_counters({side.name: await side.counters() for side in (env.a, env.b)})
    env.check()


BER_REPLAY_FLOOR = 40
# REPLAY_TIMER.REPLAY at reset
REPLAY_TIMEOUT = 1024
PERF_UNCORRECTABLE = 200


@cocotb.test(timeout_time=40, timeout_unit="sec")
async def pair_ber_perf(dut):
    """The bit error rate case of make perf: runs until each direction has had 200 uncorrectable flits and
    writes its figures to the perf report."""
    env = await pair_up(dut, max_cycles=2_000_000)
    started = time.monotonic()

    def enough(window):
        return min(window.count(0, "uncorrectable"), window.count(1, "uncorrectable")) >= PERF_UNCORRECTABLE

    for monitor in (env.mon_ab, env.mon_ba):
        monitor.replay_timeout = REPLAY_TIMEOUT
    clean, noisy, counters = await ber_run(env, 256, 40_000, enough, 1_500_000, step=2000)
    lines, failures, shortfalls = ber_report(env, clean, noisy, counters, pooled=False)
    failures += shortfalls
    uncorrectable = [noisy.count(direction, "uncorrectable") for direction in (0, 1)]
    if min(uncorrectable) < PERF_UNCORRECTABLE:
        failures.append(f"run ended with {uncorrectable} uncorrectable flits (A->B, B->A), fewer than {PERF_UNCORRECTABLE}")
    await env.cycles(500)
    env.check_replay_counters({side.name: await side.counters() for side in (env.a, env.b)})
    try:
        env.check()
    except TestFailure as error:
        failures.append(str(error))
    lines.append(
        f"galois: {getattr(env.mon_ab, 'galois_summary', 'not run')}; {getattr(env.mon_ba, 'galois_summary', 'not run')}"
    )
    lines.append(f"simulated {env.cycle} cycles in {time.monotonic() - started:.0f} s of wall time after link-up")
    lines += [f"FAIL {text}" for text in failures] or ["PASS"]
    path = Path(os.environ.get("UM_PERF_REPORT", HERE.parent.parent.parent / "build" / "perf" / "report.txt"))
    path.parent.mkdir(parents=True, exist_ok=True)
    title = [
        "make perf: bit error rate 1e-4 per lane at x4, 256-byte messages on every class both ways",
        "hold occupancy: flits from their first beat on um_link's hold interface to their last beat on its "
        "released interface, sampled every cycle by the testbench probe",
    ]
    path.write_text("".join(f"{line}\n" for line in title + lines))
    for line in lines:
        dut._log.info(line)
    if failures:
        raise TestFailure(f"{len(failures)} failures, first: {failures[0]}")


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def pair_lane_death_mid_replay(dut):
    """Lane 3 of A->B dies while a replay is outstanding: the link retrains to x2 and loses nothing."""
    log_length(dut)
    env = await pair_up(dut, max_cycles=400_000)
    corrupter = FlitCorrupter(seq=30)

    def kill_after(monitor, info):
        if corrupter.hits and not getattr(kill_after, "done", False):
            monitor.channel.kill(3, ("valid", "detect", "noise"))
            kill_after.done = True

    env.mon_ab.policies += [corrupter, kill_after]
    await env.traffic(env.a, 40, sizes=(64, 512))
    await env.traffic(env.b, 20)
    await env.drain(limit=150_000)
    widths = {len(env.mon_ab.deframer.active or ())}
    if widths != {2}:
        env.fail(f"A->B runs at width {widths} after lane 3 died, expected 2")
    dut._log.info(env.summary())
    env.check()


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def pair_far_reset(dut):
    """B is reset under traffic: A ends its session, both come back up, each stream has at most one gap."""
    log_length(dut)
    env = await pair_up(dut, max_cycles=400_000)
    env.a.gaps_allowed = env.b.gaps_allowed = 1
    await env.traffic(env.a, 20)
    await env.traffic(env.b, 20)
    await env.cycles(2000)
    await env.reset(env.b)
    await env.cycles(2 * 1025)
    await env.wait_link_up(since=env.up_flits())
    await env.traffic(env.a, 6)
    await env.traffic(env.b, 6)
    await env.drain(limit=100_000)
    counters = await env.a.counters()
    if counters["SESSION_ENDS"] != 1:
        env.fail(f"A counts {counters['SESSION_ENDS']} session ends after B's reset, expected 1")
    dut._log.info(env.summary())
    env.check()


def log_payloads(monitor):
    """The number of every payload flit sent on a direction from now on, first copies and replays."""
    sent = []
    monitor.policies.append(
        lambda m, info: sent.append(info["parsed"].seq) if info["parsed"].flit_type == TYPE_PAYLOAD else None
    )
    return sent


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def pair_seq_wrap_replay(dut):
    """Flits 1022, 1023 and 0 are lost around the sequence wrap and replayed in order."""
    log_length(dut)
    env = await pair_up(dut, max_cycles=600_000)
    # flit 0 of the session start goes by before the wrap
    corrupters = [FlitCorrupter(seq=seq, after=1000) for seq in (1022, 1023, 0)]
    env.mon_ab.policies += corrupters
    sent = log_payloads(env.mon_ab)
    while env.mon_ab.counts["new_payload"] < 1040:
        await env.traffic(env.a, 20, sizes=(480, 512))
        await env.cycles(2000)
        if env.failures:
            break
    await env.drain(limit=100_000)
    wrapped = sent[sent.index(1022):] if 1022 in sent else []
    copies = {corrupter.seq: wrapped.count(corrupter.seq) for corrupter in corrupters}
    dut._log.info(f"copies sent A->B {copies}; {env.summary()}")
    for corrupter in corrupters:
        if len(corrupter.hits) != 1 or copies[corrupter.seq] < 2:
            hits = len(corrupter.hits)
            env.fail(f"flit {corrupter.seq} corrupted {hits} times and sent {copies[corrupter.seq]} times after the wrap")
    env.check()


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def pair_seq_wrap_goback(dut):
    """Flit 1020 and its selective replay are both lost under load, so B's hold buffer overflows and the
    go-back from 1020 replays across the wrap, past 1023 to 0 and on. No go-back NAK twice for one E,
    no retrain, streams intact."""
    log_length(dut)
    env, sent, _ = await goback_under_load(dut, 1020, 1100)
    wrapped = sent[sent.index(1020):] if 1020 in sent else []
    copies = {seq: wrapped.count(seq) for seq in (1020, 1023, 0, 1)}
    dut._log.info(f"copies sent A->B {copies}; {env.summary()}")
    if copies[1020] < 3 or copies[1023] < 2 or copies[0] < 2:
        env.fail(f"the go-back from 1020 did not replay across the wrap: copies sent {copies}")
    env.check()


class GobackOrder:
    """Checks the transmitter's order during a go-back: every flit of a running go-back goes before any
    new payload flit. A new flit may only follow once the go-back reached N, or once the ACKs seen at
    the transmitter's inputs have freed every flit it still had to send."""

    def __init__(self):
        self.violations = []

    def __call__(self, monitor, info):
        parsed = info["parsed"]
        running = monitor.goback_next
        if parsed.flit_type != TYPE_PAYLOAD or parsed.seq != monitor.next_seq or running is None:
            return
        left = seq_diff(monitor.next_seq, running)
        freed = seq_diff(monitor.acked_early, running) if at_or_after(monitor.acked_early, running) else 0
        if freed < left:
            self.violations.append(
                f"new flit {parsed.seq} sent at cycle {monitor.cycle} while the go-back still had flits "
                f"{seq_add(running, freed)}..{seq_add(monitor.next_seq, -1)} to send"
            )


async def goback_under_load(dut, seq, until):
    """Flit `seq` and its selective replay are lost while both sides are kept busy on every class, so
    B's hold buffer overflows and A replays from `seq` with a go-back. Runs until `until` new payload
    flits have been sent A->B."""
    env = await pair_up(dut, max_cycles=600_000)
    corrupter = FlitCorrupter(seq=seq, times=2)
    order = GobackOrder()
    env.mon_ab.policies += [corrupter, order]
    sent = log_payloads(env.mon_ab)
    control = []
    env.mon_ba.policies.append(
        lambda m, info: control.append((info["parsed"].link_control.kind, info["parsed"].link_control.seq, m.cycle))
        if info["parsed"].flit_type != TYPE_CONTROL and info["parsed"].link_control.kind in (KIND_NAK, KIND_GOBACK)
        else None
    )
    feeder = Feeder(env, 256)
    while env.mon_ab.counts["new_payload"] < until and not env.failures and env.cycle < 500_000:
        await env.cycles(1000)
    feeder.running = False
    await env.drain(limit=100_000)
    dut._log.info(f"B->A NAKs (kind, number, cycle): {control}")
    if len(corrupter.hits) != 2:
        env.fail(f"flit {seq} corrupted {len(corrupter.hits)} times, expected 2")
    if env.mon_ab.counts["goback_replays"] < 1:
        env.fail(f"no go-back replay A->B after two losses of flit {seq}")
    gobacks = [number for kind, number, _ in control if kind == KIND_GOBACK]
    repeated = sorted({number for number in gobacks if gobacks.count(number) > 1})
    if repeated:
        env.fail(f"go-back NAKs sent more than once for E = {repeated}: {control}")
    for side in (env.a, env.b):
        retrains = (await side.counters())["RETRAINS"]
        if retrains:
            env.fail(f"{side.name} counts {retrains} retrains")
    return env, sent, order


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def pair_goback_order(dut):
    """A go-back from flit 500 under load, during which B's ACK frees past the go-back's next number. The
    go-back must carry on from the new A to N before any new flit, so B's hold buffer overflows only
    once and B sends one go-back NAK."""
    log_length(dut)
    env, _, order = await goback_under_load(dut, 500, 700)
    # the monitor's view of the go-back is lost after the first break, so only that one is reported
    if order.violations:
        env.fail(order.violations[0])
    counters = await env.a.counters()
    dut._log.info(
        f"A->B replays on the lanes: selective {env.mon_ab.counts['selective_replays']}, go-back "
        f"{env.mon_ab.counts['goback_replays']}; A counts REPLAYS_SELECTIVE {counters['REPLAYS_SELECTIVE']}, "
        f"REPLAYS_GOBACK {counters['REPLAYS_GOBACK']}, IGNORED {counters['IGNORED']}"
    )
    gobacks = env.mon_ba.counts["gobacks"]
    if gobacks != 1:
        env.fail(f"B sent {gobacks} go-back NAKs for one flit lost twice, expected 1")
    dut._log.info(env.summary())
    env.check()


class GobackFreedFirst:
    """Rewrites B's link control so that a go-back of A loses its first flits to an ACK before any of
    them leaves. One ACK becomes a go-back NAK for A's oldest flit x and the next one an ACK of x + 1,
    so the go-back goes on from x + 2. The flit after that carries a selective NAK of x + 2, which the
    go-back covers, and the `hold` flits after it the ACK of x + 1 again, so the go-back is not moved
    while it sends. An ACK is only rewritten where B has received x + 1."""

    def __init__(self, after, hold=12):
        self.after = after
        self.hold = hold
        self.seen = 0
        self.last_ack = None
        self.goback = None
        self.step = 0
        self.held = 0

    def __call__(self, monitor, info):
        parsed = info["parsed"]
        if parsed.flit_type not in (TYPE_IDLE, TYPE_PAYLOAD) or self.held >= self.hold:
            return
        control = parsed.link_control
        self.seen += 1
        if self.goback is None:
            # an ACK that moves on, so that B holds the flits after it soon
            if control.kind != KIND_ACK:
                return
            if self.seen > self.after and self.last_ack is not None and control.seq != self.last_ack:
                self.goback = seq_add(self.last_ack, 1)
                forge_link_control(monitor, info, KIND_GOBACK, self.goback)
                return
            self.last_ack = control.seq
            return
        freed = seq_add(self.goback, 1)
        if self.step == 1:
            forge_link_control(monitor, info, KIND_NAK, seq_add(self.goback, 2))
            self.step = 2
        elif control.kind == KIND_ACK and at_or_after(control.seq, freed):
            forge_link_control(monitor, info, KIND_ACK, freed)
            if self.step == 0:
                self.step = 1
            else:
                self.held += 1


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def pair_goback_freed_first(dut):
    """A go-back whose first flits an ACK frees before they leave is still one go-back, and the flits
    it then sends are go-back replays, also the one that a covered selective NAK asked for: A's
    REPLAYS_GOBACK and REPLAYS_SELECTIVE and the lane monitor agree on one go-back and no selective
    replay, and A ignores the NAK."""
    env = await pair_up(dut, max_cycles=200_000)
    forger = GobackFreedFirst(after=300)
    env.mon_ba.policies.append(forger)
    replayed = []
    env.mon_ab.policies.append(
        lambda monitor, info: replayed.append(info["parsed"].seq)
        if info["parsed"].flit_type == TYPE_PAYLOAD and info["parsed"].seq != monitor.next_seq
        else None
    )
    feeder = Feeder(env, 256)
    start = env.cycle
    while forger.held < forger.hold and not env.failures and env.cycle - start < 40_000:
        await env.cycles(500)
    await env.cycles(2000)
    feeder.running = False
    await env.drain(limit=100_000)
    await env.cycles(500)
    counters = {side.name: await side.counters() for side in (env.a, env.b)}
    dut._log.info(f"go-back NAK {forger.goback} forged, then a NAK and ACKs; A replayed {replayed}")
    first = seq_add(forger.goback or 0, 2)
    if forger.held < forger.hold:
        env.fail(f"the forged link control did not run to its end ({forger.held} of {forger.hold} ACKs held)")
    elif not replayed or replayed[0] != first:
        env.fail(f"the go-back from {forger.goback} did not start its flits at {first}: replays {replayed}")
    ignored = counters[env.a.name]["IGNORED"]
    if ignored != 1:
        env.fail(f"A's IGNORED reads {ignored}, expected 1 for the NAK that the go-back covers")
    counts = env.mon_ab.counts
    if (counts["goback_replays"], counts["selective_replays"]) != (1, 0):
        env.fail(
            f"the monitor counts {counts['goback_replays']} go-backs and {counts['selective_replays']} "
            f"selective replays A->B, expected 1 and 0"
        )
    env.check_replay_counters(counters)
    dut._log.info(env.summary())
    env.check()


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def pair_lane_death_mid_goback(dut):
    """Flit 30 and its selective replay are lost under saturated traffic, and A->B lane 3 dies after the
    eighth flit of the go-back that follows has left A, so the go-back is cut off on the lanes. The link
    retrains to x2 A->B and loses nothing."""
    log_length(dut)
    env = await pair_up(dut, max_cycles=400_000)
    corrupter = FlitCorrupter(seq=30, times=2)
    killed = []
    base = env.mon_ab.counts["goback_flits"]

    def kill_in_goback(monitor, info):
        if len(corrupter.hits) == 2 and not killed and monitor.counts["goback_flits"] - base >= 8:
            monitor.channel.kill(3, ("valid", "detect", "noise"))
            killed.append((monitor.cycle, info["parsed"].seq))

    env.mon_ab.policies += [corrupter, kill_in_goback]
    feeder = Feeder(env, 256)
    start = env.cycle
    while not killed and not env.failures and env.cycle - start < 40_000:
        await env.cycles(500)
    if not killed:
        feeder.running = False
        raise TestFailure(f"no go-back of 8 flits after flit 30 was lost twice ({len(corrupter.hits)} losses)")
    dut._log.info(f"lane 3 killed at cycle {killed[0][0]} as flit {killed[0][1]} left A")
    after_kill = env.mon_ab.counts["new_payload"]
    while env.mon_ab.counts["new_payload"] < after_kill + 200 and not env.failures and env.cycle - start < 200_000:
        await env.cycles(1000)
    feeder.running = False
    await env.drain(limit=150_000)
    widths = {len(env.mon_ab.deframer.active or ())}
    if widths != {2}:
        env.fail(f"A->B runs at width {widths} after lane 3 died, expected 2")
    retrains = (await env.b.counters())["RETRAINS"]
    if not retrains:
        env.fail("B counts no retrain after its receive lane 3 died")
    dut._log.info(env.summary())
    env.check()


# pytest entry points


# When R passes a flit

# Cycles from a flit's last word at the receiver's PHY inputs to its judging and to R passing it,
# and from R passing one flit to R passing the next (specification, Receiver rules)
JUDGE_DELAY = 7
RELEASE_DELAY = 16
RELEASE_STEP = 8


class ReleasePointer:
    """R of one receiving side, sampled every cycle by the channel loop, with the cycles in which
    each payload flit's last lane word was at that side's PHY inputs (one per copy), the cycles in
    which good flits were judged and those in which the unpacker held a released beat up.
    `monitor` watches the direction into `side`."""

    def __init__(self, env, side, monitor):
        dut = env.dut
        link = getattr(dut, f"u_link_{side.name.lower()}")
        probe = getattr(dut, f"u_probe_{side.name.lower()}")
        verdict = link.u_rx_checker.u_verdict
        self.release_seq = link.u_hold_buffer.release_seq
        self.judge = verdict.judge
        self.bad = verdict.bad
        self.judged_seq = verdict.v0_seq
        self.release_valid = probe.release_valid
        self.release_ready = probe.release_ready
        self.last_word = {}
        self.judged = {}
        self.passed = {}
        self.stalls = []
        self.previous = None
        self.jumps = 0
        monitor.policies.append(self.arrival)
        env.probes.append(self)

    def arrival(self, monitor, info):
        if info["parsed"].flit_type != TYPE_PAYLOAD:
            return
        skew = max(monitor.channel.skew[lane] for lane in info["active"])
        last = info["cycles"][-1] + 1 + monitor.channel.latency + skew
        self.last_word.setdefault(info["parsed"].seq, []).append(last)

    def sample(self, cycle):
        release = self.release_seq.value.to_unsigned()
        if self.previous is not None and release != self.previous:
            if release == seq_add(self.previous, 1):
                self.passed[self.previous] = cycle
            else:
                self.jumps += 1
        self.previous = release
        if self.judge.value and not self.bad.value:
            self.judged.setdefault(self.judged_seq.value.to_unsigned(), []).append(cycle)
        if self.release_valid.value and not self.release_ready.value:
            self.stalls.append(cycle)

    def flits(self):
        """(seq, last word, judged, passed, ahead, whole ahead) of every payload flit that R passed
        after the flit before it, where `ahead` is the cycle R passed that flit and `whole ahead`
        tells whether that flit was whole in the hold buffer when R reached it."""
        rows = []
        for seq, passed in sorted(self.passed.items(), key=lambda item: item[1]):
            before = seq_add(seq, -1)
            ahead = self.passed.get(before)
            if ahead is None or seq not in self.last_word or before not in self.last_word:
                continue
            last = self.last_word[seq][-1]
            judged = min((cycle for cycle in self.judged.get(seq, []) if cycle >= last), default=None)
            earlier = self.passed.get(seq_add(seq, -2))
            whole_ahead = earlier is not None and earlier >= self.last_word[before][-1] + RELEASE_DELAY
            rows.append((seq, last, judged, passed, ahead, whole_ahead))
        return rows


async def release_pointer_run(dut, width, seed):
    """A sends B single messages far apart, then every class at full load with two flits lost,
    then messages with random gaps with three flits lost, so that flits pass R as they arrive, from
    a held run and in between."""

    def setup(env):
        for lane in {4: (), 2: (0, 1), 1: (0, 1, 2)}[width]:
            env.ab.kill(lane)
            env.ba.kill(lane)

    skew = {4: (0, 5, 16, 9), 2: (0, 0, 3, 11), 1: (0, 0, 0, 7)}[width]
    env = Env(dut, mode="pair", seed=seed, skew=(skew, (0, 0, 0, 0)))
    setup(env)
    await env.start(max_cycles=80_000)
    await env.wait_link_up(limit=40_000)
    pointer = ReleasePointer(env, env.b, env.mon_ab)

    for _ in range(8):
        await env.traffic(env.a, 1, sizes=(64, 64), classes=(0,))
        await env.cycles(300)

    first = env.mon_ab.next_seq
    for offset in (12, 60):
        env.mon_ab.policies.append(FlitCorrupter(seq=seq_add(first, offset)))
    await env.traffic(env.a, 40, sizes=(256, 256))
    await env.drain(limit=200_000)

    first = env.mon_ab.next_seq
    for offset in (5, 15, 25):
        env.mon_ab.policies.append(FlitCorrupter(seq=seq_add(first, offset)))
    for _ in range(40):
        await env.traffic(env.a, 1, sizes=(64, 256))
        await env.cycles(env.rng.randrange(8, 120))
    await env.drain(limit=200_000)
    check_release_pointer(env, pointer, width)


def check_release_pointer(env, pointer, width):
    """Every flit is judged JUDGE_DELAY cycles after its last lane word t. With p the cycle in which
    R passed the flit before, R passes it in max(t + RELEASE_DELAY, p + RELEASE_STEP) or the cycle
    after. It is exactly t + RELEASE_DELAY when p <= t + RELEASE_STEP and the flit before was not
    whole in the hold buffer when R reached it. When the flit is whole in the buffer as R reaches it
    (p >= t + RELEASE_DELAY) it is p + RELEASE_STEP, one more when the flit before was not whole."""
    stalls = sorted(pointer.stalls)
    kinds = {"arrival": 0, "held run": 0, "run start": 0, "other": 0}
    late = 0
    for seq, last, judged, passed, ahead, whole_ahead in pointer.flits():
        if judged != last + JUDGE_DELAY:
            env.fail(f"x{width}: flit {seq} judged {None if judged is None else judged - last} cycles after "
                     f"its last lane word, expected {JUDGE_DELAY}")
        # A beat that the unpacker held up delays the release, which the rule leaves out
        if any(min(ahead, last) <= cycle <= passed for cycle in stalls):
            continue
        earliest = max(last + RELEASE_DELAY, ahead + RELEASE_STEP)
        if ahead >= last + RELEASE_DELAY:
            kind = "held run" if whole_ahead else "run start"
            expected = [ahead + RELEASE_STEP + (0 if whole_ahead else 1)]
        elif ahead <= last + RELEASE_STEP and not whole_ahead:
            kind = "arrival"
            expected = [last + RELEASE_DELAY]
        else:
            kind = "other"
            expected = [earliest, earliest + 1]
        kinds[kind] += 1
        late += passed == earliest + 1
        if passed not in expected:
            env.fail(f"x{width}: R passed flit {seq} {passed - last} cycles after its last lane word and "
                     f"{passed - ahead} after the flit before, expected {[cycle - last for cycle in expected]} "
                     f"after the last lane word")
    env.dut._log.info(f"x{width}: flits checked by kind {kinds}, {late} a cycle after the earliest, "
                      f"{len(stalls)} cycles with a released beat held up, {pointer.jumps} jumps of R")
    for kind in ("arrival", "held run", "run start"):
        if not kinds[kind]:
            env.fail(f"x{width}: no flit of the kind {kind} was checked")
    if pointer.jumps:
        env.fail(f"x{width}: R jumped {pointer.jumps} times")
    env.check()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def pair_release_pointer_x4(dut):
    """When R passes a flit at x4, from the ports: judging and release cycles against the receiver
    rules, lanes skewed by up to 16 cycles."""
    await release_pointer_run(dut, 4, SEED + 80)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def pair_release_pointer_x2(dut):
    """The same at x2 on lanes 2 and 3."""
    await release_pointer_run(dut, 2, SEED + 82)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def pair_release_pointer_x1(dut):
    """The same at x1 on lane 3."""
    await release_pointer_run(dut, 1, SEED + 81)


# The bound checkers of every unit ride along, so their assertions run at the top level too
CHECKERS = sorted(str(p.relative_to(HERE.parent.parent.parent)) for p in (HERE.parent.parent / "checkers").glob("*.sv"))
PAIR_SOURCES = CHECKERS + ["dv/tb/um_hold_probe.sv", "dv/tb/um_pair_tb.sv"]
LOOP_SOURCES = CHECKERS + ["dv/tb/um_loop_tb.sv"]


def rtl_sources(root):
    filelist = root / "um_link.f"
    if filelist.is_file():
        return [], ["um_link.f"]
    units = sorted(p for p in root.glob("*/*.sv") if p.parent.name not in ("if", "lib"))
    packages = [p for p in units if p.name.endswith("_pkg.sv")]
    ordered = [root / "um_pkg.sv"] + packages + sorted((root / "if").glob("*.sv")) + sorted((root / "lib").glob("*.sv"))
    ordered += [p for p in units if not p.name.endswith(("_checker.sv", "_pkg.sv"))] + [root / "um_link.sv"]
    ordered += [p for p in units if p.name.endswith("_checker.sv")]
    return [str(p.relative_to(root)) for p in ordered], []


def build_inputs(root, files, filelists):
    """Every source with its modification time, the RTL files behind a file list included."""
    inputs = list(files)
    for name in filelists:
        listed = root / name
        inputs.append(listed)
        for line in listed.read_text().split():
            if not line.startswith(("-", "+", "//")):
                inputs.append(listed.parent / line)
    return "\n".join(f"{p}:{p.stat().st_mtime_ns}" for p in inputs)


def run_top(name, toplevel, sources, testcase, extra_env=None, test_module="test_top", seed=None, listed=None):
    """Runs one cocotb test on a shared top-level build. `listed` is the exception class of the one
    failure that the calling test's expected-failure mark accepts (cocotb_run.run_listed)."""
    sys.path.append(str(HERE.parent.parent))
    import cocotb_run
    from cocotb_tools.runner import get_runner

    root = cocotb_run.rtl_root()
    rtl, filelists = rtl_sources(root)
    files = [root / p for p in rtl] + [cocotb_run.REPO_ROOT / p for p in sources]
    list_args = []
    for path in filelists:
        list_args += ["-F", str(root / path)]
    build_dir = cocotb_run.build_root() / name
    build_dir.mkdir(parents=True, exist_ok=True)
    runner = get_runner("verilator")
    # xdist workers share one build per testbench, so the build runs under a lock
    with open(build_dir.parent / f"{name}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        stamp = build_dir / "inputs.stamp"
        inputs = build_inputs(root, files, filelists)
        if not stamp.is_file() or stamp.read_text() != inputs or not (build_dir / toplevel).is_file():
            # A top-level build takes many GB to compile, more with coverage, so they take turns
            with open(build_dir.parent / "top_builds.lock", "w") as turn:
                fcntl.flock(turn, fcntl.LOCK_EX)
                runner.build(
                    sources=files,
                    hdl_toplevel=toplevel,
                    build_args=cocotb_run.BUILD_ARGS + ["-Wno-fatal", "-CFLAGS", "-O2"] + list_args,
                    build_dir=build_dir,
                    timescale=cocotb_run.TIMESCALE,
                    waves=False,
                )
            stamp.write_text(inputs)
    # only this folder: dv/ holds folders that shadow installed packages
    # cocotb would rewrite the asserts of every module, galois's numba kernels included, which
    # numba then cannot compile
    env = {"PYTHONPATH": str(HERE), "COCOTB_REWRITE_ASSERTION_FILES": "test_*.py"}
    env.update(extra_env or {})
    test_dir = build_dir / f"run_{testcase}{'_' + '_'.join(extra_env.values()) if extra_env else ''}"
    test_dir.mkdir(exist_ok=True)
    results = cocotb_run.run_listed(
        lambda: runner.test(
            hdl_toplevel=toplevel,
            hdl_toplevel_lang="verilog",
            test_module=test_module,
            testcase=testcase,
            build_dir=build_dir,
            test_dir=test_dir,
            seed=seed or cocotb_run.DEFAULT_SEED,
            extra_env=env,
            plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed or cocotb_run.DEFAULT_SEED}"],
            timescale=cocotb_run.TIMESCALE,
        ),
        cocotb_run.results_file(test_dir),
        listed,
    )
    check_results(results)


def check_results(results):
    import xml.etree.ElementTree as tree

    root = tree.parse(results).getroot()
    cases = list(root.iter("testcase"))
    if not cases:
        raise AssertionError("no cocotb test ran")
    for case in cases:
        for child in case:
            if child.tag in ("failure", "error"):
                raise AssertionError(f"{case.get('name')}: {child.get('message')}")


def test_loop_bringup_traffic():
    run_top("top_loop", "um_loop_tb", LOOP_SOURCES, "loop_bringup_traffic")


@pytest.mark.parametrize("offset", [0, 1000, 3000])
def test_pair_bringup(offset):
    run_top("top_pair", "um_pair_tb", PAIR_SOURCES, "pair_bringup", {"UM_RESET_OFFSET": str(offset)})


PAIR_TESTS = [
    "pair_traffic_x4",
    "pair_reset_under_traffic",
    "pair_throughput",
    "pair_uncorrectable_flit",
    "pair_corrupted_replay",
    "pair_bursts_17",
    "pair_ber_1e4",
    "pair_lane_death_mid_replay",
    "pair_far_reset",
    "pair_seq_wrap_replay",
    "pair_seq_wrap_goback",
    "pair_lane_death_mid_goback",
    "pair_goback_order",
    "pair_goback_freed_first",
    "pair_release_pointer_x4",
    "pair_release_pointer_x2",
    "pair_release_pointer_x1",
]


@pytest.mark.parametrize("testcase", PAIR_TESTS)
def test_pair(testcase):
    run_top("top_pair", "um_pair_tb", PAIR_SOURCES, testcase)


# make perf sets UM_PERF=1, and only then is the long run collected
if PERF:

    def test_perf():
        run_top("top_pair", "um_pair_tb", PAIR_SOURCES, "pair_ber_perf")
