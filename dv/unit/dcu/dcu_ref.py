"""Direction-cosine arithmetic written from the microarchitecture specification."""

ATAN = [33554432, 19808338, 10466182, 5312797, 2666708, 1334654, 667490, 333765,
        166885, 83443, 41722, 20861, 10430, 5215, 2608, 1304, 652, 326, 163, 81,
        41, 20]
X_START = 40752055
ITERATIONS = 22
COS_W = 18


def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def sat(value, width):
    low = -(1 << (width - 1))
    high = (1 << (width - 1)) - 1
    return max(low, min(high, value))


def signed16(angle):
    angle &= 0xFFFF
    return angle - 0x10000 if angle & 0x8000 else angle


def cordic(angle):
    """Return C and S of a 16-bit binary angle with 26 fraction bits."""
    angle &= 0xFFFF
    quadrant = angle >> 14
    neg = quadrant in (1, 2)
    folded = (angle - 0x8000) & 0xFFFF if neg else angle
    z = signed16(folded) * 4096
    x = X_START
    y = 0
    for i in range(ITERATIONS):
        if z >= 0:
            x, y, z = x - (y >> i), y + (x >> i), z - ATAN[i]
        else:
            x, y, z = x + (y >> i), y - (x >> i), z + ATAN[i]
    if neg:
        x, y = -x, -y
    return x, y


def trig(angle):
    """Return the Q2.18 pair c, s."""
    c, s = cordic(angle)
    return rnd(c, 8), rnd(s, 8)


def sensor_direction(azimuth, elevation):
    ca, sa = trig(azimuth)
    ce, se = trig(elevation)
    return rnd(ce * ca, 18), rnd(ce * sa, 18), se


# Mount-matrix sums as (weight, function, yaw sign, pitch sign, roll sign)
MOUNT_TERMS = [
    [[(2, "C", 1, 1, 0), (2, "C", 1, -1, 0)],
     [(1, "C", 1, 1, -1), (1, "C", 1, -1, 1), (-1, "C", 1, 1, 1), (-1, "C", 1, -1, -1),
      (-2, "S", 1, 0, 1), (-2, "S", 1, 0, -1)],
     [(1, "S", 1, 1, 1), (1, "S", 1, 1, -1), (-1, "S", 1, -1, 1), (-1, "S", 1, -1, -1),
      (2, "C", 1, 0, -1), (-2, "C", 1, 0, 1)]],
    [[(2, "S", 1, 1, 0), (2, "S", 1, -1, 0)],
     [(1, "S", 1, 1, -1), (1, "S", 1, -1, 1), (-1, "S", 1, 1, 1), (-1, "S", 1, -1, -1),
      (2, "C", 1, 0, 1), (2, "C", 1, 0, -1)],
     [(1, "C", 1, -1, 1), (1, "C", 1, -1, -1), (-1, "C", 1, 1, 1), (-1, "C", 1, 1, -1),
      (2, "S", 1, 0, -1), (-2, "S", 1, 0, 1)]],
    [[(-4, "S", 0, 1, 0)],
     [(2, "S", 0, 1, 1), (2, "S", 0, -1, 1)],
     [(2, "C", 0, 1, 1), (2, "C", 0, -1, 1)]],
]


def mount_matrix(yaw, pitch, roll):
    """Return R = Rz(yaw) Ry(pitch) Rx(roll) in Q2.18."""
    matrix = []
    for row_terms in MOUNT_TERMS:
        row = []
        for terms in row_terms:
            total = 0
            for weight, function, ys, ps, rs in terms:
                c, s = cordic(ys * yaw + ps * pitch + rs * roll)
                total += weight * (c if function == "C" else s)
            row.append(rnd(total, 10))
        matrix.append(row)
    return matrix


def vehicle_direction(matrix, azimuth, elevation):
    u_sensor = sensor_direction(azimuth, elevation)
    return [sat(rnd(sum(row[j] * u_sensor[j] for j in range(3)), 19), COS_W) for row in matrix]
