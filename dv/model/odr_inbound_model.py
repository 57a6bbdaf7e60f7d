# Inbound reference model

from dataclasses import dataclass, field

from cocotbext.pcie.core.tlp import TlpType

BEAT_BYTES = 32
BEAT_DWS = 8
AXI_SIZE_32B = 5
AXI_BURST_INCR = 1
DMA_AWID = 0
DMA_ARID = 0
AXI_READ_SEGMENT = 256

ERR_MALFORMED = 0
ERR_FATAL_MSG = 1
ERR_NONFATAL_MSG = 2
ERR_COR_MSG = 3
ERR_CPL_UNEXP = 7
ERR_POISONED = 8
ERR_UNSUP_REQ = 12
ERR_MSG_DROPPED = 15

MSG_ERR_COR = 0x30
MSG_ERR_NONFATAL = 0x31
MSG_ERR_FATAL = 0x33
MESSAGE_ERRORS = {MSG_ERR_COR: ERR_COR_MSG, MSG_ERR_NONFATAL: ERR_NONFATAL_MSG,
                  MSG_ERR_FATAL: ERR_FATAL_MSG}

# Type field codes, non-posted by Type alone
TYPE_MEM = 0b00000
TYPE_MEM_LOCKED = 0b00001
NP_TYPE_CODES = (0b00010, 0b00100, 0b00101, 0b01100, 0b01101, 0b01110)
FMT_DATA_BIT = 0b010

MWR_TYPES = (TlpType.MEM_WRITE, TlpType.MEM_WRITE_64)
MRD_TYPES = (TlpType.MEM_READ, TlpType.MEM_READ_64)
CPL_TYPES = (TlpType.CPL, TlpType.CPL_DATA)
REQUEST_TYPES = MWR_TYPES + MRD_TYPES + (TlpType.IO_READ, TlpType.IO_WRITE, TlpType.CFG_READ_0,
                                         TlpType.CFG_WRITE_0, TlpType.CFG_READ_1,
                                         TlpType.CFG_WRITE_1)
MSG_TYPES = (TlpType.MSG_TO_RC, TlpType.MSG_ADDR, TlpType.MSG_ID, TlpType.MSG_BCAST,
             TlpType.MSG_LOCAL, TlpType.MSG_GATHER, TlpType.MSG_DATA_TO_RC,
             TlpType.MSG_DATA_ADDR, TlpType.MSG_DATA_ID, TlpType.MSG_DATA_BCAST,
             TlpType.MSG_DATA_LOCAL, TlpType.MSG_DATA_GATHER)


@dataclass
class AxiWrite:
    addr: int
    awlen: int
    strobes: list
    data: list
    awid: int = DMA_AWID
    awsize: int = AXI_SIZE_32B
    awburst: int = AXI_BURST_INCR
    label: str = ""
    optional: bool = False


@dataclass
class Outcome:
    kind: str
    write: AxiWrite = None
    errors: set = field(default_factory=set)


def mps_bytes(code):
    return 128 << code


def byte_enables(tlp):
    """Per payload byte enable, First BE on DW 0 and Last BE on the last DW."""
    enables = []
    for dw in range(tlp.length):
        if dw == 0:
            mask = tlp.first_be
        elif dw == tlp.length - 1:
            mask = tlp.last_be
        else:
            mask = 0xF
        enables += [bool(mask >> lane & 1) for lane in range(4)]
    return enables


def fmt_type(tlp):
    try:
        return tlp.fmt_type
    except ValueError:
        return None


def nonposted_type(fmt, type_code):
    """Memory reads, I/O, configuration and atomics are non-posted, whatever the Fmt."""
    if type_code in (TYPE_MEM, TYPE_MEM_LOCKED):
        return not fmt & FMT_DATA_BIT
    return type_code in NP_TYPE_CODES


def type_name(tlp):
    kind = fmt_type(tlp)
    return kind.name if kind is not None else f"Fmt {tlp.fmt:03b} Type {tlp.type:05b}"


class InboundModel:
    """Expected outcome of every TLP received on one port."""

    def __init__(self, port=0, mps_code=5, msi_base=None, msi_mask=0):
        self.port = port
        self.mps_code = mps_code
        self.msi_base = msi_base
        self.msi_mask = msi_mask
        self.memory = {}
        self.writes = []
        self.np_requests = 0
        self.errors = set()

    def expected_dws(self, tlp):
        return tlp.get_header_size_dw() + (tlp.length if tlp.has_data() else 0) + int(tlp.td)

    def header_malformed(self, tlp):
        kind = fmt_type(tlp)
        if kind is None or kind.name.startswith("PREFIX"):
            return True

        if tlp.has_data() and tlp.length * 4 > mps_bytes(self.mps_code):
            return True

        if kind in MWR_TYPES or kind in MRD_TYPES:
            if (tlp.address & 0xFFF) + tlp.length * 4 > 0x1000:
                return True

        # Message codes sit where a request has its byte enables
        if kind in REQUEST_TYPES:
            if tlp.length == 1 and tlp.last_be != 0:
                return True
            if tlp.length > 1 and (tlp.first_be == 0 or tlp.last_be == 0):
                return True
        return False

    def ends_in_first_beat(self, dw_count, start):
        return dw_count is not None and start + dw_count <= BEAT_DWS

    def malformed(self, tlp, dw_count=None):
        if self.header_malformed(tlp):
            return True
        return dw_count is not None and dw_count != self.expected_dws(tlp)

    def in_msi_window(self, tlp):
        if self.msi_base is None or tlp.length != 1:
            return False
        return ((tlp.address ^ self.msi_base) & self.msi_mask & ~0x3) == 0

    def expect(self, tlp, dw_count=None, label="", start=0):
        """Classify a TLP that starts at DW start of a beat and return its Outcome."""
        kind = fmt_type(tlp)
        nonposted = nonposted_type(tlp.fmt, tlp.type)
        if nonposted:
            self.np_requests += 1

        if self.header_malformed(tlp):
            self.errors.add(ERR_MALFORMED)
            return Outcome("malformed", errors={ERR_MALFORMED})

        # Drop a wrong size seen in the first beat, write a longer one as far as it was received
        short = dw_count is not None and dw_count != self.expected_dws(tlp)
        if short and (kind not in MWR_TYPES or tlp.ep or self.in_msi_window(tlp)
                      or (tlp.length == 1 and tlp.first_be == 0)
                      or self.ends_in_first_beat(dw_count, start)):
            self.errors.add(ERR_MALFORMED)
            return Outcome("malformed", errors={ERR_MALFORMED})

        if kind in MSG_TYPES:
            code = MESSAGE_ERRORS.get(tlp.code, ERR_MSG_DROPPED)
            self.errors.add(code)
            return Outcome("message", errors={code})

        if kind in CPL_TYPES:
            self.errors.add(ERR_CPL_UNEXP)
            return Outcome("completion", errors={ERR_CPL_UNEXP})

        if nonposted:
            if kind in MRD_TYPES:
                return Outcome("read")
            self.errors.add(ERR_UNSUP_REQ)
            return Outcome("unsupported", errors={ERR_UNSUP_REQ})

        if tlp.ep:
            self.errors.add(ERR_POISONED)
            return Outcome("poisoned", errors={ERR_POISONED})

        if tlp.length == 1 and tlp.first_be == 0:
            return Outcome("zero_length")

        if self.in_msi_window(tlp):
            return Outcome("msi")

        received = tlp.length
        if short:
            received = max(0, min(tlp.length, dw_count - tlp.get_header_size_dw() - int(tlp.td)))
            self.errors.add(ERR_MALFORMED)
        write = self.axi_write(tlp, label, received)

        # With no payload DW received the write carries no strobe and may be left out
        write.optional = received == 0
        self.writes.append(write)
        if short:
            return Outcome("truncated", write=write, errors={ERR_MALFORMED})
        return Outcome("write", write=write)

    def axi_write(self, tlp, label="", received=None):
        offset = tlp.address % BEAT_BYTES
        size = tlp.length * 4
        beats = (offset + size + BEAT_BYTES - 1) // BEAT_BYTES
        strobes = [0] * beats
        data = [bytearray(BEAT_BYTES) for _ in range(beats)]
        enables = byte_enables(tlp)
        received = tlp.length if received is None else received

        # Place enabled bytes on their lanes, none past the last DW received
        for index in range(4 * received):
            if not enables[index]:
                continue
            lane = offset + index
            strobes[lane // BEAT_BYTES] |= 1 << (lane % BEAT_BYTES)
            data[lane // BEAT_BYTES][lane % BEAT_BYTES] = tlp.data[index]
            self.memory[tlp.address + index] = tlp.data[index]

        return AxiWrite(addr=tlp.address, awlen=beats - 1, strobes=strobes,
                        data=[bytes(beat) for beat in data], label=label)

    def read_bytes(self, address, length):
        return bytes(self.memory.get(address + index, 0) for index in range(length))


# Host read completions by the DW count received
def completion_outcome(tlp, dw_count, start=0):
    """How the receive path and the completion checks take a CplD of dw_count DWs that starts at DW start.

    A CplD that ends in its first beat with a wrong DW count is dropped there. A longer one that ends before its
    Length fails the request that it is applied to, and one that ends after its Length is applied with the DWs of
    its Length and the DWs past them discarded (kind "trimmed").
    """
    expected = tlp.get_header_size_dw() + tlp.length + int(tlp.td)
    if dw_count == expected:
        return Outcome("completion")
    if start + dw_count <= BEAT_DWS:
        return Outcome("malformed", errors={ERR_MALFORMED})
    if dw_count < expected:
        return Outcome("failed", errors={ERR_MALFORMED})
    return Outcome("trimmed", errors={ERR_MALFORMED})


# Completions of inbound DMA reads
RCB_BYTES = (64, 128)


@dataclass
class ExpectedCompletion:
    address: int
    size: int
    byte_count: int
    lower_address: int
    length: int
    data: bytes


def completion_boundary(code, rcb128, mps_code):
    """Effective completion boundary in bytes, clamped between the RCB and the Max Payload Size."""
    boundary = 64 << code
    return min(max(boundary, RCB_BYTES[int(bool(rcb128))]), mps_bytes(mps_code))


def zero_length_read(tlp):
    return tlp.length == 1 and tlp.first_be == 0


def dma_completions(tlp, boundary, memory):
    """The CplD TLPs that answer one MRd, split at every multiple of the boundary and at the end.

    memory(address, length) returns host bytes. A zero-length read gets one DW of zero data.
    """
    if zero_length_read(tlp):
        return [ExpectedCompletion(tlp.address, 4, 1, tlp.address & 0x7C, 1, bytes(4))]
    start = tlp.address + tlp.get_first_be_offset()
    count = tlp.get_be_byte_count()
    end = start + count
    completions = []
    address = start
    while address < end:
        stop = min(end, (address // boundary + 1) * boundary)
        first_dw = address & ~3
        length = ((stop + 3) & ~3) - first_dw
        completions.append(ExpectedCompletion(address, stop - address, end - address, address & 0x7F, length // 4,
                                              memory(address, stop - address)))
        address = stop
    return completions


def axi_reads(tlp):
    """Byte ranges of the AXI reads of one MRd, at most 256 bytes and never across 256 bytes."""
    if zero_length_read(tlp):
        return []
    start = tlp.address
    end = tlp.address + 4 * tlp.length
    ranges = []
    while start < end:
        stop = min(end, (start // AXI_READ_SEGMENT + 1) * AXI_READ_SEGMENT)
        ranges.append((start, stop))
        start = stop
    return ranges


def axi_read_beats(tlps):
    """The AXI reads of a list of MRds in order, as (address, beats)."""
    reads = []
    for tlp in tlps:
        for start, stop in axi_reads(tlp):
            first = start & ~(BEAT_BYTES - 1)
            reads.append((first, (stop - first + BEAT_BYTES - 1) // BEAT_BYTES))
    return reads
