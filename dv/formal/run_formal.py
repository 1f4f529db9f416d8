#!/usr/bin/env python3
# Proof runner

import argparse
import os
import re
import signal
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
DONE_LINE = re.compile(r"DONE \((\w+), rc=(\d+)\)")
# Step of smtbmc, frame of abc bmc3 and pdr
STEP_LINE = re.compile(r"(?:Checking \w+ in step (\d+)|engine_\d+: +(\d+) [+:] )")
PRINT_LOCK = threading.Lock()


def say(name, text):
    with PRINT_LOCK:
        print(f"[{time.strftime('%H:%M:%S')}] {name}: {text}", flush=True)


def watch(name, sby, folder, limit, every, results):
    log_path = os.path.join(folder + ".log")
    start = time.monotonic()
    command = ["sby", "-f", "-d", folder, sby]
    env = dict(os.environ, TMPDIR=os.environ.get("TMPDIR", "/tmp"))
    say(name, "started")

    # Run each job in its own process group, so that a time-out ends its engines too
    try:
        log = open(log_path, "w")
        proc = subprocess.Popen(command, cwd=ROOT, stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, text=True, env=env,
                                start_new_session=True)
    except OSError as error:
        say(name, f"could not run ({error})")
        results[name] = ("ERROR", 0.0)
        return

    timer = threading.Timer(limit, lambda: os.killpg(proc.pid, signal.SIGKILL))
    timer.start()
    status = None
    last_step = None
    last_report = start
    for line in proc.stdout:
        log.write(line)
        match = DONE_LINE.search(line)
        if match:
            status = match.group(1)
        step = STEP_LINE.search(line)
        if step:
            last_step = step.group(1) or step.group(2)
        if time.monotonic() - last_report >= every:
            last_report = time.monotonic()
            where = f", at step {last_step}" if last_step else ""
            say(name, f"running {last_report - start:.0f} s{where}")
    proc.wait()
    timer.cancel()
    log.close()
    elapsed = time.monotonic() - start

    # Anything but a pass fails, and a killed job counts as a time-out
    if elapsed >= limit:
        status = "TIMEOUT"
    elif status is None:
        status = "ERROR"
    elif proc.returncode != 0 and status == "PASS":
        status = "ERROR"
    results[name] = (status, elapsed)
    say(name, f"{status} after {elapsed:.0f} s (log {os.path.relpath(log_path, ROOT)})")


def main():
    parser = argparse.ArgumentParser(description="Run the proofs in parallel.")
    parser.add_argument("sby", nargs="+", help="job files")
    parser.add_argument("--build-dir", default="build/formal")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--limit", type=float, default=600.0,
                        help="wall-clock limit of each job in seconds")
    parser.add_argument("--every", type=float, default=60.0,
                        help="seconds between progress lines")
    args = parser.parse_args()

    folder = os.path.abspath(args.build_dir)
    os.makedirs(folder, exist_ok=True)
    start = time.monotonic()
    pending = list(args.sby)
    results = {}
    threads = []

    # Start the jobs in order as slots free up
    while pending or threads:
        threads = [thread for thread in threads if thread.is_alive()]
        while pending and len(threads) < args.jobs:
            sby = pending.pop(0)
            name = os.path.splitext(os.path.basename(sby))[0]
            if not os.path.exists(sby):
                say(name, "could not run (job file missing)")
                results[name] = ("ERROR", 0.0)
                continue
            thread = threading.Thread(target=watch, args=(
                name, os.path.abspath(sby), os.path.join(folder, name), args.limit,
                args.every, results))
            thread.start()
            threads.append(thread)
        time.sleep(1)

    # Print the results and fail on any job that did not pass
    failed = [name for name, (status, _) in results.items() if status != "PASS"]
    print(f"formal: {len(results) - len(failed)} passed, {len(failed)} failed "
          f"in {time.monotonic() - start:.0f} s", flush=True)
    for name in sorted(results):
        status, elapsed = results[name]
        print(f"  {name:12s} {status:8s} {elapsed:6.0f} s")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
