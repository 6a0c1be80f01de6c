#!/usr/bin/env python3
# ============================================================================
# formal.py : run the SymbiYosys proofs of the proof list
# ============================================================================
"""Run every proof of dv/formal/proofs.txt and print one line per property.

A proof passes only when SymbiYosys reports PASS. FAIL, ERROR, UNKNOWN, a
missing status and a run past the proof's wall-clock budget all fail, and
the script exits nonzero when any proof failed.
"""

import argparse
import concurrent.futures
import os
import re
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "dv"))
from run_tests import list_lines  # noqa: E402

PROOF_LIST = "dv/formal/proofs.txt"


def read_list(path):
    proofs = []
    for number, line in list_lines(path):
        fields = line.split()
        if len(fields) != 4:
            sys.exit(f"{path}:{number}: expected name, sby file, task, budget")
        name, sby_file, task, budget = fields
        proofs.append((name, sby_file, task, int(budget)))
    return proofs


def proof_kind(log_text, mode):
    """Name how the status was reached, from the sby log."""
    if "successful proof by k-induction" in log_text:
        depth = re.findall(r"Trying induction in step (\d+)", log_text)
        return "proved, k-induction" + (f" depth {max(map(int, depth))}" if depth else "")
    if re.search(r"engine_\d+ \(abc pdr\) returned pass", log_text, re.I):
        return "proved, pdr"
    if mode == "bmc":
        depth = re.findall(r"Checking assertions in step (\d+)", log_text)
        return f"bounded, depth {max(map(int, depth)) + 1}" if depth else "bounded"
    if mode == "cover":
        reached = re.findall(r"Reached cover statement .* in step (\d+)", log_text)
        return f"reached in step {max(map(int, reached))}" if reached else "covered"
    return ""


def run_proof(proof, out_dir):
    name, sby_file, task, budget = proof
    work = out_dir / name
    log_path = out_dir / f"{name}.log"
    mode = "prove"
    text = (ROOT / sby_file).read_text()
    section = re.search(r"\[options\](.*?)(?:\n\[|\Z)", text, re.S)
    if section:
        for line in section.group(1).splitlines():
            match = re.match(r"\s*(?:(\w+):)?\s*mode\s+(\w+)", line)
            if match and match.group(1) in (None, task):
                mode = match.group(2)

    environment = dict(os.environ, TMPDIR="/tmp")
    start = time.monotonic()
    with open(log_path, "w") as log:
        process = subprocess.Popen(
            ["sby", "-f", "-d", str(work), sby_file, task], cwd=ROOT, stdout=log,
            stderr=subprocess.STDOUT, env=environment, start_new_session=True)
        try:
            process.wait(timeout=budget)
            timed_out = False
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            timed_out = True
    seconds = time.monotonic() - start

    log_text = log_path.read_text(errors="replace")
    status_file = work / "status"
    status = status_file.read_text().split()[0] if status_file.exists() else "NOSTATUS"
    if timed_out:
        result, detail = "FAIL", f"timed out after {budget} s"
    elif status == "PASS" and process.returncode == 0:
        result, detail = "PASS", proof_kind(log_text, mode)
    else:
        result, detail = "FAIL", f"sby {status}, exit {process.returncode}"
    return name, result, detail, seconds, log_path


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", default=PROOF_LIST)
    parser.add_argument("--out", default="build/formal")
    parser.add_argument("-j", "--jobs", type=int, default=2)
    parser.add_argument("--only", nargs="*", help="run only these proofs")
    args = parser.parse_args()

    proofs = read_list(ROOT / args.list)
    if args.only:
        unknown = set(args.only) - {proof[0] for proof in proofs}
        if unknown:
            sys.exit(f"not in the proof list: {' '.join(sorted(unknown))}")
        proofs = [proof for proof in proofs if proof[0] in args.only]
    if not proofs:
        print(f"no proofs in {args.list}")
        print("0 passed, 1 failed")
        return 1
    out_dir = (ROOT / args.out).resolve()
    out_dir.mkdir(parents=True, exist_ok=True)

    start = time.monotonic()
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        # largest budget first, so that no long proof starts last
        futures = [pool.submit(run_proof, proof, out_dir)
                   for proof in sorted(proofs, key=lambda proof: -proof[3])]
        for future in concurrent.futures.as_completed(futures):
            name, result, detail, seconds, log_path = future.result()
            results[name] = result
            print(f"{name:<32} {result}  {detail:<34} {seconds:6.1f} s", flush=True)
            if result != "PASS":
                print(f"{'':<32} log {log_path.relative_to(ROOT)}", flush=True)

    passed = sum(result == "PASS" for result in results.values())
    failed = len(results) - passed
    print(f"{passed} passed, {failed} failed, {time.monotonic() - start:.0f} s")
    return 0 if failed == 0 and passed == len(proofs) else 1


if __name__ == "__main__":
    sys.exit(main())
