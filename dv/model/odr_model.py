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


@dataclass
class Chain:
    opener: int
    hold: int
    deadline: int = None
    inherit_early: int = None
    inherit_late: int = None
    doorbell: list = field(default_factory=lambda: [False])
    splits: set = field(default_factory=set)

    def bounds(self):
        """Earliest and latest deadline in W-beat cycles, or None while the opening write is incomplete."""
        if self.deadline is None:
            return None
        early = min(value for value in (self.deadline, self.inherit_early) if value is not None)
        late = min(value for value in (self.deadline, self.inherit_late) if value is not None)
        return early, late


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
                      "hold_relaxed": 0, "ring_full": 0}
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
            self._memory_beat(write, beat, cycle, data, strobe)
        queued = write.entries and (write.w_waited or write.ring_full)
        if expected_last and write.port is not None and not queued:
            self._set_deadlines(write, cycle)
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
    def _set_deadlines(self, write, cycle):
        hold = self.settings[write.port].hold
        chains = self.ports[write.port].chains
        for number in write.opened:
            if number in chains and chains[number].deadline is None:
                chains[number].deadline = cycle + hold

    def _deadline_state(self, state, chain, cycle):
        """Whether a line is open, committed, or either, given its own and every younger line's deadline."""
        result = "open"
        for number in range(state.chain, chain - 1, -1):
            record = state.chains.get(number)
            bounds = record.bounds() if record else None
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
        ring. A write that found its own ring full waits on that ring only.
        """
        waiting = []
        for write in self.queued_writes:
            ports = range(self.num_ports) if write.w_waited else [write.port]
            full = any(self.backlog(port, write.first_chain if port == write.port else None) >= self.wcb_lines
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
        deadline = self._deadline_state(state, state.chain, cycle) if merges else "open"
        if merges and deadline == "open":
            self.counts[port]["merge"] += 1
        elif merges and deadline == "band":
            # Merge, but let the device see a split here, because the line may have reached its deadline
            self.counts[port]["merge_maybe"] += 1
            chain = state.chains[state.chain]
            chain.splits.add(len(chain.doorbell))
            chain.doorbell.append(False)
        else:
            state.chain += 1
            state.open_line = pcie_line
            state.chains[state.chain] = Chain(write.serial, settings.hold)
            write.opened.append(state.chain)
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
                committed = self._deadline_state(state, latest[0][0].chain, cycle)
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
            bounds = cancelled.bounds() if cancelled else None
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
        hint = None
        for address, value in record.bytes_written:
            self.stats["received"] += 1
            entry = self._match(state, port, address, value, arrival, hint)
            hint = (address >> 2, entry.chain) if entry is not None else None
            if entry is None:
                continue
            segments.setdefault(entry.chain, set()).add(entry.segment)
            if entry.start is None:
                continue
            idle = self._idle_since_commit(port, entry, start)
            if idle is not None and idle > START_LATENCY:
                late.append((entry, start - entry.start, idle))
        if late:
            entry, delay, idle = late[0]
            self.error(
                f"port {port} cycle {start}: byte {entry.address:#x} written at cycle {entry.cycle} "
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
        if self.queued_writes:
            self._start_queued(arrival)

    def _idle_since_commit(self, port, entry, start):
        """Idle cycles before a TLP start, counted from the latest commit or the latest credit return after it."""
        commit = entry.start + ENTRY_LATENCY + entry.hold + COMMIT_LATENCY
        if start <= commit + START_LATENCY:
            return None
        if self.stream is None:
            return start - commit - (self.busy(port) - entry.busy)
        device = self.stream(port)
        base = max(device.idle_at(commit), device.idle_at_return(commit, start))
        return device.idle_at(start) - base

    def _doorbell_tlp(self, state, segments):
        """Whether a TLP carries bytes of a doorbell line, for certain and possibly, under deadline splits."""
        certain = possible = False
        for number, seen in segments.items():
            chain = state.chains.get(number)
            if chain is None:
                continue
            low, high = min(seen), max(seen)

            # Drop split points inside the TLP, because one TLP takes its bytes from one line
            chain.splits -= set(range(low + 1, high + 1))
            first = max((split for split in chain.splits if split <= low), default=0)
            last = min((split for split in chain.splits if split > high), default=len(chain.doorbell)) - 1
            certain |= any(chain.doorbell[low : high + 1])
            possible |= any(chain.doorbell[first : last + 1])
        return certain, possible

    def _match(self, state, port, address, value, cycle, hint=None):
        history = state.history.get(address)
        where = f"port {port} cycle {cycle}: byte {address:#x} = {value:#04x}"
        if not history:
            self.error(f"{where} was never written by the host")
            return None
        start = state.pointer.get(address, 0)
        candidates = [index for index in range(start, len(history)) if history[index].value == value]
        if not candidates:
            values = [f"{entry.value:#04x}" for entry in history[start:]]
            self.error(f"{where} does not match the host writes still pending there {values}")
            return None
        # Take the latest equal value that skips no committed byte, because an older equal value may have
        # been merged over in the same line
        required = next((index for index in range(start, len(history)) if history[index].required), len(history))
        valid = [index for index in candidates if index <= required]
        ordered = [index for index in valid if history[index].chain >= state.max_chain_received]
        chosen = ordered[-1] if ordered else (valid or candidates)[0]

        # Keep the bytes of one DW in one line, because a TLP takes every DW from a single line
        if hint is not None and hint[0] == address >> 2:
            same_line = [index for index in valid if history[index].chain == hint[1]]
            if same_line:
                chosen = same_line[-1]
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
                if memory.get(address) != last.value:
                    seen = memory.get(address)
                    self.error(
                        f"port {port}: device byte {address:#x} is "
                        f"{'unwritten' if seen is None else hex(seen)}, host last wrote {last.value:#04x}"
                    )
        return self.errors
