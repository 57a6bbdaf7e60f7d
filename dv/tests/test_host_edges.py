# Host write edge cases

import logging
import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import test_doorbell as doorbell  # noqa: E402
from odr_device import MEMORY_WRITES  # noqa: E402

log = logging.getLogger("cocotb.odr.host")

OKAY = 0
TIMEOUT_US = 400
LINE_BYTES = 64


# A doorbell rung again after its line has left supersedes nothing
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_ring_after_line_left(dut):
    env, _ = await doorbell.bring_up(dut, hold=16)
    await env.reg_write("CNT_SUPERSEDE", 0, 0)
    env.model.clear_counts()
    device = env.devices[0]
    address = doorbell.doorbell_base(0)
    target = address - doorbell.axi_base(0) + doorbell.pcie_base(0)
    values = []
    for round_number in range(4):
        value = 0x1111_1111 * (round_number + 1)
        values.append(value)
        result = await env.host_write(address, value.to_bytes(4, "little"), size=2)
        assert int(result.resp) == OKAY, f"ring {round_number} answered {result.resp}"

        # Let the line reach its deadline, leave and free its slot before the next ring
        await env.drain(quiet_cycles=64)
        seen = int.from_bytes(device.read_memory(target, 4), "little")
        log.info("ring %d: %#010x written, device holds %#010x", round_number, value, seen)
        assert seen == value, f"ring {round_number}: device holds {seen:#010x}, rung {value:#010x}"
    supersedes = await env.reg_read("CNT_SUPERSEDE", 0)
    sent = sum(1 for record in device.received if record.tlp.fmt_type in MEMORY_WRITES)
    log.info("%d rings, %d MWr TLPs, CNT_SUPERSEDE %d", len(values), sent, supersedes)
    assert supersedes == 0, f"CNT_SUPERSEDE {supersedes} for rings whose earlier line had left"
    assert sent == len(values), f"{sent} MWr TLPs for {len(values)} rings to an empty ring"
    await doorbell.finish(env)


# Writes that fill every line of the ring while the posted credits are withheld, and more that wait
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_ring_fill_with_credits_withheld(dut):
    credits = 2
    env, _ = await doorbell.bring_up(dut, combine=False, hold=0, credits=(credits, 64))
    device = env.devices[0]
    lines = env.wcb_lines
    device.withhold = True
    tasks = []
    for index in range(3 * lines):
        address = doorbell.axi_base(0) + 0x20000 + LINE_BYTES * index
        tasks.append(env.host_write_nowait(address, bytes((index + offset) & 0xFF for offset in range(16)), size=4))
    await env.wait_cycles(400)
    done = sum(1 for task in tasks if task.done())
    sent = sum(1 for record in device.received if record.tlp.fmt_type in MEMORY_WRITES)
    log.info("%d of %d writes answered and %d sent with %d posted header credits and %d lines", done, len(tasks),
             sent, credits, lines)
    assert sent == credits, f"{sent} MWr TLPs sent on {credits} header credits"
    assert done < len(tasks), f"all {done} writes answered with {credits} sent, none waited for a free line"
    device.release_credits()
    for task in tasks:
        result = await task
        assert int(result.resp) == OKAY, f"write answered {result.resp}"
    await doorbell.finish(env)


# Back-to-back AWs of several IDs to one port while W is held back
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_aw_burst_with_w_held(dut):
    env, _ = await doorbell.bring_up(dut, hold=64)
    channel = env.host.write_if.w_channel
    channel.pause = True
    tasks = []
    for index in range(12):
        address = doorbell.axi_base(0) + 0x30000 + 0x40 * index
        tasks.append(env.host_write_nowait(address, bytes([index] * 32), awid=index % 4, size=5))
    await env.wait_cycles(40)
    accepted = env.monitor.aw_count
    log.info("%d AW handshakes with W held", accepted)
    channel.pause = False
    for task in tasks:
        result = await task
        assert int(result.resp) == OKAY, f"write answered {result.resp}"
    assert accepted >= 3, f"only {accepted} AWs accepted back to back"
    await doorbell.finish(env)
