# Solver floating point and LDL solve

from fractions import Fraction

MANT_BITS = 30
EXP_MAX = 511
EXP_MIN = -512
MANT_MIN = 1 << (MANT_BITS - 1)
MANT_LIMIT = 1 << MANT_BITS

ZERO = (0, 0, 0)
ONE = (0, 1 << 29, -29)
DEG2RAD = (0, 599690565, -35)
BAM = (0, 683565276, -16)


def norm(s, M, E):
    """Normalize the value (-1)^s M 2^E to the 30-bit magnitude, rounding half up."""
    if M < 0:
        raise ValueError("norm takes a magnitude")
    if M == 0:
        return ZERO
    length = M.bit_length()
    if length > MANT_BITS:
        k = length - MANT_BITS
        mant = (M + (1 << (k - 1))) >> k
        exp = E + k
        if mant == MANT_LIMIT:
            mant = MANT_MIN
            exp += 1
    else:
        mant = M << (MANT_BITS - length)
        exp = E - (MANT_BITS - length)
    if exp > EXP_MAX:
        return (1 if s else 0, MANT_LIMIT - 1, EXP_MAX)
    if exp < EXP_MIN:
        return ZERO
    return (1 if s else 0, mant, exp)


def fl(X, E):
    """The integer X times 2^E."""
    return norm(X < 0, abs(X), E)


def neg(a):
    if a[1] == 0:
        return ZERO
    return (1 - a[0], a[1], a[2])


def fmul(a, b):
    if a[1] == 0 or b[1] == 0:
        return ZERO
    return norm(a[0] ^ b[0], a[1] * b[1], a[2] + b[2])


def fadd(a, b):
    if a[1] == 0:
        return b
    if b[1] == 0:
        return a
    if a[2] >= b[2]:
        p, q = a, b
    else:
        p, q = b, a
    shift = p[2] - q[2]
    mq = 0 if shift >= MANT_BITS else q[1] >> shift
    if p[0] == q[0]:
        return norm(p[0], p[1] + mq, p[2])
    diff = p[1] - mq
    if diff > 0:
        return norm(p[0], diff, p[2])
    if diff < 0:
        return norm(q[0], -diff, p[2])
    return ZERO


def fsub(a, b):
    return fadd(a, neg(b))


def frecip(a):
    """Reciprocal of a nonzero value."""
    if a[1] == 0:
        raise ZeroDivisionError("recip of zero")
    return norm(a[0], (1 << 59) // a[1], -59 - a[2])


# names of the specification
mul = fmul
add = fadd
sub = fsub
recip = frecip


def tofix(a, F, W):
    """Signed W-bit integer in units of 2^F, rounded half up and saturated."""
    s, m, e = a
    if m == 0:
        return 0
    h = e - F
    if h >= 0:
        X = m << h
    elif h >= -MANT_BITS:
        X = (m + (1 << (-h - 1))) >> (-h)
    else:
        X = 0
    value = -X if s else X
    low = -(1 << (W - 1))
    high = (1 << (W - 1)) - 1
    return max(low, min(high, value))


# exact comparison

def exact(a):
    s, m, e = a
    value = Fraction(m) * (Fraction(2) ** e)
    return -value if s else value


def cmp(a, b):
    x, y = exact(a), exact(b)
    return (x > y) - (x < y)


def lt(a, b):
    return cmp(a, b) < 0


def le(a, b):
    return cmp(a, b) <= 0


def gt(a, b):
    return cmp(a, b) > 0


def ge(a, b):
    return cmp(a, b) >= 0


def eq(a, b):
    return cmp(a, b) == 0


def to_float(a):
    s, m, e = a
    return (-1.0 if s else 1.0) * float(m) * 2.0 ** e


def is_valid(a):
    s, m, e = a
    if m == 0:
        return a == ZERO
    return s in (0, 1) and MANT_MIN <= m < MANT_LIMIT and EXP_MIN <= e <= EXP_MAX


# 41-bit transport

def pack(a):
    s, m, e = a
    return (s << 40) | ((e & 0x3FF) << 30) | m


def unpack(word):
    m = word & (MANT_LIMIT - 1)
    e = (word >> 30) & 0x3FF
    if e & 0x200:
        e -= 0x400
    s = (word >> 40) & 1
    return (s, m, e)


# LDL solve

def upper_index(j, k):
    """Position of entry (j, k) of a 5x5 upper triangle in row order."""
    if j > k:
        j, k = k, j
    return j * 5 - j * (j - 1) // 2 + (k - j)


def ldl_solve(n, matrix15, rhs5, fallback5, held_mask, want_inverse, relative=True, floor=ZERO):
    """Solve A x = b as the LDL engine does.

    matrix15 is the upper triangle of a 5x5 in row order, rhs5 and fallback5
    hold five values, held_mask bit k holds state k at its fallback. Returns
    (x5, failed_mask, inverse15). States at or above n read as zero, and the
    inverse is all zero unless requested. With relative False the pivot test
    leaves out the test against A[k][k] 2^-10 (the engine's ldl_rel_off). A
    pivot below floor, the solve's non-negative TF (ldl_floor), fails too.
    """
    def A(j, k):
        return matrix15[upper_index(j, k)]

    held0 = [k for k in range(n) if (held_mask >> k) & 1]
    active = []
    failed = []
    W = {}
    L = {}
    D = {}
    R = {}

    # factor
    for k in range(n):
        if k in held0:
            continue
        for j in active:
            c = A(j, k)
            for i in active:
                if i >= j:
                    break
                c = fsub(c, fmul(W[(k, i)], L[(j, i)]))
            W[(k, j)] = c
            L[(k, j)] = fmul(c, R[j])
        d = A(k, k)
        for j in active:
            d = fsub(d, fmul(W[(k, j)], L[(k, j)]))
        diag = A(k, k)
        limit = (diag[0], diag[1], diag[2] - 10) if diag[1] else ZERO
        if d[0] == 1 or d[1] == 0 or relative and lt(d, limit) or lt(d, floor):
            failed.append(k)
        else:
            D[k] = d
            R[k] = frecip(d)
            active.append(k)

    held = sorted(held0 + failed)

    def substitute(rhs):
        Z = {}
        for k in active:
            z = rhs[k]
            for j in active:
                if j >= k:
                    break
                z = fsub(z, fmul(L[(k, j)], Z[j]))
            Z[k] = z
        Y = {k: fmul(Z[k], R[k]) for k in active}
        X = {}
        for k in reversed(active):
            x = Y[k]
            for j in active:
                if j > k:
                    x = fsub(x, fmul(L[(j, k)], X[j]))
            X[k] = x
        return X

    # held right-hand side
    reduced = {}
    for k in active:
        c = rhs5[k]
        for h in held:
            c = fsub(c, fmul(A(k, h), fallback5[h]))
        reduced[k] = c

    X = substitute(reduced)
    x5 = [ZERO] * 5
    for k in range(n):
        x5[k] = X[k] if k in X else fallback5[k]

    inverse15 = [ZERO] * 15
    if want_inverse:
        for c in active:
            unit = {k: (ONE if k == c else ZERO) for k in active}
            column = substitute(unit)
            for i in active:
                if i <= c:
                    inverse15[upper_index(i, c)] = column[i]

    failed_mask = 0
    for k in failed:
        failed_mask |= 1 << k
    return x5, failed_mask, inverse15
