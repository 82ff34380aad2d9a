"""Egress crossing of one message port, judged edge by edge from its writes and handshakes."""

from collections import deque
from dataclasses import dataclass

ROW_DWORDS = 8
ROW_BITS = 32 * ROW_DWORDS
GROUP_BITS = 64
GROUPS = ROW_BITS // GROUP_BITS
CHECK_BITS = 8
META_BITS = 4
META_CHECK_BITS = 4
ROW_CHECK_BITS = GROUPS * CHECK_BITS
CODED_ROW_BITS = META_BITS + META_CHECK_BITS + ROW_BITS + ROW_CHECK_BITS
KEEP_ALL = (1 << (ROW_BITS // 8)) - 1
POISON = 0x7F
BANKS = 2
BANK_DEPTH = 4

# Fields of coded_row_t, from bit 0 up: data check bits (group g in bits 8g + 7 to 8g), data,
# metadata check bits, metadata (dword count in bits 2:0, last in bit 3)
DATA_CHECK_LSB = 0
DATA_LSB = ROW_CHECK_BITS
META_CHECK_LSB = DATA_LSB + ROW_BITS
META_LSB = META_CHECK_LSB + META_CHECK_BITS

# Which port edge first sees a core reset depends on the synchronizers, so the model takes the
# latest the rules allow. A beat taken up to the fourth port edge after the reset edge is taken
# in order, and from the fifth only the beat held then may be offered.
LAST_OPEN_EDGE = 4
# Port edges after the core side runs again within which the port side may still be flushing
RUN_EDGES = 5


def _rotate_left(value, amount, width):
    full = (1 << width) - 1
    return ((value << amount) | (value >> (width - amount))) & full


def secded_columns():
    weight_three = sorted(v for v in range(1 << CHECK_BITS) if bin(v).count("1") == 3)
    weight_five = [_rotate_left(0x1F, k, CHECK_BITS) for k in range(CHECK_BITS)]
    return weight_three + weight_five


COLUMNS = secded_columns()
COLUMN_BIT = {column: bit for bit, column in enumerate(COLUMNS)}
META_COLUMNS = (0x7, 0xB, 0xD, 0xE)
META_COLUMN_BIT = {column: bit for bit, column in enumerate(META_COLUMNS)}


def _check(value, columns):
    check = 0
    bit = 0
    while value:
        if value & 1:
            check ^= columns[bit]
        value >>= 1
        bit += 1
    return check


def group_check(data):
    return _check(data, COLUMNS)


def meta_check(meta):
    return _check(meta, META_COLUMNS)


def keep_of(dwords):
    """TKEEP of a row, where a dword count of zero stands for a whole row."""
    return KEEP_ALL if dwords == 0 else (1 << (4 * dwords)) - 1


@dataclass(frozen=True)
class Beat:
    data: int
    keep: int
    last: int
    user: int = 0

    def short(self):
        return (f"data {self.data & 0xFFFFFFFF:08x}.. keep {self.keep:08x} last {self.last} "
                f"user {self.user}")


CLOSING = Beat(0, KEEP_ALL, 1, 1)


@dataclass(frozen=True)
class Row:
    data: int
    dwords: int
    last: int

    @property
    def beat(self):
        return Beat(self.data, keep_of(self.dwords), self.last)

    @property
    def meta(self):
        return (self.last << 3) | self.dwords


def encode_row(row, poison=False):
    """coded_row_t of a row, as the core side lands it."""
    checks = 0
    for group in range(GROUPS):
        check = group_check((row.data >> (GROUP_BITS * group)) & ((1 << GROUP_BITS) - 1))
        if poison:
            check ^= POISON
        checks |= check << (CHECK_BITS * group)
    return (
        (row.meta << META_LSB)
        | (meta_check(row.meta) << META_CHECK_LSB)
        | (row.data << DATA_LSB)
        | (checks << DATA_CHECK_LSB)
    )


def _correct(value, stored, columns, column_bit):
    """Value corrected by its syndrome, or None when the syndrome matches no column."""
    syndrome = _check(value, columns) ^ stored
    if syndrome == 0 or bin(syndrome).count("1") == 1:
        return value
    if syndrome in column_bit:
        return value ^ (1 << column_bit[syndrome])
    return None


def decode_row(coded):
    """The row as the port side offers it, or None when some group or the metadata cannot be
    corrected."""
    data = 0
    for group in range(GROUPS):
        value = (coded >> (DATA_LSB + GROUP_BITS * group)) & ((1 << GROUP_BITS) - 1)
        stored = (coded >> (DATA_CHECK_LSB + CHECK_BITS * group)) & ((1 << CHECK_BITS) - 1)
        value = _correct(value, stored, COLUMNS, COLUMN_BIT)
        if value is None:
            return None
        data |= value << (GROUP_BITS * group)
    meta = _correct((coded >> META_LSB) & 0xF, (coded >> META_CHECK_LSB) & 0xF, META_COLUMNS,
                    META_COLUMN_BIT)
    if meta is None:
        return None
    return Row(data, meta & 0x7, meta >> 3)


def message_rows(rng, dwords):
    """Rows of a message of `dwords` dwords (2 to 128) with random data."""
    rows = []
    left = dwords
    while left > 0:
        take = min(left, ROW_DWORDS)
        left -= take
        last = int(left == 0)
        rows.append(Row(rng.getrandbits(ROW_BITS), take % ROW_DWORDS if last else 0, last))
    return rows


class EgressError(AssertionError):
    """The port did something the crossing's rules do not allow."""


# Marker of a row the port cannot correct, in place of its beat
STOP = None


@dataclass
class Flush:
    reset_edge: int | None
    port_edges: int = 0
    decided: bool = False
    core_done: int | None = None
    edges_since_done: int = 0


@dataclass
class DropWindow:
    start: int
    end: int
    optional: bool = False


@dataclass
class Counts:
    taken: int = 0
    messages: int = 0
    closing: int = 0
    drops: int = 0
    dropped_rows: int = 0
    flushed_rows: int = 0
    corrected_rows: int = 0
    stops: int = 0
    held_after_flush: int = 0
    drop_pulses: int = 0
    flushes: int = 0
    port_resets: int = 0


@dataclass
class EgressModel:
    core_period: int
    port_period: int
    name: str = "egress"
    # Core edges allowed from a counted drop to its core_drop pulse, and from a row that cannot be
    # corrected reaching the head to core_stopped
    drop_core_edges: int = 10
    stop_core_edges: int = 10

    def __post_init__(self):
        self.front = deque()
        self.queue = deque()
        self.expect_closing = False
        self.sink_open = False
        self.dropping = False
        self.stop_since = None
        # Power-on is a flush whose reset edge is still to come, with nothing held
        self.flush = Flush(reset_edge=None, decided=True)
        self.in_reset = False
        self.offered = None
        self.port_in_reset = False
        self.drop_windows = deque()
        self.counts = Counts()
        self.delivered = []
        self.time = 0

    # Expected stream

    def _fail(self, text):
        raise EgressError(f"{self.name} at {self.time} ps: {text} ({self.describe()})")

    def describe(self):
        flush = "none" if self.flush is None else (
            f"reset edge {self.flush.reset_edge}, port edges {self.flush.port_edges}, "
            f"core done {self.flush.core_done}, edges since {self.flush.edges_since_done}")
        return (f"held {len(self.front)}, closing owed {self.expect_closing}, sink open "
                f"{self.sink_open}, dropping {self.dropping}, rows waiting {len(self.queue)}, "
                f"flush: {flush}")

    def _next(self):
        """The beat the port may offer next, STOP in front of a row it cannot correct, or
        False when it may offer nothing."""
        if self.front:
            return self.front[0]
        if self.expect_closing:
            return CLOSING
        flush = self.flush
        if flush is not None and flush.core_done is None and flush.decided:
            return False
        if self.dropping or not self.queue:
            return False
        return self.queue[0]

    def _settle_closing(self):
        # The closing beat is owed once the held beat is gone, and only to a sink with a message
        # open
        if self.expect_closing and not self.front and not self.sink_open:
            self.expect_closing = False

    def _apply_drop(self):
        while self.dropping and self.queue and self.queue[0] is not STOP:
            beat = self.queue.popleft()
            self.counts.dropped_rows += 1
            if beat.last:
                self.dropping = False
        self._note_stop()

    def _note_stop(self):
        stopped = (not self.front and not self.expect_closing and self.queue
                   and self.queue[0] is STOP
                   and (self.flush is None or self.flush.core_done is not None))
        if stopped and self.stop_since is None:
            self.stop_since = self.time
            self.counts.stops += 1
        elif not stopped:
            self.stop_since = None

    def _stop_allowed(self):
        # The flag may also be set while the beat ahead of the row is still offered, because the
        # row is then the next to move
        return (self.offered is not None and not self.front and len(self.queue) > 1
                and self.queue[0] == self.offered and self.queue[1] is STOP)

    def _port_state(self):
        """'run', 'flush' or 'either', as the port side may see it now."""
        if self.flush is None:
            return "run"
        if self.flush.core_done is not None:
            return "run" if self.flush.edges_since_done >= RUN_EDGES else "either"
        if self.flush.reset_edge is None or self.flush.port_edges >= LAST_OPEN_EDGE:
            return "flush"
        return "either"

    # Core side

    def row_written(self, coded):
        row = decode_row(coded)
        if row is None:
            self.queue.append(STOP)
        else:
            if encode_row(row) != coded:
                self.counts.corrected_rows += 1
            self.queue.append(row.beat)
        self._apply_drop()
        self._note_stop()

    def row_upset(self, beat, coded):
        """A row still waiting in its bank now holds `coded`, after an upset in place."""
        row = decode_row(coded)
        for index, entry in enumerate(self.queue):
            if entry == beat:
                self.queue[index] = STOP if row is None else row.beat
                break
        self._note_stop()

    def core_edge(self, time, rst_n, writes=(), drop=0, stopped=0, run=0):
        """One clk edge: `rst_n` as sampled there, the rows that `bank_write` lands there in row
        order, and core_drop, core_stopped and core_run of the cycle before it."""
        self.time = time
        self._check_drop(time, drop)
        self._check_stop(time, stopped, run)

        if not rst_n:
            if not self.in_reset:
                self._reset_edge(time)
            self.in_reset = True
            return
        self.in_reset = False

        if run and self.flush is not None and self.flush.core_done is None \
                and self.flush.reset_edge is not None:
            self._core_done(time)
        if writes and not run:
            self._fail("rows written while core_run is low")
        for coded in writes:
            self.row_written(coded)

    def _reset_edge(self, time):
        flush = self.flush
        if flush is not None and flush.core_done is None:
            # A reset while the flush is pending joins it
            if flush.reset_edge is None:
                flush.reset_edge = time
            return
        self.counts.flushes += 1
        self.flush = Flush(reset_edge=time)
        self.stop_since = None
        for window in self.drop_windows:
            window.optional = True

    def _core_done(self, time):
        flush = self.flush
        if not flush.decided:
            self._decide()
        flush.core_done = time
        self.queue = deque()
        self.dropping = False
        self._note_stop()

    def _decide(self):
        """The port side has seen the flush. The beat it offers stays until taken, and every other
        row of the session is flushed."""
        flush = self.flush
        flush.decided = True
        flushed = len(self.queue)
        if self.offered is not None and not self.front:
            self.front.append(self.offered)
            self.counts.held_after_flush += 1
            flushed -= 1
        self.counts.flushed_rows += flushed
        self.queue = deque()
        self.dropping = False
        self.expect_closing = True
        self._settle_closing()

    def _check_drop(self, time, drop):
        while self.drop_windows and self.drop_windows[0].end < time:
            window = self.drop_windows.popleft()
            if not window.optional:
                self._fail(f"a port reset at {window.start} ps dropped a message and core_drop "
                           "did not pulse")
        if not drop:
            return
        self.counts.drop_pulses += 1
        if self.flush is not None and self.flush.core_done is None:
            self._fail("core_drop pulsed while a flush is pending")
        for window in self.drop_windows:
            if window.start <= time <= window.end:
                self.drop_windows.remove(window)
                return
        self._fail("core_drop pulsed with no message dropped")

    def _check_stop(self, time, stopped, run):
        if stopped and not run:
            self._fail("core_stopped high while core_run is low")
        if stopped and self.stop_since is None and not self._stop_allowed():
            self._fail("core_stopped high with no row it cannot correct at the head")
        if (not stopped and run and self.stop_since is not None
                and time > self.stop_since + self.stop_core_edges * self.core_period
                + 4 * self.port_period):
            self._fail(f"the port stopped at {self.stop_since} ps and core_stopped is still low")

    # Port side

    def port_edge(self, time, rst_n, valid, ready, beat=None):
        """One port clock edge with m_rst_n, m_tvalid, m_tready and the beat of the cycle before
        it."""
        self.time = time
        flush = self.flush
        if flush is not None:
            if flush.reset_edge is not None and time > flush.reset_edge:
                flush.port_edges += 1
            if flush.core_done is not None:
                flush.edges_since_done += 1

        if not rst_n:
            if valid:
                self._fail("m_tvalid high during the port reset")
            self._port_reset_cycle(time)
        else:
            self.port_in_reset = False
            self._port_cycle(valid, ready, beat)

        if flush is not None and not flush.decided and flush.port_edges >= LAST_OPEN_EDGE:
            self._decide()
        if flush is not None and flush.core_done is not None \
                and flush.edges_since_done >= RUN_EDGES:
            self.flush = None
        self._note_stop()

    def _port_reset_cycle(self, time):
        first = not self.port_in_reset
        self.port_in_reset = True
        self.offered = None
        state = self._port_state()
        if first:
            self.counts.port_resets += 1
            if self.sink_open:
                self._cut(time, state)
            self.sink_open = False
            if self.front:
                # A beat held through a flush belongs to a message the core reset cut, so a port
                # reset clears it with the closing beat, also when it would start a message
                self.front.clear()
                self.expect_closing = False
        if state == "flush":
            # A beat held for a sink that has now forgotten its message is cleared
            self.front.clear()
            self.expect_closing = False
        self._settle_closing()

    def _cut(self, time, state):
        if self.front or self.expect_closing:
            # The message was lost to the core reset, so nothing is counted, and neither its
            # held beat nor its closing beat is offered
            self.front.clear()
            self.expect_closing = False
            return
        if state == "flush":
            return
        self.counts.drops += 1
        near_reset = state == "either" or (
            self.flush is not None and self.flush.core_done is None)
        self.drop_windows.append(DropWindow(
            start=time,
            end=time + 3 * self.port_period + self.drop_core_edges * self.core_period,
            optional=near_reset))
        self.dropping = True
        self._apply_drop()

    def _port_cycle(self, valid, ready, beat):
        held = self.offered
        if held is not None and (not valid or beat != held):
            self._fail(f"offer changed before it was taken: {held.short()} became "
                       f"{beat.short() if valid else 'no offer'}")
        if not valid:
            self.offered = None
            return
        wanted = self._next()
        if wanted is False:
            self._fail(f"offered {beat.short()} with nothing to offer")
        if wanted is STOP:
            self._fail(f"offered {beat.short()} in place of a row it cannot correct")
        if beat != wanted:
            self._fail(f"offered {beat.short()}, expected {wanted.short()}")
        if not ready:
            self.offered = beat
            return
        self.offered = None
        self._take(beat)

    def _take(self, beat):
        if self.front:
            self.front.popleft()
        elif self.expect_closing:
            self.expect_closing = False
        else:
            self.queue.popleft()
        if beat == CLOSING:
            self.counts.closing += 1
        self.counts.taken += 1
        self.delivered.append(beat)
        self.sink_open = not beat.last
        if beat.last and not beat.user:
            self.counts.messages += 1
        self._settle_closing()

    # End of a run

    def finish(self, drained=True):
        """At the end of a run whose sink took every beat it was offered for long enough: nothing
        is owed but rows behind a stop."""
        for window in self.drop_windows:
            if not window.optional:
                self._fail(f"a port reset at {window.start} ps dropped a message and core_drop "
                           "did not pulse")
        if not drained:
            return
        if self.flush is not None and self.flush.core_done is None:
            self._fail("the flush never ended")
        if self.front:
            self._fail(f"{len(self.front)} held beats never taken")
        if self.expect_closing:
            self._fail("the closing beat was never taken")
        if self.queue and self.queue[0] is not STOP:
            self._fail(f"{len(self.queue)} rows never offered")
