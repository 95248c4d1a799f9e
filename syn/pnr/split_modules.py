import argparse
import re
import sys
from pathlib import Path

# Writes each named module of a netlist with its hierarchy kept to a file of
# its own, so that one module can be proved against its RTL with the modules
# it instantiates taken as black boxes.

MODULE = re.compile(r"^module (\w+)\b.*?^endmodule\b[^\n]*\n", re.M | re.S)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", type=Path)
    parser.add_argument("folder", type=Path)
    parser.add_argument("modules", nargs="+")
    args = parser.parse_args()

    text = args.netlist.read_text()
    found = {}
    for match in MODULE.finditer(text):
        if match[1] in found:
            sys.exit(f"{args.netlist}: module {match[1]} written twice")
        found[match[1]] = match[0]
    args.folder.mkdir(parents=True, exist_ok=True)
    for name in args.modules:
        if name not in found:
            sys.exit(f"{args.netlist}: no module {name} (found {' '.join(sorted(found))})")
        (args.folder / f"{name}.v").write_text(found[name])


if __name__ == "__main__":
    main()
