#!/usr/bin/env python3
"""Line and branch coverage of the RTL, and the cover points, from the regression's data."""

import collections
import functools
import re
import shutil
import sys
import textwrap
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
COVERAGE_RUNS = ROOT / "build" / "tests" / "cov"
RUN_INDEX = COVERAGE_RUNS / "runs.txt"
OUT = ROOT / "build" / "coverage"
FILE_LIST = ROOT / "rtl" / "alb_pcu_sim.f"
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.txt"
TARGET = 90.0
METRICS = ("line", "branch")
WIDTH = 88
COVER_TYPES = ("user", "covergroup")

# The macro models stand in for ASAP7 hard macros that synthesis keeps as black boxes, so none
# of their code is taped out and their lines say nothing about the design.
LEFT_OUT = {"rtl/common/macros/": "behavioural models of the PDK's RAM macros, not shipped logic"}

Point = collections.namedtuple("Point", "file line column kind branch")


class CheckError(Exception):
    pass


# INPUTS
def read_run_index():
    if not RUN_INDEX.exists():
        raise CheckError(f"{rel(RUN_INDEX)} is missing; run the regression with --coverage first")
    runs = []
    notes = []
    for number, text in enumerate(RUN_INDEX.read_text().splitlines(), 1):
        if text.startswith("#"):
            notes.append(text[1:].strip())
            continue
        words = text.split(None, 2)
        if len(words) != 3:
            raise CheckError(f"{rel(RUN_INDEX)}:{number}: expected NAME STATUS DATA")
        runs.append({"name": words[0], "status": words[1], "data": ROOT / words[2]})
    if not any(run["status"] == "passed" for run in runs):
        raise CheckError(f"{rel(RUN_INDEX)} lists no passed run")
    return runs, notes


def read_data_file(path):
    """Yields (fields, count) for every point of one coverage data file."""
    if not path.exists():
        raise CheckError(f"{rel(path)} is missing")
    lines = path.read_text(errors="replace").splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise CheckError(f"{rel(path)}: not a coverage data file")
    for number, text in enumerate(lines[1:], 2):
        match = re.fullmatch(r"C '(.*)' (\d+)", text)
        if not match:
            raise CheckError(f"{rel(path)}:{number}: unparsed line")
        if "\x01t\x02toggle\x01" in text:
            continue
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        if "f" not in fields or "l" not in fields or "t" not in fields:
            raise CheckError(f"{rel(path)}:{number}: point without file, line or type")
        yield fields, int(match.group(2))


def expand_file_list(path, seen=None):
    seen = seen if seen is not None else []
    if not path.exists():
        raise CheckError(f"{rel(path)} is missing")
    words = path.read_text().split()
    for index, word in enumerate(words):
        if word == "-f":
            expand_file_list(ROOT / words[index + 1], seen)
        elif word.endswith((".sv", ".v")) and not word.startswith(("-", "+")):
            seen.append(word)
    return seen


def read_exclusions():
    if not EXCLUSIONS.exists():
        raise CheckError(f"{rel(EXCLUSIONS)} is missing")
    rules = []
    for number, text in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        words = text.split(None, 2)
        match = re.fullmatch(r"(\d+)(?:-(\d+))?(?::(\w+))?", words[1]) if len(words) > 1 else None
        if len(words) < 3 or not match:
            raise CheckError(f"{rel(EXCLUSIONS)}:{number}: expected FILE LINE[-LINE][:BRANCH] "
                             "REASON")
        first = int(match.group(1))
        last = int(match.group(2) or first)
        rules.append({"file": words[0], "first": first, "last": last, "branch": match.group(3),
                      "reason": words[2], "where": f"{rel(EXCLUSIONS)}:{number}", "points": []})
    return rules


def rel(path):
    path = Path(path)
    return str(path.relative_to(ROOT)) if path.is_absolute() and ROOT in path.parents else str(path)


def source_name(name):
    path = Path(name)
    if path.is_absolute():
        path = path.resolve()
        return str(path.relative_to(ROOT)) if ROOT in path.parents else str(path)
    return str(path)


def left_out_reason(name):
    for prefix, reason in LEFT_OUT.items():
        if name.startswith(prefix):
            return reason
    return None


# MERGE
def collect(runs):
    """Sums every point over runs and instances, keyed by its place in the source."""
    counts = collections.Counter()
    covers = collections.Counter()
    cover_runs = collections.Counter()
    for run in runs:
        for fields, count in read_data_file(run["data"]):
            name = source_name(fields["f"])
            kind = fields["t"]
            if kind in METRICS and name.startswith("rtl/") and not left_out_reason(name):
                point = Point(name, int(fields["l"]), int(fields.get("n", 0)), kind,
                              fields.get("o", ""))
                counts[point] += count
            elif kind in COVER_TYPES:
                label = fields.get("h", "") if kind == "covergroup" else fields.get("o", "")
                place = (name, int(fields["l"]), kind, label)
                covers[place] += count
                cover_runs[place] += count > 0
    return counts, covers, cover_runs


def apply_exclusions(counts, rules):
    excluded = {}
    for point in counts:
        for rule in rules:
            if (rule["file"] == point.file and rule["first"] <= point.line <= rule["last"]
                    and rule["branch"] in (None, point.branch)):
                rule["points"].append(point)
                excluded[point] = rule
                break
    return excluded


# FIGURES
def figures(counts, excluded, select):
    total = collections.Counter()
    hit = collections.Counter()
    skipped = collections.Counter()
    for point, count in counts.items():
        if not select(point):
            continue
        if point in excluded:
            skipped[point.kind] += 1
            continue
        total[point.kind] += 1
        hit[point.kind] += count > 0
    return total, hit, skipped


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def figure_text(total, hit, kind):
    if not total[kind]:
        return f"{'-':>6} ({0:4}/{0:4})"
    return f"{percent(hit[kind], total[kind]):5.1f}% ({hit[kind]:4}/{total[kind]:4})"


def unit_of(name):
    parts = name.split("/")
    return parts[1] if len(parts) > 2 else name


def line_ranges(numbers):
    ranges = []
    for number in sorted(set(numbers)):
        if ranges and number <= ranges[-1][1] + 1:
            ranges[-1][1] = number
        else:
            ranges.append([number, number])
    return ", ".join(str(a) if a == b else f"{a}-{b}" for a, b in ranges)


@functools.lru_cache(maxsize=None)
def source_lines(name):
    path = ROOT / name
    return path.read_text(errors="replace").splitlines() if path.exists() else []


def source_line(name, number):
    lines = source_lines(name)
    return lines[number - 1].strip() if 0 < number <= len(lines) else ""


# OUTPUT
def write_annotated(counts, excluded, folder):
    """Copies each measured file with the lowest count of the points on each line in front.

    A line is marked % when one of its points was never reached, and - when all its points are
    excluded.
    """
    by_line = collections.defaultdict(list)
    for point, count in counts.items():
        by_line[(point.file, point.line)].append((count, point in excluded))
    for name in sorted({point.file for point in counts}):
        text = []
        for number, line in enumerate(source_lines(name), 1):
            points = by_line.get((name, number))
            if not points:
                text.append(f"{'':8} {line}")
                continue
            measured = [count for count, skip in points if not skip]
            if not measured:
                text.append(f"-{'excl':>6}  {line}")
                continue
            mark = "%" if min(measured) == 0 else " "
            text.append(f"{mark}{min(measured):06d}  {line}")
        target = folder / name
        target.parent.mkdir(parents=True, exist_ok=True)
        target.write_text("\n".join(text) + "\n")


def main():
    start = time.time()
    shutil.rmtree(OUT / "annotated", ignore_errors=True)
    OUT.mkdir(parents=True, exist_ok=True)

    try:
        runs, run_notes = read_run_index()
        used = [run for run in runs if run["status"] == "passed"]
        rules = read_exclusions()
        listed = [name for name in expand_file_list(FILE_LIST) if name.startswith("rtl/")]
        counts, covers, cover_runs = collect(used)
        if not counts:
            raise CheckError("the coverage data holds no line or branch point under rtl/")
        excluded = apply_exclusions(counts, rules)
        stale = [rule for rule in rules if not rule["points"]]
        write_annotated(counts, excluded, OUT / "annotated")
    except CheckError as error:
        print(f"coverage: cannot measure: {error}")
        print("line coverage: not measured, branch coverage: not measured")
        return 2

    report = []
    files = sorted({point.file for point in counts})
    total, hit, skipped = figures(counts, excluded, lambda point: True)

    report.append("RTL line and branch coverage")
    report.append("")
    report.append(f"Runs: {len(used)} passed runs merged, {len(runs) - len(used)} left out.")
    for note in run_notes:
        report += textwrap.wrap(f"Note: {note}", WIDTH)
    reasons = {"nodata": "wrote no coverage data", "xfail": "known issue, failed",
               "failed": "failed"}
    for status, reason in reasons.items():
        names = [run["name"] for run in runs if run["status"] == status]
        if names:
            report += textwrap.wrap(f"Left out ({reason}): {', '.join(names)}.", WIDTH)
    report.append("Points are the simulator's line (statement block) and branch (if, else, ?:)")
    report.append("points, merged by source position over every instance and testbench. A point")
    report.append("counts as covered when any passed run reached it.")
    for prefix, reason in LEFT_OUT.items():
        report.append(f"Left out: {prefix} ({reason}).")
    raw_total, raw_hit, _ = figures(counts, {}, lambda point: True)
    report.append("Before exclusions: " + ", ".join(
        f"{kind} {percent(raw_hit[kind], raw_total[kind]):.1f}% "
        f"({raw_hit[kind]}/{raw_total[kind]})" for kind in METRICS) + ".")
    report.append("")

    # PER UNIT AND FILE
    header = f"{'':34} {'line':>17}  {'branch':>17}  excluded"
    report.append(header)
    for unit in sorted({unit_of(name) for name in files}):
        unit_total, unit_hit, unit_skipped = figures(
            counts, excluded, lambda point: unit_of(point.file) == unit)
        report.append(f"{unit:34} {figure_text(unit_total, unit_hit, 'line')}  "
                      f"{figure_text(unit_total, unit_hit, 'branch')}  "
                      f"{sum(unit_skipped.values())}")
        for name in files:
            if unit_of(name) != unit:
                continue
            file_total, file_hit, file_skipped = figures(counts, excluded,
                                                         lambda point: point.file == name)
            report.append(f"  {name:32} {figure_text(file_total, file_hit, 'line')}  "
                          f"{figure_text(file_total, file_hit, 'branch')}  "
                          f"{sum(file_skipped.values())}")
    report.append(f"{'total':34} {figure_text(total, hit, 'line')}  "
                  f"{figure_text(total, hit, 'branch')}  {sum(skipped.values())}")
    report.append("")
    unmeasured = [name for name in listed if name not in files and not left_out_reason(name)]
    if unmeasured:
        report += textwrap.wrap("Files of the RTL file list with no line or branch point (no "
                                "procedural code in the elaborated design): "
                                + ", ".join(unmeasured) + ".", WIDTH)
        report.append("")

    # UNCOVERED POINTS
    report.append("Uncovered points, largest first")
    report.append("")
    report.append("A point marked R sits on a return statement inside a function. The simulator")
    report.append("does not count such a point even when the return is taken, so it can show as")
    report.append("uncovered although the path ran.")
    report.append("")
    missed = collections.defaultdict(list)
    for point in sorted(counts):
        if counts[point] == 0 and point not in excluded:
            missed[point.file].append(point)
    for name in sorted(missed, key=lambda name: (-len(missed[name]), name)):
        report += textwrap.wrap(f"{name}: {len(missed[name])} points, lines "
                                f"{line_ranges(point.line for point in missed[name])}", WIDTH,
                                subsequent_indent="    ")
        for point in missed[name]:
            text = source_line(name, point.line)
            mark = "R" if re.search(r"\breturn\b", text) else " "
            report.append(f"  {point.line:5} {mark} {point.kind:6} {point.branch:9} {text[:66]}")
    if not missed:
        report.append("none")
    report.append("")

    # EXCLUSIONS
    report.append("Exclusions")
    report.append("")
    for rule in rules:
        span = f"{rule['first']}" + (f"-{rule['last']}" if rule["last"] != rule["first"] else "")
        hits = sum(counts[point] > 0 for point in rule["points"])
        report.append(f"{rule['file']} {span}{':' + rule['branch'] if rule['branch'] else ''}: "
                      f"{len(rule['points'])} points, {hits} hit. {rule['reason']}")
        report.append(f"  {source_line(rule['file'], rule['first'])[:80]}")
    if not rules:
        report.append("none")
    report.append("")

    # COVER POINTS
    report.append("Cover points")
    report.append("")
    report.append("This section lists every user cover point in the coverage data (cover")
    report.append("property and covergroup bins, from the RTL and the testbenches) with its hits")
    report.append("summed over the passed runs and the number of runs that hit it. Cover points")
    report.append("are listed, not gated.")
    report.append("")
    if covers:
        for place in sorted(covers):
            name, number, kind, label = place
            report.append(f"  {covers[place]:10} {cover_runs[place]:3} runs  {kind:10} "
                          f"{label}  ({name}:{number})")
        reached = sum(count > 0 for count in covers.values())
        report.append(f"  {reached} of {len(covers)} cover points hit")
    else:
        report.append("  none found in the coverage data")
    report.append("")

    # VERDICT
    failures = []
    summary = []
    for kind in METRICS:
        value = percent(hit[kind], total[kind])
        state = "met" if value >= TARGET else "MISSED"
        if value < TARGET:
            failures.append(f"{kind} coverage below {TARGET:g}%")
        summary.append(f"{kind} coverage: {value:.1f}% ({hit[kind]}/{total[kind]} points, "
                       f"{skipped[kind]} excluded), target {TARGET:g}%: {state}")
    for rule in stale:
        failures.append(f"{rule['where']}: exclusion matches no point")
    for rule in rules:
        if any(counts[point] > 0 for point in rule["points"]):
            failures.append(f"{rule['where']}: excluded code was reached, so it is not dead")
    if covers:
        summary.append(f"cover points: {sum(c > 0 for c in covers.values())} of {len(covers)} hit "
                       "(listed, no target)")
    else:
        summary.append("cover points: none in the coverage data")
    report += summary + [f"failed: {failure}" for failure in failures]
    report.append(f"Report time {time.time() - start:.1f} s.")

    (OUT / "report.txt").write_text("\n".join(report) + "\n")
    for line in summary:
        print(line)
    for failure in failures:
        print(f"failed: {failure}")
    print(f"report: {rel(OUT / 'report.txt')}, annotated sources: {rel(OUT / 'annotated')}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
