from dataclasses import dataclass

import numpy as np

from .build import NUM_PHI

JET_HALF = 4
JET_SPAN = 2 * JET_HALF + 1
MAX_JETS = 12
OBJECT_MAX = 65535
CROSS_BITS = 18
CENTRE_BITS = 13
ROW_BIT_ROWS = 4  # centre rows 0 to 3 carry the lowest key bit
NOT_A_CENTRE = -1  # below every key, so an eta position beyond the edge never blocks


@dataclass
class Jet:
    phi: int
    eta: int
    window: int  # W at full width
    energy: int  # J at full width
    sat: bool

    @property
    def et(self):
        return min(OBJECT_MAX, self.energy)

    @property
    def word(self):
        return self.et | (self.eta << 16) | (self.phi << 22) | (int(self.sat) << 62) | (1 << 63)


# WINDOW SUMS AND KEY

def eta_sums(values):
    """Nine-ring sums along eta, zero beyond the edges."""
    num_eta = values.shape[1]
    padded = np.pad(values.astype(np.int64), ((0, 0), (JET_HALF + 1, JET_HALF)))
    running = np.cumsum(padded, axis=1)
    return running[:, JET_SPAN:] - running[:, :num_eta]


def phi_sums(values):
    """Nine-row sums along phi with the seam wrapped."""
    rows = np.arange(-JET_HALF - 1, NUM_PHI + JET_HALF) % NUM_PHI
    running = np.cumsum(values.astype(np.int64)[rows], axis=0)
    return running[JET_SPAN:] - running[:NUM_PHI]


def window_sums(values):
    """9x9 box sums from a running sum along eta, then one along phi."""
    return phi_sums(eta_sums(values))


def peak_keys(values, window):
    """W, the centre ET, the cross sum and the row bit packed into one number, in that order of
    weight."""
    centre = values.astype(np.int64)
    cross = eta_sums(centre) + phi_sums(centre) - centre
    row_bit = (np.arange(NUM_PHI) < ROW_BIT_ROWS).astype(np.int64)[:, None]
    return ((window << (CENTRE_BITS + CROSS_BITS + 1)) | (centre << (CROSS_BITS + 1))
            | (cross << 1) | row_bit)


def sliding_max(values, lo, hi, axis):
    """Maximum over offsets lo to hi along an axis, phi wrapping and eta padded."""
    if axis == 0:
        rows = np.arange(lo, NUM_PHI + hi) % NUM_PHI
        view = np.lib.stride_tricks.sliding_window_view(values[rows], hi - lo + 1, axis=0)
    else:
        width = values.shape[1]
        padded = np.pad(values, ((0, 0), (max(0, -lo), max(0, hi))),
                        constant_values=NOT_A_CENTRE)
        start = max(0, -lo) + lo
        view = np.lib.stride_tricks.sliding_window_view(
            padded[:, start:start + width + hi - lo], hi - lo + 1, axis=1)
    return view.max(axis=-1)


def local_maxima(key):
    """Tie rule by relative position over the 9x9 box of centres: rows before and centres to
    the left strictly lower, rows after and centres to the right lower or equal. Unlike the
    seeds, the jets keep it at the seam, where the row bit of the key decides."""
    across = sliding_max(key, -JET_HALF, JET_HALF, axis=1)
    earlier_rows = sliding_max(across, -JET_HALF, -1, axis=0)
    later_rows = sliding_max(across, 1, JET_HALF, axis=0)
    left = sliding_max(key, -JET_HALF, -1, axis=1)
    right = sliding_max(key, 1, JET_HALF, axis=1)
    return (key > np.maximum(earlier_rows, left)) & (key >= np.maximum(later_rows, right))


def area_terms(rho):
    num_eta = len(rho)
    return np.array([9 * int(rho[max(0, e - JET_HALF):min(num_eta, e + JET_HALF + 1)].sum())
                     for e in range(num_eta)], dtype=np.int64)


# JET LIST

def find_jets(raw_et, raw_sat, rho, jet_thr):
    window = window_sums(raw_et)
    maxima = local_maxima(peak_keys(raw_et, window))
    energy = np.maximum(0, window - area_terms(rho)[None, :])
    saturated = window_sums(raw_sat.astype(np.int64)) > 0
    phis, etas = np.nonzero(maxima & (energy > jet_thr))
    jets = [Jet(int(p), int(e), int(window[p, e]), int(energy[p, e]),
                bool(saturated[p, e]) or int(energy[p, e]) > OBJECT_MAX)
            for p, e in zip(phis, etas)]
    jets.sort(key=lambda jet: (-jet.energy, jet.phi, jet.eta))
    return jets[:MAX_JETS], len(jets), window


def scalar_ht(jets, ht_thr):
    return min(OBJECT_MAX, sum(jet.energy for jet in jets if jet.energy > ht_thr))
