# MMIO read path tests

import logging
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiBurstType

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from odr_env import OdrEnv, seed_from_env  # noqa: E402
from odr_model import DECERR, OKAY, SLVERR  # noqa: E402

log = logging.getLogger("cocotb.odr.test")

WINDOW_LOG2 = 24
TIMEOUT_US = 100
CONFIG_BASE = 0x7000_0000
MISS_BASE = 0x6000_0000
WAIT_CYCLES = 200

NP_MRD, NP_CFGRD, NP_CFGWR = 0, 1, 2

# Field widths of a queued request, most significant first
REQUEST_FIELDS = [
    ("kind", 2), ("addr", 62), ("bdf", 16), ("len", 7), ("first_be", 4), ("last_be", 4), ("wdata", 32),
    ("id", 4), ("b_slot", 2), ("shape_addr", 8), ("shape_size", 3), ("shape_beats_m1", 8), ("shape_rlast", 1),
]


def axi_base(port):
    return 0x4000_0000 + (port << WINDOW_LOG2)


def pcie_base(port):
    return 0x9000_0000 + (port << WINDOW_LOG2)


def ecam_offset(device, function, register):
    return device << 15 | function << 12 | register << 2


def unpack_request(value):
    fields = {}
    for name, width in reversed(REQUEST_FIELDS):
        fields[name] = value & ((1 << width) - 1)
        value >>= width
    return fields


def expected_segments(pcie_address, size, beats, arid):
    """Split a read into requests that never cross 256 bytes, from the AXI rules alone."""
    aligned = pcie_address & ~((1 << size) - 1)
    end = aligned + beats * (1 << size) - 1
    current = pcie_address
    segments = []
    while current <= end:
        last = min(current | 0xFF, end)
        length = (last >> 2) - (current >> 2) + 1
        first_be = (0xF << (current & 3)) & 0xF
        last_be = 0xF >> (3 - (last & 3))
        if length == 1:
            first_be &= last_be
            last_be = 0
        segments.append(dict(
            kind=NP_MRD, addr=current >> 2, len=length, first_be=first_be, last_be=last_be, id=arid,
            shape_addr=current & 0xFF, shape_size=size,
            shape_beats_m1=((last & 0xFF) >> size) - ((current & 0xFF) >> size), shape_rlast=int(last == end),
        ))
        current = last + 1
    return segments


class RequestMonitor:
    """Records every request placed in a port queue and every read order entry."""

    def __init__(self, env):
        self.env = env
        self.mmio = env.dut.u_dut.u_mmio
        self.requests = {port: [] for port in range(env.num_ports)}
        self.orders = []
        self.order_held = False
        env.cycle_listeners.append(self.sample)

    def sample(self, cycle):
        if self.env.in_reset:
            return
        segmenter = self.mmio.u_rseg
        if int(segmenter.cw_push.value):
            self.requests[int(segmenter.cw_port.value)].append(unpack_request(int(segmenter.cw_req.value)))
        if int(segmenter.seg_push.value):
            self.requests[int(segmenter.seg_port.value)].append(unpack_request(int(segmenter.seg_req.value)))
        decode = self.mmio.u_rdec
        valid = int(decode.ord_valid.value)
        if valid and not self.order_held:
            self.orders.append(dict(
                id=int(decode.ord_id.value), local=int(decode.ord_local.value), port=int(decode.ord_port.value),
                len=int(decode.ord_len.value), resp=int(decode.ord_resp.value), ones=int(decode.ord_ones.value)))
        self.order_held = bool(valid and not int(decode.ord_ready.value))

    async def wait_requests(self, port, count):
        for _ in range(WAIT_CYCLES):
            if len(self.requests[port]) >= count:
                break
            await RisingEdge(self.env.dut.clk)
        taken, self.requests[port] = self.requests[port][:count], self.requests[port][count:]
        return taken

    async def wait_order(self):
        for _ in range(WAIT_CYCLES):
            if self.orders:
                return self.orders.pop(0)
            await RisingEdge(self.env.dut.clk)
        return None


def compare(case, got, expected):
    for name, value in expected.items():
        assert got[name] == value, f"{case}: {name} is {got[name]:#x}, expected {value:#x} (request {got})"


async def bring_up(dut, ports=(0, 1)):
    env = OdrEnv(dut, seed_from_env())
    await env.start()
    for port in ports:
        await env.setup_port(port)
        await env.setup_memory_window(port, axi_base(port), pcie_base(port), WINDOW_LOG2, combine=False)
    monitor = RequestMonitor(env)
    return env, monitor


def start_read(env, address, length, arid=0, burst=AxiBurstType.INCR, size=None):
    return cocotb.start_soon(env.host_read(address, length, arid=arid, burst=burst, size=size))


def check_env(env):
    errors = env.errors()
    assert not errors, f"{len(errors)} environment errors, first: {errors[0]}"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_read_segments(dut):
    env, monitor = await bring_up(dut)

    # Keep to four requests per port, so that the check holds while no tracker takes them
    cases = [
        (0, 0x0F0, 64, 2, 3),
        (0, 0x203, 29, 5, 4),
        (0, 0x3FE, 2, 0, 5),
        (1, 0x010, 496, 5, 6),
        (1, 0x7FC, 4, 2, 7),
    ]
    for port, offset, length, size, arid in cases:
        address = axi_base(port) + offset
        beats = (offset % (1 << size) + length + (1 << size) - 1) >> size
        log.info("read of %d bytes at %#x, size %d, %d beats, ID %d", length, address, size, beats, arid)
        start_read(env, address, length, arid=arid, size=size)

        order = await monitor.wait_order()
        assert order is not None, f"read at {address:#x}: no read order entry within {WAIT_CYCLES} cycles"
        assert order == dict(id=arid, local=0, port=port, len=beats - 1, resp=OKAY, ones=0), \
            f"read at {address:#x}: order entry {order}"

        expected = expected_segments(pcie_base(port) + offset, size, beats, arid)
        got = await monitor.wait_requests(port, len(expected))
        assert len(got) == len(expected), f"read at {address:#x}: {len(got)} requests, expected {len(expected)}"
        for index, (request, segment) in enumerate(zip(got, expected)):
            compare(f"read at {address:#x} segment {index}", request, segment)
        log.info("read at %#x: %d segments as expected", address, len(got))
    check_env(env)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_local_answers(dut):
    env, monitor = await bring_up(dut)
    await env.setup_config_window(0, CONFIG_BASE)

    # Reads answered here never reach a port queue
    cases = [
        ("decode miss", MISS_BASE + 0x40, 64, AxiBurstType.INCR, 5, True),
        ("FIXED burst", axi_base(0) + 0x40, 64, AxiBurstType.FIXED, 5, False),
        ("WRAP burst", axi_base(0) + 0x40, 64, AxiBurstType.WRAP, 5, False),
        ("configuration, device 3", CONFIG_BASE + ecam_offset(3, 0, 4), 4, AxiBurstType.INCR, 2, False),
        ("configuration, two beats", CONFIG_BASE + ecam_offset(0, 1, 4), 8, AxiBurstType.INCR, 2, False),
        ("configuration, two DWs", CONFIG_BASE + ecam_offset(0, 1, 4), 8, AxiBurstType.INCR, 3, False),
    ]
    arid = 0
    for all_ones in (False, True):
        await env.set_error_mode(all_ones)
        for name, address, length, burst, size, miss in cases:
            arid = (arid + 1) % 16
            start_read(env, address, length, arid=arid, burst=burst, size=size)
            order = await monitor.wait_order()
            assert order is not None, f"{name}: no read order entry within {WAIT_CYCLES} cycles"
            beats = (address % (1 << size) + length + (1 << size) - 1) >> size
            if burst == AxiBurstType.WRAP:
                beats = length >> size
            resp = DECERR if miss else (OKAY if all_ones else SLVERR)
            ones = int(all_ones and not miss)
            assert (order["id"], order["local"], order["len"], order["resp"], order["ones"]) == \
                (arid, 1, beats - 1, resp, ones), f"{name}, all-ones {all_ones}: order entry {order}"
            log.info("%s, all-ones mode %s: answered here with response %d", name, all_ones, resp)
    await env.wait_cycles(20)
    leaked = {port: requests for port, requests in monitor.requests.items() if requests}
    assert not leaked, f"requests reached a port for reads answered here: {leaked}"
    check_env(env)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_config_requests(dut):
    env, monitor = await bring_up(dut, ports=(0,))
    await env.setup_config_window(0, CONFIG_BASE)
    sec_bus = env.model.settings[0].sec_bus

    # Configuration reads of one, two and four bytes
    reads = [(2, 0x10, 0, 4, 2), (5, 0x3FF, 2, 2, 1), (7, 0x04, 3, 1, 0)]
    for function, register, byte, length, size in reads:
        address = CONFIG_BASE + ecam_offset(0, function, register) + byte
        start_read(env, address, length, arid=9, size=size)
        got = await monitor.wait_requests(0, 1)
        assert got, f"configuration read at {address:#x}: no request within {WAIT_CYCLES} cycles"
        first_be = ((1 << length) - 1) << byte
        compare(f"configuration read at {address:#x}", got[0], dict(
            kind=NP_CFGRD, addr=register, bdf=sec_bus << 8 | function, len=1, first_be=first_be, last_be=0, id=9,
            shape_rlast=1))
        log.info("CfgRd0 function %d register %#x First BE %04b", function, register, first_be)

    # A configuration write carries its DW and B slot, and the rest are answered without a request
    data = bytes([0x11, 0x22, 0x33, 0x44])
    address = CONFIG_BASE + ecam_offset(0, 6, 0x21)
    env.host_write_nowait(address, data, awid=4, size=2, strobes=[0x6 << (address % 32)])
    got = await monitor.wait_requests(0, 1)
    assert got, f"configuration write at {address:#x}: no request within {WAIT_CYCLES} cycles"
    compare("configuration write", got[0], dict(kind=NP_CFGWR, addr=0x21, bdf=sec_bus << 8 | 6, len=1,
                                                first_be=0x6, last_be=0, wdata=0x44332211, id=4))
    log.info("CfgWr0 register 0x21 First BE 0110 data %#x", got[0]["wdata"])

    for name, address, length, strobes in [
        ("device 3", CONFIG_BASE + ecam_offset(3, 0, 4), 16, [0xF << 16]),
        ("two DWs", CONFIG_BASE + ecam_offset(0, 0, 0), 32, [0xF0F]),
    ]:
        response = await env.host_write(address, bytes(length), awid=5, size=5, strobes=strobes)
        assert response.resp == SLVERR, f"configuration write, {name}: BRESP {response.resp}"
        log.info("configuration write, %s: BRESP %d", name, response.resp)
    await env.wait_cycles(20)
    assert not monitor.requests[0], f"requests sent for rejected writes: {monitor.requests[0]}"
    check_env(env)
