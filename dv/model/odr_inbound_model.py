# Inbound reference model

from dataclasses import dataclass, field

from cocotbext.pcie.core.tlp import TlpType

BEAT_BYTES = 32
AXI_SIZE_32B = 5
AXI_BURST_INCR = 1
DMA_AWID = 0
DMA_ARID = 0
AXI_READ_SEGMENT = 256

ERR_MALFORMED = 0
ERR_CPL_UNEXP = 7
ERR_POISONED = 8
ERR_UNSUP_REQ = 12

MWR_TYPES = (TlpType.MEM_WRITE, TlpType.MEM_WRITE_64)
MRD_TYPES = (TlpType.MEM_READ, TlpType.MEM_READ_64)
CPL_TYPES = (TlpType.CPL, TlpType.CPL_DATA)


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

    def malformed(self, tlp, dw_count=None):
        kind = fmt_type(tlp)
        if kind is None:
            return True

        # Check the DW count against length and digest
        if dw_count is not None:
            expected = tlp.get_header_size_dw() + (tlp.length if tlp.has_data() else 0)
            if tlp.td:
                expected += 1
            if dw_count != expected:
                return True

        if tlp.has_data() and tlp.length * 4 > mps_bytes(self.mps_code):
            return True

        if kind in MWR_TYPES or kind in MRD_TYPES:
            if (tlp.address & 0xFFF) + tlp.length * 4 > 0x1000:
                return True

        if kind not in CPL_TYPES:
            if tlp.length == 1 and tlp.last_be != 0:
                return True
            if tlp.length > 1 and (tlp.first_be == 0 or tlp.last_be == 0):
                return True
        return False

    def in_msi_window(self, tlp):
        if self.msi_base is None or tlp.length != 1:
            return False
        return ((tlp.address ^ self.msi_base) & self.msi_mask & ~0x3) == 0

    def expect(self, tlp, dw_count=None, label=""):
        """Classify a TLP and return its Outcome, updating the memory image."""
        kind = fmt_type(tlp)

        if self.malformed(tlp, dw_count):
            self.errors.add(ERR_MALFORMED)
            return Outcome("malformed", errors={ERR_MALFORMED})

        if kind in CPL_TYPES:
            self.errors.add(ERR_CPL_UNEXP)
            return Outcome("completion", errors={ERR_CPL_UNEXP})

        if kind not in MWR_TYPES:
            self.np_requests += 1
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

        write = self.axi_write(tlp, label)
        self.writes.append(write)
        return Outcome("write", write=write)

    def axi_write(self, tlp, label=""):
        offset = tlp.address % BEAT_BYTES
        size = tlp.length * 4
        beats = (offset + size + BEAT_BYTES - 1) // BEAT_BYTES
        strobes = [0] * beats
        data = [bytearray(BEAT_BYTES) for _ in range(beats)]
        enables = byte_enables(tlp)

        # Place enabled bytes on their lanes
        for index in range(size):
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
