#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time

VARIANTS = ("corrector", "trim_only")
OTHER_CHECKS = ("cover", "formal")

# No known failure excuses a failure with one of these in its message or a
# log with Verilator error output: a model mismatch, an assertion, the
# watchdog, the runner's time-out, a crash or an APB response off the model
NEVER_EXCUSED = ("mismatch", "assertion", "%error", "%fatal", "watchdog", "timeout", "exit code",
                 "exception", "hung", "pslverr", "prdata", "apb ", "tvalid", "while in reset",
                 "unknown test", "model latency", "combinationally")
LOG_ERRORS = re.compile(r"%Error|%Fatal|Assertion failed")

# test variant [seed=N] | excused substring of the FAIL message | reason
KNOWN_LINE = re.compile(r"(\S+) (\S+)(?: seed=(\d+))? \| (.+?) \| (.*\S)$")


class Known:
    def __init__(self, number, test, variant, seed, text, reason):
        self.number, self.test, self.variant, self.seed = number, test, variant, seed
        self.text, self.reason, self.seen = text, reason, False

    def covers(self, name, variant, seed):
        return (self.test, self.variant) == (name, variant) and self.seed in (None, seed)

    def __str__(self):
        seed = f" seed={self.seed}" if self.seed else ""
        return f"{self.test} {self.variant}{seed} | {self.text}"


def load_suite(path, suite=None):
    runs = []
    with open(path) as handle:
        for line in handle:
            words = line.split("#", 1)[0].split()
            if len(words) < 4 or (suite and words[0] != suite):
                continue
            name, variant, seed, extra = words[1], words[2], words[3], words[4:]
            for one in VARIANTS if variant == "both" else (variant,):
                runs.append((name, one, seed, extra))
    return runs


# Every line must parse and name a run of the suite file, or a cover point
# (variant "cover", read by coverage.py) or a formal task (variant "formal").
# Comments and blank lines aside, a line that does not is an error, never
# skipped.
def load_known(path, runs):
    if not os.path.exists(path):
        raise ValueError(f"{path} is missing")
    known, errors = [], []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.startswith("#"):
                continue
            match = KNOWN_LINE.match(line.strip())
            where = f"{path}:{number}"
            if not match or match[2] not in VARIANTS + OTHER_CHECKS:
                errors.append(f"{where}: expected '<test> <variant> [seed=<n>] | <FAIL message "
                              f"substring> | <reason>'")
                continue
            entry = Known(number, *match.groups())
            marker = next((word for word in NEVER_EXCUSED if word in entry.text.lower()), None)
            if marker:
                errors.append(f"{where}: '{marker}' marks a failure that is never excused")
            elif entry.variant in VARIANTS and not any(entry.covers(*run[:3]) for run in runs):
                errors.append(f"{where}: {str(entry).split(' | ')[0]} is no run of the suite")
            known.append(entry)
    if errors:
        raise ValueError("\n".join(errors))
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
    return job, line, text, code, time.time() - start


# A failed run is excused only when it ended on the test's own failure (exit
# code 1, no Verilator error output) and every FAIL line it printed holds the
# substring of a known failure listed for the run. Returns those entries.
def excuses(job, line, text, code, known):
    listed = [entry for entry in known if entry.covers(*job[:3])]
    failures = [row for row in text.splitlines() if row.startswith("FAIL ")] or [line]
    if not listed or code != 1 or LOG_ERRORS.search(text):
        return []
    used = []
    for failure in failures:
        message = re.sub(r"^FAIL \S+ \S+ seed=\S+ ", "", failure)
        if any(word in message.lower() for word in NEVER_EXCUSED):
            return []
        matching = [entry for entry in listed if entry.text in message]
        if not matching:
            return []
        used += matching
    return used


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("suite_file")
    parser.add_argument("--suite", default="ci")
    parser.add_argument("--corrector", required=True)
    parser.add_argument("--trim-only", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--out", default="build/tb/out")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--only", default="")
    args = parser.parse_args()

    binaries = {"corrector": args.corrector, "trim_only": args.trim_only}
    runs = [job for job in load_suite(args.suite_file, args.suite) if args.only in job[0]]
    try:
        known = load_known(args.known, load_suite(args.suite_file))
    except ValueError as error:
        print(f"FAIL known failures:\n{error}")
        return 1
    os.makedirs(args.out, exist_ok=True)

    passed, failed, excused, misses = 0, 0, [], []
    with concurrent.futures.ThreadPoolExecutor(max(1, args.jobs)) as pool:
        futures = [pool.submit(run, binaries[job[1]], args.out, args.timeout, job) for job in runs]
        for future in concurrent.futures.as_completed(futures):
            job, line, text, code, seconds = future.result()
            used = [] if line.startswith("PASS ") else excuses(job, line, text, code, known)
            if line.startswith("PASS "):
                passed += 1
            elif used:
                for entry in used:
                    entry.seen = True
                reason = " ".join(dict.fromkeys(entry.reason for entry in used))
                excused.append(f"{job[0]} {job[1]}: {reason}")
                line += f"  [known failure: {reason}]"
            else:
                failed += 1
            if "target_miss=" in line and "target_miss=0" not in line:
                misses.append(f"{job[0]} {job[1]}")
            plusargs = f"  [{' '.join(job[3])}]" if job[3] else ""
            print(f"{line}{plusargs}  ({seconds:.0f} s)", flush=True)

    for entry in excused:
        print(f"known failure: {entry}")
    for entry in misses:
        print(f"target miss: {entry}")
    for entry in known:
        if not entry.seen and any(entry.covers(*job[:3]) for job in runs):
            print(f"known failure not seen: {entry} (line {entry.number})")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not runs else 0


if __name__ == "__main__":
    sys.exit(main())
