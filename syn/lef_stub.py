#!/usr/bin/env python3
"""LEF abstract of a synthesized unit, ports only, so that OpenROAD can link it as a black box."""
import re
import sys

PORT = re.compile(r"^\s*(input|output)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s+)?([\w$]+)\s*;")


def ports(netlist, module):
    found = []
    inside = False
    with open(netlist) as text:
        for line in text:
            if re.match(rf"^module\s+\\?{re.escape(module)}\b", line):
                inside = True
            elif inside and line.startswith("endmodule"):
                return found
            elif inside and (match := PORT.match(line)):
                direction, msb, lsb, name = match.groups()
                if msb is None:
                    found.append((direction, name))
                else:
                    step = 1 if int(lsb) <= int(msb) else -1
                    for bit in range(int(lsb), int(msb) + step, step):
                        found.append((direction, f"{name}[{bit}]"))
    sys.exit(f"{netlist}: module {module} not found")


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: lef_stub.py netlist module lef")
    netlist, module, lef = sys.argv[1:]
    pins = ports(netlist, module)
    if not pins:
        sys.exit(f"{netlist}: module {module} has no ports")
    pitch = 0.1
    height = round(pitch * (len(pins) + 1), 3)
    with open(lef, "w") as out:
        out.write(f"VERSION 5.8 ;\nBUSBITCHARS \"[]\" ;\nDIVIDERCHAR \"/\" ;\n\nMACRO {module}\n"
                  f"  CLASS BLOCK ;\n  ORIGIN 0 0 ;\n  SIZE 10 BY {height} ;\n")
        for index, (direction, name) in enumerate(pins):
            low = round(pitch * index + 0.02, 3)
            out.write(f"  PIN {name}\n    DIRECTION {direction.upper()} ;\n    USE SIGNAL ;\n"
                      f"    PORT\n      LAYER M4 ;\n        RECT 0 {low} 0.05 {low + 0.02:.3f} ;\n"
                      f"    END\n  END {name}\n")
        out.write(f"END {module}\n\nEND LIBRARY\n")


if __name__ == "__main__":
    main()
