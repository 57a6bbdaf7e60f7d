# Error reporting tests

import logging
import sys
from pathlib import Path

import cocotb
from cocotbext.axi import AxiResp
from cocotbext.pcie.core.tlp import CplStatus, Tlp, TlpType
from cocotbext.pcie.core.utils import PcieId

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from odr_device import MEMORY_READS  # noqa: E402
from odr_error_model import (ERR_CA_CPL, ERR_COR_MSG, ERR_CPL_TIMEOUT, ERR_CRS_CPL, ERR_FATAL_MSG,  # noqa: E402
                             ERR_NONFATAL_MSG, ERR_OTHER_MSG, ERR_POISONED, ERR_UNEXPECTED_CPL, ERR_UNSUPPORTED,
                             ERR_UR_CPL)
from odr_rx_driver import Message, tlp_to_dws  # noqa: E402
from odr_watch import port_signals  # noqa: E402
from test_contain import (ALL_CODES, ERR_AXI, ERR_LINK_DOWN, ERR_MALFORMED, ERR_STALL, ERR_SW_TRIGGER,  # noqa: E402
                          LOG_VALID, OKAY, SLVERR, TIMEOUT_US, TRIGGER_RESET, ContainBench, axi_base, dma_base,
                          make_completion, make_mwr)

log = logging.getLogger("cocotb.odr.errors")

MSG_ERR_COR = 0x30
MSG_ERR_NONFATAL = 0x31
MSG_ERR_FATAL = 0x33
MSG_PM_PME = 0x18

HAS_HEADER = 1 << 8
LOG_CODE_MASK = 0xF

# Status and err_irq have no latency in the specification, so allow this many cycles
SETTLE_CYCLES = 400
IRQ_SETTLE = 8

# Timers run on a short tick so that a timeout takes a few hundred cycles
TICK_CYCLES = 8
CPL_TIMEOUT_US = 20
STALL_TIMEOUT_US = 24

# Errors whose log may or may not carry the header of the TLP involved
HEADER_OPTIONAL = {ERR_AXI, ERR_CPL_TIMEOUT}
NO_HEADER = {ERR_STALL, ERR_SW_TRIGGER, ERR_LINK_DOWN}


class RxEndWatch:
    """Call back at the next end-of-TLP handshake on a port's receive stream."""

    def __init__(self, env, port):
        self.env = env
        self.valid, self.ready, self.eop = port_signals(env.dut, port, "rx", "valid", "ready", "eop")
        self.pending = None
        env.cycle_listeners.append(self.sample)

    def sample(self, cycle):
        if self.pending and int(self.valid.value) and int(self.ready.value) and int(self.eop.value):
            callback, self.pending = self.pending, None
            callback(cycle)


class ErrorBench(ContainBench):
    def __init__(self, dut, port=0, credits=None):
        super().__init__(dut, seed_offset=17, mps=1)
        self.port = port
        for kind, (hdr, data) in (credits or {}).items():
            self.env.set_credits(port, kind, hdr, data)
        self.rx_end = [RxEndWatch(self.env, index) for index in self.ports]
        self.arming = True

    def triggered(self, port, cycle, label):
        # Only an error that contains the port starts the start-bound checks
        if self.arming:
            super().triggered(port, cycle, label)

    async def start(self):
        await super().start()
        env = self.env
        await env.reg_write("TICK_PRESCALE", TICK_CYCLES)
        await env.reg_write("CPL_TIMEOUT", CPL_TIMEOUT_US)
        await env.reg_write("STALL_TIMEOUT", STALL_TIMEOUT_US)
        for port in self.ports:
            for code in range(16):
                await env.reg_write(f"ERR_COUNT{code}", 0, port)

    def arm_on_rx_end(self, port, label):
        self.rx_end[port].pending = lambda cycle: self.triggered(port, cycle, label)

    async def wait_error(self, port, code, cycles=SETTLE_CYCLES):
        start = self.env.cycle
        while self.env.cycle - start < cycles:
            status = await self.env.reg_read("ERR_STATUS", port)
            if status >> code & 1:
                return status
        return await self.env.reg_read("ERR_STATUS", port)

    async def irq_level(self):
        await self.env.wait_cycles(IRQ_SETTLE)
        return int(self.dut.err_irq.value)

    async def check_error(self, code, inject, header=None, trigger=TRIGGER_RESET, label=None):
        """Inject one error on the port and check status, count, log, interrupt and containment."""
        env = self.env
        port = self.port
        name = label or f"error {code}"
        await env.reg_write("ERR_TRIGGER", trigger, port)
        await env.reg_write("ERR_IRQ_EN", 1 << code, port)
        self.check(await self.irq_level() == 0, f"{name}: err_irq high before the error")
        contains = bool((trigger | 0x6000) >> code & 1)
        self.arming = contains

        await inject()
        status = await self.wait_error(port, code)
        await env.wait_cycles(20)
        status = await env.reg_read("ERR_STATUS", port)
        self.check(status == 1 << code, f"{name}: ERR_STATUS {status:#06x}, expected {1 << code:#06x}")
        count = await env.reg_read(f"ERR_COUNT{code}", port)
        self.check(count == 1, f"{name}: ERR_COUNT{code} {count}, expected 1")

        # First error since the log was cleared, with the header where a TLP caused it
        word = await env.reg_read("ERR_LOG", port)
        self.check(word & LOG_VALID and word & LOG_CODE_MASK == code,
                   f"{name}: ERR_LOG {word:#010x}, expected VALID with code {code}")
        logged = [await env.reg_read(f"ERR_LOG_HDR{index}", port) for index in range(4)]
        if code in NO_HEADER:
            self.check(not word & HAS_HEADER, f"{name}: ERR_LOG {word:#010x} has a header for an error without "
                                              "a TLP")
        elif header is not None and (word & HAS_HEADER or code not in HEADER_OPTIONAL):
            self.check(word & HAS_HEADER, f"{name}: ERR_LOG {word:#010x} without HAS_HEADER")
            self.check(logged[:len(header)] == header[:4],
                       f"{name}: logged header {[hex(dw) for dw in logged]}, sent {[hex(dw) for dw in header[:4]]}")
        log.info("%s: ERR_STATUS %#06x, ERR_COUNT %d, ERR_LOG %#010x, header %s", name, status, count, word,
                 [hex(dw) for dw in logged])

        # Interrupt through ERR_IRQ_EN
        self.check(await self.irq_level() == 1, f"{name}: err_irq low with the error enabled")
        irq_status = await env.reg_read("ODR_IRQ_STATUS")
        self.check(irq_status == 1 << port, f"{name}: ODR_IRQ_STATUS {irq_status:#x}, expected {1 << port:#x}")
        await env.reg_write("ERR_IRQ_EN", ALL_CODES & ~(1 << code), port)
        self.check(await self.irq_level() == 0, f"{name}: err_irq high with the error disabled")
        await env.reg_write("ERR_IRQ_EN", 1 << code, port)
        self.check(await self.irq_level() == 1, f"{name}: err_irq low after enabling again")

        # Containment as ERR_TRIGGER selects
        contain = await self.status(port)
        self.check(contain["CONTAINED"] == int(contains),
                   f"{name}: CONTAINED {contain['CONTAINED']} with ERR_TRIGGER {trigger:#06x}")
        other = self.ports[1 - port] if len(self.ports) > 1 else None
        if other is not None:
            self.check((await self.status(other))["CONTAINED"] == 0, f"{name}: port {other} contained too")

        # Clear by W1C, then release and check traffic
        await env.reg_write("ERR_STATUS", 1 << code, port)
        self.check(await env.reg_read("ERR_STATUS", port) == 0, f"{name}: ERR_STATUS not cleared by W1C")
        self.check(await self.irq_level() == 0, f"{name}: err_irq high after the status was cleared")
        await env.reg_write("ERR_LOG", LOG_VALID, port)
        self.check(await env.reg_read("ERR_LOG", port) & LOG_VALID == 0, f"{name}: ERR_LOG not cleared")
        await self.quiet()
        if contains:
            await self.release(port)
        else:
            self.tx[port].close()
            self.ledger.release(port)
        await self.check_writes_land(port)

    async def send(self, tlp=None, dws=None, label="received TLP"):
        self.arm_on_rx_end(self.port, label)
        self.env.rx[self.port].send(tlp, start=0, dws=dws)
        await self.env.rx[self.port].wait_idle()

    def header_of(self, tlp):
        return tlp_to_dws(tlp)[:tlp.get_header_size_dw()]


async def run_error(dut, code, make, trigger=TRIGGER_RESET, credits=None, traffic=True):
    """Start a bench, keep posted traffic on the port and inject one error with make(bench)."""
    bench = ErrorBench(dut, credits=credits)
    await bench.start()
    if traffic:
        bench.start_writes(bench.port, size=128, in_flight=2)
        bench.start_writes(1, size=128, in_flight=2)
        await bench.wait_tlps(bench.port, 4)
    inject, header = await make(bench)

    async def injected():
        await inject()
        await bench.stop_writes()

    await bench.check_error(code, injected, header, trigger)
    bench.finish()


def malformed(bench):
    # An MWr that crosses a 4 KB boundary is malformed by its header alone
    tlp = make_mwr(bench.rng, dma_base(0) + 0xFF0, 8)
    return tlp


async def make_malformed(bench):
    tlp = malformed(bench)
    return (lambda: bench.send(tlp, label="malformed TLP")), bench.header_of(tlp)


def message_maker(code):
    async def make(bench):
        message = Message(code, TlpType.MSG_TO_RC)
        return (lambda: bench.send(message, label=f"message {code:#x}")), bench.header_of(message)
    return make


async def make_poisoned(bench):
    tlp = make_mwr(bench.rng, dma_base(0) + 0x2000, 4, ep=True)
    return (lambda: bench.send(tlp, label="poisoned MWr")), bench.header_of(tlp)


async def make_unexpected(bench):
    tlp = Tlp()
    tlp.fmt_type = TlpType.CPL_DATA
    tlp.completer_id = PcieId.from_int(0x0200)
    tlp.requester_id = PcieId.from_int(0x0100)
    tlp.tag = 0x2A
    tlp.status = CplStatus.SC
    tlp.byte_count = 4
    tlp.length = 1
    tlp.data = bytearray(bench.rng.randbytes(4))
    return (lambda: bench.send(tlp, label="unexpected completion")), bench.header_of(tlp)


async def make_unsupported(bench):
    tlp = Tlp()
    tlp.fmt_type = TlpType.IO_READ
    tlp.requester_id = PcieId.from_int(0x0100)
    tlp.tag = 3
    tlp.length = 1
    tlp.first_be = 0xF
    tlp.address = 0x10
    return (lambda: bench.send(tlp, label="IO read")), bench.header_of(tlp)


async def make_other_message(bench):
    message = Message(MSG_PM_PME, TlpType.MSG_TO_RC)
    return (lambda: bench.send(message, label="PM_PME message")), bench.header_of(message)


async def make_software(bench):
    return (lambda: bench.software_trigger(bench.port)), None


async def make_link_down(bench):
    async def inject():
        await bench.link_down(bench.port)
        await bench.env.wait_cycles(50)
        await bench.link_up(bench.port)
    return inject, None


def completion_maker(status):
    """Answer the next host read of the port with a completion of the given status."""
    async def make(bench):
        env = bench.env
        header = []

        def answer(port, record):
            tlp = record.tlp
            if tlp.fmt_type in MEMORY_READS and not header:
                completion = make_completion(tlp, b"", status)
                header.extend(bench.header_of(completion))
                bench.arm_on_rx_end(port, f"{status.name} completion")
                env.rx[port].send(completion, start=0)

        env.devices[bench.port].np_listeners.append(answer)

        async def inject():
            result = await env.host_read(axi_base(bench.port) + 0x4000, 32, arid=5)
            bench.check(int(result.resp) != OKAY or status == CplStatus.SC,
                        f"read answered by a {status.name} completion returned OKAY")
        return inject, header
    return make


async def make_timeout(bench):
    env = bench.env
    header = []
    env.devices[bench.port].np_listeners.append(
        lambda port, record: header.extend(record.dws[:record.tlp.get_header_size_dw()]) if not header else None)

    async def inject():
        result = await env.host_read(axi_base(bench.port) + 0x5000, 32, arid=6)
        bench.check(int(result.resp) == SLVERR, f"timed-out read answered {result.resp}, expected SLVERR")
    return inject, header


async def make_axi_error(bench):
    env = bench.env
    ram = env.dma[bench.port]
    channel = ram.write_if.b_channel
    send = channel.send
    hit = []

    async def failing_send(beat):
        if not hit:
            beat.bresp = AxiResp.SLVERR
            hit.append(1)
        await send(beat)

    channel.send = failing_send
    bench.dma[bench.port].on_error_b = lambda cycle: bench.triggered(bench.port, cycle, "inbound AXI error")
    tlp = make_mwr(bench.rng, dma_base(0) + 0x3000, 8)

    async def inject():
        env.rx[bench.port].send(tlp, start=0)
        await env.rx[bench.port].wait_idle()
    return inject, bench.header_of(tlp)


async def make_stall(bench):
    env = bench.env
    device = env.devices[bench.port]

    async def inject():
        # The stall has no edge that the bench can see, so accept either response from here on
        device.withhold = True
        bench.ledger.contain(bench.port, float("inf"))
        start = env.cycle
        status = await bench.wait_error(bench.port, ERR_STALL, cycles=4 * STALL_TIMEOUT_US * TICK_CYCLES)
        log.info("transmit stall reported %d cycles after the credits stopped, limit %d cycles", env.cycle - start,
                 STALL_TIMEOUT_US * TICK_CYCLES)
        await bench.stop_writes()
        device.release_credits()
        return status
    return inject, None


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_error_malformed(dut):
    await run_error(dut, ERR_MALFORMED, make_malformed)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_error_fatal_message(dut):
    await run_error(dut, ERR_FATAL_MSG, message_maker(MSG_ERR_FATAL))


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_error_nonfatal_message(dut):
    await run_error(dut, ERR_NONFATAL_MSG, message_maker(MSG_ERR_NONFATAL))


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_error_cor_message(dut):
    await run_error(dut, ERR_COR_MSG, message_maker(MSG_ERR_COR))


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_error_axi(dut):
    await run_error(dut, ERR_AXI, make_axi_error)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_error_stall(dut):
    await run_error(dut, ERR_STALL, make_stall, credits={"p": (8, 64)})


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_error_completion_timeout(dut):
    await run_error(dut, ERR_CPL_TIMEOUT, make_timeout, traffic=False)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_error_unexpected_completion(dut):
    await run_error(dut, ERR_UNEXPECTED_CPL, make_unexpected)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_error_poisoned(dut):
    await run_error(dut, ERR_POISONED, make_poisoned)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_error_ur_completion(dut):
    await run_error(dut, ERR_UR_CPL, completion_maker(CplStatus.UR), traffic=False)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_error_ca_completion(dut):
    await run_error(dut, ERR_CA_CPL, completion_maker(CplStatus.CA), traffic=False)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_error_crs_completion(dut):
    await run_error(dut, ERR_CRS_CPL, completion_maker(CplStatus.CRS), traffic=False)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_error_unsupported_request(dut):
    await run_error(dut, ERR_UNSUPPORTED, make_unsupported)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_error_software_trigger(dut):
    await run_error(dut, ERR_SW_TRIGGER, make_software)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_error_link_down(dut):
    await run_error(dut, ERR_LINK_DOWN, make_link_down)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_error_other_message(dut):
    await run_error(dut, ERR_OTHER_MSG, make_other_message)


# ERR_TRIGGER turns containment on for a non-fatal type and off for a fatal one
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_trigger_selects_poisoned(dut):
    await run_error(dut, ERR_POISONED, make_poisoned, trigger=TRIGGER_RESET | 1 << ERR_POISONED)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_trigger_deselects_malformed(dut):
    await run_error(dut, ERR_MALFORMED, make_malformed, trigger=TRIGGER_RESET & ~(1 << ERR_MALFORMED))


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_trigger_selects_cor_message(dut):
    await run_error(dut, ERR_COR_MSG, message_maker(MSG_ERR_COR), trigger=TRIGGER_RESET | 1 << ERR_COR_MSG)


# The log keeps the first error until software clears it
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_log_holds_first(dut):
    bench = ErrorBench(dut)
    await bench.start()
    env = bench.env
    bench.arming = False
    first = make_mwr(bench.rng, dma_base(0) + 0x2000, 4, ep=True)
    await bench.send(first, label="poisoned MWr")
    await bench.wait_error(0, ERR_POISONED)
    inject, _ = await make_unexpected(bench)
    await inject()
    status = await bench.wait_error(0, ERR_UNEXPECTED_CPL)
    bench.check(status == (1 << ERR_POISONED | 1 << ERR_UNEXPECTED_CPL), f"ERR_STATUS {status:#06x} after a "
                                                                         "poisoned MWr and a stray completion")
    word = await env.reg_read("ERR_LOG", 0)
    header = [await env.reg_read(f"ERR_LOG_HDR{index}", 0) for index in range(3)]
    bench.check(word & LOG_VALID and word & LOG_CODE_MASK == ERR_POISONED,
                f"ERR_LOG {word:#010x} does not hold the first error")
    bench.check(header == bench.header_of(first), f"logged header {[hex(dw) for dw in header]} is not the first TLP")
    for code in (ERR_POISONED, ERR_UNEXPECTED_CPL):
        count = await env.reg_read(f"ERR_COUNT{code}", 0)
        bench.check(count == 1, f"ERR_COUNT{code} {count}, expected 1")

    # After the clear, the next error is logged
    await env.reg_write("ERR_LOG", LOG_VALID, 0)
    tlp = make_mwr(bench.rng, dma_base(0) + 0x2100, 2, ep=True)
    await bench.send(tlp, label="poisoned MWr")
    await env.wait_cycles(100)
    word = await env.reg_read("ERR_LOG", 0)
    header = [await env.reg_read(f"ERR_LOG_HDR{index}", 0) for index in range(3)]
    bench.check(word & LOG_VALID and header == bench.header_of(tlp), f"ERR_LOG {word:#010x} header "
                                                                     f"{[hex(dw) for dw in header]} after the clear")
    count = await env.reg_read(f"ERR_COUNT{ERR_POISONED}", 0)
    bench.check(count == 2, f"ERR_COUNT{ERR_POISONED} {count} after two poisoned MWrs")
    bench.finish()
