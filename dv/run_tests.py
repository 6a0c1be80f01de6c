#!/usr/bin/env python3
# ============================================================================
# run_tests.py : run the top-level test list and check each trace
# ============================================================================
"""Run a test list in parallel and check every trace with the reference model.

A test passes when the simulation prints "TEST <name> PASS", exits 0, and the
model check accepts its trace. The simulator command is a template with the
fields {flist}, {top}, {seed}, {defines} and {plusargs}. A failing test named
in the known-failure list is reported with its listed reason and is not
counted as a failure.
"""

import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TB_LIST = os.path.join("dv", "tb.f")
CHECKER = os.path.join("dv", "model", "check_trace.py")
TOP = "tb"
PARAMETERS = ("NUM_CARRIERS", "DPD_ORDER", "DPD_MEMORY", "CAP_DEPTH")
DEFINE_PREFIX = "TB_"

# Large functions are split before the C++ compile, because the compiler's
# time grows faster than the size of a function: the unsplit sequential blocks
# took over 1,000 CPU seconds per build. Every delay of the testbench is
# nonzero, so the scheduler leaves out the #0 support, which costs run time.
VERILATOR_BUILD = [
    "verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--timescale", "1ns/1ps", "--x-assign", "unique", "--x-initial", "unique", "-O2",
    "--output-split-cfuncs", "1000", "--no-sched-zero-delay",
]
VERILATOR_RANDOM_INIT = ["+verilator+rand+reset+2"]
VERILATOR_COVERAGE = ["--coverage-line", "--coverage-user", os.path.join(ROOT, "dv", "coverage.vlt")]
COVERAGE_FILE = "coverage.dat"


# ----------------------------------------------------------------------------
# Test list
# ----------------------------------------------------------------------------
class Test:
    def __init__(self, name, seed, plusargs, parameters, random_init):
        self.name = name
        self.seed = seed
        self.plusargs = plusargs
        self.parameters = parameters
        self.random_init = random_init

    @property
    def test_task(self):
        for plusarg in self.plusargs:
            if plusarg.startswith("+TEST="):
                return plusarg[len("+TEST="):]
        return self.name

    @property
    def build_key(self):
        if not self.parameters:
            return "default"
        return "_".join(f"{key.lower()}{value}" for key, value in sorted(self.parameters.items()))


def read_known(path):
    known = {}
    if not os.path.exists(path):
        return known
    for number, line in enumerate(open(path), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split(None, 1)
        if len(fields) < 2:
            sys.exit(f"{path}:{number}: expected a test name and a reason")
        known[fields[0]] = fields[1]
    return known


def read_list(path):
    tests = []
    for number, line in enumerate(open(path), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split()
        if len(fields) < 2 or not fields[1].isdigit():
            sys.exit(f"{path}:{number}: expected a name and a seed")
        plusargs, parameters, random_init = [], {}, False
        for field in fields[2:]:
            if field == "-":
                continue
            if field == "random_init":
                random_init = True
            elif field.startswith("+"):
                plusargs.append(field)
            elif "=" in field and field.split("=", 1)[0] in PARAMETERS:
                key, value = field.split("=", 1)
                parameters[key] = value
            else:
                sys.exit(f"{path}:{number}: cannot read '{field}'")
        tests.append(Test(fields[0], int(fields[1]), plusargs, parameters, random_init))
    names = [test.name for test in tests]
    duplicates = sorted({name for name in names if names.count(name) > 1})
    if duplicates:
        sys.exit(f"{path}: duplicate test names {', '.join(duplicates)}")
    return tests


# ----------------------------------------------------------------------------
# File list: nested lists flattened, paths made absolute from the root
# ----------------------------------------------------------------------------
def flatten(path, lines):
    for raw in open(os.path.join(ROOT, path)):
        entry = raw.split("//", 1)[0].strip()
        if not entry:
            continue
        if entry.startswith("-f "):
            flatten(entry[3:].strip(), lines)
        elif entry.startswith("+incdir+"):
            lines.append("+incdir+" + os.path.join(ROOT, entry[len("+incdir+"):]))
        elif entry.startswith(("+", "-")):
            lines.append(entry)
        else:
            lines.append(os.path.join(ROOT, entry))
    return lines


def write_flist(folder, tb_list=TB_LIST):
    path = os.path.join(folder, "files.f")
    with open(path, "w") as handle:
        handle.write("\n".join(flatten(tb_list, [])) + "\n")
    return path


# ----------------------------------------------------------------------------
# Running
# ----------------------------------------------------------------------------
def run_logged(command, folder, log_name, timeout):
    started = time.time()
    with open(os.path.join(folder, log_name), "w") as log:
        log.write(" ".join(shlex.quote(part) for part in command) + "\n")
        log.flush()
        try:
            status = subprocess.run(command, cwd=folder, stdout=log, stderr=subprocess.STDOUT,
                                    stdin=subprocess.DEVNULL, timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            status = None
        except OSError as error:
            log.write(f"cannot start: {error}\n")
            status = 127
    return status, time.time() - started


def test_plusargs(test, trace):
    plusargs = [f"+TEST={test.test_task}", f"+SEED={test.seed}", f"+TRACE={trace}"]
    return plusargs + [plusarg for plusarg in test.plusargs if not plusarg.startswith("+TEST=")]


def defines(test, template):
    return [template.format(name=DEFINE_PREFIX + key, value=value)
            for key, value in sorted(test.parameters.items())]


def simulator_command(test, arguments, folder, trace):
    fields = {
        "flist": write_flist(folder, arguments.tb_list),
        "top": TOP,
        "seed": test.seed,
        "defines": " ".join(shlex.quote(item) for item in defines(test, arguments.sim_define)),
        "plusargs": " ".join(shlex.quote(item) for item in test_plusargs(test, trace)),
    }
    command = shlex.split(arguments.sim.format(**fields))
    if test.random_init:
        command += shlex.split(arguments.sim_random_init.format(**fields))
    return command


def verilator_build(key, sample, arguments, build_jobs):
    folder = os.path.join(arguments.out, "build_" + key)
    os.makedirs(folder, exist_ok=True)
    coverage = VERILATOR_COVERAGE if arguments.coverage else []
    command = VERILATOR_BUILD + coverage + shlex.split(arguments.verilator_options) + [
        "-f", write_flist(folder), "--top-module", TOP, "--Mdir", "obj", "-o", "Vtb",
        "--build-jobs", str(build_jobs),
    ] + defines(sample, "+define+{name}={value}")
    status, _ = run_logged(command, folder, "build.log", arguments.timeout)
    binary = os.path.join(folder, "obj", "Vtb")
    return binary if status == 0 and os.path.exists(binary) else None


def verilator_command(test, binary, trace, coverage):
    command = [binary] + test_plusargs(test, trace) + [f"+verilator+seed+{test.seed}"]
    if test.random_init:
        command += VERILATOR_RANDOM_INIT
    if coverage:
        command.append(f"+verilator+coverage+file+{COVERAGE_FILE}")
    return command


def check_trace(trace, folder, timeout):
    checker = os.path.join(ROOT, CHECKER)
    if not os.path.exists(checker):
        return False, "reference model check missing"
    if not os.path.exists(trace):
        return False, "no trace written"
    status, _ = run_logged([sys.executable, checker, trace], folder, "check.log", timeout)
    if status == 0:
        return True, ""
    lines = [line.strip() for line in open(os.path.join(folder, "check.log")) if line.strip()]
    summary = lines[-1] if len(lines) > 1 else "no output"
    if status is None:
        return False, "reference check timed out"
    return False, f"reference check exit {status}: {summary}"


def sim_verdict(test, folder, status):
    log = open(os.path.join(folder, "sim.log"), errors="replace").read()
    task = re.escape(test.test_task)
    if status is None:
        return False, "simulation timed out"
    if not re.search(rf"^tb: test {task} seed", log, re.M):
        return False, "BUILD-ERROR simulator did not start the testbench"
    failed = re.search(rf"^TEST {task} FAIL (.*)$", log, re.M)
    if failed:
        return False, failed.group(1).strip()
    if not re.search(rf"^TEST {task} PASS\s*$", log, re.M):
        return False, f"no result line (exit {status})"
    if status != 0:
        return False, f"simulator exit {status}, an assertion or error was reported"
    return True, ""


def run_one(test, arguments, binary=None):
    folder = os.path.join(arguments.out, test.name)
    os.makedirs(folder, exist_ok=True)
    trace = os.path.join(folder, "trace.txt")
    for stale in (trace, os.path.join(folder, COVERAGE_FILE)):
        if os.path.exists(stale):
            os.remove(stale)
    if arguments.verilator:
        if binary is None:
            return test, False, "BUILD-ERROR Verilator build failed", 0.0
        command = verilator_command(test, binary, trace, arguments.coverage)
    else:
        command = simulator_command(test, arguments, folder, trace)
    status, seconds = run_logged(command, folder, "sim.log", arguments.timeout)
    passed, reason = sim_verdict(test, folder, status)
    checked, check_reason = check_trace(trace, folder, arguments.timeout)
    if passed and not checked:
        passed, reason = False, check_reason
    elif not passed and not checked and "BUILD-ERROR" not in reason:
        reason += f"; {check_reason}"
    return test, passed, reason, seconds


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--list", default=os.path.join("dv", "cases", "tests.txt"))
    parser.add_argument("--out", default=os.path.join("build", "tests"))
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--only", nargs="+", help="run only these test names")
    parser.add_argument("--sim", help="simulator command template")
    parser.add_argument("--tb-list", default=TB_LIST,
                        help="testbench file list, relative to the root")
    parser.add_argument("--sim-random-init", default="",
                        help="extra simulator options for tests marked random_init")
    parser.add_argument("--sim-define", default="+define+{name}={value}",
                        help="template of one macro definition")
    parser.add_argument("--verilator", action="store_true", help="build and run with Verilator")
    parser.add_argument("--verilator-options", default="",
                        help="extra Verilator build options, such as coverage")
    parser.add_argument("--coverage", action="store_true",
                        help="build with line, branch and cover-property coverage of the RTL, "
                             "and write coverage.dat into every test folder")
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per step")
    parser.add_argument("--known", default=os.path.join("dv", "cases", "known_failures.txt"),
                        help="tests that fail for a listed reason")
    arguments = parser.parse_args()
    if not arguments.verilator and not arguments.sim:
        parser.error("give --sim TEMPLATE or --verilator")
    if arguments.coverage and not arguments.verilator:
        parser.error("--coverage needs --verilator")

    os.chdir(ROOT)
    tests = read_list(arguments.list)
    known = read_known(arguments.known)
    if arguments.only:
        unknown = sorted(set(arguments.only) - {test.name for test in tests})
        if unknown:
            sys.exit(f"not in {arguments.list}: {', '.join(unknown)}")
        tests = [test for test in tests if test.name in arguments.only]
    arguments.out = os.path.abspath(arguments.out)
    os.makedirs(arguments.out, exist_ok=True)

    binaries = {}
    # Tests start as soon as their own build is done, ahead of the builds
    # still waiting, so that a run with many parameter builds keeps every job
    # busy and reports early
    builds = {}
    for test in tests:
        builds.setdefault(test.build_key, []).append(test)
    build_jobs = max(1, arguments.jobs // max(1, len(builds)))
    waiting_builds = list(builds) if arguments.verilator else []
    ready = [] if arguments.verilator else list(tests)
    running = {}
    passed = failed = listed = 0
    with concurrent.futures.ThreadPoolExecutor(max(1, arguments.jobs)) as pool:
        while ready or waiting_builds or running:
            while len(running) < max(1, arguments.jobs) and (ready or waiting_builds):
                if ready:
                    test = ready.pop(0)
                    future = pool.submit(run_one, test, arguments, binaries.get(test.build_key))
                else:
                    key = waiting_builds.pop(0)
                    future = pool.submit(verilator_build, key, builds[key][0], arguments,
                                         build_jobs)
                    test = key
                running[future] = test
            done, _ = concurrent.futures.wait(running,
                                              return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                item = running.pop(future)
                if isinstance(item, str):
                    binaries[item] = future.result()
                    if binaries[item] is None:
                        print(f"BUILD-ERROR Verilator build {item}, see "
                              f"{os.path.join(arguments.out, 'build_' + item, 'build.log')}",
                              flush=True)
                    ready.extend(builds[item])
                    continue
                test, ok, reason, seconds = future.result()
                if ok:
                    passed += 1
                    note = " (listed as a known failure, now passes)" if test.name in known else ""
                    print(f"PASS {test.name} ({seconds:.0f} s){note}", flush=True)
                elif test.name in known:
                    listed += 1
                    print(f"KNOWN-FAIL {test.name}: {reason} (listed: {known[test.name]})",
                          flush=True)
                else:
                    failed += 1
                    print(f"FAIL {test.name}: {reason}", flush=True)

    if listed:
        print(f"{listed} known failures, listed in {arguments.known}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not tests or passed + failed + listed == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
