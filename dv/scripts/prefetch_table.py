#!/usr/bin/env python3
"""Print the prefetch figure as a table from the logs of its four runs."""
import argparse
import re
import sys

VARIANTS = {
    "pf_figure_base": ("off", "off"),
    "pf_figure_prefetch": ("on", "off"),
    "pf_figure_runahead": ("off", "on"),
    "pf_figure_both": ("on", "on"),
}


def measure(path):
    try:
        with open(path, errors="replace") as log:
            text = log.read()
    except OSError:
        return None
    window = re.search(r"window: instructions (\d+) cycles (\d+)", text)
    kernel = re.search(r"kernel: (\d+) iterations", text)
    demand = re.search(r"lines: (\d+) demand loads, (\d+) waited for a refill", text)
    used = re.search(r"prefetch: issued (\d+) dropped (\d+) used (\d+)", text)
    if "TEST PASSED" not in text or not (window and kernel and demand):
        return None
    iterations = int(kernel.group(1))
    return (int(window.group(2)) / iterations, int(demand.group(2)), iterations,
            used.group(3) if used else "-", used.group(1) if used else "-")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("logs", nargs="+")
    args = parser.parse_args()
    rows = []
    missing = []
    for path in args.logs:
        name = re.sub(r"\.log$", "", path.rsplit("/", 1)[-1])
        result = measure(path)
        if name not in VARIANTS or result is None:
            missing.append(path)
            continue
        rows.append((*VARIANTS[name], *result))
    print("| Prefetcher | Runahead | Cycles per iteration | Demand misses | Prefetched lines used | Prefetches issued |")
    print("| --- | --- | ---: | ---: | ---: | ---: |")
    for prefetcher, runahead, cycles, misses, iterations, used, issued in rows:
        print(f"| {prefetcher} | {runahead} | {cycles:.1f} | {misses} of {iterations} | {used} | {issued} |")
    for path in missing:
        print(f"prefetch-figure: no measurement in {path}")
    return 1 if missing else 0


if __name__ == "__main__":
    sys.exit(main())
