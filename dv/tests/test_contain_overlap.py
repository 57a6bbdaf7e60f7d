# Containment at a shared receive beat

import logging
import sys
from collections import deque
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles
from cocotbext.pcie.core.tlp import Tlp
from cocotbext.pcie.core.utils import PcieId

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from odr_device import MEMORY_READS, Answer, Request  # noqa: E402
from odr_env import OdrEnv, seed_from_env  # noqa: E402
from odr_inbound_model import InboundModel  # noqa: E402
from odr_model import OKAY, SLVERR, ReadModel  # noqa: E402
from odr_rx_driver import RxPacker, tlp_to_dws  # noqa: E402
from test_contain import START_BOUND, ApbWatch, TxWatch, axi_base, dma_base, make_mwr, pcie_base  # noqa: E402

log = logging.getLogger("cocotb.odr.overlap")

TIMEOUT_US = 2000
PORT = 0
WINDOW_LOG2 = 24
COMPLETER_ID = 0x0800
ALL_CODES = 0xFFFF
LOG_VALID = 1 << 31
ALL_ONES = (1 << 256) - 1
BEAT_BYTES = 32

# Both TLPs of a pair are 32 DW of payload behind a 3-DW header, so the first ends at DW2 of beat 4
PAYLOAD_DWS = 32
SHARED_BEAT = 4
SHARED_END_DW = 2

PAUSE_CYCLES = 40
DRAIN_BOUND = 64
DRAIN_POLL_CYCLES = 4000
READ_WAIT_CYCLES = 4000
FILL = 0x5A

# The two TLPs of each pair, first ending in the shared beat and second starting at its DW4
PAIRS = {
    "cpld_cpld": ("CplD", "CplD"),
    "mwr_mwr": ("MWr", "MWr"),
    "mwr_cpld": ("MWr", "CplD"),
    "cpld_mwr": ("CplD", "MWr"),
}

LINK_OFFSETS = (-1, 0, 1, 2, 3)
SOFTWARE_OFFSETS = (-1, 0, 1, 2, 3)


def make_completion(request, offset, byte_count, data):
    tlp = Tlp.create_completion_data_for_tlp(request, PcieId.from_int(COMPLETER_ID))
    tlp.byte_count = byte_count
    tlp.lower_address = (request.address + offset) & 0x7F
    tlp.set_data(data)
    return tlp


class BeatPlayer:
    """Offer prepared beats on one receive stream from a set cycle, one per cycle while rx_ready is high.

    Actions run in the listener of their cycle, so a signal written there is sampled at the next edge.
    """

    def __init__(self, env, port):
        self.env = env
        self.signals = {name: getattr(env.dut, f"p{port}_rx_{name}")
                        for name in ("valid", "ready", "data", "sop", "sop_pos", "eop", "eop_dw")}
        self.queue = deque()
        self.first = 0
        self.current = None
        self.taken = []
        self.actions = {}
        self.idle()
        env.cycle_listeners.append(self.sample)

    def idle(self):
        for name in ("valid", "data", "sop", "sop_pos", "eop", "eop_dw"):
            self.signals[name].value = 0

    def at(self, cycle, action):
        self.actions.setdefault(cycle, []).append(action)

    def load(self, beats, first):
        self.queue.extend(beats)
        self.first = first
        self.taken = []

    @property
    def busy(self):
        return bool(self.queue) or self.current is not None

    def sample(self, cycle):
        signals = self.signals
        if self.env.in_reset:
            self.current = None
            self.queue.clear()
            self.actions.clear()
            self.idle()
            return
        if self.current is not None and int(signals["valid"].value) and int(signals["ready"].value):
            self.taken.append(cycle)
            self.current = None
        for action in self.actions.pop(cycle, ()):
            action(cycle)
        if self.current is None and self.queue and cycle + 1 >= self.first:
            beat = self.current = self.queue.popleft()
            signals["data"].value = beat.data
            signals["sop"].value = int(beat.sop)
            signals["sop_pos"].value = beat.sop_pos
            signals["eop"].value = int(beat.eop)
            signals["eop_dw"].value = beat.eop_dw
            signals["valid"].value = 1
        elif self.current is None:
            signals["valid"].value = 0


class DmaWrites:
    """AW and W channels of one DMA master against the writes of the inbound model.

    A W beat first offered after the trigger cycle must have zero strobes, and every other beat must carry
    exactly the model's strobes and bytes. W beats may come ahead of their AW, so they wait for it here.
    """

    def __init__(self, env, port):
        self.env = env
        prefix = f"p{port}_m_axi_"
        names = "awvalid awready awid awaddr awlen awsize awburst wvalid wready wdata wstrb wlast bvalid bready"
        self.signals = {name: getattr(env.dut, prefix + name) for name in names.split()}
        self.expected = deque()
        self.open = deque()
        self.early = deque()
        self.offered = None
        self.trigger = None
        self.written = {}
        self.aw_count = 0
        self.b_count = 0
        self.round_aw = 0
        self.round_b = 0
        self.zero_beats = 0
        self.errors = []
        env.cycle_listeners.append(self.sample)

    def value(self, name):
        return int(self.signals[name].value)

    def error(self, text):
        log.error("%s", text)
        self.errors.append(text)

    def expect(self, write, optional):
        write.optional = optional
        self.expected.append(write)

    def clear(self):
        self.expected.clear()
        self.open.clear()
        self.early.clear()
        self.offered = None
        self.written.clear()
        self.round_aw = 0
        self.round_b = 0

    def sample(self, cycle):
        if self.env.in_reset:
            self.clear()
            return
        if self.value("bvalid") and self.value("bready"):
            self.b_count += 1
            self.round_b += 1
        if self.value("awvalid") and self.value("awready"):
            self.aw(cycle)
        if not self.value("wvalid"):
            return
        if self.offered is None:
            self.offered = cycle
        if self.value("wready"):
            self.early.append((self.offered, cycle, self.value("wdata"), self.value("wstrb"), self.value("wlast")))
            self.offered = None
            self.match()

    def aw(self, cycle):
        self.aw_count += 1
        self.round_aw += 1
        fields = (self.value("awaddr"), self.value("awlen"), self.value("awsize"), self.value("awburst"),
                  self.value("awid"))

        # Skip writes that containment may have left out
        while self.expected and self.expected[0].optional and not self.matches(self.expected[0], fields):
            self.expected.popleft()
        write = self.expected.popleft() if self.expected and self.matches(self.expected[0], fields) else None
        if write is None:
            self.error(f"cycle {cycle}: AW addr {fields[0]:#x} len {fields[1]} size {fields[2]} burst {fields[3]} "
                       f"id {fields[4]} matches no expected write")
        self.open.append([write, fields[0], fields[1], 0])
        self.match()

    @staticmethod
    def matches(write, fields):
        return fields == (write.addr, write.awlen, write.awsize, write.awburst, write.awid)

    def match(self):
        while self.open and self.early:
            entry = self.open[0]
            write, address, length, index = entry
            offered, cycle, data, strobe, last = self.early.popleft()
            entry[3] += 1
            where = f"cycle {cycle}: W beat {index} of the write to {address:#x} (AWLEN {length})"
            if bool(last) != (index == length):
                self.error(f"{where}: WLAST {last}")
            if index == length:
                self.open.popleft()
            if self.trigger is not None and offered > self.trigger:
                self.zero_beats += 1
                if strobe:
                    self.error(f"{where}: offered {offered - self.trigger} cycles after the trigger with strobes "
                               f"{strobe:#010x}")
                continue
            if write is None:
                continue
            if strobe != write.strobes[index]:
                self.error(f"{where}: strobes {strobe:#010x}, expected {write.strobes[index]:#010x}")
            base = (address & ~(BEAT_BYTES - 1)) + BEAT_BYTES * index
            for lane in range(BEAT_BYTES):
                if strobe >> lane & 1:
                    value = (data >> (8 * lane)) & 0xFF
                    self.written[base + lane] = value
                    if value != write.data[index][lane]:
                        self.error(f"{where}: byte {base + lane:#x} is {value:#04x}, expected "
                                   f"{write.data[index][lane]:#04x}")

    def check_done(self, where):
        if self.open:
            self.error(f"{where}: {len(self.open)} DMA writes still owe W beats, first owes "
                       f"{self.open[0][2] + 1 - self.open[0][3]} of {self.open[0][2] + 1}")
        if self.early:
            self.error(f"{where}: {len(self.early)} W beats without an AW")
        if self.round_aw != self.round_b:
            self.error(f"{where}: {self.round_aw} DMA AWs and {self.round_b} Bs")
        missing = [write for write in self.expected if not write.optional]
        if missing:
            self.error(f"{where}: no AW for the write to {missing[0].addr:#x}")


class OverlapBench:
    def __init__(self, dut):
        self.dut = dut
        self.env = OdrEnv(dut, seed_from_env() + 307)
        self.rng = self.env.rng
        self.model = InboundModel(PORT, mps_code=0)
        self.reads = ReadModel(self.env.model, self.env.devices).attach(self.env)
        self.player = BeatPlayer(self.env, PORT)
        self.dma = DmaWrites(self.env, PORT)
        self.tx = TxWatch(self.env, PORT)
        self.apb_watch = ApbWatch(self.env, self.software_triggered)
        self.requests = deque()
        self.r_beats = {}
        self.trigger = None
        self.failures = []
        self.rounds = 0
        self.env.monitor.r_listeners.append(self.r_beat)
        self.env.devices[PORT].np_listeners.append(self.request)

    def check(self, condition, text):
        if not condition:
            log.error("%s", text)
            self.failures.append(text)
        return condition

    def r_beat(self, cycle, rid, data, rresp, last):
        self.r_beats.setdefault(rid, []).append((cycle, data, rresp, last))

    def request(self, port, record):
        if record.tlp.fmt_type in MEMORY_READS:
            self.requests.append(record)

    async def start(self):
        env = self.env
        await env.start()
        await self.setup()

    async def setup(self):
        env = self.env
        await env.setup_port(PORT)
        await env.setup_memory_window(PORT, axi_base(PORT), pcie_base(PORT), WINDOW_LOG2)
        await env.reg_write("ERR_STATUS", ALL_CODES, PORT)
        await env.reg_write("ERR_LOG", LOG_VALID, PORT)

    # Trigger bookkeeping
    def triggered(self, cycle, label):
        log.info("cycle %d: port %d %s", cycle, PORT, label)
        self.trigger = cycle
        self.dma.trigger = cycle
        self.tx.arm(cycle, label)
        self.reads.contain(PORT, cycle)

    def software_triggered(self, port, cycle, label):
        if port == PORT:
            self.triggered(cycle, label)

    def released(self):
        self.trigger = None
        self.dma.trigger = None
        self.tx.close()
        self.reads.release(PORT)

    async def recover(self):
        """Reset the block after a port that could not be released, and set it up again."""
        env = self.env
        log.info("cycle %d: resetting the block to recover port %d", env.cycle, PORT)
        await env.reset()
        await env.bring_links_up()
        for waiting in self.reads.by_id.values():
            waiting.clear()
        for pending in self.reads.pending:
            pending.clear()
        self.reads.contained.clear()
        self.released()
        self.requests.clear()
        self.r_beats.clear()
        self.set_pause(False)
        await self.setup()

    def set_pause(self, paused):
        self.env.dma[PORT].write_if.w_channel.pause = paused
        self.env.host.read_if.r_channel.pause = paused

    # Host reads answered by the test
    async def host_read(self, offset, size, arid):
        env = self.env
        task = cocotb.start_soon(env.host_read(axi_base(PORT) + offset, size, arid=arid))
        start = env.cycle
        while not self.requests and env.cycle - start < READ_WAIT_CYCLES:
            await ClockCycles(self.dut.clk, 1)
        if not self.check(self.requests, f"no MRd for the host read at offset {offset:#x}"):
            return task, None, b""
        record = self.requests.popleft()
        data = self.rng.randbytes(size)
        request = Request(record.tlp, record.end_cycle, self.rounds, data=data, answer=Answer())
        self.reads.request(PORT, request)
        return task, record.tlp, data

    def prefill(self, tlp):
        self.env.dma[PORT].write(tlp.address - BEAT_BYTES, bytes([FILL]) * (4 * tlp.length + 2 * BEAT_BYTES))

    def check_memory(self, tlp, where):
        ram = self.env.dma[PORT]
        start = tlp.address - BEAT_BYTES
        seen = ram.read(start, 4 * tlp.length + 2 * BEAT_BYTES)
        for index, value in enumerate(seen):
            want = self.dma.written.get(start + index, FILL)
            if value != want:
                self.check(False, f"{where}: DMA memory at {start + index:#x} is {value:#04x}, expected "
                                  f"{want:#04x} from the W beats that the spec allows to write")
                return

    async def wait_task(self, task, cycles=READ_WAIT_CYCLES):
        start = self.env.cycle
        while not task.done() and self.env.cycle - start < cycles:
            await ClockCycles(self.dut.clk, 1)
        return task.done()

    async def wait_drained(self, since):
        """Poll CONTAIN_STATUS until DRAINED, and give the cycle of the first read that shows it."""
        env = self.env
        while env.cycle - since < DRAIN_POLL_CYCLES:
            status = await env.reg_read_fields("CONTAIN_STATUS", PORT)
            if not status["CONTAINED"]:
                self.check(False, f"cycle {env.cycle}: port left containment before the release, {status}")
                return None
            if status["DRAINED"]:
                return env.cycle
        return None

    async def release(self, where):
        env = self.env
        await env.reg_write_fields("CONTAIN_CTRL", PORT, ARM=1)
        armed = (await env.reg_read_fields("CONTAIN_STATUS", PORT))["ARMED"]
        self.check(armed == 1, f"{where}: ARMED not set after ARM")
        await env.reg_write_fields("CONTAIN_CTRL", PORT, RELEASE=1)
        await ClockCycles(self.dut.clk, 4)
        status = await env.reg_read_fields("CONTAIN_STATUS", PORT)
        return self.check(status["CONTAINED"] == 0, f"{where}: still contained after ARM and RELEASE, {status}")

    def finish(self):
        errors = list(self.failures) + self.dma.errors + self.tx.errors + self.reads.errors
        for device in self.env.devices:
            errors.extend(device.errors)
        log.info("%d rounds in %d cycles, %d DMA AWs, %d W beats zeroed after a trigger", self.rounds,
                 self.env.cycle, self.dma.aw_count, self.dma.zero_beats)
        if errors:
            raise AssertionError(f"{len(errors)} checks failed, first: {errors[0]}")


def received_payload(tlp, dws_offered):
    """Payload DWs of a TLP among the DWs that reached the stream."""
    return max(0, min(tlp.length, dws_offered - tlp.get_header_size_dw()))


def check_read(bench, where, beats, count, data, trigger, may_complete):
    """One answer of count beats, each the error response, except beats that left before containment."""
    all_ones = bench.env.model.err_all_ones
    bench.check(len(beats) == count and sum(beat[3] for beat in beats) == 1 and beats and beats[-1][3],
                f"{where}: {len(beats)} R beats with {sum(beat[3] for beat in beats)} RLAST, expected {count} "
                "with RLAST on the last")
    late_data = 0
    errors_seen = False
    for index, (cycle, rdata, rresp, _) in enumerate(beats[:count]):
        if rresp == (OKAY if all_ones else SLVERR) and (not all_ones or rdata == ALL_ONES):
            errors_seen = True
            continue
        expected = int.from_bytes(data[BEAT_BYTES * index:BEAT_BYTES * (index + 1)], "little")

        # Up to two beats already in the slave's R output stage keep their data
        late_data += cycle > trigger
        if may_complete and rresp == OKAY and rdata == expected and not errors_seen and late_data <= 2:
            continue
        bench.check(False, f"{where}: R beat {index} at {cycle - trigger} cycles after the trigger has RRESP {rresp} "
                           f"and {'all-ones' if rdata == ALL_ONES else 'other'} data, expected the error response"
                           + (" with all-ones data" if all_ones else ""))
        return


async def overlap_round(bench, kind, trigger, offset, backpressure, all_ones):
    env = bench.env
    number = bench.rounds
    bench.rounds += 1
    where = f"round {number} {kind}, {trigger} at shared beat {offset:+d}"
    where += ", W and R paused" if backpressure else ""
    where += ", all-ones mode" if all_ones else ""
    log.info("%s", where)
    status = await env.reg_read_fields("CONTAIN_STATUS", PORT)
    if not bench.check(status["CONTAINED"] == 0, f"{where}: port contained before the round, {status}"):
        await bench.recover()
    await env.reg_write("ERR_STATUS", ALL_CODES, PORT)
    await env.set_error_mode(all_ones)
    first_kind, second_kind = PAIRS[kind]
    arid = number % 16
    mwr_base = dma_base(PORT) + 0x1000 * (number % 1024)

    # Issue the host read and take its MRd
    read = None
    if "CplD" in (first_kind, second_kind):
        size = 256 if kind == "cpld_cpld" else 128
        task, mrd, data = await bench.host_read(0x1000 * (number % 1024), size, arid)
        if mrd is None:
            return
        read = (task, size, data)
        if kind == "cpld_cpld":
            completions = [make_completion(mrd, 0, 256, data[:128]), make_completion(mrd, 128, 128, data[128:])]
        else:
            completions = [make_completion(mrd, 0, 128, data)]

    # Build the pair and pack it with the second TLP at DW4 of the shared beat
    tlps = []
    for index, piece in enumerate((first_kind, second_kind)):
        if piece == "CplD":
            tlps.append(completions.pop(0))
        else:
            tlp = make_mwr(bench.rng, mwr_base + 0x800 * index, PAYLOAD_DWS)
            bench.prefill(tlp)
            tlps.append(tlp)
    packer = RxPacker(bench.rng)
    packer.add(tlp_to_dws(tlps[0]), 0)
    packer.add(tlp_to_dws(tlps[1]), 4)
    packer.flush()
    beats = list(packer.beats)
    shared = beats[SHARED_BEAT]
    assert shared.sop and shared.sop_pos == 1 and shared.eop and shared.eop_dw == SHARED_END_DW, \
        f"{where}: beat {SHARED_BEAT} does not end the first TLP and start the second"

    # Keep the beats that the data link layer offers while link_up is high
    if trigger == "link down":
        beats = beats[:SHARED_BEAT + offset]
    offered_dws = [0, 0]
    for beat_index in range(len(beats)):
        if beat_index < SHARED_BEAT:
            offered_dws[0] += 8
        elif beat_index == SHARED_BEAT:
            offered_dws[0] += SHARED_END_DW + 1
            offered_dws[1] += 4
        else:
            offered_dws[1] += 8

    # Expect the DMA writes, each of which containment may leave out
    bench.dma.clear()
    for index, tlp in enumerate(tlps):
        if tlp.fmt_type.name.startswith("MEM_WRITE"):
            write = bench.model.axi_write(tlp, f"{where} MWr {index}", received_payload(tlp, offered_dws[index]))
            bench.dma.expect(write, optional=True)

    # Schedule the beats, the pause and the trigger
    player = bench.player
    first = env.cycle + 8
    shared_cycle = first + SHARED_BEAT
    trigger_cycle = shared_cycle + offset
    player.load(beats, first)
    if backpressure:
        player.at(first - 1, lambda cycle: bench.set_pause(True))
        player.at(trigger_cycle + PAUSE_CYCLES, lambda cycle: bench.set_pause(False))
    device = env.devices[PORT]
    if trigger == "link down":
        def fall(cycle):
            device.link_up.value = 0
            device.link = False
            for queue in device.pending_updates.values():
                queue.clear()
            device.pending_returns.clear()
            player.queue.clear()
            bench.triggered(cycle + 1, "link down")

        player.at(trigger_cycle - 1, fall)
        player.at(trigger_cycle + START_BOUND, lambda cycle: device.take_link_down())
    else:
        schedule_trigger_write(bench, trigger_cycle)

    # Measure the drain from the trigger or the end of the pause
    while env.cycle < trigger_cycle + 2:
        await ClockCycles(bench.dut.clk, 1)
    drained = await bench.wait_drained(trigger_cycle)
    while player.busy:
        await ClockCycles(bench.dut.clk, 1)

    # Check the timing up to the trigger, because beats taken in containment may wait for rx_ready
    planned = [first + index for index in range(len(beats)) if first + index <= max(trigger_cycle, shared_cycle)]
    taken = player.taken[:len(planned)]
    bench.check(taken == planned, f"{where}: beats taken in cycles {taken}, planned for {planned} with rx_ready high")
    bench.check(bench.trigger == trigger_cycle, f"{where}: trigger in cycle {bench.trigger}, planned for "
                                                f"{trigger_cycle}")
    since = trigger_cycle + (PAUSE_CYCLES if backpressure else 0)
    if drained is None:
        bench.check(False, f"{where}: DRAINED not set within {DRAIN_POLL_CYCLES} cycles of the trigger")
    else:
        bench.check(drained - since <= DRAIN_BOUND, f"{where}: DRAINED first read {drained - since} cycles after "
                                                    f"the trigger{' or the pause' if backpressure else ''}, "
                                                    f"bound {DRAIN_BOUND}")
    tags = (await env.reg_read_fields("TAG_STATUS", PORT))["IN_USE"]
    bench.check(drained is None or tags == 0, f"{where}: TAG_STATUS {tags} with DRAINED set")
    if backpressure:
        bench.set_pause(False)

    # Check the host read, the DMA master and the DMA memory
    if read is not None:
        task, size, data = read
        done = await bench.wait_task(task)
        bench.check(done, f"{where}: host read never answered")
        await ClockCycles(bench.dut.clk, 4)
        may_complete = kind == "cpld_mwr" and (offset >= 1 or offset == 0 and trigger == "software trigger")
        check_read(bench, f"{where}: host read", bench.r_beats.pop(arid, []), size // BEAT_BYTES, data,
                   trigger_cycle, may_complete)
    bench.dma.check_done(where)
    for tlp in tlps:
        if tlp.fmt_type.name.startswith("MEM_WRITE"):
            bench.check_memory(tlp, where)

    # Release, or reset when the port cannot be released
    if trigger == "link down":
        device.bring_link_up()
        await ClockCycles(bench.dut.clk, 8)
    released = await bench.release(where)
    log.info("%s: DRAINED %s, TAG_STATUS %d, %d DMA AWs, %s", where,
             "never" if drained is None else f"{drained - since} cycles after the "
                                              + ("pause" if backpressure else "trigger"),
             tags, bench.dma.round_aw, "released" if released else "not released")
    if not released:
        await bench.recover()
        return
    bench.released()
    await traffic_after_release(bench, where, number)


def schedule_trigger_write(bench, cycle):
    """Drive the APB write of CONTAIN_CTRL.TRIGGER so that its access phase is sampled in cycle."""
    env = bench.env
    dut = env.dut
    address = env.regs.address("CONTAIN_CTRL", PORT)
    value = env.regs.encode("CONTAIN_CTRL", PORT, TRIGGER=1)

    def setup(_):
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = 1
        dut.apb_paddr.value = address
        dut.apb_pwdata.value = value
        dut.apb_pstrb.value = 0xF
        dut.apb_pprot.value = 0

    def access(_):
        dut.apb_penable.value = 1

    def idle(_):
        for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb"):
            getattr(dut, "apb_" + name).value = 0

    bench.player.at(cycle - 2, setup)
    bench.player.at(cycle - 1, access)
    bench.player.at(cycle, idle)


async def traffic_after_release(bench, where, number):
    """A host read and a DMA write after the release, against the read model and the inbound model."""
    env = bench.env
    where = f"{where}, after the release"
    arid = (number + 8) % 16
    await env.reg_write("ERR_STATUS", ALL_CODES, PORT)
    task, mrd, data = await bench.host_read(0x80_0000 + 0x100 * (number % 1024), 64, arid)
    if mrd is None:
        return
    mwr = make_mwr(bench.rng, dma_base(PORT) + 0x40_0000 + 0x100 * (number % 1024), 16)
    bench.prefill(mwr)
    bench.dma.clear()
    bench.dma.expect(bench.model.axi_write(mwr, f"{where} MWr"), optional=False)
    packer = RxPacker(bench.rng)
    packer.add(tlp_to_dws(make_completion(mrd, 0, 64, data)), 0)
    packer.add(tlp_to_dws(mwr), 0)
    packer.flush()
    bench.player.load(list(packer.beats), env.cycle + 2)
    done = await bench.wait_task(task)
    while bench.player.busy:
        await ClockCycles(bench.dut.clk, 1)
    await ClockCycles(bench.dut.clk, 100)
    if bench.check(done, f"{where}: host read never answered"):
        result = task.result()
        same = bytes(result.data) == data
        bench.check(int(result.resp) == OKAY and same,
                    f"{where}: host read answered {result.resp} with {'its own' if same else 'other'} data")
    bench.r_beats.pop(arid, None)
    bench.dma.check_done(where)
    bench.check_memory(mwr, where)
    written = env.dma[PORT].read(mwr.address, 4 * mwr.length)
    bench.check(written == bytes(mwr.data), f"{where}: DMA write not in memory")
    status = await env.reg_read_fields("CONTAIN_STATUS", PORT)
    errors = await env.reg_read("ERR_STATUS", PORT)
    bench.check(status["CONTAINED"] == 0 and errors == 0, f"{where}: CONTAIN_STATUS {status} and ERR_STATUS "
                                                          f"{errors:#06x} after the traffic")


async def run_rounds(dut, rounds):
    bench = OverlapBench(dut)
    await bench.start()
    for kind, trigger, offset, backpressure, all_ones in rounds:
        await overlap_round(bench, kind, trigger, offset, backpressure, all_ones)
    bench.finish()


def sweep(kind):
    rounds = []
    for backpressure in (False, True):
        for trigger, offsets in (("link down", LINK_OFFSETS), ("software trigger", SOFTWARE_OFFSETS)):
            for offset in offsets:
                rounds.append((kind, trigger, offset, backpressure, len(rounds) % 2 == 1))
    return rounds


# Case A, two CplDs of one read with the trigger in the cycle after their shared beat
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_case_a_link_down(dut):
    await run_rounds(dut, [("cpld_cpld", "link down", 1, False, False)])


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_case_a_software_trigger(dut):
    await run_rounds(dut, [("cpld_cpld", "software trigger", 1, False, False)])


# Case B, two MWrs with the trigger in the cycle after their shared beat
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_case_b_link_down(dut):
    await run_rounds(dut, [("mwr_mwr", "link down", 1, False, False)])


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_case_b_software_trigger(dut):
    await run_rounds(dut, [("mwr_mwr", "software trigger", 1, False, False)])


# Every pair with both triggers swept around the shared beat, with and without back-pressure
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_sweep_cpld_cpld(dut):
    await run_rounds(dut, sweep("cpld_cpld"))


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_sweep_mwr_mwr(dut):
    await run_rounds(dut, sweep("mwr_mwr"))


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_sweep_mwr_cpld(dut):
    await run_rounds(dut, sweep("mwr_cpld"))


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_sweep_cpld_mwr(dut):
    await run_rounds(dut, sweep("cpld_mwr"))
