#!/usr/bin/env python3
import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "mutants.csv"
LEAVES = ("build error", "line gone")
WORK = REPO / "build" / "mutants"
PYTHON = REPO / "build" / "venv" / "bin" / "python"
COPIED = ["rtl", "dv"]
EQY = Path(__file__).resolve().parent / "eqy"
MAX_WAIVED = 2
SIM_STARTED = re.compile(r"Running on Verilator|cocotb\.regression|TESTS=\d+")


def read_table(table):
    with table.open(newline="") as handle:
        lines = handle.readlines()
    notes = [line for line in lines if line.startswith("#")]
    reader = csv.DictReader(line for line in lines if not line.startswith("#"))
    return notes, reader.fieldnames, list(reader)


def write_table(table, notes, fields, rows):
    with table.open("w", newline="") as handle:
        handle.writelines(notes)
        writer = csv.DictWriter(handle, fields, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def snapshot():
    """Copy the tree once, so every run sees the same RTL while others edit it."""
    folder = WORK / "source"
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    for name in COPIED:
        shutil.copytree(REPO / name, folder / name,
                        ignore=shutil.ignore_patterns("__pycache__", "*.pyc", "sim_build"))


def make_copy(folder):
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    for name in COPIED:
        shutil.copytree(WORK / "source" / name, folder / name)


def apply(folder, row):
    """Replace the recorded line in the copy. Returns None or the reason it failed."""
    path = folder / row["file"]
    if not path.exists():
        return "line gone"
    lines = path.read_text().split("\n")
    wanted = int(row["line"]) - 1
    matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return "line gone"
    index = min(matches, key=lambda candidate: (abs(candidate - wanted), candidate))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    path.write_text("\n".join(lines))
    return None


def run_test(folder, test, timeout, log):
    command = [str(PYTHON), "-m", "pytest", "-x", "-q", "-p", "no:cacheprovider", "--tb=short", test]
    env = dict(os.environ, PYTHONDONTWRITEBYTECODE="1")
    started = time.monotonic()
    with log.open("w") as output:
        process = subprocess.Popen(command, cwd=folder, env=env, stdout=output,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    return code, time.monotonic() - started


def verdict(code, log):
    # A failure counts only once the simulation has started, so a mutant that
    # breaks the Verilator build is never a kill
    if code is None:
        return "timeout"
    text = log.read_text(errors="replace")
    if code == 0:
        return "passed"
    if code == 1:
        return "failed" if SIM_STARTED.search(text) else "build error"
    return f"pytest error {code}"


def safe_name(test):
    return re.sub(r"[^\w.-]+", "_", test).strip("_")


def run_baseline(test, timeout, keep):
    """Run a named test once without a mutant."""
    folder = WORK / "baseline" / safe_name(test)
    make_copy(folder)
    log = WORK / f"baseline_{safe_name(test)}.log"
    code, seconds = run_test(folder, test, timeout, log)
    if not keep:
        shutil.rmtree(folder, ignore_errors=True)
    return verdict(code, log), seconds


def run_mutant(row, timeout, keep):
    folder = WORK / row["id"]
    make_copy(folder)
    problem = apply(folder, row)
    if problem:
        return problem, 0.0
    log = WORK / f"{row['id']}.log"
    code, seconds = run_test(folder, row["test"], timeout, log)
    outcome = verdict(code, log)
    if not keep:
        shutil.rmtree(folder, ignore_errors=True)
    outcome = {"passed": "survived", "failed": "killed"}.get(outcome, outcome)
    if outcome == "survived" and (EQY / f"{row['id']}.eqy").exists():
        outcome = f"survived, {prove_equivalent(row, timeout)}"
    return outcome, seconds


def prove_equivalent(row, timeout):
    """Run dv/mutants/eqy/<id>.eqy on gold/ (the snapshot) and gate/ (the mutant)."""
    config = EQY / f"{row['id']}.eqy"
    folder = WORK / f"eqy_{row['id']}"
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    shutil.copytree(WORK / "source" / "rtl", folder / "gold" / "rtl")
    shutil.copytree(WORK / "source" / "rtl", folder / "gate" / "rtl")
    shutil.copytree(EQY, folder / "eqy")
    problem = apply(folder / "gate", row)
    if problem:
        return problem
    log = WORK / f"eqy_{row['id']}.log"
    with log.open("w") as output:
        try:
            code = subprocess.run(["eqy", "-f", str(folder / "eqy" / config.name)], cwd=folder,
                                  stdout=output, stderr=subprocess.STDOUT, timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            return "eqy timeout"
        except FileNotFoundError:
            return "eqy missing"
    return "equivalent (eqy)" if code == 0 else "eqy failed"


def main():
    parser = argparse.ArgumentParser(description="Run each mutant of mutants.csv on a copy of the repository.")
    parser.add_argument("ids", nargs="*", help="mutant ids, all rows when none are given")
    parser.add_argument("-j", "--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=float, default=900.0, help="wall-clock limit per test in seconds")
    parser.add_argument("--no-baseline", action="store_true", help="skip the runs without a mutant")
    parser.add_argument("--record", action="store_true", help="write the results into mutants.csv")
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--baseline-only", action="store_true", help="run the named tests without mutants")
    parser.add_argument("--keep", action="store_true", help="keep the mutated copies")
    args = parser.parse_args()

    if not args.table.exists():
        print(f"{args.table} is missing", file=sys.stderr)
        return 2
    if not PYTHON.exists():
        print(f"{PYTHON.relative_to(REPO)} is missing (make venv)", file=sys.stderr)
        return 2
    notes, fields, rows = read_table(args.table)
    selected = [row for row in rows if not args.ids or row["id"] in args.ids]
    unknown = set(args.ids) - {row["id"] for row in rows}
    if unknown:
        print(f"unknown ids: {' '.join(sorted(unknown))}", file=sys.stderr)
        return 2
    waived_rows = [row for row in rows if row.get("waiver", "").strip()]
    if len(waived_rows) > MAX_WAIVED:
        print(f"{len(waived_rows)} rows carry a waiver, at most {MAX_WAIVED} may", file=sys.stderr)
        return 2

    WORK.mkdir(parents=True, exist_ok=True)
    started = time.monotonic()

    snapshot()
    tests = sorted({row["test"] for row in selected})

    # RUNS
    # Baselines go first in the queue. Mutants of a test whose baseline fails
    # are reported as such afterwards, so nobody waits for the baselines.
    base = {}
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {}
        if not args.no_baseline:
            for test in tests:
                futures[pool.submit(run_baseline, test, args.timeout, args.keep)] = ("baseline", test)
        if not args.baseline_only:
            for row in selected:
                futures[pool.submit(run_mutant, row, args.timeout, args.keep)] = ("mutant", row)
        for future in concurrent.futures.as_completed(futures):
            kind, item = futures[future]
            outcome, seconds = future.result()
            if kind == "baseline":
                base[item] = outcome
                print(f"baseline {item}: {outcome} ({seconds:.0f} s)", flush=True)
            else:
                results[item["id"]] = (outcome, seconds)
                print(f"{item['id']} {item['unit']} {item['kind']} {item['operator']}: {outcome} "
                      f"({seconds:.0f} s)", flush=True)

    if args.baseline_only:
        return 0 if all(outcome == "passed" for outcome in base.values()) else 1
    for row in selected:
        if base.get(row["test"], "passed") != "passed":
            results[row["id"]] = (f"baseline {base[row['test']]}", results[row["id"]][1])

    # REPORT
    passed = 0
    failed = 0
    with (WORK / "results.csv").open("w", newline="") as handle:
        writer = csv.writer(handle, lineterminator="\n")
        writer.writerow(["id", "unit", "kind", "operator", "test", "result", "seconds"])
        for row in selected:
            outcome, seconds = results[row["id"]]
            writer.writerow([row["id"], row["unit"], row["kind"], row["operator"], row["test"],
                             outcome, f"{seconds:.0f}"])
            waived = outcome == "survived" and row.get("waiver", "").strip()
            if outcome in ("killed", "survived, equivalent (eqy)") or waived:
                passed += 1
            else:
                failed += 1
                print(f"FAIL {row['id']}: {outcome}  {row['file']}:{row['line']}  {row['old']}  ->  {row['new']}")
            if args.record:
                row["result"] = "survived (waived)" if waived else outcome

    # A row that does not build or whose line is gone leaves the table, and
    # removed.csv keeps it so that a later draw never takes its line again
    if args.record:
        leaving = [row for row in rows if row["result"] in LEAVES]
        if leaving:
            removed = args.table.parent / "removed.csv"
            new_file = not removed.exists()
            with removed.open("a", newline="") as handle:
                writer = csv.DictWriter(handle, fields, lineterminator="\n")
                if new_file:
                    writer.writeheader()
                writer.writerows(leaving)
        write_table(args.table, notes, fields, [row for row in rows if row not in leaving])
    minutes = (time.monotonic() - started) / 60
    print(f"{len(selected)} mutants in {minutes:.1f} min with -j {args.jobs}")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
