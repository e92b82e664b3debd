from .build import FRAME_WORDS, SLOT_CYCLES


class SlotRuns:
    """Header cycles of the upstream and their crossing IDs, planned in runs of slots before
    any frame is driven."""

    def __init__(self, sc, bcid):
        self.sc = sc
        self.bcid = bcid
        self.hcycles = []
        self.bcids = {}

    def run(self, h, slots):
        for _ in range(slots):
            self.hcycles.append(h)
            self.bcids[h] = self.bcid
            h += SLOT_CYCLES
            self.bcid = self.sc.next_bcid(self.bcid)
        return h

    def resume(self, steps):
        self.bcid = self.sc.next_bcid(self.bcids[self.hcycles[-1]], steps)

    def send(self, mods=None):
        for c in self.hcycles:
            self.sc.frame(c, self.bcids[c], mods=(mods or {}).get(c, []))
            self.sc.intended[c + 1] = 0


def takeover_t0(h_new, last_resync):
    """First T0 of the new phase that a resync locked on the header at h_new: the first one
    after the lock verdict and at least a slot after the last resync slot."""
    verdict = h_new + FRAME_WORDS
    takeover = h_new + 1 + SLOT_CYCLES
    while takeover <= verdict or takeover < last_resync + SLOT_CYCLES:
        takeover += SLOT_CYCLES
    return takeover


def clean_slots(sc, count, lock_bcid, images=None):
    """Setup, the lock and count slots in which no lane fails, the lock at the crossing ID of
    the lock_bcid option or else at lock_bcid. Returns the T0s."""
    first_h = sc.setup(sc.options)
    t0s, _ = sc.stream(first_h, count, sc.options.get("lock_bcid", lock_bcid), images=images)
    for t0 in t0s:
        sc.intended[t0] = 0
    return t0s
