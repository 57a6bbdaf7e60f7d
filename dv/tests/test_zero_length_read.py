# Zero-length inbound reads

import logging
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles
from cocotbext.pcie.core.tlp import CplStatus, Tlp, TlpType
from cocotbext.pcie.core.utils import PcieId

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from odr_env import OdrEnv, seed_from_env  # noqa: E402
from odr_inbound_model import completion_boundary, dma_completions  # noqa: E402
from odr_tlp import memory_read  # noqa: E402

log = logging.getLogger("cocotb.odr.zero_length")

TIMEOUT_US = 400
PORT = 0
PORT_REQUESTER_ID = 0x0100
DEVICE_ID = 0x0200
READ_BASE = 0x2000_0000
LONG_READS = 8
LONG_DWS = 64
ROUND_STRIDE = 0x1000
WAIT_CYCLES = 4000


def make_mrd(address, length, tag, first_be=0xF, last_be=0xF):
    return memory_read(address, length, tag, DEVICE_ID, first_be, last_be)


def expected_zero_length_completion(request):
    """One CplD of one zero DW with byte count 1 and lower address bits 1:0 of 00."""
    tlp = Tlp.create_completion_data_for_tlp(request, PcieId.from_int(PORT_REQUESTER_ID))
    tlp.status = CplStatus.SC
    tlp.byte_count = 1
    tlp.lower_address = request.address & 0x7C
    tlp.set_data(bytes(4))
    return tlp


def dw_text(raw):
    return " ".join(raw[index:index + 4].hex() for index in range(0, len(raw), 4))


async def zero_length_rounds(dut, lanes):
    env = OdrEnv(dut, seed_from_env() + 419)
    await env.start()
    await env.setup_port(PORT)
    rx = env.attach_rx_drivers(gap=0.0, start=0)[PORT]
    device = env.devices[PORT]
    ram = env.dma[PORT]
    boundary = completion_boundary(0, 0, 0)
    failures = []

    def fail(text):
        log.error("%s", text)
        failures.append(text)

    for round_number, lane in enumerate(lanes):
        base = READ_BASE + ROUND_STRIDE * round_number
        ram.write(base, env.rng.randbytes(LONG_READS * 4 * LONG_DWS))
        tag = (round_number * (LONG_READS + 1)) % 256

        # Send eight long reads and then the zero-length read
        requests = [make_mrd(base + 4 * LONG_DWS * index, LONG_DWS, (tag + index) % 256)
                    for index in range(LONG_READS)]
        zero_address = base + 0x800 + 4 * lane
        zero_length = make_mrd(zero_address, 1, (tag + LONG_READS) % 256, first_be=0, last_be=0)
        expected = [(request, completion) for request in requests
                    for completion in dma_completions(request, boundary, ram.read)]
        since = len(device.received)
        for request in requests + [zero_length]:
            rx.send(request)
        log.info("round %d: %d MRds of %d DW, then a zero-length MRd at %#x (DW lane %d)", round_number,
                 LONG_READS, LONG_DWS, zero_address, lane)

        # Wait for every completion
        start = env.cycle
        while len(device.received) - since < len(expected) + 1 and env.cycle - start < WAIT_CYCLES:
            await ClockCycles(dut.clk, 8)
        seen = [record.tlp for record in device.received[since:]]
        if len(seen) != len(expected) + 1:
            fail(f"round {round_number}: {len(seen)} completions, expected {len(expected) + 1}")
            continue

        # Check the long reads against the model
        for (request, want), tlp in zip(expected, seen):
            fields = (tlp.fmt_type, tlp.status, tlp.tag, tlp.byte_count, tlp.lower_address, tlp.length)
            wanted = (TlpType.CPL_DATA, CplStatus.SC, request.tag, want.byte_count, want.lower_address, want.length)
            if fields != wanted or bytes(tlp.data)[:want.size] != want.data:
                fail(f"round {round_number}: completion for tag {request.tag:#04x} at {want.address:#x} has "
                     f"{fields}, expected {wanted}, or other data")
                break

        # Check the zero-length completion against the encoder
        want = expected_zero_length_completion(zero_length).pack()
        got = seen[-1].pack()
        if got != want:
            fail(f"round {round_number}: zero-length read at {zero_address:#x} answered with {dw_text(got)}, "
                 f"expected {dw_text(want)}")
        else:
            log.info("round %d: zero-length read answered with %s", round_number, dw_text(got))

    for device in env.devices:
        failures.extend(device.errors)
    failures.extend(rx.errors)
    if rx.np_released != rx.np_sent:
        failures.append(f"{rx.np_sent} MRds sent and {rx.np_released} rx_np_release pulses")
    if failures:
        raise AssertionError(f"{len(failures)} checks failed, first: {failures[0]}")


# Zero-length read whose DW lies in the upper half of its 32-byte block
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_zero_length_upper_half(dut):
    await zero_length_rounds(dut, (4, 5, 6, 7))


# The same with the DW in the lower half
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_zero_length_lower_half(dut):
    await zero_length_rounds(dut, (0, 1, 2, 3))
