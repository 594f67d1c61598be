#!/usr/bin/env python3
# Otley-DC coverage report

import argparse
import re
import sys
from pathlib import Path

TARGET_PCT = 90.0
RTL_PREFIX = "rtl/"
COVER_GROUPS = ["cg_sync", "cg_latch", "cg_monitor", "cg_servo", "cg_dg_status", "cg_dg_gbe", "cg_gbe", "cg_corner", "cg_irq", "cg_carry", "cg_ring", "cg_ptp", "cg_ptp_latch"]


class ReportError(Exception):
    pass


def parse_ranges(text):
    """Line numbers of a source range field such as 117,119,126-131."""
    lines = set()
    for part in text.split(","):
        first, _, last = part.partition("-")
        if not first.isdigit() or (last and not last.isdigit()):
            raise ReportError(f"unparsed source range {text}")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_data(path):
    """Coverage points of a Verilator data file, as source lines and branches.

    Each line block and branch side names the source lines it runs (its S
    field), and a line is hit when a point that runs it is hit in any instance.
    A branch is one side of one decision in the source (file, line, column and
    kind), hit when any instance takes it. Cover point bins are kept by name.
    """
    files = {}
    points = {}
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for number, raw in enumerate(Path(path).read_text(errors="replace").splitlines(), 1):
        if raw.startswith("#") or not raw.strip():
            continue
        match = pattern.match(raw)
        if not match:
            raise ReportError(f"{path}:{number}: unparsed line: {raw[:80]}")
        fields = {}
        for part in match.group(1).split("\x01"):
            if "\x02" in part:
                key, value = part.split("\x02", 1)
                fields[key] = value
        count = int(match.group(2))
        kind = fields.get("t")
        if kind == "covergroup":
            if not fields.get("h"):
                raise ReportError(f"{path}:{number}: cover point without a name")
            points[fields["h"]] = points.get(fields["h"], 0) + count
            continue
        if kind not in ("line", "branch"):
            raise ReportError(f"{path}:{number}: unknown coverage type {kind}")
        name = fields.get("f", "")
        if not name.startswith(RTL_PREFIX):
            continue
        if not fields.get("l", "").isdigit():
            raise ReportError(f"{path}:{number}: coverage point without a line")
        line = int(fields["l"])
        data = files.setdefault(name, {"lines": {}, "branches": {}})
        for covered in parse_ranges(fields["S"]) if fields.get("S") else {line}:
            data["lines"][covered] = data["lines"].get(covered, 0) + count
        if kind == "branch":
            key = (line, fields.get("n", ""), fields.get("o", ""))
            data["branches"][key] = data["branches"].get(key, 0) + count
    return files, points


def read_exclusions(path):
    """Each entry: file, kind (region, line, branch), pattern, reason."""
    entries = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        if not raw.strip() or raw.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in raw.split("|")]
        if len(fields) != 4 or not all(fields):
            raise ReportError(f"{path}:{number}: expected 'file | kind | pattern | reason': {raw}")
        if fields[1] not in ("region", "line", "branch"):
            raise ReportError(f"{path}:{number}: unknown kind {fields[1]}")
        entries.append({"where": f"{path}:{number}", "file": fields[0], "kind": fields[1],
                        "pattern": re.compile(fields[2]), "reason": fields[3]})
    return entries


REGION_PAIRS = [
    (r"`ifn?def\b", r"`endif\b"),
    (r"\bfunction\b", r"\bendfunction\b"),
    (r"\btask\b", r"\bendtask\b"),
    (r"\bbegin\b", r"\bend\b"),
]


def region_end(source, start):
    """Last line of the region that opens at index start, to its matching close."""
    code = source[start].split("//")[0]
    pair = next(((opens, closes) for opens, closes in REGION_PAIRS if re.search(opens, code)), None)
    if pair is None:
        raise ReportError(f"line {start + 1} opens no region: {source[start].strip()}")
    depth = 0
    for index in range(start, len(source)):
        code = source[index].split("//")[0]
        depth += len(re.findall(pair[0], code)) - len(re.findall(pair[1], code))
        if depth <= 0:
            return index
    raise ReportError(f"no end found for the region at line {start + 1}: {source[start].strip()}")


def resolve_exclusions(entries, root):
    """Turn each pattern into line numbers of the current source. A pattern that matches nothing fails."""
    resolved = {}
    for entry in entries:
        source_path = root / entry["file"]
        if not source_path.is_file():
            raise ReportError(f"{entry['where']}: no file {entry['file']}")
        source = source_path.read_text().splitlines()
        lines = set()
        for index, text in enumerate(source):
            if entry["pattern"].search(text):
                if entry["kind"] == "region":
                    lines.update(range(index + 1, region_end(source, index) + 2))
                else:
                    lines.add(index + 1)
        if not lines:
            raise ReportError(f"{entry['where']}: pattern matches no line of {entry['file']}")
        entry["lines"] = lines
        entry["points"] = 0
        entry["hit"] = 0
        resolved.setdefault(entry["file"], []).append(entry)
    return resolved


def summarize(files, exclusions):
    rows = {}
    for name, data in sorted(files.items()):
        entries = exclusions.get(name, [])
        row = {"lines": 0, "lines_hit": 0, "branches": 0, "branches_hit": 0, "excluded": 0}
        for line, hits in data["lines"].items():
            owner = next((e for e in entries if e["kind"] in ("region", "line") and line in e["lines"]), None)
            if owner:
                owner["points"] += 1
                owner["hit"] += hits > 0
                row["excluded"] += 1
                continue
            row["lines"] += 1
            row["lines_hit"] += hits > 0
        for (line, _, _), hits in data["branches"].items():
            owner = next((e for e in entries if line in e["lines"]), None)
            if owner:
                owner["points"] += 1
                owner["hit"] += hits > 0
                row["excluded"] += 1
                continue
            row["branches"] += 1
            row["branches_hit"] += hits > 0
        rows[name] = row
    if not rows:
        raise ReportError("no RTL file in the coverage data")
    return rows


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", action="append", required=True,
                        help="NAME=FILE, coverage data of one build, and of all as merged")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--root", default=".")
    args = parser.parse_args()

    failed = []
    try:
        exclusions = resolve_exclusions(read_exclusions(args.exclusions), Path(args.root))
        merged_rows = None
        print("== Line and branch coverage of the RTL, exclusions applied")
        print(f"{'build':<12} {'lines':>15} {'line %':>8} {'branches':>15} {'branch %':>9}")
        points = None
        for item in args.data:
            name, _, path = item.partition("=")
            if not Path(path).is_file():
                raise ReportError(f"missing coverage data {path}")
            for entries in exclusions.values():
                for entry in entries:
                    entry["points"] = 0
                    entry["hit"] = 0
            files, build_points = read_data(path)
            rows = summarize(files, exclusions)
            lines = sum(r["lines"] for r in rows.values())
            lines_hit = sum(r["lines_hit"] for r in rows.values())
            branches = sum(r["branches"] for r in rows.values())
            branches_hit = sum(r["branches_hit"] for r in rows.values())
            print(f"{name:<12} {lines_hit:>7}/{lines:<7} {percent(lines_hit, lines):>7.1f}% "
                  f"{branches_hit:>7}/{branches:<7} {percent(branches_hit, branches):>8.1f}%")
            if name == "merged":
                merged_rows = rows
                points = build_points
                if percent(lines_hit, lines) < TARGET_PCT:
                    failed.append(f"line coverage {percent(lines_hit, lines):.1f}% below {TARGET_PCT:.0f}%")
                if percent(branches_hit, branches) < TARGET_PCT:
                    failed.append(f"branch coverage {percent(branches_hit, branches):.1f}% below {TARGET_PCT:.0f}%")
        if merged_rows is None:
            raise ReportError("no merged coverage data given")

        print("\n== Merged, per file")
        print(f"{'file':<24} {'lines':>13} {'line %':>8} {'branches':>13} {'branch %':>9} {'excluded':>9}")
        for name, row in merged_rows.items():
            print(f"{name:<24} {row['lines_hit']:>6}/{row['lines']:<6} "
                  f"{percent(row['lines_hit'], row['lines']):>7.1f}% "
                  f"{row['branches_hit']:>6}/{row['branches']:<6} "
                  f"{percent(row['branches_hit'], row['branches']):>8.1f}% {row['excluded']:>9}")

        print("\n== Exclusions (points removed from the merged counts, and of them hit)")
        for entries in exclusions.values():
            for entry in entries:
                print(f"{entry['file']:<24} {entry['kind']:<7} {entry['points']:>4} {entry['hit']:>4}  "
                      f"{entry['pattern'].pattern}")
                print(f"{'':<24} {entry['reason']}")
                if entry["points"] == 0:
                    failed.append(f"exclusion {entry['where']} removes no coverage point")
                if entry["hit"]:
                    failed.append(f"exclusion {entry['where']} removes points that were hit, so its reason is wrong")

        print("\n== Cover points")
        for group in COVER_GROUPS:
            if not any(name.startswith(group + ".") for name in points):
                failed.append(f"covergroup {group} missing from the coverage data")
        for name in sorted(points):
            print(f"{name:<56} {points[name]:>10}")
            if points[name] == 0:
                failed.append(f"cover point {name} never hit")
        hit = sum(1 for count in points.values() if count > 0)
        print(f"{hit} of {len(points)} cover points hit")
    except (ReportError, OSError, re.error) as error:
        print(f"coverage report: {error}")
        return 1

    if failed:
        print("\nFAIL")
        for reason in failed:
            print(f"  {reason}")
        return 1
    print("\nPASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
