# Ideal write-combining ring

from dataclasses import dataclass, field

LINE_BYTES = 64
BEAT_BYTES = 32
DOORBELL_BYTES = 4
NEVER = float("inf")


@dataclass
class HostAccess:
    cycle: int
    kind: str
    address: int
    size: int = 0
    beats: int = 1
    data: int = 0
    strobe: int = 0
    combinable: bool = True


@dataclass(eq=False)
class IdealLine:
    address: int
    deadline: int
    floor: bool = False
    bytes: dict = field(default_factory=dict)


class IdealRing:
    """The specification's buffer rules on a ring with no pipeline.

    A line is sent in the cycle it is committed, no line is kept free in reserve, a dead line leaves the ring
    wherever it is, and two lines of one address that become neighbours are joined. A line is committed only
    by a full ring, a read, its hold deadline or a non-combinable write, so no buffer of the same size under the
    same rules supersedes more of the same trace.
    """

    CAUSES = ("ring full", "read", "deadline", "non-combinable")

    def __init__(self, lines, hold, doorbell_base, stride_log2, count):
        self.size = lines
        self.hold = hold
        self.doorbell_base = doorbell_base
        self.stride_log2 = stride_log2
        self.doorbell_count = count
        self.ring = []
        self.latest = {}
        self.protected = set()
        self.due = {}
        self.cycle = 0
        self.serial = 0
        self.newest_sent = -1
        self.written = {}
        self.memory = {}
        self.delivered = {}
        self.counts = dict.fromkeys(("writes", "doorbell writes", "reads", "supersedes", "dead lines", "joins",
                                     "opened", "merged", "lines sent", "tlps", "doorbell tlps"), 0)
        self.commits = dict.fromkeys(self.CAUSES, 0)

    def doorbell(self, address):
        offset = address - self.doorbell_base
        if offset < 0:
            return None
        number = offset >> self.stride_log2
        if number >= self.doorbell_count or offset & ((1 << self.stride_log2) - 1) >= DOORBELL_BYTES:
            return None
        return number

    def replay(self, trace):
        for access in trace:
            if access.kind == "write":
                self.write(access)
            elif access.kind == "read":
                self.read(access.cycle)
            else:
                raise ValueError(f"trace entry of kind {access.kind!r} at cycle {access.cycle}")
        self.finish()
        return self

    # Commit lines at their hold deadlines up to a cycle
    def advance(self, cycle):
        if cycle < self.cycle:
            raise ValueError(f"trace goes back from cycle {self.cycle} to {cycle}")
        while self.ring:
            deadline = min(line.deadline for line in self.ring)
            if deadline > cycle:
                break

            # Commit the youngest line at that deadline and every line older than it
            last = max(index for index, line in enumerate(self.ring) if line.deadline == deadline)
            self.commit(last + 1, deadline, "deadline")
        self.cycle = cycle

    def read(self, cycle):
        self.advance(cycle)
        self.counts["reads"] += 1
        self.commit(len(self.ring), cycle, "read")

    def write(self, access):
        self.advance(access.cycle)
        if access.beats != 1:
            raise ValueError(f"cycle {access.cycle}: {access.beats}-beat write, the ideal ring takes single beats")
        serial = self.serial
        self.serial += 1
        self.counts["writes"] += 1

        # Take the lanes that the address and size allow
        size_bytes = 1 << access.size
        low = access.address % BEAT_BYTES
        high = (access.address & ~(size_bytes - 1)) % BEAT_BYTES + size_bytes - 1
        lanes = [lane for lane in range(low, high + 1) if access.strobe >> lane & 1]
        beat_base = access.address & ~(BEAT_BYTES - 1)
        address = beat_base // LINE_BYTES
        placed = {beat_base % LINE_BYTES + lane: (access.data >> (8 * lane)) & 0xFF for lane in lanes}
        touched = {}
        for lane in lanes:
            number = self.doorbell(beat_base + lane)
            if number is not None:
                touched.setdefault(number, []).append(lane)
        full_cover = len(touched) == 1 and len(lanes) == DOORBELL_BYTES and len(next(iter(touched.values()))) == 4
        if touched:
            self.counts["doorbell writes"] += 1
        self.due[serial] = access.cycle + self.hold
        if not placed:
            if not access.combinable:
                self.commit(len(self.ring), access.cycle, "non-combinable")
            return

        # Supersede the doorbell's latest full-cover write while it is uncommitted and above the floor
        inherited = NEVER
        if full_cover:
            number = next(iter(touched))
            older = self.latest.get(number)
            if older is not None and older[0] not in self.protected and older[1] in self.ring:
                inherited = self.supersede(number, older, serial)
                self.due[serial] = min(self.due[serial], self.due[older[0]])

        # Merge into the open line or open one, committing the oldest line of a full ring
        merges = access.combinable and self.ring and self.ring[-1].address == address
        if merges:
            self.counts["merged"] += 1
        else:
            if len(self.ring) == self.size:
                self.commit(1, access.cycle, "ring full")
            self.ring.append(IdealLine(address, access.cycle + self.hold))
            self.counts["opened"] += 1
        line = self.ring[-1]
        line.deadline = min(line.deadline, inherited)
        for offset, value in placed.items():
            line.bytes[offset] = (serial, value)
            self.written[address * LINE_BYTES + offset] = value
        if line.floor:
            self.protected.add(serial)
        if full_cover:
            self.latest[next(iter(touched))] = (serial, line)

        # Raise the floor past the open line, so no write placed so far can be cancelled
        if touched and not full_cover:
            for older in self.ring:
                older.floor = True
                self.protected.update(entry[0] for entry in older.bytes.values())

        if not access.combinable:
            self.commit(len(self.ring), access.cycle, "non-combinable")

    def supersede(self, number, older, serial):
        older_serial, line = older
        start = (self.doorbell_base + (number << self.stride_log2)) % LINE_BYTES
        for offset in range(start, start + DOORBELL_BYTES):
            owner = line.bytes.get(offset, (None,))[0]
            assert owner == older_serial, (
                f"write {serial} would cancel byte {offset} of doorbell {number}, held by write {owner} rather "
                f"than its latest full-cover write {older_serial}")
            del line.bytes[offset]
        self.counts["supersedes"] += 1
        deadline = line.deadline
        if not line.bytes:
            self.remove_dead(line)
        return deadline

    # Drop a dead line and join the two lines it separated when they share an address
    def remove_dead(self, line):
        index = self.ring.index(line)
        del self.ring[index]
        self.counts["dead lines"] += 1
        if 0 < index < len(self.ring) and self.ring[index - 1].address == self.ring[index].address:
            older, younger = self.ring[index - 1], self.ring.pop(index)
            older.bytes.update(younger.bytes)
            older.deadline = min(older.deadline, younger.deadline)
            older.floor = younger.floor
            for number, (serial, holder) in self.latest.items():
                if holder is younger:
                    self.latest[number] = (serial, older)
            self.counts["joins"] += 1

    # Send lines from the head in ring order
    def commit(self, count, cycle, cause):
        for line in self.ring[:count]:
            self.send(line, cycle)
            self.commits[cause] += 1
        del self.ring[:count]

    def send(self, line, cycle):
        serials = {serial for serial, _ in line.bytes.values()}
        oldest = min(serials)
        assert oldest > self.newest_sent, (
            f"cycle {cycle}: write {self.newest_sent} was sent ahead of write {oldest} of line {line.address:#x}")
        self.newest_sent = max(serials)
        self.counts["lines sent"] += 1
        for serial in serials:
            assert cycle <= self.due[serial], (
                f"cycle {cycle}: write {serial} sent {cycle - self.due[serial]} cycles past its hold limit")

        # Count a TLP for every run of contiguous live bytes
        run = []
        for offset in sorted(line.bytes):
            if run and offset != run[-1] + 1:
                self.count_tlp(line, run)
                run = []
            run.append(offset)
        self.count_tlp(line, run)

        for offset, (_, value) in line.bytes.items():
            self.memory[line.address * LINE_BYTES + offset] = value
        values = {}
        for offset, (_, value) in sorted(line.bytes.items()):
            number = self.doorbell(line.address * LINE_BYTES + offset)
            if number is not None:
                values.setdefault(number, []).append(value)
        for number, data in values.items():
            self.delivered.setdefault(number, []).append(int.from_bytes(bytes(data), "little"))

    def count_tlp(self, line, run):
        self.counts["tlps"] += 1
        if any(self.doorbell(line.address * LINE_BYTES + offset) is not None for offset in run):
            self.counts["doorbell tlps"] += 1

    # Commit what is left at its deadlines and check the device memory
    def finish(self):
        self.advance(NEVER)
        wrong = [address for address, value in self.written.items() if self.memory.get(address) != value]
        assert not wrong, (
            f"{len(wrong)} bytes end with an older value, first at {wrong[0]:#x}: {self.memory.get(wrong[0])} "
            f"against {self.written[wrong[0]]}")

    def final_values(self):
        return {number: values[-1] for number, values in self.delivered.items()}

    def ratio(self):
        return self.counts["doorbell writes"] / max(self.counts["doorbell tlps"], 1)
