import json
import re
import sys
from pathlib import Path

# The clock verdict of gatesyn's layout estimate (FLOW-040) is the "native" line of the run
# record. It times the whole netlist, so it can disagree with the per-module paths of
# estimate.rpt; the run is judged by this line.
VERDICT = re.compile(r"the clock of (\d+) ps is (met with (\d+) ps to spare|missed by (\d+) ps)")


def main():
    path = Path(sys.argv[1])
    try:
        native = json.loads(path.read_text())["native"]
    except (OSError, ValueError, KeyError) as error:
        print(f"{path}: no run record verdict ({error})")
        return 1
    match = VERDICT.search(native)
    if not match:
        print(f"{path}: cannot read the clock verdict in '{native}'")
        return 1
    if match[3] is not None:
        print(f"Clock {match[1]} ps by the whole-netlist estimate: met, {match[3]} ps to spare")
        return 0
    print(f"Clock {match[1]} ps by the whole-netlist estimate: MISSED by {match[4]} ps")
    return 1


if __name__ == "__main__":
    sys.exit(main())
