# Receive stream driver

import random
from collections import deque

import cocotb
from cocotb.triggers import RisingEdge

from cocotbext.pcie.core.tlp import Tlp, TlpFmt, TlpType
from cocotbext.pcie.core.utils import PcieId

from odr_inbound_model import nonposted_type

DATA_W = 256
DW_PER_BEAT = DATA_W // 32
RX_NP_DEPTH = 32


def tlp_to_dws(tlp, digest=None):
    """Return the DWs of a TLP as they appear on the stream."""
    header = tlp.pack_header()
    dws = [int.from_bytes(header[i:i + 4], "big") for i in range(0, len(header), 4)]

    if tlp.has_data():
        data = bytes(tlp.data)
        dws += [int.from_bytes(data[i:i + 4], "little") for i in range(0, len(data), 4)]

    if tlp.td:
        dws.append(random.getrandbits(32) if digest is None else digest)
    return dws


def dws_to_tlp(dws):
    """Rebuild a Tlp from stream DWs, digest removed when TD is set."""
    fmt = (dws[0] >> 29) & 0x7
    header_dws = 4 if fmt in (TlpFmt.FOUR_DW, TlpFmt.FOUR_DW_DATA) else 3
    td = bool(dws[0] & (1 << 15))
    body = dws[:-1] if td else dws
    raw = b"".join(dw.to_bytes(4, "big") for dw in body[:header_dws])
    raw += b"".join(dw.to_bytes(4, "little") for dw in body[header_dws:])
    return Tlp.unpack(raw)


class Message(Tlp):
    """Message request, which the Tlp class cannot pack."""

    def __init__(self, code, routing=TlpType.MSG_TO_RC, data=None, requester_id=0x0100, tag=0,
                 td=False):
        super().__init__()
        self.fmt_type = routing
        self.code = code
        self.requester_id = PcieId.from_int(requester_id)
        self.tag = tag
        self.td = td
        self.data = bytearray(data or b"")
        self.length = len(self.data) // 4

    def pack_header(self):
        dw0 = (self.length if self.has_data() else 0) & 0x3FF
        dw0 |= bool(self.ep) << 14
        dw0 |= bool(self.td) << 15
        dw0 |= (self.type & 0x1F) << 24
        dw0 |= (self.fmt & 0x7) << 29
        dw1 = int(self.requester_id) << 16 | (self.tag & 0xFF) << 8 | self.code
        return b"".join(dw.to_bytes(4, "big") for dw in (dw0, dw1, 0, 0))

    def get_header_size_dw(self):
        return 4


def stream_nonposted(dws):
    """Classify a TLP by the Fmt and Type of its first stream DW."""
    return nonposted_type((dws[0] >> 29) & 0x7, (dws[0] >> 24) & 0x1F)


class RxBeat:
    __slots__ = ("dws", "sop", "sop_pos", "eop", "eop_dw", "np_start")

    def __init__(self, fill):
        self.dws = [fill() for _ in range(DW_PER_BEAT)]
        self.sop = False
        self.sop_pos = 0
        self.eop = False
        self.eop_dw = 0
        self.np_start = False

    @property
    def data(self):
        value = 0
        for index, dw in enumerate(self.dws):
            value |= (dw & 0xFFFFFFFF) << (32 * index)
        return value


class RxPacker:
    """Pack DW lists into beats by the receive stream rules.

    A beat that ends a TLP in DW0..3 is held back until the next TLP arrives
    or flush() is called, because that TLP may start at DW4 of the same beat.
    Start "dense" shares a beat whenever it can and otherwise starts at DW0.
    """

    def __init__(self, rng, garbage=True):
        self.rng = rng
        self.beats = deque()
        self.pending = None
        self.garbage = garbage
        self.shared = 0

    def _fill(self):
        return self.rng.getrandbits(32) if self.garbage else 0

    def flush(self):
        if self.pending is not None:
            self.beats.append(self.pending)
            self.pending = None

    def add(self, dws, start, np_request=False):
        count = len(dws)

        # Share the held beat when the new TLP starts at DW4 and runs past it
        can_share = self.pending is not None and count > 4
        if start == "dense":
            start = 4 if can_share else 0
        if can_share and start == 4:
            beat = self.pending
            self.pending = None
            self.shared += 1
        else:
            self.flush()
            beat = RxBeat(self._fill)
        position = start
        beat.sop = True
        beat.sop_pos = 1 if start == 4 else 0
        beat.np_start = np_request

        index = 0
        while True:
            take = min(DW_PER_BEAT - position, count - index)
            beat.dws[position:position + take] = dws[index:index + take]
            index += take
            if index == count:
                beat.eop = True
                beat.eop_dw = position + take - 1
                break
            self.beats.append(beat)
            beat = RxBeat(self._fill)
            position = 0

        # Hold a beat that can still take a DW4 start
        if beat.eop_dw <= 3 and not beat.sop:
            self.pending = beat
        else:
            self.beats.append(beat)
        return start


class RxDriver:
    """Data link layer model on the receive stream of one port."""

    def __init__(self, dut, port, clock, reset_n, seed=1, gap=0.0, start="random",
                 signal=None, log=None):
        self.port = port
        self.clock = clock
        self.reset_n = reset_n
        self.rng = random.Random(seed)
        self.gap = gap
        self.start = start
        self.log = log or dut._log
        self.packer = RxPacker(self.rng)
        self.sent = []

        lookup = signal or (lambda name: getattr(dut, f"p{port}_{name}"))
        self.rx_valid = lookup("rx_valid")
        self.rx_ready = lookup("rx_ready")
        self.rx_data = lookup("rx_data")
        self.rx_sop = lookup("rx_sop")
        self.rx_sop_pos = lookup("rx_sop_pos")
        self.rx_eop = lookup("rx_eop")
        self.rx_eop_dw = lookup("rx_eop_dw")
        self.rx_np_release = lookup("rx_np_release")

        self.np_credits = RX_NP_DEPTH
        self.np_sent = 0
        self.np_released = 0
        self.min_credits = RX_NP_DEPTH
        self.credit_waits = 0
        self.beats_sent = 0
        self.errors = []
        self._current = None
        self._idle()
        self._task = cocotb.start_soon(self._run())

    def _idle(self):
        self.rx_valid.value = 0
        self.rx_sop.value = 0
        self.rx_sop_pos.value = 0
        self.rx_eop.value = 0
        self.rx_eop_dw.value = 0
        self.rx_data.value = 0

    def _drive(self, beat):
        self.rx_data.value = beat.data
        self.rx_sop.value = int(beat.sop)
        self.rx_sop_pos.value = beat.sop_pos
        self.rx_eop.value = int(beat.eop)
        self.rx_eop_dw.value = beat.eop_dw
        self.rx_valid.value = 1

    def pick_start(self, start=None):
        choice = self.start if start is None else start
        if choice == "random":
            return self.rng.choice((0, 4))
        return choice

    def send(self, tlp, start=None, digest=None, dws=None):
        """Queue one TLP. dws overrides the encoded DWs for malformed cases."""
        words = tlp_to_dws(tlp, digest) if dws is None else list(dws)
        np_request = stream_nonposted(words)
        position = self.packer.add(words, self.pick_start(start), np_request)
        self.sent.append((tlp, position, np_request))
        return position

    def clear(self):
        """Drop everything queued and restore credits, as after a link reset."""
        self.packer.beats.clear()
        self.packer.pending = None
        self._current = None
        self.np_credits = RX_NP_DEPTH
        self.np_sent = 0
        self.np_released = 0
        self.min_credits = RX_NP_DEPTH
        self.credit_waits = 0
        self._idle()

    @property
    def busy(self):
        return bool(self.packer.beats) or self.packer.pending is not None \
            or self._current is not None

    async def wait_idle(self):
        while self.busy:
            await RisingEdge(self.clock)

    def _skip(self):
        # Draw a gap
        return self.gap and self.rng.random() < self.gap

    async def _run(self):
        while True:
            await RisingEdge(self.clock)

            if not self.reset_n.value:
                self._current = None
                self._idle()
                continue

            # Return NP credits on release
            if self.rx_np_release.value:
                self.np_released += 1
                self.np_credits += 1
                if self.np_credits > RX_NP_DEPTH:
                    self.errors.append(f"port {self.port}: rx_np_release without an NP request")
                    self.np_credits = RX_NP_DEPTH

            # Retire the beat on handshake
            if self._current is not None and self.rx_ready.value:
                self._current = None
                self.beats_sent += 1

            if self._current is not None:
                continue

            if not self.packer.beats:
                self.packer.flush()

            # Offer the next beat unless the cycle is skipped
            beat = None
            if self.packer.beats and not self._skip():
                head = self.packer.beats[0]
                if not head.np_start or self.np_credits > 0:
                    beat = self.packer.beats.popleft()
                    if beat.np_start:
                        self.np_credits -= 1
                        self.np_sent += 1
                        self.min_credits = min(self.min_credits, self.np_credits)
                else:
                    self.credit_waits += 1

            if beat is None:
                self.rx_valid.value = 0
            else:
                self._current = beat
                self._drive(beat)
