#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import subprocess
import sys
import time

VARIANTS = ("corrector", "trim_only")


def load_suite(path, suite):
    runs = []
    with open(path) as handle:
        for line in handle:
            words = line.split("#", 1)[0].split()
            if len(words) < 4 or words[0] != suite:
                continue
            name, variant, seed, extra = words[1], words[2], words[3], words[4:]
            for one in VARIANTS if variant == "both" else (variant,):
                runs.append((name, one, seed, extra))
    return runs


# test variant [seed=N] reason
def load_known(path):
    known = {}
    if path and os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                words = line.strip().split(None, 2)
                if len(words) < 2 or line.startswith("#"):
                    continue
                key, reason = (words[0], words[1]), words[2] if len(words) > 2 else ""
                if reason.startswith("seed="):
                    seed, _, reason = reason.partition(" ")
                    key += (seed[len("seed="):],)
                known[key] = reason
    return known


# Folder of one run. Runs that differ only in their plusargs get folders of
# their own, so that neither overwrites the other's log and coverage data.
def run_tag(name, variant, seed, extra):
    words = [name, variant, seed] + [arg.lstrip("+").replace("=", "-") for arg in extra]
    return ".".join(words)


def run(binary, out, timeout, job):
    name, variant, seed, extra = job
    tag = run_tag(name, variant, seed, extra)
    folder = os.path.join(out, tag)
    os.makedirs(folder, exist_ok=True)
    command = [binary, f"+test={name}", f"+seed={seed}", f"+out={folder}",
               "+verilator+rand+reset+2"] + extra
    start = time.time()
    try:
        done = subprocess.run(command, capture_output=True, text=True, timeout=timeout)
        text, code = done.stdout + done.stderr, done.returncode
    except subprocess.TimeoutExpired as error:
        text, code = (error.stdout or b"").decode(errors="replace"), -1
        text += f"\nFAIL {name} {variant} seed={seed} timeout after {timeout} s\n"
    with open(os.path.join(out, tag + ".log"), "w") as handle:
        handle.write(" ".join(command) + "\n" + text)
    verdict = [line for line in text.splitlines() if line.startswith(("PASS ", "FAIL "))]
    line = verdict[-1] if verdict else f"FAIL {name} {variant} seed={seed} exit code {code}"
    if code != 0 and line.startswith("PASS "):
        line = f"FAIL {name} {variant} seed={seed} exit code {code}"
    return job, line, time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("suite_file")
    parser.add_argument("--suite", default="ci")
    parser.add_argument("--corrector", required=True)
    parser.add_argument("--trim-only", required=True)
    parser.add_argument("--known")
    parser.add_argument("--out", default="build/tb/out")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--only", default="")
    args = parser.parse_args()

    binaries = {"corrector": args.corrector, "trim_only": args.trim_only}
    runs = [job for job in load_suite(args.suite_file, args.suite) if args.only in job[0]]
    known = load_known(args.known)
    os.makedirs(args.out, exist_ok=True)

    passed, failed, excused, misses = 0, 0, [], []
    with concurrent.futures.ThreadPoolExecutor(max(1, args.jobs)) as pool:
        futures = [pool.submit(run, binaries[job[1]], args.out, args.timeout, job) for job in runs]
        for future in concurrent.futures.as_completed(futures):
            job, line, seconds = future.result()
            reason = known.get((job[0], job[1], job[2]),
                               known.get((job[0], job[1]), known.get((job[0], "*"))))
            if line.startswith("PASS "):
                passed += 1
            elif reason is not None:
                excused.append(f"{job[0]} {job[1]}: {reason}")
                line += f"  [known failure: {reason}]"
            else:
                failed += 1
            if "target_miss=" in line and "target_miss=0" not in line:
                misses.append(f"{job[0]} {job[1]}")
            print(f"{line}  ({seconds:.0f} s)", flush=True)

    for entry in excused:
        print(f"known failure: {entry}")
    for entry in misses:
        print(f"target miss: {entry}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not runs else 0


if __name__ == "__main__":
    sys.exit(main())
