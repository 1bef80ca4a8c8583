import bisect
import heapq
from dataclasses import dataclass

MASK32 = 0xFFFFFFFF
MASK64 = (1 << 64) - 1
PANES = 16


@dataclass(frozen=True)
class Sizes:
    symbols: int
    participants: int
    sessions: int
    bucket_bits: int
    sketch_bits: int
    heavy_slots: int
    heavy_delay: int
    pattern_bits: int
    sketch_rows: int = 4

    @property
    def sketch_width(self):
        return 1 << self.sketch_bits

    @property
    def buckets(self):
        return 1 << self.bucket_bits


BUILDS = {
    "full": Sizes(symbols=1024, participants=4096, sessions=64, bucket_bits=13, sketch_bits=12, heavy_slots=256,
                  heavy_delay=4, pattern_bits=11),
    "reduced": Sizes(symbols=64, participants=256, sessions=64, bucket_bits=8, sketch_bits=8, heavy_slots=32,
                     heavy_delay=3, pattern_bits=6),
}

# message types
ADD, CANCEL, PARTIAL, REPLACE, EXECUTE, HEARTBEAT = 1, 2, 3, 4, 5, 6
EVENT_TYPES = (ADD, CANCEL, PARTIAL, REPLACE, EXECUTE)

# reject causes, numbered as their counters
CAUSES = {
    "CRC": 1, "UNKNOWN_TYPE": 2, "SESSION_RANGE": 3, "SYMBOL_RANGE": 4,
    "PARTICIPANT_RANGE": 5, "PRICE_RANGE": 6, "QTY_RANGE": 7, "TIME_SKEW": 8,
    "DUPLICATE": 9, "REPLAY": 10, "DUP_ORDER": 11, "UNKNOWN_ORDER": 12,
    "FIELD_MISMATCH": 13, "STALE_ORDER": 14, "TABLE_FULL": 15, "OVER_RESTING": 16,
}
CAUSE_NAMES = {code: name for name, code in CAUSES.items()}

EVENT_COUNTERS = [
    "GAPS", "ALERTS", "SUPPRESSED_SYMBOL", "SUPPRESSED_RATE", "ALERT_DROPPED",
    "STATS_DROPPED", "OVERFLOW_FULL", "AGG_OVERFLOW", "CROSSED", "SUSPECT_SYMBOLS",
    "RELOCATIONS", "PATTERN_EVICTIONS", "MOMENTUM_EVICTIONS", "THR_RAISES", "THR_RELEASES",
    "THR_SOFTWARE", "THR_DEFERRED", "THR_TAKEN",
]
EVENT_COUNTERS_LAST = 0x480 + 4 * (len(EVENT_COUNTERS) - 1)
PORT_COUNTERS = [
    "MESSAGES", "FRAMES", "NOT_IP_UDP", "FILTERED", "FRAGMENT", "OVERSIZE",
    "IP_CHECKSUM", "RUNT", "NOT_READY", "DISABLED", "UDP_CHECKSUM", "FRAME_ERROR",
    "LENGTH", "PARTIAL", "FIFO_FULL", "PORT_RESET",
]

# interrupt status bits
IRQ_SUSPECT, IRQ_GAP, IRQ_RECORD_DROPPED, IRQ_STASH_FULL = 0, 1, 2, 3
IRQ_FIFO_OVERFLOW, IRQ_INIT_DONE, IRQ_CMD_DONE, IRQ_THR_DEFERRED = 4, 5, 6, 7

# alert classes, as in the class mask
RATE, CANCEL_RATIO, ORDER_RATIO, FLEETING, PAIR, SPOOF, LAYER, MOMENTUM = range(8)
RATE_CLASSES = 0x1F

# session states
UNSYNCED, IN_SEQUENCE, GAP_OPEN = 0, 1, 2

# table commands
CMD_SESSION_RESYNC, CMD_SYMBOL_RESYNC, CMD_TABLE_READ, CMD_TABLE_WRITE = 1, 2, 3, 4
TBL_LIMITS, TBL_SESSION, TBL_SYMBOL, TBL_ORDER, TBL_LEVEL = 0, 1, 2, 3, 4
TBL_PARTICIPANT, TBL_SKETCH, TBL_HEAVY, TBL_ALERT = 5, 6, 7, 8
TBL_PATTERN = 10
TBL_MOMENTUM = 11
TBL_THROTTLE = 12
CMD_THR_SET, CMD_THR_RELEASE_ALL, CMD_THR_REFRESH = 5, 6, 7

# throttle commands by code, and the marks the model adds to a participant's history
THR_RELEASE_ALL, THR_CAPS, THR_RAISE, THR_RELEASE, THR_SET, THR_RESEND = range(6)
THR_ENDED, THR_REFRESH = 8, 9
THR_KIND_NAMES = {THR_RELEASE_ALL: "release-all", THR_CAPS: "caps", THR_RAISE: "raise",
                  THR_RELEASE: "release", THR_SET: "set", THR_RESEND: "resend",
                  THR_ENDED: "end", THR_REFRESH: "refresh"}
THR_LEVELS = 4
THR_CAP_MASK = 0x3FFF
THR_SEQ_MASK = 0xFFFF

REC_ALERT, REC_PANE, REC_HEAVY = 0x01, 0x02, 0x03
ALERT_BEATS, PANE_BEATS, HEAVY_BEATS = 12, 5, 4
PANE_TAG_BITS = 20

ORDER_HASH = (0x9E3779B1, 0x85EBCA77, 0xC2B2AE3D, 0x27D4EB2F)

# book window
WINDOW_TICKS = 256
OVERFLOW_LEVELS = 32
ANCHOR_MAX = (1 << 32) - WINDOW_TICKS
BID_GUARD, ASK_GUARD = 191, 64
RECENTER_SLACK = 32
TBL_OVERFLOW = 9


# shadow configuration: address, name, field mask, reset value
SHADOWS = [
    (0x100, "PANE_NS", MASK32, 6_250_000),
    (0x104, "SKEW_NS", MASK32, 1_000_000),
    (0x108, "FLEETING_NS", MASK32, 0),
    (0x10C, "AWAY_TICKS", MASK32, 0),
    (0x110, "CROSS_GRACE_NS", MASK32, 0),
    (0x114, "CLASS_ENABLE", 0xFF, 0),
    (0x118, "KEY_MODE", 0x1, 0),
    (0x120, "SEED0", MASK32, 0x2545F491),
    (0x124, "SEED1", MASK32, 0x9E3779B9),
    (0x128, "SEED2", MASK32, 0x7FEB352D),
    (0x12C, "SEED3", MASK32, 0x846CA68B),
    (0x130, "RATE_ON", MASK32, MASK32),
    (0x134, "RATE_OFF", MASK32, MASK32),
    (0x138, "CANCEL_NUM", MASK32, MASK32),
    (0x13C, "CANCEL_DEN", 0xFFFF, 1),
    (0x140, "CANCEL_MIN", MASK32, MASK32),
    (0x144, "ORDER_NUM", MASK32, MASK32),
    (0x148, "ORDER_DEN", 0xFFFF, 1),
    (0x14C, "ORDER_MIN", MASK32, MASK32),
    (0x150, "FLEET_ON", MASK32, MASK32),
    (0x154, "FLEET_OFF", MASK32, MASK32),
    (0x158, "PAIR_ON", MASK32, MASK32),
    (0x15C, "PAIR_OFF", MASK32, MASK32),
    (0x160, "TOKEN_NS", MASK32, 1_000),
    (0x164, "TOKEN_DEPTH", 0xFF, 4),
    (0x168, "SPOOF_MIN", MASK32, MASK32),
    (0x16C, "SPOOF_NUM", 0xFFFF, 0xFFFF),
    (0x170, "SPOOF_DEN", 0xFFFF, 1),
    (0x174, "LAYER_LEVELS", 0x3F, 63),
    (0x178, "LAYER_MIN", MASK32, MASK32),
    (0x17C, "LAYER_TICKS", 0x1F, 0),
    (0x180, "PATTERN_NS", 0x3FFFFFFF, 1_000_000),
    (0x184, "IGN_NS", 0x3FFFFFFF, 1_000_000),
    (0x188, "IGN_TICKS", 0xFFFF, 0xFFFF),
    (0x18C, "IGN_DRIVES", 0xFFFF, 0xFFFF),
    (0x190, "IGN_MIN", MASK32, MASK32),
    (0x194, "THR_CTRL", 0x31, 0x30),
    (0x198, "THR_CLASS", 0xFF, 0),
    (0x19C, "THR_DURATION", MASK32, 60_000_000),
    (0x1A0, "THR_HOLD", MASK32, 1_000_000),
    (0x1A4, "THR_CAP1", THR_CAP_MASK, 1_000),
    (0x1A8, "THR_CAP2", THR_CAP_MASK, 200),
    (0x1AC, "THR_CAP3", THR_CAP_MASK, 50),
]
ACTIVE_LAST = 0x2AC
SHADOW_ADDR = {name: addr for addr, name, _, _ in SHADOWS}
SHADOW_MASK = {addr: mask for addr, _, mask, _ in SHADOWS}
SHADOW_RESET = {addr: value for addr, _, _, value in SHADOWS}
SKETCH_FIELDS = ("KEY_MODE", "SEED0", "SEED1", "SEED2", "SEED3")
CAP_FIELDS = ("THR_CAP1", "THR_CAP2", "THR_CAP3")

# plain read-write registers outside the shadow set
PLAIN_RW = {
    0x008: 0x1F,        # CTRL
    0x018: 0xFF,        # IRQ_ENABLE
    0x040: 0x1FFFF,     # P0_MAC_HI
    0x044: MASK32,      # P0_MAC_LO
    0x048: MASK32,      # P0_IP
    0x04C: 0xFFFF,      # P0_UDP
    0x050: 0x1FFFF,
    0x054: MASK32,
    0x058: MASK32,
    0x05C: 0xFFFF,
    0x300: 0xF7,        # TBL_CTRL
    0x304: MASK32,      # TBL_INDEX
    0x310: MASK32,
    0x314: MASK32,
    0x318: MASK32,
    0x31C: MASK32,
}

ID_VALUE = 0x56515344
VERSION_VALUE = 0x00010300


def crc16(data):
    crc = 0xFFFF
    for byte in data:
        crc ^= byte << 8
        for _ in range(8):
            crc = ((crc << 1) ^ 0x1021) if crc & 0x8000 else (crc << 1)
            crc &= 0xFFFF
    return crc


def _crc_table():
    table = []
    for byte in range(256):
        crc = byte << 8
        for _ in range(8):
            crc = ((crc << 1) ^ 0x1021) if crc & 0x8000 else (crc << 1)
            crc &= 0xFFFF
        table.append(crc)
    return table


CRC_TABLE = _crc_table()


def crc16_fast(data):
    crc = 0xFFFF
    for byte in data:
        crc = ((crc << 8) & 0xFFFF) ^ CRC_TABLE[(crc >> 8) ^ byte]
    return crc


class Message:
    __slots__ = ("raw", "type", "retrans", "side", "session", "participant", "symbol",
                 "seq", "order_id", "price", "qty", "timestamp", "crc_ok")

    def __init__(self, raw):
        if len(raw) != 32:
            raise ValueError("a message is 32 bytes")
        self.raw = bytes(raw)
        head = raw[0]
        self.type = head >> 4
        self.retrans = (head >> 1) & 1
        self.side = head & 1
        self.session = raw[1]
        self.participant = int.from_bytes(raw[2:4], "big")
        self.symbol = int.from_bytes(raw[4:6], "big")
        self.seq = int.from_bytes(raw[6:10], "big")
        self.order_id = int.from_bytes(raw[10:14], "big")
        self.price = int.from_bytes(raw[14:18], "big")
        self.qty = int.from_bytes(raw[18:22], "big")
        self.timestamp = int.from_bytes(raw[22:30], "big")
        self.crc_ok = crc16_fast(raw[:30]) == int.from_bytes(raw[30:32], "big")


def encode_message(msg_type, session=0, seq=0, participant=0, symbol=0, order_id=0,
                   price=0, qty=0, timestamp=0, side=0, retrans=0, crc=None):
    body = bytes([(msg_type << 4) | (retrans << 1) | side, session])
    body += participant.to_bytes(2, "big") + symbol.to_bytes(2, "big")
    body += seq.to_bytes(4, "big") + order_id.to_bytes(4, "big")
    body += price.to_bytes(4, "big") + qty.to_bytes(4, "big")
    body += timestamp.to_bytes(8, "big")
    if crc is None:
        crc = crc16_fast(body)
    return body + crc.to_bytes(2, "big")


def order_bucket(way, session, order_id, bucket_bits):
    key = (order_id ^ (session << 26)) & MASK32
    return ((key * ORDER_HASH[way]) & MASK32) >> (32 - bucket_bits)


def order_buckets(session, order_id, bucket_bits):
    return tuple(order_bucket(way, session, order_id, bucket_bits) for way in range(len(ORDER_HASH)))


# order-table capacity seen by one key: its candidate entries, then the stash
CANDIDATE_ENTRIES = 16
STASH_ENTRIES = 64
CLOSED_GROUP = CANDIDATE_ENTRIES + STASH_ENTRIES


class TableOccupancy:
    """Live orders by their candidate buckets, for the TABLE_FULL and STASH_FULL bounds."""

    def __init__(self, bucket_bits):
        self.bucket_bits = bucket_bits
        self.keys = {}
        self.groups = {}
        self.buckets = [{} for _ in ORDER_HASH]

    def __len__(self):
        return len(self.keys)

    def insert(self, key):
        buckets = order_buckets(key[0], key[1], self.bucket_bits)
        self.keys[key] = buckets
        self.groups[buckets] = self.groups.get(buckets, 0) + 1
        for way, bucket in enumerate(buckets):
            self.buckets[way].setdefault(bucket, set()).add(key)
        return self.groups[buckets]

    def remove(self, key):
        buckets = self.keys.pop(key, None)
        if buckets is None:
            return
        self.groups[buckets] -= 1
        if not self.groups[buckets]:
            del self.groups[buckets]
        for way, bucket in enumerate(buckets):
            members = self.buckets[way][bucket]
            members.discard(key)
            if not members:
                del self.buckets[way][bucket]

    def outcome(self, key):
        """'refused', 'free' or 'accepted' for an add of key, by the specification's bounds."""
        buckets = order_buckets(key[0], key[1], self.bucket_bits)
        if self.groups.get(buckets, 0) >= CLOSED_GROUP:
            return "refused"
        if len(self.keys) < CLOSED_GROUP:
            return "accepted"
        sharing = set()
        for way, bucket in enumerate(buckets):
            sharing |= self.buckets[way].get(bucket, set())
            if len(sharing) >= CANDIDATE_ENTRIES:
                return "free"
        return "accepted"


def sketch_column(key, seed, column_bits):
    return ((key * (seed | 1)) & MASK32) >> (32 - column_bits)


class WindowBank:
    """Per-key windowed counters: a pane tag, 16 pane counters and a running total per lane."""

    def __init__(self, lanes):
        self.lanes = lanes
        self.words = {}

    def word(self, key, pane):
        word = self.words.get(key)
        if word is None:
            word = [pane, [0] * self.lanes, [[0] * PANES for _ in range(self.lanes)]]
            self.words[key] = word
            return word
        step = pane - word[0]
        if step >= PANES:
            word[1] = [0] * self.lanes
            word[2] = [[0] * PANES for _ in range(self.lanes)]
        elif step > 0:
            totals, panes = word[1], word[2]
            for lane in range(self.lanes):
                counts = panes[lane]
                for p in range(word[0] + 1, pane + 1):
                    index = p & (PANES - 1)
                    totals[lane] -= counts[index]
                    counts[index] = 0
        word[0] = pane
        return word

    def totals(self, key, pane):
        if key not in self.words:
            return [0] * self.lanes
        return list(self.word(key, pane)[1])

    def add(self, key, pane, increments):
        word = self.word(key, pane)
        index = pane & (PANES - 1)
        for lane, amount in enumerate(increments):
            if amount:
                word[1][lane] += amount
                word[2][lane][index] += amount
        return word[1]

    def pane_count(self, key, pane, lane, at_pane):
        """Count of one earlier pane still in the window at at_pane."""
        if key not in self.words or pane < at_pane - (PANES - 1) or pane > at_pane:
            return 0
        return self.word(key, at_pane)[2][lane][pane & (PANES - 1)]

    def clear(self):
        self.words = {}


class Order:
    __slots__ = ("symbol", "participant", "side", "price", "qty", "add_time", "generation")

    def __init__(self, symbol, participant, side, price, qty, add_time, generation):
        self.symbol = symbol
        self.participant = participant
        self.side = side
        self.price = price
        self.qty = qty
        self.add_time = add_time
        self.generation = generation


def clip(interval, low, high):
    low, high = max(interval[0], low), min(interval[1], high)
    return (low, high) if low <= high else None


def merge_intervals(intervals):
    merged = []
    for low, high in sorted(intervals):
        if merged and low <= merged[-1][1] + 1:
            merged[-1] = (merged[-1][0], max(merged[-1][1], high))
        else:
            merged.append((low, high))
    return merged


class BookSide:
    """One side of a symbol's book and the anchors its window can have.

    The anchor is known as intervals: anchors at which the side may be at rest,
    and anchors at which a move may still be under way until settle_at, after
    which it rests at one of finals. Where the timing fixes the placement there
    is one anchor at rest and no move.
    """
    __slots__ = ("levels", "best", "is_bid", "rest", "moving", "finals", "settle_at", "move_steps",
                 "last_slot")

    def __init__(self, is_bid):
        self.levels = {}
        self.best = None
        self.is_bid = is_bid
        self.rest = [(0, 0)]
        self.moving = []
        self.finals = set()
        self.settle_at = None
        self.move_steps = 0
        self.last_slot = None

    def better(self, a, b):
        return a > b if self.is_bid else a < b

    def add(self, price, qty):
        """Adds to a level; returns False when the aggregate would overflow."""
        total = self.levels.get(price, 0) + qty
        if total > MASK32:
            return False
        self.levels[price] = total
        if self.best is None or self.better(price, self.best):
            self.best = price
        return True

    def sub(self, price, qty):
        total = self.levels.get(price, 0) - qty
        if total > 0:
            self.levels[price] = total
            return
        self.levels.pop(price, None)
        if price == self.best:
            if self.levels:
                self.best = max(self.levels) if self.is_bid else min(self.levels)
            else:
                self.best = None

    # window placement
    def places(self):
        return self.rest + self.moving

    def fixed(self):
        return not self.moving and len(self.rest) == 1 and self.rest[0][0] == self.rest[0][1]

    @property
    def anchor(self):
        """The anchor where it is fixed, else the lowest it can be."""
        return min(low for low, _ in self.places())

    @staticmethod
    def inside(price, anchor):
        return anchor <= price < anchor + WINDOW_TICKS

    def outside_count(self, anchor, prices=None):
        if prices is None:
            return sum(1 for price in self.levels if not self.inside(price, anchor))
        inside = bisect.bisect_left(prices, anchor + WINDOW_TICKS) - bisect.bisect_left(prices, anchor)
        return len(prices) - inside

    def target(self):
        if self.best is None:
            return None
        target = self.best - (BID_GUARD if self.is_bid else ASK_GUARD)
        return min(max(target, 0), ANCHOR_MAX)

    def step_from(self, anchor, target, prices=None):
        """One step toward the target: the anchor it reaches, and whether the move
        stops short there for want of overflow room. prices, where given, are the
        level prices in ascending order."""
        if prices is None:
            prices = sorted(self.levels)
        top = anchor + WINDOW_TICKS - 1
        if target > anchor:
            # first level at or above the anchor, first level beyond the window
            stop = target
            first = bisect.bisect_left(prices, anchor)
            if first < len(prices) and prices[first] <= min(top, target - 1):
                stop = min(stop, prices[first] + 1)
            first = bisect.bisect_right(prices, top)
            if first < len(prices) and prices[first] <= target + WINDOW_TICKS - 1:
                stop = min(stop, prices[first] - (WINDOW_TICKS - 1))
            leaving = stop - 1 in self.levels and anchor <= stop - 1
            entering = stop + WINDOW_TICKS - 1 in self.levels and stop + WINDOW_TICKS - 1 > top
            short = stop - 1
        else:
            # last level in the window, last level below the anchor
            stop = target
            last = bisect.bisect_right(prices, top) - 1
            if last >= 0 and prices[last] >= max(anchor, target + WINDOW_TICKS):
                stop = max(stop, prices[last] - WINDOW_TICKS)
            last = bisect.bisect_left(prices, anchor) - 1
            if last >= 0 and prices[last] >= target:
                stop = max(stop, prices[last])
            leaving = stop + WINDOW_TICKS in self.levels and stop + WINDOW_TICKS <= top
            entering = stop in self.levels and stop < anchor
            short = stop + 1
        if leaving and not entering and self.outside_count(anchor, prices) >= OVERFLOW_LEVELS:
            return short, True
        return stop, False

    def walk(self, start, target, prices=None):
        """Anchor at which a move from start comes to rest, and its steps."""
        if prices is None:
            prices = sorted(self.levels)
        anchor, steps = start, 0
        while anchor != target:
            anchor, short = self.step_from(anchor, target, prices)
            steps += 1
            if short:
                break
        return anchor, steps

    def settle(self):
        """Every move has run: the side rests where its moves end."""
        if self.moving:
            self.rest = merge_intervals(self.rest + [(final, final) for final in self.finals])
            self.moving = []
            self.finals = set()

    def plan(self, under_way):
        """Places after a book operation; returns the steps of the longest move."""
        target = self.target()
        rest, moving, finals, steps = [], [], set(), 0
        prices = sorted(self.levels)

        def start(low, high):
            nonlocal steps
            moving.append((min(low, target), max(high, target)))
            for end in (low, high):
                final, count = self.walk(end, target, prices)
                finals.add(final)
                steps = max(steps, count)

        for interval in self.rest:
            if target is None:
                rest.append(interval)
                continue
            near = clip(interval, target - RECENTER_SLACK, target + RECENTER_SLACK)
            if near:
                rest.append(near)
            for part in (clip(interval, interval[0], target - RECENTER_SLACK - 1),
                         clip(interval, target + RECENTER_SLACK + 1, interval[1])):
                if part:
                    start(*part)
        if under_way:
            # a move that meets an operation may make one more tick toward its old target
            for low, high in self.moving:
                low, high = max(low - 1, 0), min(high + 1, ANCHOR_MAX)
                if target is None:
                    rest.append((low, high))
                else:
                    start(low, high)
        self.rest = merge_intervals(rest)
        self.moving = merge_intervals(moving)
        self.finals = finals
        return steps + 1 if moving else 0

    def refuses(self, price, anchor, prices=None):
        return (price not in self.levels and not self.inside(price, anchor)
                and self.outside_count(anchor, prices) >= OVERFLOW_LEVELS)

    def probe_points(self, interval, price):
        """Anchors in an interval that between them give every outcome of an add."""
        low, high = interval
        points = {low, high}
        for level in list(self.levels) + [price]:
            for edge in (level - WINDOW_TICKS + 1, level + 1):
                for point in (edge - 1, edge):
                    if low <= point <= high:
                        points.add(point)
        return sorted(points)

    def add_outcomes(self, price):
        """Whether an add at price can be refused, and whether it can be placed."""
        prices = sorted(self.levels)
        outcomes = set()
        for interval in self.places():
            for point in self.probe_points(interval, price):
                outcomes.add(self.refuses(price, point, prices))
                if len(outcomes) == 2:
                    return True, True
        return True in outcomes, False in outcomes

    def keep(self, price, refused):
        """Keeps the anchors that give the outcome seen."""
        prices = sorted(self.levels)

        def narrow(intervals):
            kept = []
            for interval in intervals:
                points = [point for point in self.probe_points(interval, price)
                          if self.refuses(price, point, prices) == refused]
                if points:
                    kept.append((points[0], points[-1]))
            return kept
        self.rest = narrow(self.rest)
        self.moving = narrow(self.moving)

    def overflow_row(self, anchor):
        """Levels outside the window, best first."""
        far = [price for price in self.levels if not self.inside(price, anchor)]
        return sorted(far, reverse=self.is_bid)


class WindowMoves:
    """The sides whose moves may still run, for timing a new move behind them.

    Each member's settle_at is raised to the end of every move planned while it
    stays a member. The raises are kept as a running suffix maximum over plan
    numbers and written into a side when it is read or leaves. A plan passes
    over every member only when the cycle has reached the end of the last move.
    """

    def __init__(self):
        self.members = {}
        self.total = 0
        self.volatile = set()
        self.numbers = []
        self.ends = []
        self.count = 0
        self.floor = None

    def settle_at(self, side):
        steps, base, number = self.members[side]
        position = bisect.bisect_left(self.numbers, number + 1)
        if position < len(self.numbers) and self.ends[position] > base:
            return self.ends[position]
        return base

    def materialize(self, side):
        if side in self.members:
            side.settle_at = self.settle_at(side)
            self.members[side] = (self.members[side][0], side.settle_at, self.count)

    def remove(self, side):
        self.materialize(side)
        self.total -= self.members.pop(side)[0]

    def others(self, side, cycle):
        """Steps of the other moves that may still run at cycle; the rest leave."""
        for other in list(self.volatile):
            if other in self.members and not other.moving:
                self.remove(other)
            if other not in self.members:
                self.volatile.discard(other)
        # every member rests no earlier than the last move's end
        if self.floor is None or cycle >= self.floor:
            for other in [other for other in self.members
                          if other is not side and self.settle_at(other) <= cycle]:
                self.remove(other)
        return self.total - (self.members[side][0] if side in self.members else 0)

    def add(self, side, steps, done):
        if side in self.members:
            self.total -= self.members.pop(side)[0]
        self.count += 1
        while self.ends and self.ends[-1] <= done:
            self.ends.pop()
            self.numbers.pop()
        self.numbers.append(self.count)
        self.ends.append(done)
        side.settle_at = done
        side.move_steps = steps
        self.members[side] = (steps, done, self.count)
        self.total += steps
        self.floor = done


class Symbol:
    __slots__ = ("suspect", "quarantined", "generation", "cross_time", "bid", "ask",
                 "min_price", "max_price", "max_qty")

    def __init__(self):
        self.suspect = False
        self.quarantined = False
        self.generation = 0
        self.cross_time = None
        self.bid = BookSide(True)
        self.ask = BookSide(False)
        self.min_price = 0
        self.max_price = MASK32
        self.max_qty = MASK32

    def side(self, side):
        return self.ask if side else self.bid

    def crossed(self):
        return self.bid.best is not None and self.ask.best is not None and self.bid.best >= self.ask.best


class Session:
    __slots__ = ("state", "expected", "symbols")

    def __init__(self):
        self.state = UNSYNCED
        self.expected = 0
        self.symbols = set()


class HeavySlot:
    __slots__ = ("key", "counts", "promoted", "estimate", "rank")

    def __init__(self, key, pane, estimate):
        self.key = key
        self.counts = {pane: 1}
        self.promoted = pane
        self.estimate = estimate
        self.rank = estimate & MASK32


class HeavyTracker:
    """Space-saving heavy hitters over sketch keys, with exact windowed counts and
    stored ranks that a sweep re-ranks one slot per counted event."""

    RERANK_LAG = 8

    def __init__(self, slots, delay):
        self.slots = [None] * slots
        self.delay = delay
        self.pane = 0
        self.counted = 0
        # candidates of the last D snapshots, and the pane after ageing and the
        # slot promoted by each of the last 8 counted events
        self.snapshots = []
        self.history = []

    def count(self, number):
        slot = self.slots[number]
        if slot is None:
            return 0
        return sum(amount for pane, amount in slot.counts.items()
                   if (self.pane - pane) & MASK32 < PANES) & MASK32

    def bonus(self, slot):
        return (slot.estimate - 1) & MASK32 if (self.pane - slot.promoted) & MASK32 < PANES else 0

    def candidate(self):
        occupied, rank, number = min((0, 0, number) if slot is None else (1, slot.rank, number)
                                     for number, slot in enumerate(self.slots))
        return number, occupied, rank

    def step(self, pane, counted=False, key=0, estimate=0, free=False):
        """Applies one event or command slot; returns True when it moved the pane."""
        if counted:
            snapshot = self.candidate()

        # ageing
        advance = (pane - self.pane) & MASK32
        if advance:
            self.pane = pane
            for slot in self.slots:
                if slot is None:
                    continue
                slot.counts = {counted_pane: amount for counted_pane, amount in slot.counts.items()
                               if (pane - counted_pane) & MASK32 < PANES}
                if advance >= PANES:
                    slot.rank = 0

        if free:
            self.slots = [None] * len(self.slots)
        if not counted:
            return advance != 0

        # re-rank of the sweep, with the count as it stands before this event
        if self.counted >= self.RERANK_LAG:
            number = (self.counted - self.RERANK_LAG) % len(self.slots)
            earlier_pane = self.history[0][0]
            slot = self.slots[number]
            if (earlier_pane == self.pane and slot is not None
                    and all(promoted != number for _, promoted in self.history)):
                slot.rank = (self.count(number) + self.bonus(slot)) & MASK32

        # count or promotion
        promoted = None
        hit = next((slot for slot in self.slots if slot is not None and slot.key == key), None)
        if hit is not None:
            hit.counts[self.pane] = hit.counts.get(self.pane, 0) + 1
            hit.rank = (hit.rank + 1) & MASK32
        else:
            if len(self.snapshots) < self.delay:
                number, occupied, rank = 0, 0, 0
            else:
                number, occupied, rank = self.snapshots[0]
            recent = [earlier for _, earlier in self.history[-self.delay:]]
            if number not in recent and (not occupied or estimate > rank):
                self.slots[number] = HeavySlot(key, self.pane, estimate)
                promoted = number

        self.snapshots = (self.snapshots + [snapshot])[-self.delay:]
        self.history = (self.history + [(self.pane, promoted)])[-self.RERANK_LAG:]
        self.counted += 1
        return advance != 0

    def records(self):
        return [(
            (REC_HEAVY << 56) | (HEAVY_BEATS << 48) | (number << 32) | (self.pane & MASK32),
            slot.key & MASK32,
            self.count(number),
            0,
        ) for number, slot in enumerate(self.slots) if slot is not None]

    def read(self, number):
        if number >= len(self.slots) or self.slots[number] is None:
            return 0
        slot = self.slots[number]
        return 1 | ((slot.key & MASK32) << 32) | (self.count(number) << 64) | (slot.rank << 96)


PATTERN_MULTIPLIER = 0xCC9E2D51
PATTERN_WAYS = 4
CLOCK_STEP_LIMIT = 1 << 30
PULLED_ORDERS_LIMIT = 0xFFFF


def pattern_set(participant, symbol, set_bits):
    key = ((participant << 16) | symbol) & MASK32
    return ((key * PATTERN_MULTIPLIER) & MASK32) >> (32 - set_bits)


class Episode:
    __slots__ = ("start", "last", "deadline", "generation", "traded", "pulled", "orders", "levels",
                 "fired")

    def __init__(self, clock, window, generation, traded):
        self.start = clock
        self.last = clock
        self.deadline = clock + window
        self.generation = generation
        self.traded = min(traded, MASK32)
        self.pulled = 0
        self.orders = 0
        self.levels = 0
        self.fired = 0


class PatternWay:
    __slots__ = ("participant", "symbol", "episodes")

    def __init__(self, participant, symbol):
        self.participant = participant
        self.symbol = symbol
        # indexed by trade side, or by direction in the momentum table
        self.episodes = [None, None]


class PairTable:
    """Pairs in 4 ways per set, each way with two episodes, on the tracker clock."""

    def __init__(self, set_bits, symbols):
        self.set_bits = set_bits
        self.symbols = symbols
        self.sets = {}

    def is_open(self, episode, symbol):
        return (episode is not None and self.clock <= episode.deadline
                and episode.generation == self.symbols[symbol].generation)

    def way_open(self, way):
        return way is not None and any(self.is_open(episode, way.symbol) for episode in way.episodes)

    def deadline(self, way):
        return max(episode.deadline for episode in way.episodes if self.is_open(episode, way.symbol))

    def own_way(self, participant, symbol):
        ways = self.sets.get(pattern_set(participant, symbol, self.set_bits))
        if ways is None:
            return None
        for way in ways:
            if (way is not None and way.participant == participant and way.symbol == symbol
                    and self.way_open(way)):
                return way
        return None

    def take_way(self, participant, symbol):
        """A way for a pair without one; returns it and whether it was evicted."""
        ways = self.sets.setdefault(pattern_set(participant, symbol, self.set_bits), [None] * PATTERN_WAYS)
        free = [number for number, held in enumerate(ways) if not self.way_open(held)]
        if free:
            number, evicted = free[0], False
        else:
            number = min(range(PATTERN_WAYS), key=lambda taken: (self.deadline(ways[taken]), taken))
            evicted = True
        way = PatternWay(participant, symbol)
        ways[number] = way
        return way, evicted

    def close_symbol(self, symbol):
        for ways in self.sets.values():
            for way in ways:
                if way is not None and way.symbol == symbol:
                    way.episodes = [None, None]


class PatternTracker(PairTable):
    """Spoofing and layering episodes per participant, symbol and trade side."""

    def __init__(self, set_bits, symbols):
        super().__init__(set_bits, symbols)
        self.clock = 0

    def trade(self, participant, symbol, side, quantity, window):
        """Opens or extends the episode; returns True when a way was evicted."""
        generation = self.symbols[symbol].generation
        way = self.own_way(participant, symbol)
        if way is not None:
            episode = way.episodes[side]
            if self.is_open(episode, symbol) and self.clock - episode.start <= window:
                episode.traded = min(episode.traded + quantity, MASK32)
                episode.last = self.clock
                episode.deadline = self.clock + window
            else:
                way.episodes[side] = Episode(self.clock, window, generation, quantity)
            return False

        way, evicted = self.take_way(participant, symbol)
        way.episodes[side] = Episode(self.clock, window, generation, quantity)
        return evicted

    def pull(self, participant, symbol, trade_side, withdrawn, price):
        """Counts a pull against the open episode; returns it, or None."""
        way = self.own_way(participant, symbol)
        if way is None:
            return None
        episode = way.episodes[trade_side]
        if not self.is_open(episode, symbol):
            return None
        episode.pulled = min(episode.pulled + withdrawn, MASK32)
        episode.orders = min(episode.orders + 1, PULLED_ORDERS_LIMIT)
        episode.levels |= 1 << (price & 31)
        return episode

    def read(self, index, data):
        if index >= 1 << self.set_bits:
            return 0
        ways = self.sets.get(index)
        way = ways[data & (PATTERN_WAYS - 1)] if ways else None
        if way is None:
            return 0
        episode = way.episodes[(data >> 8) & 1]
        if not self.is_open(episode, way.symbol):
            return 0
        return (1 | (((episode.fired >> SPOOF) & 1) << 1) | (((episode.fired >> LAYER) & 1) << 2)
                | ((episode.generation & 0xF) << 4) | ((way.participant & 0xFFFF) << 16)
                | ((way.symbol & 0xFFFF) << 32) | (episode.traded << 64) | (episode.pulled << 96)
                | (episode.orders << 128) | (episode.levels << 160)
                | (((self.clock - episode.start) & MASK32) << 192)
                | (((episode.deadline - self.clock) & MASK32) << 224))


DRIVES_LIMIT = 0xFFFF
UP, DOWN = 0, 1


class Ignition:
    __slots__ = ("start", "deadline", "generation", "reference", "exit_reference", "exit_valid",
                 "peak", "drives", "exits", "fired")

    def __init__(self, clock, window, generation, reference, exit_reference, peak):
        self.start = clock
        self.deadline = clock + window
        self.generation = generation
        self.reference = reference
        self.exit_valid = exit_reference is not None
        self.exit_reference = exit_reference if self.exit_valid else 0
        self.peak = peak
        self.drives = 1
        self.exits = 0
        self.fired = False


class MomentumTable(PairTable):
    """Ignition episodes per participant, symbol and direction, with their own
    tags and allocation. The clock is the pattern tracker's."""

    def __init__(self, set_bits, symbols, tracker):
        super().__init__(set_bits, symbols)
        self.tracker = tracker

    @property
    def clock(self):
        return self.tracker.clock

    def drive(self, participant, symbol, direction, price, best, exit_best, window):
        """Opens or extends the episode; returns True when a way was evicted."""
        generation = self.symbols[symbol].generation
        way = self.own_way(participant, symbol)
        if way is not None:
            episode = way.episodes[direction]
            if not self.is_open(episode, symbol):
                way.episodes[direction] = Ignition(self.clock, window, generation, best, exit_best, price)
            elif self.clock - episode.start <= window:
                episode.drives = min(episode.drives + 1, DRIVES_LIMIT)
                if price > episode.peak if direction == UP else price < episode.peak:
                    episode.peak = price
                episode.deadline = self.clock + window
            return False

        way, evicted = self.take_way(participant, symbol)
        way.episodes[direction] = Ignition(self.clock, window, generation, best, exit_best, price)
        return evicted

    def exit(self, participant, symbol, direction, price, quantity, ticks):
        """Counts an exit at the stored price; returns the episode, or None when
        the exit is not counted."""
        way = self.own_way(participant, symbol)
        if way is None:
            return None
        episode = way.episodes[direction]
        if not self.is_open(episode, symbol) or not episode.exit_valid:
            return None
        if direction == UP:
            beyond = price >= episode.exit_reference + ticks
        else:
            beyond = price + ticks <= episode.exit_reference
        if not beyond:
            return None
        episode.exits = min(episode.exits + quantity, MASK32)
        return episode

    def read(self, index, data):
        if index >= 1 << self.set_bits:
            return 0
        ways = self.sets.get(index)
        way = ways[data & (PATTERN_WAYS - 1)] if ways else None
        if way is None:
            return 0
        episode = way.episodes[(data >> 8) & 1]
        if not self.is_open(episode, way.symbol):
            return 0
        return (1 | (int(episode.fired) << 1) | (int(episode.exit_valid) << 2)
                | ((episode.generation & 0xF) << 4) | ((way.participant & 0xFFFF) << 16)
                | ((way.symbol & 0xFFFF) << 32) | (episode.drives << 48)
                | (episode.reference << 64) | (episode.exit_reference << 96)
                | (episode.peak << 128) | (episode.exits << 160)
                | (((self.clock - episode.start) & MASK32) << 192)
                | (((episode.deadline - self.clock) & MASK32) << 224))


class ThrottleEntry:
    __slots__ = ("level", "end", "hold", "classes", "version", "ended")

    def __init__(self):
        self.level = 0
        self.end = 0
        self.hold = 0
        self.classes = 0
        self.version = 0
        self.ended = False


class ThrottleItem:
    """A throttle command of the model, or a mark in a participant's history,
    with the slot that caused it."""
    __slots__ = ("kind", "participant", "level", "classes", "caps", "time", "cycle", "position", "epoch",
                 "early")

    def __init__(self, kind, participant, level, classes, caps, time, cycle, position, epoch, early=False):
        self.kind = kind
        self.participant = participant
        self.level = level
        self.classes = classes
        self.caps = caps
        self.time = time
        self.cycle = cycle
        self.position = position
        self.epoch = epoch
        # noted before the first message after a core reset
        self.early = early

    def __repr__(self):
        what = f"caps {self.caps}" if self.kind == THR_CAPS else \
            f"participant {self.participant} level {self.level} classes {self.classes:02x}"
        return f"{THR_KIND_NAMES[self.kind]} {what} at cycle {self.cycle}"


class Result:
    """What became of one message slot."""
    __slots__ = ("cause", "pane", "advanced", "epoch", "gap", "estimate", "alert",
                 "stream_time", "accepted", "key", "key_mode_changed")

    def __init__(self):
        self.cause = 0
        self.pane = 0
        self.advanced = False
        self.epoch = False
        self.gap = False
        self.estimate = None
        self.alert = None
        self.stream_time = 0
        self.accepted = False
        self.key = None
        self.key_mode_changed = False


class Model:
    def __init__(self, build="full"):
        self.sizes = BUILDS[build]
        # hooks that say whether an output FIFO takes a record; the checker sets
        # them when the design's drops must be followed
        self.alert_fifo_takes = lambda record: True
        self.stats_fifo_takes = lambda record: True
        self.heavy_round_takes = len
        self.heavy_carry_takes = lambda record: False
        # observers, for the exact counts and the accuracy measure
        self.on_sketch_event = None
        self.on_pane_advance = None
        self.on_sketch_restart = None
        # decides an add that the TABLE_FULL bounds leave free (True refuses it);
        # without it such an add is accepted
        self.table_full_free = None
        self.alerts = []
        self.stats = []
        self.throttle_log = []
        self.throttle_epoch = -1
        self.reset_core()

    # core reset
    def reset_core(self):
        sizes = self.sizes
        self.registers = {addr: 0 for addr in PLAIN_RW}
        self.shadow = dict(SHADOW_RESET)
        self.active = dict(SHADOW_RESET)
        self.pending = None
        self.irq_status = 1 << IRQ_INIT_DONE
        self.table_busy = False
        self.table_done = False
        self.table_start = None
        self.rdata = [0] * 8

        self.counters = {name: 0 for name in EVENT_COUNTERS}
        self.cause_counts = [0] * 17
        self.accepted_count = 0
        self.port_counts = [[0] * len(PORT_COUNTERS) for _ in range(2)]
        self.accepted_since_reset = 0
        self.rejected_since_reset = 0

        self.sessions = [Session() for _ in range(sizes.sessions)]
        self.symbols = [Symbol() for _ in range(sizes.symbols)]
        self.orders = {}
        self.live_orders = 0
        self.peak_orders = 0
        self.table = TableOccupancy(sizes.bucket_bits)
        self.table_outcomes = {"refused": 0, "free refused": 0, "free accepted": 0}
        self.stash_full_free = False
        self.stale_symbol = None
        self.adds_accepted = 0

        self.started = False
        self.phased = False
        self.pane = 0
        self.pane_end = 0
        self.stream_time = 0

        self.participants = WindowBank(6)
        self.window_total = WindowBank(1)
        self.sketch = [WindowBank(1) for _ in range(sizes.sketch_rows)]
        self.sketch_restart_pane = None
        self.heavy = HeavyTracker(sizes.heavy_slots, sizes.heavy_delay)
        self.heavy_round = []
        self.alert_bits = {}
        self.pair_bits = set()
        self.alert_time = {}
        self.tracker = PatternTracker(sizes.pattern_bits, self.symbols)
        self.momentum = MomentumTable(sizes.pattern_bits, self.symbols, self.tracker)
        self.throttle_reset()

    # configuration helpers
    def cfg(self, name):
        return self.active[SHADOW_ADDR[name]]

    def ctrl(self, bit):
        return (self.registers[0x008] >> bit) & 1

    def raise_irq(self, bit):
        self.irq_status |= 1 << bit

    def count(self, name, amount=1):
        self.counters[name] = (self.counters[name] + amount) & MASK32

    def reject(self, result, cause):
        result.cause = CAUSES[cause]
        self.cause_counts[result.cause] = (self.cause_counts[result.cause] + 1) & MASK32
        self.rejected_since_reset += 1
        return result

    def make_suspect(self, symbol):
        state = self.symbols[symbol]
        if not state.suspect:
            state.suspect = True
            self.count("SUSPECT_SYMBOLS")
            self.raise_irq(IRQ_SUSPECT)

    def apply_config(self, new):
        old = self.active
        self.active = dict(new)
        if any(old[SHADOW_ADDR[name]] != new[SHADOW_ADDR[name]] for name in CAP_FIELDS):
            self.throttle_note(THR_CAPS, caps=self.throttle_caps())
            self.slot_busy = self.slot_busy or "maybe"
        pane_changed = old[SHADOW_ADDR["PANE_NS"]] != new[SHADOW_ADDR["PANE_NS"]]
        sketch_changed = any(old[SHADOW_ADDR[name]] != new[SHADOW_ADDR[name]] for name in SKETCH_FIELDS)
        return pane_changed, sketch_changed

    def restart_sketch(self):
        for row in self.sketch:
            row.clear()
        self.pair_bits = set()
        self.sketch_restart_pane = self.pane
        if self.on_sketch_restart:
            self.on_sketch_restart(self.pane)

    # message slot
    def message(self, port, index, data, time_ns):
        msg = data if isinstance(data, Message) else Message(data)
        self.slot_busy = None
        result = self.check_message(port, msg, time_ns)
        self.throttle_expire()
        self.heavy_slot(result.key is not None, result.key, result.estimate, result.key_mode_changed)
        return result

    def check_message(self, port, msg, time_ns):
        result = Result()
        sizes = self.sizes
        self.port_counts[port][0] = (self.port_counts[port][0] + 1) & MASK32

        if not msg.crc_ok:
            return self.finish(self.reject(result, "CRC"))
        if msg.session >= sizes.sessions:
            return self.finish(self.reject(result, "SESSION_RANGE"))

        # sequence rules, applied whatever the later checks give
        session = self.sessions[msg.session]
        heartbeat = msg.type == HEARTBEAT
        next_expected = msg.seq if heartbeat else (msg.seq + 1) & MASK32
        if session.state == UNSYNCED:
            # a retransmission may be older than what the session has applied
            if msg.retrans:
                return self.finish(self.reject(result, "REPLAY"))
            session.state = IN_SEQUENCE
            session.expected = next_expected
        elif msg.seq == session.expected:
            session.expected = next_expected
        elif msg.seq > session.expected:
            result.gap = True
            self.count("GAPS")
            self.raise_irq(IRQ_GAP)
            session.state = GAP_OPEN
            session.expected = next_expected
        else:
            return self.finish(self.reject(result, "REPLAY" if msg.retrans else "DUPLICATE"))

        if result.gap:
            for symbol in session.symbols:
                self.symbols[symbol].quarantined = True

        if msg.type < ADD or msg.type > HEARTBEAT:
            return self.finish(self.reject(result, "UNKNOWN_TYPE"))
        if not heartbeat:
            if msg.symbol >= sizes.symbols:
                return self.finish(self.reject(result, "SYMBOL_RANGE"))
            if msg.participant >= sizes.participants:
                return self.finish(self.reject(result, "PARTICIPANT_RANGE"))
            limits = self.symbols[msg.symbol]
            if msg.type in (ADD, REPLACE) and not limits.min_price <= msg.price <= limits.max_price:
                return self.finish(self.reject(result, "PRICE_RANGE"))
            if msg.type in (ADD, PARTIAL, REPLACE, EXECUTE) and not 0 < msg.qty <= limits.max_qty:
                return self.finish(self.reject(result, "QTY_RANGE"))
        if msg.timestamp > time_ns + self.cfg("SKEW_NS"):
            return self.finish(self.reject(result, "TIME_SKEW"))

        # accepted by the sequencer
        if not heartbeat:
            session.symbols.add(msg.symbol)
            if session.state == GAP_OPEN:
                self.symbols[msg.symbol].quarantined = True
        before = self.stream_time
        self.advance_time(msg.timestamp, result)
        self.tracker.clock += min(self.stream_time - before, CLOCK_STEP_LIMIT)
        result.stream_time = self.stream_time

        if heartbeat:
            return self.finish(self.accept(result))
        return self.finish(self.event(msg, result, time_ns))

    def finish(self, result):
        result.pane = self.pane
        return result

    def accept(self, result):
        result.accepted = True
        self.accepted_count = (self.accepted_count + 1) & MASK32
        self.accepted_since_reset += 1
        return result

    def advance_time(self, timestamp, result):
        width = self.cfg("PANE_NS")
        if not self.phased:
            self.phased = True
            self.started = True
            self.pane_end = timestamp + width
            self.stream_time = max(self.stream_time, timestamp)
            return
        self.stream_time = max(self.stream_time, timestamp)
        if timestamp < self.pane_end:
            return

        # pane advance; the slot is the epoch when a commit is pending
        old_pane = self.pane
        steps = sum(1 for j in range(PANES) if timestamp >= self.pane_end + j * width)
        if timestamp < self.pane_end + (PANES - 1) * width:
            new_pane = self.pane + steps
            new_end = self.pane_end + steps * width
        else:
            new_pane = self.pane + PANES
            new_end = timestamp + width
        pane_changed = sketch_changed = False
        if self.pending is not None:
            result.epoch = True
            result.key_mode_changed = self.pending[SHADOW_ADDR["KEY_MODE"]] != self.cfg("KEY_MODE")
            pane_changed, sketch_changed = self.apply_config(self.pending)
            self.pending = None
            if pane_changed:
                new_pane = self.pane + PANES
                new_end = timestamp + self.cfg("PANE_NS")
        self.pane = new_pane & MASK32
        self.pane_end = new_end
        result.advanced = True
        if sketch_changed:
            self.restart_sketch()
            self.thr_pair_pane = self.pane
        elif pane_changed:
            self.pair_bits = set()
        if self.on_pane_advance:
            self.on_pane_advance(old_pane, self.pane)
        if self.ctrl(2):
            window = self.window_total.totals(0, self.pane)[0]
            record = (
                (REC_PANE << 56) | (PANE_BEATS << 48) | self.pane,
                self.stream_time & MASK64,
                window & MASK32,
                ((self.accepted_since_reset & MASK32) << 32) | (self.rejected_since_reset & MASK32),
                0,
            )
            self.queue_stats(record)

    def heavy_slot(self, counted=False, key=0, estimate=0, free=False):
        """Steps the heavy-hitter tracker with one event or command slot."""
        if self.heavy.step(self.pane, counted, key, estimate or 0, free):
            self.end_heavy_round()
            if self.ctrl(3):
                round_records = self.heavy.records()
                taken = self.heavy_round_takes(round_records)
                self.stats.extend(round_records[:taken])
                self.heavy_round = round_records[taken:]

    def end_heavy_round(self):
        # a record already offered to the alert engine is kept past the advance
        left = self.heavy_round
        if left and self.heavy_carry_takes(left[0]):
            self.stats.append(left[0])
            left = left[1:]
        if left:
            self.count("STATS_DROPPED", len(left))
            self.raise_irq(IRQ_RECORD_DROPPED)
        self.heavy_round = []

    def queue_stats(self, record):
        if self.stats_fifo_takes(record):
            self.stats.append(record)
        else:
            self.count("STATS_DROPPED")
            self.raise_irq(IRQ_RECORD_DROPPED)

    # order table, book, counters, sketch and alerts
    def event(self, msg, result, time_ns):
        key = (msg.session, msg.order_id)
        symbol = self.symbols[msg.symbol]
        stored = self.orders.get(key)
        stale = stored is not None and stored.generation != self.symbols[stored.symbol].generation

        if msg.type == ADD:
            if stored is not None and not stale:
                self.make_suspect(msg.symbol)
                return self.reject(result, "DUP_ORDER")
            if self.table_refuses(key, msg):
                self.make_suspect(msg.symbol)
                return self.reject(result, "TABLE_FULL")
        else:
            if stored is None or stale:
                return self.reject(result, "STALE_ORDER" if msg.symbol == self.stale_symbol else "UNKNOWN_ORDER")
            if (stored.participant != msg.participant or stored.symbol != msg.symbol
                    or stored.side != msg.side):
                self.make_suspect(msg.symbol)
                return self.reject(result, "FIELD_MISMATCH")
            if msg.type in (PARTIAL, EXECUTE) and msg.qty > stored.qty:
                self.make_suspect(msg.symbol)
                return self.reject(result, "OVER_RESTING")

        prior = (stored.price, stored.qty) if stored is not None else None
        side = symbol.side(msg.side)
        best_before = side.best
        exit_before = symbol.side(1 - msg.side).best
        lanes = [1, 0, 0, 0, 0, 0]
        if msg.type == ADD:
            self.orders[key] = Order(msg.symbol, msg.participant, msg.side, msg.price, msg.qty,
                                     msg.timestamp & MASK32, symbol.generation)
            self.table_insert(key)
            self.live_orders += 1
            self.peak_orders = max(self.peak_orders, self.live_orders)
            self.book_add(msg.symbol, side, msg.price, msg.qty)
            lanes[1] = 1
        elif msg.type == CANCEL:
            del self.orders[key]
            self.table.remove(key)
            self.live_orders -= 1
            self.book_sub(msg.symbol, side, stored.price, stored.qty)
            lanes[2] = 1
            if ((msg.timestamp - stored.add_time) & MASK32) < self.cfg("FLEETING_NS"):
                lanes[4] = 1
        elif msg.type in (PARTIAL, EXECUTE):
            stored.qty -= msg.qty
            if stored.qty == 0:
                del self.orders[key]
                self.table.remove(key)
                self.live_orders -= 1
            self.book_sub(msg.symbol, side, stored.price, msg.qty)
            lanes[2 if msg.type == PARTIAL else 3] = 1
        else:
            self.book_sub(msg.symbol, side, stored.price, stored.qty, judged=False)
            stored.price = msg.price
            stored.qty = msg.qty
            self.book_add(msg.symbol, side, msg.price, msg.qty)

        excluded = symbol.suspect or symbol.quarantined
        if msg.type == ADD and not excluded and best_before is not None:
            distance = best_before - msg.price if msg.side == 0 else msg.price - best_before
            if distance > self.cfg("AWAY_TICKS"):
                lanes[5] = 1

        # one event raises spoof and layer on a pull or momentum on an exit, never both
        pattern = (0, None)
        if msg.type != ADD and not excluded:
            pattern = self.track_pattern(msg, prior, best_before)
        if not excluded:
            ignition = self.track_momentum(msg, prior, best_before, exit_before)
            if ignition[0]:
                pattern = ignition

        self.accept(result)
        pane = self.pane
        counts = self.participants.add(msg.participant, pane, lanes)
        self.window_total.add(0, pane, (1,))
        estimate = self.sketch_update(msg, pane)
        result.estimate = estimate
        result.key = self.sketch_key(msg)
        self.alert(msg, result, counts, estimate, excluded, time_ns, pattern)
        return result

    # spoofing and layering
    def within_layer(self, side, price, best):
        if best is None:
            return False
        ticks = self.cfg("LAYER_TICKS")
        return price + ticks >= best if side == 0 else price <= best + ticks

    def withdrawn(self, msg, prior, best):
        price, resting = prior
        if not self.within_layer(msg.side, price, best):
            return 0
        if msg.type == CANCEL:
            return resting
        if msg.type == PARTIAL:
            return msg.qty
        if not self.within_layer(msg.side, msg.price, best):
            return resting
        return max(resting - msg.qty, 0)

    def track_pattern(self, msg, prior, best):
        """Applies a trade or pull; returns the pattern classes raised and the
        evidence beats of the episode."""
        tracker = self.tracker
        if msg.type == EXECUTE:
            if tracker.trade(msg.participant, msg.symbol, msg.side, msg.qty, self.cfg("PATTERN_NS")):
                self.count("PATTERN_EVICTIONS")
            return 0, None
        withdrawn = self.withdrawn(msg, prior, best)
        if not withdrawn:
            return 0, None
        trade_side = 1 - msg.side
        episode = tracker.pull(msg.participant, msg.symbol, trade_side, withdrawn, prior[0])
        if episode is None:
            return 0, None

        enable = self.cfg("CLASS_ENABLE") & ~episode.fired
        marked = bin(episode.levels).count("1")
        raised = 0
        if ((enable >> SPOOF) & 1 and episode.pulled >= self.cfg("SPOOF_MIN")
                and episode.pulled * self.cfg("SPOOF_DEN") > episode.traded * self.cfg("SPOOF_NUM")):
            raised |= 1 << SPOOF
        if ((enable >> LAYER) & 1 and marked >= self.cfg("LAYER_LEVELS")
                and episode.pulled >= self.cfg("LAYER_MIN")):
            raised |= 1 << LAYER
        episode.fired |= raised
        if not raised:
            return 0, None
        evidence = (
            (episode.traded << 32) | episode.pulled,
            (episode.orders << 48) | (trade_side << 40) | (marked << 32) | episode.levels,
            (tracker.clock - episode.last) & MASK64,
        )
        return raised, evidence

    # momentum ignition
    def track_momentum(self, msg, prior, best, exit_best):
        """Applies a drive or exit; returns momentum when the exit raises it, and
        the evidence beats of the episode."""
        table = self.momentum
        if msg.type in (ADD, REPLACE):
            if best is None:
                return 0, None
            better = msg.price > best if msg.side == UP else msg.price < best
            if better and table.drive(msg.participant, msg.symbol, msg.side, msg.price, best, exit_best,
                                      self.cfg("IGN_NS")):
                self.count("MOMENTUM_EVICTIONS")
            return 0, None
        if msg.type != EXECUTE:
            return 0, None

        direction = 1 - msg.side
        ticks = self.cfg("IGN_TICKS")
        episode = table.exit(msg.participant, msg.symbol, direction, prior[0], msg.qty, ticks)
        if episode is None or not (self.cfg("CLASS_ENABLE") >> MOMENTUM) & 1 or episode.fired:
            return 0, None
        move = episode.peak - episode.reference if direction == UP else episode.reference - episode.peak
        if (episode.drives < self.cfg("IGN_DRIVES") or move < ticks
                or episode.exits < self.cfg("IGN_MIN")):
            return 0, None
        episode.fired = True
        evidence = (
            (episode.reference << 32) | episode.exit_reference,
            (episode.peak << 32) | episode.exits,
            (episode.drives << 48) | (direction << 40) | ((table.clock - episode.start) & MASK32),
        )
        return 1 << MOMENTUM, evidence

    def table_refuses(self, key, msg):
        outcome = self.table.outcome(key)
        if outcome == "free":
            refused = bool(self.table_full_free(key, msg)) if self.table_full_free else False
            outcome = "free refused" if refused else "free accepted"
        self.table_outcomes[outcome] = self.table_outcomes.get(outcome, 0) + 1
        return outcome in ("refused", "free refused")

    def table_insert(self, key):
        # the add that closes a group of candidate buckets fills the stash
        if self.table.insert(key) == CLOSED_GROUP:
            self.raise_irq(IRQ_STASH_FULL)
        if len(self.table) >= STASH_ENTRIES:
            self.stash_full_free = True
        self.adds_accepted += 1

    # window placement hooks, set by the checker: the merge cycle of the slot,
    # the cycle by which a move of so many steps from a cycle has run, and the
    # design's outcome of an add that the timing leaves free
    slot_cycle = None
    slot_position = None
    slot_busy = None
    step_schedule = None
    overflow_full_free = None

    def book_add(self, symbol_index, side, price, qty):
        self.place_window(side)
        refusable, placeable = side.add_outcomes(price)
        refused = refusable
        if refusable and placeable:
            refused = self.free_overflow_outcome(symbol_index, side, price)
            side.keep(price, refused)
        if refused:
            self.count("OVERFLOW_FULL")
            self.make_suspect(symbol_index)
        elif not side.add(price, qty):
            self.count("AGG_OVERFLOW")
            self.make_suspect(symbol_index)
        self.plan_window(side)
        self.track_cross(symbol_index)

    def book_sub(self, symbol_index, side, price, qty, judged=True):
        self.place_window(side)
        side.sub(price, qty)
        self.plan_window(side)
        # the first half of a replace leaves the crossing state alone
        if judged:
            self.track_cross(symbol_index)

    def free_overflow_outcome(self, symbol_index, side, price):
        tally = self.__dict__.setdefault("overflow_free", {"refused": 0, "placed": 0, "undecided": 0})
        refused = None
        if self.overflow_full_free is not None:
            refused = self.overflow_full_free(symbol_index, side, price)
        tally["undecided" if refused is None else "refused" if refused else "placed"] += 1
        return bool(refused)

    def window_timed(self):
        return self.step_schedule is not None and self.slot_cycle is not None

    def settle_window(self, side):
        moves = self.__dict__.get("window_moves")
        if moves is not None:
            moves.materialize(side)
        if side.moving and (not self.window_timed() or self.slot_cycle > side.settle_at):
            side.settle()

    def place_window(self, side):
        """Brings a side's window to where its moves can have taken it by this slot.

        Every message slot moves the count of messages since reset on, so the two
        operations of one replace meet the same window.
        """
        slot = self.accepted_since_reset + self.rejected_since_reset
        if side.last_slot != slot:
            self.settle_window(side)
        side.last_slot = slot

    def plan_window(self, side):
        steps = side.plan(bool(side.moving))
        moves = self.__dict__.setdefault("window_moves", WindowMoves())
        if not side.moving or not self.window_timed():
            if side in moves.members:
                moves.volatile.add(side)
            return
        # the book moves one side at a time, so every move that may still run
        # is taken as done before this one ends
        cycle = self.slot_cycle
        done = self.step_schedule(cycle, steps + moves.others(side, cycle))
        moves.add(side, steps, done)

    def overflow_read(self, index, data):
        self.overflow_read_choices = None
        if index >= self.sizes.symbols:
            return 0
        side = self.symbols[index].side(data & 1)
        self.settle_window(side)
        # the read can end the side's move, so its membership is checked again
        moves = self.__dict__.get("window_moves")
        if moves is not None and side in moves.members:
            moves.volatile.add(side)
        side.last_slot = None
        entry = (data >> 32) & (OVERFLOW_LEVELS - 1)
        responses = {}
        for low, high in side.places():
            for anchor in range(low, min(high, low + 64) + 1):
                row = side.overflow_row(anchor)
                value = (anchor & MASK32) << 96
                if entry < len(row):
                    price = row[entry]
                    value |= side.levels[price] | (price << 32) | (1 << 64)
                responses[anchor] = value
        # an unfixed window is followed through the anchor the design reads back
        self.overflow_read_choices = (side, responses) if not side.fixed() else None
        return responses[side.anchor]

    def track_cross(self, symbol_index):
        """Crossing state and grace test after a book operation."""
        symbol = self.symbols[symbol_index]
        if not symbol.crossed():
            symbol.cross_time = None
            return
        if symbol.cross_time is None:
            symbol.cross_time = self.stream_time
        elif self.stream_time - symbol.cross_time > self.cfg("CROSS_GRACE_NS"):
            self.count("CROSSED")
            self.make_suspect(symbol_index)

    def sketch_key(self, msg):
        low = msg.session if self.cfg("KEY_MODE") else msg.symbol
        return ((msg.participant << 16) | low) & MASK32

    def sketch_columns(self, key):
        bits = self.sizes.sketch_bits
        return [sketch_column(key, self.active[SHADOW_ADDR[f"SEED{row}"]], bits)
                for row in range(self.sizes.sketch_rows)]

    def sketch_update(self, msg, pane):
        key = self.sketch_key(msg)
        index = pane & (PANES - 1)
        words = [row.word(column, pane) for row, column in zip(self.sketch, self.sketch_columns(key))]
        current = [word[2][0][index] for word in words]
        smallest = min(current)
        for word, value in zip(words, current):
            if value == smallest:
                word[1][0] += 1
                word[2][0][index] += 1
        estimate = min(word[1][0] for word in words) + self.restart_bound(msg.participant, pane)
        if self.on_sketch_event:
            self.on_sketch_event(key, pane, estimate)
        return estimate

    def restart_bound(self, participant, pane):
        restart = self.sketch_restart_pane
        if restart is None or pane - restart >= PANES - 1:
            return 0
        total = 0
        for earlier in range(max(pane - (PANES - 1), 0), restart):
            total += self.participants.pane_count(participant, earlier, 0, pane)
        return total

    def seeds_programmed(self):
        return all(self.cfg(f"SEED{row}") for row in range(self.sizes.sketch_rows))

    def sketch_estimate(self, key, pane):
        """Estimate of a key without an update, for the accuracy measure."""
        return min(row.totals(column, pane)[0] for row, column in zip(self.sketch, self.sketch_columns(key)))

    def alert(self, msg, result, counts, estimate, excluded, time_ns, pattern=(0, None)):
        messages, adds, cancels, executions, fleeting, away = counts
        enable = self.cfg("CLASS_ENABLE")
        key = self.sketch_key(msg)
        bits = self.alert_bits.get(msg.participant, 0)
        if key in self.pair_bits:
            bits |= 1 << PAIR

        cancel_on_num = self.cfg("CANCEL_NUM") & 0xFFFF
        cancel_off_num = self.cfg("CANCEL_NUM") >> 16
        cancel_den = self.cfg("CANCEL_DEN")
        cancel_min = self.cfg("CANCEL_MIN")
        order_on_num = self.cfg("ORDER_NUM") & 0xFFFF
        order_off_num = self.cfg("ORDER_NUM") >> 16
        order_den = self.cfg("ORDER_DEN")
        order_min = self.cfg("ORDER_MIN")
        on = [
            messages > self.cfg("RATE_ON"),
            cancels * cancel_den > executions * cancel_on_num and cancels >= cancel_min,
            adds * order_den > executions * order_on_num and adds >= order_min,
            fleeting > self.cfg("FLEET_ON"),
            estimate > self.cfg("PAIR_ON"),
        ]
        off = [
            messages <= self.cfg("RATE_OFF"),
            not (cancels * cancel_den > executions * cancel_off_num and cancels >= cancel_min),
            not (adds * order_den > executions * order_off_num and adds >= order_min),
            fleeting <= self.cfg("FLEET_OFF"),
            estimate <= self.cfg("PAIR_OFF"),
        ]
        mask = 0
        cleared = bits
        for cls in range(5):
            if not (enable >> cls) & 1:
                continue
            if (bits >> cls) & 1:
                if off[cls]:
                    cleared &= ~(1 << cls)
            elif on[cls]:
                mask |= 1 << cls
        bits = cleared
        self.store_alert_bits(msg.participant, key, bits)
        raised, evidence = pattern
        mask |= raised
        self.throttle_trigger(msg.participant, on, raised, excluded)
        if not mask:
            return

        if excluded:
            self.count("SUPPRESSED_SYMBOL")
            return
        depth = self.cfg("TOKEN_DEPTH")
        period = self.cfg("TOKEN_NS")
        now = self.stream_time
        schedule = self.alert_time.get(msg.participant, 0)
        if depth == 0 or now + (depth - 1) * period < schedule:
            self.count("SUPPRESSED_RATE")
            return

        record = (
            (REC_ALERT << 56) | (ALERT_BEATS << 48) | (mask << 40) | (msg.participant << 16) | msg.symbol,
            (msg.session << 56) | (msg.type << 52) | msg.seq,
            (msg.order_id << 32) | (self.pane & MASK32),
            msg.timestamp,
            time_ns & MASK64,
            ((messages & MASK32) << 32) | (adds & MASK32),
            ((cancels & MASK32) << 32) | (executions & MASK32),
            ((fleeting & MASK32) << 32) | (away & MASK32),
            (estimate & MASK32) << 32,
        ) + (evidence or (0, 0, 0))
        if not self.alert_fifo_takes(record):
            self.count("ALERT_DROPPED")
            self.raise_irq(IRQ_RECORD_DROPPED)
            return
        self.alerts.append(record)
        self.alert_time[msg.participant] = max(schedule, now) + period
        self.store_alert_bits(msg.participant, key, bits | (mask & RATE_CLASSES))
        self.count("ALERTS")
        result.alert = record

    def store_alert_bits(self, participant, key, bits):
        self.alert_bits[participant] = bits & ~(1 << PAIR)
        if (bits >> PAIR) & 1:
            self.pair_bits.add(key)
        else:
            self.pair_bits.discard(key)

    # table commands
    def command(self, op, table, index, data):
        response = None
        throttle = op in (CMD_THR_SET, CMD_THR_RELEASE_ALL, CMD_THR_REFRESH)
        self.slot_busy = "command" if throttle or (op == CMD_TABLE_READ and table == TBL_THROTTLE) else None
        if op == CMD_SESSION_RESYNC:
            if index < self.sizes.sessions:
                session = self.sessions[index]
                if session.state == IN_SEQUENCE:
                    for symbol in session.symbols:
                        self.symbols[symbol].quarantined = True
                # data bit 32 is the start flag, bits 31:0 the start number
                if (data >> 32) & 1:
                    session.state = IN_SEQUENCE
                    session.expected = data & MASK32
                else:
                    session.state = UNSYNCED
                    session.expected = 0
                session.symbols = set()
        elif op == CMD_SYMBOL_RESYNC:
            if index < self.sizes.symbols:
                self.resync_symbol(index)
        elif op == CMD_TABLE_READ:
            response = self.table_read(table, index, data)
        elif op == CMD_TABLE_WRITE:
            if table == TBL_LIMITS and index < self.sizes.symbols:
                symbol = self.symbols[index]
                symbol.min_price = data & MASK32
                symbol.max_price = (data >> 32) & MASK32
                symbol.max_qty = (data >> 64) & MASK32
        elif op == CMD_THR_SET:
            self.throttle_set(index, data)
        elif op == CMD_THR_RELEASE_ALL:
            self.throttle_release_all()
        elif op == CMD_THR_REFRESH:
            self.throttle_refresh()
        self.heavy_slot()
        # every command other than a read leaves zero
        words = 0 if response is None else response
        self.rdata = [(words >> (32 * i)) & MASK32 for i in range(8)]
        self.table_busy = False
        self.table_done = True
        self.raise_irq(IRQ_CMD_DONE)
        return response

    def resync_symbol(self, index):
        symbol = self.symbols[index]
        # entries two generations old are gone, because the command waits for a scrubber pass
        dead = [key for key, order in self.orders.items()
                if order.symbol == index and order.generation != symbol.generation]
        for key in dead:
            del self.orders[key]
        for key, order in self.orders.items():
            if order.symbol == index:
                self.table.remove(key)
                self.live_orders -= 1
        symbol.generation = (symbol.generation + 1) & 0xF
        self.tracker.close_symbol(index)
        self.momentum.close_symbol(index)
        self.stale_symbol = index
        symbol.bid = BookSide(True)
        symbol.ask = BookSide(False)
        symbol.cross_time = None
        symbol.suspect = False
        symbol.quarantined = False

    def table_read(self, table, index, data):
        sizes = self.sizes
        pane = self.pane
        if table == TBL_LIMITS:
            if index >= sizes.symbols:
                return 0
            symbol = self.symbols[index]
            return symbol.min_price | (symbol.max_price << 32) | (symbol.max_qty << 64)
        if table == TBL_SESSION:
            if index >= sizes.sessions:
                return 0
            session = self.sessions[index]
            return session.state | (session.expected << 32)
        if table == TBL_SYMBOL:
            if index >= sizes.symbols:
                return 0
            symbol = self.symbols[index]
            value = int(symbol.quarantined) | (int(symbol.suspect) << 1) | (symbol.generation << 4)
            if symbol.bid.best is not None:
                value |= (1 << 8) | (symbol.bid.best << 32)
            if symbol.ask.best is not None:
                value |= (1 << 9) | (symbol.ask.best << 64)
            if symbol.crossed():
                value |= 1 << 96
            return value
        if table == TBL_ORDER:
            key = ((data >> 32) & 0xFF, data & MASK32)
            order = self.orders.get(key)
            if order is None or order.generation != self.symbols[order.symbol].generation:
                return 0
            return (1 | (order.participant << 4) | (order.symbol << 16) | (order.side << 32)
                    | (order.price << 64) | (order.qty << 96) | (order.add_time << 128))
        if table == TBL_LEVEL:
            if index >= sizes.symbols:
                return 0
            side = self.symbols[index].side(data & 1)
            return side.levels.get((data >> 32) & MASK32, 0)
        if table == TBL_PARTICIPANT:
            if index >= sizes.participants:
                return 0
            value = 0
            for lane, total in enumerate(self.participants.totals(index, pane)):
                value |= (total & MASK32) << (32 * lane)
            return value
        if table == TBL_SKETCH:
            row = data & 3
            column = (data >> 16) & 0xFFFF
            if column >= sizes.sketch_width:
                return 0
            total = self.sketch[row].totals(column, pane)[0]
            return (total & MASK32) | ((pane & ((1 << PANE_TAG_BITS) - 1)) << 32)
        if table == TBL_HEAVY:
            return self.heavy.read(index)
        if table == TBL_ALERT:
            if index >= sizes.participants:
                return 0
            low = data & 0xFFFF
            value = self.alert_bits.get(index, 0) | ((self.alert_time.get(index, 0) & MASK64) << 64)
            if low < sizes.symbols and ((index << 16) | low) in self.pair_bits:
                value |= 1 << PAIR
            return value
        if table == TBL_OVERFLOW:
            return self.overflow_read(index, data)
        if table == TBL_PATTERN:
            return self.tracker.read(index, data)
        if table == TBL_MOMENTUM:
            return self.momentum.read(index, data)
        if table == TBL_THROTTLE:
            return self.throttle_read(index)
        return 0

    # throttle
    def throttle_reset(self):
        self.throttle = {}
        self.throttle_ends = []
        self.thr_pair_pane = None
        self.throttle_epoch += 1
        self.throttle_note(THR_RELEASE_ALL)
        self.throttle_note(THR_CAPS, caps=self.throttle_caps())

    def throttle_caps(self):
        return tuple(self.cfg(name) for name in CAP_FIELDS)

    def throttle_note(self, kind, participant=0, level=0, classes=0, caps=None):
        item = ThrottleItem(kind, participant, level, classes, caps, self.stream_time, self.slot_cycle,
                            self.slot_position, self.throttle_epoch, not self.started)
        self.throttle_log.append(item)
        return item

    def throttle_entry(self, participant):
        entry = self.throttle.get(participant)
        if entry is None:
            entry = self.throttle[participant] = ThrottleEntry()
        return entry

    def throttle_store(self, participant, entry, level, end, hold, classes):
        entry.level = level
        entry.end = end & MASK64
        entry.hold = hold & MASK64
        entry.classes = classes
        entry.version += 1
        entry.ended = False
        if level:
            heapq.heappush(self.throttle_ends, (entry.end, participant, entry.version))

    def throttle_expire(self):
        """Marks every entry whose end the stream time has reached, once."""
        ends = self.throttle_ends
        while ends and ends[0][0] <= self.stream_time:
            _, participant, version = heapq.heappop(ends)
            entry = self.throttle.get(participant)
            if entry is None or entry.version != version or not entry.level or entry.ended:
                continue
            entry.ended = True
            self.throttle_note(THR_ENDED, participant, entry.level, entry.classes)

    def throttle_trigger(self, participant, on, raised, excluded):
        self.throttle_expire()
        mask = raised
        for cls, passed in enumerate(on):
            if passed:
                mask |= 1 << cls
        mask &= self.cfg("CLASS_ENABLE") & self.cfg("THR_CLASS")
        if excluded:
            mask = 0
        if self.thr_pair_pane is not None and ((self.pane - self.thr_pair_pane) & MASK32) < PANES:
            mask &= ~(1 << PAIR)
        if not mask:
            return
        control = self.cfg("THR_CTRL")
        self.slot_busy = "trigger"
        if not control & 1:
            return
        now = self.stream_time
        duration = self.cfg("THR_DURATION") * 1000
        hold = self.cfg("THR_HOLD") * 1000
        top = max((control >> 4) & 3, 1)
        entry = self.throttle_entry(participant)
        if not (entry.level and entry.end > now):
            if now >= entry.hold:
                self.throttle_raise(participant, entry, 1, now + duration, now + hold, mask)
        elif now >= entry.hold and entry.level < top:
            self.throttle_raise(participant, entry, entry.level + 1, max(entry.end, now + duration),
                                now + hold, mask)
        else:
            self.throttle_store(participant, entry, entry.level, max(entry.end, now + duration), entry.hold,
                                entry.classes)
        self.throttle_expire()

    def throttle_raise(self, participant, entry, level, end, hold, mask):
        self.throttle_store(participant, entry, level, end, hold, mask)
        self.count("THR_RAISES")
        self.throttle_note(THR_RAISE, participant, level, mask)

    def throttle_set(self, participant, data):
        if participant >= self.sizes.participants:
            return
        self.count("THR_SOFTWARE")
        now = self.stream_time
        level = data & (THR_LEVELS - 1)
        duration = ((data >> 32) & MASK32) * 1000
        guard = ((data >> 64) & MASK32) * 1000
        entry = self.throttle_entry(participant)
        self.throttle_store(participant, entry, level, now + duration if level else now, now + guard, 0)
        self.throttle_note(THR_SET, participant, level, 0)
        self.throttle_expire()

    def throttle_release_all(self):
        self.count("THR_SOFTWARE")
        self.throttle = {}
        self.throttle_ends = []
        self.throttle_note(THR_RELEASE_ALL)

    def throttle_refresh(self):
        self.count("THR_SOFTWARE")
        self.throttle_note(THR_CAPS, caps=self.throttle_caps())
        self.throttle_note(THR_REFRESH)

    def throttle_level(self, participant):
        """The level as it reads now: 0 for an entry that has ended."""
        entry = self.throttle.get(participant)
        if entry is None or entry.end <= self.stream_time:
            return 0
        return entry.level

    def throttle_read(self, participant):
        if participant >= self.sizes.participants:
            return 0
        entry = self.throttle.get(participant)
        if entry is None:
            return 0
        # the deferred bit depends on the FIFO and reads as zero here
        return (self.throttle_level(participant) | (entry.classes << 8) | (entry.end << 64)
                | (entry.hold << 128))

    def throttle_history(self, participant, epoch=None):
        """The participant's raises, sets and ends in order, with the release-alls
        and refresh passes that concern every entry."""
        return [item for item in self.throttle_log
                if (epoch is None or item.epoch == epoch)
                and (item.kind in (THR_RELEASE_ALL, THR_REFRESH)
                     or (item.participant == participant and item.kind in (THR_RAISE, THR_SET, THR_ENDED)))]

    # apb
    def apb_write(self, addr, data):
        """Returns the error flag; a write with an error changes nothing."""
        data &= MASK32
        if addr in SHADOW_MASK:
            self.shadow[addr] = data & SHADOW_MASK[addr]
            return 0
        if addr == 0x010:
            if self.pending is not None:
                return 1
            if data & 1:
                if not self.started:
                    pane_changed, sketch_changed = self.apply_config(self.shadow)
                    if sketch_changed:
                        self.restart_sketch()
                else:
                    self.pending = dict(self.shadow)
            return 0
        if addr == 0x014:
            self.irq_status &= ~data
            if (data >> IRQ_STASH_FULL) & 1:
                self.stash_full_free = len(self.table) >= STASH_ENTRIES
            return 0
        if addr == 0x01C:
            if data & 1:
                self.counters = {name: 0 for name in EVENT_COUNTERS}
                self.cause_counts = [0] * 17
                self.accepted_count = 0
                self.port_counts = [[0] * len(PORT_COUNTERS) for _ in range(2)]
                self.adds_accepted = 0
            return 0
        if 0x040 <= addr <= 0x05C and addr in PLAIN_RW:
            port = (addr - 0x040) // 0x10
            if self.ctrl(port):
                return 1
        if addr == 0x300:
            if self.table_busy:
                return 1
            self.registers[addr] = data & PLAIN_RW[addr]
            self.table_busy = True
            self.table_done = False
            self.table_start = (data & 7, (data >> 4) & 0xF, self.registers[0x304],
                                sum(self.registers[0x310 + 4 * i] << (32 * i) for i in range(4)))
            return 0
        if addr == 0x008 and not (data >> 3) & 1:
            # records still offered are taken and discarded while the statistics are off
            self.heavy_round = []
        if addr in PLAIN_RW:
            self.registers[addr] = data & PLAIN_RW[addr]
            return 0
        return 1

    def apb_read(self, addr):
        """Returns (data, error)."""
        if addr == 0x000:
            return ID_VALUE, 0
        if addr == 0x004:
            return VERSION_VALUE, 0
        if addr == 0x00C:
            return 1 | (int(self.pending is not None) << 1) | (int(self.table_busy) << 2), 0
        if addr in (0x010, 0x01C):
            return 0, 0
        if addr == 0x014:
            return self.irq_status, 0
        if addr in SHADOW_MASK:
            return self.shadow[addr], 0
        if addr - 0x100 in SHADOW_MASK and 0x200 <= addr <= ACTIVE_LAST:
            return self.active[addr - 0x100], 0
        if addr == 0x320:
            return int(self.table_busy) | (int(self.table_done) << 1), 0
        if 0x340 <= addr <= 0x35C and addr % 4 == 0:
            return self.rdata[(addr - 0x340) // 4], 0
        if addr in PLAIN_RW:
            return self.registers[addr], 0
        if addr == 0x400:
            return self.accepted_count, 0
        if 0x404 <= addr <= 0x440 and addr % 4 == 0:
            return self.cause_counts[(addr - 0x400) // 4], 0
        if 0x480 <= addr <= EVENT_COUNTERS_LAST and addr % 4 == 0:
            return self.counters[EVENT_COUNTERS[(addr - 0x480) // 4]], 0
        if 0x500 <= addr <= 0x57C and addr % 4 == 0:
            port, index = divmod((addr - 0x500) // 4, 16)
            return self.port_counts[port][index] & MASK32, 0
        return 0, 1


def register_name(addr):
    fixed = {
        0x000: "ID", 0x004: "VERSION", 0x008: "CTRL", 0x00C: "STATUS", 0x010: "COMMIT",
        0x014: "IRQ_STATUS", 0x018: "IRQ_ENABLE", 0x01C: "COUNTER_CLEAR",
        0x040: "P0_MAC_HI", 0x044: "P0_MAC_LO", 0x048: "P0_IP", 0x04C: "P0_UDP",
        0x050: "P1_MAC_HI", 0x054: "P1_MAC_LO", 0x058: "P1_IP", 0x05C: "P1_UDP",
        0x300: "TBL_CTRL", 0x304: "TBL_INDEX", 0x320: "TBL_STATUS", 0x400: "ACCEPTED",
    }
    if addr in fixed:
        return fixed[addr]
    for shadow_addr, name, _, _ in SHADOWS:
        if addr == shadow_addr:
            return name
        if addr == shadow_addr + 0x100:
            return "ACTIVE_" + name
    if 0x310 <= addr <= 0x31C:
        return f"TBL_WDATA{(addr - 0x310) // 4}"
    if 0x340 <= addr <= 0x35C:
        return f"TBL_RDATA{(addr - 0x340) // 4}"
    if 0x404 <= addr <= 0x440:
        return CAUSE_NAMES.get((addr - 0x400) // 4, f"0x{addr:03x}")
    if 0x480 <= addr <= EVENT_COUNTERS_LAST:
        return EVENT_COUNTERS[(addr - 0x480) // 4]
    if 0x500 <= addr <= 0x57C:
        port, index = divmod((addr - 0x500) // 4, 16)
        return f"P{port}_{PORT_COUNTERS[index]}"
    return f"0x{addr:03x}"
