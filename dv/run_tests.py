#!/usr/bin/env python3
# ============================================================================
# run_tests.py : run the top-level test list and check each trace
# ============================================================================
"""Run a test list in parallel and check every trace with the reference model.

A test passes when the simulation prints "TEST <name> PASS", exits 0, and the
model check accepts its trace. The simulator command is a template with the
fields {flist}, {top}, {seed}, {defines} and {plusargs}. A test of the
known-failure list that fails is not counted as a failure when its missed
targets are exactly the measures of its line and nothing else failed.

The simulator and Verilator can run the list together from one pool of jobs.
Jobs start longest first, by the CPU seconds of the cost list, and every run
records its own CPU seconds in costs.txt of its output folder.
"""

import argparse
import os
import re
import shlex
import signal
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TB_LIST = os.path.join("dv", "tb.f")
DESIGN_LISTS = (os.path.join("rtl", "vl_top.f"), os.path.join("rtl", "vl_models.f"))
CHECKER = os.path.join("dv", "model", "check_trace.py")
COSTS = os.path.join("dv", "cases", "costs.txt")
TOP = "tb"
PARAMETERS = ("NUM_CARRIERS", "DPD_ORDER", "DPD_MEMORY", "CAP_DEPTH")
DEFINE_PREFIX = "TB_"

# Large functions are split before the C++ compile, because the compiler's
# time grows faster than the size of a function: the unsplit sequential blocks
# took over 1,000 CPU seconds per build. The split code runs as fast at -O1 as
# at the default -Os and compiles sooner. Every delay of the testbench is
# nonzero, so the scheduler leaves out the #0 support, which costs run time.
VERILATOR_BUILD = [
    "verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--timescale", "1ns/1ps", "--x-assign", "unique", "--x-initial", "unique", "-O2",
    "--output-split-cfuncs", "1000", "--no-sched-zero-delay", "-MAKEFLAGS", "OPT_FAST=-O1",
]
VERILATOR_RANDOM_INIT = ["+verilator+rand+reset+2"]
VERILATOR_COVERAGE = ["--coverage-line", "--coverage-user", os.path.join(ROOT, "dv", "coverage.vlt")]
COVERAGE_FILE = "coverage.dat"
POLL_SECONDS = 0.2
# The testbench prints its first 20 errors only, so a run that prints that
# many can hide an error that names no target.
TB_ERROR_LINES = 20
MEASURE = r"[a-z][a-z0-9_]*"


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


def list_lines(path):
    """Numbered lines of a list file, without comments and blank lines."""
    for number, line in enumerate(open(path), 1):
        line = line.split("#", 1)[0].strip()
        if line:
            yield number, line


def read_known(path):
    """Measures and reason of each listed test, by name."""
    known = {}
    if not os.path.exists(path):
        return known
    for number, line in list_lines(path):
        fields = line.split(None, 2)
        if len(fields) < 3 or not re.fullmatch(rf"{MEASURE}(,{MEASURE})*", fields[1]):
            sys.exit(f"{path}:{number}: expected a test name, measures joined by commas "
                     "and a reason")
        if fields[0] in known:
            sys.exit(f"{path}:{number}: {fields[0]} listed twice")
        known[fields[0]] = (frozenset(fields[1].split(",")), fields[2])
    return known


def read_list(path):
    tests = []
    for number, line in list_lines(path):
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


def read_costs(path):
    """CPU seconds by engine and name; a missing file only loses the order."""
    costs = {"sim": {}, "verilator": {}}
    if not os.path.exists(path):
        return costs
    for number, line in list_lines(path):
        fields = line.split()
        if len(fields) != 3:
            sys.exit(f"{path}:{number}: expected a name and two costs")
        for engine, value in zip(("sim", "verilator"), fields[1:]):
            if value != "-":
                costs[engine][fields[0]] = float(value)
    return costs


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


def design_files(lists=DESIGN_LISTS):
    """Source files of the design lists, relative to the root."""
    return [os.path.relpath(entry, ROOT) for path in lists for entry in flatten(path, [])
            if not entry.startswith(("+", "-"))]


def write_flist(folder, tb_list=TB_LIST):
    path = os.path.join(folder, "files.f")
    with open(path, "w") as handle:
        handle.write("\n".join(flatten(tb_list, [])) + "\n")
    return path


# ----------------------------------------------------------------------------
# Running
# ----------------------------------------------------------------------------
def run_logged(command, folder, log_name, timeout):
    """Run one command; return its status (None on a time-out) and CPU seconds.

    The command gets its own process group, so that a time-out also ends the
    compilers and simulators it started.
    """
    with open(os.path.join(folder, log_name), "w") as log:
        log.write(" ".join(shlex.quote(part) for part in command) + "\n")
        log.flush()
        try:
            process = subprocess.Popen(command, cwd=folder, stdout=log, stderr=subprocess.STDOUT,
                                       stdin=subprocess.DEVNULL, start_new_session=True)
        except OSError as error:
            log.write(f"cannot start: {error}\n")
            return 127, 0.0
        deadline = time.monotonic() + timeout
        while True:
            pid, code, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                break
            if time.monotonic() > deadline:
                os.killpg(process.pid, signal.SIGKILL)
                _, code, usage = os.wait4(process.pid, 0)
                process.returncode = os.waitstatus_to_exitcode(code)
                log.write(f"timed out after {timeout} s\n")
                return None, usage.ru_utime + usage.ru_stime
            time.sleep(POLL_SECONDS)
        process.returncode = os.waitstatus_to_exitcode(code)
        return process.returncode, usage.ru_utime + usage.ru_stime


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
    folder = os.path.join(arguments.verilator_out, "build_" + key)
    os.makedirs(folder, exist_ok=True)
    coverage = VERILATOR_COVERAGE if arguments.coverage else []
    command = VERILATOR_BUILD + coverage + shlex.split(arguments.verilator_options) + [
        "-f", write_flist(folder), "--top-module", TOP, "--Mdir", "obj", "-o", "Vtb",
        "--build-jobs", str(build_jobs),
    ] + defines(sample, "+define+{name}={value}")
    status, cpu = run_logged(command, folder, "build.log", arguments.timeout)
    binary = os.path.join(folder, "obj", "Vtb")
    return (binary if status == 0 and os.path.exists(binary) else None), cpu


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
        return False, "reference model check missing", 0.0
    if not os.path.exists(trace):
        return False, "no trace written", 0.0
    status, cpu = run_logged([sys.executable, checker, trace], folder, "check.log", timeout)
    if status == 0:
        return True, "", cpu
    lines = [line.strip() for line in open(os.path.join(folder, "check.log")) if line.strip()]
    summary = lines[-1] if len(lines) > 1 else "no output"
    if status is None:
        return False, "reference check timed out", cpu
    return False, f"reference check exit {status}: {summary}", cpu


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


def missed_targets(test, folder, status):
    """Measures whose missed targets alone failed a run, or None if anything else failed.

    The model check names a missed target of the trace in a MISMATCH line, and
    the testbench names its own in an error line "target NAME missed: ...".
    """
    if status != 0:
        return None
    task = re.escape(test.test_task)
    log = open(os.path.join(folder, "sim.log"), errors="replace").read()
    errors = [error.strip() for error in re.findall(r"^ERROR (.*)$", log, re.M)]
    result = [line.strip() for line in re.findall(rf"^TEST {task} (.*)$", log, re.M)]
    expected = f"FAIL {errors[0]}" if errors else "PASS"
    if result != [expected] or len(errors) >= TB_ERROR_LINES:
        return None
    missed = set()
    for error in errors:
        named = re.match(rf"target ({MEASURE}) missed:", error)
        if not named:
            return None
        missed.add(named.group(1))

    check = os.path.join(folder, "check.log")
    if not os.path.exists(check):
        return None
    log = open(check, errors="replace").read()
    summary = re.search(r"^check_trace: (PASS|FAIL (\d+) mismatches) \(", log, re.M)
    targets = re.findall(rf"^MISMATCH segment \d+ edge \d+: target T \S+ ({MEASURE}) \S+ \S+ "
                         r"missed$", log, re.M)
    if (not summary or len(targets) != int(summary.group(2) or 0)
            or re.search(r"^NOT COVERED ", log, re.M)):
        return None
    return missed | set(targets)


def run_one(engine, test, arguments, binary=None):
    """Run one test in one engine; return (passed, reason, wall s, CPU s, missed targets)."""
    out = arguments.verilator_out if engine == "verilator" else arguments.out
    folder = os.path.join(out, test.name)
    os.makedirs(folder, exist_ok=True)
    trace = os.path.join(folder, "trace.txt")
    for stale in (trace, os.path.join(folder, "check.log"), os.path.join(folder, COVERAGE_FILE)):
        if os.path.exists(stale):
            os.remove(stale)
    if engine == "verilator":
        if binary is None:
            return False, "BUILD-ERROR Verilator build failed", 0.0, 0.0, None
        command = verilator_command(test, binary, trace, arguments.coverage)
    else:
        command = simulator_command(test, arguments, folder, trace)
    started = time.monotonic()
    status, cpu = run_logged(command, folder, "sim.log", arguments.timeout)
    seconds = time.monotonic() - started
    passed, reason = sim_verdict(test, folder, status)
    checked, check_reason, check_cpu = check_trace(trace, folder, arguments.timeout)
    if passed and not checked:
        passed, reason = False, check_reason
    elif not passed and not checked and "BUILD-ERROR" not in reason:
        reason += f"; {check_reason}"
    missed = None if passed else missed_targets(test, folder, status)
    return passed, reason, seconds, cpu + check_cpu, missed


# ----------------------------------------------------------------------------
# Scheduling
# ----------------------------------------------------------------------------
class Job:
    """A build or a test run, with the CPU seconds of the longest chain it starts."""

    def __init__(self, engine, name, cost, test=None, key=None):
        self.engine = engine
        self.name = name
        self.cost = cost
        self.test = test
        self.key = key
        self.chain = cost


def plan_jobs(tests, arguments, costs):
    """Jobs ready at the start, and the test jobs waiting for each build."""
    ready, waiting = [], {}
    for engine in arguments.engines:
        listed = costs[engine]
        default = max((cost for name, cost in listed.items() if not name.startswith("build_")),
                      default=0.0)
        for test in tests:
            job = Job(engine, test.name, listed.get(test.name, default), test=test)
            if engine == "verilator":
                waiting.setdefault(test.build_key, []).append(job)
            else:
                ready.append(job)
    builds = costs["verilator"]
    build_default = max((cost for name, cost in builds.items() if name.startswith("build_")),
                        default=0.0)
    for key, jobs in waiting.items():
        name = "build_" + key
        build = Job("verilator", name, builds.get(name, build_default), key=key)
        build.chain = build.cost + max(job.cost for job in jobs)
        ready.append(build)
    return ready, waiting


def run_jobs(tests, arguments, costs, report):
    """Run every job with at most arguments.jobs CPUs busy, longest chain first.

    A build takes one slot, and also every slot that no other ready job can
    use, as its number of compile jobs.
    """
    ready, waiting = plan_jobs(tests, arguments, costs)
    binaries = {}
    lock = threading.Condition()
    state = {"free": max(1, arguments.jobs), "running": 0}
    threads = []

    def work(job, slots):
        try:
            if job.test is None:
                result = verilator_build(job.key, waiting[job.key][0].test, arguments, slots)
            else:
                result = run_one(job.engine, job.test, arguments,
                                 binaries.get(job.test.build_key))
        except Exception as error:  # a crash of the runner fails the job, never hangs the pool
            result = (None, 0.0) if job.test is None else (False, f"runner error: {error}",
                                                            0.0, 0.0, None)
        with lock:
            if job.test is None:
                binaries[job.key] = result[0]
                ready.extend(waiting[job.key])
            report(job, result)
            state["free"] += slots
            state["running"] -= 1
            lock.notify_all()

    with lock:
        while ready or state["running"]:
            while ready and state["free"] > 0:
                ready.sort(key=lambda item: -item.chain)
                job = ready.pop(0)
                slots = 1
                if job.test is None:
                    slots = max(1, state["free"] - len(ready))
                state["free"] -= slots
                state["running"] += 1
                thread = threading.Thread(target=work, args=(job, slots), daemon=True)
                threads.append(thread)
                thread.start()
            lock.wait()
    for thread in threads:
        thread.join()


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
    parser.add_argument("--verilator-out",
                        help="folder of the Verilator runs, needed when the simulator runs too")
    parser.add_argument("--verilator-options", default="",
                        help="extra Verilator build options, such as coverage")
    parser.add_argument("--coverage", action="store_true",
                        help="build with line, branch and cover-property coverage of the RTL, "
                             "and write coverage.dat into every test folder")
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per step")
    parser.add_argument("--known", default=os.path.join("dv", "cases", "known_failures.txt"),
                        help="tests that fail for a listed reason")
    parser.add_argument("--costs", default=COSTS, help="CPU seconds of each test, for the order")
    parser.add_argument("--builds", action="store_true",
                        help="print the distinct parameter sets of the list, one a line as "
                             "NAME=value words joined by commas or default, and exit")
    arguments = parser.parse_args()
    if arguments.builds:
        os.chdir(ROOT)
        builds = {",".join(f"{key}={value}" for key, value in sorted(test.parameters.items()))
                  for test in read_list(arguments.list)}
        print("\n".join(sorted(build or "default" for build in builds)))
        return
    if not arguments.verilator and not arguments.sim:
        parser.error("give --sim TEMPLATE, --verilator or both")
    if arguments.coverage and not arguments.verilator:
        parser.error("--coverage needs --verilator")
    if arguments.sim and arguments.verilator and not arguments.verilator_out:
        parser.error("--sim with --verilator needs --verilator-out")

    os.chdir(ROOT)
    tests = read_list(arguments.list)
    known = read_known(arguments.known)
    costs = read_costs(arguments.costs)
    if arguments.only:
        unknown = sorted(set(arguments.only) - {test.name for test in tests})
        if unknown:
            sys.exit(f"not in {arguments.list}: {', '.join(unknown)}")
        tests = [test for test in tests if test.name in arguments.only]
    arguments.engines = (["sim"] if arguments.sim else []) + \
                        (["verilator"] if arguments.verilator else [])
    arguments.out = os.path.abspath(arguments.out)
    arguments.verilator_out = os.path.abspath(arguments.verilator_out or arguments.out)
    folders = {"sim": arguments.out, "verilator": arguments.verilator_out}
    for engine in arguments.engines:
        os.makedirs(folders[engine], exist_ok=True)

    both = len(arguments.engines) > 1
    counts = {engine: {"passed": 0, "failed": 0, "listed": 0} for engine in arguments.engines}
    spent = {engine: [] for engine in arguments.engines}

    def report(job, result):
        tag = f"{job.engine}, " if both else ""
        if job.test is None:
            binary, cpu = result
            spent[job.engine].append((job.name, cpu))
            if binary is None:
                folder = os.path.join(folders[job.engine], job.name)
                print(f"BUILD-ERROR Verilator build {job.key}, see "
                      f"{os.path.join(folder, 'build.log')}", flush=True)
            else:
                print(f"BUILT {job.key} ({cpu:.0f} cpu s)", flush=True)
            return
        passed, reason, seconds, cpu, missed = result
        spent[job.engine].append((job.name, cpu))
        name = job.test.name
        count = counts[job.engine]
        measures, listed = known.get(name, (None, ""))
        if passed:
            count["passed"] += 1
            note = " (listed as a known failure, now passes)" if name in known else ""
            print(f"PASS {name} ({tag}{seconds:.0f} s, {cpu:.0f} cpu s){note}", flush=True)
        elif name in known and missed == measures:
            count["listed"] += 1
            print(f"KNOWN-FAIL {name}: missed {', '.join(sorted(missed))} ({tag}listed: {listed})",
                  flush=True)
        else:
            count["failed"] += 1
            note = f" (listed for {', '.join(sorted(measures))} only)" if name in known else ""
            print(f"FAIL {name}: {tag}{reason}{note}", flush=True)

    started = time.monotonic()
    run_jobs(tests, arguments, costs, report)

    status = 0
    for engine in arguments.engines:
        with open(os.path.join(folders[engine], "costs.txt"), "w") as handle:
            for name, cpu in sorted(spent[engine], key=lambda item: -item[1]):
                handle.write(f"{name} {cpu:.0f}\n")
        count = counts[engine]
        prefix = ("simulator: " if engine == "sim" else "verilator: ") if both else ""
        if count["listed"]:
            print(f"{prefix}{count['listed']} known failures, listed in {arguments.known}")
        print(f"{prefix}{sum(cpu for _, cpu in spent[engine]):.0f} cpu s")
        print(f"{prefix}{count['passed']} passed, {count['failed']} failed")
        if count["failed"] or not tests or sum(count.values()) == 0:
            status = 1
    print(f"run time {time.monotonic() - started:.0f} s on {arguments.jobs} jobs")
    return status


if __name__ == "__main__":
    sys.exit(main())
