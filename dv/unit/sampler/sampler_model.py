"""Sampler draw and spread check, written from the microarchitecture specification."""

MASK = (0x00400007, 0x46000001, 0x000000AF)
SALT = (0x6A09E667, 0xBB67AE85, 0x3C6EF372)
ZERO_REPLACEMENT = (0x510E527F, 0x9B05688C, 0x1F83D9AB)
SENSOR_MUL = 0x9E3779B9
WORD = 0xFFFFFFFF


def lfsr_step(state, slot):
    top = (state >> 31) & 1
    state = (state << 1) & WORD
    return state ^ MASK[slot] if top else state


def reseed(seed, sensor):
    states = []
    for slot in range(3):
        value = (seed ^ SALT[slot] ^ ((sensor * SENSOR_MUL) & WORD)) & WORD
        states.append(value if value else ZERO_REPLACEMENT[slot])
    return states


def power_mask(accepted):
    size = 1
    while size < accepted:
        size <<= 1
    return size - 1


def draw_attempts(seed, sensor, accepted, dims, budget):
    """Yield the drawn index tuple of every attempt, or None for a dropped one."""
    if accepted < dims:
        return
    states = reseed(seed, sensor)
    mask = power_mask(accepted)
    for _ in range(4 * budget):
        chosen = []
        dropped = False
        for slot in range(dims):
            found = None
            for _ in range(16):
                for _ in range(16):
                    states[slot] = lfsr_step(states[slot], slot)
                candidate = states[slot] & mask
                if candidate < accepted and candidate not in chosen:
                    found = candidate
                    break
            if found is None:
                dropped = True
                break
            chosen.append(found)
        yield None if dropped else tuple(chosen)


def spread_ok(directions, spread_cos, dims):
    limit = spread_cos << 17
    for first in range(len(directions)):
        for second in range(first + 1, len(directions)):
            a = directions[first]
            b = directions[second]
            dot = a[0] * b[0] + a[1] * b[1]
            if dims == 3:
                dot += a[2] * b[2]
            if abs(dot) > limit:
                return False
    return True


def delivered_sets(seed, sensor, accepted, dims, budget, spread_cos, compaction, entries):
    """Return the delivered sets as (ordinal, indices) in order."""
    sets = []
    for chosen in draw_attempts(seed, sensor, accepted, dims, budget):
        if chosen is None:
            continue
        directions = [entries[compaction[k]][0] for k in chosen]
        if spread_ok(directions, spread_cos, dims):
            sets.append((len(sets), chosen))
    return sets
