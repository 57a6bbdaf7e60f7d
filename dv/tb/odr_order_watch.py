# Inbound order probes

from cocotb.triggers import RisingEdge

from odr_rx_driver import RX_NP_DEPTH, RxDriver

# Stand-in for one idle cycle in the beat queue
IDLE = None

DMA_CHANNELS = ("aw", "w", "b", "ar")


class ScheduledRx(RxDriver):
    """Receive driver whose beat queue can also hold idle cycles, so that a TLP starts a set number of beats after
    the previous one ends."""

    def idle(self, count=1):
        self.packer.flush()
        self.packer.beats.extend([IDLE] * count)

    def end_beat(self):
        """Close the held beat, so that the next TLP starts in a beat of its own."""
        self.packer.flush()

    def stop(self):
        """Drop every queued beat and the beat on offer, as the link partner does when the link falls."""
        self.packer.beats.clear()
        self.packer.pending = None
        self._current = None
        self._idle()

    async def _run(self):
        while True:
            await RisingEdge(self.clock)

            if not self.reset_n.value:
                self._current = None
                self._idle()
                continue

            # Return NP credits on release
            if self.rx_np_release.value:
                self.np_released += 1
                self.np_credits += 1
                if self.np_credits > RX_NP_DEPTH:
                    self.errors.append(f"port {self.port}: rx_np_release without an NP request")
                    self.np_credits = RX_NP_DEPTH

            # Retire the beat on handshake
            if self._current is not None and self.rx_ready.value:
                self._current = None
                self.beats_sent += 1

            if self._current is not None:
                continue

            if not self.packer.beats:
                self.packer.flush()

            # Spend an idle marker as one cycle with rx_valid low
            if self.packer.beats and self.packer.beats[0] is IDLE:
                self.packer.beats.popleft()
                self.rx_valid.value = 0
                continue

            beat = None
            if self.packer.beats:
                head = self.packer.beats[0]
                if not head.np_start or self.np_credits > 0:
                    beat = self.packer.beats.popleft()
                    if beat.np_start:
                        self.np_credits -= 1
                        self.np_sent += 1
                        self.min_credits = min(self.min_credits, self.np_credits)
                else:
                    self.credit_waits += 1

            if beat is None:
                self.rx_valid.value = 0
            else:
                self._current = beat
                self._drive(beat)


class DmaStalls:
    """Hold the ready of AW, W and AR, and the valid of B, low in chosen cycle windows of one DMA master."""

    def __init__(self, env, port):
        self.env = env
        ram = env.dma[port]
        self.channels = {
            "aw": ram.write_if.aw_channel,
            "w": ram.write_if.w_channel,
            "b": ram.write_if.b_channel,
            "ar": ram.read_if.ar_channel,
        }
        self.windows = {name: [] for name in DMA_CHANNELS}
        self.held = {name: False for name in DMA_CHANNELS}
        env.cycle_listeners.append(self.sample)

    def plan(self, base, windows):
        """Windows as {channel: (first, last)} in cycles from base, inclusive."""
        for name in DMA_CHANNELS:
            self.windows[name] = [(base + first, base + last) for first, last in windows.get(name, ())]

    def hold(self, name, value=True):
        self.held[name] = value
        self.channels[name].pause = value or self._in_window(name, self.env.cycle + 1)

    def clear(self):
        for name in DMA_CHANNELS:
            self.windows[name] = []
            self.held[name] = False
            self.channels[name].pause = False

    def _in_window(self, name, cycle):
        return any(first <= cycle <= last for first, last in self.windows[name])

    def sample(self, cycle):
        # Set the pause for the next cycle, because the channel samples it at the coming edge
        for name, channel in self.channels.items():
            channel.pause = self.held[name] or self._in_window(name, cycle + 1)


class OrderProbe:
    """Cycles of the handshakes and first offers that the inbound order rules speak of, on one port."""

    def __init__(self, env, port):
        self.env = env
        self.port = port
        dut = env.dut
        prefix = f"p{port}_m_axi_"
        self.dma = {name: getattr(dut, prefix + name)
                    for name in ("awvalid", "awready", "bvalid", "bready", "arvalid", "arready", "araddr",
                                 "wvalid", "wready", "wstrb")}
        self.rx = {name: getattr(dut, f"p{port}_rx_{name}")
                   for name in ("valid", "ready", "sop", "sop_pos", "eop", "eop_dw")}
        self.release = getattr(dut, f"p{port}_rx_np_release")
        self.link_up = getattr(dut, f"p{port}_link_up")
        self.dut = dut
        self.trigger_address = None
        self.trigger_writes = []
        self.rx_starts = []
        self.rx_ends = []
        self._rx_open = False
        self._w_offered = None
        self.b_cycles = []
        self.aw_cycles = []
        self.ar_offers = []
        self.msi_offers = []
        self.msi_accepts = []
        self.r_offers = {}
        self.releases = []
        self.strobed_w = []
        self._ar_waiting = False
        self._msi_waiting = False
        self._r_waiting = False
        env.cycle_listeners.append(self.sample)

    def clear(self):
        for record in (self.b_cycles, self.aw_cycles, self.ar_offers, self.msi_offers, self.msi_accepts,
                       self.releases, self.strobed_w, self.trigger_writes, self.rx_starts, self.rx_ends):
            record.clear()
        self.r_offers.clear()

    def watch_trigger(self, address, mask):
        """Record the access phase of every write to address with a bit of mask set."""
        self.trigger_address = address
        self.trigger_mask = mask

    def value(self, name):
        return int(self.dma[name].value)

    def sample(self, cycle):
        if self.env.in_reset:
            self._ar_waiting = self._msi_waiting = self._r_waiting = self._rx_open = False
            self._w_offered = None
            return
        dut = self.dut

        # DMA master handshakes and first offers
        if self.value("awvalid") and self.value("awready"):
            self.aw_cycles.append(cycle)
        if self.value("bvalid") and self.value("bready"):
            self.b_cycles.append(cycle)
        if self.value("arvalid"):
            if not self._ar_waiting:
                self.ar_offers.append((cycle, self.value("araddr")))
            self._ar_waiting = not self.value("arready")
        if self.value("wvalid"):
            if self._w_offered is None:
                self._w_offered = cycle
            if self.value("wready"):
                if self.value("wstrb"):
                    self.strobed_w.append(self._w_offered)
                self._w_offered = None

        # Interrupt output
        if int(dut.msi_valid.value) and int(dut.msi_port.value) == self.port:
            if not self._msi_waiting:
                self.msi_offers.append((cycle, int(dut.msi_addr.value), int(dut.msi_data.value)))
            ready = int(dut.msi_ready.value)
            if ready:
                self.msi_accepts.append(cycle)
            self._msi_waiting = not ready
        elif not int(dut.msi_valid.value):
            self._msi_waiting = False

        # First offer of every host R beat run, by ID
        if int(dut.s_axi_rvalid.value):
            if not self._r_waiting:
                self.r_offers.setdefault(int(dut.s_axi_rid.value), []).append(cycle)
            self._r_waiting = not int(dut.s_axi_rready.value)
        else:
            self._r_waiting = False

        if int(self.release.value):
            self.releases.append(cycle)

        # Receive handshakes as TLP starts and ends, and the fall of the link, which ends an open TLP
        if not int(self.link_up.value):
            self._rx_open = False
        rx = {name: int(signal.value) for name, signal in self.rx.items()}
        if rx["valid"] and rx["ready"]:
            ended = False
            if self._rx_open and rx["eop"] and (not rx["sop"] or rx["eop_dw"] < 4):
                self.rx_ends.append(cycle)
                self._rx_open = False
                ended = True
            if rx["sop"]:
                self.rx_starts.append(cycle)
                start = 4 if rx["sop_pos"] else 0
                if rx["eop"] and not ended and rx["eop_dw"] >= start:
                    self.rx_ends.append(cycle)
                else:
                    self._rx_open = True

        # CONTAIN_CTRL writes with TRIGGER set
        if self.trigger_address is not None and int(dut.apb_psel.value) and int(dut.apb_penable.value) \
                and int(dut.apb_pwrite.value) and int(dut.apb_paddr.value) & ~0x3 == self.trigger_address \
                and int(dut.apb_pwdata.value) & self.trigger_mask:
            self.trigger_writes.append(cycle)

    def first_after(self, records, since):
        cycles = [item[0] if isinstance(item, tuple) else item for item in records]
        return next((cycle for cycle in cycles if cycle >= since), None)
