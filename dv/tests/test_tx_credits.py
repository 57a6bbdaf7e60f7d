# Transmit credit tests

import logging
import random
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge, with_timeout
from cocotbext.pcie.core.tlp import Tlp

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import test_contain as contain  # noqa: E402
import test_corner as corner  # noqa: E402
import test_reads as reads  # noqa: E402
import test_system as system  # noqa: E402
from odr_device import (  # noqa: E402
    COMPLETION,
    CREDIT_TYPES,
    DATA_RANGE,
    DW_PER_BEAT,
    HDR_RANGE,
    NON_POSTED,
    POSTED,
    credit_need,
    credit_type,
    fits,
    wire_to_bytes,
)
from odr_env import OdrEnv, seed_from_env  # noqa: E402
from odr_inbound_model import InboundModel, completion_boundary, dma_completions  # noqa: E402
from odr_model import OKAY, SLVERR, ReadModel, config_target  # noqa: E402
from test_long_waits import LINE_BYTES, lines_at_device, write_lines  # noqa: E402

log = logging.getLogger("cocotb.odr.tx_credits")

PORT = 0
TIMEOUT_US = 1000
USED_REGISTERS = {POSTED: "CREDIT_P_USED", NON_POSTED: "CREDIT_NP_USED", COMPLETION: "CREDIT_CPL_USED"}
LIMIT_REGISTERS = {POSTED: "CREDIT_P_LIMIT", NON_POSTED: "CREDIT_NP_LIMIT", COMPLETION: "CREDIT_CPL_LIMIT"}

# Requests held for NP credits, each behind a line written just before it. The configuration write comes early,
# while the slave's request queue has room, because its W beat would otherwise hold the posted writes behind it.
REQUEST_KINDS = ("mrd", "cfgwr", "cfgrd", "mrd", "mrd", "cfgrd", "mrd", "mrd", "cfgrd", "mrd", "mrd", "mrd")
OVERLAP_KINDS = ("mrd", "cfgrd", "mrd", "mrd", "cfgrd", "mrd", "mrd", "mrd")
MIN_WAITING = 7
BURST_CREDITS = 8
SPEND_OFFSET = 0x800
EARLY_OFFSET = 0x2000
PASSING_OFFSET = 0x10000
FIRST_WAIT_ID = 1
READ_IDS = 15
CONFIG_AWID = 15
POSTED_IDS = 8
CONFIG_REGISTER = 0x10

# Posted credits of the overlap pattern, finite and returned late, so that lines wait while NP credits trickle in
OVERLAP_POSTED = (0, 64)
OVERLAP_RETURN_DELAY = 48

# Testbench bounds in cycles, as the specification gives none for a request after its credit returns
ISSUE_CYCLES = 400
LINE_CYCLES = 40
RELEASE_CYCLES = 6000

# Credits of the link partner before the fall of link_up and after its rise, as (header, data), 0 for infinite
OLD_CREDITS = {POSTED: (16, 256), NON_POSTED: (4, 0), COMPLETION: (0, 0)}
NEW_CREDITS = {POSTED: (3, 40), NON_POSTED: (2, 0), COMPLETION: (6, 64)}
PRIOR_WRITES = 4
HELD_OFFSET = 0x4000
LATER_OFFSET = 0x8000
HELD_READ_ID = 9
LATER_WRITES = 8
LATER_READS = 5
WRITE_BYTES = 256
READ_BYTES = 32
DOWN_CYCLES = 32
BLIP_HOLD_CYCLES = 16
SETTLE_CYCLES = 800


class CreditLedger:
    """Credits of one port as the link partner counts them, taken from the fc inputs, link_up and the stream.

    A TLP that starts beyond the limits is an overrun. Consumed counts start again at every fall of link_up, and a
    nullified end returns the credits of its TLP only within the up period in which the TLP started.
    """

    def __init__(self, env, port):
        self.env = env
        dut = env.dut
        self.link_up = getattr(dut, f"p{port}_link_up")
        self.fc = {kind: [getattr(dut, f"p{port}_fc_{kind}_{name}") for name in ("valid", "hdr", "data")]
                   for kind in CREDIT_TYPES}
        self.tx = {name: getattr(dut, f"p{port}_tx_{name}") for name in ("valid", "ready", "sop", "eop", "nullify",
                                                                          "data")}
        self.port = port
        self.period = 0
        self.up = False
        self.open = None
        self.starts = []
        self.falls = []
        self.errors = []
        self.restart()
        env.cycle_listeners.append(self.sample)

    def restart(self):
        self.limits = {kind: None for kind in CREDIT_TYPES}
        self.consumed = {kind: [0, 0] for kind in CREDIT_TYPES}

    def error(self, text):
        text = f"port {self.port}: {text}"
        log.error("%s", text)
        self.errors.append(text)

    def used(self, kind):
        return tuple(self.consumed[kind])

    def sent_since(self, kind, cycle):
        return sum(1 for start, start_kind, _ in self.starts if start_kind == kind and start >= cycle)

    def sample(self, cycle):
        if self.env.in_reset:
            self.restart()
            self.open = None
            return
        up = bool(int(self.link_up.value))
        if self.up and not up:
            self.period += 1
            self.falls.append([cycle, None])
            self.restart()
        elif up and not self.up and self.falls:
            self.falls[-1][1] = cycle
        self.up = up

        # Check the beat against the limits known before this cycle's update
        if int(self.tx["valid"].value) and int(self.tx["ready"].value):
            self.beat(cycle)
        if up:
            for kind, (valid, hdr, data) in self.fc.items():
                if int(valid.value):
                    self.update(kind, int(hdr.value), int(data.value))

    def update(self, kind, hdr, data):
        limits = self.limits[kind]
        if limits is None:
            self.limits[kind] = [hdr or None, data or None]
            return
        if limits[0] is not None:
            limits[0] = hdr
        if limits[1] is not None:
            limits[1] = data

    def start_header(self):
        """Decode the header of the TLP that starts on the stream, with its credit type and need."""
        data = int(self.tx["data"].value)
        dws = [(data >> (32 * index)) & 0xFFFFFFFF for index in range(DW_PER_BEAT)]
        header = Tlp.unpack_header(wire_to_bytes(dws[:4 if (dws[0] >> 29) & 1 else 3])[0])
        return header, credit_type(header), credit_need(header)

    def beat(self, cycle):
        sop = int(self.tx["sop"].value)
        eop = int(self.tx["eop"].value)
        nullify = int(self.tx["nullify"].value)
        if sop:
            header, kind, need = self.start_header()

            # A beat that starts and ends nullified carries no TLP to the partner
            if eop and nullify:
                self.open = None
                return
            self.open = (kind, need, self.period, self.up)
            if self.up:
                self.take(cycle, kind, need, header)
        if not eop or self.open is None:
            return
        kind, need, period, counted = self.open
        self.open = None
        if nullify and counted and period == self.period:
            self.consumed[kind][0] = (self.consumed[kind][0] - need[0]) % HDR_RANGE
            self.consumed[kind][1] = (self.consumed[kind][1] - need[1]) % DATA_RANGE
        elif not nullify and period != self.period:
            self.error(f"cycle {cycle}: a {kind} TLP begun before link_up fell ended without tx_nullify")

    def take(self, cycle, kind, need, header):
        limits = self.limits[kind]
        consumed = self.consumed[kind]
        where = f"cycle {cycle}: {header.fmt_type.name} needing {need[0]} header and {need[1]} data credits"
        if limits is None:
            self.error(f"{where} started with no {kind} credit update since link_up rose")
        else:
            for field, (limit, size) in enumerate(zip(limits, (HDR_RANGE, DATA_RANGE))):
                if limit is not None and not fits(limit, consumed[field], need[field], size):
                    self.error(f"{where} overruns the {kind} {('header', 'data')[field]} limit {limit}, "
                               f"{consumed[field]} consumed")
        consumed[0] = (consumed[0] + need[0]) % HDR_RANGE
        consumed[1] = (consumed[1] + need[1]) % DATA_RANGE
        self.starts.append((cycle, kind, self.period))


async def read_used(env, port=PORT):
    used = {}
    for kind, name in USED_REGISTERS.items():
        fields = await env.reg_read_fields(name, port)
        used[kind] = (fields["HDR"], fields["DATA"])
    return used


async def check_limits(bench, credits, where):
    """Compare CREDIT_*_LIMIT with the limits that the partner advertised."""
    for kind, (hdr, data) in credits.items():
        limit = await bench.env.reg_read_fields(LIMIT_REGISTERS[kind], PORT)
        expected = {"INIT": 1, "HDR_INF": int(hdr == 0), "DATA_INF": int(data == 0)}
        if hdr:
            expected["HDR"] = hdr
        if data:
            expected["DATA"] = data
        seen = {name: limit[name] for name in expected}
        bench.check(seen == expected, f"{where}: {LIMIT_REGISTERS[kind]} {seen}, expected {expected}")


async def log_port_state(env, port=PORT):
    """Log the registers that tell where a request waits."""
    values = {name: await env.reg_read_fields(name, port) for name in ("CREDIT_NP_LIMIT", "CREDIT_NP_USED",
                                                                        "TAG_STATUS", "CONTAIN_STATUS")}
    values["ERR_STATUS"] = f"{await env.reg_read('ERR_STATUS', port):#06x}"
    values["CNT_NP_REQ"] = await env.reg_read("CNT_NP_REQ", port)
    log.info("cycle %d: port %d %s, partner NP credits available %s", env.cycle, port, values,
             env.devices[port].available(NON_POSTED))


# Non-posted requests held for NP credits while posted lines pass them
def request_key(tlp):
    if tlp.fmt_type.name.startswith("MEM_READ"):
        return ("mrd", tlp.address)
    return (tlp.fmt_type.name, config_target(tlp))


async def issue_requests(bench, kinds=REQUEST_KINDS, first=0):
    """Write one line and then issue one request behind it, for every entry of kinds."""
    env = bench.env
    base = reads.axi_base(PORT)
    sec_bus = env.model.settings[PORT].sec_bus
    requests = []
    for index, kind in enumerate(kinds, start=first):
        offset = EARLY_OFFSET + LINE_BYTES * index
        line = await write_lines(env, base + offset, 1, ids=POSTED_IDS)
        function = index % 8
        register = CONFIG_REGISTER + index
        config = reads.config_base(PORT) + reads.ecam_offset(0, function, register)
        arid = FIRST_WAIT_ID + index % READ_IDS
        if kind == "mrd":
            task = bench.read(base + offset, LINE_BYTES, arid=arid)
            key = ("mrd", reads.pcie_base(PORT) + offset)
        elif kind == "cfgrd":
            task = bench.read(config, 4, arid=arid, size=2)
            key = ("CFG_READ_0", (sec_bus, 0, function, register))
        else:
            task = env.host_write_nowait(config, env.rng.randbytes(4), awid=CONFIG_AWID, size=2)
            key = ("CFG_WRITE_0", (sec_bus, 0, function, register))
        requests.append(dict(kind=kind, task=task, key=key, line=line))
    return requests


async def trickle_credits(env, device, start, lines_per_credit):
    """Return one withheld NP credit for every lines_per_credit lines that reach the device."""
    returned = 0
    while True:
        await ClockCycles(env.dut.clk, 8)
        sent = len(lines_at_device(device, start, start + (1 << 24)))
        if sent >= (returned + 1) * lines_per_credit and device.credit[NON_POSTED].hdr_withheld:
            returned += 1
            device.release_credits([NON_POSTED])
            device.withhold_types.add(NON_POSTED)
            log.info("cycle %d: NP credit %d returned after %d passing lines", env.cycle, returned, sent)


async def np_wait(dut, multiple, pattern):
    bench = reads.ReadBench(dut)
    env = bench.env
    spent = BURST_CREDITS if pattern == "burst" else 1
    env.set_credits(PORT, NON_POSTED, spent, 0)
    if pattern == "overlap":
        env.set_credits(PORT, POSTED, *OVERLAP_POSTED)
    ledger = CreditLedger(env, PORT)
    await bench.start(cpl_delay=(4, 20))
    device = env.devices[PORT]
    device.withhold_types.add(NON_POSTED)
    if pattern == "overlap":
        device.return_delay = OVERLAP_RETURN_DELAY
    passing = int(multiple * 2 * env.wcb_lines)
    base = reads.axi_base(PORT)
    passing_start = reads.pcie_base(PORT) + PASSING_OFFSET
    log.info("%s credit return, %d NP header credits, %d requests held while %d lines (%d x 2 x WCB_LINES) pass",
             pattern, spent, len(REQUEST_KINDS), passing, multiple)

    # Spend the NP header credits, whose returns the device then withholds
    first = [bench.read(base + SPEND_OFFSET + READ_BYTES * index, READ_BYTES, arid=index) for index in range(spent)]
    for task in first:
        response = await with_timeout(task, 40, "us")
        assert response.resp == OKAY, f"read spending a credit answered {response.resp}"
    assert device.available(NON_POSTED)[0] == 0, f"NP credits {device.available(NON_POSTED)} after {spent} reads"
    since = len(device.requests)

    # Issue the requests behind their lines and let them settle
    accepted = []
    env.monitor.ar_listeners.append(lambda cycle, *fields: accepted.append(cycle))
    issued = env.cycle
    requests = await issue_requests(bench)
    await ClockCycles(dut.clk, ISSUE_CYCLES)
    waiting = len(requests) - (len(device.requests) - since)
    log.info("cycle %d: %d requests issued, %d ARs taken since, %d requests not at the device", env.cycle,
             len(requests), len(accepted), waiting)
    assert waiting == len(requests) and waiting >= MIN_WAITING, \
        f"{len(requests) - waiting} of {len(requests)} requests reached the device with no NP credit"
    assert not any(request["task"].done() for request in requests), "a request was answered with no NP credit"

    # Pass the waiting requests with posted lines, returning NP credits on the way and issuing more requests
    # between the lines in the overlap pattern
    trickle = None
    more = None
    if pattern in ("trickle", "overlap"):
        lines_per_credit = (1 if pattern == "overlap" else 2) * env.wcb_lines
        trickle = cocotb.start_soon(trickle_credits(env, device, passing_start, lines_per_credit))
    lines_since = len(device.received)
    started = env.cycle
    writes = cocotb.start_soon(write_lines(env, base + PASSING_OFFSET, passing, ids=POSTED_IDS))
    if pattern == "overlap":
        more = cocotb.start_soon(issue_requests(bench, OVERLAP_KINDS, len(requests)))
    await writes
    if more is not None:
        requests += await more
    sent = await corner.wait_until(env, lambda: not env.model.pending(), LINE_CYCLES * passing + 2000, step=8)
    if trickle is not None:
        trickle.cancel()
    passed = len(lines_at_device(device, passing_start, passing_start + passing * LINE_BYTES, lines_since))
    left = len(requests) - (len(device.requests) - since)
    log.info("cycle %d: %d of %d lines sent in %d cycles, %d requests still waiting, %d cycles since the first "
             "request", env.cycle, passed, passing, env.cycle - started, left, env.cycle - issued)
    assert sent, f"{env.model.pending()} bytes of the passing lines not at the device"
    assert passed == passing, f"{passed} of {passing} passing lines reached the device"
    if trickle is None:
        assert left == len(requests), f"{len(requests) - left} requests sent with no NP credit"

    # Return the credits and wait for every answer
    device.release_credits([NON_POSTED])
    released = env.cycle
    done = await corner.wait_until(env, lambda: all(request["task"].done() for request in requests),
                                   RELEASE_CYCLES, step=4)
    arrived = [request_key(record.tlp) for record in device.requests[since:]]
    log.info("cycle %d: NP credits returned, %d of %d requests at the device and %d answered %d cycles later, "
             "arrivals at %s cycles from the return", released, len(arrived), len(requests),
             sum(request["task"].done() for request in requests), env.cycle - released,
             [record.cycle - released for record in device.requests[since:]])
    missing = [request["key"] for request in requests if request["key"] not in arrived]
    if not done:
        await log_port_state(env)
    assert done, f"{len(missing)} requests never reached the device, first {missing[:1]}, and " \
                 f"{sum(not request['task'].done() for request in requests)} unanswered {RELEASE_CYCLES} cycles " \
                 "after the credits returned"
    assert arrived == [request["key"] for request in requests], \
        f"requests reached the device as {arrived}, issued as {[request['key'] for request in requests]}"

    # Each answer once, with the data of the line written before it
    for index, request in enumerate(requests):
        response = request["task"].result()
        assert response.resp == OKAY, f"request {index} ({request['kind']}) answered {response.resp}"
        if request["kind"] == "mrd":
            assert bytes(response.data) == request["line"], \
                f"request {index} returned {bytes(response.data).hex()}, its line holds {request['line'].hex()}"

    for port in range(env.num_ports):
        status = await env.reg_read("ERR_STATUS", port)
        contained = await env.reg_read_fields("CONTAIN_STATUS", port)
        log.info("port %d: ERR_STATUS %#06x, CONTAIN_STATUS %s", port, status, contained)
        assert status == 0, f"port {port}: ERR_STATUS {status:#06x} after the requests waited"
        assert contained["CONTAINED"] == 0, f"port {port} contained after the requests waited"
    assert not ledger.errors, f"{len(ledger.errors)} credit checks failed, first: {ledger.errors[0]}"
    await bench.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_np_wait_lines_x1(dut):
    await np_wait(dut, 1, "chain")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_np_wait_lines_x2(dut):
    await np_wait(dut, 2, "chain")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_np_wait_lines_x3(dut):
    await np_wait(dut, 3, "chain")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_np_wait_lines_x4(dut):
    await np_wait(dut, 4, "chain")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_np_wait_lines_x5(dut):
    await np_wait(dut, 5, "chain")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_np_wait_lines_x8(dut):
    await np_wait(dut, 8, "chain")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_np_wait_burst_return(dut):
    await np_wait(dut, 5, "burst")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_np_wait_trickle_return(dut):
    await np_wait(dut, 5, "trickle")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_np_wait_overlap(dut):
    await np_wait(dut, 5, "overlap")


# A fall of link_up with a TLP on the stream or waiting for tx_ready, and the limits that the partner gives after
async def link_blip(bench, port):
    """Hold link_up low for one sampled cycle, and bring the partner up again with its initial credits."""
    device = bench.env.devices[port]
    await RisingEdge(bench.dut.clk)
    device.link_up.value = 0
    device.link = False
    for queue in device.pending_updates.values():
        queue.clear()
    device.pending_returns.clear()
    bench.triggered(port, bench.env.cycle + 1, "one-cycle link drop")
    await RisingEdge(bench.dut.clk)
    device.bring_link_up()


async def offer_tlp(bench, gate, kind, beats):
    """Offer a posted or non-posted TLP at the closed gate and pass its first beats, returning the host task."""
    env = bench.env
    base = contain.axi_base(PORT)

    # Send a few posted TLPs first, so that the consumed counts are not zero at the fall
    gate.open()
    for index in range(PRIOR_WRITES):
        result = await env.host_write(base + WRITE_BYTES * index, bench.rng.randbytes(WRITE_BYTES))
        bench.check(result.resp == OKAY, f"prior write {index} answered {result.resp}")
    await corner.wait_until(env, lambda: not env.model.pending() and env.tx_idle(), 800)
    gate.close()
    gate.beats.clear()

    if kind == POSTED:
        result = await env.host_write(base + HELD_OFFSET, bench.rng.randbytes(WRITE_BYTES))
        bench.check(result.resp == OKAY, f"held write answered {result.resp}")
        task = None
    else:
        task = cocotb.start_soon(env.host_read(base + HELD_OFFSET, READ_BYTES, arid=HELD_READ_ID))
    offered = await corner.wait_until(env, gate.waiting, 400)
    assert offered and int(gate.sop.value), f"no {kind} TLP waiting at tx_ready"
    header = int(gate.data.value) & 0xFFFFFFFF
    log.info("cycle %d: %s TLP waiting, header DW0 %#010x, %d beats to pass", env.cycle, kind, header, beats)
    if beats:
        gate.allow = beats
        await corner.wait_until(env, lambda: len(gate.beats) >= beats, 40)
        await ClockCycles(bench.dut.clk, 2)
        assert gate.waiting() and not int(gate.eop.value), f"no beat waiting inside the TLP after {beats} beats"
    return task


async def later_traffic(bench, kind):
    """Offer more TLPs than the new limits allow, and return the host tasks with what each must deliver."""
    env = bench.env
    base = contain.axi_base(PORT) + LATER_OFFSET
    if kind == POSTED:
        data = [bench.rng.randbytes(WRITE_BYTES) for _ in range(LATER_WRITES)]
        return [(env.host_write_nowait(base + WRITE_BYTES * index, value, awid=index % 4), base + WRITE_BYTES * index,
                 value) for index, value in enumerate(data)]
    return [(cocotb.start_soon(env.host_read(base + READ_BYTES * index, READ_BYTES, arid=1 + index)),
             base + READ_BYTES * index, None) for index in range(LATER_READS)]


async def link_fall(dut, kind, beats, blip):
    bench = contain.ContainBench(dut, mps=1, hold=16, credits={PORT: OLD_CREDITS})
    env = bench.env
    ledger = CreditLedger(env, PORT)
    await bench.start()
    device = env.devices[PORT]
    gate = corner.TxGate(env, PORT)
    contain.Completer(bench, [PORT])
    label = f"{kind} TLP {'waiting at its first beat' if not beats else f'after {beats} beats'}, " \
            f"{'one-cycle drop' if blip else 'link down'}"
    log.info("%s: credits %s before the fall, %s after the rise", label, OLD_CREDITS, NEW_CREDITS)
    held = await offer_tlp(bench, gate, kind, beats)
    used = await read_used(env)
    log.info("cycle %d: consumed counts before the fall %s", env.cycle, used)

    # Drop the link with the beat waiting, and keep tx_ready low until it is up again with new limits
    device.withhold = True
    for credit_kind, credits in NEW_CREDITS.items():
        env.set_credits(PORT, credit_kind, *credits)
    if blip:
        await link_blip(bench, PORT)
        await ClockCycles(dut.clk, BLIP_HOLD_CYCLES)
        fall, rise = ledger.falls[-1]
        bench.check(rise is not None and rise - fall == 1, f"link_up sampled low from cycle {fall} to {rise}, "
                                                           "expected one cycle")
    else:
        await bench.link_down(PORT)
        await ClockCycles(dut.clk, DOWN_CYCLES)
        used = await read_used(env)
        log.info("cycle %d: link down, consumed counts %s", env.cycle, used)
        bench.check(all(value == (0, 0) for value in used.values()), f"consumed counts {used} with the link down")
        await bench.link_up(PORT)
    waiting = (int(gate.eop.value), int(gate.nullify.value))
    bench.check(gate.waiting() and waiting == (1, 1), f"waiting beat has eop, nullify {waiting} after the fall")
    status = await bench.status(PORT)
    errors = await env.reg_read("ERR_STATUS", PORT)
    bench.check(status["CONTAINED"] == 1 and status["LINK_UP"] == 1, f"after the rise: {status}")
    bench.check(errors >> contain.ERR_LINK_DOWN & 1, f"ERR_STATUS {errors:#06x} without the link-down bit")
    used = await read_used(env)
    log.info("cycle %d: link up, nullified end still waiting, consumed counts %s", env.cycle, used)
    bench.check(all(value == (0, 0) for value in used.values()),
                f"consumed counts {used} after the rise, before the nullified end")
    await check_limits(bench, NEW_CREDITS, "after the rise")

    # Let the data link layer take the nullified end
    gate.allow = 1
    await corner.wait_until(env, lambda: len(gate.beats) > beats, 40)
    await ClockCycles(dut.clk, 8)
    ends = gate.beats[beats:]
    bench.check(len(ends) == 1 and ends[0][2:] == (1, 1), f"beats after the rise {ends}, expected one nullified end")
    used = await read_used(env)
    log.info("cycle %d: nullified end taken, consumed counts %s", env.cycle, used)
    bench.check(all(value == (0, 0) for value in used.values()),
                f"consumed counts {used} after the nullified end, expected 0 for every type")
    gate.open()
    if held is not None:
        response = await with_timeout(held, 40, "us")
        bench.check(response.resp == SLVERR, f"read held at the fall answered {response.resp}")

    # Release and offer more than the new limits, with every credit return withheld
    await bench.quiet()
    await bench.release(PORT)
    released = env.cycle
    tasks = await later_traffic(bench, kind)
    await ClockCycles(dut.clk, SETTLE_CYCLES)
    sent = ledger.sent_since(kind, released)
    used = await read_used(env)
    log.info("cycle %d: %d %s TLPs sent within the new limits %s, consumed counts %s (ledger %s)", env.cycle, sent,
             kind, NEW_CREDITS[kind], used, ledger.used(kind))
    bench.check(sent >= 1, f"no {kind} TLP sent after the release within the new limits {NEW_CREDITS[kind]}")
    bench.check(used[kind] == ledger.used(kind), f"{USED_REGISTERS[kind]} {used[kind]}, the stream consumed "
                                                 f"{ledger.used(kind)} since the rise")

    # Return the credits and check what the host sent
    device.release_credits()
    pcie_offset = contain.pcie_base(PORT) - contain.axi_base(PORT)
    for task, address, value in tasks:
        response = await with_timeout(task, 100, "us")
        bench.check(response.resp == OKAY, f"access at {address:#x} after the release answered {response.resp}")
        if value is None:
            expected = contain.answer_data(address + pcie_offset, READ_BYTES)
            bench.check(bytes(response.data) == expected, f"read at {address:#x} returned the wrong data")
    await bench.quiet()
    await ClockCycles(dut.clk, 200)
    for task, address, value in tasks:
        if value is not None:
            bench.check(device.read_memory(address + pcie_offset, len(value)) == value,
                        f"write at {address:#x} not received after the credits returned")
    used = await read_used(env)
    log.info("cycle %d: credits returned, %d %s TLPs since the release, consumed counts %s", env.cycle,
             ledger.sent_since(kind, released), kind, used)
    for credit_kind in CREDIT_TYPES:
        bench.check(used[credit_kind] == ledger.used(credit_kind),
                    f"{USED_REGISTERS[credit_kind]} {used[credit_kind]}, the stream consumed "
                    f"{ledger.used(credit_kind)} since the rise")
    bench.failures.extend(ledger.errors)
    bench.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_link_down_posted_mid_tlp(dut):
    await link_fall(dut, POSTED, 3, blip=False)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_link_down_posted_waiting(dut):
    await link_fall(dut, POSTED, 0, blip=False)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_link_down_nonposted_waiting(dut):
    await link_fall(dut, NON_POSTED, 0, blip=False)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_link_blip_posted_mid_tlp(dut):
    await link_fall(dut, POSTED, 3, blip=True)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_link_blip_nonposted_waiting(dut):
    await link_fall(dut, NON_POSTED, 0, blip=True)


# Random traffic of every credit type across software triggers, falls of link_up and releases
RANDOM_SEED_OFFSET = 613

# Three software triggers and one fall of link_up for each drop length in cycles, in random order
EPISODES = ("software", "software", "software", 1, 2, 3, 4, 5)
TRAFFIC_CYCLES = (1500, 4000)
HOST_LANES = 4
HOST_KINDS = ("write", "doorbell", "read", "barrier", "config_read", "config_write")
HOST_WEIGHTS = (34, 20, 28, 4, 8, 6)
HOT_DOORBELLS = 4
DOORBELL_END = system.DOORBELL_OFFSET + system.DOORBELL_SPAN
INBOUND_OUTSTANDING = 6
INBOUND_BYTES = 512
ZERO_LENGTH_READS = 0.04

# tx_ready draws, each low draw holding it low for 1 to TX_STALL_CYCLES cycles
TX_READY_CHOICES = (1.0, 0.9, 0.75, 0.5)
TX_STALL_CYCLES = 20
RETURN_DELAYS = (0, 4, 16, 48, 100)
BACKPRESSURE_CYCLES = (300, 1500)

# Where the stream is when the trigger comes
AIMS = ("mid_tlp", "waiting", "any")
AIM_CYCLES = 2000

# First updates of a new up period held back by the partner, so that the port can be released before them
LATE_UPDATES = 0.5
LATE_UPDATE_CYCLES = (100, 1500)
LATE_UPDATE_MARGIN = 200

# Testbench bounds in cycles
SETTLE_WAIT_CYCLES = 20000
DRAIN_WAIT_CYCLES = 4000
RELEASE_WAIT_CYCLES = 4
TRIGGER_SEEN_CYCLES = 8
QUIET_SETTLE_CYCLES = 16
PROBE_BYTES = 64
FIELD_NAMES = ("header", "data")
REGISTER_FIELDS = ("HDR", "DATA")


def partner_credits(rng, mps_credits):
    """Initial limits of one up period, small enough that TLPs wait for returns, with an infinite field at times."""
    def field(choices, infinite):
        return 0 if rng.random() < infinite else rng.choice(choices)

    data = (mps_credits, mps_credits + 4, 2 * mps_credits, 3 * mps_credits)
    return {
        POSTED: (field((1, 2, 3, 5, 8), 0.1), field(data, 0.1)),
        NON_POSTED: (field((1, 2, 3, 4), 0.1), field((1, 2, 4), 0.4)),
        COMPLETION: (field((1, 2, 3, 4), 0.1), field(data, 0.1)),
    }


class PartnerLedger(CreditLedger):
    """Credits as the link partner's data link layer counts them, which also drives the partner's returns.

    A TLP counts once it has arrived whole within one up period, so a nullified TLP and a TLP that does not lie
    wholly inside one up period are discarded, as the data link layer discards them. Each start is judged against
    the limits given in the current period and the TLPs received whole in it. A failed verdict is an error once
    that TLP arrives whole, and is only logged when the TLP is discarded, because the partner never holds it.
    """

    def __init__(self, env, port):
        super().__init__(env, port)
        self.device = env.devices[port]
        self.device.auto_return = False
        self.excused = []
        self.nullified = 0
        self.cut_off = []
        self.received = {kind: 0 for kind in CREDIT_TYPES}
        self.at_limit = {kind: 0 for kind in CREDIT_TYPES}

    def beat(self, cycle):
        sop = int(self.tx["sop"].value)
        eop = int(self.tx["eop"].value)
        nullify = int(self.tx["nullify"].value)
        if sop:
            header, kind, need = self.start_header()
            verdict = self.judge(cycle, kind, need, header.fmt_type.name) if self.up else None
            self.open = dict(kind=kind, need=need, period=self.period, up=self.up, start=cycle, verdict=verdict,
                             name=header.fmt_type.name)
        if not eop or self.open is None:
            return
        tlp, self.open = self.open, None

        # Discard what the data link layer would not deliver
        if nullify or not tlp["up"] or tlp["period"] != self.period:
            self.nullified += bool(nullify)
            if not nullify:
                self.cut_off.append(f"{tlp['name']} from cycle {tlp['start']} to {cycle}")
            if tlp["verdict"]:
                self.excused.append(tlp["verdict"])
            return
        if tlp["verdict"]:
            self.error(tlp["verdict"])

        # Count the TLP and return its credits after the partner's delay
        kind = tlp["kind"]
        need = tlp["need"]
        consumed = self.consumed[kind]
        consumed[0] = (consumed[0] + need[0]) % HDR_RANGE
        consumed[1] = (consumed[1] + need[1]) % DATA_RANGE
        self.starts.append((tlp["start"], kind, self.period))
        self.received[kind] += 1
        self.at_limit[kind] += any(limit == used for limit, used in zip(self.limits[kind] or (), consumed))
        self.device.pending_returns.append((cycle + self.device.return_delay, kind, *need))

    def judge(self, cycle, kind, need, name):
        where = f"cycle {cycle}: {name} needing {need[0]} header and {need[1]} data credits"
        limits = self.limits[kind]
        if limits is None:
            return f"{where} started with no {kind} credit update since link_up rose"
        for field, (limit, size) in enumerate(zip(limits, (HDR_RANGE, DATA_RANGE))):
            consumed = self.consumed[kind][field]
            if limit is not None and not fits(limit, consumed, need[field], size):
                return (f"{where} started beyond the {kind} {FIELD_NAMES[field]} limit {limit}, with {consumed} "
                        "received whole in this up period")
        return None


class LinkDrop:
    """Drop and raise link_up from the cycle loop, after the partner has driven its inputs for the cycle.

    Driving from here keeps the partner's first update at least one cycle after the rise and keeps every update of
    the old period off the cycle in which link_up is first sampled low, whatever order the coroutines run in.
    """

    def __init__(self, bench):
        self.bench = bench
        self.device = bench.env.devices[PORT]
        self.cycles = None
        self.credits = None
        self.delays = {}
        self.fall = None
        self.late = {}
        bench.env.cycle_listeners.append(self.sample)

        # Show no credit of a type whose first update is held back, so that the write model counts the wait as a
        # credit shortage
        self.partner_available = self.device.available
        self.device.available = self.available

    def available(self, kind):
        return (0, 0) if kind in self.late else self.partner_available(kind)

    def arm(self, cycles, credits, delays):
        self.cycles = cycles
        self.credits = credits
        self.delays = delays
        self.fall = None

    def due_within(self, cycle, margin):
        return any(due - cycle <= margin for due, _ in self.late.values())

    def sample(self, cycle):
        device = self.device
        for kind, (due, update) in list(self.late.items()):
            if cycle >= due:
                device.pending_updates[kind].append(update)
                del self.late[kind]
        if self.cycles is None:
            return
        if self.fall is None:
            self.fall = cycle
            self.late.clear()
            device.link_up.value = 0
            device.link = False
            for queue in device.pending_updates.values():
                queue.clear()
            device.pending_returns.clear()
            for valid, _, _ in device.fc.values():
                valid.value = 0
            self.bench.contain(cycle + 1, f"link_up low for {self.cycles} cycles")
        elif cycle == self.fall + self.cycles:
            for kind, credits in self.credits.items():
                self.bench.env.set_credits(PORT, kind, *credits)
            device.bring_link_up()

            # Hold back the first update of some types
            for kind, delay in self.delays.items():
                if delay:
                    self.late[kind] = (cycle + delay, device.pending_updates[kind].pop())
            self.cycles = None


class CreditTrafficBench:
    """Host writes, doorbells, host reads and device reads on port 0 under small partner limits."""

    def __init__(self, dut):
        self.dut = dut
        self.env = OdrEnv(dut, seed_from_env() + RANDOM_SEED_OFFSET)
        self.rng = self.env.rng
        self.failures = []
        self.stop = False
        self.paused = False
        self.inbound_paused = False
        self.busy = 0
        self.tag = 0
        self.trigger = None
        self.met = None
        self.errors_seen = 0
        self.counts = {kind: 0 for kind in HOST_KINDS + ("device_read",)}

    def error(self, text):
        log.error("%s", text)
        self.failures.append(text)

    def check(self, condition, text):
        if not condition:
            self.error(text)
        return condition

    async def start(self):
        env = self.env
        rng = self.rng
        self.mps = rng.randrange(2)
        self.mps_credits = (128 << self.mps) // 16
        for kind, credits in partner_credits(rng, self.mps_credits).items():
            env.set_credits(PORT, kind, *credits)
        self.ledger = PartnerLedger(env, PORT)
        self.tx = contain.TxWatch(env, PORT)
        contain.ApbWatch(env, self.software_trigger_seen)
        self.link_drop = LinkDrop(self)
        self.stream = {name: getattr(env.dut, f"p{PORT}_tx_{name}") for name in ("valid", "ready")}
        await env.start()
        env.attach_rx_drivers(gap=0.05, start="random")
        self.reads = ReadModel(env.model, env.devices).attach(env)

        # Configure the port, its partner and the device-side memories
        rcb128 = rng.randrange(2)
        boundary_code = rng.randrange(3)
        hold = rng.choice((16, 32, 64))
        await env.setup_port(PORT, mps=self.mps, rcb128=rcb128, cpl_boundary=boundary_code)
        await env.setup_memory_window(PORT, system.axi_base(PORT), system.pcie_base(PORT), system.WINDOW_LOG2,
                                      combine=True)
        await env.setup_config_window(PORT, system.config_base(PORT))
        await env.setup_doorbells(PORT, system.doorbell_address(PORT, 0), system.DOORBELL_STRIDE_LOG2,
                                  system.DOORBELL_COUNT)
        await env.set_hold(PORT, hold)
        device = env.devices[PORT]
        device.attach_completer(env.rx[PORT])
        device.completer_id = env.model.settings[PORT].sec_bus << 8
        device.rcb_bytes = 128 if rcb128 else 64
        device.cpl_delay = (2, 60)
        device.split = 0.5
        device.reorder = True
        for offset in range(system.HOST_SPAN):
            device.memory[system.pcie_base(PORT) + offset] = rng.randrange(256)
        self.inbound = InboundModel(PORT, self.mps)
        self.boundary = completion_boundary(boundary_code, rcb128, self.mps)
        data = rng.randbytes(system.DMA_SPAN)
        env.dma[PORT].write(system.dma_read_base(PORT), data)
        for index, value in enumerate(data):
            self.inbound.memory[system.dma_read_base(PORT) + index] = value
        self.cpl = system.CompletionPort(self, PORT)
        env.set_host_backpressure(w_gap=0.05, b_stall=0.1)
        log.info("port %d: MPS %d, RCB %d, completion boundary %d, hold %d, partner credits %s", PORT,
                 128 << self.mps, device.rcb_bytes, self.boundary, hold, device.initial)

    # Traffic lanes
    async def host_lane(self):
        rng = random.Random(self.rng.random())
        while not self.stop:
            if self.paused:
                await ClockCycles(self.dut.clk, 8)
                continue
            kind = rng.choices(HOST_KINDS, weights=HOST_WEIGHTS)[0]
            self.counts[kind] += 1
            self.busy += 1
            try:
                await self.host_operation(rng, kind)
            finally:
                self.busy -= 1
            if rng.random() < 0.1:
                await ClockCycles(self.dut.clk, rng.randint(1, 40))

    async def host_operation(self, rng, kind):
        env = self.env
        awid = rng.randrange(16)
        base = system.axi_base(PORT)
        offset = rng.randrange(system.HOST_SPAN)
        if system.DOORBELL_OFFSET <= offset < DOORBELL_END:
            offset = DOORBELL_END + (offset - system.DOORBELL_OFFSET)
        room = 0x1000 - (offset & 0xFFF)
        config = system.config_base(PORT) + reads.ecam_offset(0, rng.randrange(8), rng.randrange(1024))
        if kind == "write":
            size = rng.randrange(6)
            length = max(1, min(rng.randint(1, 256), room, system.MAX_BEATS << size))
            if offset < DOORBELL_END and offset + length > system.DOORBELL_OFFSET:
                length = system.DOORBELL_OFFSET - offset
            await env.host_write(base + offset, rng.randbytes(length), awid=awid, size=size)
        elif kind == "doorbell":
            number = rng.randrange(HOT_DOORBELLS) if rng.random() < 0.7 else rng.randrange(system.DOORBELL_COUNT)
            await env.host_write(system.doorbell_address(PORT, number), rng.randbytes(4), awid=awid, size=2)
        elif kind == "barrier":
            await env.host_write(base + (offset & ~3), rng.randbytes(4), awid=awid, size=2,
                                 cache=system.BARRIER_CACHE)
        elif kind == "read":
            size = rng.randrange(6)
            length = max(1, min(rng.randint(1, 512), room, 2 * system.MAX_BEATS << size))
            await env.host_read(base + offset, length, arid=awid, size=size)
        elif kind == "config_read":
            await env.host_read(config, 4, arid=awid, size=2)
        else:
            await env.host_write(config, rng.randbytes(4), awid=awid, size=2)

    def next_tag(self):
        self.tag = (self.tag + 1) % 256
        return self.tag

    def send_device_read(self, count, offset):
        """Send an MRd from the device and register the CplDs that must answer it."""
        tlp = system.make_mrd(system.dma_read_base(PORT) + offset, count, self.next_tag())
        label = f"port {PORT} MRd {tlp.address:#x} len {tlp.length} tag {tlp.tag}"
        outcome = self.inbound.expect(tlp)
        self.check(outcome.kind == "read", f"{label}: the inbound model takes it as {outcome.kind}")
        self.cpl.expect(tlp, dma_completions(tlp, self.boundary, self.inbound.read_bytes), label)
        self.env.rx[PORT].send(tlp)
        self.counts["device_read"] += 1
        return tlp.tag

    async def inbound_lane(self):
        rng = random.Random(self.rng.random())
        while not self.stop:
            if self.paused or self.inbound_paused or len(self.cpl.owed()) >= INBOUND_OUTSTANDING:
                await ClockCycles(self.dut.clk, 8)
                continue
            count = 0 if rng.random() < ZERO_LENGTH_READS else rng.randint(1, INBOUND_BYTES)
            offset = rng.randrange(system.DMA_SPAN - 0x1000)
            self.send_device_read(min(count, 0x1000 - (offset & 0xFFF)), offset)
            await ClockCycles(self.dut.clk, rng.randint(4, 60))

    async def backpressure_lane(self):
        rng = random.Random(self.rng.random())
        device = self.env.devices[PORT]
        while not self.stop:
            self.env.set_tx_ready(rng.choice(TX_READY_CHOICES), stall_length=TX_STALL_CYCLES, ports=[PORT])
            device.return_delay = rng.choice(RETURN_DELAYS)
            await ClockCycles(self.dut.clk, rng.randint(*BACKPRESSURE_CYCLES))

    # Containment bookkeeping, run in the trigger cycle
    def software_trigger_seen(self, port, cycle, label):
        if port == PORT:
            self.contain(cycle, label)

    def contain(self, cycle, label):
        if self.trigger is not None:
            return
        env = self.env
        self.trigger = cycle
        self.paused = True
        self.met = dict(in_tlp=self.tx.in_tlp,
                        waiting=bool(int(self.stream["valid"].value) and not int(self.stream["ready"].value)))
        env.model.contain(PORT)
        self.reads.contain(PORT, cycle)
        for waiting in env.model.outstanding_b.values():
            for write in waiting:
                if write.port == PORT and write.kind == "config":
                    write.expected = None
        self.tx.arm(cycle, label)
        self.cpl.contain()
        device = env.devices[PORT]
        device.cpl_queue.clear()
        device.forget_outstanding()
        log.info("cycle %d: port %d %s, TLP on the stream %s, beat waiting for tx_ready %s", cycle, PORT, label,
                 self.met["in_tlp"], self.met["waiting"])

    async def aim(self, aim):
        """Wait until a TLP is in progress or a beat waits for tx_ready, as aim asks."""
        if aim == "mid_tlp":
            return await corner.wait_until(self.env, lambda: self.tx.in_tlp, AIM_CYCLES)
        if aim == "waiting":
            return await corner.wait_until(
                self.env, lambda: int(self.stream["valid"].value) and not int(self.stream["ready"].value), AIM_CYCLES)
        return True

    async def quiet_receive(self):
        """Stop the receive stream before a fall of link_up, since the data link layer presents no beat then."""
        env = self.env
        driver = env.rx[PORT]
        self.inbound_paused = True
        env.devices[PORT].withhold_completions = True
        quiet = await corner.wait_until(env, lambda: not driver.busy and driver.np_released == driver.np_sent,
                                        DRAIN_WAIT_CYCLES, step=4)
        self.check(quiet, f"receive stream busy {driver.busy}, {driver.np_sent} NP requests and "
                          f"{driver.np_released} rx_np_release pulses {DRAIN_WAIT_CYCLES} cycles before the fall")

    async def drop_link(self, cycles):
        """Hold link_up low for a number of sampled cycles, and bring the partner up with new initial limits."""
        env = self.env
        done = len(self.ledger.falls)
        delays = {kind: self.rng.randint(*LATE_UPDATE_CYCLES) if self.rng.random() < LATE_UPDATES else 0
                  for kind in CREDIT_TYPES}
        self.link_drop.arm(cycles, partner_credits(self.rng, self.mps_credits), delays)
        log.info("cycle %d: first updates after the rise held back %s cycles", env.cycle, delays)
        risen = await corner.wait_until(env, lambda: len(self.ledger.falls) > done and self.ledger.falls[-1][1],
                                        cycles + 8)
        if self.check(risen, f"link_up did not rise again within {cycles + 8} cycles"):
            fall, rise = self.ledger.falls[-1]
            self.check(rise - fall == cycles, f"link_up sampled low from cycle {fall} to {rise}, expected "
                                              f"{cycles} cycles")

    # Quiet points
    async def quiet(self, where):
        """Wait until nothing is in flight and every credit return has reached the block."""
        env = self.env
        device = env.devices[PORT]
        driver = env.rx[PORT]

        def idle():
            return (self.busy == 0 and env.host_idle() and not driver.busy and not self.cpl.owed()
                    and device.idle() and not int(self.stream["valid"].value) and not device.pending_returns
                    and not any(device.pending_updates.values())
                    and not self.link_drop.due_within(env.cycle, LATE_UPDATE_MARGIN))

        done = await corner.wait_until(env, idle, SETTLE_WAIT_CYCLES, step=4)
        if not self.check(done, f"{where}: traffic still in flight after {SETTLE_WAIT_CYCLES} cycles, "
                                f"{self.busy} host operations, {len(self.cpl.owed())} device reads unanswered, "
                                f"receive stream busy {driver.busy}, {len(device.pending_returns)} credit returns "
                                "owed"):
            await log_port_state(env)
            return False
        await ClockCycles(self.dut.clk, QUIET_SETTLE_CYCLES)
        await self.check_credit_registers(where)
        return True

    async def check_credit_registers(self, where):
        """Compare CREDIT_*_USED and CREDIT_*_LIMIT with the partner's counts and the limits it gave."""
        env = self.env
        used = await read_used(env)
        for kind in CREDIT_TYPES:
            self.check(used[kind] == self.ledger.used(kind),
                       f"{where}: {USED_REGISTERS[kind]} {used[kind]}, the partner received {self.ledger.used(kind)} "
                       "in this up period")
            limits = self.ledger.limits[kind]
            fields = await env.reg_read_fields(LIMIT_REGISTERS[kind], PORT)
            if limits is None:
                self.check(fields["INIT"] == 0, f"{where}: {LIMIT_REGISTERS[kind]} {fields} with no update given")
                continue
            expected = {"INIT": 1, "HDR_INF": int(limits[0] is None), "DATA_INF": int(limits[1] is None)}
            for name, limit in zip(REGISTER_FIELDS, limits):
                if limit is not None:
                    expected[name] = limit
            seen = {name: fields[name] for name in expected}
            self.check(seen == expected, f"{where}: {LIMIT_REGISTERS[kind]} {seen}, the partner gave {expected}")
        log.info("cycle %d: %s, consumed %s, limits %s", env.cycle, where, used, self.ledger.limits)

    # Episodes of containment and release
    async def episode(self, number, kind):
        env = self.env
        rng = self.rng
        aim = rng.choice(AIMS)
        where = f"episode {number}"
        if kind == "software":
            label = "software trigger"
            code = contain.ERR_SW_TRIGGER
            reached = await self.aim(aim)
            await env.reg_write_fields("CONTAIN_CTRL", PORT, TRIGGER=1)
        else:
            label = f"link_up low for {kind} cycles"
            code = contain.ERR_LINK_DOWN
            await self.quiet_receive()
            reached = await self.aim(aim)
            await self.drop_link(kind)
        seen = await corner.wait_until(env, lambda: self.trigger is not None, TRIGGER_SEEN_CYCLES)
        self.check(seen, f"{where}: {label} not seen by the bench")
        met = self.met

        # Let the host see every answer, then forget what the device still owed
        settled = await corner.wait_until(env, lambda: self.busy == 0 and env.host_idle(), SETTLE_WAIT_CYCLES,
                                          step=4)
        self.check(settled, f"{where}: host operations still open {SETTLE_WAIT_CYCLES} cycles after the {label}")
        device = env.devices[PORT]
        device.cpl_queue.clear()
        device.forget_outstanding()
        device.withhold_completions = False
        await self.quiet(f"{where}, contained by the {label}")
        status = await env.reg_read_fields("CONTAIN_STATUS", PORT)
        errors = await env.reg_read("ERR_STATUS", PORT)
        self.check(status["CONTAINED"] == 1 and status["LINK_UP"] == 1,
                   f"{where}: CONTAIN_STATUS {status} after the {label}")
        self.check(errors == 1 << code, f"{where}: ERR_STATUS {errors:#06x} after the {label}, expected "
                                        f"{1 << code:#06x}")
        await env.reg_write("ERR_STATUS", contain.ALL_CODES, PORT)
        await env.reg_write("ERR_LOG", contain.LOG_VALID, PORT)

        # Release once drained, then send traffic of every type
        drained = await self.release(where)
        await self.probe(where, env.cycle)
        self.inbound_paused = False
        self.paused = False
        log.info("cycle %d: %s, %s aimed at %s (reached %s), met %s, released after %s cycles to drain", env.cycle,
                 where, label, aim, reached, met, drained)

    async def release(self, where):
        env = self.env
        start = env.cycle
        drained = None
        while env.cycle - start < DRAIN_WAIT_CYCLES:
            if (await env.reg_read_fields("CONTAIN_STATUS", PORT))["DRAINED"]:
                drained = env.cycle - start
                break
        self.check(drained is not None, f"{where}: DRAINED not set within {DRAIN_WAIT_CYCLES} cycles")
        await env.reg_write_fields("CONTAIN_CTRL", PORT, ARM=1)
        status = await env.reg_read_fields("CONTAIN_STATUS", PORT)
        self.check(status["ARMED"] == 1, f"{where}: ARMED not set after ARM, {status}")
        await env.reg_write_fields("CONTAIN_CTRL", PORT, RELEASE=1)
        await ClockCycles(self.dut.clk, RELEASE_WAIT_CYCLES)
        status = await env.reg_read_fields("CONTAIN_STATUS", PORT)
        self.check(status["CONTAINED"] == 0 and status["ARMED"] == 0, f"{where}: after RELEASE {status}")

        # Start the books of the port again
        env.model.release(PORT)
        self.reads.release(PORT)
        self.cpl.release()
        self.tx.close()
        env.devices[PORT].forget_outstanding()
        self.trigger = None
        return drained

    async def probe(self, where, released):
        """Send a write, a doorbell, a host read, a configuration read and a device read, and wait for each."""
        env = self.env
        rng = self.rng
        base = system.axi_base(PORT)
        offset = rng.randrange(DOORBELL_END, system.HOST_SPAN - PROBE_BYTES) & ~(PROBE_BYTES - 1)
        config = system.config_base(PORT) + reads.ecam_offset(0, rng.randrange(8), rng.randrange(1024))
        tag = self.send_device_read(PROBE_BYTES, rng.randrange(system.DMA_SPAN // PROBE_BYTES) * PROBE_BYTES)
        tasks = [
            ("write", env.host_write_nowait(base + offset, rng.randbytes(PROBE_BYTES), awid=1)),
            ("doorbell", env.host_write_nowait(system.doorbell_address(PORT, rng.randrange(HOT_DOORBELLS)),
                                               rng.randbytes(4), awid=2, size=2)),
            ("barrier", env.host_write_nowait(base + offset + PROBE_BYTES - 4, rng.randbytes(4), awid=1, size=2,
                                              cache=system.BARRIER_CACHE)),
            ("read", cocotb.start_soon(env.host_read(base + rng.randrange(system.HOST_SPAN // PROBE_BYTES)
                                                     * PROBE_BYTES, PROBE_BYTES, arid=3))),
            ("config_read", cocotb.start_soon(env.host_read(config, 4, arid=4, size=2))),
        ]
        for name, task in tasks:
            done = await corner.wait_until(env, task.done, SETTLE_WAIT_CYCLES, step=4)
            if self.check(done, f"{where}: {name} after the release unanswered after {SETTLE_WAIT_CYCLES} cycles"):
                response = task.result()
                self.check(response.resp == OKAY, f"{where}: {name} after the release answered {response.resp}")
        answered = await corner.wait_until(env, lambda: tag not in self.cpl.pending, SETTLE_WAIT_CYCLES, step=4)
        self.check(answered, f"{where}: device read tag {tag} after the release not answered")
        await self.quiet(f"{where}, after the release")
        sent = {kind: self.ledger.sent_since(kind, released) for kind in CREDIT_TYPES}
        self.check(all(sent.values()), f"{where}: TLPs received whole after the release {sent}")
        self.check(not env.model.pending(), f"{where}: {env.model.pending()} bytes written after the release not "
                                            "at the device")
        self.check(self.reads.idle(), f"{where}: host reads still open after the release")
        self.check_models(where)

    def check_models(self, where):
        """Fail at the first quiet point after the model or a watch reports an error."""
        errors = self.env.errors() + self.reads.errors + self.ledger.errors + self.tx.errors + self.env.rx[PORT].errors
        if len(errors) > self.errors_seen:
            self.error(f"{where}: {len(errors) - self.errors_seen} errors of the models and watches, first: "
                       f"{errors[self.errors_seen]}")
        self.errors_seen = len(errors)

    async def finish(self):
        env = self.env
        await self.quiet("end of traffic")
        status = await env.reg_read_fields("CONTAIN_STATUS", PORT)
        self.check(status["CONTAINED"] == 0, f"port {PORT} contained at the end: {status}")
        tags = await env.reg_read_fields("TAG_STATUS", PORT)
        self.check(tags["IN_USE"] == 0, f"TAG_STATUS {tags} at rest")
        for port in range(env.num_ports):
            errors = await env.reg_read("ERR_STATUS", port)
            self.check(errors == 0, f"port {port}: ERR_STATUS {errors:#06x} at the end")
        driver = env.rx[PORT]
        self.check(driver.np_released == driver.np_sent,
                   f"{driver.np_sent} NP requests received, {driver.np_released} rx_np_release pulses")
        for state in self.cpl.owed()[:4]:
            self.error(f"{state['label']}: {len(state['completions'])} completions missing")

        # Run the final checks of the models, whose errors check_models reports with those of the watches
        self.reads.final_check()
        try:
            env.finish()
        except AssertionError:
            pass
        self.check_models("end of traffic")
        ledger = self.ledger
        log.info("host operations %s", self.counts)
        log.info("TLPs received whole %s, %s of them taking the last credit of a limit", ledger.received,
                 ledger.at_limit)
        log.info("TLPs discarded: %d nullified, %d ended whole but begun before the fall or with link_up low, %d "
                 "judged beyond the limits at their start", ledger.nullified, len(ledger.cut_off), len(ledger.excused))
        for text in ledger.cut_off + ledger.excused:
            log.info("  discarded: %s", text)
        for label, delay, _ in self.tx.figures:
            log.info("%s: latest TLP start %s cycles after the trigger", label, "none" if delay is None else delay)
        stats = self.reads.stats
        log.info("%d host reads, %d segments, %d configuration reads, %d error beats, %d device reads", stats["reads"],
                 stats["segments"], stats["config"], stats["errors"], self.counts["device_read"])
        if self.failures:
            raise AssertionError(f"{len(self.failures)} checks failed, first: {self.failures[0]}")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_contain_credits_random(dut):
    bench = CreditTrafficBench(dut)
    env = bench.env
    await bench.start()
    lanes = [cocotb.start_soon(bench.host_lane()) for _ in range(HOST_LANES)]
    lanes += [cocotb.start_soon(bench.inbound_lane()), cocotb.start_soon(bench.backpressure_lane())]
    episodes = list(EPISODES)
    bench.rng.shuffle(episodes)
    log.info("episodes %s", episodes)
    for number, kind in enumerate(episodes):
        await ClockCycles(dut.clk, bench.rng.randint(*TRAFFIC_CYCLES))
        await bench.episode(number, kind)
    await ClockCycles(dut.clk, bench.rng.randint(*TRAFFIC_CYCLES))

    # Stop the lanes and let the stream run free
    bench.stop = True
    await corner.wait_until(env, lambda: all(lane.done() for lane in lanes), SETTLE_WAIT_CYCLES, step=8)
    env.set_tx_ready(1.0)
    await bench.finish()
