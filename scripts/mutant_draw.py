#!/usr/bin/env python3
import argparse
import csv
import re
import subprocess
import sys
from pathlib import Path

TABLE = Path("mutants/table.tsv")
SEED = Path("mutants/seed")
COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "status"]

# UNITS
# Files of each unit, its share of the 30 rows, and how many of those are control rows
UNITS = {
    "enqueue": (["tul_enqueue*.sv", "tul_enq_*.sv"], 4, 2),
    "buffer_mgr": (["tul_buffer_mgr*.sv", "tul_buf_*.sv"], 5, 3),
    "gate_engine": (["tul_gate_*.sv"], 6, 3),
    "shaper_bank": (["tul_shaper_*.sv"], 3, 1),
    "tx_select": (["tul_tx_*.sv"], 3, 2),
    "preempt_ctrl": (["tul_preempt_ctrl*.sv", "tul_pc_*.sv"], 6, 3),
    "regfile": (["tul_regfile*.sv", "tul_reg_*.sv"], 3, 1),
}

# OPERATORS
# Tried in this order. The first that applies to a line, at its first place outside the
# assignment target, gives that line's fault.
OPERATORS = [
    (r"(?<![=!<>])==(?!=)", "!="),
    (r"!=(?!=)", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<])<(?![<=])", "<="),
    (r"(?<![-=>])>(?![>=])", ">="),
    (r"(?<![>])>=", ">"),
    (r"\+(\s*)1(?![\d'.])", r"+\g<1>2"),
    (r"(?<![-])-(\s*)1(?![\d'.:])", r"-\g<1>2"),
    (r"!(?!=)", ""),
    (r"~(?![&|^])", ""),
    (r"(?<!\w)1'b1(?!\w)", "1'b0"),
    (r"(?<!\w)1'b0(?!\w)", "1'b1"),
    (r"\b(\w+)_q\b", r"\g<1>_d"),
    (r"\b(\w+)_d\b", r"\g<1>_q"),
    (r"(?<![\w'])'0\b", "'1"),
    (r"(?<![\w'])'1\b", "'0"),
    (r"(?<![&~])&(?![&=])", "|"),
    (r"(?<![|~])\|(?![|=])", "&"),
    (r"(?<![+])\+(?![+:=])", "-"),
    (r"(?<![-])-(?![-:>=])", "+"),
]

# LINE RULES
DECLARATION = re.compile(
    r"^\s*(module|endmodule|package|endpackage|import|export|input|output|inout|logic|wire|reg"
    r"|bit|byte|int|integer|genvar|parameter|localparam|typedef|function|endfunction|task|endtask"
    r"|for|initial|always_ff|always_comb|always)\b|^\s*(`\w+|\w+::\w+\s+\w|\w+_[te]\s+\w)")
# These declarations may run over several lines, up to their semicolon
CONTINUED = re.compile(r"^\s*(module|package|typedef|localparam|parameter|logic|wire|reg|bit|int"
                       r"|integer|input|output|inout)\b")
SKIPPED = re.compile(r"`TUL_|\b(assert|assume|cover|property|sequence)\b|\$(display|error|fatal|warning|info|finish|stop)|rst_n|\"")
TARGET = re.compile(r"(?:^|[);:]|\bbegin\b|\belse\b|\bassign\b)\s*([\w.]+(?:\s*\[[^\]]*\])*)\s*$")
SIM_ONLY = {"FORMAL", "TUL_SVA", "SYNTHESIS", "VERILATOR"}
# A line is control when it decides (if, case, ?:) or names a state, handshake or enable
CONTROL_WORDS = {"state", "st", "fsm", "valid", "ready", "en", "enable", "req", "ack", "grant",
                 "gnt", "busy", "start", "done", "pending", "active", "hold", "stall", "full",
                 "empty", "sel", "first", "last", "cancel", "lock", "locked", "phase", "idle",
                 "go", "stop", "fire", "kick", "psel", "penable", "pready", "tvalid", "tready",
                 "tlast"}


def target_span(code):
    """Span of the assignment target, or None where the line assigns nothing."""
    for match in re.finditer(r"(?<![=!<>])(<=|=)(?!=)", code):
        head = TARGET.search(code[:match.start()])
        if head:
            return head.start(1), match.end()
    return None


def mutate(code, text):
    """The line with its fault, or None where no operator applies."""
    # Cast widths and part-select ranges are left alone, as faults there rarely change behaviour
    spans = [match.span() for match in re.finditer(r"\([^()]*\)\s*'\(|\[[^\[\]]*:[^\[\]]*\]", code)]
    target = target_span(code)
    if target:
        spans.append(target)
    for pattern, replacement in OPERATORS:
        for match in re.finditer(pattern, code):
            if any(start <= match.start() < end for start, end in spans):
                continue
            new = match.expand(replacement)
            # A swapped register name must exist in the file
            if re.fullmatch(r"\w+", new) and not re.search(rf"\b{new}\b", text):
                continue
            return code[:match.start()] + new + code[match.end():]
    return None


def is_control(code):
    if re.search(r"\b(if|case|casez|unique|priority)\b|\?", code):
        return True
    for name in re.findall(r"[A-Za-z_]\w*", code):
        if CONTROL_WORDS & set(name.lower().split("_")):
            return True
    return False


def candidates(path):
    """Yields (line number, code, new code, kind) for each statement line a fault applies to."""
    text = path.read_text()
    in_comment = False
    defines = []
    depth = 0
    declaration = False
    for number, raw in enumerate(text.splitlines(), 1):
        code = raw
        if in_comment:
            if "*/" not in code:
                continue
            code = code.split("*/", 1)[1]
            in_comment = False
        code = re.sub(r"/\*.*?\*/", "", code)
        if "/*" in code:
            code, in_comment = code.split("/*", 1)[0], True
        code = code.split("//", 1)[0].strip()

        directive = re.match(r"`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", code)
        if directive:
            if directive.group(1) in ("ifdef", "ifndef"):
                defines.append(directive.group(2))
            elif directive.group(1) == "endif" and defines:
                defines.pop()
            continue
        if depth > 0:
            depth += code.count("(") - code.count(")")
            continue
        if declaration:
            declaration = ";" not in code
            continue
        if not code or SIM_ONLY & set(defines) or "\t" in code:
            continue
        if SKIPPED.search(code):
            depth = max(0, code.count("(") - code.count(")"))
            continue
        if DECLARATION.match(code):
            declaration = bool(CONTINUED.match(code)) and ";" not in code
            continue
        new = mutate(code, text)
        if new:
            yield number, code, new, "control" if is_control(code) else "data"


# TABLE

def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open(newline="") as handle:
        reader = csv.DictReader(handle, delimiter="\t", quoting=csv.QUOTE_NONE)
        if reader.fieldnames != COLUMNS:
            sys.exit(f"{TABLE}: the header must be {' '.join(COLUMNS)}")
        return list(reader)


def shuf(keys, count):
    if count <= 0 or not keys:
        return []
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={SEED}"],
                            input="\n".join(keys) + "\n", capture_output=True, text=True,
                            check=True)
    return result.stdout.split()


def main():
    parser = argparse.ArgumentParser(
        description="Draw one-line faults for a unit and append them to mutants/table.tsv.")
    parser.add_argument("unit", choices=sorted(UNITS))
    parser.add_argument("--count", type=int, help="rows to draw (default: the unit's share "
                        "less its active rows)")
    parser.add_argument("--control", type=int, help="how many of them are control rows")
    parser.add_argument("--dry-run", action="store_true", help="print the rows, append nothing")
    args = parser.parse_args()

    patterns, share, control_share = UNITS[args.unit]
    rows = read_table()
    active = [row for row in rows if row["unit"] == args.unit and row["status"] == "active"]
    count = args.count if args.count is not None else share - len(active)
    control = args.control if args.control is not None else max(
        0, control_share - sum(row["kind"] == "control" for row in active))
    control = min(control, count)

    taken = {(row["file"], row["line"]) for row in rows}
    pool = {}
    files = sorted({path for pattern in patterns for path in Path("rtl").glob(pattern)})
    for path in files:
        for number, code, new, kind in candidates(path):
            if (str(path), str(number)) not in taken:
                pool[f"{path}:{number}"] = (str(path), number, code, new, kind)
    keys = {kind: [key for key, value in pool.items() if value[4] == kind]
            for kind in ("control", "data")}
    print(f"{args.unit}: {len(files)} files, {len(keys['control'])} control and "
          f"{len(keys['data'])} data candidate lines")

    picked = shuf(keys["control"], control)
    picked += shuf(keys["data"], count - len(picked))
    if len(picked) < count:
        rest = [key for key in keys["control"] if key not in picked]
        picked += shuf(rest, count - len(picked))
    if len(picked) < count:
        print(f"only {len(picked)} of {count} rows could be drawn", file=sys.stderr)

    next_id = 1 + max((int(row["id"].lstrip("m")) for row in rows), default=0)
    new_rows = []
    for key in sorted(picked, key=lambda key: (pool[key][0], pool[key][1])):
        file, number, code, new, kind = pool[key]
        new_rows.append([f"m{next_id:03d}", args.unit, file, str(number), kind, code, new,
                         "TBD", "active"])
        next_id += 1

    for row in new_rows:
        print("\t".join(row))
    if args.dry_run or not new_rows:
        return 0
    fresh = not TABLE.exists()
    with TABLE.open("a", newline="") as handle:
        writer = csv.writer(handle, delimiter="\t", quoting=csv.QUOTE_NONE, escapechar=None,
                            lineterminator="\n")
        if fresh:
            writer.writerow(COLUMNS)
        writer.writerows(new_rows)
    print(f"appended {len(new_rows)} rows to {TABLE}; fill in the test column before running")
    return 0


if __name__ == "__main__":
    sys.exit(main())
