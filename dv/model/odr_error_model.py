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

# Errors reach the log, status and counters this many cycles after their error cycle. For an unexpected
# completion that only the completion checks find, the error cycle is the cycle in which they judge it.
REPORT_LAG = 2

# The completion checks judge a completion at least this many cycles after its first beat
CHECK_LAG = 5

# Read completion boundary, 64 bytes or 128 with RCB128
RCB_BYTES = 64


class Undecided(Exception):
    """The outcome depends on a cycle that the specification leaves open and the test did not give."""


@dataclass
class ErrorEvent:
    code: int
    cycle: int
    order: int = 0
    header: list = None
    taken: int = None
    later: bool = False


@dataclass
class Request:
    """A host request as the completion checks see it.

    ended is the cycle in which it ended or its timeout was taken. A request ended by a completion whose check cycle
    the test did not give keeps that completion's first beat cycle in ended_received instead. A request that timed
    out keeps its timeout cycle in deadline.
    """
    ended: int = None
    ended_received: int = None
    deadline: int = None
    read: "ReadShape" = None

    def open(self):
        return self.ended is None and self.ended_received is None


@dataclass
class ReadShape:
    """The bytes of an MRd that its successful completions must still return, as the checks of its type see them."""
    address: int
    end: int
    rcb: int = RCB_BYTES

    def judge(self, byte_count, lower_address, length):
        """Return whether a successful CplD passes the MRd check and whether it is the final one."""
        remaining = self.end - self.address
        end_dw = (self.address & ~0x3) + 4 * length
        last_dw = (self.end + 3) & ~0x3
        final = end_dw == last_dw
        fits = (length != 0 and byte_count == remaining and lower_address == self.address & 0x7F and
                (final or end_dw < last_dw and end_dw % self.rcb == 0))
        return fits, final

    def advance(self, length):
        self.address = (self.address & ~0x3) + 4 * length


@dataclass
class PortErrors:
    status: int = 0
    counts: list = field(default_factory=lambda: [0] * ERROR_CODES)
    logged: ErrorEvent = None
    candidates: list = field(default_factory=list)
    trigger_mask: int = TRIGGER_RESET
    contained_at: int = None
    requests: dict = field(default_factory=dict)
    receiving: tuple = None
    reports: list = field(default_factory=lambda: [0] * ERROR_CODES)


class ErrorModel:
    """ERR_STATUS, ERR_COUNT, ERR_LOG and containment of every port, from the errors a test reports to it.

    A test calls error() with the cycle in which the unit detects the error (the last receive beat of the TLP, the
    handshake of an error response, the access phase of a TRIGGER write), link_down() with the first cycle with
    link_up low, and completion() with the cycles of a host request's completions. The log takes the error taken
    first since it was cleared, the lowest code among errors taken in one cycle and the older TLP among two of one
    beat.
    """

    def __init__(self, num_ports):
        self.ports = [PortErrors() for _ in range(num_ports)]

    def clear(self, port):
        self.ports[port] = PortErrors(trigger_mask=self.ports[port].trigger_mask)

    def clear_log(self, port):
        state = self.ports[port]
        state.logged = None
        state.candidates = []

    def clear_status(self, port, mask):
        """Clear ERR_STATUS bits as a W1C write does."""
        state = self.ports[port]
        state.status &= ~mask
        for code in range(ERROR_CODES):
            if mask >> code & 1:
                state.reports[code] = 0

    def set_trigger(self, port, mask):
        self.ports[port].trigger_mask = mask | TRIGGER_ALWAYS

    def release(self, port):
        self.ports[port].contained_at = None
        self.ports[port].requests = {}

    def contained(self, port, cycle):
        """Whether the port is contained in this cycle, which is from the cycle after its trigger."""
        trigger = self.ports[port].contained_at
        return trigger is not None and cycle > trigger

    def error(self, port, code, cycle, header=None, order=0, received=None, later=False):
        """Report one error, and return False when containment drops it unreported.

        received is the cycle of a completion's first beat when that differs from the error cycle. later says that
        the error cycle is only known to be no earlier than the one given.
        """
        state = self.ports[port]
        if code in COMPLETION_ERRORS and self.contained(port, cycle if received is None else received):
            return False
        state.status |= 1 << code
        state.reports[code] += 1
        state.counts[code] = (state.counts[code] + 1) % COUNTER_RANGE
        if state.logged is None:
            state.candidates.append(ErrorEvent(code, cycle, order, None if code in NO_HEADER else header,
                                               cycle + REPORT_LAG, later))
        if state.trigger_mask >> code & 1 and (state.contained_at is None or later and state.contained_at >= cycle):
            if later:
                raise Undecided("the error cycle decides when the port was contained")
            state.contained_at = cycle
        return True

    # Receive stream
    def tlp_start(self, port, cycle, header):
        """Open a TLP on the receive stream at its first beat. A start reports no error of its own."""
        self.ports[port].receiving = (cycle, header)

    def tlp_end(self, port):
        self.ports[port].receiving = None

    def link_down(self, port, cycle):
        """Report a fall of link_up in the first cycle it is sampled low, and return the TLP that it cut.

        The fall ends a TLP that is open on the receive stream, which raises no error of its own because the link
        down contains the port. The cut TLP is returned as (first beat cycle, header), or None, so that a test can
        give a cut CplD to completion(), which judges it from its header. The next start after the link comes up
        is an ordinary start.
        """
        state = self.ports[port]
        cut = state.receiving
        state.receiving = None
        self.error(port, ERR_LINK_DOWN, cycle)
        return cut

    # Completion checks of host requests
    def request(self, port, key, read=None):
        """Start a host request that waits for its completions, with the ReadShape of an MRd that the model checks."""
        self.ports[port].requests[key] = Request(read=read)

    def timeout(self, port, key, cycle, timeout_cycle=None):
        """Fail a waiting request by its completion timeout, taken in the given cycle, and report the timeout.

        timeout_cycle is the timeout cycle of the request, the cycle before the one given unless completions held
        the timeout back. A completion whose first beat came in or before it is judged as though the request had
        not timed out, so one that ends the request withdraws the timeout, whichever of the two is given first.
        """
        request = self.ports[port].requests[key]
        if not request.open() or self.contained(port, cycle):
            return False
        request.ended = cycle
        request.deadline = cycle - 1 if timeout_cycle is None else timeout_cycle
        return self.error(port, ERR_CPL_TIMEOUT, cycle)

    def _withdraw_timeout(self, port, request):
        """Take back the timeout of a request that a completion ended in time."""
        state = self.ports[port]
        if state.logged is not None and state.logged.code == ERR_CPL_TIMEOUT and state.logged.cycle == request.ended:
            raise ValueError("the log was read after a timeout that a later call withdrew, so give the completions "
                             "received in or before the timeout cycle first")
        if state.trigger_mask >> ERR_CPL_TIMEOUT & 1 and state.contained_at == request.ended:
            raise ValueError("a timeout that contained the port was withdrawn, so give the completions received in "
                             "or before the timeout cycle first")
        state.counts[ERR_CPL_TIMEOUT] = (state.counts[ERR_CPL_TIMEOUT] - 1) % COUNTER_RANGE
        if state.reports[ERR_CPL_TIMEOUT]:
            state.reports[ERR_CPL_TIMEOUT] -= 1
            if not state.reports[ERR_CPL_TIMEOUT]:
                state.status &= ~(1 << ERR_CPL_TIMEOUT)
        for event in state.candidates:
            if event.code == ERR_CPL_TIMEOUT and event.cycle == request.ended:
                state.candidates.remove(event)
                break
        request.ended = None
        request.deadline = None

    def completion(self, port, key, received, header, judged=None, status=None, fits=True, final=True, order=0,
                   shape=None):
        """Report the errors of one completion of a request, with the right requester ID and a known status.

        Call it in receive order, because the checks judge the completions of a port in that order. received is
        the cycle of the first beat and judged the cycle in which the completion checks judge it, or None where
        the test knows only that it is CHECK_LAG or more cycles later. status is the code of a poisoned, UR, CA or
        CRS completion, fits tells whether a successful completion passes the check of its request type, and
        final whether it ends its request. For a request with a ReadShape, shape gives the CplD's byte count, lower
        address and length instead, and the model judges it. Every completion that passes advances the expected
        byte count and address, whether it is judged before or after a trigger. A completion received in or
        before the timeout cycle of its request is judged as though the request had not timed out, and one
        received after it is never applied. Return the codes reported, or raise Undecided.
        """
        request = self.ports[port].requests[key]
        earliest = received + CHECK_LAG if judged is None else judged
        if request.read is not None and shape is not None:
            fits, final = request.read.judge(*shape)

        # Judge a completion that came in time for a timed-out request as though the request still waited
        timed_out = request.deadline is not None
        in_time = timed_out and received <= request.deadline
        if in_time and (status not in (None, ERR_POISONED) or status is None and fits and final):
            self._withdraw_timeout(port, request)
            timed_out = in_time = False

        # Find whether the tag still waited at the first beat, which it stops doing in the cycle after its end
        if in_time:
            waited = True
        elif request.ended is not None:
            waited = request.ended >= received
        elif request.ended_received is not None:
            if received > request.ended_received + CHECK_LAG:
                raise Undecided("the check cycle of the completion that ended the request decides whether the tag "
                                "waited at this one's first beat")
            waited = True
        else:
            waited = True
        if not waited:
            return self._report(port, ERR_UNEXPECTED_CPL, received, header, order)
        if status is not None:
            if status != ERR_POISONED and not timed_out:
                self._end(request, received, judged)
            return self._report(port, status, received, header, order)

        # Judge it as the checks do, against the requests as they stood at the end of any trigger cycle
        if timed_out:
            ended = not in_time
        elif request.ended is not None:
            if request.ended >= earliest and judged is None:
                raise Undecided("the check cycle decides whether the request had ended before it")
            ended = request.ended < earliest
        else:
            ended = request.ended_received is not None
        if fits and not ended:
            if request.read is not None and shape is not None:
                request.read.advance(shape[2])
            if final:
                self._end(request, received, judged)
            return []
        if self.error(port, ERR_UNEXPECTED_CPL, earliest, header, order, received=received, later=judged is None):
            return [ERR_UNEXPECTED_CPL]
        return []

    def _end(self, request, received, judged):
        if judged is None:
            request.ended_received = received
        else:
            request.ended = judged

    def _report(self, port, code, cycle, header, order):
        return [code] if self.error(port, code, cycle, header, order) else []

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
            first = min(state.candidates, key=lambda event: (event.taken, event.code, event.order))
            if first.later and len(state.candidates) > 1:
                raise Undecided("the error cycle of the first candidate decides the log")
            state.logged = first
            state.candidates = []
        if state.logged is None:
            return None
        return state.logged.code, state.logged.header

    def contain_cycle(self, port):
        return self.ports[port].contained_at
