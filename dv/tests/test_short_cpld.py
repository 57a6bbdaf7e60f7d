# Completions cut short by an early end beat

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

import test_reads as reads  # noqa: E402
from odr_device import Answer  # noqa: E402
from odr_model import OKAY, RESPONSE_NAMES, SLVERR  # noqa: E402
from odr_regmap import RegMap  # noqa: E402
from odr_rx_driver import tlp_to_dws  # noqa: E402
from test_contain import dma_base, make_mwr  # noqa: E402
from test_corner import ReadBeats, clear_errors, error_counts, wait_until  # noqa: E402

log = logging.getLogger("cocotb.odr.short_cpld")

REGS = RegMap()
ERR_MALFORMED = REGS.const("ERR_CODE_MALFORMED")
ERR_CPL_UNEXP = REGS.const("ERR_CODE_CPL_UNEXP")
ERROR_CODES = 16
LOG_VALID = 1 << 31
LOG_HAS_HEADER = 1 << 8
LOG_CODE_MASK = 0xF

# Reset trigger mask less the malformed-TLP bit
TRIGGER_NO_MALFORMED = 0x6032

TIMEOUT_US = 600
PORT = 0
READ_BYTES = 256
READ_BEATS = 8
BEAT_BYTES = 32
CPL_HEADER_DWS = 3
DW_PER_BEAT = 8
MWR_DWS = 32

# Payload DWs received before the early end, counted for a 64-DW CplD and kept below the cut CplD's Length
CUTS = range(5, 64, 8)
STARTS = (0, 4)

# A short timeout ends a read that nothing else ends, so that a hang fails one case and not the whole test
TICK_PRESCALE = 8
CPL_TIMEOUT_US = 250
READ_WAIT_CYCLES = 6000

# Idle cycles between the full copy of the cut CplD and the CplDs after it, so that a read answered at the cut
# is seen answered before they arrive
LATER_GAP = 200
SETTLE_CYCLES = 200

OUTCOME_DATA = "dropped, read completed with the device's data"
OUTCOME_FAILED = "request failed, read answered with the error response"
OUTCOME_WRONG = "OKAY with bytes the device did not send"


@dataclass
class Case:
    number: int
    lengths: tuple
    cut_index: int
    cut: int
    start: int
    outcome: str = None
    later_cycle: int = None
    answer_cycle: int = None

    @property
    def one_beat(self):
        return self.start + CPL_HEADER_DWS + self.cut <= DW_PER_BEAT

    @property
    def label(self):
        shape = "+".join(str(length) for length in self.lengths)
        return (f"case {self.number} (CplDs of {shape} DWs, CplD {self.cut_index} ended after {self.cut} payload DWs, "
                f"start DW{self.start})")


class ShortBench:
    """256-byte host reads on port 0 answered by hand, one CplD ending early, with the malformed error masked."""

    def __init__(self, dut):
        self.reads = reads.ReadBench(dut)
        self.env = self.reads.env
        self.rng = self.reads.rng
        self.failures = []
        self.outcomes = {}

    async def start(self, cases):
        env = self.env
        await self.reads.start(mps=1, cpl_delay=(4, 4))
        self.device = env.devices[PORT]
        self.rx = self.reads.rx[PORT]
        self.rx.gap = 0.0

        # Keep the device from answering, because every CplD of these reads is built here. The answer is marked late
        # so that the read model takes data or the error response, and the bench decides which one is right.
        self.device.plan = lambda request: Answer(drop_all=True, late=True)
        self.beats = ReadBeats(env)
        self.reads.preload(PORT, 0, READ_BYTES * cases)

        await env.reg_write("ERR_TRIGGER", TRIGGER_NO_MALFORMED, PORT)
        trigger = await env.reg_read("ERR_TRIGGER", PORT)
        self.check(trigger == TRIGGER_NO_MALFORMED, f"ERR_TRIGGER reads {trigger:#06x} after a write of "
                                                     f"{TRIGGER_NO_MALFORMED:#06x}")
        await env.reg_write("TICK_PRESCALE", TICK_PRESCALE)
        await env.reg_write("CPL_TIMEOUT", CPL_TIMEOUT_US)
        await clear_errors(env, PORT)
        log.info("ERR_TRIGGER %#06x, completion timeout of %d ticks of %d cycles", trigger, CPL_TIMEOUT_US,
                 TICK_PRESCALE)

    async def finish(self):
        env = self.env
        await env.reg_write("ERR_TRIGGER", REGS.const("PORT_ERR_TRIGGER_RESET"), PORT)
        await env.reg_write("TICK_PRESCALE", 533)
        await env.reg_write("CPL_TIMEOUT", 50000)
        for lengths, outcomes in self.outcomes.items():
            log.info("CplDs of %s DWs, cut ones that run past their first beat: %s", lengths,
                     ", ".join(f"{count} {name}" for name, count in outcomes.items()))
            if len(outcomes) > 1:
                self.fail(f"CplDs of {lengths} DWs: the cases whose cut CplD runs past its first beat do not agree "
                          f"on one outcome: {outcomes}")

        # Report the read model's findings after the bench's own, which name the case
        try:
            await self.reads.finish()
        except AssertionError as error:
            self.fail(f"read model: {error}")
        assert not self.failures, f"{len(self.failures)} checks failed, first: {self.failures[0]}"

    def fail(self, text):
        log.error("%s", text)
        self.failures.append(text)

    def check(self, condition, text):
        if not condition:
            self.fail(text)
        return condition

    # Completions of one MRd, split as the case asks
    def completions(self, request, lengths):
        tlp = request.tlp
        completer = PcieId.from_int(self.device.completer_id)
        result = []
        offset = 0
        for length in lengths:
            completion = Tlp.create_completion_data_for_tlp(tlp, completer)
            completion.set_data(request.data[offset:offset + 4 * length])
            completion.byte_count = READ_BYTES - offset
            completion.lower_address = (tlp.address + offset) & 0x7F
            result.append(completion)
            offset += 4 * length
        return result

    async def run(self, case):
        env = self.env
        device = self.device
        rx = self.rx
        address = reads.axi_base(PORT) + case.number * READ_BYTES
        arid = case.number % 16
        mwr_address = dma_base(PORT) + case.number * 4 * MWR_DWS
        log.info("%s: read at %#x", case.label, address)

        # Send the read and take its MRd
        count = len(device.requests)
        task = self.reads.read(address, READ_BYTES, arid=arid)
        if not await wait_until(env, lambda: len(device.requests) > count, READ_WAIT_CYCLES):
            self.fail(f"{case.label}: no MRd reached the device")
            return False
        request = device.requests[-1]
        if not self.check(request.tlp.length == READ_BYTES // 4,
                          f"{case.label}: MRd of {request.tlp.length} DWs, expected one of {READ_BYTES // 4}"):
            return False

        # Queue the CplDs ahead of the cut one, the cut one, an MWr and the full copy back to back
        completions = self.completions(request, case.lengths)
        cut = completions[case.cut_index]
        short = tlp_to_dws(cut)[:CPL_HEADER_DWS + case.cut]
        mwr = make_mwr(self.rng, mwr_address, MWR_DWS)
        for completion in completions[:case.cut_index]:
            rx.send(completion, start=0)
        rx.send(cut, start=case.start, dws=short)
        rx.send(mwr, start="dense")
        rx.send(cut, start="dense")
        await rx.wait_idle()

        # Send the CplDs after the cut one once a read answered at the cut has had time to return
        later = completions[case.cut_index + 1:]
        if later:
            await ClockCycles(env.dut.clk, LATER_GAP)
            case.later_cycle = env.cycle
            for completion in later:
                rx.send(completion, start="dense")
            await rx.wait_idle()

        # Wait for the read, then for any beat or error that follows it
        if not await wait_until(env, task.done, READ_WAIT_CYCLES, step=4):
            self.fail(f"{case.label}: read not answered within {READ_WAIT_CYCLES} cycles")
            return False
        await ClockCycles(env.dut.clk, SETTLE_CYCLES)

        beats = self.beats.take(arid)
        case.answer_cycle = beats[0][0] if beats else None
        self.check_beats(case, request, beats)
        await self.check_registers(case, short[:CPL_HEADER_DWS], len(later))
        stored = env.dma[PORT].read(mwr_address, 4 * MWR_DWS)
        self.check(stored == bytes(mwr.data), f"{case.label}: the MWr after the cut CplD left "
                                              f"{stored.hex()} at {mwr_address:#x}, expected {bytes(mwr.data).hex()}")
        log.info("%s: %s", case.label, case.outcome)

        # Hold a CplD that ends in its first beat to the drop, and let the longer ones agree on one outcome
        if case.one_beat:
            self.check(case.outcome == OUTCOME_DATA, f"{case.label}: {case.outcome}, expected the CplD dropped at "
                                                     "its first beat and the read completed with the device's data")
        else:
            shape = self.outcomes.setdefault(case.lengths, {})
            shape[case.outcome] = shape.get(case.outcome, 0) + 1
        await clear_errors(env, PORT)
        return True

    def check_beats(self, case, request, beats):
        responses = [response for _, _, response, _ in beats]
        lasts = [index for index, (_, _, _, last) in enumerate(beats) if last]
        if not self.check(len(beats) == READ_BEATS and lasts == [READ_BEATS - 1],
                          f"{case.label}: {len(beats)} R beats with RLAST at {lasts}, expected {READ_BEATS} with "
                          f"RLAST on the last"):
            return
        expected = [int.from_bytes(request.data[BEAT_BYTES * beat:BEAT_BYTES * (beat + 1)], "little")
                    for beat in range(READ_BEATS)]
        if all(response == OKAY for response in responses):
            case.outcome = OUTCOME_DATA
            for beat, (_, data, _, _) in enumerate(beats):
                if data != expected[beat]:
                    case.outcome = OUTCOME_WRONG
                    self.fail(f"{case.label}: beat {beat} OKAY with bytes the device did not send, "
                              f"{self.first_difference(data, expected[beat], beat)}")
                    break
            if case.later_cycle is not None:
                self.check(beats[0][0] > case.later_cycle, f"{case.label}: OKAY data at cycle {beats[0][0]}, before "
                                                           f"the final CplD was sent at cycle {case.later_cycle}")
            return
        if all(response == SLVERR for response in responses):
            case.outcome = OUTCOME_FAILED
            nonzero = [beat for beat, (_, data, _, _) in enumerate(beats) if data]
            self.check(not nonzero, f"{case.label}: SLVERR beats {nonzero} carry data")
            return
        self.fail(f"{case.label}: R responses {[RESPONSE_NAMES[response] for response in responses]}, expected "
                  "every beat OKAY or every beat SLVERR")
        for beat, (_, data, response, _) in enumerate(beats):
            if response == OKAY and data != expected[beat]:
                self.fail(f"{case.label}: beat {beat} OKAY with bytes the device did not send, "
                          f"{self.first_difference(data, expected[beat], beat)}")

    @staticmethod
    def first_difference(seen, expected, beat):
        for lane in range(BEAT_BYTES // 4):
            seen_dw = seen >> (32 * lane) & 0xFFFFFFFF
            expected_dw = expected >> (32 * lane) & 0xFFFFFFFF
            if seen_dw != expected_dw:
                return (f"offset {BEAT_BYTES * beat + 4 * lane:#04x} of the segment reads "
                        f"{seen_dw.to_bytes(4, 'little').hex(' ')} where the device holds "
                        f"{expected_dw.to_bytes(4, 'little').hex(' ')}")
        return "no DW differs"

    async def check_registers(self, case, header, later):
        env = self.env

        # Expect one unexpected completion when the copy found the request advanced, and one for every CplD
        # after the cut when the request ended at the cut
        unexpected = 0
        if case.outcome == OUTCOME_FAILED:
            unexpected = 1
            if case.later_cycle is not None and case.answer_cycle < case.later_cycle:
                unexpected += later
        status = await env.reg_read("ERR_STATUS", PORT)
        expected_status = 1 << ERR_MALFORMED | (1 << ERR_CPL_UNEXP if unexpected else 0)
        self.check(status == expected_status, f"{case.label}: ERR_STATUS {status:#06x}, expected "
                                              f"{expected_status:#06x} ({case.outcome})")
        counts = await error_counts(env, PORT, range(ERROR_CODES))
        expected_counts = {code: 0 for code in range(ERROR_CODES)}
        expected_counts[ERR_MALFORMED] = 1
        expected_counts[ERR_CPL_UNEXP] = unexpected
        wrong = {code: count for code, count in counts.items() if count != expected_counts[code]}
        self.check(not wrong, f"{case.label}: error counts {wrong}, expected ERR_COUNT{ERR_MALFORMED} 1 and "
                              f"ERR_COUNT{ERR_CPL_UNEXP} {unexpected} ({case.outcome})")

        # Expect the cut CplD's header in the log, because its error cycle is the first
        word = await env.reg_read("ERR_LOG", PORT)
        logged = [await env.reg_read(f"ERR_LOG_HDR{index}", PORT) for index in range(CPL_HEADER_DWS)]
        self.check(word & LOG_VALID and word & LOG_HAS_HEADER and word & LOG_CODE_MASK == ERR_MALFORMED,
                   f"{case.label}: ERR_LOG {word:#010x}, expected code {ERR_MALFORMED} with a header")
        self.check(logged == header, f"{case.label}: logged header {[hex(dw) for dw in logged]}, expected the cut "
                                     f"CplD's {[hex(dw) for dw in header]}")

        contained = (await env.reg_read_fields("CONTAIN_STATUS", PORT))["CONTAINED"]
        self.check(not contained, f"{case.label}: port contained with the malformed error masked from the trigger")
        in_use = (await env.reg_read_fields("TAG_STATUS", PORT))["IN_USE"]
        self.check(in_use == 0, f"{case.label}: TAG_STATUS {in_use} after the read was answered")


async def short_completions(dut, lengths, cut_index):
    cuts = [cut for cut in CUTS if cut < lengths[cut_index]]
    cases = [Case(number, lengths, cut_index, cut, start)
             for number, (cut, start) in enumerate((cut, start) for start in STARTS for cut in cuts)]
    bench = ShortBench(dut)
    await bench.start(len(cases))
    for case in cases:
        if not await bench.run(case):
            break
    await bench.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_short_final_cpld(dut):
    await short_completions(dut, (64,), 0)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_short_first_of_two(dut):
    await short_completions(dut, (48, 16), 0)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_short_middle_of_three(dut):
    await short_completions(dut, (16, 32, 16), 1)
