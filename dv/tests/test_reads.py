# Host read and configuration tests

import logging
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, Combine
from cocotbext.axi import AxiBurstType

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from odr_device import Answer  # noqa: E402
from odr_env import OdrEnv, seed_from_env  # noqa: E402
from odr_model import DECERR, OKAY, SLVERR, ReadModel  # noqa: E402
from odr_regmap import RegMap  # noqa: E402

log = logging.getLogger("cocotb.odr.reads")

WINDOW_LOG2 = 24
TIMEOUT_US = 300
BARRIER_CACHE = 0b0010
CONFIG_BASE = 0x7000_0000
DOORBELL_OFFSET = 0x8000
TAGS = 64

REGS = RegMap()
ERR_CPL_TIMEOUT = REGS.const("ERR_CODE_CPL_TIMEOUT")
ERR_CPL_UNEXP = REGS.const("ERR_CODE_CPL_UNEXP")
ERR_POISONED = REGS.const("ERR_CODE_POISONED")
ERR_CPL_UR = REGS.const("ERR_CODE_CPL_UR")
ERR_CPL_CA = REGS.const("ERR_CODE_CPL_CA")
ERR_CPL_CRS = REGS.const("ERR_CODE_CPL_CRS")


def axi_base(port):
    return 0x4000_0000 + (port << WINDOW_LOG2)


def pcie_base(port, high=False):
    return (0x20_0000_0000 if high else 0x9000_0000) + (port << WINDOW_LOG2)


def config_base(port):
    return CONFIG_BASE + (port << 20)


def ecam_offset(device, function, register):
    return device << 15 | function << 12 | register << 2


class ReadBench:
    def __init__(self, dut, seed_offset=0):
        self.dut = dut
        self.env = OdrEnv(dut, seed_from_env() + seed_offset)
        self.rng = self.env.rng
        self.reads = None
        self.rx = None

    async def start(self, ports=(0,), rcb128=0, mps=0, combine=True, hold=256, tx_ready=1.0, high=False,
                    cpl_delay=(4, 40), all_ones=False):
        env = self.env
        await env.start()
        self.rx = env.attach_rx_drivers(gap=0.1)
        self.reads = ReadModel(env.model, env.devices).attach(env)
        for port in ports:
            await self.setup(port, rcb128=rcb128, mps=mps)
            await env.setup_memory_window(port, axi_base(port), pcie_base(port, high), WINDOW_LOG2, combine=combine)
            await env.setup_config_window(port, config_base(port))
            await env.set_hold(port, hold)
            device = env.devices[port]
            device.attach_completer(self.rx[port])
            device.cpl_delay = cpl_delay
        await env.set_error_mode(all_ones)
        env.set_tx_ready(tx_ready, stall_length=4)
        log.info("ports %s configured: RCB %d MPS %d hold %d", list(ports), 128 if rcb128 else 64, 128 << mps, hold)
        return self

    async def setup(self, port, rcb128=0, mps=0):
        await self.env.setup_port(port, mps=mps, rcb128=rcb128)
        device = self.env.devices[port]
        device.rcb_bytes = 128 if rcb128 else 64
        device.completer_id = (self.env.model.settings[port].sec_bus << 8)

    def preload(self, port, offset, length):
        data = self.rng.randbytes(length)
        base = pcie_base(port) + offset
        for index, value in enumerate(data):
            self.env.devices[port].memory[base + index] = value
        return data

    def read(self, address, length, arid=0, size=None, burst=AxiBurstType.INCR):
        return cocotb.start_soon(self.env.host.read(address, length, arid=arid, size=size, burst=burst))

    async def status(self, port, clear=True):
        value = await self.env.reg_read("ERR_STATUS", port)
        if clear and value:
            await self.env.reg_write("ERR_STATUS", value, port)
        return value

    async def finish(self, drain_cycles=40000, allow_errors=False):
        env = self.env
        await env.wait_host()
        await env.drain(drain_cycles)
        for _ in range(400):
            if all(device.completions_idle() for device in env.devices) and self.reads.idle():
                break
            await ClockCycles(self.dut.clk, 10)
        self.reads.final_check()
        env.model.errors.extend(self.reads.errors)
        stats = self.reads.stats
        log.info("%d reads, %d segments, %d configuration reads, %d R beats, %d error beats", stats["reads"],
                 stats["segments"], stats["config"], stats["beats"], stats["errors"])
        for device in env.devices:
            if device.requests:
                log.info("port %d: %d requests answered with %d completions", device.port, len(device.requests),
                         device.cpl_sent)
        env.finish()


def random_read(rng, port, span=0x4000, max_bytes=1024):
    size = rng.choice(range(6))
    offset = rng.randrange(span)
    length = rng.randint(1, max_bytes)

    # Keep the burst inside its 4 KB page and at most 256 beats
    room = 0x1000 - (offset & 0xFFF)
    length = max(1, min(length, room, 256 << size))
    return dict(address=axi_base(port) + offset, length=length, size=size, arid=rng.randrange(16))


# Directed shapes
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_read_shapes(dut):
    bench = ReadBench(dut)
    await bench.start(cpl_delay=(2, 20))
    rng = bench.rng
    bench.preload(0, 0, 0x4000)

    for rcb128 in (0, 1):
        await bench.setup(0, rcb128=rcb128, mps=1)
        log.info("RCB %d bytes: every size, length and alignment", 128 if rcb128 else 64)
        cases = []
        for size in range(6):
            for offset in (0, 1, 3, 4, 31, 60, 63, 64, 127, 250, 255):
                for length in (1, 2, 4, 7, 32, 33, 64, 100, 256, 257, 500):
                    address = axi_base(0) + 0x1000 * rng.randrange(4) + offset
                    length = min(length, 256 << size, 0x1000 - (address & 0xFFF))
                    cases.append((address, length, size))
        rng.shuffle(cases)
        for start in range(0, len(cases), 8):
            tasks = [bench.read(address, length, arid=index % 16, size=size)
                     for index, (address, length, size) in enumerate(cases[start:start + 8])]
            await Combine(*tasks)
            for task in tasks:
                assert task.result().resp == OKAY, f"read answered {task.result().resp}"
        log.info("RCB %d bytes: %d reads done", 128 if rcb128 else 64, len(cases))

    # Cross 256-byte segments inside one long burst
    for offset in (0xF0, 0x1FC, 0x3FF):
        await bench.read(axi_base(0) + offset, 0x300, arid=3)
    await bench.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_read_out_of_order(dut):
    bench = ReadBench(dut)
    await bench.start(rcb128=0, cpl_delay=(0, 200))
    device = bench.env.devices[0]
    device.reorder = True
    device.split = 0.7
    bench.preload(0, 0, 0x4000)
    rng = bench.rng

    # Issue many reads of different IDs at once so that completions of several tags interleave
    for round_number in range(6):
        tasks = [bench.read(**random_read(rng, 0)) for _ in range(24)]
        await Combine(*tasks)
        log.info("round %d: %d reads, %d completions so far", round_number, len(tasks), device.cpl_sent)
    await bench.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_read_order_per_id(dut):
    bench = ReadBench(dut)
    await bench.start(ports=(0, 1))
    for port in (0, 1):
        bench.preload(port, 0, 0x2000)
    slow, fast = bench.env.devices[:2]
    slow.cpl_delay = (300, 400)
    fast.cpl_delay = (0, 4)
    rng = bench.rng

    # Alternate one ID between a slow and a fast port, so that the later reads must wait for the earlier
    for round_number in range(4):
        tasks = []
        for index in range(12):
            port = index % 2
            tasks.append(bench.read(axi_base(port) + rng.randrange(0x1000), rng.randint(1, 512),
                                    arid=round_number % 2, size=rng.choice((2, 5))))
            tasks.append(bench.read(axi_base(1) + rng.randrange(0x1000), rng.randint(1, 64), arid=5 + index % 3))
        await Combine(*tasks)
        log.info("round %d: %d reads over two ports", round_number, len(tasks))
    await bench.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_read_after_held_write(dut):
    bench = ReadBench(dut)
    await bench.start(hold=60000)
    env = bench.env
    device = env.devices[0]
    bench.preload(0, 0, 0x1000)
    order = []
    device.listeners.append(lambda port, record: order.append((record.cycle, record.tlp.fmt_type.name)))

    # Hold a write for combining, then read another line of the same port after its B
    for offset, read_offset in ((0x200, 0x400), (0x600, 0x600)):
        order.clear()
        await env.host_write(axi_base(0) + offset, bench.rng.randbytes(8))
        await ClockCycles(dut.clk, 100)
        assert not order, f"the held write left before the read: {order}"
        response = await env.host.read(axi_base(0) + read_offset, 16)
        log.info("write at %#x, read at %#x: device saw %s", offset, read_offset, order)
        kinds = [kind for _, kind in order]
        assert response.resp == OKAY, f"read answered {response.resp}"
        assert kinds[:1] == ["MEM_WRITE"], f"device order {kinds}, expected the held MWr ahead of the MRd"
    await bench.finish()


# Configuration accesses
async def config_read(bench, port, function, register, width, lane):
    address = config_base(port) + ecam_offset(0, function, register) + lane
    return await bench.env.host.read(address, width, size=width.bit_length() - 1)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_config_read_0x10(dut):
    bench = ReadBench(dut)
    await bench.start()
    device = bench.env.devices[0]
    bus = bench.env.model.settings[0].sec_bus
    device.config_space[(bus, 0, 0, 4)] = 0xFEDC_B000
    response = await bench.env.host.read(config_base(0) + 0x10, 4, size=2)
    log.info("CfgRd0 at 0x10 returned %s with %s", response.data.hex(), response.resp)
    assert response.resp == OKAY, f"CfgRd0 at 0x10 answered {response.resp}"
    assert response.data == (0xFEDC_B000).to_bytes(4, "little"), f"CfgRd0 at 0x10 returned {response.data.hex()}"
    await bench.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_config_accesses(dut):
    bench = ReadBench(dut)
    await bench.start()
    env = bench.env
    rng = bench.rng
    device = env.devices[0]

    # Read 1, 2 and 4 bytes at every legal lane
    for register in (0, 1, 4, 0x10, 0x3FF):
        for width, lanes in ((1, range(4)), (2, (0, 2)), (4, (0,))):
            for lane in lanes:
                function = rng.randrange(8)
                await config_read(bench, 0, function, register, width, lane)
    log.info("configuration reads of 1, 2 and 4 bytes done")

    # Write at offset 0x10 and at other non-zero offsets, then read back
    for register in (4, 1, 0x21, 0x3FF):
        for strobes in (0xF, 0x1, 0x6, 0xC, 0x8):
            function = rng.randrange(8)
            address = config_base(0) + ecam_offset(0, function, register)
            data = rng.randbytes(4)
            response = await env.host_write(address, data, size=2, strobes=[strobes << (address % 32)])
            assert response.resp == OKAY, f"CfgWr0 register {register:#x} answered {response.resp}"
            readback = await env.host.read(address, 4, size=2)
            bus = env.model.settings[0].sec_bus
            stored = device.config_space[(bus, 0, function, register)].to_bytes(4, "little")
            assert readback.data == stored, f"register {register:#x} read back {readback.data.hex()}, " \
                                            f"device holds {stored.hex()}"
    log.info("configuration writes at offsets 0x4, 0x10, 0x84 and 0xffc read back")

    # Answer device numbers other than 0 and illegal shapes locally, in both error modes
    for all_ones in (False, True):
        await env.set_error_mode(all_ones)
        before = len(device.requests)
        address = config_base(0) + ecam_offset(5, 1, 4)
        response = await env.host.read(address, 4, size=2)
        write = await env.host_write(address, rng.randbytes(4), size=2)
        wide = await env.host.read(config_base(0) + ecam_offset(0, 0, 6), 8, size=3)
        burst = await env.host.read(config_base(0) + ecam_offset(0, 0, 6), 64, size=2)
        straddle = await env.host.read(config_base(0) + ecam_offset(0, 0, 6) + 3, 2, size=1)
        expected = OKAY if all_ones else SLVERR
        for name, item in (("device 5 read", response), ("device 5 write", write), ("8-byte read", wide),
                           ("burst read", burst), ("straddling read", straddle)):
            assert item.resp == expected, f"{name} answered {item.resp}, expected {expected}"
        await ClockCycles(dut.clk, 100)
        assert len(device.requests) == before, f"{len(device.requests) - before} local accesses were forwarded"
        log.info("error mode all-ones %s: device 5 and illegal shapes answered locally", all_ones)
    await env.set_error_mode(False)
    await bench.finish()


# Error completions
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_read_errors(dut):
    bench = ReadBench(dut)
    await bench.start()
    env = bench.env
    device = env.devices[0]
    bench.preload(0, 0, 0x1000)
    plan = {}
    device.plan = lambda request: plan.pop("next", None)

    cases = (("UR", Answer(status="UR"), ERR_CPL_UR), ("CA", Answer(status="CA"), ERR_CPL_CA),
             ("poisoned", Answer(poison={0}), ERR_POISONED))
    for all_ones in (False, True):
        await env.set_error_mode(all_ones)
        for name, answer, code in cases:
            plan["next"] = answer
            response = await env.host.read(axi_base(0) + 0x100, 64)
            status = await bench.status(0)
            log.info("%s completion, all-ones %s: %s, ERR_STATUS %#06x", name, all_ones, response.resp, status)
            assert status >> code & 1, f"{name} completion left ERR_STATUS bit {code} clear ({status:#06x})"
        plan["next"] = Answer(status="CRS")
        await env.host.read(config_base(0) + ecam_offset(0, 0, 0), 4, size=2)
        status = await bench.status(0)
        assert status >> ERR_CPL_CRS & 1, f"CRS completion left ERR_STATUS bit {ERR_CPL_CRS} clear ({status:#06x})"

    # Answer decode misses with DECERR and FIXED or WRAP bursts with the error response
    await env.set_error_mode(False)
    miss = await env.host.read(0x10_0000_0000, 64)
    assert miss.resp == DECERR, f"decode miss answered {miss.resp}"
    fixed = await env.host.read(axi_base(0), 16, burst=AxiBurstType.FIXED, size=2)
    wrap = await env.host.read(axi_base(0), 64, burst=AxiBurstType.WRAP, size=4)
    assert fixed.resp == SLVERR and wrap.resp == SLVERR, f"FIXED {fixed.resp}, WRAP {wrap.resp}"
    await bench.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_poison_second_of_three(dut):
    bench = ReadBench(dut)
    await bench.start(rcb128=0, mps=1)
    env = bench.env
    device = env.devices[0]
    bench.preload(0, 0, 0x1000)
    plan = []
    device.plan = lambda request: plan.pop(0) if plan else None

    # Split 192 bytes at the 64-byte RCB into three completions, and poison the middle one
    for all_ones in (False, True):
        await env.set_error_mode(all_ones)
        plan.append(Answer(poison={1}, gaps=[0, 20, 20]))
        response = await env.host.read(axi_base(0) + 0x40, 192)
        request = device.requests[-1]
        assert len(request.completions) == 3, f"{len(request.completions)} completions, expected 3"
        status = await bench.status(0)
        log.info("poisoned middle completion, all-ones %s: %s, ERR_STATUS %#06x", all_ones, response.resp, status)
        assert status >> ERR_POISONED & 1, f"ERR_STATUS bit {ERR_POISONED} clear ({status:#06x})"

        # Check that a clean read of the same bytes follows
        again = await env.host.read(axi_base(0) + 0x40, 192)
        assert again.resp == OKAY, f"read after the poisoned one answered {again.resp}"
    await bench.finish()


# Completion timeout
async def short_timeout(env, microseconds, prescale):
    await env.reg_write("TICK_PRESCALE", prescale)
    await env.reg_write("CPL_TIMEOUT", microseconds)


@cocotb.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
async def test_timeout_boundary(dut):
    bench = ReadBench(dut)
    await bench.start()
    env = bench.env
    device = env.devices[0]
    bench.preload(0, 0, 0x1000)
    prescale, microseconds = 8, 8
    nominal = prescale * microseconds
    await short_timeout(env, microseconds, prescale)
    plan = []
    device.plan = lambda request: plan.pop(0) if plan else None
    log.info("completion timeout of %d ticks of %d cycles, nominal %d cycles", microseconds, prescale, nominal)

    # Sweep the delay of the final and of a non-final completion across the timeout
    outcomes = {}
    for final in (True, False):
        for delay in range(nominal - 3 * prescale, nominal + 3 * prescale):
            if final:
                plan.append(Answer(delay=delay, late=True))
                response = await env.host.read(axi_base(0) + 0x80, 32)
            else:
                plan.append(Answer(delay=delay, gaps=[0, 4 * nominal], late=True))
                response = await env.host.read(axi_base(0) + 0x3C, 72)
            await ClockCycles(dut.clk, 8 * nominal)
            status = await bench.status(0)
            timed_out = bool(status >> ERR_CPL_TIMEOUT & 1)
            unexpected = bool(status >> ERR_CPL_UNEXP & 1)
            outcomes.setdefault(final, set()).add(timed_out)

            # Tie the R response to what was logged
            if response.resp == OKAY:
                assert not timed_out and not unexpected, \
                    f"delay {delay} final {final}: OKAY with ERR_STATUS {status:#06x}"
            else:
                assert response.resp == SLVERR, f"delay {delay}: {response.resp}"
                assert timed_out and unexpected, \
                    f"delay {delay} final {final}: error response with ERR_STATUS {status:#06x}"
            if not final:
                assert timed_out, f"delay {delay}: non-final completion {delay} cycles late and no timeout"
        log.info("final %s: outcomes over the sweep %s", final, sorted(outcomes[final]))
    assert outcomes[True] == {False, True}, f"the sweep of final completions saw only {outcomes[True]}"

    # Drop every completion of one read and expect a timeout without an unexpected completion
    plan.append(Answer(drop_all=True))
    response = await env.host.read(axi_base(0) + 0x200, 64)
    await ClockCycles(dut.clk, 4 * nominal)
    status = await bench.status(0)
    log.info("dropped completion: %s, ERR_STATUS %#06x", response.resp, status)
    assert response.resp == SLVERR, f"read with no completion answered {response.resp}"
    assert status >> ERR_CPL_TIMEOUT & 1 and not status >> ERR_CPL_UNEXP & 1, f"ERR_STATUS {status:#06x}"
    device.forget_outstanding()
    await short_timeout(env, 50000, 533)
    await bench.finish()


# Tag exhaustion
@cocotb.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
async def test_tag_exhaustion(dut):
    bench = ReadBench(dut)
    await bench.start(tx_ready=0.9)
    env = bench.env
    device = env.devices[0]
    bench.preload(0, 0, 0x8000)
    rng = bench.rng
    device.withhold_completions = True

    # Hold every completion while reads take all tags and posted writes keep flowing
    reads = [bench.read(axi_base(0) + 0x100 * index, 256, arid=index % 16) for index in range(TAGS + 8)]
    await ClockCycles(dut.clk, 600)
    in_use = (await env.reg_read_fields("TAG_STATUS", 0))["IN_USE"]
    log.info("%d reads issued, %d NP requests at the device, TAG_STATUS %d", len(reads), len(device.requests), in_use)
    assert in_use == TAGS, f"TAG_STATUS {in_use} with every completion withheld, expected {TAGS}"
    assert len(device.requests) == TAGS, f"{len(device.requests)} requests sent with {TAGS} tags"
    before = len(device.received)
    writes = [env.host_write_nowait(axi_base(0) + 0x8000 + 64 * index, rng.randbytes(64), awid=index % 16)
              for index in range(64)]
    await Combine(*writes)
    for _ in range(400):
        if not env.model.pending():
            break
        await ClockCycles(dut.clk, 10)
    posted = sum(1 for record in device.received[before:] if record.tlp.fmt_type.name.startswith("MEM_WRITE"))
    log.info("%d MWr TLPs sent while the tags were exhausted, %d bytes still pending", posted, env.model.pending())
    assert not env.model.pending(), "posted writes stopped behind the exhausted tags"
    assert not any(task.done() for task in reads), "a read completed while every completion was withheld"

    device.release_completions()
    await Combine(*reads)
    assert all(task.result().resp == OKAY for task in reads), "a read failed after the completions were released"
    await bench.finish()


# Random mix of writes, doorbells, barriers, reads and configuration accesses
async def random_mix(dut, count=600):
    bench = ReadBench(dut)
    await bench.start(ports=(0, 1), rcb128=bench.env.seed % 2, mps=1, hold=32, tx_ready=0.8, cpl_delay=(0, 120))
    env = bench.env
    rng = bench.rng
    await env.setup_doorbells(0, axi_base(0) + DOORBELL_OFFSET, 3, 16)
    env.set_host_backpressure(w_gap=0.1, b_stall=0.1)
    for port in (0, 1):
        bench.preload(port, 0, 0x10000)
        env.devices[port].reorder = True
        env.devices[port].split = 0.5
    tasks = []
    kinds = {}
    for _ in range(count):
        port = rng.randrange(2)
        pick = rng.random()
        if pick < 0.35:
            kind = "write"
            size = rng.randrange(6)
            offset = rng.randrange(0x10000)
            length = max(1, min(rng.randint(1, 256), 0x1000 - (offset & 0xFFF)))
            tasks.append(env.host_write_nowait(axi_base(port) + offset, rng.randbytes(length), awid=rng.randrange(16),
                                               size=size))
        elif pick < 0.45:
            kind = "doorbell"
            number = rng.randrange(16)
            tasks.append(env.host_write_nowait(axi_base(0) + DOORBELL_OFFSET + 8 * number, rng.randbytes(4),
                                               awid=rng.randrange(16), size=2))
        elif pick < 0.5:
            kind = "barrier"
            tasks.append(env.host_write_nowait(axi_base(port) + rng.randrange(0x10000) & ~3, rng.randbytes(4),
                                               awid=rng.randrange(16), size=2, cache=BARRIER_CACHE))
        elif pick < 0.9:
            kind = "read"
            read = random_read(rng, port, span=0x10000, max_bytes=512)
            tasks.append(bench.read(**read))
        else:
            kind = "config"
            address = config_base(port) + ecam_offset(0, rng.randrange(8), rng.randrange(1024))
            if rng.random() < 0.5:
                tasks.append(bench.read(address, 4, arid=rng.randrange(16), size=2))
            else:
                tasks.append(env.host_write_nowait(address, rng.randbytes(4), awid=rng.randrange(16), size=2))
        kinds[kind] = kinds.get(kind, 0) + 1
        if rng.random() < 0.1:
            await ClockCycles(dut.clk, rng.randint(1, 60))
        if len(tasks) >= 32:
            await Combine(*tasks)
            tasks = []
    if tasks:
        await Combine(*tasks)
    log.info("random mix issued %s", ", ".join(f"{count} {kind}s" for kind, count in sorted(kinds.items())))
    await bench.finish()


@cocotb.test(timeout_time=4 * TIMEOUT_US, timeout_unit="us")
async def test_random_reads_mix(dut):
    await random_mix(dut)


# Containment with tags outstanding
@cocotb.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
async def test_containment_late_completion(dut):
    bench = ReadBench(dut)
    await bench.start()
    env = bench.env
    device = env.devices[0]
    bench.preload(0, 0, 0x2000)
    device.withhold_completions = True

    # Trigger containment with reads outstanding, so that every tag fails at once
    reads = [bench.read(axi_base(0) + 0x40 * index, 64, arid=index % 16) for index in range(8)]
    await ClockCycles(dut.clk, 300)
    outstanding = len(device.outstanding)
    log.info("%d reads outstanding at the device before the trigger", outstanding)
    assert outstanding == 8, f"{outstanding} requests at the device, expected 8"
    env.model.settings[0].contained = True
    await env.reg_write_fields("CONTAIN_CTRL", 0, TRIGGER=1)
    await Combine(*reads)
    failed = [task.result().resp for task in reads]
    log.info("responses after the trigger: %s", failed)
    expected = env.model.error_response()
    assert all(resp == expected for resp in failed), f"responses after the trigger {failed}, expected {expected}"

    # Release once drained, then reuse the tags with fresh reads
    await bench.status(0)
    for _ in range(200):
        if (await env.reg_read_fields("CONTAIN_STATUS", 0))["DRAINED"]:
            break
        await ClockCycles(dut.clk, 10)
    await env.reg_write_fields("CONTAIN_CTRL", 0, ARM=1)
    armed = await env.reg_read_fields("CONTAIN_STATUS", 0)
    await env.reg_write_fields("CONTAIN_CTRL", 0, RELEASE=1)
    for _ in range(20):
        status = await env.reg_read_fields("CONTAIN_STATUS", 0)
        if not status["CONTAINED"]:
            break
        await ClockCycles(dut.clk, 10)
    log.info("CONTAIN_STATUS after ARM %s, after RELEASE %s", armed, status)
    assert not status["CONTAINED"], f"port still contained after release: {status}"
    env.model.settings[0].contained = False
    late = [(entry[3], entry[4]) for entry in device.cpl_queue]
    device.cpl_queue.clear()
    device.forget_outstanding()

    # Reuse the tags, and send a completion of the old generation while the new reads wait
    fresh = [bench.read(axi_base(0) + 0x1000 + 0x40 * index, 64, arid=index % 16) for index in range(8)]
    for _ in range(100):
        if len(device.outstanding) == 8:
            break
        await ClockCycles(dut.clk, 10)
    assert len(device.outstanding) == 8, f"{len(device.outstanding)} reads at the device after release"
    reused = sorted(request.tlp.tag for request in device.outstanding.values())
    completion, request = late[0]
    log.info("tags before containment %s, after release %s, late completion of tag %d",
             sorted({item[1].tlp.tag for item in late}), reused, request.tlp.tag)
    bench.rx[0].send(completion)
    await ClockCycles(dut.clk, 200)
    status = await bench.status(0)
    log.info("late completion: ERR_STATUS %#06x", status)
    assert status >> ERR_CPL_UNEXP & 1, f"late completion left ERR_STATUS bit {ERR_CPL_UNEXP} clear ({status:#06x})"

    # Answer the new reads, whose data must not be the late completion
    device.release_completions()
    await Combine(*fresh)
    assert all(task.result().resp == OKAY for task in fresh), "a read after release failed"
    await bench.finish()
