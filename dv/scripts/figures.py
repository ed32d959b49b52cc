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
    "native-uops": ("micro-ops per cycle, seven-slot bundle loop", ">=", 6.0),
    "lookup-bubbles": ("bubbles on a translation lookup hit", "<=", 2),
    "prefetch": ("most lines sent in one runahead episode that the program then used", ">=", 4),
    "returns": ("return mispredicts in the window, nesting within the return stack", "<=", 0),
    "pairs": ("share of instructions retired in pairs, independent code", ">=", 0.9),
    "runahead-native": ("most data refills outstanding in one native runahead episode", ">=", 4),
    "exit-native": ("bubbles on a predicted EXIT into another translation", "<=", 2),
    "exit-guest": ("bubbles on a predicted EXIT x1 back to guest code", "<=", 0.1),
    "exit-native-btb": ("bubbles on a predicted EXIT into another translation, BTB hit only", "<=", 2),
    "prefetch-kernel": ("cycles per iteration of the strided kernel", None, None),
    "prefetch-kernel-used": ("lines read ahead of their demand load and used by it", ">=", 1),
    "exit-native-btb-empty": ("bubbles on a predicted EXIT into another translation, BTB hit only, "
                              "fetch queue empty", "<=", 2),
}


def prefetch_kernel(text, kind, problems):
    """Cycles per iteration and demand misses of the strided kernel; with the
    prefetcher on, the lines it brought in must be used by demand loads."""
    window = re.search(r"window: instructions (\d+) cycles (\d+)", text)
    kernel = re.search(r"kernel: (\d+) iterations", text)
    demand = re.search(r"lines: (\d+) demand loads, (\d+) waited for a refill, (\d+) faulted, "
                       r"(\d+) lines read before their first demand load and then used", text)
    counters = re.search(r"prefetch: issued (\d+) dropped (\d+) used (\d+)", text)
    if not (window and kernel and demand):
        return None
    cycles, iterations = int(window.group(2)), int(kernel.group(1))
    loads, waits, ahead = int(demand.group(1)), int(demand.group(2)), int(demand.group(4))
    if iterations == 0 or loads != iterations:
        problems.append(f"{loads} demand loads of the array for {iterations} iterations")
        return None
    print(f"figure: cycles per iteration {cycles / iterations:.2f}")
    print(f"figure: demand misses {waits} of {loads} loads")
    print(f"figure: lines read ahead of their demand load and used by it {ahead}")
    if counters:
        print(f"figure: prefetch counters issued {counters.group(1)} dropped {counters.group(2)} "
              f"used {counters.group(3)}")
    if kind == "prefetch-kernel":
        return cycles / iterations
    if not counters:
        problems.append("the program printed no prefetch counters")
    elif int(counters.group(3)) < 1:
        problems.append("no prefetched line was used by a load")
    return ahead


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
    if args.kind.startswith("prefetch-kernel"):
        value = prefetch_kernel(text, args.kind, problems)
    elif args.kind == "native-uops":
        match = re.search(r"native window: iterations (\d+) bundles (\d+) micro-ops (\d+) cycles (\d+)", text)
        if match:
            iterations, bundles, uops, cycles = (int(group) for group in match.groups())
            if iterations > 0 and cycles > 0:
                value = uops / cycles
            print(f"figure: {iterations} iterations, {bundles} bundles, {uops} micro-ops, {cycles} cycles")
    elif args.kind == "lookup-bubbles":
        match = re.search(r"lookup: (\d+) entries from guest mode, (\d+) cycles", text)
        if match:
            entries, cycles = int(match.group(1)), int(match.group(2))
            if entries > 0:
                value = cycles / entries - 1
            print(f"figure: {entries} entries, {cycles} cycles from the guest bundle to the native one")
    elif args.kind == "prefetch":
        match = re.search(r"prefetch: (\d+) lines sent in runahead, (\d+) of them used by the program, "
                          r"most used in one episode (\d+)", text)
        if match:
            value = int(match.group(3))
            print(f"figure: {match.group(1)} lines sent in runahead, {match.group(2)} used")
    elif args.kind == "returns":
        match = re.search(r"return (\d+)/(\d+) mispredicted/resolved", text)
        if match:
            value = int(match.group(1))
            print(f"figure: {match.group(2)} returns resolved in the window")
            if int(match.group(2)) == 0:
                problems.append("no return resolved in the window")
    elif args.kind == "pairs":
        match = re.search(r"window: instructions (\d+) cycles (\d+) taken (\d+) pairs (\d+)", text)
        if match:
            instructions, pairs = int(match.group(1)), int(match.group(4))
            value = 2 * pairs / instructions if instructions else 0.0
            print(f"figure: {instructions} instructions, {pairs} pairs")
    elif args.kind == "runahead-native":
        match = re.search(r"runahead: native episodes (\d+), most refills outstanding in one native "
                          r"episode (\d+)", text)
        if match:
            value = int(match.group(2))
            print(f"figure: {match.group(1)} native runahead episodes")
    elif args.kind in ("exit-native", "exit-guest", "exit-native-btb", "exit-native-btb-empty"):
        match = re.search(r"exits: (\d+) to native code with (\d+) bubbles, (\d+) to guest code with (\d+) bubbles",
                          text)
        if match:
            counts = [int(group) for group in match.groups()]
            exits, bubbles = counts[0:2] if args.kind != "exit-guest" else counts[2:4]
            if exits > 0:
                value = bubbles / exits
            print(f"figure: {exits} exits in the window, {bubbles} bubbles")
            # Every exit into a translation is followed by one to guest code
            if counts[0] != counts[2]:
                problems.append(f"{counts[0]} exits to native code and {counts[2]} to guest code in the window")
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
    elif relation is None:
        print(f"figure: {label}: {value:.2f} (measured, no target)")
    else:
        met = {">=": value >= target, "<=": value <= target, "==": abs(value - target) < 0.005}[relation]
        print(f"figure: {label}: {value:.2f} (target {relation} {target})")
        if not met:
            problems.append("target missed")
    for problem in problems:
        print(f"figure: {problem}")
    print(f"{'TEST FAILED' if problems else 'TEST PASSED'} {args.name}".rstrip())
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
