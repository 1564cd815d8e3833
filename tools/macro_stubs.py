#!/usr/bin/env python3
# ==============================================================================
# macro_stubs.py
# Port-only Verilog modules of Liberty macro cells
# ==============================================================================
"""Write one empty module per Liberty cell, with its pins and buses as ports.

The elaboration check reads no Liberty, so the RAM macros that the wrappers
instantiate under SYNTHESIS are declared to it by these stubs.
"""

import gzip
import re
import sys


def read(path):
    opener = gzip.open if path.endswith(".gz") else open
    with opener(path, "rt", encoding="utf-8", errors="replace") as handle:
        return handle.read()


def stubs(text):
    widths = {
        name: int(width)
        for name, width in re.findall(
            r"type\s*\(\s*(\w+)\s*\)\s*\{[^}]*?bit_width\s*:\s*(\d+)", text)
    }
    for cell in re.finditer(r"\bcell\s*\(\s*\"?(\w+)\"?\s*\)\s*\{", text):
        start = cell.end()
        following = text.find("\ncell", start)
        body = text[start: following if following > 0 else len(text)]
        ports = []
        for match in re.finditer(r"\b(pin|bus)\s*\(\s*\"?(\w+)\"?\s*\)\s*\{", body):
            kind, name = match.groups()
            after = body[match.end():]
            direction = re.search(r"direction\s*:\s*(\w+)", after)
            if direction is None:
                continue
            width = 1
            if kind == "bus":
                bus_type = re.search(r"bus_type\s*:\s*\"?(\w+)\"?", after)
                width = widths.get(bus_type.group(1), 1) if bus_type else 1
            ports.append((direction.group(1), width, name))
        yield cell.group(1), ports


def main():
    print("// Generated from Liberty by tools/macro_stubs.py")
    for path in sys.argv[1:]:
        for name, ports in stubs(read(path)):
            lines = []
            for direction, width, port in ports:
                size = f"[{width - 1}:0] " if width > 1 else ""
                lines.append(f"  {direction} wire {size}{port}")
            print(f"module {name} (")
            print(",\n".join(lines))
            print(");")
            print("endmodule")


if __name__ == "__main__":
    main()
