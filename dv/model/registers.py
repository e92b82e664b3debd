import numpy as np

from .build import ID_VALUE, NUM_PHI, NUM_SEGMENTS
from .event import EventSettings

OKAY = 0
SLVERR = 2

ADDR_ID = 0x0000
ADDR_BUILD = 0x0004
ADDR_CTRL = 0x0008
ADDR_STATUS = 0x000C
ADDR_LANE_ENABLE = 0x0010
ADDR_LANE_SKEW = 0x0080
ADDR_CAL = 0x1000
ADDR_MASK = 0x2000
ADDR_CNT_LANE_ERR = 0x0200
ADDR_SPY = (0x0300, 0x0304, 0x0308, 0x030C)  # SPY_CTRL, SPY_STATUS, SPY_MATCH, SPY_EVENT

CTRL_COMMIT = 1
CTRL_RESYNC = 2
CTRL_SNAPSHOT = 4

SETTINGS = {
    0x0020: ("seed_thr", 0x1FFF, 40),
    0x0024: ("nbr_thr", 0x1FFF, 8),
    0x0028: ("pu_cut", 0x1FFF, 16),
    0x002C: ("jet_thr", 0xFFFF, 200),
    0x0030: ("ht_thr", 0xFFFF, 120),
    0x0034: ("bcid_step", 0xFFF, 9),
    0x0038: ("orbit_len", 0xFFF, 3564),
}
SETTING_ADDR = {name: addr for addr, (name, _, _) in SETTINGS.items()}

COUNTERS = ["events", "dropped", "unconverged", "seed_overflow", "far_drop", "resync",
            "clusters", "jets"]
COUNTER_ADDR = {name: 0x0100 + 8 * i for i, name in enumerate(COUNTERS)}


def cal_addr(ring, segment):
    return ADDR_CAL + 4 * (16 * ring + segment)


def mask_addr(phi, high):
    return ADDR_MASK + 8 * phi + 4 * int(high)


def byte_mask(strb):
    return sum(0xFF << (8 * i) for i in range(4) if strb >> i & 1)


class ActiveSet:
    """One committed copy of the shadow set."""

    def __init__(self, settings, cal, mask_lo, mask_hi):
        self.settings = dict(settings)
        self.cal = [list(row) for row in cal]
        self.mask_lo = list(mask_lo)
        self.mask_hi = list(mask_hi)
        self._event = None

    def event_settings(self, num_eta):
        if self._event is None:
            cal = np.array(self.cal, dtype=np.int64)
            gain = cal & 0xFFFF
            offset = (cal >> 16) & 0xFFFF
            offset = np.where(offset >= 0x8000, offset - 0x10000, offset)
            mask = np.zeros((NUM_PHI, num_eta), dtype=bool)
            for phi in range(NUM_PHI):
                bits = self.mask_lo[phi] | (self.mask_hi[phi] << 32)
                for eta in range(num_eta):
                    mask[phi, eta] = bool(bits >> eta & 1)
            self._event = EventSettings(self.settings["seed_thr"], self.settings["nbr_thr"],
                                        self.settings["pu_cut"], gain, offset, mask,
                                        self.settings["jet_thr"], self.settings["ht_thr"])
        return self._event


class RegisterFile:
    def __init__(self, build):
        self.build = build
        self.reset()

    def reset(self):
        ne = self.build.num_eta
        self.shadow = {name: value for name, _, value in SETTINGS.values()}
        self.cal = [[0x100] * NUM_SEGMENTS for _ in range(ne)]
        self.mask_lo = [0] * NUM_PHI
        self.mask_hi = [0] * NUM_PHI
        self.lane_enable = self.build.lane_mask
        self.active = self.capture()

    def capture(self):
        return ActiveSet(self.shadow, self.cal, self.mask_lo, self.mask_hi)

    # ADDRESS MAP

    def mask_lo_bits(self):
        return (1 << min(32, self.build.num_eta)) - 1

    def mask_hi_bits(self):
        return (1 << max(0, self.build.num_eta - 32)) - 1

    def classify(self, addr):
        ne = self.build.num_eta
        nl = self.build.num_lanes
        if addr in (ADDR_ID, ADDR_BUILD, ADDR_STATUS):
            return "ro"
        if addr == ADDR_CTRL:
            return "ctrl"
        if addr == ADDR_LANE_ENABLE:
            return "lane_enable"
        if addr in SETTINGS:
            return "shadow"
        if addr in ADDR_SPY:
            return "spy"
        if ADDR_LANE_SKEW <= addr < ADDR_LANE_SKEW + 4 * nl and addr % 4 == 0:
            return "ro"
        if 0x0100 <= addr < 0x0100 + 8 * len(COUNTERS) and addr % 4 == 0:
            return "ro"
        if ADDR_CNT_LANE_ERR <= addr < ADDR_CNT_LANE_ERR + 8 * nl and addr % 4 == 0:
            return "ro"
        if ADDR_CAL <= addr < ADDR_CAL + 4 * NUM_SEGMENTS * ne and addr % 4 == 0:
            return "shadow"
        if ADDR_MASK <= addr < ADDR_MASK + 8 * NUM_PHI and addr % 4 == 0:
            return "shadow"
        return None

    def read_shadow(self, addr):
        if addr in SETTINGS:
            return self.shadow[SETTINGS[addr][0]]
        if addr >= ADDR_MASK:
            phi, high = divmod(addr - ADDR_MASK, 8)
            return self.mask_hi[phi] if high else self.mask_lo[phi]
        ring, segment = divmod((addr - ADDR_CAL) // 4, 16)
        return self.cal[ring][segment]

    def write_shadow(self, addr, data, strb):
        keep = byte_mask(strb)
        old = self.read_shadow(addr)
        value = (old & ~keep) | (data & keep)
        if addr in SETTINGS:
            name, width, _ = SETTINGS[addr]
            self.shadow[name] = value & width
        elif addr >= ADDR_MASK:
            phi, high = divmod(addr - ADDR_MASK, 8)
            if high:
                self.mask_hi[phi] = value & self.mask_hi_bits()
            else:
                self.mask_lo[phi] = value & self.mask_lo_bits()
        else:
            ring, segment = divmod((addr - ADDR_CAL) // 4, 16)
            self.cal[ring][segment] = value & 0xFFFFFFFF

    def write_lane_enable(self, data, strb):
        keep = byte_mask(strb)
        value = (self.lane_enable & ~keep) | (data & keep)
        self.lane_enable = value & self.build.lane_mask


def status_word(locked, pending, resync_active, ever_locked, phase):
    return (int(locked) | (int(pending) << 1) | (int(resync_active) << 2)
            | (int(ever_locked) << 3) | ((phase & 0x7F) << 8))


def id_value():
    return ID_VALUE
