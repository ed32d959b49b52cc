#!/usr/bin/env python3
"""Draw one-line RTL faults and append them to the mutant table."""

import argparse
import csv
import hashlib
import io
import os
import random
import re
import subprocess
import sys

UNITS = ("fetch", "bpu", "gdec", "ndec", "issue", "int", "fpu", "lsu", "mmu",
         "commit", "runahead", "biu")
FIELDS = ("id", "unit", "file", "line", "kind", "operator", "old", "new", "test",
          "status", "reason")
HEADER = (
    "# Mutant table. Every row is a deliberate test bug: a one-line fault that is",
    "# planted on a copy of rtl/ for mutation testing and never in the product.",
    "# Rows are drawn by dv/mutants/draw.py and run by dv/mutants/run.py. A row is",
    "# removed only when its mutant does not build or its line is gone. Status is",
    "# active (the test must kill it), equivalent or waived, the last two with a reason.",
)
DEFAULT_TEST = "test-top"

CONTROL_NAMES = re.compile(
    r"(state|valid|enable|_en$|^en_|ready|hold|kill|stall|flush|busy|pending)")
DECLARATION_START = re.compile(
    r"^(logic|wire|reg|bit|byte|int|integer|longint|shortint|genvar|localparam|"
    r"parameter|typedef|import|input|output|inout|struct|enum|union|function|task|var|"
    r"automatic|const)\b|^(\w+::)?\w+_t\b")
SKIP_START = re.compile(
    r"^(always_ff|always_comb|always_latch|always|initial|final|generate|endgenerate|"
    r"endmodule|endfunction|endtask|endcase|for|foreach|while|repeat|assert|assume|"
    r"cover|bind|unique|priority|case|casez|casex|`)\b")
INSTANCE_START = re.compile(r"^[a-z_]\w*\s*(#\s*\(|[a-z_]\w*\s*\()")
IF_START = re.compile(r"^(end\s+)?(else\s+)?if\s*\(")
LABEL = re.compile(r"^(?P<label>[A-Za-z_][\w']*|\d+|default)\s*:(?!:)\s*")
ASSIGNMENT = re.compile(
    r"^(assign\s+)?(?P<lhs>\{[^=]*\}|[A-Za-z_][\w.]*(\s*\[[^=]*?\])*(\.\w+(\s*\[[^=]*?\])*)*)"
    r"\s*(<=|=)(?!=)\s*")
KEYWORDS = {"begin", "end", "else", "if", "inside", "return", "assign", "case",
            "default", "logic", "signed", "unsigned"}


# Source scanning

def strip_comments(lines):
    """Yield (code, comment) per line, with block comments removed."""
    in_block = False
    for line in lines:
        code = ""
        position = 0
        comment = ""
        while position < len(line):
            if in_block:
                end = line.find("*/", position)
                if end < 0:
                    position = len(line)
                else:
                    in_block = False
                    position = end + 2
                continue
            block = line.find("/*", position)
            single = line.find("//", position)
            if single >= 0 and (block < 0 or single < block):
                code += line[position:single]
                comment = line[single:]
                break
            if block >= 0:
                code += line[position:block]
                in_block = True
                position = block + 2
                continue
            code += line[position:]
            break
        yield code.rstrip("\n"), comment


def depth_change(text):
    return (text.count("(") - text.count(")"), text.count("{") - text.count("}"))


def one_bit_names(codes):
    names = set()
    pattern = re.compile(r"^(input|output|inout)?\s*(logic|wire|reg|bit)\s+(?!\[|signed)(.*)$")
    for code in codes:
        match = pattern.match(code.strip())
        if match:
            for name in re.split(r"[,;]", match.group(3)):
                name = name.strip()
                if re.fullmatch(r"[A-Za-z_]\w*", name):
                    names.add(name)
    return names


def boolean_expression(text):
    return bool(re.search(r"&&|\|\||(?<![<>=!])==|!=|(?<![<>])[<>]=?(?![<>])|^\s*!|^1'b[01]$",
                          text.strip().rstrip(";").strip()))


def lhs_is_control(lhs, one_bit):
    names = re.findall(r"[A-Za-z_]\w*", re.sub(r"\[[^\]]*\]", "", lhs))
    if any(CONTROL_NAMES.search(name) for name in names):
        return True
    return len(names) == 1 and names[0] in one_bit


def candidates(path, relative, unit):
    """Logic lines of one file with their kind and mutable region."""
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    stripped = list(strip_comments(lines))
    one_bit = one_bit_names(code for code, _ in stripped)
    found = []

    mode = None            # header, skip, if, statement
    paren = 0
    brace = 0
    kind = None
    header_closed = False

    for number, (code, comment) in enumerate(stripped, start=1):
        text = code.strip()
        if not text:
            continue
        parens, braces = depth_change(text)

        # Statements carried over from earlier lines
        if mode == "header":
            paren += parens
            if paren == 0 and ")" in text:
                header_closed = True
            if header_closed and paren == 0 and text.endswith(";"):
                mode = None
            continue
        if mode == "skip":
            paren += parens
            brace += braces
            if paren <= 0 and brace <= 0 and text.endswith(";"):
                mode = None
            continue
        if mode in ("if", "statement"):
            start = paren
            region_end = len(text)
            if mode == "if":
                depth = start
                for index, char in enumerate(text):
                    depth += char == "("
                    depth -= char == ")"
                    if depth == 0:
                        region_end = index
                        break
            label = LABEL.match(text)
            region_start = label.end() if label and not text.startswith(":") else 0
            line_kind = kind
            if label and CONTROL_NAMES.search(label.group("label")):
                line_kind = "control"
            found.append(make_candidate(relative, unit, number, lines[number - 1], line_kind,
                                        region_start, region_end))
            paren += parens
            brace += braces
            if mode == "if" and paren <= 0:
                mode = None
            elif mode == "statement" and paren <= 0 and brace <= 0 and text.endswith(";"):
                mode = None
            continue

        # Structure, declarations and instances
        if re.match(r"^module\b", text):
            mode, paren, header_closed = "header", parens, False
            if paren == 0 and ")" in text and text.endswith(";"):
                mode = None
            continue
        if "rst_n" in text or "$" in text:
            continue
        if DECLARATION_START.match(text) or (INSTANCE_START.match(text)
                                             and text.split()[0] not in KEYWORDS):
            paren, brace = parens, braces
            if not (paren <= 0 and brace <= 0 and text.endswith(";")):
                mode = "skip"
            continue
        if SKIP_START.match(text) or re.fullmatch(r"(end\s*)?(else\s*)?(begin)?(\s*:\s*\w+)?",
                                                  text):
            continue

        # Conditions
        match = IF_START.match(text)
        if match:
            depth = 0
            region_end = len(text)
            for index in range(match.end() - 1, len(text)):
                depth += text[index] == "("
                depth -= text[index] == ")"
                if depth == 0:
                    region_end = index
                    break
            kind = "control"
            found.append(make_candidate(relative, unit, number, lines[number - 1], kind,
                                        match.end(), region_end, condition=True,
                                        closed=depth == 0))
            paren = parens
            brace = 0
            if paren > 0:
                mode = "if"
            continue

        # Assignments, case items and returns
        body_start = 0
        case_item = False
        label = LABEL.match(text)
        if label:
            body_start = label.end()
            case_item = not re.match(r"[a-z]", label.group("label")) or \
                label.group("label") == "default"
            if not text[body_start:].strip() or text[body_start:].strip() == "begin":
                continue
        body = text[body_start:]
        assignment = ASSIGNMENT.match(body)
        if assignment:
            lhs = assignment.group("lhs")
            region_start = body_start + assignment.end()
            rhs = text[region_start:]
            control = case_item or lhs_is_control(lhs, one_bit) or boolean_expression(rhs)
        elif body.startswith("return "):
            region_start = body_start + len("return ")
            control = case_item or boolean_expression(text[region_start:])
        else:
            continue
        kind = "control" if control else "data"
        region_end = text.rfind(";") if text.endswith(";") else len(text)
        found.append(make_candidate(relative, unit, number, lines[number - 1], kind,
                                    region_start, region_end))
        paren, brace = parens, braces
        if not (paren <= 0 and brace <= 0 and text.endswith(";")):
            mode = "statement"
    return [candidate for candidate in found if candidate]


def make_candidate(relative, unit, number, raw, kind, region_start, region_end,
                   condition=False, closed=False):
    code, _ = next(strip_comments([raw]))
    indent = len(code) - len(code.lstrip())
    if not re.search(r"\w", raw[indent + region_start:indent + region_end]):
        return None
    return {
        "file": relative,
        "unit": unit,
        "line": number,
        "raw": raw,
        "kind": kind,
        "start": indent + region_start,
        "end": indent + region_end,
        "condition": condition and closed,
    }


# Fault operators

def operand_before(text, index):
    position = index - 1
    while position >= 0 and text[position] == " ":
        position -= 1
    return position >= 0 and (text[position].isalnum() or text[position] in "_)]}'")


def bracket_depths(text):
    depths = []
    depth = 0
    for char in text:
        if char == "]":
            depth -= 1
        depths.append(depth)
        if char == "[":
            depth += 1
    return depths


def token_sites(region, pattern, binary=False, outside_brackets=False):
    depths = bracket_depths(region)
    sites = []
    for match in re.finditer(pattern, region):
        if binary and not operand_before(region, match.start()):
            continue
        if outside_brackets and depths[match.start()] != 0:
            continue
        sites.append((match.start(), match.end()))
    return sites


def replace_token(pattern, replacement, binary=False, outside_brackets=False):
    def operator(region, candidate, rng):
        sites = token_sites(region, pattern, binary, outside_brackets)
        if not sites:
            return None
        start, end = rng.choice(sites)
        old = region[start:end]
        new = replacement(old) if callable(replacement) else replacement
        return region[:start] + new + region[end:]
    return operator


def relational(old):
    return {"<": "<=", ">": ">=", "<=": "<", ">=": ">"}[old]


def bit_index(old):
    value = int(old[1:-1])
    return "[%d]" % (value - 1 if value > 0 else value + 1)


def constant(old):
    return {"1'b0": "1'b1", "1'b1": "1'b0", "'0": "'1", "'1": "'0"}[old]


OPERAND = re.compile(r"(?<![\w.'$:])[a-z_]\w*(\s*\[(?:[^\[\]]|\[[^\[\]]*\])*\]|\.[a-z_]\w*)*")


def operand_zero(region, candidate, rng):
    depths = bracket_depths(region)
    sites = []
    for match in OPERAND.finditer(region):
        name = re.match(r"\w+", match.group(0)).group(0)
        after = region[match.end():].lstrip()
        if name in KEYWORDS or depths[match.start()] != 0:
            continue
        if after.startswith("(") or after.startswith("'") or after.startswith("::"):
            continue
        sites.append(match)
    if not sites:
        return None
    match = rng.choice(sites)

    # A cast to the operand's own type keeps enums, concatenations and
    # assignment patterns legal, where a bare '0 would not be
    zero = "type(%s)'(0)" % match.group(0)
    return region[:match.start()] + zero + region[match.end():]


def forced_condition(value):
    def operator(region, candidate, rng):
        if not candidate["condition"] or region.strip() in ("1'b0", "1'b1"):
            return None
        return value
    return operator


OPERATORS = {
    "eq-to-ne": replace_token(r"(?<![=!<>])==(?!=)", "!="),
    "ne-to-eq": replace_token(r"!=(?!=)", "=="),
    "and-to-or": replace_token(r"&&", "||"),
    "or-to-and": replace_token(r"\|\|", "&&"),
    "bitand-to-bitor": replace_token(r"(?<![&~])&(?![&=])", "|", binary=True),
    "bitor-to-bitand": replace_token(r"(?<![|~])\|(?![|=])", "&", binary=True),
    "add-to-sub": replace_token(r"(?<!\+)\+(?![+:=])", "-", binary=True, outside_brackets=True),
    "sub-to-add": replace_token(r"(?<![-])-(?![-:=>])", "+", binary=True, outside_brackets=True),
    "relation-edge": replace_token(r"(?<![<>=!-])(<=|>=|<|>)(?![<>=])", relational, binary=True),
    "negation-removed": replace_token(r"[!~](?![=^&|])", ""),
    "constant-swap": replace_token(r"1'b[01](?!\w)|(?<![\w'])'[01](?!\w)", constant),
    "bit-index": replace_token(r"\[\d+\]", bit_index),
    "operand-zero": operand_zero,
    "condition-false": forced_condition("1'b0"),
    "condition-true": forced_condition("1'b1"),
}


def mutate(candidate, seed):
    """First operator, in a seeded order, that changes the line."""
    key = "%s:%s:%d" % (seed, candidate["file"], candidate["line"])
    rng = random.Random(hashlib.sha256(key.encode()).hexdigest())
    names = sorted(name for name in OPERATORS if name != "operand-zero")
    rng.shuffle(names)

    # Zeroing an operand fits almost every line, so it comes last to keep the mix
    names.append("operand-zero")
    raw = candidate["raw"]
    region = raw[candidate["start"]:candidate["end"]]
    for name in names:
        new_region = OPERATORS[name](region, candidate, rng)
        if new_region is None or new_region == region:
            continue
        new = raw[:candidate["start"]] + new_region + raw[candidate["end"]:]
        return name, new.strip()
    return None


# Drawing with shuf

def random_source(seed, path, size=1 << 20):
    """Expand the seed into a byte stream for shuf, so the draw can be repeated."""
    with open(path, "wb") as handle:
        counter = 0
        written = 0
        while written < size:
            block = hashlib.sha256(("%s/%d" % (seed, counter)).encode()).digest()
            handle.write(block)
            written += len(block)
            counter += 1


def shuffled(keys, source):
    result = subprocess.run(["shuf", "--random-source=" + source],
                            input="".join(key + "\n" for key in keys),
                            capture_output=True, text=True, check=True)
    return result.stdout.split()


def read_table(path):
    if not os.path.exists(path):
        return []
    with open(path, encoding="utf-8") as handle:
        body = "".join(line for line in handle if not line.startswith("#"))
    reader = csv.DictReader(io.StringIO(body))
    if tuple(reader.fieldnames or ()) != FIELDS:
        sys.exit("draw: %s does not have the columns %s" % (path, ",".join(FIELDS)))
    return list(reader)


def shipped_files(root, file_list):
    files = []
    with open(os.path.join(root, file_list), encoding="utf-8") as handle:
        for entry in handle:
            entry = entry.strip()
            match = re.fullmatch(r"rtl/lod_([a-z]+)(_\w+)?\.sv", entry)
            if not match or entry.endswith("_checker.sv") or entry == "rtl/lod_pkg.sv":
                continue
            if match.group(1) in UNITS:
                files.append((entry, match.group(1)))
    return files


def added_lines(root, revision, relative):
    """Line numbers of the file that are new since the revision."""
    result = subprocess.run(["git", "-C", root, "diff", "-U0", revision, "--", relative],
                            capture_output=True, text=True, check=True)
    lines = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", result.stdout, re.MULTILINE):
        start = int(match.group(1))
        count = int(match.group(2)) if match.group(2) is not None else 1
        lines.update(range(start, start + count))
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", default=".", help="repository root")
    parser.add_argument("--file-list", default="rtl/lod_core.f")
    parser.add_argument("--table", required=True)
    parser.add_argument("--seed", help="seed text")
    parser.add_argument("--seed-file", help="file whose contents are the seed")
    parser.add_argument("--units", default="", help="units to draw from (default all)")
    parser.add_argument("--control", type=int, default=15, help="control rows wanted in total")
    parser.add_argument("--data", type=int, default=15, help="data rows wanted in total")
    parser.add_argument("--per-unit", type=int, default=4)
    parser.add_argument("--test", action="append", default=[],
                        help="UNIT=TARGET, the make target that must kill the unit's mutants")
    parser.add_argument("--work", default="build/mutants", help="folder for the random source")
    parser.add_argument("--list", action="store_true", help="print the candidate lines only")
    parser.add_argument("--since", help="draw only from lines added since this git revision")
    options = parser.parse_args()

    if options.seed_file:
        with open(options.seed_file, encoding="utf-8") as handle:
            seed = handle.read().strip()
    elif options.seed:
        seed = options.seed
    else:
        parser.error("give --seed or --seed-file")
    units = options.units.split() if options.units else list(UNITS)
    tests = dict(entry.split("=", 1) for entry in options.test)

    # Candidate lines
    pool = {}
    for relative, unit in shipped_files(options.root, options.file_list):
        if unit not in units:
            continue
        fresh = added_lines(options.root, options.since, relative) if options.since else None
        for candidate in candidates(os.path.join(options.root, relative), relative, unit):
            if fresh is None or candidate["line"] in fresh:
                pool["%s:%d" % (relative, candidate["line"])] = candidate
    if options.list:
        for key, candidate in pool.items():
            print("%-8s %-40s %s" % (candidate["kind"], key, candidate["raw"].strip()))
        return 0

    # Existing rows stay as they are
    rows = read_table(options.table)
    taken = {(row["file"], row["old"]) for row in rows}
    per_unit = {}
    per_kind = {"control": 0, "data": 0}
    for row in rows:
        per_unit[row["unit"]] = per_unit.get(row["unit"], 0) + 1
        if row["kind"] in per_kind:
            per_kind[row["kind"]] += 1
    numbers = [int(row["id"][1:]) for row in rows if re.fullmatch(r"M\d+", row["id"])]
    next_number = max(numbers, default=0) + 1
    wanted = {"control": options.control - per_kind["control"],
              "data": options.data - per_kind["data"]}

    # Draw, each later draw with a seed of its own
    draw_seed = "%s/%d" % (seed, next_number)
    os.makedirs(options.work, exist_ok=True)
    source = os.path.join(options.work, "random_source.bin")
    random_source(draw_seed, source)
    new_rows = []
    for kind in ("control", "data"):
        keys = sorted(key for key, candidate in pool.items() if candidate["kind"] == kind)
        for key in shuffled(keys, source):
            if wanted[kind] <= 0:
                break
            candidate = pool[key]
            old = candidate["raw"].strip()
            if (candidate["file"], old) in taken:
                continue
            if per_unit.get(candidate["unit"], 0) >= options.per_unit:
                continue
            fault = mutate(candidate, draw_seed)
            if fault is None:
                continue
            operator, new = fault
            new_rows.append({
                "id": "M%02d" % next_number,
                "unit": candidate["unit"],
                "file": candidate["file"],
                "line": candidate["line"],
                "kind": kind,
                "operator": operator,
                "old": old,
                "new": new,
                "test": tests.get(candidate["unit"], DEFAULT_TEST),
                "status": "active",
                "reason": "",
            })
            next_number += 1
            taken.add((candidate["file"], old))
            per_unit[candidate["unit"]] = per_unit.get(candidate["unit"], 0) + 1
            wanted[kind] -= 1

    short = {kind: count for kind, count in wanted.items() if count > 0}
    if short:
        print("draw: not enough candidate lines, short by %s" % short, file=sys.stderr)

    # Append only; earlier rows are never rewritten
    fresh = not os.path.exists(options.table)
    with open(options.table, "a", encoding="utf-8", newline="") as handle:
        if fresh:
            handle.write("\n".join(HEADER) + "\n")
            handle.write("# Seed: %s\n" % seed)
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        if fresh:
            writer.writeheader()
        writer.writerows(new_rows)
    print("draw: %d rows added to %s (%d in total)" % (len(new_rows), options.table,
                                                       len(rows) + len(new_rows)))
    return 1 if short else 0


if __name__ == "__main__":
    sys.exit(main())
