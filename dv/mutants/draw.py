#!/usr/bin/env python3
"""Mutant draw for one RTL unit."""

import argparse
import hashlib
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test", "status", "note"]
HEADER = (
    "# Mutant table. Each row is a deliberate one-line fault for testing the testbench.\n"
    "# A row is planted only in a copy of the tree (build/mutants/ID/), never in the product RTL.\n"
    "# Rows are only added. A row leaves only if its mutant does not build or its line is gone.\n"
    "# Status no-build keeps a row whose mutant does not elaborate in synthesis, with the reason as its note.\n"
    "# Such a row is neither killed nor survived, and the runner never simulates it.\n"
)

CONTROL = re.compile(r"\b(if|else|case|casez|casex|state|valid|ready|enable|start|done|busy|_en|_vld|_rdy)\b"
                     r"|\w*(valid|ready|state|_en|enable)\w*")
SKIP = re.compile(r"^\s*(//|`|module\b|endmodule\b|input\b|output\b|inout\b|parameter\b|localparam\b|"
                  r"wire\b|reg\b|integer\b|genvar\b|begin\b|end\b|endcase\b|endgenerate\b|generate\b|"
                  r"default\s*:\s*;|\)|\(|$)")
RESET_EDGE = re.compile(r"\bnegedge\s+(\w+)")
RESET_TEST = re.compile(r"^\s*if\s*\(\s*!\s*(\w+)\s*\)\s*(begin)?\s*$")


# Fault operators in a fixed order
def op_eq_to_ne(text):
    return text.replace("==", "!=", 1) if "==" in text and "===" not in text else None


def op_ne_to_eq(text):
    return text.replace("!=", "==", 1) if "!=" in text and "!==" not in text else None


def op_lt_to_le(text):
    match = re.search(r"(?<![<=])<(?![<=])", text)
    return text[:match.start()] + "<=" + text[match.end():] if match else None


def op_gt_to_ge(text):
    match = re.search(r"(?<![>=-])>(?![>=])", text)
    return text[:match.start()] + ">=" + text[match.end():] if match else None


def op_plus_to_minus(text):
    match = re.search(r"(?<=\s)\+(?=\s)", text)
    return text[:match.start()] + "-" + text[match.end():] if match else None


def op_minus_to_plus(text):
    match = re.search(r"(?<=\s)-(?=\s)", text)
    return text[:match.start()] + "+" + text[match.end():] if match else None


def op_and_to_or(text):
    if "&&" in text:
        return text.replace("&&", "||", 1)
    match = re.search(r"(?<=\s)&(?=\s)", text)
    return text[:match.start()] + "|" + text[match.end():] if match else None


def op_or_to_and(text):
    if "||" in text:
        return text.replace("||", "&&", 1)
    match = re.search(r"(?<=\s)\|(?=\s)", text)
    return text[:match.start()] + "&" + text[match.end():] if match else None


def op_flip_constant(text):
    match = re.search(r"(\d+)'([bdh])([0-9a-fA-F_]+)", text)
    if not match:
        return None
    width, base, digits = int(match.group(1)), match.group(2), match.group(3).replace("_", "")
    value = int(digits, {"b": 2, "d": 10, "h": 16}[base]) ^ 1
    value &= (1 << width) - 1
    literal = {"b": f"{width}'b{value:0{width}b}", "d": f"{width}'d{value}", "h": f"{width}'h{value:x}"}[base]
    return text[:match.start()] + literal + text[match.end():]


def op_invert_if(text):
    match = re.search(r"\bif\s*\((.*)\)\s*(begin)?\s*$", text)
    if not match:
        return None
    return text[:match.start(1)] + "!(" + match.group(1) + ")" + text[match.end(1):]


def op_drop_term(text):
    match = re.search(r"\s[+|&^]\s+[\w']+(\[[^\]]*\])?(?=[\s;)])", text)
    return text[:match.start()] + text[match.end():] if match else None


OPERATORS = [
    op_eq_to_ne, op_ne_to_eq, op_lt_to_le, op_gt_to_ge, op_plus_to_minus, op_minus_to_plus,
    op_and_to_or, op_or_to_and, op_flip_constant, op_invert_if, op_drop_term,
]


def read_table(path):
    rows = []
    if path.exists():
        for line in path.read_text().splitlines():
            if line.startswith("#") or not line.strip() or line.startswith("id\t"):
                continue
            row = dict.fromkeys(COLUMNS, "")
            row.update(zip(COLUMNS, line.split("\t")))
            rows.append(row)
    return rows


def write_rows(path, rows):
    if not path.exists() or not path.read_text().strip():
        path.write_text(HEADER + "\t".join(COLUMNS) + "\n")
    with open(path, "a") as table:
        for row in rows:
            table.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")


def random_source(unit):
    """Write a fixed byte stream for shuf, derived from the unit name alone."""
    path = ROOT / "build" / "mutants" / f"random-{unit}.bin"
    path.parent.mkdir(parents=True, exist_ok=True)
    block = hashlib.sha256(f"hem-mutants:{unit}".encode()).digest()
    data = bytearray()
    while len(data) < 1 << 16:
        block = hashlib.sha256(block).digest()
        data += block
    path.write_bytes(bytes(data))
    return path


def candidates(files, taken):
    result = {"control": [], "data": []}
    for path in files:
        text = path.read_text()
        resets = set(RESET_EDGE.findall(text))
        for number, line in enumerate(text.splitlines(), 1):
            code = line.split("//", 1)[0].rstrip()
            if SKIP.match(code) or f"{path.relative_to(ROOT)}:{number}" in taken:
                continue
            # Leave out the test of an asynchronous reset, because its inversion never builds
            reset_test = RESET_TEST.match(code)
            if reset_test and reset_test.group(1) in resets:
                continue
            if not any(operator(code) for operator in OPERATORS):
                continue
            kind = "control" if CONTROL.search(code) else "data"
            result[kind].append(f"{path.relative_to(ROOT)}:{number}")
    return result


def shuffle_pick(items, count, source):
    if count <= 0 or not items:
        return []
    output = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(items) + "\n", capture_output=True, text=True, check=True,
    ).stdout
    return output.split()


def main():
    parser = argparse.ArgumentParser(description="Draw one-line RTL faults for a unit into the mutant table.")
    parser.add_argument("--unit", required=True, help="unit name, such as hem_sampler")
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--test", required=True, help="the test that should catch the faults")
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--first", type=int, default=1,
                        help="lowest row number to give, which keeps apart the draws of parallel branches")
    options = parser.parse_args()

    files = sorted({ROOT / "rtl" / f"{options.unit}.v", *(ROOT / "rtl").glob(f"{options.unit}_*.v")})
    files = [path for path in files if path.is_file()]
    if not files:
        print(f"draw: no RTL for {options.unit}")
        return 1

    rows = read_table(options.table)
    taken = {f"{row['file']}:{row['line']}" for row in rows}
    pool = candidates(files, taken)
    source = random_source(options.unit)
    control_count = (options.count + 1) // 2
    picked = [("control", item) for item in shuffle_pick(pool["control"], control_count, source)]
    picked += [("data", item) for item in shuffle_pick(pool["data"], options.count - len(picked), source)]
    if len(picked) < options.count:
        print(f"draw: only {len(picked)} lines available for {options.count} faults")
        return 1

    # Apply one operator from the fixed list to each line
    next_id = 1 + max((int(row["id"][1:]) for row in rows if row["id"][1:].isdigit()), default=0)
    next_id = max(next_id, options.first)
    new_rows = []
    for kind, item in picked:
        file_name, number = item.rsplit(":", 1)
        text = (ROOT / file_name).read_text().splitlines()[int(number) - 1]
        code, _, comment = text.partition("//")
        usable = [operator for operator in OPERATORS if operator(code.rstrip())]
        choice = usable[int(hashlib.sha1(item.encode()).hexdigest(), 16) % len(usable)]
        new_text = choice(code.rstrip()) + (code[len(code.rstrip()):] + "//" + comment if comment else "")
        new_rows.append({
            "id": f"M{next_id:03d}", "unit": options.unit, "file": file_name, "line": number, "class": kind,
            "old": text.strip(), "new": new_text.strip(), "test": options.test, "status": "drawn", "note": "",
        })
        print(f"draw: M{next_id:03d} {kind:7} {item} {choice.__name__[3:]}")
        next_id += 1
    write_rows(options.table, new_rows)
    print(f"draw: {len(new_rows)} rows added to {options.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
