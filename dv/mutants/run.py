#!/usr/bin/env python3
"""Apply each active mutant to a copy of the tree and run its test.

A mutant is killed when its test ran and failed, the cycle watchdog included.
Each test runs with FIRST_ERROR=1, so that a killed mutant ends at its first
error rather than at the end of the test.
A mutant whose line no longer holds its old text, or whose test wrote no
result because the copy did not build, is reported as such and counts as a
failure of this run until its row is taken out of the table.
"""
import argparse
import concurrent.futures
import csv
import pathlib
import shutil
import subprocess
import sys

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parent.parent


def load(name):
    path = HERE / name
    if not path.exists():
        return []
    return [line.split("#", 1)[0].strip() for line in path.read_text().splitlines()
            if line.split("#", 1)[0].strip()]


def committed_tree():
    # the committed tree, so that work in progress never leaks into a run
    return subprocess.run(["git", "archive", "HEAD"], cwd=ROOT, capture_output=True,
                          check=True).stdout


def copy_tree(archive, target):
    target.mkdir(parents=True, exist_ok=True)
    subprocess.run(["tar", "-x", "-C", str(target)], input=archive, check=True)


def apply(row, target):
    path = target / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or row["old"] not in lines[index]:
        # a line that moved is still the same line when its text is unique
        places = [number for number, text in enumerate(lines) if row["old"] in text]
        if len(places) != 1:
            return False
        index = places[0]
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    path.write_text("".join(lines))
    return True


def run_one(row, build, waived, archive):
    target = build / row["id"]
    shutil.rmtree(target, ignore_errors=True)
    copy_tree(archive, target)
    if not apply(row, target):
        return "line gone"
    log = target / "mutant.log"
    with log.open("w") as output:
        result = subprocess.run(
            ["make", "--no-print-directory", f"BUILD_DIR={target / 'build'}", "FIRST_ERROR=1",
             f"test-{row['test']}"],
            cwd=target, stdout=output, stderr=subprocess.STDOUT)
    outcome = target / "build" / "results" / f"{row['test']}.result"
    verdict = outcome.read_text().strip() if outcome.exists() else "error"
    if result.returncode == 0 and verdict == "pass":
        state = "waived" if row["id"] in waived else "SURVIVED"
    elif verdict == "fail":
        state = "killed"
    else:
        state = "does not build"
    shutil.copy2(log, build / f"{row['id']}.log")
    if state == "killed":
        shutil.rmtree(target, ignore_errors=True)
    return state


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    parser.add_argument("--only", nargs="*")
    parser.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()

    active = set(load("active.txt"))
    waived = set(load("waived.txt"))
    with (HERE / "mutants.tsv").open() as handle:
        rows = [row for row in csv.DictReader(handle, delimiter="\t") if row["unit"] in active]
    if args.only:
        rows = [row for row in rows if row["id"] in args.only]
    if not rows:
        print("mutants: no active mutant in the table")
        return 1

    build = pathlib.Path(args.build)
    archive = committed_tree()
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, state in zip(rows, pool.map(lambda row: run_one(row, build, waived, archive), rows)):
            results[row["id"]] = state
            print(f"mutant {row['id']} {row['unit']} {row['file']}:{row['line']}: {state}", flush=True)
    killed = sum(state == "killed" for state in results.values())
    survived = sum(state == "SURVIVED" for state in results.values())
    broken = sum(state in ("line gone", "does not build") for state in results.values())
    print(f"mutants: {killed} killed, {survived} survived, {broken} not run")
    return 1 if survived or broken else 0


if __name__ == "__main__":
    sys.exit(main())
