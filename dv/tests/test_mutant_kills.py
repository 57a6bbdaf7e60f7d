# Tests for survivors of the mutation runs

import logging

import cocotb
from cocotb.triggers import ClockCycles

import test_dma_reads as dma
import test_inbound as inbound
from test_reads import TIMEOUT_US, ReadBench, axi_base, config_base, ecam_offset, random_read
from odr_device import Answer, tlp_to_wire
from odr_env import pause_pattern
from odr_model import OKAY, SLVERR
from odr_regmap import RegMap

log = logging.getLogger("cocotb.odr.mutant_kills")

ERR_CPL_UNEXP = RegMap().const("ERR_CODE_CPL_UNEXP")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_bresp_holds_read_data(dut):
    """A host read completion received after a DMA write waits for that write's BRESP."""
    bench = dma.DmaReadBench(dut)
    await bench.start()
    rng = bench.rng
    port = 0
    host = dma.HostReads(bench)
    await host.setup(port)
    device = bench.env.devices[port]
    b_channel = bench.env.dma[port].write_if.b_channel

    # Hold the BRESP of one DMA write, then let the device answer an earlier host read
    b_channel.clear_pause_generator()
    b_channel.pause = True
    device.withhold_completions = True
    read = cocotb.start_soon(bench.env.host.read(dma.axi_base(port) + 0x40, 64, arid=3))
    await ClockCycles(dut.clk, 200)
    bench.send_write(port, dma.make_mwr(rng, dma.HOST_BASE + 0x400, 8))
    await ClockCycles(dut.clk, 100)
    device.release_completions()
    await ClockCycles(dut.clk, 800)
    assert not read.done(), "MMIO read data returned while an earlier DMA write waited for its BRESP"
    log.info("read held behind the BRESP for 800 cycles")

    # Release the BRESP, and the read completes
    b_channel.pause = False
    response = await read
    assert response.resp == OKAY, f"read answered {response.resp}"
    await bench.finish(host.model)


@cocotb.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
async def test_host_r_backpressure(dut):
    """Multi-segment reads on both ports with RREADY held low in bursts."""
    bench = ReadBench(dut)
    await bench.start(ports=(0, 1), cpl_delay=(0, 60))
    env = bench.env
    rng = bench.rng
    for port in (0, 1):
        bench.preload(port, 0, 0x4000)
        env.devices[port].reorder = True
    env.host.read_if.r_channel.set_pause_generator(pause_pattern(rng, 0.6, 12))

    # Issue reads in groups, most of them longer than one 256-byte segment
    for group in range(5):
        tasks = [bench.read(**random_read(rng, rng.randrange(2), max_bytes=1024)) for _ in range(12)]
        for task in tasks:
            response = await task
            assert response.resp == OKAY, f"group {group}: read answered {response.resp}"
        log.info("group %d: 12 reads returned under R backpressure", group)

    env.host.read_if.r_channel.clear_pause_generator()
    env.host.read_if.r_channel.pause = False
    await bench.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_read_waits_for_posted_credit(dut):
    """A read leaves only after the older lines are sent, even when they are committed and wait for credit."""
    bench = ReadBench(dut)
    bench.env.set_credits(0, "p", 2, 8)
    await bench.start(hold=16)
    env = bench.env
    device = env.devices[0]
    bench.preload(0, 0, 0x1000)
    order = []
    device.listeners.append(lambda port, record: order.append((record.cycle, record.tlp.fmt_type.name)))

    # Hold back posted credit, so that committed lines queue behind the first two MWr
    device.withhold = True
    writes = [env.host_write_nowait(axi_base(0) + 0x40 * index, bench.rng.randbytes(8)) for index in range(6)]
    await ClockCycles(dut.clk, 300)
    sent = [kind for _, kind in order]
    log.info("with posted credit held back the device saw %s", sent)
    assert "MEM_READ" not in sent and len(sent) < 6, f"device saw {sent} before the read"

    # Read another line, which must wait for the queued lines
    read = bench.read(axi_base(0) + 0x800, 16)
    await ClockCycles(dut.clk, 300)
    kinds = [kind for _, kind in order]
    assert "MEM_READ" not in kinds, f"device order {kinds}: the MRd passed committed lines that wait for credit"

    # Return the credit, and every write and the read finish in order
    device.release_credits()
    device.withhold = False
    for task in writes:
        assert (await task).resp == OKAY, "write not answered OKAY"
    assert (await read).resp == OKAY, "read not answered OKAY"
    kinds = [kind for _, kind in order]
    log.info("device order %s", kinds)
    assert kinds.index("MEM_READ") == 6, f"device order {kinds}, expected six MWr ahead of the MRd"
    await bench.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_dma_writes_aw_stall(dut):
    """DMA writes keep every AW while the AW channel of the DMA master is stalled for long stretches."""
    bench = inbound.InboundBench(dut, seed=23)
    await bench.start(mps_code=2)
    rng = bench.rng
    aw_channel = bench.rams[0].write_if.aw_channel

    # Queue short writes behind a stalled AW channel, then let it go, three times over
    for round_index in range(3):
        aw_channel.clear_pause_generator()
        aw_channel.pause = True
        for _ in range(24):
            length = rng.randrange(1, 9)
            bench.send(0, inbound.make_mwr(rng, inbound.random_address(rng, 0, 4, length), length))
        await ClockCycles(dut.clk, 400)
        aw_channel.pause = False
        await ClockCycles(dut.clk, 200)
        log.info("round %d: 24 writes queued behind a 400-cycle AW stall", round_index)
    await bench.check()


async def wait_task(env, task, cycles, what):
    """Result of a host task, failing if it is not done within a number of cycles."""
    for _ in range(cycles):
        if task.done():
            return task.result()
        await env.wait_cycles(1)
    assert task.done(), f"{what}: no response within {cycles} cycles"
    return task.result()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_config_write_responses_both_ports(dut):
    """Configuration writes on port 1, then on both ports at once, each B after its completion and in order."""
    bench = ReadBench(dut)
    await bench.start(ports=(0, 1), cpl_delay=(4, 40))
    env = bench.env
    rng = bench.rng
    answers = {0: [], 1: []}
    requests = []
    b_seen = []
    for port in (0, 1):
        device = env.devices[port]
        device.plan = lambda request, port=port: answers[port].pop(0) if answers[port] else None
        device.request_listeners.append(lambda port, request: requests.append((port, request)))
    env.monitor.b_listeners.append(lambda cycle, bid, bresp: b_seen.append((cycle, bid, bresp)))
    expected_resp = {"SC": OKAY, "UR": SLVERR, "CA": SLVERR}

    def config_write(port, function, register, awid, lanes=0xF):
        address = config_base(port) + ecam_offset(0, function, register)
        data = rng.randbytes(4)
        return env.host_write_nowait(address, data, awid=awid, size=2, strobes=[lanes << (address % 32)])

    def completion_cycle(port, request):
        cycle = bench.reads.completion_received(port, request, env.cycle + 1)
        assert cycle is not None, f"port {port}: completion of tag {request.tlp.tag:#04x} not received"
        return cycle

    # Write port 1 alone, one write at a time, with successful and failed completions
    for case, status in enumerate(("SC", "UR", "SC", "CA", "SC", "SC")):
        function = rng.randrange(8)
        register = rng.randrange(1024)
        lanes = rng.choice([0xF, 0x1, 0x6, 0xC, 0x8])
        awid = rng.randrange(16)
        answers[1].append(Answer(status=status))
        requests.clear()
        b_seen.clear()
        response = await wait_task(env, config_write(1, function, register, awid, lanes), 2000,
                                   f"port 1 case {case}")
        assert len(requests) == 1 and requests[0][0] == 1, f"case {case}: requests {requests}, expected one on port 1"
        tlp = requests[0][1].tlp
        destination = env.model.settings[1].sec_bus << 8 | function
        assert tlp.fmt_type.name == "CFG_WRITE_0", f"case {case}: {tlp.fmt_type.name}, expected CFG_WRITE_0"
        assert int(tlp.completer_id) == destination, f"case {case}: destination {int(tlp.completer_id):#06x}"
        assert tlp.address & 0xFFC == register << 2 and tlp.first_be == lanes, f"case {case}: {tlp!r}"
        b_cycle = b_seen[0][0]
        received = completion_cycle(1, requests[0][1])
        log.info("port 1 case %d: CfgWr0 answered %s, completion at cycle %d, B %s at cycle %d", case, status,
                 received, response.resp, b_cycle)
        assert response.resp == expected_resp[status], \
            f"case {case}: BRESP {response.resp} after a {status} completion, expected {expected_resp[status]}"
        assert b_cycle > received, f"case {case}: B at cycle {b_cycle}, before its completion at {received}"

    # Interleave the ports with one ID per write and completions spaced out in a shuffled order
    for round_index in range(3):
        requests.clear()
        b_seen.clear()
        count = 8
        delays = [100 + 80 * slot for slot in range(count)]
        rng.shuffle(delays)
        statuses = [rng.choice(("SC", "SC", "UR")) for _ in range(count)]
        writes = []
        for index in range(count):
            port = index % 2
            answers[port].append(Answer(status=statuses[index], delay=delays[index]))
            writes.append((port, index, config_write(port, index, 0x40 + index, awid=index)))
        responses = [await wait_task(env, task, 3000, f"round {round_index} write {index} on port {port}")
                     for port, index, task in writes]

        # Match each B to its write by ID, and each write to its CfgWr0 by function
        by_function = {(port, int(request.tlp.completer_id) & 0x7): request for port, request in requests}
        received = {}
        for port, index, _ in writes:
            request = by_function.get((port, index))
            assert request is not None, f"round {round_index}: no CfgWr0 for write {index} on port {port}"
            received[index] = completion_cycle(port, request)
        b_order = [bid for _, bid, _ in b_seen]
        completion_order = sorted(received, key=received.get)
        log.info("round %d: completion order %s, B order %s", round_index, completion_order, b_order)
        for port, index, _ in writes:
            b_cycle = next(cycle for cycle, bid, _ in b_seen if bid == index)
            assert responses[index].resp == expected_resp[statuses[index]], \
                f"round {round_index}: write {index} on port {port} answered {responses[index].resp} after a " \
                f"{statuses[index]} completion"
            assert b_cycle > received[index], \
                f"round {round_index}: B of write {index} at cycle {b_cycle}, before its completion at " \
                f"{received[index]}"
        assert b_order == completion_order, \
            f"round {round_index}: B order {b_order}, expected the completion order {completion_order}"

    # Keep AXI order within one ID across the ports when the younger write completes first
    b_seen.clear()
    answers[0].append(Answer(delay=400))
    answers[1].append(Answer(delay=20))
    older = config_write(0, 1, 0x80, awid=9)
    await env.wait_cycles(20)
    younger = config_write(1, 2, 0x81, awid=9)
    for name, task in (("older", older), ("younger", younger)):
        response = await wait_task(env, task, 3000, f"{name} write of ID 9")
        assert response.resp == OKAY, f"{name} write of ID 9 answered {response.resp}"
    cycles = [cycle for cycle, bid, _ in b_seen if bid == 9]
    log.info("ID 9: B of the port 0 write at cycle %d, of the port 1 write at cycle %d", *cycles)
    assert len(cycles) == 2 and cycles[0] < cycles[1], f"B cycles of ID 9 {cycles}"
    await bench.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_read_waits_for_sent_lines(dut):
    """A read waits until every older line has been sent, while posted credit comes back one TLP at a time."""
    bench = ReadBench(dut)
    bench.env.set_credits(0, "p", 1, 8)
    await bench.start(hold=16)
    env = bench.env
    device = env.devices[0]
    bench.preload(0, 0x800, 64)
    order = []
    device.listeners.append(lambda port, record: order.append(record.tlp.fmt_type.name))

    # Commit more lines than the transmit side can hold while posted credit is withheld
    device.withhold_types.add("p")
    lines = 10
    for index in range(lines):
        task = env.host_write_nowait(axi_base(0) + 0x40 * index, bench.rng.randbytes(8))
        assert (await wait_task(env, task, 1000, f"write {index}")).resp == OKAY, f"write {index} not answered OKAY"
    await ClockCycles(dut.clk, 200)
    assert order == ["MEM_WRITE"], f"device saw {order} with one posted credit"

    # Read another line, then return one posted credit every 100 cycles
    read = bench.read(axi_base(0) + 0x800, 16)
    await ClockCycles(dut.clk, 200)
    assert "MEM_READ" not in order, f"device order {order}: the MRd passed committed lines"
    for step_index in range(2 * lines):
        if order.count("MEM_WRITE") == lines:
            break
        device.release_credits(["p"])
        device.withhold_types.add("p")
        await ClockCycles(dut.clk, 100)
        log.info("credit %d returned, device order %s", step_index + 1, order)
        assert "MEM_READ" not in order or order.index("MEM_READ") == lines, \
            f"device order {order}: the MRd passed lines that were committed but not sent"

    # Let credit flow, and the read completes after every line
    device.release_credits()
    response = await wait_task(env, read, 2000, "read")
    assert response.resp == OKAY, f"read answered {response.resp}"
    log.info("device order %s", order)
    assert order.index("MEM_READ") == lines, f"device order {order}, expected {lines} MWr ahead of the MRd"
    await bench.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_type_check_failure_logged(dut):
    """A successful completion with a clean header that fails the check of its request type is logged with it."""
    bench = ReadBench(dut)
    await bench.start()
    env = bench.env
    device = env.devices[0]
    await env.reg_write("TICK_PRESCALE", 8)
    await env.reg_write("CPL_TIMEOUT", 8)
    device.plan = lambda request: Answer(late=True)
    device.withhold_completions = True

    # Give the completion of a CfgRd0 a byte count of 8, and leave the rest of its header clean
    read = bench.read(config_base(0) + ecam_offset(0, 2, 0x11), 4, size=2)
    for _ in range(1000):
        if device.requests:
            break
        await env.wait_cycles(1)
    assert device.requests, "no CfgRd0 at the device within 1000 cycles"
    completion = device.requests[-1].completions[0]
    completion.byte_count = 8
    header = tlp_to_wire(completion)[:3]
    device.release_completions()

    # The completion is dropped and logged, and the read ends by completion timeout
    response = await wait_task(env, read, 4000, "configuration read")
    status = await bench.status(0)
    word = await env.reg_read_fields("ERR_LOG", 0)
    logged = [await env.reg_read(f"ERR_LOG_HDR{index}", 0) for index in range(3)]
    log.info("read answered %s, ERR_STATUS %#06x, ERR_LOG %s, header %s, sent %s", response.resp, status, word,
             [f"{dw:#010x}" for dw in logged], [f"{dw:#010x}" for dw in header])
    assert status >> ERR_CPL_UNEXP & 1, f"ERR_STATUS {status:#06x} without the unexpected completion"
    assert response.resp == SLVERR, f"read answered {response.resp} after its completion was dropped"
    assert word["VALID"] and word["CODE"] == ERR_CPL_UNEXP, f"ERR_LOG {word}, expected the unexpected completion"
    assert word["HAS_HEADER"], f"ERR_LOG {word} without the header of the completion"
    assert logged == header, f"logged header {[hex(dw) for dw in logged]}, sent {[hex(dw) for dw in header]}"
    await bench.finish()
