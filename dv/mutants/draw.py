#!/usr/bin/env python3
import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

SEED = "bdl-mutants-1"
PER_CLASS = 15

# FIXED OPERATORS
# Sites on a line are searched in this order, and one site is drawn per line.
OPERATORS = [
    ("eq", "==", "!="),
    ("ne", "!=", "=="),
    ("and", "&&", "||"),
    ("or", "||", "&&"),
    ("lt", "<", "<="),
    ("le", "<=", "<"),
    ("gt", ">", ">="),
    ("ge", ">=", ">"),
    ("add", "+", "-"),
    ("sub", "-", "+"),
    ("not", "!", ""),
    ("inv", "~", ""),
    ("bit", "1'b0", "1'b1"),
    ("bit", "1'b1", "1'b0"),
    ("fill", "'0", "'1"),
    ("fill", "'1", "'0"),
    ("index", "[N]", "[N+1]"),
]

UNITS = {
    "bdl_timebase": ("timebase", "unit-timebase"),
    "bdl_front": ("front", None),
    "bdl_skewfir": ("skewfir", "unit-skewfir"),
    "bdl_egress": ("egress", None),
    "bdl_stats": ("stats", "unit-stats"),
    "bdl_stats_acc": ("stats", "unit-stats"),
    "bdl_stats_lane": ("stats", "unit-stats"),
    "bdl_loop": ("loop", "unit-loop"),
    "bdl_loop_eval": ("loop", "unit-loop"),
    "bdl_loop_integrator": ("loop", "unit-loop"),
    "bdl_loop_seq": ("loop", "unit-loop"),
    "bdl_trim": ("trim", None),
    "bdl_regs": ("regs", None),
    "bdl_regs_cfg": ("regs", None),
    "bdl_regs_status": ("regs", None),
    "bdl_reset_sync": ("reset", None),
    "bdl_front_lane": ("front", None),
    "bdl_skewfir_lane": ("skewfir", "unit-skewfir"),
    "bdl_skewfir_csa": ("skewfir", "unit-skewfir"),
    "bdl_stats_sol": ("stats", "unit-stats"),
    "bdl_stats_sol_sums": ("stats", "unit-stats"),
    "bdl_stats_sol_lane": ("stats", "unit-stats"),
    "bdl_stats_sol_acc": ("stats", "unit-stats"),
    "bdl_stats_sol_moment": ("stats", "unit-stats"),
    "bdl_stats_sol_front": ("stats", "unit-sol-front"),
    "bdl_stats_sol_correct": ("stats", "unit-sol-front"),
    "bdl_stats_sol_diff": ("stats", "unit-sol-front"),
    "bdl_stats_sol_diff_lane": ("stats", "unit-sol-front"),
    "bdl_stats_sol_parts": ("stats", "unit-sol-parts"),
    "bdl_stats_sol_class": ("stats", "unit-sol-parts"),
    "bdl_stats_sol_history": ("stats", "unit-sol-parts"),
    "bdl_stats_sol_csa": ("stats", "unit-sol-parts"),
    "bdl_loop_solver": ("loop", "unit-loop-solver"),
    "bdl_loop_solver_engines": ("loop", "unit-loop-solver"),
    "bdl_loop_solver_mac": ("loop", "unit-loop-solver"),
    "bdl_loop_solver_moments": ("loop", "unit-loop-solver"),
    "bdl_loop_solver_steps": ("loop", "unit-loop-solver"),
    "bdl_loop_solver_vector": ("loop", "unit-loop-solver"),
    "bdl_loop_skew": ("loop", "unit-loop"),
    "bdl_loop_square": ("loop", "unit-loop"),
    "bdl_trim_seek": ("trim", "trim_settle.trim_only.1"),
    "bdl_snap": ("snapshot", "snap_index.corrector.1"),
    "bdl_regs_snap": ("snapshot", "snap_cancel.corrector.1"),
    "bdl_ram_sp": ("snapshot", "snap_immediate.corrector.1"),
}

# Top-level runs for units without a unit testbench, as name.variant.seed
TOP_TESTS = {
    ("front", "control"): "commit_lanes.corrector.1",
    ("front", "data"): "cal_converge.corrector.1",
    ("egress", "control"): "commit_lanes.corrector.1",
    ("egress", "data"): "passthrough.corrector.1",
    ("trim", "control"): "skew_commit.corrector.1",
    ("trim", "data"): "skew_commit.corrector.1",
    ("regs", "control"): "reg_random.corrector.1",
    ("regs", "data"): "reg_random.corrector.1",
    ("reset", "control"): "reset_midtraffic.corrector.1",
    ("reset", "data"): "reset_midtraffic.corrector.1",
}

CONTROL_WORDS = set("""
valid en enable state count cnt pos fire fired armed arm stop stopped start land
landed commit pending take flag sat sticky busy done win window strobe ready wr rd
sel realign sysref marker mask irq dirty restart due decide load add update last
first abort lead remaining op cancel go refuse check freeze frz gear qual ok rule
period lfsr phase capture rst meta cycle index lane psel penable pwrite paddr
pready pslverr access status event evt shadow apply hold keep drop active run
issue slot read return seen held up down above below equal clamp clamped over under
zero limit write kind word addr mapped hit select gear exponent error store forget
""".split())

DATA_WORDS = set("""
sample code scaled partial rounded sum product gain ofs coef coeff deriv tap taps
acc power msd sens square middle outer term magnitude diff integ integrator leak
step mean residual tdata dtc trim skew mu round half total row spread
pwr carry borrow prod fir ratio delta ref tree fine coarse
""".split())

SKIP_START = re.compile(
    r"^\s*(//|/\*|\*|module\b|endmodule|import\b|input\b|output\b|inout\b|logic\b|"
    r"localparam\b|parameter\b|typedef\b|function\b|endfunction|always_ff\b|"
    r"always_comb\b|for\s*\(|generate|genvar|`|\)|[a-z_]+_t\b)")

# Reset tests and constant flop enables are left out, because any fault on
# them stops the whole unit and says nothing about the tests.
SKIP_LINE = re.compile(r"if\s*\(\s*!\s*rst\w*\s*\)|if\s*\(1'b1\)")
TOKEN = re.compile(
    r"<<<|>>>|<<=|>>=|<<|>>|===|!==|==|!=|<=|>=|&&|\|\||\+:|-:|\+\+|--|->|"
    r"1'b[01]|'[01]\b|\[\d+\]|[<>+\-!~()\[\]{}?:=;,']|[A-Za-z_][A-Za-z0-9_$]*|\d+|\S")


def strip_comment(text):
    return text.split("//", 1)[0]


def sites(text):
    # Operator sites as (operator name, start, end, replacement)
    code = strip_comment(text)
    tokens = [(m.group(0), m.start(), m.end()) for m in TOKEN.finditer(code)]
    found = []
    depth = 0
    bracket = 0
    assigned = False
    for n, (token, start, end) in enumerate(tokens):
        before = tokens[n - 1][0] if n else ""
        after = tokens[n + 1][0] if n + 1 < len(tokens) else ""
        if token == "(":
            depth += 1
        elif token == ")":
            depth -= 1
        elif token == "[":
            bracket += 1
        elif token == "]":
            bracket -= 1
        if token == "<=" and depth == 0 and not assigned:
            assigned = True
            continue
        if token == "=" and depth == 0:
            assigned = True
            continue
        if bracket:
            continue
        for name, old, new in OPERATORS:
            if name == "index":
                match = re.fullmatch(r"\[(\d+)\]", token)
                if match and before not in ("logic", "bit"):
                    found.append((name, start, end, f"[{int(match.group(1)) + 1}]"))
                continue
            if token != old:
                continue
            if name in ("add", "sub") and not re.match(r"[\w)\]}']", before[-1:] or " "):
                continue
            if name in ("add", "sub") and _in_cast_or_replication(code, start):
                continue
            found.append((name, start, end, new))
    return found


def _in_cast_or_replication(code, position):
    # Width expressions of casts and replication counts are not faults of the logic
    depth = 0
    for index in range(position, len(code)):
        char = code[index]
        if char == "(":
            depth += 1
        elif char == ")":
            if depth == 0:
                rest = code[index + 1:].lstrip()
                return rest.startswith("'") or rest.startswith("{")
            depth -= 1
    return False


def words_of(text):
    words = set()
    for name in re.findall(r"[A-Za-z_][A-Za-z0-9_]*", text):
        words.update(part for part in name.lower().split("_") if part)
    return words


def classify(text):
    code = strip_comment(text).strip()
    match = re.match(r"^(?:end\s+)?(?:else\s+)?(?:assign\s+)?(?:if\s*\(.*\)\s*)?"
                     r"([A-Za-z_][\w.\[\]]*)\s*(<=|=)[^=]", code)
    words = words_of(match.group(1)) if match else set()
    if not words & (CONTROL_WORDS | DATA_WORDS):
        words = words_of(code)
    if words & CONTROL_WORDS:
        return "control"
    if words & DATA_WORDS or re.search(r"[\w)\]]\s*[-+*]\s*[\w(]", code):
        return "data"
    return "control"


def candidates(root):
    lines = []
    for name in sorted(os.listdir(os.path.join(root, "rtl"))):
        stem = name[:-3]
        if not name.endswith(".sv") or stem not in UNITS:
            continue
        path = os.path.join("rtl", name)
        with open(os.path.join(root, path)) as handle:
            for number, text in enumerate(handle, 1):
                text = text.rstrip("\n")
                if (SKIP_START.match(text) or SKIP_LINE.search(text)
                        or not strip_comment(text).strip()):
                    continue
                if sites(text):
                    lines.append((path, number, text, classify(text), UNITS[stem][0]))
    return lines


def seed_stream(path, label, size=1 << 16):
    # Counter-mode SHA-256 of a fixed seed, so shuf draws the same lines on every machine
    with open(path, "wb") as handle:
        block = 0
        while block * 32 < size:
            handle.write(hashlib.sha256(f"{SEED}/{label}/{block}".encode()).digest())
            block += 1


def shuffle(items, label, folder):
    source = os.path.join(folder, f"random.{label}")
    seed_stream(source, label)
    text = "".join(f"{item}\n" for item in items)
    done = subprocess.run(["shuf", f"--random-source={source}"], input=text,
                          capture_output=True, text=True, check=True)
    return done.stdout.split("\n")[:-1]


def read_table(path):
    rows = []
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                if line.startswith("#") or line.startswith("id\t") or not line.strip():
                    continue
                rows.append(line.rstrip("\n").split("\t"))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", default=".")
    parser.add_argument("--table", default="dv/mutants/table.tsv")
    parser.add_argument("--add", type=int, default=0,
                        help="draw this many more lines per class after the existing rows")
    parser.add_argument("--list", action="store_true", help="print the candidate lines")
    args = parser.parse_args()

    pool = candidates(args.root)
    if args.list:
        for path, number, text, kind, unit in pool:
            print(f"{kind}\t{unit}\t{path}:{number}\t{text.strip()}")
        return 0

    table = os.path.join(args.root, args.table)
    existing = read_table(table)
    if existing and not args.add:
        print(f"{args.table} already holds {len(existing)} rows, use --add", file=sys.stderr)
        return 1

    # DRAW
    # One shuffle of all candidates per draw. The first pass takes the first
    # line of every unit, the second fills both classes in shuffled order.
    taken = {(row[1], row[2]) for row in existing}
    quota = {"control": PER_CLASS if not args.add else args.add,
             "data": PER_CLASS if not args.add else args.add}
    with tempfile.TemporaryDirectory() as folder:
        order = shuffle([f"{path}:{number}" for path, number, *_ in pool],
                        f"draw{len(existing) + 1}", folder)
    by_key = {f"{path}:{number}": (path, number, text, kind, unit)
              for path, number, text, kind, unit in pool}
    pool_order = [by_key[key] for key in order if (key.split(":")[0], key.split(":")[1])
                  not in taken]

    drawn = []
    units_seen = {row[3] for row in existing} if existing else set()
    for entry in pool_order:
        if entry[4] not in units_seen and quota[entry[3]] > 0:
            units_seen.add(entry[4])
            drawn.append(entry)
            quota[entry[3]] -= 1
    for entry in pool_order:
        if entry not in drawn and quota[entry[3]] > 0:
            drawn.append(entry)
            quota[entry[3]] -= 1
    missing = sorted(set(v[0] for v in UNITS.values()) - {entry[4] for entry in drawn}
                     - {row[3] for row in existing})
    if missing or any(quota.values()):
        print(f"draw incomplete: units {missing}, quota {quota}", file=sys.stderr)
        return 1

    # FAULT PER LINE
    # Numbering goes on after the highest id ever drawn, rows that left the
    # table included, so that no id is given twice.
    with open(table) as handle:
        used = [int(match) for match in re.findall(r"^#? ?m(\d+)\b", handle.read(), re.M)]
    first = max(used, default=0) + 1
    rows = []
    drawn.sort(key=lambda entry: (entry[0], entry[1]))
    for offset, (path, number, text, kind, unit) in enumerate(drawn):
        identity = f"m{first + offset:02d}"
        choices = sites(text)
        pick = int(hashlib.sha256(f"{SEED}/{identity}".encode()).hexdigest(), 16) % len(choices)
        operator, start, end, new = choices[pick]
        old_line = text.strip()
        indent = len(text) - len(text.lstrip())
        new_line = (text[:start] + new + text[end:]).strip()
        assert start >= indent
        stem = os.path.basename(path)[:-3]
        test = UNITS[stem][1] or TOP_TESTS[(unit, kind)]
        rows.append([identity, path, str(number), unit, kind, operator, test, old_line,
                     new_line, ""])

    with open(table, "a" if existing else "w") as handle:
        if not existing:
            handle.write("# Deliberate test bugs. Each row is a one-line fault that the mutant "
                         "runner plants in a copy of the RTL under build/mutants, never in rtl/.\n")
            handle.write("id\tfile\tline\tunit\tclass\toperator\ttest\told\tnew\tnote\n")
        for row in rows:
            handle.write("\t".join(row) + "\n")
    print(f"{len(rows)} rows written to {args.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
