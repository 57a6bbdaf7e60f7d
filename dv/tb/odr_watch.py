# Signal watches of the top-level tests


def port_signals(dut, port, group, *names):
    """Harness signals p<port>_<group>_<name>, in the order named."""
    return [getattr(dut, f"p{port}_{group}_{name}") for name in names]


class WriteWatch:
    """Access phases of APB writes to one register, only those that set a bit of mask when it is given."""

    def __init__(self, env, name, port=None, mask=None):
        self.env = env
        self.address = env.regs.address(name, port)
        self.mask = mask
        self.cycles = []
        env.cycle_listeners.append(self.sample)

    def sample(self, cycle):
        dut = self.env.dut
        if not (int(dut.apb_psel.value) and int(dut.apb_penable.value) and int(dut.apb_pwrite.value)):
            return
        if int(dut.apb_paddr.value) & ~0x3 != self.address:
            return
        if self.mask is None or int(dut.apb_pwdata.value) & self.mask:
            self.cycles.append(cycle)
