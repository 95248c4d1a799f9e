import argparse
import re
import sys
from pathlib import Path

SYNC_CELL = "DFFASRHQNx1_ASAP7_75t_R"
INVERTER = "INVx1_ASAP7_75t_R"
PINS = ("CLK", "D", "QN", "RESETN", "SETN")

# An ASAP7 flip-flop stores the complement of D, and synthesis resets a
# register to 0 through RESETN, the preset of that complement. The copy written
# here lets each named register store its true value instead: D and QN get an
# inverter each, and RESETN and SETN trade places. The copy has the same
# ports and function as the routed netlist and is only used to prove it.


def instance_pattern(register):
    return re.compile(
        r"(?P<cell>\S+) \\?" + re.escape(register) + r"\$\S* +\((?P<pins>[^;]*)\);"
    )


def rewrite(text, register, index):
    matches = [
        match for match in instance_pattern(register).finditer(text) if match["cell"].startswith("DFF")
    ]
    if len(matches) != 1:
        sys.exit(f"{register}: {len(matches)} flip-flops in the netlist, expected 1")
    match = matches[0]
    if match["cell"] != SYNC_CELL:
        sys.exit(f"{register}: cell {match['cell']}, expected {SYNC_CELL}")
    pins = dict(re.findall(r"\.(\w+)\(([^()]*)\)", match["pins"]))
    if sorted(pins) != sorted(PINS):
        sys.exit(f"{register}: pins {' '.join(sorted(pins))}, expected {' '.join(sorted(PINS))}")

    stored = f"sync_true_{index}"
    data = f"sync_data_{index}"
    head = match[0][: match.start("pins") - match.start()]
    instance = (
        f"wire {stored};\n wire {data};\n {head}.CLK({pins['CLK']}),\n"
        f"    .D({data}),\n    .QN({stored}),\n    .RESETN({pins['SETN']}),\n    .SETN({pins['RESETN']}));"
    )
    cells = [
        f" {INVERTER} sync_data_inv_{index} (.A({pins['D']}), .Y({data}));",
        f" {INVERTER} sync_out_inv_{index} (.A({stored}), .Y({pins['QN']}));",
    ]
    return text[: match.start()] + instance + text[match.end() :], cells


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist", type=Path)
    parser.add_argument("output", type=Path)
    parser.add_argument("registers", nargs="+")
    args = parser.parse_args()

    text = args.netlist.read_text()
    if text.count("endmodule") != 1:
        sys.exit(f"{args.netlist}: expected one module")

    added = []
    for index, register in enumerate(args.registers):
        text, cells = rewrite(text, register, index)
        added += cells

    end = text.rindex("endmodule")
    args.output.write_text(text[:end] + "\n".join(added) + "\n" + text[end:])


if __name__ == "__main__":
    main()
