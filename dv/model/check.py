#!/usr/bin/env python3
import argparse
import bisect
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import vq_ingest_model as ingest  # noqa: E402
from vq_exact import ExactCounts  # noqa: E402
from vq_model import (  # noqa: E402
    ACTIVE_LAST, CAUSES, CMD_TABLE_READ, EVENT_COUNTERS_LAST, IRQ_FIFO_OVERFLOW, IRQ_STASH_FULL, MASK32, PORT_COUNTERS,
    REC_ALERT, REC_HEAVY,
    REC_PANE, ALERT_BEATS, HEAVY_BEATS, PANE_BEATS, Message, Model, TBL_OVERFLOW, TBL_SYMBOL, TBL_THROTTLE,
    register_name,
)
from vq_throttle_check import (  # noqa: E402
    FREE_COUNTERS, THROTTLE_TARGETS, ThrottleChecker, ThrottleLogError, live_throttle_mask,
)

READ_LAG = 400
PORT_COUNT_LEAD = 40
FIFO_ENTRIES = 32
PAUSED_READS = 4
MERGE_PAUSE = 0x10
STEP_CYCLES = 8
LATENCY_LIMIT = 120
LATENCY_QUEUE = 3
ALERT_FIFO_RECORDS = 8
ALERT_QUEUE_LEAD = 2
STATS_FIFO_RECORDS = 16
PATTERN_MASK = 0x60
MOMENTUM_MASK = 0x80
MAX_LISTED = 25
DETECTION_BEAT = 4
RELOCATIONS = 0x4A8
TABLE_FULL_ADDR = 0x400 + 4 * CAUSES["TABLE_FULL"]
OVERFLOW_FULL_ADDR = 0x498
IDENTITY_ADDRS = [0x400 + 4 * code for code in range(17)] + [0x500, 0x540]
TARGETS = {"table_full", "relocating_percent", "back_to_back", "pattern_alerts", "pattern_alerts_min",
           "momentum_alerts", "momentum_alerts_min", "resync_wait_bound"}
SYMBOL_RESYNC_START = 0x2 | (TBL_SYMBOL << 4)


class LogError(Exception):
    pass


def read_lines(path):
    if not os.path.exists(path):
        raise LogError(f"missing {os.path.basename(path)}")
    with open(path) as handle:
        return [(number, line.split()) for number, line in enumerate(handle, 1) if line.strip()]


def hex_field(text, digits, where):
    if len(text) != digits:
        raise LogError(f"{where}: field '{text}' is not {digits} hex digits")
    return int(text, 16)


def parse_merge(path):
    entries = []
    name = os.path.basename(path)
    for number, parts in read_lines(path):
        where = f"{name}:{number}"
        try:
            kind, cycle = parts[0], int(parts[1], 16)
            if kind == "E" and len(parts) == 7:
                wire = bytes.fromhex(parts[5])
                if len(wire) != 32 or parts[6] not in ("0", "1"):
                    raise ValueError
                entries.append(("E", cycle, int(parts[2]), hex_field(parts[3], 8, where),
                                hex_field(parts[4], 16, where), wire, parts[6] == "1"))
            elif kind == "C" and len(parts) == 6:
                entries.append(("C", cycle, int(parts[2]), int(parts[3]), hex_field(parts[4], 8, where),
                                hex_field(parts[5], 32, where)))
            elif kind == "A" and len(parts) == 4:
                entries.append(("A", cycle, int(parts[2], 16), int(parts[3], 16)))
            elif kind == "R" and len(parts) in (3, 4, 5) and parts[2] in ("core", "p0", "p1"):
                # a core reset also gives the times of its fall and its release in ps
                times = [int(part, 16) for part in parts[3:]] + [None] * (5 - len(parts))
                entries.append(("R", cycle, parts[2], *times))
            else:
                raise ValueError
        except (ValueError, IndexError):
            raise LogError(f"{where}: cannot parse '{' '.join(parts)}'") from None
    return entries


def parse_apb(path):
    accesses = []
    name = os.path.basename(path)
    for number, parts in read_lines(path):
        try:
            if parts[0] not in ("R", "W") or len(parts) != 5 or parts[4] not in ("0", "1"):
                raise ValueError
            accesses.append((parts[0], int(parts[1], 16), int(parts[2], 16), int(parts[3], 16), int(parts[4])))
        except (ValueError, IndexError):
            raise LogError(f"{name}:{number}: cannot parse '{' '.join(parts)}'") from None
    return accesses


def parse_dma(path):
    """Whole records as (first cycle, beats) with the cycle of each one's last
    beat beside them, and the records cut by a core reset as (first cycle,
    reset cycle, beats taken)."""
    records = []
    ends = []
    cut = []
    name = os.path.basename(path)
    for number, parts in read_lines(path):
        where = f"{name}:{number}"
        try:
            if parts[0] == "R" and len(parts) >= 4:
                beats = tuple(hex_field(beat, 16, where) for beat in parts[3:])
                records.append((int(parts[1], 16), beats))
                ends.append(int(parts[2], 16))
            elif parts[0] == "X" and len(parts) >= 3:
                beats = tuple(hex_field(beat, 16, where) for beat in parts[3:])
                cut.append((int(parts[1], 16), int(parts[2], 16), beats))
            else:
                raise ValueError
        except (ValueError, IndexError):
            raise LogError(f"{where}: cannot parse '{' '.join(parts)}'") from None
    return records, ends, cut


def parse_latency(path):
    lines = []
    name = os.path.basename(path)
    for number, parts in read_lines(path):
        try:
            if parts[0] != "L" or len(parts) != 4:
                raise ValueError
            lines.append((int(parts[1], 16), int(parts[2], 16), int(parts[3], 16)))
        except (ValueError, IndexError):
            raise LogError(f"{name}:{number}: cannot parse '{' '.join(parts)}'") from None
    return lines


def same_alert(left, right):
    return all(a == b for i, (a, b) in enumerate(zip(left, right)) if i != DETECTION_BEAT) and len(left) == len(right)


def show_record(beats):
    return " ".join(f"{beat:016x}" for beat in beats)


# queue rules of the alert and statistics FIFOs
def idle_latencies(stream):
    """Merge to first beat of each alert record that began on an idle stream.
    The stream is a list of (first, end, merged) in order of first beat, with
    merged None for a record of another kind or of unknown event."""
    latencies = []
    previous_end = None
    for first, end, merged in stream:
        if merged is not None and (previous_end is None or first > previous_end + 1):
            latencies.append(first - merged)
        previous_end = end
    return latencies


def entries_held(ends, cycle):
    """Records ahead whose last beat had not been taken before the cycle."""
    return sum(1 for end in ends if end >= cycle)


def statistics_passing(starts, waiting, first):
    """First beats of statistics records that began after an alert record was
    waiting and before its own first beat."""
    return [start for start in starts if waiting < start < first]


def leading_part(beats, record, skip=None):
    return len(beats) <= len(record) and all(got == record[i] for i, got in enumerate(beats) if i != skip)


class Checker:
    def __init__(self, directory, build):
        self.directory = directory
        self.build = build
        self.problems = []
        self.report = []
        self.listed = {}

    def fail(self, message, group=None):
        if group is not None:
            self.listed[group] = self.listed.get(group, 0) + 1
            if self.listed[group] > MAX_LISTED:
                return
        self.problems.append(message)

    def path(self, name):
        return os.path.join(self.directory, name)

    # inputs
    def load(self):
        self.stimulus = ingest.read_stimulus(self.directory)
        self.entries = parse_merge(self.path("merge.log"))
        self.apb = parse_apb(self.path("apb.log"))
        self.dma, self.dma_ends, self.dma_cut = parse_dma(self.path("dma.log"))
        self.latency = parse_latency(self.path("lat.log"))

        self.entry_cycles = [entry[1] for entry in self.entries]
        a_entries = [i for i, entry in enumerate(self.entries) if entry[0] == "A"]
        self.a_positions = a_entries
        logged = [(self.entries[i][2], self.entries[i][3]) for i in a_entries]
        if logged != self.stimulus.writes:
            raise LogError(f"the {len(logged)} APB writes in merge.log differ from the "
                           f"{len(self.stimulus.writes)} APBW lines of stim.txt")
        written = [access for access in self.apb if access[0] == "W"]
        if len(written) != len(a_entries):
            raise LogError(f"apb.log has {len(written)} writes, merge.log {len(a_entries)}")
        self.writes_logged = written
        self.throttle = ThrottleChecker(self)

    def after_write(self, count):
        """Merge-log position just after the count-th APB write."""
        return self.a_positions[count - 1] + 1 if count else 0

    # placing messages and frames
    def align(self):
        sends = self.stimulus.sends
        resets = {0: 0, 1: 0}
        for domain, *_ in self.stimulus.events:
            if domain in ("p0", "p1"):
                resets[int(domain[1])] += 1
        self.ports = [ingest.PortAlignment(port, sends, resets[port]) for port in (0, 1)]
        self.cut_of_entry = {}
        delivered = [dict(), dict()]
        for position, entry in enumerate(self.entries):
            if entry[0] != "E":
                continue
            _, cycle, port, index, _, wire, _ = entry
            if port not in (0, 1):
                raise LogError(f"merge.log slot at cycle {cycle} names port {port}")
            cut = self.ports[port].locate(index, wire)
            if cut is None:
                self.fail(f"merge.log cycle {cycle}: port {port} index {index:08x} matches no message "
                          f"cut from the frame files", "unmatched")
                continue
            if cut in delivered[port]:
                self.fail(f"merge.log cycle {cycle}: port {port} message {cut} delivered twice", "twice")
            delivered[port][cut] = position
            self.cut_of_entry[position] = cut
        for alignment in self.ports:
            for problem in alignment.problems:
                self.fail(problem, "cut")
        self.delivered = delivered
        self.plan_port_counts()

    def plan_port_counts(self):
        """Places every port count at a merge-log position, as exact or uncertain."""
        sends = self.stimulus.sends
        self.port_events = {}
        uncertain = [send.uncertain for send in sends]
        last_entry = [dict(), dict()]
        for port, alignment in enumerate(self.ports):
            for cut, position in self.delivered[port].items():
                send = alignment.cuts[cut].send
                last_entry[port][send] = max(last_entry[port].get(send, -1), position)

        # missing messages, run by run
        for port, alignment in enumerate(self.ports):
            delivered = self.delivered[port]
            runs = alignment.runs + [len(alignment.cuts)]
            ending = self.run_resets(port, alignment)
            for run in range(len(runs) - 1):
                start, end = runs[run], runs[run + 1]
                seen = sorted(cut for cut in delivered if start <= cut < end)
                last = seen[-1] if seen else None
                final = run == len(runs) - 2
                reset = None if final else ending[run]
                exact = set()
                if not final:
                    lost_from = alignment.cuts[last].send if last is not None else (
                        alignment.cuts[start].send if start < len(alignment.cuts) else len(sends))
                    lost_to = alignment.cuts[end].send if end < len(alignment.cuts) else len(sends)
                    # frames taken whole before the port reset keep their counts
                    if reset is not None:
                        lost_from = max(lost_from, reset.whole + 1)
                    for number in range(lost_from, lost_to):
                        if sends[number].port == port:
                            uncertain[number] = True
                if reset is not None:
                    exact = self.plan_port_reset(port, alignment, start, end, reset)
                next_seen = iter(seen)
                following = next(next_seen, None)
                for cut in range(start, end):
                    if cut in delivered:
                        if cut == following:
                            following = next(next_seen, None)
                        continue
                    send = alignment.cuts[cut].send
                    if self.lost_at_reset(send, following) or cut in exact:
                        continue
                    if last is not None and cut < last:
                        anchor = delivered[following] if following is not None else len(self.entries)
                        self.port_event(anchor, port, "FIFO_FULL", uncertain[send])
                    elif final:
                        anchor = max(self.after_write(sends[send].writes_before),
                                     (delivered[last] + 1) if last is not None else 0)
                        self.port_event(anchor, port, "FIFO_FULL", uncertain[send])
                    else:
                        anchor = delivered[min(c for c in delivered if c >= end)] if any(
                            c >= end for c in delivered) else len(self.entries)
                        self.port_event(anchor, port, "FIFO_FULL", True)
                        self.port_event(anchor, port, "PORT_RESET", True)

        # frame counts, behind the messages of the frame and of earlier frames
        latest = [0, 0]
        for number, send in enumerate(sends):
            port = send.port
            anchor = max(self.after_write(send.writes_before), latest[port])
            if send.after_reset is not None:
                anchor = max(anchor, self.reset_order[send.after_reset] + 1)
            if number in last_entry[port]:
                anchor = max(anchor, last_entry[port][number] + 1)
            latest[port] = anchor
            verdict = send.verdict
            names = [verdict.drop] if verdict.drop else ["FRAMES"] + verdict.counts
            if send.lost:
                names = []
            for name in names:
                self.port_event(anchor, port, name, uncertain[number])
            if send.alternative and not send.lost:
                self.port_event(anchor, port, send.alternative, True)

    def lost_at_reset(self, send, following):
        """A message cut before a core reset and not delivered ahead of it is lost without a count."""
        frame = self.stimulus.sends[send]
        if frame.start is None:
            return False
        for position in self.reset_order:
            cycle = self.entries[position][1] if position < len(self.entries) else float("inf")
            if frame.start > cycle:
                continue
            return following is None or self.delivered[frame.port][following] > position
        return False

    def read_port_resets(self):
        """Reads each port reset from the frame logs and gives it the sends of
        the last frame taken whole before it and of the frame it cut."""
        self.port_resets = [[], []]
        counts = [sum(1 for event in self.stimulus.events if event[0] == f"p{port}") for port in (0, 1)]
        for port in (0, 1):
            if not counts[port]:
                continue
            starts, resets, ends, firsts = ingest.read_mac_log(self.path(f"mac{port}.log"))
            if len(resets) != counts[port]:
                raise LogError(f"mac{port}.log has {len(resets)} port resets, the stimulus {counts[port]}")
            ingest.time_frames(self.stimulus.sends, port, starts, ends, firsts)
            number = {(send.file, send.frame.first_line): index
                      for index, send in enumerate(self.stimulus.sends) if send.port == port}
            for reset in resets:
                for named in (reset.whole, reset.cut):
                    if named is not None and named not in number:
                        raise LogError(f"mac{port}.log: frame {named[0]} line {named[1]} is not queued "
                                       f"on port {port}")
                reset.whole = -1 if reset.whole is None else number[reset.whole]
                reset.cut = None if reset.cut is None else number[reset.cut]
            self.port_resets[port] = resets

    def run_resets(self, port, alignment):
        """The port reset that ends each run of the port but the last. A run is
        matched to its reset only where every reset of the port is followed by
        a run of its own and no core reset is made, else every run has None."""
        resets = self.port_resets[port]
        runs = alignment.runs
        unmatched = [None] * (len(runs) - 1)
        if len(runs) - 1 != len(resets) or any(event[0] == "core" for event in self.stimulus.events):
            return unmatched
        for reset, start in zip(resets, runs[1:]):
            if max(reset.whole, reset.cut if reset.cut is not None else -1) >= alignment.cuts[start].send:
                return unmatched
        return resets

    def plan_port_reset(self, port, alignment, start, end, reset):
        """Counts the messages of a run that its port reset discards.

        Messages of frames taken whole before the reset either left the merge
        or are counted under PORT_RESET at the reset. That is exact where the run
        holds no more of them than the message FIFO, which then cannot have
        dropped one. Of the messages that reached the port while the merge was
        paused, the core has read exactly the first 4, and only those may leave
        the merge. Returns the cuts whose outcome is decided here."""
        delivered = self.delivered[port]
        complete = [cut for cut in range(start, end) if alignment.cuts[cut].send <= reset.whole]
        anchor = bisect.bisect_right(self.entry_cycles, reset.cycle)
        paused = self.paused_cuts(port, alignment, start, end, reset)
        if paused is not None:
            for number, cut in enumerate(paused):
                index = cut - start
                if number < PAUSED_READS:
                    if cut not in delivered:
                        self.fail(f"port {port} message index {index:08x}: read by the core while the merge "
                                  f"was paused, it never left the merge", "paused")
                    continue
                if cut in delivered:
                    self.fail(f"merge.log cycle {self.entries[delivered[cut]][1]}: port {port} index "
                              f"{index:08x} left the merge after the port reset at cycle {reset.cycle}, "
                              f"which discards it, because the core reads only {PAUSED_READS} messages of "
                              f"a port while the merge is paused", "paused")
                self.port_event(anchor, port, "PORT_RESET", False)
            return set(paused)
        if len(complete) > FIFO_ENTRIES:
            return set()
        seen = [cut for cut in complete if cut in delivered]
        last = max(seen) if seen else None
        for cut in complete:
            if cut in delivered:
                continue
            if last is not None and cut < last:
                self.fail(f"port {port} message {cut - start} of its run is missing ahead of later messages, "
                          f"where the run is too short to fill the message FIFO", "unmatched")
                continue
            self.port_event(anchor, port, "PORT_RESET", False)
        return set(complete)

    def paused_cuts(self, port, alignment, start, end, reset):
        """The messages of a run that reached the port while the merge was
        paused, when the rule of the paused merge fixes their outcome: the pause
        was set before they arrived and held until well after the reset
        released the port, every earlier message of the run had left the merge
        before it, the reset cut no frame and came well after the last of them,
        and they fit the decoder and the FIFO. Otherwise None."""
        if reset.cut is not None or reset.release is None:
            return None
        paused_from = self.pause_span(reset.cycle, reset.release + READ_LAG)
        if paused_from is None:
            return None
        sends = self.stimulus.sends
        ratio = ingest.MAC_PS / ingest.CORE_PS
        paused = []
        arrived = None
        for cut in range(start, end):
            number = alignment.cuts[cut].send
            send = sends[number]
            if send.start is None or number > reset.whole:
                return None
            if send.start < paused_from:
                position = self.delivered[port].get(cut)
                if position is None or self.entries[position][1] >= paused_from:
                    return None
                continue
            paused.append(cut)
            frame_end = send.start + (send.frame.mac_cycles - 1) * ratio
            arrived = frame_end if arrived is None else max(arrived, frame_end)
        if not paused or len(paused) > FIFO_ENTRIES + PAUSED_READS or reset.cycle - arrived < READ_LAG:
            return None
        return paused

    def pause_span(self, first, last):
        """The cycle of the CTRL write that paused the merge, when it stayed
        paused from before cycle first to cycle last, else None."""
        paused_from = None
        for entry in self.entries:
            if entry[0] != "A" or entry[2] != 0x008:
                continue
            if entry[1] >= last:
                break
            if entry[3] & MERGE_PAUSE:
                if paused_from is None:
                    paused_from = entry[1]
            elif entry[1] < first:
                paused_from = None
            else:
                return None
        return paused_from if paused_from is not None and paused_from < first else None

    def check_ready(self):
        """tready rises within READ_LAG cycles of every port reset's release."""
        for port in (0, 1):
            for reset in self.port_resets[port]:
                if reset.rise is None:
                    self.fail(f"mac{port}_tready_o did not rise after the port reset asserted at cycle "
                              f"{reset.cycle}")
                elif reset.rise - reset.release > READ_LAG:
                    self.fail(f"mac{port}_tready_o rose {reset.rise - reset.release} cycles after the port "
                              f"reset released at cycle {reset.release}, more than {READ_LAG}")
            rises = [reset.rise - reset.release for reset in self.port_resets[port] if reset.rise is not None]
            if rises:
                self.note(f"port {port}: tready high at most {max(rises)} cycles after each of "
                          f"{len(rises)} port resets")

    def port_event(self, position, port, name, uncertain):
        self.port_events.setdefault(position, []).append((port, PORT_COUNTERS.index(name), uncertain))

    def place_resets(self):
        """Merge-log positions of core resets."""
        explicit = [i for i, entry in enumerate(self.entries) if entry[0] == "R" and entry[2] == "core"]
        stimulus = [event for event in self.stimulus.events if event[0] == "core"]
        if explicit:
            if len(explicit) != len(stimulus):
                raise LogError(f"merge.log has {len(explicit)} core resets, stim.txt {len(stimulus)}")
            self.resets = {position: event[3] for position, event in zip(explicit, stimulus)}
            self.reset_order = explicit
            return
        self.resets = {}
        self.reset_order = []
        for _, writes, _, reads, _ in stimulus:
            low = self.after_write(writes)
            high = self.a_positions[writes] if writes < len(self.a_positions) else len(self.entries)
            slots = [i for i in range(low, high) if self.entries[i][0] in "EC"]
            if not slots:
                self.resets[low] = reads
                self.reset_order.append(low)
                continue
            # no slot can leave the merge during the reset and the sweep, so the
            # reset lies in the widest gap between slots
            edges = [low] + slots + [high]
            cycles = [self.entries[i][1] if i < len(self.entries) else self.entries[-1][1] for i in edges]
            widths = [(cycles[i + 1] - cycles[i], edges[i + 1]) for i in range(len(edges) - 1)]
            self.resets[max(widths)[1]] = reads
            self.reset_order.append(max(widths)[1])
            self.report.append("a core reset in traffic was placed by the widest gap between merge slots")

    def time_frames(self):
        """Places the frames against core resets by the frame logs."""
        stimulus = [event for event in self.stimulus.events if event[0] == "core"]
        self.core_reset_times = []
        if not stimulus:
            return
        for port in (0, 1):
            starts, ends, firsts = ingest.read_frame_log(self.path(f"mac{port}.log"))
            ingest.time_frames(self.stimulus.sends, port, starts, ends, firsts)
        untimed = [send for send in self.stimulus.sends if send.start is None]
        resets = []
        for position, event in zip(self.reset_order, stimulus):
            entry = self.entries[position] if position < len(self.entries) else self.entries[-1]
            if entry[0] == "R" and entry[3] is not None:
                resets.append((entry[1], event[4], event[2], entry[3], entry[4]))
            else:
                resets.append((entry[1], event[4], event[2]))
            if entry[0] != "R":
                self.note("a core reset without its merge-log line is timed by the slot next to it")
        ctrl_writes = [(entry[1], entry[3]) for entry in self.entries if entry[0] == "A" and entry[2] == 0x008]
        ingest.place_core_resets(self.stimulus.sends, resets, ctrl_writes)
        self.core_reset_times = resets
        if untimed:
            self.note(f"{len(untimed)} frames have no start in the frame logs")

    # model run
    def new_model(self):
        model = Model(self.build)
        alerts = [beats for _, beats in self.dma if beats and beats[0] >> 56 == REC_ALERT]
        alert_ends = [end for (_, beats), end in zip(self.dma, self.dma_ends)
                      if beats and beats[0] >> 56 == REC_ALERT]
        stats = [beats for _, beats in self.dma if beats and beats[0] >> 56 in (REC_PANE, REC_HEAVY)]
        self.dut_alerts = alerts
        self.dut_stats = stats
        self.alert_cursor = 0
        self.stats_cursor = 0
        backpressure = self.stimulus.dma_backpressure
        self.alert_fifo = []
        self.alert_slots = []
        self.dut_alert_ends = alert_ends
        self.alert_choices = {"queued": 0, "dropped": 0, "bound": 0}
        self.alert_drops = []
        self.stats_misses = []

        def alert_takes(record):
            """A record is queued unless ALERT_FIFO_RECORDS earlier ones that were
            queued since the last core reset had not sent their last beat by its
            merge cycle, and then the design's stream decides. A queued record that
            the stream does not show next holds its entry to the end."""
            cycle = self.model.slot_cycle
            self.alert_fifo = [end for end in self.alert_fifo if end >= cycle]
            shown = self.alert_cursor < len(alerts) and same_alert(alerts[self.alert_cursor], record)
            if len(self.alert_fifo) < ALERT_FIFO_RECORDS:
                self.alert_choices["bound"] += 1
                taken = True
            else:
                taken = shown
                self.alert_choices["queued" if shown else "dropped"] += 1
                if not shown:
                    self.alert_drops.append((cycle, len(self.reset_cycles), list(self.alert_fifo),
                                             self.alert_cursor))
            if taken:
                end = float("inf")
                number = None
                if shown:
                    end = alert_ends[self.alert_cursor]
                    number = self.alert_cursor
                    self.alert_cursor += 1
                self.alert_fifo.append(end)
                self.alert_slots.append((cycle, len(self.reset_cycles), number))
            return taken

        def stats_takes(record):
            if not (backpressure or self.heavy_enabled):
                return True
            return take_stats(record)

        def take_stats(record):
            if self.stats_cursor < len(stats) and stats[self.stats_cursor] == record:
                self.stats_cursor += 1
                return True
            self.stats_misses.append((self.model.slot_cycle, len(self.reset_cycles), record, self.stats_cursor))
            return False

        # a round delivers a leading part of its records, as far as the design's stream shows
        def round_takes(records):
            taken = 0
            while taken < len(records) and take_stats(records[taken]):
                taken += 1
            return taken

        model.table_full_free = self.decide_table_full
        model.step_schedule = self.schedule_steps
        model.overflow_full_free = self.decide_overflow_full
        model.alert_fifo_takes = alert_takes
        model.stats_fifo_takes = stats_takes
        model.heavy_round_takes = round_takes
        model.heavy_carry_takes = take_stats
        return model

    # adds that the TABLE_FULL bounds leave free
    def plan_table_full(self):
        """Indexes the TABLE_FULL reads, the adds and the counter clears of the run."""
        self.free_decided = {"refused": 0, "accepted": 0, "undecided": 0}
        self.relocation_reads = []
        self.full_reads = [(cycle, data) for kind, cycle, addr, data, error in self.apb
                           if kind == "R" and addr == TABLE_FULL_ADDR and not error]
        self.slot_cycles = []
        self.slot_positions = []
        self.adds_before = [0]
        self.barriers = sorted(position for position, entry in enumerate(self.entries)
                               if entry[0] == "R" or (entry[0] == "A" and entry[2] == 0x01C and entry[3] & 1))
        for position, entry in enumerate(self.entries):
            add = entry[0] == "E" and entry[5][0] >> 4 == 1
            self.adds_before.append(self.adds_before[-1] + int(add))
            if entry[0] == "E":
                self.slot_cycles.append(entry[1])
                self.slot_positions.append(position)

    def decide_table_full(self, key, msg):
        """The design's outcome of an add that the bounds leave free, from the next
        TABLE_FULL read: no refusal since the model's count means accepted, and as
        many refusals as adds left before the read means refused."""
        position = self.position
        cycle = self.entries[position][1]
        read = next(((read_cycle, data) for read_cycle, data in self.full_reads
                     if read_cycle - READ_LAG >= cycle), None)
        outcome = None
        if read is not None:
            last = bisect.bisect_right(self.slot_cycles, read[0] - READ_LAG) - 1
            limit = self.slot_positions[last]
            crossing = bisect.bisect_right(self.barriers, position)
            if crossing == len(self.barriers) or self.barriers[crossing] > limit:
                refusals = read[1] - self.model.cause_counts[CAUSES["TABLE_FULL"]]
                adds = self.adds_before[limit + 1] - self.adds_before[position]
                if refusals <= 0:
                    outcome = False
                elif refusals >= adds:
                    outcome = True
        if outcome is None:
            self.free_decided["undecided"] += 1
            return False
        self.free_decided["refused" if outcome else "accepted"] += 1
        return outcome

    def report_table(self):
        model = self.model
        certain = model.table_outcomes.get("refused", 0)
        decided = self.free_decided
        free = decided["refused"] + decided["accepted"] + decided["undecided"]
        line = f"TABLE_FULL: {certain} adds refused by the bounds, {free} left free"
        if free:
            line += (f" ({decided['refused']} refused and {decided['accepted']} accepted as the TABLE_FULL "
                     f"reads show, {decided['undecided']} taken as accepted)")
        self.report.append(line)
        entries = 16 * model.sizes.buckets
        self.report.append(f"order table: up to {model.peak_orders} live orders of {entries} "
                           f"({100 * model.peak_orders / entries:.1f}%)")
        previous = (0, 0)
        fractions = []
        for cycle, moved, adds in self.relocation_reads:
            if moved < previous[0] or adds < previous[1]:
                previous = (0, 0)
            moves, added = moved - previous[0], adds - previous[1]
            fraction = moves / added if added else 0.0
            fractions.append(fraction)
            self.report.append(f"RELOCATIONS read at cycle {cycle}: {moves} for {added} adds accepted "
                               f"since the last read ({100 * fraction:.1f}%)")
            previous = (moved, adds)

        targets = stimulus_targets(self.directory)
        if "table_full" in targets:
            refused = certain + decided["refused"]
            if refused > int(targets["table_full"]):
                self.fail(f"target: {refused} adds refused with TABLE_FULL at up to {model.peak_orders} "
                          f"live orders, at most {targets['table_full']} allowed")
        if "relocating_percent" in targets:
            if not fractions:
                self.fail("target: the relocating share is not measured, no RELOCATIONS read")
            elif 100 * fractions[-1] < float(targets["relocating_percent"]):
                self.fail(f"target: {100 * fractions[-1]:.1f}% of adds relocating in the last interval, "
                          f"the test needs {targets['relocating_percent']}%")

    def start_exact(self):
        exact = ExactCounts(self.model.sizes.sketch_bits)
        exact.attach(self.model)
        self.exact.append(exact)

    def run(self):
        self.plan_table_full()
        self.heavy_enabled = False
        self.exact = []
        self.model = self.new_model()
        self.start_exact()
        self.slack = [[0] * len(PORT_COUNTERS) for _ in range(2)]
        self.write_errors = []
        self.last_command = None
        self.position = 0
        self.read_batches = {}
        self.applied_resets = set()
        self.reset_cycles = []
        self.command_slots = [(entry[1], position) for position, entry in enumerate(self.entries)
                              if entry[0] == "C"]
        self.core_resets = [entry[1] for entry in self.entries if entry[0] == "R" and entry[2] == "core"]
        self.responses = {}
        self.slot_reads = []
        self.apply_port_events(0)

        reads = 0
        for access in self.apb:
            if access[0] != "R":
                continue
            _, cycle, addr, data, error = access
            self.advance(cycle - READ_LAG, cycle)
            # a read that follows a core reset in the stimulus sees it
            for position, reads_before in self.resets.items():
                if position <= self.position and reads_before <= reads:
                    self.apply_reset(position)
            reads += 1
            pending = self.position < len(self.entries) and self.entries[self.position][0] == "E" \
                and self.entries[self.position][1] < cycle
            self.compare_read(cycle, addr, data, error, pending)
            self.read_batches.setdefault(self.position, {})[addr] = (data, error)
        self.advance(float("inf"), float("inf"))
        if len(self.entries) in self.resets:
            self.apply_reset(len(self.entries))
        self.compare_slot_reads()

        for (_, cycle, addr, data, error), model_error in zip(self.writes_logged, self.write_errors):
            if error != model_error:
                self.fail(f"APB write cycle {cycle} {register_name(addr)} <= {data:08x}: error {error}, "
                          f"model {model_error}", "write")

    def advance(self, slot_limit, write_limit):
        while self.position < len(self.entries):
            entry = self.entries[self.position]
            if entry[0] == "E" and entry[1] > slot_limit:
                break
            if entry[0] in "ACR" and entry[1] >= write_limit:
                break
            self.process(self.position, entry)
            self.position += 1
            self.apply_port_events(self.position)

    def apply_port_events(self, position):
        for port, index, uncertain in self.port_events.get(position, []):
            if uncertain:
                self.slack[port][index] += 1
            else:
                counts = self.model.port_counts[port]
                counts[index] = (counts[index] + 1) & MASK32
                if PORT_COUNTERS[index] == "FIFO_FULL":
                    self.model.raise_irq(IRQ_FIFO_OVERFLOW)

    def apply_reset(self, position):
        if position not in self.applied_resets:
            self.applied_resets.add(position)
            self.reset_cycles.append(self.entries[min(position, len(self.entries) - 1)][1])
            self.reset_core()

    def process(self, position, entry):
        if position in self.resets:
            self.apply_reset(position)
        kind = entry[0]
        self.model.slot_cycle = entry[1]
        self.model.slot_position = position
        if kind == "E":
            _, cycle, port, index, time_ns, wire, crc_ok = entry
            cut = self.cut_of_entry.get(position)
            if cut is None:
                message = Message(wire[:30] + b"\0\0")
                message.crc_ok = crc_ok
            else:
                message = Message(self.ports[port].cuts[cut].data)
                if message.crc_ok != crc_ok:
                    self.fail(f"merge.log cycle {cycle}: port {port} index {index:08x} CRC verdict "
                              f"{int(crc_ok)}, model {int(message.crc_ok)}", "crc")
            self.model.message(port, index, message, time_ns)
            self.throttle.note_slot(cycle, self.model.slot_busy)
        elif kind == "C":
            _, cycle, op, table, index, data = entry
            started = self.model.table_start
            if started is not None and started != (op, table, index, data):
                self.fail(f"merge.log cycle {cycle}: command {op} table {table} index {index:08x} differs "
                          f"from the registers written ({started[0]}, {started[1]}, {started[2]:08x})", "command")
            if started is None:
                self.fail(f"merge.log cycle {cycle}: command slot without a TBL_CTRL write", "command")
            self.model.table_start = None
            self.model.command(op, table, index, data)
            self.responses[position] = list(self.model.rdata)
            self.last_command = (op, table)
            self.throttle.note_slot(cycle, self.model.slot_busy)
        elif kind == "A":
            _, cycle, addr, data = entry
            error = self.model.apb_write(addr, data)
            self.write_errors.append(error)
            if addr == 0x008 and not error and data & 0x8:
                self.heavy_enabled = True
            if addr == 0x01C and not error and data & 1:
                self.slack = [[0] * len(PORT_COUNTERS) for _ in range(2)]

    def reset_core(self):
        self.model.reset_core()
        self.alert_fifo = []
        self.slack = [[0] * len(PORT_COUNTERS) for _ in range(2)]
        self.start_exact()

    # register reads
    def compare_read(self, cycle, addr, data, error, pending):
        model = self.model
        expected, expected_error = model.apb_read(addr)
        name = register_name(addr)
        where = f"APB read cycle {cycle} {name}"
        if pending:
            where += " (a merge slot lies within 400 cycles before the read)"
        if error != expected_error:
            self.fail(f"{where}: error {error}, model {expected_error}", "read")
            return
        if error:
            return
        if addr in FREE_COUNTERS:
            self.throttle.take_read(cycle, addr, data)
            return
        mask = MASK32
        if addr == 0x014:
            mask &= self.throttle.irq_mask()
            self.throttle.take_status(cycle, data)
            # STASH_FULL is certain only where a closed group has filled the stash
            if not (expected >> IRQ_STASH_FULL) & 1 and model.stash_full_free:
                mask &= ~(1 << IRQ_STASH_FULL)
            if any(any(port) for port in self.slack):
                mask &= ~(1 << IRQ_FIFO_OVERFLOW)
        if addr == RELOCATIONS:
            self.relocation_reads.append((cycle, data, model.adds_accepted))
            return
        if 0x500 <= addr <= 0x57C:
            port, index = divmod((addr - 0x500) // 4, 16)
            high = expected + self.slack[port][index]
            if not expected <= data <= high:
                span = f"{expected}" if high == expected else f"{expected} to {high}"
                self.fail(f"{where}: {data}, model {span}", "read")
            return
        if 0x340 <= addr <= 0x35C and self.throttle_slot_read(cycle, addr, data):
            return
        if 0x340 <= addr <= 0x35C and self.last_command is not None:
            op, table = self.last_command
            word = (addr - 0x340) // 4
            if op == 3 and table == TBL_SYMBOL:
                valid = model.rdata[0]
                if word == 1 and not (valid >> 8) & 1:
                    return
                if word == 2 and not (valid >> 9) & 1:
                    return
            if op == 3 and table == TBL_OVERFLOW:
                self.compare_overflow_read(where, word, data)
                return
            mask &= live_throttle_mask(op, table, word)
        if (data & mask) != (expected & mask):
            self.fail(f"{where}: {data:08x}, model {expected:08x}", "read")

    def throttle_slot_read(self, cycle, addr, data):
        """A throttle table read is exact at its command slot's stream time, so
        its response words are compared, after the run, with the model at the
        last command slot of the merge log before the read, however close that
        slot is to the read."""
        at = bisect.bisect_left(self.command_slots, (cycle,)) - 1
        if at < 0:
            return False
        slot_cycle, position = self.command_slots[at]
        entry = self.entries[position]
        if entry[2] != CMD_TABLE_READ or entry[3] != TBL_THROTTLE:
            return False
        if any(slot_cycle < reset <= cycle for reset in self.core_resets):
            return False
        self.slot_reads.append((cycle, addr, data, position))
        return True

    def compare_slot_reads(self):
        for cycle, addr, data, position in self.slot_reads:
            where = f"APB read cycle {cycle} {register_name(addr)}"
            slot_cycle = self.entries[position][1]
            if position not in self.responses:
                self.fail(f"{where}: the throttle read of the command slot at cycle {slot_cycle} was not modelled",
                          "read")
                continue
            word = (addr - 0x340) // 4
            expected = self.responses[position][word]
            mask = live_throttle_mask(CMD_TABLE_READ, TBL_THROTTLE, word)
            if data & mask != expected & mask:
                self.fail(f"{where}: {data:08x}, model {expected:08x} at the throttle read of the command slot at "
                          f"cycle {slot_cycle}", "read")

    def note(self, text):
        if text not in self.report:
            self.report.append(text)

    # after the run
    def check_identity(self):
        checked = False
        for values in self.read_batches.values():
            if all(addr in values and not values[addr][1] for addr in IDENTITY_ADDRS):
                messages = values[0x500][0] + values[0x540][0]
                outcomes = sum(values[0x400 + 4 * code][0] for code in range(17))
                checked = True
                if messages & MASK32 != outcomes & MASK32:
                    self.fail(f"counter identity: MESSAGES {messages} against ACCEPTED and rejects {outcomes}")
        if not checked:
            self.fail("counter identity not checked: no group of reads without slots between them covers "
                      "ACCEPTED, every reject counter and both ports' MESSAGES")
        model = self.model
        model_messages = model.port_counts[0][0] + model.port_counts[1][0]
        if model_messages != model.accepted_count + sum(model.cause_counts):
            self.fail("model counter identity does not hold")

    def check_records(self):
        self.stats_spans = [(first, end) for (first, beats), end in zip(self.dma, self.dma_ends)
                            if beats and beats[0] >> 56 in (REC_PANE, REC_HEAVY)]
        self.dma_alert_firsts = [first for first, beats in self.dma if beats and beats[0] >> 56 == REC_ALERT]
        for cycle, beats in self.dma:
            kind = beats[0] >> 56
            length = (beats[0] >> 48) & 0xFF
            lengths = {REC_ALERT: ALERT_BEATS, REC_PANE: PANE_BEATS, REC_HEAVY: HEAVY_BEATS}
            if kind not in lengths:
                self.fail(f"dma.log cycle {cycle}: unknown record type {kind:02x}", "record")
            elif length != len(beats) or length != lengths[kind]:
                self.fail(f"dma.log cycle {cycle}: record of {len(beats)} beats, header says {length}", "record")

        expected = self.alerts_after_resets()
        choices = self.alert_choices
        line = (f"alert FIFO: {choices['bound']} records met fewer than {ALERT_FIFO_RECORDS} unsent records "
                f"ahead and were queued")
        if choices["queued"] or choices["dropped"]:
            line += (f", {choices['queued'] + choices['dropped']} met a FIFO that could be full and follow the "
                     f"design, {choices['queued']} queued and {choices['dropped']} dropped")
        self.report.append(line)
        for number, (got, want) in enumerate(zip(self.dut_alerts, expected)):
            if not same_alert(got, want):
                self.fail(f"alert record {number}: {show_record(got)}\n    model:         {show_record(want)}",
                          "alert")
        if len(self.dut_alerts) != len(expected):
            self.fail(f"{len(self.dut_alerts)} alert records, model {len(expected)}")
        expected = self.model_stats
        for number, (got, want) in enumerate(zip(self.dut_stats, expected)):
            if got != want:
                self.fail(f"statistics record {number}: {show_record(got)}\n    model:              "
                          f"{show_record(want)}", "stats")
        if len(self.dut_stats) != len(expected):
            self.fail(f"{len(self.dut_stats)} statistics records, model {len(expected)}")
        heavy = sum(1 for _, beats in self.dma if beats[0] >> 56 == REC_HEAVY)
        self.report.append(f"records: {len(self.dut_alerts)} alert, {len(self.dut_stats) - heavy} pane, "
                           f"{heavy} heavy-hitter")

    def alerts_after_resets(self):
        """The model's alert records without those that a core reset took. At each
        reset the records that the stream had not sent whole are lost, and the
        first of them may be cut short. A record whose first beat was due before
        the stream's last busy run up to the reset (its event merged more than
        LATENCY_LIMIT cycles before that run or the reset) must have been sent."""
        records = self.model_alerts
        slots = self.alert_slots
        if len(slots) != len(records):
            self.fail(f"{len(records)} alert records in the model, {len(slots)} seen by the checker")
            return records
        spans = [(first, end) for (first, _), end in zip(self.dma, self.dma_ends)]
        spans += [(first, cycle) for first, cycle, _ in self.dma_cut]
        spans.sort(key=lambda span: span[1], reverse=True)
        cuts = {}
        for first, cycle, beats in self.dma_cut:
            epoch = bisect.bisect_right(self.reset_cycles, cycle) - 1
            if epoch < 0 or epoch in cuts:
                self.fail(f"dma.log: record from cycle {first} cut at cycle {cycle} by no core reset of its own")
                continue
            cuts[epoch] = (first, beats)

        lost = set()
        for epoch, reset in enumerate(self.reset_cycles):
            members = [number for number, slot in enumerate(slots) if slot[1] == epoch]
            tail = []
            for number in reversed(members):
                if slots[number][2] is not None:
                    break
                tail.insert(0, number)
            for number in members:
                dut = slots[number][2]
                if dut is not None and self.dut_alert_ends[dut] > reset:
                    self.fail(f"alert record {dut} of an event before the core reset at cycle {reset} "
                              f"ends at cycle {self.dut_alert_ends[dut]}, after it", "reset")

            # the stream's busy run that the reset met
            start = reset
            for first, end in spans:
                if first >= start:
                    continue
                if end + 1 < start:
                    break
                start = first
            oldest = start - LATENCY_LIMIT
            for number in tail:
                lost.add(number)
                merged = slots[number][0]
                if merged < oldest:
                    self.fail(f"alert record of the event merged at cycle {merged} is missing, {reset - merged} "
                              f"cycles before the core reset at cycle {reset}, though the stream was idle at "
                              f"cycle {start - 1}", "reset")

            cut = cuts.get(epoch)
            shown = ""
            if cut is not None:
                first, beats = cut
                want = records[tail[0]] if tail else None
                if beats and beats[0] >> 56 != REC_ALERT:
                    self.check_cut_statistics(epoch, reset, beats)
                    shown = f", a statistics record cut after {len(beats)} beats"
                    cut = None
                elif want is None or not all(got == want[i] for i, got in enumerate(beats) if i != DETECTION_BEAT):
                    self.fail(f"dma.log: the record cut by the core reset at cycle {reset} after {len(beats)} "
                              f"beats is no leading part of an alert record lost at the reset: "
                              f"{show_record(beats)}", "reset")
                if cut is not None:
                    shown = f", the first cut after {len(beats)} beats"
            if tail:
                ages = [reset - slots[number][0] for number in tail]
                plural = "s" if len(tail) > 1 else ""
                self.report.append(f"core reset at cycle {reset}: {len(tail)} alert record{plural} lost{shown}, "
                                   f"from events merged {min(ages)} to {max(ages)} cycles before it, the stream "
                                   f"busy from cycle {start}")
        return [record for number, record in enumerate(records) if number not in lost]

    def check_cut_statistics(self, epoch, reset, beats):
        """A statistics record cut by a core reset is a leading part of one that
        the stream had not shown when the reset came."""
        shown = sum(1 for first, _ in self.stats_spans if bisect.bisect_right(self.reset_cycles, first) <= epoch)
        lost = [record for _, missed_epoch, record, cursor in self.stats_misses
                if missed_epoch == epoch and cursor >= shown]
        if not any(leading_part(beats, record) for record in lost):
            self.fail(f"dma.log: the statistics record cut by the core reset at cycle {reset} after {len(beats)} "
                      f"beats is no leading part of a statistics record lost at the reset: {show_record(beats)}",
                      "reset")

    def queue_latency(self):
        """The fixed latency from the merge to the first beat of an alert record
        on an idle stream, from the records that met one, or None."""
        merged = {number: cycle for cycle, _, number in self.alert_slots if number is not None}
        kinds = [beats[0] >> 56 if beats else None for _, beats in self.dma]
        stream = []
        alert_number = 0
        for ((first, _), end), kind in zip(zip(self.dma, self.dma_ends), kinds):
            stream.append((first, end, merged.get(alert_number) if kind == REC_ALERT else None))
            alert_number += kind == REC_ALERT
        stream += [(first, cycle, None) for first, cycle, _ in self.dma_cut]
        stream.sort()
        latencies = idle_latencies(stream)
        if not latencies:
            return None
        if len(set(latencies)) > 1:
            self.fail(f"alert records that began on an idle stream took {min(latencies)} to {max(latencies)} "
                      f"cycles from the merge to their first beat, where the pipeline's latency is fixed", "queue")
        return min(latencies)

    def check_queues(self):
        """Each alert record is queued a fixed latency after its merge cycle, two
        cycles before its first beat could be on an idle stream, and may be
        dropped only when ALERT_FIFO_RECORDS records queued ahead of it still
        hold their entries in that cycle. From the cycle after it is queued, no
        statistics record may start ahead of it. A pane record may be dropped
        only when STATS_FIFO_RECORDS statistics records ahead of it had not sent
        their last beat at its merge cycle. A record not shown before a core
        reset may have been lost at the reset and is not held to these rules."""
        latency = self.queue_latency()
        lead = 0 if latency is None else latency - ALERT_QUEUE_LEAD
        resets = len(self.reset_cycles)
        shown_alerts = [(epoch, number) for _, epoch, number in self.alert_slots if number is not None]

        dropped = {"full": 0, "reset": 0}
        for cycle, epoch, ahead, cursor in self.alert_drops:
            queued = cycle + lead
            held = entries_held(ahead, queued)
            if held >= ALERT_FIFO_RECORDS:
                dropped["full"] += 1
            elif epoch < resets and not any(e == epoch and n >= cursor for e, n in shown_alerts):
                dropped["reset"] += 1
            else:
                self.fail(f"alert record of the event merged at cycle {cycle} dropped, where at its queue cycle "
                          f"{queued} only {held} records held entries of the alert FIFO's {ALERT_FIFO_RECORDS}",
                          "queue")

        passed = 0
        waited = 0
        if latency is not None:
            starts = [first for first, _ in self.stats_spans]
            for cycle, _, number in self.alert_slots:
                if number is None:
                    continue
                first = self.dma_alert_firsts[number]
                waiting = cycle + lead + 1
                ahead = statistics_passing(starts, waiting, first)
                waited += 1
                passed += len(ahead)
                if ahead:
                    self.fail(f"alert record {number}, waiting from cycle {waiting}, follows a statistics record "
                              f"that began at cycle {ahead[0]}", "queue")

        stats_epochs = [bisect.bisect_right(self.reset_cycles, first) for first, _ in self.stats_spans]
        panes = {"full": 0, "reset": 0}
        for cycle, epoch, record, cursor in self.stats_misses:
            if record[0] >> 56 != REC_PANE:
                continue
            later = any(e == epoch for e in stats_epochs[cursor:])
            ahead = [end for (_, end), e in zip(self.stats_spans[:cursor], stats_epochs) if e == epoch]
            held = entries_held(ahead, cycle)
            if held >= STATS_FIFO_RECORDS:
                panes["full"] += 1
            elif epoch < resets and not later:
                panes["reset"] += 1
            else:
                self.fail(f"pane record {record[0] & MASK32:x} of the slot merged at cycle {cycle} dropped, where "
                          f"only {held} statistics records ahead of it had not sent their last beat, of "
                          f"{STATS_FIFO_RECORDS} entries", "queue")

        if latency is None:
            line = "alert queue: no alert record began on an idle stream, so each is held from its merge cycle"
        else:
            line = (f"alert queue: {latency} cycles from the merge to the first beat on an idle stream, records "
                    f"queued {lead} cycles after their merge, {waited} held to the alert-first rule, "
                    f"{passed} passed by a statistics record")
        line += (f", {dropped['full']} dropped on a full FIFO, {dropped['reset']} not shown before a core reset, "
                 f"{panes['full']} pane records dropped on a full statistics FIFO, {panes['reset']} not shown "
                 f"before a core reset")
        self.report.append(line)

    def check_latency(self):
        """Every latency line belongs to an alert record and meets the limit.

        The testbench writes no line for an alert that met a fully stalled DMA
        sink, so a record may go without one only when the test applies
        backpressure. An alert behind more than 3 queued alerts is not held to
        the limit; the records that started after its message arrived count as
        queued ahead of it.
        """
        alerts = [(cycle, beats) for cycle, beats in self.dma if beats[0] >> 56 == REC_ALERT]
        matched = [None] * len(alerts)
        for session, seq, cycles in self.latency:
            number = next((i for i, (_, beats) in enumerate(alerts) if matched[i] is None
                           and beats[1] >> 56 == session and beats[1] & MASK32 == seq), None)
            if number is None:
                self.fail(f"latency line for session {session} sequence {seq} matches no alert record",
                          "latency")
                continue
            matched[number] = cycles
        missing = matched.count(None)
        if missing and not self.stimulus.dma_backpressure:
            self.fail(f"{missing} alert records have no latency line")
        worst = 0
        worst_pattern = None
        worst_momentum = None
        exempt = 0
        measured = 0
        for number, ((cycle, beats), cycles) in enumerate(zip(alerts, matched)):
            if cycles is None:
                continue
            arrival = cycle - cycles
            ahead = sum(1 for earlier, _ in alerts[:number] if earlier > arrival)
            if ahead > LATENCY_QUEUE:
                exempt += 1
                continue
            measured += 1
            worst = max(worst, cycles)
            if (beats[0] >> 40) & PATTERN_MASK:
                worst_pattern = max(worst_pattern or 0, cycles)
            if (beats[0] >> 40) & MOMENTUM_MASK:
                worst_momentum = max(worst_momentum or 0, cycles)
            if cycles > LATENCY_LIMIT:
                self.fail(f"alert for session {beats[1] >> 56} sequence {beats[1] & MASK32}: latency "
                          f"{cycles} cycles, limit {LATENCY_LIMIT}", "latency")
        if alerts:
            line = f"alert latency: worst {worst} cycles over {measured} alerts"
            if exempt:
                line += f", {exempt} behind more than {LATENCY_QUEUE} queued alerts not held to the limit"
            if missing:
                line += f", {missing} without a latency line after a fully stalled DMA stream"
            self.report.append(line)
        if worst_pattern is not None:
            self.report.append(f"pattern alert latency: worst {worst_pattern} cycles")
        if worst_momentum is not None:
            self.report.append(f"momentum alert latency: worst {worst_momentum} cycles")

    def check_pattern(self):
        """Targets of the pattern scenarios, against the model's own outcome, so that a
        scenario that no longer provokes what it was written for fails."""
        targets = stimulus_targets(self.directory)
        raised = [(record[0] >> 40) & PATTERN_MASK for record in self.model_alerts]
        pattern = sum(1 for mask in raised if mask)
        if pattern or any(name.startswith("pattern") for name in targets):
            spoof = sum(1 for mask in raised if mask & 0x20)
            self.report.append(f"pattern alerts: {pattern} ({spoof} spoof, {pattern - spoof} layer only)")
        if "pattern_alerts" in targets and pattern != int(targets["pattern_alerts"]):
            self.fail(f"target: {pattern} pattern alerts in the model, the test is built for "
                      f"{targets['pattern_alerts']}")
        if "pattern_alerts_min" in targets and pattern < int(targets["pattern_alerts_min"]):
            self.fail(f"target: {pattern} pattern alerts in the model, the test needs at least "
                      f"{targets['pattern_alerts_min']}")
        momentum = sum(1 for record in self.model_alerts if (record[0] >> 40) & MOMENTUM_MASK)
        if momentum or any(name.startswith("momentum") for name in targets):
            self.report.append(f"momentum alerts: {momentum}")
        if "momentum_alerts" in targets and momentum != int(targets["momentum_alerts"]):
            self.fail(f"target: {momentum} momentum alerts in the model, the test is built for "
                      f"{targets['momentum_alerts']}")
        if "momentum_alerts_min" in targets and momentum < int(targets["momentum_alerts_min"]):
            self.fail(f"target: {momentum} momentum alerts in the model, the test needs at least "
                      f"{targets['momentum_alerts_min']}")

        # momentum_pair_P_S_U: alert records of one episode direction
        for name, value in targets.items():
            if not name.startswith("momentum_pair_"):
                continue
            try:
                participant, symbol, direction = (int(word) for word in name.split("_")[2:])
            except ValueError:
                self.fail(f"target: {name} does not name a participant, symbol and direction")
                continue
            count = sum(1 for record in self.model_alerts if (record[0] >> 40) & MOMENTUM_MASK
                        and (record[0] >> 16) & 0xFFFF == participant and record[0] & 0xFFFF == symbol
                        and (record[11] >> 40) & 1 == direction)
            if count != int(value):
                self.fail(f"target: {count} momentum alerts of participant {participant} symbol {symbol} "
                          f"direction {direction} in the model, the test is built for {value}")

        for name, value in targets.items():
            if not name.startswith("counter_"):
                if name not in TARGETS | THROTTLE_TARGETS and not name.startswith("momentum_pair_"):
                    self.fail(f"target: {name} is not a target the checker knows")
                continue
            counter = name[len("counter_"):]
            if counter not in self.model.counters:
                self.fail(f"target: no counter {counter}")
            elif self.model.counters[counter] < int(value):
                self.fail(f"target: {counter} is {self.model.counters[counter]} in the model, the test "
                          f"needs at least {value}")

    def check_resync_wait(self):
        """Cycles from a symbol resynchronization's TBL_CTRL write to the first live
        TBL_STATUS read that shows it done, for each one followed by live reads before
        the next command. The first gives the command's own latency, and every later
        one may exceed it by at most the target's idle slots, because the script
        sends no message meanwhile."""
        bound = stimulus_targets(self.directory).get("resync_wait_bound")
        if bound is None:
            return
        reads = self.live_reads or []
        commands = [entry for entry in self.entries if entry[0] == "A" and entry[2] == 0x300]
        waits = []
        for number, entry in enumerate(commands):
            if entry[3] & 0xFF != SYMBOL_RESYNC_START:
                continue
            end = commands[number + 1][1] if number + 1 < len(commands) else float("inf")
            watched = [read for read in reads if entry[1] < read[0] < end and read[2] == 0x320]
            if not watched:
                continue
            done = next((read[1] for read in watched if read[3] & 3 == 2), None)
            if done is None:
                self.fail(f"symbol resynchronization written at cycle {entry[1]} is not seen done by "
                          f"the {len(watched)} live reads after it")
                return
            waits.append(done - entry[1])
        if len(waits) < 2:
            self.fail(f"resync_wait_bound needs two watched symbol resynchronizations, the log has "
                      f"{len(waits)}")
            return
        self.report.append(f"symbol resynchronization done after {', '.join(map(str, waits))} cycles; "
                           f"the first is the command's own latency, the bound {waits[0]} + {bound}")
        for number, wait in enumerate(waits[1:], 2):
            if wait > waits[0] + int(bound):
                self.fail(f"symbol resynchronization {number} done {wait} cycles after its write, "
                          f"bound {waits[0]} + {bound}")

    def check_sketch(self):
        for number, exact in enumerate(self.exact):
            problems, report = exact.check()
            for problem in problems:
                self.fail(problem, "sketch")
            if len(self.exact) > 1:
                report = [f"{line} (from core reset {number})" if number else f"{line} (before the first core reset)"
                          for line in report]
            self.report.extend(report)

    # window placement
    def book_busy(self):
        """Merge cycles that may carry a book operation: every message and
        command slot, and the slot after a replace."""
        if not hasattr(self, "busy_cycles"):
            busy = set()
            for entry in self.entries:
                if entry[0] in "EC":
                    busy.add(entry[1])
                if entry[0] == "E" and entry[5][0] >> 4 == 4:
                    busy.add(entry[1] + 1)
            self.busy_cycles = busy
        return self.busy_cycles

    def schedule_steps(self, cycle, steps):
        """Cycle by which a move of so many steps has run when the operation that
        started it left the merge at cycle: each step in the first free slot at
        least 8 cycles after the one before."""
        jumps, end = self.step_jumps(steps)
        done = 0
        level = 0
        while done < steps and cycle < end:
            if steps >> level & 1:
                cycle = int(jumps[level][cycle])
                done += 1 << level
            level += 1
        # past the last busy slot every step takes STEP_CYCLES
        return cycle + STEP_CYCLES * (steps - done)

    def step_jumps(self, steps):
        """Tables of where 1, 2, 4 ... steps from each cycle before the last busy
        slot end, grown to cover a move of so many steps."""
        if not hasattr(self, "jump_tables"):
            busy = self.book_busy()
            end = max(busy) + 1 if busy else 0
            taken = np.zeros(end + STEP_CYCLES + 1, dtype=bool)
            taken[list(busy)] = True
            cycles = np.arange(taken.size, dtype=np.int64)
            free = np.where(taken, taken.size, cycles)
            next_free = np.minimum.accumulate(free[::-1])[::-1]
            self.jump_tables = ([next_free[STEP_CYCLES:STEP_CYCLES + end]], end)
        jumps, end = self.jump_tables
        while end and steps >> len(jumps):
            half = jumps[-1]
            inside = half < end
            span = STEP_CYCLES << (len(jumps) - 1)
            jumps.append(np.where(inside, half[np.minimum(half, end - 1)], half + span))
        return self.jump_tables

    def decide_overflow_full(self, symbol, side, price):
        """The design's outcome of an add that the window's timing leaves free,
        from the next OVERFLOW_FULL read: no new count means placed, and as many
        as the adds and replaces before the read means refused."""
        if not hasattr(self, "overflow_reads"):
            self.overflow_reads = [(cycle, data) for kind, cycle, addr, data, error in self.apb
                                   if kind == "R" and addr == OVERFLOW_FULL_ADDR and not error]
        position = self.position
        cycle = self.entries[position][1]
        read = next(((read_cycle, data) for read_cycle, data in self.overflow_reads
                     if read_cycle - READ_LAG >= cycle), None)
        if read is None:
            return None
        adds = 0
        for index in range(position, len(self.entries)):
            entry = self.entries[index]
            if entry[0] == "E" and entry[1] > read[0] - READ_LAG:
                break
            if entry[0] == "R" or (entry[0] == "A" and entry[2] == 0x01C):
                return None
            if entry[0] == "E" and entry[5][0] >> 4 in (1, 4):
                adds += 1
        refusals = read[1] - self.model.counters["OVERFLOW_FULL"]
        if refusals <= 0:
            return False
        if refusals >= adds:
            return True
        return None

    def compare_overflow_read(self, where, word, data):
        """An overflow read of a window whose place is fixed is exact; one whose
        place the timing leaves open is followed through the anchors that match."""
        choices = self.model.overflow_read_choices
        expected = self.model.rdata[word]
        if choices is None:
            valid = self.model.rdata[2] & 1
            # an empty entry holds whatever the row last held there
            if (word < 2 and not valid) or data == expected:
                return
            self.fail(f"{where}: {data:08x}, model {expected:08x}", "read")
            return
        side, responses = choices
        matching = {anchor: value for anchor, value in responses.items()
                    if (value >> (32 * word)) & MASK32 == data or (word < 2 and not (value >> 64) & 1)}
        if not matching:
            self.fail(f"{where}: {data:08x}, no anchor the window can have gives it", "read")
            return
        self.model.overflow_read_choices = (side, matching)
        if word == 3:
            side.rest = [(anchor, anchor) for anchor in sorted(matching)]
            side.moving = []
            side.finals = set()
            self.note("an overflow read met a window whose place the timing leaves open; "
                      "the model follows the anchor read")

    def report_window(self):
        tally = self.model.__dict__.get("overflow_free")
        if not tally:
            return
        self.report.append(f"OVERFLOW_FULL: {tally['refused']} refused and {tally['placed']} placed of the "
                           f"adds that the window's timing leaves free, as the OVERFLOW_FULL reads show")
        if tally["undecided"]:
            self.fail(f"{tally['undecided']} adds that the window's timing leaves free are not decided by "
                      f"an OVERFLOW_FULL read")

    # reads made while traffic runs
    def watch_live(self):
        """Keeps the register view before every merge-log entry when the script
        has live reads, because such a read may see any state of the last
        READ_LAG cycles."""
        self.live_reads = None
        with open(self.path("stim.txt")) as handle:
            wanted = [int(line.split()[1], 16) for line in handle if line.startswith("APBL ")]
        if not wanted:
            return
        self.live_reads, self.live_summary = parse_live(self.path("apb_live.log"))
        if [read[2] for read in self.live_reads] != wanted:
            raise LogError(f"apb_live.log has {len(self.live_reads)} reads, stim.txt {len(wanted)} APBL lines")
        self.live_addrs = sorted(set(wanted) | {0x014, 0x018})
        self.live_views = []
        process = self.process

        def watched(position, entry):
            self.live_views.append(self.live_view())
            process(position, entry)

        self.process = watched

    def live_view(self):
        return {addr: self.model.apb_read(addr) for addr in self.live_addrs}

    def check_live(self):
        if self.live_reads is None:
            return
        views = self.live_views + [self.live_view()]
        cycles = [entry[1] for entry in self.entries]
        written = {}
        for position, entry in enumerate(self.entries):
            if entry[0] == "A":
                written.setdefault(entry[2], []).append((entry[1], position, entry[3]))

        def last_write(addrs, cycle):
            """Position after the latest write to one of addrs before cycle, its cycle and data."""
            best = (0, -1, 0)
            for addr in addrs:
                entries = written.get(addr, [])
                at = bisect.bisect_left(entries, (cycle,)) - 1
                if at >= 0 and entries[at][1] + 1 > best[0]:
                    best = (entries[at][1] + 1, entries[at][0], entries[at][2])
            return best

        checked = ranged = unchecked = 0
        last_value = {}
        done_after = None
        for setup, done, addr, data, error, irq in self.live_reads:
            where = f"APB live read cycle {done} {register_name(addr)}"
            last = bisect.bisect_left(cycles, done)
            first = bisect.bisect_left(cycles, done - READ_LAG)
            expected, expected_error = views[last][addr]
            if error != expected_error:
                self.fail(f"{where}: error {error}, model {expected_error}", "live")
                continue
            command_at, _, command = last_write((0x300,), done)
            if addr == 0x320 and data & 3 == 2:
                done_after = command_at
            if 0x340 <= addr <= 0x35C:
                # the response is defined once the command is seen done
                if done_after == command_at and command & 7 in (1, 2, 3, 4, 5, 6, 7) and not error:
                    checked += 1
                    word = (addr - 0x340) // 4
                    mask = live_throttle_mask(command & 7, (command >> 4) & 0xF, word)
                    if data & mask != expected & mask:
                        self.fail(f"{where}: {data:08x} after the command was seen done, model {expected:08x}",
                                  "live")
                else:
                    unchecked += 1
                continue
            if error:
                checked += 1
                continue
            for mask, resets in live_fields(addr, self.throttle.irq_mask()):
                if resets is None:
                    if data & mask != expected & mask:
                        self.fail(f"{where}: {data & mask:08x} under mask {mask:08x}, model {expected & mask:08x}",
                                  "live")
                    continue
                start = max(first, last_write(resets, done)[0])
                values = [views[position][addr][0] & mask for position in range(start, last + 1)]
                if 0x500 <= addr <= 0x57C:
                    # the core counts a message as it reads it, a few cycles before the merge
                    port, index = divmod((addr - 0x500) // 4, 16)
                    ahead = bisect.bisect_left(cycles, done + PORT_COUNT_LEAD)
                    values += [views[position][addr][0] for position in range(last + 1, ahead + 1)]
                    low, high = min(values), max(values) + self.slack[port][index]
                    if not low <= data <= high:
                        self.fail(f"{where}: {data}, model {low} to {high} from {READ_LAG} cycles before "
                                  f"to {PORT_COUNT_LEAD} after", "live")
                elif data & mask not in values:
                    shown = sorted(set(values))
                    shown = " ".join(f"{value:08x}" for value in shown) if len(shown) < 5 \
                        else f"{shown[0]:08x} to {shown[-1]:08x}"
                    self.fail(f"{where}: {data & mask:08x} under mask {mask:08x}, model {shown} "
                              f"since cycle {cycles[start - 1] if start else 0}", "live")
                if len(set(values)) > 1:
                    ranged += 1
            if 0x400 <= addr <= 0x57C:
                cleared = last_write((0x01C,), done)[0]
                before, since = last_value.get(addr, (0, cleared))
                if since == cleared and data < before:
                    self.fail(f"{where}: {data} is below the {before} read before", "live")
                last_value[addr] = (data, cleared)
            checked += 1

            # the interrupt output, once the last enable or status write has had time to reach it
            _, write_cycle, _ = last_write((0x014, 0x018), done)
            if done - write_cycle >= 4:
                start = max(first, last_write((0x014, 0x018), done)[0])
                irq_mask = self.throttle.irq_mask()
                levels = {int(views[position][0x014][0] & views[position][0x018][0] & irq_mask != 0)
                          for position in range(start, last + 1)}
                if any(views[position][0x018][0] & ~irq_mask for position in range(start, last + 1)):
                    levels |= {0, 1}
                if irq not in levels:
                    self.fail(f"{where}: irq_o {irq}, model {' or '.join(map(str, sorted(levels)))}", "live")

        transfers, back_to_back, waits, held = self.live_summary
        needed = int(stimulus_targets(self.directory).get("back_to_back", 1))
        if back_to_back < needed:
            self.fail(f"{back_to_back} APB transfers started right after the one before, the test needs {needed}")
        if waits and not self.stimulus.events:
            self.fail(f"{waits} APB wait cycles where no reset was made, and the specification allows none")
        self.note(f"APB: {transfers} transfers, {back_to_back} back to back, {waits} wait cycles, "
                  f"pslverr high outside a completing access in {held} cycles")
        self.note(f"APB live reads: {checked} checked ({ranged} against more than one model state), "
                  f"{unchecked} TBL_RDATA reads before the command was seen done or after a write command")

    def check(self):
        try:
            self.load()
            self.place_resets()
            self.time_frames()
            self.read_port_resets()
            for port in (0, 1):
                ingest.lose_counts_at_port_resets(self.stimulus.sends, port, self.port_resets[port],
                                                  self.core_reset_times)
            self.align()
            self.watch_live()
            self.run()
        except (LogError, ThrottleLogError, ingest.FrameFileError, ingest.StimError, OSError) as error:
            self.fail(str(error))
            return
        self.model_alerts = self.model.alerts
        self.model_stats = self.model.stats
        self.check_identity()
        self.check_ready()
        self.check_records()
        self.check_queues()
        self.check_latency()
        self.check_pattern()
        self.check_sketch()
        self.check_live()
        self.check_resync_wait()
        self.throttle.check()
        self.report_table()
        self.report_window()


def parse_live(path):
    """Reads made while traffic runs (R lines) and the transfer counts (S line)."""
    reads = []
    summary = None
    name = os.path.basename(path)
    for number, parts in read_lines(path):
        where = f"{name}:{number}"
        try:
            if parts[0] == "R" and len(parts) == 7 and parts[5] in ("0", "1") and parts[6] in ("0", "1"):
                reads.append((hex_field(parts[1], 16, where), hex_field(parts[2], 16, where),
                              hex_field(parts[3], 3, where), hex_field(parts[4], 8, where),
                              int(parts[5]), int(parts[6])))
            elif parts[0] == "S" and len(parts) == 5:
                summary = tuple(int(part) for part in parts[1:])
            else:
                raise ValueError
        except (ValueError, IndexError):
            raise LogError(f"{where}: cannot parse '{' '.join(parts)}'") from None
    if summary is None:
        raise LogError(f"{name} has no transfer counts")
    return reads, summary


def live_fields(addr, irq_mask=MASK32):
    """Fields of a register read during traffic, each with the writes after
    which its value is certain, or None where only writes change it."""
    if addr == 0x00C:
        return [(0x1, None), (0x2, (0x010,)), (0x4, (0x300,))]
    if addr == 0x320:
        return [(0x3, (0x300,))]
    if addr == 0x014:
        return [(MASK32 & irq_mask, (0x014,))]
    if 0x200 <= addr <= ACTIVE_LAST:
        return [(MASK32, (0x010,))]
    if addr in FREE_COUNTERS:
        # counted from the throttle stream, which the views do not hold
        return []
    if 0x400 <= addr <= EVENT_COUNTERS_LAST or 0x500 <= addr <= 0x57C:
        return [(MASK32, (0x01C,))]
    return [(MASK32, None)]


def stimulus_targets(directory):
    """Targets that the generator names in gen.log, one 'target NAME VALUE' line each."""
    path = os.path.join(directory, "gen.log")
    targets = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                words = line.split()
                if len(words) == 3 and words[0] == "target":
                    targets[words[1]] = words[2]
    return targets


def stimulus_build(directory):
    """The build named on the first line of the generator's gen.log, or full."""
    path = os.path.join(directory, "gen.log")
    if os.path.exists(path):
        with open(path) as handle:
            words = handle.readline().split()
        if len(words) >= 4 and words[2] == "build" and words[3] in ("full", "reduced"):
            return words[3]
    return "full"


def main():
    parser = argparse.ArgumentParser(description="Check a top-level test against the reference model.")
    parser.add_argument("directory")
    parser.add_argument("--build", choices=("full", "reduced"))
    args = parser.parse_args()
    checker = Checker(args.directory, args.build or stimulus_build(args.directory))
    checker.check()
    name = os.path.basename(os.path.normpath(args.directory))
    for line in checker.report:
        print(line)
    for group, count in checker.listed.items():
        if count > MAX_LISTED:
            checker.problems.append(f"{count - MAX_LISTED} more problems of the kind '{group}' not listed")
    if checker.problems:
        for problem in checker.problems:
            print(f"FAIL {name}: {problem}")
        print(f"FAIL {name}")
        return 1
    print(f"PASS {name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
