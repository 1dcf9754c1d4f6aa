#!/usr/bin/env python3
import argparse
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TREE = ["Makefile", "tools", "rtl", "dv"]
# Each build runs with its CI seed
SEEDS = {"small": "1", "large": "11"}
TIMEOUT_S = 600
MAX_WAIVERS = 2


def copy_tree(target):
    if target.exists():
        shutil.rmtree(target)
    target.mkdir(parents=True)
    for name in TREE:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, target / name, ignore=shutil.ignore_patterns("__pycache__", "build"))
        else:
            shutil.copy2(source, target / name)


def apply(target, row):
    # The old text is looked for on the drawn line, then on the nearest line
    # that holds it, because edits above it move it. The product is never touched.
    path = target / row["file"]
    if not path.exists():
        return False
    lines = path.read_text().split("\n")
    drawn = int(row["line"]) - 1
    places = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
    if not places:
        return False
    index = min(places, key=lambda number: abs(number - drawn))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] if row["new"] else ""
    path.write_text("\n".join(lines))
    return True


def make(target, goal, build, log):
    command = ["make", "-C", str(target), goal, f"BUILD={build}", f"SEED={SEEDS[build]}"]
    with open(log, "w") as handle:
        try:
            return subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, timeout=TIMEOUT_S).returncode
        except subprocess.TimeoutExpired:
            return None


def run_test(target, test, build):
    # Returns the outcome of one test on one copy: pass, fail, build error or time-out
    kind, name = test.split(".", 1)
    check = "check-top" if kind == "top" else f"check-unit.{name}"
    status = make(target, check, build, target / "check.log")
    if status is None:
        return "time-out", target / "check.log"
    if status != 0:
        return "build error", target / "check.log"
    result = target / "build" / build / "results" / f"{test}.result"
    status = make(target, f"build/{build}/results/{test}.result", build, target / "test.log")
    if status is None:
        return "time-out", target / "test.log"
    if not result.is_file():
        return "no result", target / "test.log"
    folder = "top" if kind == "top" else "unit"
    return result.read_text().strip(), target / "build" / build / folder / f"{name}.log"


def read_table(path):
    lines = path.read_text().splitlines()
    columns = lines[0].split("\t")
    rows = []
    for number, line in enumerate(lines[1:], 2):
        fields = line.split("\t")
        if len(fields) != len(columns):
            sys.exit(f"{path}:{number}: {len(fields)} fields, expected {len(columns)}")
        rows.append(dict(zip(columns, fields)))
    return rows


def record(path, verdicts):
    # Writes each run row's verdict into the table's result column, leaving the other rows as they are
    lines = path.read_text().splitlines()
    columns = lines[0].split("\t")
    where = columns.index("result")
    for number, line in enumerate(lines[1:], 1):
        fields = line.split("\t")
        if fields[0] in verdicts:
            fields[where] = verdicts[fields[0]]
            lines[number] = "\t".join(fields)
    path.write_text("\n".join(lines) + "\n")


def read_ci(path):
    units, rows = set(), set()
    for line in path.read_text().splitlines():
        words = line.split("#")[0].split()
        if len(words) == 2 and words[0] in ("unit", "row"):
            (units if words[0] == "unit" else rows).add(words[1])
        elif words:
            sys.exit(f"{path}: cannot read '{line}'")
    return units, rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", type=Path, required=True)
    parser.add_argument("--ci", type=Path, required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--out", type=Path, default=ROOT / "build" / "mutants")
    parser.add_argument("--record", action="store_true", help="write the verdicts into the table")
    parser.add_argument("ids", nargs="*", help="rows to run; all by default")
    args = parser.parse_args()

    args.out = args.out.resolve()
    rows = read_table(args.table)
    waivers = args.table.parent / "waivers.tsv"
    if waivers.is_file() and len(read_table(waivers)) > MAX_WAIVERS:
        sys.exit(f"{waivers}: more than {MAX_WAIVERS} rows are waived")
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    ci_units, ci_rows = read_ci(args.ci)

    # BASELINE
    baseline = {}
    tests = sorted({(row["test"], row["build"]) for row in rows})

    def base(pair):
        test, build = pair
        target = args.out / f"base_{build}_{test}"
        copy_tree(target)
        return pair, run_test(target, test, build)

    with ThreadPoolExecutor(args.jobs) as pool:
        for (test, build), (outcome, log) in pool.map(base, tests):
            baseline[(test, build)] = outcome
            print(f"baseline {test} ({build}): {outcome} ({log.relative_to(ROOT)})", flush=True)

    # MUTANTS
    def mutant(row):
        target = args.out / row["id"]
        copy_tree(target)
        if not apply(target, row):
            return row, "line gone", None
        if baseline[(row["test"], row["build"])] != "pass":
            return row, "test fails unmutated", None
        outcome, log = run_test(target, row["test"], row["build"])
        verdict = {"fail": "killed", "pass": "survived"}.get(outcome, outcome)
        return row, verdict, log

    failures = 0
    verdicts = {}
    report = ["id\tunit\tkind\ttest\tbuild\tci\tresult\tlog"]
    with ThreadPoolExecutor(args.jobs) as pool:
        for row, verdict, log in pool.map(mutant, rows):
            in_ci = row["unit"] in ci_units or row["id"] in ci_rows
            shown = log.relative_to(ROOT) if log else "-"
            verdicts[row["id"]] = verdict
            report.append("\t".join([row["id"], row["unit"], row["kind"], row["test"], row["build"],
                                     "yes" if in_ci else "no", verdict, str(shown)]))
            print(f"{row['id']:7} {row['unit']:5} {row['test']:17} {row['build']:5} {'ci' if in_ci else '  '} {verdict}",
                  flush=True)
            if in_ci and verdict != "killed":
                failures += 1

    (args.out / "report.tsv").write_text("\n".join(report) + "\n")
    if args.record:
        record(args.table, verdicts)
    counts = list(verdicts.values())
    print(f"{counts.count('killed')} killed, {counts.count('survived')} survived, "
          f"{len(counts) - counts.count('killed') - counts.count('survived')} not run to a verdict")
    if failures:
        print(f"FAILED: {failures} row(s) in CI not killed")
        sys.exit(1)


if __name__ == "__main__":
    main()
