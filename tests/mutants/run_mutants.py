#!/usr/bin/env python3
# Mutation run: applies each one-line fault of the table to its own copy of the
# tree, builds and runs the table's test there, and prints killed or survived.
# An unmutated copy runs every test of the table alongside and must pass.
import argparse
import concurrent.futures
import csv
import os
import shutil
import signal
import subprocess
import sys
from pathlib import Path

TREE = ["rtl", "tests", "Makefile"]
CLASSES = {"control": 15, "data": 15}
MAX_WAIVED = 2


def read_table(path):
    lines = [line for line in Path(path).read_text().splitlines() if line and not line.startswith("#")]
    rows = list(csv.DictReader(lines, delimiter="\t", quoting=csv.QUOTE_NONE))
    for row in rows:
        if None in row.values() or None in row:
            sys.exit(f"mutants: malformed row {row}")
    return rows


def builds(work, target):
    # The test target's prerequisites (its simulation binaries), from make's own database,
    # so that a build is told apart from the run: a mutant that does not build is no kill.
    database = subprocess.run(["make", "-C", str(work), "-pq", "BUILD=build", target],
                              capture_output=True, text=True).stdout
    lines = database.splitlines()
    for previous, line in zip([""] + lines, lines):
        if line.startswith(target + ":") and previous != "# Not a target:":
            return line.split(":", 1)[1].replace("|", " ").split()
    raise RuntimeError(f"make has no rule for {target}")


def copy_tree(source, work):
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    for item in TREE:
        (shutil.copytree if (source / item).is_dir() else shutil.copy2)(source / item, work / item)


def apply(work, row):
    path = work / row["file"]
    lines = path.read_text().split("\n")
    site = int(row["line"]) - 1
    if not (0 <= site < len(lines)) or row["old"] not in lines[site]:
        holders = [i for i, text in enumerate(lines) if row["old"] in text]
        if len(holders) != 1:
            raise RuntimeError(f"old text on {len(holders)} lines of {row['file']}, not on line {row['line']}")
        site = holders[0]
    if lines[site].count(row["old"]) != 1:
        raise RuntimeError(f"old text {lines[site].count(row['old'])} times on line {site + 1}")
    lines[site] = lines[site].replace(row["old"], row["new"])
    path.write_text("\n".join(lines))
    return site + 1


def make(work, goals, log, timeout):
    command = ["make", "-C", str(work), "BUILD=build", "JOBS=1"] + goals
    with open(log, "a") as out:
        out.write("$ " + " ".join(command) + "\n")
        out.flush()
        # Own process group, so that a time-out also stops the test that make started.
        process = subprocess.Popen(command, stdout=out, stderr=subprocess.STDOUT, start_new_session=True)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            out.write(f"time-out after {timeout} s\n")
            return None


def run(work, target, log, timeout):
    # "pass", "fail" (the test failed), "build-error" or "time-out" (neither is a kill).
    log.unlink(missing_ok=True)
    try:
        goals = builds(work, target)
    except RuntimeError as error:
        log.write_text(f"{error}\n")
        return "build-error"
    status = make(work, goals, log, timeout) if goals else 0
    if status != 0:
        return "time-out" if status is None else "build-error"
    status = make(work, [target], log, timeout)
    if status is None:
        return "time-out"
    return "fail" if status != 0 else "pass"


def mutant_job(root, row, timeout):
    work = root / ("m" + row["id"].lower().lstrip("m"))
    copy_tree(root / "source", work)
    try:
        site = apply(work, row)
    except RuntimeError as error:
        return row, "apply-error", str(error)
    log = work / "mutant.log"
    verdict = run(work, row["test"], log, timeout)
    moved = "" if site == int(row["line"]) else f" (applied on line {site})"
    return row, verdict, f"log {log}{moved}"


def proof_job(root, row, timeout):
    # The eqy file names the unmutated copy (m00/) as gold and the mutant's copy
    # (m<id>/) as gate, both relative to the mutants folder it runs in.
    work = root / ("m" + row["id"].lower().lstrip("m"))
    eqy_file = Path(row["proof"].split()[1]).resolve()
    command = ["eqy", "-f", "-d", str(work / "eqy"), str(eqy_file)]
    with open(work / "eqy.log", "w") as out:
        try:
            status = subprocess.run(command, cwd=root, stdout=out, stderr=subprocess.STDOUT, timeout=timeout).returncode
        except (OSError, subprocess.TimeoutExpired) as error:
            out.write(f"eqy did not run: {error}\n")
            status = None
    return status == 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--only", nargs="*", help="mutant ids to run (development runs; the target runs all)")
    args = parser.parse_args()

    rows = read_table(args.table)
    failures = []
    counts = {name: sum(row["class"] == name for row in rows) for name in CLASSES}
    if len(rows) != sum(CLASSES.values()) or counts != CLASSES:
        failures.append(f"table has {len(rows)} mutants, classes {counts}; required {CLASSES}")
    waived = [row for row in rows if row["proof"].startswith("waived:")]
    if len(waived) > MAX_WAIVED:
        failures.append(f"{len(waived)} waivers, at most {MAX_WAIVED}")
    if args.only:
        rows = [row for row in rows if row["id"] in args.only]

    root = Path(args.work).resolve()
    root.mkdir(parents=True, exist_ok=True)
    targets = sorted({row["test"] for row in rows})
    # One snapshot of the tree at the start, so that every copy sees the same RTL and tests.
    copy_tree(Path.cwd(), root / "source")
    baseline = root / "m00"
    copy_tree(root / "source", baseline)

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        base_futures = {target: pool.submit(run, baseline, target, baseline / f"{target}.log", args.timeout)
                         for target in targets}
        futures = [pool.submit(mutant_job, root, row, args.timeout) for row in rows]
        for target, future in base_futures.items():
            verdict = future.result()
            print(f"unmutated {target}: {verdict}; log {baseline / (target + '.log')}", flush=True)
            if verdict != "pass":
                failures.append(f"the unmutated copy does not pass {target}: {verdict}")
        results = [future.result() for future in futures]

    killed = proved = waived_survivors = 0
    for row, verdict, note in results:
        proof = row["proof"]
        if verdict == "fail":
            killed += 1
            line = "killed"
        elif verdict == "pass" and proof.startswith("eqy "):
            line = "survived, equivalence " + ("proved" if proof_job(root, row, args.timeout) else "NOT proved")
            if line.endswith("NOT proved"):
                failures.append(f"{row['id']}: eqy proof fails")
            else:
                proved += 1
        elif verdict == "pass" and proof.startswith("waived:"):
            waived_survivors += 1
            line = "survived, " + proof
        elif verdict == "pass":
            line = "survived"
            failures.append(f"{row['id']} survived {row['test']}")
        else:
            line = verdict
            failures.append(f"{row['id']}: {verdict} ({note})")
        print(f"{row['id']} {row['class']:7} {row['file']}:{row['line']} {row['test']}: {line}; {note}")

    print(f"mutants: {len(results)} run, {killed} killed, {proved} proved equivalent, "
          f"{waived_survivors} waived, {len(results) - killed - proved - waived_survivors} neither")
    for failure in failures:
        print("mutants: FAIL: " + failure)
    if args.only and not failures:
        print("mutants: partial run (--only): not a verdict on the table")
        return 1
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
