# Completions that end after their Length

import logging
import sys
from dataclasses import dataclass
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles
from cocotbext.pcie.core.tlp import Tlp
from cocotbext.pcie.core.utils import PcieId

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from odr_error_model import ERROR_CODES, ErrorModel, ReadShape  # noqa: E402
from odr_inbound_model import InboundModel, completion_outcome  # noqa: E402
from odr_rx_driver import tlp_to_dws  # noqa: E402
from test_contain import dma_base, make_mwr  # noqa: E402
from test_corner import error_counts  # noqa: E402
from test_review_cases import TRIGGER_NO_MALFORMED, TRIGGER_RESET, ReviewBench, release_port  # noqa: E402

log = logging.getLogger("cocotb.odr.long_cpld")

TIMEOUT_US = 300
PORT = 0
CPL_HEADER_DWS = 3
DW_PER_BEAT = 8
READ_BYTES = 64
MWR_DWS = 32

# The long CplD's read ends at the top of its 256-byte range, so its DWs past the Length lie beyond that range
LONG_OFFSET = 0xC0
LONG_ID = 3
OTHER_ID = 9

READ_WAIT_CYCLES = 6000
SETTLE_CYCLES = 100


@dataclass
class Case:
    number: int
    extra: int
    start: int
    trigger: int
    held: bool = False
    mwr_start: int = None

    @property
    def label(self):
        held = ", last beat held until the read is answered" if self.held else ""
        return (f"case {self.number} (CplD of 16 DWs with {self.extra} DWs past its Length, start DW{self.start}, "
                f"ERR_TRIGGER {self.trigger:#06x}{held})")


class LongBench(ReviewBench):
    """Two 64-byte host reads on port 0, the first answered by a CplD that ends late, then an MWr and the other's
    CplD."""

    async def start(self):
        await super().start()
        self.shapes = set()

    def fail(self, text):
        log.error("%s", text)
        self.failures.append(text)

    async def issue_at(self, offset, arid):
        device = self.env.devices[PORT]
        count = len(device.requests)
        address = self.address(256) + offset
        task = self.reads.read(address, READ_BYTES, arid=arid)
        if not await self.wait(lambda: len(device.requests) > count):
            self.fail(f"read of {READ_BYTES} bytes at {address:#x}: no MRd reached the device")
            return task, address, None
        return task, address, device.requests[count]

    async def wait(self, condition, cycles=READ_WAIT_CYCLES, step=1):
        start = self.env.cycle
        while self.env.cycle - start < cycles:
            if condition():
                return True
            await ClockCycles(self.env.dut.clk, step)
        return condition()

    def whole(self, request):
        tlp = request.tlp
        completion = Tlp.create_completion_data_for_tlp(tlp, PcieId.from_int(self.device.completer_id))
        completion.set_data(request.data[:READ_BYTES])
        completion.byte_count = READ_BYTES
        completion.lower_address = tlp.address & 0x7F
        return completion

    async def run(self, case):
        env = self.env
        label = case.label
        await env.reg_write("ERR_TRIGGER", case.trigger, PORT)
        trigger = await env.reg_read("ERR_TRIGGER", PORT)
        if not self.check(trigger == case.trigger, f"{label}: ERR_TRIGGER reads {trigger:#06x}"):
            return False

        # Issue both reads and take their MRds
        long_task, long_address, long_request = await self.issue_at(LONG_OFFSET, LONG_ID)
        other_task, other_address, other_request = await self.issue_at(0, OTHER_ID)
        if long_request is None or other_request is None:
            return False
        log.info("%s: long CplD's read at %#x (tag %#04x), other read at %#x (tag %#04x)", label, long_address,
                 long_request.tlp.tag, other_address, other_request.tlp.tag)

        # Send the long CplD, an MWr and the other read's CplD back to back
        long_cpl = self.whole(long_request)
        other_cpl = self.whole(other_request)
        long_dws = tlp_to_dws(long_cpl) + [self.rng.getrandbits(32) for _ in range(case.extra)]
        mwr_address = dma_base(PORT) + case.number * 4 * MWR_DWS
        mwr = make_mwr(self.rng, mwr_address, MWR_DWS)
        before = env.dma[PORT].read(mwr_address, 4 * MWR_DWS)
        starts, ends = len(self.ends.starts), len(self.ends.ends)
        self.rx.send(long_cpl, start=case.start, dws=long_dws)
        case.mwr_start = self.rx.send(mwr, start="dense")
        self.rx.send(other_cpl, start="dense")
        if case.held:
            await self.hold_last_beat(label, case, len(long_dws), long_task)
        await self.rx.wait_idle()
        self.shapes.add((case.start, case.mwr_start))

        if not self.check(await self.wait(lambda: long_task.done() and other_task.done(), step=4),
                          f"{label}: reads not answered"):
            return False
        await ClockCycles(env.dut.clk, SETTLE_CYCLES)
        received = self.ends.starts[starts:starts + 3]
        ended = self.ends.ends[ends:ends + 3]
        if not self.check(len(received) == 3 and len(ended) == 3,
                          f"{label}: {len(received)} first beats and {len(ended)} last beats received, expected 3"):
            return False
        log.info("%s: MWr starts at DW%d of the %s beat, first beats in cycles %s, last beats %s", label,
                 case.mwr_start, "same" if ended[0] == received[1] else "next", received, ended)

        # Expect the outcome of the model and the error cycles of the specification
        outcome = completion_outcome(long_cpl, len(long_dws), case.start)
        self.check(outcome.kind == "trimmed", f"{label}: model outcome {outcome.kind}, expected trimmed")
        errors = ErrorModel(env.num_ports)
        errors.set_trigger(PORT, case.trigger)
        for key, request in (("long", long_request), ("other", other_request)):
            address = request.tlp.address
            errors.request(PORT, key, read=ReadShape(address, address + READ_BYTES))
        long_header = long_dws[:CPL_HEADER_DWS]
        errors.completion(PORT, "long", received[0], long_header,
                          shape=(long_cpl.byte_count, long_cpl.lower_address, long_cpl.length))
        for code in outcome.errors:
            errors.error(PORT, code, ended[0], long_header)
        errors.completion(PORT, "other", received[2], tlp_to_dws(other_cpl)[:CPL_HEADER_DWS],
                          shape=(other_cpl.byte_count, other_cpl.lower_address, other_cpl.length))
        contained = errors.contain_cycle(PORT) is not None
        inbound = InboundModel(PORT, mps_code=1)
        inbound.expect(mwr, start=case.mwr_start)
        expected_mwr = before if contained else inbound.read_bytes(mwr_address, 4 * MWR_DWS)
        expect = "error" if contained else "data"

        # Expect the CplD's bytes for a read answered before the trigger
        long_beats = self.beats.take(LONG_ID)
        answered = long_beats[-1][0] if long_beats else None
        long_expect = expect
        if contained and answered is not None and answered <= errors.contain_cycle(PORT):
            long_expect = "data"
        if case.held:
            self.check(long_expect == "data", f"{label}: read answered in cycle {answered}, expected before the "
                                              f"long CplD's last beat in cycle {ended[0]}")

        # Check both answers, the MWr's bytes and the registers
        long_outcome = self.check_answer(f"{label}, long CplD's read", long_beats, long_address, READ_BYTES,
                                         long_request.data, long_expect)
        other_outcome = self.check_answer(f"{label}, other read", self.beats.take(OTHER_ID), other_address,
                                          READ_BYTES, other_request.data, expect)
        stored = env.dma[PORT].read(mwr_address, 4 * MWR_DWS)
        self.check(stored == expected_mwr, f"{label}: the MWr left {stored.hex()} at {mwr_address:#x}, expected "
                                           f"{expected_mwr.hex()}")
        await self.check_registers(label, errors, contained)
        log.info("%s: long CplD's read %s, other read %s, port %s", label, long_outcome, other_outcome,
                 "contained" if contained else "not contained")
        if contained:
            if not await release_port(self, label):
                return False
        else:
            await self.check_idle(label)
        await self.clear()
        return True

    async def hold_last_beat(self, label, case, dw_count, task):
        """Keep the long CplD's last beat and the beats after it queued until its read is answered."""
        packer = self.rx.packer
        kept = (case.start + dw_count + DW_PER_BEAT - 1) // DW_PER_BEAT - 1
        held = list(packer.beats)[kept:] + ([packer.pending] if packer.pending is not None else [])
        for _ in range(len(packer.beats) - kept):
            packer.beats.pop()
        packer.pending = None
        answered = await self.wait(task.done, step=4)
        log.info("%s: read %s with the last beat held", label, "answered" if answered else "not answered")
        packer.beats.extend(held)

    async def check_registers(self, label, errors, contained):
        env = self.env
        counts = await error_counts(env, PORT, range(ERROR_CODES))
        expected = {code: errors.count(PORT, code) for code in range(ERROR_CODES)}
        wrong = {code: (counts[code], expected[code]) for code in counts if counts[code] != expected[code]}
        self.check(not wrong, f"{label}: ERR_COUNT (seen, expected) {wrong}")
        status = await env.reg_read("ERR_STATUS", PORT)
        self.check(status == errors.status(PORT), f"{label}: ERR_STATUS {status:#06x}, expected "
                                                  f"{errors.status(PORT):#06x}")
        logged = await env.reg_read_fields("ERR_LOG", PORT)
        header = [await env.reg_read(f"ERR_LOG_HDR{index}", PORT) for index in range(CPL_HEADER_DWS)]
        code, expected_header = errors.log(PORT)
        self.check(logged["VALID"] and logged["CODE"] == code and logged["HAS_HEADER"],
                   f"{label}: ERR_LOG {logged}, expected code {code} with its header")
        self.check(header == expected_header[:CPL_HEADER_DWS], f"{label}: logged header "
                                                               f"{[hex(word) for word in header]}, expected "
                                                               f"{[hex(word) for word in expected_header]}")
        seen = (await env.reg_read_fields("CONTAIN_STATUS", PORT))["CONTAINED"]
        self.check(bool(seen) == contained, f"{label}: CONTAINED {seen}, expected {int(contained)}")

    async def clear(self):
        env = self.env
        await env.reg_write("ERR_STATUS", (1 << ERROR_CODES) - 1, PORT)
        await env.reg_write("ERR_LOG", 1 << 31, PORT)
        for code in range(ERROR_CODES):
            await env.reg_write(f"ERR_COUNT{code}", 0, PORT)


async def long_completions(dut, extras, starts, triggers):
    bench = LongBench(dut)
    await bench.start()
    cases = [Case(number, extra, start, trigger) for number, (trigger, extra, start) in
             enumerate((trigger, extra, start) for trigger in triggers for extra in extras for start in starts)]
    for case in cases:
        if not await bench.run(case):
            bench.fail(f"{case.label}: stopped, because the case could not be run to its end")
            break
    log.info("MWr positions (long CplD start, MWr start) reached: %s", sorted(bench.shapes))
    if len(cases) > 1:
        mwr_starts = {mwr_start for _, mwr_start in bench.shapes}
        bench.check(mwr_starts == {0, 4}, f"MWr starts {sorted(mwr_starts)}, expected one in the long CplD's last "
                                          "beat and one in the next beat")
    await bench.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_long_cpld_masked(dut):
    await long_completions(dut, (2, 9), (0, 4), (TRIGGER_NO_MALFORMED,))


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_long_cpld_contains(dut):
    await long_completions(dut, (2, 9), (0, 4), (TRIGGER_RESET,))


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_long_cpld_end_held(dut):
    bench = LongBench(dut)
    await bench.start()
    case = Case(0, 9, 0, TRIGGER_RESET, held=True)
    if not await bench.run(case):
        bench.fail(f"{case.label}: stopped, because the case could not be run to its end")
    await bench.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_long_cpld_nine_past_at_dw0(dut):
    await long_completions(dut, (9,), (0,), (TRIGGER_NO_MALFORMED,))
