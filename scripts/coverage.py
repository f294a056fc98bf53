#!/usr/bin/env python3
"""Line and branch coverage of the RTL over the unit and top-level test lists, measured in Verilator."""

import argparse
import collections
import concurrent.futures
import os
import re
import resource
import shlex
import subprocess
import sys
import time

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from run_tests import TOP_FILELIST, TOP_MODULE, read_known, read_list  # noqa: E402

BUILD_OPTIONS = ["--cc", "--exe", "--main", "--timing", "--assert", "--coverage-line", "--coverage-user",
                 "-Wno-fatal", "-Wno-lint", "-Wno-style"]
BRANCH_ARMS = ("if", "else", "elsif", "case")


def read_points(path):
    points = []
    with open(path, errors="replace") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            body, count = line.rstrip("\n").rsplit(" ", 1)
            fields = dict(item.split("\x02", 1) for item in body[3:-1].split("\x01") if "\x02" in item)
            fields["count"] = int(count)
            points.append(fields)
    return points


def line_span(text):
    lines = set()
    for part in text.split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def in_scope(path):
    return path.startswith("rtl/") and not path.startswith("rtl/mem/model/")


def read_exclusions(path):
    exclusions = []
    if not path or not os.path.exists(path):
        return exclusions
    pattern = re.compile(r"(\S+):(\d+)(?:-(\d+))?\s+(\S+)\s+`([^`]+)`\s+(\S.*)")
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            match = pattern.fullmatch(text)
            if not match:
                sys.exit(f"{path}:{number}: expected 'file:first[-last] kind `anchor` reason'")
            name, first, last, kind, anchor, reason = match.groups()
            entry = dict(file=name, first=int(first), last=int(last or first), kind=kind, anchor=anchor,
                         reason=reason, where=f"{path}:{number}", used=False, problem=None)
            locate(entry)
            exclusions.append(entry)
    return exclusions


def locate(entry):
    # the anchor text moves the range along when lines above it are added or removed
    try:
        with open(entry["file"], errors="replace") as handle:
            source = handle.read().splitlines()
    except OSError:
        entry["problem"] = f"no file {entry['file']}"
        return
    first = entry["first"]
    if 0 < first <= len(source) and entry["anchor"] in source[first - 1]:
        return
    found = [number for number, text in enumerate(source, 1) if entry["anchor"] in text]
    if len(found) != 1:
        entry["problem"] = f"anchor `{entry['anchor']}` found {len(found)} times in {entry['file']}"
        return
    entry["last"] += found[0] - first
    entry["first"] = found[0]


def cover_name(point):
    # a cover property by its label, a covergroup bin by group, point and bin
    label = point.get("o") if point.get("t") == "user" else point.get("h", "")
    return f"{os.path.basename(point.get('f', ''))}:{label}"


def read_cover_waivers(path):
    waivers = {}
    if not os.path.exists(path):
        sys.exit(f"no cover point waiver file {path}")
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            name, _, reason = text.partition(" ")
            if ":" not in name or not reason.strip():
                sys.exit(f"{path}:{number}: expected 'file:point reason'")
            waivers[name] = dict(reason=reason.strip(), where=f"{path}:{number}")
    return waivers


def write_covers(covers, waivers, path):
    with open(path, "w") as handle:
        for name in sorted(covers):
            state = "hit" if covers[name] else ("waived" if name in waivers else "MISSED")
            handle.write(f"{name} {covers[name]} {state}\n")


def is_branch(point):
    # Verilator files the arms of an else-if chain and the case items as line points
    return point.get("t") == "branch" or point.get("o") in BRANCH_ARMS


def point_kind(point):
    if is_branch(point):
        return point.get("o", "branch")
    return "line"


def excluded(point, exclusions):
    for entry in exclusions:
        if entry["problem"] or entry["file"] != point["f"]:
            continue
        if entry["first"] <= int(point["l"]) <= entry["last"] and entry["kind"] in (point_kind(point), "all"):
            entry["used"] = True
            return entry
    return None


def measure(points, exclusions):
    # one entry a source position, summed over every instance and every run
    merged = {}
    for point in points:
        if not in_scope(point.get("f", "")) or point.get("t") not in ("line", "branch"):
            continue
        key = (point["f"], int(point["l"]), point.get("n", ""), point.get("t"), point.get("o", ""))
        if key in merged:
            merged[key]["count"] += point["count"]
        else:
            merged[key] = dict(point)

    files = collections.defaultdict(lambda: dict(lines={}, branches={}))
    hit_excluded = []
    for key, point in sorted(merged.items()):
        entry = excluded(point, exclusions)
        if entry:
            if point["count"]:
                hit_excluded.append((point, entry))
            continue
        record = files[point["f"]]
        hit = point["count"] > 0

        # a line counts as covered only when every block that spans it ran
        if "S" in point:
            for number in line_span(point["S"]):
                record["lines"][number] = record["lines"].get(number, True) and hit
        if is_branch(point):
            record["branches"][(int(point["l"]), point.get("n", ""), point.get("o", ""))] = hit
    return files, hit_excluded


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report(files, args):
    rows = []
    totals = [0, 0, 0, 0]
    for name in sorted(files):
        lines = files[name]["lines"]
        branches = files[name]["branches"]
        counts = [sum(lines.values()), len(lines), sum(branches.values()), len(branches)]
        totals = [total + count for total, count in zip(totals, counts)]
        rows.append((name, counts))
    rows.append(("total", totals))

    width = max(len(name) for name, _ in rows)
    print(f"{'file':{width}}  {'lines':>13} {'%':>6}  {'branches':>13} {'%':>6}")
    for name, (line_hit, line_total, branch_hit, branch_total) in rows:
        if name == "total":
            print("-" * (width + 44))
        print(f"{name:{width}}  {line_hit:>6}/{line_total:<6} {percent(line_hit, line_total):6.1f}"
              f"  {branch_hit:>6}/{branch_total:<6} {percent(branch_hit, branch_total):6.1f}")
    return percent(totals[0], totals[1]), percent(totals[2], totals[3])


def write_uncovered(files, path):
    sources = {}
    with open(path, "w") as handle:
        for name in sorted(files):
            if name not in sources:
                try:
                    with open(name, errors="replace") as source:
                        sources[name] = source.read().splitlines()
                except OSError:
                    sources[name] = []
            text = sources[name]
            missed = collections.defaultdict(list)
            for number, hit in files[name]["lines"].items():
                if not hit:
                    missed[number].append("line")
            for (number, _, kind), hit in files[name]["branches"].items():
                if not hit and kind not in missed[number]:
                    missed[number].append(kind)
            for number in sorted(missed):
                code = text[number - 1].strip() if 0 < number <= len(text) else ""
                handle.write(f"{name}:{number} {','.join(missed[number]):14} {code}\n")


def run_timed(command, handle):
    """Run one command with its output in handle: (exit code, CPU seconds of it and its children)."""
    handle.write(shlex.join(command) + "\n")
    handle.flush()
    try:
        process = subprocess.Popen(command, stdout=handle, stderr=subprocess.STDOUT)
    except OSError as error:
        handle.write(f"{error}\n")
        return -1, 0.0
    _, status, usage = os.wait4(process.pid, 0)
    process.returncode = os.waitstatus_to_exitcode(status)
    return process.returncode, usage.ru_utime + usage.ru_stime


def build(target, args):
    filelist, top, size = target
    directory = os.path.join(args.work, f"{top}_{size}")
    log = directory + ".build.log"
    command = [args.verilator] + BUILD_OPTIONS + ["-j", str(args.build_threads), "--top-module", top,
                                                  "-f", filelist, "-Mdir", directory, "-o", "sim"]
    if size == "proof":
        command.append("+define+RO_PROOF_SIZE")
    make = ["make", "-C", directory, "-f", f"V{top}.mk", "-j", str(args.make_jobs)]
    start = time.time()
    cpu = 0.0
    with open(log, "w") as handle:
        code, seconds = run_timed(command, handle)
        cpu += seconds

        # A testbench's initial block with its tasks inlined becomes one coroutine that no option
        # splits. Those files take gcc tens of minutes at -Os, so they alone are built at -O0.
        large = []
        if code == 0:
            large = sorted(name[:-len(".cpp")] + ".o" for name in os.listdir(directory)
                           if name.endswith(".cpp") and os.path.getsize(os.path.join(directory, name)) > args.large_cpp)
        if large:
            # the precompiled header keeps the default flags, or the other files could not use it
            code, seconds = run_timed(make + [f"V{top}__pch.h.fast.gch"], handle)
            cpu += seconds
        if code == 0 and large:
            code, seconds = run_timed(make + [f"OPT_FAST={args.large_opt}", "VK_PCH_I_FAST="] + large, handle)
            cpu += seconds
        if code == 0:
            code, seconds = run_timed(make, handle)
            cpu += seconds
    executable = os.path.join(directory, "sim")
    ok = code == 0 and os.path.exists(executable)
    print(f"{'BUILT' if ok else 'ERROR'} {top} {size} {time.time() - start:.0f}s wall {cpu:.0f}s CPU"
          + (f", {len(large)} large files at {args.large_opt}" if large else "") + ("" if ok else f" (log {log})"),
          flush=True)
    return executable if ok else None


def run_name(entry):
    return f"{entry['top']}.{entry['test']}.{entry['seed']}.{entry['size']}"


def read_seconds(path):
    # run times of the simulator's regression, used only to start the longest runs first
    seconds = {}
    if path and os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                words = line.split()
                if len(words) == 2:
                    seconds[words[0]] = float(words[1])
    return seconds


def run(run_entry, executable, args):
    name = run_name(run_entry)
    log = os.path.join(args.work, "runs", name + ".log")
    data = os.path.join(args.work, "data", name + ".dat")
    if os.path.exists(data):
        os.remove(data)
    if executable is None:
        with open(log, "w") as handle:
            handle.write("testbench did not build\n")
        return name, False, 0.0, log, None
    command = [executable, f"+TEST={run_entry['test']}", f"+SEED={run_entry['seed']}",
               f"+verilator+seed+{run_entry['seed']}", f"+verilator+coverage+file+{data}"]
    start = time.time()
    try:
        result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, timeout=args.timeout)
        output = result.stdout.decode(errors="replace")
        code = result.returncode
    except subprocess.TimeoutExpired as expired:
        output = (expired.stdout or b"").decode(errors="replace") + "\nwall-clock time-out\n"
        code = -1
    with open(log, "w") as handle:
        handle.write(shlex.join(command) + "\n" + output)
    verdict = re.search(rf"^TEST {re.escape(run_entry['test'])} PASSED", output, re.M) or \
        re.search(r"^\S+: [1-9][0-9]* passed, 0 failed$", output, re.M)
    passed = code == 0 and verdict is not None and os.path.exists(data)
    return name, passed, time.time() - start, log, data if os.path.exists(data) else None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("lists", nargs="*", default=["dv/tests/cases/unit.txt", "dv/tests/cases/regression.txt"])
    parser.add_argument("--work", default="build/coverage")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--cover-waivers", default="dv/coverage/cover_waivers.txt")
    parser.add_argument("--known", default="dv/tests/cases/known_issues.txt")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--min-lines", type=float, default=90.0)
    parser.add_argument("--min-branches", type=float, default=90.0)
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("--build-threads", type=int, default=2, help="Verilator and make jobs of one build")
    parser.add_argument("--large-cpp", type=int, default=4_000_000, help="bytes of a generated file compiled at --large-opt")
    parser.add_argument("--large-opt", default="-O0")
    parser.add_argument("--heavy", nargs="*", default=["tb_sched", "tb_fbuf"],
                        help="unit testbenches whose full-size builds start right after the top level")
    parser.add_argument("--order-from", default="", help="run times of an earlier regression, name and seconds a line")
    parser.add_argument("--smoke", action="store_true", help="build the top level at full size and run smoke only")
    parser.add_argument("--report-only", action="store_true", help="measure the data of an earlier run again")
    args = parser.parse_args()
    args.build_threads = max(1, min(args.build_threads, args.jobs))
    args.make_jobs = args.jobs if args.smoke else args.build_threads
    wall_start = time.time()

    for folder in ("runs", "data"):
        os.makedirs(os.path.join(args.work, folder), exist_ok=True)

    # the top-level build alone with one short run, so that the coverage target later reuses it
    if args.smoke:
        entry = dict(filelist=TOP_FILELIST, top=TOP_MODULE, test="smoke", seed="1", size="full")
        name, ok, seconds, log, _ = run(entry, build((TOP_FILELIST, TOP_MODULE, "full"), args), args)
        print(f"{'PASS' if ok else 'FAIL':5} {name} {seconds:.1f}s" + ("" if ok else f" (log {log})"))
        print(f"{int(ok)} passed, {int(not ok)} failed")
        return 0 if ok else 1

    runs = []
    for path in args.lists:
        runs += read_list(path)
    if not runs:
        sys.exit("no test to run")
    known = read_known(args.known)
    merged = os.path.join(args.work, "merged.dat")
    passed = failed = 0

    if not args.report_only:
        # the longest chains first: the full-size heavy units, the top level, then the rest
        targets = sorted({(entry["filelist"], entry["top"], entry["size"]) for entry in runs},
                         key=lambda target: (target[1:] != (TOP_MODULE, "full"),
                                             target[1] not in args.heavy or target[2] != "full",
                                             target[1] != TOP_MODULE,
                                             target[1] not in args.heavy,
                                             args.heavy.index(target[1]) if target[1] in args.heavy else 0,
                                             target))
        hints = read_seconds(args.order_from)
        order = sorted(range(len(runs)), key=lambda index: -hints.get(run_name(runs[index]), 0.0))
        builds = max(1, args.jobs // args.build_threads)
        outcomes = {}

        # builds and runs overlap
        with concurrent.futures.ThreadPoolExecutor(max_workers=builds) as build_pool, \
                concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as run_pool:
            built = {target: build_pool.submit(build, target, args) for target in targets}
            started = {}
            while len(started) < len(runs):
                for index in order:
                    entry = runs[index]
                    future = built[(entry["filelist"], entry["top"], entry["size"])]
                    if index not in started and future.done():
                        started[index] = run_pool.submit(run, entry, future.result(), args)
                time.sleep(0.2)
            for index in range(len(runs)):
                outcomes[index] = (runs[index], started[index].result())
        outcomes = [outcomes[index] for index in range(len(runs))]
        usage = resource.getrusage(resource.RUSAGE_CHILDREN)
        print(f"coverage: {time.time() - wall_start:.0f}s wall, {usage.ru_utime + usage.ru_stime:.0f}s CPU "
              f"for builds and runs", flush=True)

        data = []
        for entry, (name, ok, seconds, log, data_file) in outcomes:
            tag = "PASS" if ok else ("KNOWN" if entry["test"] in known else "FAIL")
            print(f"{tag:5} {name} {seconds:.1f}s" + ("" if ok else f" (log {log})"))
            if ok:
                passed += 1
            elif entry["test"] not in known:
                failed += 1
            if data_file:
                data.append(data_file)
        if not data:
            print(f"{passed} passed, {failed} failed")
            return 1
        subprocess.run(["verilator_coverage", "--write", merged] + data, check=True, stdout=subprocess.DEVNULL)
        subprocess.run(["verilator_coverage", "--write-info", os.path.join(args.work, "merged.info"), merged],
                       check=True, stdout=subprocess.DEVNULL)
        subprocess.run(["verilator_coverage", "--annotate", os.path.join(args.work, "annotated"), "--annotate-min", "1",
                        merged], check=True, stdout=subprocess.DEVNULL)

    exclusions = read_exclusions(args.exclusions)
    points = read_points(merged)
    files, hit_excluded = measure(points, exclusions)
    print()
    line_percent, branch_percent = report(files, args)
    write_uncovered(files, os.path.join(args.work, "uncovered.txt"))
    print(f"uncovered lines and branches: {os.path.join(args.work, 'uncovered.txt')}")

    problems = []
    for entry in exclusions:
        if entry["problem"]:
            problems.append(f"{entry['where']}: {entry['problem']}")
        elif not entry["used"]:
            problems.append(f"{entry['where']}: no {entry['kind']} point at {entry['file']}:{entry['first']}")
    for point, entry in hit_excluded:
        print(f"note: excluded point {point['f']}:{point['l']} {point_kind(point)} was hit ({entry['where']})")

    # cover properties and covergroup bins of the checkers, each summed over builds and runs
    covers = collections.Counter()
    for point in points:
        if point.get("t") in ("user", "covergroup"):
            covers[cover_name(point)] += point["count"]
    waivers = read_cover_waivers(args.cover_waivers)
    write_covers(covers, waivers, os.path.join(args.work, "cover_points.txt"))
    if not covers:
        problems.append("no cover point in the coverage data")
    missed = sorted(name for name, count in covers.items() if count == 0 and name not in waivers)
    waived = sorted(name for name, count in covers.items() if count == 0 and name in waivers)
    print(f"cover points: {len(covers) - len(missed) - len(waived)} of {len(covers)} hit, "
          f"{len(waived)} waived, {len(missed)} missed")
    for name in waived:
        print(f"waived cover point {name}: {waivers[name]['reason']}")
    for name in missed:
        problems.append(f"cover point never hit: {name}")
    for name, entry in sorted(waivers.items()):
        if name not in covers:
            problems.append(f"{entry['where']}: no cover point {name}")
        elif covers[name]:
            print(f"note: waived cover point {name} was hit ({entry['where']})")

    if line_percent < args.min_lines:
        problems.append(f"line coverage {line_percent:.1f}% is below {args.min_lines:.0f}%")
    if branch_percent < args.min_branches:
        problems.append(f"branch coverage {branch_percent:.1f}% is below {args.min_branches:.0f}%")
    for problem in problems:
        print(f"error: {problem}")
    if not args.report_only:
        print(f"{passed} passed, {failed} failed")
    return 1 if failed or problems else 0


if __name__ == "__main__":
    sys.exit(main())
