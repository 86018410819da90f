#!/usr/bin/env python3
# =============================================================================
# run_tests.py : Build the top-level testbench once and run its tests
# =============================================================================

import argparse
import concurrent.futures
import os
import re
import resource
import subprocess
import sys
import tempfile
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TOP = "tb_crw_hn"

# Options of every Verilator model in dv, the unit testbenches included
VERILATOR_FLAGS = [
    "--cc", "--exe", "--main", "--timing", "--assert", "-Wno-lint", "-Wno-style", "-Wno-fatal",
    "--x-assign", "unique", "--x-initial", "unique",
]

# C++ side of the RAM models, linked into every model that reads dv/models/models.f
MODEL_SOURCES = ["dv/models/crw_ram_fault_dpi.cpp"]


def model_sources(tree):
    return [os.path.join(tree, source) for source in MODEL_SOURCES]

# Compiler options of the generated code. The evaluation code keeps the default -Os, because
# -O1 built the crossbar testbench 18% faster but ran it 20% slower, and the longest tests
# decide the run time. The settle and initial code runs once and gets -O0. -march=native is
# never used, because gcc 12 miscompiles under it on some hosts.
MAKE_OPTIONS = ["OPT_FAST=-Os", "OPT_SLOW=-O0"]


class TimeOut(Exception):
    pass


def config_value(name):
    """Packed value of one configuration of crw_pkg, for the -G option of the slice library."""
    with open(os.path.join(ROOT, "rtl", "pkg", "crw_pkg.sv")) as handle:
        text = handle.read()
    fields = re.findall(r"int unsigned (\w+);",
                        re.search(r"typedef struct packed \{(.*?)\} cfg_t;", text, re.S).group(1))
    body = re.search(r"localparam cfg_t %s = '\{(.*?)\};" % name, text, re.S)
    if not body:
        raise SystemExit("no configuration %s in crw_pkg" % name)
    values = dict(re.findall(r"(\w+)\s*:\s*(\d+)", body.group(1)))
    if sorted(values) != sorted(fields):
        raise SystemExit("configuration %s does not set every field of cfg_t" % name)
    packed = 0
    for field in fields:
        packed = (packed << 32) | int(values[field])
    return "%d'h%x" % (32 * len(fields), packed)


def read_list(path):
    entries = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                fields = line.split()
                entries.append((fields[0], fields[1:]))
    return entries


def read_known(path):
    known = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                line = line.strip()
                if line and not line.startswith("#"):
                    name, _, reason = line.partition(" ")
                    known[name] = reason.strip()
    return known


def job_server():
    """Make flags that hand the caller's make job server to a sub-make, or None."""
    flags = os.environ.get("MAKEFLAGS", "").split(" -- ")[0].split()
    auth = [flag for flag in flags if flag.startswith("--jobserver-auth=fifo:")]
    if not auth:
        return None
    return " ".join([flag for flag in flags if flag.startswith("-j")] + auth)


def make_env(jobs, make):
    """Environment of a sub-make, on the make job server when there is one."""
    server = job_server()
    env = dict(os.environ)
    if server:
        env["MAKEFLAGS"] = server
    else:
        env.pop("MAKEFLAGS", None)
        env.pop("MFLAGS", None)
        make[1:1] = ["-j", str(max(1, jobs))]
    return env


def run_steps(steps, log, env, mode="w"):
    with open(log, mode) as handle:
        for step in steps:
            handle.write(" ".join(step) + "\n")
            handle.flush()
            result = subprocess.run(step, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                    env=env)
            if result.returncode != 0:
                return False
    return True


def verilator_command(top, inputs, mdir, jobs, flags):
    # CRW_OUTPUT_GROUPS=0 keeps one object per generated file, so a compiler cache can reuse
    # the objects of an unchanged design across testbench edits
    groups = int(os.environ.get("CRW_OUTPUT_GROUPS", max(1, jobs)))
    command = ["verilator", *flags, "--top-module", top, *inputs, "-Mdir", mdir,
               "--verilate-jobs", str(max(1, jobs))]
    if groups > 0:
        command += ["--output-groups", str(groups)]
    return command


def verilate_and_compile(top, file_list, mdir, log, jobs, extra=(), make_options=MAKE_OPTIONS):
    """Verilates one model and compiles it."""
    os.makedirs(mdir, exist_ok=True)
    command = verilator_command(top, ["-f", file_list, *model_sources(ROOT)], mdir, jobs,
                                [*VERILATOR_FLAGS, *extra])
    make = ["make", "-C", mdir, "-f", "V%s.mk" % top, *make_options, "V%s" % top]
    env = make_env(jobs, make)
    return run_steps((command, make), log, env)


def run_quiet(command, handle, timeout):
    try:
        return subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                              timeout=timeout).returncode
    except subprocess.TimeoutExpired:
        raise TimeOut()


# Line and branch points of the RTL only, and the cover points of the top-level testbench
LINE_COVERAGE_FLAGS = ["--coverage-line", "dv/coverage/rtl_only.vlt"]
COVERAGE_FLAGS = ["--coverage-user", "+define+CRW_COVERAGE", *LINE_COVERAGE_FLAGS]


# The eight slices share one model of crw_slice, built first as a Verilator library
# (--lib-create) from the RTL and the RAM models alone. Its generated wrapper, named crw_slice
# and placed ahead of the RTL, takes the place of the slice in the top-level build, which links
# the library. This is the scheme of a Verilator hierarchical build, done in two steps here
# because Verilator 5.052 fails there in three ways: it rebuilds a parameterized hierarchy block
# inside the top, it stops with an internal error on a struct type parameter of the block, and
# the block's own run reads every input file and rejects the delays of the testbench package.
SLICE = "crw_slice"
SLICE_LIB_FLAGS = ["--cc", "--timing", "--assert", "-Wno-lint", "-Wno-style", "-Wno-fatal",
                   "--x-assign", "unique", "--x-initial", "unique", "--lib-create", SLICE]
SLICE_LIST = "dv/tb/slice.f"

# The simulation loop writes coverage before the final processes, which delete the slice models
TOP_MAIN = "dv/tb/tb_main.cpp"


def build(file_list, mdir, jobs, extra=(), flat=False, cfg=None, slice_list=SLICE_LIST):
    """Builds the slice library and the top-level model that links it."""
    # Another configuration reaches the testbench through a define and the slice library,
    # whose wrapper takes no parameters, through -G
    slice_extra = list(extra)
    if cfg:
        extra = [*extra, "+define+CRW_TB_CFG=%s" % cfg]
        slice_extra = [*extra, "-GCfg=%s" % config_value(cfg)]
    log = os.path.join(mdir, "build.log")
    if flat:
        ok = verilate_and_compile(TOP, file_list, mdir, log, jobs, extra)
        if not ok:
            print("BUILD FAILED, see %s" % log)
        return ok
    slice_dir = os.path.join(mdir, "slice")
    os.makedirs(slice_dir, exist_ok=True)
    slice_lib = os.path.join(slice_dir, "lib%s.a" % SLICE)
    # Without a job server the two compiles that run side by side split the jobs
    share = max(1, jobs // 2) if job_server() is None else jobs
    slice_make = ["make", "-C", slice_dir, "-f", "V%s.mk" % SLICE, *MAKE_OPTIONS]
    slice_env = make_env(share, slice_make)
    top_flags = [flag for flag in VERILATOR_FLAGS if flag != "--main"]
    top_flags += [*extra, "dv/tb/slice_lib.vlt"]
    top_inputs = [os.path.join(slice_dir, SLICE + ".sv"), "-f", file_list,
                  *model_sources(ROOT), os.path.join(ROOT, TOP_MAIN), slice_lib]
    top_objects = ["make", "-C", mdir, "-f", "V%s.mk" % TOP, *MAKE_OPTIONS, "V%s__ALL.a" % TOP]
    top_env = make_env(max(1, jobs - share) if job_server() is None else jobs, top_objects)
    top_link = ["make", "-C", mdir, "-f", "V%s.mk" % TOP, *MAKE_OPTIONS, "V%s" % TOP]
    make_env(jobs, top_link)

    # The library compiles while the top is verilated and compiled, and the top links last
    ok = run_steps([verilator_command(SLICE, ["-f", slice_list], slice_dir, jobs,
                                      [*SLICE_LIB_FLAGS, *slice_extra])], log, slice_env)
    if ok:
        slice_log = os.path.join(slice_dir, "build.log")
        with concurrent.futures.ThreadPoolExecutor(max_workers=2) as pool:
            library = pool.submit(run_steps, [slice_make], slice_log, slice_env)
            ok = run_steps([verilator_command(TOP, top_inputs, mdir, jobs, top_flags),
                            top_objects], log, top_env, "a")
            ok = library.result() and ok
        with open(slice_log) as source, open(log, "a") as handle:
            handle.write(source.read())
        ok = ok and run_steps([top_link], log, top_env, "a")
    if not ok:
        with open(log) as handle:
            sys.stdout.write(handle.read()[-4000:])
        print("BUILD FAILED, see %s" % log)
        return False
    return True


def children_cpu():
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


def cycles_of(plusargs):
    for arg in plusargs:
        match = re.match(r"\+cycles=(\d+)$", arg)
        if match:
            return int(match.group(1))
    return 0


def run_measured(command, handle, timeout):
    """Runs one simulation and returns its exit code, its CPU seconds and whether it timed out."""
    process = subprocess.Popen(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    expired = threading.Event()

    def expire():
        expired.set()
        process.kill()

    timer = threading.Timer(timeout, expire)
    timer.start()
    try:
        _, status, usage = os.wait4(process.pid, 0)
    finally:
        timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(status)
    return process.returncode, usage.ru_utime + usage.ru_stime, expired.is_set()


def run_one(binary, name, plusargs, log_dir, timeout, coverage=False):
    seed = "1"
    for arg in plusargs:
        match = re.match(r"\+seed=(\d+)$", arg)
        if match:
            seed = match.group(1)
    if not any(arg.startswith("+test=") for arg in plusargs):
        plusargs = ["+test=" + name] + plusargs
    # Line-buffered, so that a run killed at the wall-clock limit keeps its last messages
    command = ["stdbuf", "-oL", "-eL", binary, "+verilator+rand+reset+2",
               "+verilator+seed+" + seed] + plusargs
    if coverage:
        # An old file would stand in for a run that wrote none
        data = os.path.join(log_dir, name + ".dat")
        if os.path.exists(data):
            os.remove(data)
        command.append("+verilator+coverage+file+" + data)
    log = os.path.join(log_dir, name + ".log")
    start = time.time()
    with open(log, "w") as handle:
        code, cpu, timed_out = run_measured(command, handle, timeout)
    reason = "wall-clock time-out after %d s" % timeout if timed_out else ""
    elapsed = time.time() - start
    with open(log, errors="replace") as handle:
        text = handle.read()
    passed = code == 0 and re.search(r"^TEST PASSED", text, re.M) and not re.search(r"^TEST FAILED", text, re.M)
    if not passed and not reason:
        failed = re.search(r"^TEST FAILED.*$", text, re.M)
        reason = failed.group(0) if failed else "exit code %d, no TEST PASSED line" % code
    measures = re.findall(r"MEASURE .*$", text, re.M)
    return name, bool(passed), reason, elapsed, cpu, measures, log


def throughput(measures):
    for measure in measures:
        match = re.search(r"throughput=([0-9.]+)", measure)
        if match:
            return float(match.group(1))
    return None


def main():
    parser = argparse.ArgumentParser(description="Top-level testbench runner")
    parser.add_argument("--build-dir", default=os.environ.get(
        "CRW_TB_BUILD", os.path.join(tempfile.gettempdir(), "crw_hn_tb")))
    parser.add_argument("--jobs", type=int, default=2, help="tests run in parallel")
    parser.add_argument("--build-jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=2400, help="wall-clock limit per test, seconds")
    parser.add_argument("--list", default=os.path.join(ROOT, "dv", "tests", "tests.txt"))
    parser.add_argument("--known", default=os.path.join(ROOT, "dv", "tests", "known_issues.txt"))
    parser.add_argument("--file-list", default="dv/tb/tb.f")
    parser.add_argument("--slice-file-list", default=SLICE_LIST,
                        help="sources of the slice library, as for a unit netlist in every slice")
    parser.add_argument("--no-build", action="store_true")
    parser.add_argument("--flat", action="store_true",
                        help="one model with every slice inlined, as for the self-test")
    parser.add_argument("--extra", default="", help="plusargs added to every test, for diagnosis")
    parser.add_argument("--cfg", default=None, metavar="NAME",
                        help="configuration of crw_pkg to build, CrwCfgFull when not given")
    parser.add_argument("--coverage", action="store_true",
                        help="build with coverage and write <test>.dat beside each log")
    parser.add_argument("--only", nargs="+", default=[], metavar="TEST", help="run only these tests")
    parser.add_argument("tests", nargs="*", help="run only these tests")
    args = parser.parse_args()
    args.tests = args.tests + args.only

    mdir = os.path.abspath(args.build_dir)
    extra = COVERAGE_FLAGS if args.coverage else []
    if not args.no_build:
        start, used = time.time(), children_cpu()
        if not build(args.file_list, mdir, args.build_jobs, extra, args.flat, args.cfg,
                     args.slice_file_list):
            return 1
        print("build: %.0f s wall, %.0f s CPU" % (time.time() - start, children_cpu() - used),
              flush=True)
    start, used = time.time(), children_cpu()
    binary = os.path.join(mdir, "V" + TOP)
    log_dir = os.path.join(mdir, "logs")
    os.makedirs(log_dir, exist_ok=True)

    entries = read_list(args.list)
    # Two entries of one name would write one log and one result line
    names = [entry[0] for entry in entries]
    repeated = sorted(set(name for name in names if names.count(name) > 1))
    if repeated:
        print("test listed more than once in %s: %s" % (args.list, " ".join(repeated)))
        return 1
    if args.tests:
        entries = [entry for entry in entries if entry[0] in args.tests]
        missing = set(args.tests) - set(entry[0] for entry in entries)
        if missing:
            print("no such test: %s" % " ".join(sorted(missing)))
            return 1
    known = read_known(args.known)

    # The longest tests start first so that none of them is left running alone at the end.
    # Results are still reported in list order.
    order = sorted(range(len(entries)), key=lambda index: -cycles_of(entries[index][1]))
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {}
        for index in order:
            name, plusargs = entries[index]
            futures[index] = pool.submit(run_one, binary, name, plusargs + args.extra.split(),
                                         log_dir, args.timeout, args.coverage)
        results = [futures[index].result() for index in range(len(entries))]

    # A test with +ratio_of=<other> +ratio_min=<percent> also needs its
    # throughput to reach that share of the other test's
    by_name = dict((result[0], result) for result in results)
    plus = dict(entries)
    for index, (name, passed, reason, elapsed, cpu, measures, log) in enumerate(results):
        other = [arg[10:] for arg in plus[name] if arg.startswith("+ratio_of=")]
        if not other or not passed:
            continue
        share = [int(arg[11:]) for arg in plus[name] if arg.startswith("+ratio_min=")] or [100]
        mine = throughput(measures)
        theirs = throughput(by_name[other[0]][5]) if other[0] in by_name else None
        if mine is None or theirs is None or theirs <= 0:
            passed, reason = False, "throughput ratio against %s could not be measured" % other[0]
        else:
            ratio = 100.0 * mine / theirs
            measures = measures + ["MEASURE throughput_ratio=%.1f%% of %s (target at least %d%%)" %
                                   (ratio, other[0], share[0])]
            if ratio < share[0]:
                passed, reason = False, "throughput %.1f%% of %s, target at least %d%%" % (ratio, other[0], share[0])
        results[index] = (name, passed, reason, elapsed, cpu, measures, log)

    # The results file tells make coverage which tests ran and which passed
    counts = {"PASS": 0, "FAIL": 0, "XFAIL": 0, "XPASS": 0}
    summary = open(os.path.join(mdir, "results.txt"), "w")
    for name, passed, reason, elapsed, cpu, measures, log in results:
        if name in known:
            status = "XPASS" if passed else "XFAIL"
        else:
            status = "PASS" if passed else "FAIL"
        counts[status] += 1
        summary.write("%s %s %s\n" % (status, name, log[:-4] + ".dat" if args.coverage else "-"))
        line = "%-5s %-32s %7.1f s %7.1f s cpu" % (status, name, elapsed, cpu)
        if not passed:
            line += "  " + reason
        if status == "XFAIL":
            line += "  [known: %s]" % known[name]
        print(line, flush=True)
        for measure in measures:
            print("      " + measure)
        if status == "FAIL":
            print("      log: %s" % log)

    summary.close()
    print("summary: %d passed, %d failed, %d known failures, %d known issues passing, "
          "%.0f CPU seconds" % (counts["PASS"], counts["FAIL"], counts["XFAIL"], counts["XPASS"],
                                sum(result[4] for result in results)))
    print("tests: %.0f s wall, %.0f s CPU" % (time.time() - start, children_cpu() - used))
    return 1 if counts["FAIL"] else 0


if __name__ == "__main__":
    sys.exit(main())
