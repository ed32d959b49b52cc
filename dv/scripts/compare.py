#!/usr/bin/env python3
"""Compare the core's commit log with the reference simulator's, instruction by instruction."""
import argparse
import re
import sys

RECORD = re.compile(r"core\s+\d+:\s+(\d)\s+0x([0-9a-fA-F]+)(?:\s+\((0x[0-9a-fA-F]+)\))?(.*)$")


def parse(path, entry):
    """Records (priv, pc, inst, writes, line, stores) from the first one at the entry point on."""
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
            stores = []
            position = 0
            while position < len(tokens):
                name = tokens[position]
                if name == "mem":
                    # address, and data for a store; the data's width gives the size
                    address = int(tokens[position + 1], 16)
                    position += 2
                    if position < len(tokens) and tokens[position].startswith("0x"):
                        digits = tokens[position][2:]
                        stores.append((address, len(digits) // 2, int(digits, 16)))
                        position += 1
                    continue
                value = tokens[position + 1] if position + 1 < len(tokens) else "0x0"
                position += 2
                if re.fullmatch(r"[xf]\d+", name):
                    writes.append((name, int(value, 16)))
            records.append((priv, pc, match.group(3) or "", tuple(writes), number, tuple(stores)))
    return records


STORE = re.compile(r"store\s+0x([0-9a-fA-F]+)\s+(\d+)\s+0x([0-9a-fA-F]+)$")


def parse_stores(path):
    """Committed stores (address, size, data) in commit order, from the store log."""
    stores = []
    with open(path, errors="replace") as log:
        for number, line in enumerate(log, 1):
            line = line.strip()
            if not line:
                continue
            match = STORE.match(line)
            if not match:
                raise ValueError(f"{path} line {number} is not a store record: {line}")
            stores.append((int(match.group(1), 16), int(match.group(2)), int(match.group(3), 16)))
    return stores


def show_store(store):
    address, size, data = store
    return f"{size} bytes at 0x{address:016x} data 0x{data:0{size * 2}x}"


def show(record):
    priv, pc, inst, writes, number, _ = record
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
    parser.add_argument("--stores", help="the core's committed stores; without it, the stores of the core log")
    parser.add_argument("--exit-address", default="0x40000000",
                        help="device register whose first store ends the program")
    args = parser.parse_args()
    entry = int(args.entry, 16)

    exit_address = int(args.exit_address, 16)

    problems = []
    core = []
    reference = []
    core_stores = []
    try:
        core = parse(args.core_log, entry)
        reference = parse(args.reference_log, entry)
        if args.stores:
            core_stores = parse_stores(args.stores)
        else:
            core_stores = [store for record in core for store in record[5]]
    except (OSError, ValueError) as error:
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

    # The program ends at the reference's first store to the exit register, and
    # the core must retire at least as far
    end = next((index for index, record in enumerate(reference)
                if any(store[0] == exit_address for store in record[5])), None)
    if end is None:
        problems.append(f"the reference never stores to the exit register 0x{exit_address:x}")
    elif len(core) <= end:
        problems.append(f"the core retired {len(core)} instructions, fewer than the reference's "
                        f"{end + 1} up to the program's end")

    # Every store the core committed, in order, against the reference's
    reference_stores = [store for record in reference for store in record[5]]
    for index, store in enumerate(core_stores):
        if index >= len(reference_stores):
            problems.append(f"the core committed more than the reference's {len(reference_stores)} stores")
            break
        if store != reference_stores[index]:
            problems.append(f"store {index} differs")
            print(f"compare: first store difference at store {index}")
            print(f"  reference {show_store(reference_stores[index])}")
            print(f"  core      {show_store(store)}")
            break
    if end is not None:
        needed = sum(len(record[5]) for record in reference[:end + 1])
        if len(core_stores) < needed:
            problems.append(f"the core committed {len(core_stores)} stores, fewer than the reference's "
                            f"{needed} up to the program's end")

    print(f"compare: {len(core)} instructions checked against {len(reference)} reference records")
    print(f"compare: {len(core_stores)} stores checked against {len(reference_stores)} reference stores")
    for problem in problems:
        print(f"compare: {problem}")
    verdict = "TEST FAILED" if problems else "TEST PASSED"
    print(f"{verdict} {args.name}".rstrip())
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
