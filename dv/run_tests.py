#!/usr/bin/env python3
# Regression runner

import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
PASS_LINE = re.compile(r"^PASS\b", re.M)
FAIL_LINE = re.compile(r"^(FAIL\b|%Error|%Fatal|Error|Fatal)", re.M)
MEASURE_LINE = re.compile(r"^MEASURE .*$", re.M)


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


def read_known(path):
    known = {}
    for row in read_list(path):
        known[row[0]] = " ".join(row[1:])
    return known


def run(cmd, cwd, log, timeout):
    start = time.time()
    with open(log, "w") as out:
        out.write("$ " + " ".join(shlex.quote(c) for c in cmd) + "\n")
        out.flush()
        try:
            proc = subprocess.run(cmd, cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                                  timeout=timeout)
            code = proc.returncode
        except subprocess.TimeoutExpired:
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


def unit_jobs(args):
    jobs = []
    unit_root = os.path.join(ROOT, "dv", "unit")
    for name in sorted(os.listdir(unit_root)) if os.path.isdir(unit_root) else []:
        flist = os.path.join("dv", "unit", name, "files.f")
        if not os.path.exists(os.path.join(ROOT, flist)):
            continue
        top = f"tb_{name}"
        if "sim" in args.simulators:
            jobs.append((f"unit/{name}/sim", "sim", [*args.sim_cmd, "-f", flist, "--top", top,
                                                     *args.sim_flags]))
        if "verilator" in args.simulators:
            jobs.append((f"unit/{name}/verilator", "verilator", (flist, top, [])))
    return jobs


def top_jobs(args):
    jobs = []
    rows = []
    for list_name in ("tests.txt", "protocol.txt"):
        rows += read_list(os.path.join(ROOT, "dv", "tests", list_name))
    for row in rows:
        name, build, seed = row[0], row[1], row[2]
        if args.only and not re.search(args.only, name):
            continue
        if build not in args.builds:
            continue
        defines = ["+define+RL_SMALL"] if build == "small" else []
        plus = [f"+TEST={name}", f"+SEED={seed}"]
        files = ["-f", f"rtl/rl_{build}.f", "-f", "dv/tb/files.f"]
        if "sim" in args.simulators:
            jobs.append((f"top/{build}/{name}/sim", "sim",
                         [*args.sim_cmd, *defines, *files, "--top", "tb_top", "--seed", seed,
                          *args.sim_flags, *plus]))
        if "verilator" in args.top_simulators:
            jobs.append((f"top/{build}/{name}/verilator", "verilator",
                         (files, "tb_top", defines, plus)))
    return jobs


def verilator_build(args, key, files, top, defines):
    mdir = os.path.join(args.build_dir, "verilator", key)
    os.makedirs(mdir, exist_ok=True)
    cmd = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
           "-Wno-style", "--x-initial", "unique", "--x-assign", "unique", "-O2",
           "--top-module", top, "-Mdir", mdir, "-j", "2", *defines]
    for item in files if isinstance(files, list) else ["-f", files]:
        cmd.append(item)
    log = os.path.join(mdir, "build.log")
    code, text, _ = run(cmd, ROOT, log, args.timeout)
    return code, text, os.path.join(mdir, f"V{top}")


def execute(args, job, cache):
    name, kind, cmd = job
    log = os.path.join(args.build_dir, "logs", name.replace("/", "_") + ".log")
    os.makedirs(os.path.dirname(log), exist_ok=True)
    if kind == "sim":
        code, text, secs = run(cmd, ROOT, log, args.timeout)
        return name, *judge(code, text), secs, text
    if len(cmd) == 3:
        flist, top, plus = cmd
        key, files, defines = name.replace("/", "_"), flist, []
    else:
        files, top, defines, plus = cmd
        key, files = "top_" + name.split("/")[1], files
    if key not in cache:
        cache[key] = verilator_build(args, key, files, top, defines)
    bcode, btext, exe = cache[key]
    if bcode != 0:
        return name, False, "Verilator build failed", 0.0, btext
    seed = [p.split("=", 1)[1] for p in plus if p.startswith("+SEED=")]
    extra = [f"+verilator+seed+{seed[0]}"] if seed else []
    code, text, secs = run([exe, "+verilator+rand+reset+2", *extra, *plus], ROOT, log,
                           args.timeout)
    return name, *judge(code, text), secs, text


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim-cmd", required=True)
    parser.add_argument("--sim-flags", default="")
    parser.add_argument("--build-dir", default=os.path.join(ROOT, "build", "test"))
    parser.add_argument("--simulators", default="sim,verilator")
    parser.add_argument("--top-simulators", default="")
    parser.add_argument("--builds", default="large,small")
    parser.add_argument("--only", default="")
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    args = parser.parse_args()
    args.sim_cmd = shlex.split(args.sim_cmd)
    args.sim_flags = shlex.split(args.sim_flags)
    args.simulators = args.simulators.split(",")
    args.top_simulators = args.top_simulators.split(",")
    args.builds = args.builds.split(",")
    args.build_dir = os.path.abspath(args.build_dir)
    known = read_known(os.path.join(ROOT, "dv", "tests", "known_failures.txt"))

    jobs = unit_jobs(args) + top_jobs(args)
    if not jobs:
        print("no tests found")
        print("0 passed, 1 failed")
        return 1

    # Build each Verilator model once before the runs share it
    cache = {}
    verilator_jobs = [j for j in jobs if j[1] == "verilator"]
    other_jobs = [j for j in jobs if j[1] != "verilator"]
    passed = failed = expected = 0
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(execute, args, job, cache) for job in other_jobs]
        for job in verilator_jobs:
            results.append(execute(args, job, cache))
            print_result(results[-1], known)
        for future in concurrent.futures.as_completed(futures):
            results.append(future.result())
            print_result(results[-1], known)

    for name, ok, reason, secs, text in sorted(results):
        base = name.split("/")[-2] if name.startswith("top/") else name
        if ok:
            passed += 1
        elif base in known or name in known:
            expected += 1
        else:
            failed += 1
    print()
    print("Measurements")
    for name, ok, reason, secs, text in sorted(results):
        for line in MEASURE_LINE.findall(text):
            print(f"  {name}: {line}")
    print()
    print(f"known failures (listed in dv/tests/known_failures.txt): {expected}")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


def print_result(result, known):
    name, ok, reason, secs, _ = result
    base = name.split("/")[-2] if name.startswith("top/") else name
    if ok:
        state = "PASS"
    elif base in known or name in known:
        state = "KNOWN-FAIL"
    else:
        state = "FAIL"
    note = f" ({reason})" if reason else ""
    print(f"{state:10s} {name} {secs:6.1f}s{note}", flush=True)


if __name__ == "__main__":
    sys.exit(main())
