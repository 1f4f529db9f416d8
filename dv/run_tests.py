#!/usr/bin/env python3
# Regression runner

import argparse
import os
import queue
import re
import shlex
import signal
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
PASS_LINE = re.compile(r"^PASS\b", re.M)
FAIL_LINE = re.compile(r"^(FAIL\b|%Error|%Fatal|Error|Fatal)", re.M)
MEASURE_LINE = re.compile(r"^MEASURE .*$", re.M)
SIMULATORS = ("sim", "verilator")
RAM_MODELS = ("behavioral", "macros")
RUN_LIST = "runs.txt"
KNOWN_ROW = re.compile(r"^(\S+)\s+/(.+?)/\s+(.+)$")
FAILURE_WORD = re.compile(r"\b(ERROR|Error|FAIL|FATAL|Fatal)\b")
CLOSING_LINE = re.compile(r"test failed$|Verilog \$stop|FAIL \d+ checks? failed")


def read_list(path):
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                rows.append(line.split())
    return rows


# A row is a key, the expected failure as a pattern between slashes and the reason. The key is
# a test name, optionally narrowed by @build, @simulator and @macros (reg_id@small@verilator).
def read_known(path):
    known = {}
    for number, line in enumerate(open(path) if os.path.exists(path) else [], 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        match = KNOWN_ROW.match(line)
        if not match:
            sys.exit(f"{path}:{number}: a row needs a test, a /pattern/ and a reason")
        key, pattern, reason = match.groups()
        name, *qualifiers = key.split("@")
        known[key] = (name, set(qualifiers), re.compile(pattern), reason)
    return known


# Take a failure as the known one only when the run ended by itself and every failure line but
# the closing ones matches the row's pattern, so that a hang, a crash or another check of the
# same test still fails
def known_reason(known, job):
    if job.reason == "wall-clock time-out" or job.reason.startswith("Verilator build"):
        return None
    lines = [line for line in job.text.splitlines()
             if FAILURE_WORD.search(line) and not CLOSING_LINE.search(line)]
    for name, qualifiers, pattern, reason in known.values():
        if name != job.test or not qualifiers <= {job.build, job.simulator, job.ram_models}:
            continue
        if lines and all(pattern.search(line) for line in lines):
            return reason
    return None


def run(cmd, cwd, log, timeout):
    start = time.time()
    with open(log, "w") as out:
        out.write("$ " + " ".join(shlex.quote(c) for c in cmd) + "\n")
        out.flush()
        # Run in a session of its own, so that a time-out also ends the tools it started
        proc = subprocess.Popen(cmd, cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                                start_new_session=True)
        try:
            code = proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            code = "timeout"
    with open(log, errors="replace") as handle:
        text = handle.read()
    return code, text, time.time() - start


def judge(code, text):
    if code == "timeout":
        return False, "wall-clock time-out"
    if code != 0:
        return False, f"exit code {code}"
    if FAIL_LINE.search(text):
        return False, "failure line in the log"
    if not PASS_LINE.search(text):
        return False, "no PASS line"
    return True, ""


class Job:
    def __init__(self, name, kind, weight=1, test="", build="", simulator="", cmd=None,
                 model=None, ram_models="behavioral"):
        self.name = name
        self.kind = kind
        self.weight = weight
        self.test = test
        self.build = build
        self.simulator = simulator
        self.ram_models = ram_models
        self.cmd = cmd or []
        self.model = model
        self.ok = False
        self.reason = ""
        self.secs = 0.0
        self.text = ""


# Verilator model of one unit testbench or of one build of the top level
class Model:
    def __init__(self, key, files, top, defines, threads):
        self.key = key
        self.files = files
        self.top = top
        self.defines = defines
        self.threads = threads
        self.done = False
        self.ok = False
        self.exe = ""
        self.log = ""


def verilator_seed(seed):
    # Seed 0 would make Verilator pick a random seed of its own
    return seed if seed.isdigit() and int(seed) > 0 else "1"


def unit_jobs(args, models):
    jobs = []
    unit_root = os.path.join(ROOT, "dv", "unit")
    for name in sorted(os.listdir(unit_root)) if os.path.isdir(unit_root) else []:
        flist = os.path.join("dv", "unit", name, "files.f")
        if not os.path.exists(os.path.join(ROOT, flist)):
            continue
        top = f"tb_{name}"
        test = f"unit/{name}"
        if args.only and not re.search(args.only, test):
            continue
        if "sim" in args.simulators:
            jobs.append(Job(f"{test}/sim", "run", test=test, simulator="sim",
                            cmd=[*args.sim_cmd, "-f", flist, "--top", top, *args.sim_flags]))
        if "verilator" in args.simulators:
            key = f"unit_{name}"
            models[key] = Model(key, ["-f", flist], top, [], args.unit_build_jobs)
            jobs.append(Job(f"{test}/verilator", "run", test=test, simulator="verilator",
                            model=models[key], cmd=["+verilator+seed+1"]))
    return jobs


def top_jobs(args, models):
    jobs = []
    rows = []
    for list_name in ("tests.txt", "protocol.txt"):
        rows += read_list(os.path.join(ROOT, "dv", "tests", list_name))
    # A test with several seeds on one build names each run by its seed, so that logs and
    # coverage files stay apart
    if args.seeds:
        rows = seeded_rows(rows, args.seeds)
    pairs = [(row[0], row[1]) for row in rows]
    for ram_models in args.ram_models:
        for row in rows:
            seeded = bool(args.seeds) or pairs.count((row[0], row[1])) > 1
            jobs += top_row_jobs(args, models, row, ram_models, seeded)
    return jobs


# Run every test and build once at each chosen seed in place of the seeds in the lists
def seeded_rows(rows, seeds):
    pairs = []
    for row in rows:
        if (row[0], row[1]) not in pairs:
            pairs.append((row[0], row[1]))
    return [[name, build, seed] for name, build in pairs for seed in seeds]


# The macro models replace the behavioural arrays of every wrapper that synthesis maps to macros.
# Those runs carry the suffix -macros in their build label.
def top_row_jobs(args, models, row, ram_models, seeded=False):
    jobs = []
    name, build, seed = row[0], row[1], row[2]
    run_name = f"{name}/seed{seed}" if seeded else name
    if args.only and not re.search(args.only, name):
        return jobs
    if build not in args.builds:
        return jobs
    defines = ["+define+RL_SMALL"] if build == "small" else []
    files = ["-f", f"rtl/rl_{build}.f", "-f", "dv/tb/files.f"]
    label = build
    if ram_models == "macros":
        defines.append("+define+RL_MACROS")
        files += ["-f", "dv/macros/files.f"]
        label = f"{build}-macros"
    plus = [f"+TEST={name}", f"+SEED={seed}"]
    if "sim" in args.simulators or "sim" in args.top_simulators:
        jobs.append(Job(f"top/{label}/{run_name}/sim", "run", test=name, build=build,
                        simulator="sim", ram_models=ram_models,
                        cmd=[*args.sim_cmd, *defines, *files, "--top", "tb_top", "--seed",
                             seed, *args.sim_flags, *plus]))
    if "verilator" in args.top_simulators:
        key = f"top_{label.replace('-', '_')}"
        if key not in models:
            models[key] = Model(key, files, "tb_top", defines, args.top_build_jobs)
        jobs.append(Job(f"top/{label}/{run_name}/verilator", "run", test=name, build=build,
                        simulator="verilator", model=models[key], ram_models=ram_models,
                        cmd=[f"+verilator+seed+{verilator_seed(seed)}", *plus]))
    return jobs


def verilator_build(args, model):
    mdir = os.path.join(args.build_dir, "verilator", model.key)
    os.makedirs(mdir, exist_ok=True)
    model.log = os.path.join(mdir, "build.log")
    model.exe = os.path.join(mdir, f"V{model.top}")
    if os.path.exists(model.exe):
        os.remove(model.exe)
    coverage = ["--coverage-line", "--coverage-user"] if args.coverage else []
    # Compile at -O1 and the start-up code at -O0, which builds the top level about a third
    # faster than the default -Os and runs the tests no slower
    cmd = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
           "-Wno-style", "--x-initial", "unique", "--x-assign", "unique", "-O2", *coverage,
           "--top-module", model.top, "-Mdir", mdir, "-j", str(model.threads),
           "-MAKEFLAGS", "OPT_FAST=-O1 OPT_SLOW=-O0", *model.defines, *model.files]
    code, text, secs = run(cmd, ROOT, model.log, args.build_timeout)
    model.ok = code == 0 and os.path.exists(model.exe)
    reason = "" if model.ok else ("wall-clock time-out" if code == "timeout"
                                  else f"exit code {code}, see {model.log}")
    return model.ok, reason, secs, text


def execute(args, job):
    if job.kind == "build":
        job.ok, job.reason, job.secs, job.text = verilator_build(args, job.model)
        return
    log = os.path.join(args.build_dir, "logs", job.name.replace("/", "_") + ".log")
    os.makedirs(os.path.dirname(log), exist_ok=True)
    if job.simulator == "verilator":
        if not job.model.ok:
            job.reason = f"Verilator build failed, see {job.model.log}"
            with open(log, "w") as out:
                out.write(job.reason + "\n")
            return
        cmd = [job.model.exe, "+verilator+rand+reset+2", *job.cmd]
        if args.coverage:
            os.makedirs(args.coverage, exist_ok=True)
            cmd.append(f"+verilator+coverage+file+{coverage_file(args, job)}")
    else:
        cmd = job.cmd
    code, job.text, job.secs = run(cmd, ROOT, log, args.timeout)
    job.ok, job.reason = judge(code, job.text)


# Start jobs while their weight fits in the free cores. The Verilator builds go first, top level
# before units, then the Verilator runs of a finished model and the simulator runs.
def schedule(args, jobs, builds, report):
    top_builds = [job for job in builds if job.model.key.startswith("top")]
    unit_builds = [job for job in builds if job not in top_builds]
    pending = (top_builds + unit_builds + [job for job in jobs if job.simulator == "verilator"] +
               [job for job in jobs if job.simulator != "verilator"])
    finished = queue.Queue()
    free = args.jobs
    running = 0

    def worker(job):
        try:
            execute(args, job)
        except Exception as error:  # a crash of the runner is a failed job, never a pass
            job.ok, job.reason = False, f"runner error: {error}"
        finished.put(job)

    while pending or running:
        started = True
        while started:
            started = False
            for job in pending:
                if job.model is not None and job.kind == "run" and not job.model.done:
                    continue
                if job.weight <= free or running == 0:
                    pending.remove(job)
                    free -= job.weight
                    running += 1
                    threading.Thread(target=worker, args=(job,), daemon=True).start()
                    started = True
                    break
        job = finished.get()
        free += job.weight
        running -= 1
        if job.kind == "build":
            job.model.done = True
        report(job)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim-cmd", required=True)
    parser.add_argument("--sim-flags", default="")
    parser.add_argument("--build-dir", default=os.path.join(ROOT, "build", "test"))
    parser.add_argument("--simulators", default="sim,verilator",
                        help="unit testbenches in these, top-level tests in the simulator "
                             "if sim is named (sim, verilator, none)")
    parser.add_argument("--top-simulators", default="",
                        help="top-level tests in these as well (verilator)")
    parser.add_argument("--builds", default="large,small")
    parser.add_argument("--ram-models", default="behavioral",
                        help="RAM models of the top-level tests (behavioral, macros or both)")
    parser.add_argument("--only", default="")
    parser.add_argument("--seeds", default="",
                        help="comma-separated seeds: run each top-level test and build at "
                             "these seeds instead of its listed ones")
    parser.add_argument("--coverage", default="",
                        help="build the Verilator models with line, branch and user coverage "
                             "and write each run's data and the list of runs into this folder")
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--build-timeout", type=int, default=1800)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2,
                        help="cores shared by every build and run")
    parser.add_argument("--top-build-jobs", type=int, default=0,
                        help="make jobs of each top-level Verilator build (default: a share of --jobs)")
    # Verilator makes one unity translation unit of the whole model at one job, which takes the
    # C++ compiler tens of minutes on the tag-pipeline testbench, so use at least two
    parser.add_argument("--unit-build-jobs", type=int, default=2)
    args = parser.parse_args()
    args.sim_cmd = shlex.split(args.sim_cmd)
    args.sim_flags = shlex.split(args.sim_flags)
    args.simulators = [s for s in args.simulators.split(",") if s]
    args.top_simulators = [s for s in args.top_simulators.split(",") if s]
    args.builds = [b for b in args.builds.split(",") if b]
    args.ram_models = [m for m in args.ram_models.split(",") if m]
    args.seeds = [s for s in args.seeds.split(",") if s]
    for seed in args.seeds:
        if not seed.isdigit():
            parser.error(f"seed {seed} is not a whole number")
    args.build_dir = os.path.abspath(args.build_dir)
    args.coverage = os.path.abspath(args.coverage) if args.coverage else ""
    if args.coverage and os.path.isdir(args.coverage):
        # Start from no data, so that a report never counts an earlier run
        for name in os.listdir(args.coverage):
            if name.endswith(".dat") or name == RUN_LIST:
                os.remove(os.path.join(args.coverage, name))
    for name in args.simulators + args.top_simulators:
        if name not in SIMULATORS + ("none",):
            parser.error(f"unknown simulator {name}")
    for name in args.ram_models:
        if name not in RAM_MODELS:
            parser.error(f"unknown RAM models {name}")
    top_builds = (len(args.builds) * len(args.ram_models)
                  if "verilator" in args.top_simulators else 0)
    if args.top_build_jobs <= 0:
        # Leave two cores to the simulator runs and unit builds while the top builds compile
        # and never fewer than two, because one make job compiles the whole model as one file
        args.top_build_jobs = max(2, (args.jobs - 2) // top_builds) if top_builds else 2
    known = read_known(os.path.join(ROOT, "dv", "tests", "known_failures.txt"))

    models = {}
    jobs = unit_jobs(args, models) + top_jobs(args, models)
    if not jobs:
        print("no tests found")
        print("0 passed, 1 failed")
        return 1
    builds = [Job(f"verilator model {model.key}", "build", weight=model.threads, model=model)
              for model in sorted(models.values(), key=lambda m: (not m.key.startswith("top"),
                                                                  m.key))]
    print(f"{len(jobs)} tests, {len(builds)} Verilator builds, {args.jobs} cores "
          f"({args.top_build_jobs} per top-level build)", flush=True)

    start = time.time()
    done_count = [0]
    total = len(jobs) + len(builds)

    def report(job):
        done_count[0] += 1
        elapsed = time.time() - start
        if job.kind == "build":
            state = "BUILT" if job.ok else "BUILD-FAIL"
            note = f" ({job.reason})" if job.reason else ""
            print(f"{state:10s} {job.name} {job.secs:6.1f}s{note} "
                  f"[{done_count[0]}/{total}, {elapsed:.0f}s]", flush=True)
            return
        state = status(job, known)
        note = f" ({job.reason})" if job.reason else ""
        print(f"{state:10s} {job.name} {job.secs:6.1f}s{note}", flush=True)
        if done_count[0] % 20 == 0:
            print(f"progress: {done_count[0]} of {total} jobs done after {elapsed:.0f}s",
                  flush=True)

    schedule(args, jobs, builds, report)

    passed = failed = expected = 0
    for job in jobs:
        state = status(job, known)
        if state == "PASS":
            passed += 1
        elif state == "KNOWN-FAIL":
            expected += 1
        else:
            failed += 1
    print()
    print("Measurements")
    for job in sorted(jobs, key=lambda j: j.name):
        for line in MEASURE_LINE.findall(job.text):
            print(f"  {job.name}: {line}")
    print()
    print(f"known failures (listed in dv/tests/known_failures.txt): {expected}")
    if args.coverage:
        write_run_list(args, jobs, known)
        print(f"coverage data: {args.coverage}")
    print(f"time: {time.time() - start:.0f}s")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


def coverage_file(args, job):
    return os.path.join(args.coverage, job.name.replace("/", "_") + ".dat")


# List every Verilator run with its result and data file once the suite has ended, so that the
# report can tell a finished run from an interrupted one and a narrowed one from the whole suite
def write_run_list(args, jobs, known):
    narrowed = []
    if args.only:
        narrowed.append(f"--only {args.only}")
    if sorted(args.builds) != ["large", "small"]:
        narrowed.append(f"--builds {','.join(args.builds)}")
    if "behavioral" not in args.ram_models:
        narrowed.append(f"--ram-models {','.join(args.ram_models)}")
    if "verilator" not in args.simulators:
        narrowed.append("no unit testbench in Verilator")
    if "verilator" not in args.top_simulators:
        narrowed.append("no top-level test in Verilator")
    os.makedirs(args.coverage, exist_ok=True)
    path = os.path.join(args.coverage, RUN_LIST)
    with open(path + ".new", "w") as out:
        out.write("# Verilator runs of dv/run_tests.py, their results and coverage data\n")
        out.write(f"scope {'narrowed ' + '; '.join(narrowed) if narrowed else 'whole'}\n")
        for job in sorted(jobs, key=lambda j: j.name):
            if job.simulator == "verilator":
                out.write(f"run {status(job, known)} {job.name} "
                          f"{os.path.basename(coverage_file(args, job))}\n")
        out.write("end\n")
    os.replace(path + ".new", path)


def status(job, known):
    if job.ok:
        return "PASS"
    if known_reason(known, job) is not None:
        return "KNOWN-FAIL"
    return "FAIL"


if __name__ == "__main__":
    sys.exit(main())
