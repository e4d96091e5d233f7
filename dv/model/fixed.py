# Fixed-point helpers and direction cosines

import math

# Number formats
ANGLE_BITS = 16
COS_BITS = 18
VEL_BITS = 20

# CORDIC constants
CORDIC_X0 = 1273502
CORDIC_ATAN = (
    2097152, 1238021, 654136, 332050, 166669, 83416, 41718, 20860, 10430,
    5215, 2608, 1304, 652, 326, 163, 81, 41, 20,
)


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
    """Q1.17 cosine and sine of a 16-bit binary angle."""
    angle &= 0xFFFF

    # Fold into -90 to +90 degrees
    quadrant = angle >> 14
    neg = quadrant in (1, 2)
    folded = (angle - 0x8000) & 0xFFFF if neg else angle

    # Rotate
    z = to_signed(folded, ANGLE_BITS) << 8
    x = CORDIC_X0
    y = 0
    for i, step in enumerate(CORDIC_ATAN):
        if z >= 0:
            x, y, z = x - (y >> i), y + (x >> i), z - step
        else:
            x, y, z = x + (y >> i), y - (x >> i), z + step

    # Round to Q1.17 and unfold
    c = sat(rnd(x, 4), COS_BITS)
    s = sat(rnd(y, 4), COS_BITS)
    if neg:
        c = sat(-c, COS_BITS)
        s = sat(-s, COS_BITS)
    return c, s


def sensor_direction(azimuth, elevation):
    """Sensor-frame direction of one record."""
    ca, sa = cordic(azimuth)
    ce, se = cordic(elevation)
    return mul17(ce, ca), mul17(ce, sa), se


def mount_matrix(yaw, pitch, roll):
    """R = Rz(yaw) Ry(pitch) Rx(roll) in Q1.17."""
    cy, sy = cordic(yaw)
    cp, sp = cordic(pitch)
    cr, sr = cordic(roll)
    t1 = mul17(sp, sr)
    t2 = mul17(sp, cr)
    return [
        [
            mul17(cy, cp),
            sat(mul17(cy, t1) - mul17(sy, cr), COS_BITS),
            sat(mul17(cy, t2) + mul17(sy, sr), COS_BITS),
        ],
        [
            mul17(sy, cp),
            sat(mul17(sy, t1) + mul17(cy, cr), COS_BITS),
            sat(mul17(sy, t2) - mul17(cy, sr), COS_BITS),
        ],
        [
            sat(-sp, COS_BITS),
            mul17(cp, sr),
            mul17(cp, cr),
        ],
    ]


def vehicle_direction(rotation, sensor_dir):
    """Vehicle-frame direction from a mount matrix."""
    return tuple(
        sat(rnd(sum(rotation[row][col] * sensor_dir[col] for col in range(3)), 17), COS_BITS)
        for row in range(3)
    )


def cordic_float(angle):
    """float64 cosine and sine of a binary angle, for accuracy checks."""
    radians = to_signed(angle, ANGLE_BITS) * (2.0 * math.pi / 65536.0)
    return math.cos(radians), math.sin(radians)
