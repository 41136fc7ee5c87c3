#!/usr/bin/env python3
"""Run the mutant table: each fault on its own copy of the sources."""

import argparse
import concurrent.futures
import csv
import os
import pathlib
import shutil
import signal
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
HERE = pathlib.Path(__file__).resolve().parent

# Left out of every mutant folder
SKIPPED = {"build", ".git"}

# Waiver column of a row whose fault is shown equivalent instead of killed:
# by the project's equivalence checker from reset (make mutant-check), or,
# where that was seen to fail, by eqy, which matches the two sides at ports
# and registers, or by sby, which proves a harness of both sides from reset
PROOF_PREFIXES = {
    "equivalent, proved by the equivalence checker:": "check",
    "equivalent, proved by eqy:": "eqy",
    "equivalent, proved by sby:": "sby",
}
# Threads of one equivalence check
CHECK_THREADS = 2
# Sources the proofs read from the unchanged tree
PROOF_SOURCES = ("rtl", "dv/models", "dv/mutants/equiv")
# Partitions of one proof run at once
PROOF_JOBS = 4


def copy_sources(root, target):
    if target.exists():
        shutil.rmtree(target)
    target.mkdir(parents=True)
    for source in root.iterdir():
        if source.name in SKIPPED:
            continue
        if source.is_dir():
            shutil.copytree(source, target / source.name, ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy2(source, target / source.name)


def apply_fault(row, target):
    """Edit the copy. Returns a note, or None when the old line is gone."""
    path = target / row["file"]
    if not path.exists():
        return None
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    note = "in place"
    if not (0 < number <= len(lines) and lines[number - 1].strip() == row["old"]):
        matches = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
        if not matches:
            return None
        # Of several equal lines, the one nearest the drawn line is taken; a
        # tie leaves the row without a line.
        distances = sorted((abs(match - number), match) for match in matches)
        if len(distances) > 1 and distances[0][0] == distances[1][0]:
            return None
        number = distances[0][1]
        note = f"moved to line {number}"
    text = lines[number - 1]
    indent = text[: len(text) - len(text.lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return note


def run_make(folder, targets, wall, extra):
    """Run make in folder. Returns the exit code, or None after a time-out."""
    command = ["make", "--no-print-directory", "-C", str(folder), *targets, *extra]
    with open(folder / "make.log", "a") as log:
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT, start_new_session=True)
        try:
            return process.wait(timeout=wall)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def run_test(folder, test, wall, watchdog, vectors=None):
    """Verdict of one test in a prepared folder, and the seconds its build and run took.

    The verdict is pass, fail, no build, timeout or not run. With vectors,
    the test reads the unchanged tree's vectors instead of generating its own,
    because they depend on the seed alone.
    """
    extra = [f"WATCHDOG={watchdog}"] if watchdog else []
    if vectors:
        extra.append(f"VECTOR_DIR={vectors}")
    start = time.monotonic()
    built = run_make(folder, [f"build-{test}"], wall, [])
    build_time = time.monotonic() - start
    if built != 0:
        return "no build", build_time, 0.0
    status = run_make(folder, [f"test-{test}"], wall, extra)
    run_time = time.monotonic() - start - build_time
    if status is None:
        return "timeout", build_time, run_time
    result = folder / "build" / "test" / f"{test}.result"
    if not result.exists():
        return "not run", build_time, run_time
    verdict = result.read_text().split(maxsplit=1)[0]
    return {"PASS": "pass", "FAIL": "fail"}.get(verdict, "not run"), build_time, run_time


def proof_file(row):
    """The proof script named in the waiver column, or None."""
    return proof_of(row)[1]


def proof_of(row):
    """The prover and proof script named in the waiver column."""
    waiver = row.get("waiver", "-")
    for prefix, prover in PROOF_PREFIXES.items():
        if waiver.startswith(prefix):
            return prover, waiver[len(prefix) :].strip()
    return None, None


def run_proof(root, folder, prover, script, wall):
    """Prove the mutated copy in folder equal to the sources under root/gold.

    The script reads the original from gold/ and the mutant from the folder
    itself, so the prover runs in the folder. Returns equivalent, not proved,
    timeout, or no eqy (no sby) when the prover is missing.
    """
    if prover != "check" and shutil.which(prover) is None:
        return f"no {prover}"
    gold = folder / "gold"
    for source in PROOF_SOURCES:
        shutil.copytree(root / source, gold / source, ignore=shutil.ignore_patterns("__pycache__"))
    if prover == "check":
        command = [
            "make", "--no-print-directory", "mutant-check", f"CHECK_ROW={script}",
            f"JOBS={CHECK_THREADS}", f"CHECK_THREADS={CHECK_THREADS}", f"CHECK_WALL={max(60, wall - 600)}",
        ]
    elif prover == "eqy":
        # Partitions are proved a few at a time, because the simulated rows
        # are done long before the largest proofs
        command = ["eqy", "-f", "-j", str(PROOF_JOBS), "-d", "eqy", str(root / script)]
    else:
        # sby finds the files of its [files] section next to its script, so
        # the script runs from a copy in the folder
        local = folder / pathlib.PurePath(script).name
        shutil.copy2(root / script, local)
        command = ["sby", "-f", "-d", "sby", local.name]
    environment = dict(os.environ, TMPDIR="/tmp")
    with open(folder / f"{prover}.log", "w") as log:
        process = subprocess.Popen(
            command, cwd=folder, stdout=log, stderr=subprocess.STDOUT, env=environment, start_new_session=True
        )
        try:
            status = process.wait(timeout=wall)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "timeout"
    # The check passes on its exit status alone. eqy and sby also leave a
    # file named after their verdict in their work folder.
    passed = status == 0 and (prover == "check" or (folder / prover / "PASS").exists())
    return "equivalent" if passed else "not proved"


def block_of(path):
    """Block of an RTL file: the codec in rtl/, the others in a folder of rtl/."""
    parts = pathlib.PurePath(path).parts
    return parts[1] if len(parts) > 2 and parts[1] in ("link", "lane") else "codec"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", default=str(ROOT), help="repository to copy")
    parser.add_argument("--table", default=str(HERE / "mutants.tsv"))
    parser.add_argument("--out", default=str(ROOT / "build" / "mutants"))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--wall", type=int, default=1800, help="seconds per build or test")
    parser.add_argument("--watchdog", default="", help="simulated time limit per test")
    parser.add_argument("--units", default="", help="comma list of units to run")
    parser.add_argument("--ids", default="", help="comma list of mutant ids to run")
    parser.add_argument("--skip-ids", default="", help="comma list of mutant ids not to run")
    args = parser.parse_args()

    root = pathlib.Path(args.root).resolve()
    out = pathlib.Path(args.out).resolve()
    table = pathlib.Path(args.table)
    if not table.exists():
        sys.exit(f"mutants: no table {table}")
    with table.open() as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    if args.units:
        rows = [row for row in rows if row["unit"] in args.units.split(",")]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids.split(",")]
    if args.skip_ids:
        rows = [row for row in rows if row["id"] not in args.skip_ids.split(",")]
    if not rows:
        sys.exit("mutants: no rows selected")

    # Every named test must pass on the unchanged sources first
    tests = sorted({row["test"] for row in rows if row["test"] != "-" and not proof_file(row)})
    def run_base(test):
        folder = out / "base" / test
        copy_sources(root, folder)
        return run_test(folder, test, args.wall, args.watchdog)[0]

    baseline = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for test, verdict in zip(tests, pool.map(run_base, tests)):
            baseline[test] = verdict
            print(f"base {test}: {verdict}", flush=True)

    def run_row(row):
        prover, script = proof_of(row)
        if script:
            if not (root / script).exists():
                return row, "no proof", "", 0.0, 0.0
            folder = out / row["id"]
            copy_sources(root, folder)
            note = apply_fault(row, folder)
            if note is None:
                return row, "line gone", "", 0.0, 0.0
            start = time.monotonic()
            outcome = run_proof(root, folder, prover, script, args.wall)
            return row, outcome, note, 0.0, time.monotonic() - start
        if row["test"] == "-":
            return row, "no test", "", 0.0, 0.0
        if baseline[row["test"]] != "pass":
            return row, "base fails", "", 0.0, 0.0
        folder = out / row["id"]
        copy_sources(root, folder)
        note = apply_fault(row, folder)
        if note is None:
            return row, "line gone", "", 0.0, 0.0
        vectors = out / "base" / row["test"] / "build" / "test"
        verdict, build_time, run_time = run_test(folder, row["test"], args.wall, args.watchdog, vectors)
        outcome = {"fail": "killed", "pass": "survived"}.get(verdict, verdict)
        return row, outcome, note, build_time, run_time

    # Proofs are the longest rows, so they start first
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {}
        for row in sorted(rows, key=lambda row: proof_file(row) is None):
            futures[row["id"]] = pool.submit(run_row, row)
        for row, outcome, note, build_time, run_time in (futures[row["id"]].result() for row in rows):
            if outcome == "survived" and row.get("waiver", "-") not in ("", "-"):
                outcome = "waived"
            print(
                f"{row['id']} {row['unit']} {row['kind']} {row['operator']}: {outcome} "
                f"(build {build_time:.0f} s, run {run_time:.0f} s)",
                flush=True,
            )
            results.append((row, outcome, note, build_time, run_time))

    out.mkdir(parents=True, exist_ok=True)
    with (out / "results.tsv").open("w") as handle:
        handle.write("id\tunit\tkind\toperator\ttest\toutcome\tnote\tbuild_s\trun_s\n")
        for row, outcome, note, build_time, run_time in results:
            handle.write(
                f"{row['id']}\t{row['unit']}\t{row['kind']}\t{row['operator']}\t{row['test']}\t{outcome}\t{note}"
                f"\t{build_time:.0f}\t{run_time:.0f}\n"
            )

    counts = {}
    for _, outcome, _, _, _ in results:
        counts[outcome] = counts.get(outcome, 0) + 1
    killed = counts.get("killed", 0)
    equivalent = counts.get("equivalent", 0)
    survived = counts.get("survived", 0)
    waived = counts.get("waived", 0)
    other = len(results) - killed - equivalent - survived - waived
    print(
        f"mutants: {killed} killed, {equivalent} proved equivalent, {survived} survived, "
        f"{waived} waived, {other} without verdict"
    )
    for outcome in sorted(set(counts) - {"killed", "equivalent", "survived", "waived"}):
        print(f"mutants: {counts[outcome]} {outcome}")
    by_block = {}
    for row, outcome, _, _, _ in results:
        block = by_block.setdefault(block_of(row["file"]), {})
        block[outcome] = block.get(outcome, 0) + 1
    for block, tally in sorted(by_block.items()):
        listed = ", ".join(f"{count} {outcome}" for outcome, count in sorted(tally.items()))
        print(f"mutants: {block} rows: {sum(tally.values())} run, {listed}")
    # Each block has its own thirty rows and at most two waivers
    waived_by_block = {}
    for row, outcome, _, _, _ in results:
        if outcome == "waived":
            block = block_of(row["file"])
            waived_by_block[block] = waived_by_block.get(block, 0) + 1
    too_many = sorted(block for block, count in waived_by_block.items() if count > 2)
    for block in too_many:
        print(f"mutants: more than two survivors of {block} are waived")
    sys.exit(1 if survived or other or too_many else 0)


if __name__ == "__main__":
    main()
