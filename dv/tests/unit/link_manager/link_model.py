"""Far end of a link, written from the specification's link management rules.

The model drives the link manager's inputs (parameter blocks, lane status and
receive status) and plays the other side of training: lock, exchange with
agreeing blocks, lane choice, check, link-up, retrain and sessions.
"""

from collections import deque

BLOCK_PERIOD = 1025
SETTLE_CYCLES = 4 * BLOCK_PERIOD
RETRAIN_CYCLES = 2 * BLOCK_PERIOD
LOCK_CYCLES = 2 * BLOCK_PERIOD + 2

DISABLED, LOCK, EXCHANGE, CHECK, UP, RETRAIN, FAILED = range(7)
STATE_NAMES = ["disabled", "lock", "exchange", "check", "up", "retrain", "failed"]
USABLE_STATES = (EXCHANGE, CHECK, UP)
GONE_STATES = (DISABLED, LOCK, EXCHANGE, RETRAIN, FAILED)
CHECK_ENDING_STATES = (DISABLED, LOCK, RETRAIN, FAILED)

WIDTH_NONE, WIDTH_X1, WIDTH_X2, WIDTH_X4 = range(4)
LANES_IN_WIDTH = {WIDTH_NONE: 0, WIDTH_X1: 1, WIDTH_X2: 2, WIDTH_X4: 4}
FLIT_CYCLES = {WIDTH_X1: 32, WIDTH_X2: 16, WIDTH_X4: 8}


def mask_width(mask):
    if mask == 0xF:
        return WIDTH_X4
    if (mask & 0x3) == 0x3 or (mask & 0xC) == 0xC:
        return WIDTH_X2
    if mask:
        return WIDTH_X1
    return WIDTH_NONE


def lanes_at(mask, width):
    """Logical lanes of the active slots, in slot order."""
    if width == WIDTH_X4:
        return (0, 1, 2, 3)
    if width == WIDTH_X2:
        return (0, 1) if (mask & 0x3) == 0x3 else (2, 3)
    if width == WIDTH_X1:
        return (min(lane for lane in range(4) if mask >> lane & 1),)
    return ()


def lane_choice(own_mask, far_mask):
    """(width, transmit lanes, receive lanes) of one end."""
    width = min(mask_width(own_mask), mask_width(far_mask))
    return width, lanes_at(far_mask, width), lanes_at(own_mask, width)


def lane_set(lanes):
    mask = 0
    for lane in lanes:
        mask |= 1 << lane
    return mask


class Block:
    __slots__ = ("state", "ready", "lane_good", "expected_seq", "session")

    def __init__(self, state, ready, lane_good, expected_seq, session):
        self.state = state
        self.ready = ready
        self.lane_good = lane_good
        self.expected_seq = expected_seq
        self.session = session

    def pack(self):
        return (
            self.state
            | self.ready << 3
            | self.lane_good << 4
            | self.expected_seq << 8
            | self.session << 18
        )

    @staticmethod
    def unpack(value):
        return Block(
            value & 7, value >> 3 & 1, value >> 4 & 0xF, value >> 8 & 0x3FF, value >> 18 & 1
        )

    def __repr__(self):
        return (
            f"Block({STATE_NAMES[self.state]}, ready={self.ready}, good={self.lane_good:04b}, "
            f"E={self.expected_seq}, session={self.session})"
        )


class FarEnd:
    """One link end following the specification, cycle by cycle."""

    def __init__(self, expected_seq=0, allowed=0xF, check_pass=4, train_timeout=16384):
        self.state = DISABLED
        self.timer = 0
        self.allowed = allowed
        self.check_pass = check_pass
        self.train_timeout = train_timeout
        self.enable = True
        self.frozen = 0
        self.session = 0
        self.confirmed = 0
        self.passed = 0
        self.pass_count = 0
        self.width = WIDTH_NONE
        self.tx_lanes = ()
        self.rx_lanes = ()
        self.expected_seq = expected_seq
        self.hold_empty = True
        self.hold_session_end = False
        self.previous = None
        self.previous_status = None
        self.exchange = None
        self.far_state = None
        self.far_ready = None
        self.lane_good = 0
        self.settle_start = None
        self.link_ups = 0
        self.session_ends = 0
        self.history = []
        self.debug = []
        self.now_debug = 0

    # Outputs
    def tx_enable(self):
        if self.state == DISABLED:
            return 0
        if self.state in (CHECK, UP):
            return lane_set(self.tx_lanes)
        return self.allowed

    def block(self):
        good = self.candidate() if self.state in (DISABLED, LOCK) else self.frozen
        ready = self.passed if self.state in (CHECK, UP) else 0
        return Block(self.state, ready, good, self.expected_seq, self.session)

    def candidate(self):
        return self.lane_good & self.allowed

    def sending(self):
        """Flit kind sent in the flit slots, or None for filler."""
        if self.state == CHECK:
            return "control"
        if self.state == UP:
            return "traffic"
        return None

    # Inputs
    def take_block(self, block):
        # State and ready come from any two consecutive blocks
        previous_status = self.previous_status
        self.previous_status = block
        if previous_status is not None:
            if previous_status.state == block.state:
                self.far_state = block.state
            if previous_status.ready == block.ready:
                self.far_ready = block.ready

        # Lane mask, session and E only from blocks in exchange, check or up
        usable = self.state == UP or block.state in USABLE_STATES
        if not usable:
            self.previous = None
            return
        previous = self.previous
        self.previous = block
        if previous is None:
            return
        if (previous.lane_good, previous.session, previous.expected_seq) == (
            block.lane_good,
            block.session,
            block.expected_seq,
        ):
            self.exchange = (block.lane_good, block.session, block.expected_seq)

    def clear_status(self):
        self.previous_status = None
        self.far_state = None
        self.far_ready = None

    def clear_far(self):
        self.previous = None
        self.exchange = None
        self.clear_status()

    def enter(self, state):
        if state != self.state:
            self.history.append(state)
            self.debug.append((self.now_debug, STATE_NAMES[state], self.far_state, self.lane_good))
        if state == LOCK:
            self.clear_far()
            self.frozen = 0
            self.tx_lanes = ()
            self.rx_lanes = ()
            self.width = WIDTH_NONE
            self.settle_start = None
        if state not in (CHECK, UP):
            self.passed = 0
            self.pass_count = 0
        if state == EXCHANGE:
            # Only blocks received in exchange complete it
            self.clear_far()
        if state == CHECK:
            self.clear_status()
            self.pass_count = 0
            self.passed = 0
        if state == UP:
            self.clear_far()
            self.link_ups += 1
            self.session = 1
        if not (self.state == EXCHANGE and state == CHECK):
            self.timer = 0
        self.state = state

    def step(self, lane_good, flit):
        """One cycle: lane_good by logical lane, flit kind received this cycle."""
        self.lane_good = lane_good
        self.timer += 1
        self.now_debug += 1
        if not self.enable:
            if self.state != DISABLED:
                self.enter(DISABLED)
            return
        state = self.state
        if state == DISABLED:
            self.enter(LOCK)
        elif state == LOCK:
            candidate = self.candidate()
            if candidate == 0:
                self.settle_start = None
            elif self.settle_start is None:
                self.settle_start = self.timer
            if candidate and (
                candidate == self.allowed
                or self.timer - self.settle_start >= SETTLE_CYCLES
            ):
                self.frozen = candidate
                self.enter(EXCHANGE)
        elif state == EXCHANGE:
            # Only the loss of every frozen lane ends the exchange
            if not self.frozen & lane_good or self.timer >= self.train_timeout:
                self.enter(LOCK)
            elif self.exchange is not None:
                far_good, far_session, far_expected = self.exchange
                if self.session and not far_session:
                    if self.hold_empty and not self.hold_session_end:
                        self.end_session()
                elif self.session == far_session:
                    width, tx_lanes, rx_lanes = lane_choice(self.frozen, far_good)
                    # No lane outside CTRL.LANES is ever sent on
                    if width != WIDTH_NONE and not lane_set(tx_lanes) & ~self.allowed:
                        self.width = width
                        self.tx_lanes = tx_lanes
                        self.rx_lanes = rx_lanes
                        self.far_expected = far_expected
                        self.enter(CHECK)
        elif state == CHECK:
            if (
                lane_set(self.rx_lanes) & ~lane_good
                or self.timer >= self.train_timeout
                or self.far_state in CHECK_ENDING_STATES
            ):
                self.enter(LOCK)
            elif flit == "traffic":
                self.confirmed = 1
                self.enter(UP)
            else:
                if flit == "control":
                    self.pass_count += 1
                elif flit == "bad":
                    self.pass_count = 0
                if self.pass_count >= self.check_pass:
                    self.passed = 1
                if self.passed and (self.far_ready == 1 or self.far_state == UP):
                    self.enter(UP)
        elif state == UP:
            if flit == "traffic":
                self.confirmed = 1
            if lane_set(self.rx_lanes) & ~lane_good or (
                self.far_state is not None and self.far_state in GONE_STATES
            ):
                self.enter(RETRAIN)
        elif state == RETRAIN:
            if self.timer >= RETRAIN_CYCLES:
                self.enter(LOCK)

    def end_session(self):
        self.session = 0
        self.confirmed = 0
        self.expected_seq = 0
        self.session_ends += 1

    def force_retrain(self):
        if self.state == UP:
            self.enter(RETRAIN)


class DelayLine:
    """Fixed latency for per-cycle values."""

    def __init__(self, latency, fill):
        self.line = deque([fill] * latency)

    def push(self, value):
        self.line.append(value)
        return self.line.popleft()


class LaneReceiver:
    """Logical lanes of one receiver: good once a lane has sent blocks for two periods."""

    def __init__(self):
        self.since = [None] * 4
        self.dead = 0

    def step(self, now, sending_mask):
        good = 0
        for lane in range(4):
            if sending_mask >> lane & 1 and not self.dead >> lane & 1:
                if self.since[lane] is None:
                    self.since[lane] = now
                if now - self.since[lane] >= LOCK_CYCLES:
                    good |= 1 << lane
            else:
                self.since[lane] = None
        return good
