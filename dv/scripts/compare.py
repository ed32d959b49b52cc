#!/usr/bin/env python3
"""Compare the core's commit log with the reference simulator's, instruction by instruction."""
import argparse
import re
import sys

RECORD = re.compile(r"core\s+\d+:\s+(\d)\s+0x([0-9a-fA-F]+)(?:\s+\((0x[0-9a-fA-F]+)\))?(.*)$")


def parse(path, entry):
    """Records (priv, pc, inst, writes) from the first one at the entry point on."""
    records = []
    started = entry is None
    with open(path, errors="replace") as log:
        for number, line in enumerate(log, 1):
            match = RECORD.match(line.strip())
            if not match:
                continue
            priv = int(match.group(1))
            pc = int(match.group(2), 16)
            if not started:
                if pc != entry:
                    continue
                started = True
            tokens = match.group(4).split()
            writes = []
            position = 0
            while position < len(tokens):
                name = tokens[position]
                if name == "mem":
                    # address, and data for a store
                    position += 2
                    if position < len(tokens) and tokens[position].startswith("0x"):
                        position += 1
                    continue
                value = tokens[position + 1] if position + 1 < len(tokens) else "0x0"
                position += 2
                if re.fullmatch(r"[xf]\d+", name):
                    writes.append((name, int(value, 16)))
            records.append((priv, pc, match.group(3) or "", tuple(writes), number))
    return records


def show(record):
    priv, pc, inst, writes, number = record
    text = " ".join(f"{name}=0x{value:016x}" for name, value in writes)
    return f"line {number}: priv {priv} pc 0x{pc:016x} {inst} {text}".rstrip()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("core_log")
    parser.add_argument("reference_log")
    parser.add_argument("--entry", default="0x80000000")
    parser.add_argument("--sim-log", help="simulation output, which must end the test cleanly")
    parser.add_argument("--reference-status", type=int, default=0)
    parser.add_argument("--sim-status", type=int, default=0)
    parser.add_argument("--name", default="")
    args = parser.parse_args()
    entry = int(args.entry, 16)

    problems = []
    core = []
    reference = []
    try:
        core = parse(args.core_log, entry)
        reference = parse(args.reference_log, entry)
    except OSError as error:
        problems.append(f"cannot read a log: {error}")
    if not core:
        problems.append("the core retired nothing at or after the entry point")
    if args.reference_status != 0:
        problems.append(f"the reference run ended with status {args.reference_status}")
    if args.sim_status != 0:
        problems.append(f"the simulation ended with status {args.sim_status}")
    if args.sim_log:
        try:
            with open(args.sim_log, errors="replace") as sim:
                if "TEST PASSED" not in sim.read():
                    problems.append("the simulation did not end with TEST PASSED")
        except OSError as error:
            problems.append(f"cannot read the simulation log: {error}")

    for index, record in enumerate(core):
        if index >= len(reference):
            problems.append(f"the core retired more than the reference's {len(reference)} instructions")
            break
        expected = reference[index]
        if record[:2] != expected[:2] or record[3] != expected[3]:
            problems.append(f"instruction {index} differs")
            print(f"compare: first difference at instruction {index}")
            for earlier in reference[max(0, index - 6):index]:
                print(f"  agreed    {show(earlier)}")
            print(f"  reference {show(expected)}")
            print(f"  core      {show(record)}")
            break

    print(f"compare: {len(core)} instructions checked against {len(reference)} reference records")
    for problem in problems:
        print(f"compare: {problem}")
    verdict = "TEST FAILED" if problems else "TEST PASSED"
    print(f"{verdict} {args.name}".rstrip())
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
