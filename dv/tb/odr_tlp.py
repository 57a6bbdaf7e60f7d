# Request TLP builders

from cocotbext.pcie.core.tlp import Tlp, TlpType
from cocotbext.pcie.core.utils import PcieId


def memory_write(rng, address, length, requester_id, first_be=0xF, last_be=0xF, td=False, ep=False):
    tlp = Tlp()
    tlp.fmt_type = TlpType.MEM_WRITE_64 if address >> 32 else TlpType.MEM_WRITE
    tlp.requester_id = PcieId.from_int(requester_id)
    tlp.address = address & ~0x3
    tlp.length = length
    tlp.first_be = first_be
    tlp.last_be = 0 if length == 1 else last_be
    tlp.td = td
    tlp.ep = ep
    tlp.data = bytearray(rng.randbytes(4 * length))
    return tlp


def memory_read(address, length, tag, requester_id, first_be=0xF, last_be=0xF, four_dw=None):
    """MRd with a 4-DW header above 4 GB, or as four_dw says when it is given."""
    tlp = Tlp()
    high = address >> 32 if four_dw is None else four_dw
    tlp.fmt_type = TlpType.MEM_READ_64 if high else TlpType.MEM_READ
    tlp.requester_id = PcieId.from_int(requester_id)
    tlp.tag = tag
    tlp.address = address & ~0x3
    tlp.length = length
    tlp.first_be = first_be
    tlp.last_be = 0 if length == 1 else last_be
    return tlp
