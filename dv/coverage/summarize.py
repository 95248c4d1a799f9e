#!/usr/bin/env python3

import argparse
import collections
import fnmatch
import pathlib
import re
import sys

POINT = re.compile(r"C '(.*)' (\d+)$")
KINDS = ("line", "region")


class CoverageError(Exception):
    pass


# POINTS
def read_points(path, root):
    """Sums the counts of every point over its instances, keyed by source position."""
    points = collections.defaultdict(int)
    with open(path, encoding="utf-8", errors="replace") as data:
        for number, text in enumerate(data, 1):
            text = text.rstrip("\n")
            if number == 1 and text.startswith("# SystemC::Coverage"):
                continue
            match = POINT.match(text)
            if not match:
                raise CoverageError(f"{path}:{number}: line not understood")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                name, separator, value = item.partition("\x02")
                if not separator:
                    raise CoverageError(f"{path}:{number}: field without a value")
                fields[name] = value
            for name in ("f", "l", "t", "o"):
                if name not in fields:
                    raise CoverageError(f"{path}:{number}: point has no '{name}' field")
            file = pathlib.Path(fields["f"])
            if file.is_absolute():
                try:
                    file = file.relative_to(root)
                except ValueError:
                    pass
            key = (file.as_posix(), int(fields["l"]), int(fields.get("n", "0")),
                   fields["t"], fields["o"])
            points[key] += int(match.group(2))
    return points


# EXCLUSIONS
def read_exclusions(path):
    entries = []
    with open(path, encoding="utf-8") as table:
        for number, text in enumerate(table, 1):
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            fields = [field.strip() for field in text.rstrip("\n").split(" | ", 3)]
            if len(fields) != 4 or not all(fields):
                raise CoverageError(f"{path}:{number}: expected KIND | FILES | PATTERN | REASON")
            kind, files, pattern, reason = fields
            if kind not in KINDS:
                raise CoverageError(f"{path}:{number}: kind must be one of {', '.join(KINDS)}")
            try:
                regex = re.compile(pattern)
            except re.error as error:
                raise CoverageError(f"{path}:{number}: bad pattern: {error}") from error
            entries.append({"where": f"{path}:{number}", "kind": kind, "files": files,
                            "regex": regex, "reason": reason, "points": 0, "missed": 0})
    return entries


def region_end(lines, start, where):
    opener = lines[start].strip()
    if opener.startswith(("`ifdef", "`ifndef")):
        depth = 0
        for index in range(start + 1, len(lines)):
            text = lines[index].strip()
            if text.startswith(("`ifdef", "`ifndef")):
                depth += 1
            elif text.startswith("`endif"):
                if depth == 0:
                    return index
                depth -= 1
            elif text.startswith(("`else", "`elsif")) and depth == 0:
                return index
    elif re.search(r"\bfunction\b", opener):
        for index in range(start + 1, len(lines)):
            if re.search(r"\bendfunction\b", lines[index]):
                return index
    else:
        raise CoverageError(f"{where}: a region opens at `ifdef, `ifndef or function, "
                            f"not at '{opener}'")
    raise CoverageError(f"{where}: region opened at line {start + 1} is never closed")


def excluded_lines(entry, file, lines):
    """Returns the 1-based line numbers of the file that the entry covers."""
    numbers = set()
    for index, text in enumerate(lines):
        if not entry["regex"].search(text):
            continue
        if entry["kind"] == "line":
            numbers.add(index + 1)
        else:
            end = region_end(lines, index, entry["where"])
            numbers.update(range(index + 1, end + 2))
    return numbers


# REPORT
def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}%" if total else "    -"


def figure(hit, total):
    return f"{hit:5d}/{total:<5d} {percent(hit, total)}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True, help="merged coverage data")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--files", nargs="+", required=True, help="RTL sources that are measured")
    parser.add_argument("--results", nargs="+", required=True, help="one result line per test")
    parser.add_argument("--minimum", type=float, required=True, help="percent for lines and branches")
    parser.add_argument("--built", required=True, help="file touched before the build read the sources")
    parser.add_argument("--output", required=True, help="summary written here as well")
    options = parser.parse_args()

    root = pathlib.Path.cwd()
    pathlib.Path(options.output).unlink(missing_ok=True)
    report = []
    failures = []

    # Tests
    # A failing test listed in dv/known_issues.tsv adds nothing to the figures
    # but does not fail the run.
    known_tests = set()
    known_file = pathlib.Path("dv/known_issues.tsv")
    if known_file.exists():
        for row in known_file.read_text().splitlines()[1:]:
            fields = row.split("\t")
            if fields and fields[0].startswith("test:"):
                known_tests.add(fields[0][len("test:"):])
    passed = 0
    for result in options.results:
        text = pathlib.Path(result).read_text().strip()
        if text.startswith("PASS "):
            passed += 1
        elif text.startswith("FAIL ") and text.split()[1] in known_tests:
            report.append(f"Known failing test, not counted: {text[len('FAIL '):]}")
        elif text.startswith("FAIL "):
            failures.append("test " + text[len("FAIL "):])
        else:
            failures.append(f"{result} holds no result")
    report.append(f"Tests: {passed} of {len(options.results)} passed; "
                  "only passing tests contribute coverage")

    # Points of the measured files
    measured = [pathlib.Path(file).as_posix() for file in options.files]
    points = {key: count for key, count in read_points(options.data, root).items()
              if key[0] in measured}
    if not any(key[3] in ("line", "branch") for key in points):
        raise CoverageError(f"{options.data} holds no line or branch point of the RTL")
    unknown = sorted({key[3] for key in points} - {"line", "branch", "user"})
    if unknown:
        raise CoverageError(f"unexpected coverage types: {', '.join(unknown)}")

    # Line numbers only mean something while the sources are those that were built.
    built = pathlib.Path(options.built).stat().st_mtime
    sources = {}
    for file in measured:
        if pathlib.Path(file).stat().st_mtime > built:
            raise CoverageError(f"{file} changed after the coverage build started, so run again")
        sources[file] = pathlib.Path(file).read_text(encoding="utf-8").split("\n")
    for key in points:
        if key[1] > len(sources[key[0]]):
            raise CoverageError(f"{key[0]}:{key[1]}: point beyond the end of the file")

    # Exclusions
    entries = read_exclusions(options.exclusions)
    excluded = {}
    for entry in entries:
        for file in measured:
            if not fnmatch.fnmatch(file, entry["files"]):
                continue
            numbers = excluded_lines(entry, file, sources[file])
            for key, count in points.items():
                if key[0] == file and key[3] != "user" and key[1] in numbers:
                    excluded.setdefault(key, entry)
                    entry["points"] += 1
                    entry["missed"] += count == 0
        if entry["points"] == 0:
            failures.append(f"exclusion {entry['where']} matches no line or branch point")

    # Figures per file
    figures = collections.defaultdict(lambda: collections.Counter())
    for key, count in points.items():
        file, _, _, kind, _ = key
        if kind == "user":
            continue
        if key in excluded:
            figures[file]["excluded"] += 1
            continue
        figures[file][kind] += 1
        figures[file][kind + "_hit"] += count > 0

    width = max(len(file) for file in measured)
    report.append("")
    report.append(f"{'File':{width}}  {'Lines':>18}  {'Branches':>18}  Excluded")
    total = collections.Counter()
    for file in measured:
        counts = figures[file]
        total.update(counts)
        if not any(counts.values()):
            report.append(f"{file:{width}}  {'no points':>18}")
            continue
        report.append(f"{file:{width}}  {figure(counts['line_hit'], counts['line'])}  "
                      f"{figure(counts['branch_hit'], counts['branch'])}  {counts['excluded']:8d}")
    report.append(f"{'Total':{width}}  {figure(total['line_hit'], total['line'])}  "
                  f"{figure(total['branch_hit'], total['branch'])}  {total['excluded']:8d}")
    for kind, name in (("line", "Line"), ("branch", "Branch")):
        share = 100.0 * total[kind + "_hit"] / total[kind] if total[kind] else 0.0
        if share < options.minimum:
            failures.append(f"{name} coverage {share:.1f}% is below {options.minimum:g}%")

    # Exclusions used
    report.append("")
    report.append("Exclusions (points, of which never reached):")
    for entry in entries:
        report.append(f"  {entry['where']}: {entry['kind']} {entry['files']} "
                      f"/{entry['regex'].pattern}/ {entry['points']} ({entry['missed']})")

    # Cover points
    covers = collections.defaultdict(int)
    for key, count in points.items():
        if key[3] == "user":
            covers[(key[0], key[1], key[4])] += count
    hit = sum(1 for count in covers.values() if count > 0)
    report.append("")
    report.append(f"Cover points: {hit} of {len(covers)} reached")
    for (file, line, name), count in sorted(covers.items()):
        state = f"{count:10d}" if count else "    missed"
        report.append(f"  {state}  {name} ({file}:{line})")
    known = set()
    known_path = pathlib.Path("dv/known_issues.tsv")
    if known_path.exists():
        for row in known_path.read_text().splitlines()[1:]:
            fields = row.split("\t")
            if fields and fields[0].startswith("cover:"):
                known.add(fields[0][len("cover:"):])
    missed = [name for (_, _, name), count in covers.items() if count == 0]
    unlisted = [name for name in missed if not any(name.endswith(entry) for entry in known)]
    if missed:
        report.append(f"Missed cover points listed as known issues: {len(missed) - len(unlisted)}")
    if unlisted:
        failures.append(f"{len(unlisted)} cover points never reached: {', '.join(sorted(unlisted))}")

    # Holes
    holes = sorted(key for key, count in points.items()
                   if count == 0 and key[3] != "user" and key not in excluded)
    report.append("")
    report.append(f"Line and branch points never reached: {len(holes)}")
    for file, line, _, kind, comment in holes:
        text = sources[file][line - 1].strip()
        report.append(f"  {file}:{line}  {kind} {comment}  | {text[:80]}")

    report.append("")
    if failures:
        report.extend(f"FAIL {failure}" for failure in failures)
    else:
        report.append(f"PASS lines and branches at or above {options.minimum:g}%, "
                      "every cover point reached or listed")
    text = "\n".join(report) + "\n"
    pathlib.Path(options.output).write_text(text)
    sys.stdout.write(text)
    return 1 if failures else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (CoverageError, OSError, ValueError) as error:
        sys.stderr.write(f"coverage: {error}\n")
        sys.exit(1)
