# Fence queue reference model

FENCE_W = 16
FENCE_MASK = (1 << FENCE_W) - 1
HALF_RANGE = 1 << (FENCE_W - 1)
COUNTERS = ("wr", "msi")


def through(count, fence):
    """Tell whether a count has reached a fence, within half the count range either side."""
    return ((count - fence) & FENCE_MASK) < HALF_RANGE


class Request:
    """One ended request and the fences that it waits for."""

    def __init__(self, idx, wr_fence, msi_fence, pushed):
        self.idx = idx
        self.fence = {"wr": wr_fence & FENCE_MASK, "msi": msi_fence & FENCE_MASK}
        self.passed = {"wr": False, "msi": False}
        self.pushed = pushed

    def __repr__(self):
        return f"Request(idx={self.idx}, fence={self.fence}, passed={self.passed}, pushed={self.pushed})"


class FenceModel:
    """Cycle model of the fence queue, kept as a list of requests in push order.

    A request passes a fence once, and stays passed until it leaves. Each counter passes at most one request a cycle,
    the oldest request that has not passed it, and a request pushed behind requests that have all passed a counter is
    judged on that counter in its push cycle. A request leaves in the cycle after it has passed both counters, once
    every request ahead of it has left.
    """

    def __init__(self):
        self.queue = []
        self.cycle = 0

    def release(self, contained):
        """Give the index that leaves in this cycle, or None."""
        if contained or not self.queue:
            return None
        head = self.queue[0]
        return head.idx if all(head.passed.values()) else None

    def waiting(self, counter):
        """Give the oldest request that has not passed a counter, or None."""
        return next((request for request in self.queue if not request.passed[counter]), None)

    def clock(self, contained, flush, push, counts):
        """Advance to the next cycle, with push None or (idx, wr_fence, msi_fence)."""
        leaving = self.release(contained) is not None
        self.cycle += 1

        # Drop every request, and any push in the same cycle
        if contained or flush:
            self.queue = []
            return

        # Pass the oldest waiting request of each counter
        judged = {counter: self.waiting(counter) for counter in COUNTERS}
        for counter, request in judged.items():
            if request is not None and through(counts[counter], request.fence[counter]):
                request.passed[counter] = True

        # Judge a push behind a queue that has passed every counter
        if push is not None:
            request = Request(*push, pushed=self.cycle - 1)
            for counter in COUNTERS:
                request.passed[counter] = judged[counter] is None and through(counts[counter],
                                                                              request.fence[counter])

        if leaving:
            self.queue.pop(0)
        if push is not None:
            self.queue.append(request)

    def held(self):
        return [request.idx for request in self.queue]
