# Odemira-RC error reporting model

from dataclasses import dataclass, field

ERROR_CODES = 16
COUNTER_RANGE = 1 << 32

ERR_MALFORMED = 0
ERR_FATAL_MSG = 1
ERR_NONFATAL_MSG = 2
ERR_COR_MSG = 3
ERR_AXI = 4
ERR_STALL = 5
ERR_CPL_TIMEOUT = 6
ERR_UNEXPECTED_CPL = 7
ERR_POISONED = 8
ERR_UR_CPL = 9
ERR_CA_CPL = 10
ERR_CRS_CPL = 11
ERR_UNSUPPORTED = 12
ERR_SW_TRIGGER = 13
ERR_LINK_DOWN = 14
ERR_OTHER_MSG = 15

CLASS_RESET = 0x6033
TRIGGER_RESET = 0x6033
TRIGGER_ALWAYS = 1 << ERR_SW_TRIGGER | 1 << ERR_LINK_DOWN

# Errors that a received completion raises, which containment drops unreported
COMPLETION_ERRORS = (ERR_UNEXPECTED_CPL, ERR_POISONED, ERR_UR_CPL, ERR_CA_CPL, ERR_CRS_CPL)
NO_HEADER = (ERR_STALL, ERR_SW_TRIGGER, ERR_LINK_DOWN)


@dataclass
class ErrorEvent:
    code: int
    cycle: int
    order: int = 0
    header: list = None


@dataclass
class PortErrors:
    status: int = 0
    counts: list = field(default_factory=lambda: [0] * ERROR_CODES)
    logged: ErrorEvent = None
    candidates: list = field(default_factory=list)
    trigger_mask: int = TRIGGER_RESET
    contained_at: int = None


class ErrorModel:
    """ERR_STATUS, ERR_COUNT, ERR_LOG and containment of every port, from the errors a test reports to it.

    A test calls error() with the cycle in which the unit detects the error (the last receive beat of the TLP, the
    handshake of an error response, the access phase of a TRIGGER write, the first cycle with link_up low). The
    log takes the earliest error since it was cleared, the lowest code among errors of one cycle and the older TLP
    among two of one beat.
    """

    def __init__(self, num_ports):
        self.ports = [PortErrors() for _ in range(num_ports)]

    def clear(self, port):
        self.ports[port] = PortErrors(trigger_mask=self.ports[port].trigger_mask)

    def clear_log(self, port):
        state = self.ports[port]
        state.logged = None
        state.candidates = []

    def set_trigger(self, port, mask):
        self.ports[port].trigger_mask = mask | TRIGGER_ALWAYS

    def release(self, port):
        self.ports[port].contained_at = None

    def contained(self, port, cycle):
        """Whether the port is contained in this cycle, which is from the cycle after its trigger."""
        trigger = self.ports[port].contained_at
        return trigger is not None and cycle > trigger

    def error(self, port, code, cycle, header=None, order=0):
        """Report one error, and return False when containment drops it unreported."""
        state = self.ports[port]
        if code in COMPLETION_ERRORS and self.contained(port, cycle):
            return False
        state.status |= 1 << code
        state.counts[code] = (state.counts[code] + 1) % COUNTER_RANGE
        if state.logged is None:
            state.candidates.append(ErrorEvent(code, cycle, order, None if code in NO_HEADER else header))
        if state.trigger_mask >> code & 1 and state.contained_at is None:
            state.contained_at = cycle
        return True

    def status(self, port):
        return self.ports[port].status

    def count(self, port, code):
        return self.ports[port].counts[code]

    def counts(self, port):
        return list(self.ports[port].counts)

    def log(self, port):
        """The logged error as (code, header), or None while the log is empty."""
        state = self.ports[port]
        if state.logged is None and state.candidates:
            state.logged = min(state.candidates, key=lambda event: (event.cycle, event.code, event.order))
            state.candidates = []
        if state.logged is None:
            return None
        return state.logged.code, state.logged.header

    def contain_cycle(self, port):
        return self.ports[port].contained_at
