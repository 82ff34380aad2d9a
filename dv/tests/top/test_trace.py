"""Loopback run with replays and pauses whose outputs UM_TRACE=<file> records, compared by trace_diff.py."""

import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge

HERE = Path(__file__).resolve().parent
if str(HERE) not in sys.path:
    sys.path.insert(0, str(HERE))

import modelpath  # noqa: E402,F401

from env import REG_LIMITS, Env, random_pauses  # noqa: E402
from test_pause import LIMITS_BASE, SegmentTracker  # noqa: E402
from test_top import FlitCorrupter  # noqa: E402

SEED = int(os.environ.get("UM_TOP_SEED", "20261220"))
TRACE = os.environ.get("UM_TRACE")

# per class and round: message sizes in bytes, count, source pause rate, sink pause rate
TRAFFIC = [
    ((512,), 5, 0.6, 0.1),
    ((64,), 24, 0.05, 0.3),
    ((8, 512), 8, 0.3, 0.0),
    ((8, 32), 12, 0.8, 0.5),
]
# PAUSE_TIMEOUT of each round. A round's traffic is queued with its value and the next round starts
# ROUND_CYCLES later, so every new value lands under traffic.
ROUND_TIMEOUTS = (3, 40, 0, 255, 16)
ROUND_CYCLES = 1200


class TraceRecorder:
    """Writes every cycle's outputs of one um_link, sampled just before the rising edge. Message data,
    keep and last are written only while tvalid is high, because the interface leaves them free
    otherwise."""

    def __init__(self, env, side, path, title):
        dut = env.dut
        prefix = side.prefix
        self.env = env
        self.tx_data = side.tx_data
        self.tx_idle = side.tx_idle
        self.ready = [getattr(dut, f"{prefix}s_axis{n}_tready") for n in range(4)]
        self.outputs = [
            tuple(getattr(dut, f"{prefix}m_axis{n}_{name}") for name in ("tvalid", "tdata", "tkeep", "tlast"))
            for n in range(4)
        ]
        self.irq = getattr(dut, f"{prefix}irq")
        self.apb = tuple(getattr(dut, f"{prefix}apb_{name}") for name in ("pready", "prdata", "pslverr"))
        self.file = open(path, "w", encoding="utf-8")
        self.file.write(f"# {title}\n")
        self.file.write(
            "# c cycle, tx0-3 phy_tx_data per lane, idle phy_tx_idle, rdy s_axis0-3_tready, m0-3 m_axis tdata/tkeep/"
            "tlast while tvalid (else -), irq, apb pready/prdata/pslverr\n"
        )
        self.lines = 0
        self.task = cocotb.start_soon(self._run())

    @staticmethod
    def _hex(handle, digits):
        value = handle.value
        return f"{value.to_unsigned():0{digits}x}" if value.is_resolvable else str(value)

    async def _run(self):
        clock = self.env.dut.clk
        while True:
            await RisingEdge(clock)
            data = self.tx_data.value
            if data.is_resolvable:
                data = data.to_unsigned()
                lanes = " ".join(f"tx{n}={(data >> (64 * n)) & ((1 << 64) - 1):016x}" for n in range(4))
            else:
                lanes = f"tx={data}"
            ready = "".join(str(handle.value) for handle in self.ready)
            ports = []
            for n, (valid, tdata, tkeep, tlast) in enumerate(self.outputs):
                if str(valid.value) == "1":
                    ports.append(f"m{n}={self._hex(tdata, 64)}/{self._hex(tkeep, 8)}/{tlast.value}")
                else:
                    ports.append(f"m{n}={valid.value}")
            pready, prdata, pslverr = self.apb
            self.file.write(
                f"c={self.env.cycle} {lanes} idle={self._hex(self.tx_idle, 1)} rdy={ready} {' '.join(ports)} "
                f"irq={self.irq.value} apb={pready.value}/{self._hex(prdata, 8)}/{pslverr.value}\n"
            )
            self.lines += 1

    def close(self):
        self.task.kill()
        self.file.close()


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def trace_run(dut):
    """Uneven traffic on all four classes with source pauses and output backpressure, PAUSE_TIMEOUT changed
    under traffic from 3 to 40, 0, 255 and 16, and four uncorrectable copies of three flits (flit 60 and
    its first replay), so that the run has pauses, early closes and selective replays."""
    env = Env(dut, mode="loop", seed=SEED + 70)
    side = env.a
    await env.start(max_cycles=300_000)
    recorder = None
    if TRACE:
        recorder = TraceRecorder(env, side, TRACE, f"trace_run seed {SEED + 70}, recording from cycle {env.cycle}")
    try:
        await env.wait_link_up()
        tracker = SegmentTracker()
        corrupters = [FlitCorrupter(seq=25), FlitCorrupter(seq=60, times=2), FlitCorrupter(seq=95)]
        env.mon_ab.policies += [tracker] + corrupters
        rng = random.Random(SEED + 71)
        for msg_class, (sizes, count, source_rate, sink_rate) in enumerate(TRAFFIC):
            side.sources[msg_class].set_pause_generator(random_pauses(random.Random(rng.random()), source_rate))
            if sink_rate:
                side.sinks[msg_class].set_pause_generator(random_pauses(random.Random(rng.random()), sink_rate))
        for timeout in ROUND_TIMEOUTS:
            await side.write(REG_LIMITS, LIMITS_BASE | timeout << 16)
            for msg_class, (sizes, count, _, _) in enumerate(TRAFFIC):
                await env.traffic(side, count, sizes=sizes, classes=(msg_class,))
            await env.cycles(ROUND_CYCLES)
        await env.drain(limit=150_000)
        counters = await side.counters()
        await env.cycles(200)

        pauses = [b for b in tracker.boundaries if b.kind == "pause"]
        kinds = {how: sum(1 for b in pauses if b.how == how) for how in ("pause record", "start record")}
        closes = sum(1 for b in tracker.boundaries if b.pad)
        paused_classes = sorted({b.msg_class for b in pauses})
        replays = env.mon_ab.counts["replayed"]
        dut._log.info(
            f"{tracker.flits} new payload flits, pauses {kinds} in classes {paused_classes}, {closes} early closes, "
            f"{replays} replayed flits (selective {env.mon_ab.counts['selective_replays']}, go-back "
            f"{env.mon_ab.counts['goback_replays']}), REPLAYS_SELECTIVE {counters['REPLAYS_SELECTIVE']}, "
            f"REPLAYS_GOBACK {counters['REPLAYS_GOBACK']}, UNCORRECTABLE {counters['UNCORRECTABLE']}"
        )
        hits = [len(corrupter.hits) for corrupter in corrupters]
        if hits != [1, 2, 1]:
            env.fail(f"flits 25, 60 and 95 corrupted {hits} times, expected 1, 2 and 1")
        if not replays or counters["UNCORRECTABLE"] != 4:
            env.fail(f"{replays} replayed flits and UNCORRECTABLE {counters['UNCORRECTABLE']} after four lost copies")
        # class 3's messages are single beats, so only the other three can pause
        if not kinds["pause record"] or not closes or paused_classes != [0, 1, 2]:
            env.fail(f"the run did not reach every kind of pause: {kinds}, {closes} early closes, classes {paused_classes}")
        env.check()
    finally:
        if recorder is not None:
            recorder.close()
            dut._log.info(f"{recorder.lines} cycles written to {TRACE}")


def test_trace():
    from test_top import LOOP_SOURCES, run_top

    sources = LOOP_SOURCES
    # trace_diff.py points this at the checkers of the tree the RTL comes from
    checkers = os.environ.get("UM_CHECKERS_DIR")
    if checkers:
        sources = sorted(str(path) for path in Path(checkers).glob("*.sv")) + ["dv/tb/um_loop_tb.sv"]
    seed = int(os.environ.get("UM_SIM_SEED", "0")) or None
    run_top("top_loop", "um_loop_tb", sources, "trace_run", test_module="test_trace", seed=seed)
