#!/usr/bin/env python3
"""Write a copy of one source file with one mutant row planted."""

import sys
from pathlib import Path

COLUMNS = ("id", "unit", "file", "line", "class", "old", "new", "test", "status", "note")


def main():
    if len(sys.argv) != 5:
        print("usage: plant.py TABLE ID SOURCE OUT")
        return 2
    table, key, source, out = sys.argv[1:]

    # Find the row
    rows = [dict(zip(COLUMNS, line.split("\t"))) for line in Path(table).read_text().splitlines()
            if line.strip() and not line.startswith(("#", "id\t"))]
    matches = [row for row in rows if row["id"] == key]
    if len(matches) != 1:
        print(f"plant: {len(matches)} rows named {key} in {table}")
        return 1
    row = matches[0]

    # Find the drawn line, following it when later edits have moved it
    lines = Path(source).read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if not matches:
            print(f"plant: {source} no longer holds '{row['old']}'")
            return 1
        index = min(matches, key=lambda number: abs(number - index))

    # Replace the line, keeping its indent
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    Path(out).parent.mkdir(parents=True, exist_ok=True)
    Path(out).write_text("".join(lines))
    print(f"plant: {key} planted at {Path(source).name}:{index + 1} into {out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
