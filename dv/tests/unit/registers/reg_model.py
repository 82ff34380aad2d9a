"""Register block model written from the interface document's register, counter and interrupt tables."""

MASK32 = 0xFFFFFFFF


class Packed:
    """Field offsets of a packed struct, fields listed first (most significant) to last."""

    def __init__(self, fields):
        self.offsets = {}
        self.widths = {}
        position = sum(width for _, width in fields)
        self.width = position
        for name, width in fields:
            position -= width
            self.offsets[name] = position
            self.widths[name] = width

    def get(self, value, name):
        return value >> self.offsets[name] & ((1 << self.widths[name]) - 1)

    def pack(self, **values):
        word = 0
        for name, value in values.items():
            assert 0 <= value < 1 << self.widths[name], name
            word |= value << self.offsets[name]
        return word

    def unpack(self, value):
        return {name: self.get(value, name) for name in self.offsets}


CONFIG = Packed(
    [
        ("link_enable", 1),
        ("allowed_lanes", 4),
        ("replay_timeout", 16),
        ("nak_retry_timeout", 16),
        ("round_trip_x4", 10),
        ("round_trip_x2", 10),
        ("round_trip_x1", 10),
        ("escalation_limit", 4),
        ("lock_miss_limit", 4),
        ("check_pass_count", 4),
        ("pause_timeout", 8),
        ("degrade_window", 24),
        ("degrade_threshold", 16),
        ("train_timeout", 20),
    ]
)
STATUS = Packed(
    [
        ("state", 3),
        ("tx_width", 2),
        ("tx_map", 8),
        ("rx_width", 2),
        ("rx_map", 8),
        ("lane_locked", 4),
        ("lanes_reversed", 1),
        ("rx_lane_good", 4),
        ("far_lane_good", 4),
        ("lane_degraded", 4),
        ("session", 1),
        ("session_confirmed", 1),
        ("fatal_cause", 8),
        ("retry_outstanding", 7),
        ("hold_occupancy", 6),
    ]
)
EVENTS = Packed(
    [
        ("receive_discarded", 3),
        ("lane_uncorrectable", 4),
        ("lane_corrected", 8),
        ("lane_block_error", 4),
        ("flit_sent", 1),
        ("flit_received", 1),
        ("flit_uncorrectable", 1),
        ("flit_crc_error", 1),
        ("flit_duplicate", 1),
        ("hold_overflow", 1),
        ("nak_sent", 1),
        ("goback_sent", 1),
        ("replay_selective", 1),
        ("replay_goback", 1),
        ("replay_timeout", 1),
        ("replay_escalation", 1),
        ("ack_nak_ignored", 1),
        ("protocol_error", 1),
        ("ingress_drop", 1),
        ("ingress_abort", 1),
        ("retry_discarded", 7),
        ("retrain", 1),
        ("degrade", 1),
        ("session_end", 1),
    ]
)

LINK_DISABLED, LINK_LOCK, LINK_EXCHANGE, LINK_CHECK, LINK_UP, LINK_RETRAIN, LINK_FAILED = range(7)

# Offset: (name, access, reset, writable mask)
REGISTERS = {
    0x000: ("ID", "RO", 0x554D4C4C, 0),
    0x004: ("VERSION", "RO", 0x00000009, 0),
    0x008: ("CTRL", "RW", 0x000000F1, 0x000000F1),
    0x00C: ("STATUS", "RO", 0, 0),
    0x010: ("LANE_STATUS", "RO", 0, 0),
    0x014: ("IRQ_STATUS", "W1C", 0, 0x7FF),
    0x018: ("IRQ_ENABLE", "RW", 0, 0x7FF),
    0x01C: ("FATAL_CAUSE", "RO", 0, 0),
    0x020: ("REPLAY_TIMER", "RW", 0x02000400, 0xFFFFFFFF),
    0x024: ("ROUND_TRIP", "RW", 0x130340A0, 0x3FFFFFFF),
    0x028: ("LIMITS", "RW", 0x00100448, 0x00FF0FFF),
    0x02C: ("DEGRADE_WINDOW", "RW", 0x00010000, 0x00FFFFFF),
    0x030: ("DEGRADE_THRESHOLD", "RW", 0x00000800, 0x0000FFFF),
    0x034: ("TRAIN_TIMEOUT", "RW", 0x00004000, 0x000FFFFF),
    0x038: ("OCCUPANCY", "RO", 0, 0),
}
COUNTER_NAMES = [
    "FLITS_SENT",
    "FLITS_RECEIVED",
    "UNCORRECTABLE",
    "CRC_ERRORS",
    "DUPLICATES",
    "HOLD_OVERFLOWS",
    "NAKS_SENT",
    "GOBACKS_SENT",
    "REPLAYS_SELECTIVE",
    "REPLAYS_GOBACK",
    "REPLAY_TIMEOUTS",
    "ESCALATIONS",
    "IGNORED",
    "PROTOCOL_ERRORS",
    "INGRESS_DROPS",
    "INGRESS_ABORTS",
    "RETRY_DISCARDED",
    "RETRAINS",
    "DEGRADES",
    "SESSION_ENDS",
]
COUNTER_EVENTS = [
    "flit_sent",
    "flit_received",
    "flit_uncorrectable",
    "flit_crc_error",
    "flit_duplicate",
    "hold_overflow",
    "nak_sent",
    "goback_sent",
    "replay_selective",
    "replay_goback",
    "replay_timeout",
    "replay_escalation",
    "ack_nak_ignored",
    "protocol_error",
    "ingress_drop",
    "ingress_abort",
    "retry_discarded",
    "retrain",
    "degrade",
    "session_end",
]
LANE_CORRECTED = 0x040
LANE_BLOCK_ERRORS = 0x050
COUNTERS = 0x060
LANE_UNCORRECTABLE = 0x0B0
RECEIVE_DISCARDED = 0x0C0

IRQ_NAMES = [
    "LINK_UP",
    "LINK_DOWN",
    "RETRAIN",
    "DEGRADE",
    "FATAL",
    "FAR_RESET",
    "INGRESS",
    "UNCORRECTABLE",
    "ESCALATION",
    "PROTOCOL",
    "HOLD_OVERFLOW",
]


def counter_address(index):
    return COUNTERS + 4 * index


def all_counter_addresses():
    addresses = [LANE_CORRECTED + 4 * lane for lane in range(4)]
    addresses += [LANE_BLOCK_ERRORS + 4 * lane for lane in range(4)]
    addresses += [counter_address(index) for index in range(len(COUNTER_NAMES))]
    addresses += [LANE_UNCORRECTABLE + 4 * lane for lane in range(4)]
    addresses.append(RECEIVE_DISCARDED)
    return addresses


def mapped(address):
    address &= ~3
    return address in REGISTERS or address in all_counter_addresses()


def strobe_mask(strobe):
    mask = 0
    for lane in range(4):
        if strobe >> lane & 1:
            mask |= 0xFF << (8 * lane)
    return mask


class RegisterModel:
    def __init__(self):
        self.reset()

    def reset(self):
        self.values = {
            offset: reset for offset, (_, access, reset, _) in REGISTERS.items() if access == "RW"
        }
        self.irq_status = 0
        self.counters = {address: 0 for address in all_counter_addresses()}
        self.previous_state = LINK_DISABLED
        self.restart = 0
        self.retrain = 0
        self.response = None

    def respond(self, access, address, writing, status):
        """APB outputs (pready, pslverr, prdata) in this cycle, and whether this cycle decodes the access.

        Every access takes one wait state. The first access cycle decodes and registers the response,
        the second shows it with pready.
        """
        outputs = (1,) + self.response if self.response else (0, 0, 0)
        decode = bool(access) and self.response is None
        self.response = None
        if decode:
            self.response = (int(not mapped(address)), 0 if writing else self.read(address, status))
        return outputs, decode

    def read(self, address, status):
        address &= 0xFFC
        fields = STATUS.unpack(status)
        if address in self.counters:
            return self.counters[address]
        if address not in REGISTERS:
            return 0
        name, access, reset, _ = REGISTERS[address]
        if access == "RW":
            return self.values[address]
        if name in ("ID", "VERSION"):
            return reset
        if name == "STATUS":
            return (
                fields["state"]
                | fields["tx_width"] << 3
                | fields["rx_width"] << 5
                | fields["session"] << 7
                | fields["session_confirmed"] << 8
                | fields["lanes_reversed"] << 9
                | fields["tx_map"] << 16
                | fields["rx_map"] << 24
            )
        if name == "LANE_STATUS":
            return (
                fields["lane_locked"]
                | fields["rx_lane_good"] << 4
                | fields["far_lane_good"] << 8
                | fields["lane_degraded"] << 12
            )
        if name == "IRQ_STATUS":
            return self.irq_status
        if name == "FATAL_CAUSE":
            return fields["fatal_cause"]
        if name == "OCCUPANCY":
            return fields["retry_outstanding"] | fields["hold_occupancy"] << 8
        raise AssertionError(name)

    def irq(self):
        return int(bool(self.irq_status & self.values[0x018]))

    def cycle(self, write, events, status):
        """One clock edge: write is (address, data, strobe) or None."""
        fields = EVENTS.unpack(events)
        state = STATUS.get(status, "state")
        self.restart = 0
        self.retrain = 0

        # Causes set by this cycle's events and state
        causes = 0
        up = LINK_UP
        causes |= (state == up and self.previous_state != up) << 0
        causes |= (self.previous_state == up and state != up) << 1
        causes |= fields["retrain"] << 2
        causes |= fields["degrade"] << 3
        causes |= (state == LINK_FAILED and self.previous_state != LINK_FAILED) << 4
        causes |= (fields["session_end"] and state == LINK_EXCHANGE) << 5
        causes |= (fields["ingress_drop"] | fields["ingress_abort"]) << 6
        causes |= fields["flit_uncorrectable"] << 7
        causes |= fields["replay_escalation"] << 8
        causes |= fields["protocol_error"] << 9
        causes |= fields["hold_overflow"] << 10
        self.previous_state = state

        clear_mask = 0
        cleared = set()
        if write is not None:
            address, data, strobe = write
            address &= 0xFFC
            mask = strobe_mask(strobe)
            if address in REGISTERS:
                name, access, _, writable = REGISTERS[address]
                if access == "RW":
                    self.values[address] = (self.values[address] & ~(mask & writable)) | (
                        data & mask & writable
                    )
                    if name == "CTRL" and strobe & 1:
                        self.restart = data >> 1 & 1
                        self.retrain = data >> 2 & 1
                elif access == "W1C":
                    clear_mask = data & mask & writable
            elif address in self.counters and strobe:
                cleared.add(address)
        self.irq_status = (self.irq_status & ~clear_mask) | causes

        # Counters
        amounts = {}
        for lane in range(4):
            amounts[LANE_CORRECTED + 4 * lane] = fields["lane_corrected"] >> (2 * lane) & 3
            amounts[LANE_BLOCK_ERRORS + 4 * lane] = fields["lane_block_error"] >> lane & 1
            amounts[LANE_UNCORRECTABLE + 4 * lane] = fields["lane_uncorrectable"] >> lane & 1
        for index, name in enumerate(COUNTER_EVENTS):
            amounts[counter_address(index)] = fields[name]
        amounts[RECEIVE_DISCARDED] = fields["receive_discarded"]
        for address, amount in amounts.items():
            base = 0 if address in cleared else self.counters[address]
            self.counters[address] = min(base + amount, MASK32)

    def config(self):
        """Expected config_regs fields, zero timers and limits acting as one."""
        ctrl = self.values[0x008]
        replay = self.values[0x020]
        trip = self.values[0x024]
        limits = self.values[0x028]

        def one(value):
            return value if value else 1

        return dict(
            link_enable=ctrl & 1,
            allowed_lanes=ctrl >> 4 & 0xF,
            replay_timeout=one(replay & 0xFFFF),
            nak_retry_timeout=one(replay >> 16),
            round_trip_x4=one(trip & 0x3FF),
            round_trip_x2=one(trip >> 10 & 0x3FF),
            round_trip_x1=one(trip >> 20 & 0x3FF),
            escalation_limit=one(limits & 0xF),
            lock_miss_limit=one(limits >> 4 & 0xF),
            check_pass_count=one(limits >> 8 & 0xF),
            pause_timeout=one(limits >> 16 & 0xFF),
            degrade_window=one(self.values[0x02C]),
            degrade_threshold=one(self.values[0x030]),
            train_timeout=one(self.values[0x034]),
        )
