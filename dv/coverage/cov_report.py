#!/usr/bin/env python3
# ============================================================================
# cov_report.py : merges Verilator coverage and checks the RTL's totals
# ============================================================================

import argparse
import fnmatch
import glob
import os
import re
import subprocess
import sys
from collections import defaultdict

# Decision arms among Verilator's point labels
BRANCH_LABELS = {"if", "else", "elsif", "cond_then", "cond_else", "case"}

# Files under rtl/back/ are reported by the unit their name carries
BACK_UNITS = ("blend", "hfill", "wr")


# ============================================================================
# Input files
# ============================================================================
def fail(message):
    print(f"coverage: FAIL, {message}")
    sys.exit(1)


def read_exclusions(path, root):
    """Returns (file pattern, first, last, reason) rules and region rules."""
    ranges, regions = [], []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split(None, 1)
            if len(fields) < 2 or len(fields[1].strip()) < 10:
                fail(f"{path}:{number} has no reason")
            target, reason = fields[0], fields[1].strip()
            if target.startswith("region:"):
                regions.append((target[len("region:"):], reason, number))
                continue
            if "#" in target:
                name, function = target.split("#", 1)
                first, last = function_lines(root, name, function)
                if not first:
                    fail(f"{path}:{number} names no function {function} in {name}")
                ranges.append((name, first, last, reason, number))
                continue
            match = re.fullmatch(r"([^:]+)(?::(\d+)(?:-(\d+))?)?", target)
            if not match:
                fail(f"{path}:{number} cannot be parsed")
            first = int(match.group(2)) if match.group(2) else 1
            last = int(match.group(3)) if match.group(3) else (first if match.group(2) else 10**9)
            if not glob.glob(os.path.join(root, match.group(1))):
                fail(f"{path}:{number} names no file ({match.group(1)})")
            ranges.append((match.group(1), first, last, reason, number))
    return ranges, regions


def function_lines(root, name, function):
    """First and last line of a function or task declared in one file."""
    first = 0
    if not os.path.exists(os.path.join(root, name)):
        return 0, 0
    with open(os.path.join(root, name)) as handle:
        for number, text in enumerate(handle, 1):
            if not first and re.search(rf"\b(function|task)\b.*\b{re.escape(function)}\s*\(", text):
                first = number
            elif first and re.match(r"\s*end(function|task)\b", text):
                return first, number
    return 0, 0


def region_lines(root, files, marker):
    """Lines of each file from `ifndef MARKER to its `else or `endif."""
    lines = {}
    for name in files:
        inside, depth, found = False, 0, set()
        with open(os.path.join(root, name)) as handle:
            for number, text in enumerate(handle, 1):
                word = text.strip()
                if not inside:
                    if re.match(rf"`ifndef\s+{re.escape(marker)}\b", word):
                        inside, depth = True, 1
                        found.add(number)
                    continue
                if re.match(r"`(ifdef|ifndef)\b", word):
                    depth += 1
                elif depth == 1 and re.match(r"`(else|elsif)\b", word):
                    inside = False
                    continue
                elif word.startswith("`endif"):
                    depth -= 1
                    inside = depth > 0
                found.add(number)
        lines[name] = found
    return lines


def read_cover_points(path):
    points = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            fields = [field.strip() for field in text.split("|")]
            if len(fields) != 4:
                fail(f"{path}:{number} needs four fields")
            points.append(fields + [number])
    return points


def parse_points(path):
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="latin-1") as handle:
        for text in handle:
            if text.startswith("#"):
                continue
            match = pattern.match(text.rstrip("\n"))
            if not match:
                fail(f"{path}: line not understood: {text[:80]!r}")
            fields = {}
            for item in match.group(1).split("\001"):
                if item:
                    key, _, value = item.partition("\002")
                    fields[key] = value
            points.append((fields, int(match.group(2))))
    return points


# ============================================================================
# Grouping
# ============================================================================
def rtl_name(root, name):
    full = os.path.normpath(name if os.path.isabs(name) else os.path.join(root, name))
    relative = os.path.relpath(full, root)
    return relative if relative.startswith("rtl" + os.sep) else None


def unit_of(name):
    parts = name.split(os.sep)
    if len(parts) == 2:
        return "top"
    if parts[1] == "back":
        for unit in BACK_UNITS:
            if parts[-1].startswith(f"fdb_{unit}"):
                return unit
    return parts[1]


def source_lines(fields):
    spans = fields.get("S")
    if not spans:
        return [int(fields["l"])]
    lines = []
    for span in spans.split(","):
        first, _, last = span.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return lines


def ranges_of(numbers, gap=3):
    numbers = sorted(numbers)
    spans = []
    for number in numbers:
        if spans and number - spans[-1][1] <= gap:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return spans


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


# ============================================================================
# Report
# ============================================================================
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", required=True)
    parser.add_argument("--data", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--expect", default="")
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--cover-points", required=True)
    parser.add_argument("--target", type=float, required=True)
    args = parser.parse_args()
    root = os.path.abspath(args.root)
    os.makedirs(args.out, exist_ok=True)

    # Merge the data of the expected runs only, so that copies and runs of
    # other builds under the same folder are never counted
    expected = args.expect.split()
    if expected:
        inputs = [os.path.join(args.data, folder, "coverage.dat") for folder in expected]
    else:
        inputs = sorted(glob.glob(os.path.join(args.data, "**", "coverage.dat"), recursive=True))
        inputs = [name for name in inputs if not name.startswith(os.path.abspath(args.out))]
    if not inputs:
        fail(f"no coverage.dat under {args.data}")
    missing = [folder for folder in expected if not os.path.exists(os.path.join(args.data, folder, "coverage.dat"))]
    if missing:
        fail("no coverage data from " + ", ".join(missing))

    # Data older than the RTL comes from an earlier design
    sources = [path for path in glob.glob(os.path.join(root, "rtl", "**", "*"), recursive=True) if os.path.isfile(path)]
    newest = max((os.path.getmtime(path) for path in sources), default=0.0)
    stale = [os.path.relpath(name, args.data) for name in inputs if os.path.getmtime(name) < newest]
    if stale:
        fail("coverage data older than the RTL: " + ", ".join(stale[:5]) + (" and more" if len(stale) > 5 else ""))
    merged = os.path.join(args.out, "merged.dat")
    result = subprocess.run(["verilator_coverage", "--write", merged] + inputs,
                            capture_output=True, text=True)
    if result.returncode != 0 or not os.path.exists(merged):
        fail("verilator_coverage could not merge the data: " + result.stderr.strip()[-400:])
    subprocess.run(["verilator_coverage", "--write-info", os.path.join(args.out, "merged.info"), merged],
                   capture_output=True, text=True)
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(args.out, "annotated"),
                    "--annotate-min", "1", merged], capture_output=True, text=True, cwd=root)
    with open(os.path.join(args.out, "inputs.txt"), "w") as handle:
        handle.write("\n".join(os.path.relpath(name, root) for name in inputs) + "\n")

    # Points of the RTL, summed over instances and builds
    ranges, regions = read_exclusions(args.exclude, root)
    lines = defaultdict(dict)
    arms = defaultdict(dict)
    user = defaultdict(int)
    for fields, count in parse_points(merged):
        name = rtl_name(root, fields.get("f", ""))
        kind = fields.get("t", "")
        if kind == "user":
            # Cover properties may sit in bind modules outside rtl/
            user[(fields.get("f", ""), fields.get("h", "").split(".")[-1])] += count
            continue
        if name is None:
            continue
        if kind not in ("line", "branch"):
            continue
        for number in source_lines(fields):
            lines[name][number] = max(lines[name].get(number, 0), count)
        if fields.get("o") in BRANCH_LABELS:
            key = (int(fields["l"]), fields.get("n", ""), fields.get("o"), fields.get("S", ""))
            arms[name][key] = arms[name].get(key, 0) + count
    if not lines:
        fail("the data holds no point of rtl/")

    # Exclusions
    region_sets = {marker: region_lines(root, lines.keys(), marker) for marker, _, _ in regions}
    used = defaultdict(int)

    def excluded(name, number):
        for pattern, first, last, _, rule in ranges:
            if fnmatch.fnmatch(name, pattern) and first <= number <= last:
                used[("range", rule)] += 1
                return True
        for marker, _, rule in regions:
            if number in region_sets[marker][name]:
                used[("region", rule)] += 1
                return True
        return False

    excluded_lines = excluded_arms = 0
    for name in list(lines):
        for number in list(lines[name]):
            if excluded(name, number):
                del lines[name][number]
                excluded_lines += 1
        for key in list(arms[name]):
            if excluded(name, key[0]):
                del arms[name][key]
                excluded_arms += 1
    for pattern, _, _, _, rule in ranges:
        if not used[("range", rule)]:
            fail(f"exclusion on line {rule} of {args.exclude} ({pattern}) matches no point")
    for marker, _, rule in regions:
        if not used[("region", rule)]:
            fail(f"exclusion on line {rule} of {args.exclude} ({marker}) matches no point")

    # Totals per unit
    table = defaultdict(lambda: [0, 0, 0, 0])
    for name in lines:
        row = table[unit_of(name)]
        row[0] += sum(1 for count in lines[name].values() if count)
        row[1] += len(lines[name])
        row[2] += sum(1 for count in arms[name].values() if count)
        row[3] += len(arms[name])
    total = [sum(row[index] for row in table.values()) for index in range(4)]

    report = []
    report.append(f"{'unit':<8} {'lines':>15} {'%':>7} {'branches':>15} {'%':>7}")
    for unit in sorted(table):
        row = table[unit]
        report.append(f"{unit:<8} {row[0]:>7}/{row[1]:<7} {percent(row[0], row[1]):>7.1f} "
                      f"{row[2]:>7}/{row[3]:<7} {percent(row[2], row[3]):>7.1f}")
    report.append(f"{'total':<8} {total[0]:>7}/{total[1]:<7} {percent(total[0], total[1]):>7.1f} "
                  f"{total[2]:>7}/{total[3]:<7} {percent(total[2], total[3]):>7.1f}")
    report.append(f"{len(inputs)} data files, {excluded_lines} lines and {excluded_arms} branches excluded")

    # Largest uncovered areas
    areas = []
    for name in lines:
        missed = [number for number, count in lines[name].items() if not count]
        missed += [key[0] for key, count in arms[name].items() if not count]
        for first, last in ranges_of(set(missed)):
            size = sum(1 for number in set(missed) if first <= number <= last)
            areas.append((size, name, first, last))
    areas.sort(key=lambda area: (-area[0], area[1], area[2]))
    report.append("")
    report.append("largest uncovered areas (lines and branch arms missed)")
    for size, name, first, last in areas[:25]:
        report.append(f"  {name}:{first}-{last}  {size}")

    # Cover points
    report.append("")
    report.append("cover points")
    points_ok = True
    for plan, event, where, pattern, _ in read_cover_points(args.cover_points):
        label = f"{plan}: {event}"
        if where == "-":
            report.append(f"  not counted  {label} ({pattern})")
            points_ok = False
            continue
        if where == "user":
            hits = sum(count for (_, point), count in user.items() if point == pattern)
            found = any(point == pattern for (_, point) in user)
        else:
            hits, found = 0, False
            logs = sorted({log for item in where.split() for log in glob.glob(os.path.join(args.data, item))})
            for log in logs:
                with open(log, errors="replace") as handle:
                    for match in re.finditer(pattern, handle.read(), re.MULTILINE):
                        found = True
                        hits += int(match.group(1)) if match.groups() else 1
        if not found:
            report.append(f"  no result    {label}")
            points_ok = False
        elif hits == 0:
            report.append(f"  missed       {label}")
            points_ok = False
        else:
            report.append(f"  hit {hits:<8} {label}")

    # Verdict
    line_ok = percent(total[0], total[1]) >= args.target
    branch_ok = percent(total[2], total[3]) >= args.target
    report.append("")
    report.append(f"coverage: lines {percent(total[0], total[1]):.1f}% and branches "
                  f"{percent(total[2], total[3]):.1f}% against {args.target:.0f}%")
    if not (line_ok and branch_ok):
        report.append("coverage: FAIL, the total is below the target")
    if not points_ok:
        report.append("coverage: FAIL, a cover point of the plan is not hit or not counted")
    text = "\n".join(report) + "\n"
    with open(os.path.join(args.out, "summary.txt"), "w") as handle:
        handle.write(text)
    print(text, end="")
    return 0 if line_ok and branch_ok and points_ok else 1


if __name__ == "__main__":
    sys.exit(main())
