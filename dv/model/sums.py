import math

import numpy as np

from .build import NUM_PHI

TRIG_FRAC_BITS = 22
TRIG_SCALE = 1 << TRIG_FRAC_BITS
TRIG_BITS = 24
OBJECT_MAX = 65535


def round_half_away(value):
    return int(math.copysign(math.floor(abs(value) + 0.5), value))


def trig_tables():
    cosines = []
    sines = []
    for p in range(NUM_PHI):
        for table, function in ((cosines, math.cos), (sines, math.sin)):
            exact = TRIG_SCALE * function(2 * math.pi * p / NUM_PHI)
            # A float that lands near a half would make the rounding depend on the libm
            if abs(abs(exact) % 1 - 0.5) < 1e-6:
                raise ValueError(f"table entry {p} is too close to a rounding tie")
            table.append(round_half_away(exact))
    for value in cosines + sines:
        if not -(1 << (TRIG_BITS - 1)) <= value < 1 << (TRIG_BITS - 1):
            raise ValueError("table entry outside the signed 18-bit range")
    return cosines, sines


COSINES, SINES = trig_tables()


def row_sums(sub_et):
    return [int(v) for v in sub_et.sum(axis=1)]


COMPONENT_LIMIT = 1 << 45


def missing_components(rows):
    x = -sum(r * c for r, c in zip(rows, COSINES))
    y = -sum(r * s for r, s in zip(rows, SINES))
    if abs(x) >= COMPONENT_LIMIT or abs(y) >= COMPONENT_LIMIT:
        raise ValueError(f"missing ET component ({x}, {y}) beyond the specified 2^45")
    return x, y


# CORDIC

CORDIC_STEPS = 12
CORDIC_FRAC_BITS = 16  # the CORDIC works in 1/65536 count
TURN = 65536
ANGLE_SHIFT = 6  # 1/65536 turn to 1/1024 turn
GAIN_INVERSE = 636751  # round(2^20 / K)
ARCTANGENTS = [8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5]


def arctangent_table():
    table = [round(TURN * math.atan(2.0 ** -i) / (2 * math.pi)) for i in range(CORDIC_STEPS)]
    if table != ARCTANGENTS:
        raise ValueError(f"arctangent table {table} differs from the specified one")
    gain = math.prod(math.sqrt(1 + 2.0 ** (-2 * i)) for i in range(CORDIC_STEPS))
    if round(2 ** 20 / gain) != GAIN_INVERSE:
        raise ValueError("gain constant differs from round(2^20 / K)")
    return table


arctangent_table()


def polar(x, y):
    u = x >> (TRIG_FRAC_BITS - CORDIC_FRAC_BITS)
    v = y >> (TRIG_FRAC_BITS - CORDIC_FRAC_BITS)
    if u == 0 and v == 0:
        return 0, 0

    # Fold into the first octant
    a = abs(u)
    b = abs(v)
    swap = b > a
    cx, cy = (b, a) if swap else (a, b)
    z = 0

    for i in range(CORDIC_STEPS):
        if cy >= 0:
            cx, cy, z = cx + (cy >> i), cy - (cx >> i), z + ARCTANGENTS[i]
        else:
            cx, cy, z = cx - (cy >> i), cy + (cx >> i), z - ARCTANGENTS[i]

    # Unfold the angle
    t = z
    if swap:
        t = TURN // 4 - t
    if u < 0:
        t = TURN // 2 - t
    if v < 0:
        t = -t
    angle = ((t % TURN) + (1 << (ANGLE_SHIFT - 1))) >> ANGLE_SHIFT
    if angle == TURN >> ANGLE_SHIFT:
        angle = 0

    # Keep the magnitude to 1/256 count ahead of the gain multiply
    magnitude = ((cx >> (CORDIC_FRAC_BITS - 8)) * GAIN_INVERSE + (1 << 27)) >> 28
    return min(OBJECT_MAX, magnitude), angle
