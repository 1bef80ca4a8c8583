import bisect
import os

from vq_model import (
    CMD_TABLE_READ, IRQ_THR_DEFERRED, MASK32, TBL_THROTTLE, THR_CAPS, THR_ENDED, THR_KIND_NAMES, THR_RAISE,
    THR_REFRESH, THR_RELEASE, THR_RELEASE_ALL, THR_RESEND, THR_SEQ_MASK, THR_SET,
)

# a slot at the merge to the beat of its command, while the gateway takes every beat
THR_PATH = 120
FIFO_DEPTH = 16
MAX_SHOWN = 8
COUNT_SLACK = 4
RELEASES_ADDR, DEFERRED_ADDR, TAKEN_ADDR = 0x4B8, 0x4C0, 0x4C4
FREE_COUNTERS = (RELEASES_ADDR, DEFERRED_ADDR, TAKEN_ADDR)
STEADY = "steady"
LEVEL_KINDS = (THR_RAISE, THR_SET)
THROTTLE_TARGETS = {"throttle_raises_min", "throttle_level3_min", "throttle_ends_min", "throttle_sets_min",
                    "throttle_deferred_min", "throttle_raises_max", "throttle_unraised"}


class ThrottleLogError(Exception):
    pass


class Beat:
    __slots__ = ("cycle", "data", "code", "level", "classes", "participant", "seq", "caps")

    def __init__(self, cycle, data):
        self.cycle = cycle
        self.data = data
        self.code = data >> 60
        self.level = (data >> 56) & 3
        self.classes = (data >> 48) & 0xFF
        self.participant = (data >> 16) & 0xFFFF
        self.seq = data & THR_SEQ_MASK
        self.caps = ((data >> 44) & 0x3FFF, (data >> 30) & 0x3FFF, (data >> 16) & 0x3FFF)

    def reserved(self):
        if self.code == THR_CAPS:
            return self.data & (3 << 58)
        return self.data & ((3 << 58) | (0xFFFF << 32))

    def __str__(self):
        kind = THR_KIND_NAMES.get(self.code, f"code {self.code}")
        if self.code == THR_CAPS:
            return f"caps {self.caps} (sequence {self.seq}, cycle {self.cycle})"
        return (f"{kind} participant {self.participant} level {self.level} classes {self.classes:02x} "
                f"(sequence {self.seq}, cycle {self.cycle})")


def parse_throttle(path):
    """The gateway mode of the header and the beats taken, in order."""
    if not os.path.exists(path):
        raise ThrottleLogError(f"missing {os.path.basename(path)}")
    name = os.path.basename(path)
    mode = None
    beats = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            parts = line.split()
            if not parts:
                continue
            where = f"{name}:{number}"
            if parts[0] == "#":
                if len(parts) >= 3 and parts[1] == "gateway" and mode is None:
                    mode = parts[2]
                    continue
                raise ThrottleLogError(f"{where}: cannot parse '{line.strip()}'")
            try:
                if len(parts) != 2 or len(parts[1]) != 16:
                    raise ValueError
                beats.append(Beat(int(parts[0], 16), int(parts[1], 16)))
            except ValueError:
                raise ThrottleLogError(f"{where}: cannot parse '{line.strip()}'") from None
    if mode is None:
        raise ThrottleLogError(f"{name} names no gateway mode ('# gateway MODE')")
    return mode, beats


def parse_arrivals(path):
    """Core cycle of each message's last byte at its MAC, by its merge cycle."""
    arrivals = {}
    if not os.path.exists(path):
        return None
    name = os.path.basename(path)
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            parts = line.split()
            if not parts:
                continue
            try:
                if len(parts) != 2:
                    raise ValueError
                arrivals[int(parts[0], 16)] = int(parts[1], 16)
            except ValueError:
                raise ThrottleLogError(f"{name}:{number}: cannot parse '{line.strip()}'") from None
    return arrivals


def live_throttle_mask(op, table, word):
    """The deferred bit of a throttle table read is not exact."""
    if op == CMD_TABLE_READ and table == TBL_THROTTLE and word == 0:
        return MASK32 & ~0x4
    return MASK32


def nth_free(busy, start, count):
    """Cycle of the count-th free slot from start on, busy the sorted cycles of slots that are not free."""
    end = start + count - 1
    while True:
        taken = bisect.bisect_right(busy, end) - bisect.bisect_left(busy, start)
        following = start + count - 1 + taken
        if following == end:
            return end
        end = following


def count_free(busy, first, last):
    if last < first:
        return 0
    return last - first + 1 - (bisect.bisect_right(busy, last) - bisect.bisect_left(busy, first))


class Segment:
    """One participant's model items and commands between two release-alls."""
    __slots__ = ("items", "beats", "end_cycle", "last", "reset")

    def __init__(self):
        self.items = []
        self.beats = []
        self.end_cycle = None
        self.last = False
        self.reset = False


class ThrottleChecker:
    def __init__(self, owner):
        self.owner = owner
        self.mode, self.beats = parse_throttle(owner.path("throttle.log"))
        self.steady = self.mode == STEADY
        self.arrivals = parse_arrivals(owner.path("arrival.log"))
        self.busy_min = []
        self.busy_max = []
        self.reads = []
        self.status_reads = []
        self.bounds = {}
        self.matched = []
        self.released = []
        self.deferred = []
        self.optional = []

    def fail(self, message, group="throttle"):
        self.owner.fail(message, group)

    # during the model run
    def note_slot(self, cycle, busy):
        """Keeps the slots that are not free. A slot that the specification may
        leave to the sweep counts as busy for the pass bounds and free for the
        release-all wait, which are the lenient sides of each."""
        if busy is None:
            return
        self.busy_min.append(cycle)
        if busy != "maybe":
            self.busy_max.append(cycle)

    def take_read(self, cycle, addr, data):
        self.reads.append((cycle, addr, data))

    def take_status(self, cycle, data):
        if not self.steady:
            self.status_reads.append((cycle, data))

    def irq_mask(self):
        """The THR_DEFERRED status bit is exact only while the gateway takes every beat."""
        return MASK32 if self.steady else MASK32 & ~(1 << IRQ_THR_DEFERRED)

    # helpers
    def bound(self, item):
        """Cycle of the last free slot of one sweep pass from the first free slot of the item on."""
        key = id(item)
        if key not in self.bounds:
            self.bounds[key] = nth_free(self.busy_min, item.cycle, self.passes)
        return self.bounds[key]

    def epochs(self):
        """The beats of each core reset epoch, split at the resets of the merge log."""
        entries = self.owner.entries
        edges = []
        for position in self.owner.reset_order:
            if position < len(entries) and entries[position][0] == "R":
                edges.append((entries[position][1], True))
            else:
                edges.append((entries[position - 1][1] if position else 0, False))
        groups = []
        start = 0
        for cycle, exact in edges:
            stop = start
            while stop < len(self.beats):
                beat = self.beats[stop]
                if beat.cycle > cycle and (exact or (beat.code == THR_RELEASE_ALL and beat.seq == 0)):
                    break
                stop += 1
            groups.append(self.beats[start:stop])
            start = stop
        groups.append(self.beats[start:])
        return groups, [cycle for cycle, _ in edges]

    # after the model run
    def check(self):
        owner = self.owner
        model = owner.model
        self.passes = model.sizes.participants
        self.participants = model.sizes.participants
        groups, resets = self.epochs()
        items = [[] for _ in groups]
        for item in model.throttle_log:
            if item.epoch < len(items):
                items[item.epoch].append(item)
        slots = [entry[1] for entry in owner.entries if entry[0] in "EC"]
        ends = [entry[1] for entry in owner.entries] + [beat.cycle for beat in self.beats]
        ends += [access[1] for access in owner.apb]
        self.test_end = max(ends) if ends else 0
        for number, (beats, epoch_items) in enumerate(zip(groups, items)):
            final = number == len(groups) - 1
            end = self.test_end if final else resets[number]
            start = resets[number - 1] if number else -1
            traffic = any(start < cycle <= end for cycle in slots)
            self.check_epoch(number, beats, epoch_items, end, final, traffic)
        self.check_latency()
        self.check_counters(resets)
        self.check_targets()
        self.summarize()

    def check_epoch(self, number, beats, items, end, final, traffic):
        where = f"throttle stream after core reset {number}" if number else "throttle stream"
        for index, beat in enumerate(beats):
            if beat.seq != index & THR_SEQ_MASK:
                self.fail(f"{where}: command {index} at cycle {beat.cycle} has sequence number {beat.seq}, "
                          f"expected {index & THR_SEQ_MASK}")
                break
        for beat in beats:
            if beat.code > THR_RESEND or beat.reserved():
                self.fail(f"{where}: beat {beat.data:016x} at cycle {beat.cycle} has an unknown code or "
                          f"reserved bits set")
            elif beat.code == THR_RELEASE_ALL and (beat.level or beat.classes or beat.participant):
                self.fail(f"{where}: {beat} is a release-all with a level, classes or participant")
            elif beat.code != THR_CAPS and beat.participant >= self.participants:
                self.fail(f"{where}: {beat} names a participant out of range")
            elif beat.code in (THR_RELEASE, THR_SET) and beat.classes:
                self.fail(f"{where}: {beat} carries classes")
            elif beat.code == THR_RELEASE and beat.level:
                self.fail(f"{where}: {beat} is a release with a level")

        # release-all and caps after the reset
        if beats or traffic:
            if len(beats) < 2 or beats[0].code != THR_RELEASE_ALL or beats[1].code != THR_CAPS:
                shown = ", ".join(str(beat) for beat in beats[:2]) or "nothing"
                self.fail(f"{where}: the first two commands are {shown}, not a release-all and the caps")

        lost_from = end - THR_PATH if self.steady else -1
        losable = (lambda item: not final and item.cycle is not None and item.cycle > lost_from)
        self.compare_global(where, beats, items, THR_RELEASE_ALL, "release-all", losable)
        self.compare_caps(where, beats, items, losable)

        # A second software release-all waits one pass, and until the first has
        # entered the FIFO, which it cannot do before the beat FIFO_DEPTH
        # commands ahead of it is taken.
        software = [item for item in items if item.kind == THR_RELEASE_ALL][1:]
        positions = [index for index, beat in enumerate(beats) if beat.code == THR_RELEASE_ALL][1:]
        for number, (first, second) in enumerate(zip(software, software[1:])):
            free = count_free(self.busy_max, first.cycle + 1, second.cycle - 1)
            if free < self.passes:
                self.fail(f"{where}: the release-all at cycle {second.cycle} follows the one at cycle "
                          f"{first.cycle} after {free} free slots, less than one sweep pass of {self.passes}")
            if number < len(positions) and positions[number] >= FIFO_DEPTH:
                ahead = beats[positions[number] - FIFO_DEPTH]
                if second.cycle <= ahead.cycle:
                    self.fail(f"{where}: the release-all at cycle {second.cycle} entered the pipeline while the "
                              f"one at cycle {first.cycle} had not entered the FIFO, {FIFO_DEPTH} commands "
                              f"behind {ahead}")

        self.check_participants(where, beats, items, end, final, losable)

    def compare_global(self, where, beats, items, kind, name, losable):
        seen = [beat for beat in beats if beat.code == kind]
        model = [item for item in items if item.kind == kind]
        for beat, item in zip(seen, model):
            if kind == THR_CAPS and beat.caps != item.caps:
                self.fail(f"{where}: {beat}, model caps {item.caps} from cycle {item.cycle}")
        if len(seen) > len(model):
            self.fail(f"{where}: {len(seen)} {name} commands, model {len(model)}")
        elif len(seen) < len(model) and not all(losable(item) for item in model[len(seen):]):
            self.fail(f"{where}: {len(seen)} {name} commands, model {len(model)}")

    def compare_caps(self, where, beats, items, losable):
        """Splits the model's caps commands into runs, one run to each caps beat.
        A caps command that finds another one waiting joins it, and the waiting
        one carries the caps of the last of its run. While the gateway takes
        every beat nothing waits, so only the loads before the first message
        after a core reset, which the first caps command may absorb, can join."""
        seen = [(index, beat) for index, beat in enumerate(beats) if beat.code == THR_CAPS]
        model = [item for item in items if item.kind == THR_CAPS]

        def may_join(number, run):
            item = model[number]
            if item.early:
                return True
            return not self.steady and item.cycle is not None and seen[run][1].cycle > item.cycle

        def must_join(number, run):
            index = seen[run][0]
            item = model[number]
            if index < FIFO_DEPTH or item.cycle is None or item.early:
                return False
            return beats[index - FIFO_DEPTH].cycle > item.cycle + THR_PATH

        reached = {0}
        for run, (_, beat) in enumerate(seen):
            following = set()
            for first in sorted(reached):
                for last in range(first, len(model)):
                    if last > first and not may_join(last, run):
                        break
                    if beat.caps == model[last].caps and (last + 1 == len(model) or not must_join(last + 1, run)):
                        following.add(last + 1)
            reached = following
            if not reached:
                break
        if any(all(losable(item) for item in model[first:]) for first in reached):
            return
        shown_seen = ", ".join(str(beat) for _, beat in seen[:MAX_SHOWN]) or "none"
        shown_model = ", ".join(f"{item.caps} at cycle {item.cycle}" for item in model[:MAX_SHOWN]) or "none"
        self.fail(f"{where}: {len(seen)} caps commands ({shown_seen}) for the model's {len(model)} ({shown_model}), "
                  f"with no split into runs that each waited at the head of the line and carry the caps of "
                  f"the last of their run")

    # participants
    def check_participants(self, where, beats, items, end, final, losable):
        segments = {}
        windows = []
        ras = [item for item in items if item.kind == THR_RELEASE_ALL]
        ra_ends = [item.cycle for item in ras[1:]] + [end]
        index = -1
        levels = {}
        refreshes = []
        for item in items:
            if item.kind == THR_RELEASE_ALL:
                index += 1
                levels = {}
                continue
            if item.kind == THR_REFRESH:
                refreshes.append((item, index, {p: state for p, state in levels.items() if state[0]}))
                continue
            if item.kind not in (THR_RAISE, THR_SET, THR_ENDED):
                continue
            key = (item.participant, index)
            segment = segments.get(key)
            if segment is None:
                segment = segments[key] = Segment()
            segment.items.append(item)
            if item.kind == THR_ENDED:
                levels[item.participant] = (0, item.classes, item)
            else:
                levels[item.participant] = (item.level, item.classes, item)

        # refresh passes, each cut short by the next one
        for number, (item, ra_index, _) in enumerate(refreshes):
            stop = nth_free(self.busy_min, item.cycle + 1, self.passes)
            following = refreshes[number + 1][0].cycle if number + 1 < len(refreshes) else None
            windows.append((item.cycle, stop, following is not None and following <= stop))

        index = -1
        for beat in beats:
            if beat.code == THR_RELEASE_ALL:
                index += 1
                continue
            if beat.code == THR_CAPS or beat.code > THR_RESEND or beat.participant >= self.participants:
                continue
            key = (beat.participant, max(index, 0))
            segment = segments.get(key)
            if segment is None:
                segment = segments[key] = Segment()
            segment.beats.append(beat)

        last_segment = len(ras) - 1
        for (participant, ra_index), segment in sorted(segments.items()):
            segment.end_cycle = ra_ends[ra_index] if ra_index < len(ra_ends) else end
            segment.last = final and ra_index == last_segment
            segment.reset = not final and ra_index == last_segment
            self.walk(where, participant, segment, windows, losable)

        if self.steady:
            self.check_refresh(where, refreshes, windows, segments, end, [item.cycle for item in ras[1:]])

    def walk(self, where, participant, segment, windows, losable):
        """Matches one participant's commands between two release-alls against the
        model's raises, sets and ends, in order."""
        items = segment.items
        steady = self.steady
        state = {"position": 0, "level": 0, "classes": 0}
        who = f"{where}: participant {participant}"

        def following_cycle(index):
            return items[index + 1].cycle if index + 1 < len(items) else segment.end_cycle

        def skip(upto):
            for index in range(state["position"], upto):
                item = items[index]
                if item.kind == THR_ENDED:
                    self.release_not_seen(who, item, following_cycle(index), segment)
                    state["level"] = 0
                    continue
                if steady and not losable(item):
                    self.fail(f"{who}: missing {THR_KIND_NAMES[item.kind]} to level {item.level} classes "
                              f"{item.classes:02x} from the slot at cycle {item.cycle}")
                self.deferred.append((item.cycle, item))
                state["level"] = item.level
                state["classes"] = item.classes
            state["position"] = max(state["position"], upto)

        for beat in segment.beats:
            position = state["position"]
            if beat.code in LEVEL_KINDS:
                changes = [i for i in range(position, len(items)) if items[i].kind in LEVEL_KINDS]
                if steady:
                    changes = changes[:1]
                match = next((i for i in changes if (items[i].kind, items[i].level, items[i].classes)
                              == (beat.code, beat.level, beat.classes)), None)
                if match is None:
                    model = items[changes[0]] if changes else None
                    shown = f"{THR_KIND_NAMES[model.kind]} level {model.level} classes {model.classes:02x} " \
                            f"from cycle {model.cycle}" if model else "no change"
                    self.fail(f"{who}: {beat}, model {shown}")
                    if not steady or model is None:
                        continue
                    # taken as the model's change, so that one wrong command is reported once
                    match = changes[0]
                skip(match)
                item = items[match]
                state.update(position=match + 1, level=item.level, classes=item.classes)
                self.matched.append((beat, item))
                if item.cycle is not None and beat.cycle < item.cycle:
                    self.fail(f"{who}: {beat} precedes its slot at cycle {item.cycle}")
            elif beat.code == THR_RELEASE:
                ends = [i for i in range(position, len(items)) if items[i].kind == THR_ENDED]
                if not ends:
                    self.fail(f"{who}: {beat} where the model has no ended throttle")
                    continue
                skip(ends[0])
                item = items[ends[0]]
                state.update(position=ends[0] + 1, level=0)
                self.released.append((beat, item))
                if beat.cycle < item.cycle:
                    self.fail(f"{who}: {beat} precedes the end at cycle {item.cycle}")
                elif steady and beat.cycle > self.bound(item) + THR_PATH:
                    self.fail(f"{who}: {beat} comes {beat.cycle - self.bound(item)} cycles after one sweep "
                              f"pass from the end at cycle {item.cycle} (pass done at cycle "
                              f"{self.bound(item)}), more than {THR_PATH}")
            elif beat.code == THR_RESEND:
                self.resend(who, beat, items, state, skip, windows)
        skip(len(items))

        # the last command carries the level at the end of the test
        if segment.last:
            level = state["level"]
            seen = segment.beats[-1].level if segment.beats else 0
            open_end = items and items[-1].kind == THR_ENDED and self.bound(items[-1]) + THR_PATH >= self.test_end
            allowed = {level, items[-2].level if open_end and len(items) > 1 else level}
            if seen not in allowed:
                self.fail(f"{who}: the last command leaves level {seen}, model level "
                          f"{' or '.join(map(str, sorted(allowed)))} at the end of the test")

    def release_not_seen(self, who, item, following, segment):
        """An end without a release: the sweep may not have come before the next change."""
        applied = following is not None and following > self.bound(item)
        if segment.last and following == segment.end_cycle:
            applied = self.bound(item) + THR_PATH < self.test_end
        if not applied:
            self.optional.append((item.cycle, item))
            return
        lost = segment.reset and (not self.steady or self.bound(item) + THR_PATH > segment.end_cycle)
        if self.steady and not lost:
            self.fail(f"{who}: missing release of the end at cycle {item.cycle}, due by cycle "
                      f"{self.bound(item)} and not overtaken by a later change")
        self.deferred.append((item.cycle, item))

    def resend(self, who, beat, items, state, skip, windows):
        position = state["position"]
        if self.steady:
            if not any(start <= beat.cycle <= stop + THR_PATH for start, stop, _ in windows):
                self.fail(f"{who}: {beat} outside a refresh pass, while the gateway takes every beat")
                return
            pending = items[position] if position < len(items) else None
            if (beat.level, beat.classes) != (state["level"], state["classes"]):
                self.fail(f"{who}: {beat}, model level {state['level']} classes {state['classes']:02x}")
            elif pending is not None and pending.kind == THR_ENDED and state["level"] \
                    and pending.cycle + THR_PATH < beat.cycle:
                self.fail(f"{who}: {beat} of a throttle that ended at cycle {pending.cycle}")
            return
        # a deferred change may have been overtaken by later ones in the model
        if (beat.level, beat.classes) == (state["level"], state["classes"]):
            return
        for index in range(position, len(items)):
            item = items[index]
            if item.cycle > beat.cycle:
                break
            level = 0 if item.kind == THR_ENDED else item.level
            if (beat.level, beat.classes) == (level, item.classes):
                skip(index + 1)
                return
        self.fail(f"{who}: {beat} carries a level and classes the model does not hold before it")

    def check_refresh(self, where, refreshes, windows, segments, end, clears):
        """While the gateway takes every beat, every entry above level 0 that no
        change, end or release-all touches during a whole refresh pass is sent
        as a resend."""
        for (item, ra_index, levels), (start, stop, cut) in zip(refreshes, windows):
            if cut or stop + THR_PATH > end or any(start < clear <= stop for clear in clears):
                continue
            for participant, (level, classes, _) in levels.items():
                segment = segments.get((participant, ra_index))
                if segment is None:
                    continue
                if any(start < other.cycle <= stop for other in segment.items):
                    continue
                if not any(beat.code == THR_RESEND and start <= beat.cycle <= stop + THR_PATH
                           for beat in segment.beats):
                    self.fail(f"{where}: participant {participant} at level {level} gets no resend in the "
                              f"refresh pass from cycle {start} to {stop}")

    # latency
    def arrival_by_alert(self):
        """Arrival of the messages whose alert record has a latency line."""
        owner = self.owner
        alerts = [(cycle, beats) for cycle, beats in owner.dma if beats and beats[0] >> 56 == 0x01]
        arrivals = {}
        used = set()
        for session, seq, cycles in owner.latency:
            for number, (cycle, beats) in enumerate(alerts):
                if number not in used and beats[1] >> 56 == session and beats[1] & 0xFFFFFFFF == seq:
                    used.add(number)
                    arrivals.setdefault((session, seq), []).append(cycle - cycles)
                    break
        return arrivals

    def check_latency(self):
        raises = [(beat, item) for beat, item in self.matched if item.kind == THR_RAISE]
        if not raises:
            return
        if not self.steady:
            self.owner.report.append(f"throttle latency: not held to {THR_PATH} cycles, {len(raises)} raises "
                                     f"with the gateway {self.mode}")
            return
        by_alert = self.arrival_by_alert()
        entries = self.owner.entries
        worst = 0
        measured = 0
        unmeasured = 0
        for beat, item in raises:
            entry = entries[item.position]
            arrival = None
            if self.arrivals is not None:
                arrival = self.arrivals.get(entry[1])
            if arrival is None:
                wire = entry[5]
                key = (wire[1], int.from_bytes(wire[6:10], "big"))
                arrival = min(by_alert.get(key, [None]), key=lambda value: -1 if value is None else
                              abs(entry[1] - value))
            if arrival is None:
                unmeasured += 1
                continue
            latency = beat.cycle - arrival
            measured += 1
            worst = max(worst, latency)
            if latency > THR_PATH:
                self.fail(f"throttle latency: {beat} is {latency} cycles after its message's last byte at "
                          f"cycle {arrival}, limit {THR_PATH}", "throttle latency")
        self.owner.report.append(f"throttle latency: worst {worst} cycles over {measured} raises")
        if unmeasured:
            self.fail(f"throttle latency: {unmeasured} raises not measured, their messages have no line in "
                      f"arrival.log and no alert latency line")

    # counters that follow the stream
    def check_counters(self, resets):
        owner = self.owner
        clears = sorted([entry[1] for entry in owner.entries if entry[0] == "A" and entry[2] == 0x01C
                         and entry[3] & 1] + list(resets))
        taken = sorted(beat.cycle for beat in self.beats)
        releases = sorted(beat.cycle for beat in self.beats if beat.code == THR_RELEASE)
        matched = sorted((item.cycle, beat.cycle) for beat, item in self.released)
        ends = sorted(item.cycle for item in owner.model.throttle_log if item.kind == THR_ENDED)
        changes = sorted(item.cycle for item in owner.model.throttle_log
                         if item.kind in LEVEL_KINDS and item.cycle is not None)

        def between(values, low, high):
            return max(0, bisect.bisect_right(values, high) - bisect.bisect_right(values, low))

        for cycle, addr, data in self.reads:
            at = bisect.bisect_left(clears, cycle) - 1
            since = clears[at] if at >= 0 else -1
            name = ("THR_RELEASES", "THR_DEFERRED", "THR_TAKEN")[FREE_COUNTERS.index(addr)]
            where = f"APB read cycle {cycle} {name}"
            if addr == TAKEN_ADDR:
                low = between(taken, since + COUNT_SLACK, cycle - COUNT_SLACK)
                high = between(taken, since - COUNT_SLACK, cycle + COUNT_SLACK)
            elif addr == RELEASES_ADDR:
                low = sum(1 for end, beat in matched if end > since and beat <= cycle - COUNT_SLACK)
                high = between(ends, since - THR_PATH, cycle)
                if self.steady:
                    low = max(low, between(releases, since + THR_PATH, cycle - COUNT_SLACK))
                    high = min(high, between(releases, since - COUNT_SLACK, cycle + THR_PATH))
            else:
                low = 0
                high = 0 if self.steady else between(changes, since - THR_PATH, cycle) + between(
                    ends, since - THR_PATH, cycle)
            if not low <= data <= high:
                span = f"{low}" if low == high else f"{low} to {high}"
                self.fail(f"{where}: {data}, the throttle stream allows {span}", "read")
        self.check_deferred_total(clears)
        self.check_status(resets)

    def check_status(self, resets):
        """Under backpressure the THR_DEFERRED status bit must be set once a
        deferral is certain, and clear while none can have happened, since the
        last write that cleared it."""
        owner = self.owner
        clears = sorted([entry[1] for entry in owner.entries if entry[0] == "A" and entry[2] == 0x014
                         and (entry[3] >> IRQ_THR_DEFERRED) & 1] + list(resets))
        certain = sorted(self.bound(item) if item.kind == THR_ENDED else item.cycle for _, item in self.deferred)
        possible = sorted([item.cycle for _, item in self.deferred] + [item.cycle for _, item in self.optional])
        for cycle, data in self.status_reads:
            at = bisect.bisect_left(clears, cycle) - 1
            since = clears[at] if at >= 0 else -1
            bit = (data >> IRQ_THR_DEFERRED) & 1
            must = any(since + THR_PATH < value < cycle - THR_PATH for value in certain)
            may = any(since - THR_PATH < value <= cycle for value in possible)
            if (must and not bit) or (bit and not may):
                self.fail(f"APB read cycle {cycle} IRQ_STATUS: THR_DEFERRED bit {bit}, the throttle stream shows "
                          f"{'a deferral before it' if must else 'no deferral that can have set it'}", "read")

    def check_deferred_total(self, clears):
        """After the stream has drained, THR_DEFERRED equals the level changes
        applied less the raise, release and set commands seen."""
        owner = self.owner
        last_slot = max((entry[1] for entry in owner.entries if entry[0] in "EC"), default=0)
        last_beat = self.beats[-1].cycle if self.beats else 0
        drained = [(cycle, addr, data) for cycle, addr, data in self.reads
                   if cycle > last_beat and cycle > last_slot + THR_PATH]
        values = {addr: data for _, addr, data in drained}
        if DEFERRED_ADDR not in values:
            return
        since = clears[-1] if clears else -1
        log = [item for item in owner.model.throttle_log if item.cycle is not None and item.cycle > since]
        applied = sum(1 for item in log if item.kind in LEVEL_KINDS)
        seen = sum(1 for beat, item in self.matched if item.cycle > since)
        released = [(end, beat) for end, beat in ((item.cycle, beat.cycle) for beat, item in self.released)
                    if end > since]
        if RELEASES_ADDR in values:
            expected = values[RELEASES_ADDR] + applied - seen - len(released)
            if values[DEFERRED_ADDR] != expected:
                self.fail(f"THR_DEFERRED {values[DEFERRED_ADDR]} after the stream drained, expected {expected} from "
                          f"THR_RELEASES {values[RELEASES_ADDR]}, {applied} raises and sets applied and "
                          f"{seen + len(released)} raise, set and release commands seen")
            return
        low = sum(1 for cycle, _ in self.deferred if cycle > since)
        high = low + sum(1 for cycle, _ in self.optional if cycle > since)
        if not low <= values[DEFERRED_ADDR] <= high:
            span = f"{low}" if low == high else f"{low} to {high}"
            self.fail(f"THR_DEFERRED {values[DEFERRED_ADDR]} after the stream drained, the commands seen give "
                      f"{span}")

    def check_targets(self):
        """Targets of the throttle scenarios in gen.log, against the model's own
        outcome and, for deferrals, the changes that the stream shows deferred."""
        log = self.owner.model.throttle_log
        counts = {
            "throttle_raises_min": sum(1 for item in log if item.kind == THR_RAISE),
            "throttle_level3_min": sum(1 for item in log if item.kind == THR_RAISE and item.level == 3),
            "throttle_ends_min": sum(1 for item in log if item.kind == THR_ENDED),
            "throttle_sets_min": sum(1 for item in log if item.kind == THR_SET),
            "throttle_deferred_min": len(self.deferred),
        }
        path = self.owner.path("gen.log")
        lines = open(path).read().splitlines() if os.path.exists(path) else []
        for words in (line.split() for line in lines):
            if len(words) != 3 or words[0] != "target":
                continue
            name, value = words[1], words[2]
            if name == "throttle_raises_max":
                if counts["throttle_raises_min"] > int(value):
                    self.fail(f"target: raises {counts['throttle_raises_min']}, the test allows at most {value}")
            elif name == "throttle_unraised":
                self.check_unraised({int(text) for text in value.split(",")})
            elif name in counts and counts[name] < int(value):
                self.fail(f"target: {name[:-4]} {counts[name]}, the test needs at least {value}")

    def check_unraised(self, participants):
        """Participants that the scenario must leave at level 0: no raise in the
        model, and no command above level 0 on the stream."""
        raised = sorted({item.participant for item in self.owner.model.throttle_log
                         if item.kind == THR_RAISE and item.participant in participants})
        if raised:
            self.fail(f"target: the model raises participants {raised}, which the test must leave unthrottled")
        for beat in self.beats:
            if beat.code != THR_CAPS and beat.participant in participants and beat.level:
                self.fail(f"target: {beat} throttles a participant that the test must leave unthrottled")
                break

    def summarize(self):
        counts = {}
        for beat in self.beats:
            name = THR_KIND_NAMES.get(beat.code, "unknown")
            counts[name] = counts.get(name, 0) + 1
        shown = ", ".join(f"{count} {name}" for name, count in counts.items()) or "no commands"
        line = f"throttle stream: {shown}, gateway {self.mode}"
        if self.deferred or self.optional:
            line += (f"; {len(self.deferred)} level changes deferred, {len(self.optional)} ends left "
                     f"unreleased where a later change may have come first")
        self.owner.report.append(line)
