# Containment release tests

import logging
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from odr_error_model import ERR_LINK_DOWN, ERR_SW_TRIGGER  # noqa: E402
from odr_rx_driver import Message  # noqa: E402
from odr_device import MEMORY_READS  # noqa: E402
from odr_watch import WriteWatch  # noqa: E402
from test_contain import (OKAY, SLVERR, TIMEOUT_US, answer_data, axi_base, dma_base, make_completion,  # noqa: E402
                          make_mrd)
from test_error_counts import CountBench, wait_for  # noqa: E402
from test_errors import MSG_ERR_FATAL  # noqa: E402

log = logging.getLogger("cocotb.odr.release")

# Release takes effect in the second cycle after the access phase of the RELEASE write
RELEASE_CYCLES = 2
SETTLE_CYCLES = 8
OFFSETS = range(-2, 5)
ROUND_TRIES = 6


class ReleaseWatch(WriteWatch):
    """Access phase of every CONTAIN_CTRL write of one port with RELEASE set."""

    def __init__(self, env, port):
        super().__init__(env, "CONTAIN_CTRL", port, mask=env.regs.field("CONTAIN_CTRL", "RELEASE", port)[1])


class ReleaseBench(CountBench):
    async def ctrl(self, **fields):
        await self.env.reg_write_fields("CONTAIN_CTRL", self.port, **fields)
        await self.env.wait_cycles(RELEASE_CYCLES + 2)
        return await self.status(self.port)

    def released(self):
        port = self.port
        self.tx[port].close()
        self.dma[port].trigger = None
        self.ledger.release(port)
        self.errors.release(port)

    def expect(self, status, where, **fields):
        wrong = {name: status[name] for name, value in fields.items() if status[name] != value}
        self.check(not wrong, f"{where}: CONTAIN_STATUS {status}, expected {fields}")
        log.info("%s: CONTAINED %d ARMED %d DRAINED %d LINK_UP %d%s", where, status["CONTAINED"], status["ARMED"],
                 status["DRAINED"], status["LINK_UP"], "" if not wrong else ", not as expected")


# ARM only while contained, RELEASE judged on ARMED before the write, every RELEASE clears ARMED
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_release_register_rules(dut):
    bench = ReleaseBench(dut)
    await bench.start()
    env = bench.env
    port = bench.port
    await bench.begin_round()
    triggers = 0

    bench.expect(await bench.ctrl(ARM=1), "ARM while not contained", CONTAINED=0, ARMED=0)
    triggers += 1
    bench.expect(await bench.ctrl(TRIGGER=1), "TRIGGER", CONTAINED=1, ARMED=0)
    bench.expect(await bench.ctrl(RELEASE=1), "RELEASE without ARMED", CONTAINED=1, ARMED=0)
    bench.expect(await bench.ctrl(ARM=1, RELEASE=1), "ARM and RELEASE without ARMED", CONTAINED=1, ARMED=0)
    bench.expect(await bench.ctrl(ARM=1), "ARM while contained", CONTAINED=1, ARMED=1)
    bench.expect(await bench.ctrl(ARM=1, RELEASE=1), "ARM and RELEASE with ARMED", CONTAINED=0, ARMED=0)
    bench.released()
    bench.expect(await bench.ctrl(ARM=1), "ARM after the release", CONTAINED=0, ARMED=0)

    # A TRIGGER in the RELEASE write itself keeps the port contained
    triggers += 1
    bench.expect(await bench.ctrl(TRIGGER=1), "TRIGGER again", CONTAINED=1)
    bench.expect(await bench.ctrl(ARM=1), "ARM", CONTAINED=1, ARMED=1)
    triggers += 1
    bench.expect(await bench.ctrl(TRIGGER=1, RELEASE=1), "TRIGGER and RELEASE in one write", CONTAINED=1, ARMED=0)

    # RELEASE with the link down is ignored and clears ARMED
    bench.expect(await bench.ctrl(ARM=1), "ARM before the link goes down", CONTAINED=1, ARMED=1)
    await bench.link_down(port)
    await env.wait_cycles(20)
    bench.expect(await bench.ctrl(RELEASE=1), "RELEASE with the link down", CONTAINED=1, ARMED=0, LINK_UP=0)
    await bench.link_up(port)
    bench.expect(await bench.ctrl(RELEASE=1), "RELEASE after the link came up, not armed again", CONTAINED=1,
                 ARMED=0, LINK_UP=1)
    bench.expect(await bench.ctrl(ARM=1), "ARM", CONTAINED=1, ARMED=1)
    bench.expect(await bench.ctrl(RELEASE=1), "RELEASE", CONTAINED=0, ARMED=0)
    bench.released()

    # RELEASE while a DMA read is still owed is ignored
    ram = env.dma[port]
    ram.read_if.r_channel.pause = True
    ars = bench.dma[port].ar_count
    env.rx[port].send(make_mrd(dma_base(port) + 0x6000, 8, tag=9), start=0)
    bench.check(await wait_for(env, lambda: bench.dma[port].ar_count > ars, 400), "the DMA read was never issued")
    triggers += 1
    bench.expect(await bench.ctrl(TRIGGER=1), "TRIGGER with a DMA read owed", CONTAINED=1, DRAINED=0)
    bench.expect(await bench.ctrl(ARM=1), "ARM with a DMA read owed", CONTAINED=1, ARMED=1, DRAINED=0)
    bench.expect(await bench.ctrl(RELEASE=1), "RELEASE with a DMA read owed", CONTAINED=1, ARMED=0, DRAINED=0)
    ram.read_if.r_channel.pause = False
    drained = await bench.wait_status(port, "DRAINED")
    bench.check(drained is not None, "DRAINED not set after the DMA read data was taken")
    bench.expect(await bench.ctrl(ARM=1), "ARM once drained", CONTAINED=1, ARMED=1, DRAINED=1)
    bench.expect(await bench.ctrl(RELEASE=1), "RELEASE once drained", CONTAINED=0, ARMED=0)
    bench.released()

    # Every TRIGGER write and the link fall are counted
    counts = {code: await env.reg_read(f"ERR_COUNT{code}", port) for code in (ERR_SW_TRIGGER, ERR_LINK_DOWN)}
    bench.check(counts == {ERR_SW_TRIGGER: triggers, ERR_LINK_DOWN: 1},
                f"ERR_COUNT13 and ERR_COUNT14 {counts}, expected {triggers} and 1")
    await bench.check_writes_land(port)
    bench.finish()


async def message_around_release(bench, watch, lead, index):
    """Start a RELEASE write and send an ERR_FATAL message lead cycles later (ahead of the write if negative).

    Returns the message's last beat minus the access phase of the RELEASE write.
    """
    env = bench.env
    rx = env.rx[bench.port]
    message = Message(MSG_ERR_FATAL, requester_id=0x0600 + index % 256)
    ends = len(bench.beats.ends)
    releases = len(watch.cycles)
    if lead >= 0:
        write = cocotb.start_soon(env.reg_write_fields("CONTAIN_CTRL", bench.port, RELEASE=1))
        await env.wait_cycles(lead)
        rx.send(message, start=0)
        await write
    else:
        rx.send(message, start=0)
        await env.wait_cycles(-lead)
        await env.reg_write_fields("CONTAIN_CTRL", bench.port, RELEASE=1)
    await wait_for(env, lambda: len(bench.beats.ends) > ends and len(watch.cycles) > releases, 400)
    if not bench.check(len(bench.beats.ends) > ends and len(watch.cycles) > releases,
                       "the message or the RELEASE write was not seen"):
        return None
    return bench.beats.ends[ends] - watch.cycles[-1]


# A trigger in the cycle of the RELEASE write or the cycle after it keeps the port contained
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_trigger_around_release(dut):
    bench = ReleaseBench(dut)
    await bench.start()
    env = bench.env
    port = bench.port
    watch = ReleaseWatch(env, port)
    reached = set()
    offset = None
    index = 0
    for target in OFFSETS:
        lead = target if offset is None else target - offset
        for _ in range(ROUND_TRIES):
            index += 1
            await bench.begin_round()
            status = await bench.ctrl(TRIGGER=1)
            status = await bench.ctrl(ARM=1)
            if not bench.check(status["ARMED"] == 1 and status["DRAINED"] == 1, f"not armed and drained, {status}"):
                break
            distance = await message_around_release(bench, watch, lead, index)
            if distance is None:
                break
            await env.wait_cycles(SETTLE_CYCLES)
            status = await bench.status(port)
            where = f"ERR_FATAL message {distance} cycles after the RELEASE write"
            expected = 0 if distance < 0 else 1
            bench.expect(status, where, CONTAINED=expected)
            reached.add(distance)

            # Leave the port released for the next round
            if status["CONTAINED"]:
                await bench.release(port)
            bench.released()
            offset = distance - lead
            if distance == target:
                break
            lead += target - distance
    missing = set(OFFSETS) - reached
    log.info("message minus RELEASE access phase reached %s", sorted(reached))
    bench.check(not missing, f"offsets {sorted(missing)} were not reached")
    bench.finish()


class HeldCompleter:
    """Answer host MRds of one port with one CplD each, or hold them while hold is set, and note every tag."""

    def __init__(self, bench, port):
        self.bench = bench
        self.port = port
        self.hold = False
        self.tags = []
        bench.env.devices[port].np_listeners.append(self.request)

    def request(self, port, record):
        tlp = record.tlp
        if port != self.port or tlp.fmt_type not in MEMORY_READS:
            return
        self.tags.append(tlp.tag)
        if not self.hold:
            data = answer_data(tlp.address, 4 * tlp.length)
            self.bench.env.rx[port].send(make_completion(tlp, data), start=0)


TAG_INDEX = 0x3F
GENERATION_SHIFT = 6


# Tags run in index order after reset and after release, and every request that was sent advances the
# generation of its tag once, as it stops waiting
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_tag_order_after_release(dut):
    bench = ReleaseBench(dut)
    await bench.start()
    env = bench.env
    port = bench.port
    completer = HeldCompleter(bench, port)

    async def reads(count, base):
        for index in range(count):
            result = await env.host_read(axi_base(port) + base + 0x40 * index, 32, arid=index % 16)
            bench.check(int(result.resp) == OKAY, f"read at {base + 0x40 * index:#x} answered {result.resp}")

    # Six reads one at a time, then three held, all after reset
    await reads(6, 0x1000)
    completer.hold = True
    held = [cocotb.start_soon(env.host_read(axi_base(port) + 0x2000 + 0x40 * index, 32, arid=index))
            for index in range(3)]
    await wait_for(env, lambda: len(completer.tags) >= 9, 400)
    before = list(completer.tags)
    indices = [tag & TAG_INDEX for tag in before]
    log.info("tags after reset: %s", [f"{tag:#04x}" for tag in before])
    bench.check(indices == list(range(9)), f"tag indices after reset {indices}, expected 0 to 8 in order")

    # Contain, which fails the three held reads, then release and read again
    await bench.begin_round()
    await bench.ctrl(TRIGGER=1)
    for task in held:
        result = await task
        bench.check(int(result.resp) == SLVERR, f"held read answered {result.resp} in containment")
    completer.hold = False
    await bench.quiet()
    await bench.release(port)
    bench.released()
    await reads(10, 0x3000)
    after = completer.tags[9:]
    log.info("tags after release: %s", [f"{tag:#04x}" for tag in after])
    bench.check([tag & TAG_INDEX for tag in after] == list(range(10)),
                f"tag indices after release {[tag & TAG_INDEX for tag in after]}, expected 0 to 9 in order")
    for index, tag in enumerate(after[:9]):
        generation = tag >> GENERATION_SHIFT
        old = before[index] >> GENERATION_SHIFT
        expected = (old + 1) % 4
        bench.check(generation == expected, f"index {index}: generation {generation} after the release, "
                                            f"{old} before, expected {expected}")
    tags = await env.reg_read_fields("TAG_STATUS", port)
    bench.check(tags["IN_USE"] == 0, f"TAG_STATUS {tags} with every read answered")
    bench.finish()


# A link fall in the cycle after the RELEASE write, or later, keeps or makes the port contained
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_link_down_around_release(dut):
    bench = ReleaseBench(dut)
    await bench.start()
    env = bench.env
    port = bench.port
    device = env.devices[port]
    watch = ReleaseWatch(env, port)
    falls = {}
    for delay in range(1, 5):
        await bench.begin_round()
        await bench.ctrl(TRIGGER=1)
        status = await bench.ctrl(ARM=1)
        if not bench.check(status["ARMED"] == 1, f"not armed, {status}"):
            break

        # Drive link_up low so that it is first sampled low delay cycles after the access phase
        releases = len(watch.cycles)
        write = cocotb.start_soon(env.reg_write_fields("CONTAIN_CTRL", port, RELEASE=1))
        await wait_for(env, lambda: len(watch.cycles) > releases, 40)
        access = watch.cycles[-1]
        while env.cycle < access + delay - 1:
            await RisingEdge(dut.clk)
        device.link_up.value = 0
        device.link = False
        await RisingEdge(dut.clk)
        falls[delay] = env.cycle - access
        await write
        bench.triggered(port, env.cycle, "link down")
        await env.wait_cycles(8)
        device.take_link_down()
        await env.wait_cycles(SETTLE_CYCLES)
        status = await bench.status(port)
        bench.expect(status, f"link_up first low {falls[delay]} cycles after the RELEASE write", CONTAINED=1,
                     LINK_UP=0)
        await bench.link_up(port)
        await bench.release(port)
        bench.released()
    log.info("link falls after the RELEASE access phase: %s", falls)
    bench.check(sorted(falls.values()) == list(range(1, 5)), f"link falls reached {falls}")
    bench.finish()
