"""Parameter blocks forged on the channel so that they pass their CRC-8."""

import os
import sys
from pathlib import Path

import cocotb
import pytest

HERE = Path(__file__).resolve().parent
if str(HERE) not in sys.path:
    sys.path.insert(0, str(HERE))

import modelpath  # noqa: E402,F401

from env import REG_CTRL, STATE_NAMES, Env, TestFailure  # noqa: E402
from model.flit import TYPE_IDLE, TYPE_PAYLOAD  # noqa: E402
from test_top import RESET_OFFSET, SEED  # noqa: E402

# cycles by which lane 3 from A to B lags the other lanes
LANE3_SKEW = int(os.environ.get("UM_PARAM_SKEW", "0"))
# width the link must come back at after the forged pair, 0 for either
RETURN_WIDTH = int(os.environ.get("UM_PARAM_WIDTH", "0"))

STATE_LOCK = 1
STATE_EXCHANGE = 2
STATE_CHECK = 3
STATE_UP = 4
STATE_RETRAIN = 5
CTRL_RETRAIN = 0xF5

# Alignment block layout: field name, lowest bit, width
MARKER = 0xC53A9E
FIELDS = {
    "marker": (0, 24),
    "lane": (24, 2),
    "state": (26, 3),
    "ready": (29, 1),
    "lane_good": (30, 4),
    "expected_seq": (34, 10),
    "session": (44, 1),
    "reserved": (45, 11),
    "crc8": (56, 8),
}


def block_crc8(word):
    """CRC-8 with x^8 + x^2 + x + 1 and initial value zero over bits 55 down to 0."""
    crc = 0
    for byte in (word & ((1 << 56) - 1)).to_bytes(7, "big"):
        crc ^= byte
        for _ in range(8):
            crc = ((crc << 1) ^ 0x07) & 0xFF if crc & 0x80 else (crc << 1) & 0xFF
    return crc


def field(word, name):
    low, width = FIELDS[name]
    return (word >> low) & ((1 << width) - 1)


def is_block(word):
    return field(word, "marker") == MARKER and field(word, "crc8") == block_crc8(word)


def forge(word, **changes):
    """The block `word` with some fields replaced and its CRC-8 recomputed, so that it still passes."""
    for name, value in changes.items():
        low, width = FIELDS[name]
        mask = ((1 << width) - 1) << low
        word = (word & ~mask) | ((value << low) & mask)
    word &= (1 << 56) - 1
    return word | block_crc8(word) << 56


class BlockForger:
    """Rewrites the alignment blocks of one channel direction. Once armed, it replaces the blocks on
    `lanes` in `periods` block periods in a row, from the first block that shows one of `states`. The
    block is not scrambled, so the XOR of the two words on the lane gives the receiver the forged
    block."""

    def __init__(self, direction, lanes, changes, periods, states=(STATE_EXCHANGE, STATE_CHECK)):
        self.direction = direction
        self.lanes = lanes
        self.changes = changes
        self.left = periods
        self.states = states
        self.armed = False
        self.forged = []
        original = direction.push

        def push(words, idle):
            cycle = original(words, idle)
            self._look(cycle, words, idle)
            return cycle

        direction.push = push

    def _look(self, cycle, words, idle):
        if not self.armed or not self.left:
            return
        blocks = {lane: words[lane] for lane in range(4) if not idle >> lane & 1 and is_block(words[lane])}
        if not blocks or any(field(word, "state") not in self.states for word in blocks.values()):
            return
        for lane in self.lanes:
            if lane in blocks:
                forged = forge(blocks[lane], **self.changes)
                self.direction.add_mask(cycle, lane, blocks[lane] ^ forged)
                self.forged.append((cycle, lane, blocks[lane], forged))
        self.left -= 1


async def wait_state(env, side, states, limit, what, step=8):
    start = env.cycle
    while True:
        status = await side.status()
        if status["state"] in states:
            return status
        if env.cycle - start > limit:
            raise TestFailure(f"{what} not seen within {limit} cycles (state {STATE_NAMES[status['state']]})")
        await env.cycles(step)


async def state_path(env, side, limit, step=1):
    """States of `side` until it is up, with the cycle each was first seen and its widths."""
    start = env.cycle
    path = []
    while True:
        status = await side.status()
        name = STATE_NAMES[status["state"]]
        if not path or path[-1][1] != name:
            path.append((env.cycle, name, (status["tx_width"], status["rx_width"])))
        if status["state"] == STATE_UP:
            return path
        if env.cycle - start > limit:
            raise TestFailure(f"{side.name} not up within {limit} cycles, states {path}")
        await env.cycles(step)


async def forged_bring_up(env, forger):
    """Keep B in lock by breaking A's blocks towards it until A is in exchange, then arm the forger and
    let B lock, so that B's first exchange blocks are the first that A can take parameters from."""
    for lane in range(4):
        env.ab.corrupt_blocks(lane)
    await wait_state(env, env.a, (STATE_EXCHANGE,), 15_000, "A in exchange")
    b = await env.b.status()
    if b["state"] != STATE_LOCK:
        raise TestFailure(f"B is in {STATE_NAMES[b['state']]} while its lanes get no valid block")
    forger.armed = True
    for lane in range(4):
        env.ab.heal_blocks(lane)


def up_flits_by_width(env):
    """Counts idle and payload flits per direction and width, which only an up side sends."""
    seen = {"A->B": {}, "B->A": {}}

    def count(monitor, info):
        if info["parsed"].flit_type in (TYPE_IDLE, TYPE_PAYLOAD):
            widths = seen[monitor.name]
            width = len(info["active"])
            widths[width] = widths.get(width, 0) + 1

    env.mon_ab.policies.append(count)
    env.mon_ba.policies.append(count)
    return seen


async def expect_x4(env, label):
    for side in (env.a, env.b):
        status = await side.status()
        lanes = await side.lane_status()
        env.dut._log.info(f"{label}: {side.name} {status}, far good {lanes['far_good']:#x}")
        if status["tx_width"] != 4 or status["rx_width"] != 4:
            env.fail(f"{label}: {side.name} runs at tx x{status['tx_width']} rx x{status['rx_width']}, expected x4")
        if status["tx_map"] != [0, 1, 2, 3] or status["rx_map"] != [0, 1, 2, 3]:
            env.fail(f"{label}: {side.name} lane maps tx {status['tx_map']} rx {status['rx_map']}")
        if lanes["far_good"] != 0xF:
            env.fail(f"{label}: {side.name} LANE_STATUS.FAR_GOOD reads {lanes['far_good']:#x}, expected 0xf")


async def traffic_round(env, label):
    await env.traffic(env.a, 6)
    await env.traffic(env.b, 6)
    took = await env.drain(limit=30_000)
    env.dut._log.info(f"{label}: traffic on every class delivered in {took} cycles")


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def param_single_forged_block(dut):
    """B's first block in exchange is replaced on the channel by a block that advertises lane-good
    0x3 and passes its CRC-8. No two consecutive blocks agree on it, so A must not use it: both sides
    come up at x4 on lanes 0-3. First the block on lane 2 alone, then, after a reset of both sides,
    the blocks of all four lanes in the same period, since the specification does not say which
    lane's block the receiver reads."""
    env = Env(dut, mode="pair", seed=SEED + 50)
    seen = up_flits_by_width(env)
    rounds = [("lane 2 alone", [2]), ("all lanes in one period", [0, 1, 2, 3])]
    for index, (label, lanes) in enumerate(rounds):
        forger = BlockForger(env.ba, lanes, {"lane_good": 0x3}, periods=1)
        if index == 0:
            await env.start(max_cycles=80_000)
        else:
            await env.reset_both()
        await forged_bring_up(env, forger)
        path = await state_path(env, env.a, 30_000)
        await env.wait_up_both(limit=10_000)
        dut._log.info(f"{label}: forged {len(forger.forged)} blocks, A's states from exchange {path}")
        narrow_checks = [entry for entry in path if entry[1] == "check" and entry[2] != (4, 4)]
        if narrow_checks:
            env.fail(f"{label}: A checked at a width other than x4 after one forged block: {narrow_checks}")
        if len(forger.forged) != len(lanes):
            env.fail(f"{label}: {len(forger.forged)} blocks forged, expected {len(lanes)}")
        await expect_x4(env, label)
        await traffic_round(env, label)
        forger.armed = False
    narrow = {name: {w: n for w, n in widths.items() if w != 4} for name, widths in seen.items()}
    if any(narrow.values()):
        env.fail(f"idle or payload flits sent narrower than x4: {narrow}")
    dut._log.info(env.summary())
    env.check()


def mask_width(mask):
    if mask == 0xF:
        return 4
    if mask & 0x3 == 0x3 or mask & 0xC == 0xC:
        return 2
    return 1 if mask else 0


def lanes_at(mask, width):
    if width == 4:
        return [0, 1, 2, 3]
    if width == 2:
        return [0, 1] if mask & 0x3 == 0x3 else [2, 3]
    return [min(lane for lane in range(4) if mask >> lane & 1)]


async def agreed_width(env, label):
    """The width both sides run at. Each side's transmit lanes come from the far mask it reads in
    LANE_STATUS.FAR_GOOD and its receive lanes from its own mask, which is the far end's FAR_GOOD.
    Both sides must run at the smaller width of the two masks, on the lanes the lane choice rule
    gives, so one side's transmit map is the other's receive map."""
    status = {side.name: await side.status() for side in (env.a, env.b)}
    far = {side.name: (await side.lane_status())["far_good"] for side in (env.a, env.b)}
    width = min(mask_width(mask) for mask in far.values())
    for side in (env.a, env.b):
        own = far[side.peer.name]
        mine = status[side.name]
        env.dut._log.info(f"{label}: {side.name} {mine}, far good {far[side.name]:#x}")
        expected = (width, width, lanes_at(far[side.name], width), lanes_at(own, width))
        seen = (mine["tx_width"], mine["rx_width"], mine["tx_map"], mine["rx_map"])
        if seen != expected:
            env.fail(f"{label}: {side.name} runs tx x{seen[0]} {seen[2]} rx x{seen[1]} {seen[3]}, expected "
                     f"x{width} tx {expected[2]} rx {expected[3]} from far good A {far['A']:#x} B {far['B']:#x}")
    return width, far


def widths_since(seen, before):
    return {name: {w: n - before[name].get(w, 0) for w, n in widths.items() if n > before[name].get(w, 0)}
            for name, widths in seen.items()}


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def param_two_forged_blocks(dut):
    """B's first two blocks in exchange or check are replaced on every lane by blocks that advertise
    lane-good 0x3 and pass their CRC-8. They agree, so A takes B's mask as 0x3 and goes to check at x2 on
    lanes 0-1, while B, which got A's true mask, checks at x4. Neither check can pass, and A must go back
    through lock to a new exchange.

    How the link comes back depends on the race that the specification describes (Lane sets that
    differ). When B's lanes 2-3 relock on A's blocks inside B's four block periods in lock, both sides
    come up at x4. When one of them misses it, B freezes a mask without it and both come up at x2 on
    lanes 0-1 until the next retrain. Either outcome passes, provided that both sides run at the width
    and on the lanes that the two advertised masks give, A's true mask (0xf) is the one B uses, every
    idle and payload flit is sent at that width, and the traffic is delivered exactly once and in
    order. After an x2 outcome A retrains, and the link must come back at x4. A run with lane 3 late
    names the width it must come back at (UM_PARAM_WIDTH)."""
    env = Env(dut, mode="pair", seed=SEED + 51, skew=((0, 0, 0, LANE3_SKEW), (0, 0, 0, 0)))
    seen = up_flits_by_width(env)
    forger = BlockForger(env.ba, [0, 1, 2, 3], {"lane_good": 0x3}, periods=2)
    await env.start(release_b=RESET_OFFSET, max_cycles=120_000)
    await forged_bring_up(env, forger)

    a = await wait_state(env, env.a, (STATE_CHECK, STATE_UP, STATE_LOCK), 10_000, "A leaving exchange", step=1)
    entered = env.cycle
    a_lanes = await env.a.lane_status()
    b = await env.b.status()
    dut._log.info(f"A left exchange: {a}, far good {a_lanes['far_good']:#x}; B {b}")
    if len(forger.forged) != 8:
        env.fail(f"{len(forger.forged)} blocks forged, expected 8")
    if a["state"] != STATE_CHECK:
        env.fail(f"A went from exchange to {STATE_NAMES[a['state']]}, expected check")
    elif (a["tx_width"], a["rx_width"], a["tx_map"], a["rx_map"], a_lanes["far_good"]) != (2, 2, [0, 1], [0, 1], 0x3):
        env.fail(
            f"A checks at tx x{a['tx_width']} {a['tx_map']} rx x{a['rx_width']} {a['rx_map']} with far good "
            f"{a_lanes['far_good']:#x}, expected x2 on lanes 0-1 from the two agreeing forged blocks"
        )

    path = await state_path(env, env.a, 40_000)
    dut._log.info(f"A's states after the check at x2, which it was seen in at cycle {entered}: {path}")
    names = [name for _, name, _ in path]
    if "exchange" not in names:
        env.fail(f"A went {' -> '.join(names)} after checking at x2, expected a new exchange")
    took = await env.wait_up_both(limit=10_000)
    dut._log.info(f"both up and confirmed {took} cycles after A went up")

    # B's lanes 0-1 never lose A's blocks, and A's lanes never lose B's, so the only narrower
    # outcome is x2 on lanes 0-1
    width, far = await agreed_width(env, "after the forged pair")
    if far["B"] != 0xF or far["A"] & 0x3 != 0x3 or width not in (4, 2):
        env.fail(f"far good A {far['A']:#x} B {far['B']:#x} at x{width}, expected B's to be 0xf and A's to "
                 f"hold lanes 0-1")
    dut._log.info(f"offset {RESET_OFFSET} skew {LANE3_SKEW}: the link came back at x{width}, A reads far good {far['A']:#x}")
    if RETURN_WIDTH and width != RETURN_WIDTH:
        env.fail(f"the link came back at x{width} with lane 3 {LANE3_SKEW} cycles late, expected x{RETURN_WIDTH} "
                 f"until the retrain")
    await traffic_round(env, "after the forged pair")
    other = {name: {w: n for w, n in widths.items() if w != width} for name, widths in seen.items()}
    if any(other.values()):
        env.fail(f"idle or payload flits sent at other widths than x{width}: {other}")

    if width != 4:
        await env.a.write(REG_CTRL, CTRL_RETRAIN)
        await wait_state(env, env.a, (STATE_RETRAIN,), 100, "A in retrain", step=1)
        await wait_state(env, env.b, (STATE_RETRAIN, STATE_LOCK), 5_000, "B out of up")

        # let the last x2 flits clear the monitors before counting afresh
        await env.cycles(64)
        before = {name: dict(widths) for name, widths in seen.items()}
        took = await env.wait_up_both(limit=30_000)
        dut._log.info(f"A retrained and the link came back {took} cycles later")
        await expect_x4(env, "after the retrain")
        await traffic_round(env, "after the retrain")
        narrow = {name: {w: n for w, n in widths.items() if w != 4} for name, widths in widths_since(seen, before).items()}
        if any(narrow.values()):
            env.fail(f"idle or payload flits sent narrower than x4 after the retrain: {narrow}")

    counters = {side.name: await side.counters() for side in (env.a, env.b)}
    for name, values in counters.items():
        if values["SESSION_ENDS"] or values["PROTOCOL_ERRORS"]:
            env.fail(f"{name} counts {values['SESSION_ENDS']} session ends, {values['PROTOCOL_ERRORS']} protocol errors")
    dut._log.info(env.summary())
    env.check()


# pytest entry points

# B's lanes 2-3 relock 1 to 2 cycles inside the lock limit when both sides leave reset together,
# so lane 3 two cycles late from A to B already misses it. We give it four and require x2, which
# also runs the retrain path.
PARAM_CASES = [
    pytest.param("param_single_forged_block", 0, 0, id="param_single_forged_block"),
    pytest.param("param_two_forged_blocks", 0, 0, id="param_two_forged_blocks"),
    pytest.param("param_two_forged_blocks", 4, 2, id="param_two_forged_blocks_lane3_late"),
]


@pytest.mark.parametrize("testcase, skew, width", PARAM_CASES)
def test_param_block(testcase, skew, width):
    from test_top import PAIR_SOURCES, run_top

    extra_env = {"UM_PARAM_SKEW": str(skew), "UM_PARAM_WIDTH": str(width)} if skew else None
    run_top("top_pair", "um_pair_tb", PAIR_SOURCES, testcase, extra_env, test_module="test_param_block")
