#!/usr/bin/env python3
"""Stimulus for the top-level tests: the testbench script and the frame files."""

import argparse
import os
import random
import sys

import numpy as np

import vq_wire as wire
from vq_wire import ADD, ASK, BID, CANCEL, EXECUTE, HEARTBEAT, PARTIAL, REPLACE, Msg

T0 = 1_767_225_600_000_000_000
CORE_PS = 1739
MAC_PS = 2560
SESSIONS = 64
STASH = 64
WAYS = 4
ENTRIES_PER_BUCKET = 4
WAY_MULTIPLIERS = (0x9E3779B1, 0x85EBCA77, 0xC2B2AE3D, 0x27D4EB2F)
MASK32 = 0xFFFFFFFF

SIZES = {
    "full": dict(symbols=1024, participants=4096, buckets=8192, bucket_bits=13,
                 sketch_bits=12, heavy=256, pattern_bits=11),
    "reduced": dict(symbols=64, participants=256, buckets=256, bucket_bits=8,
                    sketch_bits=8, heavy=32, pattern_bits=6),
}

# registers
ID = 0x000
VERSION = 0x004
CTRL = 0x008
STATUS = 0x00C
COMMIT = 0x010
IRQ_STATUS = 0x014
IRQ_ENABLE = 0x018
COUNTER_CLEAR = 0x01C
PORT_BASE = (0x040, 0x050)
TBL_CTRL = 0x300
TBL_INDEX = 0x304
TBL_WDATA = 0x310
TBL_STATUS = 0x320
TBL_RDATA = 0x340
ACTIVE_OFFSET = 0x100

CTRL_P0 = 1 << 0
CTRL_P1 = 1 << 1
CTRL_PANE_STATS = 1 << 2
CTRL_HEAVY_STATS = 1 << 3
CTRL_MERGE_PAUSE = 1 << 4

STATUS_INIT_DONE = 1 << 0
STATUS_COMMIT_PENDING = 1 << 1

CONFIG = {
    "PANE_NS": (0x100, 6_250_000),
    "SKEW_NS": (0x104, 1_000_000),
    "FLEETING_NS": (0x108, 0),
    "AWAY_TICKS": (0x10C, 0),
    "CROSS_GRACE_NS": (0x110, 0),
    "CLASS_ENABLE": (0x114, 0),
    "KEY_MODE": (0x118, 0),
    "SEED0": (0x120, 0x2545F491),
    "SEED1": (0x124, 0x9E3779B9),
    "SEED2": (0x128, 0x7FEB352D),
    "SEED3": (0x12C, 0x846CA68B),
    "RATE_ON": (0x130, MASK32),
    "RATE_OFF": (0x134, MASK32),
    "CANCEL_NUM": (0x138, MASK32),
    "CANCEL_DEN": (0x13C, 1),
    "CANCEL_MIN": (0x140, MASK32),
    "ORDER_NUM": (0x144, MASK32),
    "ORDER_DEN": (0x148, 1),
    "ORDER_MIN": (0x14C, MASK32),
    "FLEET_ON": (0x150, MASK32),
    "FLEET_OFF": (0x154, MASK32),
    "PAIR_ON": (0x158, MASK32),
    "PAIR_OFF": (0x15C, MASK32),
    "TOKEN_NS": (0x160, 1000),
    "TOKEN_DEPTH": (0x164, 4),
    "SPOOF_MIN": (0x168, MASK32),
    "SPOOF_NUM": (0x16C, 0xFFFF),
    "SPOOF_DEN": (0x170, 1),
    "LAYER_LEVELS": (0x174, 63),
    "LAYER_MIN": (0x178, MASK32),
    "LAYER_TICKS": (0x17C, 0),
    "PATTERN_NS": (0x180, 1_000_000),
    "IGN_NS": (0x184, 1_000_000),
    "IGN_TICKS": (0x188, 0xFFFF),
    "IGN_DRIVES": (0x18C, 0xFFFF),
    "IGN_MIN": (0x190, MASK32),
    "THR_CTRL": (0x194, 0x30),
    "THR_CLASS": (0x198, 0),
    "THR_DURATION": (0x19C, 60_000_000),
    "THR_HOLD": (0x1A0, 1_000_000),
    "THR_CAP1": (0x1A4, 1_000),
    "THR_CAP2": (0x1A8, 200),
    "THR_CAP3": (0x1AC, 50),
}

CLASS_RATE = 1 << 0
CLASS_CANCEL = 1 << 1
CLASS_ORDER = 1 << 2
CLASS_FLEETING = 1 << 3
CLASS_PAIR = 1 << 4
CLASS_SPOOF = 1 << 5
CLASS_LAYER = 1 << 6
CLASS_MOMENTUM = 1 << 7
CLASS_ALL = 0x1F
CLASS_PATTERN = CLASS_SPOOF | CLASS_LAYER

COUNTERS = ([0x400 + 4 * code for code in range(17)]
            + [0x480 + 4 * index for index in range(18)]
            + [0x500 + 4 * index for index in range(16)]
            + [0x540 + 4 * index for index in range(16)])
PATTERN_EVICTIONS = 0x4AC
MOMENTUM_EVICTIONS = 0x4B0

OP_SESSION_RESYNC = 1
OP_SYMBOL_RESYNC = 2
OP_READ = 3
OP_WRITE = 4
OP_THR_SET = 5
OP_THR_RELEASE_ALL = 6
OP_THR_REFRESH = 7

TABLE_LIMITS = 0
TABLE_SESSION = 1
TABLE_SYMBOL = 2
TABLE_ORDER = 3
TABLE_LEVEL = 4
TABLE_PARTICIPANT = 5
TABLE_SKETCH = 6
TABLE_HEAVY = 7
TABLE_ALERT = 8
TABLE_OVERFLOW = 9
TABLE_PATTERN = 10
TABLE_MOMENTUM = 11
TABLE_THROTTLE = 12
PATTERN_MULTIPLIER = 0xCC9E2D51
PATTERN_WAYS = 4

# momentum directions, equal to the drive side
UP = BID
DOWN = ASK

# response words that carry data, per table
TABLE_WORDS = {TABLE_OVERFLOW: 4, TABLE_LIMITS: 3, TABLE_SESSION: 2, TABLE_SYMBOL: 4, TABLE_ORDER: 5,
               TABLE_LEVEL: 1, TABLE_PARTICIPANT: 6, TABLE_SKETCH: 2, TABLE_HEAVY: 4,
               TABLE_ALERT: 4, TABLE_PATTERN: 8, TABLE_MOMENTUM: 8, TABLE_THROTTLE: 6}

ADDRESSES = (
    wire.PortAddress(mac="01:00:5e:0a:00:01", ip="239.10.0.1", udp=26400),
    wire.PortAddress(mac="01:00:5e:0a:00:02", ip="239.10.0.2", udp=26401),
)

# faults made here rather than in the frame builder
LABELS = {"oversize", "partial", "filtered_mac", "filtered_ip", "filtered_udp", "disabled"}

# faults after which the frame passes its header checks
PASSING_FAULTS = {None, "udp_checksum", "udp_zero_checksum", "frame_error",
                  "udp_length_long", "partial"}


def way_bucket(way, session, order_id, bucket_bits):
    key = (order_id ^ (session << 26)) & MASK32
    return ((key * WAY_MULTIPLIERS[way]) & MASK32) >> (32 - bucket_bits)


def pattern_set(participant, symbol, set_bits):
    key = ((participant << 16) | symbol) & MASK32
    return ((key * PATTERN_MULTIPLIER) & MASK32) >> (32 - set_bits)


def sketch_column(key, seed, sketch_bits):
    return ((key * (seed | 1)) & MASK32) >> (32 - sketch_bits)


class Script:
    """The testbench script, with a rough count of core cycles for timing."""

    def __init__(self):
        self.lines = []
        self.cycle = 0

    def add(self, text, cycles=0):
        self.lines.append(text)
        self.cycle += cycles

    def wait(self, cycles):
        self.add(f"WAIT {cycles:x}", cycles)

    def write(self, addr, data):
        self.add(f"APBW {addr:03x} {data & MASK32:08x}", 3)

    def read(self, addr):
        self.add(f"APBR {addr:03x}", 3)

    def poll(self, addr, mask, value):
        self.add(f"POLL {addr:03x} {mask:08x} {value:08x}", 12)

    def send(self, port, name):
        self.add(f"SEND {port} {name}")

    def drain(self):
        self.add("DRAIN", 600)

    def reset(self, domain, cycles):
        self.add(f"RESET {domain} {cycles:x}", cycles)

    def reset_at_end(self, port, lead_ps, cycles):
        """A core reset that falls lead_ps before the MAC edge that takes the
        last beat of the frame the port sends now or next, or after it when
        lead_ps is negative."""
        self.add(f"RESETEND {port} {lead_ps} {cycles:x}", cycles)

    def reset_at_start(self, port, lead_ps, cycles):
        """A core reset that falls lead_ps before the MAC edge that takes the
        first beat of the frame the port sends next, or after it when lead_ps
        is negative."""
        self.add(f"RESETSTART {port} {lead_ps} {cycles:x}", cycles)

    def backpressure(self, percent):
        self.add(f"DMABP {percent:x}")

    def time(self, value):
        self.add(f"TIME {value:x}")

    def end(self):
        self.add("END")

    def commit(self):
        """A commit that applies at once, before the first message after reset."""
        self.write(COMMIT, 1)
        self.poll(STATUS, STATUS_COMMIT_PENDING, 0)

    def applied(self):
        """Waits for a commit that applies at the next pane advance."""
        self.poll(STATUS, STATUS_COMMIT_PENDING, 0)

    def table(self, op, table, index, data=(), words=0):
        self.write(TBL_INDEX, index)
        for number, word in enumerate(data):
            self.write(TBL_WDATA + 4 * number, word)
        self.write(TBL_CTRL, op | (table << 4))
        self.poll(TBL_STATUS, 3, 2)
        for number in range(words):
            self.read(TBL_RDATA + 4 * number)

    def table_read(self, table, index, data=()):
        self.table(OP_READ, table, index, data, TABLE_WORDS[table])

    def set_limits(self, symbol, low, high, quantity):
        self.table(OP_WRITE, TABLE_LIMITS, symbol, (low, high, quantity))

    def session_resync(self, session, start=None):
        """Without a start number the session becomes unsynchronized. The data
        words are always written, because a table read may have left bit 0 of
        the second one set, which would read as the start flag."""
        words = (0, 0) if start is None else (start & MASK32, 1)
        self.table(OP_SESSION_RESYNC, TABLE_SESSION, session, words)

    def symbol_resync(self, symbol):
        self.table(OP_SYMBOL_RESYNC, TABLE_SYMBOL, symbol)

    def throttle_set(self, participant, level, duration_us, guard_us):
        self.table(OP_THR_SET, TABLE_THROTTLE, participant, (level, duration_us, guard_us))

    def throttle_release_all(self):
        self.table(OP_THR_RELEASE_ALL, TABLE_THROTTLE, 0)

    def throttle_refresh(self):
        self.table(OP_THR_REFRESH, TABLE_THROTTLE, 0)

    def counters(self):
        for addr in COUNTERS:
            self.read(addr)
        self.read(STATUS)
        self.read(IRQ_STATUS)


class Port:
    """Frames queued on one MAC port, written as numbered frame files."""

    def __init__(self, gen, number):
        self.gen = gen
        self.number = number
        self.address = ADDRESSES[number]
        self.lines = []
        self.frames = []
        self.files = 0
        self.position = 0
        self.ip_id = 0
        self.messages = 0

    def catch_up(self):
        """Moves the port's time to the script's time after a wait or drain."""
        self.position = max(self.position, self.gen.script.cycle * CORE_PS // MAC_PS)

    def idle(self, cycles):
        if cycles > 0:
            self.lines.append(wire.gap_line(cycles))
            self.position += cycles

    def frame(self, msgs, *, fault=None, vlan=None, ip_options=b"", bad_crc=(), extra=b"",
              padding=0, gap=None, dst_mac=None, dst_ip=None, dst_udp=None, tuser=None):
        """Appends one frame of messages, then its gap (the minimum if not given)."""
        for msg in msgs:
            if msg.timestamp is None:
                msg.timestamp = self.gen.stamp(self.position)
        payload = b"".join(msg.pack(bad_crc=index in bad_crc) for index, msg in enumerate(msgs))
        payload += extra
        if fault == "partial" and not extra:
            payload += bytes(7)
        if fault == "oversize":
            payload = payload.ljust(wire.MAX_PAYLOAD + wire.MSG_BYTES, b"\0")
        if fault == "filtered_mac":
            dst_mac = "01:00:5e:0a:00:09"
        if fault == "filtered_ip":
            dst_ip = "239.10.0.9"
        if fault == "filtered_udp":
            dst_udp = self.address.udp + 100
        data, frame_tuser, payload_at = wire.build_frame(
            payload, self.address, vlan=vlan, ip_options=ip_options, ip_id=self.ip_id,
            fault=None if fault in LABELS else fault, padding=padding,
            dst_mac=dst_mac, dst_ip=dst_ip, dst_udp=dst_udp)
        self.ip_id += 1
        if tuser is not None:
            frame_tuser = tuser
        named = ()
        if fault in PASSING_FAULTS or (fault or "").startswith("truncate:"):
            named = tuple((payload_at + wire.MSG_BYTES * index, msg.session & 0xFF,
                           msg.seq & MASK32) for index, msg in enumerate(msgs))
        frame = wire.Frame(data=data, tuser=frame_tuser, messages=named)
        self.frames.append(frame)
        self.lines.extend(wire.frame_lines(frame))
        self.messages += len(msgs)
        self.position += (len(data) + wire.BEAT_BYTES - 1) // wire.BEAT_BYTES
        self.idle(wire.minimum_gap(len(data)) if gap is None else gap)
        return frame

    def reset_after(self, delay, cycles):
        """The port's reset, asserted half a MAC cycle after the delay-th edge
        behind the one that takes the last beat queued so far, and held for
        cycles."""
        self.lines.append(f"R {delay:x} {cycles:x}")
        self.position += delay + cycles

    def send(self):
        """Writes the queued frames as one file and queues it on the port."""
        if not self.lines:
            return
        name = f"p{self.number}_{self.files:03d}.txt"
        self.files += 1
        with open(os.path.join(self.gen.out, name), "w") as handle:
            handle.write("\n".join(self.lines) + "\n")
        self.lines = []
        self.gen.script.send(self.number, name)


class Order:
    __slots__ = ("participant", "symbol", "side", "price", "qty")

    def __init__(self, participant, symbol, side, price, qty):
        self.participant = participant
        self.symbol = symbol
        self.side = side
        self.price = price
        self.qty = qty


class Session:
    def __init__(self, number, symbols, participants, seq):
        self.number = number
        self.symbols = list(symbols)
        self.participants = list(participants)
        self.seq = seq
        self.next_id = 1 + number * 1_000_003 % 9_000_000
        self.orders = {}
        self.history = []


class Feed:
    """The sender's side of the order flow: sequence numbers, order IDs and the
    orders it has placed, so that cancels, replaces and executions name them."""

    MIX = ((ADD, 40), (CANCEL, 22), (PARTIAL, 8), (REPLACE, 12), (EXECUTE, 12),
           (HEARTBEAT, 6))

    def __init__(self, rng):
        self.rng = rng
        self.sessions = {}
        self.band = 40
        self.random_ids = False

    def session(self, number, symbols, participants, seq=None):
        if seq is None:
            seq = self.rng.randrange(1, 1 << 20)
        self.sessions[number] = Session(number, symbols, participants, seq)
        return self.sessions[number]

    @staticmethod
    def mid(symbol):
        return 100_000 + 1_000 * symbol

    def price(self, symbol, side):
        offset = self.rng.randrange(1, self.band + 1)
        return self.mid(symbol) - offset if side == BID else self.mid(symbol) + offset

    def sequence(self, session, msg):
        msg.seq = session.seq
        session.seq = (session.seq + 1) & MASK32
        session.history.append(msg)
        return msg

    def add(self, session, participant=None, symbol=None, side=None, price=None, qty=None,
            order_id=None):
        if participant is None:
            participant = self.rng.choice(session.participants)
        if symbol is None:
            symbol = self.rng.choice(session.symbols)
        if side is None:
            side = self.rng.randrange(2)
        if price is None:
            price = self.price(symbol, side)
        if qty is None:
            qty = self.rng.randrange(1, 200)
        if order_id is None and self.random_ids:
            order_id = self.rng.getrandbits(32)
            while order_id in session.orders:
                order_id = self.rng.getrandbits(32)
        if order_id is None:
            order_id = session.next_id
            session.next_id = (session.next_id + 1) & MASK32
        session.orders[order_id] = Order(participant, symbol, side, price, qty)
        return self.sequence(session, Msg(ADD, session.number, 0, participant, symbol, side,
                                        order_id, price, qty))

    def pick(self, session, order_id=None):
        if order_id is None:
            order_id = self.rng.choice(list(session.orders))
        return order_id, session.orders[order_id]

    def cancel(self, session, order_id=None):
        order_id, order = self.pick(session, order_id)
        del session.orders[order_id]
        return self.sequence(session, Msg(CANCEL, session.number, 0, order.participant,
                                        order.symbol, order.side, order_id))

    def partial(self, session, order_id=None, qty=None):
        order_id, order = self.pick(session, order_id)
        if qty is None:
            qty = self.rng.randrange(1, order.qty + 1)
        order.qty -= qty
        if order.qty <= 0:
            del session.orders[order_id]
        return self.sequence(session, Msg(PARTIAL, session.number, 0, order.participant,
                                        order.symbol, order.side, order_id, qty=qty))

    def execute(self, session, order_id=None, qty=None):
        order_id, order = self.pick(session, order_id)
        if qty is None:
            qty = self.rng.randrange(1, order.qty + 1)
        order.qty -= qty
        if order.qty <= 0:
            del session.orders[order_id]
        return self.sequence(session, Msg(EXECUTE, session.number, 0, order.participant,
                                        order.symbol, order.side, order_id, qty=qty))

    def replace(self, session, order_id=None, price=None, qty=None):
        order_id, order = self.pick(session, order_id)
        order.price = self.price(order.symbol, order.side) if price is None else price
        order.qty = self.rng.randrange(1, 200) if qty is None else qty
        return self.sequence(session, Msg(REPLACE, session.number, 0, order.participant,
                                        order.symbol, order.side, order_id, order.price,
                                        order.qty))

    def heartbeat(self, session):
        msg = Msg(HEARTBEAT, session.number, session.seq)
        session.history.append(msg)
        return msg

    def event(self, session, mix=None, limit=None):
        """One random event; adds only while the session holds no order, and no
        adds once it holds limit orders."""
        mix = mix or self.MIX
        kinds = [kind for kind, _ in mix]
        weights = [weight for _, weight in mix]
        while True:
            kind = self.rng.choices(kinds, weights)[0]
            if kind != ADD and kind != HEARTBEAT and not session.orders:
                kind = ADD
            if kind == ADD and limit is not None and len(session.orders) >= limit:
                continue
            break
        if kind == ADD:
            return self.add(session)
        if kind == CANCEL:
            return self.cancel(session)
        if kind == PARTIAL:
            return self.partial(session)
        if kind == REPLACE:
            return self.replace(session)
        if kind == EXECUTE:
            return self.execute(session)
        return self.heartbeat(session)

    def skip(self, session, count=1):
        session.seq = (session.seq + count) & MASK32

    def forget_symbol(self, symbol):
        for session in self.sessions.values():
            for order_id in [key for key, order in session.orders.items()
                             if order.symbol == symbol]:
                del session.orders[order_id]


class Gen:
    def __init__(self, name, seed, out, build):
        self.name = name
        self.rng = random.Random(seed)
        self.out = out
        self.build = build
        self.size = SIZES[build]
        self.script = Script()
        self.ports = [Port(self, 0), Port(self, 1)]
        self.feed = Feed(self.rng)
        self.config = {name: value for name, (_, value) in CONFIG.items()}
        self.ctrl = 0
        self.time_offset = 0
        self.speed = 1
        self.tagged = 0.0
        self.notes = []

    # time
    def stamp(self, position):
        """Timestamp of a message whose frame starts at a port position, in MAC cycles.
        Timestamps run speed times faster than the testbench's time input."""
        return T0 + self.time_offset + position * MAC_PS * self.speed // 1000

    def set_speed(self, speed):
        """Changes the timestamp rate without a step at the ports' current position."""
        position = max(port.position for port in self.ports)
        now = self.stamp(position)
        self.speed = speed
        self.time_offset = now - T0 - position * MAC_PS * speed // 1000

    def jump(self, nanoseconds):
        """Moves the time input and the timestamps forward together."""
        self.time_offset += nanoseconds
        now = self.script.cycle * CORE_PS // 1000
        self.script.time(T0 + self.time_offset + now * self.speed)

    # configuration
    def configure(self, **values):
        for name, value in values.items():
            self.config[name] = value
            self.script.write(CONFIG[name][0], value)

    def setup(self, ctrl=CTRL_P0 | CTRL_P1, mac_filter=(False, False), **config):
        script = self.script
        script.time(T0)
        script.poll(STATUS, STATUS_INIT_DONE, STATUS_INIT_DONE)
        for port, address in enumerate(ADDRESSES):
            base = PORT_BASE[port]
            mac = wire.mac_value(address.mac)
            script.write(base + 0x0, (mac >> 32) | (int(mac_filter[port]) << 16))
            script.write(base + 0x4, mac & MASK32)
            script.write(base + 0x8, wire.ip_value(address.ip))
            script.write(base + 0xC, address.udp)
        self.configure(**config)
        script.commit()
        script.write(IRQ_ENABLE, 0x7F)
        self.set_ctrl(ctrl)

    def seeds(self):
        return {f"SEED{row}": self.rng.getrandbits(32) or 2 for row in range(4)}

    def set_ctrl(self, value):
        self.ctrl = value
        self.script.write(CTRL, value)

    # traffic
    def send(self):
        for port in self.ports:
            port.send()

    def drain(self):
        self.send()
        self.script.drain()
        end = max(port.position for port in self.ports) * MAC_PS // CORE_PS + 600
        self.script.cycle = max(self.script.cycle, end)
        for port in self.ports:
            port.catch_up()

    def headers(self, count):
        """A VLAN tag or IPv4 options on a share of the frames, so that payloads
        start at both byte offsets that the headers allow. Options are left out
        where they would take the datagram past the IPv4 limit."""
        if self.rng.random() >= self.tagged:
            return {}
        options = bytes((1, 1, 1, 0)) * self.rng.randint(1, 2)
        if self.rng.random() < 0.5 or 28 + len(options) + wire.MSG_BYTES * count > 1500:
            return {"vlan": self.rng.randrange(1, 4095)}
        return {"ip_options": options}

    def wait(self, cycles):
        self.script.wait(cycles)
        for port in self.ports:
            port.catch_up()

    def stream(self, port, sessions, count, *, per_frame=(1, wire.MAX_MESSAGES), gap=(0, 40),
               mix=None, limit=None):
        """Random events from the sessions, packed into frames on one port."""
        port = self.ports[port]
        left = count
        while left > 0:
            size = min(left, self.rng.randint(*per_frame))
            msgs = [self.feed.event(self.rng.choice(sessions), mix, limit)
                    for _ in range(size)]
            extra = self.rng.randint(*gap)
            port.frame(msgs, gap=wire.minimum_gap(wire.MSG_BYTES * size + 42) + extra,
                       **self.headers(size))
            left -= size

    # reads
    def read_orders(self, session, order_ids):
        for order_id in order_ids:
            self.script.table_read(TABLE_ORDER, 0, (order_id, session.number))

    def read_state(self, sessions=(), symbols=(), participants=(), orders=24, levels=True,
                   sketch_keys=(), heavy=False, alerts=()):
        script = self.script
        script.counters()
        for number in sessions:
            script.table_read(TABLE_SESSION, number)
        for symbol in symbols:
            script.table_read(TABLE_SYMBOL, symbol)
        for participant in participants:
            script.table_read(TABLE_PARTICIPANT, participant)
        # an alert read names a participant, or a participant and the symbol or
        # session that completes its pair key
        for entry in alerts:
            participant, key = entry if isinstance(entry, tuple) else (entry, 0)
            script.table_read(TABLE_ALERT, participant, (key,))

        # live orders, a few removed ones, and the levels they stand at
        prices = set()
        for number in sessions:
            session = self.feed.sessions.get(number)
            if session is None:
                continue
            live = list(session.orders)
            chosen = self.rng.sample(live, min(orders, len(live)))
            gone = [msg.order_id for msg in session.history if msg.kind == ADD
                    and msg.order_id not in session.orders]
            chosen += self.rng.sample(gone, min(4, len(gone)))
            self.read_orders(session, chosen)
            for order in session.orders.values():
                if order.symbol in symbols:
                    prices.add((order.symbol, order.side, order.price))
        if levels:
            chosen = sorted(prices)
            if len(chosen) > 64:
                chosen = sorted(self.rng.sample(chosen, 64))
            for symbol, side, price in chosen:
                script.table_read(TABLE_LEVEL, symbol, (side, price))

        seeds = [self.config[f"SEED{row}"] for row in range(4)]
        for key in sketch_keys:
            for row in range(4):
                column = sketch_column(key, seeds[row], self.size["sketch_bits"])
                script.table_read(TABLE_SKETCH, 0, (row | (column << 16),))
        if heavy:
            for slot in range(self.size["heavy"]):
                script.table_read(TABLE_HEAVY, slot)

    def read_active(self):
        for name, (addr, _) in CONFIG.items():
            self.script.read(addr + ACTIVE_OFFSET)

    # output
    def finish(self):
        self.send()
        self.script.end()
        with open(os.path.join(self.out, "stim.txt"), "w") as handle:
            handle.write("\n".join(self.script.lines) + "\n")
        for port in self.ports:
            if port.frames:
                wire.write_pcap(os.path.join(self.out, f"port{port.number}.pcap"), port.frames)
        with open(os.path.join(self.out, "gen.log"), "w") as handle:
            handle.write(f"test {self.name} build {self.build}\n")
            for port in self.ports:
                handle.write(f"port {port.number}: {len(port.frames)} frames, "
                             f"{port.messages} messages, {port.files} files\n")
            handle.write(f"script: {len(self.script.lines)} lines, "
                         f"about {self.script.cycle} core cycles\n")
            for note in self.notes:
                handle.write(note + "\n")


TESTS = {}


def test(function):
    TESTS[function.__name__[len("test_"):]] = function
    return function


@test
def test_smoke(g):
    g.setup(ctrl=CTRL_P0, PANE_NS=100_000, CLASS_ENABLE=CLASS_RATE, RATE_ON=5, RATE_OFF=2)
    script = g.script
    for addr in (ID, VERSION, STATUS):
        script.read(addr)

    session = g.feed.session(1, (3, 4), (7, 8), seq=100)
    feed = g.feed
    port = g.ports[0]
    first = [
        feed.add(session, 7, 3, BID, 99_990, 50),
        feed.add(session, 7, 3, ASK, 100_010, 40),
        feed.add(session, 8, 4, BID, 100_980, 30),
        feed.add(session, 7, 4, ASK, 101_020, 20),
        feed.add(session, 8, 3, BID, 99_995, 10),
    ]
    port.frame(first, gap=50)
    bid, ask, other_bid, other_ask, last_bid = (msg.order_id for msg in first)
    second = [
        feed.cancel(session, last_bid),
        feed.partial(session, bid, 20),
        feed.replace(session, ask, 100_012, 45),
        feed.execute(session, other_bid, 5),
        feed.heartbeat(session),
        feed.add(session, 7, 3, BID, 99_980, 15),
        feed.cancel(session, other_ask),
    ]
    port.frame(second, gap=50)
    g.drain()
    g.read_state(sessions=(1,), symbols=(3, 4), participants=(7, 8), alerts=(7, 8),
                 sketch_keys=((7 << 16) | 3,))


def clean_setup(g, **extra):
    config = dict(PANE_NS=6250, SKEW_NS=50_000_000, FLEETING_NS=3000, AWAY_TICKS=10,
                  CLASS_ENABLE=CLASS_ALL, RATE_ON=60, RATE_OFF=30,
                  CANCEL_NUM=(2 << 16) | 4, CANCEL_DEN=1, CANCEL_MIN=12,
                  ORDER_NUM=(4 << 16) | 8, ORDER_DEN=1, ORDER_MIN=20,
                  FLEET_ON=8, FLEET_OFF=3, PAIR_ON=40, PAIR_OFF=20,
                  TOKEN_NS=2000, TOKEN_DEPTH=8, **g.seeds())
    config.update(extra)
    g.setup(**config)


@test
def test_clean(g):
    g.speed = 4
    g.tagged = 0.3
    clean_setup(g, ctrl=CTRL_P0 | CTRL_P1 | CTRL_PANE_STATS)
    symbols = range(16)
    participants = range(24)
    sessions = [g.feed.session(number, symbols, participants) for number in range(8)]
    for round_number in range(3):
        g.stream(0, sessions[:4], 600, limit=150)
        g.stream(1, sessions[4:], 600, limit=150)
        g.send()
        if round_number == 1:
            # a resynchronized session starts again from any number
            g.drain()
            g.script.session_resync(3)
            g.feed.skip(sessions[3], 5000)
    g.drain()
    keys = [(participant << 16) | symbol for participant in (0, 5, 11) for symbol in (1, 7)]
    g.read_state(sessions=range(8), symbols=symbols, participants=participants,
                 alerts=participants, sketch_keys=keys, heavy=True)


FRAME_FAULTS = ("ip_checksum", "udp_checksum", "udp_zero_checksum", "ethertype", "ip_version",
                "ihl", "protocol", "more_fragments", "fragment_offset", "oversize",
                "filtered_ip", "filtered_udp", "filtered_mac", "runt", "truncate", "partial", "frame_error",
                "udp_length_short", "udp_length_long", "vlan", "ip_options", "padding", "empty")

VALID_VARIANTS = ("udp_zero_checksum", "vlan", "ip_options", "padding", "empty")

MESSAGE_FAULTS = ("crc", "session_range", "unknown_type", "symbol_range", "participant_range",
                  "price_range", "qty_range", "time_skew", "duplicate", "replay", "dup_order",
                  "unknown_order", "field_mismatch", "over_resting", "gap")

LIMITED = range(16, 20)


def faulty_message(g, session, fault):
    """One bad message for a session, or None where the session cannot make it now.
    Rejected messages that pass the CRC and session checks use a sequence number."""
    feed = g.feed
    rng = g.rng
    live = [order_id for order_id, order in session.orders.items()]

    def rejected(msg):
        return feed.sequence(session, msg)

    if fault == "crc":
        msg = feed.add(session)
        del session.orders[msg.order_id]
        feed.skip(session, -1)
        session.history.pop()
        msg.crc_bad = True
        return msg
    if fault == "session_range":
        return Msg(ADD, rng.randrange(SESSIONS, 256), rng.randrange(1 << 20), 1, 1, BID, 77,
                   feed.mid(1) - 5, 10)
    if fault == "unknown_type":
        return rejected(Msg(rng.choice((0, 7, 9, 15)), session.number, 0,
                            session.participants[0], session.symbols[0], BID, 5, 5, 5))
    if fault == "symbol_range":
        return rejected(Msg(ADD, session.number, 0, session.participants[0],
                            g.size["symbols"] + rng.randrange(100), BID, 0xA0000000, 1000, 5))
    if fault == "participant_range":
        return rejected(Msg(ADD, session.number, 0, g.size["participants"] + rng.randrange(100),
                            session.symbols[0], BID, 0xA0000001, 1000, 5))
    if fault == "price_range":
        symbol = rng.choice(LIMITED)
        return rejected(Msg(ADD, session.number, 0, session.participants[0], symbol, ASK,
                            0xA0000002, feed.mid(symbol) + 500, 5))
    if fault == "qty_range":
        symbol = rng.choice(LIMITED)
        qty = rng.choice((0, 5000))
        return rejected(Msg(ADD, session.number, 0, session.participants[0], symbol, BID,
                            0xA0000003, feed.mid(symbol) - 5, qty))
    if fault == "time_skew":
        symbol = session.symbols[0]
        return rejected(Msg(ADD, session.number, 0, session.participants[0], symbol, BID,
                            0xA0000004, feed.price(symbol, BID), 5,
                            timestamp=T0 + g.time_offset + 60_000_000_000))
    if fault in ("duplicate", "replay"):
        old = [msg for msg in session.history[-60:-3] if msg.kind != HEARTBEAT]
        if not old:
            return None
        return rng.choice(old).copy(retrans=fault == "replay")
    if fault == "dup_order":
        if not live:
            return None
        order_id, order = feed.pick(session)
        return rejected(Msg(ADD, session.number, 0, order.participant, order.symbol, order.side,
                            order_id, order.price, 3))
    if fault == "unknown_order":
        return rejected(Msg(CANCEL, session.number, 0, session.participants[0],
                            session.symbols[0], BID, 0xDEAD0000 + rng.randrange(1 << 16)))
    if fault == "field_mismatch":
        if not live:
            return None
        order_id, order = feed.pick(session)
        return rejected(Msg(CANCEL, session.number, 0, order.participant ^ 1, order.symbol,
                            order.side, order_id))
    if fault == "over_resting":
        if not live:
            return None
        order_id, order = feed.pick(session)
        kind = rng.choice((PARTIAL, EXECUTE))
        return rejected(Msg(kind, session.number, 0, order.participant, order.symbol,
                            order.side, order_id, qty=order.qty + 5))
    if fault == "gap":
        feed.skip(session, rng.randrange(1, 4))
        return feed.event(session)
    raise ValueError(fault)


def faulty_frame(g, port, msgs, fault):
    if fault == "truncate":
        port.frame(msgs, fault=f"truncate:{42 + wire.MSG_BYTES * (len(msgs) // 2) + 13}")
    elif fault == "vlan":
        port.frame(msgs, vlan=g.rng.randrange(1, 4095))
    elif fault == "ip_options":
        port.frame(msgs, ip_options=b"\x01\x01\x01\x00")
    elif fault == "padding":
        port.frame(msgs, padding=g.rng.randrange(1, 40))
    elif fault == "empty":
        port.frame([], padding=18)
    else:
        port.frame(msgs, fault=fault)


def message_frame(g, port, msgs):
    bad = {index for index, msg in enumerate(msgs) if getattr(msg, "crc_bad", False)}
    port.frame(msgs, bad_crc=bad, gap=g.rng.randrange(3, 30))


@test
def test_errors(g):
    g.speed = 2
    g.tagged = 0.2
    clean_setup(g, mac_filter=(True, True), PANE_NS=25_000, RATE_ON=80, RATE_OFF=40)
    for symbol in LIMITED:
        g.script.set_limits(symbol, g.feed.mid(symbol) - 100, g.feed.mid(symbol) + 100, 1000)

    clean = [g.feed.session(number, range(16), range(32)) for number in range(4)]
    dirty = [g.feed.session(number, range(16, 32), range(32, 64)) for number in range(8, 12)]
    lanes = ((clean[:2], dirty[:2]), (clean[2:], dirty[2:]))
    frame_faults = list(FRAME_FAULTS)
    message_faults = list(MESSAGE_FAULTS) * 8
    g.rng.shuffle(message_faults)
    bad = 0
    total = 0

    def traffic(frames):
        nonlocal bad, total
        for number in range(frames):
            for port_number, (good, poor) in enumerate(lanes):
                port = g.ports[port_number]
                size = g.rng.randint(4, 30)
                if number % 3 != 2:
                    msgs = [g.feed.event(g.rng.choice(good), limit=120) for _ in range(size)]
                    port.frame(msgs, gap=g.rng.randrange(3, 30), **g.headers(size))
                    total += size
                    continue
                msgs = []
                framed = bool(frame_faults) and number % 12 == 11
                if framed:
                    size = 3
                for _ in range(size):
                    session = g.rng.choice(poor)
                    msg = None
                    if not framed and message_faults and g.rng.random() < 0.15:
                        msg = faulty_message(g, session, message_faults[-1])
                        if msg is not None:
                            message_faults.pop()
                            bad += 1
                    msgs.append(msg or g.feed.event(session, limit=120))
                total += size
                if framed:
                    fault = frame_faults.pop()
                    faulty_frame(g, port, msgs, fault)
                    if fault not in VALID_VARIANTS:
                        bad += size
                else:
                    message_frame(g, port, msgs)
                    # the head of a frame sent twice
                    if number % 24 == 8:
                        message_frame(g, port, msgs[:4])
                        bad += len(msgs[:4])
                        total += len(msgs[:4])

    traffic(80)
    g.drain()

    # stale orders after a symbol resynchronization, then a session resynchronization
    g.script.symbol_resync(17)
    stale = [(session, order_id) for session in dirty for order_id, order in
             session.orders.items() if order.symbol == 17][:3]
    g.feed.forget_symbol(17)
    for session, order_id in stale:
        msg = Msg(CANCEL, session.number, 0, 0, 17, BID, order_id)
        g.feed.sequence(session, msg)
        g.ports[0 if session.number in (8, 9) else 1].frame([msg], gap=20)
    g.drain()
    g.script.session_resync(9)
    g.feed.skip(dirty[1], 1000)

    # the remaining faults
    while frame_faults or message_faults:
        traffic(12)
    g.drain()

    # a full message fifo behind a paused merge
    g.set_ctrl(g.ctrl | CTRL_MERGE_PAUSE)
    for _ in range(3):
        msgs = [g.feed.event(dirty[0], limit=120) for _ in range(wire.MAX_MESSAGES)]
        g.ports[0].frame(msgs)
    g.send()
    g.wait(3000)
    g.set_ctrl(g.ctrl & ~CTRL_MERGE_PAUSE)
    g.drain()

    # a frame on a disabled port, and register errors
    g.set_ctrl(CTRL_P0)
    g.wait(100)
    g.ports[1].frame([g.feed.event(dirty[2], limit=120)], fault="disabled")
    g.drain()
    address = ADDRESSES[1]
    g.script.write(PORT_BASE[1] + 0xC, address.udp)
    g.script.write(PORT_BASE[0] + 0xC, ADDRESSES[0].udp)
    g.script.write(ID, 0)
    g.script.read(0xFFC)
    g.script.write(0x7F0, 1)
    g.set_ctrl(CTRL_P0 | CTRL_P1)

    g.notes.append(f"{bad} of {total} messages bad or in bad frames")
    g.read_state(sessions=[s.number for s in clean + dirty], symbols=range(32),
                 participants=range(0, 64, 3), alerts=range(0, 64, 7))


def copies(g, sessions, frames, size):
    out = []
    for _ in range(frames):
        out.append([g.feed.event(g.rng.choice(sessions), limit=60) for _ in range(size)])
    return out


@test
def test_dual_loss(g):
    clean_setup(g)
    cases = ((20, 0, 3, "lead"), (21, 1, 5, "lead"), (22, 0, 4, "lag"))
    for number, lead, lost, where in cases:
        session = g.feed.session(number, range(8 * (number - 20), 8 * (number - 19)),
                                 range(16 * (number - 20), 16 * (number - 19)))
        frames = copies(g, [session], 10, 8)
        first = g.ports[lead]
        second = g.ports[1 - lead]
        second.idle(600)
        for index, msgs in enumerate(frames):
            first.frame(msgs, gap=100, fault="ip_checksum" if index == lost and where == "lead"
                        else None)
            second.frame(msgs, gap=100, fault="ip_checksum" if index == lost and where == "lag"
                         else None)
        g.drain()
        g.script.table_read(TABLE_SESSION, number)
    g.script.session_resync(20)
    g.feed.skip(g.feed.sessions[20], 10)
    g.ports[1].frame(copies(g, [g.feed.sessions[20]], 1, 6)[0])
    g.drain()
    g.read_state(sessions=(20, 21, 22), symbols=range(24), participants=range(48))


@test
def test_silence(g):
    clean_setup(g, PANE_NS=6250, SKEW_NS=1_000_000, RATE_ON=40, RATE_OFF=20)
    sessions = [g.feed.session(number, range(16), range(16)) for number in range(8)]
    participants = range(16)

    def burst(count):
        g.stream(0, sessions[:4], count, limit=80)
        g.stream(1, sessions[4:], count, limit=80)
        g.drain()
        for participant in participants:
            g.script.table_read(TABLE_PARTICIPANT, participant)

    burst(300)
    g.jump(5_000_000)
    burst(200)
    g.jump(40_000)
    burst(100)

    # a single timestamp beyond the skew allowance, then ordinary traffic
    msg = g.feed.add(sessions[0])
    msg.timestamp = T0 + g.time_offset + 10_000_000_000
    g.ports[0].frame([msg], gap=50)
    burst(100)

    # the same accepted under a wide allowance, which empties every window
    g.configure(SKEW_NS=4_000_000_000)
    g.script.write(COMMIT, 1)
    g.jump(10_000)
    burst(100)
    g.script.applied()
    msg = g.feed.add(sessions[1])
    msg.timestamp = T0 + g.time_offset + 2_000_000_000
    g.ports[0].frame([msg], gap=50)
    burst(100)
    g.read_state(sessions=range(8), symbols=range(16), participants=participants,
                 alerts=participants)


def long_stream(g, frames):
    sessions = [g.feed.sessions[number] for number in range(8)]
    for port in (0, 1):
        for _ in range(frames):
            size = g.rng.randint(20, wire.MAX_MESSAGES)
            msgs = [g.feed.event(g.rng.choice(sessions[4 * port:4 * port + 4]), limit=100)
                    for _ in range(size)]
            g.ports[port].frame(msgs, gap=g.rng.randrange(0, 8))


@test
def test_port_reset(g):
    clean_setup(g)
    for number in range(8):
        g.feed.session(number, range(16), range(24))
    for domain in ("p0", "p1"):
        long_stream(g, 30)
        g.send()
        g.wait(3000 + g.rng.randrange(500))
        g.script.reset(domain, 40)
        g.drain()
    g.read_state(sessions=range(8), symbols=range(16), participants=range(24))

    g.script.write(COUNTER_CLEAR, 1)
    long_stream(g, 6)
    g.drain()
    g.read_state(sessions=range(8), symbols=range(16), participants=range(24), orders=8)


@test
def test_port_reset_paused(g):
    clean_setup(g)
    session = g.feed.session(0, range(16), range(24))
    other = g.feed.session(1, range(16), range(24))

    # the merge paused while port 0 holds 4 messages in its decoder and the
    # rest in its FIFO, then a port reset and a long pause after it
    for count in (10, 8, 9, 11, 5, 3):
        g.set_ctrl(g.ctrl | CTRL_MERGE_PAUSE)
        g.ports[0].frame([g.feed.add(session) for _ in range(count)])
        if count in (9, 5):
            g.ports[1].frame([g.feed.add(other) for _ in range(6)])
        g.send()
        g.wait(1000)
        g.script.reset("p0", 6)
        g.wait(5000)
        g.set_ctrl(g.ctrl & ~CTRL_MERGE_PAUSE)
        g.drain()
        g.script.counters()

    g.ports[0].frame([g.feed.add(session) for _ in range(4)])
    g.drain()
    g.read_state(sessions=(0, 1), symbols=range(16), participants=range(24))


@test
def test_port_reset_frame_end(g):
    clean_setup(g)
    session = g.feed.session(0, range(16), range(24))

    # four frames of two messages at full rate, and the port reset 0 to 6 MAC
    # cycles after the edge that takes the last beat of the fourth
    rounds = [(delay, None) for delay in range(7)]
    rounds += [(0, "udp_checksum"), (5, "frame_error"), (2, "partial"), (4, "udp_length_long")]
    port = g.ports[0]
    for delay, fault in rounds:
        for number in range(4):
            msgs = [g.feed.add(session) for _ in range(2)]
            if number < 3:
                port.frame(msgs)
            else:
                port.frame(msgs, fault=fault, gap=0)
        port.reset_after(delay, 4)
        g.drain()
        g.script.counters()

    port.frame([g.feed.add(session) for _ in range(4)])
    g.drain()
    g.read_state(sessions=(0,), symbols=range(16), participants=range(24))


def core_reset(g, in_frame):
    clean_setup(g)
    for number in range(8):
        g.feed.session(number, range(16), range(24))
    sessions = [g.feed.sessions[number] for number in range(8)]

    # packed frames on both ports, and the reset inside the last frame of each or
    # just after it, while its messages are still on their way through the core
    start = [port.position for port in g.ports]
    for port in (0, 1):
        for _ in range(12):
            msgs = [g.feed.event(g.rng.choice(sessions[4 * port:4 * port + 4]), limit=100)
                    for _ in range(wire.MAX_MESSAGES)]
            frame = g.ports[port].frame(msgs)
    beats = len(frame.data) // wire.BEAT_BYTES
    span = min(port.position - first for port, first in zip(g.ports, start))
    end = span - wire.minimum_gap(len(frame.data))
    g.send()
    g.wait((end - beats // 2 if in_frame else end + 2) * MAC_PS // CORE_PS)
    g.script.reset("core", 20)
    g.script.read(ID)
    g.script.write(IRQ_ENABLE, 0)

    # frames that meet the port while its enable is still clear
    for port in (0, 1):
        g.ports[port].frame([g.feed.event(sessions[4 * port], limit=100)], fault="disabled")
    g.send()
    g.script.read(VERSION)

    # every register is lost, so the block is set up again
    clean_setup_again(g)
    for session in sessions:
        session.orders.clear()
    long_stream(g, 4)
    g.drain()
    g.read_state(sessions=range(8), symbols=range(16), participants=range(24))
    g.script.write(COUNTER_CLEAR, 1)
    long_stream(g, 4)
    g.drain()
    g.read_state(sessions=range(8), symbols=range(16), participants=range(24))


@test
def test_core_reset(g):
    core_reset(g, in_frame=False)


@test
def test_core_reset_frame(g):
    core_reset(g, in_frame=True)


@test
def test_core_reset_slow_sink(g):
    burst = 21
    hot, lanes = hot_lanes(g, burst)

    # Port 0 runs half a frame behind port 1, so the reset falls inside its last
    # frame. Port 1 ends its last frame just before the reset, so that the frame
    # queued after it starts in the next cycle.
    g.script.backpressure(60)
    start = [port.position for port in g.ports]
    g.ports[0].idle(140)
    for port, (sessions, hot_sessions, pool) in enumerate(lanes):
        hot_frames(g, port, 10, sessions, hot_sessions, pool, burst, 1, 4 * port + 3)
    frame = g.ports[1].frames[-1]
    end = g.ports[1].position - start[1] - wire.minimum_gap(len(frame.data))
    g.send()
    g.wait((end + 2) * MAC_PS // CORE_PS)
    g.script.reset("core", 20)
    g.ports[1].frame([g.feed.event(lanes[1][0][0], limit=100)], fault="disabled")
    g.send()
    g.script.read(ID)
    g.script.write(IRQ_ENABLE, 0)

    # the same traffic behind the same sink once the block is set up again
    clean_setup_again(g)
    for session in g.feed.sessions.values():
        session.orders.clear()
    for port, (sessions, hot_sessions, pool) in enumerate(lanes):
        hot_frames(g, port, 8, sessions, hot_sessions, pool, burst, 1, 4 * port + 11)
    g.send()
    g.drain()
    g.script.backpressure(0)
    g.drain()
    g.read_state(sessions=range(16), participants=hot[::4], alerts=hot[::4], orders=0,
                 levels=False, heavy=True)


@test
def test_core_reset_frame_end(g):
    clean_setup(g)
    session = g.feed.session(0, range(16), range(24))
    port = g.ports[0]

    # frames of four messages at full rate, and a core reset of 16 cycles
    # asserted 3 to 10 MAC cycles before the last beat of the last one
    for lead in range(3, 11):
        start = port.position
        for _ in range(5):
            port.frame([g.feed.add(session) for _ in range(4)])
        end = port.position - start - wire.minimum_gap(len(port.frames[-1].data))
        g.send()
        g.wait((end - lead) * MAC_PS // CORE_PS)
        g.script.reset("core", 16)
        g.script.read(ID)
        clean_setup_again(g)
        session.orders.clear()
        port.frame([g.feed.add(session) for _ in range(4)])
        g.drain()
        g.script.counters()
    g.read_state(sessions=(0,), symbols=range(16), participants=range(24))


def restart_case(g, session):
    """Sets the block up again after a case's core reset and reads the counters."""
    clean_setup_again(g)
    session.orders.clear()
    for each in g.ports:
        each.catch_up()
    g.script.counters()


def read_indices(g, session):
    """A frame on each port, so that the message index of each shows what was cut."""
    for port in g.ports:
        port.frame([g.feed.add(session) for _ in range(4)])
    g.drain()
    g.read_state(sessions=(0,), symbols=range(16), participants=range(24))


# Leads of the core reset's fall before the edge that takes a frame's last
# beat, in tenths of a MAC cycle. Each edge keeps a twentieth of a cycle clear
# on either side, where setup and hold decide. The last four fall after it.
SWEEP_LEADS = [tenths for tenths in range(1, 30) if tenths % 10] + [-1, -2, -3, -5]


def core_reset_sweep(g, enabled):
    both = CTRL_P0 | CTRL_P1
    cases = [(number, lead) for number in (0, 1) for lead in SWEEP_LEADS]

    def ctrl_for(number):
        return both if enabled else both & ~(1 << number)

    clean_setup(g, ctrl=ctrl_for(cases[0][0]))
    session = g.feed.session(0, range(16), range(24))

    # one frame of four messages, 22 beats, every beat valid, and the core
    # reset placed against its last beat; the next case starts clean
    for number, (port, lead) in enumerate(cases):
        g.ports[port].frame([g.feed.add(session) for _ in range(4)])
        g.send()
        g.script.reset_at_end(port, lead * MAC_PS // 10, 16)
        g.notes.append(f"case p{port}_{g.ports[port].files - 1:03d}.txt: fall {lead * MAC_PS // 10} ps "
                       f"before the last beat")
        g.ctrl = ctrl_for(cases[number + 1][0]) if number + 1 < len(cases) else both
        restart_case(g, session)

    # both ports enabled
    read_indices(g, session)


@test
def test_core_reset_frame_sweep(g):
    core_reset_sweep(g, enabled=True)


@test
def test_core_reset_frame_sweep_disabled(g):
    core_reset_sweep(g, enabled=False)


# Leads of the core reset's fall before the edge that takes a frame's first
# beat, in tenths of a MAC cycle, from a first beat one cycle before the fall
# to one four cycles after it. Each edge keeps a twentieth of a cycle clear.
START_LEADS = [tenths for tenths in range(-10, 41) if tenths % 10]


@test
def test_core_reset_frame_start(g):
    clean_setup(g, ctrl=CTRL_P0 | CTRL_P1)
    session = g.feed.session(0, range(16), range(24))

    # one frame of four messages on an enabled port, and the core reset placed
    # against its first beat; the next case starts clean
    for port in (0, 1):
        for lead in START_LEADS:
            g.ports[port].frame([g.feed.add(session) for _ in range(4)])
            g.send()
            g.script.reset_at_start(port, lead * MAC_PS // 10, 16)
            g.notes.append(f"case p{port}_{g.ports[port].files - 1:03d}.txt: fall {lead * MAC_PS // 10} ps "
                           f"before the first beat")
            restart_case(g, session)

    read_indices(g, session)


@test
def test_core_reset_port_reset(g):
    clean_setup(g, ctrl=CTRL_P0 | CTRL_P1)
    session = g.feed.session(0, range(16), range(24))
    start = 5 * MAC_PS // 2

    def case(port, lead, held, note):
        g.script.reset_at_start(port, lead, held)
        g.notes.append(f"case p{port}_{g.ports[port].files - 1:03d}.txt: {note}")

    for number, port in enumerate(g.ports):
        # a frame that starts 2.5 MAC cycles after the fall, so that it counts
        # under DISABLED, and the port reset after its last beat while the core
        # reset of 60 cycles is still held
        port.frame([g.feed.add(session) for _ in range(4)])
        port.reset_after(1, 4)
        g.send()
        case(number, start, 60, "port reset after a frame that started during the core reset, "
                                "which is still held")
        restart_case(g, session)

        # the same with a frame that started half a MAC cycle before the fall
        port.frame([g.feed.add(session) for _ in range(4)])
        port.reset_after(1, 4)
        g.send()
        case(number, -MAC_PS // 2, 60, "port reset after a frame in progress at the core reset, "
                                       "which is still held")
        restart_case(g, session)

        # a short frame that ends during a core reset of 24 cycles, a long one
        # behind it, and the port reset a quarter to one and a quarter MAC
        # cycles after the release, inside the long frame
        port.frame([g.feed.add(session)])
        port.frame([g.feed.add(session) for _ in range(4)])
        g.send()
        case(number, start, 24, "port reset within two MAC cycles after the release of the core reset")
        g.script.reset(f"p{number}", 4)
        restart_case(g, session)

        # the short frame alone, and the port reset three to four MAC cycles
        # after the release, which keeps its count
        port.frame([g.feed.add(session)])
        g.send()
        case(number, start, 24, "port reset three MAC cycles after the release of the core reset")
        g.wait(4)
        g.script.reset(f"p{number}", 4)
        restart_case(g, session)

    # the message index of each port restarts at its last reset
    read_indices(g, session)


@test
def test_power_up(g):
    """Run from a random start state after a short power-on reset."""
    g.wait(500)
    for addr in COUNTERS:
        g.script.read(addr)
    g.script.poll(STATUS, STATUS_INIT_DONE, STATUS_INIT_DONE)
    g.script.counters()


# the events of a key that can follow its add, and the symbol resynchronized
# between them: the key's own, another with an order, one without and one out
# of range
KEY_FOLLOWERS = (PARTIAL, CANCEL, EXECUTE, REPLACE, ADD)
KEY_RESYNCS = ("own", "other", "empty", "range")


@test
def test_resync_order_key(g):
    g.setup()
    feed = g.feed
    port = g.ports[0]
    participant, symbol, other, empty = 9, 2, 3, 40
    session = feed.session(5, (symbol, other), (participant,))
    mid = Feed.mid(symbol)
    targets = {"own": symbol, "other": other, "empty": empty, "range": g.size["symbols"]}
    first = True
    for resync in KEY_RESYNCS:
        for kind in KEY_FOLLOWERS:
            # each case starts from a core reset, so that its add is the first
            if not first:
                g.script.reset("core", 20)
                clean_setup_again(g)
                session.orders.clear()
            first = False

            add = feed.add(session, participant, symbol, BID, mid - 5, 100)
            key = add.order_id
            msgs = [add]
            if resync == "other":
                msgs.append(feed.add(session, participant, other, ASK, Feed.mid(other) + 5, 60))
            port.frame(msgs, gap=60)
            g.drain()
            g.script.symbol_resync(targets[resync])
            if targets[resync] < g.size["symbols"]:
                feed.forget_symbol(targets[resync])

            # the event is made by hand, because the feed forgets a stale order
            follower = Msg(kind, session.number, 0, participant, symbol, BID, key)
            if kind in (PARTIAL, EXECUTE):
                follower.qty = 30
            elif kind == REPLACE:
                follower.price, follower.qty = mid - 3, 80
            elif kind == ADD:
                follower.price, follower.qty = mid - 5, 100
            port.frame([feed.sequence(session, follower)], gap=60)
            g.drain()
            g.read_orders(session, (key,))
            for number in (symbol, other):
                g.script.table_read(TABLE_SYMBOL, number)
            g.script.counters()


def hot_lanes(g, burst):
    """Both ports with statistics on, six background sessions each and two
    sessions of a hot half of the last quarter of the participants, whose
    bursts of burst messages raise the rate class."""
    g.speed = 8
    g.setup(ctrl=CTRL_P0 | CTRL_P1 | CTRL_PANE_STATS | CTRL_HEAVY_STATS, PANE_NS=6250,
            SKEW_NS=MASK32, CLASS_ENABLE=CLASS_RATE, RATE_ON=burst - 1, RATE_OFF=8,
            TOKEN_NS=1, TOKEN_DEPTH=255, **g.seeds())
    participants = g.size["participants"]
    background = range(participants * 3 // 4)
    hot = list(range(participants * 3 // 4, participants))
    half = len(hot) // 2
    lanes = []
    for port in (0, 1):
        sessions = [g.feed.session(8 * port + number, range(g.size["symbols"]), background)
                    for number in range(6)]
        hot_sessions = [g.feed.session(8 * port + number, range(g.size["symbols"]),
                                       hot[half * port:half * (port + 1)])
                        for number in (6, 7)]
        lanes.append((sessions, hot_sessions, hot[half * port:half * (port + 1)]))
    return hot, lanes


def clean_setup_again(g):
    script = g.script
    script.poll(STATUS, STATUS_INIT_DONE, STATUS_INIT_DONE)
    for port, address in enumerate(ADDRESSES):
        base = PORT_BASE[port]
        mac = wire.mac_value(address.mac)
        script.write(base + 0x0, mac >> 32)
        script.write(base + 0x4, mac & MASK32)
        script.write(base + 0x8, wire.ip_value(address.ip))
        script.write(base + 0xC, address.udp)
    for name, (addr, default) in CONFIG.items():
        if g.config[name] != default:
            script.write(addr, g.config[name])
    script.commit()
    script.write(IRQ_ENABLE, 0x7F)
    g.set_ctrl(g.ctrl)


def hot_frames(g, port, frames, sessions, hot_sessions, hot_pool, burst, every=1, phase=0):
    """Packed frames of background events in which a hot participant's burst of
    messages ends at a different position of every chosen frame."""
    size = wire.MAX_MESSAGES
    plan = [[None] * size for _ in range(frames)]
    for number in range(0, frames, every):
        position = (17 * number + 23 * port + phase) % size
        participant = hot_pool[(number // every) % len(hot_pool)]
        session = hot_sessions[number % len(hot_sessions)]
        free = [(number, index) for index in range(position)]
        if number > 0:
            free += [(number - 1, index) for index in range(size)
                     if plan[number - 1][index] is None]
        if len(free) < burst - 1:
            continue
        slots = sorted(g.rng.sample(free, burst - 1)) + [(number, position)]
        for frame, index in slots:
            plan[frame][index] = (session, participant)
    for number in range(frames):
        msgs = []
        for entry in plan[number]:
            if entry is None:
                msgs.append(g.feed.event(g.rng.choice(sessions), limit=120))
            else:
                session, participant = entry
                msgs.append(g.feed.add(session, participant=participant))
        g.ports[port].frame(msgs, **g.headers(len(msgs)))


@test
def test_line_rate(g, frames=60):
    g.speed = 32
    g.tagged = 0.5
    g.setup(PANE_NS=6250, SKEW_NS=0x04000000, CLASS_ENABLE=CLASS_RATE, RATE_ON=12, RATE_OFF=6,
            TOKEN_NS=1, TOKEN_DEPTH=255, **g.seeds())
    participants = g.size["participants"]
    background = range(participants * 3 // 4)
    hot = list(range(participants * 3 // 4, participants))
    half = len(hot) // 2
    for port in (0, 1):
        sessions = [g.feed.session(8 * port + number, range(g.size["symbols"]), background)
                    for number in range(6)]
        hot_sessions = [g.feed.session(8 * port + number, range(g.size["symbols"]),
                                       hot[half * port:half * (port + 1)])
                        for number in (6, 7)]
        hot_frames(g, port, frames, sessions, hot_sessions, hot[half * port:half * (port + 1)],
                   RATE_BURST)
    g.drain()
    g.read_state(sessions=range(16), symbols=range(0, g.size["symbols"], 8),
                 participants=hot[:8], alerts=hot[:8], orders=4, levels=False)


RATE_BURST = 13


@test
def test_backpressure(g):
    burst = 21
    hot, lanes = hot_lanes(g, burst)

    def phase(frames, every, shift):
        for port, (sessions, hot_sessions, pool) in enumerate(lanes):
            hot_frames(g, port, frames, sessions, hot_sessions, pool, burst, every, shift)
        g.send()

    # statistics at every pane behind a slow sink
    g.script.backpressure(25)
    phase(24, 2, 0)
    g.drain()

    # several panes a frame, so statistics outrun the sink and are dropped
    g.set_speed(64)
    g.script.backpressure(40)
    phase(16, 2, 5)
    g.drain()

    # a stalled sink, where alerts back up and are dropped
    g.set_speed(8)
    g.script.backpressure(100)
    phase(8, 1, 11)
    g.wait(8000)
    g.script.backpressure(0)
    g.drain()
    g.read_state(sessions=range(16), participants=hot[::4], alerts=hot[::4], orders=0,
                 levels=False, heavy=True)


@test
def test_reconfig(g):
    g.speed = 4
    clean_setup(g, PANE_NS=12_500, CLASS_ENABLE=CLASS_RATE | CLASS_CANCEL, RATE_ON=30,
                RATE_OFF=10, FLEETING_NS=1000, AWAY_TICKS=5)
    sessions = [g.feed.session(number, range(16), range(24)) for number in range(8)]
    participants = range(24)

    def traffic(count):
        g.stream(0, sessions[:4], count, limit=100)
        g.stream(1, sessions[4:], count, limit=100)
        g.drain()

    traffic(400)
    g.read_active()

    # thresholds, lifetime, distance and classes, and a second commit while the first waits
    g.configure(RATE_ON=20, RATE_OFF=5, FLEETING_NS=5000, AWAY_TICKS=20, CLASS_ENABLE=CLASS_ALL,
                FLEET_ON=4, FLEET_OFF=1)
    g.script.write(COMMIT, 1)
    g.script.write(COMMIT, 1)
    g.script.read(STATUS)
    g.configure(RATE_ON=999)
    g.read_active()
    traffic(400)
    g.script.applied()
    g.read_active()
    g.read_state(participants=participants, alerts=participants, levels=False, heavy=True)

    # window length, key mode and seeds
    g.configure(PANE_NS=25_000, KEY_MODE=1, **g.seeds())
    g.script.write(COMMIT, 1)
    traffic(400)
    g.script.applied()
    g.read_active()
    keys = [(participant << 16) | session for participant in (1, 9, 17) for session in (0, 5)]
    g.read_state(sessions=range(8), symbols=range(16), participants=participants,
                 alerts=participants, sketch_keys=keys, heavy=True)


@test
def test_seed_switch(g):
    g.speed = 8
    clean_setup(g, CLASS_ENABLE=CLASS_PAIR, PAIR_ON=30, PAIR_OFF=12)
    sessions = [g.feed.session(number, range(4), range(6)) for number in range(4)]
    keys = [(participant << 16) | symbol for participant in range(6) for symbol in range(4)]

    def traffic(count):
        g.stream(0, sessions[:2], count, limit=60)
        g.stream(1, sessions[2:], count, limit=60)
        g.drain()

    traffic(500)
    g.read_state(participants=range(6), sketch_keys=keys[:8], orders=0, levels=False)
    g.configure(**g.seeds())
    g.script.write(COMMIT, 1)
    traffic(300)
    g.script.applied()
    g.read_state(participants=range(6), alerts=range(6), sketch_keys=keys[:8], orders=0,
                 levels=False)
    g.jump(16 * 6250)
    traffic(300)
    g.read_state(sessions=range(4), symbols=range(4), participants=range(6),
                 alerts=[(participant, symbol) for participant in range(6) for symbol in range(4)],
                 sketch_keys=keys)


@test
def test_crossed(g):
    clean_setup(g, CROSS_GRACE_NS=2000, CLASS_ENABLE=CLASS_RATE, RATE_ON=3, RATE_OFF=1)
    feed = g.feed
    port = g.ports[0]
    session = feed.session(30, (40,), (1, 2, 3))
    bid = feed.add(session, 1, 40, BID, 1000, 10)
    port.frame([bid, feed.add(session, 2, 40, ASK, 1010, 10)], gap=200)

    # the cancel of the best bid is lost, so the next ask crosses a stale bid
    port.frame([feed.cancel(session, bid.order_id)], fault="ip_checksum", gap=200)
    port.frame([feed.add(session, 3, 40, ASK, 995, 10)], gap=2000)
    port.frame([feed.add(session, 1, 40, BID, 990, 10), feed.add(session, 1, 40, BID, 989, 10),
                feed.add(session, 1, 40, BID, 988, 10), feed.add(session, 1, 40, BID, 987, 10)])
    g.drain()
    g.script.table_read(TABLE_SYMBOL, 40)
    for price in (1000, 990, 995):
        g.script.table_read(TABLE_LEVEL, 40, (BID, price))
    g.script.table_read(TABLE_LEVEL, 40, (ASK, 995))
    g.script.symbol_resync(40)
    g.script.session_resync(30)
    feed.forget_symbol(40)
    feed.skip(session, 3)
    port.frame([feed.add(session, 2, 40, BID, 1001, 5), feed.add(session, 2, 40, ASK, 1003, 5)])
    g.drain()

    # a crossing on one port healed by a cancel on the other within the grace
    left = feed.session(31, (41,), (4,))
    right = feed.session(32, (41,), (5,))
    resting = feed.add(left, 4, 41, BID, 2000, 10)
    g.ports[0].frame([resting], gap=100)
    g.drain()
    crossing = feed.add(right, 5, 41, ASK, 1995, 10)
    cancel = feed.cancel(left, resting.order_id)
    crossing.timestamp = g.stamp(g.ports[1].position)
    cancel.timestamp = crossing.timestamp + 500
    # the crossing must reach the merge first, whatever the ports' relative
    # timing, so the cancel waits for it
    g.ports[1].frame([crossing])
    g.drain()
    g.ports[0].frame([cancel])
    g.drain()
    g.ports[0].frame([feed.add(left, 4, 41, BID, 1990, 10)])
    g.drain()
    g.read_state(sessions=(30, 31, 32), symbols=(40, 41), participants=range(1, 6),
                 alerts=range(1, 6))


def read_overflow(g, symbol, side, count):
    """Overflow entries of one side, and the first empty one."""
    for entry in range(min(count + 1, 32)):
        g.script.table_read(TABLE_OVERFLOW, symbol, (side, entry))


@test
def test_replace_window(g):
    clean_setup(g)
    feed = g.feed
    port = g.ports[0]
    session = feed.session(40, (50, 51, 52, 53, 54, 55), (1, 2, 3, 4))
    asks = [feed.add(session, 1, 50, ASK, 20_000 + tick, 10) for tick in range(4)]
    bids = [feed.add(session, 2, 50, BID, 10_000 + tick, 10) for tick in range(10)]
    port.frame(asks + bids)
    g.drain()

    # replaces beyond the window on both sides
    port.frame([feed.replace(session, bids[0].order_id, 10_300, 10),
                feed.replace(session, asks[0].order_id, 20_400, 10)])
    g.drain()
    read_overflow(g, 50, BID, 9)
    read_overflow(g, 50, ASK, 1)
    port.frame([feed.replace(session, bids[1].order_id, 9_600, 10)])
    g.drain()

    # far levels until the overflow is full
    far = [feed.add(session, 3, 50, BID, 9_000 - 10 * step, 5) for step in range(30)]
    port.frame(far[:15])
    port.frame(far[15:])
    g.drain()
    read_overflow(g, 50, BID, 32)

    # a moving touch: the window follows the best bid up and back down
    climb = [feed.add(session, 4, 51, BID, 5_000 + 60 * step, 5) for step in range(12)]
    port.frame(climb[:6], gap=50)
    port.frame(climb[6:], gap=50)
    g.drain()
    read_overflow(g, 51, BID, 8)
    port.frame([feed.cancel(session, msg.order_id) for msg in climb[-5:]])
    g.drain()
    read_overflow(g, 51, BID, 4)

    # replaces fill the bid overflow of symbol 52 to 32 levels, one more finds
    # it full, and a far order comes back into the window
    touch = feed.add(session, 2, 52, BID, 30_000, 10)
    offers = [feed.add(session, 1, 52, ASK, 30_100 + tick, 10) for tick in range(2)]
    port.frame([touch] + offers)
    g.drain()
    near = [feed.add(session, 2, 52, BID, 29_990 - tick, 10) for tick in range(34)]
    port.frame(near)
    g.drain()
    port.frame([feed.replace(session, near[step].order_id, 20_000 - 10 * step, 10)
                for step in range(32)])
    g.drain()
    read_overflow(g, 52, BID, 32)
    port.frame([feed.replace(session, near[32].order_id, 19_000, 10)])
    g.drain()
    g.script.counters()
    port.frame([feed.replace(session, near[0].order_id, 29_995, 10),
                feed.replace(session, offers[0].order_id, 31_000, 10)])
    g.drain()
    read_overflow(g, 52, BID, 31)
    read_overflow(g, 52, ASK, 1)
    port.frame([feed.replace(session, offers[0].order_id, 30_105, 10)])
    g.drain()
    read_overflow(g, 52, ASK, 0)

    # a far add that meets a move of the window: placed only while the move has
    # brought the new touch in and not yet taken 59,850 out, so the outcome is
    # read back before anything else happens on the side
    base = [feed.add(session, 2, 53, BID, 60_000, 10), feed.add(session, 2, 53, BID, 59_850, 10)]
    port.frame(base)
    g.drain()
    port.frame([feed.add(session, 3, 53, BID, 50_000 - step, 1) for step in range(31)])
    g.drain()
    port.frame([feed.add(session, 2, 53, BID, 60_100, 10), feed.add(session, 3, 53, BID, 49_000, 1)])
    g.drain()
    g.script.counters()
    read_overflow(g, 53, BID, 32)

    # a touch 32 ticks up leaves the window, 33 ticks moves it
    port.frame([feed.add(session, 2, 54, BID, 70_000, 10), feed.add(session, 1, 54, ASK, 70_200, 10)])
    g.drain()
    for price in (70_032, 70_033):
        port.frame([feed.add(session, 2, 54, BID, price, 10)])
        g.drain()
        read_overflow(g, 54, BID, 0)

    # with the overflow full, a move stops short at a level it cannot take out,
    # and starts again once a cancel makes room
    port.frame([feed.add(session, 2, 55, BID, 80_000, 10), feed.add(session, 2, 55, BID, 79_820, 10)])
    g.drain()
    far = [feed.add(session, 3, 55, BID, 70_000 - step, 1) for step in range(32)]
    port.frame(far)
    g.drain()
    port.frame([feed.add(session, 2, 55, BID, 80_050, 10)])
    g.drain()
    read_overflow(g, 55, BID, 0)
    port.frame([feed.cancel(session, far[0].order_id)])
    g.drain()
    read_overflow(g, 55, BID, 1)

    levels = sorted({(order.symbol, order.side, order.price)
                     for order in session.orders.values()})
    levels += [(50, BID, 10_000), (50, BID, 10_001), (51, BID, 5_000 + 60 * 11),
               (52, BID, 29_958), (52, BID, 20_000)]
    for symbol, side, price in levels:
        g.script.table_read(TABLE_LEVEL, symbol, (side, price))
    g.read_state(sessions=(40,), symbols=(50, 51, 52, 53, 54, 55), participants=range(1, 5), orders=64,
                 levels=False)


def pair_alert_setup(g):
    """Pair alerts alone: every pair key alerts on its third counted event and
    stays set, and the rate limit never holds an alert back."""
    g.setup(PANE_NS=1_000_000, SKEW_NS=50_000_000, CROSS_GRACE_NS=2000, CLASS_ENABLE=CLASS_PAIR,
            PAIR_ON=2, PAIR_OFF=0, TOKEN_NS=1, TOKEN_DEPTH=255, **g.seeds())


@test
def test_suspect(g):
    pair_alert_setup(g)
    feed = g.feed
    port = g.ports[0]
    script = g.script
    watcher, other = 9, 10
    causes = ("dup_order", "field_mismatch", "over_resting", "table_full", "overflow_full",
              "agg_overflow", "crossed")
    suspect = {cause: 20 + number for number, cause in enumerate(causes)}
    clean = {cause: 30 + number for number, cause in enumerate(causes)}
    healed = 27
    live = feed.session(1, range(20, 41), (watcher, other))
    sessions = [live if number == 1 else feed.session(number, (40,), (other,))
                for number in range(SESSIONS)]

    # table full while no other order is live: 80 orders of one closed bucket
    # group, then one more of the group, which is certain to be refused
    first, second = twin_keys(g.rng, g.size["bucket_bits"])
    group = [feed.add(sessions[number], other, 40, BID, 4_000, 1, order_id=first ^ (number << 26))
             for number in range(SESSIONS)]
    group += [feed.add(sessions[number], other, 40, BID, 4_000, 1, order_id=second ^ (number << 26))
              for number in range(16)]
    port.frame(group[:40])
    port.frame(group[40:])
    g.drain()
    refused = feed.add(sessions[16], watcher, suspect["table_full"], BID, 4_000, 1,
                       order_id=second ^ (16 << 26))
    del sessions[16].orders[refused.order_id]
    port.frame([refused])
    g.drain()
    script.counters()
    cancels = [feed.cancel(sessions[msg.session], msg.order_id) for msg in group]
    port.frame(cancels[:40])
    port.frame(cancels[40:])
    g.drain()

    # the other causes, each on a symbol of its own
    symbol = suspect["dup_order"]
    held = feed.add(live, other, symbol, BID, 5_000, 10)
    twice = feed.sequence(live, Msg(ADD, 1, 0, other, symbol, BID, held.order_id, 5_001, 10))
    symbol = suspect["field_mismatch"]
    kept = feed.add(live, other, symbol, BID, 5_000, 10)
    wrong = feed.sequence(live, Msg(CANCEL, 1, 0, other, symbol, ASK, kept.order_id))
    symbol = suspect["over_resting"]
    resting = feed.add(live, other, symbol, ASK, 5_100, 10)
    over = feed.sequence(live, Msg(EXECUTE, 1, 0, other, symbol, ASK, resting.order_id, qty=11))
    symbol = suspect["agg_overflow"]
    heavy = [feed.add(live, other, symbol, BID, 7_000, qty) for qty in (0xFFFF0000, 0x20000)]
    symbol = suspect["overflow_full"]
    touch = feed.add(live, other, symbol, BID, 50_000, 10)
    symbol = suspect["crossed"]
    crossing = [feed.add(live, other, symbol, BID, 1_000, 10), feed.add(live, other, symbol, ASK, 1_010, 10)]
    crossing += [feed.add(live, other, healed, BID, 1_000, 10), feed.add(live, other, healed, ASK, 1_010, 10)]
    port.frame([held, twice, kept, wrong, resting, over] + heavy + [touch] + crossing, gap=200)
    g.drain()
    symbol = suspect["overflow_full"]
    port.frame([feed.add(live, other, symbol, BID, 40_000 - 2 * step, 1) for step in range(33)])
    crossing = feed.add(live, other, suspect["crossed"], ASK, 995, 10)
    late = feed.add(live, other, healed, ASK, 995, 10)
    port.frame([crossing, late], gap=3000)
    g.drain()
    script.counters()

    # a crossing past the grace that the next operation heals leaves its symbol healthy
    port.frame([feed.cancel(live, late.order_id)])
    g.drain()

    # the watcher reaches the pair threshold on every suspect symbol and on a
    # clean one for each: only the clean ones alert
    price = {"overflow_full": 49_990, "crossed": 990}
    watched = []
    for cause in causes:
        watched += [feed.add(live, watcher, suspect[cause], BID, price.get(cause, 3_000) - step, 1)
                    for step in range(3)]
        watched += [feed.add(live, watcher, clean[cause], BID, 3_000 - step, 1) for step in range(3)]
    port.frame(watched)
    g.drain()
    script.counters()
    for cause in causes:
        script.table_read(TABLE_SYMBOL, suspect[cause])

    watched = [feed.add(live, watcher, healed, BID, 990 - step, 1) for step in range(3)]
    port.frame(watched)
    g.drain()

    # resynchronized, each symbol alerts on the watcher's next event
    for cause in causes:
        script.symbol_resync(suspect[cause])
        feed.forget_symbol(suspect[cause])
    port.frame([feed.add(live, watcher, suspect[cause], BID, 3_000, 1) for cause in causes])
    g.drain()
    symbols = sorted(suspect.values()) + [healed] + sorted(clean.values())
    g.read_state(sessions=(1, 16), symbols=symbols, participants=(watcher, other),
                 alerts=[(watcher, symbol) for symbol in symbols])


@test
def test_level_subtract(g):
    g.setup(PANE_NS=1_000_000, SKEW_NS=50_000_000)
    feed = g.feed
    script = g.script
    trader = 9
    session = feed.session(1, range(40, 51), (trader,))
    half = 1 << 31

    def case(symbol, side, price, msgs):
        g.ports[0].frame(msgs)
        g.drain()
        script.counters()
        script.table_read(TABLE_SYMBOL, symbol)
        script.table_read(TABLE_LEVEL, symbol, (side, price))
        script.write(IRQ_STATUS, 1)

    def add(symbol, side, price, qty):
        return feed.add(session, trader, symbol, side, price, qty)

    # each operation lowers a level by a quantity whose sum with the level
    # carries out of 32 bits, at prices inside the window
    symbol = 40
    for side, price, moved in ((BID, 150, 140), (ASK, 90, 95)):
        order = add(symbol, side, price, half)
        case(symbol, side, price, [order, feed.cancel(session, order.order_id)])
        symbol += 1
        order = add(symbol, side, price, half)
        case(symbol, side, price, [order, feed.execute(session, order.order_id, half)])
        symbol += 1
        order = add(symbol, side, price, half)
        case(symbol, side, price, [order, feed.replace(session, order.order_id, moved, half)])
        script.table_read(TABLE_LEVEL, symbol, (side, moved))
        symbol += 1
        order = add(symbol, side, price, 0xFFFFFFF0)
        case(symbol, side, price, [order, feed.partial(session, order.order_id, 0x10)])
        symbol += 1
        first = add(symbol, side, price, 0x7FFFFFFF)
        second = add(symbol, side, price, 0x40000001)
        case(symbol, side, price, [first, second, feed.cancel(session, second.order_id)])
        symbol += 1

    # a real overflow on the last symbol
    case(symbol, BID, 150, [add(symbol, BID, 150, qty) for qty in (MASK32, 1)])
    g.read_state(symbols=range(40, 51), orders=0, levels=False)
    g.notes.append("target counter_AGG_OVERFLOW 1")
    g.notes.append("target counter_SUSPECT_SYMBOLS 1")


@test
def test_resync_replay(g):
    pair_alert_setup(g)
    feed = g.feed
    port = g.ports[0]
    script = g.script
    trader = 3
    session = feed.session(5, (10, 11), (trader,))
    opening = [feed.add(session, trader, symbol, BID, 2_000 + step, 5)
               for symbol in (10, 11) for step in range(2)]
    port.frame(opening)
    g.drain()
    script.session_resync(5)
    for symbol in (10, 11):
        script.symbol_resync(symbol)
        feed.forget_symbol(symbol)
    script.table_read(TABLE_SESSION, 5)

    # a retransmission of the first add reaches the session before any live message
    port.frame([opening[0].copy(retrans=True)], gap=100)
    g.drain()
    script.table_read(TABLE_SESSION, 5)
    port.frame([feed.add(session, trader, symbol, BID, 2_010 + step, 5)
                for symbol in (10, 11) for step in range(2)])
    g.drain()
    g.read_state(sessions=(5,), symbols=(10, 11), participants=(trader,),
                 alerts=[(trader, 10), (trader, 11)])


@test
def test_resync_loss(g):
    pair_alert_setup(g)
    feed = g.feed
    port = g.ports[0]
    script = g.script
    trader = 4
    session = feed.session(6, (12, 13), (trader,))
    port.frame([feed.add(session, trader, symbol, BID, 2_000, 5) for symbol in (12, 13)], gap=100)
    port.frame([feed.add(session, trader, 12, BID, 2_001, 5)], fault="ip_checksum", gap=100)
    g.drain()

    # resynchronized in sequence, with the loss unseen: its symbols stay quarantined
    script.session_resync(6)
    for symbol in (12, 13):
        script.table_read(TABLE_SYMBOL, symbol)
    port.frame([feed.add(session, trader, symbol, BID, 2_002 + step, 5)
                for symbol in (12, 13) for step in range(3)])
    g.drain()
    script.counters()
    script.symbol_resync(12)
    feed.forget_symbol(12)
    port.frame([feed.add(session, trader, symbol, BID, 2_010, 5) for symbol in (12, 13)])
    g.drain()
    g.read_state(sessions=(6,), symbols=(12, 13), participants=(trader,),
                 alerts=[(trader, 12), (trader, 13)])


def lagging_pair(g, frames, lag_frames, gap, lost=None, before=(), keep=0):
    """The same frames on both ports, port 1 starting lag_frames frames behind
    port 0 and after the frames before. Port 1 holds back its last keep frames,
    which are returned with the length of port 0's share in MAC cycles."""
    lead, late = g.ports
    begin = lead.position
    for index, msgs in enumerate(frames):
        lead.frame(msgs, gap=gap, fault="ip_checksum" if index == lost else None)
    length = lead.position - begin
    late.position = max(late.position, begin)
    for msgs in before:
        late.frame(msgs, gap=gap)
    late.idle(length * lag_frames // len(frames))
    for index, msgs in enumerate(frames[:len(frames) - keep]):
        late.frame(msgs, gap=gap, fault="ip_checksum" if index == lost else None)
    g.send()
    return length, frames[len(frames) - keep:]


@test
def test_resync_inflight(g):
    clean_setup(g, RATE_ON=5, RATE_OFF=2)
    feed = g.feed
    script = g.script

    # restart at the next number while the lagging port still carries copies
    session = feed.session(40, range(6), range(8))
    length, held = lagging_pair(g, copies(g, [session], 12, 3), 5, 40, keep=2)
    script.wait(length * MAC_PS // CORE_PS + 150)
    start = session.seq
    script.session_resync(40, start)

    # two copies held back arrive after the command whatever the timing
    lagging_pair(g, copies(g, [session], 10, 3), 1, 40, before=held)
    g.drain()
    g.notes.append(f"session 40 restarted at {start:08x}")
    script.table_read(TABLE_SESSION, 40)
    script.counters()

    # a loss on both ports leaves the session gap-open, and it restarts at a later number
    session = feed.session(41, range(8, 14), range(8, 16))
    lagging_pair(g, copies(g, [session], 8, 3), 2, 40, lost=3)
    g.drain()
    script.table_read(TABLE_SESSION, 41)
    for symbol in session.symbols:
        script.symbol_resync(symbol)
        feed.forget_symbol(symbol)
    feed.skip(session, 3)
    script.session_resync(41, session.seq)
    script.table_read(TABLE_SESSION, 41)
    for symbol in session.symbols:
        script.table_read(TABLE_SYMBOL, symbol)
    lagging_pair(g, copies(g, [session], 8, 3), 2, 40)
    g.drain()

    # without the flag, on one port, after a read that leaves bit 0 of the flag word set
    session = feed.session(42, range(16, 22), range(16, 24))
    g.stream(0, [session], 30, per_frame=(3, 8), limit=40)
    g.drain()
    script.table_read(TABLE_ORDER, 0, (1, 41))
    script.session_resync(42)
    script.table_read(TABLE_SESSION, 42)
    feed.skip(session, 1000)
    g.stream(0, [session], 30, per_frame=(3, 8), limit=40)
    g.drain()
    g.read_state(sessions=(40, 41, 42), symbols=range(24), participants=range(24),
                 alerts=range(24))


def bucket_tuple(key, bits):
    return tuple(((key * WAY_MULTIPLIERS[way]) & MASK32) >> (32 - bits) for way in range(WAYS))


def twin_keys(rng, bits):
    """Two 32-bit order keys with the same bucket in every way. Keys k and k + d
    share a bucket in way w when d * A_w mod 2^32 is small, so d is searched among
    the values that way 0 moves by less than a bucket."""
    span = 1 << (32 - bits)
    inverse = pow(WAY_MULTIPLIERS[0], -1, 1 << 32)
    small = np.arange(-span + 1, span, dtype=np.int64).astype(np.uint64)
    steps = (small * np.uint64(inverse)) & np.uint64(MASK32)
    usable = steps != 0
    for multiplier in WAY_MULTIPLIERS[1:]:
        moved = ((steps * np.uint64(multiplier)) & np.uint64(MASK32)).astype(np.int64)
        moved = np.where(moved >= 1 << 31, moved - (1 << 32), moved)
        usable &= np.abs(moved) < span
    candidates = sorted(int(step) for step in steps[usable])
    if not candidates:
        raise SystemExit(f"no two keys share all four buckets at {bits} bucket bits")
    while True:
        first = rng.getrandbits(32)
        for step in candidates:
            second = (first + step) & MASK32
            if bucket_tuple(first, bits) == bucket_tuple(second, bits):
                return first, second


@test
def test_stash(g):
    clean_setup(g)
    bits = g.size["bucket_bits"]
    feed = g.feed
    script = g.script

    # order (s, k XOR s << 26) has key k in every session, and the two keys share
    # their four buckets, so up to 128 orders form one closed group
    first, second = twin_keys(g.rng, bits)
    group = bucket_tuple(first, bits)
    other = g.rng.getrandbits(32)
    while any(a == b for a, b in zip(bucket_tuple(other, bits), group)):
        other = g.rng.getrandbits(32)
    sessions = [feed.session(number, (10, 11, 12), range(1, 9)) for number in range(SESSIONS)]
    g.notes.append(f"keys {first:08x} and {second:08x} share buckets {group}, key {other:08x} none")

    def adds(key, symbol, numbers):
        return [feed.add(sessions[number], symbol=symbol, side=BID, order_id=key ^ (number << 26))
                for number in numbers]

    def settle():
        g.drain()
        script.counters()

    # 80 orders fill the group's 16 entries and the stash; the next 8 are refused
    # and an order of other buckets is still placed
    g.ports[0].frame(adds(first, 10, range(32)))
    g.ports[0].frame(adds(first, 10, range(32, 64)))
    g.drain()
    placed = adds(second, 11, range(16))
    refused = adds(second, 11, range(16, 19))
    lone = feed.add(sessions[0], symbol=12, side=ASK, order_id=other)
    refused += adds(second, 11, range(19, 24))
    g.ports[1].frame(placed + refused[:3] + [lone] + refused[3:])
    for msg in refused:
        del sessions[msg.session].orders[msg.order_id]
    settle()

    # 8 cancels make room for 8 adds; the last of them meets 80 live orders in
    # all, where the design may refuse it, so it is read alone, and the add after
    # it closes the group again
    script.write(IRQ_STATUS, 0x09)
    g.ports[0].frame([feed.cancel(sessions[number], first ^ (number << 26)) for number in range(8)])
    settle()
    g.ports[1].frame(adds(second, 11, range(16, 23)))
    settle()
    for number in (23, 24):
        g.ports[1].frame(adds(second, 11, (number,)))
        settle()

    # a symbol resynchronization leaves the group's orders on symbol 10 stale and
    # their entries free, so 17 adds fit again, a cancel of a stale order is
    # refused as stale, and stale keys can be added anew
    script.symbol_resync(10)
    g.ports[1].frame(adds(second, 11, range(25, 42)))
    settle()
    stale = feed.cancel(sessions[8], first ^ (8 << 26))
    feed.forget_symbol(10)
    g.ports[0].frame([stale] + adds(first, 10, range(8, 12)))
    settle()

    for number in range(SESSIONS):
        script.table_read(TABLE_ORDER, 0, (first ^ (number << 26), number))
        script.table_read(TABLE_ORDER, 0, (second ^ (number << 26), number))
    script.table_read(TABLE_ORDER, 0, (other, 0))
    g.read_state(sessions=range(0, SESSIONS, 9), symbols=(10, 11, 12), participants=range(1, 9),
                 orders=0)


@test
def test_pane_expiry(g):
    pane = 6250
    clean_setup(g, PANE_NS=pane, SKEW_NS=MASK32, CLASS_ENABLE=CLASS_RATE | CLASS_CANCEL,
                RATE_ON=4, RATE_OFF=1)
    feed = g.feed
    port = g.ports[0]
    hot = 5
    session = feed.session(2, (1, 2), (hot,))
    filler = feed.session(3, (3,), (6, 7, 8))
    start = T0 + 1000

    def one(msg, stamp, gap=40):
        msg.timestamp = stamp
        port.frame([msg], gap=gap)

    def fill(first, last, base):
        for number in range(first, last + 1):
            one(feed.event(filler, limit=20), base + number * pane + 100)

    # adds in pane 0 and a cancel whose own timestamp expires pane 0
    one(feed.add(filler), start)
    orders = []
    for offset in range(5):
        msg = feed.add(session, hot, 1, BID, feed.mid(1) - 3, 10)
        orders.append(msg.order_id)
        one(msg, start + 200 + offset)
    fill(1, 15, start)
    one(feed.cancel(session, orders.pop()), start + 16 * pane + 10)
    one(feed.cancel(session, orders.pop()), start + 16 * pane + 20, gap=0)
    g.drain()
    g.script.table_read(TABLE_PARTICIPANT, hot)

    # a jump of thirteen panes by the participant's own partial cancel
    base = start + 17 * pane
    for offset in range(3):
        msg = feed.add(session, hot, 2, ASK, feed.mid(2) + 3, 10)
        orders.append(msg.order_id)
        one(msg, base + offset)
    fill(1, 3, base)
    one(feed.partial(session, orders[-1], 4), base + 16 * pane + 5)
    g.drain()
    g.script.table_read(TABLE_PARTICIPANT, hot)

    # a jump of sixteen panes or more restarts every window
    base = base + 40 * pane
    one(feed.cancel(session, orders.pop()), base)
    one(feed.event(filler, limit=20), base + 50, gap=0)
    one(feed.cancel(session, orders.pop()), base + pane + 1, gap=0)
    g.drain()
    g.read_state(sessions=(2, 3), symbols=(1, 2, 3), participants=(hot, 6, 7, 8),
                 alerts=(hot,), sketch_keys=((hot << 16) | 1, (hot << 16) | 2), heavy=True)


class TableEstimate:
    """A rough occupancy model of the order table, used only to report how many
    adds of a run are likely to find their four buckets full. Each add takes the
    first way with room, and a freed entry takes back a waiting stash entry."""

    def __init__(self, bits):
        self.bits = bits
        self.count = np.zeros((WAYS, 1 << bits), dtype=np.int32)
        self.where = {}
        self.stash = []
        self.full_adds = 0
        self.adds = 0

    def place(self, session, order_id):
        key = (order_id ^ (session << 26)) & MASK32
        for way, bucket in enumerate(bucket_tuple(key, self.bits)):
            if self.count[way, bucket] < ENTRIES_PER_BUCKET:
                self.count[way, bucket] += 1
                self.where[(session, order_id)] = (way, bucket)
                return True
        return False

    def add(self, session, order_id):
        self.adds += 1
        if not self.place(session, order_id):
            self.full_adds += 1
            self.stash.append((session, order_id))

    def remove(self, session, order_id):
        place = self.where.pop((session, order_id), None)
        if place is None:
            if (session, order_id) in self.stash:
                self.stash.remove((session, order_id))
            return
        self.count[place] -= 1
        for waiting in list(self.stash):
            if self.place(*waiting):
                self.stash.remove(waiting)
                break


@test
def test_throughput(g, preload_fraction=0.9, frames=100):
    g.setup(CLASS_ENABLE=0, **g.seeds())
    g.feed.random_ids = True
    entries = WAYS * ENTRIES_PER_BUCKET * g.size["buckets"]
    target = int(entries * preload_fraction)
    estimate = TableEstimate(g.size["bucket_bits"])
    size = wire.MAX_MESSAGES
    lanes = [[g.feed.session(8 * port + number, range(g.size["symbols"]),
                             range(g.size["participants"])) for number in range(8)]
             for port in (0, 1)]

    def add(port):
        session = g.rng.choice(lanes[port])
        msg = g.feed.add(session)
        estimate.add(session.number, msg.order_id)
        return msg

    def cancel(port):
        session = g.rng.choice([s for s in lanes[port] if s.orders])
        order_id = g.rng.choice(list(session.orders))
        estimate.remove(session.number, order_id)
        return g.feed.cancel(session, order_id)

    # preload to the target load at line rate
    for port in (0, 1):
        share = target // 2 + (target % 2 if port == 0 else 0)
        while share > 0:
            count = min(size, share)
            g.ports[port].frame([add(port) for _ in range(count)])
            share -= count
    g.drain()
    g.script.counters()
    preload_full = estimate.full_adds

    # steady load: every frame holds as many adds as cancels
    for _ in range(frames):
        for port in (0, 1):
            msgs = []
            for index in range(size):
                msgs.append(cancel(port) if index % 2 == 0 else add(port))
            g.ports[port].frame(msgs)
    g.drain()
    steady_adds = estimate.adds - target
    g.notes.append(f"load {target} of {entries} entries; adds finding their buckets full: "
                   f"{preload_full} of {target} in the preload, "
                   f"{estimate.full_adds - preload_full} of {steady_adds} at steady load")
    g.notes.append("target table_full 0")
    g.notes.append("target relocating_percent 10")
    g.read_state(sessions=range(16), symbols=range(0, g.size["symbols"], 4), participants=(),
                 orders=6, levels=False)


@test
def test_apb_stress(g):
    """APB at its fastest legal rate, with traffic on both ports throughout."""
    g.notes.append("target back_to_back 400")
    clean_setup(g, PANE_NS=2_000_000, SKEW_NS=50_000_000, CLASS_ENABLE=0)
    script = g.script
    rng = g.rng
    symbols = range(8)
    participants = range(16)
    sessions = [g.feed.session(number, symbols, participants) for number in range(8)]
    pane = g.config["PANE_NS"]
    shadows = [name for name in CONFIG if name not in ("PANE_NS", "SKEW_NS", "CLASS_ENABLE")]
    status_reads = (STATUS, TBL_STATUS, IRQ_STATUS)
    counter_reads = [0x400, 0x424, 0x480, 0x4A4, 0x4A8, 0x500, 0x504, 0x540, 0x544]
    unmapped = [0x002, 0x020, 0x03C, 0x060, 0x0FC, 0x11C, 0x168, 0x21C, 0x268, 0x308, 0x324,
                0x360, 0x444, 0x4AC, 0x580, 0x600, 0x7FC, 0xFFC]
    read_only = [ID, VERSION, STATUS, TBL_STATUS, TBL_RDATA, TBL_RDATA + 0x1C, 0x200, 0x264,
                 0x400, 0x480, 0x500, 0x57C]

    def live(addr):
        script.add(f"APBL {addr:03x}", 3)

    def gap():
        cycles = rng.choice((0, 0, 0, 1, 2, 3, rng.randint(4, 20)))
        if cycles:
            script.wait(cycles)

    def traffic(count):
        g.stream(0, sessions[:4], count, per_frame=(8, 46), gap=(0, 8), limit=50)
        g.stream(1, sessions[4:], count, per_frame=(8, 46), gap=(0, 8), limit=50)
        g.send()

    def write_read(addr, data):
        script.write(addr, data)
        live(addr)

    def shadow_pair():
        name = rng.choice(shadows)
        write_read(CONFIG[name][0], rng.getrandbits(32))

    def plain_pair():
        choice = rng.randrange(5)
        if choice == 0:
            write_read(IRQ_ENABLE, rng.getrandbits(32))
        elif choice == 1:
            write_read(TBL_INDEX, rng.getrandbits(32))
        elif choice == 2:
            write_read(TBL_WDATA + 4 * rng.randrange(4), rng.getrandbits(32))
        elif choice == 3:
            # traffic stays on, so the value written is the one in force
            write_read(CTRL, g.ctrl)
        else:
            # a port register while its port is enabled is refused
            write_read(PORT_BASE[rng.randrange(2)] + 4 * rng.randrange(4), rng.getrandbits(32))

    def double_write():
        first, second = (CONFIG[name][0] for name in rng.sample(shadows, 2))
        if rng.random() < 0.5:
            second = first
        script.write(first, rng.getrandbits(32))
        script.write(second, rng.getrandbits(32))
        live(first)
        live(second)

    def error_access():
        if rng.random() < 0.5:
            live(rng.choice(unmapped))
        else:
            addr = rng.choice(read_only + unmapped)
            write_read(addr, rng.getrandbits(32))

    def counters():
        for addr in rng.sample(counter_reads, rng.randint(1, 4)):
            live(addr)
            gap()

    def irq_sequence():
        write_read(IRQ_ENABLE, rng.getrandbits(7))
        live(IRQ_STATUS)
        script.write(IRQ_STATUS, rng.choice((MASK32, 1 << 6, 1 << 5, rng.getrandbits(7))))
        live(IRQ_STATUS)
        live(IRQ_ENABLE)
        script.write(IRQ_ENABLE, 0x7F)
        gap()
        live(IRQ_STATUS)

    def table_command(kind):
        if kind == "limits":
            symbol = rng.randrange(32, 64)
            low = rng.randrange(0, 1000)
            words = (low, low + rng.randrange(1, 1 << 20), rng.randrange(1, 1 << 30))
            command = (OP_WRITE, TABLE_LIMITS, symbol, words)
        elif kind == "session":
            command = (OP_READ, TABLE_SESSION, rng.randrange(8), ())
        elif kind == "participant":
            command = (OP_READ, TABLE_PARTICIPANT, rng.choice(participants), ())
        elif kind == "order":
            session = rng.choice(sessions)
            order_id = session.next_id - 1 - rng.randrange(8)
            command = (OP_READ, TABLE_ORDER, 0, (order_id & MASK32, session.number))
        else:
            command = (OP_READ, TABLE_LIMITS, rng.randrange(32, 64), ())
        op, table, index, words = command
        script.write(TBL_INDEX, index)
        for number, word in enumerate(words):
            script.write(TBL_WDATA + 4 * number, word)
        script.write(TBL_CTRL, op | (table << 4))
        live(STATUS)
        live(TBL_STATUS)
        for number in range(TABLE_WORDS.get(table, 2)):
            live(TBL_RDATA + 4 * number)
        for _ in range(rng.randint(4, 24)):
            live(rng.choice((STATUS, TBL_STATUS)))
            gap()
        script.poll(TBL_STATUS, 3, 2)
        live(TBL_STATUS)
        for number in range(TABLE_WORDS.get(table, 2)):
            live(TBL_RDATA + 4 * number)
        live(STATUS)

    def commit_cycle(reads):
        for name in rng.sample(shadows, 6):
            write_read(CONFIG[name][0], rng.getrandbits(32))
        script.write(COMMIT, 1)
        # a second commit while the first waits for its epoch is refused
        script.write(COMMIT, 1)
        live(STATUS)
        write_read(CONFIG[rng.choice(shadows)][0], rng.getrandbits(32))
        for _ in range(reads):
            live(STATUS)
            gap()
        # only a pane advance applies the commit
        g.jump(pane)
        traffic(120)
        for _ in range(reads):
            live(rng.choice((STATUS, STATUS, 0x200 + rng.choice(range(0x08, 0x68, 4)))))
            gap()
        script.poll(STATUS, STATUS_COMMIT_PENDING, 0)
        live(STATUS)
        for name in shadows:
            live(CONFIG[name][0] + ACTIVE_OFFSET)

    def quiet_checks():
        """Writes whose effect on traffic the model cannot order, made after a drain."""
        g.drain()
        script.write(COUNTER_CLEAR, 1)
        for addr in rng.sample(counter_reads, 4):
            live(addr)
        port = rng.randrange(2)
        base = PORT_BASE[port]
        values = (wire.mac_value(ADDRESSES[port].mac) >> 32, wire.mac_value(ADDRESSES[port].mac) & MASK32,
                  wire.ip_value(ADDRESSES[port].ip), ADDRESSES[port].udp)
        offset = rng.randrange(4)
        script.write(CTRL, g.ctrl & ~(1 << port))
        write_read(base + 4 * offset, values[offset])
        script.write(CTRL, g.ctrl)
        write_read(base + 4 * offset, values[offset] ^ 1)
        # a start while a symbol resynchronization waits for the scrubber is refused
        script.table(OP_SYMBOL_RESYNC, TABLE_SYMBOL, rng.randrange(32, 48))
        script.write(TBL_INDEX, rng.randrange(48, 64))
        script.write(TBL_CTRL, OP_SYMBOL_RESYNC | (TABLE_SYMBOL << 4))
        script.write(TBL_CTRL, OP_READ | (TABLE_LIMITS << 4))
        live(TBL_STATUS)
        live(STATUS)
        script.poll(TBL_STATUS, 3, 2)
        live(TBL_STATUS)
        for number in range(4):
            live(TBL_RDATA + 4 * number)

    # back-to-back pairs with traffic running
    traffic(200)
    for _ in range(40):
        rng.choice((shadow_pair, plain_pair))()
        gap()
    counters()
    for _ in range(12):
        error_access()

    commit_cycle(60)
    quiet_checks()
    traffic(150)
    for kind in ("limits", "limits-read", "session", "participant", "order"):
        table_command(kind)
    irq_sequence()
    irq_sequence()

    # random mix
    actions = (shadow_pair, plain_pair, double_write, error_access, counters, irq_sequence)
    for round_number in range(6):
        traffic(150)
        for _ in range(30):
            rng.choice(actions)()
            gap()
        table_command(rng.choice(("limits", "limits-read", "session", "participant", "order")))
        if round_number == 3:
            commit_cycle(30)

    g.drain()
    g.read_active()
    g.read_state(sessions=range(8), symbols=symbols, participants=participants, orders=8,
                 levels=False)


# spoofing and layering

QUIET_MIX = ((ADD, 45), (CANCEL, 25), (PARTIAL, 10), (REPLACE, 14), (HEARTBEAT, 6))


def pattern_setup(g, **extra):
    config = dict(PANE_NS=62_500, SKEW_NS=50_000_000, CLASS_ENABLE=CLASS_PATTERN, SPOOF_MIN=1000,
                  SPOOF_NUM=8, SPOOF_DEN=1, LAYER_LEVELS=4, LAYER_MIN=400, LAYER_TICKS=3,
                  PATTERN_NS=2_000_000, TOKEN_NS=1000, TOKEN_DEPTH=8, **g.seeds())
    config.update(extra)
    g.setup(**config)


class Clock:
    """Timestamps set by hand, ahead of the ports' own, so that episode times are exact."""

    def __init__(self, start=1_000_000):
        self.now = T0 + start

    def tick(self, nanoseconds=100):
        self.now += nanoseconds
        return self.now


def stamped(msgs, clock, step=100):
    for msg in msgs:
        msg.timestamp = clock.tick(step)
    return msgs


def near_prices(symbol, side, count, first=1):
    """Prices from the touch inward: background bids stay at mid - 1 and below,
    asks at mid + 1 and above, so these stay within a layer distance of 3."""
    mid = Feed.mid(symbol)
    return [mid - first - level if side == BID else mid + first + level for level in range(count)]


def pattern_episode(g, session, participant, symbol, trade_side, kind):
    """Messages of one spoof or layer episode in three groups: the orders, the
    trade and the pulls. The spoof pulls 1,200 of 1,500 at once against 100
    traded, and the layer pulls 150 at each of four levels against 500."""
    feed = g.feed
    pull_side = 1 - trade_side
    far = Feed.mid(symbol) + (20 if trade_side == ASK else -20)
    trade_qty, count, resting = (100, 3, 1500) if kind == "spoof" else (500, 4, 150)
    trade = feed.add(session, participant, symbol, trade_side, far, trade_qty)
    orders = [feed.add(session, participant, symbol, pull_side, price, resting)
              for price in near_prices(symbol, pull_side, count)]
    execute = feed.execute(session, trade.order_id, trade_qty)
    pulls = []
    if kind == "spoof":
        pulls.append(feed.partial(session, orders[0].order_id, 1200))
        pulls += [feed.cancel(session, order.order_id) for order in orders[1:]]
    else:
        # deepest first, and the last level moved out of the distance by a replace
        for order in reversed(orders[1:]):
            pulls.append(feed.cancel(session, order.order_id))
        away = Feed.mid(symbol) + (-60 if pull_side == BID else 60)
        pulls.append(feed.replace(session, orders[0].order_id, away, resting))
    return [trade] + orders, [execute], pulls


def packed(port, msgs, gap=60):
    for first in range(0, len(msgs), wire.MAX_MESSAGES):
        port.frame(msgs[first:first + wire.MAX_MESSAGES], gap=gap)


def read_pattern_sets(g, pairs):
    done = set()
    for participant, symbol in pairs:
        number = pattern_set(participant, symbol, g.size["pattern_bits"])
        if number in done:
            continue
        done.add(number)
        for way in range(PATTERN_WAYS):
            for side in (BID, ASK):
                g.script.table_read(TABLE_PATTERN, number, (way | (side << 8),))


def read_momentum_sets(g, pairs):
    done = set()
    for participant, symbol in pairs:
        number = pattern_set(participant, symbol, g.size["pattern_bits"])
        if number in done:
            continue
        done.add(number)
        for way in range(PATTERN_WAYS):
            for direction in (UP, DOWN):
                g.script.table_read(TABLE_MOMENTUM, number, (way | (direction << 8),))


def background(g, sessions, count):
    return [g.feed.event(g.rng.choice(sessions), QUIET_MIX, limit=60) for _ in range(count)]


@test
def test_pattern_spoof(g):
    pattern_setup(g)
    clock = Clock()
    feed = g.feed
    noise = [feed.session(40 + number, range(8, 24), range(40, 60)) for number in range(2)]
    cases = [(0, 10, 3, ASK, "spoof"), (0, 11, 4, BID, "spoof"),
             (1, 12, 5, ASK, "layer"), (1, 13, 6, BID, "layer")]
    sessions = {}
    groups = []
    for port, participant, symbol, side, kind in cases:
        session = feed.session(20 + participant, (symbol,), (participant,))
        sessions[participant] = session
        groups.append((port, pattern_episode(g, session, participant, symbol, side, kind)))
    for step in range(3):
        for port, episode in groups:
            msgs = background(g, noise[port:port + 1], 6) + list(episode[step])
            g.ports[port].frame(stamped(msgs, clock), gap=60)
        g.send()
    g.drain()
    g.read_state(sessions=[20 + case[1] for case in cases], symbols=[case[2] for case in cases],
                 participants=[case[1] for case in cases], orders=8, levels=False)
    read_pattern_sets(g, [(case[1], case[2]) for case in cases])
    g.notes.append("target pattern_alerts 4")


@test
def test_pattern_requote(g):
    pattern_setup(g)
    clock = Clock()
    feed = g.feed
    port = g.ports[0]
    maker, spoofer, other, symbol = 30, 31, 32, 9
    session = feed.session(50, (symbol,), (maker, spoofer, other))
    mid = Feed.mid(symbol)

    # the maker's ask fills, then it requotes its 500 bid a tick up 20 times at the touch
    sell = feed.add(session, maker, symbol, ASK, mid + 5, 100)
    bid = feed.add(session, maker, symbol, BID, mid - 5, 500)
    depth = [feed.add(session, other, symbol, BID, mid - 8, 100),
             feed.add(session, other, symbol, ASK, mid + 40, 100)]
    port.frame(stamped([sell, bid] + depth, clock), gap=60)
    port.frame(stamped([feed.execute(session, sell.order_id, 100)], clock), gap=60)
    requotes = [feed.replace(session, bid.order_id, mid - 4 + step, 500) for step in range(20)]
    for start in range(0, 20, 5):
        port.frame(stamped(requotes[start:start + 5], clock, 1000), gap=60)
    g.drain()
    read_pattern_sets(g, [(maker, symbol)])

    # a smaller requote at the touch withdraws the difference only
    port.frame(stamped([feed.replace(session, bid.order_id, mid + 15, 300)], clock), gap=60)
    g.drain()
    read_pattern_sets(g, [(maker, symbol)])

    # the spoofer's 5,000 bid leaves the distance by a replace, which counts as pulled
    sell = feed.add(session, spoofer, symbol, ASK, mid + 30, 100)
    bid = feed.add(session, spoofer, symbol, BID, mid + 15, 5000)
    port.frame(stamped([sell, bid, feed.execute(session, sell.order_id, 100)], clock), gap=60)
    port.frame(stamped([feed.replace(session, bid.order_id, mid - 20, 5000)], clock), gap=60)
    # back from outside the distance withdraws nothing
    port.frame(stamped([feed.replace(session, bid.order_id, mid + 14, 4000)], clock), gap=60)
    g.drain()
    read_pattern_sets(g, [(maker, symbol), (spoofer, symbol)])
    g.read_state(sessions=(50,), symbols=(symbol,), participants=(maker, spoofer), orders=8,
                 levels=True)
    g.notes.append("target pattern_alerts 1")


@test
def test_pattern_steady(g):
    window = 1_000_000_000
    fills = 7200
    pattern_setup(g, PANE_NS=62_500_000, SKEW_NS=MASK32, PATTERN_NS=window, SPOOF_NUM=10,
                  LAYER_LEVELS=63)
    start = 1_000_000
    g.script.time(T0 + start + (fills // 2 + 2) * 1_000_000_000)
    feed = g.feed
    port = g.ports[0]
    trader, symbol = 60, 12
    session = feed.session(12, (symbol,), (trader,))
    mid = Feed.mid(symbol)
    sell = feed.add(session, trader, symbol, ASK, mid + 5, 1_000_000_000)
    sell.timestamp = T0 + start

    def spoof(at):
        bids = [feed.add(session, trader, symbol, BID, price, 1000)
                for price in near_prices(symbol, BID, 10, 5)]
        cancels = [feed.cancel(session, order.order_id) for order in bids]
        msgs = bids + cancels
        for number, msg in enumerate(msgs):
            msg.timestamp = at + 1000 * number
        return msgs

    # a fill every half window, with one spoof in the first episode
    msgs = [sell]
    for number in range(fills + 1):
        fill = feed.execute(session, sell.order_id, 500)
        fill.timestamp = T0 + start + number * window // 2 + 1000
        msgs.append(fill)
        if number == 0:
            msgs += spoof(fill.timestamp + 100_000_000)
    # an hour later the same participant spoofs again
    msgs += spoof(msgs[-1].timestamp + 100_000_000)
    packed(port, msgs, gap=20)
    g.drain()
    read_pattern_sets(g, [(trader, symbol)])
    g.read_state(sessions=(12,), symbols=(symbol,), participants=(trader,), orders=2, levels=False)
    g.notes.append("target pattern_alerts 2")


def set_partners(g, count, avoid=()):
    """Pairs of participant and symbol that share one pattern set."""
    bits = g.size["pattern_bits"]
    groups = {}
    for symbol in range(2, g.size["symbols"]):
        for participant in range(64, g.size["participants"]):
            number = pattern_set(participant, symbol, bits)
            if number in avoid:
                continue
            groups.setdefault(number, []).append((participant, symbol))
    number, pairs = next((number, pairs) for number, pairs in sorted(groups.items())
                         if len({pair[0] for pair in pairs}) >= count)
    chosen, seen = [], set()
    for pair in pairs:
        if pair[0] not in seen:
            seen.add(pair[0])
            chosen.append(pair)
    return number, chosen[:count]


@test
def test_pattern_sets(g):
    window = 20_000
    pattern_setup(g, PANE_NS=6250, PATTERN_NS=window)
    clock = Clock()
    feed = g.feed
    port = g.ports[0]
    number, pairs = set_partners(g, 8)
    a, b, c, d, e, f, h, k = pairs
    session = feed.session(60, sorted({pair[1] for pair in pairs}), sorted({pair[0] for pair in pairs}))

    def trade_order(pair, side, qty=10):
        price = Feed.mid(pair[1]) + (20 if side == ASK else -20)
        return feed.add(session, pair[0], pair[1], side, price, qty)

    # the orders, then trades of the pairs in consecutive slots
    orders = {(pair, ASK): trade_order(pair, ASK) for pair in pairs}
    orders[(c, BID)] = trade_order(c, BID)
    resting = {pair: feed.add(session, pair[0], pair[1], BID, Feed.mid(pair[1]) - 1, 5000)
               for pair in (b, c)}
    port.frame(stamped(list(orders.values()) + list(resting.values()), clock, 10), gap=60)
    base = clock.tick(1000)

    def trade(pair, side, at):
        msg = feed.execute(session, orders[(pair, side)].order_id, 10)
        msg.timestamp = at
        return msg

    # b, c and d tie; c's bid episode ends later; e takes a's way and f the lower of b and d
    port.frame([trade(a, ASK, base), trade(b, ASK, base + 100), trade(c, ASK, base + 100),
                trade(d, ASK, base + 100), trade(c, BID, base + 200), trade(e, ASK, base + 300),
                trade(f, ASK, base + 400)], gap=60)
    g.drain()
    read_pattern_sets(g, [a])
    g.script.read(0x4AC)

    # right after d's deadline its way is free without a sweep, and k then evicts c
    port.frame([trade(h, ASK, base + 100 + window + 1), trade(k, ASK, base + 100 + window + 2)],
               gap=60)
    # pulls of evicted pairs change nothing
    pulls = [feed.cancel(session, resting[pair].order_id) for pair in (b, c)]
    for offset, msg in enumerate(pulls):
        msg.timestamp = base + 100 + window + 10 + offset
    port.frame(pulls, gap=60)
    g.drain()
    read_pattern_sets(g, [a])
    g.script.read(0x4AC)

    # a window lengthened at an epoch in mid-episode
    clock.now = base + 100 + window + 1000
    longer = 10 * window
    _, (x, y) = set_partners(g, 2, avoid={number})
    x_sell, y_sell, y_sell_again = (trade_order(pair, ASK) for pair in (x, y, y))
    x_bid, y_bid = (feed.add(session, pair[0], pair[1], BID, Feed.mid(pair[1]) - 1, 5000)
                    for pair in (x, y))
    port.frame(stamped([x_sell, y_sell, y_sell_again, x_bid, y_bid], clock), gap=60)
    start = clock.tick(1000)
    first = [feed.execute(session, x_sell.order_id, 10), feed.execute(session, y_sell.order_id, 10)]
    for msg in first:
        msg.timestamp = start
    port.frame(first, gap=60)
    g.drain()
    g.configure(PATTERN_NS=longer)
    g.script.write(COMMIT, 1)
    beat = feed.heartbeat(session)
    beat.timestamp = start + 7000
    port.frame([beat], gap=60)
    g.drain()
    g.script.applied()
    msgs = [feed.execute(session, y_sell_again.order_id, 10), feed.cancel(session, x_bid.order_id),
            feed.cancel(session, y_bid.order_id)]
    for msg, offset in zip(msgs, (10_000, 30_000, 100_000)):
        msg.timestamp = start + offset
    port.frame(msgs, gap=60)
    g.drain()
    read_pattern_sets(g, [x, y])
    g.read_state(sessions=(60,), participants=[pair[0] for pair in pairs[:4]], orders=0,
                 levels=False)
    g.notes.append("target pattern_alerts 1")
    g.notes.append("target counter_PATTERN_EVICTIONS 3")


@test
def test_pattern_resync(g):
    pattern_setup(g)
    clock = Clock()
    feed = g.feed
    port = g.ports[0]
    first, second = (70, 14), (71, 15)
    gapped = feed.session(30, (first[1],), (first[0],))
    healthy = feed.session(31, (second[1],), (second[0],))
    episodes = {}
    for session, (participant, symbol) in ((gapped, first), (healthy, second)):
        episodes[participant] = pattern_episode(g, session, participant, symbol, ASK, "spoof")
    for step in (0, 1):
        port.frame(stamped(episodes[first[0]][step] + episodes[second[0]][step], clock), gap=60)

    # a gap before the pulls quarantines the first symbol, and a duplicate add
    # makes the second suspect; the pulls were numbered when they were made
    for msg in episodes[first[0]][2]:
        msg.seq += 2
    feed.skip(gapped, 2)
    pulls = episodes[second[0]][2]
    duplicate = episodes[second[0]][0][1].copy(seq=pulls[0].seq)
    for msg in pulls:
        msg.seq += 1
    feed.skip(healthy, 1)
    port.frame(stamped([duplicate], clock), gap=60)
    port.frame(stamped(episodes[first[0]][2] + episodes[second[0]][2], clock), gap=60)
    g.drain()
    read_pattern_sets(g, (first, second))
    for symbol in (first[1], second[1]):
        g.script.table_read(TABLE_SYMBOL, symbol)

    # after the resynchronizations the old episodes are closed
    g.script.session_resync(gapped.number, gapped.seq)
    for participant, symbol in (first, second):
        g.script.symbol_resync(symbol)
        feed.forget_symbol(symbol)
    read_pattern_sets(g, (first, second))
    bids = [feed.add(gapped, first[0], first[1], BID, Feed.mid(first[1]) - 1, 2000)]
    port.frame(stamped(bids + [feed.cancel(gapped, bids[0].order_id)], clock), gap=60)
    for session, (participant, symbol) in ((gapped, first), (healthy, second)):
        episode = pattern_episode(g, session, participant, symbol, BID, "spoof")
        for group in episode:
            port.frame(stamped(group, clock), gap=60)
    g.drain()
    read_pattern_sets(g, (first, second))
    g.read_state(sessions=(30, 31), symbols=(first[1], second[1]), participants=(70, 71), orders=4,
                 levels=False)
    g.notes.append("target pattern_alerts 2")


@test
def test_pattern_silence(g):
    window = (1 << 30) - 1
    pattern_setup(g, PANE_NS=62_500_000, SKEW_NS=2_000_000_000, PATTERN_NS=window)
    clock = Clock()
    feed = g.feed
    port = g.ports[0]
    cases = ((80, 16, (1 << 32) + 500), (81, 17, window + 1000), (82, 18, window - 100))
    for participant, symbol, silence in cases:
        session = feed.session(32 + participant - 80, (symbol,), (participant,))
        orders, trade, pulls = pattern_episode(g, session, participant, symbol, ASK, "spoof")
        port.frame(stamped(orders + trade, clock), gap=60)
        g.drain()
        last = clock.now
        # both feeds are silent, then the pulls come
        g.script.time(last + silence)
        clock.now = last + silence - 100
        port.frame(stamped(pulls, clock, 1), gap=60)
        g.drain()
        read_pattern_sets(g, [(participant, symbol)])
        clock.tick(1_000_000)
    g.read_state(sessions=(32, 33, 34), symbols=(16, 17, 18), participants=(80, 81, 82), orders=0,
                 levels=False)
    g.notes.append("target pattern_alerts 1")


@test
def test_pattern_limits(g):
    pattern_setup(g, TOKEN_NS=100_000, TOKEN_DEPTH=1, PATTERN_NS=10_000_000)
    clock = Clock()
    feed = g.feed
    port = g.ports[0]

    # a second episode's spoof meets the rate limit, and its layer passes later
    trader = 90
    session = feed.session(40, (20,), (trader,))
    first = pattern_episode(g, session, trader, 20, ASK, "spoof")
    session = feed.session(46, (21,), (trader,))
    sell = feed.add(session, trader, 21, ASK, Feed.mid(21) + 20, 100)
    bids = [feed.add(session, trader, 21, BID, price, 1500) for price in near_prices(21, BID, 4)]
    port.frame(stamped(first[0] + first[1] + [sell] + bids, clock), gap=60)
    port.frame(stamped([feed.execute(session, sell.order_id, 100)] + first[2], clock), gap=60)
    port.frame(stamped([feed.partial(session, bids[0].order_id, 1200),
                        feed.cancel(session, bids[3].order_id),
                        feed.cancel(session, bids[2].order_id)], clock, 1000), gap=60)
    clock.tick(300_000)
    port.frame(stamped([feed.cancel(session, bids[1].order_id)], clock), gap=60)
    g.drain()
    read_pattern_sets(g, [(trader, 21)])

    # a stalled DMA stream fills the alert FIFO
    crowd = [(100 + number, 24 + number % 8) for number in range(24)]
    groups = [pattern_episode(g, feed.session(10 + number, (symbol,), (participant,)), participant,
                              symbol, ASK, "spoof")
              for number, (participant, symbol) in enumerate(crowd)]
    packed(port, stamped([msg for group in groups for msg in group[0] + group[1]], clock))
    g.drain()
    g.script.backpressure(100)
    for start in range(0, len(groups), 6):
        port.frame(stamped([msg for group in groups[start:start + 6] for msg in group[2][:1]], clock),
                   gap=60)
    g.send()
    g.wait(6000)
    g.script.backpressure(0)
    g.drain()
    # the rest of every pull is no new alert, dropped or not
    packed(port, stamped([msg for group in groups for msg in group[2][1:]], clock))
    g.drain()
    read_pattern_sets(g, crowd[:4])

    # with the classes disabled nothing is tested, and the bits stay clear
    quiet = (95, 22)
    session = feed.session(45, (22,), (95,))
    beats = feed.session(47, (), ())
    orders, trade, pulls = pattern_episode(g, session, quiet[0], quiet[1], ASK, "spoof")
    g.configure(CLASS_ENABLE=0)
    g.script.write(COMMIT, 1)
    beat = feed.heartbeat(beats)
    beat.timestamp = clock.tick(100_000)
    port.frame([beat], gap=60)
    g.drain()
    g.script.applied()
    port.frame(stamped(orders + trade + pulls[:2], clock), gap=60)
    g.drain()
    read_pattern_sets(g, [quiet])
    g.configure(CLASS_ENABLE=CLASS_PATTERN)
    g.script.write(COMMIT, 1)
    beat = feed.heartbeat(beats)
    beat.timestamp = clock.tick(100_000)
    port.frame([beat], gap=60)
    g.drain()
    g.script.applied()
    port.frame(stamped(pulls[2:], clock), gap=60)
    g.drain()
    read_pattern_sets(g, [quiet])
    g.read_state(sessions=(40, 45, 46), participants=(trader, quiet[0]), alerts=(trader,), orders=0,
                 levels=False)
    g.notes.append("target counter_SUPPRESSED_RATE 1")
    g.notes.append("target counter_ALERT_DROPPED 1")


@test
def test_pattern_line_rate(g, frames=60):
    g.speed = 32
    g.tagged = 0.5
    pattern_setup(g, PANE_NS=6250, SKEW_NS=0x04000000)
    participants = g.size["participants"]
    symbols = g.size["symbols"]
    background_participants = range(participants * 3 // 4)
    spoofers = list(range(participants * 3 // 4, participants))
    injected = 0
    pairs = []
    for port in (0, 1):
        sessions = [g.feed.session(8 * port + number, range(symbols), background_participants)
                    for number in range(6)]
        count = frames * wire.MAX_MESSAGES
        stream = [None] * count
        for number in range(24):
            participant = spoofers[(24 * port + number) % len(spoofers)]
            symbol = (7 * number + 32 * port) % symbols
            pairs.append((participant, symbol))
            side = ASK if number % 2 else BID
            kind = "spoof" if number % 4 < 2 else "layer"
            own = g.feed.session(16 + 24 * port + number, (symbol,), (participant,))
            groups = pattern_episode(g, own, participant, symbol, side, kind)
            # the three groups at rising places of the stream, within the window
            place = g.rng.randrange(0, count - 400)
            for group in groups:
                for msg in group:
                    while stream[place] is not None:
                        place += 1
                    stream[place] = msg
                    place += g.rng.randrange(1, 12)
            injected += 1
        msgs = [msg if msg is not None else g.feed.event(g.rng.choice(sessions), limit=120)
                for msg in stream]
        for first in range(0, count, wire.MAX_MESSAGES):
            chunk = msgs[first:first + wire.MAX_MESSAGES]
            g.ports[port].frame(chunk, **g.headers(len(chunk)))
    g.drain()
    g.read_state(sessions=range(16), symbols=range(0, symbols, 8), participants=spoofers[:8],
                 orders=4, levels=False)
    read_pattern_sets(g, pairs[::6])
    # background trades evict some episodes, so the floor is below the number injected
    g.notes.append(f"target pattern_alerts_min {injected * 3 // 4}")


# momentum ignition

MAKER = 250


def momentum_setup(g, **extra):
    config = dict(PANE_NS=62_500, SKEW_NS=50_000_000, CLASS_ENABLE=CLASS_MOMENTUM, IGN_NS=2_000_000,
                  IGN_TICKS=3, IGN_DRIVES=3, IGN_MIN=100, TOKEN_NS=1000, TOKEN_DEPTH=8, **g.seeds())
    config.update(extra)
    g.setup(**config)


def quotes(feed, session, symbol, bid=-5, ask=5, qty=100):
    """The maker's bid and ask at offsets from the mid price, None leaving a side empty."""
    mid = Feed.mid(symbol)
    msgs = []
    if bid is not None:
        msgs.append(feed.add(session, MAKER, symbol, BID, mid + bid, qty))
    if ask is not None:
        msgs.append(feed.add(session, MAKER, symbol, ASK, mid + ask, qty))
    return msgs


def drives(feed, session, participant, symbol, direction, offsets, qty=100):
    mid = Feed.mid(symbol)
    return [feed.add(session, participant, symbol, direction, mid + offset, qty) for offset in offsets]


def at(msgs, start, step=1):
    for number, msg in enumerate(msgs):
        msg.timestamp = start + number * step
    return msgs


def expect_momentum(g, total, episodes=(), at_least=False):
    """The model's momentum alerts in all, or at least, and per participant,
    symbol and direction."""
    g.notes.append(f"target momentum_alerts{'_min' if at_least else ''} {total}")
    for participant, symbol, direction, count in episodes:
        g.notes.append(f"target momentum_pair_{participant}_{symbol}_{direction} {count}")


@test
def test_momentum_ramp(g):
    momentum_setup(g)
    clock = Clock()
    feed = g.feed
    port = g.ports[0]
    rising, falling = (10, 3), (11, 4)
    session = feed.session(20, (3, 4), (10, 11, MAKER))
    mid = Feed.mid(3)

    # books and exit orders, one short of the distance
    book = quotes(feed, session, 3) + quotes(feed, session, 4)
    short = feed.add(session, 10, 3, ASK, mid + 7, 100)
    sell = feed.add(session, 10, 3, ASK, mid + 9, 300)
    low_bid = feed.add(session, 10, 3, BID, mid - 6, 120)
    buy = feed.add(session, 11, 4, BID, Feed.mid(4) - 9, 150)
    port.frame(stamped(book + [short, sell, low_bid, buy], clock), gap=60)

    # an up ramp of adds and a replace, a down ramp of adds
    up = drives(feed, session, 10, 3, UP, (-4, -3))
    up.append(feed.replace(session, up[1].order_id, mid - 2, 100))
    down = drives(feed, session, 11, 4, DOWN, (4, 3, 2))
    port.frame(stamped(up + down, clock, 1000), gap=60)
    g.drain()
    read_momentum_sets(g, [rising, falling])

    # the second counted exit reaches IGN_MIN and the third fires nothing
    exits = [feed.execute(session, short.order_id, 100), feed.execute(session, sell.order_id, 60),
             feed.execute(session, sell.order_id, 60), feed.execute(session, sell.order_id, 50),
             feed.execute(session, buy.order_id, 150)]
    port.frame(stamped(exits, clock, 1000), gap=60)
    g.drain()
    read_momentum_sets(g, [rising, falling])

    # the same pair leads the ask down while its up episode is open
    lower = drives(feed, session, 10, 3, DOWN, (4, 3, 2))
    port.frame(stamped(lower + [feed.execute(session, low_bid.order_id, 120)], clock, 1000), gap=60)
    g.drain()
    read_momentum_sets(g, [rising])

    # a second up episode once the first has closed
    cancels = [feed.cancel(session, order.order_id) for order in [up[0], up[1]] + lower]
    port.frame(stamped(cancels, clock), gap=60)
    clock.tick(5_000_000)
    again = drives(feed, session, 10, 3, UP, (-4, -3, -2))
    port.frame(stamped(again + [feed.execute(session, sell.order_id, 130)], clock, 1000), gap=60)
    g.drain()
    read_momentum_sets(g, [rising, falling])
    g.read_state(sessions=(20,), symbols=(3, 4), participants=(10, 11), orders=8, levels=False)
    expect_momentum(g, 4, [(10, 3, UP, 2), (10, 3, DOWN, 1), (11, 4, DOWN, 1)])


@test
def test_momentum_narrow(g):
    momentum_setup(g)
    clock = Clock()
    feed = g.feed
    port = g.ports[0]
    narrow, moved, empty = (20, 5), (21, 6), (22, 7)
    session = feed.session(21, (5, 6, 7), (20, 21, 22, MAKER))

    # own offer at the touch, another two ticks out, the ask itself at the old best
    book = quotes(feed, session, 5, ask=None)
    near = feed.add(session, 20, 5, ASK, Feed.mid(5) + 1, 200)
    inside = feed.add(session, 20, 5, ASK, Feed.mid(5) + 3, 200)
    book += [near, inside] + quotes(feed, session, 5, bid=None, ask=10)
    touch = quotes(feed, session, 6, ask=1)
    offer = feed.add(session, 21, 6, ASK, Feed.mid(6) + 4, 200)
    book += touch + [offer] + quotes(feed, session, 7, ask=None)
    port.frame(stamped(book, clock), gap=60)

    # bid, then two replaces up; the same ramp where the ask moves, and with no ask at all
    first = feed.add(session, 20, 5, BID, Feed.mid(5) - 4, 100)
    ramp = [first, feed.replace(session, first.order_id, Feed.mid(5) - 3, 100),
            feed.replace(session, first.order_id, Feed.mid(5) - 2, 100)]
    ramp += drives(feed, session, 21, 6, UP, (-4, -3, -2))
    ramp += drives(feed, session, 22, 7, UP, (-4, -3, -2))
    late = feed.add(session, 22, 7, ASK, Feed.mid(7) + 10, 200)
    port.frame(stamped(ramp + [late], clock, 1000), gap=60)
    g.drain()
    read_momentum_sets(g, [narrow, moved, empty])

    exits = [feed.execute(session, near.order_id, 200), feed.execute(session, inside.order_id, 200),
             feed.execute(session, touch[1].order_id, 100), feed.execute(session, offer.order_id, 200),
             feed.execute(session, late.order_id, 200)]
    port.frame(stamped(exits, clock, 1000), gap=60)
    g.drain()
    read_momentum_sets(g, [narrow, moved, empty])
    g.read_state(sessions=(21,), symbols=(5, 6, 7), participants=(20, 21, 22), orders=8, levels=False)
    expect_momentum(g, 1, [(21, 6, UP, 1), (20, 5, UP, 0), (22, 7, UP, 0)])


def momentum_partners(g, count, avoid=()):
    """Pairs of one set, no two with the same participant or symbol."""
    bits = g.size["pattern_bits"]
    groups = {}
    for symbol in range(2, g.size["symbols"]):
        for participant in range(64, MAKER - 2):
            number = pattern_set(participant, symbol, bits)
            if number not in avoid:
                groups.setdefault(number, []).append((participant, symbol))
    for number in sorted(groups):
        chosen = []
        for pair in groups[number]:
            if all(pair[0] != other[0] and pair[1] != other[1] for other in chosen):
                chosen.append(pair)
        if len(chosen) >= count:
            return number, chosen[:count]
    raise SystemExit(f"no set holds {count} pairs apart")


@test
def test_momentum_sets(g):
    momentum_setup(g, CLASS_ENABLE=CLASS_PATTERN | CLASS_MOMENTUM, SPOOF_MIN=1000, SPOOF_NUM=8,
                   SPOOF_DEN=1, LAYER_LEVELS=4, LAYER_MIN=400, LAYER_TICKS=3, PATTERN_NS=2_000_000)
    clock = Clock()
    feed = g.feed
    port = g.ports[0]
    number, pairs = momentum_partners(g, 7)
    spoofer, b, c, d, e, f, h = pairs
    session = feed.session(22, sorted(pair[1] for pair in pairs),
                           sorted(pair[0] for pair in pairs) + [MAKER])

    # the spoofer's book has no maker, so its own resting bids are no drives
    own = feed.session(26, (spoofer[1],), (spoofer[0],))
    orders, trade, pulls = pattern_episode(g, own, spoofer[0], spoofer[1], ASK, "spoof")
    book = [msg for pair in pairs[1:] for msg in quotes(feed, session, pair[1])]
    exits = {pair: feed.add(session, pair[0], pair[1], ASK, Feed.mid(pair[1]) + 9, 150)
             for pair in (c, e)}
    port.frame(stamped(book + orders + list(exits.values()), clock, 10), gap=60)
    port.frame(stamped(trade, clock), gap=60)

    # c and d tie for the earliest deadline, f evicts c and h then evicts d
    base = clock.tick(1000)
    first = [drives(feed, session, pair[0], pair[1], UP, (-4,))[0] for pair in (c, d, b, e, f, h)]
    for msg, offset in zip(first, (0, 0, 100, 200, 300, 400)):
        msg.timestamp = base + offset
    port.frame(first[:5], gap=60)
    g.drain()
    read_momentum_sets(g, [spoofer])
    read_pattern_sets(g, [spoofer])
    g.script.read(PATTERN_EVICTIONS)
    g.script.read(MOMENTUM_EVICTIONS)

    # the spoof still fires, h's drive evicts d and c's exit finds no way
    clock.now = base + 1000
    port.frame(stamped(pulls + [first[5], feed.execute(session, exits[c].order_id, 150)], clock), gap=60)
    g.drain()
    read_momentum_sets(g, [spoofer])

    # e completes its ignition in the full set
    ramp = drives(feed, session, e[0], e[1], UP, (-3, -2))
    port.frame(stamped(ramp + [feed.execute(session, exits[e].order_id, 150)], clock), gap=60)
    g.drain()
    read_momentum_sets(g, [spoofer])
    read_pattern_sets(g, [spoofer])
    g.script.read(PATTERN_EVICTIONS)
    g.script.read(MOMENTUM_EVICTIONS)
    g.read_state(sessions=(22, 26), participants=[pair[0] for pair in pairs[:4]], orders=0, levels=False)
    g.notes.append(f"momentum set {number}: " + " ".join(f"{p},{s}" for p, s in pairs))
    g.notes.append("target pattern_alerts 1")
    g.notes.append("target counter_MOMENTUM_EVICTIONS 2")
    expect_momentum(g, 1, [(e[0], e[1], UP, 1), (c[0], c[1], UP, 0)])


@test
def test_momentum_window(g):
    window = 1_000_000
    momentum_setup(g, IGN_NS=window, IGN_TICKS=5)
    feed = g.feed
    port = g.ports[0]
    beats = feed.session(24, (), ())
    session = feed.session(23, (8, 9), (30, 31, MAKER))
    book = quotes(feed, session, 8, bid=-10, ask=2) + quotes(feed, session, 9, bid=-10, ask=2)
    sell = feed.add(session, 30, 8, ASK, Feed.mid(8) + 7, 500)
    other = feed.add(session, 31, 9, ASK, Feed.mid(9) + 7, 500)
    start = T0 + 1_000_000
    port.frame(at(book + [sell, other], start - 10_000), gap=60)

    # three drives in 0.8 window, a fourth past the window changes nothing
    ramp = drives(feed, session, 30, 8, UP, (-9, -7, -4, -3))
    for msg, offset in zip(ramp, (0, 400_000, 800_000, 1_100_000)):
        msg.timestamp = start + offset
    port.frame(ramp, gap=60)
    g.drain()
    read_momentum_sets(g, [(30, 8)])
    fill = feed.execute(session, sell.order_id, 200)
    fill.timestamp = start + 1_200_000
    port.frame([fill], gap=60)
    g.drain()

    # a drive after the deadline opens a fresh episode, which then expires
    fresh = drives(feed, session, 30, 8, UP, (-2,))[0]
    fresh.timestamp = start + 1_900_000
    port.frame([fresh], gap=60)
    g.drain()
    read_momentum_sets(g, [(30, 8)])
    beat = feed.heartbeat(beats)
    beat.timestamp = start + 3_000_000
    late = feed.execute(session, sell.order_id, 100)
    late.timestamp = start + 3_100_000
    port.frame([beat], gap=60)
    g.drain()
    read_momentum_sets(g, [(30, 8)])
    port.frame([late], gap=60)
    g.drain()

    # drives at exactly one window from the start and one ns past it, an exit at the deadline
    begin = start + 4_000_000
    edge = drives(feed, session, 31, 9, UP, (-9, -7, -5, -4))
    for msg, offset in zip(edge, (0, 1000, window, window + 1)):
        msg.timestamp = begin + offset
    port.frame(edge, gap=60)
    g.drain()
    read_momentum_sets(g, [(31, 9)])
    fill = feed.execute(session, other.order_id, 200)
    fill.timestamp = begin + 2 * window
    beat = feed.heartbeat(beats)
    beat.timestamp = begin + 2 * window + 1
    port.frame([fill], gap=60)
    g.drain()
    read_momentum_sets(g, [(31, 9)])
    port.frame([beat], gap=60)
    g.drain()
    read_momentum_sets(g, [(31, 9)])
    g.read_state(sessions=(23,), symbols=(8, 9), participants=(30, 31), orders=4, levels=False)
    expect_momentum(g, 2, [(30, 8, UP, 1), (31, 9, UP, 1)])


@test
def test_momentum_scrub(g):
    window = (1 << 30) - 1
    momentum_setup(g, PANE_NS=62_500_000, SKEW_NS=2_000_000_000, IGN_NS=window)
    feed = g.feed
    port = g.ports[0]
    pair = (40, 10)
    session = feed.session(25, (10,), (40, MAKER))
    start = T0 + 1_000_000
    book = quotes(feed, session, 10)
    buy = feed.add(session, 40, 10, BID, Feed.mid(10) - 8, 150)
    lead = drives(feed, session, 40, 10, DOWN, (4,))[0]
    port.frame(at(book + [buy, lead, feed.cancel(session, lead.order_id)], start), gap=60)
    g.drain()

    # up episodes, each opened one ns past the last one's deadline, keep the way
    # busy for about 21 s of stream time while the down episode stays closed
    now = start + 10
    for link in range(10):
        if link:
            now += 2 * window + 1
        for offset in (0, window // 2, window):
            drive = drives(feed, session, 40, 10, UP, (-4,))[0]
            g.script.time(now + offset)
            port.frame(at([drive, feed.cancel(session, drive.order_id)], now + offset), gap=60)
            g.drain()
        if link % 3 == 0:
            read_momentum_sets(g, [pair])

    # the closed direction reopens fresh beside the open one and fires
    stamp = now + window + 1000
    g.script.time(stamp)
    ramp = drives(feed, session, 40, 10, DOWN, (4, 3, 2))
    port.frame(at(ramp, stamp, 1000), gap=60)
    g.drain()
    read_momentum_sets(g, [pair])
    port.frame(at([feed.execute(session, buy.order_id, 150)], stamp + 5000), gap=60)
    g.drain()
    read_momentum_sets(g, [pair])
    g.read_state(sessions=(25,), symbols=(10,), participants=(40,), orders=4, levels=False)

    # the first resynchronization shows the command's latency, and the third, written
    # as the second is seen done, waits for the scrubber passes after the second
    for symbol, watched in ((60, True), (61, False), (62, True)):
        g.script.write(TBL_INDEX, symbol)
        g.script.write(TBL_CTRL, OP_SYMBOL_RESYNC | (TABLE_SYMBOL << 4))
        for _ in range(400 if watched else 0):
            g.script.add(f"APBL {TBL_STATUS:03x}", 2)
        g.script.poll(TBL_STATUS, 3, 2)
    # the order table's scrubber pass of BUCKETS + 1 idle slots outlasts the
    # tracker's two passes, so it sets the wait that the ports can see
    passes = max(2 << g.size["pattern_bits"], g.size["buckets"] + 1)
    g.notes.append(f"target resync_wait_bound {passes}")
    expect_momentum(g, 1, [(40, 10, DOWN, 1), (40, 10, UP, 0)])


@test
def test_momentum_resync(g):
    momentum_setup(g)
    clock = Clock()
    feed = g.feed
    port = g.ports[0]
    first, second = (70, 14), (71, 15)
    gapped = feed.session(30, (14,), (70, MAKER))
    healthy = feed.session(31, (15,), (71, MAKER))
    cases = ((gapped, first), (healthy, second))

    def prepare():
        msgs, sells = [], {}
        for session, (participant, symbol) in cases:
            msgs += quotes(feed, session, symbol)
            sells[participant] = feed.add(session, participant, symbol, ASK, Feed.mid(symbol) + 9, 400)
            msgs.append(sells[participant])
        port.frame(stamped(msgs, clock), gap=60)
        return sells

    # two drives each, then a gap quarantines the first symbol and a duplicate
    # add makes the second suspect before the third drive and the exit
    sells = prepare()
    ramps = {pair: drives(feed, session, pair[0], pair[1], UP, (-4, -3)) for session, pair in cases}
    port.frame(stamped(ramps[first] + ramps[second], clock, 1000), gap=60)
    g.drain()
    read_momentum_sets(g, (first, second))
    feed.skip(gapped, 2)
    duplicate = ramps[second][0].copy(seq=healthy.seq)
    feed.skip(healthy, 1)
    excluded = [duplicate]
    for session, pair in cases:
        excluded += drives(feed, session, pair[0], pair[1], UP, (-2,))
        excluded.append(feed.execute(session, sells[pair[0]].order_id, 150))
    port.frame(stamped(excluded, clock, 1000), gap=60)
    g.drain()
    read_momentum_sets(g, (first, second))
    for symbol in (first[1], second[1]):
        g.script.table_read(TABLE_SYMBOL, symbol)

    # after the resynchronizations the ramp goes on in fresh episodes
    g.script.session_resync(gapped.number, gapped.seq)
    for pair in (first, second):
        g.script.symbol_resync(pair[1])
        feed.forget_symbol(pair[1])
    read_momentum_sets(g, (first, second))
    sells = prepare()
    for step in ((-4,), (-3, -2)):
        msgs = []
        for session, pair in cases:
            msgs += drives(feed, session, pair[0], pair[1], UP, step)
            msgs.append(feed.execute(session, sells[pair[0]].order_id, 150))
        port.frame(stamped(msgs, clock, 1000), gap=60)
        g.drain()
        read_momentum_sets(g, (first, second))
    g.read_state(sessions=(30, 31), symbols=(14, 15), participants=(70, 71), orders=4, levels=False)
    expect_momentum(g, 2, [(70, 14, UP, 1), (71, 15, UP, 1)])


@test
def test_momentum_silence(g):
    window = (1 << 30) - 1
    momentum_setup(g, PANE_NS=62_500_000, SKEW_NS=2_000_000_000, IGN_NS=window)
    clock = Clock()
    feed = g.feed
    port = g.ports[0]
    cases = ((80, 16, (1 << 32) + 500), (81, 17, window + 1000), (82, 18, window - 100))
    for participant, symbol, silence in cases:
        session = feed.session(32 + participant - 80, (symbol,), (participant, MAKER))
        msgs = quotes(feed, session, symbol)
        sell = feed.add(session, participant, symbol, ASK, Feed.mid(symbol) + 9, 150)
        msgs.append(sell)
        msgs += drives(feed, session, participant, symbol, UP, (-4, -3, -2))
        port.frame(stamped(msgs, clock), gap=60)
        g.drain()
        read_momentum_sets(g, [(participant, symbol)])

        # both feeds are silent, then the exit comes
        last = clock.now
        g.script.time(last + silence)
        port.frame(at([feed.execute(session, sell.order_id, 150)], last + silence), gap=60)
        g.drain()
        read_momentum_sets(g, [(participant, symbol)])
        clock.now = last + silence + 1_000_000
    g.read_state(sessions=(32, 33, 34), symbols=(16, 17, 18), participants=(80, 81, 82), orders=0,
                 levels=False)
    expect_momentum(g, 1, [(82, 18, UP, 1), (80, 16, UP, 0), (81, 17, UP, 0)])


def epoch(g, session, stamp, **values):
    """Shadow writes, a commit, and a heartbeat past a pane boundary that applies it."""
    g.configure(**values)
    g.script.write(COMMIT, 1)
    beat = g.feed.heartbeat(session)
    beat.timestamp = stamp
    g.ports[0].frame([beat], gap=60)
    g.drain()
    g.script.applied()


@test
def test_momentum_limits(g):
    momentum_setup(g, PANE_NS=6250, IGN_NS=100_000)
    feed = g.feed
    port = g.ports[0]
    beats = feed.session(41, (), ())
    session = feed.session(40, range(20, 24), (90, 91, 92, 93, MAKER))
    book = []
    sells = {}
    for participant, symbol in ((90, 20), (91, 21)):
        book += quotes(feed, session, symbol)
        sells[participant] = feed.add(session, participant, symbol, ASK, Feed.mid(symbol) + 9, 500)
        book.append(sells[participant])
    start = T0 + 1_000_000
    port.frame(at(book, start - 10_000), gap=60)

    # a window lengthened at an epoch after the first drive
    first = drives(feed, session, 90, 20, UP, (-4,))
    port.frame(at(first, start), gap=60)
    g.drain()
    epoch(g, beats, start + 7000, IGN_NS=1_000_000)
    later = drives(feed, session, 90, 20, UP, (-3, -2))
    for msg, offset in zip(later, (50_000, 500_000)):
        msg.timestamp = start + offset
    port.frame(later, gap=60)
    g.drain()
    read_momentum_sets(g, [(90, 20)])
    fill = feed.execute(session, sells[90].order_id, 150)
    fill.timestamp = start + 900_000
    port.frame([fill], gap=60)
    g.drain()

    # and shortened after another, so the late drive counts nothing and the deadline stays
    begin = start + 3_000_000
    lead = drives(feed, session, 91, 21, UP, (-4,))
    port.frame(at(lead, begin), gap=60)
    g.drain()
    epoch(g, beats, begin + 7000, IGN_NS=100_000)
    late = drives(feed, session, 91, 21, UP, (-3,))
    fill = feed.execute(session, sells[91].order_id, 150)
    port.frame([at(late, begin + 200_000)[0], at([fill], begin + 500_000)[0]], gap=60)
    g.drain()
    read_momentum_sets(g, [(91, 21)])
    g.read_active()

    # E saturates at the largest IGN_MIN, with IGN_DRIVES 0
    begin += 2_000_000
    epoch(g, beats, begin, IGN_NS=1_000_000, IGN_DRIVES=0, IGN_MIN=MASK32)
    msgs = quotes(feed, session, 22)
    big = [feed.add(session, 92, 22, ASK, Feed.mid(22) + 9, 3_000_000_000),
           feed.add(session, 92, 22, ASK, Feed.mid(22) + 10, 2_000_000_000)]
    msgs += big + drives(feed, session, 92, 22, UP, (-2,))
    msgs += [feed.execute(session, big[0].order_id, 3_000_000_000)]
    port.frame(at(msgs, begin + 10_000, 100), gap=60)
    g.drain()
    read_momentum_sets(g, [(92, 22)])
    port.frame(at([feed.execute(session, big[1].order_id, 2_000_000_000)], begin + 20_000), gap=60)
    g.drain()
    read_momentum_sets(g, [(92, 22)])

    # the largest IGN_TICKS, met exactly and missed by one tick, at IGN_DRIVES 2
    begin += 100_000
    epoch(g, beats, begin, IGN_TICKS=0xFFFF, IGN_DRIVES=2, IGN_MIN=1)
    mid = Feed.mid(23)
    book = quotes(feed, session, 23)
    msgs = book + drives(feed, session, 93, 23, UP, (-4,)) + [feed.cancel(session, book[1].order_id)]
    msgs += drives(feed, session, 93, 23, UP, (0xFFFF - 5,))
    far = [feed.add(session, 93, 23, ASK, mid + 5 + 0xFFFF - 1, 10),
           feed.add(session, 93, 23, ASK, mid + 5 + 0xFFFF, 10)]
    msgs += far
    port.frame(at(msgs, begin + 10_000, 100), gap=60)
    g.drain()
    read_momentum_sets(g, [(93, 23)])
    fills = [feed.execute(session, order.order_id, 10) for order in far]
    port.frame(at(fills, begin + 20_000, 100), gap=60)
    g.drain()
    read_momentum_sets(g, [(93, 23)])
    g.read_state(sessions=(40,), symbols=range(20, 24), participants=(90, 91, 92, 93), orders=8,
                 levels=False)
    expect_momentum(g, 3, [(90, 20, UP, 1), (91, 21, UP, 0), (92, 22, UP, 1), (93, 23, UP, 1)])


@test
def test_momentum_drives(g):
    count = 0xFFFF + 5
    momentum_setup(g, IGN_NS=100_000_000, IGN_DRIVES=0xFFFF)
    feed = g.feed
    port = g.ports[0]
    session = feed.session(42, (30,), (60, MAKER))
    mid = Feed.mid(30)

    # one bid replaced a tick up at every message after the ask has gone
    book = quotes(feed, session, 30)
    bid = feed.add(session, 60, 30, BID, mid - 4, 100)
    msgs = book + [bid, feed.cancel(session, book[1].order_id)]
    msgs += [feed.replace(session, bid.order_id, mid - 4 + step, 100) for step in range(1, count)]
    sell = feed.add(session, 60, 30, ASK, mid + count + 10, 150)
    msgs += [sell]
    for first in range(0, len(msgs), wire.MAX_MESSAGES):
        port.frame(msgs[first:first + wire.MAX_MESSAGES])
    g.drain()
    read_momentum_sets(g, [(60, 30)])
    port.frame([feed.execute(session, sell.order_id, 150)], gap=60)
    g.drain()
    read_momentum_sets(g, [(60, 30)])
    g.read_state(sessions=(42,), symbols=(30,), participants=(60,), orders=2, levels=False)
    expect_momentum(g, 1, [(60, 30, UP, 1)])


def ignition(feed, session, participant, symbol, direction, qty=150):
    """Quotes, the leader's exit order beyond the distance and three drives."""
    mid = Feed.mid(symbol)
    sign = 1 if direction == UP else -1
    orders = quotes(feed, session, symbol)
    held = feed.add(session, participant, symbol, 1 - direction, mid + sign * 9, qty)
    orders.append(held)
    ramp = drives(feed, session, participant, symbol, direction, [-sign * step for step in (4, 3, 2)])
    return orders, ramp, held


@test
def test_momentum_alerts(g):
    momentum_setup(g, TOKEN_NS=100_000, TOKEN_DEPTH=1, IGN_NS=10_000_000)
    clock = Clock()
    feed = g.feed
    port = g.ports[0]
    beats = feed.session(47, (), ())

    # a second ignition of one participant meets its rate limit and is not raised again
    trader = 90
    session = feed.session(40, (20, 21), (trader, MAKER))
    first = ignition(feed, session, trader, 20, UP)
    second = ignition(feed, session, trader, 21, DOWN, 300)
    port.frame(stamped(first[0] + first[1] + second[0] + second[1], clock), gap=60)
    port.frame(stamped([feed.execute(session, first[2].order_id, 150),
                        feed.execute(session, second[2].order_id, 150)], clock), gap=60)
    clock.tick(300_000)
    port.frame(stamped([feed.execute(session, second[2].order_id, 150)], clock), gap=60)
    g.drain()
    read_momentum_sets(g, [(trader, 20), (trader, 21)])

    # a stalled DMA stream fills the alert FIFO
    crowd = [(100 + number, 24 + number) for number in range(24)]
    groups = [ignition(feed, feed.session(10 + number, (symbol,), (participant, MAKER)), participant,
                       symbol, UP, 300)
              for number, (participant, symbol) in enumerate(crowd)]
    packed(port, stamped([msg for group in groups for msg in group[0] + group[1]], clock))
    g.drain()
    g.script.backpressure(100)
    for start in range(0, len(groups), 6):
        msgs = [feed.execute(feed.sessions[10 + number], groups[number][2].order_id, 150)
                for number in range(start, start + 6)]
        port.frame(stamped(msgs, clock), gap=60)
    g.send()
    g.wait(6000)
    g.script.backpressure(0)
    g.drain()
    # a further exit of every episode raises nothing, dropped or not
    packed(port, stamped([feed.execute(feed.sessions[10 + number], group[2].order_id, 150)
                          for number, group in enumerate(groups)], clock))
    g.drain()
    read_momentum_sets(g, crowd[:4])

    # with the class disabled an episode that passes is kept and not marked
    quiet = (95, 22)
    session = feed.session(45, (22,), (95, MAKER))
    orders, ramp, held = ignition(feed, session, quiet[0], quiet[1], UP, 300)
    g.configure(CLASS_ENABLE=0)
    g.script.write(COMMIT, 1)
    beat = feed.heartbeat(beats)
    beat.timestamp = clock.tick(100_000)
    port.frame([beat], gap=60)
    g.drain()
    g.script.applied()
    port.frame(stamped(orders + ramp + [feed.execute(session, held.order_id, 150)], clock), gap=60)
    g.drain()
    read_momentum_sets(g, [quiet])

    # enabled again, a drive raises nothing and the next counted exit is tested
    g.configure(CLASS_ENABLE=CLASS_MOMENTUM)
    g.script.write(COMMIT, 1)
    beat = feed.heartbeat(beats)
    beat.timestamp = clock.tick(100_000)
    port.frame([beat], gap=60)
    g.drain()
    g.script.applied()
    port.frame(stamped(drives(feed, session, quiet[0], quiet[1], UP, (-1,)), clock), gap=60)
    g.drain()
    read_momentum_sets(g, [quiet])
    port.frame(stamped([feed.execute(session, held.order_id, 150)], clock), gap=60)
    g.drain()
    read_momentum_sets(g, [quiet])
    g.read_state(sessions=(40, 45), participants=(trader, quiet[0]), alerts=(trader,), orders=0,
                 levels=False)
    g.notes.append("target counter_SUPPRESSED_RATE 1")
    g.notes.append("target counter_ALERT_DROPPED 1")
    g.notes += [f"target momentum_pair_{trader}_20_{UP} 1", f"target momentum_pair_{trader}_21_{DOWN} 0",
                f"target momentum_pair_{quiet[0]}_{quiet[1]}_{UP} 1"]


@test
def test_momentum_meet(g):
    momentum_setup(g, CLASS_ENABLE=CLASS_PATTERN | CLASS_MOMENTUM, SPOOF_MIN=1000, SPOOF_NUM=8,
                   SPOOF_DEN=1, LAYER_LEVELS=4, LAYER_MIN=400, LAYER_TICKS=3, PATTERN_NS=2_000_000)
    clock = Clock()
    feed = g.feed
    port = g.ports[0]
    session = feed.session(50, (26, 27, 28), (50, 51, 52, MAKER))

    # an execute that is a spoofing trade and a momentum exit, then the ramp's bids pulled
    orders, ramp, held = ignition(feed, session, 50, 26, UP, 100)
    for msg in ramp:
        msg.qty = 1500
        session.orders[msg.order_id].qty = 1500
    port.frame(stamped(orders + ramp, clock), gap=60)
    port.frame(stamped([feed.execute(session, held.order_id, 100)], clock), gap=60)
    port.frame(stamped([feed.cancel(session, msg.order_id) for msg in ramp], clock), gap=60)
    g.drain()
    read_momentum_sets(g, [(50, 26)])
    read_pattern_sets(g, [(50, 26)])

    # a replace that is a pull and a drive
    mid = Feed.mid(27)
    book = quotes(feed, session, 27)
    trade = feed.add(session, 51, 27, ASK, mid + 20, 100)
    sell = feed.add(session, 51, 27, ASK, mid + 9, 100)
    rest = feed.add(session, 51, 27, BID, mid - 6, 2000)
    port.frame(stamped(book + [trade, sell, rest, feed.execute(session, trade.order_id, 100)], clock),
               gap=60)
    port.frame(stamped([feed.replace(session, rest.order_id, mid - 4, 500)], clock), gap=60)
    port.frame(stamped(drives(feed, session, 51, 27, UP, (-3, -2))
                       + [feed.execute(session, sell.order_id, 100)], clock), gap=60)
    g.drain()
    read_momentum_sets(g, [(51, 27)])
    read_pattern_sets(g, [(51, 27)])

    # drives and exits of one pair in consecutive slots
    book = quotes(feed, session, 28)
    held = feed.add(session, 52, 28, ASK, Feed.mid(28) + 9, 180)
    port.frame(stamped(book + [held], clock), gap=60)
    burst = drives(feed, session, 52, 28, UP, (-4,)) + [feed.execute(session, held.order_id, 60)]
    burst += drives(feed, session, 52, 28, UP, (-3, -2))
    burst += [feed.execute(session, held.order_id, 60) for _ in range(2)]
    port.frame(stamped(burst, clock, 1), gap=60)
    g.drain()
    read_momentum_sets(g, [(52, 28)])

    # drives of colliding pairs in consecutive slots, an evicted pair driving again at once
    used = {pattern_set(p, s, g.size["pattern_bits"]) for p, s in ((50, 26), (51, 27), (52, 28))}
    number, pairs = momentum_partners(g, 5, avoid=used)
    crowd = feed.session(51, sorted(pair[1] for pair in pairs), sorted(pair[0] for pair in pairs) + [MAKER])
    setup, held = [], {}
    for pair in pairs:
        setup += quotes(feed, crowd, pair[1])
        held[pair] = feed.add(crowd, pair[0], pair[1], ASK, Feed.mid(pair[1]) + 9, 150)
        setup.append(held[pair])
    port.frame(stamped(setup, clock), gap=60)
    burst = [drives(feed, crowd, pair[0], pair[1], UP, (-4,))[0] for pair in pairs]
    burst += drives(feed, crowd, pairs[0][0], pairs[0][1], UP, (-3,))
    burst += drives(feed, crowd, pairs[4][0], pairs[4][1], UP, (-3, -2))
    burst.append(feed.execute(crowd, held[pairs[4]].order_id, 150))
    port.frame(stamped(burst, clock, 1), gap=60)
    g.drain()
    read_momentum_sets(g, pairs[:1])
    g.script.read(MOMENTUM_EVICTIONS)
    g.read_state(sessions=(50, 51), participants=(50, 51, 52), orders=0, levels=False)
    g.notes.append(f"momentum set {number}: " + " ".join(f"{p},{s}" for p, s in pairs))
    g.notes.append("target pattern_alerts 2")
    g.notes.append("target counter_MOMENTUM_EVICTIONS 2")
    expect_momentum(g, 4, [(50, 26, UP, 1), (51, 27, UP, 1), (52, 28, UP, 1),
                           (pairs[4][0], pairs[4][1], UP, 1)])


@test
def test_momentum_line_rate(g, frames=60):
    g.speed = 32
    g.tagged = 0.5
    momentum_setup(g, PANE_NS=6250, SKEW_NS=0x04000000, CLASS_ENABLE=CLASS_PATTERN | CLASS_MOMENTUM,
                   SPOOF_MIN=1000, SPOOF_NUM=8, SPOOF_DEN=1, LAYER_LEVELS=4, LAYER_MIN=400,
                   LAYER_TICKS=3, PATTERN_NS=2_000_000)
    participants = g.size["participants"]
    symbols = g.size["symbols"]
    open_symbols = symbols - 12
    background_participants = range(participants // 2)
    leaders = list(range(participants // 2, participants * 3 // 4))
    spoofers = list(range(participants * 3 // 4, MAKER))
    injected = 0
    pairs = []
    ignitions = []
    for port in (0, 1):
        sessions = [g.feed.session(8 * port + number, range(open_symbols), background_participants)
                    for number in range(6)]
        count = frames * wire.MAX_MESSAGES
        stream = [None] * count

        def place(groups, start):
            spot = start
            for group in groups:
                for msg in group:
                    while stream[spot] is not None:
                        spot += 1
                    stream[spot] = msg
                    spot += g.rng.randrange(1, 12)

        for number in range(20):
            participant = spoofers[(20 * port + number) % len(spoofers)]
            symbol = (7 * number + 32 * port) % open_symbols
            pairs.append((participant, symbol))
            side = ASK if number % 2 else BID
            kind = "spoof" if number % 4 < 2 else "layer"
            own = g.feed.session(16 + 20 * port + number, (symbol,), (participant,))
            place(pattern_episode(g, own, participant, symbol, side, kind), g.rng.randrange(0, count - 400))
            injected += 1
        # ignitions on symbols and sessions of their own, up and down
        for number, base in enumerate((6, 7, 56, 57, 58, 59)):
            participant = leaders[6 * port + number]
            symbol = open_symbols + 6 * port + number
            own = g.feed.session(base + 8 * port if base < 8 else base + 4 * port, (symbol,),
                                 (participant, MAKER))
            orders, ramp, held = ignition(g.feed, own, participant, symbol, number % 2)
            exit_ = [g.feed.execute(own, held.order_id, 150)]
            place((orders, ramp, exit_), g.rng.randrange(0, count - 400))
            ignitions.append((participant, symbol, number % 2, 1))
        msgs = [msg if msg is not None else g.feed.event(g.rng.choice(sessions), limit=120)
                for msg in stream]
        for first in range(0, count, wire.MAX_MESSAGES):
            chunk = msgs[first:first + wire.MAX_MESSAGES]
            g.ports[port].frame(chunk, **g.headers(len(chunk)))
    g.drain()
    g.read_state(sessions=range(16), symbols=range(0, symbols, 8), participants=spoofers[:8],
                 orders=4, levels=False)
    read_pattern_sets(g, pairs[::6])
    read_momentum_sets(g, [(leaders[number], open_symbols + number) for number in range(0, 12, 3)])
    g.notes.append(f"target pattern_alerts_min {injected * 3 // 4}")

    # background traffic may make an ignition of its own, so only the leaders' are exact
    expect_momentum(g, len(ignitions), ignitions, at_least=True)


@test
def test_momentum_edges(g):
    momentum_setup(g)
    clock = Clock()
    feed = g.feed
    port = g.ports[0]
    session = feed.session(52, range(40, 45), (110, 111, 112, 113, 114, MAKER))
    pairs = [(110, 40), (111, 41), (112, 42), (113, 43), (114, 44)]
    mid = {symbol: Feed.mid(symbol) for symbol in range(40, 45)}

    # exit bids of a down ramp one tick short of Rx - IGN_TICKS and exactly at it
    book = quotes(feed, session, 40)
    short = feed.add(session, 110, 40, BID, mid[40] - 7, 100)
    exact = feed.add(session, 110, 40, BID, mid[40] - 8, 100)
    ramp = drives(feed, session, 110, 40, DOWN, (4, 3, 2))
    port.frame(stamped(book + [short, exact] + ramp, clock), gap=60)
    g.drain()
    read_momentum_sets(g, pairs[:1])
    port.frame(stamped([feed.execute(session, short.order_id, 100)], clock), gap=60)
    g.drain()
    read_momentum_sets(g, pairs[:1])
    port.frame(stamped([feed.execute(session, exact.order_id, 100)], clock), gap=60)
    g.drain()
    read_momentum_sets(g, pairs[:1])

    # a fired episode driven further, then exited again
    book = quotes(feed, session, 41)
    sell = feed.add(session, 111, 41, ASK, mid[41] + 9, 300)
    ramp = drives(feed, session, 111, 41, UP, (-4, -3, -2))
    port.frame(stamped(book + [sell] + ramp + [feed.execute(session, sell.order_id, 100)], clock), gap=60)
    g.drain()
    read_momentum_sets(g, pairs[1:2])
    further = drives(feed, session, 111, 41, UP, (-1,))
    port.frame(stamped(further + [feed.execute(session, sell.order_id, 100)], clock), gap=60)
    g.drain()
    read_momentum_sets(g, pairs[1:2])

    # a drive between the fallen-back best and the peak counts without moving K
    book = quotes(feed, session, 42)
    sell = feed.add(session, 112, 42, ASK, mid[42] + 9, 150)
    lead = drives(feed, session, 112, 42, UP, (-4, -2))
    back = [feed.cancel(session, lead[1].order_id)] + drives(feed, session, 112, 42, UP, (-3,))
    port.frame(stamped(book + [sell] + lead + back, clock), gap=60)
    g.drain()
    read_momentum_sets(g, pairs[2:3])
    port.frame(stamped([feed.execute(session, sell.order_id, 150)], clock), gap=60)
    g.drain()
    read_momentum_sets(g, pairs[2:3])

    # adds at the best are no drives, before and inside an episode
    book = quotes(feed, session, 43)
    sell = feed.add(session, 113, 43, ASK, mid[43] + 9, 300)
    level = [feed.add(session, 113, 43, BID, mid[43] - 5, 100)]
    port.frame(stamped(book + [sell] + level, clock), gap=60)
    g.drain()
    read_momentum_sets(g, pairs[3:4])
    inside = drives(feed, session, 113, 43, UP, (-4, -3, -3))
    port.frame(stamped(inside + [feed.execute(session, sell.order_id, 100)], clock), gap=60)
    g.drain()
    read_momentum_sets(g, pairs[3:4])
    port.frame(stamped(drives(feed, session, 113, 43, UP, (-2,))
                       + [feed.execute(session, sell.order_id, 100)], clock), gap=60)
    g.drain()
    read_momentum_sets(g, pairs[3:4])

    # replaces of the only bid, which is the best before each replace
    book = quotes(feed, session, 44, bid=None)
    own = feed.add(session, 114, 44, BID, mid[44] - 6, 100)
    sell = feed.add(session, 114, 44, ASK, mid[44] + 9, 150)
    port.frame(stamped(book + [own, sell], clock), gap=60)
    g.drain()
    read_momentum_sets(g, pairs[4:])
    steps = [feed.replace(session, own.order_id, mid[44] + offset, 100) for offset in (-4, -3, -2)]
    port.frame(stamped(steps[:1], clock), gap=60)
    g.drain()
    read_momentum_sets(g, pairs[4:])
    port.frame(stamped(steps[1:] + [feed.execute(session, sell.order_id, 150)], clock), gap=60)
    g.drain()
    read_momentum_sets(g, pairs[4:])
    g.read_state(sessions=(52,), symbols=range(40, 45), participants=(110, 111, 112, 113, 114), orders=8,
                 levels=False)
    expect_momentum(g, 5, [(110, 40, DOWN, 1), (111, 41, UP, 1), (112, 42, UP, 1), (113, 43, UP, 1),
                           (114, 44, UP, 1)])


@test
def test_momentum_reuse(g):
    momentum_setup(g)
    clock = Clock()
    feed = g.feed
    port = g.ports[0]
    number, pairs = momentum_partners(g, 3)
    first, second, third = pairs
    session = feed.session(54, sorted(pair[1] for pair in pairs), sorted(pair[0] for pair in pairs) + [MAKER])
    sells = {}
    book = []
    for pair in pairs:
        book += quotes(feed, session, pair[1])
        sells[pair] = feed.add(session, pair[0], pair[1], ASK, Feed.mid(pair[1]) + 9, 150)
        book.append(sells[pair])
    port.frame(stamped(book, clock), gap=60)

    # first and second take ways 0 and 1, then both episodes expire
    opening = [drives(feed, session, pair[0], pair[1], UP, (-4,))[0] for pair in (first, second)]
    port.frame(stamped(opening, clock), gap=60)
    g.drain()
    read_momentum_sets(g, pairs[:1])

    # after the expiry the second takes way 0, the lowest free way, not its old one
    clock.tick(5_000_000)
    port.frame(stamped(drives(feed, session, second[0], second[1], UP, (-3,)), clock), gap=60)
    g.drain()
    read_momentum_sets(g, pairs[:1])
    later = [drives(feed, session, pair[0], pair[1], UP, (-3,))[0] for pair in (first, third)]
    port.frame(stamped(later, clock), gap=60)
    g.drain()
    read_momentum_sets(g, pairs[:1])

    # the second ignites from its new way
    port.frame(stamped(drives(feed, session, second[0], second[1], UP, (-2, -1))
                       + [feed.execute(session, sells[second].order_id, 150)], clock), gap=60)
    g.drain()
    read_momentum_sets(g, pairs[:1])
    g.script.read(MOMENTUM_EVICTIONS)
    g.read_state(sessions=(54,), participants=[pair[0] for pair in pairs], orders=0, levels=False)
    g.notes.append(f"momentum set {number}: " + " ".join(f"{p},{s}" for p, s in pairs))
    expect_momentum(g, 1, [(second[0], second[1], UP, 1)])


@test
def test_momentum_pending(g):
    momentum_setup(g, PANE_NS=62_500_000, SKEW_NS=2_000_000_000, IGN_NS=1_000_000)
    feed = g.feed
    port = g.ports[0]
    session = feed.session(56, range(46, 50), (116, 117, 118, 119, MAKER))
    mid = {symbol: Feed.mid(symbol) for symbol in range(46, 50)}
    start = T0 + 1_000_000
    boundary = start + 62_500_000
    book = quotes(feed, session, 46) + quotes(feed, session, 47) + quotes(feed, session, 48)
    sell = feed.add(session, 116, 46, ASK, mid[46] + 9, 300)
    short = feed.add(session, 117, 47, ASK, mid[47] + 12, 100)
    exact = feed.add(session, 117, 47, ASK, mid[47] + 13, 100)
    late = feed.add(session, 118, 48, ASK, mid[48] + 13, 100)
    msgs = book + [sell, short, exact, late] + drives(feed, session, 116, 46, UP, (-4,))
    port.frame(at(msgs, start, 1000), gap=60)
    g.drain()

    # IGN_NS and IGN_TICKS committed but pending until the next pane, so the
    # drives and the exit of this pane still use the active values
    g.configure(IGN_NS=100_000, IGN_TICKS=8)
    g.script.write(COMMIT, 1)
    port.frame(at(drives(feed, session, 116, 46, UP, (-3, -2)), start + 20_000, 10_000), gap=60)
    g.drain()
    read_momentum_sets(g, [(116, 46)])
    port.frame(at([feed.execute(session, sell.order_id, 100)], start + 500_000), gap=60)
    g.drain()
    read_momentum_sets(g, [(116, 46)])
    g.script.read(STATUS)

    # a drive is the epoch slot, and its deadline takes the new window
    ramp = drives(feed, session, 118, 48, UP, (-4, 0, 3))
    for msg, stamp in zip(ramp, (boundary - 50_000, boundary - 40_000, boundary + 10_000)):
        msg.timestamp = stamp
    port.frame(ramp, gap=60)
    g.drain()
    g.script.applied()
    read_momentum_sets(g, [(118, 48)])
    port.frame(at([feed.execute(session, late.order_id, 100)], boundary + 500_000), gap=60)
    g.drain()
    read_momentum_sets(g, [(118, 48)])
    g.read_active()

    # eight ticks beyond Rx, missed by one and met, in the new 100 us window
    begin = start + 64_000_000
    port.frame(at(drives(feed, session, 117, 47, UP, (-4, 0, 3)), begin, 1000), gap=60)
    g.drain()
    read_momentum_sets(g, [(117, 47)])
    fills = [feed.execute(session, order.order_id, 100) for order in (short, exact)]
    port.frame(at(fills, begin + 50_000, 1000), gap=60)
    g.drain()
    read_momentum_sets(g, [(117, 47)])

    # an exit is the epoch slot of IGN_TICKS back at 3
    begin = boundary + 62_500_000 - 100_000
    g.configure(IGN_TICKS=3)
    g.script.write(COMMIT, 1)
    msgs = quotes(feed, session, 49)
    held = feed.add(session, 119, 49, ASK, mid[49] + 10, 100)
    msgs += [held] + drives(feed, session, 119, 49, UP, (-4, -3, -2))
    port.frame(at(msgs, begin, 10_000), gap=60)
    g.drain()
    read_momentum_sets(g, [(119, 49)])
    port.frame(at([feed.execute(session, held.order_id, 100)], boundary + 62_500_000 + 10_000), gap=60)
    g.drain()
    g.script.applied()
    read_momentum_sets(g, [(119, 49)])
    g.read_active()
    g.read_state(sessions=(56,), symbols=range(46, 50), participants=(116, 117, 118, 119), orders=8,
                 levels=False)
    expect_momentum(g, 3, [(116, 46, UP, 1), (117, 47, UP, 1), (118, 48, UP, 0), (119, 49, UP, 1)])

# throttle output
US = 1000
HOUR_US = 3_600_000_000
THR_ENABLE = 1
THR_START = T0 + 1_000_000
IRQ_ALL = 0xFF
TRIGGER_MIX = ((ADD, 50), (CANCEL, 25), (REPLACE, 25))
STREAM_LEAD = 600


def thr_ctrl(enable=True, max_level=3):
    return (THR_ENABLE if enable else 0) | (max_level << 4)


def throttle_setup(g, **extra):
    """Rate triggers at the fourth message of a participant within a window of 1 ms,
    a throttle of 100 us and a hold-off of 150 us."""
    config = dict(PANE_NS=62_500, SKEW_NS=2_000_000_000, CLASS_ENABLE=CLASS_RATE, RATE_ON=3,
                  RATE_OFF=1, TOKEN_NS=1000, TOKEN_DEPTH=8, THR_CTRL=thr_ctrl(), THR_CLASS=CLASS_RATE,
                  THR_DURATION=100, THR_HOLD=150, **g.seeds())
    config.update(extra)
    g.setup(**config)
    g.script.write(IRQ_ENABLE, IRQ_ALL)


class Desk:
    """Participants on sessions of their own whose messages are made in time
    order from a plan, so that every stream time is exact."""

    def __init__(self, g, participants, first_session=0, symbols=range(8), start=THR_START):
        self.g = g
        self.start = start
        self.sessions = {participant: g.feed.session(first_session + number, symbols, (participant,))
                         for number, participant in enumerate(participants)}
        self.plan = []

    def at(self, time, participant, make=None):
        self.plan.append((time, len(self.plan), participant, make))

    def every(self, participant, first, last, step, make=None):
        for time in range(first, last + 1, step):
            self.at(time, participant, make)

    def beat(self, time, participant):
        self.at(time, participant, HEARTBEAT)

    def messages(self):
        feed = self.g.feed
        msgs = []
        for time, _, participant, make in sorted(self.plan):
            session = self.sessions[participant]
            if make == HEARTBEAT:
                msg = feed.heartbeat(session)
            elif make is not None:
                msg = make(session)
            else:
                msg = feed.event(session, TRIGGER_MIX, limit=40)
            msg.timestamp = self.start + time
            msgs.append(msg)
        self.plan = []
        return msgs

    def send(self, port=0, settled=True):
        packed(self.g.ports[port], self.messages())
        if settled:
            settle(self.g)
        else:
            self.g.send()


def settle(g):
    """A drain and then one sweep pass of idle slots."""
    g.drain()
    g.wait(2 * g.size["participants"])


def desk_epoch(g, desk, time, participant, **values):
    """Shadow writes, a commit, and a heartbeat at a time that crosses a pane boundary."""
    g.configure(**values)
    g.script.write(COMMIT, 1)
    desk.beat(time, participant)
    desk.send()
    g.script.applied()


def read_throttle(g, participants):
    for participant in participants:
        g.script.table_read(TABLE_THROTTLE, participant)


def throttle_finish(g, participants, **targets):
    """Reads at the end, and targets: the model's throttle outcomes in lower
    case and its event counters in upper case."""
    settle(g)
    read_throttle(g, participants)
    g.read_state(participants=participants[:4], orders=0, levels=False)
    for name, value in targets.items():
        g.notes.append(f"target {name if name.islower() else 'counter_' + name} {value}")


def throttle_scenario(g, participants, first_session=0):
    """The basic cases on one desk: a climb to the maximum with extensions at it,
    an end and its release, a trigger in the hold-off after an end, and a new
    raise after the hold-off."""
    climber, held, late, quiet = participants
    desk = Desk(g, participants, first_session)
    desk.every(climber, 0, 700 * US, 20 * US)
    for time in (0, 20, 40, 60, 180, 230):
        desk.at(time * US, held)
    desk.send()
    read_throttle(g, (climber, held))

    # the climber's end passes
    desk.beat(900 * US, quiet)
    desk.send()
    read_throttle(g, (climber, held))

    # a trigger just after an end inside the hold-off, one after the hold-off,
    # and the climber raised again from level 0
    desk.every(late, 1000 * US, 1060 * US, 20 * US)
    desk.at(1170 * US, late)
    desk.at(1220 * US, late)
    desk.at(1225 * US, climber)
    desk.send()

    # a software set and a release at once
    g.script.throttle_set(quiet, 2, 50, 20)
    read_throttle(g, (quiet,))
    desk.beat(1300 * US, quiet)
    desk.send()
    g.script.throttle_set(late, 0, 0, 10)


@test
def test_throttle_raise(g):
    throttle_setup(g)
    participants = (10, 11, 12, 13)
    throttle_scenario(g, participants)
    throttle_finish(g, participants, throttle_raises_min=8, throttle_level3_min=1,
                    throttle_ends_min=4, throttle_sets_min=2, THR_SOFTWARE=2)


@test
def test_throttle_smoke(g):
    throttle_setup(g)
    last = g.size["participants"] - 1
    participants = (last, last - 1, last // 2, 0)
    throttle_scenario(g, participants)
    throttle_finish(g, participants, throttle_raises_min=8, throttle_level3_min=1,
                    throttle_ends_min=4, throttle_sets_min=2, THR_SOFTWARE=2)


@test
def test_throttle_classes(g):
    throttle_setup(g, CLASS_ENABLE=CLASS_RATE | CLASS_CANCEL | CLASS_PAIR | CLASS_PATTERN,
                   RATE_ON=6, RATE_OFF=2, CANCEL_NUM=(1 << 16) | 1, CANCEL_DEN=1, CANCEL_MIN=3,
                   PAIR_ON=10, PAIR_OFF=4, SPOOF_MIN=1000, SPOOF_NUM=8, SPOOF_DEN=1, LAYER_LEVELS=4,
                   LAYER_MIN=400, LAYER_TICKS=3, PATTERN_NS=2_000_000,
                   THR_CLASS=CLASS_CANCEL | CLASS_PAIR | CLASS_SPOOF)
    feed = g.feed
    rater, pairer, canceller, spoofer, quiet = 20, 21, 22, 23, 24
    later = (25, 26, 27, 28)
    desk = Desk(g, (rater, pairer, canceller, spoofer, quiet) + later, symbols=range(8, 16))

    def add(symbol):
        return lambda session: feed.add(session, symbol=symbol)

    def cancel_first(session):
        return feed.cancel(session, next(iter(session.orders)))

    # rate alone, which THR_CLASS leaves out, pair alone, cancel alone, and a spoof
    for number in range(10):
        desk.at(number * 5 * US, rater, add(8 + number % 8))
    for number in range(12):
        desk.at(number * 5 * US + 1, pairer, add(9))
    for number in range(3):
        desk.at(number * 5 * US + 2, canceller, add(8 + number))
    for number in range(3):
        desk.at(20 * US + number * 5 * US + 2, canceller, cancel_first)
    episode = pattern_episode(g, desk.sessions[spoofer], spoofer, 12, ASK, "spoof")
    time = 3
    for group in episode:
        for msg in group:
            desk.at(time, spoofer, lambda session, msg=msg: msg)
            time += 2 * US
    desk.send()
    read_throttle(g, (rater, pairer, canceller, spoofer))

    # rate in THR_CLASS but not enabled, pair enabled but not in THR_CLASS
    desk_epoch(g, desk, 200 * US, quiet, CLASS_ENABLE=CLASS_CANCEL | CLASS_PAIR, THR_CLASS=CLASS_RATE)
    for number in range(12):
        desk.at(210 * US + number * 5 * US, later[0], add(13))
        desk.at(210 * US + number * 5 * US + 1, later[1], add(14 - number % 2))
    desk.send()

    # both enabled and in THR_CLASS
    desk_epoch(g, desk, 400 * US, quiet, CLASS_ENABLE=CLASS_RATE | CLASS_PAIR,
               THR_CLASS=CLASS_RATE | CLASS_PAIR)
    for number in range(12):
        desk.at(410 * US + number * 5 * US, later[2], add(8 + number % 8))
        desk.at(410 * US + number * 5 * US + 1, later[3], add(15))
    desk.send()
    throttle_finish(g, (rater, pairer, canceller, spoofer) + later, throttle_raises_min=5)
    g.notes.append("target pattern_alerts 1")


@test
def test_throttle_suspect(g):
    throttle_setup(g)
    feed = g.feed
    abuser, gapped, returning, quiet = 30, 31, 32, 33
    suspect, quarantined, clean = 20, 21, 22
    desk = Desk(g, (abuser, gapped, returning, quiet), symbols=(suspect, clean))

    def on(symbol):
        return lambda session: feed.add(session, symbol=symbol)

    # a duplicate order ID makes the symbol suspect
    held = []

    def first(session):
        held.append(feed.add(session, symbol=suspect))
        return held[0]

    def duplicate(session):
        order = held[0]
        return feed.sequence(session, Msg(ADD, session.number, 0, abuser, suspect, BID, order.order_id,
                                          order.price + 1, 10))

    desk.at(0, abuser, first)
    desk.at(1 * US, abuser, duplicate)
    desk.every(abuser, 5 * US, 50 * US, 5 * US, on(suspect))
    desk.send()
    g.script.table_read(TABLE_SYMBOL, suspect)
    read_throttle(g, (abuser,))

    # the same participant on a clean symbol is raised at once
    desk.at(60 * US, abuser, on(clean))
    desk.send()

    # a gap quarantines the other session's symbol
    session = desk.sessions[gapped]
    session.symbols = [quarantined]
    desk.every(gapped, 70 * US, 75 * US, 5 * US)
    desk.send(settled=False)
    feed.skip(session, 2)
    desk.every(gapped, 80 * US, 120 * US, 5 * US)
    desk.send()
    g.script.table_read(TABLE_SYMBOL, quarantined)
    read_throttle(g, (gapped,))

    # resynchronized, both symbols raise again for participants of their own
    g.script.session_resync(session.number, session.seq)
    for symbol in (suspect, quarantined):
        g.script.symbol_resync(symbol)
        feed.forget_symbol(symbol)
    desk.sessions[returning].symbols = [suspect]
    desk.every(returning, 200 * US, 230 * US, 5 * US)
    desk.every(gapped, 200 * US + 1, 230 * US + 1, 5 * US)
    desk.send()
    throttle_finish(g, (abuser, gapped, returning), throttle_raises_min=3, SUSPECT_SYMBOLS=1, GAPS=1,
                    SUPPRESSED_SYMBOL=1)


@test
def test_throttle_seed_switch(g):
    throttle_setup(g, CLASS_ENABLE=CLASS_PAIR, PAIR_ON=30, PAIR_OFF=10, THR_CLASS=CLASS_PAIR,
                   THR_DURATION=500, THR_HOLD=2000)
    busy = list(range(40, 48))
    abuser, quiet = 48, 49
    desk = Desk(g, busy + [abuser, quiet], symbols=range(16))
    feed = g.feed

    def on_first(session):
        return feed.add(session, symbol=0)

    # busy participants over many symbols, below the pair threshold on each
    for number in range(100):
        for index, participant in enumerate(busy):
            desk.at(number * 8 * US + index, participant)
    desk.send()
    read_throttle(g, busy)

    # new seeds, then the window in which pair estimates are padded: busy
    # participants and a real abuser raise pair alerts and no throttle
    desk_epoch(g, desk, 850 * US, quiet, **g.seeds())
    restart = 850 * US
    for number in range(50):
        for index, participant in enumerate(busy):
            desk.at(restart + 20 * US + number * 16 * US + index, participant)
    for number in range(40):
        desk.at(restart + 100 * US + number * 5 * US + 9, abuser, on_first)
    desk.send()
    read_throttle(g, busy + [abuser])

    # after the window the abuser is throttled and nobody else
    after = restart + 17 * 62_500 + 50 * US
    for number in range(30):
        for index, participant in enumerate(busy):
            desk.at(after + number * 20 * US + index, participant)
    for number in range(40):
        desk.at(after + number * 5 * US + 9, abuser, on_first)
    desk.send()
    throttle_finish(g, busy + [abuser], throttle_raises_min=1, throttle_raises_max=1,
                    throttle_unraised=",".join(map(str, busy)), ALERTS=2)


@test
def test_throttle_caps(g):
    throttle_setup(g, THR_DURATION=400, THR_HOLD=20)
    top = (50, 51)
    fresh, quiet = 52, 53
    desk = Desk(g, top + (fresh, quiet))
    for participant in top:
        desk.every(participant, participant - 50, 300 * US, 10 * US)
    desk.send()
    read_throttle(g, top)

    # the caps change at an epoch whose slot is a trigger, while both are held
    # at level 3 and go on triggering
    g.configure(THR_CAP1=900, THR_CAP3=10)
    g.script.write(COMMIT, 1)
    for time in (305, 306, 307, 313):
        desk.at(time * US, fresh)
    for participant in top:
        desk.every(participant, 320 * US, 600 * US, 10 * US)
    desk.send()
    g.script.applied()
    read_throttle(g, top + (fresh,))

    # a refresh, and a second one during its pass
    g.script.throttle_refresh()
    g.script.throttle_refresh()
    settle(g)

    # an epoch that changes no cap, then the largest caps
    desk_epoch(g, desk, 700 * US, quiet, THR_HOLD=30)
    desk_epoch(g, desk, 800 * US, quiet, THR_CAP1=0x3FFF, THR_CAP2=0x3FFF, THR_CAP3=0x3FFF)
    g.script.throttle_refresh()
    throttle_finish(g, top + (fresh,), throttle_raises_min=7, throttle_level3_min=2, THR_SOFTWARE=3)


@test
def test_throttle_duration(g):
    throttle_setup(g, THR_DURATION=HOUR_US, THR_HOLD=100)
    early, later, quiet = 54, 55, 56
    desk = Desk(g, (early, later, quiet))
    desk.every(early, 0, 30 * US, 10 * US)
    desk.send()
    read_throttle(g, (early,))

    # a duration of one minute from the epoch on: the second raise keeps the hour
    desk_epoch(g, desk, 200 * US, quiet, THR_DURATION=60_000_000)
    desk.every(early, 300 * US, 330 * US, 10 * US)
    desk.every(later, 300 * US + 1, 330 * US + 1, 10 * US)
    desk.send()
    read_throttle(g, (early, later))

    # a minute and a second later only the later participant has ended
    jump = 61_000_000 * US
    g.script.time(desk.start + jump)
    desk.beat(jump, quiet)
    desk.send()
    throttle_finish(g, (early, later), throttle_raises_min=3, throttle_ends_min=1)


@test
def test_throttle_guard(g):
    throttle_setup(g, THR_CTRL=thr_ctrl(True, 1), THR_DURATION=2000, THR_HOLD=1000)
    abuser, other, quiet = 60, 61, 62
    desk = Desk(g, (abuser, other, quiet))
    desk.every(abuser, 0, 100 * US, 5 * US)
    desk.send()

    # released by software while its window still holds the abuse
    desk.beat(400 * US, quiet)
    desk.send()
    g.script.throttle_set(abuser, 0, 0, 800)
    read_throttle(g, (abuser,))

    # triggers inside the guard change nothing, and one after it raises
    desk.every(abuser, 410 * US, 450 * US, 10 * US)
    desk.send()
    read_throttle(g, (abuser,))
    desk.at(1250 * US, abuser)
    desk.send()
    read_throttle(g, (abuser,))

    # a set above the maximum level, a set out of range and a release of an open entry
    g.script.throttle_set(other, 3, 300, 50)
    g.script.throttle_set(g.size["participants"] + 5, 2, 100, 100)
    g.script.throttle_set(quiet, 0, 0, 0)
    read_throttle(g, (other, quiet))
    desk.every(other, 1400 * US, 1440 * US, 10 * US)
    desk.send()
    read_throttle(g, (other,))
    desk.beat(4000 * US, quiet)
    desk.send()
    throttle_finish(g, (abuser, other, quiet), throttle_raises_min=2, throttle_sets_min=3,
                    throttle_ends_min=2, THR_SOFTWARE=3)


@test
def test_throttle_sweep(g):
    """Run with the gateway stalled from the first raise on."""
    throttle_setup(g, THR_DURATION=1000, THR_HOLD=1000)
    ender = 70
    raised = list(range(71, 85))
    newcomer, quiet = 85, 86
    more = list(range(87, 91))
    desk = Desk(g, [ender] + raised + [newcomer, quiet] + more)
    desk.every(ender, 0, 3 * US, 1 * US)
    for index, participant in enumerate(raised):
        desk.every(participant, 100 * US + index * 4 * US, 103 * US + index * 4 * US, 1 * US)
    desk.send()

    # one FIFO entry left: the ender's end and the newcomer's raise a slot apart
    desk.every(newcomer, 900 * US, 902 * US, 1 * US)
    desk.beat(1010 * US, quiet)
    desk.at(1010 * US + 1, newcomer)
    desk.send()

    # the FIFO full: deferred raises
    for index, participant in enumerate(more):
        desk.every(participant, 1100 * US + index * 4 * US, 1103 * US + index * 4 * US, 1 * US)
    desk.send()
    read_throttle(g, [ender, newcomer] + more)
    g.script.read(IRQ_STATUS)

    # the stall ends and the sweep sends what was deferred
    g.wait(8000)
    throttle_finish(g, [ender, newcomer] + raised + more, throttle_raises_min=20, throttle_deferred_min=4)


@test
def test_throttle_limits(g):
    throttle_setup(g, TOKEN_DEPTH=0, THR_DURATION=5000, THR_HOLD=1000)
    first = list(range(100, 108))
    second = list(range(110, 130))
    quiet = 130
    desk = Desk(g, first + second + [quiet])

    # no alert at all under a bucket of depth zero
    for index, participant in enumerate(first):
        desk.every(participant, index * 10 * US, index * 10 * US + 6 * US, 2 * US)
    desk.send()

    # a stalled record stream and a full alert FIFO
    desk_epoch(g, desk, 200 * US, quiet, TOKEN_DEPTH=8, TOKEN_NS=1)
    g.script.backpressure(100)
    for index, participant in enumerate(second):
        desk.every(participant, 300 * US + index * 5 * US, 304 * US + index * 5 * US, 1 * US)
    desk.send(settled=False)
    g.wait(4000)
    g.script.backpressure(0)
    throttle_finish(g, first + second, SUPPRESSED_RATE=1, ALERT_DROPPED=1, throttle_raises_min=28)


@test
def test_throttle_stall(g):
    """Run with the gateway stalled for longer than a sweep pass after every few beats."""
    throttle_setup(g, THR_DURATION=30, THR_HOLD=40)
    participants = list(range(0, 80, 2))
    quiet = 81
    desk = Desk(g, participants + [quiet])
    for round_number in range(4):
        base = round_number * 200 * US
        for index, participant in enumerate(participants):
            desk.every(participant, base + index * US, base + index * US + 40 * US, 10 * US)
        desk.send()
    desk.beat(1000 * US, quiet)
    desk.send()
    throttle_finish(g, participants, throttle_raises_min=80, throttle_ends_min=40)


@test
def test_throttle_release_all(g):
    """Run with the gateway stalled from the first raise on."""
    throttle_setup(g, THR_DURATION=5000, THR_HOLD=10)
    participants = list(range(140, 160))
    quiet = 160
    desk = Desk(g, participants + [quiet])
    for index, participant in enumerate(participants):
        desk.every(participant, index * 4 * US, index * 4 * US + 3 * US, 1 * US)
    desk.send()

    # a release-all, a refresh and a set behind a full FIFO, raises behind
    # them, and a second release-all before the sweep's pass, which is held
    # until the first has entered the FIFO once the stall is over
    g.script.throttle_release_all()
    g.script.throttle_refresh()
    g.script.throttle_set(quiet, 2, 100, 0)
    for index, participant in enumerate(participants[:5]):
        desk.at(200 * US + index * US, participant)
    desk.send(settled=False)
    g.script.throttle_release_all()
    settle(g)
    read_throttle(g, participants[:6] + [quiet])
    throttle_finish(g, participants, THR_SOFTWARE=4, throttle_deferred_min=4, throttle_raises_min=25,
                    throttle_sets_min=1)


@test
def test_throttle_silence(g):
    throttle_setup(g, THR_DURATION=HOUR_US, THR_HOLD=100)
    hour, longer, set_hour, quiet = 163, 164, 165, 166
    desk = Desk(g, (hour, longer, set_hour, quiet))
    desk.every(hour, 0, 30 * US, 10 * US)
    desk.send()
    g.script.throttle_set(longer, 2, 4_000_000_000, 0)
    g.script.throttle_set(set_hour, 1, HOUR_US, 0)

    # no message at all: nothing ends
    g.wait(20_000)
    read_throttle(g, (hour, longer, set_hour))

    # one jump of more than an hour
    jump = (HOUR_US + 100_000_000) * US
    g.script.time(desk.start + jump)
    desk.beat(jump, quiet)
    desk.send()
    throttle_finish(g, (hour, longer, set_hour), throttle_raises_min=1, throttle_ends_min=2,
                    throttle_sets_min=2, THR_SOFTWARE=2)


@test
def test_throttle_disabled(g):
    throttle_setup(g, THR_CTRL=thr_ctrl(False, 3), THR_DURATION=100, THR_HOLD=50)
    abuser, set_one, other, quiet = 170, 171, 172, 173
    desk = Desk(g, (abuser, set_one, other, quiet))

    # triggers do nothing, a software set works and ends
    desk.every(abuser, 0, 50 * US, 5 * US)
    desk.send()
    g.script.throttle_set(set_one, 2, 50, 0)
    desk.beat(150 * US, quiet)
    desk.send()
    read_throttle(g, (abuser, set_one))

    # enabled at an epoch
    desk_epoch(g, desk, 200 * US, quiet, THR_CTRL=thr_ctrl(True, 3))
    desk.every(abuser, 210 * US, 230 * US, 5 * US)
    desk.every(other, 210 * US + 1, 240 * US + 1, 5 * US)
    desk.send()
    read_throttle(g, (abuser, other))

    # disabled again while both are held: triggers extend nothing, ends still release
    desk_epoch(g, desk, 260 * US, quiet, THR_CTRL=thr_ctrl(False, 3))
    desk.every(abuser, 270 * US, 400 * US, 10 * US)
    g.script.throttle_refresh()
    desk.send()
    throttle_finish(g, (abuser, set_one, other), throttle_raises_min=2, throttle_ends_min=3,
                    throttle_sets_min=1, THR_SOFTWARE=2)


@test
def test_throttle_settings(g):
    throttle_setup(g, THR_DURATION=200, THR_HOLD=40)
    groups = [list(range(180 + 8 * number, 188 + 8 * number)) for number in range(4)]
    quiet = 179
    desk = Desk(g, sum(groups, []) + [quiet])

    def stream(participants, first, last):
        for index, participant in enumerate(participants):
            desk.every(participant, first + index * 100, last + index * 100, 10 * US)

    stream(groups[0], 0, 300 * US)
    desk.send()

    # every setting at an epoch in the middle of a stream, committed once the
    # stream has been running for a while
    steps = (
        dict(THR_CTRL=thr_ctrl(True, 1), THR_CLASS=CLASS_RATE | CLASS_CANCEL, THR_DURATION=500,
             THR_HOLD=20, THR_CAP1=500, THR_CAP2=100, THR_CAP3=25),
        dict(THR_CTRL=thr_ctrl(True, 0), THR_DURATION=50, THR_HOLD=400, THR_CAP2=99),
        dict(THR_CTRL=thr_ctrl(True, 2), THR_CLASS=CLASS_CANCEL, THR_HOLD=10),
        dict(THR_CTRL=thr_ctrl(False, 2), THR_CLASS=CLASS_RATE),
        dict(THR_CTRL=thr_ctrl(True, 3), THR_DURATION=100, THR_HOLD=30, THR_CAP1=1000,
             THR_CAP2=200, THR_CAP3=50),
    )
    for number, values in enumerate(steps):
        base = (400 + 400 * number) * US
        g.configure(**values)
        stream(groups[0] + groups[1 + number % 3], base, base + 300 * US)
        desk.send(settled=False)
        g.script.wait(STREAM_LEAD)
        g.script.write(COMMIT, 1)
        settle(g)
        g.script.applied()
        read_throttle(g, groups[0][:2] + groups[1 + number % 3][:2])
    g.read_active()
    throttle_finish(g, sum(groups, []), throttle_raises_min=40, throttle_level3_min=8)


@test
def test_throttle_core_reset(g):
    """Run with the gateway stalled from the first raise on."""
    throttle_setup(g)
    participants = list(range(190, 200))
    quiet = 200
    desk = Desk(g, participants + [quiet])
    for index, participant in enumerate(participants):
        desk.every(participant, index * 4 * US, index * 4 * US + 3 * US, 1 * US)
    desk.send()

    # a beat held at the reset, and an APB read in the first cycle after it
    g.script.reset("core", 20)
    g.script.read(ID)
    clean_setup_again(g)
    g.script.write(IRQ_ENABLE, IRQ_ALL)
    for session in desk.sessions.values():
        session.orders.clear()
    for index, participant in enumerate(participants):
        desk.every(participant, 100 * US + index * 4 * US, 103 * US + index * 4 * US, 1 * US)
    desk.send()
    throttle_finish(g, participants, throttle_raises_min=10)


@test
def test_throttle_table(g):
    throttle_setup(g, THR_DURATION=300, THR_HOLD=60)
    one, two, three, software, released, streamed, quiet = 210, 211, 212, 213, 214, 215, 216
    desk = Desk(g, (one, two, three, software, released, streamed, quiet))
    desk.every(one, 0, 30 * US, 10 * US)
    desk.every(two, 1, 100 * US + 1, 10 * US)
    desk.every(three, 2, 200 * US + 2, 10 * US)
    desk.send()
    g.script.throttle_set(software, 2, 1000, 500)
    g.script.throttle_set(released, 3, 1000, 0)
    g.script.throttle_set(released, 0, 0, 100)
    read_throttle(g, range(208, 218))
    for index in (0, g.size["participants"] - 1, g.size["participants"], 0xFFFF):
        g.script.table_read(TABLE_THROTTLE, index)

    # reads of an entry while its participant triggers around them, each
    # response read as soon as the command is done
    desk.every(streamed, 250 * US, 550 * US, US // 2)
    desk.send(settled=False)
    for _ in range(12):
        g.script.table_read(TABLE_THROTTLE, streamed)
        g.script.table_read(TABLE_THROTTLE, one)
    settle(g)

    # ends passed, then a release-all
    desk.beat(700 * US, quiet)
    desk.send()
    read_throttle(g, range(208, 218))
    g.script.throttle_release_all()
    read_throttle(g, range(208, 218))
    throttle_finish(g, (one, two, three, software, released, streamed), throttle_raises_min=6,
                    throttle_level3_min=1, throttle_sets_min=3)


@test
def test_throttle_line_rate(g, frames=60):
    """Every accepted event a trigger at line rate on both ports, with a rate
    alert at the end of every burst of a hot participant."""
    g.speed = 32
    g.tagged = 0.5
    g.setup(PANE_NS=6250, SKEW_NS=0x04000000, CLASS_ENABLE=CLASS_RATE | CLASS_PAIR, RATE_ON=0,
            RATE_OFF=0, PAIR_ON=RATE_BURST - 1, PAIR_OFF=6, TOKEN_NS=1, TOKEN_DEPTH=255,
            THR_CTRL=thr_ctrl(), THR_CLASS=CLASS_RATE | CLASS_PAIR, THR_DURATION=2, THR_HOLD=1,
            **g.seeds())
    g.script.write(IRQ_ENABLE, IRQ_ALL)
    participants = g.size["participants"]
    symbols = g.size["symbols"]
    background = range(participants * 3 // 4)
    hot = list(range(participants * 3 // 4, participants))
    half = len(hot) // 2

    # each participant's one rate alert, raised apart before the traffic
    warm = g.feed.session(16, range(symbols), range(participants))
    msgs = [g.feed.add(warm, participant=participant) for participant in range(participants)]
    for first in range(0, len(msgs), 4):
        g.ports[0].frame(msgs[first:first + 4], gap=80)
    g.drain()

    for port in (0, 1):
        sessions = [g.feed.session(8 * port + number, range(symbols), background)
                    for number in range(6)]
        hot_sessions = [g.feed.session(8 * port + number, (symbols - 1 - 2 * number - port,),
                                       hot[half * port:half * (port + 1)])
                        for number in (6, 7)]
        hot_frames(g, port, frames, sessions, hot_sessions, hot[half * port:half * (port + 1)],
                   RATE_BURST)
    g.drain()
    g.read_state(sessions=range(16), participants=hot[:4], orders=0, levels=False)
    read_throttle(g, hot[:8] + list(background)[:8])
    g.notes.append(f"target throttle_raises_min {participants}")
    g.notes.append(f"target counter_ALERTS {participants + 40}")


@test
def test_replace_suspect(g):
    throttle_setup(g, CLASS_ENABLE=CLASS_RATE | CLASS_SPOOF, RATE_ON=1, RATE_OFF=0, TOKEN_DEPTH=255,
                   CROSS_GRACE_NS=1000, SPOOF_MIN=1, SPOOF_NUM=1, SPOOF_DEN=1,
                   THR_CLASS=CLASS_RATE | CLASS_SPOOF)
    feed = g.feed
    script = g.script
    clock = Clock()
    participants = []

    def send(msgs):
        packed(g.ports[0], stamped(msgs, clock, 400))
        settle(g)

    def read(symbol, trader, other):
        script.table_read(TABLE_SYMBOL, symbol)
        read_throttle(g, (trader, other))
        script.counters()
        participants.extend((trader, other))

    # crossed beyond the grace at the replace's second operation
    trader, other, symbol = 40, 41, 20
    session = feed.session(20, (symbol,), (trader, other))
    bid = feed.add(session, trader, symbol, BID, 100, 10)
    msgs = [bid, feed.add(session, other, symbol, ASK, 109, 10), feed.add(session, other, symbol, BID, 112, 10)]
    msgs += [feed.heartbeat(session) for _ in range(4)]
    send(msgs + [feed.replace(session, bid.order_id, 111, 6)])
    read(symbol, trader, other)

    # the level overflows at the replace's second operation
    trader, other, symbol = 42, 43, 21
    session = feed.session(21, (symbol,), (trader, other))
    bid = feed.add(session, trader, symbol, BID, 290, 1)
    msgs = [bid, feed.add(session, other, symbol, BID, 400, MASK32)]
    send(msgs + [feed.replace(session, bid.order_id, 400, 5)])
    read(symbol, trader, other)

    # spoofing pulls by such replaces, an overflow and a crossing, placed after
    # the trader's hold-off so that a trigger would raise it again
    for trader, other, symbol, crossed in ((44, 45, 22, False), (46, 47, 23, True)):
        session = feed.session(symbol, (symbol,), (trader, other))
        ask = feed.add(session, trader, symbol, ASK, 110, 6)
        msgs = [ask, feed.add(session, other, symbol, ASK, 112 if crossed else 120, 10 if crossed else MASK32)]
        bid = feed.add(session, trader, symbol, BID, 100, 5)
        msgs += [bid, feed.execute(session, bid.order_id, 2)]
        if crossed:
            msgs.append(feed.add(session, other, symbol, BID, 115, 10))
        send(msgs)
        read_pattern_sets(g, [(trader, symbol)])
        clock.tick(200 * US)
        send([feed.replace(session, ask.order_id, 130 if crossed else 120, 5)])
        read_pattern_sets(g, [(trader, symbol)])
        read(symbol, trader, other)

    throttle_finish(g, participants, CROSSED=2, AGG_OVERFLOW=2, SUSPECT_SYMBOLS=4, SUPPRESSED_SYMBOL=2,
                    throttle_unraised="40,42")
    g.notes.append("target pattern_alerts 0")


CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")


def cases():
    if not os.path.isdir(CASES):
        return []
    return sorted(name for name in os.listdir(CASES) if os.path.isdir(os.path.join(CASES, name)))


def copy_case(name, out, build):
    """A directed case written by hand: its script and frame files as they are."""
    folder = os.path.join(CASES, name)
    if not os.path.exists(os.path.join(folder, "stim.txt")):
        raise SystemExit(f"case {name} has no stim.txt")
    for entry in sorted(os.listdir(folder)):
        with open(os.path.join(folder, entry), "rb") as source:
            data = source.read()
        with open(os.path.join(out, entry), "wb") as target:
            target.write(data)
    with open(os.path.join(out, "gen.log"), "w") as handle:
        handle.write(f"test {name} build {build}\n")
        handle.write(f"directed case copied from the case folder {name}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("test", choices=sorted(TESTS) + cases())
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    parser.add_argument("--build", choices=sorted(SIZES), default="reduced")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    if args.test not in TESTS:
        copy_case(args.test, args.out, args.build)
        return 0
    gen = Gen(args.test, args.seed, args.out, args.build)
    TESTS[args.test](gen)
    gen.finish()
    return 0


if __name__ == "__main__":
    sys.exit(main())
