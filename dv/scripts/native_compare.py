#!/usr/bin/env python3
"""Compare a run with native regions against the reference simulator.

Guest-mode records are compared one by one, as for the guest tests. A native
commit retires GCOUNT guest instructions at once, so its state line (guest PC,
x1-x31, f0-f31) is compared with the reference's state after the same number
of instructions. Records inside the skipped ranges (the DBT CSR setup, which
the reference does not have) are left out of the count on both sides, but
their register writes still build the reference state.
"""
import argparse
import re
import sys

RECORD = re.compile(r"core\s+\d+:\s+(\d)\s+0x([0-9a-fA-F]+)(?:\s+\((0x[0-9a-fA-F]+)\))?(.*)$")
EXCEPTION = re.compile(r"core\s+\d+:\s+exception\s+(\S+), epc 0x([0-9a-fA-F]+)")
COMMIT = re.compile(r"# native commit 0x([0-9a-f]+) guest count (\d+)")
STATE = re.compile(r"# state pc 0x([0-9a-f]+)(.*)$")
ROLLBACK = re.compile(r"# rollback to 0x([0-9a-f]+) cause (\d+)")
TRAP = re.compile(r"# trap pc 0x([0-9a-f]+) cause (\d+) interrupt 0")
READ_TRACE = re.compile(r"^memory: cycle (\d+) read id (\d+) address ([0-9a-fA-F]+) ", re.MULTILINE)
# Everything below main memory is device memory
MEMORY_BASE = 0x8000_0000
DEVICE_READ_ID = 13


def writes_of(text):
    tokens = text.split()
    writes = []
    position = 0
    while position < len(tokens):
        name = tokens[position]
        if name == "mem":
            position += 2
            if position < len(tokens) and tokens[position].startswith("0x"):
                position += 1
            continue
        value = tokens[position + 1] if position + 1 < len(tokens) else "0x0"
        position += 2
        if re.fullmatch(r"[xf]\d+", name):
            writes.append((name, int(value, 16)))
    return writes


def in_ranges(pc, ranges):
    return any(low <= pc < high for low, high in ranges)


def reference_records(path, entry, skip):
    """Counted records (priv, pc, writes, state after) from the entry point on."""
    records = []
    state = {f"x{i}": 0 for i in range(32)}
    state.update({f"f{i}": 0 for i in range(32)})
    started = False
    with open(path, errors="replace") as log:
        for number, line in enumerate(log, 1):
            match = RECORD.match(line.strip())
            if not match:
                continue
            pc = int(match.group(2), 16)
            if not started:
                if pc != entry:
                    continue
                started = True
            writes = writes_of(match.group(4))
            for name, value in writes:
                if name != "x0":
                    state[name] = value
            if in_ranges(pc, skip):
                continue
            records.append((int(match.group(1)), pc, tuple(writes), dict(state), number))
    return records


def core_events(path, entry, skip):
    events = []
    started = False
    pending_commit = None
    with open(path, errors="replace") as log:
        for number, line in enumerate(log, 1):
            line = line.strip()
            match = RECORD.match(line)
            if match:
                pc = int(match.group(2), 16)
                if not started:
                    if pc != entry:
                        continue
                    started = True
                if in_ranges(pc, skip):
                    continue
                events.append(("guest", int(match.group(1)), pc, tuple(writes_of(match.group(4))), number))
                continue
            match = TRAP.match(line)
            if match and started:
                events.append(("trap", int(match.group(1), 16)))
                continue
            match = COMMIT.match(line)
            if match and started:
                pending_commit = (int(match.group(1), 16), int(match.group(2)), number)
                continue
            match = STATE.match(line)
            if match and pending_commit:
                tokens = match.group(2).split()
                state = {tokens[i]: int(tokens[i + 1], 16) for i in range(0, len(tokens) - 1, 2)}
                events.append(("commit", pending_commit[0], pending_commit[1], int(match.group(1), 16), state,
                               pending_commit[2]))
                pending_commit = None
    return events


def checked_counts(path, begin, end, native_range=None):
    """Native commits, rollbacks and guest records inside native_range from the
    first guest record at begin to the next at end."""
    commits = rollbacks = guest_inside = 0
    state = "before"
    with open(path, errors="replace") as log:
        for line in log:
            line = line.strip()
            match = RECORD.match(line)
            if match:
                pc = int(match.group(2), 16)
                if state == "before" and pc == begin:
                    state = "inside"
                elif state == "inside" and pc == end:
                    return commits, rollbacks, guest_inside
                elif state == "inside" and native_range and native_range[0] <= pc < native_range[1]:
                    guest_inside += 1
                continue
            if state == "inside":
                commits += bool(COMMIT.match(line))
                rollbacks += bool(ROLLBACK.match(line))
    return None


def device_read_problems(sim_text, path):
    """Device reads of the bench's read trace (+read_trace) against an ordered list of addresses."""
    expected = []
    try:
        with open(path, errors="replace") as listing:
            for number, line in enumerate(listing, 1):
                text = line.split("#")[0].strip()
                if text:
                    try:
                        expected.append(int(text, 16))
                    except ValueError:
                        return [f"{path}:{number}: unparsed line"], 0
    except OSError as error:
        return [f"cannot read the device read list: {error}"], 0
    trace = READ_TRACE.findall(sim_text)
    if not trace:
        return ["the simulation log has no read trace"], 0
    seen = [(int(cycle), int(ident), int(address, 16)) for cycle, ident, address in trace
            if int(address, 16) < MEMORY_BASE]
    problems = [f"device read {number} at cycle {cycle} of 0x{address:x} has ID {ident}"
                for number, (cycle, ident, address) in enumerate(seen) if ident != DEVICE_READ_ID]
    for number, (want, (cycle, _, address)) in enumerate(zip(expected, seen)):
        if address != want:
            problems.append(f"device read {number} at cycle {cycle} is of 0x{address:x}, expected 0x{want:x}")
            break
    if len(seen) != len(expected):
        problems.append(f"{len(seen)} device reads, expected {len(expected)}")
        if len(seen) > len(expected):
            cycle, _, address = seen[len(expected)]
            problems.append(f"first read past the list at cycle {cycle} of 0x{address:x}")
    return problems, len(seen)


def main():
    parser = argparse.ArgumentParser(fromfile_prefix_chars="@")
    parser.add_argument("core_log")
    parser.add_argument("reference_log")
    parser.add_argument("--entry", default="0x80000000")
    parser.add_argument("--skip", action="append", default=[], help="LOW:HIGH hex range of left-out PCs")
    parser.add_argument("--sim-log")
    parser.add_argument("--reference-status", type=int, default=0)
    parser.add_argument("--sim-status", type=int, default=0)
    parser.add_argument("--min-native-commits", type=int, default=1)
    parser.add_argument("--expect", action="append", default=[],
                        help="regular expression that some line of the core's log must match")
    parser.add_argument("--symbols", help="the program's symbol table (nm output)")
    parser.add_argument("--expect-rollback", action="append", default=[],
                        help="SYMBOL:CAUSE, a rollback to the guest address of SYMBOL with that cause")
    parser.add_argument("--checked", help="BEGIN:END, symbols around the checked part of the program")
    parser.add_argument("--checked-commits", type=int, default=0,
                        help="native commits the checked part must hold at least")
    parser.add_argument("--checked-rollbacks", type=int, default=0,
                        help="rollbacks the checked part must hold at least")
    parser.add_argument("--checked-native", help="BEGIN:END, symbols around translated code that must not "
                        "retire in guest mode in the checked part")
    parser.add_argument("--device-reads", help="addresses of the device reads in bus order, one a line")
    parser.add_argument("--self-checked", action="store_true",
                        help="the program judges itself; count native commits only")
    parser.add_argument("--name", default="")
    args = parser.parse_args()
    entry = int(args.entry, 16)
    skip = [tuple(int(part, 16) for part in item.split(":")) for item in args.skip]

    problems = []
    core, reference = [], []
    try:
        core = core_events(args.core_log, entry, skip)
        if not args.self_checked:
            reference = reference_records(args.reference_log, entry, skip)
    except OSError as error:
        problems.append(f"cannot read a log: {error}")
    if args.self_checked:
        core = [event for event in core if event[0] == "commit"]
    if args.reference_status != 0:
        problems.append(f"the reference run ended with status {args.reference_status}")
    if args.sim_status != 0:
        problems.append(f"the simulation ended with status {args.sim_status}")
    sim_text = ""
    if args.sim_log:
        try:
            with open(args.sim_log, errors="replace") as sim:
                sim_text = sim.read()
        except OSError as error:
            problems.append(f"cannot read the simulation log: {error}")
        if "TEST PASSED" not in sim_text:
            problems.append("the simulation did not end with TEST PASSED")
    symbols = {}
    if args.expect_rollback or args.checked or args.checked_native:
        try:
            with open(args.symbols or "", errors="replace") as table:
                for line in table:
                    parts = line.split()
                    if len(parts) >= 3:
                        symbols[parts[-1]] = int(parts[0], 16)
        except OSError as error:
            problems.append(f"cannot read the symbol table: {error}")
    if args.expect_rollback:
        for item in args.expect_rollback:
            symbol, cause = item.rsplit(":", 1)
            if symbol not in symbols:
                problems.append(f"no symbol {symbol}")
                continue
            args.expect.append(f"^# rollback to 0x{symbols[symbol]:016x} cause {int(cause)} ")
    if args.expect:
        try:
            with open(args.core_log, errors="replace") as log:
                core_text = log.read()
        except OSError:
            core_text = ""
        for pattern in args.expect:
            if not re.search(pattern, core_text, re.MULTILINE) and not re.search(pattern, sim_text, re.MULTILINE):
                problems.append(f"no line matches '{pattern}'")

    if args.device_reads:
        read_problems, reads = device_read_problems(sim_text, args.device_reads)
        if not read_problems:
            print(f"compare: {reads} device reads in the listed order")
        problems += read_problems

    if args.checked_native and not args.checked:
        problems.append("--checked-native needs --checked")
    if args.checked:
        names = args.checked.split(":")
        native_range = None
        if args.checked_native:
            range_names = args.checked_native.split(":")
            if len(range_names) != 2 or any(name not in symbols for name in range_names):
                problems.append(f"--checked-native {args.checked_native} does not name two symbols")
            else:
                native_range = (symbols[range_names[0]], symbols[range_names[1]])
        missing = [name for name in names if name not in symbols]
        counts = None
        if len(names) != 2:
            problems.append(f"--checked {args.checked} is not BEGIN:END")
        elif missing:
            problems.append(f"no symbol {' '.join(missing)}")
        else:
            try:
                counts = checked_counts(args.core_log, symbols[names[0]], symbols[names[1]], native_range)
            except OSError as error:
                problems.append(f"cannot read a log: {error}")
            if counts is None:
                problems.append(f"the core did not run from {names[0]} to {names[1]}")
        if counts is not None:
            print(f"compare: {counts[0]} native commits and {counts[1]} rollbacks from {names[0]} to {names[1]}")
            if counts[0] < args.checked_commits:
                problems.append(f"{counts[0]} native commits in the checked part, fewer than {args.checked_commits}")
            if counts[1] < args.checked_rollbacks:
                problems.append(f"{counts[1]} rollbacks in the checked part, fewer than {args.checked_rollbacks}")
            if counts[2]:
                problems.append(f"{counts[2]} instructions of {args.checked_native} retired in guest mode "
                                f"in the checked part")

    index = 0
    commits = 0
    guest = 0
    native_instructions = 0
    for position, event in enumerate(core):
        if event[0] == "trap":
            continue
        if event[0] == "guest":
            _, priv, pc, writes, number = event
            if index >= len(reference):
                problems.append(f"the core retired more than the reference's {len(reference)} instructions")
                break
            expected = reference[index]
            if (priv, pc, writes) != expected[:3]:
                problems.append(f"guest instruction {index} (core log line {number}) differs")
                print(f"compare: reference line {expected[4]}: priv {expected[0]} pc {expected[1]:#x} "
                      f"{' '.join(f'{n}=0x{v:x}' for n, v in expected[2])}")
                print(f"compare: core      line {number}: priv {priv} pc {pc:#x} "
                      f"{' '.join(f'{n}=0x{v:x}' for n, v in writes)}")
                break
            index += 1
            guest += 1
            continue
        _, native_pc, count, guest_pc, state, number = event
        commits += 1
        native_instructions += count
        if args.self_checked:
            continue
        index += count
        if index > len(reference):
            problems.append(f"native commit at core log line {number} passes the reference's end")
            break
        expected_state = reference[index - 1][3] if index else None
        expected_pc = reference[index][1] if index < len(reference) else None
        wrong = []
        # An exception at the checkpoint's guest PC retires nothing in either
        # log, so the reference goes on at the trap vector
        trapped = position + 1 < len(core) and core[position + 1] == ("trap", guest_pc)
        if expected_pc is not None and guest_pc != expected_pc and not trapped:
            wrong.append(f"guest pc 0x{guest_pc:x}, reference 0x{expected_pc:x}")
        if expected_state:
            for name, value in state.items():
                if name in expected_state and expected_state[name] != value:
                    wrong.append(f"{name} 0x{value:x}, reference 0x{expected_state[name]:x}")
        if wrong:
            problems.append(f"native commit {commits} at 0x{native_pc:x} (core log line {number}, "
                            f"after {index} guest instructions) differs")
            for item in wrong[:8]:
                print(f"compare: {item}")
            break

    if commits < args.min_native_commits:
        problems.append(f"{commits} native commits, fewer than {args.min_native_commits}")
    print(f"compare: {guest} guest records and {commits} native commits covering {native_instructions} "
          f"guest instructions checked against {len(reference)} reference records")
    for problem in problems:
        print(f"compare: {problem}")
    verdict = "TEST FAILED" if problems else "TEST PASSED"
    print(f"{verdict} {args.name}".rstrip())
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
