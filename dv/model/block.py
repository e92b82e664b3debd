from concurrent.futures import ProcessPoolExecutor
from dataclasses import dataclass, field

import numpy as np

from . import registers as reg
from .build import (COMMIT_LATEST, FIFO_BEATS, FRAME_BEATS, FRAME_WORDS, NUM_PHI,
                    PRELOCK_COMMIT_CYCLES, QUIET_CYCLES, RESET_SYNC_CYCLES, SLOT_CYCLES,
                    TOWERS_PER_LANE, WINDOW_CYCLES)
from .check import CheckReport, check_event, check_seeds
from .jet_check import check_jets_and_sums, jet_statistics
from .event import QUEUE_BUFFERS, frame_beats, process_event
from .link import build_timelines, crc32_words, header_fields, towers_from_words
from .spy import ADDR_SPY_CTRL, ADDR_SPY_EVENT, ADDR_SPY_MATCH, ADDR_SPY_STATUS, SpyAmbiguity, \
    SpyModel
from .stimulus import (CUT, PAIRED, UNCHECKED, Backpressure, Deposit, End, ExpectedFrame, Read,
                       Reset, Slot, SpyBackpressure, Write, opened_cycle)

SEARCH = "search"
ATTEMPT = "attempt"
LOCKED = "locked"
LAST_SLOT_CYCLE = SLOT_CYCLES - 2  # T0+88 closes the header period


STATUS_LOCKED = 1 << 0
STATUS_PENDING = 1 << 1
STATUS_RESYNC = 1 << 2
STATUS_PHASE = 0x7F << 8


def masked(value, known):
    """A read value with only the known bits compared."""
    return value if known == 0xFFFFFFFF else (value & known, known)


class AmbiguousStimulus(Exception):
    """Raised for a stimulus whose outcome depends on behaviour left open."""


@dataclass
class EventSummary:
    clusters: list
    seed_overflow: bool
    unconverged: bool
    far_drop: bool
    sat_flag: bool
    total_et: int
    unclustered_et: int
    stats: dict
    check: CheckReport
    jets: list = field(default_factory=list)
    ht: int = 0
    met: int = 0
    met_angle: int = 0


def evaluate_event(raw, lane_fail, settings, tag, with_check=True):
    result = process_event(raw.astype(np.int64), lane_fail, settings)
    report = CheckReport()
    if with_check:
        check_event(tag, result, report)
        check_seeds(tag, result, settings, report)
        check_jets_and_sums(tag, result, settings, report)
    stats = {
        "seeds": len(result.seed_positions),
        "seed_positions": tuple(result.seed_positions),
        "mask": int(result.mask.sum()),
        "pops": result.queue_pops,
        "queue_drop": result.queue_drop,
        "orphan_pools": result.orphan_pools,
        "far_records": result.far_records,
        "shared": result.shared_towers,
        "big_clusters": sum(c.energy > 65535 for c in result.clusters),
        "sat_clusters": sum(c.sat for c in result.clusters),
        "zero_clusters": sum(c.energy == 0 for c in result.clusters),
        "max_fifo": result.stats["max_fifo"],
        "side": result.stats["side"],
        "max_staging": result.stats["max_staging"],
        "queue_drops": {kind: result.stats[f"{kind}_drops"] for kind in QUEUE_BUFFERS},
    }
    stats.update(jet_statistics(result))
    return EventSummary(result.clusters, result.seed_overflow, result.unconverged,
                        result.far_drop, result.sat_flag, result.total_et,
                        result.unclustered_et, stats, report, result.jets, result.ht,
                        result.met, result.met_angle)


@dataclass
class Timer:
    next_t0: int
    prev_t0: int
    prev_bcid: int
    last_t0: int = None
    resync_after: int = None


@dataclass
class SlotRun:
    t0: int
    seq: int
    bcid: int
    resync: bool
    lane_fail: int = 0
    skews: dict = field(default_factory=dict)
    pending: object = None
    summary: EventSummary = None
    dropped: bool = False
    released: bool = False
    raw: np.ndarray = None
    settings: object = None


@dataclass
class Commit:
    accept: int
    captured: object
    immediate: bool
    apply_t0: int = None
    accept_last: int = None  # a paired chain accepts it somewhere from accept to here
    before: object = None  # the commit whose pending bit the chain waited on


@dataclass
class Attempt:
    h0: int
    success: bool
    when: int
    bcid: int = 0
    headers: dict = field(default_factory=dict)


class BlockModel:
    def __init__(self, build, records, workers=1, with_check=True, keep_raw=False):
        self.build = build
        self.keep_raw = keep_raw
        self.records = records
        self.workers = workers
        self.with_check = with_check
        self.mismatches = []
        self.slots = []
        self.frames = []
        self.attempts = []

        ends = [r for r in records if isinstance(r, End)]
        if len(ends) != 1:
            raise ValueError("stimulus needs exactly one E record")
        self.end = ends[0].cycle
        self.timelines = build_timelines(build, [r for r in records if isinstance(r, Slot)])
        self.header_lanes = {}
        for lane, timeline in enumerate(self.timelines):
            for cycle, _, _ in timeline.headers:
                self.header_lanes[cycle] = self.header_lanes.get(cycle, 0) | (1 << lane)

        self.in_reset = bytearray(self.end + 1)
        self.closed = bytearray(self.end + 2)  # the readies are low
        rst_low = bytearray(self.end + 1)
        for r in records:
            if isinstance(r, Reset):
                last = min(self.end, r.cycle + r.length - 1 + RESET_SYNC_CYCLES)
                for n in range(r.cycle, last + 1):
                    self.in_reset[n] = 1
                for n in range(r.cycle, last + 2):
                    self.closed[n] = 1
                for n in range(r.cycle, min(self.end + 1, r.cycle + r.length)):
                    rst_low[n] = 1
        self.tready = bytearray([1]) * (self.end + FRAME_BEATS + 1)
        for r in records:
            if isinstance(r, Backpressure):
                for n in range(r.cycle, r.cycle + r.length):
                    if n < len(self.tready):
                        self.tready[n] = 0

        spy_tready = bytearray([1]) * (self.end + 1)
        for r in records:
            if isinstance(r, SpyBackpressure):
                for n in range(r.cycle, min(self.end + 1, r.cycle + r.length)):
                    spy_tready[n] = 0
        self.spy = SpyModel(build, self.timelines, spy_tready)

        self.deposits = {}
        for r in records:
            if isinstance(r, Deposit):
                self.deposits.setdefault(r.cycle, []).append(r)

        self.reads = {}
        self.writes = {}
        self.presented = set()
        self.held_in_reset = set()  # cycles of accesses presented in the reset tail
        for kind in (Read, Write):
            table = self.reads if kind is Read else self.writes
            self.plan_channel(kind, table, rst_low)

    # ACCESS TIMING
    # A record's cycle is its act cycle. Its later channel is accepted in the cycle before, and
    # the response is valid from the cycle after. The readies stay low from the cycle after
    # acceptance up to the cycle in which the response is taken, so the next access is accepted
    # at the earliest one cycle later. They are also low in the internal reset and the cycle
    # after it. A write cut after one channel frees its side when rst_n falls, which may be long
    # before its act cycle, so accesses go in the order of their first accepted channel.

    def plan_channel(self, kind, table, rst_low):
        taken = None  # cycle in which the previous response is taken
        accepted = -1
        for r in sorted(records_of(self.records, kind), key=opened_cycle):
            lead = abs(r.lead) if kind is Write else 0
            accept = r.cycle - 1
            opened = accept - lead  # the earlier channel is accepted here
            first = opened - r.early
            free = accepted + 1 if taken is None else taken + 1
            if opened < free or first <= accepted:
                raise AmbiguousStimulus(f"access at cycle {first} while the one before is"
                                        f" still open until {free - 1}")
            if 0 <= opened <= self.end and self.closed[opened] and r.resp != CUT:
                raise AmbiguousStimulus(f"access taken at {opened} while the readies are low"
                                        " after a reset")

            # An AXI master may raise a valid at the edge after it sees rst_n high, which falls
            # in the last cycles of the internal reset. Such an access, or one presented in the
            # first cycle after the internal reset, is held and taken in the second.
            tail = range(first, opened)
            held = (r.early and 1 < opened and r.cycle <= self.end
                    and not self.closed[opened] and self.closed[opened - 1]
                    and not self.in_reset[opened - 1] and self.in_reset[opened - 2]
                    and all(n == opened - 1 or self.in_reset[n] and not rst_low[n]
                            and not rst_low[n - 1] for n in tail))
            waiting = taken is not None and opened == taken + 1
            if r.early and not waiting and not held:
                raise AmbiguousStimulus(f"access at {r.cycle} held off with no response"
                                        " waiting")
            if held:
                self.held_in_reset.update(tail)
            accepted = accept
            taken = r.cycle + 1 + r.stall
            if r.resp == CUT:
                accepted = self.plan_cut(r, lead, first, opened)
                taken = None
                continue
            if taken > self.end:
                raise ValueError(f"access at {r.cycle} is answered after the end cycle")
            table[r.cycle] = r
            self.presented.update(range(first, r.cycle + 1))

    def plan_cut(self, r, lead, first, opened):
        """Checks a cut access and returns the last cycle that its side stays taken."""
        if r.stall or r.early:
            raise ValueError(f"access cut at {r.cycle} has a stall or is held")
        if lead:
            # Only the earlier channel is presented, and a reset must come before the other
            low = next((n for n in range(opened + 1, min(r.cycle, self.end) + 1)
                        if self.in_reset[n]), None)
            if self.in_reset[opened] or low is None:
                raise ValueError(f"write cut at {r.cycle} needs one channel taken and a reset"
                                 " after it")
            self.presented.update(range(first, opened + 1))
            return low - 1
        if self.in_reset[opened] or not self.in_reset[r.cycle]:
            # Accepted whole, and rst_n is low in its act cycle
            raise ValueError(f"access cut at {r.cycle} needs acceptance before a reset that"
                             " starts in its act cycle")
        self.presented.update(range(first, opened + 1))
        return opened

    # RESET

    def reset_state(self):
        self.regs = reg.RegisterFile(self.build)
        self.commit = None
        self.paired_writes = []  # (cycle, addr, data, strb, commit) of paired shadow writes
        self.unknown_shadow = set()
        self.increments = {}
        self.counter_base = {}
        self.snapshot = {}
        self.snapshot_at = None
        self.skew_updates = {k: [] for k in range(self.build.num_lanes)}
        self.state = SEARCH
        self.search_from = 0
        self.last_header = -1
        self.deferred_resync = False
        self.attempt = None
        self.timer = None
        self.ever_locked_at = None
        self.resync_at = None
        self.takeover_t0 = None
        self.seq = 0
        self.releases = {}
        self.fifo = []
        self.occupancy = 0
        self.drop_pending = False

    def enter_reset(self, n):
        # The frame being sent ends where it is, and the frames behind it are lost
        for left, slot, beats, exact in self.fifo:
            frame = next(f for f in self.frames if f.beats is beats)
            if left < FRAME_BEATS:
                frame.cut = FRAME_BEATS - left
            else:
                self.frames.remove(frame)
        self.reset_state()
        self.spy.reset(n)

    def leave_reset(self, n):
        self.search_from = n
        self.last_header = n - 1

    # COUNTERS

    def count(self, name, earliest, latest=None, amount=1):
        self.increments.setdefault(name, []).append((earliest, latest or earliest, amount))

    def take_snapshot(self, n):
        snap = {}
        for name, items in self.increments.items():
            total = 0
            for earliest, latest, amount in items:
                if latest < n:
                    total += amount
                elif earliest < n:
                    total = None
                    break
            if total is not None:
                total = (total + self.counter_base.get(name, 0)) % 2 ** 64
            snap[name] = total
        for name, base in self.counter_base.items():
            snap.setdefault(name, base)
        self.snapshot = snap
        self.snapshot_at = n

    # COUNTER START VALUES

    def deposit(self, n, d):
        """A testbench deposit into a live counter, made before the first lock."""
        if self.ever_locked_at is not None:
            raise AmbiguousStimulus(f"deposit at {n} after the first lock")
        if d.name == "event":
            self.seq = d.value & 0xFFFF
        elif d.name.startswith("lane"):
            self.counter_base[("lane", int(d.name[4:]))] = d.value % 2 ** 64
        elif d.name in reg.COUNTERS:
            self.counter_base[d.name] = d.value % 2 ** 64
        else:
            raise ValueError(f"unknown counter {d.name} in a deposit")

    # COMMIT

    def pending(self, n, c=None):
        c = self.commit if c is None else c
        if c is None:
            return False
        if c.accept_last is not None and n <= c.accept_last:
            return self.pending(n, c.before) if n <= c.accept else None
        if n <= c.accept:
            return False
        if c.immediate:
            return None if n <= last_accept(c) + PRELOCK_COMMIT_CYCLES else False
        if c.apply_t0 is None or n <= c.apply_t0:
            return True
        if n <= c.apply_t0 + COMMIT_LATEST:
            return None
        return False

    def ever_locked(self, n):
        # The verdict cycle of the first lock still counts as before it
        return self.ever_locked_at is not None and n > self.ever_locked_at

    # SLOTS

    def start_slot(self, n):
        timer = self.timer
        c = self.commit
        if c and c.accept_last is not None and c.accept < n <= c.accept_last:
            raise AmbiguousStimulus(f"T0 at {n} inside a paired commit chain")
        if c and not c.immediate and c.apply_t0 is None and c.accept < n:
            self.regs.active = c.captured
            c.apply_t0 = n
        active = self.regs.active
        steps = (n - timer.prev_t0) // SLOT_CYCLES
        bcid = timer.prev_bcid
        for _ in range(steps):
            bcid = predict_bcid(bcid, active.settings)
        timer.prev_t0 = n
        timer.prev_bcid = bcid
        timer.last_t0 = n
        timer.next_t0 = n + SLOT_CYCLES

        resync = timer.resync_after is not None and n > timer.resync_after
        slot = SlotRun(n, self.seq, bcid, resync)
        self.seq += 1
        self.slots.append(slot)
        if not resync:
            self.check_lanes(slot, n, self.regs.lane_enable)
            slot.settings = active.event_settings(self.build.num_eta)
        self.spy.slot(slot, n)
        release = n + self.build.latency
        if release <= self.end:
            self.releases[release] = slot
            if not resync:
                slot.pending = self.submit(slot)

    def check_lanes(self, slot, t0, enable):
        ne = self.build.num_eta
        raw = np.zeros((NUM_PHI, ne), dtype=np.uint16)
        for k, timeline in enumerate(self.timelines):
            headers = timeline.headers_between(t0 - 1, t0 + LAST_SLOT_CYCLE)
            in_window = [h for h in headers if h[0] <= t0 + WINDOW_CYCLES - 2]
            # The first header of the period is accepted when it lies in the window, whatever its
            # contents, and LANE_SKEW takes it for disabled lanes too. A read from T0+90 on
            # returns it, and one up to T0+89 the offset before.
            if headers and headers[0][0] <= t0 + WINDOW_CYCLES - 2:
                h = headers[0][0]
                self.skew_updates[k].append((t0 + SLOT_CYCLES, h - t0 + 1))
            if not enable >> k & 1:
                slot.lane_fail |= 1 << k
                continue
            ok = len(headers) == 1 and len(in_window) == 1
            if ok:
                h, _, segment = headers[0]
                bcid, number = header_fields(segment.word(h))
                words = timeline.frame_after(h, segment)
                ok = (bcid == slot.bcid and number == k and words is not None
                      and crc32_words(words[:-1]) == int(words[-1]) & 0xFFFFFFFF)
            if ok:
                lo = k * TOWERS_PER_LANE
                raw[:, lo:lo + TOWERS_PER_LANE] = towers_from_words(words)
                slot.skews[k] = h - t0 + 1
            else:
                slot.lane_fail |= 1 << k
                # The counter steps at T0+90, so a snapshot acting then leaves it out
                self.count(("lane", k), t0 + SLOT_CYCLES)
        slot.raw = raw

    def submit(self, slot):
        args = (slot.raw, slot.lane_fail, slot.settings, f"event {slot.seq} (T0 {slot.t0})",
                self.with_check)
        if not self.keep_raw:
            slot.raw = None
        if self.executor is not None:
            return self.executor.submit(evaluate_event, *args)
        return args

    def summary(self, slot):
        if slot.summary is None:
            if isinstance(slot.pending, tuple):
                slot.summary = evaluate_event(*slot.pending)
            else:
                slot.summary = slot.pending.result()
            slot.pending = None
        return slot.summary

    # INGEST

    def open_attempt(self, h0, enable):
        last = h0 + WINDOW_CYCLES - 1
        failures = []
        headers = {}
        bcids = {}
        for k, timeline in enumerate(self.timelines):
            if not enable >> k & 1:
                continue
            found = timeline.headers_between(h0, last)
            if not found:
                failures.append(last)
                continue
            h, _, segment = found[0]
            bcid, number = header_fields(segment.word(h))
            bcids.setdefault(h, set()).add(bcid)
            if number != k:
                failures.append(h)
            headers[k] = h
            failures.append(frame_failure(timeline, h, segment))

        # The opening headers set the crossing ID of the attempt, and the first header with
        # another ID is the wrong one
        expected = bcids[h0]
        for h in sorted(bcids):
            if len(expected) > 1 or bcids[h] != expected:
                failures.append(h)
                break
        failures = [f for f in failures if f is not None]
        if failures:
            attempt = Attempt(h0, False, min(failures))
        else:
            attempt = Attempt(h0, True, max(headers.values()) + FRAME_WORDS,
                              next(iter(expected)), headers)
        self.attempts.append(attempt)
        self.attempt = attempt
        self.state = ATTEMPT
        # A wrong first header fails the attempt in the cycle that opens it
        self.verdict(h0)

    def verdict(self, n):
        attempt = self.attempt
        if self.state != ATTEMPT or attempt.when != n:
            return
        self.attempt = None
        if not attempt.success:
            self.state = SEARCH
            self.search_from = n + 1
            return
        t0 = attempt.h0 + 1
        if self.ever_locked_at is None:
            self.ever_locked_at = n
        old = self.timer
        if old and old.next_t0 == n:
            self.start_slot(n)
        first = t0 + SLOT_CYCLES
        while first <= n or (old and old.last_t0 is not None
                              and first < old.last_t0 + SLOT_CYCLES):
            first += SLOT_CYCLES
        self.timer = Timer(first, t0, attempt.bcid)
        self.takeover_t0 = first
        self.state = LOCKED

    def search(self, n, headers, enable):
        if self.state != SEARCH or not headers:
            return
        if n - self.last_header - 1 < QUIET_CYCLES or n < self.search_from:
            return
        self.open_attempt(n, enable)

    # REGISTER ACCESSES

    def status(self, n):
        pending = self.pending(n)
        known = 0xFFFFFFFF & ~(STATUS_PENDING if pending is None else 0)
        if not self.ever_locked(n):
            # Nothing but the pending bit is set before the first lock, and PHASE is undefined
            value = reg.status_word(False, bool(pending), False, False, 0)
            return masked(value, known & ~STATUS_PHASE)
        if n < self.ever_locked_at + 3:
            return UNCHECKED
        if self.state != LOCKED:
            # A resync search reads as active from three cycles after the command
            active = n >= self.resync_at + 3
            value = reg.status_word(False, bool(pending), active, True, 0)
            known &= ~(STATUS_LOCKED | STATUS_PHASE | (0 if active else STATUS_RESYNC))
            return masked(value, known)
        if self.deferred_resync or (self.takeover_t0 is not None and self.resync_at is not None
                                    and n <= self.takeover_t0 + 2):
            value = reg.status_word(False, bool(pending), False, True, 0)
            return masked(value, known & ~(STATUS_LOCKED | STATUS_PHASE | STATUS_RESYNC))
        phase = (n - self.timer.next_t0) % SLOT_CYCLES
        return masked(reg.status_word(True, bool(pending), False, True, phase), known)

    def lane_skew(self, n, lane):
        value = 0
        for changed, skew in self.skew_updates[lane]:
            if changed <= n:
                value = skew
        return value

    def read(self, n, addr):
        regs = self.regs
        kind = regs.classify(addr)
        if kind is None:
            return 0, reg.SLVERR
        if addr == reg.ADDR_ID:
            return reg.id_value(), reg.OKAY
        if addr == reg.ADDR_BUILD:
            return self.build.build_word, reg.OKAY
        if addr == reg.ADDR_CTRL:
            return 0, reg.OKAY
        if addr == reg.ADDR_STATUS:
            return self.status(n), reg.OKAY
        if addr == reg.ADDR_LANE_ENABLE:
            return regs.lane_enable, reg.OKAY
        if kind == "spy":
            return self.read_spy(n, addr), reg.OKAY
        if kind == "shadow":
            return self.shadow_value(n, addr), reg.OKAY
        if reg.ADDR_LANE_SKEW <= addr < 0x0100:
            return self.lane_skew(n, (addr - reg.ADDR_LANE_SKEW) // 4), reg.OKAY
        if addr >= reg.ADDR_CNT_LANE_ERR:
            lane, high = divmod(addr - reg.ADDR_CNT_LANE_ERR, 8)
            name = ("lane", lane)
        else:
            index, high = divmod(addr - 0x0100, 8)
            name = reg.COUNTERS[index]
        value = self.snapshot.get(name, 0)
        if value is None:
            raise AmbiguousStimulus(f"counter {name} read at {n} raced its snapshot at "
                                    f"{self.snapshot_at}")
        return (value >> 32 if high else value) & 0xFFFFFFFF, reg.OKAY

    def read_spy(self, n, addr):
        if addr == ADDR_SPY_STATUS:
            value, mask = self.spy.status(n)
        elif addr == ADDR_SPY_EVENT:
            value, mask = self.spy.event(n)
        elif addr == ADDR_SPY_MATCH:
            value, mask = self.spy.match, 0xFFFFFFFF
        else:
            value, mask = 0, 0xFFFFFFFF
        if mask == 0xFFFFFFFF:
            return value
        return UNCHECKED if mask == 0 else (value & mask, mask)

    def write(self, n, w):
        regs = self.regs
        kind = regs.classify(w.addr)
        if kind is None:
            return reg.SLVERR
        if kind == "ro":
            return reg.OKAY
        if kind == "spy":
            if w.addr == ADDR_SPY_CTRL:
                return self.spy.command(n, w.data, w.strb)
            if w.addr == ADDR_SPY_MATCH:
                self.spy.write_match(w.data, w.strb)
            return reg.OKAY
        if kind == "lane_enable":
            regs.write_lane_enable(w.data, w.strb)
            return reg.OKAY
        if kind == "shadow":
            pending = self.pending(n)
            if pending is None:
                self.check_paired(n, w, "shadow write")
                self.paired_writes.append((n, w.addr, w.data, w.strb, self.commit))
                return PAIRED
            if pending:
                return reg.SLVERR
            self.settle_paired()
            regs.write_shadow(w.addr, w.data, w.strb)
            if w.strb == 0xF:
                self.unknown_shadow.discard(w.addr)
            return reg.OKAY
        if not w.strb & 1:
            return reg.OKAY
        command = w.data & 7
        if command & reg.CTRL_COMMIT:
            pending = self.pending(n)
            if pending is None:
                return self.paired_commit(n, w)
            if pending:
                return reg.SLVERR
        if command & reg.CTRL_SNAPSHOT:
            self.take_snapshot(n)
        if command & reg.CTRL_COMMIT:
            immediate = not self.ever_locked(n)
            self.commit = Commit(n, self.capture(n), immediate)
            if immediate:
                regs.active = self.commit.captured
        if command & reg.CTRL_RESYNC and self.state == LOCKED:
            # One accepted in the cycle before the takeover T0 is held like any other, and its
            # search starts in that same cycle
            if n < self.takeover_t0:
                self.deferred_resync = True
            else:
                self.start_resync(n)
        return reg.OKAY

    # PAIRED WRITES
    # A shadow write or COMMIT in a cycle where the pending bit may be clearing is checked by
    # the testbench against the STATUS read of the same cycle. The bit clears once, so the
    # paired writes from the clearing cycle on are accepted and those before it refused. Only
    # the act cycle counts, so a write whose channels came far apart pairs like any other.

    def check_paired(self, n, w, what):
        r = self.reads.get(n)
        if r is None or r.addr != reg.ADDR_STATUS or r.stall or w.stall or w.early:
            raise AmbiguousStimulus(f"{what} at {n} while the commit may be clearing, with no"
                                    " STATUS read in the same cycle")

    def clear_cycles(self, c):
        """Cycles in which a STATUS read may first show the pending bit of c clear."""
        if c.immediate:
            return range(c.accept + 1, last_accept(c) + PRELOCK_COMMIT_CYCLES + 2)
        return range(c.apply_t0 + 1, c.apply_t0 + COMMIT_LATEST + 2)

    def paired_values(self, addr):
        """Every value that addr can hold after the paired writes so far."""
        values = set()
        writes = [p for p in self.paired_writes if p[1] == addr]
        cycles = self.clear_cycles(writes[0][4]) if writes else [0]
        for clear in cycles:
            shadow = reg.RegisterFile(self.build)
            shadow.write_shadow(addr, self.regs.read_shadow(addr), 0xF)
            for cycle, _, data, strb, _ in writes:
                if cycle >= clear:
                    shadow.write_shadow(addr, data, strb)
            values.add(shadow.read_shadow(addr))
        return values

    def shadow_value(self, n, addr):
        values = self.paired_values(addr)
        if addr in self.unknown_shadow or len(values) != 1:
            raise AmbiguousStimulus(f"read of 0x{addr:04x} at {n} depends on when the pending"
                                    " bit cleared")
        return values.pop()

    def settle_paired(self):
        for addr in {p[1] for p in self.paired_writes}:
            values = self.paired_values(addr)
            if len(values) == 1:
                self.regs.write_shadow(addr, values.pop(), 0xF)
            else:
                self.unknown_shadow.add(addr)
        self.paired_writes = []

    def capture(self, n):
        self.settle_paired()
        if self.unknown_shadow:
            raise AmbiguousStimulus(f"commit at {n} captures a shadow set that depends on when"
                                    " the pending bit cleared")
        return self.regs.capture()

    def paired_commit(self, n, w):
        """A COMMIT chain paired with STATUS reads, one after the other, from a cycle where the
        last commit may still be pending up to the first where it is surely clear. The first of
        the chain that finds the bit clear is accepted."""
        self.check_paired(n, w, "COMMIT")
        c = self.commit
        if c.accept_last is not None and c.accept < n <= c.accept_last:
            return PAIRED
        if w.data & 7 != reg.CTRL_COMMIT:
            raise AmbiguousStimulus(f"COMMIT chain at {n} with other commands")
        last = n
        while self.pending(last) is not False:
            following = min((cycle for cycle in self.writes if cycle > last), default=None)
            chained = self.writes.get(following)
            if chained is None or chained.addr != reg.ADDR_CTRL or chained.data & 7 != \
                    reg.CTRL_COMMIT or not chained.strb & 1:
                raise AmbiguousStimulus(f"COMMIT chain from {n} ends at {last} before the"
                                        " pending bit is surely clear")
            last = following
            self.check_paired(last, chained, "COMMIT")

        # Before the first lock the commit acts at once whichever cycle takes it, so no lock
        # verdict may fall inside the chain
        immediate = not self.ever_locked(n)
        attempt = self.attempt
        if immediate and (attempt is not None and attempt.success and attempt.when <= last
                          or self.ever_locked(last)):
            raise AmbiguousStimulus(f"COMMIT chain from {n} to {last} meets the first lock")
        self.commit = Commit(n, self.capture(n), immediate, accept_last=last, before=c)
        if immediate:
            self.regs.active = self.commit.captured
        return PAIRED

    def start_resync(self, n):
        self.state = SEARCH
        self.timer.resync_after = n
        self.resync_at = n
        self.takeover_t0 = None

    def accesses(self, n):
        r = self.reads.get(n)
        if r is not None:
            data, resp = self.read(n, r.addr)
            self.fill(r, "data", data)
            self.fill(r, "resp", resp)
        w = self.writes.get(n)
        if w is not None:
            self.fill(w, "resp", self.write(n, w))

    def fill(self, record, name, value):
        given = getattr(record, name)
        if self.check_given and given is not None and given != value:
            self.mismatches.append(f"{type(record).__name__} at {record.cycle} "
                                   f"addr {record.addr:04x}: stimulus {name} {given}, model {value}")
        setattr(record, name, value)

    # OUTPUT

    def release(self, n):
        slot = self.releases.pop(n, None)
        if slot is None:
            return
        slot.released = True
        summary = None if slot.resync else self.summary(slot)
        self.count("events", n)
        if slot.resync:
            self.count("resync", n)
        else:
            for name in ("unconverged", "seed_overflow", "far_drop"):
                if getattr(summary, name):
                    self.count(name, n)
            if summary.clusters:
                self.count("clusters", n, amount=len(summary.clusters))
            if summary.jets:
                self.count("jets", n, amount=len(summary.jets))
        # The beat that leaves in the release cycle still counts as held
        occupied = self.occupancy
        if FIFO_BEATS - occupied < FRAME_BEATS:
            slot.dropped = True
            self.count("dropped", n)
            self.drop_pending = True
            self.spy.frame_dropped(slot, n)
            return
        beats = frame_beats(summary, slot.seq, slot.bcid, slot.lane_fail, slot.resync,
                            self.drop_pending)
        self.drop_pending = False
        exact = occupied == 0 and all(self.tready[n:n + FRAME_BEATS])
        self.frames.append(ExpectedFrame(slot.t0, exact, beats))
        self.fifo.append([FRAME_BEATS, slot, beats, exact])
        self.occupancy += FRAME_BEATS

    def drain(self, n):
        if self.occupancy and self.tready[n]:
            self.occupancy -= 1
            self.fifo[0][0] -= 1
            if self.fifo[0][0] == 0:
                _, slot, beats, exact = self.fifo.pop(0)
                self.spy.frame_sent(slot, n, beats)

    # MAIN LOOP

    def run(self, check_given=False):
        self.check_given = check_given
        self.executor = ProcessPoolExecutor(self.workers) if self.workers > 1 else None
        try:
            self._run()
            self.spy.finish(self.end)
        except SpyAmbiguity as error:
            raise AmbiguousStimulus(str(error)) from error
        finally:
            if self.executor is not None:
                self.executor.shutdown(cancel_futures=True)
        if self.occupancy:
            raise AmbiguousStimulus("frames left in the output FIFO at the end cycle")
        return self.frames

    def _run(self):
        self.reset_state()
        resetting = False
        for n in range(self.end + 1):
            if self.in_reset[n]:
                if not resetting:
                    self.enter_reset(n)
                    resetting = True
                if (n in self.presented and n not in self.held_in_reset) or n in self.deposits:
                    raise AmbiguousStimulus(f"access or deposit at cycle {n} during reset")
                continue
            if resetting:
                self.leave_reset(n)
                resetting = False

            for d in self.deposits.get(n, ()):
                self.deposit(n, d)
            self.verdict(n)
            if self.timer is not None and self.timer.next_t0 == n:
                self.start_slot(n)
            if n in self.releases:
                self.release(n)
            enable = self.regs.lane_enable
            if n in self.reads or n in self.writes:
                self.accesses(n)
            # A resync held for the takeover starts its search in the cycle before that T0
            if self.deferred_resync and n == self.takeover_t0 - 1:
                self.deferred_resync = False
                self.start_resync(n)
            headers = self.header_lanes.get(n, 0) & enable
            self.search(n, headers, enable)
            if headers:
                self.last_header = n
            if self.occupancy:
                self.drain(n)


def records_of(records, kind):
    return (r for r in records if isinstance(r, kind))


def last_accept(commit):
    return commit.accept if commit.accept_last is None else commit.accept_last


def frame_failure(timeline, h, segment):
    """Cycle of the first word after a header that breaks its frame, or None for a good one."""
    for cycle in range(h + 1, h + FRAME_WORDS):
        seg = timeline.segment_at(cycle)
        if seg is None or seg.is_start(cycle):
            return cycle
    words = timeline.frame_after(h, segment)
    if crc32_words(words[:-1]) != int(words[-1]) & 0xFFFFFFFF:
        return h + FRAME_WORDS - 1
    return None


def predict_bcid(prev, settings):
    value = prev + settings["bcid_step"]
    if value >= settings["orbit_len"]:
        value -= settings["orbit_len"]
    return value & 0xFFF
