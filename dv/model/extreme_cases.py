import numpy as np

from . import registers as reg
from .build import (COMMIT_LATEST, ET_MAX, FRAME_BEATS, FRAME_WORDS, NUM_PHI, NUM_SEGMENTS,
                    SLOT_CYCLES)
from .edge_cases import full_scale_jets, sparse_towers
from .event import EventSettings, process_event
from .events import showers_event
from .jets import area_terms
from .link import MODE_CRC
from .spy import (ADDR_SPY_CTRL, ADDR_SPY_EVENT, ADDR_SPY_MATCH, ADDR_SPY_STATUS, ARM, READ_IN,
                  READ_OUT)
from .stimulus import LaneMod

SAT = 1 << 13
WRITE_START = 35  # first table write of a phase after the T0 of its slot
AREA_WIDE = 1 << 19  # area terms from here on need the top bit of a 20-bit sum


def quality(rng, image):
    return (image | (rng.integers(0, 4, size=image.shape) << 14)).astype(np.uint16)


def evaluate(image, settings, lane_fail=0):
    return process_event(image.astype(np.int64), lane_fail, settings)


# PHASES OF TABLE WRITES

def phase_plan(first_h, sizes, count, tail=2):
    """Slot of the first event of each phase after the first, when each phase's words are
    written from WRITE_START after the T0 of a slot, the commit follows the last word and the
    next phase starts once that commit is surely clear. The last phase holds tail events.
    Returns the T0s, the first event of each phase and the cycles at which each later phase
    writes and commits."""
    firsts = [0]
    writes = []
    t0 = first_h + 1 + SLOT_CYCLES
    start = t0 + WRITE_START
    for size in sizes:
        commit = start + 3 * size
        apply = (commit - t0) // SLOT_CYCLES + 1
        firsts.append(apply)
        writes.append((start, commit))
        start = t0 + SLOT_CYCLES * apply + COMMIT_LATEST + 1 + 3
    if count != firsts[-1] + tail:
        raise ValueError(f"the phases need {firsts[-1] + tail} events, the case asks {count}")
    return [t0 + SLOT_CYCLES * i for i in range(count)], firsts, writes


def write_phase(sc, words, start, commit):
    cycle = start
    for addr, data in words:
        sc.write(addr, data, at=cycle)
        cycle += 3
    sc.commit(at=commit)


def phase_of(firsts, event):
    return max(number for number, first in enumerate(firsts) if first <= event)


# EVERY TOWER MASKED, AND WHOLE RINGS AND ROWS

def masked_rings(ne):
    return (5, ne - 1)


SATURATING = 0x7FFF_FFFF  # largest gain and offset, which saturate every tower
HALF_RING = 8  # ring masked on its even rows only
SOFT = 10  # unmasked towers of that ring


def mask_phase_words(ne, phase):
    """Mask words of the later phases: two rings (one of them the top ring, so the highest
    valid bit) and rows 0 and 71 whole, written with every reserved bit set, then no tower."""
    everything = (1 << 64) - 1
    words = []
    for phi in range(NUM_PHI):
        edge = phi in (0, 71)
        bits = 0
        if phase == 1:
            bits = everything if edge else sum(1 << eta for eta in masked_rings(ne))
            bits |= (1 << HALF_RING) * (phi % 2 == 0)
        words.append((reg.mask_addr(phi, False), bits & 0xFFFF_FFFF))
        if ne > 32 or phase == 1 and edge:
            words.append((reg.mask_addr(phi, True), bits >> 32))
    return words


def tower_mask(ne, phase):
    mask = np.zeros((NUM_PHI, ne), dtype=bool)
    if phase == 0:
        mask[:, :] = True
    elif phase == 1:
        mask[[0, 71], :] = True
        mask[::2, HALF_RING] = True
        for eta in masked_rings(ne):
            mask[:, eta] = True
    return mask


def saturated_image(ne, rng):
    return quality(rng, SAT | rng.integers(0, ET_MAX + 1, size=(NUM_PHI, ne)))


def full_scale_image(ne, rng):
    image = np.full((NUM_PHI, ne), ET_MAX, dtype=np.int64)
    image[rng.random(size=image.shape) < 0.1] |= SAT
    return quality(rng, image)


def ring_row_image(ne, rng):
    """Showers and two peaks, with hot and raw saturated towers on the masked rings and rows only,
    and a ring of raw saturated towers on its masked even rows and soft towers on the odd ones."""
    image = showers_event(rng, ne).astype(np.int64)
    image[::2, HALF_RING] = SAT | rng.integers(0, ET_MAX + 1, size=NUM_PHI // 2)
    image[1::2, HALF_RING] = SOFT
    image[20, 3] = 600
    image[50, 10] = 900
    for eta in masked_rings(ne):
        image[:, eta] = rng.integers(2000, ET_MAX + 1, size=NUM_PHI)
        image[rng.integers(0, NUM_PHI, size=6), eta] |= SAT
    for phi in (0, 71):
        image[phi, :] = SAT | rng.integers(0, ET_MAX + 1, size=ne)
    return quality(rng, image)


def mask_images(ne, rng, phase, number):
    if phase == 0:
        return (saturated_image, full_scale_image)[number % 2](ne, rng)
    if phase == 1:
        return ring_row_image(ne, rng)
    return (saturated_image, ring_row_image)[number % 2](ne, rng)


def check_mask_event(ne, image, phase):
    settings = EventSettings.identity(ne)
    settings.tower_mask = tower_mask(ne, phase)
    for eta in masked_rings(ne):
        settings.gain[eta, :] = SATURATING & 0xFFFF
        settings.offset[eta, :] = SATURATING >> 16
    result = evaluate(image, settings)
    if phase == 0 and (result.total_et or result.clusters or result.jets or result.sat_flag
                       or result.met):
        raise ValueError("an event with every tower masked gives energy or a flag")
    if phase == 1:
        rings = list(masked_rings(ne))
        if result.sub_et[:, rings].any() or result.sub_et[[0, 71], :].any():
            raise ValueError("a masked ring or row keeps energy")
        if result.rho[rings].any() or result.sat_flag or not result.clusters:
            raise ValueError("masked rings keep a density or a flag, or nothing is left")
        # Masked towers are soft towers of ET 0 in the density, saturated or not before the mask
        soft = SOFT * int((~settings.tower_mask[:, HALF_RING]).sum())
        if result.rho[HALF_RING] != (soft * (65536 // NUM_PHI)) >> 16:
            raise ValueError("the half-masked ring does not count its masked towers as soft")
    if phase == 2 and not result.sat_flag:
        raise ValueError("an unmasked event built with saturated towers sets no flag")


def mask_limits_case(sc, count):
    """Every tower masked, reserved bits included, for the lock and the first events, then two
    whole rings (the top ring among them), rows 0 and 71 and the even rows of a third ring, then
    no tower. Raw saturated and full-scale towers sit under every mask, and the two rings saturate
    every tower in calibration. No mask may leave energy or a flag, and the masked towers of the
    third ring count in its density as soft towers of ET 0."""
    ne = sc.build.num_eta
    for phi in range(NUM_PHI):
        for high in (False, True):
            sc.masks[(phi, high)] = 0xFFFF_FFFF
    for eta in masked_rings(ne):
        for segment in range(NUM_SEGMENTS):
            sc.write(reg.cal_addr(eta, segment), SATURATING)
    first_h = sc.setup(sc.options)
    sc.read_free = max(sc.read_free, sc.write_free)
    for phi in (0, 71):
        for high in (False, True):
            sc.read(reg.mask_addr(phi, high))

    later = [mask_phase_words(ne, 1), mask_phase_words(ne, 2)]
    t0s, firsts, writes = phase_plan(first_h, [len(words) for words in later], count)
    images = []
    for i in range(count):
        phase = phase_of(firsts, i)
        image = mask_images(ne, sc.rng, phase, i - firsts[phase])
        check_mask_event(ne, image, phase)
        images.append(image)
    sc.stream(first_h, count, sc.options.get("lock_bcid", 1500), images=images)
    for t0 in t0s:
        sc.intended[t0] = 0
    for words, (start, commit) in zip(later, writes):
        write_phase(sc, words, start, commit)
    sc.read(reg.mask_addr(0, False), at=t0s[firsts[1]] + 10)
    sc.read(reg.mask_addr(0, True), at=t0s[firsts[1]] + 13)
    sc.read(reg.mask_addr(35, False), at=t0s[firsts[1]] + 16)
    sc.finish(t0s[-1])


# EVERY CALIBRATION ENTRY AT ITS EXTREMES

# Gain and offset (as its 16-bit pattern) of each kind of entry. None stands for an offset that
# names the entry, so that every tower of the entry reads its own value.
ENTRY_KINDS = [
    (0xFFFF, 0x7FFF),   # largest product and offset, every tower saturates
    (0xFFFF, 0x8000),   # largest product, smallest offset: 0 to x = 128, 8191 at 160
    (0x0000, 0x8000),   # every tower 0
    (0x0000, 0x7FFF),   # every tower saturates without a product
    (0x0001, None),     # x >> 8 plus the entry's number
]


def entry_word(kind, ring, segment):
    gain, offset = ENTRY_KINDS[kind]
    if offset is None:
        offset = 16 * ring + segment + 1
    return gain | (offset << 16)


def table_words(ne, rotation):
    return [(reg.cal_addr(ring, segment),
             entry_word((ring + segment + rotation) % len(ENTRY_KINDS), ring, segment))
            for ring in range(ne) for segment in range(NUM_SEGMENTS)]


def table_settings(ne, words):
    settings = EventSettings.identity(ne)
    for addr, word in words:
        ring, segment = divmod((addr - reg.ADDR_CAL) // 4, NUM_SEGMENTS)
        offset = word >> 16
        settings.gain[ring, segment] = word & 0xFFFF
        settings.offset[ring, segment] = offset - 0x10000 if offset & 0x8000 else offset
    return settings


# Raw ET of segment 0 on the edges of the kinds above
LOW_VALUES = (0, 1, 2, 31, 32, 33, 127, 128, 129, 159, 160, 161, 255, 256, 511)


def segment_image(ne, rng, shift):
    """Every tower of the detector, with each ring's 72 towers spread over the 16 segments
    (every segment at least four times, at its lowest and highest raw value among others)."""
    image = np.zeros((NUM_PHI, ne), dtype=np.int64)
    for phi in range(NUM_PHI):
        for eta in range(ne):
            segment = (phi + 5 * eta + shift) % NUM_SEGMENTS
            pick = (phi // NUM_SEGMENTS + eta + shift) % 4
            if segment == 0:
                value = LOW_VALUES[(phi + 3 * eta + shift) % len(LOW_VALUES)]
            else:
                value = 512 * segment + (0, 511, 256, int(rng.integers(0, 512)))[pick]
            image[phi, eta] = value
    image[rng.random(size=image.shape) < 0.02] |= SAT
    return quality(rng, image)


def check_entries_hit(ne, images):
    hit = np.zeros((ne, NUM_SEGMENTS), dtype=bool)
    for image in images:
        x = image.astype(np.int64) & ET_MAX
        for eta in range(ne):
            hit[eta, x[:, eta] >> 9] = True
    if not hit.all():
        raise ValueError("the calibration images leave table entries unused")


def calibration_table_case(sc, count):
    """Every calibration entry at the largest gain and offset for the lock and the first events,
    so that every product saturates, then tables in which the entries take, in turn, each corner
    of gain and offset and an offset of their own. Every tower of the detector is lit, and each
    event uses every entry."""
    ne = sc.build.num_eta
    first_words = [(reg.cal_addr(ring, segment), entry_word(0, ring, segment))
                   for ring in range(ne) for segment in range(NUM_SEGMENTS)]
    for addr, word in first_words:
        sc.write(addr, word)
    first_h = sc.setup(sc.options)
    sc.read_free = max(sc.read_free, sc.write_free)
    sc.read(reg.cal_addr(0, 0))
    sc.read(reg.cal_addr(ne - 1, NUM_SEGMENTS - 1))

    later = [table_words(ne, rotation) for rotation in range(1, 1 + len(ENTRY_KINDS))]
    t0s, firsts, writes = phase_plan(first_h, [len(words) for words in later], count)
    tables = [first_words] + later
    images = [segment_image(ne, sc.rng, i) for i in range(count)]
    check_entries_hit(ne, images)
    for i, image in enumerate(images):
        result = evaluate(image, table_settings(ne, tables[phase_of(firsts, i)]))
        if phase_of(firsts, i) == 0 and not result.sub_sat.all():
            raise ValueError("the largest gain and offset leave a tower unsaturated")
        if phase_of(firsts, i) and not (result.sub_sat.any() and (result.sub_et == 0).any()
                                        and ((result.sub_et > 0) & ~result.sub_sat).any()):
            raise ValueError("a mixed table gives no saturated, zero or plain tower")
    sc.stream(first_h, count, sc.options.get("lock_bcid", 2100), images=images)
    for t0 in t0s:
        sc.intended[t0] = 0
    for words, (start, commit) in zip(later, writes):
        write_phase(sc, words, start, commit)
    sc.read(reg.cal_addr(ne - 1, NUM_SEGMENTS - 1), at=t0s[firsts[1]] + 10)
    sc.read(reg.cal_addr(ne // 2, 9), at=t0s[firsts[-1]] + 10)
    sc.finish(t0s[-1])


# PILE-UP DENSITY AT ITS CEILING

def ceiling_images(ne, nl):
    """Full rings of 8190 under a cut of 8191, so that every density is near its top and the
    area term of a window matches its sum, and the images around them."""
    flat = np.full((NUM_PHI, ne), ET_MAX - 1, dtype=np.int64)
    band = flat.copy()
    band[30:38, :] = SAT | ET_MAX
    half = flat.copy()
    half[36:, :] = 0
    hard = np.full((NUM_PHI, ne), ET_MAX, dtype=np.int64)
    lone = hard.copy()
    lone[(np.arange(ne) * 5) % NUM_PHI, np.arange(ne)] = ET_MAX - 1
    bump = flat.copy()
    bump[50, 6] = ET_MAX
    bump[20, 2] = ET_MAX
    return [(flat, 0), (band, 0), (band, 1 << 1), (half, 0), (hard, 0), (lone, 0), (bump, 0),
            (band, 1 << (nl - 1))]


def check_ceiling(ne, events, settings):
    widest = 0
    zero_windows = 0
    for number, (image, lane_fail) in enumerate(events):
        result = evaluate(image, settings, lane_fail)
        area = area_terms(result.rho)
        widest = max(widest, int(area.max()))
        if result.window is not None:
            zero_windows += int(((result.window == area[None, :]) & (area[None, :] > 0)).sum())
        if number == 0 and not (result.rho == 8188).all():
            raise ValueError("a flat field of 8190 gives another density than 8188")
        if number == 1 and not ((result.rho == 8190).all() and result.jets):
            raise ValueError("64 soft towers of 8190 beside saturated ones give another density")
        if number == 3 and not (result.rho == 4094).all():
            raise ValueError("half rings of 8190 give another density than 4094")
        if number == 4 and (result.rho.any() or result.ht != 65535):
            raise ValueError("hard rings give a density, or HT does not clamp")
        if number == 5 and not (result.rho == 8190).all():
            raise ValueError("one soft tower per ring gives another density than its own")
        if not result.jets:
            raise ValueError(f"ceiling image {number} gives no jet at a threshold of 0")
    if widest < AREA_WIDE:
        raise ValueError("no area term reaches 2^19")
    if not zero_windows:
        raise ValueError("no window sum equals its area term")


PILEUP_CEILING = {"pu_cut": ET_MAX, "jet_thr": 0, "ht_thr": 0}


def pileup_ceiling_case(sc, count):
    """PU_CUT 8191 under full rings of 8190, so that densities reach 8188 and 8190 and the area
    term of a window exceeds 2^19 and equals its window sum, whose jet energy is then 0 and no
    candidate at JET_THR 0. Half-lit rings subtract more than their dark towers hold, hard rings
    give no density, and failed lanes leave rings without density beside full ones."""
    ne = sc.build.num_eta
    settings = EventSettings.identity(ne)
    for name, value in PILEUP_CEILING.items():
        setattr(settings, name, value)
    events = ceiling_images(ne, sc.build.num_lanes)
    if count != len(events):
        raise ValueError(f"the ceiling images fill {len(events)} events, the case asks {count}")
    check_ceiling(ne, events, settings)
    sc.options.setdefault("settings", {}).update(PILEUP_CEILING)
    first_h = sc.setup(sc.options)
    failures = {i: lane_fail for i, (_, lane_fail) in enumerate(events)}

    def mods(i):
        lanes = [k for k in range(sc.build.num_lanes) if failures[i] >> k & 1]
        return [LaneMod(k, 0, MODE_CRC, 0x4) for k in lanes]

    images = [quality(sc.rng, image) for image, _ in events]
    t0s, _ = sc.stream(first_h, count, sc.options.get("lock_bcid", 2900), mods, images=images)
    for i, t0 in enumerate(t0s):
        sc.intended[t0] = failures[i]
    sc.finish(t0s[-1])


# EVERY SETTING AT ITS LARGEST AND SMALLEST VALUE

def with_reserved(addr, field):
    """A setting's field with every reserved bit of the word set."""
    _, width, _ = reg.SETTINGS[addr]
    return (0xFFFF_FFFF & ~width) | field


def setting_extremes_case(sc, count):
    """Every setting written with all 32 bits set, so at the top of its field, then every one at
    0 and then back to its reset value, each with every reserved bit set. Under the top values
    the crossing ID of 4095 repeats, SPY_MATCH written with all bits set matches it, and writes
    of all ones to the read-only registers change nothing."""
    ne = sc.build.num_eta
    nl = sc.build.num_lanes
    latency = sc.build.latency
    top = {name: width for name, width, _ in reg.SETTINGS.values()}
    bottom = {name: 0 for name in top}
    default = {name: value for name, _, value in reg.SETTINGS.values()}
    phases = [top, bottom, default]
    per_phase = count // len(phases)
    if per_phase < 3:
        raise ValueError("the setting phases need at least three events each")

    for addr in reg.SETTINGS:
        sc.write(addr, 0xFFFF_FFFF)
    sc.read_free = max(sc.read_free, sc.write_free)
    for addr in reg.SETTINGS:
        sc.read(addr)
    sc.step, sc.orbit = top["bcid_step"], top["orbit_len"]
    first_h = sc.setup(sc.options)

    # Images and the outcome each phase is built for
    images = []
    for number in range(count):
        phase = min(number // per_phase, len(phases) - 1)
        kind = number - phase * per_phase
        if phase == 0:
            image = full_scale_jets(ne, sc.rng)
        elif phase == 1:
            image = sparse_towers(ne, sc.rng, 30, 1, 3) if kind % 2 else \
                sparse_towers(ne, sc.rng, 12, 1, 1)
        else:
            image = showers_event(sc.rng, ne)
        settings = EventSettings.identity(ne)
        for name in ("seed_thr", "nbr_thr", "pu_cut", "jet_thr", "ht_thr"):
            setattr(settings, name, phases[phase][name])
        result = evaluate(image, settings)
        if phase == 0 and (result.clusters or not result.jets or result.ht != 65535):
            raise ValueError("the top settings give a cluster, no jet or an HT below 65535")
        if phase == 1 and not (result.clusters and result.jets and result.ht):
            raise ValueError("single counts at zero settings give no cluster, jet or HT")
        images.append(image.astype(np.uint16))

    # Crossing IDs: 4095 + 4095 less an orbit of 4095 repeats 4095, a step of 0 holds it, and
    # the reset step and orbit take it on
    bcid = 4095
    sc.frame(first_h, bcid, images[0])
    t0s = []
    for number in range(count):
        phase = min(number // per_phase, len(phases) - 1)
        sc.step, sc.orbit = phases[phase]["bcid_step"], phases[phase]["orbit_len"]
        bcid = sc.next_bcid(bcid)
        h = first_h + SLOT_CYCLES * (number + 1)
        sc.frame(h, bcid, images[number])
        t0s.append(h + 1)
        sc.intended[h + 1] = 0
        if phase < 2 and bcid != 4095:
            raise ValueError("the top and zero step and orbit do not hold crossing ID 4095")

    # Each later phase is written in the slot before its first event, reserved bits set
    for phase in (1, 2):
        cycle = t0s[phase * per_phase - 1] + WRITE_START
        for addr, (name, _, _) in reg.SETTINGS.items():
            sc.write(addr, with_reserved(addr, phases[phase][name]), at=cycle)
            cycle += 3
        sc.commit(at=cycle)
        for addr in reg.SETTINGS:
            cycle += 3
            sc.read(addr, at=cycle)

    # SPY_MATCH at all ones matches crossing ID 4095 with the enable bit. The spy event is the
    # first event, whose buffers are read after its frame has left.
    spy_t0 = t0s[0]
    sc.write(ADDR_SPY_MATCH, 0xFFFF_FFFF, at=spy_t0 - 30)
    sc.read(ADDR_SPY_MATCH, at=spy_t0 - 28)
    sc.write(ADDR_SPY_CTRL, ARM, at=spy_t0 - 27)
    sc.read(ADDR_SPY_EVENT, at=spy_t0 + 2)

    # Read-only registers written with all ones, while the spy captures
    read_only = [reg.ADDR_ID, reg.ADDR_BUILD, reg.ADDR_STATUS, ADDR_SPY_STATUS, ADDR_SPY_EVENT,
                 reg.ADDR_LANE_SKEW + 4 * (nl - 1), reg.ADDR_CNT_LANE_ERR + 8 * (nl - 1) + 4,
                 reg.COUNTER_ADDR["jets"] + 4, reg.COUNTER_ADDR["events"]]
    cycle = spy_t0 + 5
    for addr in read_only:
        sc.write(addr, 0xFFFF_FFFF, at=cycle)
        sc.read(addr, at=cycle + 1)
        cycle += 3
    read_in = spy_t0 + 100
    if read_in <= cycle:
        raise ValueError("the read-only writes run into the spy readout")
    sc.write(ADDR_SPY_CTRL, READ_IN, at=read_in)
    read_out = max(read_in + 4 + 1 + FRAME_WORDS * nl + 2,
                   spy_t0 + latency + FRAME_BEATS + 2)
    sc.write(ADDR_SPY_CTRL, READ_OUT, at=read_out)
    sc.read(ADDR_SPY_STATUS, at=read_out + 2)
    sc.finish(t0s[-1])


# EVERY LANE-ENABLE VALUE

def enable_walk(nl):
    """Every value of the lane-enable field, each followed by its complement where the field is
    small enough, so that every bit changes at almost every step."""
    everything = (1 << nl) - 1
    values = []
    for value in range(1 << min(nl, 4)):
        spread = sum(((value >> bit) & 1) << (bit * nl // min(nl, 4)) for bit in range(min(nl, 4)))
        for item in (spread, everything ^ spread):
            if item not in values:
                values.append(item)
    return values


def lane_enable_walk_case(sc, count):
    """LANE_ENABLE takes every value of its field in the small build (32 spread values in the
    large one) in traffic, one per slot, written with its reserved bits set, and one lane of
    each slot carries a bad CRC. Every lane arrives 0 to 16 cycles late, and LANE_SKEW follows
    it whether the lane is enabled or not. In every other slot a commit of PU_CUT acts first, so
    that the write lands while that commit is pending. The lane-failure masks and the lane error
    counters follow the enables alone."""
    nl = sc.build.num_lanes
    everything = sc.build.lane_mask
    values = enable_walk(nl)
    if count != len(values) + 2:
        raise ValueError(f"the walk needs {len(values) + 2} events, the case asks {count}")
    first_h = sc.setup(sc.options)

    def faulty(i):
        return (3 * i + i // nl) % nl

    def mods(i):
        return [LaneMod(k, (5 * k + 3 * i) % 17, MODE_CRC if k == faulty(i) else 0, 0x100)
                for k in range(nl)]

    t0s, _ = sc.stream(first_h, count, sc.options.get("lock_bcid", 3100), mods)
    enables = [everything] + values + [everything]
    errors = [0] * nl
    silent = [0] * nl
    for i, t0 in enumerate(t0s):
        sc.intended[t0] = (everything & ~enables[i]) | (1 << faulty(i))
        if enables[i] >> faulty(i) & 1:
            errors[faulty(i)] += 1
        else:
            silent[faulty(i)] += 1
    if not all(errors) or not all(silent):
        raise ValueError("a lane never fails while it is enabled, or never while disabled")

    for i, value in enumerate(values + [everything]):
        if i % 2:
            sc.setting("pu_cut", 16 + 8 * (i // 2 % 2), at=t0s[i] + 30)
            sc.commit(at=t0s[i] + 33)
        sc.write(reg.ADDR_LANE_ENABLE, value | (0xFFFF_FFFF ^ everything), at=t0s[i] + 40)
        sc.read(reg.ADDR_LANE_ENABLE, at=t0s[i] + 41)
        sc.read(reg.ADDR_STATUS, at=t0s[i] + 44)
        sc.read(reg.ADDR_LANE_SKEW + 4 * (i % nl), at=t0s[i] + 92)
    snap = t0s[-1] + SLOT_CYCLES + 5
    sc.snapshot(at=snap)
    for k in range(nl):
        sc.read(reg.ADDR_CNT_LANE_ERR + 8 * k, at=snap + 2 + 3 * k)
    sc.finish(t0s[-1])


# SETTINGS FLIPPED BETWEEN THEIR EXTREMES IN EVERY SLOT

FLIP_RING = 2  # ring whose segment 0 saturates under the top set
FLIP_ROW = 40  # row masked under the top set


def flip_sets(ne):
    """The bottom and the top set: every threshold and cut at 0 or at the top of its field, one
    calibration entry at identity or saturating, and one row unmasked or masked."""
    bottom = {name: 0 for name in ("seed_thr", "nbr_thr", "pu_cut", "jet_thr", "ht_thr")}
    top = {name: width for name, width, _ in reg.SETTINGS.values() if name in bottom}
    row = (1 << min(32, ne)) - 1
    return [(bottom, 0x0000_0100, 0), (top, SATURATING, row)]


def flip_words(values, cal, mask):
    words = [(reg.SETTING_ADDR[name], value) for name, value in values.items()]
    return words + [(reg.cal_addr(FLIP_RING, 0), cal), (reg.mask_addr(FLIP_ROW, False), mask)]


def flip_settings(ne, values, cal, mask):
    settings = EventSettings.identity(ne)
    for name, value in values.items():
        setattr(settings, name, value)
    settings.gain[FLIP_RING, 0] = cal & 0xFFFF
    settings.offset[FLIP_RING, 0] = cal >> 16
    settings.tower_mask[FLIP_ROW, :min(32, ne)] = bool(mask)
    return settings


def flip_image(ne, rng, top):
    """Single counts and a few towers of 2000, towers of segment 0 in the flipped ring and in the
    flipped row, and under the top set full-scale blocks whose jets pass a threshold of 65535."""
    image = full_scale_jets(ne, rng).astype(np.int64) if top else \
        sparse_towers(ne, rng, 30, 1, 3).astype(np.int64)
    for phi, eta in ((12, 1), (33, ne - 3), (60, ne // 2)):
        image[phi, eta] = 2000
    image[::9, FLIP_RING] = rng.integers(1, 512, size=len(image[::9]))
    image[FLIP_ROW, ::3] = rng.integers(100, 3000, size=len(image[FLIP_ROW, ::3]))
    return quality(rng, image)


def frame_fields(result):
    return ([(c.phi, c.eta, c.energy) for c in result.clusters],
            [(j.phi, j.eta, j.energy) for j in result.jets], result.ht, result.total_et,
            result.sat_flag)


def settings_flip_case(sc, count):
    """Every threshold and cut flips between 0 and the top of its field from one event to the
    next, with a calibration entry between identity and saturation and a row between unmasked
    and masked, one commit per slot. Each stage of an event must use its own set while up to
    seven events with the other set are in flight, so every event is built to give another
    cluster list, jet list and total ET under the other set, and the bottom events another HT
    and saturation flag."""
    ne = sc.build.num_eta
    sets = flip_sets(ne)
    values, cal, mask = sets[0]
    sc.options.setdefault("settings", {}).update(values)
    sc.write(reg.cal_addr(FLIP_RING, 0), cal)
    first_h = sc.setup(sc.options)

    images = []
    for number in range(count):
        own, other = sets[number % 2], sets[1 - number % 2]
        image = flip_image(ne, sc.rng, number % 2)
        mine = frame_fields(evaluate(image, flip_settings(ne, *own)))
        theirs = frame_fields(evaluate(image, flip_settings(ne, *other)))
        differ = [a != b for a, b in zip(mine, theirs)]
        if not (differ[0] and differ[1] and differ[3]) or number % 2 == 0 and not (
                differ[2] and differ[4]):
            raise ValueError(f"flip event {number} does not tell the two sets apart")
        images.append(image)
    t0s, _ = sc.stream(first_h, count, sc.options.get("lock_bcid", 3300), images=images)
    for t0 in t0s:
        sc.intended[t0] = 0

    for number in range(count - 1):
        cycle = t0s[number] + COMMIT_LATEST + 4
        for addr, data in flip_words(*sets[(number + 1) % 2]):
            sc.write(addr, data, at=cycle)
            cycle += 3
        sc.commit(at=cycle)
    sc.finish(t0s[-1])


EXTREME_CASES = {
    "mask_limits": mask_limits_case,
    "calibration_table": calibration_table_case,
    "pileup_ceiling": pileup_ceiling_case,
    "setting_extremes": setting_extremes_case,
    "lane_enable_walk": lane_enable_walk_case,
    "settings_flip": settings_flip_case,
}
