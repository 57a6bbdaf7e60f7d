# Signal watches of the top-level tests


def port_signals(dut, port, group, *names):
    """Harness signals p<port>_<group>_<name>, in the order named."""
    return [getattr(dut, f"p{port}_{group}_{name}") for name in names]

