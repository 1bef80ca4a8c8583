#!/usr/bin/env python3
"""Compares the values printed by dump_regs with the testbench's register map
and the interface specification."""

import os
import re
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

import gen  # noqa: E402
import vq_model as model  # noqa: E402

MASK32 = 0xFFFFFFFF

# macros that the test does not check, with the reason
UNCHECKED = {
    "VQ_REGS_H": "include guard, no value",
}

BEAT_PATTERNS = [0, (1 << 64) - 1, 0x0123456789ABCDEF, 0xFEDCBA9876543210]
WORD_PATTERNS = [0, MASK32, 0x01234567, 0xFEDCBA98]
BEAT_VALUES = [1 << bit for bit in range(64)] + BEAT_PATTERNS
WORD_VALUES = [1 << bit for bit in range(32)] + WORD_PATTERNS

# Interface specification, Registers: port register offsets from P0_MAC_HI
PORT_OFFSETS = {"MAC_HI": 0x0, "MAC_LO": 0x4, "IP": 0x8, "UDP": 0xC}

# Interface specification, Registers: fields as (high bit, low bit)
REGISTER_FIELDS = {
    "MAC_HI_ADDR": (15, 0),
    "MAC_HI_FILTER": (16, 16),
    "NUM_ON": (15, 0),
    "NUM_OFF": (31, 16),
    "TBL_CTRL_OP": (2, 0),
    "TBL_CTRL_TABLE": (7, 4),
}
STATUS_CMD_BUSY_BIT = 2
COMMIT_BIT = 0
COUNTER_CLEAR_BIT = 0
TBL_STATUS_BITS = {"BUSY": 0, "DONE": 1}
KEY_MODES = {"SYMBOL": 0, "SESSION": 1}
TBL_WDATA_SPAN = (0x310, 0x31C)
TBL_RDATA_SPAN = (0x340, 0x35C)
ACTIVE_SPAN = (0x200, 0x2AC)

# Interface specification, Sizes
SKETCH_ROWS = 4

# Interface specification, Counters
MESSAGE_COUNTERS = 0x400
ACCEPTED_CODE = 0
EVENT_ADDRESSES = {
    "GAPS": 0x480, "ALERTS": 0x484, "SUPPRESSED_SYMBOL": 0x488, "SUPPRESSED_RATE": 0x48C,
    "ALERT_DROPPED": 0x490, "STATS_DROPPED": 0x494, "OVERFLOW_FULL": 0x498,
    "AGG_OVERFLOW": 0x49C, "CROSSED": 0x4A0, "SUSPECT_SYMBOLS": 0x4A4, "RELOCATIONS": 0x4A8,
    "PATTERN_EVICTIONS": 0x4AC, "MOMENTUM_EVICTIONS": 0x4B0, "THR_RAISES": 0x4B4,
    "THR_RELEASES": 0x4B8, "THR_SOFTWARE": 0x4BC, "THR_DEFERRED": 0x4C0, "THR_TAKEN": 0x4C4,
}
PORT_COUNTER_BASE = (0x500, 0x540)

# Interface specification, Table commands: session resync data bit of the start flag
RESYNC_START_BIT = 32

# Interface specification, Table commands: responses as (high bit, low bit)
ALERT_STATE = {"classes": (3, 0), "pair": (4, 4), "time": (127, 64)}
PATTERN_DATA = {"way": (1, 0), "side": (8, 8)}
PATTERN_RESPONSE = {
    "OPEN": (0, 0), "SPOOF_FIRED": (1, 1), "LAYER_FIRED": (2, 2), "GENERATION": (7, 4),
    "PARTICIPANT": (31, 16), "SYMBOL": (47, 32), "TRADED": (95, 64), "PULLED": (127, 96),
    "ORDERS": (143, 128), "LEVEL_MAP": (191, 160), "SINCE_START": (223, 192),
    "TO_DEADLINE": (255, 224),
}
MOMENTUM_DATA = {"way": (1, 0), "direction": (8, 8)}
MOMENTUM_RESPONSE = {
    "OPEN": (0, 0), "FIRED": (1, 1), "EXIT_VALID": (2, 2), "GENERATION": (7, 4),
    "PARTICIPANT": (31, 16), "SYMBOL": (47, 32), "DRIVES": (63, 48), "DRIVE_REF": (95, 64),
    "EXIT_REF": (127, 96), "PEAK": (159, 128), "EXIT_QTY": (191, 160),
    "SINCE_START": (223, 192), "TO_DEADLINE": (255, 224),
}

# Interface specification, Table commands: the other tables' responses as
# (high bit, low bit), by table; a bit outside word 0 also names its word
TABLE_RESPONSES = {
    "LIMITS": {"MIN_PRICE": (31, 0), "MAX_PRICE": (63, 32), "MAX_QTY": (95, 64)},
    "SESSION": {"STATE": (1, 0), "EXPECTED": (63, 32)},
    "SYMBOL": {"QUARANTINED": (0, 0), "SUSPECT": (1, 1), "GENERATION": (7, 4), "BID_VALID": (8, 8),
               "ASK_VALID": (9, 9), "BEST_BID": (63, 32), "BEST_ASK": (95, 64), "CROSSED": (96, 96)},
    "ORDER": {"FOUND": (0, 0), "PARTICIPANT": (15, 4), "SYMBOL": (31, 16), "SIDE_ASK": (32, 32),
              "PRICE": (95, 64), "QTY": (127, 96), "ADD_TIME": (159, 128)},
    "LEVEL": {"AGGREGATE": (31, 0)},
    "SKETCH": {"TOTAL": (31, 0), "PANE_TAG": (63, 32)},
    "HEAVY": {"OCCUPIED": (0, 0), "KEY": (63, 32), "COUNT": (95, 64), "RANK": (127, 96)},
    "ALERT_STATE": {"RATE": (0, 0), "CANCEL": (1, 1), "ORDER": (2, 2), "FLEETING": (3, 3), "PAIR": (4, 4)},
    "OVERFLOW": {"AGGREGATE": (31, 0), "PRICE": (63, 32), "VALID": (64, 64), "ANCHOR": (127, 96)},
}
RESPONSE_WORD_NAMES = {"ORDER_SIDE_ASK": "ORDER_SIDE"}
RESPONSE_TABLES = {"LIMITS": "LIMITS", "SESSION": "SESSION", "SYMBOL": "SYMBOL", "ORDER": "ORDER",
                   "LEVEL": "LEVEL", "SKETCH": "SKETCH", "HEAVY": "HEAVY", "ALERT_STATE": "ALERT",
                   "OVERFLOW": "OVERFLOW"}
SESSION_STATES = {"UNSYNCHRONIZED": 0, "IN_SEQUENCE": 1, "GAP_OPEN": 2}

# Interface specification, Table commands: command data as (high bit, low bit)
ORDER_DATA = {"ID": (31, 0), "SESSION": (39, 32)}
SIDE_DATA = (0, 0)
LEVEL_PRICE_DATA = (63, 32)
SKETCH_DATA = {"ROW": (1, 0), "COLUMN": (31, 16)}
ALERT_KEY_DATA = (15, 0)
OVERFLOW_ENTRY_DATA = (36, 32)

# Interface specification, Participant counters: the lanes in table order
LANES = ("MESSAGES", "ADDS", "CANCELS", "EXECUTIONS", "FLEETING", "AWAY")

# Interface specification, Throttle output and Registers
THR_CTRL_FIELDS = {"ENABLE": (0, 0), "LEVEL": (5, 4)}
THR_CAPS = ("THR_CAP1", "THR_CAP2", "THR_CAP3")
THR_OPS = {"THR_SET": 5, "THR_RELEASE_ALL": 6, "THR_REFRESH": 7}
TABLE_THROTTLE = 12
THR_SET_DATA = {"level": (1, 0), "duration": (63, 32), "guard": (95, 64)}
THR_ENTRY = {"LEVEL": (1, 0), "DEFERRED": (2, 2), "CLASSES": (15, 8), "END": (127, 64),
             "HOLD": (191, 128)}
THR_CODES = {"RELEASE_ALL": 0, "CAPS": 1, "RAISE": 2, "RELEASE": 3, "SET": 4, "RESEND": 5}
THR_BEAT_FIELDS = {
    "CODE": (63, 60), "LEVEL": (57, 56), "CLASSES": (55, 48), "PARTICIPANT": (31, 16),
    "SEQUENCE": (15, 0), "CAP1": (57, 44), "CAP2": (43, 30), "CAP3": (29, 16),
}

# Interface specification, Records: fields as (beat, high bit, low bit)
RECORD_FIELDS = {
    "VQ_REC_TYPE": (0, 63, 56),
    "VQ_REC_LENGTH": (0, 55, 48),
    "VQ_ALERT_MASK": (0, 47, 40),
    "VQ_ALERT_PARTICIPANT": (0, 31, 16),
    "VQ_ALERT_SYMBOL": (0, 15, 0),
    "VQ_ALERT_SESSION": (1, 63, 56),
    "VQ_ALERT_MSG_TYPE": (1, 55, 52),
    "VQ_HEAVY_SLOT": (0, 47, 32),
    "VQ_ALERT_TRADED": (9, 63, 32),
    "VQ_ALERT_PULLED": (9, 31, 0),
    "VQ_ALERT_ORDERS": (10, 63, 48),
    "VQ_ALERT_TRADE_SIDE": (10, 40, 40),
    "VQ_ALERT_LEVELS": (10, 37, 32),
    "VQ_ALERT_LEVEL_MAP": (10, 31, 0),
    "VQ_ALERT_DRIVE_REF": (9, 63, 32),
    "VQ_ALERT_EXIT_REF": (9, 31, 0),
    "VQ_ALERT_PEAK": (10, 63, 32),
    "VQ_ALERT_EXIT_QTY": (10, 31, 0),
    "VQ_ALERT_DRIVES": (11, 63, 48),
    "VQ_ALERT_DIRECTION": (11, 40, 40),
    "VQ_ALERT_SINCE_START": (11, 31, 0),
    "VQ_ALERT_SEQUENCE": (1, 31, 0),
    "VQ_ALERT_ORDER_ID": (2, 63, 32),
    "VQ_ALERT_PANE": (2, 31, 0),
    "VQ_ALERT_MESSAGES": (5, 63, 32),
    "VQ_ALERT_ADDS": (5, 31, 0),
    "VQ_ALERT_CANCELS": (6, 63, 32),
    "VQ_ALERT_EXECUTIONS": (6, 31, 0),
    "VQ_ALERT_FLEETING": (7, 63, 32),
    "VQ_ALERT_AWAY": (7, 31, 0),
    "VQ_ALERT_PAIR_ESTIMATE": (8, 63, 32),
    "VQ_PANE_NUMBER": (0, 31, 0),
    "VQ_PANE_WINDOW_EVENTS": (2, 31, 0),
    "VQ_PANE_ACCEPTED": (3, 63, 32),
    "VQ_PANE_REJECTED": (3, 31, 0),
    "VQ_HEAVY_PANE": (0, 31, 0),
    "VQ_HEAVY_KEY": (1, 31, 0),
    "VQ_HEAVY_COUNT": (2, 31, 0),
}

# Interface specification, Records: fields that fill a whole beat
RECORD_BEATS = {
    "VQ_ALERT_TIMESTAMP_BEAT": 3,
    "VQ_ALERT_DETECTION_BEAT": 4,
    "VQ_ALERT_SINCE_TRADE_BEAT": 11,
    "VQ_PANE_STREAM_TIME_BEAT": 1,
}

failures = []


def fail(text):
    failures.append(text)


def field_mask(field):
    high, low = field
    return ((1 << (high - low + 1)) - 1) << low


def show(name, case):
    return name + ("(" + ",".join(f"{a:#x}" for a in case) + ")" if case else "")


def extract(value, high, low):
    return (value >> low) & ((1 << (high - low + 1)) - 1)


class Expected:
    def __init__(self):
        self.values = {}
        self.functions = {}
        self.parameters = {}

    def value(self, name, value, source):
        if name in self.values and self.values[name][0] != value:
            fail(f"{name}: {source} gives {value:#x}, {self.values[name][1]} gives "
                 f"{self.values[name][0]:#x}")
            return
        self.values.setdefault(name, (value, source))

    def function(self, name, cases, source):
        self.functions[name] = (dict(cases), source)

    def accessor(self, name, parameter, width, high, low, source):
        values = BEAT_VALUES if width == 64 else WORD_VALUES
        cases = {(value,): extract(value, high, low) for value in values}
        self.function(name, cases, source)
        self.parameters[name] = parameter


def agree(first, second, what):
    if first != second:
        fail(f"sources disagree on {what}: {first:#x} and {second:#x}")


def response_word(field):
    high, low = field
    if high // 32 != low // 32:
        raise ValueError(f"field {field} crosses a word")
    return low // 32


def whole_word(field):
    high, low = field
    if low % 32 or high - low != 31:
        raise ValueError(f"field {field} is not a whole word")
    return low // 32


def build():
    expect = Expected()
    map_source = "testbench register map"
    model_source = "reference model"
    spec = "interface specification"

    # block control
    for name in ("ID", "VERSION", "CTRL", "STATUS", "COMMIT", "IRQ_STATUS", "IRQ_ENABLE",
                 "COUNTER_CLEAR", "TBL_CTRL", "TBL_INDEX", "TBL_STATUS"):
        expect.value(f"VQ_REG_{name}", getattr(gen, name), map_source)
    expect.value("VQ_ID_VALUE", model.ID_VALUE, model_source)
    expect.value("VQ_VERSION_VALUE", model.VERSION_VALUE, model_source)

    ctrl = {"PORT0_ENABLE": gen.CTRL_P0, "PORT1_ENABLE": gen.CTRL_P1,
            "PANE_STATS": gen.CTRL_PANE_STATS, "HEAVY_STATS": gen.CTRL_HEAVY_STATS,
            "PAUSE": gen.CTRL_MERGE_PAUSE}
    for name, value in ctrl.items():
        expect.value(f"VQ_CTRL_{name}", value, map_source)
    agree(sum(ctrl.values()), model.PLAIN_RW[gen.CTRL], "the CTRL bits")

    expect.value("VQ_STATUS_INIT_DONE", gen.STATUS_INIT_DONE, map_source)
    expect.value("VQ_STATUS_COMMIT_PENDING", gen.STATUS_COMMIT_PENDING, map_source)
    expect.value("VQ_STATUS_CMD_BUSY", 1 << STATUS_CMD_BUSY_BIT, spec)
    expect.value("VQ_COMMIT_GO", 1 << COMMIT_BIT, spec)
    expect.value("VQ_COUNTER_CLEAR_GO", 1 << COUNTER_CLEAR_BIT, spec)

    # interrupts
    irq = {"SUSPECT": model.IRQ_SUSPECT, "GAP": model.IRQ_GAP,
           "RECORD_DROPPED": model.IRQ_RECORD_DROPPED, "STASH_FULL": model.IRQ_STASH_FULL,
           "FIFO_OVERFLOW": model.IRQ_FIFO_OVERFLOW, "INIT_DONE": model.IRQ_INIT_DONE,
           "CMD_DONE": model.IRQ_CMD_DONE, "THR_DEFERRED": model.IRQ_THR_DEFERRED}
    for name, bit in irq.items():
        expect.value(f"VQ_IRQ_{name}", 1 << bit, model_source)
    expect.value("VQ_IRQ_ALL", model.PLAIN_RW[gen.IRQ_ENABLE], model_source)
    agree(sum(1 << bit for bit in irq.values()), model.PLAIN_RW[gen.IRQ_ENABLE],
          "the interrupt bits")

    # port registers
    expect.function("VQ_REG_PORT", {(port, offset): base + offset
                                    for port, base in enumerate(gen.PORT_BASE)
                                    for offset in PORT_OFFSETS.values()}, map_source)
    for name, offset in PORT_OFFSETS.items():
        expect.value(f"VQ_PORT_{name}", offset, spec)
        for port, base in enumerate(gen.PORT_BASE):
            expect.value(f"VQ_REG_P{port}_{name}", base + offset, map_source)
    for name in ("MAC_HI_ADDR", "MAC_HI_FILTER"):
        expect.value(f"VQ_{name}_MASK", field_mask(REGISTER_FIELDS[name]), spec)
        expect.value(f"VQ_{name}_SHIFT", REGISTER_FIELDS[name][1], spec)
    agree(field_mask(REGISTER_FIELDS["MAC_HI_ADDR"]) | field_mask(REGISTER_FIELDS["MAC_HI_FILTER"]),
          model.PLAIN_RW[gen.PORT_BASE[0]], "the MAC_HI fields")
    expect.value("VQ_UDP_PORT_MASK", model.PLAIN_RW[gen.PORT_BASE[0] + PORT_OFFSETS["UDP"]],
                 model_source)

    # shadow configuration
    seeds = {}
    for name, (address, _) in gen.CONFIG.items():
        agree(address, model.SHADOW_ADDR[name], f"the address of {name}")
        if name.startswith("SEED"):
            seeds[(int(name[4:]),)] = address
        else:
            expect.value(f"VQ_REG_{name}", address, map_source)
    expect.function("VQ_REG_SEED", seeds, map_source)
    expect.value("VQ_SEED_ROWS", SKETCH_ROWS, spec)
    agree(len(seeds), SKETCH_ROWS, "the number of seed registers")

    active = {}
    for address, _ in gen.CONFIG.values():
        active[(address,)] = address + gen.ACTIVE_OFFSET
        if not ACTIVE_SPAN[0] <= address + gen.ACTIVE_OFFSET <= ACTIVE_SPAN[1]:
            fail(f"active copy of {address:#x} lies outside the ACTIVE_* range")
    expect.function("VQ_REG_ACTIVE", active, map_source)

    classes = ("RATE", "CANCEL", "ORDER", "FLEETING", "PAIR", "SPOOF", "LAYER", "MOMENTUM")
    for name in classes:
        expect.value(f"VQ_CLASS_{name}", getattr(gen, f"CLASS_{name}"), map_source)
    expect.value("VQ_CLASS_ALL", model.SHADOW_MASK[gen.CONFIG["CLASS_ENABLE"][0]], model_source)
    agree(sum(getattr(gen, f"CLASS_{name}") for name in classes),
          model.SHADOW_MASK[gen.CONFIG["CLASS_ENABLE"][0]], "the class bits")

    for name, value in KEY_MODES.items():
        expect.value(f"VQ_KEY_MODE_{name}", value, spec)
    agree(max(KEY_MODES.values()), model.SHADOW_MASK[gen.CONFIG["KEY_MODE"][0]], "KEY_MODE")

    for name in ("NUM_ON", "NUM_OFF"):
        expect.value(f"VQ_{name}_MASK", field_mask(REGISTER_FIELDS[name]), spec)
        expect.value(f"VQ_{name}_SHIFT", REGISTER_FIELDS[name][1], spec)
    for name in ("CANCEL_NUM", "ORDER_NUM"):
        agree(field_mask(REGISTER_FIELDS["NUM_ON"]) | field_mask(REGISTER_FIELDS["NUM_OFF"]),
              model.SHADOW_MASK[gen.CONFIG[name][0]], f"the {name} fields")
    for name in ("CANCEL_DEN", "ORDER_DEN"):
        expect.value("VQ_DEN_MASK", model.SHADOW_MASK[gen.CONFIG[name][0]], f"{model_source} {name}")

    # field masks and reset values, named as in the header
    masks = {"TOKEN_DEPTH": "TOKEN_DEPTH", "SPOOF_NUM": "SPOOF_NUM",
             "LAYER_LEVELS": "LAYER_LEVELS", "LAYER_TICKS": "LAYER_TICKS",
             "PATTERN_NS": "PATTERN_NS", "IGN_NS": "IGN_NS", "IGN_TICKS": "IGN_TICKS",
             "IGN_DRIVES": "IGN_DRIVES"}
    for macro, register in masks.items():
        expect.value(f"VQ_{macro}_MASK", model.SHADOW_MASK[gen.CONFIG[register][0]], model_source)
    for register in ("SPOOF_MIN", "SPOOF_NUM", "SPOOF_DEN", "LAYER_LEVELS", "LAYER_MIN",
                     "LAYER_TICKS", "PATTERN_NS", "IGN_NS", "IGN_TICKS", "IGN_DRIVES", "IGN_MIN"):
        expect.value(f"VQ_{register}_RESET", model.SHADOW_RESET[gen.CONFIG[register][0]],
                     model_source)

    # throttle registers
    thr_ctrl = gen.CONFIG["THR_CTRL"][0]
    expect.value("VQ_THR_CTRL_ENABLE", field_mask(THR_CTRL_FIELDS["ENABLE"]), spec)
    expect.value("VQ_THR_CTRL_LEVEL_MASK", field_mask(THR_CTRL_FIELDS["LEVEL"]), spec)
    expect.value("VQ_THR_CTRL_LEVEL_SHIFT", THR_CTRL_FIELDS["LEVEL"][1], spec)
    agree(field_mask(THR_CTRL_FIELDS["ENABLE"]) | field_mask(THR_CTRL_FIELDS["LEVEL"]),
          model.SHADOW_MASK[thr_ctrl], "the THR_CTRL fields")
    agree(model.SHADOW_MASK[gen.CONFIG["THR_CLASS"][0]],
          model.SHADOW_MASK[gen.CONFIG["CLASS_ENABLE"][0]], "the THR_CLASS bits")
    for name in THR_CAPS:
        expect.value("VQ_THR_CAP_MASK", model.SHADOW_MASK[gen.CONFIG[name][0]],
                     f"{model_source} {name}")
    for name in ("THR_CTRL", "THR_CLASS", "THR_DURATION", "THR_HOLD") + THR_CAPS:
        expect.value(f"VQ_{name}_RESET", model.SHADOW_RESET[gen.CONFIG[name][0]], model_source)
        agree(gen.CONFIG[name][1], model.SHADOW_RESET[gen.CONFIG[name][0]],
              f"the reset value of {name}")

    # table commands
    wdata_words = (TBL_WDATA_SPAN[1] - TBL_WDATA_SPAN[0]) // 4 + 1
    rdata_words = (TBL_RDATA_SPAN[1] - TBL_RDATA_SPAN[0]) // 4 + 1
    agree(TBL_WDATA_SPAN[0], gen.TBL_WDATA, "the TBL_WDATA0 address")
    agree(TBL_RDATA_SPAN[0], gen.TBL_RDATA, "the TBL_RDATA0 address")
    expect.value("VQ_TBL_WDATA_WORDS", wdata_words, spec)
    expect.value("VQ_TBL_RDATA_WORDS", rdata_words, spec)
    expect.function("VQ_REG_TBL_WDATA", {(n,): gen.TBL_WDATA + 4 * n for n in range(wdata_words)},
                    map_source)
    expect.function("VQ_REG_TBL_RDATA", {(n,): gen.TBL_RDATA + 4 * n for n in range(rdata_words)},
                    map_source)

    op_field = REGISTER_FIELDS["TBL_CTRL_OP"]
    table_field = REGISTER_FIELDS["TBL_CTRL_TABLE"]
    for name in ("TBL_CTRL_OP", "TBL_CTRL_TABLE"):
        expect.value(f"VQ_{name}_MASK", field_mask(REGISTER_FIELDS[name]), spec)
        expect.value(f"VQ_{name}_SHIFT", REGISTER_FIELDS[name][1], spec)
    agree(field_mask(op_field) | field_mask(table_field), model.PLAIN_RW[gen.TBL_CTRL],
          "the TBL_CTRL fields")
    expect.function("VQ_TBL_CTRL", {(op, table): (op << op_field[1]) | (table << table_field[1])
                                    for op in range(1 << (op_field[0] - op_field[1] + 1))
                                    for table in range(1 << (table_field[0] - table_field[1] + 1))},
                    spec)
    for name, bit in TBL_STATUS_BITS.items():
        expect.value(f"VQ_TBL_STATUS_{name}", 1 << bit, spec)

    expect.value("VQ_OP_SESSION_RESYNC", gen.OP_SESSION_RESYNC, map_source)
    expect.value("VQ_OP_SYMBOL_RESYNC", gen.OP_SYMBOL_RESYNC, map_source)
    expect.value("VQ_OP_TABLE_READ", gen.OP_READ, map_source)
    expect.value("VQ_OP_TABLE_WRITE", gen.OP_WRITE, map_source)
    for name, op in THR_OPS.items():
        expect.value(f"VQ_OP_{name}", op, spec)
    expect.value("VQ_TABLE_THROTTLE", TABLE_THROTTLE, spec)

    # throttle set data and entry read
    expect.value("VQ_THR_SET_LEVEL_MASK", field_mask(THR_SET_DATA["level"]), spec)
    expect.value("VQ_THR_SET_DURATION_WORD", whole_word(THR_SET_DATA["duration"]), spec)
    expect.value("VQ_THR_SET_GUARD_WORD", whole_word(THR_SET_DATA["guard"]), spec)
    for name in ("LEVEL", "CLASSES"):
        high, low = THR_ENTRY[name]
        expect.accessor(f"VQ_THR_ENTRY_{name}", "w0", 32, high, low, spec)
    expect.value("VQ_THR_ENTRY_DEFERRED", field_mask(THR_ENTRY["DEFERRED"]), spec)
    for name in ("END", "HOLD"):
        high, low = THR_ENTRY[name]
        expect.value(f"VQ_THR_ENTRY_{name}_LO_WORD", low // 32, spec)
        expect.value(f"VQ_THR_ENTRY_{name}_HI_WORD", high // 32, spec)

    expect.value("VQ_RESYNC_START_WORD", RESYNC_START_BIT // 32, spec)
    expect.value("VQ_RESYNC_START_FLAG", 1 << (RESYNC_START_BIT % 32), spec)

    for name in ("LIMITS", "SESSION", "SYMBOL", "ORDER", "LEVEL", "PARTICIPANT", "SKETCH",
                 "HEAVY", "ALERT", "OVERFLOW", "PATTERN", "MOMENTUM"):
        expect.value(f"VQ_TABLE_{name}", getattr(gen, f"TABLE_{name}"), map_source)

    # alert state read
    expect.value("VQ_ALERT_STATE_CLASS_MASK",
                 field_mask(ALERT_STATE["classes"]) | field_mask(ALERT_STATE["pair"]), spec)
    expect.value("VQ_ALERT_STATE_TIME_LO_WORD", ALERT_STATE["time"][1] // 32, spec)
    expect.value("VQ_ALERT_STATE_TIME_HI_WORD", ALERT_STATE["time"][0] // 32, spec)

    # the other tables' reads, and the words the testbench reads of each
    for prefix, response in TABLE_RESPONSES.items():
        words = gen.TABLE_WORDS[getattr(gen, f"TABLE_{RESPONSE_TABLES[prefix]}")]
        for name, field in response.items():
            high, low = field
            macro = f"VQ_{prefix}_{name}"
            word = response_word(field)
            if word >= words:
                fail(f"{macro} lies in TBL_RDATA{word}, past the {words} words the testbench reads")
            if high == low:
                expect.value(macro, 1 << (low % 32), spec)
                if word:
                    expect.value(f"VQ_{RESPONSE_WORD_NAMES.get(f'{prefix}_{name}', f'{prefix}_{name}')}_WORD",
                                 word, spec)
            elif high - low == 31 and low % 32 == 0:
                expect.value(f"{macro}_WORD", whole_word(field), spec)
            else:
                expect.accessor(macro, f"w{word}", 32, high - 32 * word, low - 32 * word, spec)
    # the participant, pattern, momentum and throttle tables are checked above
    agree(len(gen.TABLE_WORDS), len(RESPONSE_TABLES) + 4, "the tables the testbench reads")
    agree(gen.TABLE_THROTTLE, TABLE_THROTTLE, "the throttle table")
    if THR_ENTRY["HOLD"][0] // 32 >= gen.TABLE_WORDS[gen.TABLE_THROTTLE]:
        fail(f"the throttle entry's hold-off end lies past the {gen.TABLE_WORDS[gen.TABLE_THROTTLE]} words the testbench reads")
    for name, value in SESSION_STATES.items():
        expect.value(f"VQ_SESSION_{name}", value, spec)
    if (model.UNSYNCED, model.IN_SEQUENCE, model.GAP_OPEN) != tuple(SESSION_STATES.values()):
        fail("the reference model's session states differ from the specification's")

    expect.value("VQ_ORDER_ID_WORD", whole_word(ORDER_DATA["ID"]), spec)
    expect.value("VQ_ORDER_SESSION_WORD", response_word(ORDER_DATA["SESSION"]), spec)
    expect.value("VQ_ORDER_SESSION_MASK", field_mask(ORDER_DATA["SESSION"]) >> 32, spec)
    expect.value("VQ_LEVEL_SIDE_ASK", field_mask(SIDE_DATA), spec)
    expect.value("VQ_LEVEL_PRICE_WORD", whole_word(LEVEL_PRICE_DATA), spec)
    for name, field in SKETCH_DATA.items():
        expect.value(f"VQ_SKETCH_{name}_MASK", field_mask(field), spec)
        expect.value(f"VQ_SKETCH_{name}_SHIFT", field[1], spec)
    expect.value("VQ_ALERT_STATE_KEY_MASK", field_mask(ALERT_KEY_DATA), spec)
    expect.value("VQ_OVERFLOW_SIDE_ASK", field_mask(SIDE_DATA), spec)
    expect.value("VQ_OVERFLOW_ENTRY_WORD", response_word(OVERFLOW_ENTRY_DATA), spec)
    expect.value("VQ_OVERFLOW_ENTRY_MASK", field_mask(OVERFLOW_ENTRY_DATA) >> 32, spec)

    for lane, name in enumerate(LANES):
        expect.value(f"VQ_LANE_{name}", lane, spec)
    expect.value("VQ_LANES", len(LANES), spec)
    expect.function("VQ_PARTICIPANT_LANE_WORD", {(lane,): lane for lane in range(len(LANES))}, spec)
    agree(len(LANES), gen.TABLE_WORDS[gen.TABLE_PARTICIPANT], "the participant lanes")

    # pattern and momentum reads
    for prefix, data, response, direction in (
            ("PATTERN", PATTERN_DATA, PATTERN_RESPONSE, ("SIDE_ASK", "side")),
            ("MOMENTUM", MOMENTUM_DATA, MOMENTUM_RESPONSE, ("DOWN", "direction"))):
        expect.value(f"VQ_{prefix}_WAY_MASK", field_mask(data["way"]), spec)
        expect.value(f"VQ_{prefix}_{direction[0]}", field_mask(data[direction[1]]), spec)
        for name, field in response.items():
            high, low = field
            macro = f"VQ_{prefix}_{name}"
            if high == low:
                expect.value(macro, 1 << low, spec)
            elif high - low == 31 and low % 32 == 0:
                expect.value(f"{macro}_WORD", whole_word(field), spec)
            else:
                word = response_word(field)
                expect.accessor(macro, f"w{word}", 32, high - 32 * word, low - 32 * word, spec)

    # counters
    expect.value("VQ_CAUSE_NONE", ACCEPTED_CODE, spec)
    for name, code in model.CAUSES.items():
        expect.value(f"VQ_CAUSE_{name}", code, model_source)
    causes = len(model.CAUSES) + 1
    expect.value("VQ_CAUSES", causes, model_source)
    expect.function("VQ_CNT_MSG", {(code,): MESSAGE_COUNTERS + 4 * code for code in range(causes)},
                    spec)
    expect.value("VQ_CNT_ACCEPTED", MESSAGE_COUNTERS + 4 * ACCEPTED_CODE, spec)
    for code in range(causes):
        if MESSAGE_COUNTERS + 4 * code not in gen.COUNTERS:
            fail(f"message counter {code} is not in the testbench's counter list")

    events = {}
    for index, name in enumerate(model.EVENT_COUNTERS):
        expect.value(f"VQ_EVENT_{name}", index, model_source)
        events[(index,)] = EVENT_ADDRESSES[name]
    agree(len(model.EVENT_COUNTERS), len(EVENT_ADDRESSES), "the number of event counters")
    expect.value("VQ_EVENT_COUNTERS", len(model.EVENT_COUNTERS), model_source)
    expect.function("VQ_CNT_EVENT", events, spec)
    agree(EVENT_ADDRESSES["PATTERN_EVICTIONS"], gen.PATTERN_EVICTIONS, "PATTERN_EVICTIONS")
    agree(EVENT_ADDRESSES["MOMENTUM_EVICTIONS"], gen.MOMENTUM_EVICTIONS, "MOMENTUM_EVICTIONS")

    for index, name in enumerate(model.PORT_COUNTERS):
        expect.value(f"VQ_PORT_CNT_{name}", index, model_source)
    expect.value("VQ_PORT_COUNTERS", len(model.PORT_COUNTERS), model_source)
    expect.function("VQ_CNT_PORT", {(port, index): base + 4 * index
                                    for port, base in enumerate(PORT_COUNTER_BASE)
                                    for index in range(len(model.PORT_COUNTERS))}, spec)
    for port, base in enumerate(PORT_COUNTER_BASE):
        for index in range(len(model.PORT_COUNTERS)):
            if base + 4 * index not in gen.COUNTERS:
                fail(f"port {port} counter {index} is not in the testbench's counter list")

    # throttle stream
    for name, code in THR_CODES.items():
        expect.value(f"VQ_THR_CODE_{name}", code, spec)
    for name, (high, low) in THR_BEAT_FIELDS.items():
        expect.accessor(f"VQ_THR_BEAT_{name}", "beat", 64, high, low, spec)

    # records
    expect.value("VQ_REC_ALERT", model.REC_ALERT, model_source)
    expect.value("VQ_REC_PANE", model.REC_PANE, model_source)
    expect.value("VQ_REC_HEAVY", model.REC_HEAVY, model_source)
    expect.value("VQ_REC_ALERT_BEATS", model.ALERT_BEATS, model_source)
    expect.value("VQ_REC_PANE_BEATS", model.PANE_BEATS, model_source)
    expect.value("VQ_REC_HEAVY_BEATS", model.HEAVY_BEATS, model_source)
    for macro, (beat, high, low) in RECORD_FIELDS.items():
        expect.accessor(macro, f"beat{beat}", 64, high, low, spec)
    for macro, beat in RECORD_BEATS.items():
        expect.value(macro, beat, spec)
    check_model_records()

    return expect


def check_model_records():
    """The specification's record fields, read from records that the reference
    model builds for a known message."""
    fields = {macro: (beat, high, low) for macro, (beat, high, low) in RECORD_FIELDS.items()}
    fields.update({macro: (beat, 63, 0) for macro, beat in RECORD_BEATS.items()})
    state = model.Model()
    for addr, data in ((gen.CONFIG["CLASS_ENABLE"][0], gen.CLASS_RATE), (gen.CONFIG["RATE_ON"][0], 1),
                       (gen.CONFIG["PANE_NS"][0], 1000), (gen.CTRL, gen.CTRL_PANE_STATS | gen.CTRL_HEAVY_STATS),
                       (gen.COMMIT, 1)):
        state.apb_write(addr, data)
    stamp = 10 ** 12
    messages = [dict(session=5, seq=1 + n, participant=7, symbol=3, order_id=0x1234 + n, price=40,
                     qty=10, timestamp=stamp + 2500 * n) for n in range(3)]
    for index, fields_in in enumerate(messages):
        state.message(0, index, model.encode_message(model.ADD, **fields_in), stamp + 2500 * index)
    if not state.alerts or not state.stats:
        fail("the reference model gave no alert or statistics record for the record check")
        return
    alert = state.alerts[0]
    sent = messages[1]
    wanted = {"VQ_REC_TYPE": model.REC_ALERT, "VQ_REC_LENGTH": model.ALERT_BEATS,
              "VQ_ALERT_PARTICIPANT": sent["participant"], "VQ_ALERT_SYMBOL": sent["symbol"],
              "VQ_ALERT_SESSION": sent["session"], "VQ_ALERT_MSG_TYPE": model.ADD,
              "VQ_ALERT_SEQUENCE": sent["seq"], "VQ_ALERT_ORDER_ID": sent["order_id"],
              "VQ_ALERT_TIMESTAMP_BEAT": sent["timestamp"], "VQ_ALERT_DETECTION_BEAT": sent["timestamp"],
              "VQ_ALERT_MESSAGES": 2, "VQ_ALERT_ADDS": 2, "VQ_ALERT_CANCELS": 0, "VQ_ALERT_EXECUTIONS": 0,
              "VQ_ALERT_MASK": gen.CLASS_RATE}
    for macro, value in wanted.items():
        beat, high, low = fields[macro]
        if extract(alert[beat], high, low) != value:
            fail(f"{macro}: the model's alert record holds {extract(alert[beat], high, low):#x} there, "
                 f"the message {value:#x}")
    panes = [record for record in state.stats if record[0] >> 56 == model.REC_PANE]
    if not panes:
        fail("the reference model gave no pane record for the record check")
        return
    pane = panes[-1]
    if extract(pane[0], *fields["VQ_PANE_NUMBER"][1:]) != state.pane & MASK32:
        fail("VQ_PANE_NUMBER: the model's pane record does not hold its pane number there")
    accepted = extract(pane[3], *fields["VQ_PANE_ACCEPTED"][1:])
    rejected = extract(pane[3], *fields["VQ_PANE_REJECTED"][1:])
    if (accepted, rejected) != (len(messages) - 1, 0):
        fail(f"VQ_PANE_ACCEPTED and VQ_PANE_REJECTED: the model's pane record holds {accepted} and "
             f"{rejected}, the messages before the last {len(messages) - 1} and 0")


def read_header(path):
    """Names of the header's macros, with the parameters of function-like ones."""
    macros = {}
    pattern = re.compile(r"^\s*#\s*define\s+(\w+)(\(([^)]*)\))?")
    with open(path) as handle:
        for line in handle:
            match = pattern.match(line)
            if match:
                parameters = None
                if match.group(2) is not None:
                    parameters = [p.strip() for p in match.group(3).split(",") if p.strip()]
                macros[match.group(1)] = parameters
    return macros


def read_dump(path):
    values = {}
    pattern = re.compile(r"^(\w+)(?:\(([^)]*)\))? (0x[0-9a-f]+)$")
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            match = pattern.match(line.rstrip("\n"))
            if not match:
                fail(f"dump line {number} not understood: {line.rstrip()}")
                continue
            name, arguments, value = match.groups()
            case = () if arguments is None else tuple(int(a, 0) for a in arguments.split(","))
            cases = values.setdefault(name, {})
            if case in cases:
                fail(f"{show(name, case)} printed twice")
            cases[case] = int(value, 0)
    return values


def compare(expect, macros, dump):
    checked = 0
    for name in sorted(macros):
        if name in UNCHECKED:
            continue
        if name in expect.values:
            value, source = expect.values[name]
            if macros[name] is not None:
                fail(f"{name} is function-like, a value was expected")
                continue
            printed = dump.get(name, {}).get(())
            if printed is None:
                fail(f"{name} is not printed by the dump")
            elif printed != value:
                fail(f"{name} = {printed:#x}, {source} gives {value:#x}")
            checked += 1
        elif name in expect.functions:
            cases, source = expect.functions[name]
            printed = dump.get(name, {})
            wanted = expect.parameters.get(name)
            if wanted is not None and macros[name] != [wanted]:
                fail(f"{name} takes {macros[name]}, the {source} places the field in {wanted}")
            for case, value in cases.items():
                if case not in printed:
                    fail(f"{show(name, case)} is not printed by the dump")
                elif printed[case] != value:
                    fail(f"{show(name, case)} = {printed[case]:#x}, {source} gives {value:#x}")
            for case in sorted(set(printed) - set(cases)):
                fail(f"{show(name, case)} printed, no such case in the {source}")
            checked += 1
        else:
            fail(f"{name} is not known to the test")

    for name in sorted(set(expect.values) | set(expect.functions) | set(UNCHECKED)):
        if name not in macros:
            fail(f"{name} is expected but the header does not define it")
    for name in sorted(set(dump) - set(macros)):
        fail(f"{name} printed but not defined by the header")
    return checked


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: check_regs.py HEADER DUMP")
    expect = build()
    macros = read_header(sys.argv[1])
    dump = read_dump(sys.argv[2])
    if not macros or not dump:
        fail("empty header or dump")
    checked = compare(expect, macros, dump)
    for text in failures:
        print(f"FAIL {text}")
    print(f"{checked} macros checked, {len(UNCHECKED)} not checked, {len(failures)} failures")
    if failures:
        sys.exit(1)
    print("PASS test-regs")


if __name__ == "__main__":
    main()
