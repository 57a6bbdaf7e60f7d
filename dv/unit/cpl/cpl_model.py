"""Host read splitting and device completions for the completion tracker testbench."""

import copy
import random

KIND_MRD = 0
KIND_CFGRD = 1
KIND_CFGWR = 2

SC = 0
UR = 1
CRS = 2
CA = 4

REQUESTER_ID = 0x0208
SLVERR = 2
OKAY = 0


def mem_byte(addr):
    """Device memory content, a fixed function of the byte address."""
    return (addr * 151 + (addr >> 8) * 23 + 0x3C) & 0xFF


def cfg_dw(reg):
    """Configuration register content, a fixed function of the register number."""
    return (0x9E3779B1 * (reg + 1)) & 0xFFFFFFFF


def byte_mask(start, end):
    be = 0
    for b in range(start, end):
        be |= 1 << b
    return be


class Segment:
    """One MRd segment of a host read, with what the host must see for it."""

    def __init__(self, read, beats, size, rlast):
        self.read = read
        self.beats = beats
        self.size = size
        self.rlast = rlast
        nbytes = 1 << size
        self.start = beats[0]
        self.end = (beats[-1] & ~(nbytes - 1)) + nbytes
        first_dw = self.start >> 2
        last_dw = (self.end - 1) >> 2
        self.dw_addr = first_dw
        self.len = last_dw - first_dw + 1
        if self.len == 1:
            self.first_be = byte_mask(self.start & 3, ((self.end - 1) & 3) + 1)
            self.last_be = 0
        else:
            self.first_be = byte_mask(self.start & 3, 4)
            self.last_be = byte_mask(0, ((self.end - 1) & 3) + 1)


class Read:
    """A host read as the MMIO target would split it."""

    def __init__(self, rid, addr, size, length):
        self.rid = rid
        self.addr = addr
        self.size = size
        self.length = length
        nbytes = 1 << size
        beats = [addr] + [(addr & ~(nbytes - 1)) + i * nbytes for i in range(1, length + 1)]
        self.beat_addrs = beats
        groups = []
        for a in beats:
            if groups and (groups[-1][0] >> 8) == (a >> 8):
                groups[-1].append(a)
            else:
                groups.append([a])
        self.segments = [
            Segment(self, g, size, i == len(groups) - 1) for i, g in enumerate(groups)
        ]

    def expect(self, beat):
        """Bytes of the beat's lanes that the host asks for, as {lane: value}."""
        nbytes = 1 << self.size
        a = self.beat_addrs[beat]
        end = (a & ~(nbytes - 1)) + nbytes
        return {b & 31: mem_byte(b) for b in range(a, end)}


class CfgRead:
    def __init__(self, rid, addr, size):
        self.rid = rid
        self.addr = addr
        self.size = size
        self.length = 0
        self.reg = (addr >> 2) & 0x3FF
        nbytes = 1 << size
        start = addr & 3
        self.first_be = byte_mask(start, start + nbytes)

    def expect(self, beat):
        nbytes = 1 << self.size
        value = cfg_dw(self.reg)
        return {(self.addr & 31) + k: (value >> (8 * ((self.addr & 3) + k))) & 0xFF
                for k in range(nbytes)}


def split_completions(rng, start, end, rcb, splits):
    """Cut [start, end) at RCB multiples, picking up to splits extra cuts."""
    cuts = [b for b in range(((start // rcb) + 1) * rcb, end, rcb)]
    chosen = sorted(rng.sample(cuts, min(len(cuts), splits))) if cuts else []
    edges = [start] + chosen + [end]
    return [(edges[i], edges[i + 1]) for i in range(len(edges) - 1)]


class Completion:
    """One completion TLP with its beats, on address lanes."""

    def __init__(self, tag, status=SC, byte_count=0, lower_addr=0, length=0, has_data=False,
                 poisoned=False, data_start=0, data_end=0, payload=None,
                 requester_id=REQUESTER_ID):
        self.tag = tag
        self.status = status
        self.byte_count = byte_count
        self.lower_addr = lower_addr
        self.length = length
        self.has_data = has_data
        self.poisoned = poisoned
        self.requester_id = requester_id
        self.wr_fence = 0
        self.msi_fence = 0
        self.beats = []
        # Lane enables per beat as the receive path gives them, every lane when not set
        self.dw_en = None
        if not has_data:
            self.beats.append(0)
            return
        block = data_start & ~31
        while block < data_end:
            word = 0
            for lane in range(32):
                b = block + lane
                value = payload(b) if payload else 0
                word |= value << (8 * lane)
            self.beats.append(word)
            block += 32


def mrd_completions(rng, tag, req_addr, length, first_be, last_be, rcb, splits):
    """Completions for an MRd as a completer would send them."""
    dw_start = req_addr * 4
    if first_be == 0:
        start, end = dw_start, dw_start + 1
    else:
        start = dw_start + (first_be & -first_be).bit_length() - 1
        end_be = first_be if length == 1 else last_be
        end = dw_start + 4 * (length - 1) + end_be.bit_length()
    result = []
    for cs, ce in split_completions(rng, start, end, rcb, splits):
        cpl_len = ((ce + 3) >> 2) - (cs >> 2)
        result.append(Completion(
            tag, SC, byte_count=end - cs, lower_addr=cs & 0x7F, length=cpl_len,
            has_data=True, data_start=cs, data_end=ce, payload=mem_byte))
    return result


def payload_lanes(cpl, received):
    """Return the lane enables of each beat of a CplD whose first received payload DWs arrived.

    Payload DW n is on lane (lower_addr[4:2] + n) mod 8 of beat (lower_addr[4:2] + n) / 8.
    """
    first = (cpl.lower_addr >> 2) & 7
    enables = [0] * len(cpl.beats)
    for n in range(min(received, cpl.length)):
        lane = first + n
        enables[lane // 8] |= 1 << (lane % 8)
    return enables


def cut_completion(cpl, received, rng):
    """Copy a CplD as the receive path hands it on when its TLP ends after received payload DWs.

    The copy keeps the beats of its Length. Its lanes past the cut are disabled and carry bytes of the
    TLPs that followed it on the stream, drawn here from rng.
    """
    short = copy.copy(cpl)
    short.dw_en = payload_lanes(cpl, received)
    short.beats = []
    for word, enables in zip(cpl.beats, short.dw_en):
        mask = 0
        for lane in range(8):
            if enables >> lane & 1:
                mask |= 0xFFFFFFFF << (32 * lane)
        short.beats.append((word & mask) | (rng.getrandbits(256) & ~mask))
    return short


def cfgrd_completion(tag, reg):
    value = cfg_dw(reg)
    return Completion(tag, SC, byte_count=4, lower_addr=0, length=1, has_data=True,
                      data_start=0, data_end=4, payload=lambda b: (value >> (8 * b)) & 0xFF)


def cfgwr_completion(tag):
    return Completion(tag, SC, byte_count=4, lower_addr=0, length=0, has_data=False)


def random_read(rng, rid, base):
    size = rng.choice([5, 5, 5, 4, 3, 2, 0])
    nbytes = 1 << size
    offset = rng.randrange(0, 4096 - 1024)
    if rng.random() < 0.7:
        offset &= ~(nbytes - 1)
    most = min(15, (4096 - (offset & 0xFFF)) // nbytes - 1)
    length = rng.randrange(0, max(1, most) + 1)
    while ((offset & ~(nbytes - 1)) + (length + 1) * nbytes) > 4096:
        length -= 1
    return Read(rid, base + offset, size, length)


class TagIndices:
    """The specification's rule for giving a tag index to a new request.

    An index whose request has ended becomes free only once every completion that the receive
    screen took for it while it waited has been judged by the completion checks, so a completion
    taken for one request never meets a later request on its index. Until then the index is not
    allocatable and counts as in use.
    """

    def __init__(self, tags=64):
        self.tags = tags
        self.request = {}
        self.unjudged = {index: 0 for index in range(tags)}
        self.held = set()

    def in_use(self):
        return len(self.request) + len(self.held)

    def allocatable(self, index):
        return index not in self.request and index not in self.held

    def allocate(self, index, request):
        assert self.allocatable(index), f"index {index} given out while in use or held"
        self.request[index] = request

    def take(self, index):
        """The screen takes a completion's first beat; return the request it is taken for, if any."""
        request = self.request.get(index)
        if request is not None and request.get("waiting", True):
            self.unjudged[index] += 1
            return request
        return None

    def judge(self, index, taken_for):
        """The checks judge a completion; return the request it may be applied to, or None if unexpected."""
        if taken_for is not None:
            self.unjudged[index] -= 1
            if index in self.held and self.unjudged[index] == 0:
                self.held.discard(index)
        current = self.request.get(index)
        if taken_for is None or current is not taken_for or not current.get("waiting", True):
            return None
        return current

    def end(self, index):
        """The request's read data or write response has been given."""
        del self.request[index]
        if self.unjudged[index]:
            self.held.add(index)


def duplicate_final_outcome():
    """Follow a final CplD sent twice for one request whose index is at once wanted by a new request.

    Return (applied, unexpected): whether the extra copy is applied to the new request, and the number
    of completions found unexpected, for a device that answers the new request once.
    """
    model = TagIndices()
    first = {"name": "first"}
    model.allocate(0, first)
    taken = [model.take(0), model.take(0)]
    unexpected = 0
    assert model.judge(0, taken[0]) is first
    first["waiting"] = False
    model.end(0)
    again = {"name": "again"}
    if model.allocatable(0):
        model.allocate(0, again)
    applied = model.judge(0, taken[1])
    unexpected += applied is None
    if model.allocatable(0):
        model.allocate(0, again)
    own = model.take(0)
    if applied is None:
        assert model.judge(0, own) is again
    else:
        unexpected += 1
    return applied is again, unexpected
