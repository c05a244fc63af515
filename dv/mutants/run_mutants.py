#!/usr/bin/env python3
import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
MUTANTS = ROOT / "dv" / "mutants"
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "test", "old", "new"]
MAX_WAIVERS = 2

# Evidence in a test log that the test itself failed
KILL_MARKS = re.compile(r"^RESULT FAIL.*|Assertion failed|%Error: .*[Aa]ssert|\$stop|\$fatal",
                        re.MULTILINE)


def read_tsv(path, columns):
    if not path.exists():
        return []
    lines = path.read_text().splitlines()
    rows = []
    for text in lines[1:]:
        if not text.strip():
            continue
        fields = text.split("\t")
        if len(fields) != len(columns):
            sys.exit(f"malformed row in {path.name}: {text}")
        rows.append(dict(zip(columns, fields)))
    return rows


def make_copy(scratch, name):
    """Copies the sources a test needs into the scratch folder, never touching the product tree."""
    target = scratch / name
    if target.exists():
        shutil.rmtree(target)
    target.mkdir(parents=True)
    ignore = shutil.ignore_patterns("__pycache__", "*.pyc")
    for folder in ("rtl", "dv", "sw"):
        if (ROOT / folder).is_dir():
            shutil.copytree(ROOT / folder, target / folder, ignore=ignore)
    shutil.copy2(ROOT / "Makefile", target / "Makefile")
    return target


def compiler_cache(scratch):
    """Environment that lets every copy share one compiler cache, where ccache is installed.

    A mutant changes one line, so nearly every file Verilator writes for it is the same as in
    the baseline build of its unit, and the cache compiles only the rest."""
    env = dict(os.environ)
    if shutil.which("ccache"):
        scratch = scratch.resolve()
        env.update(OBJCACHE="ccache", CCACHE_DIR=str(scratch / "ccache"), CCACHE_BASEDIR=str(scratch))
    else:
        print("ccache is not installed, every copy compiles in full")
    return env


def run_test(copy, test, timeout, env):
    """Runs one make target in a copy and classifies the outcome."""
    name = test[len("test-"):] if test.startswith("test-") else test
    # make runs in its own process group, so a time-out also stops the compiler or simulator
    process = subprocess.Popen(["make", "-C", str(copy), test, "BUILD=build"],
                               stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                               start_new_session=True, env=env)
    try:
        output, _ = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        return "timeout", "make exceeded the wall-clock limit"
    (copy / "make.log").write_text(output)
    if process.returncode != 0:
        return "no build", f"make exit {process.returncode}, see {copy}/make.log"
    status_file = copy / "build" / "results" / f"{name}.status"
    log_file = copy / "build" / "results" / f"{name}.log"
    if not status_file.exists():
        return "no result", f"no status from {test}"
    status = status_file.read_text().strip()
    if status == "pass":
        return "pass", ""
    if "time-out" in status:
        return "timeout", status
    log = log_file.read_text(errors="replace") if log_file.exists() else ""
    mark = KILL_MARKS.search(log)
    if mark:
        return "fail", mark.group(0)[:60]
    return "error", f"{status} without a test failure in the log"


def run_baseline(scratch, test, timeout, env):
    copy = make_copy(scratch, "baseline-" + re.sub(r"\W", "_", test))
    return run_test(copy, test, timeout, env)


def run_row(scratch, row, timeout, env):
    copy = make_copy(scratch, row["id"])
    path = copy / row["file"]
    if not path.exists():
        return "line gone", f"{row['file']} does not exist"
    lines = path.read_text().split("\n")
    number = int(row["line"])
    if not (0 < number <= len(lines)) or lines[number - 1] != row["old"]:
        return "line gone", f"{row['file']}:{number} no longer holds the old text"
    lines[number - 1] = row["new"]
    path.write_text("\n".join(lines))
    outcome, detail = run_test(copy, row["test"], timeout, env)
    if outcome == "fail":
        return "killed", detail
    if outcome == "pass":
        return "survived", ""
    return outcome, detail


def main():
    parser = argparse.ArgumentParser(description="Run the mutants of the given units against their tests.")
    parser.add_argument("--units", default="", help="space-separated unit names, or all")
    parser.add_argument("--ids", default="", help="space-separated row ids, to run a few rows only")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=1200, help="wall-clock seconds per make run")
    parser.add_argument("--table", type=Path, default=MUTANTS / "mutants.tsv")
    parser.add_argument("--scratch", type=Path, default=ROOT / "build" / "mutants")
    args = parser.parse_args()

    rows = read_tsv(args.table, COLUMNS)
    waivers = {row["id"]: row["reason"] for row in read_tsv(MUTANTS / "waivers.tsv", ["id", "reason"])}
    if len(waivers) > MAX_WAIVERS:
        sys.exit(f"{len(waivers)} waivers, at most {MAX_WAIVERS} are allowed")
    units = args.units.split()
    ids = args.ids.split()
    selected = [row for row in rows
                if ("all" in units or row["unit"] in units) and (not ids or row["id"] in ids)]
    if not selected:
        sys.exit(f"no mutant rows selected for units '{args.units}'")

    # Each test must pass on the unmodified sources, or a kill means nothing
    env = compiler_cache(args.scratch)
    tests = sorted({row["test"] for row in selected})
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        baselines = dict(zip(tests, pool.map(lambda test: run_baseline(args.scratch, test, args.timeout, env),
                                             tests)))
    broken = [test for test in tests if baselines[test][0] != "pass"]
    for test in broken:
        print(f"baseline {test}: {baselines[test][0]} {baselines[test][1]}")
    runnable = [row for row in selected if row["test"] not in broken]

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        outcomes = dict(zip([row["id"] for row in runnable],
                            pool.map(lambda row: run_row(args.scratch, row, args.timeout, env), runnable)))

    # REPORT
    killed = survived = problems = 0
    print(f"{'id':5} {'unit':11} {'test':24} {'result':18} detail")
    for row in selected:
        result, detail = outcomes.get(row["id"], ("not run", "baseline test fails"))
        if result == "killed":
            killed += 1
        elif result == "survived":
            survived += 1
            if row["id"] in waivers:
                result, detail = "survived (waived)", waivers[row["id"]]
            else:
                problems += 1
        else:
            problems += 1
        print(f"{row['id']:5} {row['unit']:11} {row['test']:24} {result:18} {detail}")
    print(f"{killed} killed, {survived} survived")
    sys.exit(1 if problems or broken else 0)


if __name__ == "__main__":
    main()
