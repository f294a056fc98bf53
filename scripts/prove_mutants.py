#!/usr/bin/env python3
"""Run the eqy proof of every mutant row marked equivalent."""

import argparse
import os
import re
import shutil
import subprocess
import sys
import time

from run_mutants import PROOF_DIR, apply_mutant, read_table

FILELIST = "rtl/ro_tm.f"


def copy_rtl(root, folder):
    """Copy rtl/ with its file list at the top, so that read_slang -F finds the copies."""
    shutil.copytree(os.path.join(root, "rtl"), os.path.join(folder, "rtl"))
    shutil.copy(os.path.join(root, FILELIST), os.path.join(folder, os.path.basename(FILELIST)))


def prove(row, args):
    """Set up gold/ and gate/ for one row and run its proof: (verdict, seconds, detail)."""
    config = os.path.join(args.root, PROOF_DIR, row["id"] + ".eqy")
    if not os.path.exists(config):
        return "no-proof", 0.0, f"{PROOF_DIR}/{row['id']}.eqy is missing"
    folder = os.path.join(args.work, row["id"])
    if os.path.exists(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    copy_rtl(args.root, os.path.join(folder, "gold"))
    copy_rtl(args.root, os.path.join(folder, "gate"))
    if not apply_mutant(os.path.join(folder, "gate"), row):
        return "line-gone", 0.0, "old text not found near the recorded line"
    shutil.copy(config, folder)

    start = time.time()
    try:
        result = subprocess.run(["eqy", "-f", "-j", str(args.jobs), "-d", "proof", os.path.basename(config)],
                                cwd=folder, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                timeout=args.timeout)
    except subprocess.TimeoutExpired as expired:
        with open(os.path.join(folder, "eqy.log"), "wb") as handle:
            handle.write(expired.stdout or b"")
        return "timeout", time.time() - start, f"no verdict after {args.timeout:.0f} s"
    seconds = time.time() - start
    output = result.stdout.decode(errors="replace")
    with open(os.path.join(folder, "eqy.log"), "w") as handle:
        handle.write(output)

    # eqy leaves an empty file named after its verdict; only PASS counts, and nothing else beside it
    verdicts = [name for name in ("PASS", "FAIL", "UNKNOWN", "ERROR", "TIMEOUT")
                if os.path.exists(os.path.join(folder, "proof", name))]
    done = re.search(r"DONE \((\w+), rc=(\d+)\)", output)
    proved = len(re.findall(r"Proved equivalence of partition", output))
    if result.returncode == 0 and verdicts == ["PASS"] and done and done.group(1) == "PASS":
        return "proved", seconds, f"{proved} partitions"
    failed = re.search(r"^.*(Failed to prove|Could not prove|ERROR).*$", output, re.M)
    return "not-proved", seconds, failed.group(0).strip()[-90:] if failed else (done.group(0) if done else "no verdict")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("names", nargs="*", help="row ids; every row marked equivalent when none")
    parser.add_argument("--root", default=".")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--work", default="build/mutant-proofs")
    parser.add_argument("--jobs", type=int, default=2, help="partitions proved side by side")
    parser.add_argument("--timeout", type=float, default=3600, help="wall-clock seconds for one proof")
    args = parser.parse_args()
    args.root = os.path.abspath(args.root)
    args.work = os.path.abspath(args.work)

    if shutil.which("eqy") is None:
        sys.exit("eqy is not on PATH")
    _, _, rows = read_table(os.path.join(args.root, args.table))
    rows = [row for row in rows if row["status"].startswith("equivalent:")]
    if args.names:
        rows = [row for row in rows if row["id"] in args.names]
    if not rows:
        sys.exit("no row to prove")
    os.makedirs(args.work, exist_ok=True)

    start = time.time()
    passed = failed = 0
    for row in rows:
        verdict, seconds, detail = prove(row, args)
        if verdict == "proved":
            passed += 1
        else:
            failed += 1
        print(f"{row['id']:5} {row['unit']:8} {verdict:11} {seconds:7.1f}  {detail}", flush=True)
    print(f"{len(rows)} proofs: {time.time() - start:.0f}s wall")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
