import os
from dataclasses import dataclass, field

MESSAGE_BYTES = 32
MAX_IP_LENGTH = 1500


class FrameFileError(Exception):
    pass


@dataclass
class Frame:
    data: bytes
    error: bool
    source: str
    first_line: int = 0
    mac_cycles: int = 0
    resets_after: int = 0
    beat_ends: list = field(default_factory=list)


@dataclass
class PortConfig:
    enable: bool = False
    mac: int = 0
    mac_filter: bool = False
    ip: int = 0
    udp: int = 0


@dataclass
class Verdict:
    """What the port does with one frame."""
    drop: str = None
    counts: list = field(default_factory=list)
    messages: list = field(default_factory=list)
    payload_at: int = None


def read_frame_file(path):
    """Returns the frames of one file; every line must parse."""
    frames = []
    beats = bytearray()
    beat_ends = []
    first_line = 0
    mac_cycles = 0
    in_frame = False
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            parts = line.split()
            if not parts:
                continue
            where = f"{path}:{number}"
            if parts[0] == "G" and len(parts) == 2:
                try:
                    idle = int(parts[1], 16)
                except ValueError:
                    raise FrameFileError(f"{where}: cannot parse '{line.strip()}'") from None
                if in_frame:
                    mac_cycles += idle
                continue
            if parts[0] == "M" and len(parts) == 3:
                continue
            if parts[0] == "R" and len(parts) == 3:
                # a port reset after the frame before it
                try:
                    int(parts[1], 16)
                    int(parts[2], 16)
                except ValueError:
                    raise FrameFileError(f"{where}: cannot parse '{line.strip()}'") from None
                if in_frame or not frames:
                    raise FrameFileError(f"{where}: a port reset must follow a whole frame")
                frames[-1].resets_after += 1
                continue
            if parts[0] != "B" or len(parts) != 5:
                raise FrameFileError(f"{where}: cannot parse '{line.strip()}'")
            try:
                tdata = int(parts[1], 16)
                tkeep = int(parts[2], 16)
                tlast = int(parts[3], 16)
                tuser = int(parts[4], 16)
            except ValueError:
                raise FrameFileError(f"{where}: cannot parse '{line.strip()}'") from None
            width = 0
            while width < 8 and (tkeep >> width) & 1:
                width += 1
            if tkeep >> width:
                raise FrameFileError(f"{where}: tkeep {tkeep:02x} is not contiguous from bit 0")
            if width != 8 and not tlast:
                raise FrameFileError(f"{where}: partial tkeep before the last beat")
            if not in_frame:
                in_frame = True
                first_line = number
                mac_cycles = 0
                beat_ends = []
            beats += tdata.to_bytes(8, "little")[:width]
            beat_ends.append((len(beats), mac_cycles))
            mac_cycles += 1
            if tlast:
                frames.append(Frame(bytes(beats), bool(tuser), f"{path}:{number}", first_line, mac_cycles,
                                    beat_ends=beat_ends))
                beats = bytearray()
                in_frame = False
    if in_frame:
        raise FrameFileError(f"{path}: ends inside a frame")
    return frames


def ones_sum(data):
    if len(data) % 2:
        data = bytes(data) + b"\x00"
    total = 0
    for i in range(0, len(data), 2):
        total += (data[i] << 8) | data[i + 1]
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def check_frame(frame, config, ready=True):
    """Frame acceptance by the order of checks in the specification."""
    data = frame.data
    verdict = Verdict()
    if not config.enable:
        verdict.drop = "DISABLED"
        return verdict
    if not ready:
        verdict.drop = "NOT_READY"
        return verdict

    # headers
    ip_start = 14
    ethertype = int.from_bytes(data[12:14], "big") if len(data) >= 14 else None
    if ethertype == 0x8100:
        ip_start = 18
        ethertype = int.from_bytes(data[16:18], "big") if len(data) >= 18 else None
    ihl = data[ip_start] & 0xF if len(data) > ip_start else 5
    header_bytes = max(ihl, 5) * 4
    udp_start = ip_start + header_bytes
    payload_start = udp_start + 8
    if len(data) < payload_start:
        verdict.drop = "RUNT"
        return verdict
    version = data[ip_start] >> 4
    if ethertype != 0x0800 or version != 4 or ihl < 5 or data[ip_start + 9] != 17:
        verdict.drop = "NOT_IP_UDP"
        return verdict
    ip_header = data[ip_start:udp_start]
    if ones_sum(ip_header) != 0xFFFF:
        verdict.drop = "IP_CHECKSUM"
        return verdict
    flags = int.from_bytes(ip_header[6:8], "big")
    if flags & 0x2000 or flags & 0x1FFF:
        verdict.drop = "FRAGMENT"
        return verdict
    total_length = int.from_bytes(ip_header[2:4], "big")
    if total_length > MAX_IP_LENGTH:
        verdict.drop = "OVERSIZE"
        return verdict
    destination_mac = int.from_bytes(data[0:6], "big")
    destination_ip = int.from_bytes(ip_header[16:20], "big")
    destination_port = int.from_bytes(data[udp_start + 2:udp_start + 4], "big")
    if ((config.mac_filter and destination_mac != config.mac) or destination_ip != config.ip
            or destination_port != config.udp):
        verdict.drop = "FILTERED"
        return verdict

    # payload and end-of-frame counts
    udp_length = int.from_bytes(data[udp_start + 4:udp_start + 6], "big")
    checksum = int.from_bytes(data[udp_start + 6:udp_start + 8], "big")
    datagram_end = udp_start + max(udp_length, 8)
    arrived_end = min(datagram_end, len(data))
    short = len(data) < datagram_end
    if short or udp_length < 8 or udp_length > total_length - header_bytes:
        verdict.counts.append("LENGTH")
    if checksum != 0:
        pseudo = ip_header[12:20] + bytes([0, 17]) + udp_length.to_bytes(2, "big")
        if short or ones_sum(pseudo + data[udp_start:datagram_end]) != 0xFFFF:
            verdict.counts.append("UDP_CHECKSUM")
    if frame.error:
        verdict.counts.append("FRAME_ERROR")
    payload = data[payload_start:arrived_end]
    whole = len(payload) // MESSAGE_BYTES
    if len(payload) % MESSAGE_BYTES:
        verdict.counts.append("PARTIAL")
    verdict.messages = [payload[i * MESSAGE_BYTES:(i + 1) * MESSAGE_BYTES] for i in range(whole)]
    verdict.payload_at = payload_start
    return verdict


def port_config_from_registers(registers, port):
    base = 0x040 + 0x10 * port
    mac_high = registers.get(base, 0)
    return PortConfig(
        enable=bool((registers.get(0x008, 0) >> port) & 1),
        mac=((mac_high & 0xFFFF) << 32) | registers.get(base + 4, 0),
        mac_filter=bool((mac_high >> 16) & 1),
        ip=registers.get(base + 8, 0),
        udp=registers.get(base + 12, 0) & 0xFFFF,
    )


class StimError(Exception):
    pass


@dataclass
class Send:
    """One frame as queued by the stimulus, with the port state when it was queued."""
    port: int
    frame: Frame
    config: PortConfig
    ready: bool
    writes_before: int
    verdict: Verdict = None
    uncertain: bool = False
    file: str = ""
    start: int = None
    start_ps: int = None
    end_ps: int = None
    cut_short: bool = False
    cut_range: tuple = None
    after_reset: int = None
    alternative: str = None
    lost: bool = False

    def first_ps(self):
        """The time of the edge that took the first beat, from the log or, since
        tready stays high through a frame taken whole, from its last beat."""
        if self.start_ps is not None:
            return self.start_ps
        if self.end_ps is not None:
            return self.end_ps - (self.frame.mac_cycles - 1) * MAC_PS
        return None


@dataclass
class Stimulus:
    sends: list
    writes: list
    events: list
    dma_backpressure: bool


INIT_CYCLES = 40_000


def read_stimulus(directory):
    """Walks stim.txt and tags every frame with the port configuration in force.

    A frame takes the enable and filter settings of the last writes before its
    SEND line, and the core counts as not ready from a core reset (RESET core,
    RESETEND or RESETSTART) until a POLL of STATUS bit 0 or 40,000 cycles of
    WAIT. Frames queued between the last DRAIN and a core reset, or while the
    core is not ready, are marked uncertain: their counts depend on timing that
    the files do not show.
    """
    registers = {}
    ready = True
    waited = 0
    sends, writes, events = [], [], []
    reads = 0
    drained = 0
    backpressure = False
    path = os.path.join(directory, "stim.txt")
    with open(path) as handle:
        lines = handle.readlines()
    for number, line in enumerate(lines, 1):
        parts = line.split()
        if not parts or parts[0].startswith("#"):
            continue
        word = parts[0]
        try:
            if word == "WAIT":
                waited += int(parts[1], 16)
                if not ready and waited >= INIT_CYCLES:
                    ready = True
            elif word == "APBW":
                addr, data = int(parts[1], 16), int(parts[2], 16)
                writes.append((addr, data))
                port_write = 0x040 <= addr <= 0x05C and addr % 4 == 0
                if port_write and (registers.get(0x008, 0) >> ((addr - 0x040) // 0x10)) & 1:
                    pass
                elif addr == 0x008 or port_write:
                    registers[addr] = data
            elif word == "APBR":
                int(parts[1], 16)
                reads += 1
            elif word == "APBL":
                int(parts[1], 16)
            elif word == "POLL":
                addr, mask, value = (int(x, 16) for x in parts[1:4])
                if addr == 0x00C and mask & 1 and value & 1:
                    ready = True
            elif word == "SEND":
                port = int(parts[1])
                if port not in (0, 1):
                    raise StimError(f"{path}:{number}: port {port}")
                for frame in read_frame_file(os.path.join(directory, parts[2])):
                    sends.append(Send(port, frame, port_config_from_registers(registers, port),
                                      ready, len(writes), uncertain=not ready, file=parts[2]))
                    for _ in range(frame.resets_after):
                        events.append((f"p{port}", len(writes), len(sends), reads, 0))
            elif word == "DRAIN":
                drained = len(sends)
            elif word in ("RESET", "RESETEND", "RESETSTART"):
                if word == "RESET":
                    domain = parts[1]
                    if domain not in ("core", "p0", "p1"):
                        raise StimError(f"{path}:{number}: reset domain {domain}")
                    cycles = int(parts[2], 16)
                else:
                    domain = "core"
                    if int(parts[1]) not in (0, 1):
                        raise StimError(f"{path}:{number}: port {parts[1]}")
                    int(parts[2])
                    cycles = int(parts[3], 16)
                events.append((domain, len(writes), len(sends), reads, cycles))
                if domain == "core":
                    # frames queued since the last drain may be cut anywhere by the reset
                    for send in sends[drained:]:
                        send.uncertain = True
                    registers = {}
                    ready = False
                    waited = 0
            elif word == "DMABP":
                if int(parts[1], 16) > 0:
                    backpressure = True
            elif word == "TIME":
                int(parts[1], 16)
            elif word == "END":
                break
            else:
                raise StimError(f"{path}:{number}: unknown command '{word}'")
        except (IndexError, ValueError):
            raise StimError(f"{path}:{number}: cannot parse '{line.strip()}'") from None
    for send in sends:
        send.verdict = check_frame(send.frame, send.config, send.ready)
    return Stimulus(sends, writes, events, backpressure)


MAC_PS = 2560
CORE_PS = 1739
RESET_MARGIN = 3
RESET_GUARD_PS = MAC_PS // 20


@dataclass
class PortReset:
    """One port reset of a frame log: the core cycle of its assertion, the
    last frame taken whole before it and the frame it cut, each as (file, first
    line), the core cycles of its release and of the first edge after it
    with tready high, and the time of its assertion in ps."""
    cycle: int
    whole: tuple = None
    cut: tuple = None
    release: int = None
    rise: int = None
    time: int = None


def read_mac_log(path):
    """Frame starts of one port's log, as (cycle, file, first line) in order,
    its port resets, and the times in ps of the edges that took the last beat
    and the first beat of each frame, each as (time, file, first line)."""
    starts = []
    resets = []
    ends = []
    firsts = []
    name = os.path.basename(path)
    if not os.path.exists(path):
        raise FrameFileError(f"missing {name}")
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            parts = line.split()
            if not parts:
                continue
            try:
                if parts[0] == "S" and len(parts) in (4, 5):
                    starts.append((int(parts[1], 16), parts[2], int(parts[3])))
                    if len(parts) == 5:
                        firsts.append((int(parts[4], 16), parts[2], int(parts[3])))
                elif parts[0] == "L" and len(parts) == 4:
                    ends.append((int(parts[1], 16), parts[2], int(parts[3])))
                elif parts[0] == "X" and len(parts) == 5:
                    int(parts[1], 16)
                    int(parts[4], 16)
                    if resets and resets[-1].cut is None:
                        resets[-1].cut = (parts[2], int(parts[3]))
                elif parts[0] == "P" and len(parts) in (4, 5):
                    whole = None if parts[2] == "-" else (parts[2], int(parts[3]))
                    time = int(parts[4], 16) if len(parts) == 5 else None
                    resets.append(PortReset(int(parts[1], 16), whole, time=time))
                elif parts[0] == "U" and len(parts) == 3 and resets and resets[-1].rise is None:
                    resets[-1].release = int(parts[1], 16)
                    resets[-1].rise = int(parts[2], 16)
                else:
                    raise ValueError
            except ValueError:
                raise FrameFileError(f"{name}:{number}: cannot parse '{line.strip()}'") from None
    return starts, resets, ends, firsts


def read_frame_log(path):
    """Frame starts, last-beat times and first-beat times of one port's log."""
    starts, _, ends, firsts = read_mac_log(path)
    return starts, ends, firsts


def time_frames(sends, port, starts, ends=(), firsts=()):
    """Gives each frame of a port the core cycle of its first beat and, where
    the log has them, the times in ps of the edges that took its last beat and
    its first."""
    queue = [send for send in sends if send.port == port]
    for attribute, times in (("start", starts), ("end_ps", ends), ("start_ps", firsts)):
        position = 0
        for time, name, line in times:
            while position < len(queue) and (queue[position].file, queue[position].frame.first_line) != (name, line):
                position += 1
            if position == len(queue):
                raise FrameFileError(f"mac{port}.log: frame {name} line {line} is not queued on port {port}")
            setattr(queue[position], attribute, time)
            position += 1


def place_core_resets(sends, resets, ctrl_writes=None):
    """Applies core resets to the frames they meet.

    resets lists (cycle, cycles held, sends queued before the RESET line) in
    order, with the times of the fall and the release in ps as fourth and fifth
    items where the merge log gives them. ctrl_writes lists the CTRL writes of the merge log as (cycle,
    data), where they are known.

    A frame sees the enable bit and the core's state as they were before the
    MAC edge ahead of the one that took its first beat. When that edge comes
    after the fall, the frame starts after the reset, which cleared CTRL, and
    restart() gives its count. Otherwise a frame whose last beat is taken after
    the fall was in progress. It is counted once after the reset, under
    DISABLED when it started on a disabled port and otherwise under NOT_READY,
    and keeps only the messages cut before the fall. Where both times are
    known, only an edge within RESET_GUARD_PS of the fall, inside the flops'
    setup and hold, leaves the outcome uncertain. Without them, the start and
    end cycles place the frame with a margin of a few cycles.
    """
    ratio = MAC_PS / CORE_PS
    for number, reset in enumerate(resets):
        cycle, held, queued = reset[:3]
        fall_ps = reset[3] if len(reset) > 3 else None
        for send in sends[queued:]:
            send.after_reset = number
        for port in (0, 1):
            enabled_at = first_enable(ctrl_writes, cycle, port)
            timed = [send for send in sends[:queued] if send.port == port and send.start is not None]
            for send in timed:
                side = start_side(send, cycle, fall_ps)
                if side != "before":
                    send.after_reset = number
                    restart(send, enabled_at, cycle + held, side == "either")
                    continue
                if fall_ps is not None and send.end_ps is not None:
                    if send.end_ps < fall_ps - RESET_GUARD_PS:
                        continue
                    send.after_reset = number
                    send.uncertain = send.end_ps <= fall_ps + RESET_GUARD_PS
                else:
                    end = send.start + (send.frame.mac_cycles - 1) * ratio
                    if end < cycle - RESET_MARGIN:
                        continue
                    send.after_reset = number
                    send.uncertain = end <= cycle + RESET_MARGIN
                send.alternative = None
                if send.verdict.drop == "DISABLED":
                    continue
                if not send.verdict.drop:
                    send.cut_short = True
                    messages = send.verdict.messages
                    if fall_ps is not None and send.end_ps is not None:
                        send.cut_range = cut_range(send, fall_ps)
                else:
                    messages = []
                send.verdict = Verdict(drop="NOT_READY", messages=messages)


# the CTRL writes are not known
UNKNOWN = object()


def first_enable(ctrl_writes, cycle, port):
    """The cycle of the first CTRL write after a core reset that sets the
    port's enable bit, None when there is none, or UNKNOWN."""
    if ctrl_writes is None:
        return UNKNOWN
    for write_cycle, data in ctrl_writes:
        if write_cycle > cycle and (data >> port) & 1:
            return write_cycle
    return None


def start_side(send, cycle, fall_ps):
    """Whether a frame sees the state from before a core reset's fall, from
    after it, or either. The MAC edge ahead of its first beat decides, one MAC
    cycle, or about 1.5 core cycles, before the start cycle of the log."""
    first = send.first_ps()
    if fall_ps is not None and first is not None:
        seen = first - MAC_PS
        if seen < fall_ps - RESET_GUARD_PS:
            return "before"
        return "after" if seen > fall_ps + RESET_GUARD_PS else "either"
    if send.start <= cycle:
        return "before"
    return "after" if send.start > cycle + RESET_MARGIN else "either"


def restart(send, enabled_at, release, either):
    """Counts a frame that sees the state after a core reset's fall. The reset
    clears CTRL, so the frame is DISABLED until a write enables its port again
    and then NOT_READY until the sweep ends, which no log shows, so that count
    is uncertain. A frame that starts within RESET_MARGIN cycles of the write,
    or of the release where the writes are not known, may see either. With
    either set, the frame may also have seen the state before the fall, when it
    was in progress at the reset and counts as such."""
    if enabled_at is UNKNOWN:
        enabled = False if send.start <= release + RESET_MARGIN else None
    elif enabled_at is None or send.start <= enabled_at:
        enabled = False
    else:
        enabled = True if send.start > enabled_at + RESET_MARGIN else None
    if enabled is False:
        drop, uncertain, alternative = "DISABLED", False, None
    elif enabled:
        drop, uncertain, alternative = "NOT_READY", True, None
    else:
        drop, uncertain, alternative = "NOT_READY", True, "DISABLED"
    if either:
        before = "NOT_READY" if send.config.enable else "DISABLED"
        if before != drop:
            alternative = before
            uncertain = True
    send.verdict = Verdict(drop=drop)
    send.uncertain = uncertain
    send.alternative = alternative
    send.cut_short = False
    send.cut_range = None


def lose_counts_at_port_resets(sends, port, port_resets, resets):
    """Applies a port reset that meets a core reset.

    A port reset asserted while the core reset is held, or within two MAC
    cycles after its release, loses the frame that the port has in progress and
    the counts that the port has not yet passed to the core. The core takes no
    count while it is held, so those are the counts of every frame placed after
    the core reset that the port took whole before the port reset. port_resets
    come from the port's frame log, with their frames as indices of sends, and
    resets as for place_core_resets, with the time of the release in ps as a
    fifth item. A port reset within RESET_GUARD_PS of either end of that span
    leaves the counts uncertain. Where the logs give core cycles only, the
    margin is about a cycle.
    """
    span = 2 * MAC_PS / CORE_PS
    for port_reset in port_resets:
        for number, reset in enumerate(resets):
            cycle, held = reset[:2]
            fall_ps = reset[3] if len(reset) > 3 else None
            rise_ps = reset[4] if len(reset) > 4 else None
            if None not in (fall_ps, rise_ps, port_reset.time):
                end_ps = rise_ps + 2 * MAC_PS
                if fall_ps + RESET_GUARD_PS < port_reset.time < end_ps - RESET_GUARD_PS:
                    sure = True
                elif port_reset.time < fall_ps - RESET_GUARD_PS or port_reset.time > end_ps + RESET_GUARD_PS:
                    continue
                else:
                    sure = False
            # the release lies on the edge of cycle + held - 1 or cycle + held
            elif cycle + 2 <= port_reset.cycle < cycle + held - 1 + span:
                sure = True
            elif port_reset.cycle <= cycle - 1 or port_reset.cycle - 1 >= cycle + held + span:
                continue
            else:
                sure = False
            for index, send in enumerate(sends):
                if send.port != port:
                    continue
                met = send.after_reset == number and index <= port_reset.whole
                if met or index == port_reset.cut:
                    if sure:
                        send.lost = True
                    else:
                        send.uncertain = True


def cut_range(send, fall_ps):
    """How many messages of a frame in progress at a core reset were cut
    before its fall: those whose last byte came with a beat taken before it
    surely were, and those taken within RESET_GUARD_PS of it may have been."""
    frame = send.frame
    payload_at = send.verdict.payload_at
    if not frame.beat_ends or payload_at is None:
        return None
    surely = possibly = 0
    for number in range(len(send.verdict.messages)):
        last_byte = payload_at + MESSAGE_BYTES * (number + 1) - 1
        cycle = next(cycle for end, cycle in frame.beat_ends if end > last_byte)
        edge = send.end_ps - (frame.mac_cycles - 1 - cycle) * MAC_PS
        surely += edge < fall_ps - RESET_GUARD_PS
        possibly += edge <= fall_ps + RESET_GUARD_PS
    return surely, possibly


@dataclass
class Cut:
    """One message cut by a port, placed against the merge log."""
    send: int
    offset: int
    data: bytes


class PortAlignment:
    """Matches the messages a port cut with the (port, index) slots of the merge log.

    Within one run of the port (between port resets) indices count the cut
    messages from zero. A port reset starts a new run, which is placed by the
    content of its first slot, because the frame in progress at the reset is lost
    at a point that the files do not show. A new run is allowed only where the
    stimulus resets the port.
    """

    def __init__(self, port, sends, resets):
        self.port = port
        self.sends = sends
        self.cuts = []
        self.short = []
        self.problems = []
        for number, send in enumerate(sends):
            if send.port != port or (send.verdict.drop and not send.cut_short):
                continue
            if send.cut_short:
                self.short.append(number)
            for offset, data in enumerate(send.verdict.messages):
                self.cuts.append(Cut(number, offset, data))
        self.uncut = 0
        self.resets_left = resets
        self.run_start = 0
        self.last_index = None
        self.last_cut = None
        self.runs = [0]

    def locate(self, index, wire):
        """Returns the cut position of a merge-log slot, or None when no cut matches."""
        position = self.run_start + index
        in_order = self.last_index is None or index > self.last_index
        if in_order and position < len(self.cuts) and same_fields(self.cuts[position].data, wire):
            self.settle(position)
            self.last_index = index
            self.last_cut = position
            return position
        if in_order and self.cut_frame(position, wire):
            self.settle(position)
            self.last_index = index
            self.last_cut = position
            return position
        if self.resets_left <= 0:
            return None
        for run_start in self.send_starts(self.next_send_start()):
            position = run_start + index
            if position < len(self.cuts) and same_fields(self.cuts[position].data, wire):
                # indices restart at a port reset, so they tell nothing of the frames before it
                self.settle(run_start, check=False)
                self.resets_left -= 1
                self.runs.append(run_start)
                self.run_start = run_start
                self.last_index = index
                self.last_cut = position
                return position
        return None

    def open_frames(self, limit):
        """The frames cut short by core resets whose undelivered tail lies
        before the cut position limit, as (send, first kept, end) in order."""
        frames = []
        for send in self.short:
            span = [i for i, cut in enumerate(self.cuts) if cut.send == send]
            if not span:
                continue
            first, end = span[0], span[-1] + 1
            kept = first if self.last_cut is None or self.last_cut < first else self.last_cut + 1
            if kept < end <= limit:
                frames.append((send, kept, end))
        return frames

    def cut_frame(self, position, wire):
        """Drops the messages that core resets kept frames from cutting.

        They take no index, so the first message after the resets shows how many
        there were in all. A frame whose cut_range is known gives up the messages
        that the range leaves uncut first, and the rest come from the last
        frames. Returns True when dropping them places the message.
        """
        target = next((place for place in range(position + 1, len(self.cuts))
                       if same_fields(self.cuts[place].data, wire)), None)
        if target is None:
            return False
        frames = self.open_frames(target)
        left = target - position
        if left > sum(end - kept for _, kept, end in frames):
            return False
        plan = {}
        for send, kept, end in frames:
            cut = self.sends[send].cut_range
            plan[send] = min(len(self.sends[send].verdict.messages) - cut[1] if cut else 0, end - kept, left)
            left -= plan[send]
        for send, kept, end in reversed(frames):
            more = min(end - kept - plan[send], left)
            plan[send] += more
            left -= more
        for send, _, end in reversed(frames):
            del self.cuts[end - plan[send]:end]
            self.uncut += plan[send]
        return True

    def settle(self, position, check=True):
        """Closes the frames cut short whose messages all lie before a placed
        message, and holds each to its cut_range."""
        for send in list(self.short):
            span = [i for i, cut in enumerate(self.cuts) if cut.send == send]
            if span and span[-1] >= position:
                continue
            self.short.remove(send)
            frame = self.sends[send]
            cut = frame.cut_range
            if cut is None or not check:
                continue
            total = len(frame.verdict.messages)
            if not cut[0] <= len(span) <= cut[1]:
                given = f"{cut[0]}" if cut[0] == cut[1] else f"{cut[0]} to {cut[1]}"
                self.problems.append(
                    f"port {self.port} frame {frame.file} line {frame.frame.first_line}: the message indices "
                    f"after the core reset show {len(span)} of its {total} messages cut before the reset, "
                    f"where its beats and the reset's fall give {given}")

    def next_send_start(self):
        if self.last_cut is None:
            return 0
        send = self.cuts[self.last_cut].send
        position = self.last_cut
        while position < len(self.cuts) and self.cuts[position].send == send:
            position += 1
        return position

    def send_starts(self, start):
        position = start
        while position < len(self.cuts):
            yield position
            send = self.cuts[position].send
            while position < len(self.cuts) and self.cuts[position].send == send:
                position += 1


def same_fields(data, wire):
    """Compares a cut message with a merge-log message, which carries fields only."""
    return (data[0] & 0xF3) == (wire[0] & 0xF3) and data[1:30] == wire[1:30]
