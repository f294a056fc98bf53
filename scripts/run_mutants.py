#!/usr/bin/env python3
"""Apply each row of the mutant table to a copy of the design and run its test."""

import argparse
import concurrent.futures
import os
import re
import resource
import shutil
import subprocess
import sys
import time

TOP_FILELIST = "dv/tb/ro_tm_tb.f"
TOP_MODULE = "ro_tm_tb"
SEARCH_LINES = 60
MAX_WAIVERS = 2
PROOF_DIR = "dv/mutants/equivalence"


def read_table(path):
    with open(path) as handle:
        lines = handle.read().split("\n")
    header = None
    rows = []
    for line in lines:
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if header is None:
            header = fields
        else:
            rows.append(dict(zip(header, fields)))
    return lines, header, rows


def write_statuses(path, lines, header, results):
    out = []
    seen_header = False
    for line in lines:
        if line.strip() and not line.startswith("#"):
            fields = line.split("\t")
            if seen_header and fields[0] in results:
                fields[header.index("status")] = results[fields[0]]
                line = "\t".join(fields)
            seen_header = True
        out.append(line)
    with open(path, "w") as handle:
        handle.write("\n".join(out))


def parse_test(spec):
    words = spec.split()
    if len(words) == 3:
        return dict(filelist=TOP_FILELIST, top=TOP_MODULE, test=words[0], seed=words[1], size=words[2])
    if len(words) == 5:
        return dict(zip(("filelist", "top", "test", "seed", "size"), words))
    raise ValueError(f"test '{spec}' needs 3 or 5 fields")


def row_test(row):
    retest = row.get("retest", "-").strip()
    return parse_test(retest if retest and retest != "-" else row["test"])


def copy_design(root, folder):
    if os.path.exists(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    for part in ("rtl", "dv"):
        shutil.copytree(os.path.join(root, part), os.path.join(folder, part))


def apply_mutant(folder, row):
    """Change the recorded line in the copy; False when its old text is gone."""
    path = os.path.join(folder, row["file"])
    if not os.path.exists(path):
        return False
    with open(path) as handle:
        lines = handle.read().split("\n")
    recorded = int(row["line"]) - 1
    everywhere = [index for index, line in enumerate(lines) if line.strip() == row["old"]]
    matches = [index for index in everywhere if abs(index - recorded) <= SEARCH_LINES]
    # a line that moved further is still the drawn line when its text occurs once in the file
    if not matches and len(everywhere) == 1:
        matches = everywhere
    if not matches:
        return False
    index = min(matches, key=lambda index: abs(index - recorded))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return True


def command(template, test, args, prefix):
    defines = prefix + "RO_PROOF_SIZE" if test["size"] == "proof" else ""
    random_init = args.random_init.format(seed=test["seed"]) if args.random_init and test["top"] == TOP_MODULE \
        else ""
    return template.format(filelist=test["filelist"], top=test["top"], seed=test["seed"], defines=defines,
                           random_init=random_init, test=test["test"])


def simulate(folder, test, args, timeout):
    """Run one test in a copy: (passed, seconds, timed out, output)."""
    start = time.time()
    try:
        result = subprocess.run(command(args.run, test, args, args.define_prefix), shell=True, cwd=folder,
                                stdout=subprocess.PIPE, stderr=subprocess.STDOUT, timeout=timeout)
    except subprocess.TimeoutExpired as expired:
        return False, time.time() - start, True, (expired.stdout or b"").decode(errors="replace")
    output = result.stdout.decode(errors="replace")
    verdict = re.search(rf"^TEST {re.escape(test['test'])} PASSED", output, re.M) or \
        re.search(r"^\S+: [1-9][0-9]* passed, 0 failed$", output, re.M)
    return result.returncode == 0 and verdict is not None, time.time() - start, False, output


def run_row(row, args, baseline_seconds):
    folder = os.path.join(args.work, row["id"])
    test = row_test(row)
    copy_design(args.root, folder)
    if not apply_mutant(folder, row):
        return "line-gone", 0.0, ""

    # a mutant that does not elaborate is taken out of the table, never counted as caught
    build = subprocess.run(command(args.build, test, args, args.build_define_prefix), shell=True, cwd=folder,
                           stdout=subprocess.PIPE, stderr=subprocess.STDOUT)
    if build.returncode != 0:
        with open(os.path.join(args.work, row["id"] + ".log"), "w") as handle:
            handle.write(build.stdout.decode(errors="replace"))
        return "no-build", 0.0, "build check failed"

    timeout = max(args.timeout, args.timeout_factor * baseline_seconds)
    passed, seconds, timed_out, output = simulate(folder, test, args, timeout)
    with open(os.path.join(args.work, row["id"] + ".log"), "w") as handle:
        handle.write(output)
    if not args.keep:
        shutil.rmtree(folder, ignore_errors=True)
    if timed_out:
        return "timeout", seconds, f"no verdict after {timeout:.0f} s"
    if passed:
        return "survived", seconds, ""
    failure = re.search(r"^.*(FAILED|ERROR|[Ee]rror|watchdog).*$", output, re.M)
    return "killed", seconds, failure.group(0).strip()[:70] if failure else "test failed"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("names", nargs="*", help="units or row ids; all rows when none")
    parser.add_argument("--root", default=".")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--run", required=True, help="command template of one simulation")
    parser.add_argument("--random-init", default="")
    parser.add_argument("--define-prefix", default="+define+")
    parser.add_argument("--build", default="slang -f {filelist} --top {top} {defines} --quiet",
                        help="command template that only elaborates the copy")
    parser.add_argument("--build-define-prefix", default="-D")
    parser.add_argument("--work", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=float, default=120, help="least wall-clock seconds for one run")
    parser.add_argument("--timeout-factor", type=float, default=20, help="times the unmutated run")
    parser.add_argument("--record", action="store_true", help="write the results into the status column")
    parser.add_argument("--keep", action="store_true", help="keep the mutated copies")
    args = parser.parse_args()
    args.root = os.path.abspath(args.root)
    args.work = os.path.abspath(args.work)
    table = os.path.join(args.root, args.table)

    lines, header, rows = read_table(table)
    waived = [row for row in rows if row["status"].startswith("waived")]
    for row in waived:
        if not row["status"].partition(":")[2].strip():
            sys.exit(f"{row['id']}: a waiver needs a reason (waived: REASON)")
    if len(waived) > MAX_WAIVERS:
        sys.exit(f"{len(waived)} rows are waived, at most {MAX_WAIVERS} may be")
    for row in rows:
        proof = os.path.join(PROOF_DIR, row["id"] + ".eqy")
        if row["status"].startswith("equivalent:") and not os.path.exists(os.path.join(args.root, proof)):
            sys.exit(f"{row['id']}: an equivalent row needs its proof, {proof} (make mutant-proofs runs it)")
    if args.names:
        rows = [row for row in rows if row["unit"] in args.names or row["id"] in args.names]
    if not rows:
        sys.exit("no row to run")
    os.makedirs(args.work, exist_ok=True)

    start = time.time()

    # every test must pass on the unmutated design before a failure can count as a kill
    baseline = {}
    baseline_folder = os.path.join(args.work, "baseline")
    copy_design(args.root, baseline_folder)
    specs = sorted({" ".join(row_test(row).values()) for row in rows})
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda spec: simulate(baseline_folder, parse_test(spec), args, None), specs))
    for spec, (passed, seconds, _, output) in zip(specs, results):
        if not passed:
            print(output[-2000:])
            sys.exit(f"unmutated design fails {spec}")
        baseline[spec] = seconds
    shutil.rmtree(baseline_folder, ignore_errors=True)

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        outcomes = list(pool.map(lambda row: run_row(row, args, baseline[" ".join(row_test(row).values())]),
                                 rows))

    passed = failed = 0
    dropped = []
    recorded = {}
    print(f"{'id':5} {'unit':8} {'class':8} {'result':11} {'seconds':>7}  test")
    for row, (result, seconds, detail) in zip(rows, outcomes):
        test = row_test(row)
        status = row["status"]
        shown = result
        if result == "killed":
            passed += 1
        elif result == "survived" and status.startswith("equivalent:"):
            passed += 1
            shown = "equivalent"
        elif result in ("survived", "timeout") and status.startswith("waived:"):
            shown = "waived"
        elif result in ("survived", "timeout"):
            failed += 1
        else:
            dropped.append(row["id"])
        if result in ("killed", "survived") and not status.partition(":")[2].strip():
            recorded[row["id"]] = result
        print(f"{row['id']:5} {row['unit']:8} {row['class']:8} {shown:11} {seconds:7.1f}  "
              f"{test['test']} {test['seed']} {test['size']}" + (f"  ({detail})" if detail else ""))
    if args.record and recorded:
        write_statuses(table, lines, header, recorded)
    if dropped:
        print(f"line gone or no build, to be taken out of the table: {' '.join(dropped)}")
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"{len(rows)} rows: {time.time() - start:.0f}s wall, {usage.ru_utime + usage.ru_stime:.0f}s CPU")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
