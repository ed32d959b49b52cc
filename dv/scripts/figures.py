#!/usr/bin/env python3
"""Read a measurement run's log, print its figure and judge it against the target."""
import argparse
import re
import sys

TARGETS = {
    "ipc": ("guest IPC on independent RV64GC code", ">=", 1.8),
    "bubble-nfp": ("bubbles per taken branch, next-fetch hit", "<=", 0.1),
    "bubble-btb": ("bubbles per taken branch, BTB hit", "<=", 1.1),
    "runahead": ("most data refills outstanding in one runahead episode", ">=", 4),
    "runahead-native": ("most data refills outstanding in one native runahead episode", ">=", 4),
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("kind", choices=sorted(TARGETS))
    parser.add_argument("log")
    parser.add_argument("--sim-status", type=int, default=0)
    parser.add_argument("--name", default="")
    args = parser.parse_args()
    try:
        with open(args.log, errors="replace") as log:
            text = log.read()
    except OSError:
        text = ""
    label, relation, target = TARGETS[args.kind]
    problems = []
    value = None

    if args.sim_status != 0 or "TEST PASSED" not in text:
        problems.append("the measurement run did not pass")
    if args.kind == "runahead-native":
        match = re.search(r"runahead: native episodes (\d+), most refills outstanding in one native "
                          r"episode (\d+)", text)
        if match:
            value = int(match.group(2))
            print(f"figure: {match.group(1)} native runahead episodes")
    elif args.kind == "runahead":
        match = re.search(r"runahead: episodes (\d+), most refills outstanding in one episode (\d+)", text)
        if match:
            value = int(match.group(2))
            print(f"figure: {match.group(1)} runahead episodes")
    else:
        match = re.search(r"window: instructions (\d+) cycles (\d+) taken (\d+)", text)
        if match:
            instructions, cycles, taken = (int(group) for group in match.groups())
            if args.kind == "ipc":
                value = instructions / cycles if cycles else 0.0
            else:
                value = (cycles - instructions / 2) / taken if taken else float("inf")
            print(f"figure: {instructions} instructions, {cycles} cycles, {taken} taken transfers")
    if value is None:
        problems.append("the log holds no measurement")
    else:
        met = value >= target if relation == ">=" else value <= target
        print(f"figure: {label}: {value:.2f} (target {relation} {target})")
        if not met:
            problems.append("target missed")
    for problem in problems:
        print(f"figure: {problem}")
    print(f"{'TEST FAILED' if problems else 'TEST PASSED'} {args.name}".rstrip())
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
