#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import shutil
import subprocess
import sys
import time

# LIGHT BUILD FLAGS
# Mutant builds trade simulation speed for compile time. The tests are short,
# so -O1 code is still fast enough to finish well inside the time-outs.
LIGHT_OPT = ["OPT_FAST=-O1", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"]
TOP_VFLAGS = ("--cc --exe --build -O3 --assert --output-split 4000 --output-split-cfuncs 4000 "
              "--x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style "
              "--top-module bdl_top --prefix Vbdl_top -j 1 --build-jobs 1 "
              "-MAKEFLAGS \"OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1\"")
TOP_CFLAGS = "-O1 -std=c++17 -I$(CURDIR)/dv/tb -I$(CURDIR)/dv/model"

UNIT_BUILD = {
    "unit-stats": (["{folder}/build/unit-stats/Vtb_stats"],
                   ["UNIT_STATS_VFLAGS=--cc --exe --build -j 1 --assert -O3 -Wno-SYNCASYNCNET "
                    "--x-initial unique --x-assign unique --top-module bdl_stats "
                    "--Mdir $(UNIT_STATS_BUILD) -o Vtb_stats -CFLAGS \"-O1 -std=c++17\""]),
    "unit-timebase": (["{folder}/build/unit-timebase/Vtb_timebase",
                       "{folder}/build/unit-timebase/narrow/Vtb_timebase"],
                      ["UNIT_TIMEBASE_VFLAGS=--cc --exe --build -j 1 --assert -O3 -Wno-fatal "
                       "-Wno-SYNCASYNCNET --x-initial unique --x-assign unique "
                       "--top-module bdl_timebase --Mdir $(UNIT_TIMEBASE_BUILD) -o Vtb_timebase "
                       "-CFLAGS \"-O1 -std=c++17\""]),
    "unit-loop": (["build/unit/loop/Vbdl_loop", "build/unit/loop_trim_only/Vbdl_loop"], []),
    "unit-skewfir": (["build/unit/skewfir/Vbdl_skewfir"], []),
}

# The skewfir unit recipe builds with -j 0, which would take every core while
# four mutants build at once, so its binary is built here with one job.
SKEWFIR_BUILD = ["verilator", "--cc", "--exe", "--build", "-j", "1", "--assert",
                 "--top-module", "bdl_skewfir", "--x-assign", "unique", "--x-initial", "unique",
                 "-O2", "--Mdir", "build/unit/skewfir", "-CFLAGS", "-O1",
                 "-MAKEFLAGS", " ".join(LIGHT_OPT), "rtl/bdl_pkg.sv",
                 "rtl/bdl_skewfir_csa.sv", "rtl/bdl_skewfir_lane.sv", "rtl/bdl_skewfir.sv",
                 "dv/checkers/bdl_skewfir_chk.sv",
                 "dv/unit/skewfir/skewfir_test.cpp"]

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
    # Fresh copy with the one line replaced, or None when the line is gone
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


def build_and_test(folder, test, log, timeout):
    # Returns build-error, killed, survived or time-out
    if test in UNIT_BUILD:
        targets, overrides = UNIT_BUILD[test]
        make = ["make", "--no-print-directory"] + LIGHT_OPT + overrides
        os.makedirs(os.path.join(folder, "build/unit/skewfir"), exist_ok=True)
        targets = [target.format(folder=folder) for target in targets]
        command = SKEWFIR_BUILD if test == "unit-skewfir" else make + targets
        if shell(command, folder, log) != 0:
            return "build-error"
        code = shell(make + [test], folder, log, timeout)
    else:
        name, variant, seed = test.split(".")
        binary = f"build/tb/{variant}/Vbdl_top"
        make = ["make", "--no-print-directory", "TB_JOBS=1", f"TB_VFLAGS={TOP_VFLAGS}",
                f"TB_CFLAGS={TOP_CFLAGS}"]
        if shell(make + [binary], folder, log) != 0:
            return "build-error"
        out = os.path.join(folder, "out")
        os.makedirs(out, exist_ok=True)
        code = shell([binary, f"+test={name}", f"+seed={seed}", f"+out={out}",
                      "+verilator+rand+reset+2"], folder, log, timeout)
        if code == 0:
            with open(log) as handle:
                verdicts = [line for line in handle if line.startswith(("PASS ", "FAIL "))]
            if not verdicts or verdicts[-1].startswith("FAIL "):
                code = 1
    if code is None:
        return "time-out"
    return "survived" if code == 0 else "killed"


def run_one(root, out, row, timeout, baseline):
    label = f"baseline.{row['test']}" if baseline else row["id"]
    folder = os.path.join(out, label)
    log = os.path.join(out, label + ".log")
    if os.path.exists(log):
        os.remove(log)
    start = time.time()
    if baseline:
        row = dict(row, new=row["old"])
    if not plant(root, row, folder):
        return row, "line-gone", time.time() - start
    verdict = build_and_test(folder, row["test"], log, timeout)
    if verdict != "build-error":
        shutil.rmtree(os.path.join(folder, "build"), ignore_errors=True)
    return row, verdict, time.time() - start


def equivalent(root, row, out):
    # Survivors with an equivalence note are accepted only if eqy proves them again
    script = row["note"].split(":", 1)[1].strip()
    folder = os.path.join(out, row["id"])
    log = os.path.join(out, row["id"] + ".eqy.log")
    plant(root, row, folder)
    work = os.path.join(folder, "eqy")
    shutil.rmtree(work, ignore_errors=True)
    code = shell(["eqy", "-f", "-j", "4", "-d", work, os.path.join(root, script)], folder, log, 600)
    return code == 0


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
    rows = [row for row in read_table(os.path.join(root, args.table))
            if (not args.only or row["id"] in args.only) and row["id"] not in args.skip]
    if args.baseline:
        unique = {}
        for row in rows:
            unique.setdefault(row["test"], row)
        rows = list(unique.values())

    # LONGEST FIRST
    rows.sort(key=lambda row: row["test"].startswith("unit-"))
    start = time.time()
    results = []
    with concurrent.futures.ThreadPoolExecutor(max(1, min(args.jobs, 4))) as pool:
        futures = [pool.submit(run_one, root, out, row, args.timeout, args.baseline)
                   for row in rows]
        for future in concurrent.futures.as_completed(futures):
            row, verdict, seconds = future.result()
            results.append((row, verdict, seconds))
            label = "baseline" if args.baseline else row["id"]
            shown = "passed" if args.baseline and verdict == "survived" else verdict
            print(f"{label:8} {shown:11} {row['test']:30} ({seconds:.0f} s)", flush=True)

    # SUMMARY
    failures = []
    counts = {}
    summary = os.path.join(out, "results.tsv" if not args.baseline else "baseline.tsv")
    with open(summary, "w") as handle:
        handle.write("id\ttest\tresult\tseconds\tnote\n")
        for row, verdict, seconds in sorted(results, key=lambda item: item[0]["id"]):
            note = row["note"]
            if args.baseline:
                verdict = "passed" if verdict == "survived" else verdict
                if verdict != "passed":
                    failures.append(f"{row['test']} does not pass on the unchanged RTL ({verdict})")
            elif verdict == "survived" and note.startswith("equivalent:"):
                if equivalent(root, row, out):
                    verdict = "equivalent"
                else:
                    failures.append(f"{row['id']} survived and eqy did not prove it equivalent")
            elif verdict in ("survived", "time-out") and note.startswith("waived:"):
                verdict = "waived"
            elif verdict in ("survived", "time-out"):
                failures.append(f"{row['id']} {verdict} {row['test']}")
            elif verdict in ("build-error", "line-gone"):
                failures.append(f"{row['id']} {verdict}, the row must leave the table with a note")
            handle.write(f"{row['id']}\t{row['test']}\t{verdict}\t{seconds:.0f}\t{note}\n")
            counts[verdict] = counts.get(verdict, 0) + 1

    print(", ".join(f"{count} {verdict}" for verdict, count in sorted(counts.items())) +
          f" in {time.time() - start:.0f} s, see {os.path.relpath(summary, root)}")
    for failure in failures:
        print("FAIL " + failure)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
