#!/usr/bin/env python3
"""Write a copy of one source file with an include of proof properties before its last endmodule."""

import sys
from pathlib import Path


def main():
    if len(sys.argv) != 4:
        print("usage: add_props.py SOURCE INCLUDE OUT")
        return 2
    source, include, out = sys.argv[1:]
    text = Path(source).read_text()
    place = text.rfind("endmodule")
    if place < 0:
        print(f"add_props: {source} has no endmodule")
        return 1
    Path(out).parent.mkdir(parents=True, exist_ok=True)
    Path(out).write_text(text[:place] + f'`include "{include}"\n\n' + text[place:])
    print(f"add_props: {Path(include).name} included in {out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
