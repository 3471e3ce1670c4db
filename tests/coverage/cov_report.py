#!/usr/bin/env python3
"""Line, branch, expression and cover-point figures of the RTL from merged verilator_coverage
output. Fails below a line or branch threshold, on a cover point not hit, and on an exclusion
that is stale, matches no point or matches a point that was hit. Expression coverage has no
target: it is measured and its missed terms listed.

Cover points come either from a test plan (--plan, --cover, --runs: each plan point hit by the
test named beside it, the guard's rule) or from the labels of the cover properties in the given
source files (--cover-files, --cover-prefix: each labelled cover property hit at least once, the
companion blocks' rule).
"""
import argparse
import glob
import os
import re
import sys
from collections import defaultdict


def read_points(path):
    """Coverage points of a .dat file as (fields, count); fields is a dict of the key string."""
    points = []
    with open(path, encoding="utf-8") as data:
        for number, line in enumerate(data, 1):
            if line.startswith("#") or not line.strip():
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)\n?", line)
            if not match:
                sys.exit(f"coverage: FAIL: unparsed line {number} of {path}")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
            points.append((fields, int(match.group(2))))
    return points


def read_info_lines(path):
    """Per-file {line: count} from the DA records of an lcov info file."""
    lines = defaultdict(dict)
    source = None
    with open(path, encoding="utf-8") as info:
        for record in info:
            record = record.strip()
            if record.startswith("SF:"):
                source = record[3:]
            elif record.startswith("DA:"):
                number, count = record[3:].split(",")[:2]
                lines[source][int(number)] = lines[source].get(int(number), 0) + int(count)
    return lines


def read_exclusions(path):
    """(file, line, kind) -> reason; kind is 'line', a branch arm name, or 'file' for a file that
    has no coverage point at all (structural code only). An entry names its line by a quoted
    piece of source that must occur on exactly one line of the file."""
    exclusions = {}
    with open(path, encoding="utf-8") as listing:
        for number, text in enumerate(listing, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            match = re.fullmatch(r'(\S+)\s+(\S+)\s+"([^"]+)"\s+(\S.*)', text)
            if not match:
                sys.exit(f"coverage: FAIL: exclusion line {number} lacks file, kind, "
                         f"quoted source or reason")
            source, kind, quote, reason = match.groups()
            with open(source, encoding="utf-8") as rtl:
                found = [n for n, line in enumerate(rtl.read().splitlines(), 1) if quote in line]
            if len(found) != 1:
                sys.exit(f"coverage: FAIL: exclusion quote '{quote}' is on {len(found)} lines "
                         f"of {source}, not one")
            exclusions[(source, found[0], kind)] = reason
    return exclusions


def read_plan(path):
    """Cover point -> tests named beside it, from the rows of the test plan's tables."""
    with open(path, encoding="utf-8") as plan:
        rows = re.split(r"\n   \* - ", plan.read())[1:]
    planned = {}
    for row in rows:
        cells = row.split("\n     - ")
        point = re.fullmatch(r"``(cp_[a-z0-9_]+)``", cells[0].strip())
        if point:
            # The last row's cell runs on into the text after the table: keep its first block.
            tests_cell = cells[-1].split("\n\n")[0]
            planned[point.group(1)] = re.findall(r"``([a-z0-9_]+)``", tests_cell)
    return planned


def read_test_hits(run_dirs, cover):
    """Test name -> {cover point: count}, from the per-run files named <test>_<pid>_<n>.dat."""
    hits = defaultdict(lambda: defaultdict(int))
    for run_dir in run_dirs:
        for path in sorted(glob.glob(os.path.join(run_dir, "*.dat"))):
            test = re.sub(r"_\d+_\d+\.dat$", "", os.path.basename(path))
            for fields, count in read_points(path):
                if fields.get("t") == "user" and fields.get("f") == cover:
                    hits[test][fields["o"]] += count
    return hits


def read_cover_labels(paths, prefix):
    """Labels starting with prefix of the cover properties in the given source files."""
    labels = set()
    for path in paths:
        with open(path, encoding="utf-8") as source:
            text = source.read()
        labels.update(re.findall(rf"\b({re.escape(prefix)}[A-Za-z0-9_]*)\s*:\s*cover\b", text))
    return labels


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--info", required=True)
    parser.add_argument("--rtl", nargs="+", required=True)
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--plan", help="test plan whose tables name the cover points")
    parser.add_argument("--cover", help="file of the test plan's cover properties")
    parser.add_argument("--runs", nargs="+", help="per-test data of the top level")
    parser.add_argument("--cover-files", nargs="+", help="files of the labelled cover properties")
    parser.add_argument("--cover-prefix", default="c_", help="label prefix of a cover point")
    parser.add_argument("--scope", default="rtl/*.v", help="what --rtl stands for, in the printout")
    parser.add_argument("--line-min", type=float, required=True)
    parser.add_argument("--branch-min", type=float, required=True)
    args = parser.parse_args()
    if bool(args.plan) == bool(args.cover_files):
        parser.error("give either --plan (with --cover and --runs) or --cover-files")
    if args.plan and not (args.cover and args.runs):
        parser.error("--plan needs --cover and --runs")
    scope = args.scope
    cover_files = [args.cover] if args.plan else args.cover_files

    points = read_points(args.data)
    info_lines = read_info_lines(args.info)
    exclusions = read_exclusions(args.exclude)
    used_exclusions = set()
    failures = []

    branches = defaultdict(lambda: defaultdict(int))
    expressions = defaultdict(lambda: defaultdict(int))
    user_counts = defaultdict(int)
    for fields, count in points:
        source, kind = fields.get("f"), fields.get("o")
        if fields.get("t") in ("line", "branch") and source in args.rtl and kind != "block":
            branches[source][(int(fields["l"]), fields["n"], kind)] += count
        elif fields.get("t") == "expr" and source in args.rtl:
            expressions[source][(int(fields["l"]), fields["n"], kind)] += count
        elif fields.get("t") == "user" and source in cover_files:
            user_counts[kind] += count

    print(f"coverage: lines = lines of {scope} with a Verilator line point (DA records of "
          "verilator_coverage --write-info), hit when counted in any instance, build or test")
    print("coverage: branches = every if, else, elsif, case-item and ?: arm point of "
          f"{scope} "
          "(point kind other than 'block'), keyed by file, line, column and arm, summed over "
          "instances, parameter builds and tests")
    print(f"{'file':28} {'lines':>15} {'branches':>15}")
    totals = [0, 0, 0, 0]
    missed = []
    for source in args.rtl:
        file_keys = [key for key in exclusions if key[0] == source and key[2] == "file"]
        if file_keys:
            used_exclusions.update(file_keys)
            if source in info_lines or branches[source] or expressions[source]:
                failures.append(f"{source}: excluded as a file without points, but has points")
            else:
                print(f"{source:28} no points (excluded: {exclusions[file_keys[0]]})")
            continue
        if source not in info_lines:
            failures.append(f"{source}: no coverage data")
            continue
        line_hit = line_total = 0
        for number, count in sorted(info_lines[source].items()):
            if (source, number, "line") in exclusions:
                used_exclusions.add((source, number, "line"))
                if count:
                    failures.append(f"{source}:{number}: excluded line is hit")
                continue
            line_total += 1
            line_hit += count > 0
            if not count:
                missed.append(f"{source}:{number} line")
        branch_hit = branch_total = 0
        for (number, _, kind), count in sorted(branches[source].items()):
            if (source, number, kind) in exclusions:
                used_exclusions.add((source, number, kind))
                if count:
                    failures.append(f"{source}:{number} {kind}: excluded branch is hit")
                continue
            branch_total += 1
            branch_hit += count > 0
            if not count:
                missed.append(f"{source}:{number} {kind}")
        totals = [a + b for a, b in zip(totals, (line_hit, line_total, branch_hit, branch_total))]
        print(f"{source:28} {line_hit:4}/{line_total:4} {percent(line_hit, line_total):5.1f}% "
              f"{branch_hit:4}/{branch_total:4} {percent(branch_hit, branch_total):5.1f}%")
    line_pct, branch_pct = percent(totals[0], totals[1]), percent(totals[2], totals[3])
    print(f"{'total':28} {totals[0]:4}/{totals[1]:4} {line_pct:5.1f}% "
          f"{totals[2]:4}/{totals[3]:4} {branch_pct:5.1f}%")
    for item in missed:
        print(f"coverage: not hit: {item}")
    for key, reason in sorted(exclusions.items()):
        state = "excluded" if key in used_exclusions else "FAIL: matches no point"
        print(f"coverage: {state}: {key[0]}:{key[1]} {key[2]}: {reason}")
        if key not in used_exclusions:
            failures.append(f"exclusion {key[0]}:{key[1]} {key[2]} matches no point")

    print(f"coverage: expressions = every 'expr' point Verilator writes for {scope} "
          "(--coverage-expr: one point per term combination that decides a boolean "
          "expression, e.g. '(a==1 && b==0) => 1'), keyed by file, line, column and term text, "
          "summed over instances, parameter builds and tests; measured, no target")
    print(f"{'file':28} {'expressions':>15}")
    expr_hit = expr_total = 0
    expr_missed = []
    for source in args.rtl:
        hit = sum(1 for count in expressions[source].values() if count)
        total = len(expressions[source])
        expr_hit, expr_total = expr_hit + hit, expr_total + total
        figure = f"{hit:4}/{total:4} {percent(hit, total):5.1f}%" if total else "no points"
        print(f"{source:28} {figure}")
        expr_missed += [f"{source}:{number} {term}"
                        for (number, _, term), count in sorted(expressions[source].items())
                        if not count]
    expr_pct = percent(expr_hit, expr_total)
    print(f"{'total':28} {expr_hit:4}/{expr_total:4} {expr_pct:5.1f}%")
    for item in expr_missed:
        print(f"coverage: expression not hit: {item}")
    if not expr_total:
        failures.append("no expression coverage point in the RTL data (built without "
                        "--coverage-expr?)")

    if line_pct < args.line_min:
        failures.append(f"line coverage {line_pct:.1f}% below {args.line_min:g}%")
    if branch_pct < args.branch_min:
        failures.append(f"branch coverage {branch_pct:.1f}% below {args.branch_min:g}%")

    if args.plan:
        planned = read_plan(args.plan)
        test_hits = read_test_hits(args.runs, args.cover)
        if not planned:
            failures.append("the test plan names no cover point")
    else:
        planned = {name: None for name in read_cover_labels(cover_files, args.cover_prefix)}
        test_hits = {}
        if not planned:
            failures.append(f"no cover property labelled {args.cover_prefix}* in "
                            f"{' '.join(cover_files)}")
    for name, tests in sorted(planned.items()):
        if tests is None:
            # Labelled cover property of a block: hit at least once by any run.
            state = "hit" if user_counts.get(name, 0) else "FAIL: never hit"
            if name not in user_counts:
                state = "FAIL: no such cover property in the coverage data (not bound in a build?)"
            print(f"coverage: cover point {name:32} {user_counts.get(name, 0):8} total: {state}")
            if "FAIL" in state:
                failures.append(f"cover point {name}: {state}")
            continue
        state = "hit" if user_counts.get(name, 0) else "FAIL: never hit"
        if name not in user_counts:
            state = "FAIL: no such cover property in the coverage data"
        if not tests:
            state += ", FAIL: the plan names no test"
        for test in tests:
            if test not in test_hits:
                state += f", FAIL: {test} did not run"
            elif not test_hits[test].get(name, 0):
                state += f", FAIL: not hit by {test}"
        by_tests = sum(test_hits[test].get(name, 0) for test in tests if test in test_hits)
        print(f"coverage: cover point {name:32} {user_counts.get(name, 0):8} total, "
              f"{by_tests:6} in {' '.join(tests)}: {state}")
        if "FAIL" in state:
            failures.append(f"cover point {name}: {state}")
    if args.plan:
        for name in sorted(set(user_counts) - set(planned)):
            failures.append(f"cover property {name} is not in the test plan")

    for failure in failures:
        print(f"coverage: FAIL: {failure}")
    points_hit = sum(1 for name in planned if user_counts.get(name, 0))
    print(f"coverage: {'FAIL' if failures else 'PASS'}: lines {line_pct:.1f}%, branches "
          f"{branch_pct:.1f}% (minimum {args.line_min:g}% and {args.branch_min:g}%), "
          f"{points_hit}/{len(planned)} cover points hit; expressions {expr_pct:.1f}% "
          f"({expr_hit}/{expr_total}, measured, no target)")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
