import argparse
import re
import sys
from pathlib import Path

MACRO_PREFIXES = ("fakeram", "fakeregfile")
FLOP_PREFIXES = ("DFF", "ASYNC_DFF")
WORST_PATHS = 8


class ReportError(Exception):
    pass


def read_lines(folder, name):
    path = folder / name
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    lines = [line.rstrip("\n") for line in path.read_text().splitlines()]
    body = [line for line in lines if line.strip() and not line.startswith("#")]
    if not body:
        raise ReportError(f"{path}: empty")
    return path, body


def to_number(path, text, kind=float):
    try:
        return kind(text)
    except ValueError:
        raise ReportError(f"{path}: cannot read '{text}' as a number") from None


# SUMMARY FIGURES
def read_results(folder):
    path, lines = read_lines(folder, "results.rpt")
    figures = {}
    for line in lines:
        match = re.fullmatch(r"(cells|registers|area|worst slack)\s+(\S+)", line.strip())
        if match:
            kind = int if match[1] in ("cells", "registers") else float
            figures[match[1]] = to_number(path, match[2], kind)
    for key in ("cells", "registers", "area", "worst slack"):
        if key not in figures:
            raise ReportError(f"{path}: no '{key}' line")
    return figures


# CELL USAGE
def read_cells(folder):
    path, lines = read_lines(folder, "cells.rpt")
    usage = {}
    total = None
    for line in lines:
        match = re.fullmatch(r"\s*(\d+)\s+([\d.]+)\s+(\S+)", line)
        if not match:
            continue
        if match[3] == "cells":
            total = int(match[1])
        else:
            usage[match[3]] = usage.get(match[3], 0) + int(match[1])
    if total is None:
        raise ReportError(f"{path}: no total of cells")
    if sum(usage.values()) != total:
        raise ReportError(f"{path}: cell counts add up to {sum(usage.values())}, not {total}")
    return total, usage


# MACRO INSTANCES
def read_macros(folder):
    path = folder / "macros.rpt"
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    by_ram = {}
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) != 2:
            raise ReportError(f"{path}: cannot read '{line}'")
        instance, cell = fields
        ram = re.sub(r"\.g_macros\..*$", "", instance)
        ram = re.sub(r"\[\d+\]", "[*]", ram)
        by_ram[(ram, cell)] = by_ram.get((ram, cell), 0) + 1
    return by_ram


# PATHS
def read_estimate(folder):
    path, lines = read_lines(folder, "estimate.rpt")
    paths = []
    module = None
    unused = None
    for line in lines:
        match = re.match(r"Module (\S+):", line)
        if match:
            module = match[1]
            # Slacks count against the aimed share of the period, so the unused rest is
            # added back to give the slack against the clock.
            match = re.search(r"the aim leaves (\S+) unused", line)
            if not match:
                raise ReportError(f"{path}: cannot read '{line}'")
            unused = to_number(path, match[1])
            continue
        if not line.startswith("Path from "):
            continue
        match = re.fullmatch(r"Path from (\S+) to (\S+): .*slack (\S+)", line)
        if not match or module is None:
            raise ReportError(f"{path}: cannot read '{line}'")
        paths.append((to_number(path, match[3]) + unused, module, match[1], match[2]))
    if not paths:
        raise ReportError(f"{path}: no paths")
    return sorted(paths)


def read_endpoints(folder):
    path, lines = read_lines(folder, "endpoints.rpt")
    endpoints = []
    for line in lines:
        match = re.fullmatch(r"Endpoint (\S+), slack (\S+), from (\S+)", line)
        if not match:
            raise ReportError(f"{path}: cannot read '{line}'")
        endpoints.append((to_number(path, match[2]), match[3], match[1]))
    return sorted(endpoints)


def pin_owner(pin):
    cell = pin.split("/")[0]
    if "." not in cell:
        return "(port)"
    owner = re.sub(r"\.g_macros\..*$", "", cell.rsplit(".", 1)[0])
    return re.sub(r"\[\d+\]", "[*]", owner)


def short_pin(pin):
    return re.sub(r"\$\S*?/", "/", pin)


# TABLE
def build_table(folder, config):
    results = read_results(folder)
    total, usage = read_cells(folder)
    estimate = read_estimate(folder)
    endpoints = read_endpoints(folder)
    macro_instances = read_macros(folder)

    if total != results["cells"]:
        raise ReportError(f"cell usage gives {total} cells, the results {results['cells']}")
    flops = sum(count for cell, count in usage.items() if cell.startswith(FLOP_PREFIXES))
    if flops != results["registers"]:
        raise ReportError(f"cell usage gives {flops} flops, the results {results['registers']}")
    macros = {cell: count for cell, count in usage.items() if cell.startswith(MACRO_PREFIXES)}
    if sum(macro_instances.values()) != sum(macros.values()):
        raise ReportError(f"{sum(macro_instances.values())} macro instances, "
                          f"but {sum(macros.values())} macros in the cell usage")
    if endpoints and abs(endpoints[0][0] - results["worst slack"]) > 0.01:
        raise ReportError("the worst endpoint and the results disagree on the worst slack")

    rows = [
        ("Build", config),
        ("Cells", f"{total}"),
        ("Flops", f"{flops}"),
        ("Cell area (um2)", f"{results['area']:.0f}"),
    ]
    for cell in sorted(macros):
        rows.append((f"Macros {cell}", f"{macros[cell]}"))
    rows.append(("Macros in all", f"{sum(macros.values())}"))
    rows.append(("Worst setup slack, layout estimate (ps)", f"{estimate[0][0]:.1f}"))
    rows.append(("Worst setup slack, unbuffered, ideal clock (ps)", f"{results['worst slack']:.1f}"))

    width = max(len(name) for name, _ in rows)
    out = [f"{name:<{width}}  {value}" for name, value in rows]

    out.append("")
    out.append("Macros by RAM")
    for (ram, cell), count in sorted(macro_instances.items()):
        out.append(f"  {count:5d}  {cell:<20}  {ram}")

    out.append("")
    out.append("Latest paths by the layout estimate")
    for slack, module, start, end in estimate[:WORST_PATHS]:
        out.append(f"  {slack:9.1f}  {module}: {short_pin(start)} -> {short_pin(end)}")

    out.append("")
    out.append("Worst endpoint by module, unbuffered, ideal clock")
    worst_by_owner = {}
    for slack, start, end in endpoints:
        owner = pin_owner(end)
        if owner not in worst_by_owner:
            worst_by_owner[owner] = (slack, start, end)
    for owner, (slack, start, end) in list(worst_by_owner.items())[:WORST_PATHS]:
        out.append(f"  {slack:9.1f}  {owner}: {short_pin(start)} -> {short_pin(end)}")
    return "\n".join(out) + "\n"


def main():
    parser = argparse.ArgumentParser(description="Tabulate the synthesis reports of one build.")
    parser.add_argument("folder", type=Path)
    args = parser.parse_args()
    config = args.folder.resolve().parent.name
    try:
        table = build_table(args.folder, config)
    except ReportError as error:
        print(f"report.py: {error}", file=sys.stderr)
        return 1
    (args.folder / "summary.txt").write_text(table)
    sys.stdout.write(table)
    return 0


if __name__ == "__main__":
    sys.exit(main())
