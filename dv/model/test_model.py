import os
import sys

import pytest

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import vq_exact  # noqa: E402
import vq_ingest_model as ingest  # noqa: E402
from vq_model import (  # noqa: E402
    ADD, CANCEL, EXECUTE, HEARTBEAT, PARTIAL, REPLACE, CAUSES, SHADOW_ADDR, THR_CAPS, THR_ENDED, THR_RAISE,
    THR_KIND_NAMES, THR_REFRESH, THR_RELEASE, THR_RELEASE_ALL, THR_RESEND, THR_SET, Episode, Model,
    PatternTracker, Symbol, crc16, crc16_fast, encode_message, order_bucket, order_buckets,
    pattern_set, sketch_column,
)

NOW = 10_000_000_000
PANE = 6_250_000


class Feed:
    """Drives a model with messages on port 0, one index each."""

    def __init__(self, build="full"):
        self.model = Model(build)
        self.index = 0
        self.seq = {}

    def send(self, msg_type, session=0, seq=None, time=NOW, **fields):
        if seq is None:
            seq = self.seq.get(session, 1)
        if msg_type != HEARTBEAT:
            self.seq[session] = seq + 1
        else:
            self.seq[session] = seq
        data = encode_message(msg_type, session=session, seq=seq, **fields)
        result = self.model.message(0, self.index, data, time)
        self.index += 1
        return result

    def cause(self, result):
        return {code: name for name, code in CAUSES.items()}.get(result.cause, "ACCEPTED")

    def write(self, addr, data):
        assert self.model.apb_write(addr, data) == 0

    def read(self, addr):
        data, error = self.model.apb_read(addr)
        assert error == 0
        return data

    def table(self, table, index=0, data=0):
        return self.model.command(3, table, index, data)


# hashes and crc

def test_crc_check_value():
    assert crc16(b"123456789") == 0x29B1
    assert crc16_fast(b"123456789") == 0x29B1


def test_order_bucket_by_hand():
    # 0x9E3779B1 >> 19
    assert order_bucket(0, 0, 1, 13) == 0x13C6
    # session 1 sets bit 26 of the key: 0x04000000 * 0x85EBCA77 keeps 0xDC000000
    assert order_bucket(1, 1, 0, 13) == 0xDC000000 >> 19
    assert order_bucket(0, 0, 1, 8) == 0x9E


def test_sketch_column_by_hand():
    assert sketch_column(0x00010002, 0x10, 12) == 0x001
    assert sketch_column(0x00010002, 0x11, 12) == 0x001
    assert sketch_column(0xFFFFFFFF, 0, 12) == 0xFFF


# checks and sequence rules

def test_crc_reject_counts_and_changes_nothing():
    feed = Feed()
    data = bytearray(encode_message(ADD, session=1, seq=5, qty=1, timestamp=1))
    data[31] ^= 1
    result = feed.model.message(0, 0, bytes(data), NOW)
    assert feed.cause(result) == "CRC"
    assert feed.model.sessions[1].state == 0
    assert feed.read(0x404) == 1
    assert feed.read(0x500) == 1


def test_sequence_rules():
    feed = Feed()
    assert feed.cause(feed.send(HEARTBEAT, session=2, seq=100, timestamp=1)) == "ACCEPTED"
    session = feed.model.sessions[2]
    assert (session.state, session.expected) == (1, 100)
    feed.send(ADD, session=2, seq=100, order_id=1, price=10, qty=1, timestamp=2)
    assert session.expected == 101
    assert feed.cause(feed.send(ADD, session=2, seq=99, order_id=2, price=10, qty=1)) == "DUPLICATE"
    assert feed.cause(feed.send(ADD, session=2, seq=99, retrans=1, order_id=2, price=10, qty=1)) == "REPLAY"
    result = feed.send(ADD, session=2, seq=105, order_id=3, price=10, qty=1, timestamp=3)
    assert result.gap and feed.cause(result) == "ACCEPTED"
    assert (session.state, session.expected) == (2, 106)
    assert feed.read(0x480) == 1
    # a heartbeat above expected opens a gap and takes its own number as expected
    feed.send(HEARTBEAT, session=2, seq=110, timestamp=4)
    assert session.expected == 110
    assert feed.read(0x480) == 2


def test_rejected_message_advances_expected():
    feed = Feed()
    feed.send(ADD, session=3, seq=1, order_id=1, price=5, qty=1, timestamp=1)
    bad = encode_message(9, session=3, seq=2)
    assert feed.cause(feed.model.message(0, 9, bad, NOW)) == "UNKNOWN_TYPE"
    assert feed.model.sessions[3].expected == 3
    # the same number again is now a duplicate, not a gap
    assert feed.cause(feed.send(CANCEL, session=3, seq=2, order_id=1)) == "DUPLICATE"
    assert feed.read(0x480) == 0


def test_check_order():
    feed = Feed("reduced")
    assert feed.cause(feed.send(ADD, session=64, seq=1)) == "SESSION_RANGE"
    assert feed.cause(feed.send(ADD, session=0, seq=1, symbol=64, qty=1)) == "SYMBOL_RANGE"
    assert feed.cause(feed.send(ADD, session=0, seq=2, participant=256, qty=1)) == "PARTICIPANT_RANGE"
    feed.model.command(4, 0, 7, 100 | (200 << 32) | (50 << 64))
    assert feed.cause(feed.send(ADD, seq=3, symbol=7, price=99, qty=1)) == "PRICE_RANGE"
    assert feed.cause(feed.send(ADD, seq=4, symbol=7, price=100, qty=51)) == "QTY_RANGE"
    assert feed.cause(feed.send(ADD, seq=5, symbol=7, price=200, qty=0)) == "QTY_RANGE"
    assert feed.cause(feed.send(CANCEL, seq=6, symbol=7, qty=0, order_id=9)) == "UNKNOWN_ORDER"
    skewed = NOW + 1_000_001
    assert feed.cause(feed.send(ADD, seq=7, symbol=7, price=150, qty=5, timestamp=skewed)) == "TIME_SKEW"
    assert feed.cause(feed.send(ADD, seq=8, symbol=7, price=150, qty=5, timestamp=NOW + 1_000_000)) == "ACCEPTED"
    assert feed.table(0, 7) == 100 | (200 << 32) | (50 << 64)


# order table and book

def test_book_levels_and_best_prices():
    feed = Feed()
    feed.send(ADD, order_id=1, symbol=4, side=0, price=100, qty=10, timestamp=1)
    feed.send(ADD, order_id=2, symbol=4, side=0, price=101, qty=5, timestamp=2)
    feed.send(ADD, order_id=3, symbol=4, side=1, price=105, qty=7, timestamp=3)
    status = feed.table(2, 4)
    assert (status >> 8) & 3 == 3
    assert (status >> 32) & 0xFFFFFFFF == 101
    assert (status >> 64) & 0xFFFFFFFF == 105

    feed.send(PARTIAL, order_id=2, symbol=4, side=0, qty=2, timestamp=4)
    assert feed.table(4, 4, 101 << 32) == 3
    feed.send(EXECUTE, order_id=2, symbol=4, side=0, qty=3, price=999, timestamp=5)
    assert feed.table(4, 4, 101 << 32) == 0
    assert (feed.table(2, 4) >> 32) & 0xFFFFFFFF == 100
    assert feed.table(3, 0, 2) == 0

    feed.send(REPLACE, order_id=1, symbol=4, side=0, price=102, qty=4, timestamp=6)
    order = feed.table(3, 0, 1)
    assert order & 1
    assert (order >> 64) & 0xFFFFFFFF == 102
    assert (order >> 96) & 0xFFFFFFFF == 4
    assert (order >> 128) & 0xFFFFFFFF == 1
    assert feed.table(4, 4, 100 << 32) == 0
    assert feed.table(4, 4, 102 << 32) == 4

    feed.send(CANCEL, order_id=3, symbol=4, side=1, timestamp=7)
    assert (feed.table(2, 4) >> 9) & 1 == 0
    assert feed.model.symbols[4].suspect is False


def test_suspect_causes():
    feed = Feed()
    feed.send(ADD, order_id=1, symbol=1, price=10, qty=5, timestamp=1)
    assert feed.cause(feed.send(ADD, order_id=1, symbol=1, price=10, qty=5)) == "DUP_ORDER"
    assert feed.model.symbols[1].suspect
    feed.send(ADD, order_id=2, symbol=2, price=10, qty=5, timestamp=1)
    assert feed.cause(feed.send(CANCEL, order_id=2, symbol=2, side=1)) == "FIELD_MISMATCH"
    feed.send(ADD, order_id=3, symbol=3, price=10, qty=5, timestamp=1)
    assert feed.cause(feed.send(EXECUTE, order_id=3, symbol=3, qty=6)) == "OVER_RESTING"
    assert feed.cause(feed.send(CANCEL, order_id=99, symbol=5)) == "UNKNOWN_ORDER"
    assert [feed.model.symbols[i].suspect for i in range(1, 6)] == [True, True, True, False, False]
    assert feed.read(0x4A4) == 3
    assert feed.read(0x014) & 1


def test_symbol_resync_makes_orders_stale():
    feed = Feed()
    feed.send(ADD, order_id=1, symbol=6, price=10, qty=5, timestamp=1)
    feed.model.command(2, 0, 6, 0)
    assert (feed.table(2, 6) >> 4) & 0xF == 1
    assert feed.cause(feed.send(CANCEL, order_id=1, symbol=6)) == "STALE_ORDER"
    # a stale entry is free, so the key can be added again
    assert feed.cause(feed.send(ADD, order_id=1, symbol=6, price=11, qty=2)) == "ACCEPTED"
    assert feed.table(4, 6, 11 << 32) == 2


def test_crossed_book_grace():
    feed = Feed()
    feed.write(0x110, 1000)
    feed.write(0x010, 1)
    feed.send(ADD, order_id=1, symbol=9, side=1, price=100, qty=1, timestamp=10_000)
    feed.send(ADD, order_id=2, symbol=9, side=0, price=100, qty=1, timestamp=10_100)
    assert feed.model.symbols[9].cross_time == 10_100
    feed.send(ADD, order_id=3, symbol=9, side=0, price=90, qty=1, timestamp=11_100)
    assert not feed.model.symbols[9].suspect
    feed.send(ADD, order_id=4, symbol=9, side=0, price=91, qty=1, timestamp=11_101)
    assert feed.model.symbols[9].suspect
    assert feed.read(0x4A0) == 1
    assert (feed.table(2, 9) >> 96) & 1


def test_aggregate_overflow():
    feed = Feed()
    feed.send(ADD, order_id=1, symbol=1, price=10, qty=0xFFFFFFFF, timestamp=1)
    assert feed.cause(feed.send(ADD, order_id=2, symbol=1, price=10, qty=1, timestamp=2)) == "ACCEPTED"
    assert feed.read(0x49C) == 1
    assert feed.model.symbols[1].suspect
    assert feed.table(4, 1, 10 << 32) == 0xFFFFFFFF


# panes

def test_panes_and_pane_records():
    feed = Feed()
    feed.write(0x008, 0x4)
    feed.send(ADD, order_id=1, price=1, qty=1, timestamp=1_000)
    assert feed.model.pane_end == 1_000 + PANE
    result = feed.send(ADD, order_id=2, price=1, qty=1, timestamp=1_000 + PANE)
    assert result.advanced and result.pane == 1
    result = feed.send(ADD, order_id=3, price=1, qty=1, timestamp=1_000 + 3 * PANE + 5)
    assert result.pane == 3
    assert feed.model.pane_end == 1_000 + 4 * PANE
    # an older timestamp counts in the current pane
    assert feed.send(ADD, order_id=4, price=1, qty=1, timestamp=2).pane == 3
    # 16 panes or more empties every window and rephases
    late = 1_000 + 4 * PANE + 15 * PANE
    result = feed.send(HEARTBEAT, timestamp=late)
    assert result.pane == 19 and feed.model.pane_end == late + PANE
    assert len(feed.model.stats) == 3
    first, second, third = feed.model.stats
    assert first[0] == (0x02 << 56) | (5 << 48) | 1
    assert first[1] == 1_000 + PANE
    assert first[2] == 1
    assert first[3] == (1 << 32) | 0
    assert second[2] == 2
    assert third[0] & 0xFFFFFFFF == 19 and third[2] == 0
    assert third[3] == (4 << 32) | 0


def test_fourteen_and_fifteen_panes():
    feed = Feed()
    feed.send(HEARTBEAT, timestamp=0)
    result = feed.send(HEARTBEAT, timestamp=PANE + 14 * PANE - 1)
    assert result.pane == 14
    result = feed.send(HEARTBEAT, timestamp=15 * PANE + 15 * PANE)
    assert result.pane == 30 and feed.model.pane_end == 30 * PANE + PANE


def test_window_expiry():
    feed = Feed()
    for pane in range(17):
        feed.send(ADD, order_id=pane + 1, participant=5, price=1, qty=1, timestamp=pane * PANE)
    lanes = feed.table(5, 5)
    assert lanes & 0xFFFFFFFF == 16
    assert (lanes >> 32) & 0xFFFFFFFF == 16


# participant lanes

def test_fleeting_and_away():
    feed = Feed()
    feed.write(0x108, 500)
    feed.write(0x10C, 3)
    feed.write(0x010, 1)
    feed.send(ADD, order_id=1, participant=7, side=0, price=100, qty=1, timestamp=1_000)
    feed.send(ADD, order_id=2, participant=7, side=0, price=97, qty=1, timestamp=1_100)
    feed.send(ADD, order_id=3, participant=7, side=0, price=96, qty=1, timestamp=1_200)
    feed.send(ADD, order_id=4, participant=7, side=1, price=120, qty=1, timestamp=1_300)
    feed.send(CANCEL, order_id=1, participant=7, side=0, timestamp=1_499)
    feed.send(CANCEL, order_id=2, participant=7, side=0, timestamp=1_600)
    feed.send(PARTIAL, order_id=3, participant=7, side=0, qty=1, timestamp=1_201)
    feed.send(EXECUTE, order_id=4, participant=7, side=1, qty=1, timestamp=1_400)
    lanes = feed.table(5, 7)
    counts = [(lanes >> (32 * i)) & 0xFFFFFFFF for i in range(6)]
    assert counts == [8, 4, 3, 1, 1, 1]


def test_away_not_counted_on_quarantined_symbol():
    feed = Feed()
    feed.send(ADD, session=1, seq=1, order_id=1, symbol=3, side=1, price=100, qty=1, timestamp=1)
    feed.send(ADD, session=1, seq=5, order_id=2, symbol=3, side=1, price=200, qty=1, timestamp=2)
    assert feed.model.symbols[3].quarantined
    assert (feed.table(5, 0) >> 160) & 0xFFFFFFFF == 0
    assert feed.table(2, 3) & 1


def test_quarantine_through_session_symbol_map():
    feed = Feed()
    feed.send(ADD, session=4, seq=1, order_id=1, symbol=10, price=1, qty=1, timestamp=1)
    feed.send(ADD, session=4, seq=2, order_id=2, symbol=11, price=1, qty=1, timestamp=1)
    feed.send(ADD, session=5, seq=1, order_id=1, symbol=12, price=1, qty=1, timestamp=1)
    feed.send(HEARTBEAT, session=4, seq=9, timestamp=2)
    assert [feed.model.symbols[i].quarantined for i in (10, 11, 12)] == [True, True, False]
    feed.send(ADD, session=4, seq=9, order_id=3, symbol=13, price=1, qty=1, timestamp=3)
    assert feed.model.symbols[13].quarantined
    feed.model.command(1, 0, 4, 0)
    feed.model.command(2, 0, 13, 0)
    assert feed.table(1, 4) == 0
    feed.send(ADD, session=4, seq=10, order_id=4, symbol=13, price=1, qty=1, timestamp=4)
    assert not feed.model.symbols[13].quarantined
    assert feed.table(1, 4) & 3 == 1


# sketch

def test_conservative_update_by_hand():
    feed = Feed("reduced")
    # seed 0 multiplies by 1, so rows 0 to 2 take the top 8 bits of the key and put
    # keys 0x10000 and 0x10001 both in column 0; row 3 (0x01000001) splits them
    seeds = [0, 0, 0, 0x01000000]
    for row, seed in enumerate(seeds):
        feed.write(0x120 + 4 * row, seed)
    feed.write(0x010, 1)
    assert sketch_column(0x10000, seeds[3], 8) == 0
    assert sketch_column(0x10001, seeds[3], 8) == 1
    results = [feed.send(ADD, order_id=i + 1, participant=1, symbol=i % 2, price=1, qty=1, timestamp=1)
               for i in range(4)]
    # a, b, a, b: the second b finds rows 0 to 2 at 2 and row 3 at 1, so only row 3 moves
    assert [r.estimate for r in results] == [1, 1, 2, 2]
    assert feed.table(6, 0, 0) & 0xFFFFFFFF == 2
    assert feed.table(6, 0, 3 | (1 << 16)) & 0xFFFFFFFF == 2
    assert feed.table(6, 0, 3) & 0xFFFFFFFF == 2


def test_restart_upper_bound():
    feed = Feed()
    for pane in range(3):
        feed.send(ADD, order_id=pane + 1, participant=2, symbol=1, price=1, qty=1, timestamp=pane * PANE)
    feed.write(0x120, 12345)
    feed.write(0x010, 1)
    assert feed.read(0x00C) & 2
    result = feed.send(ADD, order_id=10, participant=2, symbol=1, price=1, qty=1, timestamp=3 * PANE)
    assert result.epoch
    assert feed.read(0x220) == 12345
    assert result.estimate == 1 + 3
    # the pre-restart panes leave the window 15 panes after the restart pane
    result = feed.send(ADD, order_id=11, participant=2, symbol=1, price=1, qty=1, timestamp=17 * PANE)
    assert result.pane == 17 and result.estimate == 2 + 1
    result = feed.send(ADD, order_id=12, participant=2, symbol=1, price=1, qty=1, timestamp=18 * PANE)
    assert result.estimate == 3


# alerts

def rate_alerts(feed):
    feed.write(0x114, 0x01)
    feed.write(0x130, 2)
    feed.write(0x134, 1)
    feed.write(0x010, 1)


def test_rate_alert_hysteresis():
    feed = Feed()
    rate_alerts(feed)
    for i in range(4):
        feed.send(ADD, order_id=i + 1, participant=3, symbol=2, price=1, qty=1, timestamp=100)
    assert len(feed.model.alerts) == 1
    record = feed.model.alerts[0]
    assert len(record) == 12
    assert record[0] == (0x01 << 56) | (12 << 48) | (1 << 40) | (3 << 16) | 2
    assert record[1] == (0 << 56) | (1 << 52) | 3
    assert record[2] == (3 << 32) | 0
    assert record[5] == (3 << 32) | 3
    assert record[8] == 3 << 32
    assert record[9:] == (0, 0, 0)
    assert feed.table(8, 3) & 0x1F == 1
    # the window empties, the off test clears the bit, and a new burst raises again
    for i in range(3):
        feed.send(ADD, order_id=10 + i, participant=3, symbol=2, price=1, qty=1, timestamp=100 + 20 * PANE)
    assert feed.table(8, 3) & 0x1F == 1
    assert len(feed.model.alerts) == 2
    assert feed.read(0x484) == 2


def test_rate_limit_virtual_schedule():
    feed = Feed()
    feed.write(0x164, 2)
    feed.write(0x160, 1000)
    feed.write(0x114, 0x01)
    feed.write(0x130, 0)
    feed.write(0x134, 0)
    feed.write(0x010, 1)
    # each event raises (on 1 > 0), and the next one clears (1 <= 0 fails); use one
    # participant per alert so the state bit does not get in the way
    times = [0, 0, 0, 1000, 1500, 2000]
    for number, time in enumerate(times):
        feed.model.alert_bits.clear()
        feed.send(ADD, order_id=number + 1, participant=1, price=1, qty=1, timestamp=time)
    # schedule: T 1000, 2000, then 0+1000 < 2000 refused; at 1000: 2000>=2000 allowed, T 3000;
    # at 1500: 2500 < 3000 refused; at 2000: 3000 allowed
    assert len(feed.model.alerts) == 4
    assert feed.read(0x48C) == 2
    assert feed.table(8, 1) >> 64 == 4000


def test_pair_state_per_sketch_key():
    feed = Feed()
    feed.write(0x114, 0x10)
    feed.write(0x158, 1)
    feed.write(0x15C, 1)
    feed.write(0x010, 1)
    for i in range(2):
        feed.send(ADD, order_id=i + 1, participant=3, symbol=2, price=1, qty=1, timestamp=100)
    # a second symbol of the same participant has a bit of its own
    for i in range(2):
        result = feed.send(ADD, order_id=i + 11, participant=3, symbol=5, price=1, qty=1, timestamp=100)
    assert result.estimate == 2
    assert [record[0] >> 40 & 0x1F for record in feed.model.alerts] == [0x10, 0x10]
    assert feed.table(8, 3, 2) & 0x1F == 0x10
    assert feed.table(8, 3, 5) & 0x1F == 0x10
    assert feed.table(8, 3, 7) & 0x1F == 0
    assert feed.table(8, 3, 1024 + 2) & 0x1F == 0
    assert feed.table(8, 4096, 2) == 0

    # a seed change restarts the sketch at the epoch, which clears every pair bit
    feed.write(0x120, 0x12345679)
    feed.write(0x010, 1)
    feed.send(HEARTBEAT, seq=5, timestamp=100 + PANE)
    assert feed.table(8, 3, 2) & 0x1F == 0
    assert feed.table(8, 3, 5) & 0x1F == 0


def test_pair_state_cleared_by_window_restart():
    feed = Feed()
    feed.write(0x114, 0x10)
    feed.write(0x158, 1)
    feed.write(0x15C, 1)
    feed.write(0x010, 1)
    for i in range(2):
        feed.send(ADD, order_id=i + 1, participant=3, symbol=2, price=1, qty=1, timestamp=100)
    assert feed.table(8, 3, 2) & 0x10
    feed.write(0x100, 2 * PANE)
    feed.write(0x010, 1)
    feed.send(HEARTBEAT, seq=3, timestamp=100 + PANE)
    assert feed.table(8, 3, 2) & 0x10 == 0


def heavy_record(slot, pane, key, count):
    return ((0x03 << 56) | (4 << 48) | (slot << 32) | pane, key, count, 0)


def test_heavy_hitter_promotion_by_hand():
    feed = Feed("reduced")
    feed.write(0x008, 0x8)
    key_a = (1 << 16) | 2
    key_b = (1 << 16) | 3
    key_c = (1 << 16) | 4
    order = iter(range(1, 100))

    def add(symbol, time=100):
        return feed.send(ADD, order_id=next(order), participant=1, symbol=symbol, price=1, qty=1, timestamp=time)

    # A takes free slot 0; B is refused while slot 0 holds a recent promotion, and
    # the snapshot three counted events back then offers free slot 1
    first = add(2)
    assert first.estimate == 1
    estimates = [add(3).estimate for _ in range(5)]
    assert estimates[-1] == 5
    add(2)
    assert feed.table(7, 0) == 1 | (key_a << 32) | (2 << 64) | (2 << 96)
    assert feed.table(7, 1) == 1 | (key_b << 32) | (2 << 64) | (5 << 96)
    assert feed.table(7, 2) == 0
    assert feed.table(7, 32) == 0

    # C is refused because slot 1 was promoted within the last three counted events;
    # the pane advance sends a round of records
    add(4, 100 + PANE)
    assert feed.model.stats == [heavy_record(0, 1, key_a, 2), heavy_record(1, 1, key_b, 2)]
    assert all(feed.table(7, slot) >> 32 & 0xFFFFFFFF != key_c for slot in range(32))

    # a jump of 15 panes empties the windows, but the ranks keep their old counts
    # until the sweep reaches them
    add(2, 100 + 16 * PANE)
    assert feed.table(7, 0) == 1 | (key_a << 32) | (1 << 64) | (3 << 96)
    assert feed.table(7, 1) == 1 | (key_b << 32) | (5 << 96)


def test_heavy_hitter_sweep_reranks_after_eight_events_in_one_pane():
    feed = Feed("reduced")
    key = (1 << 16) | 2
    order = iter(range(1, 200))

    def add(pane):
        feed.send(ADD, order_id=next(order), participant=1, symbol=2, price=1, qty=1,
                  timestamp=100 + pane * PANE)

    # slot 0 comes up at counted events 8, 40 and 72; only the last follows 8
    # events in its own pane
    for pane, events in ((0, 8), (15, 32), (16, 32)):
        for _ in range(events):
            add(pane)
    assert feed.table(7, 0) == 1 | (key << 32) | (64 << 64) | (72 << 96)
    add(16)
    assert feed.table(7, 0) == 1 | (key << 32) | (65 << 64) | (65 << 96)


def test_heavy_hitter_jump_of_sixteen_clears_ranks():
    feed = Feed("reduced")
    feed.send(ADD, order_id=1, participant=1, symbol=2, price=1, qty=1, timestamp=100)
    feed.send(ADD, order_id=2, participant=1, symbol=2, price=1, qty=1, timestamp=100)
    feed.send(HEARTBEAT, seq=3, timestamp=100 + 20 * PANE)
    assert feed.table(7, 0) == 1 | (((1 << 16) | 2) << 32)


def test_heavy_hitter_round_cut_short_counts_drops():
    feed = Feed("reduced")
    feed.write(0x008, 0x8)
    for number in range(8):
        feed.send(ADD, order_id=number + 1, participant=number, symbol=1, price=1, qty=1, timestamp=100)
    feed.model.heavy_round_takes = lambda records: 1
    feed.send(ADD, order_id=20, participant=1, symbol=1, price=1, qty=1, timestamp=100 + PANE)
    occupied = sum(feed.table(7, slot) & 1 for slot in range(32))
    assert occupied > 1
    assert len(feed.model.stats) == 1
    assert feed.read(0x494) == 0
    feed.send(ADD, order_id=21, participant=1, symbol=1, price=1, qty=1, timestamp=100 + 2 * PANE)
    assert feed.read(0x494) == occupied - 1
    assert feed.read(0x014) & 0x4


def test_heavy_hitter_key_mode_change_frees_slots():
    feed = Feed("reduced")
    feed.send(ADD, order_id=1, participant=1, symbol=1, price=1, qty=1, timestamp=100)
    assert feed.table(7, 0) & 1
    feed.write(0x118, 1)
    feed.write(0x010, 1)
    feed.send(HEARTBEAT, seq=2, timestamp=100 + PANE)
    assert feed.table(7, 0) == 0


def test_suppressed_by_suspect_symbol_raises_later():
    feed = Feed()
    rate_alerts(feed)
    feed.send(ADD, order_id=1, participant=4, symbol=8, price=1, qty=1, timestamp=1)
    feed.send(ADD, order_id=1, participant=4, symbol=8, price=1, qty=1, timestamp=1)
    feed.send(ADD, order_id=2, participant=4, symbol=8, price=1, qty=1, timestamp=1)
    feed.send(ADD, order_id=3, participant=4, symbol=8, price=1, qty=1, timestamp=1)
    assert feed.read(0x488) == 1
    assert feed.model.alerts == []
    feed.send(ADD, order_id=4, participant=4, symbol=9, price=1, qty=1, timestamp=1)
    assert len(feed.model.alerts) == 1


def test_cancel_ratio_cross_multiplied():
    feed = Feed()
    feed.write(0x114, 0x02)
    feed.write(0x138, (1 << 16) | 3)
    feed.write(0x13C, 1)
    feed.write(0x140, 2)
    feed.write(0x010, 1)
    for i in range(4):
        feed.send(ADD, order_id=i + 1, participant=9, price=1, qty=2, timestamp=1)
    feed.send(EXECUTE, order_id=1, participant=9, qty=2, timestamp=1)
    feed.send(CANCEL, order_id=2, participant=9, timestamp=1)
    feed.send(CANCEL, order_id=3, participant=9, timestamp=1)
    feed.send(CANCEL, order_id=4, participant=9, timestamp=1)
    assert feed.model.alerts == []
    feed.send(ADD, order_id=5, participant=9, price=1, qty=2, timestamp=1)
    feed.send(PARTIAL, order_id=5, participant=9, qty=1, timestamp=1)
    assert len(feed.model.alerts) == 1
    assert (feed.model.alerts[0][0] >> 40) & 0x1F == 0x02


# registers and configuration

def test_reset_values_and_errors():
    model = Model()
    expected = {0x000: 0x56515344, 0x004: 0x00010300, 0x100: 6_250_000, 0x104: 1_000_000,
                0x160: 1000, 0x164: 4, 0x13C: 1, 0x148: 1, 0x130: 0xFFFFFFFF, 0x140: 0xFFFFFFFF,
                0x138: 0xFFFFFFFF, 0x264: 4, 0x00C: 1, 0x014: 0x20, 0x008: 0,
                0x168: 0xFFFFFFFF, 0x16C: 0xFFFF, 0x170: 1, 0x174: 63, 0x178: 0xFFFFFFFF, 0x17C: 0,
                0x180: 1_000_000, 0x268: 0xFFFFFFFF, 0x26C: 0xFFFF, 0x270: 1, 0x274: 63,
                0x278: 0xFFFFFFFF, 0x27C: 0, 0x280: 1_000_000, 0x4AC: 0,
                0x184: 1_000_000, 0x188: 0xFFFF, 0x18C: 0xFFFF, 0x190: 0xFFFFFFFF,
                0x284: 1_000_000, 0x288: 0xFFFF, 0x28C: 0xFFFF, 0x290: 0xFFFFFFFF, 0x4B0: 0,
                0x194: 0x30, 0x198: 0, 0x19C: 60_000_000, 0x1A0: 1_000_000, 0x1A4: 1000, 0x1A8: 200,
                0x1AC: 50, 0x294: 0x30, 0x2AC: 50, 0x4B4: 0, 0x4C4: 0}
    for addr, value in expected.items():
        assert model.apb_read(addr) == (value, 0), hex(addr)
    assert model.apb_read(0x020)[1] == 1
    for addr in (0x1B0, 0x2B0, 0x4C8):
        assert model.apb_read(addr)[1] == 1, hex(addr)
    assert model.apb_write(0x2AC, 1) == 1
    assert model.apb_write(0x4C4, 1) == 1
    assert model.apb_write(0x280, 1) == 1
    assert model.apb_write(0x290, 1) == 1
    assert model.apb_write(0x4AC, 1) == 1
    assert model.apb_write(0x4B0, 1) == 1
    assert model.apb_write(0x000, 1) == 1
    assert model.apb_write(0x400, 1) == 1
    assert model.apb_write(0x204, 1) == 1
    assert model.apb_write(0x008, 1) == 0
    assert model.apb_write(0x048, 1) == 1
    assert model.apb_write(0x058, 1) == 0


def test_commit_applies_at_the_epoch():
    feed = Feed()
    feed.send(HEARTBEAT, timestamp=0)
    feed.write(0x104, 5)
    feed.write(0x010, 1)
    assert feed.model.apb_write(0x010, 1) == 1
    assert feed.read(0x204) == 1_000_000
    feed.send(HEARTBEAT, timestamp=100)
    assert feed.read(0x204) == 1_000_000
    result = feed.send(HEARTBEAT, timestamp=PANE)
    assert result.epoch
    assert feed.read(0x204) == 5 and feed.read(0x00C) == 1


def test_pane_width_change_restarts_windows():
    feed = Feed()
    feed.send(ADD, order_id=1, participant=1, price=1, qty=1, timestamp=0)
    feed.write(0x100, 10_000)
    feed.write(0x010, 1)
    result = feed.send(HEARTBEAT, timestamp=PANE + 7)
    assert result.epoch and result.pane == 16
    assert feed.model.pane_end == PANE + 7 + 10_000
    assert feed.table(5, 1) == 0


def test_counter_clear():
    feed = Feed()
    feed.send(HEARTBEAT, timestamp=1)
    feed.send(HEARTBEAT, seq=0, timestamp=1)
    assert feed.read(0x400) == 1 and feed.read(0x424) == 1
    feed.write(0x01C, 1)
    assert feed.read(0x400) == 0 and feed.read(0x424) == 0 and feed.read(0x500) == 0


# ingest

def udp_frame(payload, udp_port=5000, ip=0x0A000001, checksum=True, vlan=False, ihl=5, flags=0):
    options = bytes(4 * (ihl - 5))
    udp_length = 8 + len(payload)
    total = 4 * ihl + udp_length
    header = bytearray(bytes([0x40 | ihl, 0]) + total.to_bytes(2, "big") + bytes(2)
                       + flags.to_bytes(2, "big") + bytes([64, 17, 0, 0])
                       + (0x0A000002).to_bytes(4, "big") + ip.to_bytes(4, "big") + options)
    header[10:12] = (0xFFFF - ingest.ones_sum(header)).to_bytes(2, "big")
    udp = bytearray((1234).to_bytes(2, "big") + udp_port.to_bytes(2, "big")
                    + udp_length.to_bytes(2, "big") + bytes(2)) + payload
    if checksum:
        pseudo = header[12:20] + bytes([0, 17]) + udp_length.to_bytes(2, "big")
        value = 0xFFFF - ingest.ones_sum(pseudo + udp)
        udp[6:8] = (value or 0xFFFF).to_bytes(2, "big")
    ethernet = bytes(6) + bytes(6) + (b"\x81\x00\x00\x05" if vlan else b"") + b"\x08\x00"
    return ethernet + bytes(header) + bytes(udp)


def port_config():
    return ingest.PortConfig(enable=True, ip=0x0A000001, udp=5000)


def test_frame_acceptance():
    messages = [encode_message(ADD, seq=i + 1, qty=1) for i in range(3)]
    frame = ingest.Frame(udp_frame(b"".join(messages)), False, "test")
    verdict = ingest.check_frame(frame, port_config())
    assert verdict.drop is None and verdict.counts == [] and verdict.messages == messages

    tagged = ingest.Frame(udp_frame(messages[0], vlan=True, ihl=6), True, "test")
    verdict = ingest.check_frame(tagged, port_config())
    assert verdict.drop is None and verdict.counts == ["FRAME_ERROR"]

    assert ingest.check_frame(frame, ingest.PortConfig()).drop == "DISABLED"
    assert ingest.check_frame(frame, port_config(), ready=False).drop == "NOT_READY"
    assert ingest.check_frame(ingest.Frame(frame.data[:41], False, "t"), port_config()).drop == "RUNT"
    filtered = ingest.Frame(udp_frame(messages[0], udp_port=5001), False, "t")
    assert ingest.check_frame(filtered, port_config()).drop == "FILTERED"
    fragment = ingest.Frame(udp_frame(messages[0], flags=0x2000), False, "t")
    assert ingest.check_frame(fragment, port_config()).drop == "FRAGMENT"
    broken = bytearray(frame.data)
    broken[24] ^= 1
    assert ingest.check_frame(ingest.Frame(bytes(broken), False, "t"), port_config()).drop == "IP_CHECKSUM"


def test_frame_end_counts():
    payload = b"".join(encode_message(ADD, seq=i + 1, qty=1) for i in range(2))
    data = bytearray(udp_frame(payload + bytes(5)))
    data[-1] ^= 0xFF
    verdict = ingest.check_frame(ingest.Frame(bytes(data), False, "t"), port_config())
    assert verdict.counts == ["UDP_CHECKSUM", "PARTIAL"] and len(verdict.messages) == 2
    truncated = ingest.Frame(udp_frame(payload)[:-10], False, "t")
    verdict = ingest.check_frame(truncated, port_config())
    assert verdict.counts == ["LENGTH", "UDP_CHECKSUM", "PARTIAL"] and len(verdict.messages) == 1
    no_checksum = ingest.Frame(udp_frame(payload, checksum=False) + bytes(20), False, "t")
    verdict = ingest.check_frame(no_checksum, port_config())
    assert verdict.counts == [] and len(verdict.messages) == 2


def test_frame_file(tmp_path):
    data = udp_frame(encode_message(ADD, seq=1, qty=1))
    lines = []
    for start in range(0, len(data), 8):
        chunk = data[start:start + 8]
        last = start + 8 >= len(data)
        word = int.from_bytes(chunk.ljust(8, b"\0"), "little")
        lines.append(f"B {word:016x} {(1 << len(chunk)) - 1:02x} {int(last)} 0")
        if start == 8:
            lines.append("G 3")
    path = tmp_path / "f.txt"
    path.write_text("\n".join(lines) + "\nM 0 1\n")
    frames = ingest.read_frame_file(str(path))
    assert len(frames) == 1 and frames[0].data == data
    path.write_text("B 00 ff 1\n")
    with pytest.raises(ingest.FrameFileError):
        ingest.read_frame_file(str(path))


# exact counts

def test_exact_counts_bound_the_sketch():
    feed = Feed("reduced")
    for row, seed in enumerate((0x9E3779B1, 0x85EBCA77, 0xC2B2AE3D, 0x27D4EB2F)):
        feed.write(0x120 + 4 * row, seed)
    feed.write(0x010, 1)
    exact = vq_exact.ExactCounts(8)
    exact.attach(feed.model)
    for i in range(600):
        feed.send(ADD, order_id=i + 1, participant=i % 37, symbol=i % 5, price=1, qty=1,
                  timestamp=(i // 20) * PANE)
    counts = exact.exact_at_events()
    assert counts[0] == 1 and counts[37 * 5] == 2
    problems, report = exact.check()
    assert problems == [], problems
    assert any("accuracy" in line for line in report)


# checker, on logs written by the model standing in for the design

def frame_lines(data):
    lines = []
    for start in range(0, len(data), 8):
        chunk = data[start:start + 8]
        last = start + 8 >= len(data)
        word = int.from_bytes(chunk.ljust(8, b"\0"), "little")
        lines.append(f"B {word:016x} {(1 << len(chunk)) - 1:02x} {int(last)} 0")
    return lines


def write_loopback_test(directory, messages, writes, reads):
    """Writes stimulus, frames and the logs that a design equal to the model would give."""
    script = [("W", addr, data) for addr, data in writes] + [("T", 1000)] + [("M", data) for data in messages]
    return write_script_test(directory, script, reads)


def command_writes(op, table, index, data):
    writes = [(0x304, index)] + [(0x310 + 4 * i, (data >> (32 * i)) & 0xFFFFFFFF) for i in range(4)]
    return writes + [(0x300, op | (table << 4))]


def write_script_test(directory, script, reads, gateway="steady", time_ns=10 ** 12, build="full"):
    """Writes the stimulus and logs of a script of APB writes ("W", addr, data),
    messages ("M", bytes), table commands ("C", op, table, index, data), idle
    cycles ("T", cycles) and core resets ("R",), as a design equal to the model
    would give them with a gateway that takes every beat."""
    stim = []
    frames = []
    pending = []
    starts = []

    def flush():
        if pending:
            name = f"frame{len(frames)}.txt"
            (directory / name).write_text("\n".join(frame_lines(udp_frame(b"".join(pending)))) + "\n")
            frames.append(name)
            stim.append(f"SEND 0 {name}")
            starts.append(f"S {first_cycle - 40:x} {name} 1")
            pending.clear()

    model = Model(build)
    merge, apb, arrivals, records = [], [], [], []
    cycle = 10
    index = 0
    first_cycle = 0
    resets = []

    def write(addr, data):
        nonlocal cycle
        model.slot_cycle = cycle
        model.slot_position = len(merge)
        error = model.apb_write(addr, data)
        merge.append(f"A {cycle:x} {addr:x} {data:x}")
        apb.append(f"W {cycle:x} {addr:03x} {data:08x} {error}")
        stim.append(f"APBW {addr:x} {data:x}")
        cycle += 10

    for step in script:
        if step[0] == "W":
            flush()
            write(step[1], step[2])
        elif step[0] == "T":
            cycle += step[1]
        elif step[0] == "R":
            flush()
            stim += ["RESET core 10", "POLL c 1 1"]
            merge.append(f"R {cycle:x} core")
            model.slot_cycle = cycle
            model.slot_position = len(merge) - 1
            model.reset_core()
            resets.append(cycle)
            cycle += 1000
        elif step[0] == "C":
            flush()
            _, op, table, command_index, data = step
            for addr, value in command_writes(op, table, command_index, data):
                write(addr, value)
            model.slot_cycle = cycle
            model.slot_position = len(merge)
            model.table_start = None
            model.command(op, table, command_index, data)
            merge.append(f"C {cycle:x} {op} {table} {command_index:08x} {data:032x}")
            cycle += 3
        else:
            data = step[1]
            if not pending:
                first_cycle = cycle
            pending.append(data)
            if len(pending) == 4:
                flush()
            wire = bytes([data[0] & 0xF3]) + data[1:30] + b"\0\0"
            model.slot_cycle = cycle
            model.slot_position = len(merge)
            alerts = len(model.alerts)
            result = model.message(0, index, data, time_ns)
            records += [(cycle, record) for record in model.alerts[alerts:]]
            crc_ok = int(result.cause != CAUSES["CRC"])
            merge.append(f"E {cycle:x} 0 {index:08x} {time_ns:016x} {wire.hex()} {crc_ok}")
            arrivals.append(f"{cycle:x} {cycle - 20:x}")
            index += 1
            cycle += 3
    flush()
    model.port_counts[0][1] = len(frames)
    stim += ["DRAIN"] + [f"APBR {addr:x}" for addr in reads] + ["END"]
    (directory / "stim.txt").write_text("\n".join(stim) + "\n")
    if resets:
        (directory / "mac0.log").write_text("\n".join(starts) + "\n")
        (directory / "mac1.log").write_text("")

    beats = throttle_beats(model, resets)
    cycle += 2000
    for addr in reads:
        data, error = model.apb_read(addr)
        epoch = [beat for beat_cycle, beat in beats if not resets or beat_cycle > resets[-1]]
        if addr == 0x4B8:
            data = sum(1 for beat in epoch if beat >> 60 == THR_RELEASE)
        if addr == 0x4C4:
            data = len(epoch)
        apb.append(f"R {cycle:x} {addr:03x} {data:08x} {error}")
        cycle += 3
    (directory / "merge.log").write_text("\n".join(merge) + "\n")
    (directory / "apb.log").write_text("\n".join(apb) + "\n")
    dma = []
    free_from = 0
    for merged, record in records + [(0, record) for record in model.stats]:
        first = max(merged + 60, free_from)
        free_from = first + len(record)
        dma.append(f"R {first:x} {first + len(record) - 1:x} " + " ".join(f"{beat:016x}" for beat in record))
    (directory / "dma.log").write_text("\n".join(dma) + ("\n" if dma else ""))
    lat = [f"L {record[1] >> 56:x} {record[1] & 0xFFFFFFFF:x} 3c" for record in model.alerts]
    (directory / "lat.log").write_text("\n".join(lat) + ("\n" if lat else ""))
    throttle = [f"# gateway {gateway}"] + [f"{beat_cycle:x} {beat:016x}" for beat_cycle, beat in beats]
    (directory / "throttle.log").write_text("\n".join(throttle) + "\n")
    (directory / "arrival.log").write_text("\n".join(arrivals) + ("\n" if arrivals else ""))
    return model


def level_beat(code, participant=0, level=0, classes=0):
    return (code << 60) | (level << 56) | (classes << 48) | (participant << 16)


def caps_beat(caps):
    return (THR_CAPS << 60) | (caps[0] << 44) | (caps[1] << 30) | (caps[2] << 16)


def throttle_beats(model, resets=(), path=30):
    """The beats of a steady gateway for the model's commands: each command path
    cycles after its slot, a release one slot after the end, and a refresh pass
    resending every throttled entry at once. A core reset withdraws the beats
    still due, and the sequence numbers start again after it."""
    timed = []
    levels = {}
    for order, item in enumerate(model.throttle_log):
        cycle = (item.cycle or 0) + path
        if item.kind == THR_RELEASE_ALL:
            levels = {}
            timed.append((cycle, order, level_beat(THR_RELEASE_ALL)))
        elif item.kind == THR_CAPS:
            timed.append((cycle, order, caps_beat(item.caps)))
        elif item.kind in (THR_RAISE, THR_SET):
            levels[item.participant] = (item.level, item.classes)
            timed.append((cycle, order, level_beat(item.kind, item.participant, item.level, item.classes)))
        elif item.kind == THR_ENDED:
            following = next((other for other in model.throttle_log[order + 1:]
                              if other.kind == THR_RELEASE_ALL or other.participant == item.participant
                              and other.kind in (THR_RAISE, THR_SET)), None)
            if following is None or following.cycle != item.cycle:
                levels[item.participant] = (0, item.classes)
                timed.append((cycle + 1, order, level_beat(THR_RELEASE, item.participant)))
        elif item.kind == THR_REFRESH:
            for participant, (level, classes) in sorted(levels.items()):
                if level:
                    timed.append((cycle + 1, order, level_beat(THR_RESEND, participant, level, classes)))
    timed.sort(key=lambda entry: (entry[0], entry[1]))
    beats = []
    edges = list(resets) + [float("inf")]
    epoch = 0
    number = 0
    for cycle, _, data in timed:
        if cycle > edges[epoch]:
            # the first command of the next epoch
            if data != level_beat(THR_RELEASE_ALL):
                continue
            epoch += 1
            number = 0
        cycle = max(cycle, beats[-1][0] + 1) if beats else cycle
        beats.append((cycle, data | (number & 0xFFFF)))
        number += 1
    return beats


def loopback_case(directory):
    writes = [(0x04C, 5000), (0x048, 0x0A000001), (0x008, 0x5), (0x114, 1), (0x130, 3),
              (0x134, 1), (0x100, 1000), (0x010, 1)]
    messages = []
    for i in range(40):
        messages.append(encode_message(ADD, seq=i + 1, order_id=i + 1, participant=i % 3, symbol=1,
                                       price=10, qty=1, timestamp=10 ** 12 - 50_000 + 400 * i))
    # a damaged copy is rejected under CRC and takes no sequence number
    messages.insert(7, messages[6][:31] + bytes([messages[6][31] ^ 1]))
    reads = list(range(0x400, 0x444, 4)) + [0x500, 0x504, 0x540, 0x480, 0x484, 0x00C, 0x014, 0x204]
    return write_loopback_test(directory, messages, writes, reads)


def run_checker(directory, build="full"):
    import check
    checker = check.Checker(str(directory), build)
    checker.check()
    return checker


def test_checker_passes_matching_logs(tmp_path):
    model = loopback_case(tmp_path)
    assert model.alerts and model.stats
    checker = run_checker(tmp_path)
    assert checker.problems == [], checker.problems


def test_checker_flags_differences(tmp_path):
    loopback_case(tmp_path)
    dma = (tmp_path / "dma.log").read_text().splitlines()
    fields = dma[0].split()
    fields[3 + 5] = f"{int(fields[3 + 5], 16) + 1:016x}"
    dma[0] = " ".join(fields)
    (tmp_path / "dma.log").write_text("\n".join(dma) + "\n")
    apb = (tmp_path / "apb.log").read_text().replace(" 504 0000000b 0", " 504 0000000c 0")
    (tmp_path / "apb.log").write_text(apb)
    problems = run_checker(tmp_path).problems
    assert any(p.startswith("alert record 0") for p in problems)
    assert any("P0_FRAMES" in p for p in problems)


def test_checker_refuses_a_drop_the_alert_fifo_cannot_explain(tmp_path):
    loopback_case(tmp_path)
    dma = (tmp_path / "dma.log").read_text().splitlines()
    (tmp_path / "dma.log").write_text("\n".join(dma[1:]) + "\n")
    checker = run_checker(tmp_path)
    assert any("alert records, model" in p for p in checker.problems)
    assert "alert FIFO: 3 records met fewer than 8 unsent records ahead and were queued" in checker.report


# alert and statistics FIFO rules, worked by hand
def queue_checker(alerts, drops=(), stats=(), misses=(), resets=()):
    """A checker with a stream of alert records (merge, first, end) and
    statistics records (first, end) and nothing else."""
    from check import Checker

    checker = Checker.__new__(Checker)
    checker.problems, checker.report, checker.listed = [], [], {}
    checker.reset_cycles = list(resets)
    alert_beats = (0x01 << 56 | 12 << 48,)
    pane_beats = (0x02 << 56 | 5 << 48,)
    records = [(first, end, alert_beats) for _, first, end in alerts]
    records += [(first, end, pane_beats) for first, end in stats]
    records.sort()
    checker.dma = [(first, beats) for first, _, beats in records]
    checker.dma_ends = [end for _, end, _ in records]
    checker.dma_cut = []
    checker.alert_slots = [(merged, 0, number) for number, (merged, _, _) in enumerate(alerts)]
    checker.alert_drops = list(drops)
    checker.stats_misses = list(misses)
    checker.stats_spans = list(stats)
    checker.dma_alert_firsts = [first for _, first, _ in alerts]
    return checker


def test_idle_latency_takes_records_that_begin_on_an_idle_stream():
    from check import idle_latencies

    # the second alert starts right behind the first, the third after a gap
    stream = [(146, 157, 100), (158, 169, 101), (200, 211, 154), (212, 216, None), (217, 228, 160)]
    assert idle_latencies(stream) == [46, 46]


def test_alert_drop_is_judged_at_the_queue_cycle():
    from check import entries_held

    # merged at 200, first beat on an idle stream 46 cycles later, so queued at
    # 244; the record ending at 243 has freed its entry, so 7 of 8 are held
    ahead = [243, 250, 260, 270, 280, 290, 300, 310]
    assert entries_held(ahead, 200) == 8
    assert entries_held(ahead, 244) == 7
    checker = queue_checker([(100, 146, 157)], drops=[(200, 0, ahead, 1)])
    checker.check_queues()
    assert any("merged at cycle 200 dropped" in p and "queue cycle 244 only 7" in p for p in checker.problems)

    # a record whose last beat is taken in the queue cycle still holds its entry
    checker = queue_checker([(100, 146, 157)], drops=[(200, 0, [244] + ahead[1:], 1)])
    checker.check_queues()
    assert checker.problems == []
    assert "1 dropped on a full FIFO" in checker.report[0]


def test_alert_drop_before_a_core_reset_may_be_a_lost_record():
    ahead = [243, 250, 260, 270, 280, 290, 300, 310]
    checker = queue_checker([(100, 146, 157)], drops=[(200, 0, ahead, 1)], resets=[400])
    checker.check_queues()
    assert checker.problems == []
    assert "1 not shown before a core reset" in checker.report[0]


def test_statistics_record_may_not_start_ahead_of_a_waiting_alert():
    from check import statistics_passing

    # idle latency 46 from the first record: the alert merged at 300 is queued
    # at 344 and waits from 345; a pane record in progress then may finish
    assert statistics_passing([330, 345, 346], 345, 358) == [346]
    alerts = [(100, 146, 157), (300, 358, 369)]
    checker = queue_checker(alerts, stats=[(341, 345), (346, 350), (353, 357)])
    checker.check_queues()
    assert any("alert record 1, waiting from cycle 345" in p and "began at cycle 346" in p
               for p in checker.problems)
    checker = queue_checker(alerts, stats=[(341, 345), (353, 357)])
    checker.check_queues()
    assert any("began at cycle 353" in p for p in checker.problems)
    checker = queue_checker(alerts, stats=[(345, 357)])
    checker.check_queues()
    assert checker.problems == []


def test_pane_drop_needs_a_full_statistics_fifo():
    pane = (0x02 << 56 | 5 << 48 | 0x40, 0, 0, 0, 0)
    stats = [(1000 + 5 * i, 1004 + 5 * i) for i in range(16)]
    # merged at 1010: the first two records ahead have sent their last beat
    checker = queue_checker([(100, 146, 157)], stats=stats, misses=[(1010, 0, pane, 16)])
    checker.check_queues()
    assert any("merged at cycle 1010 dropped" in p and "only 14 statistics records" in p for p in checker.problems)
    checker = queue_checker([(100, 146, 157)], stats=stats, misses=[(1004, 0, pane, 16)])
    checker.check_queues()
    assert checker.problems == []
    assert "1 pane records dropped on a full statistics FIFO" in checker.report[0]


def test_statistics_record_cut_by_a_reset_is_a_lost_one():
    pane = (0x02 << 56 | 5 << 48 | 0x40, 7, 8, 9, 0)
    checker = queue_checker([(100, 146, 157)], stats=[(300, 304)], misses=[(350, 0, pane, 1)], resets=[400])
    checker.check_cut_statistics(0, 400, pane[:3])
    assert checker.problems == []
    checker.check_cut_statistics(0, 400, (pane[0], 7, 9))
    assert any("no leading part" in p for p in checker.problems)


def test_checker_fails_on_missing_log(tmp_path):
    loopback_case(tmp_path)
    (tmp_path / "lat.log").unlink()
    assert run_checker(tmp_path).problems == ["missing lat.log"]


def test_checker_infers_fifo_drops(tmp_path):
    loopback_case(tmp_path)
    merge = (tmp_path / "merge.log").read_text().splitlines()
    dropped = next(i for i, line in enumerate(merge) if line.startswith("E ") and line.split()[3] == "00000003")
    del merge[dropped]
    (tmp_path / "merge.log").write_text("\n".join(merge) + "\n")
    checker = run_checker(tmp_path)
    assert any("P0_MESSAGES: 41, model 40" in p for p in checker.problems)
    assert checker.model.port_counts[0][14] == 1
    assert checker.model.irq_status & (1 << 4)


def test_port_alignment_after_reset():
    messages = [encode_message(ADD, seq=i + 1, qty=1) for i in range(10)]
    config = port_config()
    sends = []
    for start in (0, 3, 6):
        frame = ingest.Frame(udp_frame(b"".join(messages[start:start + 3])), False, "t")
        sends.append(ingest.Send(0, frame, config, True, 0, ingest.check_frame(frame, config)))

    def wire(data):
        return bytes([data[0] & 0xF3]) + data[1:30] + b"\0\0"

    # frame 1 is cut by the reset after its first message; frame 2 starts the new run
    alignment = ingest.PortAlignment(0, sends, resets=1)
    assert [alignment.locate(i, wire(messages[i])) for i in range(4)] == [0, 1, 2, 3]
    assert alignment.locate(0, wire(messages[6])) == 6
    assert alignment.locate(1, wire(messages[7])) == 7
    assert alignment.runs == [0, 6]

    strict = ingest.PortAlignment(0, sends, resets=0)
    assert strict.locate(0, wire(messages[0])) == 0
    assert strict.locate(0, wire(messages[6])) is None


def test_core_reset_cuts_the_frame_in_progress():
    messages = [encode_message(ADD, seq=i + 1, qty=1) for i in range(9)]
    config = port_config()
    sends = []
    for number, start in enumerate((0, 3, 6)):
        frame = ingest.Frame(udp_frame(b"".join(messages[start:start + 3])), False, "t", 1, 20)
        sends.append(ingest.Send(0, frame, config, True, 0, ingest.check_frame(frame, config),
                                 file=f"f{number}", start=100 * number))

    # the reset meets frame 1 after its first message; frame 2 starts during the reset
    ingest.place_core_resets(sends, [(110, 20, 3)])
    assert sends[0].after_reset is None
    assert sends[1].cut_short and sends[1].verdict.drop == "NOT_READY" and not sends[1].uncertain
    assert sends[2].verdict.drop == "NOT_READY" and sends[2].after_reset == 0 and sends[2].uncertain

    def wire(data):
        return bytes([data[0] & 0xF3]) + data[1:30] + b"\0\0"

    sends[2].verdict = ingest.check_frame(sends[2].frame, config)
    alignment = ingest.PortAlignment(0, sends, resets=0)
    assert [alignment.locate(i, wire(messages[i])) for i in range(4)] == [0, 1, 2, 3]
    # two messages of frame 1 were never cut, so frame 2 continues at index 4
    assert alignment.locate(4, wire(messages[6])) == 4
    assert alignment.locate(5, wire(messages[7])) == 5
    assert alignment.uncut == 2
    assert len(alignment.cuts) == 7


def test_core_reset_after_a_frame_ends():
    config = port_config()
    frame = ingest.Frame(udp_frame(encode_message(ADD, seq=1, qty=1)), False, "t", 1, 10)
    send = ingest.Send(0, frame, config, True, 0, ingest.check_frame(frame, config), file="f", start=0)
    ingest.place_core_resets([send], [(100, 20, 1)])
    assert send.verdict.drop is None and send.after_reset is None
    # a last beat within a few cycles of the reset may fall on either side of it
    send.start = 100 - 9 * 2560 // 1739
    ingest.place_core_resets([send], [(100, 20, 1)])
    assert send.verdict.drop == "NOT_READY" and send.uncertain


def timed_sends(tmp_path, count, disabled=False):
    """Frames of four messages, 22 beats each, read back from a frame file so
    that their beats are timed, the first starting at cycle 100 and each
    taking its last beat at 1,000,000 ps plus 100,000 ps per frame."""
    messages = [encode_message(ADD, seq=i + 1, qty=1) for i in range(4 * count)]
    lines = []
    for number in range(count):
        lines += frame_lines(udp_frame(b"".join(messages[4 * number:4 * number + 4])))
    path = tmp_path / "f.txt"
    path.write_text("\n".join(lines) + "\n")
    config = port_config()
    config.enable = not disabled
    sends = []
    for number, frame in enumerate(ingest.read_frame_file(str(path))):
        sends.append(ingest.Send(0, frame, config, True, 0, ingest.check_frame(frame, config), file="f.txt",
                                 start=100 + 60 * number, end_ps=1_000_000 + 100_000 * number))
    return messages, sends


def test_core_reset_timed_against_the_last_beat(tmp_path):
    _, sends = timed_sends(tmp_path, 1)
    assert sends[0].frame.mac_cycles == 22
    # a fall a tenth of a MAC cycle before the edge of the last beat meets the frame
    ingest.place_core_resets(sends, [(110, 16, 1, 1_000_000 - 256)])
    assert sends[0].verdict.drop == "NOT_READY" and not sends[0].uncertain and sends[0].after_reset == 0
    assert sends[0].cut_range == (3, 3)

    # a fall after it leaves the frame whole, and one within the guard either way
    _, sends = timed_sends(tmp_path, 1)
    ingest.place_core_resets(sends, [(110, 16, 1, 1_000_000 + 256)])
    assert sends[0].verdict.drop is None and sends[0].after_reset is None
    _, sends = timed_sends(tmp_path, 1)
    ingest.place_core_resets(sends, [(110, 16, 1, 1_000_000 - 100)])
    assert sends[0].verdict.drop == "NOT_READY" and sends[0].uncertain and sends[0].cut_range == (3, 4)

    # a fall half a MAC cycle before the beat that ends the third message
    _, sends = timed_sends(tmp_path, 1)
    ingest.place_core_resets(sends, [(110, 16, 1, 1_000_000 - 4 * 2560 - 1280)])
    assert sends[0].cut_range == (2, 2) and not sends[0].uncertain

    # a frame that started on a disabled port keeps its cause
    _, sends = timed_sends(tmp_path, 1, disabled=True)
    ingest.place_core_resets(sends, [(110, 16, 1, 1_000_000 - 256)])
    assert sends[0].verdict.drop == "DISABLED" and not sends[0].uncertain and sends[0].after_reset == 0


def test_message_indices_against_the_cut_range(tmp_path):
    def wire(data):
        return bytes([data[0] & 0xF3]) + data[1:30] + b"\0\0"

    # the first message of each frame is delivered before its reset, which
    # falls before the last beat of the first two
    messages, sends = timed_sends(tmp_path, 3)
    ingest.place_core_resets(sends, [(110, 16, 1, 1_000_000 - 256), (170, 16, 2, 1_100_000 - 256)])
    alignment = ingest.PortAlignment(0, sends, resets=0)
    assert alignment.locate(0, wire(messages[0])) == 0
    assert alignment.locate(3, wire(messages[4])) == 3
    assert alignment.locate(6, wire(messages[8])) == 6
    assert alignment.problems == [] and alignment.uncut == 2

    # an index for a message whose last beat came after the fall is reported
    messages, sends = timed_sends(tmp_path, 2)
    ingest.place_core_resets(sends, [(110, 16, 1, 1_000_000 - 256)])
    alignment = ingest.PortAlignment(0, sends, resets=0)
    assert alignment.locate(0, wire(messages[0])) == 0
    assert alignment.locate(4, wire(messages[4])) == 4
    assert len(alignment.problems) == 1 and "show 4 of its 4 messages" in alignment.problems[0]

    # two frames in a row whose messages never reach the merge
    messages, sends = timed_sends(tmp_path, 3)
    ingest.place_core_resets(sends, [(110, 16, 1, 1_000_000 - 256), (170, 16, 2, 1_100_000 - 256)])
    alignment = ingest.PortAlignment(0, sends, resets=0)
    assert alignment.locate(6, wire(messages[8])) == 6
    assert alignment.problems == [] and alignment.uncut == 2


def test_core_reset_timed_against_the_first_beat(tmp_path):
    # the frame's first beat is 1,000,000 - 21 MAC cycles, and the edge ahead
    # of it decides which state it sees
    first = 1_000_000 - 21 * 2560

    def placed(lead, disabled=False, ctrl_writes=()):
        _, sends = timed_sends(tmp_path, 1, disabled)
        assert sends[0].first_ps() == first
        sends[0].start = 130
        ingest.place_core_resets(sends, [(110, 16, 1, first - lead, first - lead + 16 * 1739)],
                                 list(ctrl_writes))
        return sends[0]

    # a first beat before the fall, or at the first edge after it, sees the
    # enabled port, and the frame is in progress at the reset
    for tenths in (-9, -1, 1, 9):
        send = placed(tenths * 256)
        assert send.verdict.drop == "NOT_READY" and not send.uncertain and send.after_reset == 0
        assert send.cut_range == (0, 0) and send.alternative is None

    # from the second edge after the fall, the port is disabled by the reset
    for tenths in (11, 19, 21, 39):
        send = placed(tenths * 256)
        assert send.verdict.drop == "DISABLED" and not send.uncertain and send.after_reset == 0
        assert not send.cut_short and send.cut_range is None

    # an edge within the guard of the fall leaves either count
    send = placed(2560 + 100)
    assert send.verdict.drop == "DISABLED" and send.uncertain and send.alternative == "NOT_READY"
    send = placed(2560 - 100)
    assert send.verdict.drop == "DISABLED" and send.uncertain and send.alternative == "NOT_READY"
    send = placed(2560 - 200)
    assert send.verdict.drop == "NOT_READY" and not send.uncertain

    # a frame queued on a disabled port stays DISABLED on both sides of the edge
    assert placed(5 * 256, disabled=True).verdict.drop == "DISABLED"
    assert placed(15 * 256, disabled=True).verdict.drop == "DISABLED"
    send = placed(2560 + 100, disabled=True)
    assert send.verdict.drop == "DISABLED" and not send.uncertain

    # a write that enables the port again comes after the start cycle 130, well
    # before it, or just before it
    assert placed(15 * 256, ctrl_writes=[(104, 3), (140, 1)]).verdict.drop == "DISABLED"
    send = placed(15 * 256, ctrl_writes=[(111, 2), (112, 3)])
    assert send.verdict.drop == "NOT_READY" and send.uncertain and send.alternative is None
    send = placed(15 * 256, ctrl_writes=[(128, 1)])
    assert send.verdict.drop == "NOT_READY" and send.uncertain and send.alternative == "DISABLED"


def test_core_reset_start_by_cycles():
    config = port_config()
    frame = ingest.Frame(udp_frame(encode_message(ADD, seq=1, qty=1)), False, "t", 1, 10)

    def placed(start, ctrl_writes=None):
        send = ingest.Send(0, frame, config, True, 0, ingest.check_frame(frame, config), file="f", start=start)
        ingest.place_core_resets([send], [(100, 20, 1)], ctrl_writes)
        return send

    # without times, a start more than 3 cycles after the reset sees it
    assert placed(105).verdict.drop == "DISABLED" and not placed(105).uncertain
    send = placed(102)
    assert send.verdict.drop == "DISABLED" and send.uncertain and send.alternative == "NOT_READY"
    # after the release the writes decide, and where they are not known either count may stand
    send = placed(140)
    assert send.verdict.drop == "NOT_READY" and send.uncertain and send.alternative == "DISABLED"
    assert placed(140, []).verdict.drop == "DISABLED" and not placed(140, []).uncertain


def port_reset_sends(tmp_path):
    """A frame in progress at a core reset, one that starts during it and one
    that starts during the reset of the port, the core reset falling at
    1,000,000 ps and released at 1,100,000 ps."""
    messages = [encode_message(ADD, seq=i + 1, qty=1) for i in range(12)]
    lines = []
    for number in range(3):
        lines += frame_lines(udp_frame(b"".join(messages[4 * number:4 * number + 4])))
    path = tmp_path / "f.txt"
    path.write_text("\n".join(lines) + "\n")
    config = port_config()
    sends = []
    for number, frame in enumerate(ingest.read_frame_file(str(path))):
        sends.append(ingest.Send(0, frame, config, True, 0, ingest.check_frame(frame, config), file="f.txt",
                                 start=560 + 60 * number, start_ps=990_000 + 70_000 * number))
    reset = (570, 58, 3, 1_000_000, 1_100_000)
    ingest.place_core_resets(sends, [reset], [])
    assert [send.verdict.drop for send in sends] == ["NOT_READY", "DISABLED", "DISABLED"]
    return sends, reset


def test_port_reset_during_a_core_reset(tmp_path):
    # while the core reset is held, the frames it met that ended before the port
    # reset and the frame the port reset cut are lost, and the next one is not
    sends, reset = port_reset_sends(tmp_path)
    port_reset = ingest.PortReset(620, whole=0, cut=1, time=1_080_000)
    ingest.lose_counts_at_port_resets(sends, 0, [port_reset], [reset])
    assert [send.lost for send in sends] == [True, True, False]

    # within two MAC cycles after the release, and at the edge of that span
    sends, reset = port_reset_sends(tmp_path)
    ingest.lose_counts_at_port_resets(sends, 0, [ingest.PortReset(630, whole=1, time=1_104_000)], [reset])
    assert [send.lost for send in sends] == [True, True, False]
    sends, reset = port_reset_sends(tmp_path)
    ingest.lose_counts_at_port_resets(sends, 0, [ingest.PortReset(630, whole=1, time=1_105_150)], [reset])
    assert [(send.lost, send.uncertain) for send in sends] == [(False, True), (False, True), (False, False)]

    # later, and before the core reset, the counts stand
    for time in (1_105_300, 990_000):
        sends, reset = port_reset_sends(tmp_path)
        ingest.lose_counts_at_port_resets(sends, 0, [ingest.PortReset(630, whole=1, time=time)], [reset])
        assert not any(send.lost for send in sends)
        assert not any(send.uncertain for send in sends)

    # by core cycles alone, about a cycle at either end is uncertain
    sends, reset = port_reset_sends(tmp_path)
    ingest.lose_counts_at_port_resets(sends, 0, [ingest.PortReset(629, whole=1)], [reset[:3]])
    assert [send.lost for send in sends] == [True, True, False]
    sends, reset = port_reset_sends(tmp_path)
    ingest.lose_counts_at_port_resets(sends, 0, [ingest.PortReset(631, whole=1)], [reset[:3]])
    assert [(send.lost, send.uncertain) for send in sends] == [(False, True), (False, True), (False, False)]
    sends, reset = port_reset_sends(tmp_path)
    ingest.lose_counts_at_port_resets(sends, 0, [ingest.PortReset(633, whole=1)], [reset[:3]])
    assert not any(send.lost or send.uncertain for send in sends)


def test_mac_log_times(tmp_path):
    path = tmp_path / "mac0.log"
    path.write_text("S 10 f.txt 1 4e20\nL 5a00 f.txt 1\nP 40 f.txt 1 6d60\n")
    starts, resets, ends, firsts = ingest.read_mac_log(str(path))
    assert starts == [(0x10, "f.txt", 1)] and firsts == [(0x4E20, "f.txt", 1)]
    assert resets[0].time == 0x6D60 and resets[0].whole == ("f.txt", 1)


def test_mac_log_last_beats(tmp_path):
    path = tmp_path / "mac0.log"
    path.write_text("S 10 f.txt 1\nL 5a00 f.txt 1\nS 60 f.txt 40\nL 7f00 f.txt 40\n")
    starts, resets, ends, firsts = ingest.read_mac_log(str(path))
    assert ends == [(0x5A00, "f.txt", 1), (0x7F00, "f.txt", 40)] and resets == []


def test_merge_log_core_reset_time(tmp_path):
    import check
    path = tmp_path / "merge.log"
    path.write_text("R 20f core df9ac e19d4\nR 210 core df9ac\nR 300 core\nR 310 p0\n")
    assert check.parse_merge(str(path)) == [("R", 0x20F, "core", 0xDF9AC, 0xE19D4),
                                            ("R", 0x210, "core", 0xDF9AC, None),
                                            ("R", 0x300, "core", None, None), ("R", 0x310, "p0", None, None)]


def test_frame_file_port_reset(tmp_path):
    lines = frame_lines(udp_frame(encode_message(ADD, seq=1, qty=1)))
    path = tmp_path / "f.txt"
    path.write_text("\n".join(lines + ["R 2 4"] + lines) + "\n")
    frames = ingest.read_frame_file(str(path))
    assert [frame.resets_after for frame in frames] == [1, 0]
    path.write_text("\n".join(["R 0 4"] + lines) + "\n")
    with pytest.raises(ingest.FrameFileError):
        ingest.read_frame_file(str(path))
    path.write_text("\n".join(lines[:2] + ["R 0 4"] + lines[2:]) + "\n")
    with pytest.raises(ingest.FrameFileError):
        ingest.read_frame_file(str(path))


def test_mac_log_port_resets(tmp_path):
    path = tmp_path / "mac0.log"
    path.write_text("S 10 f.txt 1\nP 40 f.txt 1\nX 41 f.txt 30 5\nU 48 56\nS 60 f.txt 40\nP 90 - 0\n")
    starts, resets, ends, firsts = ingest.read_mac_log(str(path))
    assert ends == []
    assert starts == [(0x10, "f.txt", 1), (0x60, "f.txt", 40)]
    assert (resets[0].cycle, resets[0].whole, resets[0].cut) == (0x40, ("f.txt", 1), ("f.txt", 30))
    assert (resets[0].release, resets[0].rise) == (0x48, 0x56)
    assert resets[1].whole is None and resets[1].rise is None


PORT_WRITES = [(0x04C, 5000), (0x048, 0x0A000001)]


def port_reset_case(directory, frames, delivered, port_counts, paused=False, rise=15, risen=True):
    """The logs of one run on port 0 ended by a port reset, and one frame of one
    message after it. frames gives the messages of each frame of the run, all
    taken whole before the reset, and delivered the indices of the run's
    messages that leave the merge. With paused the merge is paused before the
    run and until 1,000 cycles after the reset, which comes 1,000 cycles after
    the last frame, and the messages leave the merge after the pause. Without
    it the reset comes 2 cycles after the last frame. port_counts gives port 0
    counters as the design shows them at the end, by index, over the ones a
    design equal to the model gives: MESSAGES, FRAMES and no drops."""
    model = Model("full")
    merge, apb, stim, mac = [], [], [], []
    cycle = 10

    def write(addr, data):
        nonlocal cycle
        model.slot_cycle = cycle
        model.slot_position = len(merge)
        model.apb_write(addr, data)
        merge.append(f"A {cycle:x} {addr:x} {data:x}")
        apb.append(f"W {cycle:x} {addr:03x} {data:08x} 0")
        stim.append(f"APBW {addr:x} {data:x}")
        cycle += 10

    def deliver(index, data):
        nonlocal cycle
        wire = bytes([data[0] & 0xF3]) + data[1:30] + b"\0\0"
        model.slot_cycle = cycle
        model.slot_position = len(merge)
        model.message(0, index, data, 10 ** 12)
        merge.append(f"E {cycle:x} 0 {index:08x} {10 ** 12:016x} {wire.hex()} 1")
        cycle += 3

    for addr, data in PORT_WRITES + [(0x008, 0x11 if paused else 0x1)]:
        write(addr, data)
    messages = [encode_message(ADD, seq=i + 1, order_id=i + 1, qty=1, price=10)
                for i in range(sum(frames) + 1)]
    lines = []
    cycle += 20
    first = 0
    for count in frames:
        beats = frame_lines(udp_frame(b"".join(messages[first:first + count])))
        mac.append(f"S {cycle:x} run.txt {len(lines) + 1}")
        whole = len(lines) + 1
        lines += beats
        cycle += (len(beats) - 1) * 2560 // 1739 + 1
        if not paused:
            for index in range(first, first + count):
                if index in delivered:
                    deliver(index, messages[index])
        first += count
    (directory / "run.txt").write_text("\n".join(lines + ["R 0 4"]) + "\n")
    (directory / "next.txt").write_text("\n".join(frame_lines(udp_frame(messages[-1]))) + "\n")
    stim.append("SEND 0 run.txt")
    cycle += 1000 if paused else 2
    reset = cycle
    mac.append(f"P {reset:x} run.txt {whole}")
    if risen:
        mac.append(f"U {reset + 6:x} {reset + 6 + rise:x}")
    cycle += 1000
    if paused:
        stim.append("WAIT 7d0")
        write(0x008, 0x1)
        for index in delivered:
            deliver(index, messages[index])
    cycle += 100
    mac.append(f"S {cycle:x} next.txt 1")
    stim.append("SEND 0 next.txt")
    cycle += 40
    deliver(0, messages[-1])

    counts = {0: model.port_counts[0][0], 1: len(frames) + 1}
    counts.update(port_counts)
    reads = list(range(0x400, 0x444, 4)) + [0x500 + 4 * index for index in range(16)] + [0x540]
    cycle += 2000
    stim += ["DRAIN"] + [f"APBR {addr:x}" for addr in reads] + ["END"]
    for addr in reads:
        data = counts.get((addr - 0x500) // 4, 0) if 0x500 <= addr < 0x540 else model.apb_read(addr)[0]
        apb.append(f"R {cycle:x} {addr:03x} {data:08x} 0")
        cycle += 3
    (directory / "stim.txt").write_text("\n".join(stim) + "\n")
    (directory / "mac0.log").write_text("\n".join(mac) + "\n")
    (directory / "mac1.log").write_text("")
    (directory / "merge.log").write_text("\n".join(merge) + "\n")
    (directory / "apb.log").write_text("\n".join(apb) + "\n")
    for name in ("dma.log", "lat.log", "arrival.log"):
        (directory / name).write_text("")
    beats = [f"{beat_cycle:x} {beat:016x}" for beat_cycle, beat in throttle_beats(model)]
    (directory / "throttle.log").write_text("\n".join(["# gateway steady"] + beats) + "\n")


def test_port_reset_discards_what_the_core_has_not_read(tmp_path):
    # the fourth message of two whole frames is discarded by the reset
    port_reset_case(tmp_path, [2, 2], [0, 1, 2], {15: 1})
    assert run_checker(tmp_path).problems == []


def test_port_reset_loses_no_message_and_no_frame_taken_before_it(tmp_path):
    port_reset_case(tmp_path, [2, 2], [0, 1, 2], {})
    assert any("P0_PORT_RESET: 0, model 1" in p for p in run_checker(tmp_path).problems)
    port_reset_case(tmp_path, [2, 2], [0, 1, 2, 3], {1: 2})
    assert any("P0_FRAMES: 2, model 3" in p for p in run_checker(tmp_path).problems)


def test_port_reset_after_a_run_longer_than_the_fifo(tmp_path):
    # the missing messages may have met a full FIFO, so either count is taken
    port_reset_case(tmp_path, [20, 20], list(range(35)), {15: 5})
    assert run_checker(tmp_path).problems == []
    port_reset_case(tmp_path, [20, 20], list(range(35)), {14: 5})
    assert run_checker(tmp_path).problems == []


def test_port_reset_while_paused_keeps_the_four_messages_read(tmp_path):
    # 4 of 6 messages are in the decoder at the reset and leave after the pause
    port_reset_case(tmp_path, [6], [0, 1, 2, 3], {15: 2}, paused=True)
    assert run_checker(tmp_path).problems == []
    port_reset_case(tmp_path, [3], [0, 1, 2], {}, paused=True)
    assert run_checker(tmp_path).problems == []


def test_port_reset_while_paused_discards_the_rest(tmp_path):
    port_reset_case(tmp_path, [6], [0, 1, 2, 3, 4, 5], {}, paused=True)
    problems = run_checker(tmp_path).problems
    assert sum("left the merge after the port reset" in p for p in problems) == 2
    assert any("P0_PORT_RESET: 0, model 2" in p for p in problems)
    port_reset_case(tmp_path, [6], [0, 1, 2], {15: 3}, paused=True)
    assert any("read by the core while the merge was paused" in p for p in run_checker(tmp_path).problems)


def test_tready_rises_soon_after_a_port_reset(tmp_path):
    port_reset_case(tmp_path, [2], [0, 1], {}, rise=400)
    assert run_checker(tmp_path).problems == []
    port_reset_case(tmp_path, [2], [0, 1], {}, rise=5000)
    assert any("rose 5000 cycles after the port reset" in p for p in run_checker(tmp_path).problems)
    port_reset_case(tmp_path, [2], [0, 1], {}, risen=False)
    assert any("did not rise" in p for p in run_checker(tmp_path).problems)


# order-table bounds, reduced build: keys 5 and 0x6424664A share all four buckets
TWIN_KEYS = (0x5, 0x6424664A)


def group_add(feed, key, session, symbol=10):
    return feed.send(ADD, session=session, order_id=key ^ (session << 26), symbol=symbol, price=100, qty=1,
                     timestamp=1)


def closed_group(feed):
    for session in range(64):
        assert feed.cause(group_add(feed, TWIN_KEYS[0], session)) == "ACCEPTED"
    for session in range(16):
        assert feed.cause(group_add(feed, TWIN_KEYS[1], session)) == "ACCEPTED"


def test_twin_keys_share_their_buckets():
    assert order_buckets(0, TWIN_KEYS[0], 8) == order_buckets(0, TWIN_KEYS[1], 8) == (23, 157, 205, 199)
    assert order_buckets(3, TWIN_KEYS[0] ^ (3 << 26), 8) == order_buckets(0, TWIN_KEYS[0], 8)


def test_table_full_closed_group():
    feed = Feed("reduced")
    closed_group(feed)
    assert feed.read(0x014) >> 3 & 1
    assert feed.cause(group_add(feed, TWIN_KEYS[1], 16, symbol=11)) == "TABLE_FULL"
    assert feed.model.symbols[11].suspect and not feed.model.symbols[10].suspect
    # a key with none of the group's buckets is still placed
    assert feed.cause(feed.send(ADD, session=0, order_id=1, symbol=12, price=5, qty=1)) == "ACCEPTED"
    assert feed.cause(feed.send(CANCEL, session=0, order_id=TWIN_KEYS[0], symbol=10)) == "ACCEPTED"
    assert feed.cause(group_add(feed, TWIN_KEYS[1], 17)) == "ACCEPTED"
    assert feed.cause(group_add(feed, TWIN_KEYS[1], 18)) == "TABLE_FULL"
    assert feed.read(0x43C) == 2


def test_table_full_free_outcome_follows_the_decision():
    feed = Feed("reduced")
    closed_group(feed)
    feed.send(CANCEL, session=0, order_id=TWIN_KEYS[0], symbol=10)
    feed.send(ADD, session=0, order_id=1, symbol=12, price=5, qty=1)
    asked = []
    feed.model.table_full_free = lambda key, msg: asked.append(key) or True
    # 79 of the group and one other order are live: the bound leaves the add free
    assert feed.cause(group_add(feed, TWIN_KEYS[1], 16)) == "TABLE_FULL"
    assert asked == [(16, TWIN_KEYS[1] ^ (16 << 26))]
    feed.model.table_full_free = None
    assert feed.cause(group_add(feed, TWIN_KEYS[1], 17)) == "ACCEPTED"
    assert feed.model.table_outcomes == {"refused": 0, "free refused": 1, "free accepted": 1, "accepted": 81}


def test_stash_full_bounds_after_a_clear():
    feed = Feed("reduced")
    for session in range(63):
        group_add(feed, TWIN_KEYS[0], session)
    assert not feed.model.stash_full_free and not feed.read(0x014) >> 3 & 1
    group_add(feed, TWIN_KEYS[0], 63)
    assert feed.model.stash_full_free and not feed.read(0x014) >> 3 & 1
    for session in range(16):
        group_add(feed, TWIN_KEYS[1], session)
    assert feed.read(0x014) >> 3 & 1
    feed.write(0x014, 1 << 3)
    assert not feed.read(0x014) >> 3 & 1 and feed.model.stash_full_free
    for session in range(17):
        feed.send(CANCEL, session=session, order_id=TWIN_KEYS[0] ^ (session << 26), symbol=10)
    feed.write(0x014, 1 << 3)
    assert not feed.model.stash_full_free
    # reaching the closed group again fills the stash again
    for session in range(17):
        group_add(feed, TWIN_KEYS[0], session)
    assert feed.read(0x014) >> 3 & 1


def test_stale_cause_by_the_last_resynchronized_symbol():
    feed = Feed()
    feed.send(ADD, order_id=1, symbol=6, price=10, qty=5)
    feed.send(ADD, order_id=2, symbol=7, price=10, qty=5)
    feed.model.command(2, 0, 6, 0)
    # a key never added still reads as stale on the stale symbol
    assert feed.cause(feed.send(CANCEL, order_id=99, symbol=6)) == "STALE_ORDER"
    feed.model.command(2, 0, 7, 0)
    assert feed.cause(feed.send(CANCEL, order_id=1, symbol=6)) == "UNKNOWN_ORDER"
    assert feed.cause(feed.send(CANCEL, order_id=2, symbol=7)) == "STALE_ORDER"


# window placement and overflow

def overflow_entry(feed, symbol, side, entry):
    value = feed.table(9, symbol, side | (entry << 32))
    return value & 0xFFFFFFFF, (value >> 32) & 0xFFFFFFFF, (value >> 64) & 1, value >> 96


def test_window_settles_on_its_target():
    feed = Feed()
    feed.send(ADD, order_id=1, symbol=2, side=0, price=10_000, qty=5)
    feed.send(ADD, order_id=2, symbol=2, side=1, price=20_000, qty=5)
    assert overflow_entry(feed, 2, 0, 0) == (0, 0, 0, 10_000 - 191)
    assert overflow_entry(feed, 2, 1, 0) == (0, 0, 0, 20_000 - 64)
    # within 32 ticks of the target the window stays, past them it moves
    feed.send(ADD, order_id=3, symbol=2, side=0, price=10_032, qty=5)
    assert overflow_entry(feed, 2, 0, 0)[3] == 10_000 - 191
    feed.send(ADD, order_id=4, symbol=2, side=0, price=10_033, qty=5)
    assert overflow_entry(feed, 2, 0, 0)[3] == 10_033 - 191
    # a low best clamps the anchor at zero
    feed.send(ADD, order_id=5, symbol=3, side=1, price=40, qty=5)
    assert overflow_entry(feed, 3, 1, 0)[3] == 0


def test_overflow_full_refuses_a_new_far_level():
    feed = Feed()
    feed.send(ADD, order_id=1, symbol=5, side=0, price=50_000, qty=5)
    for step in range(32):
        assert feed.cause(feed.send(ADD, order_id=10 + step, symbol=5, side=0, price=40_000 - step, qty=1)) \
            == "ACCEPTED"
    assert overflow_entry(feed, 5, 0, 0) == (1, 40_000, 1, 50_000 - 191)
    assert overflow_entry(feed, 5, 0, 31)[:3] == (1, 40_000 - 31, 1)
    assert feed.read(0x498) == 0
    # a new far price is refused, an existing far level and the window still take orders
    assert feed.cause(feed.send(ADD, order_id=50, symbol=5, side=0, price=30_000, qty=1)) == "ACCEPTED"
    assert feed.read(0x498) == 1 and feed.read(0x4A4) == 1
    assert feed.table(4, 5, 30_000 << 32) == 0
    feed.send(ADD, order_id=51, symbol=5, side=0, price=40_000, qty=2)
    feed.send(ADD, order_id=52, symbol=5, side=0, price=49_900, qty=2)
    assert feed.table(4, 5, 40_000 << 32) == 3
    assert feed.read(0x498) == 1
    # a far order replaced into the window makes room for one far level
    feed.send(REPLACE, order_id=11, symbol=5, side=0, price=49_901, qty=1)
    feed.send(ADD, order_id=53, symbol=5, side=0, price=30_001, qty=1)
    assert feed.read(0x498) == 1
    assert feed.table(4, 5, 30_001 << 32) == 1
    assert feed.table(4, 5, 39_999 << 32) == 0


def test_recentering_waits_for_overflow_room():
    feed = Feed()
    feed.send(ADD, order_id=1, symbol=6, side=0, price=50_000, qty=5)
    feed.send(ADD, order_id=2, symbol=6, side=0, price=49_820, qty=5)
    for step in range(32):
        feed.send(ADD, order_id=10 + step, symbol=6, side=0, price=40_000 - step, qty=1)
    # the new touch needs the level at 49,820 moved out, and the row is full,
    # so the move stops short with that level at the anchor
    feed.send(ADD, order_id=3, symbol=6, side=0, price=50_050, qty=5)
    assert overflow_entry(feed, 6, 0, 0)[3] == 49_820
    # a cancel frees a far entry and, being 39 ticks off, starts the move again
    feed.send(CANCEL, order_id=10, symbol=6, side=0)
    assert overflow_entry(feed, 6, 0, 0) == (5, 49_820, 1, 50_050 - 191)
    assert feed.read(0x498) == 0
    # a stop short within 32 ticks of the target is where the window stays
    feed.send(ADD, order_id=101, symbol=8, side=0, price=50_000, qty=5)
    feed.send(ADD, order_id=102, symbol=8, side=0, price=49_840, qty=5)
    for step in range(32):
        feed.send(ADD, order_id=110 + step, symbol=8, side=0, price=40_000 - step, qty=1)
    feed.send(ADD, order_id=103, symbol=8, side=0, price=50_050, qty=5)
    feed.send(CANCEL, order_id=110, symbol=8, side=0)
    assert overflow_entry(feed, 8, 0, 0) == (1, 40_000 - 1, 1, 49_840)


def test_window_jumps_and_brings_far_levels_back():
    feed = Feed()
    for step in range(12):
        feed.send(ADD, order_id=1 + step, symbol=7, side=0, price=5_000 + 60 * step, qty=5)
    feed.send(HEARTBEAT, timestamp=1)
    assert overflow_entry(feed, 7, 0, 0)[3] == 5_660 - 191
    assert [overflow_entry(feed, 7, 0, entry)[1] for entry in range(9)] == \
        [5_000 + 60 * step for step in range(7, -1, -1)] + [0]
    for step in range(7, 12):
        feed.send(CANCEL, order_id=1 + step, symbol=7, side=0)
    assert overflow_entry(feed, 7, 0, 0)[3] == 5_360 - 191
    assert [overflow_entry(feed, 7, 0, entry)[2] for entry in range(4)] == [1, 1, 1, 0]


# session rules

def test_retransmission_never_synchronizes():
    feed = Feed()
    session = feed.model.sessions[4]
    result = feed.send(ADD, session=4, seq=50, retrans=1, order_id=1, symbol=3, price=10, qty=1)
    assert feed.cause(result) == "REPLAY"
    assert (session.state, session.expected) == (0, 0)
    assert not feed.model.orders and not session.symbols
    assert feed.cause(feed.send(HEARTBEAT, session=4, seq=40, retrans=1)) == "REPLAY"
    assert feed.cause(feed.send(ADD, session=4, seq=60, order_id=2, symbol=3, price=10, qty=1)) == "ACCEPTED"
    assert (session.state, session.expected) == (1, 61)
    assert feed.read(0x480) == 0


def test_session_resync_in_sequence_quarantines_its_row():
    feed = Feed()
    feed.send(ADD, session=1, seq=1, order_id=1, symbol=3, price=10, qty=1)
    feed.send(ADD, session=1, seq=2, order_id=2, symbol=4, price=10, qty=1)
    feed.send(ADD, session=2, seq=1, order_id=1, symbol=5, price=10, qty=1)
    feed.model.command(1, 0, 1, 0)
    symbols = feed.model.symbols
    assert [symbols[number].quarantined for number in (3, 4, 5)] == [True, True, False]
    assert not feed.model.sessions[1].symbols
    # an unsynchronized session has no row to quarantine, and a gap-open one has done it
    feed.model.command(2, 0, 3, 0)
    feed.model.command(1, 0, 1, 0)
    assert not symbols[3].quarantined
    feed.send(ADD, session=2, seq=5, order_id=2, symbol=6, price=10, qty=1)
    assert feed.model.sessions[2].state == 2
    for number in (5, 6):
        feed.model.command(2, 0, number, 0)
    feed.model.command(1, 0, 2, 0)
    assert not symbols[5].quarantined and not symbols[6].quarantined


START = 1 << 32


def test_session_resync_with_start_number_drops_late_copies():
    feed = Feed()
    model = feed.model
    session = model.sessions[1]
    for seq in (1, 2, 3):
        feed.send(ADD, session=1, seq=seq, order_id=seq, symbol=2 + seq, price=10, qty=1)
    model.command(1, 0, 1, START | 4)
    assert (session.state, session.expected, session.symbols) == (1, 4, set())
    assert [model.symbols[number].quarantined for number in (3, 4, 5)] == [True] * 3
    assert feed.table(1, 1) == 1 | (4 << 32)

    # copies still in flight are duplicates, retransmissions replays
    for seq in (2, 3):
        result = feed.send(ADD, session=1, seq=seq, order_id=seq, symbol=2 + seq, price=10, qty=1)
        assert feed.cause(result) == "DUPLICATE"
    result = feed.send(ADD, session=1, seq=3, retrans=1, order_id=3, symbol=5, price=10, qty=1)
    assert feed.cause(result) == "REPLAY"
    assert len(model.orders) == 3 and session.expected == 4

    # the start number is in sequence, and a heartbeat at it consumes nothing
    assert feed.cause(feed.send(HEARTBEAT, session=1, seq=4)) == "ACCEPTED"
    result = feed.send(ADD, session=1, seq=4, order_id=4, symbol=7, price=10, qty=1)
    assert feed.cause(result) == "ACCEPTED" and not result.gap
    assert (session.state, session.expected, session.symbols) == (1, 5, {7})
    assert feed.read(0x480) == 0 and not model.symbols[7].quarantined
    assert feed.read(0x400 + 4 * 9) == 2 and feed.read(0x400 + 4 * 10) == 1


def test_session_resync_with_start_number_above_it_opens_a_gap():
    feed = Feed()
    model = feed.model
    feed.send(ADD, session=2, seq=7, order_id=1, symbol=3, price=10, qty=1)
    model.command(1, 0, 2, START | 20)
    model.command(2, 0, 3, 0)
    result = feed.send(ADD, session=2, seq=22, order_id=2, symbol=4, price=10, qty=1)
    assert feed.cause(result) == "ACCEPTED" and result.gap
    assert (model.sessions[2].state, model.sessions[2].expected) == (2, 23)
    assert feed.read(0x480) == 1
    assert model.symbols[4].quarantined and not model.symbols[3].quarantined


def test_session_resync_with_start_number_from_gap_open_and_unsynchronized():
    feed = Feed()
    model = feed.model
    symbols = model.symbols

    # gap-open: its row was quarantined at the gap, the command quarantines nothing
    feed.send(ADD, session=3, seq=1, order_id=1, symbol=8, price=10, qty=1)
    feed.send(ADD, session=3, seq=5, order_id=2, symbol=9, price=10, qty=1)
    assert model.sessions[3].state == 2
    for number in (8, 9):
        model.command(2, 0, number, 0)
    feed.send(ADD, session=3, seq=6, order_id=3, symbol=10, price=10, qty=1)
    model.command(2, 0, 10, 0)
    model.command(1, 0, 3, START | 100)
    assert not any(symbols[number].quarantined for number in (8, 9, 10))
    assert (model.sessions[3].state, model.sessions[3].expected) == (1, 100)
    assert feed.cause(feed.send(ADD, session=3, seq=6, order_id=4, symbol=8, price=10, qty=1)) == "DUPLICATE"
    assert feed.cause(feed.send(ADD, session=3, seq=100, order_id=5, symbol=8, price=10, qty=1)) == "ACCEPTED"
    assert not symbols[8].quarantined

    # unsynchronized: nothing to quarantine, and the session starts at the number
    model.command(1, 0, 4, START | 0xFFFFFFFF)
    assert (model.sessions[4].state, model.sessions[4].expected) == (1, 0xFFFFFFFF)
    result = feed.send(ADD, session=4, seq=0xFFFFFFFF, order_id=1, symbol=11, price=10, qty=1)
    assert feed.cause(result) == "ACCEPTED" and model.sessions[4].expected == 0


def test_session_resync_ignores_data_beyond_the_flag():
    feed = Feed()
    model = feed.model
    feed.send(ADD, session=5, seq=30, order_id=1, symbol=12, price=10, qty=1)
    model.command(1, 0, 5, (0xFFFF_FFFE << 32) | (0xFF << 64) | 55)
    assert (model.sessions[5].state, model.sessions[5].expected) == (0, 0)
    assert model.symbols[12].quarantined
    model.command(1, 0, 5, (0xFFFF_FFFF << 32) | (0xFF << 96) | 55)
    assert (model.sessions[5].state, model.sessions[5].expected) == (1, 55)
    # an index out of range changes nothing, flag or not
    model.command(1, 0, 64, START | 9)
    assert all(session.state != 1 or session.expected != 9 for session in model.sessions)


def test_far_add_during_a_move_follows_the_design():
    feed = Feed()
    model = feed.model
    model.step_schedule = lambda cycle, steps: cycle + 8 * steps
    asked = []
    model.overflow_full_free = lambda symbol, side, price: asked.append(price) or True
    model.slot_cycle = 0
    feed.send(ADD, order_id=1, symbol=9, side=0, price=60_000, qty=5)
    feed.send(ADD, order_id=2, symbol=9, side=0, price=59_850, qty=5)
    for step in range(31):
        model.slot_cycle = 1_000 + step
        feed.send(ADD, order_id=10 + step, symbol=9, side=0, price=50_000 - step, qty=1)
    # the new touch starts a move, and the far add meets it one cycle later
    model.slot_cycle = 2_000
    feed.send(ADD, order_id=3, symbol=9, side=0, price=60_100, qty=5)
    model.slot_cycle = 2_001
    feed.send(ADD, order_id=4, symbol=9, side=0, price=49_000, qty=1)
    assert asked == [49_000]
    assert feed.read(0x498) == 1
    side = model.symbols[9].bid
    assert not side.fixed() and side.finals == {60_100 - 191}
    # once the bound has passed the side rests on its target, and a far add is refused outright
    model.slot_cycle = 3_000
    feed.send(ADD, order_id=5, symbol=9, side=0, price=48_000, qty=1)
    assert asked == [49_000] and feed.read(0x498) == 2
    assert side.fixed() and side.anchor == 60_100 - 191


def test_crossing_judged_after_the_operation():
    feed = Feed()
    feed.write(0x110, 100)
    feed.write(0x010, 1)
    feed.send(ADD, order_id=1, symbol=11, side=0, price=1_000, qty=5, timestamp=1_000)
    feed.send(ADD, order_id=2, symbol=11, side=1, price=995, qty=5, timestamp=1_010)
    # past the grace, a cancel that uncrosses the book is no crossing
    feed.send(CANCEL, order_id=2, symbol=11, side=1, timestamp=2_000)
    assert feed.read(0x4A0) == 0 and not feed.model.symbols[11].suspect
    # a replace is judged by the book it leaves, from the crossing time before it
    feed.send(ADD, order_id=3, symbol=11, side=1, price=990, qty=5, timestamp=3_000)
    feed.send(REPLACE, order_id=1, symbol=11, side=0, price=991, qty=5, timestamp=3_200)
    assert feed.read(0x4A0) == 1 and feed.model.symbols[11].suspect


def free_add_case(directory, others=16):
    """64 orders of one key, one per session, 16 others, then an add that shares a
    way-0 bucket with the 64, which the TABLE_FULL bounds leave free."""
    base = 0x1234
    near = next(key for key in range(base + 1, base + 1_000_000)
                if order_bucket(0, 0, key, 13) == order_bucket(0, 0, base, 13))
    time = 10 ** 12 - 1000

    def add(session, seq, order_id):
        return encode_message(ADD, session=session, seq=seq, order_id=order_id, symbol=1, price=10, qty=1,
                              timestamp=time)

    messages = [add(session, 1, base ^ (session << 26)) for session in range(64)]
    messages += [add(0, 2 + number, 0x10000 + number) for number in range(others)]
    messages.append(add(0, 2 + others, near))
    writes = [(0x04C, 5000), (0x048, 0x0A000001), (0x008, 0x1)]
    reads = list(range(0x400, 0x444, 4)) + [0x500, 0x540]
    return write_loopback_test(directory, messages, writes, reads)


def test_checker_takes_a_free_add_from_the_table_full_read(tmp_path):
    model = free_add_case(tmp_path)
    assert model.table_outcomes["free accepted"] == 1
    checker = run_checker(tmp_path)
    assert checker.problems == [], checker.problems
    assert checker.free_decided == {"refused": 0, "accepted": 1, "undecided": 0}

    # the same logs with the add refused
    apb = (tmp_path / "apb.log").read_text()
    apb = apb.replace(" 400 00000051 0", " 400 00000050 0").replace(" 43c 00000000 0", " 43c 00000001 0")
    (tmp_path / "apb.log").write_text(apb)
    checker = run_checker(tmp_path)
    assert checker.problems == [], checker.problems
    assert checker.free_decided == {"refused": 1, "accepted": 0, "undecided": 0}
    assert checker.model.symbols[1].suspect


def test_checker_flags_a_refusal_that_the_bounds_rule_out(tmp_path):
    # with 79 orders live the add is certain to be placed
    free_add_case(tmp_path, others=15)
    apb = (tmp_path / "apb.log").read_text()
    apb = apb.replace(" 400 00000050 0", " 400 0000004f 0").replace(" 43c 00000000 0", " 43c 00000001 0")
    (tmp_path / "apb.log").write_text(apb)
    checker = run_checker(tmp_path)
    assert any("TABLE_FULL" in problem for problem in checker.problems)
    assert checker.free_decided == {"refused": 0, "accepted": 0, "undecided": 0}


def test_window_moves_match_a_list_of_moving_sides():
    # the list of moving sides as first written, against the incremental set
    import random
    from vq_model import WindowMoves

    class Side:
        def __init__(self):
            self.moving = []
            self.settle_at = None
            self.move_steps = 0

    def schedule(cycle, steps):
        return cycle + 8 * steps + steps % 3

    rng = random.Random(5)
    sides = [Side() for _ in range(12)]
    twins = [Side() for _ in range(12)]
    moves = WindowMoves()
    listed = []
    cycle = 0
    for round_number in range(5000):
        cycle += rng.randrange(0, 40) if rng.random() < 0.9 else rng.randrange(0, 3000)
        index = rng.randrange(len(sides))
        side, twin = sides[index], twins[index]
        if rng.random() < 0.1:
            # an overflow read ends the move
            if side in moves.members:
                moves.volatile.add(side)
            side.moving, twin.moving = [], []
            continue

        # the operation first settles a move that has run
        moves.materialize(side)
        assert side.settle_at == twin.settle_at
        if twin.moving and cycle > twin.settle_at:
            side.moving, twin.moving = [], []
        steps = rng.randrange(0, 20)
        moving = rng.random() < 0.7
        side.moving, twin.moving = ([(0, 1)], [(0, 1)]) if moving else ([], [])
        if not moving:
            if side in moves.members:
                moves.volatile.add(side)
            continue

        others = [other for other in listed
                  if other is not twin and other.moving and other.settle_at > cycle]
        expected = schedule(cycle, steps + sum(other.move_steps for other in others))
        twin.settle_at = expected
        twin.move_steps = steps
        for other in others:
            other.settle_at = max(other.settle_at, expected)
        listed = others + [twin]

        done = schedule(cycle, steps + moves.others(side, cycle))
        moves.add(side, steps, done)
        assert done == expected
        assert len(moves.members) == len(listed)
        if round_number % 97 == 0:
            for side, twin in zip(sides, twins):
                moves.materialize(side)
                assert side.settle_at == twin.settle_at


def test_move_schedule_matches_a_walk_over_busy_cycles():
    import random
    from check import Checker

    rng = random.Random(7)
    checker = Checker.__new__(Checker)
    checker.busy_cycles = {cycle for cycle in range(3000) if rng.random() < 0.4}
    busy = checker.busy_cycles
    for _ in range(2000):
        cycle = rng.randrange(0, 3100)
        steps = rng.choice([0, 1, 2, rng.randrange(0, 50), rng.randrange(0, 2000)])
        expected = cycle
        for _ in range(steps):
            expected += 8
            while expected in busy:
                expected += 1
        assert checker.schedule_steps(cycle, steps) == expected


def test_live_log_needs_its_transfer_counts(tmp_path):
    from check import LogError, live_fields, parse_live

    path = tmp_path / "apb_live.log"
    path.write_text("R 0000000000000010 0000000000000011 00c 00000003 0 1\nS 5 4 0 1\n")
    reads, summary = parse_live(str(path))
    assert reads == [(0x10, 0x11, 0x00C, 3, 0, 1)]
    assert summary == (5, 4, 0, 1)
    path.write_text("R 0000000000000010 0000000000000011 00c 00000003 0 1\n")
    with pytest.raises(LogError):
        parse_live(str(path))
    # the commit and command flags of STATUS are certain only after their writes
    assert live_fields(0x00C) == [(0x1, None), (0x2, (0x010,)), (0x4, (0x300,))]
    assert live_fields(0x130) == [(0xFFFFFFFF, None)]


# spoofing and layering

T = 1_000_000_000
SPOOFER, STOCK, OTHER = 5, 7, 9
BID, ASK = 0, 1
PATTERN_CONFIG = dict(CLASS_ENABLE=0x60, SPOOF_MIN=1000, SPOOF_NUM=10, SPOOF_DEN=1, LAYER_LEVELS=3,
                      LAYER_MIN=500, LAYER_TICKS=2, PATTERN_NS=1_000_000)


class Book:
    """Orders of a few participants on one model, by order ID."""

    def __init__(self, build="full", **config):
        self.feed = Feed(build)
        values = dict(PATTERN_CONFIG)
        values.update(config)
        for name, value in values.items():
            self.feed.write(SHADOW_ADDR[name], value)
        self.feed.write(0x010, 1)
        self.orders = {}
        self.next_id = 1

    @property
    def model(self):
        return self.feed.model

    def add(self, side, price, qty, at, participant=SPOOFER, symbol=STOCK):
        order_id = self.next_id
        self.next_id += 1
        self.orders[order_id] = (participant, symbol, side)
        result = self.feed.send(ADD, participant=participant, symbol=symbol, side=side,
                                order_id=order_id, price=price, qty=qty, timestamp=at)
        assert self.feed.cause(result) == "ACCEPTED"
        return order_id

    def send(self, msg_type, order_id, at, price=0, qty=0):
        participant, symbol, side = self.orders[order_id]
        return self.feed.send(msg_type, participant=participant, symbol=symbol, side=side,
                              order_id=order_id, price=price, qty=qty, timestamp=at)

    def trade(self, order_id, qty, at):
        return self.send(EXECUTE, order_id, at, qty=qty)

    def cancel(self, order_id, at):
        return self.send(CANCEL, order_id, at)

    def partial(self, order_id, qty, at):
        return self.send(PARTIAL, order_id, at, qty=qty)

    def replace(self, order_id, price, qty, at):
        return self.send(REPLACE, order_id, at, price=price, qty=qty)

    def episode(self, trade_side, participant=SPOOFER, symbol=STOCK, way=0, build_bits=11):
        return self.feed.table(10, pattern_set(participant, symbol, build_bits), way | (trade_side << 8))

    def alerts(self):
        return self.model.alerts


def field(value, low, width):
    return (value >> low) & ((1 << width) - 1)


def test_pattern_set_by_hand():
    # 0xCC9E2D51 >> 21 and >> 26
    assert pattern_set(0, 1, 11) == 0x664
    assert pattern_set(0, 1, 6) == 0x33
    # participant 1 is key 0x10000: 0xCC9E2D51 << 16 keeps 0x2D510000
    assert pattern_set(1, 0, 11) == 0x2D510000 >> 21


def test_spoof_on_trade_side_ask_by_hand():
    book = Book()
    sell = book.add(ASK, 1010, 100, T)
    near = book.add(BID, 1000, 5000, T)
    far = book.add(BID, 999, 5000, T)
    book.trade(sell, 100, T + 2000)
    book.cancel(near, T + 3000)
    assert len(book.alerts()) == 1
    record = book.alerts()[0]
    assert len(record) == 12
    assert record[0] == (0x01 << 56) | (12 << 48) | (0x20 << 40) | (SPOOFER << 16) | STOCK
    assert record[9] == (100 << 32) | 5000
    # one order, trade side ask, one level marked at 1000 mod 32 = 8
    assert record[10] == (1 << 48) | (1 << 40) | (1 << 32) | (1 << 8)
    assert record[11] == 1000
    assert book.feed.read(0x484) == 1

    # the second pull finds the spoof fired and two levels marked
    book.cancel(far, T + 4000)
    assert len(book.alerts()) == 1
    value = book.episode(ASK)
    assert field(value, 0, 3) == 0b011
    assert field(value, 4, 4) == 0
    assert field(value, 16, 16) == SPOOFER and field(value, 32, 16) == STOCK
    assert field(value, 64, 32) == 100 and field(value, 96, 32) == 10_000
    assert field(value, 128, 16) == 2
    assert field(value, 160, 32) == (1 << 8) | (1 << 7)
    assert field(value, 192, 32) == 2000
    assert field(value, 224, 32) == 1_000_000 - 2000
    # the bid episode was never opened
    assert book.episode(BID) == 0


def test_layer_on_trade_side_bid_by_hand():
    book = Book()
    buy = book.add(BID, 1000, 10, T)
    asks = [book.add(ASK, price, 200, T) for price in (1010, 1011, 1012)]
    book.trade(buy, 10, T + 1000)
    book.cancel(asks[0], T + 2000)
    book.cancel(asks[1], T + 3000)
    assert not book.alerts()
    book.cancel(asks[2], T + 4000)
    assert len(book.alerts()) == 1
    record = book.alerts()[0]
    assert (record[0] >> 40) & 0x7F == 0x40
    assert record[9] == (10 << 32) | 600
    # levels 1010, 1011 and 1012 are bits 18 to 20, trade side bid
    assert record[10] == (3 << 48) | (0 << 40) | (3 << 32) | (0b111 << 18)
    assert record[11] == 3000


def test_spoof_ratio_is_strict():
    # 1000 pulled against 100 traded at 10 to 1 is not above the ratio
    book = Book()
    sell = book.add(ASK, 1010, 100, T)
    first = book.add(BID, 1000, 1000, T)
    second = book.add(BID, 1000, 1, T)
    book.trade(sell, 100, T + 10)
    book.cancel(first, T + 20)
    assert not book.alerts()
    book.cancel(second, T + 30)
    assert len(book.alerts()) == 1


def test_withdrawn_quantity_by_event():
    book = Book(LAYER_TICKS=2)
    sell = book.add(ASK, 1010, 100, T)
    bid = book.add(BID, 1000, 500, T)
    deep = book.add(BID, 997, 400, T)
    book.trade(sell, 10, T + 10)
    # a partial cancel withdraws what it cancels, here at the best
    book.partial(bid, 120, T + 20)
    assert field(book.episode(ASK), 96, 32) == 120
    # three ticks behind the best is outside a distance of two
    book.cancel(deep, T + 30)
    value = book.episode(ASK)
    assert field(value, 96, 32) == 120 and field(value, 128, 16) == 1
    # two ticks behind is within it
    edge = book.add(BID, 998, 40, T + 40)
    book.cancel(edge, T + 50)
    value = book.episode(ASK)
    assert field(value, 96, 32) == 160 and field(value, 128, 16) == 2
    assert field(value, 160, 32) == (1 << (1000 % 32)) | (1 << (998 % 32))


def test_requoting_at_the_touch_withdraws_nothing():
    book = Book()
    sell = book.add(ASK, 1030, 100, T)
    bid = book.add(BID, 1000, 500, T)
    book.trade(sell, 100, T + 1000)
    for step in range(20):
        book.replace(bid, 1001 + step, 500, T + 2000 + step)
    value = book.episode(ASK)
    assert field(value, 0, 1) == 1
    assert field(value, 96, 32) == 0 and field(value, 128, 16) == 0 and field(value, 160, 32) == 0
    # a smaller requote withdraws the difference
    book.replace(bid, 1020, 300, T + 3000)
    value = book.episode(ASK)
    assert field(value, 96, 32) == 200 and field(value, 160, 32) == 1 << (1020 % 32)
    # a replace out of the distance withdraws the whole resting quantity
    book.replace(bid, 1010, 300, T + 4000)
    value = book.episode(ASK)
    assert field(value, 96, 32) == 500 and field(value, 128, 16) == 2
    # a replace of an order already outside the distance withdraws nothing
    book.add(BID, 1015, 5, T + 4500, participant=OTHER)
    book.replace(bid, 1014, 100, T + 5000)
    assert field(book.episode(ASK), 96, 32) == 500
    assert not book.alerts()


def test_ask_side_distance():
    book = Book(LAYER_TICKS=3)
    buy = book.add(BID, 1000, 10, T)
    best = book.add(ASK, 1010, 50, T)
    inside = book.add(ASK, 1013, 60, T)
    outside = book.add(ASK, 1014, 70, T)
    book.trade(buy, 10, T + 10)
    book.cancel(outside, T + 20)
    book.cancel(inside, T + 30)
    assert field(book.episode(BID), 96, 32) == 60
    # a pull of the best itself is always within the distance
    book.cancel(best, T + 40)
    assert field(book.episode(BID), 96, 32) == 110


def test_trade_restarts_the_episode_after_one_window():
    book = Book()
    sells = [book.add(ASK, 1010 + number, 100, T) for number in range(4)]
    book.trade(sells[0], 100, T)
    book.trade(sells[1], 100, T + 500_000)
    bid = book.add(BID, 1000, 5000, T + 600_000)
    book.cancel(bid, T + 700_000)
    assert len(book.alerts()) == 1
    # exactly one window after the start still extends
    book.trade(sells[2], 100, T + 1_000_000)
    value = book.episode(ASK)
    assert field(value, 64, 32) == 300 and field(value, 192, 32) == 1_000_000
    assert field(value, 0, 3) == 0b011
    # later than that the episode starts again with cleared totals and fired bits
    book.trade(sells[3], 100, T + 1_500_000)
    value = book.episode(ASK)
    assert field(value, 0, 3) == 0b001
    assert field(value, 64, 32) == 100 and field(value, 96, 32) == 0 and field(value, 128, 16) == 0
    assert field(value, 192, 32) == 0 and field(value, 224, 32) == 1_000_000
    bid = book.add(BID, 1000, 5000, T + 1_600_000)
    book.cancel(bid, T + 1_700_000)
    assert len(book.alerts()) == 2
    assert book.alerts()[1][9] == (100 << 32) | 5000
    assert book.alerts()[1][11] == 200_000


def test_episode_open_up_to_its_deadline():
    for late, counted in ((999_999, True), (1_000_000, True), (1_000_001, False)):
        book = Book()
        sell = book.add(ASK, 1010, 100, T)
        bid = book.add(BID, 1000, 5000, T)
        book.trade(sell, 100, T + 10)
        book.feed.send(HEARTBEAT, timestamp=T + 10 + late)
        book.cancel(bid, T + 10 + late)
        assert len(book.alerts()) == int(counted), late
        if not counted:
            assert book.episode(ASK) == 0


def test_silence_past_two_to_the_32_closes_the_episode():
    book = Book()
    sell = book.add(ASK, 1010, 100, T)
    bid = book.add(BID, 1000, 5000, T)
    book.trade(sell, 100, T + 10)
    # the low 32 bits of the gap would be 500 ns
    book.cancel(bid, T + 10 + (1 << 32) + 500)
    assert not book.alerts()
    assert book.episode(ASK) == 0
    # T is below 2^30, so the first step is T itself
    assert book.model.tracker.clock == T + 10 + (1 << 30)


def test_silence_shorter_than_the_window_keeps_the_episode():
    book = Book(PATTERN_NS=(1 << 30) - 1)
    sell = book.add(ASK, 1010, 100, T)
    bid = book.add(BID, 1000, 5000, T)
    book.trade(sell, 100, T + 10)
    book.feed.send(HEARTBEAT, timestamp=T + 10 + (1 << 30) - 2)
    book.cancel(bid, T + 10 + (1 << 30) - 2)
    assert len(book.alerts()) == 1
    assert book.alerts()[0][11] == (1 << 30) - 2


def test_tracker_clock_steps_are_limited():
    book = Book()
    book.feed.send(HEARTBEAT, timestamp=5)
    assert book.model.tracker.clock == 5
    book.feed.send(HEARTBEAT, timestamp=3)
    assert book.model.tracker.clock == 5
    book.feed.send(HEARTBEAT, timestamp=5 + (3 << 30))
    assert book.model.tracker.clock == 5 + (1 << 30)
    # a command changes nothing
    book.feed.model.command(2, 2, STOCK, 0)
    assert book.model.tracker.clock == 5 + (1 << 30)


def test_quarantined_symbol_changes_no_episode_and_resync_closes_it():
    book = Book()
    sell = book.add(ASK, 1010, 100, T)
    bids = [book.add(BID, 1000, 5000, T) for _ in range(2)]
    book.trade(sell, 50, T + 10)
    # a gap on session 0 quarantines the symbol
    book.feed.seq[0] += 3
    book.cancel(bids[0], T + 20)
    assert book.model.symbols[STOCK].quarantined
    assert not book.alerts() and book.feed.read(0x488) == 0
    value = book.episode(ASK)
    assert field(value, 0, 1) == 1 and field(value, 96, 32) == 0
    # a trade while quarantined opens or extends nothing
    book.trade(sell, 50, T + 30)
    assert field(book.episode(ASK), 64, 32) == 50

    book.model.command(1, 1, 0, (1 << 32) | book.feed.seq[0])
    book.model.command(2, 2, STOCK, 0)
    assert book.episode(ASK) == 0
    sell = book.add(ASK, 1010, 100, T + 40)
    bid = book.add(BID, 1000, 5000, T + 40)
    book.trade(sell, 100, T + 50)
    value = book.episode(ASK)
    assert field(value, 4, 4) == 1 and field(value, 64, 32) == 100
    book.cancel(bid, T + 60)
    assert len(book.alerts()) == 1


def test_suspect_flag_after_the_event_excludes_the_pull():
    book = Book(CROSS_GRACE_NS=0)
    sell = book.add(ASK, 1010, 100, T)
    bid = book.add(BID, 1000, 5000, T)
    book.trade(sell, 50, T + 10)
    # another participant's bid crosses the book, then the pull keeps it crossed
    book.add(BID, 1020, 5, T + 20, participant=OTHER)
    assert not book.model.symbols[STOCK].suspect
    book.replace(bid, 999, 4000, T + 30)
    assert book.model.symbols[STOCK].suspect
    assert field(book.episode(ASK), 96, 32) == 0
    assert not book.alerts()


def test_resync_closes_episodes_for_good():
    book = Book()
    sell = book.add(ASK, 1010, 100, T)
    book.trade(sell, 50, T + 10)
    for _ in range(16):
        book.model.command(2, 2, STOCK, 0)
    assert book.model.symbols[STOCK].generation == 0
    assert book.episode(ASK) == 0


def colliding_pairs(count, set_bits):
    wanted = pattern_set(0, 3, set_bits)
    pairs = [(participant, symbol) for symbol in range(3, 64) for participant in range(256)
             if pattern_set(participant, symbol, set_bits) == wanted]
    assert len(pairs) >= count
    return wanted, pairs[:count]


def pair_trade(book, pair, side, at, qty=10):
    participant, symbol = pair
    price = 1010 if side == ASK else 1000
    order_id = book.add(side, price, qty, at, participant=participant, symbol=symbol)
    book.trade(order_id, qty, at)


def way_holder(book, number, way, side):
    value = book.feed.table(10, number, way | (side << 8))
    return field(value, 16, 16) if value else None


def test_pair_table_allocation_and_eviction():
    book = Book("reduced")
    number, pairs = colliding_pairs(7, 6)
    a, b, c, d, e, f, g = pairs
    window = 1_000_000
    pair_trade(book, a, ASK, T)
    for pair in (b, c, d):
        pair_trade(book, pair, ASK, T + 10)
    # c's later bid episode makes its way's deadline the later of the two
    pair_trade(book, c, BID, T + 15)
    assert [way_holder(book, number, way, ASK) for way in range(4)] == [a[0], b[0], c[0], d[0]]
    assert book.feed.read(0x4AC) == 0

    # earliest deadline goes first
    pair_trade(book, e, ASK, T + 20)
    assert way_holder(book, number, 0, ASK) == e[0]
    assert book.feed.read(0x4AC) == 1
    # b and d tie at T + 10 + W, and the lower way goes
    pair_trade(book, f, ASK, T + 21)
    assert way_holder(book, number, 1, ASK) == f[0]
    pair_trade(book, g, ASK, T + 22)
    assert way_holder(book, number, 3, ASK) == g[0]
    assert way_holder(book, number, 2, BID) == c[0]
    assert book.feed.read(0x4AC) == 3

    # a pull of an evicted pair changes nothing
    bid = book.add(BID, 1000, 5000, T + 30, participant=a[0], symbol=a[1])
    book.cancel(bid, T + 40)
    assert not book.alerts()

    # right after e's deadline its way is free without a sweep, and no eviction is counted
    pair_trade(book, a, ASK, T + 20 + window + 1)
    assert way_holder(book, number, 0, ASK) == a[0]
    assert book.feed.read(0x4AC) == 3
    # the new pair's other episode starts closed
    assert way_holder(book, number, 0, BID) is None


def test_pair_table_eviction_at_the_deadline_itself():
    book = Book("reduced")
    number, pairs = colliding_pairs(5, 6)
    for offset, pair in enumerate(pairs[:4]):
        pair_trade(book, pair, ASK, T + offset)
    # at C == D the way of pairs[0] is still open, so taking it is an eviction
    pair_trade(book, pairs[4], ASK, T + 1_000_000)
    assert way_holder(book, number, 0, ASK) == pairs[4][0]
    assert book.feed.read(0x4AC) == 1


def test_window_change_keeps_the_deadline_of_the_last_trade():
    window, longer = 10_000_000, 50_000_000
    book = Book(PATTERN_NS=window)
    sells = [book.add(ASK, 1010, 100, T) for _ in range(3)]
    bid = book.add(BID, 1000, 5000, T)
    book.trade(sells[0], 100, T)
    book.feed.write(SHADOW_ADDR["PATTERN_NS"], longer)
    book.feed.write(0x010, 1)
    assert book.feed.read(0x280) == window
    # the pane advance at T + 7 ms is the epoch
    book.feed.send(HEARTBEAT, timestamp=T + 7_000_000)
    assert book.feed.read(0x280) == longer
    book.cancel(bid, T + 12_000_000)
    assert not book.alerts()
    assert book.episode(ASK) == 0
    # a new trade takes the new window, and so does an extension
    book.trade(sells[1], 100, T + 13_000_000)
    assert field(book.episode(ASK), 224, 32) == longer
    book.trade(sells[2], 100, T + 14_000_000)
    value = book.episode(ASK)
    assert field(value, 64, 32) == 200 and field(value, 224, 32) == longer


def test_pattern_alert_under_the_rate_limit_is_not_raised_again():
    book = Book(TOKEN_DEPTH=0)
    sell = book.add(ASK, 1010, 100, T)
    bids = [book.add(BID, 1000, 5000, T) for _ in range(2)]
    book.trade(sell, 100, T + 10)
    book.cancel(bids[0], T + 20)
    assert book.feed.read(0x48C) == 1
    assert field(book.episode(ASK), 1, 1) == 1
    book.cancel(bids[1], T + 30)
    assert book.feed.read(0x48C) == 1 and not book.alerts()


def test_pattern_alert_dropped_on_a_full_fifo_is_not_raised_again():
    book = Book()
    book.model.alert_fifo_takes = lambda record: False
    sell = book.add(ASK, 1010, 100, T)
    bids = [book.add(BID, 1000, 5000, T) for _ in range(2)]
    book.trade(sell, 100, T + 10)
    book.cancel(bids[0], T + 20)
    book.cancel(bids[1], T + 30)
    assert book.feed.read(0x490) == 1 and book.feed.read(0x484) == 0
    assert book.feed.read(0x014) & (1 << 2)


def test_disabled_class_is_not_tested_and_keeps_its_bit():
    book = Book(CLASS_ENABLE=0x40, PATTERN_NS=20_000_000)
    sell = book.add(ASK, 1010, 100, T)
    bids = [book.add(BID, 1000, 5000, T) for _ in range(2)]
    book.trade(sell, 100, T + 10)
    book.cancel(bids[0], T + 20)
    assert not book.alerts() and field(book.episode(ASK), 1, 1) == 0
    book.feed.write(SHADOW_ADDR["CLASS_ENABLE"], 0x60)
    book.feed.write(0x010, 1)
    book.feed.send(HEARTBEAT, timestamp=T + 7_000_000)
    assert book.feed.read(0x214) == 0x60
    # the episode runs to T + 10 + W, past the epoch
    book.cancel(bids[1], T + 8_000_000)
    assert [(record[0] >> 40) & 0x7F for record in book.alerts()] == [0x20]


def test_pattern_and_rate_classes_share_one_record():
    book = Book(CLASS_ENABLE=0x61, RATE_ON=3, RATE_OFF=0)
    sell = book.add(ASK, 1010, 100, T)
    bid = book.add(BID, 1000, 5000, T)
    book.trade(sell, 100, T + 10)
    book.cancel(bid, T + 20)
    assert len(book.alerts()) == 1
    record = book.alerts()[0]
    assert (record[0] >> 40) & 0x7F == 0x21
    assert record[9] == (100 << 32) | 5000
    assert record[5] >> 32 == 4
    # only the rate class keeps a state bit
    assert book.feed.table(8, SPOOFER) & 0x7F == 0x01
    # a rate-only record carries no evidence
    book.feed.write(SHADOW_ADDR["RATE_ON"], 3)
    other = book.add(BID, 990, 5, T + 30, participant=OTHER)
    for number in range(3):
        book.replace(other, 991 + number, 5, T + 40 + number)
    assert len(book.alerts()) == 2
    assert (book.alerts()[1][0] >> 40) & 0x7F == 0x01 and book.alerts()[1][9:] == (0, 0, 0)


def test_spoof_and_layer_on_one_pull():
    book = Book(LAYER_LEVELS=2, LAYER_MIN=100)
    sell = book.add(ASK, 1010, 100, T)
    small = book.add(BID, 1000, 50, T)
    large = book.add(BID, 999, 5000, T)
    book.trade(sell, 100, T + 10)
    book.cancel(small, T + 20)
    book.cancel(large, T + 30)
    assert [(record[0] >> 40) & 0x7F for record in book.alerts()] == [0x60]


def test_adds_change_no_episode_and_pulls_need_a_trade():
    book = Book()
    bid = book.add(BID, 1000, 5000, T)
    book.cancel(bid, T + 10)
    assert book.episode(ASK) == 0 and book.episode(BID) == 0
    # a trade on the same side as the pulls opens the other episode
    buy = book.add(BID, 1000, 10, T + 20)
    bid = book.add(BID, 999, 5000, T + 20)
    book.trade(buy, 10, T + 30)
    book.cancel(bid, T + 40)
    assert field(book.episode(BID), 96, 32) == 0 and not book.alerts()


def test_pattern_totals_saturate():
    book = Book(SPOOF_MIN=0xFFFFFFFF)
    sells = [book.add(ASK, 1010 + number, 0xFFFFFFFF, T) for number in range(2)]
    bids = [book.add(BID, 1000 - number, 0xFFFFFFFF, T) for number in range(2)]
    for sell in sells:
        book.trade(sell, 0xFFFFFFFF, T + 10)
    for bid in bids:
        book.cancel(bid, T + 20)
    value = book.episode(ASK)
    assert field(value, 64, 32) == 0xFFFFFFFF and field(value, 96, 32) == 0xFFFFFFFF
    # Q = X saturated is not above X at one to one
    assert not book.alerts()

    symbols = [Symbol()]
    tracker = PatternTracker(6, symbols)
    tracker.trade(1, 0, ASK, 1, 1000)
    way = tracker.own_way(1, 0)
    way.episodes[ASK].orders = 0xFFFF
    assert tracker.pull(1, 0, ASK, 1, 5).orders == 0xFFFF
    assert isinstance(way.episodes[ASK], Episode)


def test_pattern_read_out_of_range_and_after_core_reset():
    book = Book("reduced")
    sell = book.add(ASK, 1010, 100, T)
    book.trade(sell, 100, T + 10)
    number = pattern_set(SPOOFER, STOCK, 6)
    assert book.feed.table(10, number, 1 << 8) & 1 == 1
    assert book.feed.table(10, 64, 1 << 8) == 0
    book.model.reset_core()
    assert book.feed.table(10, number, 1 << 8) == 0


def test_checker_holds_the_pattern_targets(tmp_path):
    loopback_case(tmp_path)
    (tmp_path / "gen.log").write_text("test loopback build full\ntarget pattern_alerts 1\n"
                                      "target counter_PATTERN_EVICTIONS 1\n")
    problems = run_checker(tmp_path).problems
    assert any("0 pattern alerts in the model" in problem for problem in problems)
    assert any("PATTERN_EVICTIONS is 0" in problem for problem in problems)


# momentum ignition

UP, DOWN = 0, 1
IGNITION_CONFIG = dict(CLASS_ENABLE=0x80, IGN_NS=1_000_000_000, IGN_TICKS=3, IGN_DRIVES=3, IGN_MIN=100)


def ignition_book(build="full", **config):
    values = dict(IGNITION_CONFIG)
    values.update(config)
    return Book(build, **values)


def ignition(book, direction, participant=SPOOFER, symbol=STOCK, way=0, bits=11):
    return book.feed.table(11, pattern_set(participant, symbol, bits), way | (direction << 8))


def ignition_fields(value):
    return dict(open=field(value, 0, 1), fired=field(value, 1, 1), exit_valid=field(value, 2, 1),
                generation=field(value, 4, 4), participant=field(value, 16, 16), symbol=field(value, 32, 16),
                drives=field(value, 48, 16), reference=field(value, 64, 32), exit_reference=field(value, 96, 32),
                peak=field(value, 128, 32), exits=field(value, 160, 32), age=field(value, 192, 32),
                left=field(value, 224, 32))


def masks(book):
    return [(record[0] >> 40) & 0xFF for record in book.alerts()]


def test_spread_narrowing_exit_at_the_old_ask_raises_nothing():
    book = ignition_book()
    book.add(BID, 100, 50, T, participant=OTHER)
    offer = book.add(ASK, 106, 200, T)
    bid = book.add(BID, 101, 10, T + 10)
    book.replace(bid, 102, 10, T + 20)
    book.replace(bid, 103, 10, T + 30)
    assert ignition_fields(ignition(book, UP)) == dict(
        open=1, fired=0, exit_valid=1, generation=0, participant=SPOOFER, symbol=STOCK, drives=3,
        reference=100, exit_reference=106, peak=103, exits=0, age=20, left=1_000_000_000)
    # 106 is short of 106 + 3
    book.trade(offer, 200, T + 40)
    assert not book.alerts()
    value = ignition_fields(ignition(book, UP))
    assert value["exits"] == 0 and value["age"] == 30 and value["fired"] == 0
    assert ignition(book, DOWN) == 0


def test_ignition_where_the_ask_moves():
    book = ignition_book()
    book.add(BID, 100, 50, T, participant=OTHER)
    ask = book.add(ASK, 106, 50, T, participant=OTHER)
    offer = book.add(ASK, 112, 200, T)
    bid = book.add(BID, 101, 10, T + 10)
    book.replace(bid, 102, 10, T + 20)
    book.replace(bid, 103, 10, T + 30)
    book.cancel(ask, T + 40)
    book.trade(offer, 200, T + 50)
    assert len(book.alerts()) == 1
    record = book.alerts()[0]
    assert record[0] == (0x01 << 56) | (12 << 48) | (0x80 << 40) | (SPOOFER << 16) | STOCK
    assert record[9] == (100 << 32) | 106
    assert record[10] == (103 << 32) | 200
    assert record[11] == (3 << 48) | 40
    assert field(ignition(book, UP), 0, 3) == 0b111

    # a later exit counts but does not fire again
    again = book.add(ASK, 113, 100, T + 60)
    book.trade(again, 100, T + 70)
    assert len(book.alerts()) == 1
    assert ignition_fields(ignition(book, UP))["exits"] == 300


def test_ignition_down_and_the_exit_distance():
    book = ignition_book()
    support = book.add(BID, 100, 50, T, participant=OTHER)
    book.add(ASK, 110, 50, T, participant=OTHER)
    near = book.add(BID, 98, 100, T)
    far = book.add(BID, 97, 150, T)
    offer = book.add(ASK, 109, 10, T + 10)
    book.replace(offer, 108, 10, T + 20)
    book.replace(offer, 107, 10, T + 30)
    book.cancel(support, T + 40)
    # 98 + 3 is above 100, 97 + 3 is not
    book.trade(near, 100, T + 50)
    assert not book.alerts()
    assert ignition_fields(ignition(book, DOWN))["exits"] == 0
    book.trade(far, 150, T + 60)
    assert masks(book) == [0x80]
    record = book.alerts()[0]
    assert record[9] == (110 << 32) | 100
    assert record[10] == (107 << 32) | 150
    assert record[11] == (3 << 48) | (1 << 40) | 50
    assert ignition(book, UP) == 0


def test_colliding_pairs_keep_the_spoof():
    pairs = [(100, 7), (2, 643), (5, 546), (8, 449), (9, 136)]
    # k * 0xCC9E2D51 mod 2^32 for each key, all with 0x25F in bits 31:21
    products = [0x4BF73D37, 0x4BEDD273, 0x4BF1A6C2, 0x4BF57B11, 0x4BE11308]
    for (participant, symbol), product in zip(pairs, products):
        key = (participant << 16) | symbol
        assert (key * 0xCC9E2D51) & 0xFFFFFFFF == product
        assert pattern_set(participant, symbol, 11) == 0x25F == 607

    book = Book(CLASS_ENABLE=0xE0, IGN_NS=1_000_000)
    for _, symbol in pairs:
        book.add(BID, 1000, 10, T, participant=50, symbol=symbol)
    sell = book.add(ASK, 1010, 100, T, participant=100, symbol=7)
    book.trade(sell, 100, T + 5)
    bid = book.add(BID, 1001, 5000, T + 10, participant=100, symbol=7)
    for offset, (participant, symbol) in enumerate(pairs[1:]):
        book.add(BID, 1001, 10, T + 20 + 10 * offset, participant=participant, symbol=symbol)

    # the fourth drive takes way 0, whose deadline is the earliest
    holders = [field(book.feed.table(11, 607, way), 16, 16) for way in range(4)]
    assert holders == [9, 2, 5, 8]
    assert book.feed.read(0x4B0) == 1 and book.feed.read(0x4AC) == 0
    assert field(book.feed.table(10, 607, 1 << 8), 16, 16) == 100

    book.cancel(bid, T + 60)
    assert masks(book) == [0x20]
    record = book.alerts()[0]
    assert record[0] & 0xFFFFFFFF == (100 << 16) | 7
    assert record[9] == (100 << 32) | 5000
    assert record[10] == (1 << 48) | (1 << 40) | (1 << 32) | (1 << (1001 % 32))
    assert record[11] == 55


def test_drive_after_one_window_changes_nothing():
    book = ignition_book()
    book.add(BID, 100, 50, T, participant=OTHER)
    ask = book.add(ASK, 109, 50, T, participant=OTHER)
    offer = book.add(ASK, 112, 200, T)
    book.add(BID, 101, 10, T)
    book.add(BID, 103, 10, T + 400_000_000)
    book.add(BID, 106, 10, T + 800_000_000)
    book.add(BID, 107, 10, T + 1_100_000_000)
    value = ignition_fields(ignition(book, UP))
    assert (value["drives"], value["peak"], value["reference"]) == (3, 106, 100)
    assert value["age"] == 1_100_000_000 and value["left"] == 700_000_000

    book.cancel(ask, T + 1_150_000_000)
    book.trade(offer, 200, T + 1_200_000_000)
    assert masks(book) == [0x80]
    record = book.alerts()[0]
    assert record[9] == (100 << 32) | 109
    assert record[10] == (106 << 32) | 200
    assert record[11] == (3 << 48) | 1_200_000_000

    # past the deadline at T + 1.8 s the next drive opens a fresh episode, the ask now empty
    book.add(BID, 108, 10, T + 1_900_000_000)
    assert ignition_fields(ignition(book, UP)) == dict(
        open=1, fired=0, exit_valid=0, generation=0, participant=SPOOFER, symbol=STOCK, drives=1,
        reference=107, exit_reference=0, peak=108, exits=0, age=0, left=1_000_000_000)


def test_closed_episode_beside_an_open_one():
    window = 1_000_000
    book = ignition_book("reduced", IGN_NS=window)
    number, pairs = colliding_pairs(6, 6)
    mine, other = pairs[0], pairs[5]
    assert mine[1] != other[1]
    book.add(BID, 100, 50, T, participant=255, symbol=mine[1])
    book.add(ASK, 110, 50, T, participant=255, symbol=mine[1])
    book.add(ASK, 109, 10, T, participant=mine[0], symbol=mine[1])
    bid = book.add(BID, 101, 20, T + 600_000, participant=mine[0], symbol=mine[1])
    book.feed.send(HEARTBEAT, timestamp=T + 1_200_000)

    def read(way, direction):
        return book.feed.table(11, number, way | (direction << 8))

    assert read(0, DOWN) == 0
    value = ignition_fields(read(0, UP))
    assert value["participant"] == mine[0] and value["age"] == 600_000 and value["left"] == 400_000
    # an exit of the closed direction changes nothing
    book.trade(bid, 10, T + 1_250_000)
    assert read(0, DOWN) == 0

    # way 0 is held by the open episode, so the other pair takes way 1
    book.add(BID, 100, 50, T + 1_300_000, participant=255, symbol=other[1])
    book.add(BID, 101, 50, T + 1_300_000, participant=other[0], symbol=other[1])
    assert field(read(1, UP), 16, 16) == other[0]

    # the closed direction opens afresh in the pair's own way
    book.add(ASK, 108, 10, T + 1_400_000, participant=mine[0], symbol=mine[1])
    assert ignition_fields(read(0, DOWN)) == dict(
        open=1, fired=0, exit_valid=1, generation=0, participant=mine[0], symbol=mine[1], drives=1,
        reference=109, exit_reference=101, peak=108, exits=0, age=0, left=window)
    assert ignition_fields(read(0, UP))["drives"] == 1

    # 2^32 ns later, 1,000 ns short of the old deadline in the low 32 bits
    at = T + 1_400_000
    for _ in range(4):
        at += 1 << 30
        book.feed.send(HEARTBEAT, timestamp=at)
    book.feed.send(HEARTBEAT, timestamp=at + window - 1000)
    assert all(read(way, direction) == 0 for way in range(4) for direction in (UP, DOWN))
    book.trade(bid, 10, at + window)
    assert not book.alerts() and read(0, DOWN) == 0


def test_ignition_totals_saturate():
    book = ignition_book(IGN_DRIVES=0xFFFF, IGN_MIN=0xFFFFFFFF)
    book.add(BID, 100, 50, T, participant=OTHER)
    book.add(ASK, 110, 50, T, participant=OTHER)
    first = book.add(ASK, 120, 0xFFFFFFFF, T)
    second = book.add(ASK, 121, 0xFFFFFFFF, T)
    book.add(BID, 101, 10, T + 10)
    book.model.momentum.own_way(SPOOFER, STOCK).episodes[UP].drives = 0xFFFE
    book.add(BID, 102, 10, T + 20)
    book.add(BID, 103, 10, T + 30)
    value = ignition_fields(ignition(book, UP))
    assert value["drives"] == 0xFFFF and value["peak"] == 103

    book.trade(first, 0xFFFFFFFE, T + 40)
    assert not book.alerts()
    book.trade(second, 5, T + 50)
    assert masks(book) == [0x80]
    record = book.alerts()[0]
    assert record[10] == (103 << 32) | 0xFFFFFFFF
    assert record[11] == (0xFFFF << 48) | 40


def test_ignition_eviction_order_and_ties():
    window = 1_000_000
    book = ignition_book("reduced", IGN_NS=window)
    number, pairs = colliding_pairs(6, 6)
    assert all(participant != 255 for participant, _ in pairs)
    best = {}

    def drive(pair, direction, at):
        participant, symbol = pair
        if symbol not in best:
            book.add(BID, 1000, 10, T, participant=255, symbol=symbol)
            book.add(ASK, 1010, 10, T, participant=255, symbol=symbol)
            best[symbol] = [1000, 1010]
        best[symbol][direction] += 1 if direction == UP else -1
        book.add(direction, best[symbol][direction], 10, at, participant=participant, symbol=symbol)

    def holders():
        return [field(book.feed.table(11, number, way), 16, 16) for way in range(4)]

    a, b, c, d, e, f = pairs
    drive(a, UP, T)
    for pair in (b, c, d):
        drive(pair, UP, T + 10)
    # a's down episode makes its way's deadline the later of its two
    drive(a, DOWN, T + 20)
    assert holders() == [a[0], b[0], c[0], d[0]]
    assert book.feed.read(0x4B0) == 0

    # b, c and d tie at T + 10 + W, and the lowest of them goes
    drive(e, UP, T + 30)
    assert holders() == [a[0], e[0], c[0], d[0]]
    drive(f, UP, T + 40)
    assert holders() == [a[0], e[0], f[0], d[0]]
    drive(b, UP, T + 50)
    assert holders() == [a[0], e[0], f[0], b[0]]
    assert book.feed.read(0x4B0) == 3 and book.feed.read(0x4AC) == 0
    assert field(book.feed.table(11, number, 0 | (DOWN << 8)), 16, 16) == a[0]


def test_drive_needs_a_best_and_replaces_drive():
    book = ignition_book()
    low = book.add(BID, 100, 10, T)
    book.add(ASK, 200, 10, T + 5)
    assert ignition(book, UP) == 0 and ignition(book, DOWN) == 0
    book.add(BID, 100, 10, T + 8)
    assert ignition(book, UP) == 0

    # the first drive is measured from p's own bid
    moving = book.add(BID, 101, 10, T + 10)
    book.replace(moving, 104, 10, T + 20)
    book.replace(moving, 102, 10, T + 30)
    book.replace(low, 105, 10, T + 40)
    value = ignition_fields(ignition(book, UP))
    assert (value["drives"], value["reference"], value["peak"]) == (3, 100, 105)
    assert value["exit_valid"] == 1 and value["exit_reference"] == 200


def test_exit_without_an_exit_reference_changes_nothing():
    book = ignition_book(IGN_TICKS=0, IGN_DRIVES=1, IGN_MIN=0)
    book.add(BID, 100, 10, T, participant=OTHER)
    book.add(BID, 101, 10, T + 10)
    value = ignition_fields(ignition(book, UP))
    assert value["exit_valid"] == 0 and value["exit_reference"] == 0
    offer = book.add(ASK, 200, 500, T + 20)
    book.trade(offer, 500, T + 30)
    assert not book.alerts()
    assert ignition_fields(ignition(book, UP))["exits"] == 0


def test_ignition_window_change_at_the_epoch():
    window, longer = 10_000_000, 50_000_000
    book = ignition_book(IGN_NS=window)
    book.add(BID, 100, 10, T, participant=OTHER)
    book.add(BID, 101, 10, T)
    book.add(BID, 102, 10, T + 5_000_000)
    assert ignition_fields(ignition(book, UP))["left"] == window
    book.feed.write(SHADOW_ADDR["IGN_NS"], longer)
    book.feed.write(0x010, 1)
    assert book.feed.read(0x284) == window
    book.feed.send(HEARTBEAT, timestamp=T + 7_000_000)
    assert book.feed.read(0x284) == longer

    # 12 ms after the start is beyond the old window and within the new one
    book.add(BID, 103, 10, T + 12_000_000)
    value = ignition_fields(ignition(book, UP))
    assert (value["drives"], value["peak"]) == (3, 103)
    assert value["age"] == 12_000_000 and value["left"] == longer


def test_quarantine_suspect_and_resync_of_an_ignition():
    book = ignition_book(CROSS_GRACE_NS=0)
    book.add(BID, 100, 10, T, participant=OTHER)
    book.add(ASK, 110, 10, T, participant=OTHER)
    book.add(BID, 101, 10, T + 10)
    # the gap quarantines the symbol, so this drive changes nothing
    book.feed.seq[0] += 3
    book.add(BID, 102, 10, T + 20)
    value = ignition_fields(ignition(book, UP))
    assert (value["drives"], value["peak"]) == (1, 101)

    book.model.command(1, 1, 0, (1 << 32) | book.feed.seq[0])
    book.model.command(2, 2, STOCK, 0)
    assert ignition(book, UP) == 0
    book.add(BID, 100, 10, T + 30, participant=OTHER)
    book.add(ASK, 110, 10, T + 30, participant=OTHER)
    book.add(BID, 101, 10, T + 40)
    value = ignition_fields(ignition(book, UP))
    assert value["generation"] == 1 and value["drives"] == 1

    # a crossing drive counts, and the next one finds the symbol suspect after its own update
    book.add(BID, 120, 10, T + 50)
    assert not book.model.symbols[STOCK].suspect
    book.add(BID, 121, 10, T + 60)
    assert book.model.symbols[STOCK].suspect
    value = ignition_fields(ignition(book, UP))
    assert (value["drives"], value["peak"]) == (2, 120)


def test_ignition_under_the_rate_limit_is_not_raised_again():
    book = ignition_book(TOKEN_DEPTH=0, IGN_DRIVES=1)
    book.add(BID, 100, 10, T, participant=OTHER)
    book.add(ASK, 110, 10, T, participant=OTHER)
    offers = [book.add(ASK, 113, 100, T) for _ in range(2)]
    book.add(BID, 104, 10, T + 10)
    book.trade(offers[0], 100, T + 20)
    assert book.feed.read(0x48C) == 1 and not book.alerts()
    assert ignition_fields(ignition(book, UP))["fired"] == 1
    book.trade(offers[1], 100, T + 30)
    assert book.feed.read(0x48C) == 1


def test_one_event_in_both_tables():
    book = Book(CLASS_ENABLE=0xE0, IGN_NS=1_000_000, IGN_TICKS=3, IGN_DRIVES=3, IGN_MIN=100)
    book.add(BID, 100, 10, T, participant=OTHER)
    book.add(ASK, 110, 10, T, participant=OTHER)
    offers = [book.add(ASK, price, 100, T) for price in (115, 116)]
    bid = book.add(BID, 101, 5000, T + 10)
    # a spoof trade and a counted exit
    book.trade(offers[0], 100, T + 20)
    assert field(book.episode(ASK), 64, 32) == 100
    assert ignition_fields(ignition(book, UP))["exits"] == 100

    # a pull of 4,990 that raises spoof, and a drive
    book.replace(bid, 102, 10, T + 30)
    assert masks(book) == [0x20]
    assert book.alerts()[0][9] == (100 << 32) | 4990
    assert ignition_fields(ignition(book, UP))["drives"] == 2
    book.replace(bid, 103, 10, T + 40)
    assert len(book.alerts()) == 1

    # a trade that extends the spoof episode, and the exit that fires momentum
    book.trade(offers[1], 100, T + 50)
    assert masks(book) == [0x20, 0x80]
    record = book.alerts()[1]
    assert record[9] == (100 << 32) | 110
    assert record[10] == (103 << 32) | 200
    assert record[11] == (3 << 48) | 40
    assert field(book.episode(ASK), 64, 32) == 200


def test_checker_holds_the_momentum_targets(tmp_path):
    loopback_case(tmp_path)
    (tmp_path / "gen.log").write_text("test loopback build full\ntarget momentum_alerts 1\n"
                                      "target counter_MOMENTUM_EVICTIONS 1\ntarget momentum_alert 1\n")
    problems = run_checker(tmp_path).problems
    assert any("0 momentum alerts in the model" in problem for problem in problems)
    assert any("MOMENTUM_EVICTIONS is 0" in problem for problem in problems)
    assert any("momentum_alert is not a target" in problem for problem in problems)


# throttle controller

T0 = 1_000_000_000
MASK64 = (1 << 64) - 1


class ThrottleFeed(Feed):
    """A feed in which every add passes the rate on test and the rate class can throttle."""

    def __init__(self, build="reduced", duration_us=1000, hold_us=100, max_level=3, enable=1, classes=1):
        super().__init__(build)
        self.order = 0
        for addr, data in ((0x114, 0xFF), (0x130, 0), (0x198, classes), (0x194, enable | (max_level << 4)),
                           (0x19C, duration_us), (0x1A0, hold_us)):
            self.write(addr, data)
        self.write(0x010, 1)

    def add(self, participant, time_ns, symbol=1):
        self.order += 1
        return self.send(ADD, order_id=self.order, participant=participant, symbol=symbol, price=10, qty=1,
                         timestamp=time_ns, time=max(time_ns, NOW))

    def commit(self, *writes):
        for addr, data in writes:
            self.write(addr, data)
        self.write(0x010, 1)

    def history(self, participant):
        return [(THR_KIND_NAMES[item.kind], item.level, item.classes)
                for item in self.model.throttle_history(participant)]

    def entry(self, participant):
        value = self.table(12, participant)
        return value & 3, (value >> 8) & 0xFF, (value >> 64) & MASK64, (value >> 128) & MASK64


RA = ("release-all", 0, 0)


def test_throttle_level_table_rows():
    feed = ThrottleFeed(duration_us=1000, hold_us=100)
    feed.add(5, T0)
    assert feed.entry(5) == (1, 0x01, T0 + 1_000_000, T0 + 100_000)
    # before the hold-off ends a trigger only extends the end
    feed.add(5, T0 + 50_000)
    assert feed.entry(5) == (1, 0x01, T0 + 1_050_000, T0 + 100_000)
    feed.add(5, T0 + 100_000)
    assert feed.entry(5) == (2, 0x01, T0 + 1_100_000, T0 + 200_000)
    feed.add(5, T0 + 200_000)
    assert feed.entry(5) == (3, 0x01, T0 + 1_200_000, T0 + 300_000)
    # at the maximum level past the hold-off: extension only
    feed.add(5, T0 + 300_000)
    assert feed.entry(5) == (3, 0x01, T0 + 1_300_000, T0 + 300_000)
    assert feed.history(5) == [RA, ("raise", 1, 1), ("raise", 2, 1), ("raise", 3, 1)]
    assert feed.read(0x4B4) == 3 and feed.read(0x4BC) == 0


def test_throttle_classes_are_limited_by_class_enable_and_thr_class():
    feed = ThrottleFeed(classes=0xFF)
    feed.write(0x114, 0xFE)
    feed.write(0x010, 1)
    feed.add(5, T0)
    assert feed.history(5) == [RA]
    feed = ThrottleFeed(classes=0x03)
    feed.add(5, T0)
    assert feed.history(5) == [RA, ("raise", 1, 0x01)]


def test_throttle_end_and_hold_off_rows_for_level_zero():
    feed = ThrottleFeed(duration_us=100, hold_us=1000)
    feed.add(5, T0)
    # another participant's message brings stream time to the end
    feed.add(6, T0 + 100_000)
    assert feed.history(5) == [RA, ("raise", 1, 1), ("end", 1, 1)]
    # an ended entry reads level 0 with its stored times and classes
    assert feed.entry(5) == (0, 0x01, T0 + 100_000, T0 + 1_000_000)
    # ended, before the hold-off: nothing
    feed.add(5, T0 + 500_000)
    assert feed.history(5) == [RA, ("raise", 1, 1), ("end", 1, 1)]
    assert feed.entry(5) == (0, 0x01, T0 + 100_000, T0 + 1_000_000)
    # ended, at the hold-off end: the rows for level 0 raise it to level 1
    feed.add(5, T0 + 1_000_000)
    assert feed.history(5) == [RA, ("raise", 1, 1), ("end", 1, 1), ("raise", 1, 1)]
    assert feed.entry(5) == (1, 0x01, T0 + 1_100_000, T0 + 2_000_000)


def test_throttle_end_is_reached_at_equality():
    feed = ThrottleFeed(duration_us=100, hold_us=10)
    feed.add(5, T0)
    feed.add(6, T0 + 99_999)
    assert feed.entry(5)[0] == 1
    feed.add(6, T0 + 100_000)
    assert feed.entry(5)[0] == 0
    # a trigger at its end starts a new throttle rather than raising the old one
    feed.add(5, T0 + 100_000)
    assert feed.history(5)[-2:] == [("end", 1, 1), ("raise", 1, 1)]


def test_throttle_lower_maximum_level_lowers_no_present_level():
    feed = ThrottleFeed(duration_us=50_000, hold_us=100)
    feed.add(5, T0)
    feed.add(5, T0 + 100_000)
    assert feed.entry(5)[0] == 2
    feed.commit((0x194, 0x11))
    assert feed.add(7, T0 + PANE).epoch
    assert feed.read(0x294) == 0x11
    feed.add(5, T0 + PANE + 1)
    assert feed.entry(5)[:3] == (2, 0x01, T0 + PANE + 1 + 50_000_000)
    assert feed.history(5) == [RA, ("raise", 1, 1), ("raise", 2, 1)]
    # a maximum of 0 acts as 1
    feed.commit((0x194, 0x01))
    assert feed.add(8, T0 + 2 * PANE).epoch
    feed.add(8, T0 + 2 * PANE + 200_000)
    assert feed.history(8) == [RA, ("raise", 1, 1)]


def test_throttle_duration_lowered_between_raises():
    # a raise keeps the later end, so more abuse never ends sooner
    hour_us = 3_600_000_000
    feed = ThrottleFeed(duration_us=hour_us, hold_us=1000)
    feed.add(5, T0)
    assert feed.entry(5)[2] == T0 + hour_us * 1000
    feed.commit((0x19C, 60_000_000))
    assert feed.add(7, T0 + PANE).epoch
    feed.add(5, T0 + PANE + 1000)
    assert feed.entry(5) == (2, 0x01, T0 + hour_us * 1000, T0 + PANE + 1000 + 1_000_000)


def test_throttle_software_release_with_guard():
    feed = ThrottleFeed(duration_us=1_000_000, hold_us=100)
    feed.add(5, T0)
    feed.add(6, T0 + 400_000)
    now = T0 + 400_000
    feed.model.command(5, 0, 5, 50 << 64)
    assert feed.entry(5) == (0, 0, now, now + 50_000)
    # the windowed counts still pass the on test, but the guard holds
    feed.add(5, now + 10_000)
    assert feed.history(5) == [RA, ("raise", 1, 1), ("set", 0, 0)]
    feed.add(5, now + 50_000)
    assert feed.history(5) == [RA, ("raise", 1, 1), ("set", 0, 0), ("raise", 1, 1)]
    # participant 6 was raised too
    assert feed.read(0x4BC) == 1 and feed.read(0x4B4) == 3


def test_throttle_software_set_ignores_maximum_and_enable():
    feed = ThrottleFeed(enable=0, max_level=1)
    # a trigger while disabled is not a free slot
    feed.add(6, T0)
    assert feed.model.slot_busy == "trigger"
    feed.model.command(5, 0, 5, 3 | (200 << 32) | (20 << 64))
    assert feed.model.slot_busy == "command"
    assert feed.entry(5) == (3, 0, T0 + 200_000, T0 + 20_000)
    assert feed.history(5) == [RA, ("set", 3, 0)]
    # an index out of range changes nothing, sends nothing and is not counted
    feed.model.command(5, 0, 256, 2)
    assert feed.read(0x4BC) == 1
    assert len(feed.model.throttle_log) == 3
    # the end still comes while the throttle is disabled
    feed.add(6, T0 + 200_000)
    assert feed.history(5) == [RA, ("set", 3, 0), ("end", 3, 0)]
    assert feed.history(6) == [RA]


def test_throttle_set_for_no_time_ends_in_its_slot():
    feed = ThrottleFeed()
    feed.add(6, T0)
    feed.model.command(5, 0, 5, 2)
    assert feed.history(5) == [RA, ("set", 2, 0), ("end", 2, 0)]
    assert feed.entry(5) == (0, 0, T0, T0)


def test_throttle_release_all_and_refresh():
    feed = ThrottleFeed(duration_us=1000, hold_us=100)
    feed.add(5, T0)
    feed.add(6, T0 + 1)
    feed.model.command(6, 0, 0, 0)
    assert feed.entry(5) == (0, 0, 0, 0) and feed.entry(6) == (0, 0, 0, 0)
    assert feed.history(5) == [RA, ("raise", 1, 1), RA]
    # the cleared hold-off lets the next trigger raise at once
    feed.add(5, T0 + 2)
    assert feed.history(5) == [RA, ("raise", 1, 1), RA, ("raise", 1, 1)]
    feed.model.command(7, 0, 0, 0)
    last = feed.model.throttle_log[-2:]
    assert [item.kind for item in last] == [THR_CAPS, THR_REFRESH]
    assert last[0].caps == (1000, 200, 50)
    assert feed.read(0x4BC) == 2
    feed.table(12, 5)
    assert feed.read(0x340) == 0x101
    feed.model.command(7, 0, 0, 0)
    assert feed.read(0x340) == 0


def test_throttle_pair_class_left_out_after_a_seed_switch():
    feed = Feed("reduced")
    for addr, data in ((0x114, 1 << 4), (0x158, 0), (0x198, 1 << 4), (0x194, 0x31), (0x19C, 10), (0x1A0, 1)):
        feed.write(addr, data)
    feed.write(0x010, 1)
    order = iter(range(1, 100))

    def add(participant, time_ns):
        feed.send(ADD, order_id=next(order), participant=participant, symbol=1, price=10, qty=1,
                  timestamp=time_ns, time=max(time_ns, NOW))
        return [item.kind for item in feed.model.throttle_history(participant)][1:]

    # a seed committed before the first message is no restart at a slot
    assert add(1, T0) == [THR_RAISE]
    feed.write(0x120, 12345)
    feed.write(0x010, 1)
    alerts = len(feed.model.alerts)
    assert add(2, T0 + PANE) == []
    assert feed.model.pane == 1 and len(feed.model.alerts) == alerts + 1
    assert add(3, T0 + 16 * PANE) == []
    assert feed.model.pane == 16
    assert add(4, T0 + 17 * PANE) == [THR_RAISE]


def test_throttle_caps_at_an_epoch():
    feed = ThrottleFeed(duration_us=100_000, hold_us=100)
    for step in range(3):
        feed.add(5, T0 + step * 100_000)
    assert feed.entry(5)[0] == 3
    feed.commit((0x1AC, 10))
    assert feed.add(5, T0 + PANE).epoch
    caps = [item for item in feed.model.throttle_log if item.kind == THR_CAPS]
    assert [item.caps for item in caps] == [(1000, 200, 50), (1000, 200, 10)]
    assert feed.history(5)[-1] == ("raise", 3, 1)
    # the epoch slot is decided with the new settings
    feed.commit((0x1A8, 100), (0x198, 0))
    assert feed.add(9, T0 + 2 * PANE).epoch
    assert feed.history(9) == [RA]
    assert feed.model.throttle_log[-1].caps == (1000, 100, 10)
    # a commit that changes no cap sends none
    feed.commit((0x198, 1))
    feed.add(9, T0 + 3 * PANE)
    assert [item.kind for item in feed.model.throttle_log[-1:]] == [THR_RAISE]


def test_throttle_disabled_triggers_have_no_effect():
    feed = ThrottleFeed(enable=0)
    feed.add(5, T0)
    feed.add(5, T0 + 200_000)
    assert feed.history(5) == [RA]
    assert feed.entry(5) == (0, 0, 0, 0)
    assert feed.read(0x4B4) == 0


def test_throttle_suspect_symbol_gives_no_trigger():
    feed = ThrottleFeed()
    feed.send(ADD, order_id=1000, participant=6, symbol=2, price=10, qty=1, timestamp=T0)
    assert feed.cause(feed.send(ADD, order_id=1000, participant=6, symbol=2, price=10, qty=1,
                                timestamp=T0)) == "DUP_ORDER"
    assert feed.model.symbols[2].suspect
    feed.add(7, T0 + 1, symbol=2)
    assert feed.history(7) == [RA] and feed.model.slot_busy is None
    feed.add(7, T0 + 2, symbol=3)
    assert feed.history(7) == [RA, ("raise", 1, 1)]


def test_throttle_silence_over_an_hour_then_one_jump():
    hour_ns = 3_600_000_000_000
    feed = ThrottleFeed(duration_us=hour_ns // 1000, hold_us=1000)
    feed.add(5, T0)
    feed.send(HEARTBEAT, timestamp=T0 + hour_ns - 1, time=T0 + hour_ns)
    assert feed.entry(5)[0] == 1
    # two hours of silence end in one message: the throttle ends at that slot
    jump = T0 + 3 * hour_ns
    feed.send(HEARTBEAT, timestamp=jump, time=jump)
    assert feed.history(5) == [RA, ("raise", 1, 1), ("end", 1, 1)]
    assert feed.entry(5) == (0, 0x01, T0 + hour_ns, T0 + 1_000_000)
    assert feed.model.throttle_log[-1].time == jump
    feed.add(6, jump)
    assert feed.entry(6) == (1, 0x01, jump + hour_ns, jump + 1_000_000)


def test_throttle_read_and_core_reset():
    feed = ThrottleFeed()
    feed.add(5, T0)
    assert feed.model.slot_busy == "trigger"
    assert feed.table(12, 256) == 0
    assert feed.model.slot_busy == "command"
    feed.table(5, 5)
    assert feed.model.slot_busy is None
    feed.model.reset_core()
    assert feed.entry(5) == (0, 0, 0, 0)
    assert [(item.kind, item.epoch) for item in feed.model.throttle_log[-2:]] == [(THR_RELEASE_ALL, 1),
                                                                                 (THR_CAPS, 1)]


# throttle checks

THR_T = 10 ** 12 - 10_000_000
THR_READS = list(range(0x400, 0x444, 4)) + [0x500, 0x540, 0x4B4, 0x4B8, 0x4BC, 0x4C0, 0x4C4, 0x014]


class ThrottleScript:
    """A reduced-build script whose adds all pass the rate on test, with a 1 ms
    throttle and a 100 us hold-off."""

    def __init__(self, duration_us=1000, hold_us=100):
        self.steps = [("W", 0x04C, 5000), ("W", 0x048, 0x0A000001), ("W", 0x008, 0x1), ("W", 0x114, 0xFF),
                      ("W", 0x130, 0), ("W", 0x198, 1), ("W", 0x194, 0x31), ("W", 0x19C, duration_us),
                      ("W", 0x1A0, hold_us), ("W", 0x010, 1), ("T", 1000)]
        self.seq = 0

    def add(self, participant, offset_ns):
        self.seq += 1
        self.steps.append(("M", encode_message(ADD, seq=self.seq, order_id=self.seq, participant=participant,
                                               symbol=1, price=10, qty=1, timestamp=THR_T + offset_ns)))

    def command(self, op, index=0, data=0, table=0):
        self.steps.append(("C", op, table, index, data))

    def idle(self, cycles):
        self.steps.append(("T", cycles))

    def write(self, directory, gateway="steady", reads=THR_READS):
        return write_script_test(directory, self.steps, reads, gateway=gateway, build="reduced")


def throttle_case(directory, gateway="steady"):
    script = ThrottleScript()
    script.add(5, 0)
    script.add(6, 10_000)
    script.add(5, 100_000)
    # participants 5 and 6 end here, and 9 is raised
    script.add(9, 2_000_000)
    script.idle(2000)
    script.command(5, 7, 2 | (500 << 32))
    script.command(7)
    script.idle(600)
    script.command(6)
    script.add(5, 2_100_000)
    script.idle(600)
    script.command(3, 5, table=12)
    return script.write(directory, gateway, THR_READS + list(range(0x340, 0x358, 4)))


def throttle_lines(directory):
    lines = (directory / "throttle.log").read_text().splitlines()
    return lines[0], [(int(line.split()[0], 16), int(line.split()[1], 16)) for line in lines[1:]]


def write_throttle(directory, header, beats, renumber=True):
    beats = sorted(beats, key=lambda beat: beat[0])
    if renumber:
        beats = [(cycle, (data & ~0xFFFF) | (number & 0xFFFF)) for number, (cycle, data) in enumerate(beats)]
    lines = [header] + [f"{cycle:x} {data:016x}" for cycle, data in beats]
    (directory / "throttle.log").write_text("\n".join(lines) + "\n")


def find_beat(beats, code, participant=None, level=None):
    return next(i for i, (_, data) in enumerate(beats) if data >> 60 == code
                and (participant is None or (data >> 16) & 0xFFFF == participant)
                and (level is None or (data >> 56) & 3 == level))


def set_read(directory, addr, value):
    lines = (directory / "apb.log").read_text().splitlines()
    for number, line in enumerate(lines):
        fields = line.split()
        if fields[0] == "R" and int(fields[2], 16) == addr:
            fields[3] = f"{value:08x}"
            lines[number] = " ".join(fields)
    (directory / "apb.log").write_text("\n".join(lines) + "\n")


def read_apb(directory):
    lines = (directory / "apb.log").read_text().splitlines()
    return [(line.split()[0], int(line.split()[2], 16), int(line.split()[3], 16)) for line in lines]


def throttle_problems(directory):
    return [problem for problem in run_checker(directory, "reduced").problems]


def test_throttle_checker_passes_a_matching_stream(tmp_path):
    model = throttle_case(tmp_path)
    kinds = [THR_KIND_NAMES[item.kind] for item in model.throttle_log]
    assert kinds == ["release-all", "caps", "raise", "raise", "raise", "end", "end", "raise", "set", "caps",
                     "refresh", "release-all", "raise"]
    checker = run_checker(tmp_path, "reduced")
    assert checker.problems == [], checker.problems
    assert "throttle latency: worst 50 cycles over 5 raises" in checker.report
    _, beats = throttle_lines(tmp_path)
    assert [data >> 60 for _, data in beats] == [0, 1, 2, 2, 2, 2, 3, 3, 4, 1, 5, 5, 0, 2]
    assert model.apb_read(0x4B4)[0] == 5 and model.apb_read(0x4BC)[0] == 3


def test_throttle_checker_flags_a_missing_raise(tmp_path):
    throttle_case(tmp_path)
    header, beats = throttle_lines(tmp_path)
    del beats[find_beat(beats, THR_RAISE, 5, 2)]
    write_throttle(tmp_path, header, beats)
    set_read(tmp_path, 0x4C4, len(beats))
    problems = throttle_problems(tmp_path)
    assert any("participant 5: missing raise to level 2" in problem for problem in problems), problems


def test_throttle_checker_flags_a_wrong_level(tmp_path):
    throttle_case(tmp_path)
    header, beats = throttle_lines(tmp_path)
    number = find_beat(beats, THR_RAISE, 5, 2)
    beats[number] = (beats[number][0], beats[number][1] ^ (1 << 56))
    write_throttle(tmp_path, header, beats)
    problems = throttle_problems(tmp_path)
    assert any("participant 5: raise participant 5 level 3" in problem and "model raise level 2" in problem
               for problem in problems), problems


def test_throttle_checker_flags_a_release_outside_the_pass(tmp_path):
    throttle_case(tmp_path)
    header, beats = throttle_lines(tmp_path)
    number = find_beat(beats, THR_RELEASE, 6)
    cycle, data = beats[number]
    # one pass of 256 free slots plus the path allows up to 376 cycles here
    beats[number] = (cycle + 400, data)
    write_throttle(tmp_path, header, beats)
    problems = throttle_problems(tmp_path)
    assert any("participant 6: release" in problem and "after one sweep pass" in problem
               for problem in problems), problems
    beats[number] = (cycle + 300, data)
    write_throttle(tmp_path, header, beats)
    assert throttle_problems(tmp_path) == []


def test_throttle_checker_flags_a_missing_release(tmp_path):
    throttle_case(tmp_path)
    header, beats = throttle_lines(tmp_path)
    del beats[find_beat(beats, THR_RELEASE, 6)]
    write_throttle(tmp_path, header, beats)
    set_read(tmp_path, 0x4C4, len(beats))
    set_read(tmp_path, 0x4B8, 1)
    problems = throttle_problems(tmp_path)
    assert any("participant 6: missing release" in problem for problem in problems), problems


def test_throttle_checker_flags_a_sequence_gap(tmp_path):
    throttle_case(tmp_path)
    header, beats = throttle_lines(tmp_path)
    beats = [(cycle, data if number < 5 else (data & ~0xFFFF) | ((data + 1) & 0xFFFF))
             for number, (cycle, data) in enumerate(beats)]
    write_throttle(tmp_path, header, beats, renumber=False)
    problems = throttle_problems(tmp_path)
    assert problems == ["throttle stream: command 5 at cycle %d has sequence number 6, expected 5" % beats[5][0]]


def test_throttle_checker_flags_the_first_commands_and_caps(tmp_path):
    throttle_case(tmp_path)
    header, beats = throttle_lines(tmp_path)
    number = find_beat(beats, THR_CAPS)
    beats[number] = (beats[number][0], beats[number][1] ^ (1 << 16))
    write_throttle(tmp_path, header, beats)
    problems = throttle_problems(tmp_path)
    assert any("caps (1000, 200, 51) (sequence 1" in problem and "no split into runs" in problem
               for problem in problems), problems
    write_throttle(tmp_path, header, beats[1:])
    problems = throttle_problems(tmp_path)
    assert any("not a release-all and the caps" in problem for problem in problems), problems


def test_throttle_checker_flags_refresh_resends(tmp_path):
    throttle_case(tmp_path)
    header, beats = throttle_lines(tmp_path)
    number = find_beat(beats, THR_RESEND, 7)
    cycle, data = beats[number]
    beats[number] = (cycle, data ^ (3 << 56))
    write_throttle(tmp_path, header, beats)
    problems = throttle_problems(tmp_path)
    assert any("participant 7: resend participant 7 level 1" in problem for problem in problems), problems
    del beats[number]
    write_throttle(tmp_path, header, beats)
    set_read(tmp_path, 0x4C4, len(beats))
    problems = throttle_problems(tmp_path)
    assert any("participant 7 at level 2 gets no resend" in problem for problem in problems), problems


def test_throttle_checker_flags_latency_and_counters(tmp_path):
    throttle_case(tmp_path)
    header, beats = throttle_lines(tmp_path)
    number = find_beat(beats, THR_RAISE, 9)
    beats[number] = (beats[number][0] + 80, beats[number][1])
    write_throttle(tmp_path, header, beats)
    set_read(tmp_path, 0x4C0, 1)
    set_read(tmp_path, 0x4C4, 3)
    problems = throttle_problems(tmp_path)
    assert any("throttle latency: raise participant 9" in problem and "130 cycles" in problem
               for problem in problems), problems
    assert any("THR_DEFERRED: 1, the throttle stream allows 0" in problem for problem in problems), problems
    assert any("THR_TAKEN: 3, the throttle stream allows 14" in problem for problem in problems), problems


def test_throttle_checker_takes_a_deferred_change_under_backpressure(tmp_path):
    throttle_case(tmp_path, gateway="stall")
    header, beats = throttle_lines(tmp_path)
    assert header == "# gateway stall"
    # the raise to level 2 finds the FIFO full and is sent later as a resend
    number = find_beat(beats, THR_RAISE, 5, 2)
    cycle, data = beats[number]
    beats[number] = (cycle + 5, (THR_RESEND << 60) | (data & ((1 << 60) - 1)))
    write_throttle(tmp_path, header, beats)
    set_read(tmp_path, 0x4C0, 1)
    problems = throttle_problems(tmp_path)
    assert any("IRQ_STATUS: THR_DEFERRED bit 0, the throttle stream shows a deferral" in problem
               for problem in problems), problems
    status = next(data for kind, addr, data in read_apb(tmp_path) if kind == "R" and addr == 0x014)
    set_read(tmp_path, 0x014, status | 0x80)
    checker = run_checker(tmp_path, "reduced")
    assert checker.problems == [], checker.problems
    assert any("1 level changes deferred" in line for line in checker.report)
    assert any("throttle latency: not held" in line for line in checker.report)
    # the same stream while the gateway takes every beat
    (tmp_path / "throttle.log").write_text((tmp_path / "throttle.log").read_text().replace("stall", "steady"))
    problems = throttle_problems(tmp_path)
    assert any("missing raise to level 2" in problem for problem in problems), problems
    # a deferred count the stream does not explain
    throttle_case(tmp_path, gateway="stall")
    set_read(tmp_path, 0x4C0, 1)
    problems = throttle_problems(tmp_path)
    assert any("THR_DEFERRED 1 after the stream drained, expected 0 from THR_RELEASES 2" in problem
               for problem in problems), problems


def superseded_case(directory, gap):
    """Participant 5 ends at participant 9's message and triggers again after gap idle cycles."""
    script = ThrottleScript()
    script.add(5, 0)
    script.add(9, 1_100_000)
    script.idle(gap)
    script.add(5, 1_200_000)
    script.idle(600)
    return script.write(directory)


def test_throttle_checker_release_overtaken_by_a_trigger(tmp_path):
    superseded_case(tmp_path, 10)
    header, beats = throttle_lines(tmp_path)
    assert [data >> 60 for _, data in beats] == [0, 1, 2, 2, 3, 2]
    assert throttle_problems(tmp_path) == []
    # the trigger came before the sweep reached the entry
    del beats[find_beat(beats, THR_RELEASE, 5)]
    write_throttle(tmp_path, header, beats)
    set_read(tmp_path, 0x4C4, len(beats))
    set_read(tmp_path, 0x4B8, 0)
    assert throttle_problems(tmp_path) == []
    # a trigger a whole pass later cannot have come first
    superseded_case(tmp_path, 400)
    header, beats = throttle_lines(tmp_path)
    del beats[find_beat(beats, THR_RELEASE, 5)]
    write_throttle(tmp_path, header, beats)
    set_read(tmp_path, 0x4C4, len(beats))
    set_read(tmp_path, 0x4B8, 0)
    problems = throttle_problems(tmp_path)
    assert any("participant 5: missing release" in problem for problem in problems), problems


def test_throttle_checker_trigger_at_the_end_sends_no_release(tmp_path):
    script = ThrottleScript()
    script.add(5, 0)
    script.add(5, 1_200_000)
    script.idle(600)
    script.write(tmp_path)
    _, beats = throttle_lines(tmp_path)
    assert [data >> 60 for _, data in beats] == [0, 1, 2, 2]
    assert throttle_problems(tmp_path) == []


def test_throttle_checker_second_release_all_waits_one_pass(tmp_path):
    script = ThrottleScript()
    script.add(5, 0)
    script.command(6)
    # the second command's register writes take 60 cycles
    script.idle(100)
    script.command(6)
    script.idle(600)
    script.write(tmp_path)
    problems = throttle_problems(tmp_path)
    assert any("less than one sweep pass of 256" in problem for problem in problems), problems
    script = ThrottleScript()
    script.add(5, 0)
    script.command(6)
    script.idle(250)
    script.command(6)
    script.idle(600)
    script.write(tmp_path)
    assert throttle_problems(tmp_path) == []


def test_throttle_checker_needs_the_stream_and_its_mode(tmp_path):
    throttle_case(tmp_path)
    text = (tmp_path / "throttle.log").read_text()
    (tmp_path / "throttle.log").write_text(text.replace("# gateway steady\n", ""))
    assert throttle_problems(tmp_path) == ["throttle.log names no gateway mode ('# gateway MODE')"]
    (tmp_path / "throttle.log").write_text(text + "zz\n")
    assert throttle_problems(tmp_path) == ["throttle.log:16: cannot parse 'zz'"]
    (tmp_path / "throttle.log").unlink()
    assert throttle_problems(tmp_path) == ["missing throttle.log"]


def test_throttle_checker_restarts_at_a_core_reset(tmp_path):
    script = ThrottleScript()
    script.add(5, 0)
    script.idle(600)
    script.steps.append(("R",))
    script.steps += ThrottleScript().steps
    script.add(5, 1_000)
    script.idle(600)
    model = script.write(tmp_path)
    assert [(item.epoch, item.kind) for item in model.throttle_log] == [
        (0, THR_RELEASE_ALL), (0, THR_CAPS), (0, THR_RAISE), (1, THR_RELEASE_ALL), (1, THR_CAPS),
        (1, THR_RAISE)]
    header, beats = throttle_lines(tmp_path)
    assert [data & 0xFFFF for _, data in beats] == [0, 1, 2, 0, 1, 2]
    checker = run_checker(tmp_path, "reduced")
    assert checker.problems == [], checker.problems
    # numbers that run on across the reset
    write_throttle(tmp_path, header, beats)
    problems = throttle_problems(tmp_path)
    assert any("after core reset 1: command 0" in problem and "sequence number 3, expected 0" in problem
               for problem in problems), problems
    # a stream that does not start again with a release-all
    del beats[3]
    write_throttle(tmp_path, header, beats[:3], renumber=False)
    with open(tmp_path / "throttle.log", "a") as handle:
        for number, (cycle, data) in enumerate(beats[3:]):
            handle.write(f"{cycle:x} {(data & ~0xFFFF) | number:016x}\n")
    problems = throttle_problems(tmp_path)
    assert any("after core reset 1: the first two commands are caps" in problem for problem in problems), problems


def test_throttle_checker_holds_the_throttle_targets(tmp_path):
    throttle_case(tmp_path)
    (tmp_path / "gen.log").write_text("gen: build reduced\ntarget throttle_raises_min 5\ntarget throttle_ends_min 3\n"
                                      "target throttle_level3_min 0\n")
    problems = throttle_problems(tmp_path)
    assert problems == ["target: throttle_ends 2, the test needs at least 3"], problems
    (tmp_path / "gen.log").write_text("target throttle_raise_min 1\n")
    assert throttle_problems(tmp_path) == ["target: throttle_raise_min is not a target the checker knows"]


def backlog_script(heads):
    """Twenty raises of twenty participants, then the given table commands, each
    followed by 300 idle cycles, more than a sweep pass of the reduced build."""
    script = ThrottleScript()
    for participant in range(20):
        script.add(20 + participant, participant * 10)
    for step in heads:
        if step[0] == "C":
            script.command(*step[1:])
        else:
            script.steps.append(step)
        script.idle(300)
    return script


def stall_beats(beats, first, until):
    """The beats from position first on, held by the gateway until cycle until."""
    return beats[:first] + [(max(cycle, until + number), data)
                            for number, (cycle, data) in enumerate(beats[first:])]


def command_cycles(directory, op):
    lines = (directory / "merge.log").read_text().splitlines()
    return [int(line.split()[1], 16) for line in lines if line.startswith("C ") and int(line.split()[2]) == op]


def test_throttle_checker_second_release_all_waits_for_the_first_to_enter(tmp_path):
    script = backlog_script([("C", 6), ("C", 6)])
    script.idle(600)
    script.write(tmp_path, gateway="stall")
    header, beats = throttle_lines(tmp_path)
    first, second = command_cycles(tmp_path, 6)
    assert [data >> 60 for _, data in beats[:2]] == [0, 1] and beats[22][1] >> 60 == 0
    assert throttle_problems(tmp_path) == []
    # the release-all at position 22 waits behind position 6 until after the second one's slot
    write_throttle(tmp_path, header, stall_beats(beats, 2, second + 50))
    problems = throttle_problems(tmp_path)
    assert any(f"the release-all at cycle {second} entered the pipeline while the one at cycle {first} had not "
               "entered the FIFO" in problem for problem in problems), problems
    # held only up to the second one's slot: position 6 taken before it
    write_throttle(tmp_path, header, stall_beats(beats, 2, second - 30))
    assert throttle_problems(tmp_path) == []


def test_throttle_checker_merges_a_caps_command_that_finds_one_waiting(tmp_path):
    script = backlog_script([("C", 7), ("C", 7)])
    script.idle(600)
    script.write(tmp_path, gateway="stall")
    header, beats = throttle_lines(tmp_path)
    first, second = command_cycles(tmp_path, 7)
    caps = [number for number, (_, data) in enumerate(beats) if data >> 60 == THR_CAPS]
    assert caps == [1, 22, 23 + 20]
    assert throttle_problems(tmp_path) == []
    # the first refresh's caps waits behind position 6 past the second refresh, which adds none
    merged = stall_beats(beats[:caps[2]] + beats[caps[2] + 1:], 2, second + 200)
    write_throttle(tmp_path, header, merged)
    set_read(tmp_path, 0x4C4, len(merged))
    assert throttle_problems(tmp_path) == []
    # both sent although the first still waited when the second came
    write_throttle(tmp_path, header, stall_beats(beats, 2, second + 200))
    problems = throttle_problems(tmp_path)
    assert any("3 caps commands" in problem and "no split into runs" in problem for problem in problems), problems
    # one caps command although the first had been taken before the second refresh
    write_throttle(tmp_path, header, beats[:caps[2]] + beats[caps[2] + 1:])
    problems = throttle_problems(tmp_path)
    assert any("2 caps commands" in problem and "no split into runs" in problem for problem in problems), problems
    # nothing waits while the gateway takes every beat
    write_throttle(tmp_path, "# gateway steady", merged)
    problems = throttle_problems(tmp_path)
    assert any("2 caps commands" in problem and "no split into runs" in problem for problem in problems), problems


def test_throttle_checker_merged_caps_carry_the_last_caps(tmp_path):
    script = backlog_script([("C", 7)])
    script.steps += [("W", 0x1A4, 900), ("W", 0x010, 1)]
    script.add(60, 7_000_000)
    script.idle(600)
    script.write(tmp_path, gateway="stall")
    header, beats = throttle_lines(tmp_path)
    caps = [number for number, (_, data) in enumerate(beats) if data >> 60 == THR_CAPS]
    assert [beats[number][1] >> 44 & 0x3FFF for number in caps] == [1000, 1000, 900]
    epoch_cycle = int([line for line in (tmp_path / "merge.log").read_text().splitlines()
                       if line.startswith("E ")][-1].split()[1], 16)
    held = stall_beats(beats, 2, epoch_cycle + 200)
    # one command for the refresh and the load, carrying the caps loaded last
    merged = held[:caps[1]] + held[caps[1] + 1:]
    write_throttle(tmp_path, header, merged)
    set_read(tmp_path, 0x4C4, len(merged))
    assert throttle_problems(tmp_path) == []
    # the same command with the caps of the refresh
    old = held[:caps[2]] + held[caps[2] + 1:]
    write_throttle(tmp_path, header, old)
    problems = throttle_problems(tmp_path)
    assert any("no split into runs" in problem for problem in problems), problems


def test_throttle_checker_first_caps_may_absorb_a_load_before_the_first_message(tmp_path):
    script = ThrottleScript()
    script.steps.insert(-2, ("W", 0x1A4, 900))
    script.add(5, 0)
    script.idle(600)
    model = script.write(tmp_path)
    caps = [item for item in model.throttle_log if item.kind == THR_CAPS]
    assert [(item.caps[0], item.early) for item in caps] == [(1000, True), (900, True)]
    header, beats = throttle_lines(tmp_path)
    assert [data >> 60 for _, data in beats] == [0, 1, 1, 2]
    assert throttle_problems(tmp_path) == []
    # the load came before the first caps command was queued
    write_throttle(tmp_path, header, beats[:1] + beats[2:])
    set_read(tmp_path, 0x4C4, 3)
    assert throttle_problems(tmp_path) == []
    # a lone caps command with the caps of the reset
    write_throttle(tmp_path, header, beats[:2] + beats[3:])
    problems = throttle_problems(tmp_path)
    assert any("no split into runs" in problem for problem in problems), problems


def test_throttle_checker_holds_the_unraised_and_maximum_targets(tmp_path):
    throttle_case(tmp_path)
    (tmp_path / "gen.log").write_text("target throttle_raises_max 5\ntarget throttle_unraised 3,4,8\n")
    assert throttle_problems(tmp_path) == []
    (tmp_path / "gen.log").write_text("target throttle_raises_max 4\ntarget throttle_unraised 4,9\n")
    problems = throttle_problems(tmp_path)
    assert "target: raises 5, the test allows at most 4" in problems, problems
    assert "target: the model raises participants [9], which the test must leave unthrottled" in problems, problems
    assert any(problem.startswith("target: raise participant 9 level 1") for problem in problems), problems


def test_throttle_checker_compares_a_table_read_at_its_command_slot(tmp_path):
    script = ThrottleScript()
    script.add(5, 0)
    script.command(3, 5, table=12)
    # participant 5 climbs right after the read
    script.add(5, 200_000)
    script.add(5, 400_000)
    script.idle(600)
    words = list(range(0x340, 0x358, 4))
    script.write(tmp_path, reads=words + THR_READS)
    slot = command_cycles(tmp_path, 3)[0]
    lines = (tmp_path / "apb.log").read_text().splitlines()
    reads = [line for line in lines if line.startswith("R ")]
    assert int(reads[0].split()[3], 16) == 0x101
    # every response word read 20 cycles after the command slot, during the climb
    moved = [" ".join(["R", f"{slot + 20 + 3 * number:x}"] + line.split()[2:])
             for number, line in enumerate(reads[:len(words)])]
    (tmp_path / "apb.log").write_text("\n".join([line for line in lines if not line.startswith("R ")] + moved
                                                + reads[len(words):]) + "\n")
    assert throttle_problems(tmp_path) == []
    set_read(tmp_path, 0x340, 0x102)
    problems = throttle_problems(tmp_path)
    assert any(f"TBL_RDATA0: 00000102, model 00000101 at the throttle read of the command slot at cycle {slot}"
               in problem for problem in problems), problems
