#!/usr/bin/env python3
"""Check that a late-read sweep put a consumer's read port on its producer's write-register cycle."""
import argparse
import collections
import re
import sys

# Cycles from a read port to W when nothing holds: IS, E3 and E4 ports. The
# producer is in the write register one cycle after it leaves W, so the
# critical case has the consumer leave W this many cycles plus one after it.
PORT_TO_W = {"IS": 8, "E3": 5, "E4": 4}


def read_symbols(path):
    symbols = {}
    with open(path, errors="replace") as table:
        for line in table:
            parts = line.split()
            if len(parts) == 3 and re.fullmatch(r"lr_[pc]_\d+", parts[2]):
                symbols[parts[2]] = int(parts[0], 16)
    return symbols


def read_map(path):
    """Guest PCs of every native bundle, from the translator's map."""
    bundles = {}
    with open(path, errors="replace") as listing:
        for line in listing:
            match = re.match(r"bundle ([0-9a-f]+) .* guest ((?:0x[0-9a-f]+ ?)*)words", line)
            if match:
                bundles[int(match.group(1), 16)] = [int(pc, 16) for pc in match.group(2).split()]
    return bundles


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("trace", help="W trace of the run: cycle and PC, one line a retired instruction or bundle")
    parser.add_argument("--symbols", required=True)
    parser.add_argument("--cases", required=True)
    parser.add_argument("--map", help="translator map, for a native run")
    parser.add_argument("--name", default="")
    args = parser.parse_args()
    problems = []

    try:
        symbols = read_symbols(args.symbols)
        bundles = read_map(args.map) if args.map else None
        cases = []
        with open(args.cases) as listing:
            for line in listing:
                index, producer, consumer, port = line.split()
                cases.append((int(index), producer, consumer, port))
        trace = []
        with open(args.trace) as listing:
            for line in listing:
                cycle, pc = line.split()
                trace.append((int(cycle), int(pc, 16)))
    except (OSError, ValueError) as error:
        print(f"cover: cannot read the inputs: {error}")
        print(f"TEST FAILED {args.name}".rstrip())
        return 1

    producer_case = {}
    consumer_case = {}
    for index, *_ in cases:
        try:
            producer_case.setdefault(symbols[f"lr_p_{index}"], []).append(index)
            consumer_case.setdefault(symbols[f"lr_c_{index}"], []).append(index)
        except KeyError:
            problems.append(f"case {index} has no labels in the symbol table")
            break

    # Consumer W cycle less producer W cycle, for every visit of a case
    last_producer = {}
    gaps = collections.defaultdict(set)
    for cycle, pc in trace:
        for guest_pc in (bundles.get(pc, []) if bundles is not None else [pc]):
            for index in producer_case.get(guest_pc, []):
                last_producer[index] = cycle
            for index in consumer_case.get(guest_pc, []):
                if index in last_producer:
                    gaps[index].add(cycle - last_producer.pop(index))

    groups = collections.defaultdict(list)
    for index, producer, consumer, port in cases:
        groups[(producer, port)].append(index)
    for (producer, port), indices in sorted(groups.items()):
        critical = PORT_TO_W[port] + 1
        seen = sorted(set().union(*(gaps[index] for index in indices)))
        hits = sum(1 for index in indices if critical in gaps[index])
        print(f"cover: {producer} to {port} port: {hits} of {len(indices)} cases leave W {critical} cycles "
              f"after the producer; gaps seen {seen[:24]}")
        if not hits:
            problems.append(f"no {producer} case read at the {port} port while its producer was in the write register")
    if not any(gaps.values()):
        problems.append("the trace holds no case")
    for problem in problems:
        print(f"cover: {problem}")
    print(f"{'TEST FAILED' if problems else 'TEST PASSED'} {args.name}".rstrip())
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
