import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
SIDES = ("max", "min")
ASYNC_GROUP = "asynchronous"
SECTIONS = ["instances", "routing"] + [f"timing {corner} {side}" for corner in CORNERS for side in SIDES]

GROUP_LINE = re.compile(r"(max_delay/setup|min_delay/hold) group (\S+)")
PATH_LINE = re.compile(r"(\S+)(?: \((\S+)\))?\s+(-?\d+\.\d+)\s+(-?\d+\.\d+)\s+(-?\d+\.\d+) \((MET|VIOLATED)\)")
TABLE_LINES = (
    re.compile(r"Required\s+Actual"),
    re.compile(r"Endpoint\s+Delay\s+Delay\s+Slack"),
    re.compile(r"-+"),
)


class ReportError(Exception):
    pass


def read_sections(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    sections = {}
    current = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = re.fullmatch(r"== (.+)", line)
        if match:
            current = match[1]
            if current not in SECTIONS or current in sections:
                raise ReportError(f"{path}:{number}: unexpected section '{current}'")
            sections[current] = []
        elif current is None:
            if line.strip():
                raise ReportError(f"{path}:{number}: text before the first section")
        else:
            sections[current].append((number, line))
    for name in SECTIONS:
        if name not in sections:
            raise ReportError(f"{path}: no section '{name}'")
    return sections


def read_counts(path, lines, names):
    counts = {}
    for number, line in lines:
        match = re.fullmatch(r"(\w+) (\d+)", line.strip())
        if not match or match[1] not in names or match[1] in counts:
            raise ReportError(f"{path}:{number}: cannot read '{line}'")
        counts[match[1]] = int(match[2])
    for name in names:
        if name not in counts:
            raise ReportError(f"{path}: no '{name}' count")
    return counts


# The worst path of each path group, as (slack, group, endpoint).
def read_timing(path, lines, side):
    paths = []
    group = None
    for number, line in lines:
        text = line.strip()
        if not text or any(pattern.fullmatch(text) for pattern in TABLE_LINES):
            continue
        match = GROUP_LINE.fullmatch(text)
        if match:
            expected = "max_delay/setup" if side == "max" else "min_delay/hold"
            if match[1] != expected:
                raise ReportError(f"{path}:{number}: {match[1]} in a {side} section")
            group = match[2]
            continue
        match = PATH_LINE.fullmatch(text)
        if not match or group is None:
            raise ReportError(f"{path}:{number}: cannot read '{line}'")
        slack = float(match[5])
        if (slack < 0) != (match[6] == "VIOLATED"):
            raise ReportError(f"{path}:{number}: slack {slack} marked {match[6]}")
        paths.append((slack, group, match[1]))
        group = None
    if not paths:
        raise ReportError(f"{path}: no timed path")
    return sorted(paths)


# Detailed routing lists each remaining violation with its type.
def read_drc(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    count = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.strip()
        if text.startswith("violation type:"):
            count += 1
        elif text and not re.match(r"(srcs|comment|bbox|congestion information):?", text):
            raise ReportError(f"{path}:{number}: cannot read '{line}'")
    return count


def check(flow, name, cells):
    reports = flow / "reports" / "asap7" / name / "base"
    signoff = reports / "signoff.rpt"
    violations = read_drc(reports / "5_route_drc.rpt")
    # Extraction refuses wires that short, and the final report is then never
    # written, so the router's count is given with the missing file.
    if not signoff.is_file():
        raise ReportError(f"{signoff}: missing, with {violations} router DRC violations")
    sections = read_sections(signoff)
    instances = read_counts(signoff, sections["instances"], ("instances", "macros"))
    routing = read_counts(signoff, sections["routing"], ("nets", "open"))

    rows = [
        ("Layout", name),
        ("Cells after synthesis", f"{cells}"),
        ("Instances after layout", f"{instances['instances']}"),
        ("Macros", f"{instances['macros']}"),
        ("Signal nets", f"{routing['nets']}"),
        ("Open nets", f"{routing['open']}"),
        ("Router DRC violations", f"{violations}"),
    ]
    failures = []
    if routing["open"] != 0:
        failures.append(f"{routing['open']} open nets")
    if violations != 0:
        failures.append(f"{violations} router DRC violations")

    # Recovery and removal checks form the path group of the clear and preset
    # pins. Every layout has registers with a clear, so the group must be there.
    worst_paths = []
    for corner in CORNERS:
        for side in SIDES:
            paths = read_timing(signoff, sections[f"timing {corner} {side}"], side)
            for reset in (False, True):
                if reset:
                    kind = "recovery" if side == "max" else "removal"
                else:
                    kind = "setup" if side == "max" else "hold"
                chosen = [path for path in paths if (path[1] == ASYNC_GROUP) == reset]
                if not chosen:
                    raise ReportError(f"{signoff}: no {kind} path at {corner}")
                slack, group, endpoint = chosen[0]
                rows.append((f"Worst {kind} slack at {corner} (ps)", f"{slack:.1f}"))
                worst_paths.append(f"  {corner} {kind:<8}  {slack:9.1f}  {group}: {endpoint}")
                failures += [f"{kind} slack {slack:.1f} ps at {corner} ({path_group}: {path_end})"
                             for slack, path_group, path_end in chosen if slack < 0]

    rows.append(("Result", "pass" if not failures else "FAIL"))
    width = max(len(label) for label, _ in rows)
    out = [f"{label:<{width}}  {value}" for label, value in rows]
    out += ["", "Worst path of each corner and check"] + worst_paths
    if failures:
        out += ["", "Failures"] + [f"  {failure}" for failure in failures]
    return "\n".join(out) + "\n", not failures


def main():
    parser = argparse.ArgumentParser(description="Check the reports of one layout.")
    parser.add_argument("flow", type=Path, help="work folder of the layout flow")
    parser.add_argument("--name", required=True, help="name of the layout in the flow")
    parser.add_argument("--cells", required=True, type=int, help="cell count after synthesis")
    args = parser.parse_args()
    try:
        table, passed = check(args.flow, args.name, args.cells)
    except ReportError as error:
        print(f"check_layout.py: {error}")
        return 1
    sys.stdout.write(table)
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
