# Host R stream with RREADY held high

import logging
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, Combine

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import test_reads as reads  # noqa: E402

log = logging.getLogger("cocotb.odr.read_stream")

TIMEOUT_US = 1200
PORTS = (0, 1)
IDS = 16
SEGMENT_BYTES = 256
BEAT_BYTES = 32
SEGMENT_BEATS = SEGMENT_BYTES // BEAT_BYTES
SEGMENTS = 64
MIN_BEATS = 2
MAX_BEATS = 8
READS = 480
BATCH = 48
GAPS_SHOWN = 8


class StreamWatch:
    """R beats grouped into reads by ID and RLAST, RREADY and the receive streams sampled every cycle."""

    def __init__(self, env, ports):
        self.env = env
        dut = env.dut
        self.rready = dut.s_axi_rready
        self.rx = [(getattr(dut, f"p{port}_rx_valid"), getattr(dut, f"p{port}_rx_ready")) for port in ports]
        self.open = {}
        self.reads = []
        self.rready_low = 0
        self.rx_cycles = set()
        self.armed = False
        env.monitor.r_listeners.append(self.r)
        env.cycle_listeners.append(self.sample)

    def sample(self, cycle):
        if self.env.in_reset or not self.armed:
            return
        if not int(self.rready.value):
            self.rready_low += 1

        # Note the cycles in which a completion beat is taken on a receive stream
        for valid, ready in self.rx:
            if int(valid.value) and int(ready.value):
                self.rx_cycles.add(cycle)

    def r(self, cycle, rid, rdata, rresp, rlast):
        beats = self.open.setdefault(rid, [])
        beats.append(cycle)
        if rlast:
            self.reads.append((rid, self.open.pop(rid)))

    def gaps(self):
        """Reads whose beats were not in consecutive cycles, with the empty cycles inside them."""
        found = []
        for rid, cycles in self.reads:
            empty = [cycle for before, after in zip(cycles, cycles[1:]) for cycle in range(before + 1, after)]
            if empty:
                found.append((rid, cycles, empty))
        return found

    def beats_beside_completions(self):
        return sum(1 for _, cycles in self.reads for cycle in cycles[1:] if cycle in self.rx_cycles)


def segment_read(rng, port):
    beats = rng.randint(MIN_BEATS, MAX_BEATS)
    first = rng.randint(0, SEGMENT_BEATS - beats)
    address = reads.axi_base(port) + SEGMENT_BYTES * rng.randrange(SEGMENTS) + BEAT_BYTES * first
    return dict(address=address, length=BEAT_BYTES * beats, arid=rng.randrange(IDS), size=5)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_read_stream_random(dut):
    bench = reads.ReadBench(dut)
    await bench.start(ports=PORTS, mps=1, cpl_delay=(0, 60))
    env = bench.env
    rng = bench.rng
    for port in PORTS:
        bench.preload(port, 0, SEGMENT_BYTES * SEGMENTS)
        bench.rx[port].gap = 0.0
        device = env.devices[port]
        device.reorder = True
        device.split = 0.5
    watch = StreamWatch(env, PORTS)
    watch.armed = True

    # Issue the reads in batches, so that R beats of answered segments meet CplDs of later ones
    for start in range(0, READS, BATCH):
        tasks = [bench.read(**segment_read(rng, rng.choice(PORTS))) for _ in range(BATCH)]
        await Combine(*tasks)
        log.info("%d of %d reads answered, %d with an empty cycle inside so far", start + BATCH, READS,
                 len(watch.gaps()))
    await ClockCycles(dut.clk, 100)
    watch.armed = False

    gaps = watch.gaps()
    beats = sum(len(cycles) for _, cycles in watch.reads)
    beside = watch.beats_beside_completions()
    log.info("%d reads, %d R beats, %d beats after the first of their read taken in a cycle with a receive beat",
             len(watch.reads), beats, beside)
    for rid, cycles, empty in gaps[:GAPS_SHOWN]:
        log.error("ID %d: %d-beat read with beats in cycles %s, none in %s", rid, len(cycles), cycles, empty)
    await bench.finish()
    assert watch.rready_low == 0, f"RREADY was low in {watch.rready_low} cycles"
    assert len(watch.reads) == READS, f"{len(watch.reads)} reads ended with RLAST, expected {READS}"
    assert beside, "no R beat met a receive beat, so the stream was never tested beside completions"
    assert not gaps, (f"{len(gaps)} of {len(watch.reads)} reads left a cycle empty inside their segment, first ID "
                      f"{gaps[0][0]} with beats in cycles {gaps[0][1]}")
