#!/usr/bin/env python3
"""Prove a mutant of the table equivalent to the RTL.

The mutant is applied to a copy of its file under the work folder. Four
methods are offered:

* checker: the equivalence checker compares the module named by --top, built
  from --files, with the same module built from the mutant copy (see
  tools/equiv.sh). The module may contain the mutated one, so a change that
  the enclosing logic masks is judged where it is masked. --mode reset
  compares from the reset on, for a changed value that is written before it
  is read. --mode netlists synthesizes both sides, and the proof is the chain
  of the two synthesis self-checks and a register-by-register check of the
  two netlists.
* induction: a miter like the one below, in which every register of the two
  copies must also stay equal, and registers without a reset power up alike.
  A register that the mutant changes is named with --differ REG:COND and must
  be equal only while COND holds (an expression over u_gold). SymbiYosys
  proves it with abc pdr, or with --engine kind by k-induction of depth 2 in
  smtbmc with bitwuzla. Either proof is unbounded.
* miter: the module is renamed, both modules see the same inputs, reset is
  held in the first cycle and every output must stay equal forever; proved
  with SymbiYosys (abc pdr). This covers a changed reset value of a register
  that is written before it is read.
* structural: both modules are read, optimized, cleaned of logic without
  loads and matched signal by signal (equiv_make, equiv_struct, equiv_simple,
  equiv_induct). This covers a change to logic that drives nothing.

The proof passes only when the tool says so; an undecided run fails.
"""
import argparse
import csv
import json
import os
import pathlib
import re
import signal
import subprocess
import sys

PORT = re.compile(r"^\s*(input|output)\s+(.*?)\s*([A-Za-z_][A-Za-z0-9_]*)\s*(\[[^\]]*\])?\s*,?\s*(//.*)?$")


def run_bounded(command, timeout):
    """subprocess.run with a time limit that ends the command's whole process
    group, since a proof engine left behind keeps a core busy."""
    process = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.PIPE, text=True,
                               start_new_session=True)
    try:
        stdout, stderr = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        raise
    return subprocess.CompletedProcess(command, process.returncode, stdout, stderr)


def read_row(table, mutant):
    with open(table) as handle:
        lines = [line for line in handle if not line.startswith("#")]
    for row in csv.DictReader(lines):
        if row["id"] == mutant:
            return row
    sys.exit(f"prove: no row {mutant} in {table}")


def apply(text, row):
    """The file with the row's old line replaced by the new one, nearest the recorded line."""
    lines = text.split("\n")
    wanted = int(row["line"]) - 1
    matches = [i for i, line in enumerate(lines) if line.strip() == row["old"]]
    if not matches:
        sys.exit(f"prove: the old text of {row['id']} is not in {row['file']}")
    index = min(matches, key=lambda i: abs(i - wanted))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    return "\n".join(lines)


def module_header(text):
    """Module name, header text and ports (direction, type, name) from the port list."""
    match = re.search(r"^module\s+(\w+)", text, re.M)
    if not match:
        sys.exit("prove: no module in the file")
    name = match.group(1)
    start = match.start()
    end = text.index("\n);", start) + 3
    header = text[start:end]
    ports = []
    body = header[header.index("(\n", header.index(name)) + 2 if "#(" not in header else
                  header.index(") (") + 3:]
    for line in body.split("\n"):
        port = PORT.match(line)
        if port:
            kind = port.group(2).strip()
            unpacked = port.group(4) or ""
            ports.append((port.group(1), kind, port.group(3), unpacked))
    return name, header, ports


def imports(header):
    return re.findall(r"import\s+([\w:*]+)\s*;", header)


def miter(name, header, ports, qualified, invariants=()):
    lines = ["// Miter of a module and its mutant, written by the equivalence proof",
             f"module {name}_miter"]
    for package in imports(header):
        lines.append(f"  import {package};")
    lines.append("(")
    inputs = [port for port in ports if port[0] == "input"]
    lines.append(",\n".join(f"  input {kind} {port}{unpacked}" for _, kind, port, unpacked in inputs))
    lines.append(");")
    for direction, kind, port, unpacked in ports:
        if direction == "output":
            lines.append(f"  {kind} gold_{port}{unpacked};")
            lines.append(f"  {kind} gate_{port}{unpacked};")
    for instance, prefix, module in (("u_gold", "gold_", name), ("u_gate", "gate_", name + "_mutant")):
        connections = [f"    .{port} ({prefix + port if direction == 'output' else port})"
                       for direction, _, port, _ in ports]
        lines.append(f"  {module} {instance} (")
        lines.append(",\n".join(connections))
        lines.append("  );")
    lines.append("  logic initial_cycle = 1'b1;")
    lines.append("  always_ff @(posedge clk) initial_cycle <= 1'b0;")
    lines.append("  always_comb begin")
    lines.append("    if (initial_cycle) assume (!rst_n);")
    for direction, _, port, _ in ports:
        if direction != "output":
            continue
        if port in qualified:
            # registers without reset hold the payload, so it counts only while valid
            lines.append(f"    if (!initial_cycle) assert (gold_{port}.valid == gate_{port}.valid);")
            lines.append(f"    if (!initial_cycle && gold_{port}.valid) assert (gold_{port} == gate_{port});")
        else:
            lines.append(f"    if (!initial_cycle) assert (gold_{port} == gate_{port});")
    for line in invariants:
        lines.append("    " + line)
    lines.append("  end")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def registers(files, name, work):
    """Names of the module's registers, as the synthesis front end reads them."""
    script = work / "registers.ys"
    listing = work / "registers.json"
    script.write_text(f"read_slang {' '.join(files)} --top {name}\nproc\nopt_clean\n"
                      f"write_json {listing}\n")
    result = subprocess.run(["yosys", "-q", "-s", str(script)], capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit("prove: the register list could not be read:\n" + result.stderr[-2000:])
    design = json.loads(listing.read_text())["modules"][name]
    driven = set()
    for cell in design["cells"].values():
        if cell["type"] in ("$dff", "$adff", "$dffe", "$adffe", "$sdff", "$sdffe", "$aldff"):
            driven.update(bit for bit in cell["connections"]["Q"] if isinstance(bit, int))
    names = []
    for net, data in design["netnames"].items():
        bits = [bit for bit in data["bits"] if isinstance(bit, int)]
        if bits and all(bit in driven for bit in bits) and not data.get("hide_name") and "." not in net \
                and "$" not in net:
            names.append(net)
    return sorted(names)


def checker(row, args):
    """The module of --top from --files against the same files with the mutant in place."""
    if not args.top or str(pathlib.Path(row["file"])) not in [str(pathlib.Path(f)) for f in args.files]:
        sys.exit("prove: the checker method needs --top and --files holding " + row["file"])
    work = pathlib.Path(args.work) / args.mutant
    work.mkdir(parents=True, exist_ok=True)
    mutant_file = work / ("mutant_" + pathlib.Path(row["file"]).name)
    mutant_file.write_text(apply(pathlib.Path(row["file"]).read_text(), row))
    mutated = [str(mutant_file) if pathlib.Path(f) == pathlib.Path(row["file"]) else f for f in args.files]
    runs = [("check", args.files, mutated)]
    status = 0
    for label, golden, candidate in runs:
        command = ["bash", "tools/equiv.sh", args.top, str(work / label), args.mode, str(args.timeout)] \
            + golden + ["--"] + candidate
        print("prove: " + " ".join(command))
        try:
            result = run_bounded(command, args.timeout + 900)
        except subprocess.TimeoutExpired:
            print(f"prove: {args.mutant} undecided after {args.timeout + 900} s")
            return 1
        for line in (result.stdout + result.stderr).strip().split("\n")[-5:]:
            print(f"prove: {line}")
        status = status or result.returncode
    verdict = "PROVED" if status == 0 else "NOT PROVED"
    print(f"prove: {args.mutant} {verdict} equivalent by the checker method on {args.top} ({args.mode})")
    return 0 if status == 0 else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    parser.add_argument("mutant")
    parser.add_argument("--table", default="dv/mutants/table.csv")
    parser.add_argument("--work", default="build/mutants/prove")
    parser.add_argument("--method", choices=("checker", "induction", "miter", "structural"),
                        required=True)
    parser.add_argument("--top-file",
                        help="miter, induction and structural methods: compare the module of this file, which "
                             "instantiates the mutated one, instead of the mutated module itself")
    parser.add_argument("--engine", choices=("pdr", "kind"), default="pdr",
                        help="induction method: abc pdr, or one-step induction in smtbmc")
    parser.add_argument("--differ", nargs="*", default=[],
                        help="induction method: REG:COND, a register equal only while COND holds")
    parser.add_argument("--top", help="module compared by the checker method")
    parser.add_argument("--mode", choices=("netlists", "paired", "settled", "reset"), default="settled",
                        help="checker method: both netlists register by register, register by register, after a few ticks, or from the reset on")
    parser.add_argument("--files", nargs="*", default=[],
                        help="further RTL files the module needs (packages first)")
    parser.add_argument("--qualified", nargs="*", default=[],
                        help="outputs with a valid field, compared only while valid")
    parser.add_argument("--timeout", type=int, default=1800)
    args = parser.parse_args()

    row = read_row(args.table, args.mutant)
    source = pathlib.Path(row["file"])
    text = source.read_text()
    if args.method == "checker":
        return checker(row, args)
    name, header, ports = module_header(text)
    if not ports:
        sys.exit(f"prove: no ports read from {source}")
    work = pathlib.Path(args.work) / args.mutant
    work.mkdir(parents=True, exist_ok=True)
    mutant_text = apply(text, row)
    mutant_text = re.sub(rf"^module\s+{name}\b", f"module {name}_mutant", mutant_text, count=1, flags=re.M)
    mutant_text = re.sub(rf"^bind\b.*?;\s*$", "", mutant_text, flags=re.M | re.S)
    gate = work / f"{name}_mutant.sv"
    gate.write_text(mutant_text)
    files = [str(pathlib.Path(f).resolve()) for f in args.files] + [str(source.resolve()), str(gate.resolve())]

    # An enclosing module: its copy instantiates the mutant, and the miter compares it
    if args.top_file:
        inner = name
        enclosing = pathlib.Path(args.top_file)
        text = enclosing.read_text()
        name, header, ports = module_header(text)
        outer_text = re.sub(rf"^module\s+{name}\b", f"module {name}_mutant", text, count=1, flags=re.M)
        outer_text = re.sub(rf"^(\s*){inner}(\s)", rf"\g<1>{inner}_mutant\g<2>", outer_text, flags=re.M)
        outer_text = re.sub(rf"^bind\b.*?;\s*$", "", outer_text, flags=re.M | re.S)
        outer_gate = work / f"{name}_mutant.sv"
        outer_gate.write_text(outer_text)
        files = files + [str(enclosing.resolve()), str(outer_gate.resolve())]

    if args.method in ("miter", "induction"):
        invariants = []
        if args.method == "induction":
            differ = dict(item.split(":", 1) for item in args.differ)
            found = registers([f for f in files if not f.endswith("_mutant.sv")], name, work)
            if not found:
                sys.exit("prove: no registers found")
            for register in found:
                same = f"u_gold.{register} == u_gate.{register}"
                invariants.append(f"if (initial_cycle) assume ({same});")
                if register in differ:
                    invariants.append(f"if (!initial_cycle && ({differ.pop(register)})) assert ({same});")
                else:
                    invariants.append(f"if (!initial_cycle) assert ({same});")
            if differ:
                sys.exit("prove: no register " + ", ".join(differ))
            print(f"prove: {len(found)} registers held equal: {' '.join(found)}")
        miter_file = work / f"{name}_miter.sv"
        miter_file.write_text(miter(name, header, ports, args.qualified, invariants))
        files.append(str(miter_file.resolve()))
        sby = work / "proof.sby"
        engine = ["[options]", "mode prove", "", "[engines]", "abc pdr"]
        if args.method == "induction" and args.engine == "kind":
            engine = ["[options]", "mode prove", "depth 2", "", "[engines]", "smtbmc bitwuzla"]
        sby.write_text("\n".join(engine + ["", "[script]",
            "read_slang " + " ".join(pathlib.Path(f).name for f in files) + f" --top {name}_miter",
            f"prep -top {name}_miter", "", "[files]"] + files) + "\n")
        command = ["sby", "-f", "-d", str(work / "run"), str(sby)]
    else:
        script = work / "proof.ys"
        script.write_text("\n".join([
            f"read_slang {' '.join(files)} --top {name} --top {name}_mutant",
            "proc", f"flatten {name} {name}_mutant", "async2sync", "opt", "opt_clean -purge",
            f"equiv_make {name} {name}_mutant equivalence",
            "hierarchy -top equivalence", "equiv_struct", "equiv_simple -seq 2", "equiv_induct",
            "equiv_status -assert"]) + "\n")
        command = ["yosys", "-q", "-s", str(script)]
    print("prove: " + " ".join(command))
    try:
        result = run_bounded(command, args.timeout)
    except subprocess.TimeoutExpired:
        print(f"prove: {args.mutant} undecided after {args.timeout} s")
        return 1
    (work / "proof.log").write_text(result.stdout + result.stderr)
    tail = (result.stdout + result.stderr).strip().split("\n")[-5:]
    for line in tail:
        print(f"prove: {line}")
    verdict = "PROVED" if result.returncode == 0 else "NOT PROVED"
    print(f"prove: {args.mutant} {verdict} equivalent by the {args.method} method")
    return 0 if result.returncode == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
