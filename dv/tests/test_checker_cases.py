# Checker corner cases

import logging
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge, SimTimeoutError, with_timeout
from cocotbext.pcie.core.tlp import TlpType

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from odr_watch import port_signals  # noqa: E402
from test_contain import (ERR_LINK_DOWN, OKAY, SLVERR, START_BOUND, TIMEOUT_US,  # noqa: E402
                          ContainBench, dma_base, make_mwr)

log = logging.getLogger("cocotb.odr.checker_cases")

CONFIG_BASE = 0x7000_0000
WAIT_CYCLES = 4000

# A 64-DW MWr with a 3-DW header takes nine beats when it starts at DW0
MWR_DWS = 64
MWR_BEATS = 9
MWR_COUNT = 16

# Offsets of the W beat release from the start of the TRIGGER write, wide enough to put the W handshake
# on either side of the access phase whatever the latency of the bus models
W_LEADS = range(-4, 5)


def config_base(port):
    return CONFIG_BASE + (port << 20)


def ecam_offset(device, function, register):
    return device << 15 | function << 12 | register << 2


async def wait_until(bench, condition, what, cycles=WAIT_CYCLES):
    start = bench.env.cycle
    while not condition():
        if bench.env.cycle - start >= cycles:
            bench.check(False, f"{what} not seen within {cycles} cycles")
            return False
        await RisingEdge(bench.dut.clk)
    return True


# Link down in the cycle after a receive beat waits for rx_ready, with the beat withdrawn
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_link_down_withdraws_waiting_beat(dut):
    bench = ContainBench(dut, mps=1)
    env = bench.env
    await bench.start()
    port = 0
    ram = env.dma[port]
    driver = env.rx[port]
    device = env.devices[port]
    valid, ready = port_signals(dut, port, "rx", "valid", "ready")
    link = getattr(dut, f"p{port}_link_up")

    # Hold AWREADY and WREADY low, so that the receive stream backs up
    ram.write_if.aw_channel.pause = True
    ram.write_if.w_channel.pause = True
    sent = [make_mwr(bench.rng, dma_base(port) + index * 0x400, MWR_DWS) for index in range(MWR_COUNT)]
    for tlp in sent:
        driver.send(tlp, start=0)
    log.info("cycle %d: %d MWrs of %d DWs queued with the DMA write channels held", env.cycle, MWR_COUNT, MWR_DWS)

    # Wait for a cycle in which a beat waits at rx_ready low
    waiting = False
    for _ in range(WAIT_CYCLES):
        await RisingEdge(dut.clk)
        if int(valid.value) and not int(ready.value):
            waiting = True
            break
    bench.check(waiting, f"no receive beat waited for rx_ready within {WAIT_CYCLES} cycles")
    beats_taken = driver.beats_sent
    log.info("cycle %d: beat %d waits at rx_ready low, withdrawing it and dropping link_up", env.cycle, beats_taken)

    # Withdraw the beat and drop link_up for the same cycle, as the data link layer does
    # This does not use bench.link_down, which waits a cycle first and would withdraw the beat with
    # link_up still high.
    driver.clear()
    device.link_up.value = 0
    device.link = False
    for queue in device.pending_updates.values():
        queue.clear()
    device.pending_returns.clear()
    bench.triggered(port, env.cycle + 1, "link down")
    ram.write_if.aw_channel.pause = False
    ram.write_if.w_channel.pause = False
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    bench.check(not int(link.value) and not int(valid.value),
                f"link_up {int(link.value)} and rx_valid {int(valid.value)} in the first cycle of the link down")
    await env.wait_cycles(START_BOUND)
    device.take_link_down()

    # Check containment
    await env.wait_cycles(100)
    status = await bench.status(port)
    bench.check(status["CONTAINED"] == 1 and status["LINK_UP"] == 0, f"port {port} after the link down: {status}")
    errors = await env.reg_read("ERR_STATUS", port)
    bench.check(errors >> ERR_LINK_DOWN & 1, f"port {port}: ERR_STATUS {errors:#06x} without the link-down bit")
    await bench.quiet()
    drained = await bench.wait_status(port, "DRAINED")
    bench.check(drained is not None, f"port {port}: DRAINED not set with the link down")
    bench.dma[port].check_finished()

    # Check that host memory holds only bytes of MWrs received before the fall
    received = -(-beats_taken // MWR_BEATS)
    for index, tlp in enumerate(sent):
        seen = ram.read(tlp.address, 4 * tlp.length)
        if index < received:
            wrong = [offset for offset, byte in enumerate(seen) if byte not in (0, tlp.data[offset])]
            bench.check(not wrong, f"MWr {index} at {tlp.address:#x}: {len(wrong)} bytes with foreign values")
        else:
            bench.check(seen == bytes(len(seen)), f"MWr {index} at {tlp.address:#x}, never received, was written")
    log.info("%d of %d MWrs received before the fall, %d DMA writes issued", received, MWR_COUNT,
             bench.dma[port].aw_count)

    # Drain and release with the link back up
    await bench.link_up(port)
    await bench.release(port)
    await bench.clear_errors([port])

    # Check that DMA writes after the release land whole
    later = [make_mwr(bench.rng, dma_base(port) + 0x40000 + index * 0x400, 32) for index in range(4)]
    for tlp in later:
        driver.send(tlp)
    await driver.wait_idle()
    await env.wait_cycles(300)
    for tlp in later:
        bench.check(ram.read(tlp.address, 4 * tlp.length) == bytes(tlp.data),
                    f"DMA write at {tlp.address:#x} after the release not in host memory")
    bench.dma[port].check_finished()
    log.info("cycle %d: %d DMA writes after the release checked", env.cycle, len(later))
    bench.finish()


# Software trigger around the W beat of a configuration write that gets no completion
@cocotb.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
async def test_trigger_after_config_write_beat(dut):
    bench = ContainBench(dut)
    env = bench.env
    await bench.start()
    port = 0
    await env.setup_config_window(port, config_base(port))
    channel = env.host.write_if.w_channel
    device = env.devices[port]
    w_cycles = []
    triggers = []
    env.monitor.w_listeners.append(lambda cycle, data, strobe, last: w_cycles.append(cycle))

    # Count the B of every write here, because the ledger knows only the memory windows
    env.monitor.aw_listeners.remove(bench.ledger.aw)
    env.monitor.b_listeners.remove(bench.ledger.b)
    b_start = env.monitor.b_count
    offsets = {}

    # Note the access phase of every TRIGGER write
    def triggered(port, cycle, label):
        triggers.append(cycle)
        bench.triggered(port, cycle, label)

    bench.apb_watch.on_trigger = triggered

    for all_ones in (False, True):
        await env.set_error_mode(all_ones)
        error = OKAY if all_ones else SLVERR
        for awid, lead in enumerate(W_LEADS):
            label = f"all-ones {int(all_ones)}, W beat released {lead:+d} cycles from the TRIGGER write"

            # Hold the W beat of a configuration write that the device does not answer
            channel.pause = True
            aw_before = env.monitor.aw_count
            address = config_base(port) + ecam_offset(0, 7, 0x70 + awid)
            task = env.host_write_nowait(address, bench.rng.randbytes(4), awid=awid, size=2)
            await wait_until(bench, lambda: env.monitor.aw_count > aw_before, f"{label}: AW")
            await env.wait_cycles(10)
            w_before = len(w_cycles)
            b_before = env.monitor.b_count
            received_before = len(device.received)

            # Start the TRIGGER write and the W beat in the chosen order
            if lead < 0:
                channel.pause = False
                await env.wait_cycles(-lead)
                trigger = cocotb.start_soon(bench.software_trigger(port))
            else:
                trigger = cocotb.start_soon(bench.software_trigger(port))
                await env.wait_cycles(lead)
                channel.pause = False
            await trigger
            try:
                response = await with_timeout(task, 8, "us")
            except SimTimeoutError:
                response = None
            await env.wait_cycles(20)

            # Check the one B of the write against the error response of containment
            offset = triggers[-1] - w_cycles[w_before] if len(w_cycles) > w_before else None
            offsets[(all_ones, lead)] = offset
            answers = env.monitor.b_count - b_before
            bresp = None if response is None else int(response.resp)
            sent = sum(1 for record in device.received[received_before:] if record.tlp.fmt_type == TlpType.CFG_WRITE_0)
            log.info("%s: W handshake %s cycles before the access phase, %d B, BRESP %s, %d CfgWr0 at the device",
                     label, offset, answers, bresp, sent)
            bench.check(response is not None and answers == 1, f"{label}: {answers} B within 8 us, expected one")
            bench.check(bresp == error, f"{label}: BRESP {bresp} without a completion, expected {error}")

            # Drain and release for the next round
            await bench.quiet()
            await bench.release(port)
            await bench.clear_errors([port])

    # Check that no write had a second B, and that the sweep put the W beat in the cycle before the
    # access phase in both modes
    await env.wait_cycles(200)
    rounds = 2 * len(W_LEADS)
    answers = env.monitor.b_count - b_start
    bench.check(answers == rounds, f"{answers} B for {rounds} configuration writes")
    for all_ones in (False, True):
        seen = sorted({offset for (mode, _), offset in offsets.items() if mode == all_ones and offset is not None})
        log.info("all-ones %d: W handshakes at %s cycles before the access phase", all_ones, seen)
        bench.check(1 in seen, f"all-ones {int(all_ones)}: no round took the W beat in the cycle before the access "
                               f"phase, offsets {seen}")
    bench.finish()
