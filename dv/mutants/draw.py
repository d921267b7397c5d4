#!/usr/bin/env python3
"""Draws one-line RTL faults for the mutation check and adds them to mutants.tsv."""

import argparse
import hashlib
import pathlib
import re
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
TABLE = pathlib.Path(__file__).resolve().parent / "mutants.tsv"
COLUMNS = ("id", "unit", "file", "line", "class", "operator", "test", "status", "old", "new")

# The seed text feeds a SHA-256 counter stream that shuf reads as its random
# source, so the same revision, seed and shuf always give the same table. The
# operator on a drawn line is picked by a hash of the seed, file and line.
SEED = "Longyan-LDPC mutants 1"

# Design units, their files and the unit test that runs them
UNITS = {
    "reg": (["ly_reg"], "unit-reg"),
    "mem": (["ly_mem"], "unit-mem"),
    "jobq": (["ly_jobq", "ly_jobq_check"], "unit-jobq"),
    "sched": (["ly_sched", "ly_sched_build", "ly_sched_jobs", "ly_sched_dispatch", "ly_sched_ctx", "ly_sched_fail", "ly_sched_share"], "unit-sched"),
    "llrin": (["ly_llrin", "ly_llrin_rbuf"], "unit-load"),
    "ratercv": (["ly_ratercv", "ly_ratercv_setup", "ly_ratercv_lane", "ly_ratercv_bank"], "unit-load"),
    "harq": (["ly_harq", "ly_harq_combine", "ly_harq_table", "ly_harq_start", "ly_harq_rd", "ly_harq_wr", "ly_harq_col"], "unit-harq"),
    "ctx": (["ly_ctx"], "unit-core"),
    "ldpc": (["ly_ldpc", "ly_ldpc_addr", "ly_ldpc_cnu", "ly_ldpc_stall", "ly_ldpc_wb"], "unit-core"),
    "shifter": (["ly_shifter"], "unit-core"),
    "term": (["ly_term", "ly_term_unload"], "unit-core"),
    "tbcrc": (["ly_tbcrc"], "unit-tbcrc"),
    "wr": (["ly_wr", "ly_wr_data", "ly_wr_port", "ly_wr_status", "ly_wr_track", "ly_wr_beat_fifo"], "unit-wr"),
    # Units of the second engine, which later draws name with --units
    "mux": (["ly_result_mux"], "unit-mux"),
    "slice": (["ly_slice"], "unit-core"),
    "sched_load": (["ly_sched_buf", "ly_sched_view"], "unit-sched"),
    # Functions of the package, of which the HARQ unit calls the 4-bit quantizer
    "pkg": (["ly_pkg"], "unit-harq"),
    # UCI demultiplexing, with the functions of its package
    "uci": (["ly_uci_pkg", "ly_uci_plan", "ly_uci_class", "ly_uci_beat", "ly_uci_walk"], "unit-uci"),
    # The UCI extractor and writer, and the UCI area's own control with its LLR fetch
    "uci_out": (["ly_uci_extract", "ly_uci_wr_pack", "ly_uci_wr_buf", "ly_uci_wr"], "unit-uci_out"),
    "uci_top": (["ly_uci_fetch", "ly_uci"], "unit-uci_top"),
}
# The first draw took every unit then in the table, and still does by default
FIRST_UNITS = ("reg", "mem", "jobq", "sched", "llrin", "ratercv", "harq", "ctx", "ldpc", "shifter", "term", "tbcrc", "wr")

# A line is control logic when it is a bare branch, sets a one-bit flag, counts,
# computes a condition, or drives or tests a name that holds one of these
# words. The short ones must match a whole part of the name.
CONTROL_WORDS = (
    "state", "valid", "ready", "grant", "enable", "count", "busy", "done", "start", "stop", "stall",
    "full", "empty", "pending", "credit", "head", "tail", "idle", "fire", "push", "accept", "flush",
    "abort", "hold", "alloc", "issue", "want", "room", "reserved", "wait", "owner", "phase", "active",
    "retire", "pick", "found", "expire", "deadline", "outstanding", "advance", "take", "taken", "error",
    "fail", "ptr", "read", "write", "match", "step", "timer", "quota", "select", "winner", "irq",
)
CONTROL_PARTS = {
    "en", "go", "req", "ack", "cnt", "ptr", "pop", "free", "left", "held", "turn", "run", "rst", "hit", "any",
    "err", "ok", "sel", "st", "next", "level", "beat", "beats", "cycles", "last", "open", "layer", "iteration",
    "pass",
}

SKIP_START = re.compile(
    r"^(input|output|inout|localparam|parameter|typedef|import|module|endmodule|function|endfunction|"
    r"task|endtask|package|endpackage|interface|endinterface|modport|genvar|`|\.|\)|#\(|"
    r"assert|assume|cover|property|endproperty|sequence|endsequence|bind|default\s+clocking)")
# Inverting a whole reset branch tells nothing about the tests, and a
# generate branch is settled at elaboration
GENERATE_BRANCH = re.compile(r"begin\s*:\s*\w+$")
RESET_BRANCH = re.compile(r"^(end\s+else\s+)?if\s*\(!rst_n\)\s*(begin)?$")
DECLARATION = re.compile(r"^(logic|bit|int|integer|wire|reg|[a-z_0-9]+_[et]|[a-z_0-9]+_t)\b[^=]*;$")
SKIP_ANY = re.compile(r'"|\$(display|error|fatal|warning|info|finish|stop)\b')


def operand_before(code, index):
    """True when the text before index ends an operand, so the operator there is binary."""
    before = code[:index].rstrip()
    return bool(before) and (before[-1].isalnum() or before[-1] in "_)]}'")


def bracket_depth(code, index):
    return code.count("[", 0, index) - code.count("]", 0, index)


def in_cast_width(code, index):
    """True inside the parentheses of a width cast such as (W + 1)'(value)."""
    close = code.find(")", index)
    return close >= 0 and code[close + 1:close + 2] == "'" and "(" not in code[index:close]


def mutations(code, start):
    """Every (operator, column, old, new) that the fixed operator list gives for a code line.

    Only columns at or after start are mutated, so a for loop's header stays intact.
    """
    found = []

    def add(name, match, new):
        if match.start() >= start:
            found.append((name, match.start(), match.group(0), new))

    for match in re.finditer(r"(?<![=!<>])==(?!=)", code):
        add("eq-to-ne", match, "!=")
    for match in re.finditer(r"!=(?!=)", code):
        add("ne-to-eq", match, "==")
    for match in re.finditer(r"(?<![<])<(?![<=])", code):
        add("lt-to-le", match, "<=")
    for match in re.finditer(r"(?<![-=>])>(?![>=])", code):
        add("gt-to-ge", match, ">=")
    for match in re.finditer(r"(?<![>])>=", code):
        add("ge-to-gt", match, ">")
    for match in re.finditer(r"&&", code):
        add("and-to-or", match, "||")
    for match in re.finditer(r"\|\|", code):
        add("or-to-and", match, "&&")
    for match in re.finditer(r"(?<![+])\+(?![+:])", code):
        if operand_before(code, match.start()) and bracket_depth(code, match.start()) == 0 \
                and not in_cast_width(code, match.start()):
            add("add-to-sub", match, "-")
    for match in re.finditer(r"(?<![-])-(?![-:>])", code):
        if operand_before(code, match.start()) and bracket_depth(code, match.start()) == 0 \
                and not in_cast_width(code, match.start()):
            add("sub-to-add", match, "+")
    for match in re.finditer(r"1'b1\b", code):
        add("one-to-zero", match, "1'b0")
    for match in re.finditer(r"1'b0\b", code):
        add("zero-to-one", match, "1'b1")
    for match in re.finditer(r"~", code):
        add("drop-not", match, "")
    for match in re.finditer(r"!(?!=|rst_n\b)", code):
        add("drop-not", match, "")
    for match in re.finditer(r"(?<=[\w\]])\[(\d+)\]", code):
        value = int(match.group(1))
        add("index-off-by-one", match, f"[{value - 1 if value else 1}]")
    for match in re.finditer(r"\bif\s*\(", code):
        close = matching_paren(code, match.end() - 1)
        condition = code[match.end():close] if close is not None else ""
        if close is not None and match.start() >= start and condition.strip() != "!rst_n":
            found.append(("invert-if", match.start(), code[match.start():close + 1], f"if (!({condition}))"))
    return found


def matching_paren(code, open_index):
    depth = 0
    for index in range(open_index, len(code)):
        if code[index] == "(":
            depth += 1
        elif code[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return None


def candidate_lines(text):
    """(line number, line, code part, first mutable column) of each line an operator applies to."""
    in_block_comment = False
    for number, line in enumerate(text.splitlines(), start=1):
        code = line
        if in_block_comment:
            if "*/" not in code:
                continue
            code = " " * (code.index("*/") + 2) + code[code.index("*/") + 2:]
            in_block_comment = False
        if "/*" in code:
            in_block_comment = "*/" not in code[code.index("/*"):]
            code = code[:code.index("/*")]
        if "//" in code:
            code = code[:code.index("//")]
        stripped = code.strip()
        if not stripped or SKIP_START.match(stripped) or DECLARATION.match(stripped) or RESET_BRANCH.match(stripped) \
                or GENERATE_BRANCH.search(stripped) or SKIP_ANY.search(code):
            continue

        # Only the body of a for loop on the same line
        start = 0
        loop = re.search(r"\bfor\s*\(", code)
        if loop:
            close = matching_paren(code, loop.end() - 1)
            if close is None:
                continue
            start = close + 1
        if mutations(code, start):
            yield number, line, code, start


def control_name(name):
    lowered = name.lower()
    if lowered.endswith("_data") or "addr" in lowered:
        return False
    return any(word in lowered for word in CONTROL_WORDS) or bool(set(lowered.split("_")) & CONTROL_PARTS)


def classify(code, start):
    """Control when the line is a bare branch, sets a flag, counts, or drives or tests a control name."""
    body = code[start:].strip()
    body = re.sub(r"^(end\s+)?(else\s+)?", "", body)
    body = re.sub(r"^(assign|begin)\s+", "", body)
    body = re.sub(r"^[\w']+\s*:\s*(?!=)", "", body)
    tested = []
    branch = re.match(r"(if|case|unique\s+case)\s*\(", body)
    if branch:
        close = matching_paren(body, branch.end() - 1)
        rest = body[close + 1:].strip() if close is not None else ""
        if rest in ("", "begin"):
            return "control"
        tested.append(body[branch.end():close])
        body = rest
    target = re.match(r"([\w.]+)[\w.\[\]:+\-' ]*?\s*(<=|=)(?!=)", body)
    if target:
        names = [target.group(1)]
        value = body[target.end():].split(";")[0].strip()
        tested += re.findall(r"([^?]*)\?", value)

        # Flags, enables and counters
        if re.fullmatch(r"1'b[01]", value):
            return "control"
        if re.search(r"&&|\|\||^!|[=!<>]=|[<>]", value) and not re.search(r"[-+*]|<<|>>", value):
            return "control"
        if re.search(re.escape(target.group(1)) + r"(\[[^\]]*\])*\s*[-+]", value):
            return "control"
    else:
        names = re.findall(r"[A-Za-z_]\w*", code)
    for text in tested:
        names += re.findall(r"[A-Za-z_]\w*", text)
    return "control" if any(control_name(name) for name in names) else "data"


def blamed_lines(rev, file_name, commits):
    """Line numbers of a file at rev that git blame gives to one of the commits.

    Moves and copies are followed, so a line that went to a new file in a later
    split still counts for the commit that wrote it.
    """
    shown = subprocess.run(["git", "blame", "-M", "-C", "--porcelain", rev, "--", file_name], cwd=ROOT,
                           capture_output=True, text=True, check=True).stdout
    numbers = set()
    for line in shown.splitlines():
        header = re.match(r"([0-9a-f]{40}) \d+ (\d+)", line)
        if header and header.group(1) in commits:
            numbers.add(int(header.group(2)))
    return numbers


def random_stream(path, seed, size=1 << 20):
    block = bytearray()
    counter = 0
    while len(block) < size:
        block += hashlib.sha256(f"{seed}/{counter}".encode()).digest()
        counter += 1
    path.write_bytes(bytes(block))


def pick_mutation(seed, file_name, number, options):
    digest = hashlib.sha256(f"{seed}/{file_name}/{number}".encode()).digest()
    return options[int.from_bytes(digest[:8], "big") % len(options)]


def read_table(table):
    rows = []
    if table.exists():
        for line in table.read_text().splitlines():
            if line.startswith("#") or not line.strip():
                continue
            fields = line.split("\t")
            if fields[0] == "id":
                continue
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rev", default="HEAD", help="git revision whose RTL is drawn from")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--per-unit", type=int, default=3)
    parser.add_argument("--units", default=",".join(FIRST_UNITS), help="comma-separated units to draw from")
    parser.add_argument("--seed", default=SEED)
    parser.add_argument("--table", default=str(TABLE))
    parser.add_argument("--changed-by", default="", help="comma-separated commits; only lines that git blame "
                        "at the revision gives to one of them are drawn")
    parser.add_argument("--leave-out", default="", help="comma-separated files of the units not to draw from")
    parser.add_argument("--note", default="", help="sentence added to the draw's comment line")
    parser.add_argument("--data-rows", type=int, help="datapath rows of the draw, half the count by default; for a "
                        "change whose candidate lines are all of one class")
    args = parser.parse_args()

    table = pathlib.Path(args.table)
    rows = read_table(table)
    taken = {(row["file"], int(row["line"])) for row in rows}
    units = args.units.split(",")
    revision = subprocess.run(["git", "rev-parse", "--short", args.rev], cwd=ROOT, capture_output=True, text=True,
                              check=True).stdout.strip()
    left_out = [name for name in args.leave_out.split(",") if name]
    commits = set()
    for commit in filter(None, args.changed_by.split(",")):
        commits.add(subprocess.run(["git", "rev-parse", "--verify", f"{commit}^{{commit}}"], cwd=ROOT,
                                   capture_output=True, text=True, check=True).stdout.strip())

    # Candidate lines of the units' files at the revision, in file order
    candidates = {}
    for unit in units:
        modules, _ = UNITS[unit]
        for module in modules:
            file_name = f"rtl/{module}.sv"
            if file_name in left_out:
                continue
            shown = subprocess.run(["git", "show", f"{args.rev}:{file_name}"], cwd=ROOT, capture_output=True, text=True)
            if shown.returncode != 0:
                print(f"note: {file_name} is not in {revision}, so unit {unit} draws nothing from it")
                continue
            changed = blamed_lines(args.rev, file_name, commits) if commits else None
            for number, line, code, start in candidate_lines(shown.stdout):
                if changed is not None and number not in changed:
                    continue
                if (file_name, number) not in taken:
                    candidates[f"{file_name}:{number}"] = (unit, file_name, number, line, code, start)
    if not candidates:
        print("FAIL: no candidate lines")
        return 1

    # One shuffle across every unit
    with tempfile.TemporaryDirectory() as scratch:
        source = pathlib.Path(scratch) / "random"
        random_stream(source, args.seed)
        shuffled = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(candidates) + "\n",
                                  capture_output=True, text=True, check=True).stdout.split()

    # Walk the draw, half control and half data, at most per_unit rows a unit
    data_rows = args.count - args.count // 2 if args.data_rows is None else args.data_rows
    if not 0 <= data_rows <= args.count:
        print(f"FAIL: {data_rows} datapath rows in a draw of {args.count}")
        return 1
    per_class = {"control": args.count - data_rows, "data": data_rows}
    per_class_asked = dict(per_class)
    per_unit = {}
    next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1
    added = []
    for key in shuffled:
        unit, file_name, number, line, code, start = candidates[key]
        kind = classify(code, start)
        if per_class[kind] == 0 or per_unit.get(unit, 0) >= args.per_unit:
            continue
        name, column, old, new = pick_mutation(args.seed, file_name, number, mutations(code, start))
        old_line = line.strip()
        indent = len(line) - len(line.lstrip())
        new_line = (line[:column] + new + line[column + len(old):]).strip()
        if column < indent or new_line == old_line:
            continue
        per_class[kind] -= 1
        per_unit[unit] = per_unit.get(unit, 0) + 1
        added.append({
            "id": f"m{next_id:03d}", "unit": unit, "file": file_name, "line": str(number), "class": kind,
            "operator": name, "test": UNITS[unit][1], "status": "active", "old": old_line, "new": new_line,
        })
        next_id += 1
        if not any(per_class.values()):
            break
    if any(per_class.values()):
        print(f"FAIL: the draw ran out of lines with {per_class} still to find")
        return 1

    # Rows already in the table stay as they are
    header = [
        "# Deliberate test bugs. Each row is a one-line fault that run.py applies to a scratch copy of",
        "# the RTL, never to the design, and the test that must catch it. Rows are only ever added.",
        f"# Draw of {len(added)} rows from {revision} with seed '{args.seed}', units {args.units}",
    ]
    if commits:
        header[2] += f", from the lines last changed by {args.changed_by}"
    if args.data_rows is not None:
        header[2] += f", {per_class_asked['control']} control and {per_class_asked['data']} datapath rows"
    if left_out:
        header[2] += ", without " + ", ".join(left_out)
    if args.note:
        header[2] += f". {args.note}"
    lines = []
    if table.exists():
        lines = table.read_text().splitlines()
    else:
        lines = header[:2] + ["\t".join(COLUMNS)]
    lines.append(header[2])
    lines += ["\t".join(row[column] for column in COLUMNS) for row in added]
    table.write_text("\n".join(lines) + "\n")
    for row in added:
        print("\t".join(row[column] for column in COLUMNS))
    return 0


if __name__ == "__main__":
    sys.exit(main())
