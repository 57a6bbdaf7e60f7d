# Inbound DMA read and MSI-X tests

import logging
import random
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, Combine, RisingEdge
from cocotbext.pcie.core.tlp import CplStatus, Tlp, TlpType
from cocotbext.pcie.core.utils import PcieId

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from odr_env import OdrEnv, seed_from_env  # noqa: E402
from odr_inbound_model import (  # noqa: E402
    InboundModel,
    axi_reads,
    completion_boundary,
    dma_completions,
)
from odr_model import OKAY, ReadModel  # noqa: E402
from odr_rx_driver import RX_NP_DEPTH  # noqa: E402
from odr_tlp import memory_read, memory_write  # noqa: E402

log = logging.getLogger("cocotb.odr.dma_reads")

TIMEOUT_US = 400
HOST_BASE = 0x1_0000_0000
MSI_BASE = 0xFEE0_0000
MSI_MASK = 0xFFFF_F000
WINDOW_LOG2 = 24
LONG_HOLD = 60000
REQUESTER = 0x0100


def axi_base(port):
    return 0x4000_0000 + (port << WINDOW_LOG2)


def pcie_base(port):
    return 0x9000_0000 + (port << WINDOW_LOG2)


def make_mrd(address, length, tag, first_be=0xF, last_be=0xF, four_dw=None):
    return memory_read(address, length, tag, REQUESTER, first_be, last_be, four_dw)


def mrd_for_bytes(address, count, tag):
    """MRd for count bytes at address, or a zero-length read when count is 0."""
    tlp = make_mrd(address, 1, tag)
    tlp.set_addr_be(address, count)
    tlp.fmt_type = TlpType.MEM_READ_64 if address >> 32 else TlpType.MEM_READ
    tlp.requester_id = PcieId.from_int(REQUESTER)
    tlp.tag = tag
    return tlp


def make_mwr(rng, address, length, first_be=0xF, last_be=0xF, ep=False):
    return memory_write(rng, address, length, REQUESTER, first_be, last_be, ep=ep)


def make_msi(rng, address, data=None):
    tlp = make_mwr(rng, address, 1)
    if data is not None:
        tlp.data = bytearray(data.to_bytes(4, "little"))
    return tlp


class CompletionCheck:
    """Compare every CplD and Cpl that the block sends on one port with the expected split."""

    def __init__(self, bench, port):
        self.bench = bench
        self.port = port
        self.pending = {}
        self.errors = []
        self.received = 0
        self.arrivals = []
        bench.env.devices[port].np_listeners.append(self.record)

    def error(self, text):
        message = f"port {self.port}: {text}"
        self.errors.append(message)
        log.error(message)

    def expect(self, tlp, completions, label, kind="read"):
        self.pending[tlp.tag] = dict(tlp=tlp, completions=list(completions), label=label, kind=kind, done=None)

    def record(self, port, record):
        cpl = record.tlp
        if cpl.fmt_type not in (TlpType.CPL, TlpType.CPL_DATA):
            return
        self.received += 1
        self.arrivals.append((record.cycle, cpl.tag))
        state = self.pending.get(cpl.tag)
        if state is None:
            self.error(f"cycle {record.cycle}: completion with tag {cpl.tag} matches no request")
            return
        label = state["label"]
        completer = self.bench.requester_id(self.port)
        if int(cpl.completer_id) != completer or int(cpl.requester_id) != REQUESTER:
            self.error(f"{label}: completer ID {int(cpl.completer_id):#06x} requester ID "
                       f"{int(cpl.requester_id):#06x}, expected {completer:#06x} and {REQUESTER:#06x}")
        if cpl.ep or int(cpl.tc) or int(cpl.attr):
            self.error(f"{label}: completion with EP {cpl.ep} TC {int(cpl.tc)} attr {int(cpl.attr)}")
        if state["kind"] == "ur":
            if cpl.fmt_type != TlpType.CPL or cpl.status != CplStatus.UR:
                self.error(f"{label}: {cpl.fmt_type.name} {cpl.status.name}, expected a UR completion")
            del self.pending[cpl.tag]
            return

        expected = state["completions"].pop(0)
        if cpl.fmt_type != TlpType.CPL_DATA or cpl.status != CplStatus.SC:
            self.error(f"{label}: {cpl.fmt_type.name} {cpl.status.name}, expected CplD SC")
        seen = (cpl.byte_count, cpl.lower_address, cpl.length)
        want = (expected.byte_count, expected.lower_address, expected.length)
        if seen != want:
            self.error(f"{label}: CplD (byte count, lower address, length) {seen}, expected {want}")
        elif expected.data is not None:
            skip = expected.lower_address & 3
            payload = bytes(cpl.data[skip:skip + expected.size])
            if payload != expected.data:
                wrong = next(index for index in range(expected.size) if payload[index] != expected.data[index])
                self.error(f"{label}: CplD data differs at byte {expected.address + wrong:#x}")
        if not state["completions"]:
            state["done"] = record.cycle
            del self.pending[cpl.tag]


class DmaWatch:
    """Watch the AR and B handshakes of one DMA master for the upstream fence."""

    def __init__(self, bench, port):
        self.bench = bench
        self.port = port
        dut = bench.dut
        self.signals = {name: getattr(dut, f"p{port}_m_axi_{name}")
                        for name in ("arvalid", "arready", "araddr", "arlen", "bvalid", "bready")}
        self.b_cycles = []
        self.reads = []
        self.errors = []
        self.ar_count = 0
        bench.env.cycle_listeners.append(self.sample)

    def value(self, name):
        return int(self.signals[name].value)

    def expect_read(self, tlp, writes_before, msi_before, label):
        for start, stop in axi_reads(tlp):
            self.reads.append(dict(start=start, stop=stop, writes=writes_before, msi=msi_before, label=label))

    def sample(self, cycle):
        if self.bench.env.in_reset:
            return
        if self.value("bvalid") and self.value("bready"):
            self.b_cycles.append(cycle)
        if not (self.value("arvalid") and self.value("arready")):
            return
        self.ar_count += 1
        address = self.value("araddr")
        arlen = self.value("arlen")
        same_block = [read for read in self.reads if read["start"] & ~0x1F == address & ~0x1F]
        match = next((read for read in same_block
                      if ((read["stop"] - 1) >> 5) - (read["start"] >> 5) == arlen), None)
        match = match or (same_block[0] if same_block else None)
        if match is None:
            self.errors.append(f"port {self.port} cycle {cycle}: AR {address:#x} matches no MRd")
            return
        self.reads.remove(match)
        label = match["label"]
        last = (address & ~0x1F) + 32 * arlen + 31
        if last < match["stop"] - 1 or last >> 8 != address >> 8:
            self.errors.append(f"port {self.port}: {label} AR {address:#x} ARLEN {arlen} does not cover "
                               f"{match['start']:#x} to {match['stop'] - 1:#x} inside one 256-byte block")
        if len(self.b_cycles) < match["writes"]:
            self.errors.append(f"port {self.port} cycle {cycle}: {label} AR issued with {len(self.b_cycles)} "
                               f"BRESPs, {match['writes']} earlier writes")
        accepted = self.bench.msi.accepted_from(self.port)
        if accepted < match["msi"]:
            self.errors.append(f"port {self.port} cycle {cycle}: {label} AR issued with {accepted} MSI-X writes "
                               f"accepted, {match['msi']} received before it")


class MsiWatch:
    """Check interrupt messages against the MSI-X writes sent, and hold msi_ready as told."""

    def __init__(self, bench):
        self.bench = bench
        dut = bench.dut
        self.dut = dut
        self.expected = [[] for _ in bench.ports]
        self.accepted = [[] for _ in bench.ports]
        self.offered_at = None
        self.errors = []
        self.ready_probability = 1.0
        self.hold = False
        self.rng = random.Random(bench.env.seed * 7 + 3)
        bench.env.cycle_listeners.append(self.sample)

    def expect(self, port, tlp, writes_before, label):
        data = int.from_bytes(bytes(tlp.data[:4]), "little")
        self.expected[port].append(dict(addr=tlp.address, data=data, writes=writes_before, label=label))

    def accepted_from(self, port):
        return len(self.accepted[port])

    def sample(self, cycle):
        if self.bench.env.in_reset:
            return
        valid = int(self.dut.msi_valid.value)
        ready = int(self.dut.msi_ready.value)
        if valid:
            port = int(self.dut.msi_port.value)
            queue = self.expected[port] if port < len(self.expected) else []
            if not queue:
                self.errors.append(f"cycle {cycle}: msi_valid on port {port} with no MSI-X write outstanding")
            else:
                head = queue[0]
                bresps = len(self.bench.dma_watch[port].b_cycles)
                if self.offered_at is None and bresps < head["writes"]:
                    self.errors.append(f"cycle {cycle}: {head['label']} offered with {bresps} BRESPs, "
                                       f"{head['writes']} earlier writes")
                if self.offered_at is None:
                    self.offered_at = cycle
                if ready:
                    seen = (int(self.dut.msi_addr.value), int(self.dut.msi_data.value))
                    if seen != (head["addr"], head["data"]):
                        self.errors.append(f"cycle {cycle}: {head['label']} seen as addr {seen[0]:#x} data "
                                           f"{seen[1]:#x}")
                    queue.pop(0)
                    self.accepted[port].append(cycle)
                    self.offered_at = None
        self.dut.msi_ready.value = int(not self.hold and self.rng.random() < self.ready_probability)

    def pending(self):
        return sum(len(queue) for queue in self.expected)


class DmaReadBench:
    def __init__(self, dut, gap=0.1, start="random"):
        self.dut = dut
        self.env = OdrEnv(dut, seed_from_env())
        self.rng = self.env.rng
        self.ports = list(range(self.env.num_ports))
        self.gap = gap
        self.start_mode = start
        self.tag = 0
        self.labels = 0
        self.writes_sent = [0] * len(self.ports)
        self.msi_sent = [0] * len(self.ports)
        self.boundary = [64] * len(self.ports)
        self.mps_code = [0] * len(self.ports)

    def requester_id(self, port):
        return 0x0008 + (port << 8)

    async def start(self, mps=2, rcb128=0, cpl_boundary=0, msi=True):
        env = self.env
        await env.start()
        self.rx = self.attach_rx()
        self.cpl = [CompletionCheck(self, port) for port in self.ports]
        self.dma_watch = [DmaWatch(self, port) for port in self.ports]
        self.msi = MsiWatch(self)
        self.models = [InboundModel(port, mps) for port in self.ports]
        for port in self.ports:
            await self.link(port, mps, rcb128, cpl_boundary)
        if msi:
            await env.reg_write_address("MSI_BASE", MSI_BASE)
            await env.reg_write_address("MSI_MASK", MSI_MASK | 0xFFFF_FFFF_0000_0000)
            for model in self.models:
                model.msi_base = MSI_BASE
                model.msi_mask = MSI_MASK | 0xFFFF_FFFF_0000_0000
        await env.set_error_mode(False, msi_enable=msi)
        return self

    def attach_rx(self):
        return self.env.attach_rx_drivers(gap=self.gap, start=self.start_mode)

    async def link(self, port, mps, rcb128, cpl_boundary):
        await self.env.setup_port(port, requester_id=self.requester_id(port), mps=mps, rcb128=rcb128,
                                  cpl_boundary=cpl_boundary)
        self.boundary[port] = completion_boundary(cpl_boundary, rcb128, mps)
        self.mps_code[port] = mps
        self.models[port].mps_code = mps

    def next_tag(self):
        self.tag = (self.tag + 1) % 256
        return self.tag

    def preload(self, port, address, length):
        data = self.rng.randbytes(length)
        self.env.dma[port].write(address, data)
        for index, value in enumerate(data):
            self.models[port].memory[address + index] = value
        return data

    def send_read(self, port, tlp, label=None):
        self.labels += 1
        label = label or f"#{self.labels} MRd addr {tlp.address:#x} len {tlp.length} BE {tlp.first_be:x}/" \
                         f"{tlp.last_be:x} tag {tlp.tag}"
        model = self.models[port]
        outcome = model.expect(tlp)
        assert outcome.kind == "read", f"{label}: the model classifies it as {outcome.kind}"
        completions = dma_completions(tlp, self.boundary[port], model.read_bytes)
        self.cpl[port].expect(tlp, completions, label)
        self.dma_watch[port].expect_read(tlp, self.writes_sent[port], self.msi_sent[port], label)
        self.rx[port].send(tlp)
        return label

    def send_write(self, port, tlp, label=None):
        self.labels += 1
        label = label or f"#{self.labels} MWr addr {tlp.address:#x} len {tlp.length}"
        outcome = self.models[port].expect(tlp)
        assert outcome.kind != "malformed", f"{label}: stimulus is malformed"
        if outcome.kind == "msi":
            self.msi.expect(port, tlp, self.writes_sent[port], label)
            self.msi_sent[port] += 1
        elif outcome.write is not None:
            self.writes_sent[port] += 1
        self.rx[port].send(tlp)
        return outcome

    def send_unsupported(self, port, tlp, label):
        self.models[port].expect(tlp)
        self.cpl[port].expect(tlp, [], label, kind="ur")
        self.rx[port].send(tlp)

    def busy(self):
        return any(self.rx[port].busy or self.cpl[port].pending for port in self.ports) or self.msi.pending()

    async def drain(self, limit=40000):
        start = self.env.cycle
        while self.busy() and self.env.cycle - start < limit:
            await ClockCycles(self.dut.clk, 16)
        await ClockCycles(self.dut.clk, 64)

    async def finish(self, reads=None):
        await self.drain()
        failures = []
        for port in self.ports:
            status = await self.env.reg_read("ERR_STATUS", port)
            logged = await self.env.reg_read_fields("ERR_LOG", port)
            contained = await self.env.reg_read_fields("CONTAIN_STATUS", port)
            header = [await self.env.reg_read(f"ERR_LOG_HDR{index}", port) for index in range(4)]
            log.info("port %d: ERR_STATUS %#06x, ERR_LOG %s header %s, CONTAIN_STATUS %s", port, status, logged,
                     " ".join(f"{dw:08x}" for dw in header), contained)
            failures += self.cpl[port].errors + self.dma_watch[port].errors + self.rx[port].errors
            for state in self.cpl[port].pending.values():
                failures.append(f"port {port}: {state['label']}: {len(state['completions'])} completions missing")
            driver = self.rx[port]
            model = self.models[port]
            log.info("port %d: %d NP requests sent, %d rx_np_release pulses, %d completions, %d AR, fewest NP "
                     "credits %d", port, driver.np_sent, driver.np_released, self.cpl[port].received,
                     self.dma_watch[port].ar_count, driver.min_credits)
            if driver.np_released != driver.np_sent or driver.np_sent != model.np_requests:
                failures.append(f"port {port}: {model.np_requests} NP requests modelled, {driver.np_sent} sent, "
                                f"{driver.np_released} rx_np_release pulses")
            if self.dma_watch[port].reads:
                failures.append(f"port {port}: {len(self.dma_watch[port].reads)} AXI reads never issued")
        failures += self.msi.errors
        if self.msi.pending():
            failures.append(f"{self.msi.pending()} MSI-X writes never reached the interrupt output")
        if reads is not None:
            reads.final_check()
            failures += reads.errors
        self.env.model.final_check(self.env.devices)
        failures += self.env.errors()
        for text in failures[:30]:
            log.error("%s", text)
        assert not failures, f"{len(failures)} failures, first: {failures[0]}"


# Every size, alignment and completion boundary
@cocotb.test(timeout_time=4 * TIMEOUT_US, timeout_unit="us")
async def test_dma_read_shapes(dut):
    bench = DmaReadBench(dut)
    await bench.start(mps=5)
    rng = bench.rng
    port = 0
    bench.preload(port, HOST_BASE, 0x10000)

    for rcb128 in (0, 1):
        for code in range(7):
            await bench.link(port, 5, rcb128, code)
            count = 0
            for offset in (0, 1, 2, 3, 4, 60, 63, 64, 127, 0xFC, 0xFFD):
                for length in (0, 1, 2, 3, 4, 5, 8, 63, 64, 65, 128, 255, 256, 257, 600, 1024, 4096):
                    address = HOST_BASE + 0x1000 * rng.randrange(15) + offset
                    length = min(length, 0x1000 - (address & 0xFFF))
                    bench.send_read(port, mrd_for_bytes(address, length, bench.next_tag()))
                    count += 1
                    if count % 16 == 0:
                        await bench.drain()
            await bench.drain()
            log.info("RCB %d, CPL_BOUNDARY %d: boundary %d bytes, %d reads", 128 if rcb128 else 64, code,
                     bench.boundary[port], count)

    # Cover the 4-DW header below 4 GB and a small MPS that limits the boundary
    bench.preload(port, 0x8000, 0x1000)
    await bench.link(port, 0, 0, 6)
    for length in (4, 64, 200):
        bench.send_read(port, make_mrd(0x8000 + 4 * length, length, bench.next_tag(), four_dw=True))
    await bench.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_dma_read_unsupported(dut):
    bench = DmaReadBench(dut)
    await bench.start()
    port = 0
    bench.preload(port, HOST_BASE, 0x1000)

    # Answer I/O, configuration and type 1 configuration requests with UR
    for kind in (TlpType.IO_READ, TlpType.IO_WRITE, TlpType.CFG_READ_0, TlpType.CFG_WRITE_0, TlpType.CFG_READ_1,
                 TlpType.CFG_WRITE_1):
        tlp = Tlp()
        tlp.fmt_type = kind
        tlp.requester_id = PcieId.from_int(REQUESTER)
        tlp.tag = bench.next_tag()
        tlp.length = 1
        tlp.first_be = 0xF
        tlp.address = 0x10
        if tlp.has_data():
            tlp.data = bytearray(bench.rng.randbytes(4))
        bench.send_unsupported(port, tlp, f"{kind.name} tag {tlp.tag}")
        bench.send_read(port, mrd_for_bytes(HOST_BASE + 0x40 * tlp.tag % 0x1000, 48, bench.next_tag()))
    await bench.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_np_release_credits(dut):
    bench = DmaReadBench(dut, gap=0.0)
    await bench.start()
    port = 0
    bench.preload(port, HOST_BASE, 0x4000)
    ram = bench.env.dma[port]

    # Stall the read channel so that the receive queue fills and the driver runs out of NP credits
    stall = [True]
    ram.read_if.ar_channel.set_pause_generator(iter(lambda: stall[0], None))
    for index in range(3 * RX_NP_DEPTH):
        bench.send_read(port, mrd_for_bytes(HOST_BASE + 0x80 * index, 128, bench.next_tag()))
    await ClockCycles(dut.clk, 2000)
    driver = bench.rx[port]
    log.info("with AR stalled: %d NP requests sent, %d releases, fewest credits %d", driver.np_sent,
             driver.np_released, driver.min_credits)
    assert driver.credit_waits > 0, "the driver never ran out of NP credits with the read channel stalled"
    stall[0] = False
    ram.read_if.ar_channel.set_pause_generator(None)
    ram.read_if.ar_channel.pause = False
    await bench.finish()


# MSI-X and the upstream fence
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_msix_fence(dut):
    bench = DmaReadBench(dut)
    await bench.start()
    rng = bench.rng
    port = 0
    bench.preload(port, HOST_BASE, 0x4000)
    ram = bench.env.dma[port]
    ram.write_if.b_channel.set_pause_generator(iter(lambda: rng.random() < 0.8, None))

    # Interleave DMA writes, MSI-X writes and DMA reads, with slow BRESPs
    for index in range(40):
        pick = rng.random()
        if pick < 0.4:
            bench.send_write(port, make_mwr(rng, HOST_BASE + 0x2000 + 0x40 * rng.randrange(60), rng.randint(1, 32)))
        elif pick < 0.7:
            bench.send_write(port, make_msi(rng, MSI_BASE + 4 * rng.randrange(64)))
        else:
            offset = rng.randrange(0x1000)
            bench.send_read(port, mrd_for_bytes(HOST_BASE + offset, min(rng.randint(1, 256), 0x1000 - offset),
                                                bench.next_tag()))
    await bench.drain()
    log.info("%d MSI-X writes accepted", bench.msi.accepted_from(port))

    # Hold msi_ready low and check that a later DMA read waits
    bench.msi.hold = True
    bench.send_write(port, make_msi(rng, MSI_BASE + 0x40))
    bench.send_read(port, mrd_for_bytes(HOST_BASE + 0x100, 64, bench.next_tag()))
    await ClockCycles(dut.clk, 600)
    assert bench.dma_watch[port].reads, "a DMA read was issued while an earlier MSI-X write waited at msi_ready"
    bench.msi.hold = False
    await bench.finish()


class HostReads:
    """Host MMIO reads answered by the device model on the same port."""

    def __init__(self, bench):
        env = bench.env
        self.model = ReadModel(env.model, env.devices).attach(env)
        self.bench = bench
        self.first_beat = {}
        env.monitor.r_listeners.append(self.r)

    def r(self, cycle, rid, rdata, rresp, rlast):
        self.first_beat.setdefault(rid, []).append(cycle)

    async def setup(self, port):
        env = self.bench.env
        await env.setup_memory_window(port, axi_base(port), pcie_base(port), WINDOW_LOG2, combine=True)
        device = env.devices[port]
        device.attach_completer(self.bench.rx[port])
        for index in range(0x1000):
            device.memory[pcie_base(port) + index] = self.bench.rng.randrange(256)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_msix_holds_read_data(dut):
    bench = DmaReadBench(dut)
    await bench.start()
    rng = bench.rng
    port = 0
    host = HostReads(bench)
    await host.setup(port)
    device = bench.env.devices[port]

    # Queue an MSI-X ahead of the completion of a host read, with msi_ready low
    bench.msi.hold = True
    device.withhold_completions = True
    read = cocotb.start_soon(bench.env.host.read(axi_base(port) + 0x40, 64, arid=2))
    await ClockCycles(dut.clk, 200)
    bench.send_write(port, make_msi(rng, MSI_BASE + 8))
    await ClockCycles(dut.clk, 50)
    device.release_completions()
    await ClockCycles(dut.clk, 800)
    assert not read.done(), "MMIO read data returned while an earlier MSI-X write waited at msi_ready"
    bench.msi.hold = False
    response = await read
    assert response.resp == OKAY, f"read answered {response.resp}"
    await bench.finish(host.model)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_upstream_order(dut):
    bench = DmaReadBench(dut)
    await bench.start()
    rng = bench.rng
    port = 0
    env = bench.env
    host = HostReads(bench)
    await host.setup(port)
    device = env.devices[port]
    bench.preload(port, HOST_BASE, 0x1000)
    ram = env.dma[port]
    ram.write_if.b_channel.set_pause_generator(iter(lambda: rng.random() < 0.9, None))

    # Send DMA writes with an MSI-X and a poisoned write between them, then a completion, a read and an MSI-X
    device.withhold_completions = True
    read = cocotb.start_soon(env.host.read(axi_base(port) + 0x80, 32, arid=1))
    await ClockCycles(dut.clk, 200)
    bench.send_write(port, make_mwr(rng, HOST_BASE + 0x800, 16))
    bench.send_write(port, make_msi(rng, MSI_BASE + 4))
    bench.send_write(port, make_mwr(rng, HOST_BASE + 0x900, 8, ep=True))
    bench.send_write(port, make_mwr(rng, HOST_BASE + 0xA00, 32))
    writes_before = bench.writes_sent[port]
    device.release_completions()
    for _ in range(100):
        if device.completions_idle():
            break
        await RisingEdge(dut.clk)
    bench.send_read(port, mrd_for_bytes(HOST_BASE + 0x10, 100, bench.next_tag()))
    bench.send_write(port, make_msi(rng, MSI_BASE + 12))
    response = await read
    first_r = host.first_beat[1][0]
    b_cycles = bench.dma_watch[port].b_cycles
    accepted = bench.msi.accepted[port]
    log.info("read data at cycle %d, BRESPs at %s, MSI-X accepted at %s", first_r, b_cycles[:4], accepted)
    assert response.resp == OKAY, f"read answered {response.resp}"
    assert len(b_cycles) >= writes_before and b_cycles[writes_before - 1] < first_r, \
        "MMIO read data returned ahead of the BRESP of an earlier DMA write"
    assert accepted and accepted[0] < first_r, "MMIO read data returned ahead of an earlier MSI-X write"
    await bench.finish(host.model)


@cocotb.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
async def test_completion_buffer_overflow(dut):
    bench = DmaReadBench(dut)
    await bench.start(mps=1, cpl_boundary=1)
    rng = bench.rng
    port = 0
    env = bench.env
    host = HostReads(bench)
    await host.setup(port)
    bench.preload(port, HOST_BASE, 0x10000)
    env.set_tx_ready(0.25, stall_length=8)

    # Ask for more completion data than any buffer holds, then queue writes and host read completions behind
    for index in range(96):
        bench.send_read(port, mrd_for_bytes(HOST_BASE + 0x400 * (index % 60), 1024, bench.next_tag()))
    reads = [cocotb.start_soon(env.host.read(axi_base(port) + 0x40 * index, 64, arid=index % 16))
             for index in range(16)]
    for index in range(32):
        bench.send_write(port, make_mwr(rng, HOST_BASE + 0xF000 + 0x40 * index, 16))
    await Combine(*reads)
    assert all(task.result().resp == OKAY for task in reads), "a host read failed behind the DMA completions"
    await bench.finish(host.model)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_held_write_then_dma_read(dut):
    bench = DmaReadBench(dut)
    await bench.start()
    port = 0
    env = bench.env
    await env.setup_memory_window(port, axi_base(port), pcie_base(port), WINDOW_LOG2, combine=True)
    await env.set_hold(port, LONG_HOLD)
    bench.preload(port, HOST_BASE, 0x1000)
    device = env.devices[port]
    order = []
    device.listeners.append(lambda port, record: order.append((record.cycle, record.tlp.fmt_type.name)))

    # Leave a write held for combining, then ask for a DMA read
    await env.host_write(axi_base(port) + 0x200, bench.rng.randbytes(8))
    await ClockCycles(dut.clk, 200)
    assert not order, f"the held write left before the DMA read: {order}"
    sent = env.cycle
    bench.send_read(port, mrd_for_bytes(HOST_BASE + 0x20, 64, bench.next_tag()))
    await bench.drain(limit=4000)
    log.info("device saw %s, the read was sent at cycle %d", order, sent)
    kinds = [kind for _, kind in order]
    assert kinds[:1] == ["MEM_WRITE"] and "CPL_DATA" in kinds, f"device order {kinds}, expected the MWr first"
    assert order[-1][0] - sent < LONG_HOLD // 4, "the completion waited for the hold limit"
    await bench.finish()
