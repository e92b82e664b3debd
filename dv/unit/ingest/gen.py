#!/usr/bin/env python3
import os
import random
import sys
import zlib

if not __debug__:
    sys.exit("gen.py: assertions are disabled (python3 -O or PYTHONOPTIMIZE), and the "
             "generator's checks rely on them")

PERIOD = 90
WINDOW_LAST = 16
ROWS = 72
TRAILER = 73
QUIET = 32
ROW_START = 17
REPORT_DELAY = 90
PENDING_CYCLES = 12  # the emulated register unit clears the commit this long after it applies

SETTINGS_FIELDS = (
    ("seed_thr", 13),
    ("nbr_thr", 13),
    ("pu_cut", 13),
    ("jet_thr", 16),
    ("ht_thr", 16),
    ("bcid_step", 12),
    ("orbit_len", 12),
)
SETTINGS_RESET = dict(seed_thr=40, nbr_thr=8, pu_cut=16, jet_thr=200, ht_thr=120,
                      bcid_step=9, orbit_len=3564)


def pack(fields, values):
    packed = 0
    for name, width in fields:
        packed = (packed << width) | (values[name] & ((1 << width) - 1))
    return packed


def pack_settings(settings):
    return pack(SETTINGS_FIELDS, settings)


def pack_tag(seq, bcid, resync, bank, settings):
    return (((((seq << 12) | bcid) << 1 | resync) << 1 | bank) << 95) | pack_settings(settings)


def pack_flag(slot, lane_fail):
    return (slot << 14) | (lane_fail << 4)


def advance(bcid, settings):
    total = bcid + settings["bcid_step"]
    if total >= settings["orbit_len"]:
        total -= settings["orbit_len"]
    return total & 0xFFF


# STIMULUS


class Case:
    def __init__(self, name, lanes, cycles, seed):
        self.name = name
        self.lanes = lanes
        self.cycles = cycles
        self.rng = random.Random(seed)
        self.rst = [1] * cycles
        self.enable = [(1 << lanes) - 1] * cycles
        self.resync = [0] * cycles
        self.valid = [[0] * cycles for _ in range(lanes)]
        self.start = [[0] * cycles for _ in range(lanes)]
        self.data = [[0] * cycles for _ in range(lanes)]
        self.touched = [[False] * cycles for _ in range(lanes)]
        self.active = dict(SETTINGS_RESET)
        self.shadow_writes = []
        self.commits = []
        self.expect_fail = {}  # T0 -> lane mask the case is built to fail
        self.expect_t0 = None  # T0 cycles the case is built to produce
        self.expect_resync = None  # T0 cycles of the resync frames
        self.traffic_end = 0  # nominal T0 of the last event sent
        self.hold_reset(0, 4)

    def hold_reset(self, first, last):
        for t in range(first, last):
            self.rst[t] = 0

    def set_enable(self, cycle, mask):
        for t in range(cycle, self.cycles):
            self.enable[t] = mask

    def frame(self, lane, header_cycle, bcid, lane_field=None, crc_bad=False, flip_row=None,
              drop_row=None, gap_row=None, gap_cycles=1, length=TRAILER + 1):
        rng = self.rng
        field = lane if lane_field is None else lane_field
        header = (bcid & 0xFFF) | (field & 0xF) << 12 | rng.getrandbits(48) << 16
        rows = [rng.getrandbits(64) for _ in range(ROWS)]
        crc = zlib.crc32(b"".join(w.to_bytes(8, "little") for w in [header] + rows))
        if crc_bad:
            crc ^= 1 << rng.randrange(32)
        if flip_row is not None:
            rows[flip_row] ^= 1 << rng.randrange(64)
        words = [header] + rows + [crc | rng.getrandbits(32) << 32]
        for index, value in enumerate(words[:length]):
            t = header_cycle + index
            if t >= self.cycles:
                break
            self.touched[lane][t] = True
            dropped = drop_row is not None and index >= drop_row + 1
            gap = gap_row is not None and gap_row < index <= gap_row + gap_cycles
            self.valid[lane][t] = 0 if (dropped or gap) else 1
            self.start[lane][t] = 1 if index == 0 else 0
            self.data[lane][t] = value

    def lone_header(self, lane, cycle, bcid):
        self.frame(lane, cycle, bcid, drop_row=2, length=4)

    def filler(self):
        # Idle cycles carry valid words without a start and starts without a valid.
        rng = self.rng
        for k in range(self.lanes):
            for t in range(self.cycles):
                if self.touched[k][t]:
                    continue
                draw = rng.random()
                if draw < 0.15:
                    self.valid[k][t] = 1
                    self.start[k][t] = 0
                    self.data[k][t] = rng.getrandbits(64)
                elif draw < 0.22:
                    self.valid[k][t] = 0
                    self.start[k][t] = 1
                    self.data[k][t] = rng.getrandbits(64)


def bcid_sequence(first, count, settings):
    values = [first]
    for _ in range(count - 1):
        values.append(advance(values[-1], settings))
    return values


def stream(case, first_t0, count, first_bcid, skew, modify=None, settings=None, skip=()):
    """Frames for events 0..count-1 with nominal T0 = first_t0 + 90 e; skew(e, k) gives the lane's
    header offset from T0-1 (None leaves the lane silent)."""
    bcids = bcid_sequence(first_bcid, count, settings or case.active)
    t0s = [first_t0 + PERIOD * e for e in range(count)]
    case.traffic_end = max(case.traffic_end, t0s[-1])
    for e in range(count):
        if e in skip:
            continue
        for k in range(case.lanes):
            offset = skew(e, k)
            if offset is None:
                continue
            options = modify(e, k) if modify else {}
            if options is None:
                continue
            bcid = options.pop("bcid", bcids[e])
            case.frame(k, t0s[e] - 1 + offset, bcid, **options)
    return t0s, bcids


def random_skews(case, reference_lane=0):
    table = {}

    def skew(e, k):
        if (e, k) not in table:
            table[(e, k)] = 0 if k == reference_lane else case.rng.randrange(WINDOW_LAST + 1)
        return table[(e, k)]
    return skew


# MODEL


class Model:
    """Behaviour at the ports, taken from the interface specification."""

    def __init__(self, case):
        self.case = case
        n = case.cycles
        lanes = case.lanes
        self.header = [[bool(case.rst[t] and case.valid[k][t] and case.start[k][t])
                        for t in range(n)] for k in range(lanes)]
        self.word = [[bool(case.rst[t] and case.valid[k][t] and not case.start[k][t])
                      for t in range(n)] for k in range(lanes)]
        self.quiet = [0] * n
        count = 0
        for t in range(n):
            if not case.rst[t]:
                count = 0
                continue
            self.quiet[t] = count
            if any(self.header[k][t] and case.enable[t] >> k & 1 for k in range(lanes)):
                count = 0
            else:
                count = min(count + 1, QUIET)
        self.frames = []
        self.windows = []
        self.locks = []
        self.accept = {}  # cycle -> lanes whose header is accepted, over normal slot periods

    def frame_result(self, lane, head):
        """(end cycle, good, intact rows) of the frame started by the header at head."""
        case = self.case
        words = [case.data[lane][head]]
        for index in range(1, TRAILER + 1):
            t = head + index
            if t >= case.cycles or not self.word[lane][t]:
                return t, False, index - 1
            if index <= ROWS:
                words.append(case.data[lane][t])
        crc = zlib.crc32(b"".join(w.to_bytes(8, "little") for w in words))
        return head + TRAILER, (case.data[lane][head + TRAILER] & 0xFFFFFFFF) == crc, ROWS

    def attempt(self, h0):
        """Outcome of a lock window opened at h0: ('fail', cycle) or ('ok', verdict, bcid)."""
        case = self.case
        members = [k for k in range(case.lanes) if case.enable[h0] >> k & 1]
        reference = next(case.data[k][h0] & 0xFFF for k in members if self.header[k][h0])
        fail = None
        last_trailer = h0
        for k in members:
            window = [t for t in range(h0, min(h0 + WINDOW_LAST + 1, case.cycles))
                      if self.header[k][t]]
            times = []
            if not window:
                times.append(h0 + WINDOW_LAST)
            else:
                head = window[0]
                field = case.data[k][head]
                if (field >> 12) & 0xF != k or field & 0xFFF != reference:
                    times.append(head)
                if len(window) > 1:
                    times.append(window[1])
                end, good, _ = self.frame_result(k, head)
                if not good:
                    times.append(end)
                last_trailer = max(last_trailer, end)
            if times:
                fail = min(times) if fail is None else min(fail, min(times))
        if fail is not None:
            return ("fail", fail)
        return ("ok", last_trailer + 1, reference)

    def lane_results(self, t0, bcid):
        case = self.case
        enable = case.enable[t0]
        mask = 0
        words = [0] * ROWS
        skews = {}
        for k in range(case.lanes):
            heads = [t for t in range(t0 - 1, min(t0 + PERIOD - 1, case.cycles))
                     if self.header[k][t]]
            enabled = enable >> k & 1
            accepted = bool(heads) and heads[0] <= t0 - 1 + WINDOW_LAST
            good = False
            if accepted:
                head = heads[0]
                skews[k] = head - (t0 - 1)
                _, crc_good, intact = self.frame_result(k, head)
                field = case.data[k][head]
                good = (len(heads) == 1 and crc_good and (field >> 12) & 0xF == k
                        and field & 0xFFF == bcid)
                if enabled:
                    for r in range(intact):
                        words[r] |= case.data[k][head + 1 + r] << (64 * k)
            if not (enabled and good):
                mask |= 1 << k
        return mask, words, skews

    def run(self):
        case = self.case
        n = case.cycles
        lanes = case.lanes
        full = (1 << lanes) - 1
        self.stim = []
        out = [dict(check=False) for _ in range(n)]
        later = {}  # cycle -> list of (key, value) for outputs scheduled by a frame

        def schedule(cycle, key, value):
            if cycle < n:
                later.setdefault(cycle, []).append((key, value))

        # Register unit emulation
        active = dict(case.active)
        bank = 0
        pending = 0
        csr_events = {}
        shadow_writes = sorted(case.shadow_writes, key=lambda item: item[0])
        shadow = dict(case.active)
        commit_cycles = set(case.commits)

        def fresh(first):
            return dict(mode="search", search_from=first, attempt=None, t0c=None, frame=None,
                        pending=None, hold=False, locked=False, resync_active=False, seq=0,
                        bcid=0, lock_bcid=0, last_t0=None, skew=[0] * lanes)

        # Status outputs show the state left by earlier cycles. Within a cycle the T0 comes
        # first, then the resync command, the end of an attempt, the takeover and a new window.
        ever_locked = False
        state = fresh(0)
        for t in range(n):
            # Register unit inputs of this cycle
            for action in csr_events.pop(t, []):
                if action == "bank":
                    bank ^= 1
                    active = dict(shadow)
                elif action == "clear":
                    pending = 0
            while shadow_writes and shadow_writes[0][0] <= t:
                shadow = dict(shadow_writes.pop(0)[1])
            if t - 1 in commit_cycles:
                pending = 1
            self.stim.append((pending, bank, pack_settings(active), pack_settings(shadow)))

            if not case.rst[t]:
                state = fresh(t + 1)
                ever_locked = False
                for cycle in [c for c in later if c >= t]:
                    del later[cycle]
                for cycle in [c for c in self.accept if c >= t]:
                    del self.accept[cycle]
                continue

            record = out[t]
            record.update(check=True, t0=0, tag=0, apply=0, row_valid=0, first=0, last=0,
                          phi=0, towers=0, row_tag=0, fail_valid=0, fail=0, err=0, flag=0)

            # Status seen in this cycle
            record["locked"] = int(state["locked"])
            record["ever_locked"] = int(ever_locked)
            record["resync_active"] = int(state["resync_active"])
            record["phase_check"] = int(state["locked"])
            record["phase"] = (t - state["t0c"]) % PERIOD if state["locked"] else 0
            for key, value in later.pop(t, []):
                if key == "skew":
                    lane, offset = value
                    state["skew"][lane] = offset
                else:
                    record.update(value)
            record["skew"] = state["skew"][:]

            # T0 of the frame timer
            timer = state["frame"]
            if (timer and t >= timer["align"] and (t - timer["align"]) % PERIOD == 0
                    and (timer["stop"] is None or t <= timer["stop"])):
                settings = shadow if pending else active
                if timer["first"]:
                    bcid = state["lock_bcid"]
                    for _ in range((t - timer["t0c"]) // PERIOD):
                        bcid = advance(bcid, settings)
                    timer["first"] = False
                else:
                    bcid = advance(state["bcid"], settings)
                resync = int(state["resync_active"])
                seq = state["seq"]
                tag = pack_tag(seq, bcid, resync, bank ^ pending, settings)
                record.update(t0=1, tag=tag, apply=pending)
                if pending:
                    csr_events.setdefault(t + 1, []).append("bank")
                    csr_events.setdefault(t + PENDING_CYCLES, []).append("clear")
                state["seq"] = (seq + 1) & 0xFFFF
                state["bcid"] = bcid
                state["last_t0"] = t
                if resync:
                    mask, words, skews = 0, [0] * ROWS, {}
                else:
                    mask, words, skews = self.lane_results(t, bcid)
                    for cycle in range(t - 1, t + PERIOD - 1):
                        self.accept.setdefault(cycle, 0)
                    for lane, offset in skews.items():
                        self.accept[t - 1 + offset] |= 1 << lane
                self.frames.append(dict(t0=t, seq=seq, bcid=bcid, resync=resync, mask=mask))
                for r in range(ROWS):
                    row = dict(row_valid=1, first=int(r == 0), last=int(r == ROWS - 1), phi=r,
                               towers=words[r])
                    if r == 0:
                        row["row_tag"] = tag
                    schedule(t + ROW_START + r, "row", row)
                enable = case.enable[t]
                schedule(t + REPORT_DELAY, "report",
                         dict(fail_valid=1, fail=mask, err=mask & enable,
                              flag=pack_flag(seq & 7, mask)))
                for lane, offset in skews.items():
                    schedule(t + REPORT_DELAY, "skew", (lane, offset))

            # Resync command
            take = False
            if case.resync[t] and state["mode"] == "locked":
                if state["pending"] and state["pending"]["decide"] > t:
                    state["hold"] = True
                else:
                    take = True
            if state["pending"] and state["pending"]["decide"] == t and state["hold"]:
                take = True
            takeover = state["pending"] is not None and state["pending"]["decide"] == t
            if take and not takeover:
                state.update(mode="search", search_from=t, locked=False, resync_active=True)

            # End of a lock attempt
            attempt = state["attempt"]
            if state["mode"] == "attempt" and attempt[1] == t:
                if attempt[0] == "fail":
                    state.update(mode="search", search_from=t + 1)
                else:
                    self.verdict(state, t, attempt[2])
                    ever_locked = True

            # Takeover by the new timer
            if state["pending"] is not None and state["pending"]["decide"] == t:
                state["frame"] = dict(align=t + 1, stop=None, first=True,
                                      t0c=state["pending"]["t0c"])
                state["pending"] = None
                state["hold"] = False
                state["resync_active"] = take
                if take:
                    state.update(mode="search", search_from=t, locked=False)
            # A resync pulse reaches the ingest a cycle after its write, and a search taken at once
            # starts in the write cycle. A held one starts at the takeover as above.
            if (t + 1 < n and case.rst[t + 1] and case.resync[t + 1] and state["mode"] == "locked"
                    and state["pending"] is None):
                state.update(mode="search", search_from=t, locked=False, resync_active=True)

            # Window opening
            if (state["mode"] == "search" and t >= state["search_from"] and self.quiet[t] >= QUIET
                    and any(self.header[k][t] and case.enable[t] >> k & 1 for k in range(lanes))):
                result = self.attempt(t)
                state.update(mode="attempt", t0c=t + 1,
                             attempt=(result[0], result[1], result[2] if len(result) > 2 else 0))
                self.windows.append(t)
                if result[0] == "fail" and result[1] == t:
                    state.update(mode="search", search_from=t + 1)

        self.out = out
        for record in out:
            if record["check"]:
                assert record["fail"] & ~full == 0
        return out

    def verdict(self, state, t, reference):
        state.update(mode="locked", locked=True, lock_bcid=reference)
        if state["frame"] is not None and state["frame"]["stop"] is None:
            state["frame"]["stop"] = t
        first = state["t0c"] + PERIOD
        if state["last_t0"] is not None and first - state["last_t0"] < PERIOD:
            first += PERIOD
        state["pending"] = dict(decide=first - 1, t0c=state["t0c"])
        self.locks.append((state["t0c"], t, first))


# CASES


def case_basic(lanes, seed, name="basic"):
    case = Case(name, lanes, 1200, seed)
    t0s, _ = stream(case, 60, 12, 100, random_skews(case))
    case.expect_t0 = t0s[1:]
    return case


def case_skew_edges(lanes, seed, name="skew_edges"):
    case = Case(name, lanes, 1300, seed)
    pattern = [0, 16, 17, 8]
    lock_skews = random_skews(case)

    def skew(e, k):
        return lock_skews(e, k) if e == 0 else pattern[(e + k) % 4]
    t0s, _ = stream(case, 60, 13, 7, skew)
    for e in range(1, 13):
        case.expect_fail[t0s[e]] = sum(1 << k for k in range(lanes) if skew(e, k) == 17)
    case.expect_t0 = t0s[1:]
    return case


def case_crc(lanes, seed, name="crc_error"):
    case = Case(name, lanes, 1000, seed)
    bad = {(3, 2): dict(crc_bad=True), (5, lanes - 3): dict(flip_row=40)}
    t0s, _ = stream(case, 60, 10, 300, random_skews(case),
                    modify=lambda e, k: dict(bad.get((e, k), {})))
    case.expect_fail = {t0s[3]: 1 << 2, t0s[5]: 1 << (lanes - 3)}
    return case


def case_drop(lanes, seed, name="lane_drop"):
    case = Case(name, lanes, 1100, seed)
    bad = {(3, 4): dict(drop_row=30), (5, 9): dict(gap_row=10), (7, 0): dict(drop_row=ROWS)}
    skews = random_skews(case, reference_lane=1)
    t0s, _ = stream(case, 60, 11, 4000 % 3564, skews,
                    modify=lambda e, k: dict(bad.get((e, k), {})))
    case.expect_fail = {t0s[3]: 1 << 4, t0s[5]: 1 << 9, t0s[7]: 1 << 0}
    return case


def case_bcid(lanes, seed, name="wrong_bcid"):
    case = Case(name, lanes, 1100, seed)
    bad = {(3, 1): dict(bcid=5), (5, 6): dict(lane_field=2), (7, 3): dict(bcid=3563),
           (7, 8): dict(lane_field=15)}
    t0s, _ = stream(case, 60, 11, 3550, random_skews(case),
                    modify=lambda e, k: dict(bad.get((e, k), {})))
    case.expect_fail = {t0s[3]: 1 << 1, t0s[5]: 1 << 6, t0s[7]: (1 << 3) | (1 << 8)}
    return case


def case_all_fail(lanes, seed, name="all_fail"):
    case = Case(name, lanes, 1100, seed)

    def modify(e, k):
        if e == 3:
            return dict(bcid=1234)
        if e == 5:
            return None
        return {}
    t0s, _ = stream(case, 60, 11, 200, random_skews(case), modify=modify)
    full = (1 << lanes) - 1
    case.expect_fail = {t0s[3]: full, t0s[5]: full}
    return case


def case_extra_headers(lanes, seed, name="extra_headers"):
    case = Case(name, lanes, 1100, seed)
    base = random_skews(case)

    def skew(e, k):
        if (e, k) in ((3, 1), (5, 4), (6, 6)):
            return 0
        if (e, k) == (7, 6):
            return -1
        return base(e, k)
    t0s, bcids = stream(case, 60, 11, 900, skew)
    # Duplicate in the window, a late lone header after the frame, and an early header.
    case.frame(1, t0s[3] + 3, bcids[3])
    case.lone_header(4, t0s[5] + 80, bcids[5])
    case.expect_fail = {t0s[3]: 1 << 1, t0s[5]: 1 << 4, t0s[6]: 1 << 6, t0s[7]: 1 << 6}
    return case


def case_disabled(lanes, seed, name="disabled_lane"):
    case = Case(name, lanes, 1100, seed)
    full = (1 << lanes) - 1
    case.set_enable(0, full & ~(1 << 2))
    skews = random_skews(case)

    def skew(e, k):
        return None if k == 2 else skews(e, k)
    t0s, bcids = stream(case, 60, 11, 17, skew)
    # The disabled lane sends headers that would spoil the quiet time if they counted.
    for e in range(11):
        case.frame(2, t0s[e] + 60, bcids[e], lane_field=7)
    case.set_enable(t0s[4] - 30, full & ~(1 << 2) & ~(1 << 5))
    case.set_enable(t0s[6] - 30, full & ~(1 << 2))
    for t0 in t0s[1:]:
        case.expect_fail[t0] = (1 << 2) | ((1 << 5) if t0 in (t0s[4], t0s[5]) else 0)
    case.expect_t0 = t0s[1:]
    return case


def case_disabled_first(lanes, seed, name="disabled_first_lane"):
    # Lane 0, the only lane at skew 0, is disabled for the lock, so T0 comes 4 cycles late from
    # lane 1. Enabled again, lane 0 arrives before the window and fails until a resync locks on
    # every lane and T0 returns to lane 0's header.
    case = Case(name, lanes, 1900, seed)
    full = (1 << lanes) - 1
    case.set_enable(0, full & ~1)

    def skew(e, k):
        if k == 0:
            return 0
        return 4 if k == 1 else case.rng.randrange(4, WINDOW_LAST + 1)
    t0s, _ = stream(case, 60, 19, 800, skew)
    case.set_enable(t0s[4] - 30, full)
    case.resync[t0s[8] + 20] = 1
    for t0 in t0s[4:9]:
        case.expect_fail[t0 + 4] = 1
    # The slot of event 10 falls 86 cycles after the resync frame, so the takeover is event 11
    case.expect_t0 = [t0 + 4 for t0 in t0s[1:10]] + t0s[11:]
    case.expect_resync = [t0s[9] + 4]
    return case


def case_spurious(lanes, seed, name="spurious_start"):
    case = Case(name, lanes, 1200, seed)
    case.lone_header(5, 40, 77)
    for t in range(4, 40):
        if t % 7 == 0:
            for k in range(lanes):
                case.touched[k][t] = True
                case.start[k][t] = 1
    t0s, _ = stream(case, 62, 12, 500, random_skews(case))
    case.expect_t0 = t0s[2:]
    return case


def case_quiet_edge(lanes, seed, name="quiet_edge"):
    # Lone headers leave exactly 31 quiet cycles before a burst (no window) and, after a resync,
    # exactly 32 (window).
    case = Case(name, lanes, 1400, seed)
    skews = random_skews(case)

    def skew(e, k):
        return None if (e, k) in ((5, 1), (5, 2), (6, 3)) else skews(e, k)
    t0s, bcids = stream(case, 53, 15, 3300, skew)
    case.lone_header(3, t0s[0] - 1 - 32, bcids[0])
    case.resync[t0s[5] + 40] = 1
    case.lone_header(1, t0s[6] - 1 - 33, bcids[6])
    case.lone_header(2, t0s[6] - 1 - 32, bcids[6])
    case.lone_header(3, t0s[7] - 1 - 33, bcids[7])
    case.expect_t0 = t0s[2:]
    case.expect_resync = [t0s[6], t0s[7]]
    case.expect_fail = {t0s[5]: 0b110}
    return case


def case_reset_mid(lanes, seed, name="reset_mid_header"):
    case = Case(name, lanes, 1300, seed)
    spread = [min(WINDOW_LAST, (k * 16) // max(1, lanes - 1)) for k in range(lanes)]
    t0s, _ = stream(case, 30, 14, 60, lambda e, k: spread[k])
    case.hold_reset(0, t0s[1] + 7)
    case.hold_reset(t0s[7] + 3, t0s[7] + 6)
    case.expect_t0 = t0s[3:8] + t0s[9:]
    return case


def case_lock_retry(lanes, seed, name="lock_retry"):
    # Each of the first six events breaks one lock rule, so the lock comes on event 6.
    case = Case(name, lanes, 1500, seed)
    skews = random_skews(case)

    def skew(e, k):
        if e == 4 and k == 2:
            return WINDOW_LAST + 1
        if e == 2 and k == 3:
            return 0
        return skews(e, k)
    bad = {(0, 3): dict(crc_bad=True), (1, 1): dict(lane_field=0),
           (3, lanes - 1): dict(bcid=11), (5, 1): dict(drop_row=50)}
    t0s, bcids = stream(case, 60, 15, 2222, skew, modify=lambda e, k: dict(bad.get((e, k), {})))
    case.frame(3, t0s[2] + 4, bcids[2])
    case.expect_t0 = t0s[7:]
    return case


def case_resync(lanes, seed, shift, command, name, widest=False, failed=()):
    case = Case(name, lanes, 1700, seed)
    skews = random_skews(case)
    events = 16
    first_t0 = 60

    def skew(e, k):
        base = skews(e, k)
        if widest and e >= 5 and k == lanes - 1:
            base = WINDOW_LAST
        return base + (shift if e >= 5 else 0)
    t0s, _ = stream(case, first_t0, events, 1000, skew)
    case.resync[command(t0s)] = 1
    for e, mask in failed:
        case.expect_fail[t0s[e]] = mask
    return case


def case_resync_early(lanes, seed, name="resync_early"):
    # The traffic comes 40 cycles early, so the new window opens inside the last normal slot.
    case = Case(name, lanes, 1500, seed)
    skews = random_skews(case)

    def skew(e, k):
        return skews(e, k) - (40 if e >= 5 else 0)
    t0s, _ = stream(case, 60, 15, 2500, skew)
    case.resync[t0s[4] + 5] = 1
    case.expect_fail = {t0s[4]: (1 << lanes) - 1}
    case.expect_resync = [t0s[5]]
    return case


def case_resync_at_t0(lanes, seed, name="resync_shift_0"):
    # The pulse comes in a T0, a cycle after its write, so that slot is a resync slot and the
    # header of lane 0 in the write cycle opens the new window on the same phase.
    case = Case(name, lanes, 1500, seed)
    t0s, _ = stream(case, 60, 15, 1700, random_skews(case))
    case.resync[t0s[5]] = 1
    case.expect_t0 = t0s[1:]
    case.expect_resync = [t0s[5]]
    return case


def case_commit_takeover(lanes, seed, name="commit_takeover"):
    # A commit applies at a takeover that comes two periods after the lock event.
    case = Case(name, lanes, 1500, seed)
    new = dict(SETTINGS_RESET, bcid_step=5, orbit_len=3000)
    skews = random_skews(case)

    def skew(e, k):
        return skews(e, k) + (89 if e >= 5 else 0)
    bcids = bcid_sequence(2990, 6, case.active)
    for _ in range(10):
        bcids.append(advance(bcids[-1], new))
    t0s, _ = stream(case, 60, 16, 0, skew, modify=lambda e, k: dict(bcid=bcids[e]))
    case.resync[t0s[4] + 30] = 1
    case.shadow_writes = [(0, case.active), (t0s[6] + 10, new)]
    case.commits = [t0s[6] + 20]
    case.expect_resync = [t0s[5], t0s[6]]
    return case


def case_resync_hold(lanes, seed, name="resync_hold"):
    case = Case(name, lanes, 1400, seed)
    skews = random_skews(case)

    def skew(e, k):
        return min(skews(e, k), 10) if e == 0 else skews(e, k)
    t0s, _ = stream(case, 60, 14, 3000, skew)
    last = max(t0s[0] - 1 + skew(0, k) for k in range(lanes)) + TRAILER
    # A command between the first verdict and the takeover is held, one during a search is not.
    case.resync[last + 3] = 1
    case.resync[t0s[3] + 10] = 1
    case.resync[t0s[3] + 40] = 1
    case.expect_t0 = t0s[1:]
    case.expect_resync = [t0s[1], t0s[4]]
    return case


def case_discard_edge(lanes, seed, same_cycle, name):
    # Lane 1 fails the first attempt with a bad CRC, and the next event follows the trailers at
    # once. Its first header comes one cycle after lane 1's trailer and opens the next window, or
    # with lane 1 one cycle late in the failing event, in the trailer cycle itself and opens none.
    case = Case(name, lanes, 1200, seed)
    first = 60
    late = 1 if same_cycle else 0
    for k in range(lanes):
        offset = late if k == 1 else 0
        case.frame(k, first - 1 + offset, 2100, crc_bad=k == 1)
    skews = random_skews(case)

    def skew(e, k):
        if e == 0 and k == 1 and same_cycle:
            return 1 + case.rng.randrange(WINDOW_LAST)
        return skews(e, k)
    t0s, _ = stream(case, first + TRAILER + 1, 11, 2400, skew)
    case.expect_t0 = t0s[2:] if same_cycle else t0s[1:]
    return case


def case_lock_after_fail(lanes, seed, name, shift, disabled=False, resync=False, reset=False):
    # A failed attempt opens its window `shift` cycles later in the phase than the attempt that
    # locks. It fails on a two-cycle gap of lane 1 at word 40, or with lane 2 disabled on lane 1
    # missing. From the lock event on, the last lane sends its header 4 cycles after the others.
    case = Case(name, lanes, 1700 if resync or reset else 1200, seed)
    full = (1 << lanes) - 1
    old_t0s = []
    lock_header = 156
    if resync or reset:
        # A first lock on another phase, left by a resync command or a reset
        old_t0s, _ = stream(case, 60, 5, 3000, random_skews(case))
        lock_header = 605
    fail_header = lock_header - PERIOD + shift
    first_bcid = 1500
    if disabled:
        case.set_enable(0, full & ~(1 << 2))
    for k in range(lanes):
        if disabled and k == 1:
            continue
        case.frame(k, fail_header, first_bcid, gap_row=39 if k == 1 else None, gap_cycles=2)
    events = 9 if old_t0s else 11
    t0s, _ = stream(case, lock_header + 1, events, advance(first_bcid, case.active),
                    lambda e, k: 4 if k == lanes - 1 else 0)
    case.expect_t0 = old_t0s[1:] + t0s[1:]
    if resync:
        case.resync[old_t0s[4] + 30] = 1
        # The old slots after the command are resync frames until the new lock's verdict
        case.expect_resync = [old_t0s[4] + PERIOD, old_t0s[4] + 2 * PERIOD]
        case.expect_t0 = old_t0s[1:] + case.expect_resync + t0s[1:]
    if reset:
        case.hold_reset(old_t0s[4] + 10, old_t0s[4] + 14)
    return case


def case_bcid_wrap(lanes, seed, orbit, step, first_bcid, name):
    # An orbit length below the crossing IDs in use, so that the prediction minus the orbit is
    # still 4096 or more and only its low 12 bits are kept.
    case = Case(name, lanes, 1200, seed)
    case.active = dict(SETTINGS_RESET, orbit_len=orbit, bcid_step=step)
    case.shadow_writes = [(0, case.active)]
    t0s, bcids = stream(case, 60, 12, first_bcid, random_skews(case))
    if not any(b + step - orbit >= 4096 for b in bcids[:-1]):
        raise SystemExit(f"{name}: no prediction leaves the 12-bit range")
    case.expect_t0 = t0s[1:]
    return case


def case_commit(lanes, seed, name="commit"):
    case = Case(name, lanes, 1300, seed)
    case.active = dict(SETTINGS_RESET, orbit_len=50, bcid_step=9)
    new = dict(SETTINGS_RESET, orbit_len=100, bcid_step=7, seed_thr=55, pu_cut=20)
    case.shadow_writes = [(0, case.active), (60 + 90 * 3 + 20, new)]
    case.commits = [60 + 90 * 3 + 40]
    # 41 + 9 reaches the orbit exactly, which must wrap to zero.
    bcids = bcid_sequence(41, 4, case.active)
    for _ in range(9):
        bcids.append(advance(bcids[-1], new))
    skews = random_skews(case)
    stream(case, 60, 13, 0, skews, modify=lambda e, k: dict(bcid=bcids[e]))
    return case


def build_cases(lanes, large):
    seed = 1000 if large else 2000
    if large:
        cases = [
            case_basic(lanes, seed + 1),
            case_skew_edges(lanes, seed + 2),
            case_crc(lanes, seed + 3),
            case_drop(lanes, seed + 4),
            case_bcid(lanes, seed + 5),
            case_all_fail(lanes, seed + 6),
            case_extra_headers(lanes, seed + 7),
            case_disabled(lanes, seed + 8),
            case_disabled_first(lanes, seed + 21),
            case_spurious(lanes, seed + 9),
            case_reset_mid(lanes, seed + 10),
            case_resync(lanes, seed + 11, 1, lambda t0s: t0s[5] + 20, "resync_shift_1",
                        widest=True, failed=[(5, 1 << (lanes - 1))]),
            case_resync(lanes, seed + 12, 45, lambda t0s: t0s[5] + 70, "resync_shift_45",
                        failed=[(5, (1 << lanes) - 1)]),
            case_resync(lanes, seed + 13, 89, lambda t0s: t0s[4] + 30, "resync_shift_89"),
            case_resync_hold(lanes, seed + 14),
            case_commit(lanes, seed + 15),
            case_lock_retry(lanes, seed + 16),
            case_quiet_edge(lanes, seed + 17),
            case_resync_early(lanes, seed + 18),
            case_commit_takeover(lanes, seed + 19),
            case_resync_at_t0(lanes, seed + 20),
            case_discard_edge(lanes, seed + 22, False, "lock_discard_next"),
            case_discard_edge(lanes, seed + 23, True, "lock_discard_same"),
            case_bcid_wrap(lanes, seed + 24, 100, 250, 3990, "bcid_wrap"),
            case_lock_after_fail(lanes, seed + 25, "lock_fail_later", 1),
            case_lock_after_fail(lanes, seed + 26, "lock_fail_earlier", -1),
            case_lock_after_fail(lanes, seed + 27, "lock_fail_later_disabled", 1, disabled=True),
            case_lock_after_fail(lanes, seed + 28, "lock_fail_later_resync", 1, resync=True),
            case_lock_after_fail(lanes, seed + 29, "lock_fail_later_reset", 1, reset=True),
        ]
    else:
        cases = [
            case_basic(lanes, seed + 1, "small_basic"),
            case_skew_edges(lanes, seed + 2, "small_skew_edges"),
            case_crc(lanes, seed + 3, "small_crc_error"),
            case_lock_retry(lanes, seed + 5, "small_lock_retry"),
            case_resync(lanes, seed + 4, 45, lambda t0s: t0s[5] + 70, "small_resync_shift_45",
                        failed=[(5, (1 << lanes) - 1)]),
            case_resync_at_t0(lanes, seed + 6, "small_resync_shift_0"),
            case_discard_edge(lanes, seed + 7, False, "small_lock_discard_next"),
            case_bcid_wrap(lanes, seed + 8, 0, 9, 4060, "small_bcid_wrap"),
            case_lock_after_fail(lanes, seed + 9, "small_lock_fail_later", 1),
            case_lock_after_fail(lanes, seed + 10, "small_lock_fail_earlier", -1),
            case_lock_after_fail(lanes, seed + 11, "small_lock_fail_later_disabled", 1,
                                 disabled=True),
            case_lock_after_fail(lanes, seed + 12, "small_lock_fail_later_resync", 1, resync=True),
            case_lock_after_fail(lanes, seed + 13, "small_lock_fail_later_reset", 1, reset=True),
        ]
    for case in cases:
        case.filler()
    return cases


# CASE INTENT
# Each case is built to flag exactly the events it lists, so the model is held to that too.


def check_intent(case, model):
    full = (1 << case.lanes) - 1
    # Frames after the last event see silent lanes and are left to the model.
    # A reset before the report cancels the frame.
    normal = [f for f in model.frames if not f["resync"] and f["t0"] <= case.traffic_end
              and all(case.rst[f["t0"]:f["t0"] + PERIOD + 1])]
    disabled = {f["t0"]: full & ~case.enable[f["t0"]] for f in normal}
    for frame in normal:
        want = case.expect_fail.get(frame["t0"], 0) | disabled[frame["t0"]]
        if frame["mask"] != want:
            raise SystemExit(f"{case.name}: frame at {frame['t0']} has mask {frame['mask']:#x},"
                             f" the case expects {want:#x}")
    missing = set(case.expect_fail) - {f["t0"] for f in normal}
    if missing:
        raise SystemExit(f"{case.name}: no frame at {sorted(missing)}")
    if case.expect_t0 is not None:
        got = [f["t0"] for f in model.frames]
        want = [t for t in case.expect_t0 if t < case.cycles - 1]
        got = [t for t in got if t <= case.traffic_end]
        if got != want:
            raise SystemExit(f"{case.name}: T0s {got}, the case expects {want}")
    if case.expect_resync is not None:
        got = [f["t0"] for f in model.frames if f["resync"]]
        if got != case.expect_resync:
            raise SystemExit(f"{case.name}: resync frames {got}, expected {case.expect_resync}")


def check_resync(case, model, shift):
    """Resync cases: resync frames until the takeover, then frames on the shifted phase."""
    frames = model.frames
    times = [f["t0"] for f in frames]
    if any(b - a < PERIOD for a, b in zip(times, times[1:])):
        raise SystemExit(f"{case.name}: T0s closer than a period: {times}")
    # The pulse comes a cycle after its write, so a T0 in the pulse cycle is already a resync slot
    command = case.resync.index(1)
    resync = [f for f in frames if f["resync"]]
    if not resync or any(f["t0"] < command for f in resync):
        raise SystemExit(f"{case.name}: resync frames {[f['t0'] for f in resync]}")
    after = [f for f in frames if resync[-1]["t0"] < f["t0"] <= case.traffic_end + shift]
    if not after or any((f["t0"] - 60 - shift) % PERIOD for f in after):
        raise SystemExit(f"{case.name}: frames after the takeover {[f['t0'] for f in after]}")
    if any(f["mask"] for f in after):
        raise SystemExit(f"{case.name}: failures after the takeover "
                         f"{[(f['t0'], hex(f['mask'])) for f in after]}")


# OUTPUT


def write_vectors(outdir, prefix, cases):
    lanes = cases[0].lanes
    stim_path = os.path.join(outdir, f"{prefix}_stim.txt")
    exp_path = os.path.join(outdir, f"{prefix}_exp.txt")
    names_path = os.path.join(outdir, f"{prefix}_cases.txt")
    summary = []
    with open(stim_path, "w") as stim_file, open(exp_path, "w") as exp_file:
        for index, case in enumerate(cases):
            model = Model(case)
            out = model.run()
            check_intent(case, model)
            if case.name.startswith("resync_shift") or case.name.startswith("small_resync"):
                check_resync(case, model, int(case.name.rsplit("_", 1)[1]))
            for t in range(case.cycles):
                pending, bank, active, shadow = model.stim[t]
                valid = sum(case.valid[k][t] << k for k in range(lanes))
                start = sum(case.start[k][t] << k for k in range(lanes))
                data = sum(case.data[k][t] << (64 * k) for k in range(lanes))
                stim_file.write(f"{index} {case.rst[t]} {case.enable[t]:x} {case.resync[t]} "
                                f"{pending} {bank} {active:x} {shadow:x} {valid:x} {start:x} "
                                f"{data:x}\n")
                r = out[t]
                if not r["check"]:
                    exp_file.write("0\n")
                    continue
                skew = sum(v << (5 * k) for k, v in enumerate(r["skew"]))
                accept_check = int(t in model.accept)
                accept = model.accept.get(t, 0)
                exp_file.write(
                    f"1 {r['t0']} {r['tag']:x} {r['apply']} {r['row_valid']} {r['first']} "
                    f"{r['last']} {r['phi']} {r['towers']:x} {r['row_tag']:x} {r['fail_valid']} "
                    f"{r['fail']:x} {r['err']:x} {r['flag']:x} {r['locked']} "
                    f"{r['ever_locked']} {r['resync_active']} {r['phase_check']} {r['phase']} "
                    f"{skew:x} {accept_check} {accept:x}\n")
            frames = model.frames
            summary.append(f"{case.name}: {case.cycles} cycles, windows {model.windows}, "
                           f"locks (T0, verdict, first) {model.locks}, "
                           f"{len(frames)} frames at {[f['t0'] for f in frames]}, "
                           f"resync {[f['t0'] for f in frames if f['resync']]}, "
                           f"failed {[(f['t0'], hex(f['mask'])) for f in frames if f['mask']]}")
    with open(names_path, "w") as names_file:
        for case in cases:
            names_file.write(case.name + "\n")
    return summary


def main():
    if len(sys.argv) != 2:
        raise SystemExit("usage: gen.py OUTDIR")
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    summary = write_vectors(outdir, "large", build_cases(10, True))
    summary += write_vectors(outdir, "small", build_cases(4, False))
    with open(os.path.join(outdir, "summary.txt"), "w") as summary_file:
        summary_file.write("\n".join(summary) + "\n")
    print("\n".join(summary))


if __name__ == "__main__":
    main()
