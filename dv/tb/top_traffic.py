"""Decode path load from memory traffic"""
from nrv_model import params as model_params
from tb.axi_mem import BEAT

# Lane halves of the two decoder cores together
HALVES = 4


def overlaps(low, high, address, beats):
    return address < high and low < address + BEAT * beats


def harq_span(item):
    """Addresses of a job's HARQ buffers, from the first to the end of the last stride of its format."""
    tbp = item.tbp
    low = item.desc["harq_addr"]
    return low, low + tbp["C"] * model_params.harq_stride(tbp["NCB"], tbp["HARQ_FMT"])


def covered(intervals, start, stop):
    """Cycles of [start, stop) inside at least one interval."""
    total, reach = 0, start
    for low, high in sorted(intervals):
        low, high = max(low, reach), min(high, stop)
        if high > low:
            total += high - low
        reach = max(reach, high)
    return total


def peak(intervals):
    """Most intervals open in one cycle."""
    edges = sorted([(low, 1) for low, _ in intervals] + [(high, -1) for _, high in intervals])
    level = best = 0
    for _, step in edges:
        level += step
        best = max(best, level)
    return best


class TrafficLog:
    """Request cycles of every job's transfers, as the memory port saw them.

    A job is read from its first soft-bit request to its last, combined from its first HARQ fetch request to its
    last write-back request, and held by the cores from the end of both until its decoded-TB write is requested.
    """

    def __init__(self, model):
        self.model = model
        self.writes = []
        model.write_listeners.append(lambda burst, cycle: self.writes.append(burst))

    def events(self, item):
        desc = item.desc
        reads = self.model.read_log
        soft = (desc["in_addr"], desc["in_addr"] + len(item.data))
        out = (desc["out_addr"], desc["out_addr"] + item.out_length)
        found = {"soft": [cycle for cycle, address, beats, _ in reads if overlaps(*soft, address, beats)],
                 "output": [burst["aw_cycle"] for burst in self.writes
                            if overlaps(*out, burst["addr"], burst["beats"])],
                 "fetch": [], "writeback": []}
        if desc["harq_en"]:
            harq = harq_span(item)
            found["fetch"] = [cycle for cycle, address, beats, _ in reads if overlaps(*harq, address, beats)]
            found["writeback"] = [burst["aw_cycle"] for burst in self.writes
                                  if overlaps(*harq, burst["addr"], burst["beats"])]
        return found

    def harq_moved(self, item):
        """Beats fetched and bytes written back, by strobe, over the HARQ buffers of a job."""
        low, high = harq_span(item)
        fetched = sum(beats for _, address, beats, _ in self.model.read_log if overlaps(low, high, address, beats))
        written = sum(bin(strobe).count("1") for burst in self.writes
                      if overlaps(low, high, burst["addr"], burst["beats"]) for _, strobe in burst["data"])
        return fetched, written

    def held(self, items):
        """Cycles from the end of each job's soft-bit read and HARQ write-back to its decoded-TB write."""
        spans = []
        for item in items:
            found = self.events(item)
            if found["soft"] and found["output"]:
                spans.append((max(found["soft"] + found["writeback"]), min(found["output"])))
        return spans

    def unit_load(self, items, start, stop):
        """Busy fraction of each unit of the decode path over [start, stop), for jobs of one code block each."""
        window = stop - start
        recovery, combine = [], []
        for item in items:
            found = self.events(item)
            if found["soft"]:
                recovery.append((min(found["soft"]), max(found["soft"]) + 1))
            if found["fetch"] or found["writeback"]:
                combine.append((min(found["fetch"] + found["writeback"]), max(found["fetch"] + found["writeback"]) + 1))
        held = sum(max(0, min(high, stop) - max(low, start)) for low, high in self.held(items)) / window
        soft_beats = sum(beats for cycle, address, beats, _ in self.model.read_log if start <= cycle < stop and
                         any(overlaps(item.desc["in_addr"], item.desc["in_addr"] + len(item.data), address, beats)
                             for item in items))
        read_beats = sum(beats for cycle, _, beats, _ in self.model.read_log if start <= cycle < stop)
        write_beats = sum(burst["beats"] for burst in self.writes if start <= burst["aw_cycle"] < stop)
        recovery_busy = covered(recovery, start, stop)
        return {
            "soft-bit read and rate recovery": recovery_busy / window,
            "HARQ combine": covered(combine, start, stop) / window,
            "cores": min(1.0, held / HALVES),
            "read channel": read_beats / window,
            "write channel": write_beats / window,
            "code blocks held": held,
            "soft-bit beats per busy cycle": soft_beats / max(recovery_busy, 1),
        }


UNITS = ("soft-bit read and rate recovery", "HARQ combine", "cores", "read channel", "write channel")

# Code blocks held for the cores to count as the unit that sets the rate, as a fraction of the halves
FULL = 0.9


def limiter(load):
    """Name the unit that sets the rate: the cores while they hold a block in nearly every half, otherwise the
    busiest unit ahead of them. Rate recovery takes a beat of soft bits a cycle, so a front end that is busy while
    the soft bits arrive slower than that waits on the read channel's latency."""
    if load["cores"] >= FULL:
        return "the cores"
    unit = max((unit for unit in UNITS if unit != "cores"), key=lambda unit: load[unit])
    if unit == UNITS[0]:
        return f"the soft-bit read and rate recovery, with soft bits arriving at " \
               f"{load['soft-bit beats per busy cycle']:.2f} beats per busy cycle"
    return f"the {unit}"
