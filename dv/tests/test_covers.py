# Directed tests for rare checker conditions

import logging
import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from odr_device import MEMORY_READS  # noqa: E402
from odr_env import OdrEnv, seed_from_env  # noqa: E402
from cocotbext.pcie.core.tlp import CplStatus, Tlp, TlpType  # noqa: E402
from cocotbext.pcie.core.utils import PcieId  # noqa: E402
from odr_error_model import ERR_POISONED, ERR_UNEXPECTED_CPL, ERR_UNSUPPORTED, TRIGGER_RESET  # noqa: E402
from odr_inbound_model import dma_completions  # noqa: E402
from odr_model import DECERR, OKAY, ReadModel  # noqa: E402
from test_contain import (SLVERR, TIMEOUT_US, WINDOW_LOG2, axi_base, dma_base, make_completion,  # noqa: E402
                          make_mrd, make_mwr, pcie_base)
from test_error_counts import CountBench, wait_for  # noqa: E402
from test_inbound_edges import HIGH_BASE, EdgeBench  # noqa: E402

log = logging.getLogger("cocotb.odr.covers")

# Cycles that the transmit stream stays held after the checked completion, which keeps the whole hold inside the
# 192-cycle stall limit of the error bench
HELD_CYCLES = 60

BARRIER_CACHE = 0b0010
READS_PER_ID = 8
MISS_BASE = 0x6000_0000


def atomic(kind, tag, dws, td=False):
    """An AtomicOp request, which the block answers with UR."""
    tlp = Tlp()
    tlp.fmt_type = kind
    tlp.requester_id = PcieId.from_int(0x0100)
    tlp.tag = tag
    tlp.length = dws
    tlp.first_be = 0xF
    tlp.last_be = 0xF if dws > 1 else 0
    tlp.address = HIGH_BASE + 0x800 + 0x20 * tag
    tlp.data = bytearray(range(4 * dws))
    tlp.td = td
    return tlp


def digest_mrd(tag):
    tlp = make_mrd(HIGH_BASE + 0x100 * tag, 8, tag=tag)
    tlp.td = True
    return tlp


# Non-posted requests of 5 to 8 DWs, each ending in DW0 to DW3 when it starts at DW4
NP_SHAPES = [
    ("MRd with a 4-DW header and digest", digest_mrd),
    ("FetchAdd of 64 bits, 1 DW", lambda tag: atomic(TlpType.FETCH_ADD_64, tag, 1)),
    ("FetchAdd of 64 bits, 2 DWs", lambda tag: atomic(TlpType.FETCH_ADD_64, tag, 2)),
    ("CAS of 64 bits, 4 DWs", lambda tag: atomic(TlpType.CAS_64, tag, 4)),
    ("Swap of 32 bits with digest", lambda tag: atomic(TlpType.SWAP, tag, 1, td=True)),
]


class RxStarts:
    """Cycle of every TLP start taken on one receive stream."""

    def __init__(self, env, port):
        self.env = env
        self.signals = {name: getattr(env.dut, f"p{port}_rx_{name}") for name in ("valid", "ready", "sop")}
        self.cycles = []
        env.cycle_listeners.append(self.sample)

    def sample(self, cycle):
        if self.env.in_reset:
            return
        if all(int(signal.value) for signal in self.signals.values()):
            self.cycles.append(cycle)


async def held_read(bench, address, length, arid):
    """Start a host read and return its task and the MRd that reached the device, left unanswered."""
    env = bench.env
    port = bench.port
    requests = []

    def listener(_, record):
        if record.tlp.fmt_type in MEMORY_READS:
            requests.append(record.tlp)

    env.devices[port].np_listeners.append(listener)
    task = cocotb.start_soon(env.host_read(address, length, arid=arid))
    await wait_for(env, lambda: requests, 400)
    env.devices[port].np_listeners.remove(listener)
    return task, (requests[0] if requests else None)


# A poisoned MWr ending in DW0 and a poisoned CplD starting at DW4 of the same beat report together
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_poisoned_write_and_completion_one_beat(dut):
    bench = CountBench(dut)
    await bench.start()
    env = bench.env
    port = bench.port
    rx = env.rx[port]
    starts = RxStarts(env, port)

    for round_number, length in enumerate((32, 96)):
        await bench.begin_round()
        label = f"{length}-byte read"
        read, request = await held_read(bench, axi_base(port) + 0x5000 + 0x200 * round_number, length, 5)
        if not bench.check(request is not None, f"{label}: the host read never reached the device"):
            break

        # Send the MWr from DW4 so that it ends in DW0, then the CplD from DW4 of that beat
        completion = make_completion(request, bytes(4 * request.length))
        completion.ep = True
        write = make_mwr(bench.rng, dma_base(0) + 0x7800 + 0x100 * round_number, 2, ep=True)
        aws = bench.dma[port].aw_count
        shared = len(bench.beats.shared)
        ends = len(bench.beats.ends)
        first = len(starts.cycles)
        rx.send(write, start=4)
        rx.send(completion, start=4)
        result = await read
        await rx.wait_idle()
        await env.wait_cycles(8)

        # Check that the completion started in the beat where the MWr ended
        shared_beat = bench.beats.ends[ends] if len(bench.beats.ends) > ends else None
        together = starts.cycles[first + 1:first + 2] == [shared_beat]
        if not bench.check(len(bench.beats.shared) == shared + 1 and together,
                           f"{label}: the MWr and the CplD did not share a beat"):
            continue
        log.info("%s: poisoned MWr ends and poisoned CplD starts in the beat of cycle %d", label, shared_beat)
        bench.check(int(result.resp) == SLVERR, f"{label}: read answered {result.resp}, expected SLVERR")
        bench.check(bench.dma[port].aw_count == aws, f"{label}: the poisoned MWr was written to host memory")

        # Report both in one cycle, the older MWr first
        bench.errors.error(port, ERR_POISONED, shared_beat, bench.header_of(write), order=0)
        bench.errors.error(port, ERR_POISONED, shared_beat, bench.header_of(completion), order=1)
        await bench.compare(label)
        await bench.end_round()
    bench.finish()


# A completion that only the completion checks find, selected to contain, while a posted beat waits for tx_ready
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_checked_completion_meets_waiting_beat(dut):
    bench = CountBench(dut)
    await bench.start()
    env = bench.env
    port = bench.port
    rx = env.rx[port]
    starts = RxStarts(env, port)
    trigger = TRIGGER_RESET | 1 << ERR_UNEXPECTED_CPL

    for round_number, extra in enumerate((4, 64)):
        await bench.begin_round(trigger)
        label = f"byte count {extra} above the request"
        read, request = await held_read(bench, axi_base(port) + 0x6000 + 0x200 * round_number, 32, 6)
        if not bench.check(request is not None, f"{label}: the host read never reached the device"):
            break

        # Leave a posted beat waiting for tx_ready
        env.set_tx_ready(0.0, ports=[port])
        for index in range(4):
            result = await env.host_write(axi_base(port) + 0x10000 + 0x1000 * round_number + 0x40 * index,
                                          bench.rng.randbytes(64), awid=index)
            bench.check(int(result.resp) == OKAY, f"{label}: write {index} answered {result.resp} before the "
                                                  "completion")
        if not bench.check(await bench.wait_offered(port, 400), f"{label}: no beat waiting for tx_ready"):
            env.set_tx_ready(1.0, ports=[port])
            break

        # Send a CplD whose byte count fails the MRd check, which the header screen passes
        completion = make_completion(request, bytes(4 * request.length))
        completion.byte_count = 4 * request.length + extra
        first = len(starts.cycles)
        rx.send(completion, start=0)
        await rx.wait_idle()
        await env.wait_cycles(HELD_CYCLES)
        valid = int(getattr(dut, f"p{port}_tx_valid").value)
        bench.check(valid == 1, f"{label}: the waiting beat was withdrawn while tx_ready was low")
        if not bench.check(len(starts.cycles) > first, f"{label}: the CplD never started on the receive stream"):
            break

        # The checks judge it 5 or more cycles after its first beat, and the waiting beat leaves nullified
        bench.triggered(port, starts.cycles[first] + 5, label)
        env.model.contain(port)
        env.set_tx_ready(1.0, ports=[port])
        result = await read
        await env.wait_cycles(100)
        watch = bench.tx[port]
        bench.check(watch.after == 1 and watch.ended,
                    f"{label}: {watch.after} beats left after tx_ready returned, expected one nullified end")
        bench.check(int(result.resp) == SLVERR, f"{label}: read answered {result.resp}, expected SLVERR")
        bench.errors.error(port, ERR_UNEXPECTED_CPL, starts.cycles[first] + 5, bench.header_of(completion))
        await bench.compare(label)
        await bench.end_round()
        env.model.release(port)
    await bench.check_writes_land(port)
    bench.failures.extend(env.model.errors)
    bench.finish()


# Start an environment with port 0 and its memory window
async def window_env(dut, seed_offset):
    env = OdrEnv(dut, seed_from_env() + seed_offset)
    await env.start()
    await env.setup_port(0)
    await env.setup_memory_window(0, axi_base(0), pcie_base(0), WINDOW_LOG2)
    return env


# Host reads answered locally, more than the read return takes at once, with RREADY held low
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_local_reads_backlog(dut):
    env = await window_env(dut, 41)
    reads = ReadModel(env.model, env.devices).attach(env)
    channel = env.host.read_if.r_channel

    # Four reads per ID are all taken, and with eight per ID AR stops once the first ID has eight
    for count, expected in ((64, 64), (128, 16 * (READS_PER_ID - 1) + 1)):
        channel.pause = True
        before = reads.stats["reads"]
        tasks = [cocotb.start_soon(env.host_read(MISS_BASE + 0x100 * count + 0x40 * index, 32, arid=index % 16))
                 for index in range(count)]
        await env.wait_cycles(400)
        accepted = reads.stats["reads"] - before
        log.info("%d decode-miss reads on 16 IDs: %d accepted with RREADY low, %d expected", count, accepted,
                 expected)
        assert accepted == expected, f"{count} reads: {accepted} AR handshakes with RREADY low, expected {expected}"
        channel.pause = False
        for task in tasks:
            result = await task
            assert int(result.resp) == DECERR, f"decode-miss read answered {result.resp}"
    await env.wait_host()
    reads.final_check()
    env.model.errors.extend(reads.errors)
    env.finish()


# Writes whose AW runs ahead of its W beats, to a port whose ring is full
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_writes_ahead_of_decode(dut):
    env = await window_env(dut, 43)
    rng = env.rng
    await env.set_hold(0, 2000)
    device = env.devices[0]
    channel = env.host.write_if.w_channel
    for round_number in range(2):
        full = round_number == 1
        if full:
            device.withhold_types.add("p")
        channel.pause = True
        tasks = [env.host_write_nowait(axi_base(0) + 0x20000 * (round_number + 1) + 0x40 * index,
                                       rng.randbytes(4), awid=index % 16, size=2) for index in range(40)]
        await env.wait_cycles(100)
        channel.pause = False
        await env.wait_cycles(200)
        if full:
            device.release_credits(["p"])
        for task in tasks:
            result = await task
            assert int(result.resp) == OKAY, f"round {round_number}: write answered {result.resp}"
        log.info("round %d: 40 writes with W held back%s", round_number, ", ring full" if full else "")
    await env.host_write(axi_base(0) + 0x8000, rng.randbytes(4), cache=BARRIER_CACHE)
    await env.drain()
    env.finish()


# Single-beat writes that each open a line, back to back from an empty ring
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_ring_last_slot(dut):
    env = await window_env(dut, 47)
    rng = env.rng
    await env.set_hold(0, 4000)
    device = env.devices[0]
    line = 0
    for round_number in range(6):
        withheld = round_number % 2 == 1
        if withheld:
            device.withhold_types.add("p")
        tasks = []
        for index in range(env.wcb_lines + 2 + round_number):
            line += 1
            tasks.append(env.host_write_nowait(axi_base(0) + 0x40 * line, rng.randbytes(32), awid=index % 16))
        await env.wait_cycles(100)
        if withheld:
            device.release_credits(["p"])
        for task in tasks:
            result = await task
            assert int(result.resp) == OKAY, f"round {round_number}: write answered {result.resp}"

        # Send the ring out before the next round, so that every round starts from an empty ring
        await env.host_write(axi_base(0) + 0x8000 + 0x40 * round_number, rng.randbytes(4), cache=BARRIER_CACHE)
        log.info("round %d: %d single-beat writes to new lines%s, %d MWr TLPs so far", round_number, len(tasks),
                 " with posted credits withheld" if withheld else "", device.tlps)
    await env.drain()
    env.finish()


# Chains of non-posted requests of every shape pair, each beat ending one request in DW0 to DW3 and starting the next
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_np_shapes_in_shared_beats(dut):
    bench = EdgeBench(dut)
    await bench.start()
    env = bench.env
    port = bench.port
    rx = env.rx[port]
    ram = env.dma[port]
    ram.write(HIGH_BASE, bench.rng.randbytes(0x1000))
    await bench.begin_round()
    for first_name, first in NP_SHAPES:
        since = len(env.devices[port].received)
        shared = len(bench.beats.shared)
        ends = len(bench.beats.ends)
        releases = bench.releases
        chain = [first(0)] + [make(1 + index) for index, (_, make) in enumerate(NP_SHAPES)]
        for index, tlp in enumerate(chain):
            rx.send(tlp, start=4 if index == 0 else "dense")
        await rx.wait_idle()
        await wait_for(env, lambda: len(bench.completions(since)) >= sum(
            len(dma_completions(tlp, bench.boundary, ram.read)) if tlp.fmt_type == TlpType.MEM_READ_64 else 1
            for tlp in chain), 2000)
        await env.wait_cycles(40)
        label = f"{first_name} followed by every shape"
        run = len(bench.beats.shared) - shared
        bench.check(run == len(chain) - 1, f"{label}: {run} shared beats, expected {len(chain) - 1}")
        bench.check(bench.releases - releases == len(chain),
                    f"{label}: {bench.releases - releases} rx_np_release pulses for {len(chain)} requests")

        # Answer every request in its place, an MRd with its data and an AtomicOp with UR
        expected = []
        for tlp in chain:
            if tlp.fmt_type == TlpType.MEM_READ_64:
                expected += [(tlp, want) for want in dma_completions(tlp, bench.boundary, ram.read)]
            else:
                expected.append((tlp, None))
        seen = bench.completions(since)
        bench.check(len(seen) == len(expected), f"{label}: {len(seen)} completions, expected {len(expected)}")
        for (request, want), record in zip(expected, seen):
            tlp = record.tlp
            if want is None:
                ok = tlp.fmt_type == TlpType.CPL and tlp.status == CplStatus.UR and tlp.byte_count == 4 and \
                    tlp.lower_address == 0
            else:
                ok = tlp.fmt_type == TlpType.CPL_DATA and tlp.status == CplStatus.SC and \
                    tlp.byte_count == want.byte_count and tlp.lower_address == want.lower_address and \
                    bytes(tlp.data)[:want.size] == want.data[:want.size]
            if not bench.check(ok and tlp.tag == request.tag,
                               f"{label}: completion {tlp.fmt_type.name} tag {tlp.tag:#04x} status {tlp.status} "
                               f"byte count {tlp.byte_count} for {request.fmt_type.name} tag {request.tag:#04x}"):
                break
        for index, tlp in enumerate(chain):
            if tlp.fmt_type != TlpType.MEM_READ_64:
                bench.errors.error(port, ERR_UNSUPPORTED, bench.beats.ends[ends + index], bench.header_of(tlp),
                                   order=index)
        log.info("%s: %d requests over %d shared beats, %d completions", label, len(chain), run, len(seen))
    await bench.compare("AtomicOps in shared beats")
    bench.finish()
