#!/usr/bin/env python3
"""Per-unit line and branch coverage of the RTL from a merged Verilator coverage file."""

import argparse
import collections
import re
import subprocess
import sys

RTL_FILE = re.compile(r"^rtl/lod_([a-z0-9]+)[a-z0-9_]*\.sv$")
BENCH_FILE = re.compile(r"^dv/tb/")


def read_points(path):
    points = []
    with open(path) as coverage_file:
        for text in coverage_file:
            if not text.startswith("C '"):
                continue
            body, count = text.rstrip("\n").rsplit("' ", 1)
            fields = {}
            for item in body[3:].split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            fields["count"] = int(count)
            points.append(fields)
    return points


def span_lines(span):
    lines = set()
    for part in span.split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


def read_exclusions(path):
    """Excluded lines per file, and excluded cover points (lines starting with "cover")."""
    exclusions = collections.defaultdict(list)
    excluded_covers = {}
    if not path:
        return exclusions, excluded_covers
    with open(path) as exclusion_file:
        for number, text in enumerate(exclusion_file, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 2)
            if len(parts) < 3:
                sys.exit(f"{path}:{number}: an exclusion needs a file, lines and a reason")
            file_name, lines, reason = parts
            if file_name == "cover":
                excluded_covers[lines] = reason
                continue
            exclusions[file_name].append((span_lines(lines), reason))
    return exclusions, excluded_covers


def unit_of(file_name):
    match = RTL_FILE.match(file_name)
    if not match or file_name.endswith("_checker.sv"):
        return None
    return match.group(1)


def added_lines(revision, file_name):
    """Line numbers of the file that are new since the revision."""
    result = subprocess.run(["git", "diff", "-U0", revision, "--", file_name], capture_output=True,
                            text=True)
    if result.returncode != 0:
        sys.exit(f"coverage: git diff against {revision} failed for {file_name}")
    lines = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", result.stdout, re.MULTILINE):
        start = int(match.group(1))
        count = int(match.group(2)) if match.group(2) is not None else 1
        lines.update(range(start, start + count))
    return lines


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("coverage", help="merged coverage file")
    parser.add_argument("--exclusions", help="file, lines and reason per exclusion")
    parser.add_argument("--minimum", type=float, default=90.0, help="required percentage")
    parser.add_argument("--verdicts", nargs="*", default=[], help="verdict file of each run")
    parser.add_argument("--known-failures", help="known failures, one 'suite.name reason' a line")
    parser.add_argument("--by-file", action="store_true", help="also list every file")
    parser.add_argument("--since", help="also report the lines added since this git revision")
    parser.add_argument("--checker-covers", nargs="*", default=[],
                        help="checker files whose cover points must be hit as well")
    args = parser.parse_args()

    points = read_points(args.coverage)
    exclusions, excluded_covers = read_exclusions(args.exclusions)
    failures = []

    def excluded(file_name, line):
        return any(line in lines for lines, _ in exclusions.get(file_name, []))

    # Both arms of an if carry the line of the if, so an arm is excluded by
    # the lines it spans, and by that line only when it spans none
    def excluded_arm(file_name, point):
        span = span_lines(point.get("S", ""))
        if span:
            return all(excluded(file_name, line) for line in span)
        return excluded(file_name, int(point.get("l", "0")))

    # Merge instances: a line or a branch is covered if any instance ran it
    line_hits = collections.defaultdict(int)
    branch_hits = collections.defaultdict(int)
    excluded_hits = collections.defaultdict(int)
    cover_points = {}
    for point in points:
        file_name = point.get("f", "")
        kind = point.get("t", "")
        if kind == "user":
            if BENCH_FILE.match(file_name) or file_name in args.checker_covers:
                name = point.get("h", point.get("o", "?"))
                name = name.split(".u_commit_monitor.")[-1].split(".u_memory.")[-1]
                name = name.replace("__BRA__", "[").replace("__KET__", "]").replace("__DOT__", ".")
                cover_points[name] = cover_points.get(name, 0) + point["count"]
            continue
        if unit_of(file_name) is None:
            continue
        line = int(point.get("l", "0"))
        for covered_line in span_lines(point.get("S", "")):
            if excluded(file_name, covered_line):
                excluded_hits[(file_name, covered_line)] += point["count"]
            else:
                line_hits[(file_name, covered_line)] += point["count"]
        if kind == "branch":
            key = (file_name, line, point.get("n", ""), point.get("o", ""))
            if excluded_arm(file_name, point):
                excluded_hits[(file_name, line)] += point["count"]
            else:
                branch_hits[key] += point["count"]

    # Per unit and per file
    def tally(rows, group):
        table = collections.OrderedDict()
        for key, count in sorted(rows.items()):
            name = group(key[0])
            hit, total = table.get(name, (0, 0))
            table[name] = (hit + (count > 0), total + 1)
        return table

    by_unit = lambda file_name: unit_of(file_name)
    by_file = lambda file_name: file_name
    unit_lines = tally(line_hits, by_unit)
    unit_branches = tally(branch_hits, by_unit)

    def print_table(title, lines, branches):
        print(f"{title:<28} {'lines':>13} {'line %':>7} {'branches':>13} {'branch %':>9}")
        for name in sorted(set(lines) | set(branches)):
            line_hit, line_total = lines.get(name, (0, 0))
            branch_hit, branch_total = branches.get(name, (0, 0))
            print(f"{name:<28} {line_hit:>6}/{line_total:<6} {percent(line_hit, line_total):>7.1f}"
                  f" {branch_hit:>6}/{branch_total:<6} {percent(branch_hit, branch_total):>9.1f}")

    print_table("unit", unit_lines, unit_branches)
    line_hit = sum(hit for hit, _ in unit_lines.values())
    line_total = sum(total for _, total in unit_lines.values())
    branch_hit = sum(hit for hit, _ in unit_branches.values())
    branch_total = sum(total for _, total in unit_branches.values())
    line_percent = percent(line_hit, line_total)
    branch_percent = percent(branch_hit, branch_total)
    print(f"{'total':<28} {line_hit:>6}/{line_total:<6} {line_percent:>7.1f}"
          f" {branch_hit:>6}/{branch_total:<6} {branch_percent:>9.1f}")
    if args.by_file:
        print()
        print_table("file", tally(line_hits, by_file), tally(branch_hits, by_file))
    # Lines added since a revision, with every one that never ran
    if args.since:
        fresh = {name: added_lines(args.since, name)
                 for name in sorted({key[0] for key in line_hits} | {key[0] for key in branch_hits})}
        new_lines = {key: count for key, count in line_hits.items() if key[1] in fresh[key[0]]}
        new_branches = {key: count for key, count in branch_hits.items() if key[1] in fresh[key[0]]}
        print()
        print_table(f"added since {args.since}", tally(new_lines, by_file), tally(new_branches, by_file))
        hit = sum(1 for count in new_lines.values() if count > 0)
        branch_hit = sum(1 for count in new_branches.values() if count > 0)
        print(f"{'total added':<28} {hit:>6}/{len(new_lines):<6} {percent(hit, len(new_lines)):>7.1f}"
              f" {branch_hit:>6}/{len(new_branches):<6} {percent(branch_hit, len(new_branches)):>9.1f}")
        missed = sorted(key for key, count in new_lines.items() if count == 0)
        missed_arms = sorted({key[:2] for key, count in new_branches.items() if count == 0})
        for file_name, line in missed:
            print(f"  line never run: {file_name}:{line}")
        for file_name, line in missed_arms:
            print(f"  branch arm never taken: {file_name}:{line}")

    if line_percent < args.minimum:
        failures.append(f"line coverage {line_percent:.1f} % is below {args.minimum:g} %")
    if branch_percent < args.minimum:
        failures.append(f"branch coverage {branch_percent:.1f} % is below {args.minimum:g} %")

    # An excluded line that ran means the exclusion is wrong
    for (file_name, line), count in sorted(excluded_hits.items()):
        if count > 0:
            failures.append(f"excluded line {file_name}:{line} ran {count} times")
    excluded_count = sum(len(lines) for entries in exclusions.values() for lines, _ in entries)
    print(f"\nexcluded: {excluded_count} source lines in {len(exclusions)} files")

    # Cover points of the test plan
    print("\ncover points")
    if not cover_points:
        failures.append("the coverage file holds no cover points of the bench")
    natural = lambda name: [int(part) if part.isdigit() else part for part in re.split(r"(\d+)", name)]
    for name, count in sorted(cover_points.items(), key=lambda item: natural(item[0])):
        if name in excluded_covers:
            print(f"  {name:<44} {count:>10}  excluded: {excluded_covers[name]}")
            if count != 0:
                failures.append(f"excluded cover point {name} was hit {count} times")
            continue
        print(f"  {name:<44} {count:>10}")
        if count == 0:
            failures.append(f"cover point {name} never hit")
    for name in sorted(set(excluded_covers) - set(cover_points)):
        failures.append(f"excluded cover point {name} is not in the coverage file")

    # Runs; a failed run of a listed known failure is named but not counted
    known = set()
    if args.known_failures:
        with open(args.known_failures) as known_file:
            known = {line.split()[0] for line in known_file if line.strip()}
    runs = 0
    known_failed = []
    for path in args.verdicts:
        runs += 1
        try:
            with open(path) as verdict_file:
                verdict = verdict_file.read().strip()
        except OSError:
            verdict = f"FAILED {path} (no verdict)"
        if not verdict.startswith("PASSED"):
            run = verdict[len('FAILED '):]
            if run.split()[0].replace("/", ".", 1) in known:
                known_failed.append(run)
            else:
                failures.append(f"run {run}")
    print(f"\nruns: {runs}, failed: {sum(1 for text in failures if text.startswith('run '))}, "
          f"known failures: {len(known_failed)}")

    for run in known_failed:
        print(f"coverage: known failure, not counted as a failure: {run}")
    for text in failures:
        print(f"coverage: {text}")
    print("coverage: FAILED" if failures else "coverage: PASSED")


if __name__ == "__main__":
    main()
