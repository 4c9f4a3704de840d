#!/usr/bin/env python3
# Coverage summary of rtl/ from Verilator coverage data

import argparse
import fnmatch
import functools
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

KINDS = ("line", "branch")


def fail(message):
    print(f"coverage: FAILED, {message}", file=sys.stderr)
    sys.exit(1)


def read_exclusions(path):
    exclusions = []
    if not path.is_file():
        fail(f"{path} is missing")
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split(None, 2)
        lines = fields[1] if len(fields) > 1 else ""
        valid = re.fullmatch(r"\*|\d+(-\d+)?|/.+/|synthesis-off", lines)
        if len(fields) < 3 or not valid:
            fail(f"{path} line {number} is not <file> <lines> <reason>: {text}")
        exclusions.append({"file": fields[0], "lines": lines, "reason": fields[2],
                           "where": f"{path}:{number}", "points": set()})
    return exclusions


@functools.lru_cache(maxsize=None)
def source_of(path):
    return tuple(Path(path).read_text().splitlines()) if Path(path).is_file() else ()


@functools.lru_cache(maxsize=None)
def synthesis_off_lines(path):
    # Lines between `ifndef SYNTHESIS and its `else or `endif
    source = source_of(path)
    lines = set()
    stack = []
    for number, text in enumerate(source, 1):
        directive = re.match(r"\s*`(ifndef|ifdef|elsif|else|endif)\b\s*(\w*)", text)
        if directive:
            kind, name = directive.groups()
            if kind in ("ifdef", "ifndef"):
                stack.append(name == "SYNTHESIS" and kind == "ifndef")
            elif kind == "else" and stack:
                stack[-1] = False
            elif kind == "endif" and stack:
                stack.pop()
            continue
        if any(stack):
            lines.add(number)
    return lines


def excludes(entry, path, fields):
    if not fnmatch.fnmatch(path, entry["file"]):
        return False
    lines = entry["lines"]
    line = int(fields.get("l", "0"))
    source = source_of(path)
    if lines == "*":
        return True
    if lines == "synthesis-off":
        return line in synthesis_off_lines(path)
    if lines.startswith("/"):
        # A pattern matches any source line of the point
        return any(0 < number <= len(source) and re.search(lines[1:-1], source[number - 1])
                   for number in source_lines(fields))
    first, _, last = lines.partition("-")
    return int(first) <= line <= int(last or first)


def parse_record(text):
    match = re.fullmatch(r"C '(.*)' (\d+)", text)
    if not match:
        return None
    fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
    return fields, int(match.group(2))


def read_misses(path):
    # Cover points that no test reaches yet: the point's name, then the reason
    misses = {}
    if not path.is_file():
        fail(f"{path} is missing")
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split(None, 1)
        if len(fields) < 2:
            fail(f"{path} line {number} is not <cover point> <reason>: {text}")
        misses[fields[0]] = fields[1]
    return misses


def listed_miss(misses, name):
    # A point is listed by its full name or by its last name component
    return next((key for key in (name, name.rsplit(".", 1)[-1]) if key in misses), None)


def design_path(name):
    # Keep the repository path of a design file, whatever prefix the file list gave it
    match = re.search(r"(?:^|/)(rtl/.*)$", name)
    return match.group(1) if match else None


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "pkg"


def summary_counts(verilator_coverage, data):
    # Let the tool count the same records, as a check on the split below
    report = subprocess.run([verilator_coverage, "--report", "summary", str(data)],
                            capture_output=True, text=True, check=False)
    if report.returncode != 0:
        fail(f"verilator_coverage --report summary failed on {data}: {report.stderr.strip()}")
    counts = {}
    for kind in KINDS:
        found = re.search(rf"^\s*{kind}\s*:.*\(\s*(\d+)/\s*(\d+)\)", report.stdout, re.M)
        if not found:
            fail(f"no {kind} line in the summary of {data}")
        counts[kind] = (int(found.group(1)), int(found.group(2)))
    return counts


def source_lines(fields):
    # The S field lists the source lines of a point, for example 104-106,110
    lines = set()
    for part in fields.get("S", fields.get("l", "0")).split(","):
        first, _, last = part.partition("-")
        if first.isdigit():
            lines.update(range(int(first), int(last or first) + 1))
    return lines or {int(fields.get("l", "0"))}


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def spans(lines):
    ranges = []
    for line in sorted(lines):
        if ranges and line <= ranges[-1][1] + 1:
            ranges[-1][1] = max(ranges[-1][1], line)
        else:
            ranges.append([line, line])
    return ", ".join(str(a) if a == b else f"{a}-{b}" for a, b in ranges)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--merged", required=True, type=Path)
    parser.add_argument("--exclusions", required=True, type=Path)
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--misses", type=Path, default=Path("dv/coverage/cover_misses.txt"))
    parser.add_argument("--verilator-coverage", default="verilator_coverage")
    args = parser.parse_args()

    exclusions = read_exclusions(args.exclusions)
    misses = read_misses(args.misses)
    if not args.merged.is_file():
        fail(f"{args.merged} is missing")

    # Split the merged records into design points, exclusions and cover points
    print(f"coverage: reading {args.merged} and {args.exclusions}")
    header = None
    kept = []
    covers = []
    for number, text in enumerate(args.merged.read_text().splitlines(), 1):
        if number == 1 and text.startswith("#"):
            header = text
            continue
        record = parse_record(text)
        if record is None:
            fail(f"{args.merged} line {number} cannot be parsed")
        fields, count = record
        kind = fields.get("t")
        if kind == "user":
            name = re.sub(r"^sfl_tb_top\.g_hart\[0\]\.g_rtl\.", "", fields.get("h", "?"))
            covers.append((name, design_path(fields.get("f", "")) or fields.get("f", "?"), count))
            continue
        path = design_path(fields.get("f", ""))
        if kind not in KINDS or path is None:
            continue

        # Fold the instances of one source point together: drop the hierarchy
        # and the parameter suffix that Verilator gives each specialization
        fields["f"] = path
        fields["page"] = re.sub(r"__.*$", "", fields.get("page", ""))
        fields.pop("h", None)
        key = "".join(f"\x01{name}\x02{value}" for name, value in fields.items())

        excluded = next((e for e in exclusions if excludes(e, path, fields)), None)
        if excluded:
            excluded["points"].add(key)
            continue
        kept.append(f"C '{key}' {count}")

    if header is None:
        fail(f"{args.merged} has no coverage header")
    if not kept:
        fail(f"{args.merged} holds no line or branch point of rtl/")
    unused = [e for e in exclusions if not e["points"]]
    for entry in unused:
        print(f"coverage: exclusion {entry['where']} ({entry['file']} {entry['lines']}) matches no point",
              file=sys.stderr)
    if unused:
        fail(f"{len(unused)} exclusions match no coverage point, so {args.exclusions} is out of date")

    # Let the tool merge the folded points
    print(f"coverage: folding {len(kept)} design records into {args.out / 'design.dat'}")
    args.out.mkdir(parents=True, exist_ok=True)
    folded = args.out / "design_points.dat"
    design_data = args.out / "design.dat"
    folded.write_text("\n".join([header] + kept) + "\n")
    merge = subprocess.run([args.verilator_coverage, "--write", str(design_data), str(folded)],
                           capture_output=True, text=True, check=False)
    if merge.returncode != 0 or not design_data.is_file():
        fail(f"verilator_coverage --write failed on {folded}: {merge.stderr.strip()}")

    # Count hits per file
    points = defaultdict(lambda: {kind: [0, 0] for kind in KINDS})
    missed = defaultdict(lambda: {kind: set() for kind in KINDS})
    for number, text in enumerate(design_data.read_text().splitlines(), 1):
        if text.startswith("#"):
            continue
        record = parse_record(text)
        if record is None:
            fail(f"{design_data} line {number} cannot be parsed")
        fields, count = record
        path, kind = fields["f"], fields["t"]
        points[path][kind][1] += 1
        if count > 0:
            points[path][kind][0] += 1
        else:
            missed[path][kind].update(source_lines(fields))

    # Check the counts against the tool's own summary
    totals = {kind: [sum(p[kind][0] for p in points.values()),
                     sum(p[kind][1] for p in points.values())] for kind in KINDS}
    tool = summary_counts(args.verilator_coverage, design_data)
    for kind in KINDS:
        if tuple(totals[kind]) != tool[kind]:
            fail(f"{kind} points counted here {totals[kind]} differ from verilator_coverage {tool[kind]}")

    # Annotate the sources for reading the misses
    print(f"coverage: annotating the sources into {args.out / 'annotated'}")
    annotate = subprocess.run([args.verilator_coverage, "--annotate", str(args.out / "annotated"),
                               str(design_data)], capture_output=True, text=True, check=False)
    if annotate.returncode != 0:
        fail(f"verilator_coverage --annotate failed: {annotate.stderr.strip()}")

    # Sum per unit
    units = defaultdict(lambda: {kind: [0, 0] for kind in KINDS})
    for path, counts in points.items():
        for kind in KINDS:
            units[unit_of(path)][kind][0] += counts[kind][0]
            units[unit_of(path)][kind][1] += counts[kind][1]

    report = []
    report.append(f"{'unit':<10} {'line':>22} {'branch':>22}")
    for unit in sorted(units) + ["total"]:
        counts = totals if unit == "total" else units[unit]
        cells = [f"{percent(*counts[kind]):5.1f}% ({counts[kind][0]}/{counts[kind][1]})" for kind in KINDS]
        report.append(f"{unit:<10} {cells[0]:>22} {cells[1]:>22}")

    # List files from the least covered, with their missed lines
    report.append("")
    report.append("files by line coverage, with the lines of missed line and branch points")
    def rank(path):
        return sum(percent(*points[path][kind]) if points[path][kind][1] else 100.0 for kind in KINDS)

    for path in sorted(points, key=rank):
        counts = points[path]
        cells = [f"{kind} {percent(*counts[kind]):.1f}% ({counts[kind][0]}/{counts[kind][1]})"
                 if counts[kind][1] else f"{kind} none" for kind in KINDS]
        report.append(f"{path}: {', '.join(cells)}")
        for kind in KINDS:
            if missed[path][kind]:
                report.append(f"  missed {kind}: {spans(missed[path][kind])}")

    report.append("")
    report.append("exclusions")
    for entry in exclusions:
        report.append(f"  {entry['file']} {entry['lines']}: {len(entry['points'])} points, {entry['reason']}")

    report.append("")
    report.append("cover points")
    for name, source, count in sorted(covers):
        listed = listed_miss(misses, name)
        note = "  listed as a known miss" if listed and count == 0 else ""
        report.append(f"  {name:<60} {count:>9}  {source}{note}")
    if not covers:
        report.append("  none found in the coverage data")

    # Name the listed misses with their reasons, and the listed points now hit
    names = [name for name, _, _ in covers]
    stale = [key for key in misses if not any(listed_miss({key: ""}, name) for name in names)]
    report.append("")
    report.append(f"cover points listed in {args.misses}")
    for key, reason in sorted(misses.items()):
        hits = sum(count for name, _, count in covers if listed_miss({key: ""}, name))
        state = "missed" if hits == 0 else f"now hit {hits} times, so the line can go"
        report.append(f"  {key}: {state}, {reason}")

    # Judge against the target
    verdicts = []
    for kind in KINDS:
        value = percent(*totals[kind])
        if value < args.target:
            verdicts.append(f"rtl/ {kind} coverage {value:.1f}% is below the target of {args.target:.0f}%")
    notes = [f"rtl/{unit} {kind} coverage {percent(*units[unit][kind]):.1f}% is below {args.target:.0f}%"
             for unit in sorted(units) for kind in KINDS if percent(*units[unit][kind]) < args.target]
    unhit = [name for name, _, count in covers if count == 0 and not listed_miss(misses, name)]
    waived = [name for name, _, count in covers if count == 0 and listed_miss(misses, name)]
    if not covers:
        verdicts.append("no cover point was found in the coverage data")
    if unhit:
        verdicts.append(f"{len(unhit)} of {len(covers)} cover points were never hit and are not listed: "
                        f"{' '.join(unhit)}")
    if stale:
        verdicts.append(f"{args.misses} lists points that do not exist: {' '.join(stale)}")

    report.append("")
    report.extend(f"unit: {note}" for note in notes)
    report.extend(f"MISS: {verdict}" for verdict in verdicts)
    (args.out / "summary.txt").write_text("\n".join(report) + "\n")
    print("\n".join(report))
    if verdicts:
        fail(f"{len(verdicts)} misses against the coverage targets, see {args.out / 'summary.txt'}")
    print(f"coverage: line and branch coverage of rtl/ meet the target of {args.target:.0f}%, and every cover point "
          f"was hit or is listed ({len(waived)} listed misses)")


if __name__ == "__main__":
    main()
