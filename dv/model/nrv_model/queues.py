"""Ring pick order and statistics counters"""

ST_OK = 0
COUNTER_MASK = 0xFFFFFFFF
COUNTERS = ("jobs", "cbs", "cb_fail", "iters", "errors")


def next_in_rotation(candidates, last):
    """The ring after last in increasing ring number, wrapping to the lowest candidate."""
    later = [ring for ring in sorted(candidates) if ring > last]
    return later[0] if later else min(candidates)


def pick_order(pending, priority, last=None):
    """Rings in the order their descriptors are taken, when every descriptor was posted before the first pick.

    pending maps a ring to its count of descriptors to take, priority maps a ring to its CTRL priority and last
    maps a priority level to the ring served last at that level.
    """
    pending = {ring: count for ring, count in pending.items() if count}
    last = dict(last or {})
    order = []
    while pending:
        level = max(priority[ring] for ring in pending)
        ring = next_in_rotation([ring for ring in pending if priority[ring] == level], last.get(level, -1))
        order.append(ring)
        last[level] = ring
        pending[ring] -= 1
        if not pending[ring]:
            del pending[ring]
    return order


class Statistics:
    """Expected values of the statistics counters, as a range where the specification leaves a block open."""

    def __init__(self):
        self.low = dict.fromkeys(COUNTERS, 0)
        self.high = dict.fromkeys(COUNTERS, 0)

    def _add(self, name, low, high=None):
        self.low[name] += low
        self.high[name] += low if high is None else high

    def job(self, status, blocks=(), maybe_blocks=()):
        """Count one completed job.

        blocks lists (iterations, converged) of the code blocks that a core certainly decodes to the end,
        maybe_blocks those that it may drop instead, each with its iterations and None where convergence is
        undefined.
        """
        self._add("jobs", 1)
        self._add("errors", int(status != ST_OK))
        for iterations, converged in blocks:
            self._add("cbs", 1)
            self._add("iters", iterations)
            self._add("cb_fail", int(not converged))
        for iterations, converged in maybe_blocks:
            self._add("cbs", 0, 1)
            self._add("iters", 0, iterations)
            self._add("cb_fail", 0, 1 if converged is None else int(not converged))

    def decoded(self, result):
        """(iterations, converged) of every code block of a model decode result."""
        return [(block["iterations"], bool(block["converged"])) for block in result["blocks"]]

    def mismatches(self, measured):
        """Counters whose measured value lies outside the expected range, as text."""
        out = []
        for name in COUNTERS:
            low, high = self.low[name], self.high[name]
            value = measured[name]
            if (value - low) & COUNTER_MASK > high - low:
                wanted = f"{low}" if low == high else f"{low} to {high}"
                out.append(f"STAT {name} reads {value}, model {wanted}")
        return out
