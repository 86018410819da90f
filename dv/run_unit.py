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
import contextlib
import os
import pathlib
import shlex
import sys
import threading
import time

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import run_tests  # noqa: E402  (shared Verilator build)

ROOT = pathlib.Path(__file__).resolve().parent.parent


def read_list(path):
    rows = []
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                rows.append(line)
    return rows


def source_bytes(file_list):
    """Size of the sources a file list names, to start the largest builds first."""
    total = 0
    for line in read_list(ROOT / file_list):
        words = line.split()
        if words[0] == "-f" and len(words) > 1:
            total += source_bytes(words[1])
        elif not words[0].startswith(("+", "-")) and (ROOT / words[0]).exists():
            total += (ROOT / words[0]).stat().st_size
    return total


# The retry testbench's test sequence becomes one coroutine of about 360,000 lines, which gcc
# takes over half an hour to compile at -Os, so its evaluation code is built at -O0. That
# compile still holds about 3.5 GB, so the two retry benches are built one at a time.
UNIT_MAKE_OPTIONS = {"retry": ["OPT_FAST=-O0", "OPT_SLOW=-O0"],
                     "retry_small": ["OPT_FAST=-O0", "OPT_SLOW=-O0"]}
LARGE_BUILD = threading.Lock()


def build(unit, build_root, jobs, coverage):
    mdir = build_root / unit
    log = build_root / f"{unit}.build.log"
    extra = ["-O2"] + (run_tests.LINE_COVERAGE_FLAGS if coverage else [])
    start = time.time()
    with LARGE_BUILD if unit in UNIT_MAKE_OPTIONS else contextlib.nullcontext():
        ok = run_tests.verilate_and_compile(f"tb_{unit}", f"dv/unit/{unit}/tb.f", str(mdir),
                                            str(log), jobs, extra=extra,
                                            make_options=UNIT_MAKE_OPTIONS.get(
                                                unit, run_tests.MAKE_OPTIONS))
    return ok, mdir / f"Vtb_{unit}", log, time.time() - start


def run_test(unit, binary, name, args, build_root, timeout, coverage):
    log = build_root / f"{unit}.{name}.log"
    cmd = [str(binary), "+verilator+rand+reset+2", *args]
    if coverage:
        data = build_root / f"{unit}.{name}.dat"
        data.unlink(missing_ok=True)
        cmd.append(f"+verilator+coverage+file+{data}")
    start = time.time()
    try:
        with open(log, "w") as handle:
            result = run_tests.run_quiet(cmd, handle, timeout)
        text = log.read_text(errors="replace")
        passed = result == 0 and any(
            line.startswith("TEST PASSED") for line in text.splitlines())
        failed = any(line.startswith("TEST FAILED") for line in text.splitlines())
        status = passed and not failed
    except run_tests.TimeOut:
        status = False
    return status, time.time() - start, log


def main():
    cores = os.cpu_count() or 2
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.environ.get("CRW_BUILD", str(ROOT / "build")))
    parser.add_argument("--units", nargs="*")
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--jobs", type=int, default=cores, help="tests run in parallel")
    parser.add_argument("--build-jobs", type=int, default=cores,
                        help="compiler jobs shared by the unit builds")
    parser.add_argument("--coverage", action="store_true",
                        help="build with line coverage and write <unit>.<test>.dat beside each log")
    args = parser.parse_args()

    build_root = pathlib.Path(args.build).resolve() / "unit"
    build_root.mkdir(parents=True, exist_ok=True)
    units = args.units or sorted(p.name for p in (ROOT / "dv/unit").iterdir()
                                 if (p / "tests.txt").exists())
    failures = 0
    start, used = time.time(), run_tests.children_cpu()

    # At most one unit build per compiler job runs at a time, because every sub-make runs one
    # compile of its own outside the make job server. The jobs are split between the builds
    # that run together.
    builders = max(1, min(len(units), args.build_jobs))
    share = max(1, args.build_jobs // builders)
    futures = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=builders) as build_pool, \
            concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as test_pool:
        order = sorted(units, key=lambda unit: -source_bytes(f"dv/unit/{unit}/tb.f"))
        builds = {build_pool.submit(build, unit, build_root, share, args.coverage): unit
                  for unit in order}

        # Each unit starts its tests as soon as its own build is done
        for done in concurrent.futures.as_completed(builds):
            unit = builds[done]
            ok, binary, log, seconds = done.result()
            print(f"{'BUILD' if ok else 'FAIL':5s} {unit:8s} {'build':32s} {seconds:6.1f} s",
                  flush=True)
            if not ok:
                print(f"      see {log}")
                failures += 1
                continue
            tests = [shlex.split(row) for row in read_list(ROOT / f"dv/unit/{unit}/tests.txt")]
            for test in tests:
                futures[(unit, test[0])] = test_pool.submit(run_test, unit, binary, test[0],
                                                            test[1:], build_root, args.timeout,
                                                            args.coverage)

        # The results file tells make coverage which tests ran and which passed
        with open(build_root / "results.txt", "w") as summary:
            for unit in units:
                known = {row.split()[0] for row in
                         read_list(ROOT / f"dv/unit/{unit}/known_issues.txt")}
                for (owner, name), future in futures.items():
                    if owner != unit:
                        continue
                    status, seconds, log = future.result()
                    if status:
                        tag = "XPASS" if name in known else "PASS"
                    else:
                        tag = "XFAIL" if name in known else "FAIL"
                        failures += name not in known
                    data = log.with_suffix(".dat") if args.coverage else "-"
                    summary.write(f"{tag} {unit} {name} {data}\n")
                    print(f"{tag:5s} {unit:8s} {name:32s} {seconds:6.1f} s", flush=True)
    print(f"unit tests: {failures} unexpected failure(s), {time.time() - start:.0f} s wall, "
          f"{run_tests.children_cpu() - used:.0f} s CPU for builds and tests")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
