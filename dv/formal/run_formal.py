#!/usr/bin/env python3
# =============================================================================
# run_formal.py : Run the SymbiYosys proofs and their Verilator simulations
# =============================================================================
"""Each harness in dv/formal is proved by sby for every task of its .sby file,
and the same harness, whose properties are also written as concurrent SVA, is
simulated in Verilator with random stimulus. The slice harness is proved only,
and its long tasks run with --long. Any result other than the expected one fails."""

import argparse
import os
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))

# Harness, its RTL files, the parameter and the values simulated
HARNESSES = {
    "fv_fifo": (["rtl/common/crw_fifo.sv", "rtl/common/crw_ram_flop.sv"], "Depth", [2, 3, 4]),
    "fv_rr_arb": (["rtl/common/crw_rr_arb.sv"], "N", [3, 4, 16]),
    "fv_credit": (["rtl/common/crw_credit.sv", "rtl/common/crw_credit_init.sv"], "Depth",
                  [2, 4, 7]),
    "fv_secded": (["rtl/common/crw_ecc_pkg.sv", "rtl/common/crw_secded_enc.sv",
                   "rtl/common/crw_secded_dec.sv"], "DataWidth", [12, 33, 64]),
    "fv_slice": ([], "Bound", []),
}
SEEDS = [1, 2, 3]
CYCLES = 20000

# Harnesses proved only, without a Verilator run of their own
PROOF_ONLY = ["fv_slice"]

# Tasks that must fail, and the check that must fail them with a trace
EXPECT_FAIL = {
    ("fv_slice", "reach_fill"): "u_reach",
    ("fv_slice", "reach_retry"): "u_reach",
    ("fv_slice", "reach_fwd"): "u_reach",
    ("fv_slice", "reach_backinv"): "u_reach",
    ("fv_slice", "bound_tight"): "u_bound",
}

# Slice tasks that take longer than CI allows, run by make formal-slice
LONG_TASKS = {"fv_slice": ["safety", "reach_fill", "reach_retry", "reach_fwd", "reach_backinv",
                           "bound", "bound_tight"]}

# A proof that runs past this is stopped and fails
PROOF_LIMIT = 3600


def tasks_of(sby):
    tasks, inside = [], False
    with open(sby) as handle:
        for line in handle:
            line = line.strip()
            if line.startswith("["):
                inside = (line == "[tasks]")
            elif inside and line:
                tasks.append(line.split()[0])
    return tasks


def prove(name, task, build):
    # One work folder per task, so that tasks of one file can run side by side
    folder = os.path.join(build, "%s_%s" % (name, task))
    command = ["sby", "-f", "-d", folder, "%s.sby" % name, task]
    start = time.time()
    try:
        result = subprocess.run(command, cwd=HERE, stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, text=True, timeout=PROOF_LIMIT)
        output = result.stdout
    except subprocess.TimeoutExpired:
        return ("prove %s %s" % (name, task), False, "TIMEOUT after %d s" % PROOF_LIMIT)
    seconds = time.time() - start
    done = [line for line in output.splitlines() if "DONE (" in line]
    status = re.search(r"DONE \((\w+)", done[-1]).group(1) if done else "NO RESULT"
    label = "prove %s %s" % (name, task)
    expected = EXPECT_FAIL.get((name, task))
    if expected is None:
        return (label, status == "PASS", "%s in %.0f s" % (status, seconds))
    # Every failed check of the summary, with its step, and the trace it names
    failed = sorted(set(re.findall(r"failed assertion \S*assert_flatten_(\w+?)__assert\S* .*step (\d+)",
                                   output)))
    traces = re.findall(r"summary: counterexample trace: (\S+)", output)
    traced = bool(traces) and all(os.path.isfile(os.path.join(HERE, path)) for path in traces)
    names = sorted(set(check for check, _ in failed))
    passed = (status == "FAIL") and (names == [expected]) and traced
    steps = ", ".join("%s in step %s" % item for item in failed) or "no check"
    return (label, passed, "%s by %s%s in %.0f s" % (status, steps, "" if traced else ", no trace",
                                                    seconds))


def simulate(name, value, build, jobs):
    files, param, _ = HARNESSES[name]
    mdir = os.path.join(build, "sim_%s_%s" % (name, value))
    command = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
               "-Wno-style", "-j", str(jobs), "--top-module", "fv_tb", "-Mdir", mdir,
               "-DFV_TOP=%s" % name, "-DFV_PARAM=%s" % param, "-DFV_VALUE=%s" % value,
               *[os.path.join(ROOT, f) for f in files],
               os.path.join(HERE, "fv_check.v"), os.path.join(HERE, "%s.sv" % name),
               os.path.join(HERE, "fv_tb.sv")]
    build_run = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True)
    label = "simulate %s %s=%s" % (name, param, value)
    if build_run.returncode != 0:
        return (label, False, "BUILD FAILED\n" + build_run.stdout[-2000:])
    for seed in SEEDS:
        run = subprocess.run([os.path.join(mdir, "Vfv_tb"), "+verilator+seed+%d" % seed,
                              "+cycles=%d" % CYCLES], cwd=mdir, stdout=subprocess.PIPE,
                             stderr=subprocess.STDOUT, text=True)
        finished = ("fv_tb: %d cycles" % CYCLES) in run.stdout
        if run.returncode != 0 or not finished or "Assertion failed" in run.stdout:
            return (label, False, "seed %d FAILED\n%s" % (seed, run.stdout[-2000:]))
    return (label, True, "%d seeds of %d cycles" % (len(SEEDS), CYCLES))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "formal"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--only", nargs="*", default=[], metavar="HARNESS")
    parser.add_argument("--tasks", nargs="*", default=[], metavar="TASK",
                        help="run only these tasks of the selected harnesses")
    parser.add_argument("--long", action="store_true",
                        help="run the long slice tasks instead of the CI task")
    args = parser.parse_args()
    build = os.path.abspath(args.build)
    os.makedirs(build, exist_ok=True)

    work = []
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for name, (_, _, values) in HARNESSES.items():
            if args.only and name not in args.only:
                continue
            for task in tasks_of(os.path.join(HERE, "%s.sby" % name)):
                if (task in LONG_TASKS.get(name, [])) != args.long:
                    continue
                if args.tasks and task not in args.tasks:
                    continue
                work.append(pool.submit(prove, name, task, build))
            for value in values:
                if name not in PROOF_ONLY and not args.long and not args.tasks:
                    work.append(pool.submit(simulate, name, value, build, 2))
        results = [item.result() for item in work]

    if not results:
        print("formal: no check selected")
        return 1
    failed = 0
    for label, passed, detail in results:
        print("%-4s %-34s %s" % ("PASS" if passed else "FAIL", label, detail))
        failed += 0 if passed else 1
    print("formal: %d of %d checks passed" % (len(results) - failed, len(results)))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
