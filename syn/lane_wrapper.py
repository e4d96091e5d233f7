#!/usr/bin/env python3
"""Write a wrapper that builds one module with a parameter changed."""

import argparse
import re
import sys
from pathlib import Path


class SourceError(Exception):
    pass


def read_module(source, module):
    text = source.read_text()
    header = re.search(rf"^module\s+{re.escape(module)}\s*\((.*?)\);", text, re.M | re.S)
    if not header:
        raise SourceError(f"{source}: no non-ANSI header of module {module}")
    ports = [name.strip() for name in header.group(1).split(",") if name.strip()]
    if not ports or not all(re.fullmatch(r"\w+", name) for name in ports):
        raise SourceError(f"{source}: the header of {module} is not a plain list of port names")
    body = text[header.end():]
    end = re.search(r"^endmodule\b", body, re.M)
    if not end:
        raise SourceError(f"{source}: no endmodule after the header of {module}")
    return ports, body[:end.start()].splitlines()


def wrapper_lines(source, module, name, parameter, value):
    ports, body = read_module(source, module)
    includes = [line.strip() for line in body if line.strip().startswith("`include")]

    # The parameter and the localparams between it and the ports set the port widths
    start = None
    for index, line in enumerate(body):
        if re.match(rf"\s*parameter\s+integer\s+{re.escape(parameter)}\s*=", line):
            start = index
            break
    if start is None:
        raise SourceError(f"{source}: no 'parameter integer {parameter}' in {module}")
    widths = []
    declarations = {}
    for line in body[start + 1:]:
        stripped = line.strip()
        port = re.match(r"(input|output|inout)\s+wire\b.*?(\w+)\s*;$", stripped)
        if port:
            declarations[port.group(2)] = stripped
            continue
        if declarations:
            if stripped and not stripped.startswith("//"):
                break
            continue
        if stripped.startswith("localparam"):
            if not stripped.endswith(";"):
                raise SourceError(f"{source}: localparam over several lines: {stripped}")
            widths.append(stripped)
    missing = [port for port in ports if port not in declarations]
    if missing:
        raise SourceError(f"{source}: no one-line declaration of {', '.join(missing)}")

    lines = [f"// {module} with {parameter} = {value}, written by syn/lane_wrapper.py", "",
             f"module {name} ("]
    lines += [f"    {port}," for port in ports[:-1]] + [f"    {ports[-1]}", ");", ""]
    lines += [f"    {line}" for line in includes] + [""]
    lines += [f"    localparam integer {parameter} = {value};"]
    lines += [f"    {line}" for line in widths] + [""]
    lines += [f"    {declarations[port]}" for port in ports] + [""]
    lines += [f"    {module} #(", f"        .{parameter}({parameter})", "    ) u_unit ("]
    lines += [f"        .{port}({port})," for port in ports[:-1]] + [f"        .{ports[-1]}({ports[-1]})", "    );"]
    lines += ["", "endmodule", ""]
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--source", required=True, type=Path, help="Verilog file of the module")
    parser.add_argument("--module", required=True)
    parser.add_argument("--name", required=True, help="name of the wrapper module")
    parser.add_argument("--parameter", required=True, help="NAME=VALUE")
    parser.add_argument("--out", required=True, type=Path)
    args = parser.parse_args()

    match = re.fullmatch(r"(\w+)=(\d+)", args.parameter)
    if not match:
        print(f"lane wrapper: --parameter {args.parameter} is not NAME=NUMBER")
        return 2
    try:
        lines = wrapper_lines(args.source, args.module, args.name, match.group(1), match.group(2))
    except (OSError, SourceError) as error:
        print(f"lane wrapper: FAILED, {error}")
        return 2
    args.out.parent.mkdir(parents=True, exist_ok=True)
    text = "\n".join(lines)
    if not args.out.is_file() or args.out.read_text() != text:
        args.out.write_text(text)
        print(f"lane wrapper: {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
