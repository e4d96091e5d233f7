#!/usr/bin/env python3
"""Write lists and expected ingest results from the specification's gate and span rules."""

import argparse
import random
from pathlib import Path

BINS = 64
FAIL_NONE, FAIL_DESCRIPTOR, FAIL_READ = 0, 1, 2


def parse_plusargs(items):
    values = {}
    for item in items:
        if not item.startswith("+"):
            raise SystemExit(f"ingest_prep: '{item}' is not a plusarg")
        key, _, value = item[1:].partition("=")
        values[key] = value
    return values


def signed16(value):
    return value - 0x10000 if value & 0x8000 else value


def gate(record, config):
    """Return the failing gate (0 invalid, 1 range, 2 SNR, 3 elevation) or None."""
    rng, _, el, _, snr, flags = record
    if flags & 1:
        return 0
    if rng < config["range_min"] or rng > config["range_max"]:
        return 1
    if snr < config["snr_min"]:
        return 2
    if abs(signed16(el)) > config["elev_max"]:
        return 3
    return None


def weight(snr, snr_min):
    return min(255, 1 + ((snr - snr_min) >> 8))


def angle_bin(angle, grid):
    """Bin on grid 0, or on grid 1 shifted by half a bin."""
    return ((angle + 0x8000 + 0x200 * grid) & 0xFFFF) >> 10


def grid_span(angles, grid):
    count = len(angles)
    if count == 0:
        return 0
    hist = [0] * BINS
    for angle in angles:
        hist[angle_bin(angle, grid)] += 1
    trim = count // 32
    total = 0
    lo = None
    for b in range(BINS):
        total += hist[b]
        if total > trim:
            lo = b
            break
    total = 0
    hi = None
    for b in range(BINS - 1, -1, -1):
        total += hist[b]
        if total > trim:
            hi = b
            break
    return 0 if hi < lo else hi - lo


def span(angles):
    return min(grid_span(angles, 0), grid_span(angles, 1))


def make_record(rng, config):
    centre_az = config["az_centre"]
    az = (centre_az + rng.randrange(-config["az_width"], config["az_width"] + 1)) & 0xFFFF
    if rng.random() < 0.03 and not config["clean"]:
        az = rng.randrange(65536)
    el_choice = 1.0 if config["clean"] else rng.random()
    if el_choice < 0.1:
        el = rng.choice([0x8000, 0x7FFF, config["elev_max"] & 0xFFFF, (-config["elev_max"]) & 0xFFFF,
                         (config["elev_max"] + 1) & 0xFFFF, (-config["elev_max"] - 1) & 0xFFFF])
    elif el_choice < 0.2:
        el = rng.randrange(65536)
    else:
        el = rng.randrange(-config["el_width"], config["el_width"] + 1) & 0xFFFF
    rng_value = rng.choice([rng.randrange(65536), config["range_min"], config["range_max"],
                            max(0, config["range_min"] - 1), min(65535, config["range_max"] + 1),
                            rng.randrange(config["range_min"], config["range_max"] + 1)])
    snr = rng.choice([rng.randrange(65536), config["snr_min"], max(0, config["snr_min"] - 1), 65535,
                      rng.randrange(config["snr_min"], 65536)])
    flags = rng.randrange(65536) if rng.random() < 0.3 else rng.randrange(65536) & 0xFFFE
    doppler = rng.randrange(65536)
    return (rng_value, az, el, doppler, snr, flags)


def pack(record, rng):
    rng_value, az, el, doppler, snr, flags = record
    word = rng_value | (az << 16) | (el << 32) | (doppler << 48) | (snr << 64) | (flags << 80)
    return word | (rng.getrandbits(32) << 96)


def write_list(handle, sensor, count, fail, read_error, label, relabel, records, config):
    """Write one list, its records and its expected results; return the drops by gate."""
    drops = [0, 0, 0, 0]
    handle.write(f"1 {sensor} {count} {fail} {read_error} {len(records)} {label:010x} {relabel}\n")
    accepted = []
    for index, (record, word) in enumerate(records):
        failed_gate = gate(record, config)
        if failed_gate is None:
            accepted.append((index, record))
            handle.write(f"2 {word:032x} {index} 1 {weight(record[4], config['snr_min'])} {record[0]}\n")
        else:
            drops[failed_gate] += 1
            handle.write(f"2 {word:032x} {index} 0 0 {record[0]}\n")
    for word in range((len(accepted) + 1) // 2):
        even = accepted[2 * word][0]
        odd = accepted[2 * word + 1][0] if 2 * word + 1 < len(accepted) else 0
        handle.write(f"3 {word} {(odd << 12) | even:010x}\n")
    if fail != FAIL_NONE:
        result_fail = fail
    elif read_error:
        result_fail = FAIL_READ
    else:
        result_fail = FAIL_NONE
    az_span = span([record[1] for _, record in accepted])
    el_span = span([record[2] for _, record in accepted])
    handle.write(f"4 {len(accepted)} {result_fail} {az_span} {el_span}\n")
    return drops


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    options, rest = parser.parse_known_args()
    plusargs = parse_plusargs(rest)
    seed = int(plusargs.get("seed", "1"))
    rng = random.Random(seed)

    config = {
        "range_min": rng.randrange(0, 2000),
        "range_max": rng.randrange(30000, 65536),
        "snr_min": rng.choice([0, 255, rng.randrange(0, 4000)]),
        "elev_max": rng.choice([0x4000, 0x0800, 0x1000, 0x7FFF]),
    }
    sizes = [4096, 0, 1, 33, rng.randrange(2, 600), rng.randrange(600, 3000)]
    drops = [0, 0, 0, 0]
    out = Path(options.out)
    out.mkdir(parents=True, exist_ok=True)
    lists = []
    # Line codes: 0 configuration, 1 list, 2 record, 3 compaction word, 4 list results, 5 drop counts
    with open(out / "ingest.txt", "w") as handle:
        handle.write(f"0 {config['range_min']} {config['range_max']} {config['snr_min']} {config['elev_max']}\n")
        for sensor, count in enumerate(sizes):
            config["az_centre"] = rng.randrange(65536)
            config["az_width"] = rng.choice([300, 4000, 20000, 32768])
            config["el_width"] = rng.choice([100, 1500, 6000])
            config["clean"] = False
            # Narrow lists about a bin edge of one grid, with no strays
            if sensor in (0, 3):
                config["az_centre"] = (rng.randrange(64) * 0x400 + rng.choice([0, 0x200])) & 0xFFFF
                config["az_width"] = rng.choice([200, 511, 700])
                config["el_width"] = rng.choice([100, 255, 600])
                config["clean"] = True
            fail = FAIL_NONE
            delivered = count
            read_error = 0
            if sensor == 2:
                fail = FAIL_DESCRIPTOR
                delivered = 0
            elif sensor == 4:
                read_error = 1
                delivered = rng.randrange(0, count)
            label = rng.getrandbits(36) << 4
            records = []
            for index in range(delivered):
                record = make_record(rng, config)
                records.append((record, pack(record, rng)))
            counted = write_list(handle, sensor, count, fail, read_error, label, 0, records, config)
            drops = [total + more for total, more in zip(drops, counted)]
            lists.append((sensor, count, fail, label, records))

        # Read three lists again as relabel loads after the vote: whole, cut by a read error in
        # the second read only, and whole. They give the same results and count no drop.
        for sensor, cut in ((3, False), (5, True), (0, False)):
            _, count, fail, label, records = lists[sensor]
            delivered = rng.randrange(0, len(records)) if cut else len(records)
            write_list(handle, sensor, count, fail, int(cut), label, 1, records[:delivered], config)
        handle.write(f"5 {drops[0]} {drops[1]} {drops[2]} {drops[3]}\n")
    print(f"ingest_prep: seed {seed}, lists {sizes} and relabel loads of 3, 5 and 0, drops {drops}")


if __name__ == "__main__":
    main()
