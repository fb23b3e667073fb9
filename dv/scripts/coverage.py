#!/usr/bin/env python3
import argparse
import os
import re
import subprocess
import sys
from collections import defaultdict

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from run_tests import load_known, load_suite, run_tag  # noqa: E402

UNITS = {
    "bdl_front": ["bdl_front.sv", "bdl_front_lane.sv"],
    "bdl_stats": ["bdl_stats.sv", "bdl_stats_acc.sv", "bdl_stats_lane.sv", "bdl_stats_sol.sv",
                  "bdl_stats_sol_acc.sv", "bdl_stats_sol_class.sv", "bdl_stats_sol_correct.sv",
                  "bdl_stats_sol_csa.sv", "bdl_stats_sol_diff.sv", "bdl_stats_sol_diff_lane.sv",
                  "bdl_stats_sol_front.sv", "bdl_stats_sol_history.sv", "bdl_stats_sol_lane.sv",
                  "bdl_stats_sol_moment.sv", "bdl_stats_sol_parts.sv", "bdl_stats_sol_sums.sv"],
    "bdl_loop": ["bdl_loop.sv", "bdl_loop_eval.sv", "bdl_loop_integrator.sv", "bdl_loop_seq.sv",
                 "bdl_loop_skew.sv", "bdl_loop_square.sv", "bdl_loop_solver.sv",
                 "bdl_loop_solver_engines.sv", "bdl_loop_solver_mac.sv",
                 "bdl_loop_solver_moments.sv", "bdl_loop_solver_steps.sv",
                 "bdl_loop_solver_vector.sv"],
    "bdl_skewfir": ["bdl_skewfir.sv", "bdl_skewfir_csa.sv", "bdl_skewfir_lane.sv"],
    "bdl_trim": ["bdl_trim.sv", "bdl_trim_seek.sv"],
    "bdl_timebase": ["bdl_timebase.sv"],
    "bdl_regs": ["bdl_regs.sv", "bdl_regs_cfg.sv", "bdl_regs_snap.sv", "bdl_regs_status.sv",
                 "bdl_snap.sv", "bdl_ram_sp.sv"],
    "bdl_egress": ["bdl_egress.sv"],
    "bdl_top": ["bdl_top.sv", "bdl_reset_sync.sv"],
}

# Files of the variant lists that hold no logic of a unit
NOT_MEASURED = {"bdl_pkg.sv", "bdl_solver_pkg.sv", "bdl_solver_taps_pkg.sv", "fakeram7_256x256.sv"}

# The out-of-band solver is counted in its unit, and its files are also
# reported on their own so that the older logic of the unit does not hide
# them. These rows do not fail the report.
PARTS = ("bdl_stats_sol", "bdl_loop_solver")

# Files with instances and continuous assignments only, which line coverage
# does not instrument. Each is checked to hold no process.
NO_PROCESS = {"bdl_top.sv", "bdl_stats_sol.sv"}

KINDS = ("unreachable", "uncounted")

TARGET = 90.0


def fail(message):
    print(f"coverage: {message}")
    sys.exit(1)


def variant_files(paths):
    names = set()
    for path in paths:
        with open(path) as handle:
            names.update(os.path.basename(word) for word in handle.read().split()
                         if word.endswith(".sv"))
    return names


def has_process(path):
    with open(path) as handle:
        return re.search(r"^\s*(always\w*|initial|final|function|task)\b", handle.read(), re.M)


# file:first[-last][/arm] kind reason, where an arm names one branch
def load_exclusions(path):
    excluded, entries = {}, []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.startswith("#"):
                continue
            match = re.match(r"(\S+?):(\d+)(?:-(\d+))?(?:/(\w+))?\s+(\w+)\s+(\S.*)$", line.strip())
            if not match or match[5] not in KINDS:
                fail(f"{path}:{number}: expected 'file:line[-line][/arm] {'|'.join(KINDS)} reason'")
            name, first, last = os.path.basename(match[1]), int(match[2]), int(match[3] or match[2])
            entries.append((name, first, last, match[4]))
            for line_number in range(first, last + 1):
                excluded[(name, line_number, match[4])] = match[5]
    return excluded, entries


def excluded_kind(excluded, name, number, arm=None):
    return excluded.get((name, number, None)) or (arm and excluded.get((name, number, arm)))


def parse_info(path):
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    name = None
    with open(path) as handle:
        for text in handle:
            text = text.strip()
            if text.startswith("SF:"):
                name = os.path.basename(text[3:])
            elif text.startswith("DA:"):
                number, count = text[3:].split(",")[:2]
                lines[name][int(number)] = lines[name].get(int(number), 0) + int(count)
            elif text.startswith("BRDA:"):
                number, block, branch, count = text[5:].split(",")
                key = (int(number), block, branch)
                hits = 0 if count == "-" else int(count)
                branches[name][key] = branches[name].get(key, 0) + hits
    return lines, branches


# Cover points are the user points of the merged data, summed over instances
def parse_points(path):
    points = defaultdict(int)
    with open(path) as handle:
        for text in handle:
            if not text.startswith("C '"):
                continue
            body, count = text[3:].rstrip().rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in body.split("\x01") if "\x02" in item)
            if not fields.get("page", "").startswith("v_user"):
                continue
            module = re.sub(r"__Tz\d+$", "", fields["page"].split("/", 1)[-1])
            label = fields.get("o", "")
            parts = fields.get("h", "").split(".")
            checker = max(i for i, part in enumerate(parts) if re.search(r"(chk|cov)$", part))
            inner = [part for part in parts[checker + 1:] if part != label]
            points[".".join([module] + inner + [label])] += int(count)
    return points


# A missed point listed as "<point> cover | cover point <point> missed |
# <reason>" is reported with its reason and does not fail the report
def load_known_misses(path, runs):
    try:
        known = load_known(path, runs)
    except ValueError as error:
        fail(str(error))
    return {entry.test: entry for entry in known if entry.variant == "cover"}


def part_of(name):
    return next((part for part in PARTS if name.startswith(part + ".") or
                 name.startswith(part + "_")), None)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("suite_file")
    parser.add_argument("--suite", default="ci")
    parser.add_argument("--out", required=True, help="run folders of the test runner")
    parser.add_argument("--corrector", required=True)
    parser.add_argument("--trim-only", required=True)
    parser.add_argument("--variants", nargs=2, required=True, help="the two file lists")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--known", required=True, help="known failures, with missed cover points")
    parser.add_argument("--report", required=True, help="folder for merged data and report")
    args = parser.parse_args()

    binaries = {"corrector": args.corrector, "trim_only": args.trim_only}
    for path in list(binaries.values()) + [args.suite_file, args.exclusions, args.known] + \
            args.variants:
        if not os.path.exists(path):
            fail(f"missing input {path}")

    # Every run of the suite must have written data with the present binary
    runs = load_suite(args.suite_file, args.suite)
    data = []
    for name, variant, seed, extra in runs:
        path = os.path.join(args.out, run_tag(name, variant, seed, extra), "coverage.dat")
        if not os.path.exists(path):
            fail(f"no coverage data from {name} {variant} seed {seed} ({path}), run make test")
        if os.path.getmtime(path) < os.path.getmtime(binaries[variant]):
            fail(f"coverage data of {name} {variant} seed {seed} is older than its testbench")
        data.append(path)
    if not data:
        fail("the suite holds no run")

    os.makedirs(args.report, exist_ok=True)
    merged = os.path.join(args.report, "merged.dat")
    info = os.path.join(args.report, "merged.info")
    for stale in (merged, info):
        if os.path.exists(stale):
            os.remove(stale)
    for command in (["verilator_coverage", "--write", merged] + data,
                    ["verilator_coverage", "--write-info", info, merged]):
        try:
            code = subprocess.run(command, stdout=subprocess.DEVNULL).returncode
        except OSError as error:
            fail(f"cannot run {command[0]}: {error}")
        if code != 0:
            fail(f"{command[0]} {command[1]} failed")

    lines, branches = parse_info(info)
    points = parse_points(merged)
    excluded, entries = load_exclusions(args.exclusions)
    known = load_known_misses(args.known, load_suite(args.suite_file))

    expected = variant_files(args.variants) - NOT_MEASURED
    unit_of = {name: unit for unit, names in UNITS.items() for name in names}
    problems = [f"{name} is in no unit" for name in sorted(expected - set(unit_of))]
    for name in sorted(set(unit_of) - set(lines)):
        if name not in NO_PROCESS:
            problems.append(f"no coverage data for {name}")
        elif has_process(os.path.join(os.path.dirname(args.variants[0]), name)):
            problems.append(f"{name} holds a process but has no coverage data")
    for name, first, last, arm in entries:
        inside = range(first, last + 1)
        if not any(key[0] in inside and arm in (None, key[2]) for key in branches.get(name, {})) \
                and (arm or not any(number in inside for number in lines.get(name, {}))):
            problems.append(f"exclusion {name}:{first} matches no coverage point")

    totals = {unit: [0, 0, 0, 0] for unit in UNITS}
    shares = {part: [0, 0, 0, 0] for part in PARTS}
    holes = []
    dropped = defaultdict(int)
    for name, unit in sorted(unit_of.items()):
        counted = [totals[unit]] + ([shares[part_of(name)]] if part_of(name) else [])
        for number, count in sorted(lines.get(name, {}).items()):
            kind = excluded_kind(excluded, name, number)
            if kind:
                dropped[kind + " lines"] += 1
                continue
            for total in counted:
                total[1] += 1
                total[0] += count > 0
            if count == 0:
                holes.append(f"{unit} {name}:{number} line")
        for key, count in sorted(branches.get(name, {}).items()):
            kind = excluded_kind(excluded, name, key[0], key[2])
            if kind:
                dropped[kind + " branches"] += 1
                continue
            for total in counted:
                total[3] += 1
                total[2] += count > 0
            if count == 0:
                holes.append(f"{unit} {name}:{key[0]} branch {key[1]}.{key[2]}")

    def row(label, line_hit, line_total, branch_hit, branch_total):
        return (f"{label:18} {line_hit:5}/{line_total:<5} {percent(line_hit, line_total):5.1f}% "
                f"{branch_hit:5}/{branch_total:<5} {percent(branch_hit, branch_total):5.1f}%")

    report = [f"{'unit':18} {'lines':>15} {'branches':>15}  result"]
    for unit, counts in totals.items():
        ok = percent(*counts[:2]) >= TARGET and percent(*counts[2:]) >= TARGET
        if not ok:
            problems.append(f"{unit} under {TARGET:.0f} %")
        report.append(row(unit, *counts) + f"  {'ok' if ok else 'UNDER TARGET'}")
        for part in PARTS:
            if unit_of.get(part + ".sv") == unit:
                report.append(row(f"  {part}*", *shares[part]) + "  part of the unit")
    report.append("")
    report.append(f"cover points: {sum(1 for count in points.values() if count)} of "
                  f"{len(points)} hit")
    for name, count in sorted(points.items()):
        report.append(f"  {'hit   ' if count else 'MISSED'} {count:10} {name}")
        missed = f"cover point {name} missed"
        if not count and name in known and known[name].text in missed:
            report.append(f"  {'':17} known miss: {known[name].reason}")
        elif not count:
            problems.append(missed)
    for name in sorted(set(known) - set(points)):
        problems.append(f"known miss {name} is no cover point")
    if not points:
        problems.append("no cover point in the data")
    report.append("")
    report.append("excluded (" + args.exclusions + "): " +
                  ", ".join(f"{count} {kind}" for kind, count in sorted(dropped.items())))

    with open(os.path.join(args.report, "holes.txt"), "w") as handle:
        handle.write("\n".join(holes) + "\n")
    with open(os.path.join(args.report, "report.txt"), "w") as handle:
        handle.write("\n".join(report + problems) + "\n")
    print("\n".join(report))
    for problem in problems:
        print(f"FAIL {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
