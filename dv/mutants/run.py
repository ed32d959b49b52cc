#!/usr/bin/env python3
"""Plant each mutant of the table on a copy of rtl/ and run the test that must kill it."""

import argparse
import concurrent.futures
import csv
import io
import os
import re
import shutil
import signal
import subprocess
import sys
import time

RESULT_FIELDS = ("id", "unit", "kind", "test", "status", "result", "seconds", "detail")
FAILED_LINE = re.compile(r"^(TEST FAILED\b|FAIL$|\S+: FAIL\b)", re.MULTILINE)
NOT_RUN = ("line gone", "build error", "time-out", "baseline failed", "error")
TOP_RESULTS = "build/top/run/"
TOP_PROGRAMS = os.path.join("top", "prog")


def read_table(path):
    with open(path, encoding="utf-8") as handle:
        body = "".join(line for line in handle if not line.startswith("#"))
    return list(csv.DictReader(io.StringIO(body)))


# Work trees

def make_tree(root, tree):
    """A copy of rtl/ beside links to everything else of the repository."""
    if os.path.lexists(tree):
        shutil.rmtree(tree)
    os.makedirs(tree)
    for entry in os.listdir(root):
        if entry in ("rtl", "build", ".git"):
            continue
        os.symlink(os.path.join(root, entry), os.path.join(tree, entry))
    shutil.copytree(os.path.join(root, "rtl"), os.path.join(tree, "rtl"), symlinks=False)


def plant(tree, row):
    """Change the row's line in the copy. Returns None or the reason it can't."""
    path = os.path.join(tree, row["file"])
    if not os.path.exists(path):
        return "line gone"
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    matches = [index for index, line in enumerate(lines) if line.strip() == row["old"]]
    if not matches:
        return "line gone"

    # A line that moved is found again by its text, nearest the recorded number first
    recorded = int(row["line"]) - 1
    index = min(matches, key=lambda match: (abs(match - recorded), match))
    line = lines[index]
    indent = line[:len(line) - len(line.lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    return None


def seed_build(baseline_tree, tree):
    """Start from the baseline's build folder."""
    source = os.path.join(baseline_tree, "build")
    if os.path.isdir(source):
        shutil.copytree(source, os.path.join(tree, "build"), symlinks=True)


def touch_rtl(tree):
    """Make the RTL copy newer than every result seeded into the tree."""
    now = time.time()
    for folder, _, files in os.walk(os.path.join(tree, "rtl")):
        for name in files:
            os.utime(os.path.join(folder, name), (now, now))


def link_build(root, tree, folder):
    """Hard links to the repository's own build files under folder, or copies across devices."""
    source = os.path.join(root, "build", folder)
    if not os.path.isdir(source):
        return

    def link(source_file, target_file):
        try:
            os.link(source_file, target_file)
        except OSError:
            shutil.copy2(source_file, target_file)

    shutil.copytree(source, os.path.join(tree, "build", folder), symlinks=True, copy_function=link)


def run_command(command, log_path, timeout):
    """Run in a process group of its own so a time-out ends the whole test."""
    start = time.monotonic()
    with open(log_path, "w", encoding="utf-8") as log:
        process = subprocess.Popen(command, shell=True, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            status = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            status = None
    with open(log_path, encoding="utf-8", errors="replace") as log:
        output = log.read()
    return status, output, time.monotonic() - start


def last_lines(output, count=3):
    lines = [line.strip() for line in output.splitlines() if line.strip()]
    return " | ".join(lines[-count:])[:300]


def test_verdict(status, output):
    if status is None:
        return "time-out"
    if status != 0 or FAILED_LINE.search(output):
        return "failed"
    return "passed"


# Baseline and mutant runs

class Runner:
    def __init__(self, options):
        self.options = options
        self.root = os.path.abspath(options.root)
        self.work = os.path.abspath(options.work)
        self.baselines = {}

    def command(self, template, tree, test=""):
        return template.format(tree=tree, test=test, rtl=os.path.join(tree, "rtl"))

    def baseline(self, test):
        try:
            return self.baseline_run(test)
        except (OSError, ValueError) as error:
            return test, {"ok": False, "detail": str(error)}

    def passed_result(self, test):
        """Seconds of the test's run in the repository's own build, when that passed and is current."""
        if not self.options.reuse_results or not test.startswith(TOP_RESULTS):
            return None
        result = os.path.join(self.root, test)
        seconds = result[:-len(".result")] + ".seconds"
        try:
            with open(result, encoding="utf-8", errors="replace") as handle:
                lines = handle.read().splitlines()
            with open(seconds, encoding="utf-8") as handle:
                elapsed = float(handle.read().split()[0])
        except (OSError, ValueError, IndexError):
            return None
        if not lines or not lines[-1].startswith("TEST PASSED"):
            return None
        current = subprocess.run(["make", "-s", "-q", "-C", self.root, test], stdout=subprocess.DEVNULL,
                                 stderr=subprocess.DEVNULL, check=False)
        return elapsed if current.returncode == 0 else None

    def baseline_run(self, test):
        # A result that make test left current and passing is the baseline,
        # and the mutant trees start from the programs of that build
        elapsed = self.passed_result(test)
        if elapsed is not None:
            return test, {"ok": True, "tree": None, "seconds": elapsed}

        slug = re.sub(r"[^\w.-]+", "_", test).strip("_")
        tree = os.path.join(self.work, "baseline", slug)
        make_tree(self.root, tree)
        log = os.path.join(self.work, "baseline", slug + ".log")
        status, output, _ = run_command(self.command(self.options.build_command, tree),
                                        log, self.options.baseline_timeout)
        if status != 0:
            return test, {"ok": False, "detail": "does not build: " + last_lines(output)}
        status, output, seconds = run_command(self.command(self.options.command, tree, test),
                                              log, self.options.baseline_timeout)
        verdict = test_verdict(status, output)
        if verdict != "passed":
            return test, {"ok": False, "detail": "%s: %s" % (verdict, last_lines(output))}
        return test, {"ok": True, "tree": tree, "seconds": seconds}

    def mutant(self, row):
        try:
            return self.plant_and_test(row)
        except (OSError, ValueError) as error:
            return "error", 0.0, str(error)

    def plant_and_test(self, row):
        options = self.options
        baseline = self.baselines[row["test"]].result()[1]
        if not baseline["ok"]:
            return "baseline failed", 0.0, baseline["detail"]
        tree = os.path.join(self.work, row["id"])
        log = tree + ".log"
        make_tree(self.root, tree)
        problem = plant(tree, row)
        if problem:
            return problem, 0.0, "%s:%s" % (row["file"], row["line"])

        # A mutant that does not build is no kill
        status, output, _ = run_command(self.command(options.build_command, tree), log,
                                        options.baseline_timeout)
        if status != 0:
            return "build error", 0.0, last_lines(output)

        if baseline["tree"]:
            seed_build(baseline["tree"], tree)
        else:
            link_build(self.root, tree, TOP_PROGRAMS)
        touch_rtl(tree)
        timeout = max(options.timeout_floor, options.timeout_factor * baseline["seconds"])
        status, output, seconds = run_command(self.command(options.command, tree, row["test"]),
                                              log, timeout)
        verdict = test_verdict(status, output)
        if verdict == "time-out":
            return "time-out", seconds, "no verdict after %.1f s" % timeout
        if verdict == "failed":
            if not options.keep:
                shutil.rmtree(tree)
            return "killed", seconds, last_lines(output, 2)
        return "survived", seconds, ""


def check(rows, results):
    """Problems that make the run fail."""
    problems = []
    waived = [row for row in rows if row["status"] == "waived"]
    if len(waived) > 2:
        problems.append("%d rows waived, at most 2 may be" % len(waived))
    for row in rows:
        if row["status"] not in ("active", "equivalent", "waived"):
            problems.append("%s: unknown status %r" % (row["id"], row["status"]))
        elif row["status"] != "active" and not row["reason"].strip():
            problems.append("%s: %s without a reason" % (row["id"], row["status"]))
    for row, (result, _, detail) in zip(rows, results):
        if result in NOT_RUN:
            problems.append(("%s: %s %s" % (row["id"], result, detail)).rstrip())
        elif result == "survived" and row["status"] == "active":
            problems.append("%s: survived %s (%s)" % (row["id"], row["test"], row["new"]))
        elif result == "killed" and row["status"] == "equivalent":
            problems.append("%s: killed, but marked equivalent" % row["id"])
    return problems


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", required=True)
    parser.add_argument("--root", default=".", help="repository root")
    parser.add_argument("--work", default="build/mutants")
    parser.add_argument("--units", default="", help="run only these units")
    parser.add_argument("--ids", default="", help="run only these rows")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--build-command", default="make -s -C {tree} lint-slang",
                        help="command that must pass for the copy to count as built")
    parser.add_argument("--command", default="make -s -C {tree} {test}",
                        help="test command, with {tree}, {rtl} and {test} filled in")
    parser.add_argument("--timeout-factor", type=float, default=4.0,
                        help="wall-clock limit as a multiple of the baseline run")
    parser.add_argument("--timeout-floor", type=float, default=120.0)
    parser.add_argument("--baseline-timeout", type=float, default=3600.0)
    parser.add_argument("--keep", action="store_true", help="keep the trees of killed mutants")
    parser.add_argument("--reuse-results", action="store_true",
                        help="take a passing, current top-level result of the repository as the baseline")
    options = parser.parse_args()

    if not os.path.exists(options.table):
        print("mutants: no table %s" % options.table, file=sys.stderr)
        return 1
    rows = read_table(options.table)
    if options.units:
        rows = [row for row in rows if row["unit"] in options.units.split()]
    if options.ids:
        rows = [row for row in rows if row["id"] in re.split(r"[\s,]+", options.ids)]
    if not rows:
        print("mutants: no rows selected", file=sys.stderr)
        return 1
    os.makedirs(options.work, exist_ok=True)
    runner = Runner(options)

    # Every test must pass on the unchanged RTL first. The baselines are queued
    # ahead of the mutants, so a mutant waits only for its own test's baseline.
    tests = sorted({row["test"] for row in rows})
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        runner.baselines = {test: pool.submit(runner.baseline, test) for test in tests}
        results = list(pool.map(runner.mutant, rows))

    path = os.path.join(options.work, "results.csv")
    with open(path, "w", encoding="utf-8", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=RESULT_FIELDS, lineterminator="\n")
        writer.writeheader()
        for row, (result, seconds, detail) in zip(rows, results):
            writer.writerow({"id": row["id"], "unit": row["unit"], "kind": row["kind"],
                             "test": row["test"], "status": row["status"], "result": result,
                             "seconds": "%.1f" % seconds, "detail": detail})
            print("%-4s %-8s %-7s %-14s %s" % (row["id"], row["unit"], row["kind"], result,
                                               detail))

    counts = {}
    for result, _, _ in results:
        counts[result] = counts.get(result, 0) + 1
    problems = check(rows, results)
    summary = ", ".join("%d %s" % (counts[name], name) for name in sorted(counts))
    print("mutants: %d run, %s; results in %s" % (len(rows), summary, path))
    for problem in problems:
        print("mutants: " + problem)
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
