from dataclasses import dataclass

NUM_PHI = 72
SLOT_CYCLES = 90
WINDOW_CYCLES = 17
QUIET_CYCLES = 32
FRAME_WORDS = 74
TOWERS_PER_LANE = 4
MAX_SEEDS = 64
QUEUE_DEPTH = 256
SIDE_DEPTH = 16
STAGING_ROWS = 8
PUSHES_PER_CYCLE = 8
POP_BUDGET = 80
QUEUE_DEADLINE = 180
POP_PUSH_DELAY = 3
SIDE_RELEASE_CYCLE = 72
SWEEP_BREAKS = (0, 30, 66, 30)
SWEEP_DEPTH = 3         # read of a row to the write of its output
SWEEP_STARTS = (1, 41, 38, 38)  # read start after the first write of the pass's input
WEIGHT_SCALE = 1 << 15  # 15 fraction bits in the centroid weights
FAR_LABELS_PER_ROW = 8  # far labels of a row that reach their pools
FRAME_BEATS = 40
FIFO_BEATS = 80
ET_MAX = 8191
NUM_SEGMENTS = 16
FRAME_MARKER = 0xC7
ID_VALUE = 0x43435401
RESET_SYNC_CYCLES = 2
COMMIT_LATEST = 30
PRELOCK_COMMIT_CYCLES = 4


@dataclass(frozen=True)
class Build:
    name: str
    num_eta: int
    num_lanes: int
    latency: int = 630

    @property
    def build_word(self):
        return self.num_eta | (self.num_lanes << 8) | (self.latency << 16)

    @property
    def lane_mask(self):
        return (1 << self.num_lanes) - 1


BUILDS = {
    "large": Build("large", 40, 10),
    "small": Build("small", 16, 4),
}


def wrap_phi(delta):
    return ((delta + 36) % NUM_PHI) - 36
