#!/usr/bin/env python3
# =============================================================================
# run_unit.py : build and run the unit testbenches
# =============================================================================
"""Builds every dv/unit/<unit> testbench with Verilator and runs its tests.txt.

A test passes when the simulator exits 0 and prints a line starting with
TEST PASSED. Tests named in dv/unit/<unit>/known_issues.txt still run; their
failures are reported as XFAIL and do not fail the run.
"""
import argparse
import concurrent.futures
import os
import pathlib
import shlex
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wno-lint", "-Wno-style", "-Wno-fatal",
    "--x-assign", "unique", "--x-initial", "unique", "-O2",
]


def read_list(path):
    rows = []
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                rows.append(line)
    return rows


def build(unit, build_root, jobs):
    mdir = build_root / unit
    cmd = ["verilator", *VERILATOR_FLAGS, "-j", str(jobs),
           "--top-module", f"tb_{unit}", "-f", f"dv/unit/{unit}/tb.f",
           "-Mdir", str(mdir)]
    log = build_root / f"{unit}.build.log"
    with open(log, "w") as handle:
        result = subprocess.run(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    return result.returncode == 0, mdir / f"Vtb_{unit}", log


def run_test(unit, binary, name, args, build_root, timeout):
    log = build_root / f"{unit}.{name}.log"
    cmd = [str(binary), "+verilator+rand+reset+2", *args]
    start = time.time()
    try:
        with open(log, "w") as handle:
            result = subprocess.run(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=timeout)
        text = log.read_text(errors="replace")
        passed = result.returncode == 0 and any(
            line.startswith("TEST PASSED") for line in text.splitlines())
        failed = any(line.startswith("TEST FAILED") for line in text.splitlines())
        status = passed and not failed
    except subprocess.TimeoutExpired:
        status = False
    return status, time.time() - start, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.environ.get("CRW_BUILD", str(ROOT / "build")))
    parser.add_argument("--units", nargs="*")
    parser.add_argument("--timeout", type=int, default=600)
    args = parser.parse_args()

    build_root = pathlib.Path(args.build) / "unit"
    build_root.mkdir(parents=True, exist_ok=True)
    units = args.units or sorted(p.name for p in (ROOT / "dv/unit").iterdir()
                                 if (p / "tests.txt").exists())
    cores = os.cpu_count() or 2
    failures = 0

    # Units build side by side, two compiler jobs each
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, cores // 2)) as pool:
        builds = dict(zip(units, pool.map(lambda unit: build(unit, build_root, 2), units)))

    for unit in units:
        ok, binary, log = builds[unit]
        if not ok:
            print(f"FAIL  {unit:8s} build (see {log})")
            failures += 1
            continue
        known = {row.split()[0] for row in read_list(ROOT / f"dv/unit/{unit}/known_issues.txt")}
        tests = [shlex.split(row) for row in read_list(ROOT / f"dv/unit/{unit}/tests.txt")]
        with concurrent.futures.ThreadPoolExecutor(max_workers=cores) as pool:
            futures = {pool.submit(run_test, unit, binary, t[0], t[1:], build_root,
                                   args.timeout): t[0] for t in tests}
            for future in futures:
                name = futures[future]
                status, seconds, log = future.result()
                if status:
                    tag = "XPASS" if name in known else "PASS"
                else:
                    tag = "XFAIL" if name in known else "FAIL"
                    failures += name not in known
                print(f"{tag:5s} {unit:8s} {name:32s} {seconds:6.1f} s")
    print(f"unit tests: {failures} unexpected failure(s)")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
