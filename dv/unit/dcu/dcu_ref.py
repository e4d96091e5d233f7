"""Direction-cosine arithmetic written from the microarchitecture specification."""

ATAN = [2097152, 1238021, 654136, 332050, 166669, 83416, 41718, 20860, 10430,
        5215, 2608, 1304, 652, 326, 163, 81, 41, 20]
X_START = 1273502
COS_W = 18


def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def sat(value, width):
    low = -(1 << (width - 1))
    high = (1 << (width - 1)) - 1
    return max(low, min(high, value))


def mul17(a, b):
    return sat(rnd(a * b, 17), COS_W)


def signed16(angle):
    angle &= 0xFFFF
    return angle - 0x10000 if angle & 0x8000 else angle


def cordic(angle):
    """Return the Q1.17 cosine and sine of a 16-bit binary angle."""
    angle &= 0xFFFF
    quadrant = angle >> 14
    neg = quadrant in (1, 2)
    folded = (angle - 0x8000) & 0xFFFF if neg else angle
    z = signed16(folded) * 256
    x = X_START
    y = 0
    for i in range(18):
        if z >= 0:
            x, y, z = x - (y >> i), y + (x >> i), z - ATAN[i]
        else:
            x, y, z = x + (y >> i), y - (x >> i), z + ATAN[i]
    c = sat(rnd(x, 4), COS_W)
    s = sat(rnd(y, 4), COS_W)
    if neg:
        c = sat(-c, COS_W)
        s = sat(-s, COS_W)
    return c, s


def sensor_direction(azimuth, elevation):
    ca, sa = cordic(azimuth)
    ce, se = cordic(elevation)
    return mul17(ce, ca), mul17(ce, sa), se


def mount_matrix(yaw, pitch, roll):
    cy, sy = cordic(yaw)
    cp, sp = cordic(pitch)
    cr, sr = cordic(roll)
    t1 = mul17(sp, sr)
    t2 = mul17(sp, cr)
    return [
        [mul17(cy, cp),
         sat(mul17(cy, t1) - mul17(sy, cr), COS_W),
         sat(mul17(cy, t2) + mul17(sy, sr), COS_W)],
        [mul17(sy, cp),
         sat(mul17(sy, t1) + mul17(cy, cr), COS_W),
         sat(mul17(sy, t2) - mul17(cy, sr), COS_W)],
        [sat(-sp, COS_W), mul17(cp, sr), mul17(cp, cr)],
    ]


def vehicle_direction(matrix, azimuth, elevation):
    u_sensor = sensor_direction(azimuth, elevation)
    return [sat(rnd(sum(row[j] * u_sensor[j] for j in range(3)), 17), COS_W) for row in matrix]
