#!/usr/bin/env python3
# Otley-DC coverage subset

"""Pick the coverage entries that keep every point of a full coverage run.

Reads the per-entry data files of a run of every candidate entry
(BUILD-NAME.dat, as run_coverage.sh writes them) and that run's summary with
each entry's seconds. A point is an RTL line, an RTL branch or a cover point
bin of the merged data, as the coverage report counts them, so the merged
figures stay as they are. Entries are picked greedily by new points per
second, and an entry whose points the picked entries already hit is left out.
Prints the picked names, one a line, for dv/coverage/subset.list.
"""

import argparse
import re
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from coverage_report import read_data  # noqa: E402


def hit_points(path):
    files, bins = read_data(path)
    points = set()
    for name, data in files.items():
        points.update(("line", name, line) for line, count in data["lines"].items() if count)
        points.update(("branch", name, key) for key, count in data["branches"].items() if count)
    points.update(("bin", name) for name, count in bins.items() if count)
    return points


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("data", help="folder of BUILD-NAME.dat files of the full run")
    parser.add_argument("summary", help="summary of the full run, with each entry's seconds")
    args = parser.parse_args()

    seconds = {}
    for raw in Path(args.summary).read_text().splitlines():
        match = re.match(r"^PASS\s+\S+\s+(\S+)\s.*\[(\d+) s\]$", raw)
        if match:
            seconds[match.group(1)] = int(match.group(2))

    entries = {}
    for path in sorted(Path(args.data).glob("*.dat")):
        _, _, name = path.stem.partition("-")
        if name not in seconds:
            sys.exit(f"select_subset: {name} has data but no passing line in the summary")
        entries[name] = hit_points(path)
    if not entries:
        sys.exit("select_subset: no data files")

    # Take the entry with the most new points per second until none is left
    wanted = set().union(*entries.values())
    covered = set()
    picked = []
    while covered != wanted:
        name = max(entries, key=lambda n: (len(entries[n] - covered) / (seconds[n] + 1), -seconds[n], n))
        picked.append(name)
        covered |= entries[name]

    total = sum(seconds.values())
    kept = sum(seconds[n] for n in picked)
    print(f"# {len(picked)} of {len(entries)} entries, {kept} of {total} s, {len(wanted)} points", file=sys.stderr)
    for name in sorted(picked):
        print(name)


if __name__ == "__main__":
    main()
