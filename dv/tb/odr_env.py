# Odemira-RC cocotb environment

import logging
import os
import random
import sys
import warnings
from dataclasses import dataclass
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge
from cocotbext.apb import Apb4Bus, ApbMaster
from cocotbext.axi import AxiBurstType, AxiBus, AxiMaster, AxiRam

warnings.filterwarnings("ignore", category=DeprecationWarning, module=r"cocotbext\..*")

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from odr_device import CREDIT_TYPES, OdrDevice  # noqa: E402
from odr_model import OdrModel  # noqa: E402
from odr_regmap import RegMap  # noqa: E402
from odr_rx_driver import RxDriver  # noqa: E402

CLOCK_PERIOD_PS = 1876
RESET_CYCLES = 8
MAX_PORTS = 8

# AxiRam needs a size that fits a Python index, so the top two address bits wrap
DMA_SPACE = 1 << 62

# Marks a wuser value as a strobe mask for the W hook below
STROBE_MASK_FLAG = 1 << 32


def pause_pattern(rng, probability, burst=1):
    while True:
        if probability > 0 and rng.random() < probability:
            for _ in range(rng.randint(1, burst)):
                yield True
        else:
            yield False


@dataclass
class HostBeat:
    cycle: int
    data: int
    strobe: int
    last: bool


class HostMonitor:
    def __init__(self, dut):
        self.dut = dut
        self.aw_listeners = []
        self.w_listeners = []
        self.w_stall_listeners = []
        self.b_listeners = []
        self.ar_listeners = []
        self.r_listeners = []
        self.aw_count = 0
        self.w_count = 0
        self.b_count = 0
        self.handles = {
            name: getattr(dut, "s_axi_" + name)
            for name in (
                "awvalid awready awid awaddr awlen awsize awburst awcache "
                "wvalid wready wdata wstrb wlast bvalid bready bid bresp "
                "arvalid arready arid araddr arlen arsize arburst "
                "rvalid rready rid rdata rresp rlast"
            ).split()
        }

    def value(self, name):
        return int(self.handles[name].value)

    def sample(self, cycle):
        # Take B ahead of AW so that a write retired in the same cycle frees its slot
        if self.value("bvalid") and self.value("bready"):
            self.b_count += 1
            fields = (self.value("bid"), self.value("bresp"))
            for listener in self.b_listeners:
                listener(cycle, *fields)
        if self.value("awvalid") and self.value("awready"):
            self.aw_count += 1
            fields = (
                self.value("awid"),
                self.value("awaddr"),
                self.value("awlen"),
                self.value("awsize"),
                self.value("awburst"),
                self.value("awcache"),
            )
            for listener in self.aw_listeners:
                listener(cycle, *fields)
        if self.value("wvalid") and self.value("wready"):
            self.w_count += 1
            fields = (self.value("wdata"), self.value("wstrb"), bool(self.value("wlast")))
            for listener in self.w_listeners:
                listener(cycle, *fields)
        elif self.value("wvalid"):
            for listener in self.w_stall_listeners:
                listener(cycle)
        if self.ar_listeners and self.value("arvalid") and self.value("arready"):
            fields = (
                self.value("arid"),
                self.value("araddr"),
                self.value("arlen"),
                self.value("arsize"),
                self.value("arburst"),
            )
            for listener in self.ar_listeners:
                listener(cycle, *fields)
        if self.r_listeners and self.value("rvalid") and self.value("rready"):
            fields = (self.value("rid"), self.value("rdata"), self.value("rresp"), bool(self.value("rlast")))
            for listener in self.r_listeners:
                listener(cycle, *fields)


class OdrEnv:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.seed = seed
        self.rng = random.Random(seed)
        self.log = logging.getLogger("cocotb.odr.env")
        self.log.setLevel(logging.INFO)
        self.regs = RegMap()
        self.cycle = 0
        self.in_reset = True
        self.cycle_listeners = []
        self.reset_listeners = []

        self.num_ports = int(dut.tb_num_ports.value)
        self.wcb_lines = int(dut.tb_wcb_lines.value)
        self.log.info("build with %d ports and %d buffer lines, seed %d", self.num_ports, self.wcb_lines, seed)

        self._drive_idle()

        # Silence the start-up banners of the bus models
        logging.disable(logging.INFO)

        # Host MMIO master with a strobe mask carried in wuser
        self.host = AxiMaster(AxiBus.from_prefix(dut, "s_axi"), dut.clk, dut.rst_n, reset_active_level=False)
        self.host.write_if.wuser_present = True
        self._wrap_w_channel()

        # Let AW run well ahead of W, because the default depth of 2 caps single-beat writes at one per two cycles
        self.host.write_if.aw_channel.queue_occupancy_limit = 16
        self.host.write_if.w_channel.queue_occupancy_limit = 16
        for channel in (self.host.write_if.aw_channel, self.host.write_if.w_channel, self.host.read_if.ar_channel):
            logging.getLogger(channel.log.name).setLevel(logging.WARNING)
        self.host.write_if.log.setLevel(logging.WARNING)
        self.host.read_if.log.setLevel(logging.WARNING)

        # Register master
        self.apb = ApbMaster(Apb4Bus.from_prefix(dut, "apb"), dut.clk, seednum=seed)
        self.apb.log.setLevel(logging.WARNING)

        # DMA memories and downstream devices
        self.dma = []
        self.devices = []
        for port in range(self.num_ports):
            ram = AxiRam(AxiBus.from_prefix(dut, f"p{port}_m_axi"), dut.clk, dut.rst_n, reset_active_level=False,
                         size=DMA_SPACE)
            ram.write_if.log.setLevel(logging.WARNING)
            ram.read_if.log.setLevel(logging.WARNING)
            self.dma.append(ram)
            device = OdrDevice(dut, port, random.Random(seed * 131 + port))
            device.drive_idle()
            self.devices.append(device)

        logging.disable(logging.NOTSET)

        self.model = OdrModel(self.num_ports, busy=lambda port: self.devices[port].busy_cycles,
                              wcb_lines=self.wcb_lines, stream=lambda port: self.devices[port])
        self.monitor = HostMonitor(dut)
        self.monitor.aw_listeners.append(self.model.aw)
        self.monitor.w_listeners.append(self.model.w)
        self.monitor.w_stall_listeners.append(self.model.w_stall)
        self.monitor.b_listeners.append(self.model.b)
        for device in self.devices:
            device.listeners.append(self._device_tlp)

    def _drive_idle(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.msi_ready.value = 1
        for name in ("awvalid", "wvalid", "bready", "arvalid", "rready"):
            getattr(dut, "s_axi_" + name).value = 0
        dut.s_axi_arcache.value = 0
        for port in range(MAX_PORTS):
            prefix = f"p{port}_"
            for name in ("rx_valid", "rx_data", "rx_sop", "rx_sop_pos", "rx_eop", "rx_eop_dw"):
                getattr(dut, prefix + name).value = 0
            for name in ("awready", "wready", "bvalid", "bid", "bresp", "arready", "rvalid", "rid", "rdata",
                         "rresp", "rlast"):
                getattr(dut, f"{prefix}m_axi_{name}").value = 0
            if port >= self.num_ports:
                getattr(dut, prefix + "tx_ready").value = 0
                getattr(dut, prefix + "link_up").value = 0
                for kind in CREDIT_TYPES:
                    for name in ("valid", "hdr", "data"):
                        getattr(dut, f"{prefix}fc_{kind}_{name}").value = 0

    def _wrap_w_channel(self):
        channel = self.host.write_if.w_channel
        send = channel.send

        async def masked_send(beat):
            user = int(beat.wuser)
            if user & STROBE_MASK_FLAG:
                beat.wstrb = int(beat.wstrb) & user & (STROBE_MASK_FLAG - 1)
            beat.wuser = 0
            await send(beat)

        channel.send = masked_send

    def _device_tlp(self, port, record):
        if record.bytes_written:
            self.model.device_write(port, record)

    # Clock, cycle loop and reset
    async def start(self, link_up=True):
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_PERIOD_PS, unit="ps").start())
        cocotb.start_soon(self._cycle_loop())
        await self.reset()
        if link_up:
            await self.bring_links_up()

    async def _cycle_loop(self):
        clock = RisingEdge(self.dut.clk)
        devices = self.devices
        while True:
            await clock
            self.cycle += 1
            self.in_reset = not int(self.dut.rst_n.value)
            if not self.in_reset:
                self.monitor.sample(self.cycle)
            for device in devices:
                device.sample(self.cycle, self.in_reset)
            for device in devices:
                device.drive(self.cycle)
            self.model.tick(self.cycle)
            for listener in self.cycle_listeners:
                listener(self.cycle)

    async def reset(self, cycles=RESET_CYCLES, keep_link=False):
        self.log.info("cycle %d: reset asserted for %d cycles%s", self.cycle, cycles,
                      ", link_up held high" if keep_link else "")
        for device in self.devices:
            if keep_link and device.link:
                device.restart_credits()
            else:
                device.take_link_down()
            device.reset_stream()
        self.dut.rst_n.value = 0
        await self.wait_cycles(cycles)
        self.model.reset()
        for listener in self.reset_listeners:
            listener()
        self.dut.rst_n.value = 1
        await self.wait_cycles(2)
        self.log.info("cycle %d: reset released", self.cycle)

    async def bring_links_up(self, ports=None):
        for port in self.ports(ports):
            self.devices[port].bring_link_up()
        await self.wait_cycles(4)

    async def wait_cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    def ports(self, ports=None):
        return range(self.num_ports) if ports is None else ports

    # Receive stream drivers
    def attach_rx_drivers(self, gap=0.0, start="random"):
        self.rx = [
            RxDriver(self.dut, port, self.dut.clk, self.dut.rst_n, seed=self.seed * 16 + port, gap=gap, start=start,
                     log=self.log)
            for port in range(self.num_ports)
        ]
        return self.rx

    # Register access
    async def reg_write(self, name, value, port=None, error_expected=False):
        await self.apb.write(self.regs.address(name, port), value, error_expected=error_expected)

    async def reg_read(self, name, port=None, error_expected=False):
        data = await self.apb.read(self.regs.address(name, port), error_expected=error_expected)
        return int.from_bytes(data, "little")

    async def reg_write_fields(self, name, port=None, **fields):
        await self.reg_write(name, self.regs.encode(name, port, **fields), port)

    async def reg_read_fields(self, name, port=None):
        return self.regs.decode(name, await self.reg_read(name, port), port)

    async def reg_write_address(self, name_prefix, address, port=None):
        await self.reg_write(name_prefix + "_LO", address & 0xFFFFFFFF, port)
        await self.reg_write(name_prefix + "_HI", address >> 32, port)

    # Port and window setup, mirrored into the model and the device
    async def setup_port(self, port, requester_id=None, sec_bus=None, mps=0, rcb128=0, cpl_boundary=0):
        requester_id = (0x0100 + port * 8) if requester_id is None else requester_id
        sec_bus = (port + 1) if sec_bus is None else sec_bus
        await self.reg_write_fields("PORT_CFG", port, REQUESTER_ID=requester_id, SEC_BUS=sec_bus)
        await self.reg_write_fields("PORT_LINK", port, MPS=mps, RCB128=rcb128, CPL_BOUNDARY=cpl_boundary)
        settings = self.model.settings[port]
        settings.requester_id = requester_id
        settings.sec_bus = sec_bus
        settings.mps = mps
        self.devices[port].requester_id = requester_id
        self.devices[port].mps_bytes = 128 << mps

    async def setup_memory_window(self, port, axi_base, pcie_base, size_log2, combine=True, enable=True):
        await self.reg_write_address("MEM_AXI", axi_base, port)
        await self.reg_write_address("MEM_PCIE", pcie_base, port)
        await self.reg_write_fields("MEM_CTRL", port, EN=int(enable), COMBINE=int(combine), SIZE_LOG2=size_log2)
        window = self.model.settings[port].memory
        window.enabled = enable
        window.combine = combine
        window.size_log2 = size_log2
        window.axi_base = axi_base
        window.pcie_base = pcie_base

    async def disable_memory_window(self, port):
        window = self.model.settings[port].memory
        await self.reg_write_fields("MEM_CTRL", port, EN=0, COMBINE=int(window.combine), SIZE_LOG2=window.size_log2)
        window.enabled = False

    async def setup_config_window(self, port, axi_base, enable=True):
        await self.reg_write_address("CFG_AXI", axi_base, port)
        await self.reg_write_fields("CFG_CTRL", port, EN=int(enable))
        window = self.model.settings[port].config
        window.enabled = enable
        window.axi_base = axi_base

    async def setup_doorbells(self, port, base, stride_log2, count, enable=True):
        await self.reg_write_address("DB_BASE", base, port)
        await self.reg_write_fields("DB_CTRL", port, EN=int(enable), STRIDE_LOG2=stride_log2, COUNT=count)
        doorbells = self.model.settings[port].doorbells
        doorbells.enabled = enable
        doorbells.base = base
        doorbells.stride_log2 = stride_log2
        doorbells.count = count

    async def set_hold(self, port, cycles):
        await self.reg_write_fields("WCB_HOLD", port, LIMIT=cycles)
        self.model.settings[port].hold = cycles

    async def set_error_mode(self, all_ones, msi_enable=False):
        await self.reg_write_fields("ODR_CTRL", ERR_ALL_ONES=int(all_ones), MSI_EN=int(msi_enable))
        self.model.err_all_ones = all_ones

    # Flow control and backpressure
    def set_credits(self, port, kind, hdr, data):
        self.devices[port].set_credits(kind, hdr, data)

    def set_tx_ready(self, probability, stall_length=1, ports=None):
        for port in self.ports(ports):
            self.devices[port].ready_probability = probability
            self.devices[port].stall_length = stall_length

    def set_host_backpressure(self, w_gap=0.0, b_stall=0.0, aw_gap=0.0, burst=3):
        write = self.host.write_if
        write.w_channel.set_pause_generator(pause_pattern(self.rng, w_gap, burst) if w_gap else None)
        write.b_channel.set_pause_generator(pause_pattern(self.rng, b_stall, burst) if b_stall else None)
        write.aw_channel.set_pause_generator(pause_pattern(self.rng, aw_gap, burst) if aw_gap else None)

        # Clear the pause flag by hand, because removing a generator leaves its last value in place
        for channel, probability in ((write.w_channel, w_gap), (write.b_channel, b_stall), (write.aw_channel, aw_gap)):
            if not probability:
                channel.pause = False

    # Host MMIO writes, with an optional per-beat strobe mask
    def host_write_nowait(self, address, data, awid=0, burst=AxiBurstType.INCR, size=None, cache=0b0011,
                          strobes=None):
        wuser = 0
        if strobes is not None:
            wuser = [STROBE_MASK_FLAG | mask for mask in strobes]
        return cocotb.start_soon(self.host.write(address, bytes(data), awid=awid, burst=burst, size=size,
                                                 cache=cache, wuser=wuser))

    async def host_write(self, address, data, awid=0, burst=AxiBurstType.INCR, size=None, cache=0b0011,
                         strobes=None):
        return await self.host_write_nowait(address, data, awid, burst, size, cache, strobes)

    async def host_read(self, address, length, arid=0, burst=AxiBurstType.INCR, size=None):
        return await self.host.read(address, length, arid=arid, burst=burst, size=size)

    # Drain and end of test
    def host_idle(self):
        return self.host.write_if.idle() and self.host.read_if.idle()

    async def wait_host(self):
        while not self.host_idle():
            await RisingEdge(self.dut.clk)

    def tx_idle(self):
        return all(device.idle() for device in self.devices)

    async def drain(self, timeout_cycles=20000, quiet_cycles=64):
        start = self.cycle
        quiet = 0
        while self.cycle - start < timeout_cycles:
            await RisingEdge(self.dut.clk)
            busy = not self.host_idle() or self.model.pending() or not self.tx_idle()
            quiet = 0 if busy else quiet + 1
            if quiet >= quiet_cycles:
                return True
        self.log.error("drain timed out after %d cycles, %d bytes pending", timeout_cycles, self.model.pending())
        return False

    def errors(self):
        errors = list(self.model.errors)
        for device in self.devices:
            errors.extend(device.errors)
        return errors

    def finish(self):
        self.model.final_check(self.devices)
        for device in self.devices:
            device.payload_report()
        errors = self.errors()
        stats = self.model.stats
        self.log.info(
            "simulated %d cycles: %d writes, %d beats, %d bytes written, %d bytes received, %d TLPs",
            self.cycle,
            stats["writes"],
            stats["beats"],
            stats["bytes"],
            stats["received"],
            sum(device.tlps for device in self.devices),
        )
        self.log.info("%d writes found a full ring or a stalled W channel (%d a full ring of their own), so their "
                      "hold bound started when the rings had room", stats["hold_relaxed"], stats["ring_full"])
        if errors:
            for message in errors[:20]:
                self.log.error("%s", message)
            raise AssertionError(f"{len(errors)} checks failed, first: {errors[0]}")


def seed_from_env(default=1):
    return int(os.environ.get("ODR_SEED", default))
