# Fixed-point helpers and direction cosines

import math

# Number formats
ANGLE_BITS = 16
COS_BITS = 18
VEL_BITS = 20

# CORDIC constants
CORDIC_FRACTION = 26
CORDIC_X0 = 40752055
CORDIC_ATAN = (
    33554432, 19808338, 10466182, 5312797, 2666708, 1334654, 667490, 333765,
    166885, 83443, 41722, 20861, 10430, 5215, 2608, 1304, 652, 326, 163, 81,
    41, 20,
)

# Intermediate Q2.18
TRIG_FRACTION = 18


def rnd(x, s):
    return (x + (1 << (s - 1))) >> s


def sat(x, w):
    top = (1 << (w - 1)) - 1
    bottom = -(1 << (w - 1))
    return max(bottom, min(top, x))


def mul17(a, b):
    return sat(rnd(a * b, 17), COS_BITS)


def to_signed(value, bits):
    value &= (1 << bits) - 1
    if value >> (bits - 1):
        value -= 1 << bits
    return value


def cordic(angle):
    """Cosine and sine of a 16-bit binary angle, 26 fraction bits."""
    angle &= 0xFFFF

    # Fold into -90 to +90 degrees
    quadrant = angle >> 14
    neg = quadrant in (1, 2)
    folded = (angle - 0x8000) & 0xFFFF if neg else angle

    # Rotate
    z = to_signed(folded, ANGLE_BITS) << 12
    x = CORDIC_X0
    y = 0
    for i, step in enumerate(CORDIC_ATAN):
        if z >= 0:
            x, y, z = x - (y >> i), y + (x >> i), z - step
        else:
            x, y, z = x + (y >> i), y - (x >> i), z + step

    # Unfold
    if neg:
        return -x, -y
    return x, y


def trig(angle):
    """Q2.18 cosine and sine of a 16-bit binary angle."""
    cosine, sine = cordic(angle)
    shift = CORDIC_FRACTION - TRIG_FRACTION
    return rnd(cosine, shift), rnd(sine, shift)


def sensor_direction(azimuth, elevation):
    """Q2.18 sensor-frame direction of one record."""
    ca, sa = trig(azimuth)
    ce, se = trig(elevation)
    return rnd(ce * ca, TRIG_FRACTION), rnd(ce * sa, TRIG_FRACTION), se


def mount_matrix(yaw, pitch, roll):
    """R = Rz(yaw) Ry(pitch) Rx(roll) in Q2.18 from CORDIC results of angle sums."""
    y, p, r = yaw, pitch, roll

    # One CORDIC pass per angle sum, modulo 2^16
    angles = {
        "p": p, "y+p": y + p, "y-p": y - p, "r+p": r + p, "r-p": r - p,
        "y+r": y + r, "y-r": y - r, "y+p+r": y + p + r, "y+p-r": y + p - r,
        "y-p+r": y - p + r, "y-p-r": y - p - r,
    }
    C = {}
    S = {}
    for name, angle in angles.items():
        C[name], S[name] = cordic(angle & 0xFFFF)

    # Exact sums in units of 2^-28
    sums = [
        [
            2 * C["y+p"] + 2 * C["y-p"],
            C["y+p-r"] + C["y-p+r"] - C["y+p+r"] - C["y-p-r"] - 2 * S["y+r"] - 2 * S["y-r"],
            S["y+p+r"] + S["y+p-r"] - S["y-p+r"] - S["y-p-r"] + 2 * C["y-r"] - 2 * C["y+r"],
        ],
        [
            2 * S["y+p"] + 2 * S["y-p"],
            S["y+p-r"] + S["y-p+r"] - S["y+p+r"] - S["y-p-r"] + 2 * C["y+r"] + 2 * C["y-r"],
            C["y-p+r"] + C["y-p-r"] - C["y+p+r"] - C["y+p-r"] + 2 * S["y-r"] - 2 * S["y+r"],
        ],
        [
            -4 * S["p"],
            2 * S["r+p"] + 2 * S["r-p"],
            2 * C["r+p"] + 2 * C["r-p"],
        ],
    ]
    shift = CORDIC_FRACTION + 2 - TRIG_FRACTION
    return [[rnd(value, shift) for value in row] for row in sums]


def vehicle_direction(rotation, sensor_dir):
    """Q1.17 vehicle-frame direction from a Q2.18 mount matrix and sensor direction."""
    shift = 2 * TRIG_FRACTION - (COS_BITS - 1)
    return tuple(
        sat(rnd(sum(rotation[row][col] * sensor_dir[col] for col in range(3)), shift), COS_BITS)
        for row in range(3)
    )


def cordic_float(angle):
    """float64 cosine and sine of a binary angle, for accuracy checks."""
    radians = to_signed(angle, ANGLE_BITS) * (2.0 * math.pi / 65536.0)
    return math.cos(radians), math.sin(radians)
