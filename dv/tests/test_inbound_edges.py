# Inbound edge cases

import logging
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiResp
from cocotbext.pcie.core.tlp import CplStatus, TlpType

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from odr_error_model import ERR_AXI, TRIGGER_RESET  # noqa: E402
from odr_inbound_model import completion_boundary, dma_completions  # noqa: E402
from odr_watch import port_signals  # noqa: E402
from test_contain import TIMEOUT_US, dma_base, make_mrd, make_mwr  # noqa: E402
from test_error_counts import CountBench, wait_for  # noqa: E402

log = logging.getLogger("cocotb.odr.edges")

HIGH_BASE = 0x1_2000_0000
MSI_BASE = 0xFEE0_0000
MSI_MASK = 0xFFF0_0000
READS_OUTSTANDING = 64
COMPLETION_TYPES = {TlpType.CPL, TlpType.CPL_DATA}


class MsiWatch:
    """Every message accepted on the interrupt output."""

    def __init__(self, env):
        self.env = env
        self.messages = []
        env.cycle_listeners.append(self.sample)

    def sample(self, cycle):
        dut = self.env.dut
        if self.env.in_reset or not (int(dut.msi_valid.value) and int(dut.msi_ready.value)):
            return
        self.messages.append((cycle, int(dut.msi_port.value), int(dut.msi_addr.value), int(dut.msi_data.value)))


class EdgeBench(CountBench):
    async def start(self):
        await super().start()
        env = self.env
        self.boundary = completion_boundary(0, 0, self.mps)
        self.releases = 0
        signal = getattr(env.dut, f"p{self.port}_rx_np_release")
        env.cycle_listeners.append(lambda cycle: self._count_release(signal))

    def _count_release(self, signal):
        if not self.env.in_reset and int(signal.value):
            self.releases += 1

    def completions(self, since):
        return [record for record in self.env.devices[self.port].received[since:]
                if record.tlp.fmt_type in COMPLETION_TYPES]

    def check_completions(self, requests, since, where):
        """Compare the completions sent since an index with the reference model, request by request."""
        ram = self.env.dma[self.port]
        expected = []
        for request in requests:
            for completion in dma_completions(request, self.boundary, ram.read):
                expected.append((request, completion))
        seen = self.completions(since)
        self.check(len(seen) == len(expected), f"{where}: {len(seen)} completions, expected {len(expected)}")
        for (request, want), record in zip(expected, seen):
            tlp = record.tlp
            text = f"{where}: completion for tag {request.tag:#04x} at {want.address:#x}"
            ok = tlp.fmt_type == TlpType.CPL_DATA and tlp.status == CplStatus.SC and tlp.tag == request.tag
            ok = ok and tlp.byte_count == want.byte_count and tlp.lower_address == want.lower_address
            ok = ok and tlp.length == want.length and bytes(tlp.data)[:want.size] == want.data[:want.size]
            if not self.check(ok, f"{text}: got {tlp.fmt_type.name} tag {tlp.tag:#04x} status {tlp.status} byte "
                                  f"count {tlp.byte_count} lower address {tlp.lower_address:#x} length {tlp.length}, "
                                  f"expected byte count {want.byte_count} lower address {want.lower_address:#x} "
                                  f"length {want.length}"):
                break
        return seen


def high_mrd(index, dws=8, td=True):
    tlp = make_mrd(HIGH_BASE + 0x100 * index, dws, tag=index)
    tlp.td = td
    return tlp


# Two non-posted requests taken in one beat, the first ending in DW0 and the next starting at DW4
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_np_pairs_in_shared_beats(dut):
    bench = EdgeBench(dut)
    await bench.start()
    env = bench.env
    port = bench.port
    rx = env.rx[port]
    env.dma[port].write(HIGH_BASE, bench.rng.randbytes(0x1000))
    since = len(env.devices[port].received)
    shared = len(bench.beats.shared)
    releases = bench.releases
    requests = [high_mrd(index) for index in range(8)]
    for index, tlp in enumerate(requests):
        rx.send(tlp, start=4 if index == 0 else "dense")
    await rx.wait_idle()
    await wait_for(env, lambda: len(bench.completions(since)) >= len(requests), 2000)
    await env.wait_cycles(40)
    run = len(bench.beats.shared) - shared
    bench.check(run == len(requests) - 1, f"{run} shared beats, expected {len(requests) - 1}")
    bench.check(bench.releases - releases == len(requests), f"{bench.releases - releases} rx_np_release pulses for "
                                                            f"{len(requests)} MRds")
    seen = bench.check_completions(requests, since, "MRds with 4-DW headers and digests in shared beats")
    log.info("%d MRds over %d shared beats: %d completions, %d rx_np_release pulses", len(requests), run, len(seen),
             bench.releases - releases)
    bench.finish()


# Two MSI-X writes taken in one beat
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_msix_pairs_in_shared_beats(dut):
    bench = EdgeBench(dut)
    await bench.start()
    env = bench.env
    port = bench.port
    rx = env.rx[port]
    await env.reg_write_address("MSI_BASE", MSI_BASE)
    await env.reg_write_address("MSI_MASK", MSI_MASK | 0xFFFF_FFFF << 32)
    await env.set_error_mode(False, msi_enable=True)
    watch = MsiWatch(env)
    shared = len(bench.beats.shared)
    sent = []
    for index in range(8):
        tlp = make_mwr(bench.rng, MSI_BASE + 4 * index, 1)
        tlp.td = True
        rx.send(tlp, start=4 if index == 0 else "dense")
        sent.append((MSI_BASE + 4 * index, int.from_bytes(tlp.data, "little")))
    await rx.wait_idle()
    await wait_for(env, lambda: len(watch.messages) >= len(sent), 400)
    await env.wait_cycles(20)
    run = len(bench.beats.shared) - shared
    bench.check(run == len(sent) - 1, f"{run} shared beats, expected {len(sent) - 1}")
    seen = [(address, data) for _, msi_port, address, data in watch.messages if msi_port == port]
    log.info("%d MSI-X writes over %d shared beats, %d messages", len(sent), run, len(seen))
    bench.check(seen == sent, f"messages {[(hex(a), hex(d)) for a, d in seen]}, sent "
                              f"{[(hex(a), hex(d)) for a, d in sent]}")
    bench.check(env.dma[port].write_if.aw_channel is not None and bench.dma[port].aw_count == 0,
                f"{bench.dma[port].aw_count} DMA writes for MSI-X writes")
    bench.finish()


class FailingBeat:
    """Return SLVERR on one R beat of the DMA master, counted from arming."""

    def __init__(self, ram):
        self.target = None
        self.count = 0
        channel = ram.read_if.r_channel
        send = channel.send

        async def failing_send(beat):
            if self.target is not None:
                if self.count == self.target:
                    beat.rresp = AxiResp.SLVERR
                    self.target = None
                self.count += 1
            await send(beat)

        channel.send = failing_send

    def arm(self, beat):
        self.count = 0
        self.target = beat


# An RRESP error turns the rest of a DMA read into one CA completion
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_rresp_error_completion(dut):
    bench = EdgeBench(dut)
    await bench.start()
    env = bench.env
    port = bench.port
    rx = env.rx[port]
    ram = env.dma[port]
    ram.write(dma_base(port), bench.rng.randbytes(0x4000))
    failing = FailingBeat(ram)
    for index, (dws, beat) in enumerate(((64, 5), (128, 9), (64, 0))):
        await bench.begin_round(TRIGGER_RESET & ~(1 << ERR_AXI))
        request = make_mrd(dma_base(port) + 0x1000 * index, dws, tag=20 + index)
        start = request.address
        error_at = start + 32 * beat
        since = len(env.devices[port].received)
        failing.arm(beat)
        rx.send(request, start=0)
        await wait_for(env, lambda: any(record.tlp.fmt_type == TlpType.CPL for record in bench.completions(since)),
                       2000)
        await env.wait_cycles(40)

        # Completions that end at or below the failing beat go out normally, the rest is one CA
        full = dma_completions(request, bench.boundary, ram.read)
        normal = [completion for completion in full if completion.address + completion.size <= error_at]
        remaining = 4 * dws - sum(completion.size for completion in normal)
        seen = bench.completions(since)
        where = f"{4 * dws}-byte MRd with RRESP SLVERR on beat {beat}"
        bench.check(len(seen) == len(normal) + 1, f"{where}: {len(seen)} completions, expected {len(normal)} CplD "
                                                  "and one CA")
        for want, record in zip(normal, seen):
            tlp = record.tlp
            bench.check(tlp.fmt_type == TlpType.CPL_DATA and tlp.status == CplStatus.SC and
                        tlp.byte_count == want.byte_count and bytes(tlp.data)[:want.size] == want.data,
                        f"{where}: CplD at {want.address:#x} byte count {tlp.byte_count}, expected {want.byte_count}")
        if len(seen) == len(normal) + 1:
            last = seen[-1].tlp
            bench.check(last.fmt_type == TlpType.CPL and last.status == CplStatus.CA and
                        last.byte_count == remaining and last.tag == request.tag,
                        f"{where}: last completion {last.fmt_type.name} status {last.status} byte count "
                        f"{last.byte_count}, expected a CA Cpl with byte count {remaining}")
        log.info("%s: %d CplD then %s", where, len(normal), seen[-1].tlp.status if seen else None)
        bench.errors.error(port, ERR_AXI, env.cycle)
        await bench.compare(where)
        await bench.end_round()
    bench.finish()


# Requests received before link_up fell get no rx_np_release, and later ones get one each
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_np_release_across_link_down(dut):
    bench = EdgeBench(dut)
    await bench.start()
    env = bench.env
    port = bench.port
    rx = env.rx[port]
    ram = env.dma[port]
    ram.write(dma_base(port), bench.rng.randbytes(0x4000))
    ram.read_if.ar_channel.pause = True
    for index in range(20):
        rx.send(make_mrd(dma_base(port) + 0x100 * index, 8, tag=index), start=0)
    await rx.wait_idle()
    await env.wait_cycles(40)
    before = bench.releases
    log.info("%d rx_np_release pulses with 20 MRds queued behind a stalled AR channel", before)

    # Drop the link for two cycles, and restart the link partner's credit
    await bench.link_down(port)
    rx.clear()
    bench.releases = 0
    await bench.link_up(port)
    ram.read_if.ar_channel.pause = False
    await bench.quiet()
    await env.wait_cycles(200)
    stale = bench.releases
    bench.check(stale == 0, f"{stale} rx_np_release pulses for requests received before link_up fell")
    bench.errors.error(port, 14, bench.ledger.contained.get(port, env.cycle))
    await bench.end_round()

    # New requests after the release, one pulse and one completion each
    since = len(env.devices[port].received)
    requests = [make_mrd(dma_base(port) + 0x2000 + 0x100 * index, 8, tag=40 + index) for index in range(8)]
    for tlp in requests:
        rx.send(tlp, start=0)
    await rx.wait_idle()
    await wait_for(env, lambda: len(bench.completions(since)) >= len(requests), 2000)
    await env.wait_cycles(40)
    bench.check(bench.releases == len(requests), f"{bench.releases} rx_np_release pulses for {len(requests)} MRds "
                                                 "after the release")
    bench.check_completions(requests, since, "MRds after the release")
    log.info("after the release: %d pulses for %d MRds, credits left %d", bench.releases, len(requests),
             rx.np_credits)
    bench.finish()


# A beat outside any TLP is ignored
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_beat_outside_tlp(dut):
    bench = EdgeBench(dut)
    await bench.start()
    env = bench.env
    port = bench.port
    rx = env.rx[port]
    ram = env.dma[port]
    await bench.begin_round()
    first = make_mwr(bench.rng, dma_base(port) + 0x100, 8)
    rx.send(first, start=0)
    await rx.wait_idle()
    await env.wait_cycles(4)

    # Drive two stray beats by hand while the driver is stopped
    rx._task.cancel()
    await RisingEdge(dut.clk)
    valid, ready = port_signals(dut, port, "rx", "valid", "ready")
    for beat in range(2):
        rx.rx_data.value = bench.rng.getrandbits(256)
        rx.rx_sop.value = 0
        rx.rx_sop_pos.value = 0
        rx.rx_eop.value = 0
        rx.rx_eop_dw.value = 7
        valid.value = 1
        while True:
            await RisingEdge(dut.clk)
            if int(ready.value):
                break
    valid.value = 0
    rx._task = cocotb.start_soon(rx._run())

    second = make_mwr(bench.rng, dma_base(port) + 0x200, 8)
    rx.send(second, start=0)
    await rx.wait_idle()
    await env.wait_cycles(60)
    for tlp in (first, second):
        bench.check(ram.read(tlp.address, 32) == bytes(tlp.data), f"MWr at {tlp.address:#x} not in host memory")
    bench.check(bench.dma[port].aw_count == 2, f"{bench.dma[port].aw_count} DMA writes for two MWrs and two stray "
                                               "beats")
    await bench.compare("two stray beats between two MWrs")
    bench.finish()


# At least 16 DMA writes outstanding, and a read and an MSI-X write behind them wait for the last BRESP
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_dma_writes_outstanding(dut):
    bench = EdgeBench(dut)
    await bench.start()
    env = bench.env
    port = bench.port
    rx = env.rx[port]
    ram = env.dma[port]
    await env.reg_write_address("MSI_BASE", MSI_BASE)
    await env.reg_write_address("MSI_MASK", MSI_MASK | 0xFFFF_FFFF << 32)
    await env.set_error_mode(False, msi_enable=True)
    watch = MsiWatch(env)

    # Let the memory queue every held BRESP. Its default B queue of 2 blocks its write process, so
    # AWREADY and WREADY would fall after 5 writes and the memory, not the port, would set the limit.
    ram.write_if.b_channel.queue_occupancy_limit = 32
    ram.write_if.b_channel.pause = True
    writes = [make_mwr(bench.rng, dma_base(port) + 0x80 * index, 32) for index in range(20)]
    for tlp in writes:
        rx.send(tlp, start=0)
    read = make_mrd(dma_base(port) + 0x3000, 8, tag=60)
    rx.send(read, start=0)
    message = make_mwr(bench.rng, MSI_BASE, 1)
    rx.send(message, start=0)
    await wait_for(env, lambda: bench.dma[port].aw_count >= 16, 1000)
    await env.wait_cycles(100)
    issued = bench.dma[port].aw_count
    log.info("%d DMA writes issued with every BRESP held, %d W beats owed, rx busy %s, %d beats sent", issued,
             sum(bench.dma[port].owed), rx.busy, rx.beats_sent)
    bench.check(issued >= 16, f"{issued} DMA writes issued with the BRESPs held, at least 16 must be")
    bench.check(bench.dma[port].ar_count == 0, "DMA read issued before the BRESPs of earlier writes")
    bench.check(not watch.messages, "MSI-X write offered before the BRESPs of earlier writes")

    # Return the BRESPs, and the read and the message follow the last one
    ram.write_if.b_channel.pause = False
    await wait_for(env, lambda: bench.dma[port].ar_count and watch.messages, 1000)
    await env.wait_cycles(100)
    bench.check(bench.dma[port].b_count == 20, f"{bench.dma[port].b_count} BRESPs for 20 DMA writes")
    bench.check(bench.dma[port].ar_count == 1 and len(watch.messages) == 1,
                f"{bench.dma[port].ar_count} DMA reads and {len(watch.messages)} messages after the BRESPs")
    for tlp in writes:
        if not bench.check(ram.read(tlp.address, 128) == bytes(tlp.data), f"MWr at {tlp.address:#x} not in memory"):
            break
    bench.dma[port].check_finished()
    bench.finish()


# 64 DMA reads outstanding while R is held, answered in request order
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_dma_reads_outstanding(dut):
    bench = EdgeBench(dut)
    await bench.start()
    env = bench.env
    port = bench.port
    rx = env.rx[port]
    ram = env.dma[port]
    ram.write(dma_base(port), bench.rng.randbytes(0x8000))
    requests = [make_mrd(dma_base(port) + 0x100 * index, 64, tag=index) for index in range(70)]

    # Let the memory queue the R beats of every read, 8 per MRd. Its default R queue of 2 blocks
    # its read process, so ARREADY would fall after 3 reads and the memory would set the limit.
    ram.read_if.r_channel.queue_occupancy_limit = 8 * len(requests)
    ram.read_if.r_channel.pause = True
    since = len(env.devices[port].received)
    for tlp in requests:
        rx.send(tlp, start=0)
    await env.wait_cycles(1500)
    outstanding = bench.dma[port].ar_count - bench.dma[port].r_last_count
    log.info("%d DMA reads outstanding with R held, %d MRds taken", outstanding, rx.np_sent)
    bench.check(outstanding == READS_OUTSTANDING, f"{outstanding} DMA reads outstanding with {len(requests)} MRds "
                                                  f"sent and R held, expected {READS_OUTSTANDING}")
    ram.read_if.r_channel.pause = False
    await rx.wait_idle()
    total = sum(len(dma_completions(tlp, bench.boundary, ram.read)) for tlp in requests)
    await wait_for(env, lambda: len(bench.completions(since)) >= total, 8000)
    await env.wait_cycles(100)
    log.info("end: %d MRds sent, %d released, %d ARs, %d R last, rx busy %s", rx.np_sent, rx.np_released,
             bench.dma[port].ar_count, bench.dma[port].r_last_count, rx.busy)
    bench.check_completions(requests, since, "70 MRds of 256 bytes")
    bench.finish()
