#!/usr/bin/env python3
# ============================================================================
# run.py : apply each mutant to a copy and run its test
# ============================================================================

import argparse
import glob
import os
import re
import resource
import shutil
import signal
import subprocess
import sys
import time

import table

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
MAX_WAIVED = 2
SUMMARY_COLUMNS = ["id", "unit", "kind", "operator", "target", "result", "verdict", "seconds", "cpu", "detail"]

# Make variables that must not leak from an outer make into the copy's make
MAKE_ENVIRONMENT = ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES", "MAKE_TERMOUT", "MAKE_TERMERR")


# ============================================================================
# Copies
# ============================================================================
def project_files(worktree):
    command = ["git", "-C", ROOT, "ls-files", "-z"]
    if worktree:
        command += ["--cached", "--others", "--exclude-standard"]
    listing = subprocess.run(command, capture_output=True, check=True).stdout.decode()
    return sorted({name for name in listing.split("\0") if name})


def make_copy(files, folder):
    if os.path.exists(folder):
        shutil.rmtree(folder)
    for name in files:
        source = os.path.join(ROOT, name)
        if not os.path.isfile(source):
            continue
        destination = os.path.join(folder, name)
        os.makedirs(os.path.dirname(destination), exist_ok=True)
        shutil.copy2(source, destination)


def clean_environment(folder):
    environment = dict(os.environ)
    for name in MAKE_ENVIRONMENT:
        environment.pop(name, None)
    # Paths under the copy reach the compiler cache relative to it
    environment["CCACHE_BASEDIR"] = folder
    return environment


def cpu_seconds():
    """User and system time of the runner and of every child it has waited for."""
    total = 0.0
    for who in (resource.RUSAGE_SELF, resource.RUSAGE_CHILDREN):
        usage = resource.getrusage(who)
        total += usage.ru_utime + usage.ru_stime
    return total


def run_limited(command, folder, log_path, limit):
    """Run a command in its own process group; return (status, seconds, timed out)."""
    start = time.monotonic()
    with open(log_path, "w", encoding="utf-8") as log:
        process = subprocess.Popen(
            command,
            cwd=folder,
            stdout=log,
            stderr=subprocess.STDOUT,
            env=clean_environment(folder),
            start_new_session=True,
        )
        try:
            status = process.wait(timeout=limit)
            timed_out = False
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            status = None
            timed_out = True
    return status, time.monotonic() - start, timed_out


def first_match(log_path, pattern):
    with open(log_path, encoding="utf-8", errors="replace") as handle:
        for text in handle:
            if re.search(pattern, text):
                return text.strip()[:160]
    return ""


# ============================================================================
# Build check
# ============================================================================
def file_lists(folder):
    lists = ["rtl/common.f"] + sorted(
        os.path.relpath(path, folder) for path in glob.glob(os.path.join(folder, "rtl/*/*.f"))
    )
    return [name for name in lists if os.path.isfile(os.path.join(folder, name))]


def build_check(args, folder, module, log_path):
    """Elaborate the mutated module alone, so that a compile error is never read as a kill."""
    command = [args.lint, "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style", "--top-module", module]
    for name in file_lists(folder):
        command += ["-f", name]
    status, _, timed_out = run_limited(command, folder, log_path, args.build_limit)
    return status == 0 and not timed_out


def module_of(path):
    with open(path, encoding="utf-8") as handle:
        match = re.search(r"^\s*module\s+(\w+)", handle.read(), re.MULTILINE)
    return match.group(1) if match else None


# ============================================================================
# Rows
# ============================================================================
def work_folder(args):
    """Every copy of one run is made in the same folder, so that the compiler
    cache finds the unchanged files of a build under the same paths."""
    return os.path.join(args.out, "work")


def make_command(args, target):
    # The copy builds in its own folder, whatever BUILD the outer make was given
    return ["make", "--no-print-directory", target, f"BUILD={os.path.join(work_folder(args), 'build')}"] + args.make_var


def run_baseline(args, files, targets):
    """Run the targets without a mutant in one make call, so that a build
    that two targets share is made and run once."""
    folder = work_folder(args)
    log_path = os.path.join(args.out, "logs", f"baseline-{'+'.join(targets)}.log")
    cpu = cpu_seconds()
    make_copy(files, folder)
    command = make_command(args, targets[0]) + targets[1:]
    status, seconds, timed_out = run_limited(command, folder, log_path, args.baseline_limit)
    passed = status == 0 and not timed_out
    print(f"baseline {' '.join(targets)}: {'passed' if passed else 'FAILED'} in {seconds:.0f} s, "
          f"{cpu_seconds() - cpu:.0f} s CPU", flush=True)
    return passed, seconds


def run_equivalence(args, folder, row, original):
    """Run the row's committed equivalence script against the unmutated file."""
    gold = os.path.join(folder, "build", "mutant_gold", row["file"])
    os.makedirs(os.path.dirname(gold), exist_ok=True)
    with open(gold, "w", encoding="utf-8") as handle:
        handle.write(original)
    log_path = os.path.join(args.out, "logs", f"{row['id']}.equiv.log")
    script = row["equivalent"]
    if script.endswith(".eqy"):
        if not os.path.isfile(os.path.join(folder, script)):
            return False
        command = [args.eqy, "-f", "-d", os.path.join("build", "mutant_equiv"), script]
    else:
        # Any other entry is a make target of the copy
        command = make_command(args, script) + [f"MUTANT_FILE={row['file']}",
                                                f"MUTANT_GOLD={os.path.relpath(gold, folder)}"]
    status, _, timed_out = run_limited(command, folder, log_path, args.build_limit * 4)
    return status == 0 and not timed_out


def apply_row(row, path):
    """Write the row's new text into path; return (line number, original text) or None."""
    if not os.path.isfile(path):
        return None
    with open(path, encoding="utf-8") as handle:
        original = handle.read()
    lines = original.split("\n")
    number = int(row["line"])
    if number > len(lines) or lines[number - 1] != row["old"]:
        # Edits above the line move it; a single exact copy elsewhere is still the line
        matches = [index + 1 for index, text in enumerate(lines) if text == row["old"]]
        if len(matches) != 1:
            return None
        number = matches[0]
    lines[number - 1] = row["new"]
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    return number, original


def run_equivalence_only(args, files, row):
    """Prove one row equivalent without running its test."""
    folder = work_folder(args)
    make_copy(files, folder)
    applied = apply_row(row, os.path.join(folder, row["file"]))
    if applied is None:
        return "line-gone", 0.0
    start = time.monotonic()
    proved = run_equivalence(args, folder, row, applied[1])
    seconds = time.monotonic() - start
    return ("equivalent" if proved else "FAIL"), seconds


def run_row(args, files, row, limit):
    folder = work_folder(args)
    logs = os.path.join(args.out, "logs")
    test_log = os.path.join(logs, f"{row['id']}.test.log")
    cpu = cpu_seconds()
    make_copy(files, folder)
    path = os.path.join(folder, row["file"])

    result, detail, seconds = "", "", 0.0
    original = ""
    applied = apply_row(row, path)
    if applied is None:
        result, detail = "line-gone", "old text not found once in the file"
    else:
        number, original = applied
        if number != int(row["line"]):
            detail = f"line moved from {row['line']} to {number}"
        with open(os.path.join(logs, f"{row['id']}.diff"), "w", encoding="utf-8") as handle:
            handle.write(f"--- {row['file']}:{number}\n-{row['old']}\n+{row['new']}\n")

        module = module_of(path)
        build_log = os.path.join(logs, f"{row['id']}.build.log")
        if module is None or not build_check(args, folder, module, build_log):
            result, detail = "no-build", first_match(build_log, r"%Error") if module else "no module"
        else:
            status, seconds, timed_out = run_limited(make_command(args, row["target"]), folder, test_log, limit)
            if timed_out:
                result, detail = "timeout", f"no result within {limit:.0f} s"
            elif status == 0:
                result = "survived"
            elif first_match(test_log, r"Exiting due to|^make: \*\*\* \[[^\]]*/obj/[^\]]*\] Error"):
                # The unit's own build refused the mutant, which is no kill
                result, detail = "no-build", first_match(test_log, r"^%Warning-|^%Error")
            else:
                result = "killed"
                detail = first_match(test_log, r"(^|\s)(FAIL|ERROR|Error|Fatal|FATAL)\b|Assertion failed|watchdog|mismatch")

    verdict = "ok"
    if result == "survived" and row["equivalent"] and args.defer_proofs:
        verdict, detail = "deferred", f"proof {row['equivalent']} left to mutants-equiv"
    elif result in ("survived", "timeout"):
        if row["equivalent"]:
            verdict = "equivalent" if run_equivalence(args, folder, row, original) else "FAIL"
            if verdict == "FAIL":
                detail = f"equivalence not proved by {row['equivalent']}"
        elif row["waiver"]:
            verdict = "waived"
        else:
            verdict = "FAIL"
    elif result == "killed" and row["equivalent"]:
        verdict, detail = "FAIL", "killed, so the equivalence claim is wrong"
    elif result in ("no-build", "line-gone"):
        verdict = "remove"

    if args.keep:
        shutil.copytree(folder, os.path.join(args.out, row["id"]), symlinks=True, dirs_exist_ok=True)
    return {
        "id": row["id"],
        "unit": row["unit"],
        "kind": row["kind"],
        "operator": row["operator"],
        "target": row["target"],
        "result": result,
        "verdict": verdict,
        "seconds": f"{seconds:.0f}",
        "cpu": f"{cpu_seconds() - cpu:.0f}",
        "detail": detail,
    }


# ============================================================================
# Campaign
# ============================================================================
def main():
    parser = argparse.ArgumentParser(description="Run the mutation table against the unit tests.")
    parser.add_argument("--table", default=os.path.join(ROOT, "dv/mutants/mutants.tsv"))
    parser.add_argument("--out", default=os.path.join(ROOT, "build/mutants"))
    parser.add_argument("--summary", help="summary file, default OUT/summary.tsv")
    parser.add_argument("--unit", action="append", default=[], help="run only this unit's rows")
    parser.add_argument("--id", action="append", default=[], help="run only this row")
    parser.add_argument("--limit", type=float, help="wall-clock seconds per test run")
    parser.add_argument("--baseline-limit", type=float, default=3600.0)
    parser.add_argument("--build-limit", type=float, default=300.0)
    parser.add_argument("--make-var", action="append", default=[], help="NAME=VALUE for the copy's make")
    parser.add_argument("--lint", default="verilator", help="compiler for the build check")
    parser.add_argument("--eqy", default="eqy")
    parser.add_argument("--worktree", action="store_true", help="copy untracked files too")
    parser.add_argument("--keep", action="store_true", help="keep the copies")
    parser.add_argument("--record", action="store_true", help="write results into the table")
    parser.add_argument("--equiv", action="store_true", help="only prove the rows named equivalent")
    parser.add_argument("--defer-proofs", action="store_true",
                        help="pass a survivor that names a proof, leaving the proof to --equiv")
    args = parser.parse_args()
    args.out = os.path.abspath(args.out)
    summary_path = args.summary or os.path.join(args.out, "summary.tsv")

    notes, rows = table.read(args.table)
    selected = [
        row for row in rows
        if (not args.unit or row["unit"] in args.unit) and (not args.id or row["id"] in args.id)
    ]
    if not selected:
        print("mutants: no rows selected")
        return 1 if rows else 0

    os.makedirs(os.path.join(args.out, "logs"), exist_ok=True)
    files = project_files(args.worktree)
    failures = []

    if args.equiv:
        proofs = [row for row in selected if row["equivalent"]]
        if not proofs:
            print("mutants-equiv: no row names an equivalence proof")
            return 1
        for row in proofs:
            verdict, seconds = run_equivalence_only(args, files, row)
            print(f"{row['id']} {row['file']}:{row['line']} {verdict} in {seconds:.0f} s "
                  f"(log {os.path.relpath(os.path.join(args.out, 'logs', row['id'] + '.equiv.log'))})")
            if verdict != "equivalent":
                failures.append(f"{row['id']} {verdict}")
        for text in failures:
            print(f"mutants-equiv: FAIL {text}")
        return 1 if failures else 0

    waived = [row["id"] for row in rows if row["waiver"]]
    if len(waived) > MAX_WAIVED:
        failures.append(f"{len(waived)} rows waived, at most {MAX_WAIVED} allowed")

    # One baseline for all targets, and one per target only to name a failure
    targets = sorted({row["target"] for row in selected})
    passed, seconds = run_baseline(args, files, targets)
    baseline = {target: (passed, seconds) for target in targets}
    if not passed and len(targets) > 1:
        baseline = {target: run_baseline(args, files, [target]) for target in targets}
    limits = {}
    baseline_ok = {}
    for target, (passed, seconds) in baseline.items():
        baseline_ok[target] = passed
        limits[target] = args.limit or max(120.0, 3 * seconds + 60)
        if not passed:
            failures.append(f"{target} fails without any mutant")

    results = []
    for row in selected:
        if not baseline_ok[row["target"]]:
            outcome = dict.fromkeys(SUMMARY_COLUMNS, "")
            outcome.update(id=row["id"], unit=row["unit"], kind=row["kind"], operator=row["operator"],
                           target=row["target"], result="not-run", verdict="FAIL",
                           detail="test fails without the mutant")
        else:
            outcome = run_row(args, files, row, limits[row["target"]])
        results.append(outcome)
        print(f"{outcome['id']} {outcome['target']:12} {outcome['result']:9} {outcome['verdict']:10} "
              f"{outcome['seconds']:>4} s {outcome['cpu']:>4} s CPU  {outcome['detail']}", flush=True)
        if outcome["verdict"] == "FAIL" and outcome["result"] != "not-run":
            failures.append(f"{outcome['id']} {outcome['result']}: {outcome['detail'] or 'not caught'}")

    with open(summary_path, "w", encoding="utf-8") as handle:
        handle.write("\t".join(SUMMARY_COLUMNS) + "\n")
        for outcome in results:
            handle.write("\t".join(outcome[name].replace("\t", " ") for name in SUMMARY_COLUMNS) + "\n")

    if args.record:
        found = {outcome["id"]: outcome["result"] for outcome in results}
        for row in rows:
            row["result"] = found.get(row["id"], row["result"])
        table.write(args.table, notes, rows)

    counts = {}
    for outcome in results:
        counts[outcome["result"]] = counts.get(outcome["result"], 0) + 1
    print("mutants: " + ", ".join(f"{count} {name}" for name, count in sorted(counts.items())))
    print(f"mutants: summary in {os.path.relpath(summary_path)}")
    for text in failures:
        print(f"mutants: FAIL {text}")
    if not args.keep:
        shutil.rmtree(work_folder(args), ignore_errors=True)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
