#!/usr/bin/env python3
"""Run every mutant of the table against its own test, each in a copy of the tree."""

import argparse
import concurrent.futures
import os
import queue
import re
import shutil
import subprocess
import sys
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
COPIED = ["rtl", "dv", "sw", "syn", "Makefile", "doc/known_issues.rst"]
LINT = ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Irtl/include",
        "-f", "rtl/tv_top.f", "--top-module", "tv_top"]
BUILD_LOGS = ("build.log", "radix.log", "sva_build.log", "verilator.log")
ACCEPTED = ("waived",)
MAX_WAIVED = 2
EQUIVALENT = "equivalent"


def read_table(path):
    with open(path) as handle:
        lines = [line.rstrip("\n") for line in handle if not line.startswith("#")]
    columns = lines[0].split("\t")
    return columns, [dict(zip(columns, line.split("\t"))) for line in lines[1:] if line]


def write_results(path, columns, rows, results):
    """Copy the run's verdicts into the table's result column."""
    with open(path) as handle:
        header = [line for line in handle if line.startswith("#")]
    for row in rows:
        verdict = results.get(row["id"])
        if verdict is None:
            continue
        if verdict["result"] == "survived" and row["result"].startswith(ACCEPTED):
            continue
        if verdict["result"] == EQUIVALENT and row["result"].startswith(EQUIVALENT):
            continue
        row["result"] = verdict["result"]
    with open(path, "w") as handle:
        handle.writelines(header)
        handle.write("\t".join(columns) + "\n")
        for row in rows:
            handle.write("\t".join(row[column] for column in columns) + "\n")


def make_copy(folder, tree):
    if os.path.exists(folder):
        shutil.rmtree(folder)
    os.makedirs(os.path.join(folder, "doc"))
    for item in COPIED:
        source = os.path.join(tree, item)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(folder, item))
        else:
            shutil.copy2(source, os.path.join(folder, item))


def apply(folder, row):
    """Plant one row in the copy. Returns the reason it cannot be planted, if any, and a note."""
    path = os.path.join(folder, row["file"])
    if not os.path.exists(path):
        return "line gone", "file missing"
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"])
    detail = ""
    if not (0 < number <= len(lines) and lines[number - 1].count(row["old"]) == 1):
        # Edits above the row move it, so a unique whole line elsewhere still counts
        matches = [index + 1 for index, line in enumerate(lines) if line.strip() == row["old"]]
        if len(matches) != 1:
            return "line gone", f"old text found on {len(matches)} lines"
        number = matches[0]
        detail = f"moved to line {number}"
    lines[number - 1] = lines[number - 1].replace(row["old"], row["new"], 1)
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return None, detail


def build_failed(folder):
    """True when a simulator build log in the copy reports an error."""
    for directory, _, files in os.walk(os.path.join(folder, "build")):
        for name in files:
            if name in BUILD_LOGS:
                with open(os.path.join(directory, name), errors="replace") as handle:
                    text = handle.read()
                if re.search(r"^%Error|\berror:", text, re.MULTILINE):
                    return True
    return False


def first_failure(log):
    """A short reason taken from the test's log."""
    if not os.path.exists(log):
        return ""
    with open(log, errors="replace") as handle:
        for line in handle:
            if re.search(r"Assertion failed|mismatch|MISMATCH|watchdog|FAIL|%Error|Error", line):
                return line.strip()[:120]
    return ""


def drop_objects(folder):
    """Remove the Verilator object folders, keeping the logs."""
    for directory, _, files in os.walk(os.path.join(folder, "build"), topdown=False):
        if any(name.endswith("_classes.mk") for name in files):
            shutil.rmtree(directory, ignore_errors=True)


# Wall-clock limits in seconds, against a hung run rather than a slow one: a
# test's own cycle watchdog is what stops a mutant that hangs the design. On a
# loaded machine a unit test can take several times its time alone
# (test-wdec about 450 s with two cores of an eight-core machine).
EQUIVALENCE_LIMIT = 1800


def time_limit(target):
    """Wall-clock limit of one test. Top-level testbenches take about 9 minutes to build."""
    return 3600 if target.startswith(("test-top", "test-fe")) else 1800


def equivalence_config(tree, row):
    """The eqy configuration that proves a row equivalent, if it has one."""
    if row is None:
        return None
    path = os.path.join(tree, "dv", "mutants", "equiv", row["id"] + ".eqy")
    return path if os.path.exists(path) else None


def prove(folder, tree, config, cpus, start):
    """Run eqy on the planted copy against the unmutated RTL under gold/."""
    shutil.copytree(os.path.join(tree, "rtl"), os.path.join(folder, "gold"))
    jobs = str(len(cpus.split(",")))
    command = ["taskset", "-c", cpus, "timeout", str(EQUIVALENCE_LIMIT), "eqy", "-f", "-j", jobs,
               "-d", "eqy", os.path.relpath(config, tree)]
    status = subprocess.run(command, cwd=folder, capture_output=True, text=True)
    with open(os.path.join(folder, "eqy.log"), "w") as handle:
        handle.write(status.stdout + status.stderr)
    seconds = round(time.time() - start)
    proved = (status.returncode == 0 and os.path.exists(os.path.join(folder, "eqy", "PASS"))
              and "Successfully proved designs equivalent" in status.stdout)
    if proved:
        return {"result": EQUIVALENT, "seconds": seconds, "detail": "eqy"}
    detail = "timeout" if status.returncode == 124 else (status.stdout.strip().splitlines()
                                                         or [""])[-1][:120]
    return {"result": "not proved", "seconds": seconds, "detail": detail}


def run_one(folder, tree, row, target, cpus, cache):
    """Copy, plant, build check and test. Returns the verdict for one row."""
    start = time.time()
    make_copy(folder, tree)
    detail = ""
    if row is not None:
        failure, detail = apply(folder, row)
        if failure:
            return {"result": failure, "seconds": 0, "detail": detail}
        lint = subprocess.run(LINT, cwd=folder, capture_output=True, text=True)
        if lint.returncode != 0:
            error = next((line for line in lint.stderr.splitlines() if "%Error" in line), "")
            return {"result": "no build", "seconds": round(time.time() - start), "detail": error}

        # A row proved equivalent is checked by its proof, which its test cannot fail
        config = equivalence_config(tree, row)
        if config:
            return prove(folder, tree, config, cpus, start)

    command = ["taskset", "-c", cpus, "timeout", str(time_limit(target)), "make",
               "--no-print-directory", "BUILD=build", target]
    # No coverage data is needed here, and one compiler cache serves every copy
    environment = dict(os.environ, TV_COVERAGE="0", CCACHE_DIR=cache)
    status = subprocess.run(command, cwd=folder, env=environment, capture_output=True, text=True)
    seconds = round(time.time() - start)
    results = os.path.join(folder, "build", "results")
    verdict = None
    for name in os.listdir(results) if os.path.isdir(results) else []:
        with open(os.path.join(results, name)) as handle:
            text = handle.read()
        if f"target {target}\n" in text or text.rstrip().endswith(f"target {target}"):
            verdict = text.split()[0]
            log = os.path.join(folder, "build", "logs", name + ".log")
    if status.returncode == 124:
        outcome = "timeout"
    elif verdict is None:
        outcome, detail = "no result", status.stdout[-200:].strip()
    elif verdict == "PASS":
        outcome = "passed" if row is None else "survived"
    elif build_failed(folder):
        outcome = "no build"
    else:
        outcome = "failed" if row is None else "killed"
        detail = detail or first_failure(log)
    drop_objects(folder)
    return {"result": outcome, "seconds": seconds, "detail": detail}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=os.path.join(ROOT, "dv/mutants/mutants.tsv"))
    parser.add_argument("--build", default=os.path.join(ROOT, "build/mutants"))
    parser.add_argument("--jobs", type=int, default=4, help="tests run at a time")
    parser.add_argument("--ids", default="", help="comma-separated rows, all when empty")
    parser.add_argument("--source", default=ROOT, help="tree to copy, the repository by default")
    parser.add_argument("--baseline-only", action="store_true", help="unmutated targets only")
    parser.add_argument("--record", action="store_true", help="write verdicts into the table")
    args = parser.parse_args()

    columns, rows = read_table(args.table)
    chosen = [row for row in rows if not args.ids or row["id"] in args.ids.split(",")]
    build = os.path.abspath(args.build)
    tree = os.path.abspath(args.source)
    os.makedirs(build, exist_ok=True)

    # Each running test gets its own share of the cores, which nproc inside reports
    cores = sorted(os.sched_getaffinity(0))
    share = max(1, len(cores) // args.jobs)
    slots = queue.Queue()
    for index in range(args.jobs):
        part = cores[(index * share) % len(cores):][:share] or cores[:share]
        slots.put(",".join(str(core) for core in part))

    def work(name, row, target):
        cpus = slots.get()
        try:
            return run_one(os.path.join(build, name), tree, row, target, cpus,
                           os.path.join(build, "ccache"))
        finally:
            slots.put(cpus)

    # Unmutated targets go first in the queue, then every row
    targets = sorted({row["target"] for row in chosen})
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        baseline = {target: pool.submit(work, "base-" + target, None, target) for target in targets}
        if args.baseline_only:
            chosen = []
        mutants = {row["id"]: pool.submit(work, row["id"], row, row["target"]) for row in chosen}

        status = 0
        for target, future in baseline.items():
            verdict = future.result()
            print(f"base {target} {verdict['result']} {verdict['seconds']} s", flush=True)
            if verdict["result"] != "passed":
                status = 1

        results = {}
        for row in chosen:
            verdict = mutants[row["id"]].result()
            results[row["id"]] = verdict
            accepted = verdict["result"] in ("killed", EQUIVALENT) or (
                verdict["result"] == "survived" and row["result"].startswith(ACCEPTED))
            note = " (waived)" if verdict["result"] == "survived" and accepted else ""
            print(f"{row['id']} {verdict['result']}{note} {row['target']} "
                  f"{verdict['seconds']} s {verdict['detail']}".rstrip(), flush=True)
            if not accepted:
                status = 1

    with open(os.path.join(build, "results.tsv"), "w") as handle:
        handle.write("id\ttarget\tresult\tseconds\tdetail\n")
        for row in chosen:
            verdict = results[row["id"]]
            handle.write(f"{row['id']}\t{row['target']}\t{verdict['result']}\t"
                         f"{verdict['seconds']}\t{verdict['detail']}\n")

    waived = [row["id"] for row in rows if row["result"].startswith("waived")]
    if len(waived) > MAX_WAIVED:
        print(f"{len(waived)} rows waived, at most {MAX_WAIVED} allowed")
        status = 1
    killed = sum(1 for verdict in results.values() if verdict["result"] == "killed")
    proved = sum(1 for verdict in results.values() if verdict["result"] == EQUIVALENT)
    if chosen:
        print(f"{killed} of {len(chosen)} mutants killed, {proved} proved equivalent")

    if args.record:
        write_results(args.table, columns, rows, results)
    return status


if __name__ == "__main__":
    sys.exit(main())
