"""Unit tests for the order of the error report in the containment unit."""

import random
from collections import defaultdict

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge
from cocotbext.pcie.core.tlp import CplStatus, Tlp, TlpType
from cocotbext.pcie.core.utils import PcieId

ERR_MALFORMED = 0
ERR_CPL_UNEXP = 7
ERR_TYPES = 16
STEP_W = 3
REPORT_LAG = 2
TRIGGER_RESET = 0x6033
PULSES = ("sw_trigger", "arm", "release_req", "log_clear", "err_clear", "tx_evt", "cpl_evt",
          "cpl_hdr_valid", "cpl_repeat", "rx_evt", "rx_hdr_valid", "rx_detect", "rx_second")


def header_value(tlp):
    """Return a TLP's header DWs as the 128-bit value of an error report, DW0 lowest."""
    header = tlp.pack_header()
    dws = [int.from_bytes(header[i:i + 4], "big") for i in range(0, len(header), 4)]
    dws += [0] * (4 - len(dws))
    return sum(dw << (32 * index) for index, dw in enumerate(dws))


def make_mwr(rng):
    tlp = Tlp()
    tlp.fmt_type = TlpType.MEM_WRITE_64
    tlp.requester_id = PcieId.from_int(0x0200)
    tlp.address = 0x1_0000_2000
    tlp.length = 4
    tlp.first_be = 0xF
    tlp.last_be = 0xF
    tlp.data = bytearray(rng.randbytes(16))
    return tlp


def make_cpld(rng):
    tlp = Tlp()
    tlp.fmt_type = TlpType.CPL_DATA
    tlp.completer_id = PcieId.from_int(0x0200)
    tlp.requester_id = PcieId.from_int(0x0100)
    tlp.tag = rng.randrange(64)
    tlp.status = CplStatus.SC
    tlp.lower_address = 0
    tlp.length = 8
    tlp.byte_count = 40
    tlp.data = bytearray(rng.randbytes(32))
    return tlp


class ContainBench:
    """Drives tb_contain from a schedule of pulses by cycle and records every cycle's results."""

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.schedule = defaultdict(dict)
        self.counts = {}
        self.status = {}
        self.log = {}
        self.contained = {}

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        for name in PULSES:
            getattr(dut, name).value = 0
        dut.cpl_hdr.value = 0
        dut.rx_hdr.value = 0
        dut.err_trigger.value = TRIGGER_RESET
        dut.units_idle.value = 1
        dut.host_busy.value = 0
        dut.link_up.value = 1
        await self.reset()
        cocotb.start_soon(self.run())

    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        for _ in range(4):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)

    def at(self, cycle, **values):
        self.schedule[cycle].update(values)

    async def run_to(self, cycle):
        while self.cycle < cycle:
            await RisingEdge(self.dut.clk)

    async def run(self):
        dut = self.dut
        self.drive()
        while True:
            await RisingEdge(dut.clk)
            self.sample()
            self.cycle += 1
            self.drive()

    def drive(self):
        dut = self.dut
        values = self.schedule.get(self.cycle, {})
        for name in PULSES:
            getattr(dut, name).value = values.get(name, 0)
        for name in ("cpl_hdr", "rx_hdr"):
            if name in values:
                getattr(dut, name).value = values[name]

    def sample(self):
        dut = self.dut
        word = int(dut.err_evt.value)
        self.counts[self.cycle] = [(word >> (STEP_W * code)) & ((1 << STEP_W) - 1)
                                   for code in range(ERR_TYPES)]
        self.status[self.cycle] = int(dut.err_status.value)
        self.log[self.cycle] = (int(dut.log_valid.value), int(dut.log_code.value),
                                int(dut.log_has_hdr.value), int(dut.log_hdr.value))
        self.contained[self.cycle] = int(dut.contained.value)

    def count_cycles(self, code):
        return [cycle for cycle, counts in sorted(self.counts.items()) if counts[code]]


def check(dut, condition, message):
    if condition:
        dut._log.info("pass: %s", message)
    else:
        dut._log.error("fail: %s", message)
    return bool(condition)


def expected_first(errors):
    """The first logged error: earliest error cycle, then lowest code."""
    return min(errors, key=lambda error: (error[0], error[1]))


async def trigger_and_judge(bench, trigger, judge, clear=None):
    """A malformed TLP triggers at cycle trigger and the checks judge an unexpected CplD at judge.

    The parser reports the malformed TLP at its error cycle plus two, as the receive unit does.
    clear names a register write ("status" or "log") in the cycle of the judgement.
    """
    dut = bench.dut
    mwr = header_value(make_mwr(bench.rng))
    cpld = header_value(make_cpld(bench.rng))
    bench.at(trigger, rx_detect=1 << ERR_MALFORMED)
    bench.at(trigger + REPORT_LAG, rx_evt=1 << ERR_MALFORMED, rx_hdr_valid=1, rx_hdr=mwr)
    bench.at(judge, cpl_evt=1 << ERR_CPL_UNEXP, cpl_hdr_valid=1, cpl_hdr=cpld)
    if clear == "status":
        bench.at(judge, err_clear=1 << ERR_CPL_UNEXP)
    elif clear == "log":
        bench.at(judge, log_clear=1)
    end = max(trigger, judge) + 8
    await bench.run_to(end)
    dut._log.info("malformed TLP triggers in cycle %d, the checks judge the CplD in cycle %d%s",
                  trigger, judge, f", {clear} cleared then" if clear else "")
    return mwr, cpld, end


@cocotb.test()
async def test_check_error_after_trigger(dut):
    """The review case: trigger at 100 and a byte-count failure judged at 101 logs the trigger."""
    bench = ContainBench(dut)
    await bench.start()
    mwr, cpld, end = await trigger_and_judge(bench, 100, 101)
    valid, code, has_hdr, hdr = bench.log[end - 1]
    ok = check(dut, valid and code == ERR_MALFORMED and has_hdr and hdr == mwr,
               f"ERR_LOG holds the malformed MWr (valid {valid}, code {code}, header {hdr:#x})")
    ok = check(dut, bench.count_cycles(ERR_MALFORMED) == [102],
               f"malformed counted in cycle 102, seen {bench.count_cycles(ERR_MALFORMED)}") and ok
    ok = check(dut, bench.count_cycles(ERR_CPL_UNEXP) == [103],
               f"unexpected completion counted in cycle 103, seen {bench.count_cycles(ERR_CPL_UNEXP)}") and ok
    expected_status = (1 << ERR_MALFORMED) | (1 << ERR_CPL_UNEXP)
    ok = check(dut, bench.status[end - 1] == expected_status,
               f"ERR_STATUS {bench.status[end - 1]:#06x}, expected {expected_status:#06x}") and ok
    ok = check(dut, not (bench.status[103] >> ERR_CPL_UNEXP & 1) and bench.status[104] >> ERR_CPL_UNEXP & 1,
               "status bit 7 shows from the cycle after its report cycle 103") and ok
    ok = check(dut, bench.contained[101] and not bench.contained[100],
               "contained from the cycle after the trigger") and ok
    assert ok


@cocotb.test()
async def test_check_error_order_sweep(dut):
    """The judgement moves from 3 cycles before to 3 after the trigger, and the log follows."""
    bench = ContainBench(dut)
    await bench.start()
    ok = True
    base = 50
    for offset in range(-3, 4):
        trigger = base
        judge = base + offset
        mwr, cpld, end = await trigger_and_judge(bench, trigger, judge)
        first = expected_first([(trigger, ERR_MALFORMED, mwr), (judge, ERR_CPL_UNEXP, cpld)])
        valid, code, _, hdr = bench.log[end - 1]
        where = f"judged {offset:+d} cycles from the trigger"
        ok = check(dut, valid and code == first[1] and hdr == first[2],
                   f"{where}: ERR_LOG code {code}, expected {first[1]}") and ok
        cycles = [cycle for cycle in bench.count_cycles(ERR_CPL_UNEXP) if cycle >= base - 3]
        ok = check(dut, cycles == [judge + REPORT_LAG],
                   f"{where}: counted in cycles {cycles}, expected {judge + REPORT_LAG}") and ok

        # Reset between rounds, so that each starts with an empty log and status
        await bench.reset()
        bench.cycle = 0
        bench.schedule.clear()
        bench.counts.clear()
    assert ok


@cocotb.test()
async def test_check_error_at_status_clear(dut):
    """A W1C of bit 7 in the cycle of the judgement leaves the bit set."""
    bench = ContainBench(dut)
    await bench.start()
    _, _, end = await trigger_and_judge(bench, 60, 66, clear="status")
    assert check(dut, bench.status[end - 1] >> ERR_CPL_UNEXP & 1,
                 f"ERR_STATUS {bench.status[end - 1]:#06x} keeps bit 7")


@cocotb.test()
async def test_check_error_at_log_clear(dut):
    """A log clear in the cycle of the judgement logs the check-found error."""
    bench = ContainBench(dut)
    await bench.start()
    _, cpld, end = await trigger_and_judge(bench, 60, 66, clear="log")
    valid, code, has_hdr, hdr = bench.log[end - 1]
    assert check(dut, valid and code == ERR_CPL_UNEXP and has_hdr and hdr == cpld,
                 f"ERR_LOG valid {valid} code {code} holds the CplD's header {hdr == cpld}")
