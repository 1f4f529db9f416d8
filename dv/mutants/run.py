#!/usr/bin/env python3
# Mutant runner

import argparse
import concurrent.futures
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
RETIRED = ("no-build", "line-gone")
RESULT = re.compile(r"^(PASS|FAIL|KNOWN-FAIL)\s+(\S+)\s+[\d.]+s(?: \((.*)\))?$", re.M)


def read_names(path):
    if not os.path.exists(path):
        sys.exit(f"run: {path} is missing")
    with open(path) as handle:
        return [line.split("#", 1)[0].strip() for line in handle if line.split("#", 1)[0].strip()]


def read_table(path):
    with open(path) as handle:
        columns = handle.readline().rstrip("\n").split("\t")
        return columns, [dict(zip(columns, line.rstrip("\n").split("\t"))) for line in handle if line.strip()]


def make_variable(name):
    rule = f"print:\n\t@echo $({name})\n"
    result = subprocess.run(["make", "-s", "-f", "tools/tools.mk", "-f", "-", "print"], cwd=ROOT,
                            input=rule, capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit(f"run: cannot read {name} from tools/tools.mk: {result.stderr.strip()}")
    return result.stdout.strip()


# Copy rtl/ and dv/ without the other unit tests' file lists, so that the runner skips them
def copy_tree(source, target, test):
    shutil.rmtree(target, ignore_errors=True)
    os.makedirs(target)
    shutil.copytree(os.path.join(source, "rtl"), os.path.join(target, "rtl"))
    keep = os.path.join(source, "dv", *test.split("/")[:2]) if test.startswith("unit/") else None

    def skip(folder, names):
        if os.path.dirname(folder) == os.path.join(source, "dv", "unit") and folder != keep:
            return ["files.f"]
        return ["mutants"] if folder == os.path.join(source, "dv") else []

    shutil.copytree(os.path.join(source, "dv"), os.path.join(target, "dv"), ignore=skip)


def sources(test):
    if test.startswith("proof/"):
        test = "top/large"
    if test.startswith("unit/"):
        name = test.split("/")[1]
        return ["--top", f"tb_{name}", "-f", f"dv/unit/{name}/files.f"]
    build = test.split("/")[1]
    defines = ["-D", "RL_SMALL"] if build == "small" else []
    return ["--top", "tb_top", *defines, "-f", f"rtl/rl_{build}.f", "-f", "dv/tb/files.f"]


# Elaborate with slang, which judges whether a mutant builds
def builds(folder, test):
    result = subprocess.run(["slang", "-q", *sources(test)], cwd=folder, capture_output=True, text=True)
    with open(os.path.join(folder, "build.log"), "w") as log:
        log.write(result.stdout + result.stderr)
    return result.returncode == 0


def run_test(folder, test, args):
    parts = test.split("/")
    command = [sys.executable, "dv/run_tests.py", "--sim-cmd", args.sim_cmd, "--sim-flags", args.sim_flags,
               "--simulators", args.simulators, "--timeout", str(args.timeout), "--jobs", "1",
               "--build-dir", os.path.join(folder, "run")]
    if parts[0] == "unit":
        command += ["--builds", ""]
    else:
        top = "verilator" if "verilator" in args.simulators else ""
        command += ["--builds", parts[1], "--only", f"^{parts[2]}$", "--top-simulators", top]
    result = subprocess.run(command, cwd=folder, capture_output=True, text=True)
    with open(os.path.join(folder, "test.log"), "w") as log:
        log.write(result.stdout + result.stderr)
    jobs = [(state, reason or "") for state, name, reason in RESULT.findall(result.stdout)
            if name.startswith(test + "/")]
    if not jobs:
        return "error", "the runner reported no result for the test"
    if all(state == "PASS" for state, _ in jobs):
        return "pass", ""
    if all(state == "PASS" or reason == "wall-clock time-out" for state, reason in jobs):
        return "timeout", "wall-clock time-out"
    return "fail", "; ".join(reason for state, reason in jobs if state != "PASS")


def baseline(test, args, cache):
    if test.startswith("proof/"):
        folder = os.path.join(HERE, "proofs", test.split("/")[1])
        return "" if os.path.isfile(os.path.join(folder, "proof.cfg")) else f"{folder}/proof.cfg is missing"
    if test not in cache:
        folder = os.path.join(args.work, "base", test.replace("/", "_"))
        copy_tree(args.source, folder, test)
        if not builds(folder, test):
            cache[test] = f"the unchanged design does not elaborate, see {folder}/build.log"
        else:
            verdict, reason = run_test(folder, test, args)
            cache[test] = "" if verdict == "pass" else f"unchanged design: {verdict} {reason}".strip()
        print(f"baseline {test}: {cache[test] or 'passes'}", flush=True)
    return cache[test]


# Prove the changed file equal to the original with the equivalence command and the row's
# settings; the modules of the original get the prefix gold_ and those of the copy gate_
def run_proof(folder, row, args):
    work = os.path.join(folder, "proof")
    shutil.copytree(os.path.join(HERE, "proofs", row["test"].split("/")[1]), work)
    # Offer the unchanged sources beside it, of which proof.cfg lists the packages and submodules
    for name in os.listdir(os.path.join(args.source, "rtl")):
        if name.endswith(".sv") and name != os.path.basename(row["file"]):
            shutil.copy(os.path.join(args.source, "rtl", name), work)
    for prefix, tree in (("gold", args.source), ("gate", folder)):
        with open(os.path.join(tree, row["file"])) as handle:
            text = re.sub(r"^module\s+(\w+)", rf"module {prefix}_\1", handle.read(), flags=re.M)
        with open(os.path.join(work, f"{prefix}.sv"), "w") as handle:
            handle.write(text)
    # End the solvers too on a time-out, by running the proof in a session of its own
    env = dict(os.environ, EQUIV_LIBS=args.equiv_libs, PROOF_WALL=str(args.proof_timeout))
    proc = subprocess.Popen([*shlex.split(args.equiv_cmd), work], cwd=ROOT, env=env,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                            start_new_session=True)
    try:
        # Give the checker a minute past its own budget to write its verdict
        output, _ = proc.communicate(timeout=args.proof_timeout + 60)
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        proc.communicate()
        return "timeout", "the proof hit the wall-clock limit"
    with open(os.path.join(folder, "proof.log"), "w") as log:
        log.write(output)
    if proc.returncode == 0:
        return "equivalent", "proved"
    return "unproved", f"the proof did not pass, see {folder}/proof.log"


def run_row(row, args, cache):
    problem = baseline(row["test"], args, cache)
    if problem:
        return "baseline-fail", problem
    folder = os.path.join(args.work, row["id"])
    copy_tree(args.source, folder, row["test"])

    # Find the line, by number or else by its exact text
    path = os.path.join(folder, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    note = ""
    if not (0 <= index < len(lines) and lines[index] == row["old"]):
        found = [i for i, line in enumerate(lines) if line == row["old"]]
        if len(found) != 1:
            return "line-gone", f"{len(found)} copies of the line in {row['file']}"
        index, note = found[0], f"line moved to {found[0] + 1}; "
    lines[index] = row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))

    if not builds(folder, row["test"]):
        return "no-build", note + f"see {folder}/build.log"
    if row["test"].startswith("proof/"):
        status, reason = run_proof(folder, row, args)
        return status, note + reason
    verdict, reason = run_test(folder, row["test"], args)
    status = {"pass": "survived", "fail": "killed"}.get(verdict, verdict)
    return status, note + reason


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=os.path.join(HERE, "mutants.tsv"))
    parser.add_argument("--rows", default="", help="comma-separated ids, or 'all'; the CI set by default")
    parser.add_argument("--sim-cmd", default=None)
    parser.add_argument("--sim-flags", default=None)
    parser.add_argument("--simulators", default="sim")
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--work", default=os.path.join(ROOT, "build", "mut"))
    parser.add_argument("--record", action="store_true", help="write each status into the table")
    parser.add_argument("--jobs", type=int, default=2, help="rows run at once")
    parser.add_argument("--proof-timeout", type=int, default=1200)
    args = parser.parse_args()
    args.sim_cmd = args.sim_cmd if args.sim_cmd is not None else make_variable("SIM_CMD")
    args.sim_flags = args.sim_flags if args.sim_flags is not None else make_variable("SIM_FLAGS")
    args.work = os.path.abspath(args.work)
    if not args.sim_cmd or not shutil.which(shlex.split(args.sim_cmd)[0]) or not shutil.which("slang"):
        sys.exit("run: the simulator or slang is not on PATH")

    # Pick the rows
    columns, rows = read_table(args.table)
    ci_units = set(read_names(os.path.join(HERE, "ci.txt")))
    waivers = {}
    for line in read_names(os.path.join(HERE, "waivers.txt")):
        ident, _, reason = line.partition(" ")
        if not reason.strip():
            sys.exit(f"run: waiver {ident} has no reason")
        waivers[ident] = reason.strip()
    if len(waivers) > 2:
        sys.exit(f"run: {len(waivers)} waivers, at most two are allowed")
    if args.rows == "all":
        chosen = rows
    elif args.rows:
        wanted = args.rows.split(",")
        chosen = [row for row in rows if row["id"] in wanted]
        if len(chosen) != len(wanted):
            sys.exit("run: unknown row id in --rows")
    else:
        chosen = [row for row in rows if row["unit"] in ci_units]
    if not chosen:
        sys.exit("run: no rows to run")
    if any(row["test"].startswith("proof/") for row in chosen):
        args.equiv_cmd = make_variable("EQUIV_CMD")
        args.equiv_libs = make_variable("EQUIV_LIBS")
        program = shlex.split(args.equiv_cmd)[0] if args.equiv_cmd else ""
        if not program or not (shutil.which(program) or os.path.isfile(os.path.join(ROOT, program))):
            sys.exit("run: the equivalence command is not set or not found, so the proof rows cannot run")
    print(f"run: {len(chosen)} rows, CI units {', '.join(sorted(ci_units))}", flush=True)

    # Take one snapshot of the sources, so that every copy starts from the same tree
    args.source = os.path.join(args.work, "source")
    shutil.rmtree(args.source, ignore_errors=True)
    for folder in ("rtl", "dv"):
        shutil.copytree(os.path.join(ROOT, folder), os.path.join(args.source, folder))

    # Run each test once unchanged, then apply each fault to a copy and run its test
    cache, results = {}, {}
    live = [row for row in chosen if row["status"] not in RETIRED]
    for row in chosen:
        if row["status"] in RETIRED:
            results[row["id"]] = (row["status"], "retired before this run", 0.0)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        list(pool.map(lambda test: baseline(test, args, cache),
                      sorted({row["test"] for row in live})))

        def one(row):
            start = time.time()
            status, reason = run_row(row, args, cache)
            return row, status, reason, time.time() - start

        futures = [pool.submit(one, row) for row in live]
        for count, future in enumerate(concurrent.futures.as_completed(futures), 1):
            row, status, reason, secs = future.result()
            results[row["id"]] = (status, reason, secs)
            print(f"[{count}/{len(live)}] {row['id']} {row['unit']} {row['operator']} {row['test']}: "
                  f"{status} {reason} ({secs:.0f}s)", flush=True)

    # Summarize and judge the CI rows
    failed = []
    print(f"\n{'id':4} {'unit':12} {'class':7} {'operator':16} {'test':28} {'ci':3} result")
    with open(os.path.join(args.work, "results.tsv"), "w") as out:
        out.write("id\tunit\tclass\toperator\ttest\tci\tresult\treason\n")
        for row in chosen:
            status, reason, _ = results[row["id"]]
            in_ci = row["unit"] in ci_units
            shown = "waived" if status == "survived" and row["id"] in waivers else status
            print(f"{row['id']:4} {row['unit']:12} {row['class']:7} {row['operator']:16} {row['test']:28} "
                  f"{'yes' if in_ci else 'no':3} {shown}")
            out.write("\t".join([row["id"], row["unit"], row["class"], row["operator"], row["test"],
                                 "yes" if in_ci else "no", shown, reason]) + "\n")
            if in_ci and shown not in ("killed", "waived", "equivalent") and reason != "retired before this run":
                failed.append(row["id"])
    if args.record:
        for row in rows:
            if row["id"] in results:
                row["status"] = results[row["id"]][0]
        with open(args.table, "w") as handle:
            handle.write("\t".join(columns) + "\n")
            handle.writelines("\t".join(row[c] for c in columns) + "\n" for row in rows)
    print(f"\nresults in {os.path.join(args.work, 'results.tsv')}")
    if failed:
        print(f"FAIL: CI rows not killed: {', '.join(failed)}")
        return 1
    print("PASS: every CI row was killed or waived")
    return 0


if __name__ == "__main__":
    sys.exit(main())
