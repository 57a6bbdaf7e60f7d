# Odemira-RC downstream reference model

import logging
from dataclasses import dataclass, field

OKAY = 0
EXOKAY = 1
SLVERR = 2
DECERR = 3
RESPONSE_NAMES = {OKAY: "OKAY", EXOKAY: "EXOKAY", SLVERR: "SLVERR", DECERR: "DECERR"}

BURST_FIXED = 0
BURST_INCR = 1
BURST_WRAP = 2

LINE_BYTES = 64
BEAT_BYTES = 32
CONFIG_WINDOW_BYTES = 1 << 20

# Hold bound from the last W beat
ENTRY_LATENCY = 8
COMMIT_LATENCY = 8
START_LATENCY = 16

# Beats this close to a line's deadline may find the line open or committed, because entry takes 0 to 8 cycles
DEADLINE_BAND = ENTRY_LATENCY

UNCERTAIN_COUNTS = ("merge", "supersede", "db_tlp")

# Cycles after its AW in which WREADY low on a beat is taken as decode latency rather than a wait for a line.
# This is a testbench assumption, not a specified latency.
W_DECODE_CYCLES = 8

# Cycles a barrier's older bytes may trail its B when a test opts out of the exact barrier check
BARRIER_SLACK = 48

ID_LIMIT = 4


@dataclass
class MemoryWindow:
    enabled: bool = False
    combine: bool = False
    size_log2: int = 12
    axi_base: int = 0
    pcie_base: int = 0

    def hit(self, address):
        mask = (1 << self.size_log2) - 1
        return self.enabled and (address & ~mask) == (self.axi_base & ~mask)

    def translate(self, address):
        mask = (1 << self.size_log2) - 1
        return (self.pcie_base & ~mask) | (address & mask)


@dataclass
class ConfigWindow:
    enabled: bool = False
    axi_base: int = 0

    def hit(self, address):
        mask = CONFIG_WINDOW_BYTES - 1
        return self.enabled and (address & ~mask) == (self.axi_base & ~mask)


@dataclass
class Doorbells:
    enabled: bool = False
    base: int = 0
    stride_log2: int = 2
    count: int = 0

    def index(self, address):
        if not self.enabled or address < self.base:
            return None
        offset = address - self.base
        number = offset >> self.stride_log2
        if number >= self.count or offset & ((1 << self.stride_log2) - 1) >= 4:
            return None
        return number


@dataclass
class PortSettings:
    memory: MemoryWindow = field(default_factory=MemoryWindow)
    config: ConfigWindow = field(default_factory=ConfigWindow)
    doorbells: Doorbells = field(default_factory=Doorbells)
    hold: int = 256
    requester_id: int = 0
    sec_bus: int = 0
    mps: int = 0
    contained: bool = False


@dataclass
class HostWrite:
    serial: int
    awid: int
    address: int
    beats: int
    size: int
    burst: int
    cache: int
    cycle: int
    port: int = None
    kind: str = None
    combinable: bool = False
    barrier: bool = False
    expected: object = None
    received_beats: int = 0
    first_w_cycle: int = None
    last_w_cycle: int = 0
    w_waited: bool = False
    ring_full: bool = False
    first_chain: int = None
    strobes: list = field(default_factory=list)
    entries: list = field(default_factory=list)
    doorbell_bytes: int = 0
    doorbells_touched: set = field(default_factory=set)
    last_chain: int = 0
    opened: list = field(default_factory=list)
    filled: set = field(default_factory=set)
    discarded: bool = False


@dataclass
class ByteWrite:
    port: int
    address: int
    value: int
    index: int
    chain: int
    cycle: int
    busy: int
    hold: int
    serial: int
    required: bool = True
    received: bool = False
    skipped: bool = False
    start: int = None
    segment: int = 0
    discarded: bool = False
    arrival: int = None
    alias: object = None


@dataclass
class Chain:
    opener: int
    hold: int
    opened: int = 0
    deadline: int = None
    inherit_early: int = None
    inherit_late: int = None
    doorbell: list = field(default_factory=lambda: [False])
    splits: set = field(default_factory=set)
    split_cycles: dict = field(default_factory=dict)
    known_splits: set = field(default_factory=set)
    fills: list = field(default_factory=list)

    def bounds(self, segment=0, held=True):
        """Earliest and latest deadline in W-beat cycles of the line that holds a segment, or None while the
        opening write is incomplete. Unless held is false, the latest bound includes the hold by multi-beat
        writes that filled the line."""
        if self.deadline is None:
            return None
        early = min(value for value in (self.deadline, self.inherit_early) if value is not None)
        late = min(value for value in (self.deadline, self.inherit_late) if value is not None)

        # Take the later deadline of a line that a possible split opened for this segment
        opening = max((split for split in self.splits | self.known_splits if split <= segment), default=0)
        if opening:
            late = max(late, self.split_cycles[opening] + self.hold)

        # Hold the line until the last beat of a multi-beat write that was filling it
        if held:
            for _, last in self.fills:
                late = max(late, last)
        return early, late

    def line_segments(self, low, high):
        """Segments that may share one line with the segments low to high, bounded by splits that happened."""
        first = max((split for split in self.known_splits if split <= low), default=0)
        last = min((split for split in self.known_splits if split > high), default=len(self.doorbell)) - 1
        return first, last


@dataclass
class BarrierCheck:
    port: int
    chain: int
    serial: int
    cycle: int
    busy: int


class PortState:
    def __init__(self):
        self.beat_index = 0
        self.chain = 0
        self.open_line = None
        self.commit_pending = True
        self.history = {}
        self.pointer = {}
        self.last_in_chain = {}
        self.outstanding = {}
        self.max_chain_received = -1
        self.doorbell_latest = {}
        self.doorbell_chains = set()
        self.doorbell_floor = 0
        self.chains = {}
        self.floor_segment = 0


class OdrModel:
    def __init__(self, num_ports, log=None, busy=None, wcb_lines=None, stream=None):
        self.num_ports = num_ports
        self.wcb_lines = wcb_lines
        self.log = log or logging.getLogger("cocotb.odr.model")
        self.busy = busy or (lambda port: 0)
        self.stream = stream
        self.settings = [PortSettings() for _ in range(num_ports)]
        self.err_all_ones = False
        self.check_id_limit = True
        self.barrier_slack = None
        self.errors = []
        self.write_listeners = []
        self.stats = {"writes": 0, "beats": 0, "bytes": 0, "received": 0, "barriers": 0, "barrier_early": 0,
                      "hold_relaxed": 0, "ring_full": 0, "start_idle": None}
        self.reset()

    # Counts that the port counters must match
    def clear_counts(self, port=None):
        for index in range(self.num_ports) if port is None else [port]:
            self.counts[index] = {"db_write": 0, "merge": 0, "supersede": 0, "mwr_tlp": 0, "db_tlp": 0}
            for key in UNCERTAIN_COUNTS:
                self.counts[index][key + "_maybe"] = 0

    def count_range(self, port, key):
        """Lowest and highest counter value that the deadline uncertainty allows."""
        counts = self.counts[port]
        return counts[key], counts[key] + counts.get(key + "_maybe", 0)

    def count_matches(self, port, key, seen):
        low, high = self.count_range(port, key)
        return low <= seen <= high

    def count_text(self, port, key):
        low, high = self.count_range(port, key)
        return str(low) if low == high else f"{low} to {high}"

    def reset(self):
        self.serial = 0
        self.writes_waiting_w = []
        self.pending_w = []
        self.w_stalled = False
        self.queued_writes = []
        self.outstanding_b = {}
        self.barrier_checks = []
        self.ports = [PortState() for _ in range(self.num_ports)]
        self.counts = [None] * self.num_ports
        self.clear_counts()

    def error(self, message):
        self.errors.append(message)
        self.log.error(message)

    # Decode
    def decode(self, address):
        for port, settings in enumerate(self.settings):
            if settings.memory.hit(address):
                return port, "memory"
            if settings.config.hit(address):
                return port, "config"
        return None, None

    def error_response(self):
        return OKAY if self.err_all_ones else SLVERR

    def expected_response(self, write):
        if write.port is None:
            return {DECERR}
        if write.burst != BURST_INCR or write.size > 5:
            return {self.error_response()}
        if self.settings[write.port].contained:
            return None
        if write.kind == "memory":
            return {OKAY}
        return None

    # Host channel events
    def aw(self, cycle, awid, address, length, size, burst, cache):
        write = HostWrite(self.serial, awid, address, length + 1, size, burst, cache, cycle)
        self.serial += 1
        write.port, write.kind = self.decode(address)
        write.barrier = not cache & 1
        if write.port is not None:
            settings = self.settings[write.port]
            write.combinable = settings.memory.combine and not write.barrier and settings.hold != 0
        write.expected = self.expected_response(write)
        if write.port is not None and self.settings[write.port].contained:
            write.discarded = True

        waiting = self.outstanding_b.setdefault(awid, [])
        if self.check_id_limit and len(waiting) >= ID_LIMIT:
            self.error(f"cycle {cycle}: AW of ID {awid} accepted with {len(waiting)} writes of that ID waiting for B")
        waiting.append(write)
        self.writes_waiting_w.append(write)
        self.stats["writes"] += 1

        pending, self.pending_w = self.pending_w, []
        for beat in pending:
            self.w(*beat)

    def w_stall(self, cycle):
        # Ignore stalls soon after the write's AW, because the slave may hold a beat back while it decodes the AW
        if self.writes_waiting_w and cycle - self.writes_waiting_w[0].cycle > W_DECODE_CYCLES:
            self.w_stalled = True

    def w(self, cycle, data, strobe, last, waited=None):
        if waited is None:
            waited, self.w_stalled = self.w_stalled, False
        if not self.writes_waiting_w:
            self.pending_w.append((cycle, data, strobe, last, waited))
            return
        write = self.writes_waiting_w[0]
        beat = write.received_beats
        write.received_beats += 1
        if beat == 0:
            write.first_w_cycle = cycle
        write.last_w_cycle = cycle
        write.strobes.append(strobe)
        write.w_waited |= waited
        if write.port is not None and self.wcb_lines:
            write.ring_full |= self.backlog(write.port) >= self.wcb_lines
        self.stats["beats"] += 1

        expected_last = write.received_beats == write.beats
        if bool(last) != expected_last:
            self.error(f"cycle {cycle}: WLAST {int(last)} on beat {beat} of a {write.beats}-beat write")
        if expected_last:
            self.writes_waiting_w.pop(0)

        if write.port is not None and write.kind == "memory" and write.burst == BURST_INCR:
            if write.discarded or self.settings[write.port].contained:
                write.discarded = True
                self._discarded_beat(write, beat, cycle, data, strobe)
            else:
                self._memory_beat(write, beat, cycle, data, strobe)
        queued = write.entries and (write.w_waited or write.ring_full)
        if expected_last and write.port is not None and not queued:
            self._set_deadlines(write, cycle, queued=False)
        if expected_last:
            # Start the hold bound at the last beat, because a line cannot close while its write is still open
            if queued:
                self.stats["hold_relaxed"] += 1
                self.stats["ring_full"] += write.ring_full
                self.queued_writes.append(write)
                self._start_queued(cycle)
            elif write.entries:
                self._start_hold(write, cycle)
            for listener in self.write_listeners:
                listener(write)

    # Deadlines of the lines a write opened, set once its last beat is in
    def _set_deadlines(self, write, cycle, queued=True):
        hold = self.settings[write.port].hold
        chains = self.ports[write.port].chains
        for number in write.opened:
            if number in chains and chains[number].deadline is None:
                # Count from the opening beat, or from the entry of a write that waited for a free line
                chains[number].deadline = (cycle if queued else chains[number].opened) + hold
        if write.beats > 1:
            for number in write.filled:
                if number in chains:
                    chains[number].fills.append((write.first_w_cycle, cycle))

    def _deadline_state(self, state, chain, cycle, segment=0):
        """Whether a line is open, committed, or either, to a new write, given its own and every younger line's
        deadline.

        A line is closed to new writes from its own deadline even while a multi-beat write still holds it, so its
        own bound leaves the hold out. A younger line commits it only once that line's hold has ended.
        """
        result = "open"
        for number in range(state.chain, chain - 1, -1):
            record = state.chains.get(number)
            if record is None:
                continue
            bounds = record.bounds(segment, held=False) if number == chain else record.bounds(0)
            if bounds is None:
                continue
            early, late = bounds
            if cycle >= late + DEADLINE_BAND:
                return "committed"
            if cycle >= early - DEADLINE_BAND:
                result = "band"
        return result

    # Hold bound start
    def backlog(self, port, before=None):
        """Lines of a port not yet received by the device, optionally only those older than a line."""
        return sum(1 for chain, table in self.ports[port].outstanding.items()
                   if table and (before is None or chain < before))

    def _start_hold(self, write, cycle):
        busy = self.busy(write.port)
        for entry in write.entries:
            entry.start = cycle
            entry.busy = busy

    def _start_queued(self, cycle):
        """Start the bound of a write that may wait for a free line once the rings it can wait on have room.

        A W beat that waited with WREADY low can be queued behind any port, so such a write waits on every
        ring. A write that found its own ring full waits on that ring only. A write that spans more lines than
        are free enters line by line as older lines leave, so its own ring must have room for its last line.
        """
        waiting = []
        for write in self.queued_writes:
            ports = range(self.num_ports) if write.w_waited else [write.port]
            full = any(self.backlog(port, write.last_chain if port == write.port else None) >= self.wcb_lines
                       for port in ports)
            if full:
                waiting.append(write)
            else:
                # Count the deadline from here, because the write entered the buffer only once its ring had room
                self._set_deadlines(write, cycle)
                self._start_hold(write, cycle)
        self.queued_writes = waiting

    def b(self, cycle, bid, bresp):
        waiting = self.outstanding_b.get(bid)
        if not waiting:
            self.error(f"cycle {cycle}: B with ID {bid} and no write of that ID waiting")
            return
        write = waiting.pop(0)
        where = f"cycle {cycle}: B of write {write.serial} (ID {bid} addr {write.address:#x})"
        if write.received_beats < write.beats:
            self.error(f"{where} before its last W beat")
        elif cycle <= write.last_w_cycle:
            self.error(f"{where} in the cycle of its last W beat")
        if write.expected is not None and bresp not in write.expected:
            names = "/".join(RESPONSE_NAMES[code] for code in sorted(write.expected))
            self.error(f"{where}: BRESP {RESPONSE_NAMES[bresp]}, expected {names}")
        if write.barrier and write.kind == "memory" and write.burst == BURST_INCR and write.port is not None:
            self.stats["barriers"] += 1
            check = BarrierCheck(write.port, write.last_chain, write.serial, cycle, self.busy(write.port))
            if self._barrier_done(check):
                return
            self.stats["barrier_early"] += 1
            if self.barrier_slack is None:
                self._barrier_error(check, cycle)
            else:
                self.barrier_checks.append(check)

    # Memory write beat into byte writes
    def _memory_beat(self, write, beat, cycle, data, strobe):
        port = write.port
        settings = self.settings[port]
        state = self.ports[port]
        size_bytes = 1 << write.size
        aligned = write.address & ~(size_bytes - 1)
        beat_address = write.address if beat == 0 else aligned + beat * size_bytes
        low = beat_address % BEAT_BYTES
        high = (beat_address & ~(size_bytes - 1)) % BEAT_BYTES + size_bytes - 1
        lanes = [lane for lane in range(low, high + 1) if strobe >> lane & 1]
        beat_base = beat_address & ~(BEAT_BYTES - 1)
        pcie_line = settings.memory.translate(beat_base) // LINE_BYTES

        # Open a new line unless the beat can merge into the open one
        merges = (
            not state.commit_pending
            and state.open_line == pcie_line
            and (beat > 0 or write.combinable)
        )
        filling = merges and beat > 0 and write.last_chain == state.chain
        if filling:
            # Merge a later beat into the line its write is filling, because that line waits for the last beat
            deadline = "open"
        elif merges:
            deadline = self._deadline_state(state, state.chain, cycle, len(state.chains[state.chain].doorbell) - 1)
        else:
            deadline = "open"
        if merges and deadline == "open":
            self.counts[port]["merge"] += 1
        elif merges and deadline == "band":
            # Merge, but let the device see a split here, because the line may have reached its deadline
            self.counts[port]["merge_maybe"] += 1
            chain = state.chains[state.chain]
            chain.splits.add(len(chain.doorbell))
            chain.split_cycles[len(chain.doorbell)] = cycle
            chain.doorbell.append(False)
        else:
            state.chain += 1
            state.open_line = pcie_line
            state.chains[state.chain] = Chain(write.serial, settings.hold, opened=cycle)
            write.opened.append(state.chain)
        write.filled.add(state.chain)
        state.commit_pending = False
        current = state.chains[state.chain]
        segment = len(current.doorbell) - 1

        # Doorbell supersede and floor
        doorbell_lanes = {}
        for lane in lanes:
            number = settings.doorbells.index(beat_base + lane)
            if number is not None:
                doorbell_lanes.setdefault(number, []).append(lane)
        full_cover = (
            write.beats == 1
            and len(doorbell_lanes) == 1
            and len(lanes) == 4
            and len(next(iter(doorbell_lanes.values()))) == 4
        )
        if doorbell_lanes:
            self.counts[port]["db_write"] += 1
            state.doorbell_chains.add(state.chain)
            current.doorbell[segment] = True
        if doorbell_lanes and not full_cover:
            # Raise the floor past the open line, so a full-cover write merged after this one stays too
            state.doorbell_floor = state.chain + 1
            state.floor_segment = segment
            for latest in state.doorbell_latest.values():
                latest[1] = False
        superseded = None
        certain = False
        if full_cover:
            number = next(iter(doorbell_lanes))
            latest = state.doorbell_latest.get(number)
            if latest and latest[1] and (latest[0][0].chain >= state.doorbell_floor or latest[2]):
                committed = self._deadline_state(state, latest[0][0].chain, cycle, latest[0][0].segment)
                if committed != "committed":
                    superseded = latest[0]
                    certain = committed == "open" and latest[0][0].chain >= state.doorbell_floor

        # Record the bytes
        entries = []
        for lane in lanes:
            axi_address = beat_base + lane
            pcie_address = settings.memory.translate(axi_address)
            entry = ByteWrite(
                port,
                pcie_address,
                (data >> (8 * lane)) & 0xFF,
                state.beat_index,
                state.chain,
                cycle,
                self.busy(port),
                settings.hold,
                write.serial,
                segment=segment,
            )
            previous = state.last_in_chain.get((state.chain, pcie_address))
            if previous is not None:
                self._release(state, previous)
            state.last_in_chain[(state.chain, pcie_address)] = entry
            state.history.setdefault(pcie_address, []).append(entry)
            state.outstanding.setdefault(state.chain, {})[id(entry)] = entry
            entries.append(entry)
        write.entries.extend(entries)
        write.last_chain = state.chain
        if write.first_chain is None:
            write.first_chain = state.chain
        state.beat_index += 1
        self.stats["bytes"] += len(entries)

        if superseded:
            self.counts[port]["supersede" if certain else "supersede_maybe"] += 1
            for entry in superseded:
                self._release(state, entry)

            # Pass the cancelled line's deadline on, and only as the latest bound when the supersede is certain
            cancelled = state.chains.get(superseded[0].chain)
            bounds = cancelled.bounds(superseded[0].segment) if cancelled else None
            if bounds is not None:
                early, late = bounds
                current.inherit_early = early if current.inherit_early is None else min(current.inherit_early, early)
                if certain:
                    current.inherit_late = late if current.inherit_late is None else min(current.inherit_late, late)
        if full_cover:
            # Let a ring placed behind the floor be superseded when a deadline split after the floor may have
            # put it in a line of its own
            uncertain = state.chain < state.doorbell_floor and any(
                split > state.floor_segment for split in current.splits)
            state.doorbell_latest[next(iter(doorbell_lanes))] = [entries, True, uncertain]

        # Commit every line after the last beat of a non-combinable write
        if beat == write.beats - 1 and not write.combinable:
            state.commit_pending = True
            for latest in state.doorbell_latest.values():
                latest[1] = False

    # Containment of a port
    def contain(self, port):
        """Let the port's buffer be discarded: no byte still in it is owed, and open writes may fail."""
        settings = self.settings[port]
        settings.contained = True
        state = self.ports[port]
        for table in state.outstanding.values():
            for entry in table.values():
                entry.required = False
                entry.discarded = True
        state.outstanding.clear()
        self.barrier_checks = [check for check in self.barrier_checks if check.port != port]
        self.queued_writes = [write for write in self.queued_writes if write.port != port]
        for waiting in self.outstanding_b.values():
            for write in waiting:
                if write.port == port and write.expected is not None:
                    write.expected = write.expected | {self.error_response()}

    def release(self, port):
        """Start the port again from an empty buffer."""
        self.settings[port].contained = False
        state = self.ports[port]
        state.commit_pending = True
        state.open_line = None
        for latest in state.doorbell_latest.values():
            latest[1] = False

    def _discarded_beat(self, write, beat, cycle, data, strobe):
        # Keep the bytes as values the device may still see, because a write near the trigger may leave
        port = write.port
        settings = self.settings[port]
        state = self.ports[port]
        size_bytes = 1 << write.size
        aligned = write.address & ~(size_bytes - 1)
        beat_address = write.address if beat == 0 else aligned + beat * size_bytes
        low = beat_address % BEAT_BYTES
        high = (beat_address & ~(size_bytes - 1)) % BEAT_BYTES + size_bytes - 1
        beat_base = beat_address & ~(BEAT_BYTES - 1)
        for lane in range(low, high + 1):
            if not strobe >> lane & 1:
                continue
            entry = ByteWrite(port, settings.memory.translate(beat_base + lane), (data >> (8 * lane)) & 0xFF,
                              state.beat_index, state.chain, cycle, self.busy(port), settings.hold, write.serial,
                              required=False, discarded=True)
            state.history.setdefault(entry.address, []).append(entry)
        state.beat_index += 1

    def _release(self, state, entry):
        if not entry.required:
            return
        entry.required = False
        state.outstanding.get(entry.chain, {}).pop(id(entry), None)

    # Device arrivals
    def device_write(self, port, record, cycle=None):
        state = self.ports[port]
        arrival = record.cycle if cycle is None else cycle
        start = record.cycle
        late = []
        segments = {}

        # Group the bytes by DW, because the line of a DW is decided from all of its bytes
        groups = []
        for address, value in record.bytes_written:
            if groups and groups[-1][0][0] >> 2 == address >> 2:
                groups[-1].append((address, value))
            else:
                groups.append([(address, value)])
        entries = []
        recovered = []
        for group in groups:
            self.stats["received"] += len(group)
            entries.extend(self._match_dw(state, port, group, arrival, recovered))
        entries = [entry for entry in entries if entry is not None]

        # Give a byte that may stand for an older equal value the segments of both, until a copy decides it
        for entry in entries:
            entry.arrival = start
            low = entry.alias.segment if entry.alias else entry.segment
            segments.setdefault(entry.chain, []).append((low, entry.segment))

        # Check the start of this TLP, and of an earlier one whose byte turned out to be an older value
        for entry in entries + recovered:
            if entry.start is None:
                continue
            idle = self._idle_since_commit(port, entry, entry.arrival)
            if idle is None:
                continue
            if self.stats["start_idle"] is None or idle > self.stats["start_idle"]:
                self.stats["start_idle"] = idle
            if idle > START_LATENCY:
                late.append((entry, entry.arrival - entry.start, idle))
        if late:
            entry, delay, idle = late[0]
            self.error(
                f"port {port} cycle {entry.arrival}: byte {entry.address:#x} written at cycle {entry.cycle} "
                f"(last beat of its write at {entry.start}, hold {entry.hold}) started on the stream after "
                f"{delay} cycles, {idle} idle cycles after its latest commit or credit return, "
                f"{len(late)} late bytes in this TLP"
            )
        self.counts[port]["mwr_tlp"] += 1
        certain, possible = self._doorbell_tlp(state, segments)
        if certain:
            self.counts[port]["db_tlp"] += 1
        elif possible:
            self.counts[port]["db_tlp_maybe"] += 1
        self._check_barriers(arrival)

        # Free the TLP's lines from its end beat, which a queued write may have waited for
        if self.queued_writes:
            self._start_queued(record.end_cycle)

    def _idle_since_commit(self, port, entry, start):
        """Idle cycles before a TLP start, counted from the latest commit or the latest credit return after it,
        or None while a write that holds the line is incomplete."""
        commit = self._line_commit(port, entry)
        if commit is None:
            return None
        if self.stream is None:
            return start - commit - (self.busy(port) - entry.busy)
        device = self.stream(port)
        base = max(device.idle_at(commit), device.idle_at_return(commit, start))
        return device.idle_at(start) - base

    def _line_commit(self, port, entry):
        """Latest cycle in which a byte's line is committed by its deadline or by the end of a hold."""
        deadline = entry.start + ENTRY_LATENCY + entry.hold
        chain = self.ports[port].chains.get(entry.chain)
        bounds = chain.bounds(entry.segment, held=False) if chain else None

        # Count a multi-beat write as holding the line when its first beat may have been placed before the deadline
        before = deadline
        if bounds is not None:
            before = min(before, bounds[1] + DEADLINE_BAND)
        placed = deadline
        for first, last in chain.fills if chain else ():
            if first < before:
                placed = max(placed, last + ENTRY_LATENCY)

        # Leave the commit unbounded while such a write still has beats to come or waits for a free line
        for write in self.writes_waiting_w[:1] + self.queued_writes:
            if write.beats > 1 and entry.chain in write.filled and write.first_w_cycle < before:
                return None
        return placed + COMMIT_LATENCY

    def _doorbell_tlp(self, state, segments):
        """Whether a TLP carries bytes of a doorbell line, for certain and possibly, under deadline splits.

        Each byte comes with the lowest and highest segment it may have been written in.
        """
        certain = possible = False
        for number, ranges in segments.items():
            chain = state.chains.get(number)
            if chain is None:
                continue
            below = min(high for _, high in ranges)
            above = max(low for low, _ in ranges)

            # Drop split points that bytes of the TLP lie on both sides of, because one TLP takes its bytes from
            # one line
            chain.splits -= set(range(below + 1, above + 1))

            # Count the TLP as possible when any segment that may share its line is a doorbell segment
            low = min(low for low, _ in ranges)
            high = max(high for _, high in ranges)
            first, last = chain.line_segments(low, high)
            certain |= any(chain.doorbell[below : above + 1])
            possible |= any(chain.doorbell[first : last + 1])
        return certain, possible

    def _match_dw(self, state, port, group, cycle, recovered):
        """Entries for the received bytes of one DW, taken from one line where the host writes allow it.

        An older entry found to be what an earlier TLP carried is added to recovered.
        """
        options = {}
        copies = {}
        for address, value in group:
            history = state.history.get(address)
            where = f"port {port} cycle {cycle}: byte {address:#x} = {value:#04x}"
            if not history:
                self.error(f"{where} was never written by the host")
                continue
            start = state.pointer.get(address, 0)
            candidates = [index for index in range(start, len(history)) if history[index].value == value]
            older = None if candidates else self._split_copy(state, history, start, value)
            if older is not None:
                # Take this copy as the later write and the earlier copy as the older value
                copies[address] = older
                options[address] = (history, [start - 1], [start - 1])
                continue
            if not candidates:
                values = [f"{entry.value:#04x}" for entry in history[start:]]
                earlier = [f"{entry.value:#04x}@{entry.cycle}" for entry in history[max(0, start - 4):start]]
                self.error(f"{where} does not match the host writes still pending there {values}, latest "
                           f"earlier writes {earlier}")
                continue
            required = next((index for index in range(start, len(history)) if history[index].required),
                            len(history))
            valid = [index for index in candidates if index <= required]
            options[address] = (history, candidates, valid)

        # Rank the lines that hold a value of every byte, keeping ring order and skipping no committed byte
        common = None
        for history, candidates, _ in options.values():
            chains = {history[index].chain for index in candidates}
            common = chains if common is None else common & chains
        ranked = []
        for chain in common or ():
            no_skip = all(any(history[index].chain == chain for index in valid)
                          for history, _, valid in options.values())
            in_order = chain >= state.max_chain_received
            ranked.append((no_skip and in_order, no_skip, chain))

        # Prefer the youngest consistent line and otherwise the oldest, so that the checks below report it
        choice = latest = None
        if ranked:
            best = max(ranked, key=lambda item: (item[0], item[1], item[2] if item[0] else -item[2]))
            choice = best[2]
            latest = best[0]
        elif len(options) > 1:
            shown = " ".join(f"{address:#x} = {value:#04x}" for address, value in group)
            self.error(f"port {port} cycle {cycle}: DW bytes {shown} were never held together in one line")

        picks = {}
        pools = {}
        for address, value in group:
            if address not in options:
                continue
            history, candidates, valid = options[address]
            if choice is None:
                picks[address] = self._choose_byte(state, history, candidates, valid)
            else:
                # Take the latest value in the chosen line, because an older equal value may have been merged
                # over in the same line
                pool = [index for index in valid if history[index].chain == choice]
                pool = pool or [index for index in candidates if history[index].chain == choice]
                pools[address] = pool
                picks[address] = pool[-1] if latest else pool[0]
        self._match_writes(options, pools, picks)

        entries = []
        for address, value in group:
            if address not in picks:
                entries.append(None)
                continue
            history = options[address][0]
            older = copies.get(address)
            if older is not None:
                taken = history[picks[address]]
                older.received = True
                older.skipped = False
                older.arrival = taken.arrival
                taken.alias = None
                recovered.append(older)
            else:
                history[picks[address]].alias = self._split_alias(state, history, picks[address])
            entries.append(self._accept(state, port, address, value, cycle, history, picks[address]))
        return entries

    @staticmethod
    def _split_alias(state, history, pick):
        """Older unreceived entry of a byte with the picked value that a line closed at a possible split before
        the pick would have held instead, or None.

        A beat merged as its line reached the deadline may have opened a line of its own, and then an equal value
        can arrive twice, first from the older line.
        """
        entry = history[pick]
        chain = state.chains.get(entry.chain)
        if chain is None:
            return None
        splits = chain.splits | chain.known_splits
        start = state.pointer.get(entry.address, 0)
        for index in range(pick - 1, start - 1, -1):
            older = history[index]
            if older.chain != entry.chain or older.received:
                return None
            if any(older.segment < split <= entry.segment for split in splits):
                return older if older.value == entry.value else None
        return None

    @staticmethod
    def _split_copy(state, history, start, value):
        """Older entry that the previous copy of a byte stood for, when this copy repeats its value, or None.

        The previous copy is taken as the older value only while a split between the two can still have
        happened, so a repeated byte that no split explains still fails.
        """
        if start == 0:
            return None
        taken = history[start - 1]
        older = taken.alias
        if older is None or older.received or not taken.received or taken.value != value:
            return None
        chain = state.chains.get(taken.chain)
        splits = chain.splits | chain.known_splits if chain else set()
        if not any(older.segment < split <= taken.segment for split in splits):
            return None
        return older

    @staticmethod
    def _match_writes(options, pools, picks):
        """Move a byte back to an older equal value when another byte of its DW shows that its write had not
        reached the line yet.

        A write that also wrote another byte of the DW, in the same line, with that byte showing an older write,
        cannot have been in the line when it was sent.
        """
        for address, pool in pools.items():
            history = options[address][0]
            entry = history[picks[address]]
            for other, index in picks.items():
                if other == address:
                    continue
                other_history = options[other][0]
                shown = other_history[index]
                if shown.serial >= entry.serial:
                    continue
                if not any(item.serial == entry.serial and item.chain == entry.chain for item in other_history):
                    continue
                older = [item for item in pool if history[item].serial <= shown.serial]
                if older:
                    picks[address] = older[-1]
                    entry = history[older[-1]]

    def _choose_byte(self, state, history, candidates, valid):
        """Entry for one byte on its own, for a DW whose bytes no single line explains."""
        ordered = [index for index in valid if history[index].chain >= state.max_chain_received]
        return ordered[-1] if ordered else (valid or candidates)[0]

    def _accept(self, state, port, address, value, cycle, history, chosen):
        where = f"port {port} cycle {cycle}: byte {address:#x} = {value:#04x}"
        start = state.pointer.get(address, 0)
        entry = history[chosen]

        # Bytes passed over must have been merged over or superseded
        for skipped in history[start:chosen]:
            skipped.skipped = True
            if skipped.required:
                self.error(
                    f"{where} arrived but the committed value {skipped.value:#04x} written at cycle "
                    f"{skipped.cycle} was never sent"
                )
                self._release(state, skipped)
        state.pointer[address] = chosen + 1
        entry.received = True
        self._release(state, entry)
        self._note_split(state, history, entry)

        # Lines are sent in ring order
        if entry.chain < state.max_chain_received:
            self.error(
                f"{where} (written at cycle {entry.cycle}) arrived after a byte of a younger line"
            )
            return entry
        for chain in sorted(key for key in state.outstanding if key < entry.chain):
            missing = list(state.outstanding[chain].values())
            if missing:
                first = min(missing, key=lambda item: item.index)
                self.error(
                    f"{where} (written at cycle {entry.cycle}) arrived before the older byte "
                    f"{first.address:#x} = {first.value:#04x} written at cycle {first.cycle}, "
                    f"{len(missing)} older bytes outstanding"
                )
                for item in missing:
                    self._release(state, item)
            del state.outstanding[chain]
        state.max_chain_received = entry.chain
        return entry

    def _note_split(self, state, history, entry):
        """Mark a split as real once two values of one byte have arrived from one chain."""
        chain = state.chains.get(entry.chain)
        if chain is None or not chain.splits:
            return
        for other in history:
            if other is entry or not other.received or other.chain != entry.chain or other.segment == entry.segment:
                continue
            low, high = sorted((other.segment, entry.segment))
            between = [split for split in chain.splits if low < split <= high]
            if len(between) == 1:
                chain.splits.discard(between[0])
                chain.known_splits.add(between[0])

    # Barrier B against device arrivals
    def _barrier_done(self, check):
        state = self.ports[check.port]
        return not any(state.outstanding[chain] for chain in state.outstanding if chain <= check.chain)

    def _check_barriers(self, cycle):
        remaining = []
        for check in self.barrier_checks:
            if self._barrier_done(check):
                continue
            allowed = self.barrier_slack + (self.busy(check.port) - check.busy)
            if cycle - check.cycle > allowed:
                self._barrier_error(check, cycle)
                continue
            remaining.append(check)
        self.barrier_checks = remaining

    def _barrier_error(self, check, cycle):
        state = self.ports[check.port]
        missing = [entry for chain in state.outstanding if chain <= check.chain
                   for entry in state.outstanding[chain].values()]
        first = min(missing, key=lambda item: item.index)
        self.error(
            f"port {check.port} cycle {cycle}: barrier write {check.serial} got B at cycle {check.cycle} "
            f"with {len(missing)} bytes of it or of older writes not yet at the device, first "
            f"{first.address:#x} = {first.value:#04x} written at cycle {first.cycle}"
        )

    def tick(self, cycle):
        if self.barrier_checks:
            self._check_barriers(cycle)

    # End of test
    def pending(self):
        return sum(len(table) for state in self.ports for table in state.outstanding.values())

    def final_check(self, devices=None):
        if self.stats["start_idle"] is not None:
            self.log.info("worst TLP start: %d idle cycles after its line's commit bound or a credit return, "
                          "%d allowed", self.stats["start_idle"], START_LATENCY)
        for awid, waiting in self.outstanding_b.items():
            for write in waiting:
                self.error(f"write {write.serial} (ID {awid} addr {write.address:#x}) never got a B")
        for port, state in enumerate(self.ports):
            for chain in sorted(state.outstanding):
                for entry in sorted(state.outstanding[chain].values(), key=lambda item: item.index)[:8]:
                    self.error(
                        f"port {port}: byte {entry.address:#x} = {entry.value:#04x} written at cycle "
                        f"{entry.cycle} never reached the device"
                    )
            if devices is None:
                continue
            memory = devices[port].memory
            for address, history in state.history.items():
                last = history[-1]
                if last.discarded:
                    # Compare with the latest value that arrived, because the later ones may have been discarded
                    arrived = [entry for entry in history if entry.received]
                    if arrived and memory.get(address) != arrived[-1].value:
                        self.error(f"port {port}: device byte {address:#x} is {memory.get(address)}, latest "
                                   f"value received {arrived[-1].value:#04x}")
                    continue
                if memory.get(address) != last.value:
                    seen = memory.get(address)
                    self.error(
                        f"port {port}: device byte {address:#x} is "
                        f"{'unwritten' if seen is None else hex(seen)}, host last wrote {last.value:#04x}"
                    )
        return self.errors


# Host reads and configuration accesses
SEGMENT_BYTES = 256

# A request whose AR or AW comes this many cycles after a trigger is decoded as contained
CONTAIN_DECODE_CYCLES = 3
ALL_ONES_BEAT = (1 << 256) - 1


@dataclass
class Segment:
    read: object
    index: int
    axi_address: int
    size: int
    pcie_address: int
    request: object = None


@dataclass
class HostRead:
    serial: int
    arid: int
    address: int
    beats: int
    size: int
    burst: int
    cycle: int
    port: int = None
    kind: str = None
    expect: str = "data"
    snapshot: int = 0
    segments: list = field(default_factory=list)
    beat_ranges: list = field(default_factory=list)
    received: int = 0
    responses: list = field(default_factory=list)
    data: list = field(default_factory=list)
    config: tuple = None
    first_be: int = 0
    done_cycle: int = None
    label: str = ""
    lenient: bool = False


@dataclass
class ConfigWrite:
    write: object
    port: int
    target: tuple
    first_be: int
    data: bytes
    snapshot: int
    request: object = None
    lenient: bool = False


def ecam_fields(offset):
    return (offset >> 15) & 0x1F, (offset >> 12) & 0x7, (offset >> 2) & 0x3FF


def beat_ranges(address, size, beats):
    """First and last byte address of every beat of an INCR burst."""
    size_bytes = 1 << size
    aligned = address & ~(size_bytes - 1)
    ranges = [(address, aligned + size_bytes - 1)]
    for beat in range(1, beats):
        start = aligned + beat * size_bytes
        ranges.append((start, start + size_bytes - 1))
    return ranges


class ReadModel:
    """Expected R data, responses and order of host reads, and the configuration write B rule.

    The expected data of a forwarded read is what the device returned for it. The device takes its
    memory image when the MRd arrives, and the ordering check here makes that image include every
    write whose B preceded the read's AR.
    """

    def __init__(self, model, devices, log=None):
        self.model = model
        self.devices = devices
        self.log = log or logging.getLogger("cocotb.odr.reads")
        self.errors = []
        self.serial = 0
        self.by_id = {}
        self.reads = []
        self.pending = [[] for _ in devices]
        self.config_writes = [[] for _ in devices]
        self.completed = [[] for _ in devices]
        self.delivered = [0] * len(devices)
        self.current = None
        self.listeners = []
        self.contained = {}
        self.suspect = set()
        self.stats = {"reads": 0, "beats": 0, "segments": 0, "config": 0, "errors": 0}
        self.completion_ends = [[] for _ in devices]
        for device in devices:
            device.request_listeners.append(self.request)

    def attach(self, env):
        from odr_rx_monitor import RxMonitor

        monitor = env.monitor
        monitor.ar_listeners.append(self.ar)
        monitor.r_listeners.append(self.r)
        monitor.b_listeners.insert(0, self.b)
        monitor.aw_listeners.append(self.aw)
        self.model.write_listeners.append(self.write_done)
        self.rx_monitors = [RxMonitor(env, port) for port in range(len(self.devices))]
        for rx_monitor in self.rx_monitors:
            rx_monitor.listeners.append(self.received)
        return self

    # Completions accepted on the receive streams, by tag
    def received(self, port, cycle, dws):
        from odr_rx_monitor import completion_fields

        fields = completion_fields(dws)
        if fields is not None:
            self.completion_ends[port].append((cycle, *fields))

    def completion_received(self, port, request, before):
        """Cycle in which the block accepted the last beat of a completion for a request, before a cycle."""
        tag = request.tlp.tag
        for cycle, seen_tag, _ in self.completion_ends[port]:
            if request.cycle < cycle < before and seen_tag == tag:
                return cycle
        return None

    def recent_completions(self, port, before, count=3):
        ends = [entry for entry in self.completion_ends[port] if entry[0] < before]
        return ", ".join(f"tag {tag:#04x} at cycle {cycle}" for cycle, tag, _ in ends[-count:]) or "none"

    def error(self, message):
        self.errors.append(message)
        self.log.error(message)

    # Containment of a port
    def _loosen(self, port):
        for waiting in self.by_id.values():
            for read in waiting:
                if read.port == port:
                    read.lenient = True
        for record in self.config_writes[port]:
            record.lenient = True
        for waiting in self.model.outstanding_b.values():
            for write in waiting:
                record = getattr(write, "config_record", None)
                if write.port == port and record is not None:
                    record.lenient = True

    def suspect_port(self, port):
        """Let every request of the port fail from now on, for a trigger whose cycle is not known."""
        self.suspect.add(port)
        self._loosen(port)

    def contain(self, port, cycle):
        """Requests in flight may fail, and requests from the third cycle after the trigger must fail."""
        self.contained[port] = cycle
        self._loosen(port)

    def release(self, port):
        """Forget the requests that containment ended, so that later requests do not match them."""
        self.contained.pop(port, None)
        self.suspect.discard(port)
        self.pending[port] = [item for item in self.pending[port]
                              if not (item.read if isinstance(item, Segment) else item).lenient]
        self.config_writes[port] = [record for record in self.config_writes[port] if not record.lenient]

    # Ordering point of a request, counted in writes of its port that have their B
    def _ordered(self, port, snapshot, where):
        writes = self.completed[port]
        start = self.delivered[port]
        for index in range(start, snapshot):
            write = writes[index]
            missing = [entry for entry in write.entries if entry.required]
            if missing:
                self.error(f"{where} arrived before write {write.serial} (addr {write.address:#x}, B at cycle "
                           f"{write.b_cycle}, before the request's AR or AW) reached the device, first byte "
                           f"{missing[0].address:#x}")
                return
        while self.delivered[port] < len(writes) and not any(
                entry.required for entry in writes[self.delivered[port]].entries):
            self.delivered[port] += 1

    def _snapshot(self, port, cycle):
        """Writes of a port whose B came before this cycle, because a B in the AR cycle leaves the order free."""
        writes = self.completed[port]
        count = len(writes)
        while count and writes[count - 1].b_cycle >= cycle:
            count -= 1
        return count

    def b(self, cycle, bid, bresp):
        waiting = self.model.outstanding_b.get(bid)
        if not waiting:
            return
        write = waiting[0]
        if write.port is not None and write.kind == "memory":
            write.b_cycle = cycle
            self.completed[write.port].append(write)
        if write.kind == "config" and write.port is not None:
            self._config_b(cycle, write, bresp)

    # Configuration writes
    def aw(self, cycle, awid, address, length, size, burst, cache):
        # Take the write from its ID queue, because W beats replayed in model.aw may already have retired it
        waiting = self.model.outstanding_b.get(awid)
        write = waiting[-1] if waiting else None
        if write is not None and write.port is not None:
            write.snapshot = self._snapshot(write.port, cycle)

    def write_done(self, write):
        if write.kind != "config" or write.port is None:
            return
        settings = self.model.settings[write.port]
        offset = write.address - (settings.config.axi_base & ~(CONFIG_WINDOW_BYTES - 1))
        device, function, register = ecam_fields(offset)
        strobe = write.strobes[0] if write.strobes else 0
        dw_lane = (write.address & 0x1C)
        lanes = strobe >> dw_lane & 0xF
        outside = strobe & ~(0xF << dw_lane)
        legal = (write.beats == 1 and write.burst == BURST_INCR and write.size <= 5 and not outside)
        record = ConfigWrite(write, write.port, (settings.sec_bus, device, function, register), lanes, b"",
                             getattr(write, "snapshot", 0))
        record.lenient = write.port in self.contained or write.port in self.suspect
        write.config_record = record
        write.config_legal = legal and device == 0
        if write.config_legal:
            self.config_writes[write.port].append(record)

    def _config_b(self, cycle, write, bresp):
        record = getattr(write, "config_record", None)
        where = f"cycle {cycle}: B of configuration write {write.serial} addr {write.address:#x}"
        error = self.model.error_response()
        if record is None or not write.config_legal:
            if bresp != error:
                self.error(f"{where}: {RESPONSE_NAMES[bresp]} for an access that is not forwarded, expected "
                           f"{RESPONSE_NAMES[error]}")
            if record is not None and record.request is not None:
                self.error(f"{where}: an access that is not forwarded was sent as CfgWr0")
            return
        request = record.request
        if record.lenient:
            completed = request is not None and request.sent_cycles and request.answer.status == "SC" \
                and not request.answer.drop and not request.answer.drop_all
            if bresp != error and not (bresp == OKAY and completed):
                self.error(f"{where}: {RESPONSE_NAMES[bresp]} in containment without a successful completion")
            return
        if request is None:
            self.error(f"{where} before its CfgWr0 reached the device")
            return
        # A CfgWr0 that the device never answers ends by completion timeout, with the error response
        if request.answer.drop or request.answer.drop_all:
            if bresp != error:
                self.error(f"{where}: {RESPONSE_NAMES[bresp]} for a CfgWr0 that got no completion (tag "
                           f"{request.tlp.tag:#04x}, CfgWr0 at cycle {request.cycle}), expected {RESPONSE_NAMES[error]}")
            else:
                self.log.info("%s: %s %d cycles after a CfgWr0 that got no completion", where, RESPONSE_NAMES[bresp],
                              cycle - request.cycle)
            return
        if not request.sent_cycles:
            self.error(f"{where} before the device sent the CfgWr0 completion (tag {request.tlp.tag:#04x}, CfgWr0 at "
                       f"cycle {request.cycle}), completions received last: "
                       f"{self.recent_completions(write.port, cycle)}")
            return
        if request.answer.late:
            return
        if self.completion_received(write.port, request, cycle) is None:
            self.error(f"{where} before the block received the CfgWr0 completion (tag {request.tlp.tag:#04x}, handed "
                       f"to the receive stream at cycle {request.sent_cycles[0]}), completions received last: "
                       f"{self.recent_completions(write.port, cycle)}")
            return
        failed = request.answer.status != "SC" or request.answer.drop or request.answer.drop_all
        expected = error if failed else OKAY
        if bresp != expected:
            self.error(f"{where}: {RESPONSE_NAMES[bresp]} after a {request.answer.status} completion, expected "
                       f"{RESPONSE_NAMES[expected]}")

    # Read address
    def ar(self, cycle, arid, address, length, size, burst):
        read = HostRead(self.serial, arid, address, length + 1, size, burst, cycle)
        read.label = f"read {read.serial} (ID {arid} addr {address:#x} len {length} size {size})"
        self.serial += 1
        self.stats["reads"] += 1
        read.port, read.kind = self.model.decode(address)
        self.by_id.setdefault(arid, []).append(read)
        self.reads.append(read)
        read.beat_ranges = beat_ranges(address, min(size, 5), read.beats)
        if read.port is None:
            read.expect = "decerr"
            return
        read.snapshot = self._snapshot(read.port, cycle)
        settings = self.model.settings[read.port]
        trigger = self.contained.get(read.port)
        if trigger is not None and cycle - trigger >= CONTAIN_DECODE_CYCLES:
            read.expect = "error"
            return
        read.lenient = trigger is not None or read.port in self.suspect
        if burst != BURST_INCR or size > 5:
            read.expect = "error"
            return
        if read.kind == "memory":
            self._segments(read, settings)
            return

        # Configuration read of one DW at most, to device 0 only
        offset = address - (settings.config.axi_base & ~(CONFIG_WINDOW_BYTES - 1))
        device, function, register = ecam_fields(offset)
        first, last = read.beat_ranges[0]
        if read.beats != 1 or first >> 2 != last >> 2 or device != 0:
            read.expect = "error"
            return
        read.config = (settings.sec_bus, device, function, register)
        read.first_be = sum(1 << lane for lane in range(first & 3, (last & 3) + 1))
        self.pending[read.port].append(read)
        self.stats["config"] += 1

    def _segments(self, read, settings):
        start = read.beat_ranges[0][0]
        end = read.beat_ranges[-1][1] + 1
        address = start
        while address < end:
            stop = min(end, (address // SEGMENT_BYTES + 1) * SEGMENT_BYTES)
            segment = Segment(read, len(read.segments), address, stop - address, settings.memory.translate(address))
            read.segments.append(segment)
            self.pending[read.port].append(segment)
            address = stop
        self.stats["segments"] += len(read.segments)

    # Requests seen at the device
    def request(self, port, request):
        tlp = request.tlp
        where = f"port {port} cycle {request.cycle}: {tlp.fmt_type.name} tag {tlp.tag} addr {tlp.address:#x}"
        name = tlp.fmt_type.name
        if name.startswith("MEM_READ"):
            self._match_segment(port, request, where)
        elif name == "CFG_READ_0":
            self._match_config_read(port, request, where)
        elif name == "CFG_WRITE_0":
            self._match_config_write(port, request, where)

    def _match_segment(self, port, request, where):
        tlp = request.tlp
        for segment in self.pending[port]:
            if not isinstance(segment, Segment):
                continue
            first = segment.pcie_address & ~3
            dws = ((segment.pcie_address + segment.size + 3) & ~3) - first
            if tlp.address == first and 4 * tlp.length == dws:
                break
        else:
            self.error(f"{where} len {tlp.length} matches no host read segment")
            return
        self.pending[port].remove(segment)
        segment.request = request
        read = segment.read

        # Every requested byte must be enabled
        enables = []
        for index in range(tlp.length):
            mask = tlp.first_be if index == 0 else (tlp.last_be if index == tlp.length - 1 else 0xF)
            enables += [mask >> lane & 1 for lane in range(4)]
        offset = segment.pcie_address - tlp.address
        if not all(enables[offset:offset + segment.size]):
            self.error(f"{where}: BE {tlp.first_be:04b}/{tlp.last_be:04b} leave out bytes of {read.label}")
        if (tlp.address % SEGMENT_BYTES) + 4 * tlp.length > SEGMENT_BYTES:
            self.error(f"{where}: MRd of {tlp.length} DW crosses a 256-byte boundary")
        self._ordered(port, read.snapshot, f"{where} for {read.label}")

    def _match_config_read(self, port, request, where):
        tlp = request.tlp
        target = config_target(tlp)
        for read in self.pending[port]:
            if isinstance(read, HostRead) and read.config == target:
                break
        else:
            self.error(f"{where}: CfgRd0 to {target} matches no host configuration read")
            return
        self.pending[port].remove(read)
        read.segments = [Segment(read, 0, read.address, 4, 0, request)]
        if tlp.first_be != read.first_be:
            self.error(f"{where}: CfgRd0 First BE {tlp.first_be:04b}, expected {read.first_be:04b} for {read.label}")
        self._ordered(port, read.snapshot, f"{where} for {read.label}")

    def _match_config_write(self, port, request, where):
        tlp = request.tlp
        target = config_target(tlp)
        for record in self.config_writes[port]:
            if record.target == target:
                break
        else:
            self.error(f"{where}: CfgWr0 to {target} matches no host configuration write")
            return
        self.config_writes[port].remove(record)
        record.request = request
        if tlp.first_be != record.first_be:
            self.error(f"{where}: CfgWr0 First BE {tlp.first_be:04b}, expected {record.first_be:04b}")
        self._ordered(port, record.snapshot, where)

    # Read data
    def _segment_state(self, segment):
        """'data', 'error' or 'either' for the beats of one segment."""
        request = segment.request
        if request is None:
            return None
        answer = request.answer
        if answer.late:
            return "either"
        # A CplD that ends before its Length past its first beat fails its request, as a poisoned one does
        if answer.status != "SC" or answer.poison or answer.short or answer.drop or answer.drop_all:
            return "error"
        return "data"

    def r(self, cycle, rid, rdata, rresp, rlast):
        self.stats["beats"] += 1
        waiting = self.by_id.get(rid)
        if not waiting:
            self.error(f"cycle {cycle}: R beat with ID {rid} and no read of that ID outstanding")
            return
        read = waiting[0]
        beat = read.received
        read.received += 1
        read.responses.append(rresp)
        read.data.append(rdata)
        where = f"cycle {cycle}: {read.label} beat {beat}"

        # Interleave only at segment boundaries of the read in progress
        current = self.current
        if current is not None and current is not read and current.segments and current.kind == "memory":
            last = self._segment_of(current, current.received - 1)
            following = self._segment_of(current, current.received)
            if last is not None and following is not None and last is following:
                self.error(f"{where} interleaved inside segment {last.index} of {current.label}")
        self.current = None if rlast else read

        if bool(rlast) != (read.received == read.beats):
            self.error(f"{where}: RLAST {int(rlast)} on a {read.beats}-beat read")
        if read.received >= read.beats or rlast:
            waiting.pop(0)
            read.done_cycle = cycle
            for listener in self.listeners:
                listener(read)
        if beat >= read.beats:
            return
        self._check_beat(read, beat, rdata, rresp, where)

    def _segment_of(self, read, beat):
        if beat < 0 or beat >= len(read.beat_ranges):
            return None
        first = read.beat_ranges[beat][0]
        for segment in read.segments:
            if segment.axi_address <= max(first, read.address) < segment.axi_address + segment.size:
                return segment
        return None

    def _error_beat(self, read, beat, rdata, rresp, where, allow_data=False):
        error = self.model.error_response()
        if rresp == error and (not self.model.err_all_ones or self._all_ones(read, beat, rdata)):
            self.stats["errors"] += 1
            return True
        if not allow_data:
            self.error(f"{where}: {RESPONSE_NAMES[rresp]}, expected the error response {RESPONSE_NAMES[error]}"
                       + (" with all-ones data" if self.model.err_all_ones else ""))
        return False

    def _all_ones(self, read, beat, rdata):
        first, last = read.beat_ranges[beat]
        return all((rdata >> (8 * (address % BEAT_BYTES))) & 0xFF == 0xFF for address in range(first, last + 1))

    def _check_beat(self, read, beat, rdata, rresp, where):
        if read.expect == "decerr":
            if rresp != DECERR:
                self.error(f"{where}: {RESPONSE_NAMES[rresp]} for a decode miss, expected DECERR")
            return
        if read.expect == "error":
            self._error_beat(read, beat, rdata, rresp, where)
            return
        if read.lenient:
            if self._error_beat(read, beat, rdata, rresp, where, allow_data=True):
                return
        elif self.model.settings[read.port].contained:
            return
        segment = self._segment_of(read, beat)
        if segment is None or segment.request is None:
            self.error(f"{where}: R data before the device saw its request")
            return
        state = self._segment_state(segment)
        failed = any(self._segment_state(other) in ("error",) for other in read.segments)
        if state == "error":
            self._error_beat(read, beat, rdata, rresp, where)
            return
        if state == "either" or failed:
            if self._error_beat(read, beat, rdata, rresp, where, allow_data=True):
                return
        if rresp != OKAY:
            self.error(f"{where}: {RESPONSE_NAMES[rresp]}, expected OKAY")
            return

        # Compare the lanes of the beat with what the device returned
        request = segment.request
        first, last = read.beat_ranges[beat]
        first = max(first, read.address)
        wrong = []
        for address in range(first, last + 1):
            if read.kind == "memory":
                index = self.model.settings[read.port].memory.translate(address) - request.tlp.address
            else:
                index = address & 3
            expected = request.data[index]
            seen = (rdata >> (8 * (address % BEAT_BYTES))) & 0xFF
            if seen != expected:
                wrong.append((address, seen, expected))
        if wrong:
            address, seen, expected = wrong[0]
            self.error(f"{where}: {len(wrong)} bytes differ, first {address:#x} = {seen:#04x}, expected "
                       f"{expected:#04x}")

    # End of test
    def idle(self):
        return not any(self.by_id.values())

    def final_check(self):
        for waiting in self.by_id.values():
            for read in waiting:
                self.error(f"{read.label} got {read.received} of {read.beats} R beats")
        for port, pending in enumerate(self.pending):
            owed = [item for item in pending if not (item.read if isinstance(item, Segment) else item).lenient]
            for item in owed[:4]:
                label = item.read.label if isinstance(item, Segment) else item.label
                self.error(f"port {port}: {label} never reached the device")
        for port, pending in enumerate(self.config_writes):
            for record in [record for record in pending if not record.lenient][:4]:
                self.error(f"port {port}: configuration write {record.write.serial} never reached the device")
        return self.errors


def config_target(tlp):
    target = int(tlp.completer_id)
    return target >> 8, (target >> 3) & 0x1F, target & 0x7, (tlp.address & 0xFFC) >> 2


# Cycles from the last beat of a segment's final completion on the receive stream after which its data counts as
# released for the R rate rule. This is a testbench assumption, because no latency of the receive path is specified.
RELEASE_MARGIN = 64

# Cycles between an AR and the end of a segment of its ID that the meeting count records
MEET_WINDOW = 8
MEET_DEPTH_TOP = 3

# Cycles of R channel history given with a gap, and gaps given in the log
HISTORY_CYCLES = 12
GAPS_SHOWN = 12


class ReadReturnWatch:
    """The R rate rule and the meeting of a new read with the head of its ID's segment list, seen at the ports.

    With RREADY high, an R beat must be taken in every cycle in which an ID's next segment has been released. A
    segment counts as released RELEASE_MARGIN cycles after the last beat of its final completion.

    A read's segments join its ID's list after its AR, and the head leaves the list as its last beat is handed to
    the R output, both in cycles that the ports do not show. The watch therefore counts every AR that comes 0 to
    MEET_WINDOW cycles before the last R beat of a segment of the same ID, by that offset and by the number of the
    ID's segments, the ending one included, that were ahead of the new read at that beat.
    """

    def __init__(self, env, read_model, margin=RELEASE_MARGIN):
        self.env = env
        self.read_model = read_model
        self.margin = margin
        self.rready = env.dut.s_axi_rready
        self.rvalid = env.dut.s_axi_rvalid
        self.history = []
        self.reads = []
        self.ar_cycles = {}
        self.queues = {}
        self.beats = {}
        self.segment_beats = {}
        self.requests = {}
        self.taken = {}
        self.final = {}
        self.recent = {}
        self.meetings = {}
        self.gaps = []
        self.latency = []
        self.rready_low = 0
        self.rready_rise = None
        self.handshake = None
        self.handshake_id = None
        self.ar_taken = None
        self.was_ready = False
        env.monitor.ar_listeners.append(self.ar)
        env.monitor.r_listeners.append(self.r)
        for device in read_model.devices:
            device.request_listeners.append(self.request)
        for monitor in read_model.rx_monitors:
            monitor.listeners.append(self.received)
        env.cycle_listeners.append(self.sample)

    # Segment of every beat of a read, by the first byte of the beat
    @staticmethod
    def _beat_segments(read):
        found = []
        for first, _ in read.beat_ranges:
            first = max(first, read.address)
            found.append(next((segment for segment in read.segments
                               if segment.axi_address <= first < segment.axi_address + segment.size), None))
        return found

    def ar(self, cycle, arid, address, length, size, burst):
        read = self.read_model.reads[-1]
        self.reads.append(read)
        self.ar_cycles[id(read)] = cycle
        self.ar_taken = (cycle, arid)
        self.segment_beats[id(read)] = self._beat_segments(read)
        self.beats[id(read)] = []
        self.queues.setdefault(arid, []).append([read, 0])
        recent = self.recent.setdefault(arid, [])
        recent.append((cycle, read))

    def request(self, port, request):
        self.requests[(port, request.tlp.tag)] = request
        self.taken[id(request)] = 0

    def received(self, port, cycle, dws):
        from odr_rx_monitor import completion_fields

        fields = completion_fields(dws)
        if fields is None:
            return
        request = self.requests.get((port, fields[0]))
        if request is None:
            return
        self.taken[id(request)] += 1
        if self.taken[id(request)] == len(request.completions):
            self.final[id(request)] = cycle

    def segment_released(self, segment):
        if segment is None or segment.request is None:
            return None
        return self.final.get(id(segment.request))

    def released(self, read):
        """Cycle of the last final completion of a read's segments, or None while one is owed."""
        cycles = [self.segment_released(segment) for segment in read.segments]
        return None if not cycles or None in cycles else max(cycles)

    def beats_of(self, read):
        return self.beats[id(read)]

    def r(self, cycle, rid, rdata, rresp, rlast):
        self.handshake = cycle
        self.handshake_id = rid
        if self.gaps and self.gaps[-1]["next"] is None:
            self.gaps[-1]["next"] = (cycle, rid)
        queue = self.queues.get(rid)
        if not queue:
            return
        entry = queue[0]
        read, beat = entry
        segments = self.segment_beats[id(read)]
        self.beats[id(read)].append(cycle)
        segment = segments[beat] if beat < len(segments) else None
        if beat == 0 or segments[beat - 1] is not segment:
            released = self.segment_released(segment)
            if released is not None:
                self.latency.append(cycle - released)

        # Count the ARs just before the end of this segment by the segments ahead of them
        if beat + 1 >= len(segments) or segments[beat + 1] is not segment:
            self._meet(rid, cycle, queue)
        entry[1] += 1
        if entry[1] >= read.beats:
            queue.pop(0)

    def _meet(self, rid, cycle, queue):
        recent = [(start, read) for start, read in self.recent.get(rid, []) if cycle - start <= MEET_WINDOW]
        self.recent[rid] = recent
        for start, new in recent:
            ahead = 0
            for read, beat in queue:
                if read is new:
                    break
                segments = self.segment_beats[id(read)]
                ahead += len({id(segment) for segment in segments[beat:]})
            else:
                continue
            if ahead:
                key = (min(ahead, MEET_DEPTH_TOP), cycle - start)
                self.meetings[key] = self.meetings.get(key, 0) + 1

    def sample(self, cycle):
        if self.env.in_reset:
            return
        ready = bool(int(self.rready.value))
        if not ready:
            self.rready_low += 1
        elif not self.was_ready:
            self.rready_rise = cycle
        self.was_ready = ready

        # Keep the last cycles of the R channel for the report of a gap
        taken = self.handshake_id if self.handshake == cycle else None
        ar = self.ar_taken[1] if self.ar_taken is not None and self.ar_taken[0] == cycle else None
        self.history = self.history[-(HISTORY_CYCLES - 1):] + [(cycle, ready, int(self.rvalid.value), taken, ar)]
        if not ready or self.handshake == cycle:
            return

        # Note every ID whose next segment was released long enough ago
        waiting = []
        for rid, queue in sorted(self.queues.items()):
            if not queue:
                continue
            read, beat = queue[0]
            segments = self.segment_beats[id(read)]
            released = self.segment_released(segments[beat] if beat < len(segments) else None)
            if released is not None and cycle - released >= self.margin:
                waiting.append((rid, read.label, beat, released))
        if waiting:
            self.gaps.append(dict(cycle=cycle, waiting=waiting, recent=self._recent_text(), next=None))

    def _recent_text(self):
        return ", ".join(f"{cycle}:{'R' if ready else '-'}{'V' if valid else '-'}"
                         + ("" if taken is None else f" R{taken}") + ("" if ar is None else f" AR{ar}")
                         for cycle, ready, valid, taken, ar in self.history)

    def report(self, log=None):
        log = log or self.read_model.log
        if self.latency:
            log.info("first R beat of a segment %d to %d cycles after its final completion", min(self.latency),
                     max(self.latency))
        if self.meetings:
            for depth in range(1, MEET_DEPTH_TOP + 1):
                row = " ".join(f"{self.meetings.get((depth, offset), 0):4}" for offset in range(MEET_WINDOW + 1))
                log.info("ARs 0 to %d cycles before a segment end with %s%d segment(s) of the ID ahead: %s",
                         MEET_WINDOW, "at least " if depth == MEET_DEPTH_TOP else "", depth, row)
        log.info("%d cycles with RREADY high, no R beat and a segment released %d or more cycles earlier",
                 len(self.gaps), self.margin)
        for gap in self.gaps[:GAPS_SHOWN]:
            waiting = "; ".join(f"{label} beat {beat} released by cycle {released}"
                                for _, label, beat, released in gap["waiting"])
            log.error("cycle %d: no R beat with %s waiting, next R beat %s, R channel before it (cycle:RREADY RVALID, "
                      "R<ID> taken, AR<ID> taken) %s", gap["cycle"], waiting, gap["next"], gap["recent"])

    def check(self):
        if self.gaps:
            first = self.gaps[0]
            _, label, beat, released = first["waiting"][0]
            raise AssertionError(f"{len(self.gaps)} cycles with RREADY high and no R beat while a segment was "
                                 f"released, first in cycle {first['cycle']} with {label} beat {beat} released by "
                                 f"cycle {released}")
