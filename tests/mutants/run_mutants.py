#!/usr/bin/env python3
# Mutation run: applies each one-line fault of the table to its own copy of the
# tree, runs the mutant's unit test and the whole default top-level harness there,
# and compares both verdicts with the table. An unmutated copy must pass both.
# With --block <b> (a companion block's table): the block's test binaries are built
# first, then its unit_test targets run and test-<b> stands for the top-level harness.
import argparse
import concurrent.futures
import csv
import os
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

# What a copy needs to build and run every test: the Makefile includes blocks.mk.
TREE = ["rtl", "tests", "Makefile", "blocks.mk"]
COLUMNS = ["id", "rank", "file", "line", "old", "new", "class", "unit_test", "unit_verdict", "top_verdict", "proof"]
# The guard's table holds 15 of each class; a companion block's holds --per-class of each.
CLASSES = {"control": 15, "data": 15}
MAX_WAIVED = 2
TOP_BINARY = "build/top/Vtop"


def read_table(path):
    lines = [line for line in Path(path).read_text().splitlines() if line and not line.startswith("#")]
    rows = list(csv.DictReader(lines, delimiter="\t", quoting=csv.QUOTE_NONE))
    for row in rows:
        if None in row.values() or None in row or list(row) != COLUMNS:
            sys.exit(f"mutants: FAIL: malformed row {row}")
        if row["unit_verdict"] not in ("killed", "missed"):
            sys.exit(f"mutants: FAIL: {row['id']}: unit_verdict is neither killed nor missed")
        if row["top_verdict"] != "killed" and not row["top_verdict"].startswith("missed: "):
            sys.exit(f"mutants: FAIL: {row['id']}: top_verdict is neither killed nor 'missed: <reason>'")
    return rows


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
        # The RTL has moved since the draw: the one line that holds the old text.
        holders = [index for index, text in enumerate(lines) if row["old"] in text]
        if len(holders) != 1:
            raise RuntimeError(f"old text on {len(holders)} lines of {row['file']}, not on line {row['line']}")
        site = holders[0]
    if lines[site].count(row["old"]) != 1:
        raise RuntimeError(f"old text {lines[site].count(row['old'])} times on line {site + 1}")
    lines[site] = lines[site].replace(row["old"], row["new"])
    path.write_text("\n".join(lines))
    return site + 1


def execute(command, cwd, log, timeout, env=None):
    # Exit status, or None on a time-out. Own process group, so that a time-out
    # also stops whatever the command started.
    with open(log, "a") as out:
        out.write("$ " + " ".join(command) + "\n")
        out.flush()
        process = subprocess.Popen(command, cwd=cwd, stdout=out, stderr=subprocess.STDOUT, start_new_session=True,
                                   env=env)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            out.write(f"time-out after {timeout} s\n")
            return None


def make(work, goals, log, timeout):
    return execute(["make", "-C", str(work), "BUILD=build", "JOBS=1"] + goals, None, log, timeout)


def make_value(work, name):
    # A variable of the copy's own make files, printed by the fragment's helper target.
    result = subprocess.run(["make", "-s", "-C", str(work), "BUILD=build", f"mutants-print-{name}"],
                            capture_output=True, text=True)
    if result.returncode != 0:
        raise RuntimeError(f"make cannot print {name}: {result.stderr.strip()}")
    return result.stdout.split()


def prerequisites(work, target):
    # The test target's simulation binaries, from make's own database, so that a
    # build is told apart from the run: a mutant that does not build is no kill.
    database = subprocess.run(["make", "-C", str(work), "-pq", "BUILD=build", target],
                              capture_output=True, text=True).stdout
    lines = database.splitlines()
    for previous, line in zip([""] + lines, lines):
        if line.startswith(target + ":") and previous != "# Not a target:":
            return line.split(":", 1)[1].replace("|", " ").split()
    raise RuntimeError(f"make has no rule for {target}")


def build_block(work, block, log, timeout):
    # The block's test binaries, so that a build is told apart from a run: None when
    # they built, else "build-error" or "time-out".
    try:
        binaries = make_value(work, f"{block}_COV_BINS")
    except RuntimeError as error:
        with open(log, "a") as out:
            out.write(f"{error}\n")
        return "build-error"
    if not binaries:
        with open(log, "a") as out:
            out.write(f"tests/{block}/test.mk names no {block}_COV_BINS\n")
        return "build-error"
    status = make(work, binaries, log, timeout)
    return None if status == 0 else ("time-out" if status is None else "build-error")


def run_block_targets(work, block, targets, log, timeout):
    # "killed by <target>", "pass", "build-error" or "time-out", on a built block.
    built = build_block(work, block, log, timeout)
    if built:
        return built
    others = []
    for target in targets:
        status = make(work, [target], log, timeout)
        if status is None:
            others.append("time-out")
        elif status != 0:
            return f"killed by {target}"
    return others[0] if others else "pass"


def run_unit(work, targets, log, timeout, block=None):
    # "killed by <target>", "pass", "build-error" or "time-out" (neither is a kill).
    if block:
        return run_block_targets(work, block, targets, log, timeout)
    others = []
    for target in targets:
        try:
            goals = prerequisites(work, target)
        except RuntimeError as error:
            with open(log, "a") as out:
                out.write(f"{error}\n")
            others.append("build-error")
            continue
        status = make(work, goals, log, timeout) if goals else 0
        if status != 0:
            others.append("time-out" if status is None else "build-error")
            continue
        status = make(work, [target], log, timeout)
        if status is None:
            others.append("time-out")
        elif status != 0:
            return f"killed by {target}"
    return others[0] if others else "pass"


def run_top(work, log, timeout, test_timeout, block=None):
    # Every test the default build lists, less the known-issue tests, in listed
    # order; stops at the first failing test. A test's time-out is no kill.
    if block:
        verdict = run_block_targets(work, block, [f"test-{block}"], log, timeout)
        return f"pass (test-{block})" if verdict == "pass" else verdict
    status = make(work, [TOP_BINARY], log, timeout)
    if status != 0:
        return "time-out" if status is None else "build-error"
    try:
        known = set(make_value(work, "TOP_KNOWN_ISSUES"))
        run_args = make_value(work, "TOP_RUN_ARGS")
    except RuntimeError as error:
        with open(log, "a") as out:
            out.write(f"{error}\n")
        return "build-error"
    binary = str(work / TOP_BINARY)
    listed = subprocess.run([binary, "--list"], capture_output=True, text=True)
    tests = [name for name in listed.stdout.split() if name not in known]
    if listed.returncode != 0 or not tests:
        with open(log, "a") as out:
            out.write("the top-level binary lists no tests\n")
        return "build-error"
    timed_out = []
    # The binary has coverage compiled in: its counts go to the copy's build folder.
    env = dict(os.environ, KG_COV_DIR=str(work / "build" / "coverage" / "mutant"))
    Path(env["KG_COV_DIR"]).mkdir(parents=True, exist_ok=True)
    for name in tests:
        status = execute([binary, name] + run_args, work, log, test_timeout, env)
        if status is None:
            timed_out.append(name)
        elif status != 0:
            return f"killed by {name}"
    return f"time-out ({' '.join(timed_out)})" if timed_out else f"pass ({len(tests)} tests)"


def copy_name(row):
    return "m" + row["id"].lower().lstrip("m")


def mutant_job(root, row, timeout, test_timeout, block=None):
    start = time.monotonic()
    work = root / copy_name(row)
    copy_tree(root / "source", work)
    try:
        site = apply(work, row)
    except RuntimeError as error:
        return row, "apply-error", "apply-error", str(error), 0.0
    unit = run_unit(work, row["unit_test"].split(","), work / "unit.log", timeout, block)
    top = run_top(work, work / "top.log", timeout, test_timeout, block)
    moved = "" if site == int(row["line"]) else f" (applied on line {site})"
    return row, unit, top, f"logs {work}/unit.log, top.log{moved}", time.monotonic() - start


def baseline_unit_job(work, target, timeout, block=None):
    return run_unit(work, [target], work / f"{target}.log", timeout, block)


def baseline_top_job(work, timeout, test_timeout, block=None):
    # A copy of its own: a unit target such as test-top builds the same binary.
    start = time.monotonic()
    copy_tree(work.parent / "source", work)
    return run_top(work, work / "top.log", timeout, test_timeout, block), time.monotonic() - start


def proof_job(root, row, timeout):
    # The eqy file names the unmutated copy (m00/) as gold and the mutant's copy
    # (m<id>/) as gate, both relative to the mutants folder it runs in.
    work = root / copy_name(row)
    eqy_file = Path(row["proof"].split()[1]).resolve()
    command = ["eqy", "-f", "-d", str(work / "eqy"), str(eqy_file)]
    return execute(command, root, work / "eqy.log", timeout) == 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=600, help="per build or unit-test step, seconds")
    parser.add_argument("--test-timeout", type=int, default=120, help="per top-level test, seconds")
    parser.add_argument("--only", nargs="*", help="mutant ids to run (development runs; the target runs all)")
    parser.add_argument("--per-class", type=int, default=15, help="mutants of each class the table holds")
    parser.add_argument("--block", help="companion block of the table: its binaries, unit targets and test-<block>")
    args = parser.parse_args()
    CLASSES.update({name: args.per_class for name in CLASSES})
    started = time.monotonic()

    rows = read_table(args.table)
    failures = []
    counts = {name: sum(row["class"] == name for row in rows) for name in CLASSES}
    if len(rows) != sum(CLASSES.values()) or counts != CLASSES:
        failures.append(f"table has {len(rows)} mutants, classes {counts}; required {CLASSES}")
    waived = [row for row in rows if row["proof"].startswith("waived: ")]
    if len(waived) > MAX_WAIVED:
        failures.append(f"{len(waived)} waivers, at most {MAX_WAIVED}")
    if args.only:
        rows = [row for row in rows if row["id"] in args.only]

    root = Path(args.work).resolve()
    root.mkdir(parents=True, exist_ok=True)
    targets = sorted({target for row in rows for target in row["unit_test"].split(",")})
    # One snapshot of the tree at the start, so that every copy sees the same RTL and tests.
    copy_tree(Path.cwd(), root / "source")

    baseline = root / "m00"
    copy_tree(root / "source", baseline)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        # The unmutated runs first, one job per unit target, so they do not hold up the end.
        top_future = pool.submit(baseline_top_job, root / "m00top", args.timeout, args.test_timeout, args.block)
        # In one copy the unit targets of a block would build its binaries side by side: one job.
        if args.block:
            unit_futures = {" ".join(targets): pool.submit(run_unit, baseline, targets, baseline / "units.log",
                                                           args.timeout, args.block)}
        else:
            unit_futures = {target: pool.submit(baseline_unit_job, baseline, target, args.timeout)
                            for target in targets}
        # Mutants whose unit test is the whole top-level target are the longest: they start first.
        order = sorted(range(len(rows)), key=lambda index: "test-top" not in rows[index]["unit_test"].split(","))
        started_futures = {index: pool.submit(mutant_job, root, rows[index], args.timeout, args.test_timeout,
                                              args.block)
                           for index in order}
        futures = [started_futures[index] for index in range(len(rows))]
        for target, future in unit_futures.items():
            verdict = future.result()
            log = baseline / ("units.log" if args.block else target + ".log")
            print(f"unmutated {target}: {verdict}; log {log}", flush=True)
            if verdict != "pass":
                failures.append(f"the unmutated copy does not pass {target}: {verdict}")
        top, seconds = top_future.result()
        print(f"unmutated top-level harness: {top}; log {root / 'm00top' / 'top.log'} ({seconds:.0f} s)", flush=True)
        if not top.startswith("pass"):
            failures.append(f"the unmutated copy does not pass the top-level harness: {top}")
        results = [future.result() for future in futures]

    unit_kills = top_kills = killed = proved = waived_survivors = 0
    for row, unit, top, note, seconds in results:
        proof = row["proof"]
        unit_killed = unit.startswith("killed")
        top_killed = top.startswith("killed")
        unit_kills += unit_killed
        top_kills += top_killed
        for verdict in (unit, top):
            if not verdict.startswith(("killed", "pass")):
                failures.append(f"{row['id']}: {verdict} ({note})")
        if unit_killed != (row["unit_verdict"] == "killed"):
            failures.append(f"{row['id']}: unit test {'kills' if unit_killed else 'misses'} it, "
                            f"table says {row['unit_verdict']}")
        if top_killed != (row["top_verdict"] == "killed"):
            failures.append(f"{row['id']}: top-level harness {'kills' if top_killed else 'misses'} it, "
                            f"table says {row['top_verdict']}")
        if unit_killed or top_killed:
            killed += 1
            line = "killed"
        elif unit.startswith("pass") and top.startswith("pass") and proof.startswith("eqy "):
            if proof_job(root, row, args.timeout):
                proved += 1
                line = "survived, equivalence proved"
            else:
                line = "survived, equivalence NOT proved"
                failures.append(f"{row['id']}: eqy proof fails")
        elif unit.startswith("pass") and top.startswith("pass") and proof.startswith("waived: "):
            waived_survivors += 1
            line = "survived, " + proof
        else:
            line = "survived" if unit.startswith("pass") and top.startswith("pass") else "undecided"
            failures.append(f"{row['id']} {line}: unit {unit}, top {top}")
        print(f"{row['id']} {row['class']:7} {row['file']}:{row['line']} unit {row['unit_test']}: {unit}; "
              f"top: {top}; {line}; {note} ({seconds:.0f} s)")

    total = len(results)
    print(f"FIGURE mutants killed by their unit test: {unit_kills} of {total}")
    print(f"FIGURE mutants killed by the top-level harness: {top_kills} of {total}")
    print(f"FIGURE mutants killed, proved equivalent, waived: {killed}, {proved}, {waived_survivors} of {total}")
    target = f"mutants-{args.block}" if args.block else "mutants"
    print(f"FIGURE make {target} wall time: {time.monotonic() - started:.0f} s")
    for failure in failures:
        print("mutants: FAIL: " + failure)
    if args.only and not failures:
        print("mutants: partial run (--only): not a verdict on the table")
        return 1
    if failures:
        return 1
    print(f"PASS mutants: {total} mutants, each killed, proved equivalent or waived")
    return 0


if __name__ == "__main__":
    sys.exit(main())
