# Receive stream monitor

DW_PER_BEAT = 8
COMPLETION_TYPE = 0x0A


class RxMonitor:
    """Reassemble the TLPs that the block accepts on one receive stream and report each at its last beat."""

    def __init__(self, env, port):
        self.env = env
        self.port = port
        dut = env.dut
        self.signals = {name: getattr(dut, f"p{port}_rx_{name}")
                        for name in ("valid", "ready", "data", "sop", "sop_pos", "eop", "eop_dw")}
        self.current = None
        self.listeners = []
        env.cycle_listeners.append(self.sample)

    def sample(self, cycle):
        if self.env.in_reset:
            self.current = None
            return
        signals = self.signals
        if not (int(signals["valid"].value) and int(signals["ready"].value)):
            return
        data = int(signals["data"].value)
        dws = [(data >> (32 * index)) & 0xFFFFFFFF for index in range(DW_PER_BEAT)]
        sop = int(signals["sop"].value)
        start = 4 if int(signals["sop_pos"].value) else 0
        eop = int(signals["eop"].value)
        last = int(signals["eop_dw"].value)

        # End the TLP in progress, which owns the end when no TLP starts here or the end is below DW4
        ended = False
        if self.current is not None:
            if eop and (not sop or last < 4):
                self._done(cycle, self.current + dws[:last + 1])
                self.current = None
                ended = True
            elif not sop:
                self.current += dws
                return
            else:
                self.current = None

        # Start a TLP, which may end in its first beat
        if sop:
            if eop and not ended and last >= start:
                self._done(cycle, dws[start:last + 1])
            else:
                self.current = dws[start:]

    def _done(self, cycle, dws):
        for listener in self.listeners:
            listener(self.port, cycle, dws)


def completion_fields(dws):
    """Tag and requester ID of a completion, or None for any other TLP."""
    if len(dws) < 3 or (dws[0] >> 24) & 0x1F != COMPLETION_TYPE:
        return None
    return (dws[2] >> 8) & 0xFF, dws[2] >> 16
