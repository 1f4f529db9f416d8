#!/usr/bin/env python3
# Netlist checks in the simulator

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
PASS_LINE = re.compile(r"^PASS\b", re.M)
FAIL_LINE = re.compile(r"^(FAIL\b|ERROR\b|%Error|%Fatal|Error|Fatal)", re.M)
MEASURE_LINE = re.compile(r"^MEASURE .*$", re.M)


class Check:
    def __init__(self, name, build, cmd, log):
        self.name = name
        self.build = build
        self.cmd = cmd
        self.log = log
        self.ok = False
        self.reason = "not run"
        self.secs = 0.0
        self.text = ""


def last_line(path):
    try:
        with open(path, errors="replace") as handle:
            lines = [line.strip() for line in handle if line.strip()]
        return lines[-1][:160] if lines else "(no output yet)"
    except OSError:
        return "(no log)"


# Run one check, printing the last line of its log every heartbeat seconds
def run(check, timeout, heartbeat):
    start = time.time()
    os.makedirs(os.path.dirname(check.log), exist_ok=True)
    with open(check.log, "w") as out:
        out.write("$ " + " ".join(shlex.quote(c) for c in check.cmd) + "\n")
        out.flush()
        try:
            proc = subprocess.Popen(check.cmd, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                    start_new_session=True)
        except OSError as error:
            check.reason = f"cannot start the simulator: {error}"
            return
        code = None
        while code is None:
            try:
                code = proc.wait(timeout=heartbeat)
            except subprocess.TimeoutExpired:
                elapsed = time.time() - start
                if elapsed > timeout:
                    os.killpg(proc.pid, signal.SIGKILL)
                    proc.wait()
                    code = "timeout"
                    break
                print(f"  {check.name} {elapsed:5.0f}s: {last_line(check.log)}", flush=True)
    check.secs = time.time() - start
    with open(check.log, errors="replace") as handle:
        check.text = handle.read()
    if code == "timeout":
        check.reason = f"wall-clock time-out after {timeout} s"
    elif code != 0:
        check.reason = f"exit code {code}"
    elif FAIL_LINE.search(check.text):
        check.reason = "failure line in the log"
    elif not PASS_LINE.search(check.text):
        check.reason = "no PASS line"
    else:
        check.ok = True
        check.reason = ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim-cmd", required=True)
    parser.add_argument("--sim-flags", default="")
    parser.add_argument("--netlist-dir", required=True,
                        help="folder with BUILD/rl_llc_BUILD.v from synthesis")
    parser.add_argument("--cells", required=True, help="cell model files, separated by spaces")
    parser.add_argument("--work", default=os.path.join(ROOT, "build", "netlist"))
    parser.add_argument("--builds", default="small,large")
    parser.add_argument("--test", default="smoke_mix")
    parser.add_argument("--seed", default="1")
    parser.add_argument("--checks", default="reset_x,test",
                        help="reset_x (reset from unknown), test (the top-level test) or both")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=10800)
    parser.add_argument("--heartbeat", type=int, default=120)
    args = parser.parse_args()
    sim_cmd = shlex.split(args.sim_cmd)
    sim_flags = shlex.split(args.sim_flags)
    builds = [build for build in args.builds.split(",") if build]
    kinds = [kind for kind in args.checks.split(",") if kind]
    work = os.path.abspath(args.work)

    # Check the inputs before any long run
    cells = args.cells.split()
    problems = []
    if not cells:
        problems.append("no cell model files given")
    problems += [f"missing cell model file {cell}" for cell in cells if not os.path.isfile(cell)]
    for kind in kinds:
        if kind not in ("reset_x", "test"):
            parser.error(f"unknown check {kind}")

    checks = []
    for build in builds:
        netlist = os.path.join(os.path.abspath(args.netlist_dir), build, f"rl_llc_{build}.v")
        if not os.path.isfile(netlist):
            problems.append(f"no netlist {netlist} (run make synth-{build})")
            continue
        defines = ["+define+RL_NETLIST", "+define+RL_TB_DUT=tb_netlist_dut"]
        if build == "small":
            defines.append("+define+RL_SMALL")
        files = ["-f", "dv/netlist/files.f", netlist]
        for cell in cells:
            files += ["-v", cell]
        base = [*sim_cmd, *defines, *files, *sim_flags]
        if "reset_x" in kinds:
            checks.append(Check(f"{build}/reset_x", build,
                                [*base, "--top", "tb_reset_x", "--seed", args.seed],
                                os.path.join(work, f"{build}_reset_x.log")))
        if "test" in kinds:
            checks.append(Check(f"{build}/{args.test}", build,
                                [*base, "--top", "tb_top", "--seed", args.seed,
                                 f"+TEST={args.test}", f"+SEED={args.seed}"],
                                os.path.join(work, f"{build}_{args.test}.log")))
    for problem in problems:
        print(f"FAIL       {problem}", flush=True)

    print(f"{len(checks)} netlist checks, {args.jobs} at a time, logs in {work}", flush=True)
    start = time.time()
    pending = list(checks)
    lock = threading.Lock()

    def worker():
        while True:
            with lock:
                if not pending:
                    return
                check = pending.pop(0)
                print(f"START      {check.name}", flush=True)
            run(check, args.timeout, args.heartbeat)
            state = "PASS" if check.ok else "FAIL"
            note = f" ({check.reason}, see {check.log})" if check.reason else ""
            print(f"{state:10s} {check.name} {check.secs:7.1f}s{note}", flush=True)

    threads = [threading.Thread(target=worker) for _ in range(max(1, args.jobs))]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()

    print()
    print("Measurements")
    for check in checks:
        for line in MEASURE_LINE.findall(check.text):
            print(f"  {check.name}: {line}")
    passed = sum(1 for check in checks if check.ok)
    failed = len(checks) - passed + len(problems)
    print()
    print(f"time: {time.time() - start:.0f}s")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
