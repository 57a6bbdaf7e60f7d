# Error status and interrupt tests

import json
import logging
import sys
from pathlib import Path

import cocotb
from cocotb_coverage.coverage import CoverPoint, coverage_db

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from odr_env import OdrEnv, seed_from_env  # noqa: E402

log = logging.getLogger("cocotb.odr.irq")

ERROR_CODES = 16
ERR_SW_TRIGGER = 13
ERR_LINK_DOWN = 14
ALL_CODES = (1 << ERROR_CODES) - 1
LOG_VALID = 1 << 31
MAX_LOGGED_ERRORS = 40

# The specification gives no latency for status or err_irq, so allow this many cycles
SETTLE_CYCLES = 8


@CoverPoint("irq.event", xf=lambda code, enabled: (code, enabled),
            bins=[(ERR_SW_TRIGGER, False), (ERR_SW_TRIGGER, True), (ERR_LINK_DOWN, False),
                  (ERR_LINK_DOWN, True)])
def sample_event(code, enabled):
    pass


@CoverPoint("irq.log_capture", xf=lambda code, held: (code, held),
            bins=[(ERR_SW_TRIGGER, False), (ERR_SW_TRIGGER, True), (ERR_LINK_DOWN, False),
                  (ERR_LINK_DOWN, True)])
def sample_log(code, held):
    pass


def report_coverage():
    bins = {}
    for name in sorted(coverage_db):
        if name.count(".") != 1 or not name.startswith("irq."):
            continue
        point = coverage_db[name]
        log.info("coverage %-16s %5.1f %%", name, point.cover_percentage)
        bins[name] = {repr(key): hits for key, hits in point.detailed_coverage.items()}
    Path("coverage.json").write_text(json.dumps(bins, indent=1))


class ErrorModel:
    """Expected ERR_STATUS, ERR_COUNT, ERR_LOG and interrupt state of every port."""

    def __init__(self, num_ports):
        self.num_ports = num_ports
        self.status = [0] * num_ports
        self.counts = [[0] * ERROR_CODES for _ in range(num_ports)]
        self.log_code = [None] * num_ports
        self.irq_enable = [0] * num_ports

    def event(self, port, code):
        held = self.log_code[port] is not None
        sample_event(code, bool(self.irq_enable[port] >> code & 1))
        sample_log(code, held)
        self.status[port] |= 1 << code
        self.counts[port][code] = (self.counts[port][code] + 1) & 0xFFFFFFFF
        if not held:
            self.log_code[port] = code

    def clear_status(self, port, mask):
        self.status[port] &= ~mask

    def clear_log(self, port):
        self.log_code[port] = None

    def log_word(self, port):
        code = self.log_code[port]
        return 0 if code is None else LOG_VALID | code

    @property
    def irq_status(self):
        return sum(1 << port for port in range(self.num_ports)
                   if self.status[port] & self.irq_enable[port])

    @property
    def irq(self):
        return int(self.irq_status != 0)


class IrqWatcher:
    """Check err_irq every cycle against the model, allowing SETTLE_CYCLES after a change."""

    def __init__(self, env, model):
        self.env = env
        self.model = model
        self.expected = 0
        self.since = 0
        self.high_cycles = 0
        self.errors = []
        env.cycle_listeners.append(self._sample)

    def update(self):
        level = self.model.irq
        if level != self.expected:
            self.expected = level
            self.since = self.env.cycle

    def _sample(self, cycle):
        if self.env.in_reset:
            return
        seen = int(self.env.dut.err_irq.value)
        self.high_cycles += seen
        if seen != self.expected and cycle - self.since > SETTLE_CYCLES:
            text = f"cycle {cycle}: err_irq {seen}, expected {self.expected}"
            if len(self.errors) < MAX_LOGGED_ERRORS:
                log.error(text)
            self.errors.append(text)

            # Restart the allowance so that one wrong level is reported once
            self.since = cycle


class IrqBench:
    def __init__(self, dut):
        self.dut = dut
        self.env = OdrEnv(dut, seed_from_env() + 31)
        self.ports = list(range(self.env.num_ports))
        self.model = ErrorModel(self.env.num_ports)
        self.watcher = IrqWatcher(self.env, self.model)
        self.failures = []
        self.steps = 0

    async def start(self):
        await self.env.start()

        # Clear whatever reset and link-up left behind
        for port in self.ports:
            await self.env.reg_write("ERR_STATUS", ALL_CODES, port)
            await self.env.reg_write("ERR_LOG", LOG_VALID, port)
            for code in range(ERROR_CODES):
                await self.env.reg_write(f"ERR_COUNT{code}", 0, port)
        log.info("links up on %d ports, error state cleared", len(self.ports))
        await self.check("start")

    async def trigger(self, port):
        await self.env.reg_write_fields("CONTAIN_CTRL", port, TRIGGER=1)
        self.model.event(port, ERR_SW_TRIGGER)
        self.watcher.update()

    def link_down(self, port):
        self.env.devices[port].take_link_down()
        self.model.event(port, ERR_LINK_DOWN)
        self.watcher.update()

    async def link_up(self, port):
        await self.env.bring_links_up([port])

    async def clear_status(self, port, mask):
        await self.env.reg_write("ERR_STATUS", mask, port)
        self.model.clear_status(port, mask)
        self.watcher.update()

    async def clear_log(self, port):
        await self.env.reg_write("ERR_LOG", LOG_VALID, port)
        self.model.clear_log(port)

    async def enable(self, port, mask):
        await self.env.reg_write("ERR_IRQ_EN", mask, port)
        self.model.irq_enable[port] = mask
        self.watcher.update()

    async def check(self, step):
        """Compare every port's error registers, ODR_IRQ_STATUS and err_irq with the model."""
        self.steps += 1
        await self.env.wait_cycles(SETTLE_CYCLES)
        before = len(self.failures)

        def compare(what, seen, expected):
            if seen != expected:
                self.failures.append(f"{step}: {what} read {seen:#x}, expected {expected:#x}")

        for port in self.ports:
            model = self.model
            compare(f"port {port} ERR_STATUS", await self.env.reg_read("ERR_STATUS", port),
                    model.status[port])
            compare(f"port {port} ERR_IRQ_EN", await self.env.reg_read("ERR_IRQ_EN", port),
                    model.irq_enable[port])
            compare(f"port {port} ERR_LOG", await self.env.reg_read("ERR_LOG", port),
                    model.log_word(port))
            for code in range(ERROR_CODES):
                compare(f"port {port} ERR_COUNT{code}",
                        await self.env.reg_read(f"ERR_COUNT{code}", port), model.counts[port][code])
        compare("ODR_IRQ_STATUS", await self.env.reg_read("IRQ_STATUS"), self.model.irq_status)
        compare("err_irq", int(self.dut.err_irq.value), self.model.irq)

        for text in self.failures[before:]:
            log.error(text)
        log.info("step %d, %s: ERR_STATUS %s, ODR_IRQ_STATUS %#x, err_irq %d, %s", self.steps, step,
                 " ".join(f"{status:#06x}" for status in self.model.status), self.model.irq_status,
                 self.model.irq, "as modelled" if len(self.failures) == before else "mismatch")

    def finish(self):
        report_coverage()
        failures = self.failures + self.watcher.errors
        log.info("%d steps checked, err_irq high for %d cycles, %d failures", self.steps,
                 self.watcher.high_cycles, len(failures))
        assert not failures, f"{len(failures)} failures, first: {failures[0]}"


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_error_interrupt(dut):
    """Software trigger and link down on each port: status, counters, log and err_irq."""
    bench = IrqBench(dut)
    await bench.start()
    trigger_bit = 1 << ERR_SW_TRIGGER
    link_bit = 1 << ERR_LINK_DOWN

    for port in bench.ports:
        log.info("port %d: software trigger with ERR_IRQ_EN clear", port)
        await bench.trigger(port)
        await bench.check(f"port {port} trigger, interrupt disabled")

        await bench.enable(port, trigger_bit)
        await bench.check(f"port {port} bit 13 enabled while set")

        await bench.trigger(port)
        await bench.check(f"port {port} second trigger, log held")

        await bench.clear_status(port, trigger_bit)
        await bench.check(f"port {port} bit 13 cleared")

        log.info("port %d: link down with only bit 13 enabled", port)
        bench.link_down(port)
        await bench.check(f"port {port} link down, interrupt disabled")

        await bench.enable(port, trigger_bit | link_bit)
        await bench.check(f"port {port} bit 14 enabled while set")

        await bench.link_up(port)
        await bench.clear_status(port, link_bit)
        await bench.check(f"port {port} link up, bit 14 cleared")

        log.info("port %d: log cleared, then link down with the interrupt enabled", port)
        await bench.clear_log(port)
        await bench.check(f"port {port} log cleared")

        bench.link_down(port)
        await bench.check(f"port {port} link down, interrupt enabled")

        await bench.link_up(port)
        await bench.clear_status(port, link_bit)
        await bench.check(f"port {port} link up again, bit 14 cleared")

        await bench.trigger(port)
        await bench.check(f"port {port} trigger, interrupt enabled")

        await bench.clear_status(port, trigger_bit)
        await bench.enable(port, 0)
        await bench.check(f"port {port} bit 13 cleared, interrupt disabled")
    bench.finish()


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_error_interrupt_ports(dut):
    """err_irq stays high while any port has an enabled status bit set."""
    bench = IrqBench(dut)
    await bench.start()
    trigger_bit = 1 << ERR_SW_TRIGGER

    log.info("trigger every port with bit 13 enabled")
    for port in bench.ports:
        await bench.enable(port, trigger_bit)
        await bench.trigger(port)
        await bench.check(f"port {port} triggered")

    log.info("clear the ports one at a time")
    for port in bench.ports:
        await bench.clear_status(port, trigger_bit)
        await bench.check(f"port {port} bit 13 cleared")

    log.info("drop the interrupt by ERR_IRQ_EN with the status still set")
    for port in bench.ports:
        await bench.trigger(port)
        await bench.check(f"port {port} triggered again")
    for port in bench.ports:
        await bench.enable(port, 0)
        await bench.check(f"port {port} ERR_IRQ_EN cleared")

    for port in bench.ports:
        await bench.enable(port, trigger_bit)
    await bench.check("every port enabled again")
    for port in bench.ports:
        await bench.clear_status(port, ALL_CODES)
    await bench.check("every status cleared")
    bench.finish()
