# Write response order tests

import logging
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import SimTimeoutError, with_timeout

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from odr_device import Answer  # noqa: E402
from odr_env import OdrEnv, seed_from_env  # noqa: E402
from odr_model import OKAY, SLVERR, ReadModel  # noqa: E402
from odr_regmap import RegMap  # noqa: E402

log = logging.getLogger("cocotb.odr.bresp")

WINDOW_LOG2 = 24
TIMEOUT_US = 300
CONFIG_BASE = 0x7000_0000

REGS = RegMap()
ERR_CPL_TIMEOUT = REGS.const("ERR_CODE_CPL_TIMEOUT")
ERR_CPL_UNEXP = REGS.const("ERR_CODE_CPL_UNEXP")

# Completion timeout of 8 ticks of 8 cycles, reported up to 1 tick and 66 cycles late
TICK_CYCLES = 8
CPL_TIMEOUT_US = 8
TIMEOUT_SLACK = TICK_CYCLES + 66

# Cycles from the failure of a request to its B handshake with BREADY high, a testbench bound
B_PATH_CYCLES = 16


def axi_base(port):
    return 0x4000_0000 + (port << WINDOW_LOG2)


def pcie_base(port):
    return 0x9000_0000 + (port << WINDOW_LOG2)


def config_base(port):
    return CONFIG_BASE + (port << 20)


def ecam_offset(device, function, register):
    return device << 15 | function << 12 | register << 2


class Bench:
    """One port with memory and configuration windows, every B and CfgWr0 recorded with its cycle."""

    def __init__(self, dut):
        self.dut = dut
        self.env = OdrEnv(dut, seed_from_env())
        self.rng = self.env.rng
        self.reads = None
        self.rx = None
        self.plan = []
        self.b_seen = []
        self.cfg_requests = []

    async def start(self, port=0):
        env = self.env
        await env.start()
        self.rx = env.attach_rx_drivers(gap=0.1)
        self.reads = ReadModel(env.model, env.devices).attach(env)
        await env.setup_port(port)
        await env.setup_memory_window(port, axi_base(port), pcie_base(port), WINDOW_LOG2)
        await env.setup_config_window(port, config_base(port))
        await env.set_hold(port, 32)
        device = env.devices[port]
        device.rcb_bytes = 64
        device.completer_id = env.model.settings[port].sec_bus << 8
        device.attach_completer(self.rx[port])
        device.cpl_delay = (4, 40)
        device.plan = lambda request: self.plan.pop(0) if self.plan else None
        device.np_listeners.append(lambda port, record: self.cfg_requests.append(record))
        env.monitor.b_listeners.append(lambda cycle, bid, bresp: self.b_seen.append((cycle, bid, bresp)))
        env.set_tx_ready(1.0)
        await env.reg_write("TICK_PRESCALE", TICK_CYCLES)
        await env.reg_write("CPL_TIMEOUT", CPL_TIMEOUT_US)

    async def status(self, port=0):
        value = await self.env.reg_read("ERR_STATUS", port)
        if value:
            await self.env.reg_write("ERR_STATUS", value, port)
        return value

    async def contain_status(self, port=0):
        return await self.env.reg_read_fields("CONTAIN_STATUS", port)

    def config_write(self, function, register, awid, port=0):
        address = config_base(port) + ecam_offset(0, function, register)
        return self.env.host_write_nowait(address, self.rng.randbytes(4), awid=awid, size=2)

    def memory_write(self, offset, awid, port=0):
        address = axi_base(port) + offset
        return self.env.host_write_nowait(address, self.rng.randbytes(16), awid=awid, size=4)

    def b_cycle(self, awid, index):
        """Cycle of the index-th B of an ID among those recorded."""
        cycles = [cycle for cycle, bid, _ in self.b_seen if bid == awid]
        return cycles[index] if index < len(cycles) else None

    async def wait_requests(self, count, cycles=2000):
        waited = 0
        while len(self.cfg_requests) < count and waited < cycles:
            await self.env.wait_cycles(1)
            waited += 1
        assert len(self.cfg_requests) >= count, \
            f"{len(self.cfg_requests)} non-posted requests at the device, expected {count} within {cycles} cycles"

    async def finish(self):
        env = self.env
        await env.wait_host()
        await env.drain(20000)
        for _ in range(400):
            if all(device.completions_idle() for device in env.devices) and self.reads.idle():
                break
            await env.wait_cycles(10)
        self.reads.final_check()
        env.model.errors.extend(self.reads.errors)
        env.finish()


# Completion timeout of a configuration write
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_config_write_no_completion(dut):
    bench = Bench(dut)
    await bench.start()
    env = bench.env
    device = env.devices[0]
    nominal = CPL_TIMEOUT_US * TICK_CYCLES
    log.info("completion timeout of %d ticks of %d cycles", CPL_TIMEOUT_US, TICK_CYCLES)

    for all_ones in (False, True):
        await env.set_error_mode(all_ones)
        error = OKAY if all_ones else SLVERR
        await bench.status()
        bench.cfg_requests.clear()
        bench.b_seen.clear()

        # Drop the CfgWr0 at the device, and queue a write of the same ID and one of another ID behind it
        bench.plan.append(Answer(drop_all=True))
        config = bench.config_write(function=5, register=0x346, awid=3)
        await bench.wait_requests(1)
        request = bench.cfg_requests[0]
        sent = request.end_cycle
        same = bench.memory_write(0x100, awid=3)
        other = bench.memory_write(0x200, awid=4)

        config_b = await with_timeout(config, 20, "us")
        same_b = await with_timeout(same, 20, "us")
        other_b = await with_timeout(other, 20, "us")
        status = await bench.status()

        config_at = bench.b_cycle(3, 0)
        same_at = bench.b_cycle(3, 1)
        other_at = bench.b_cycle(4, 0)
        log.info("all-ones %s: CfgWr0 sent at cycle %d, B %s at %d (%d cycles later), same ID B at %s, other ID B "
                 "at %s, ERR_STATUS %#06x", all_ones, sent, config_b.resp, config_at, config_at - sent, same_at,
                 other_at, status)
        assert request.tlp.fmt_type.name == "CFG_WRITE_0", f"request {request.tlp!r}, expected a CfgWr0"
        assert config_b.resp == error, f"CfgWr0 without a completion answered {config_b.resp}, expected {error}"
        assert status >> ERR_CPL_TIMEOUT & 1, f"ERR_STATUS {status:#06x} without the completion timeout"
        assert not status >> ERR_CPL_UNEXP & 1, f"ERR_STATUS {status:#06x} with an unexpected completion"
        assert config_at >= sent + nominal, \
            f"B {config_at - sent} cycles after the CfgWr0, before the timeout of {nominal} cycles"
        assert config_at <= sent + nominal + TIMEOUT_SLACK + B_PATH_CYCLES, \
            f"B {config_at - sent} cycles after the CfgWr0, past the timeout bound"
        assert same_b.resp == OKAY and other_b.resp == OKAY, f"memory writes answered {same_b.resp} {other_b.resp}"
        assert same_at > config_at, f"B of the later write of ID 3 at {same_at}, ahead of the configuration write"
        log.info("all-ones %s: write of ID 4 answered %d cycles before the configuration write", all_ones,
                 config_at - other_at)
        device.forget_outstanding()

    # Answer the next configuration write normally
    await env.set_error_mode(False)
    bench.cfg_requests.clear()
    response = await with_timeout(bench.config_write(function=5, register=0x346, awid=3), 20, "us")
    assert response.resp == OKAY, f"configuration write after the timeouts answered {response.resp}"
    await bench.finish()


# Configuration writes owed across containment and release
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_config_write_slot_reuse(dut):
    bench = Bench(dut)
    await bench.start()
    env = bench.env
    device = env.devices[0]
    await env.reg_write("CPL_TIMEOUT", 50000)

    # Fill every response slot of ID 5 and two of ID 9 with configuration writes whose completions are held
    device.withhold_completions = True
    held = [bench.config_write(function=1, register=0x10 + index, awid=5) for index in range(4)]
    held += [bench.config_write(function=2, register=0x20 + index, awid=9) for index in range(2)]
    await bench.wait_requests(len(held))
    log.info("cycle %d: %d CfgWr0 at the device with their completions held", env.cycle, len(held))

    # Contain the port, so that every owed write fails
    await env.reg_write_fields("CONTAIN_CTRL", 0, TRIGGER=1)
    env.model.contain(0)
    bench.reads.contain(0, env.cycle)
    for index, task in enumerate(held):
        response = await with_timeout(task, 20, "us")
        assert response.resp == SLVERR, f"held configuration write {index} answered {response.resp} in containment"
    log.info("cycle %d: every held write answered with SLVERR", env.cycle)

    # Release, after the tracker has ended every request
    start = env.cycle
    while not (await bench.contain_status())["DRAINED"]:
        assert env.cycle - start < 4000, "DRAINED not set within 4000 cycles"
    await env.reg_write_fields("CONTAIN_CTRL", 0, ARM=1)
    await env.reg_write_fields("CONTAIN_CTRL", 0, RELEASE=1)
    await env.wait_cycles(4)
    status = await bench.contain_status()
    assert not status["CONTAINED"], f"port still contained after ARM and RELEASE: {status}"
    env.model.release(0)
    bench.reads.release(0)
    device.forget_outstanding()
    await bench.status()
    log.info("cycle %d: port released", env.cycle)

    # Reuse the slots of ID 5 while the stale completions are still held at the device
    # The youngest fresh write is completed first, so that a report routed to the wrong slot frees
    # the oldest one early.
    bench.cfg_requests.clear()
    bench.b_seen.clear()
    bench.plan.extend(Answer(delay=delay) for delay in (400, 300, 200, 20))
    fresh = [bench.config_write(function=3, register=0x30 + index, awid=5) for index in range(4)]
    fresh.append(bench.memory_write(0x400, awid=9))
    await bench.wait_requests(4)
    requests = device.requests[-4:]
    await env.wait_cycles(50)
    early = [entry for entry in bench.b_seen if entry[1] == 5]
    assert not early, f"B of ID 5 at cycle {early[0][0]} before any completion was released"

    # Send the stale completions first, then the fresh ones
    device.release_completions()
    responses = [await with_timeout(task, 20, "us") for task in fresh]
    status = await bench.status()
    sent = [request.sent_cycles[-1] if request.sent_cycles else None for request in requests]
    cycles = [cycle for cycle, bid, _ in bench.b_seen if bid == 5]
    log.info("cycle %d: fresh writes answered %s at cycles %s, completions sent at %s, ERR_STATUS %#06x", env.cycle,
             [int(item.resp) for item in responses], cycles, sent, status)
    assert all(item.resp == OKAY for item in responses), f"fresh writes answered {[item.resp for item in responses]}"
    assert status >> ERR_CPL_UNEXP & 1, f"ERR_STATUS {status:#06x}: the stale completions were not unexpected"
    assert None not in sent and sent == sorted(sent, reverse=True), f"completions sent at {sent}, youngest first"
    assert len(cycles) == 4 and cycles == sorted(cycles), f"B cycles of ID 5 {cycles}"
    assert cycles[0] > sent[0], f"first B of ID 5 at cycle {cycles[0]}, before its completion at {sent[0]}"
    await bench.finish()


# DRAINED while a configuration write of the port still owes its W beat
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_drained_with_write_owed(dut):
    bench = Bench(dut)
    await bench.start()
    env = bench.env
    channel = env.host.write_if.w_channel

    # Hold the W beat, so that the write stays outstanding on the host interface after its decode
    channel.pause = True
    aw_before = env.monitor.aw_count
    task = bench.config_write(function=4, register=0x44, awid=6)
    start = env.cycle
    while env.monitor.aw_count == aw_before:
        assert env.cycle - start < 200, "AW of the configuration write not accepted within 200 cycles"
        await env.wait_cycles(1)
    await env.wait_cycles(10)

    # Contain the port and read DRAINED while the write is owed
    await env.reg_write_fields("CONTAIN_CTRL", 0, TRIGGER=1)
    env.model.contain(0)
    bench.reads.contain(0, env.cycle)
    await env.wait_cycles(200)
    owed = await bench.contain_status()
    log.info("cycle %d: CONTAIN_STATUS with the W beat held %s", env.cycle, owed)

    # Send the beat, then drain and release as usual
    channel.pause = False
    response = await with_timeout(task, 20, "us")
    log.info("cycle %d: configuration write answered %s", env.cycle, response.resp)
    start = env.cycle
    while not (await bench.contain_status())["DRAINED"]:
        assert env.cycle - start < 4000, "DRAINED not set within 4000 cycles of the last B"
    await env.reg_write_fields("CONTAIN_CTRL", 0, ARM=1)
    await env.reg_write_fields("CONTAIN_CTRL", 0, RELEASE=1)
    await env.wait_cycles(4)
    released = await bench.contain_status()
    env.model.release(0)
    bench.reads.release(0)
    await bench.status()
    await bench.finish()

    assert response.resp == SLVERR, f"configuration write owed across the trigger answered {response.resp}"
    assert not released["CONTAINED"], f"port still contained after ARM and RELEASE: {released}"
    assert owed["CONTAINED"] and not owed["DRAINED"], \
        f"CONTAIN_STATUS {owed} while a host write of the port is outstanding, expected DRAINED clear"


# Release in the cycles around a configuration write's request
@cocotb.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
async def test_release_meets_config_write(dut):
    bench = Bench(dut)
    await bench.start()
    env = bench.env
    channel = env.host.write_if.w_channel
    outcomes = {}

    # Sweep the W beat from 8 cycles ahead of the RELEASE write to 7 cycles after its start
    for awid, lead in enumerate(range(-8, 8)):
        channel.pause = True
        aw_before = env.monitor.aw_count
        task = bench.config_write(function=6, register=0x60 + awid, awid=awid)
        while env.monitor.aw_count == aw_before:
            await env.wait_cycles(1)
        await env.wait_cycles(10)
        await env.reg_write_fields("CONTAIN_CTRL", 0, TRIGGER=1)
        env.model.contain(0)
        bench.reads.contain(0, env.cycle)
        await env.wait_cycles(40)
        drained = (await bench.contain_status())["DRAINED"]
        await env.reg_write_fields("CONTAIN_CTRL", 0, ARM=1)

        # Start the RELEASE write and the W beat in the chosen order
        if lead < 0:
            channel.pause = False
            await env.wait_cycles(-lead)
            release = cocotb.start_soon(env.reg_write_fields("CONTAIN_CTRL", 0, RELEASE=1))
        else:
            release = cocotb.start_soon(env.reg_write_fields("CONTAIN_CTRL", 0, RELEASE=1))
            await env.wait_cycles(lead)
            channel.pause = False
        await release
        try:
            response = await with_timeout(task, 4, "us")
            outcomes[lead] = int(response.resp)
        except SimTimeoutError:
            outcomes[lead] = None

        # Release the port if the write kept it contained
        start = env.cycle
        while (await bench.contain_status())["CONTAINED"] and env.cycle - start < 4000:
            if (await bench.contain_status())["DRAINED"]:
                await env.reg_write_fields("CONTAIN_CTRL", 0, ARM=1)
                await env.reg_write_fields("CONTAIN_CTRL", 0, RELEASE=1)
                await env.wait_cycles(4)
        env.model.release(0)
        bench.reads.release(0)
        env.devices[0].forget_outstanding()
        await bench.status()
        log.info("W beat %+d cycles from the RELEASE write, DRAINED %d before it: B %s", lead, drained,
                 outcomes[lead])

    lost = [lead for lead, response in outcomes.items() if response is None]
    wrong = {lead: response for lead, response in outcomes.items() if response not in (None, OKAY, SLVERR)}
    assert not lost, f"no B within 4 us for the W beat at {lost} cycles from the RELEASE write"
    assert not wrong, f"configuration writes answered {wrong}"
    await bench.finish()
