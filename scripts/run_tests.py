#!/usr/bin/env python3
"""Run simulation test lists in parallel and print one summary line."""

import argparse
import concurrent.futures
import os
import re
import resource
import subprocess
import sys
import time

TOP_FILELIST = "dv/tb/ro_tm_tb.f"
TOP_MODULE = "ro_tm_tb"


def read_list(path):
    runs = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split("#", 1)[0].split()
            if not words:
                continue
            if len(words) == 3:
                filelist, top = TOP_FILELIST, TOP_MODULE
                test, seed, size = words
            elif len(words) == 5:
                filelist, top, test, seed, size = words
            else:
                sys.exit(f"{path}:{number}: expected 3 or 5 fields")
            if size not in ("full", "proof"):
                sys.exit(f"{path}:{number}: size must be full or proof")
            runs.append(dict(filelist=filelist, top=top, test=test, seed=seed, size=size))
    return runs


def read_known(path):
    known = {}
    if path and os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                words = line.split("#", 1)[0].split(None, 1)
                if words:
                    known[words[0]] = words[1].strip() if len(words) > 1 else ""
    return known


def run_one(run, args):
    name = f"{run['top']}.{run['test']}.{run['seed']}.{run['size']}"
    log = os.path.join(args.out, name + ".log")
    defines = args.define_prefix + "RO_PROOF_SIZE" if run["size"] == "proof" else ""
    random_init = args.random_init.format(seed=run["seed"]) if args.random_init and run["top"] == TOP_MODULE else ""
    command = args.run.format(filelist=run["filelist"], top=run["top"], seed=run["seed"],
                              defines=defines, random_init=random_init, test=run["test"])
    start = time.time()
    try:
        result = subprocess.run(command, shell=True, stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, timeout=args.timeout)
        output = result.stdout.decode(errors="replace")
        code = result.returncode
    except subprocess.TimeoutExpired as expired:
        output = (expired.stdout or b"").decode(errors="replace") + "\nwall-clock time-out\n"
        code = -1
    with open(log, "w") as handle:
        handle.write(command + "\n" + output)
    verdict = re.search(rf"^TEST {re.escape(run['test'])} PASSED", output, re.M) or \
        re.search(r"^\S+: [1-9][0-9]* passed, 0 failed$", output, re.M)
    passed = code == 0 and verdict is not None
    measures = re.findall(r"^MEASURE .*$", output, re.M)
    return name, run["test"], passed, time.time() - start, measures, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("lists", nargs="+")
    parser.add_argument("--run", required=True, help="command template of one run")
    parser.add_argument("--random-init", default="")
    parser.add_argument("--define-prefix", default="+define+")
    parser.add_argument("--known", default="dv/tests/cases/known_issues.txt")
    parser.add_argument("--out", default="build/tests")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1200)
    args = parser.parse_args()

    os.makedirs(args.out, exist_ok=True)
    runs = []
    for path in args.lists:
        runs += read_list(path)
    if not runs:
        sys.exit("no test to run")
    known = read_known(args.known)

    results = []
    durations = []
    start = time.time()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for outcome in pool.map(lambda run: run_one(run, args), runs):
            name, test, passed, seconds, measures, log = outcome
            durations.append(f"{name} {seconds:.1f}\n")
            tag = "PASS" if passed else ("KNOWN" if test in known else "FAIL")
            print(f"{tag:5} {name} {seconds:.1f}s" + ("" if passed else f" (log {log})"), flush=True)
            for line in measures:
                print(f"      {name}: {line}")
            results.append((test, passed))

    with open(os.path.join(args.out, "seconds.txt"), "w") as handle:
        handle.writelines(durations)
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"{len(runs)} runs: {time.time() - start:.0f}s wall, {usage.ru_utime + usage.ru_stime:.0f}s CPU")

    failed = sum(1 for test, passed in results if not passed and test not in known)
    known_failed = sum(1 for test, passed in results if not passed and test in known)
    known_passed = sorted({test for test, passed in results if passed and test in known})
    passed = sum(1 for test, passed in results if passed)
    if known_failed:
        print(f"known issues: {known_failed} runs failed as listed in {args.known}")
    for test in known_passed:
        print(f"known issue now passes: {test}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
