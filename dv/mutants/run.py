#!/usr/bin/env python3
import argparse
import concurrent.futures
import filecmp
import glob
import os
import shutil
import subprocess
import sys
import threading
import time

# LIGHT BUILD FLAGS
# Mutant builds trade simulation speed for compile time. The tests are short,
# so -O1 code is still fast enough to finish well inside the time-outs.
LIGHT_OPT = ["OPT_FAST=-O1", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"]

# Every Verilator build is split in two steps. The design is verilated
# without --build into many ungrouped files, the objects of the unchanged
# build whose sources came out identical are put in, and make compiles the
# rest. A mutant then compiles only the files that hold its module.
SPLIT = "--output-split 4000 --output-split-cfuncs 4000 --output-groups 0"

TOP_VFLAGS = ("--cc --exe -O3 --assert --x-assign unique --x-initial unique "
              "-Wno-fatal -Wno-lint -Wno-style --top-module bdl_top --prefix Vbdl_top -j 1 " + SPLIT)
TOP_CFLAGS = "-O1 -std=c++17 -I$(CURDIR)/dv/tb -I$(CURDIR)/dv/model"

UNIT_STATS_VFLAGS = ("UNIT_STATS_VFLAGS=--cc --exe -j 1 --assert -O3 -Wno-SYNCASYNCNET "
                     "--x-initial unique --x-assign unique --top-module bdl_stats "
                     "--Mdir $(UNIT_STATS_BUILD) -o Vtb_stats -CFLAGS \"-O1 -std=c++17\" " + SPLIT)
UNIT_STATS_SUMS_VFLAGS = ("UNIT_STATS_SUMS_VFLAGS=--cc --exe -j 1 --assert -O3 -Wno-SYNCASYNCNET "
                          "--x-initial unique --x-assign unique --top-module bdl_stats_sol_sums "
                          "--Mdir $(UNIT_STATS_BUILD)/sums -o Vtb_sol_sums "
                          "-CFLAGS \"-O1 -std=c++17\" " + SPLIT)
UNIT_TIMEBASE_VFLAGS = ("UNIT_TIMEBASE_VFLAGS=--cc --exe -j 1 --assert -O3 -Wno-fatal "
                        "-Wno-SYNCASYNCNET --x-initial unique --x-assign unique "
                        "--top-module bdl_timebase --Mdir $(UNIT_TIMEBASE_BUILD) -o Vtb_timebase "
                        "-CFLAGS \"-O1 -std=c++17\" " + SPLIT)

# The loop recipe has its flags written out, so its VERILATOR is this script,
# which drops --build and adds the split.
VERILATE_ONLY = "VERILATOR=python3 {root}/dv/mutants/run.py --verilate"
LOOP_PHASES = "12"

# The skewfir unit recipe builds with -j 0, which would take every core while
# several mutants build at once, so its binary is verilated here with one job.
SKEWFIR_VERILATE = (["verilator", "--cc", "--exe", "-j", "1", "--assert",
                     "--top-module", "bdl_skewfir", "--x-assign", "unique", "--x-initial", "unique",
                     "-O2", "--Mdir", "build/unit/skewfir", "-CFLAGS", "-O1"] + SPLIT.split() +
                    ["rtl/bdl_pkg.sv", "rtl/bdl_skewfir_csa.sv", "rtl/bdl_skewfir_lane.sv",
                     "rtl/bdl_skewfir.sv", "dv/checkers/bdl_skewfir_chk.sv",
                     "dv/unit/skewfir/skewfir_test.cpp"])

# Unit targets whose recipes verilate and compile in one step. Their binaries
# are built in full for every mutant, before the target runs them.
FULL_BUILDS = {
    "unit-sol-front": ["{folder}/build/unit-sol-front/corrector/Vtb_sol_front",
                       "{folder}/build/unit-sol-front/trim_only/Vtb_sol_front"],
    "unit-sol-parts": ["{folder}/build/unit-sol-parts/Vtb_sol_parts"],
    "unit-loop-solver": ["{folder}/build/unit-loop-solver/corrector/Vtb_loop_solver",
                         "{folder}/build/unit-loop-solver/trim_only/Vtb_loop_solver"],
    "unit-solver": ["build/unit-solver/corrector/Vbdl_loop_solver_tb",
                    "build/unit-solver/trim_only/Vbdl_loop_solver_tb"],
}


def make(*arguments):
    return ["make", "--no-print-directory"] + LIGHT_OPT + list(arguments)


def binaries(test, root):
    # Per binary of the test, in order: the command that verilates it, its
    # Verilator folder, and the runs that follow its build. The loop binaries
    # run one after the other, so that a mutant killed by the full loop needs
    # no trim-only build, with the arguments of the unit-loop target. The
    # other units run their own make target once all binaries are built.
    if test == "unit-loop":
        verilate = VERILATE_ONLY.format(root=root)
        return [(make(verilate, "build/unit/loop/Vbdl_loop"), "build/unit/loop",
                 [["build/unit/loop/Vbdl_loop", LOOP_PHASES, "+verilator+rand+reset+2"]]),
                (make(verilate, "build/unit/loop_trim_only/Vbdl_loop"), "build/unit/loop_trim_only",
                 [["build/unit/loop_trim_only/Vbdl_loop", LOOP_PHASES, "+verilator+rand+reset+2"]])]
    if test == "unit-stats":
        return [(make(UNIT_STATS_VFLAGS, "{folder}/build/unit-stats/Vtb_stats"),
                 "build/unit-stats", []),
                (make(UNIT_STATS_VFLAGS, "{folder}/build/unit-stats/trim_only/Vtb_stats"),
                 "build/unit-stats/trim_only", []),
                (make(UNIT_STATS_SUMS_VFLAGS, "{folder}/build/unit-stats/sums/Vtb_sol_sums"),
                 "build/unit-stats/sums",
                 [make(UNIT_STATS_VFLAGS, UNIT_STATS_SUMS_VFLAGS, test)])]
    if test == "unit-timebase":
        return [(make(UNIT_TIMEBASE_VFLAGS, "{folder}/build/unit-timebase/Vtb_timebase"),
                 "build/unit-timebase", []),
                (make(UNIT_TIMEBASE_VFLAGS, "{folder}/build/unit-timebase/narrow/Vtb_timebase"),
                 "build/unit-timebase/narrow", [make(UNIT_TIMEBASE_VFLAGS, test)])]
    if test == "unit-skewfir":
        return [(SKEWFIR_VERILATE, "build/unit/skewfir", [make(test)])]
    if test in FULL_BUILDS:
        return [(make("UNIT_SOL_FRONT_JOBS=1", *FULL_BUILDS[test]), None, [make(test)])]
    name, variant, seed = test.split(".")
    return [(["make", "--no-print-directory", "TB_JOBS=1", f"TB_VFLAGS={TOP_VFLAGS}",
              f"TB_CFLAGS={TOP_CFLAGS}", f"build/tb/{variant}/Vbdl_top"], f"build/tb/{variant}",
             [[f"build/tb/{variant}/Vbdl_top", f"+test={name}", f"+seed={seed}", "+out=out",
               "+verilator+rand+reset+2"]])]


def build_key(test):
    # Rows with the same key share the unchanged build
    return test.split(".")[1] if "." in test else test


COPIED = ["rtl", "dv", "Makefile"]


def read_table(path):
    rows = []
    with open(path) as handle:
        for line in handle:
            if line.startswith("#") or line.startswith("id\t") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            fields += [""] * (10 - len(fields))
            keys = ["id", "file", "line", "unit", "class", "operator", "test", "old", "new", "note"]
            rows.append(dict(zip(keys, fields)))
    return rows


def shell(command, folder, log, timeout=None):
    with open(log, "a") as handle:
        handle.write("$ " + " ".join(command) + "\n")
        handle.flush()
        try:
            done = subprocess.run(command, cwd=folder, stdout=handle, stderr=subprocess.STDOUT,
                                  timeout=timeout, env=dict(os.environ, MAKEFLAGS=""))
            return done.returncode
        except subprocess.TimeoutExpired:
            handle.write(f"\ntime-out after {timeout} s\n")
            return None


def plant(root, row, folder):
    # Fresh copy with the one line replaced, or False when the line is gone
    copy_tree(root, folder)
    path = os.path.join(folder, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    # A line moved by edits above it is found again by its exact text, if unique
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return False
        index = matches[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    return True


def same_source(base, mdir, name):
    # A generated file, and every generated file it includes, unchanged
    pending = [name]
    seen = set()
    while pending:
        name = pending.pop()
        if name in seen:
            continue
        seen.add(name)
        ours = os.path.join(mdir, name)
        theirs = os.path.join(base, name)
        if not os.path.exists(ours) or not os.path.exists(theirs):
            return False
        if not filecmp.cmp(ours, theirs, shallow=False):
            return False
        with open(ours, errors="replace") as handle:
            for line in handle:
                if line.startswith("#include \""):
                    included = line.split("\"")[1]
                    if os.path.exists(os.path.join(mdir, included)):
                        pending.append(included)
    return True


def share_objects(base, mdir):
    # Objects of the unchanged build whose source came out identical. Nothing
    # is shared when a generated header differs, since every object reads them.
    headers = sorted(name for name in os.listdir(mdir) if name.endswith(".h"))
    if headers != sorted(name for name in os.listdir(base) if name.endswith(".h")):
        return 0
    if not all(filecmp.cmp(os.path.join(mdir, name), os.path.join(base, name), shallow=False)
               for name in headers):
        return 0
    # Precompiled headers first, so that every object is newer than them
    for name in sorted(os.listdir(base)):
        if name.endswith(".gch"):
            shutil.copy(os.path.join(base, name), os.path.join(mdir, name))
    shared = 0
    for name in sorted(os.listdir(base)):
        if not name.endswith(".o"):
            continue
        source = name[:-2] + ".cpp"
        generated = os.path.exists(os.path.join(base, source))
        if generated != os.path.exists(os.path.join(mdir, source)):
            continue
        if generated and not same_source(base, mdir, source):
            continue
        shutil.copy(os.path.join(base, name), os.path.join(mdir, name))
        shared += 1
    return shared


def build(folder, verilate, mdir, log, base, jobs):
    # Verilate, put in the shared objects, and compile the rest. Verilator
    # makes only the last level of its folder.
    if mdir is None:
        command = [part.format(folder=folder) for part in verilate]
        for target in command[len(make()):]:
            if "/" in target and "=" not in target:
                os.makedirs(os.path.dirname(os.path.join(folder, target)), exist_ok=True)
        return shell(command, folder, log) == 0
    os.makedirs(os.path.join(folder, mdir), exist_ok=True)
    if shell([part.format(folder=folder) for part in verilate], folder, log) != 0:
        return False
    mdir = os.path.join(folder, mdir)
    if base:
        shared = share_objects(os.path.join(base, os.path.relpath(mdir, folder)), mdir)
        with open(log, "a") as handle:
            handle.write(f"{shared} objects taken from the unchanged build\n")
        # A full build gets the jobs of an unchanged one
        if shared:
            jobs = 1
    makefile = [name for name in glob.glob(os.path.join(mdir, "V*.mk"))
                if not name.endswith("_classes.mk")]
    if len(makefile) != 1:
        return False
    command = make("-C", mdir, "-f", os.path.basename(makefile[0]), "-j", str(jobs))
    return shell(command, folder, log) == 0


def verdict_of(code):
    if code is None:
        return "time-out"
    return "survived" if code == 0 else "killed"


def build_and_test(root, folder, test, log, timeout, base, jobs):
    # Returns the verdict (build-error, killed, survived or time-out) and the
    # seconds spent building and running
    build_seconds = run_seconds = 0.0
    os.makedirs(os.path.join(folder, "out"), exist_ok=True)
    for verilate, mdir, runs in binaries(test, root):
        start = time.time()
        ok = build(folder, verilate, mdir, log, base, jobs)
        build_seconds += time.time() - start
        if not ok:
            return "build-error", build_seconds, run_seconds
        for command in runs:
            start = time.time()
            code = shell(command, folder, log, max(1, timeout - run_seconds))
            run_seconds += time.time() - start
            # A top-level run counts as passed only with a last verdict line of PASS
            if code == 0 and "." in test:
                with open(log) as handle:
                    verdicts = [line for line in handle if line.startswith(("PASS ", "FAIL "))]
                if not verdicts or verdicts[-1].startswith("FAIL "):
                    code = 1
            if code != 0:
                return verdict_of(code), build_seconds, run_seconds
    return "survived", build_seconds, run_seconds


def copy_tree(root, folder):
    if os.path.exists(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    for name in COPIED:
        source = os.path.join(root, name)
        target = os.path.join(folder, name)
        if os.path.isdir(source):
            shutil.copytree(source, target, ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy(source, target)


def build_base(root, out, key, test, jobs):
    # The unchanged binaries, whose objects every mutant build of them shares
    folder = os.path.join(out, "base")
    log = os.path.join(out, f"base.{key}.log")
    if os.path.exists(log):
        os.remove(log)
    start = time.time()
    ok = all(build(folder, verilate, mdir, log, None, jobs)
             for verilate, mdir, _ in binaries(test, root) if mdir)
    return ok, time.time() - start


def equivalent(root, row, out):
    # An equivalence note is accepted only if eqy proves the mutant again
    script = row["note"].split(":", 1)[1].strip()
    folder = os.path.join(out, row["id"])
    log = os.path.join(out, row["id"] + ".eqy.log")
    if os.path.exists(log):
        os.remove(log)
    start = time.time()
    if not plant(root, row, folder):
        return "line-gone", time.time() - start
    work = os.path.join(folder, "eqy")
    shutil.rmtree(work, ignore_errors=True)
    code = shell(["eqy", "-f", "-j", "1", "-d", work, os.path.join(root, script)], folder, log, 900)
    if code != 0:
        return "not-proved", time.time() - start
    shutil.rmtree(work, ignore_errors=True)
    return "equivalent", time.time() - start


def run_one(root, out, row, timeout, baseline, bases, jobs):
    label = f"baseline.{row['test']}" if baseline else row["id"]
    if not baseline and row["note"].startswith("equivalent:"):
        verdict, seconds = equivalent(root, row, out)
        return row, verdict, seconds, 0.0, 0.0
    folder = os.path.join(out, label)
    log = os.path.join(out, label + ".log")
    if os.path.exists(log):
        os.remove(log)
    start = time.time()
    if baseline:
        row = dict(row, new=row["old"])
    if not plant(root, row, folder):
        return row, "line-gone", time.time() - start, 0.0, 0.0
    ok, _ = bases[build_key(row["test"])].result()
    base = os.path.join(out, "base") if ok else None
    verdict, build_seconds, run_seconds = build_and_test(root, folder, row["test"], log, timeout,
                                                         base, jobs if base else 1)
    if verdict != "build-error":
        shutil.rmtree(os.path.join(folder, "build"), ignore_errors=True)
    return row, verdict, time.time() - start, build_seconds, run_seconds


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", default=".")
    parser.add_argument("--table", default="dv/mutants/table.tsv")
    parser.add_argument("--out", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=420)
    parser.add_argument("--only", nargs="*", default=[])
    parser.add_argument("--skip", nargs="*", default=[])
    parser.add_argument("--baseline", action="store_true",
                        help="run every test of the table on the unchanged RTL")
    args = parser.parse_args()

    root = os.path.abspath(args.root)
    out = os.path.abspath(args.out)
    os.makedirs(out, exist_ok=True)
    table = read_table(os.path.join(root, args.table))
    failures = []
    waivers = [row["id"] for row in table if row["note"].startswith("waived:")]
    if len(waivers) > 2:
        failures.append(f"{len(waivers)} waived rows ({' '.join(waivers)}), at most two are allowed")
    rows = [row for row in table
            if (not args.only or row["id"] in args.only) and row["id"] not in args.skip]
    if args.baseline:
        unique = {}
        for row in rows:
            unique.setdefault(row["test"], row)
        rows = list(unique.values())

    # SCHEDULE
    # The unchanged builds go first, longest first, since every row waits for
    # its own, and they get two compile jobs each when four or more rows run
    # at once. The eqy proofs follow, then the rows in the order their builds
    # are expected to be ready.
    rank = ["unit-loop", "unit-timebase", "unit-stats", "unit-skewfir", "trim_only", "corrector"]
    base_jobs = max(1, args.jobs // 2)

    def proof(row):
        return row["note"].startswith("equivalent:") and not args.baseline

    def order(row):
        key = build_key(row["test"])
        return (not proof(row), rank.index(key) if key in rank else len(rank))

    rows.sort(key=order)
    keys = {}
    for row in rows:
        if not proof(row):
            keys.setdefault(build_key(row["test"]), row["test"])
    start = time.time()
    results = []
    lock = threading.Lock()
    with concurrent.futures.ThreadPoolExecutor(max(1, args.jobs)) as pool:
        bases = {}
        if keys:
            copy_tree(root, os.path.join(out, "base"))
        for key in sorted(keys, key=lambda key: -rank.index(key) if key in rank else 0):
            bases[key] = pool.submit(build_base, root, out, key, keys[key], base_jobs)
        futures = [pool.submit(run_one, root, out, row, args.timeout, args.baseline, bases,
                               base_jobs) for row in rows]
        for key, future in bases.items():
            ok, seconds = future.result()
            print(f"{'base':8} {'built' if ok else 'build-error':11} {key:30} ({seconds:.0f} s)",
                  flush=True)
            if not ok:
                failures.append(f"the unchanged build for {key} fails")
        for future in concurrent.futures.as_completed(futures):
            row, verdict, seconds, build_seconds, run_seconds = future.result()
            with lock:
                results.append((row, verdict, seconds, build_seconds, run_seconds))
            label = "baseline" if args.baseline else row["id"]
            shown = "passed" if args.baseline and verdict == "survived" else verdict
            print(f"{label:8} {shown:11} {row['test']:30} ({seconds:.0f} s, build "
                  f"{build_seconds:.0f} s, run {run_seconds:.0f} s)", flush=True)

    # SUMMARY
    counts = {}
    summary = os.path.join(out, "results.tsv" if not args.baseline else "baseline.tsv")
    with open(summary, "w") as handle:
        handle.write("id\ttest\tresult\tseconds\tbuild\trun\tnote\n")
        for row, verdict, seconds, build_seconds, run_seconds in sorted(
                results, key=lambda item: item[0]["id"]):
            note = row["note"]
            if args.baseline:
                verdict = "passed" if verdict == "survived" else verdict
                if verdict != "passed":
                    failures.append(f"{row['test']} does not pass on the unchanged RTL ({verdict})")
            elif verdict == "not-proved":
                failures.append(f"{row['id']} eqy did not prove it equivalent")
            elif verdict in ("survived", "time-out") and note.startswith("waived:"):
                verdict = "waived"
            elif verdict in ("survived", "time-out"):
                failures.append(f"{row['id']} {verdict} {row['test']}")
            elif verdict in ("build-error", "line-gone"):
                failures.append(f"{row['id']} {verdict}, the row must leave the table with a note")
            handle.write(f"{row['id']}\t{row['test']}\t{verdict}\t{seconds:.0f}\t"
                         f"{build_seconds:.0f}\t{run_seconds:.0f}\t{note}\n")
            counts[verdict] = counts.get(verdict, 0) + 1

    print(", ".join(f"{count} {verdict}" for verdict, count in sorted(counts.items())) +
          f" in {time.time() - start:.0f} s, see {os.path.relpath(summary, root)}")
    for failure in failures:
        print("FAIL " + failure)
    return 1 if failures else 0


def verilate_only(arguments):
    # Stands in for verilator in a recipe that passes --build
    arguments = [argument for argument in arguments if argument != "--build"]
    return subprocess.run(["verilator"] + arguments + SPLIT.split()).returncode


if __name__ == "__main__":
    if sys.argv[1:2] == ["--verilate"]:
        sys.exit(verilate_only(sys.argv[2:]))
    sys.exit(main())
