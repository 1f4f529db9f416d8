#!/usr/bin/env python3
"""Unit layout runner"""

import argparse
import math
import os
import re
import shlex
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
CONFIG = os.path.join(ROOT, "syn", "config.mk")
CHECK_SCRIPT = os.path.join(ROOT, "syn", "pnr_check.tcl")
SLACK_KEYS = ["setup_WC", "hold_WC", "setup_BC", "hold_BC",
              "recovery_WC", "removal_WC", "recovery_BC", "removal_BC"]
CHECK_KEYS = ["cells", "macros", "area", "signal_nets", "unrouted_nets", "drc",
              "reset_pins"] + SLACK_KEYS
RESULT_KEYS = ["synth_cells", "equivalence", "minutes"]
CONFIGS = {"small": "rl_pkg::RlCfgSmall", "large": "rl_pkg::RlCfgLarge"}


def say(text):
    print(f"pnr: {text}", flush=True)


def read_units(path):
    units = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].split()
            if not line:
                continue
            if not 2 <= len(line) <= 4 or line[1] not in CONFIGS:
                sys.exit(f"pnr: {path}:{number}: expected 'unit build [utilization [configuration]]', "
                         f"got {' '.join(line)}")
            if len(line) >= 3 and not line[2].isdigit():
                sys.exit(f"pnr: {path}:{number}: utilization '{line[2]}' is not a percentage")
            if len(line) == 4 and not re.fullmatch(r"RlCfg\w+", line[3]):
                sys.exit(f"pnr: {path}:{number}: '{line[3]}' is not an rl_pkg configuration")
            config = f"rl_pkg::{line[3]}" if len(line) == 4 else CONFIGS[line[1]]
            units.append((line[0], line[1], line[2] if len(line) >= 3 else "", config))
    return units


def run(command, log, env=None):
    with open(log, "w") as handle:
        handle.write(" ".join(shlex.quote(word) for word in command) + "\n")
        handle.flush()
        status = subprocess.call(command, stdout=handle, stderr=subprocess.STDOUT,
                                 cwd=ROOT, env=env)
    return status


def tail(log, lines=15):
    with open(log, errors="replace") as handle:
        for line in handle.readlines()[-lines:]:
            print("    " + line.rstrip())


def lay_out(unit, build, utilization, config, args):
    work = os.path.join(args.work, build, unit)
    os.makedirs(work, exist_ok=True)
    synth_dir = os.path.join(work, "synth")
    stages = os.path.join(synth_dir, "stages")
    file_list = os.path.join("rtl", f"rl_{build}.f")
    row = {"unit": unit, "build": build, "failed": []}

    # Drop the reports of an earlier run, so that none of them is read as this run's
    report = os.path.join(work, "flow", "reports", "asap7", unit, build, "rl_check.rpt")
    for stale in [report, os.path.join(work, "result.txt")]:
        if os.path.exists(stale):
            os.remove(stale)

    # Synthesize the unit alone with its configuration
    say(f"{unit} ({build}): synthesizing with {config}")
    env = dict(os.environ, SYNTH_PARAMETERS=f"Cfg={config}", SYNTH_STAGES=stages)
    netlist = os.path.join(synth_dir, f"{unit}.v")
    if os.path.exists(netlist):
        os.remove(netlist)
    log = os.path.join(work, "synth.log")
    status = run(shlex.split(args.synth_cmd) + [unit, file_list, synth_dir], log, env)
    if status != 0 or not os.path.isfile(netlist):
        tail(log)
        row["failed"].append("synthesis")
        return row

    # Take the synthesized cell count from the run's own summary
    with open(os.path.join(synth_dir, "macros.rpt")) as handle:
        counts = dict(line.split()[:2] for line in handle if len(line.split()) >= 2)
    row["synth_cells"] = counts.get("cells", "-")

    # Pass the macros that the RAM wrappers picked to the flow
    with open(netlist) as handle:
        macros = sorted(set(re.findall(r"^\s*(fake\w+)\s", handle.read(), re.M)))
    say(f"{unit} ({build}): macros {' '.join(macros) or 'none'}")

    # Place and route under the stock flow
    flow = shlex.split(args.flow_cmd) + [
        f"DESIGN_CONFIG={CONFIG}", f"WORK_HOME={os.path.abspath(work)}/flow",
        f"RL_BUILD={build}", f"RL_UNIT={unit}", f"RL_SYNTH={os.path.abspath(synth_dir)}",
        f"RL_MACROS={' '.join(macros)}", f"RL_UTILIZATION={utilization}", f"NUM_CORES={args.cores}"]
    say(f"{unit} ({build}): placing and routing")
    log = os.path.join(work, "flow.log")
    if run(flow + ["finish"], log) != 0:
        tail(log)
        row["failed"].append("layout")
        return row

    # Check routing, DRC and slack at both corners
    say(f"{unit} ({build}): checking the routed layout")
    log = os.path.join(work, "check.log")
    if run(flow + [f"RUN_SCRIPT={CHECK_SCRIPT}", "RUN_LOG_NAME_STEM=rl_check", "run"], log) != 0:
        tail(log)
        row["failed"].append("check")

    row["equivalence"] = prove(unit, build, config, work, args)
    return row


def prove(unit, build, config, work, args):
    """Prove the routed netlist equal to the unit's RTL"""
    say(f"{unit} ({build}): proving the routed netlist")
    routed = os.path.join(work, "flow", "results", "asap7", unit, build, "6_final.v")
    log = os.path.join(work, "equiv.log")
    equiv = shlex.split(args.equiv_cmd) + [unit, os.path.join("rtl", f"rl_{build}.f"), routed,
                                          os.path.join(work, "synth", "stages"),
                                          os.path.join(work, "equiv"), f"Cfg={config}"]
    if run(equiv, log) == 0:
        return "proved"
    tail(log, 5)
    return "not_proved"


def read_figures(path, keys):
    """Read 'name value' lines; return the figures and the problems found"""
    figures = {}
    problems = []
    if not os.path.isfile(path):
        return figures, [f"no {os.path.relpath(path, ROOT)}"]
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if not words:
                continue
            if len(words) != 2 or words[0] not in keys or words[0] in figures:
                problems.append(f"unparsed line {number} of {os.path.basename(path)}: {line.strip()}")
                continue
            figures[words[0]] = words[1]
    problems += [f"no {key} in {os.path.basename(path)}" for key in keys if key not in figures]
    return figures, problems


def judge(unit, build, work):
    """Read a unit's reports and list every missing figure, unparsed line and violation"""
    report = os.path.join(work, "flow", "reports", "asap7", unit, build, "rl_check.rpt")
    figures, problems = read_figures(report, CHECK_KEYS)
    results, result_problems = read_figures(os.path.join(work, "result.txt"), RESULT_KEYS)
    figures.update(results)
    problems += result_problems

    # Counts are whole numbers, and only zero passes for the faults
    for key in ["cells", "macros", "signal_nets", "unrouted_nets", "drc", "reset_pins"]:
        if key not in figures:
            continue
        if not figures[key].isdigit():
            problems.append(f"{key} '{figures[key]}' is not a count")
        elif key in ["unrouted_nets", "drc"] and int(figures[key]) > 0:
            problems.append(f"{figures[key]} {key.replace('_', ' ')}")

    # Area and slack are numbers, and no slack may be negative
    for key in ["area"] + SLACK_KEYS:
        if key not in figures:
            continue
        try:
            value = float(figures[key])
        except ValueError:
            value = math.nan
        if math.isnan(value):
            problems.append(f"{key} '{figures[key]}' is not a number")
        elif key in SLACK_KEYS and value < 0:
            problems.append(f"{key} slack {figures[key]} ps")

    if figures.get("equivalence", "proved") != "proved":
        problems.append("equivalence not proved")
    return figures, problems


def write_results(work, results):
    with open(os.path.join(work, "result.txt"), "w") as handle:
        for key in RESULT_KEYS:
            handle.write(f"{key} {results[key]}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--cores", type=int, default=3)
    parser.add_argument("--synth-cmd")
    parser.add_argument("--flow-cmd")
    parser.add_argument("--equiv-cmd")
    parser.add_argument("--only", help="regular expression on 'unit build'")
    parser.add_argument("--report-only", action="store_true",
                        help="judge the reports of earlier runs without running anything")
    parser.add_argument("--prove-only", action="store_true",
                        help="run only the equivalence proof of earlier layouts, then judge them")
    args = parser.parse_args()

    if not args.report_only and not (args.synth_cmd and args.flow_cmd and args.equiv_cmd):
        parser.error("--synth-cmd, --flow-cmd and --equiv-cmd are needed unless --report-only")
    if args.report_only and args.prove_only:
        parser.error("--report-only and --prove-only exclude each other")

    units = read_units(args.units)
    if args.only:
        units = [unit for unit in units if re.search(args.only, f"{unit[0]} {unit[1]}")]
    if not units:
        sys.exit("pnr: no unit selected")

    rows = []
    for unit, build, utilization, config in units:
        work = os.path.join(args.work, build, unit)
        steps = []
        if args.prove_only:
            # Prove an earlier layout again and keep the figures of its run
            results, problems = read_figures(os.path.join(work, "result.txt"), RESULT_KEYS)
            if problems:
                steps = problems
            else:
                results["equivalence"] = prove(unit, build, config, work, args)
                write_results(work, results)
        elif not args.report_only:
            start = time.time()
            row = lay_out(unit, build, utilization, config, args)
            write_results(work, {"synth_cells": row.get("synth_cells", "-"),
                                 "equivalence": row.get("equivalence", "not_run"),
                                 "minutes": f"{(time.time() - start) / 60:.1f}"})
            steps = row["failed"]
        row, problems = judge(unit, build, work)
        row.update(unit=unit, build=build, failed=steps + problems)
        rows.append(row)
        say(f"{unit} ({build}): {'FAIL ' + '; '.join(row['failed']) if row['failed'] else 'pass'}")

    # Print one line per unit
    columns = ["unit", "build", "synth_cells", "cells", "macros", "area"] + SLACK_KEYS + [
        "drc", "unrouted_nets", "equivalence", "minutes"]
    table = [columns] + [[str(row.get(name, "-")) for name in columns] for row in rows]
    widths = [max(len(line[index]) for line in table) for index in range(len(columns))]
    lines = ["  ".join(f"{word:>{width}}" for word, width in zip(line, widths)) for line in table]
    summary = "\n".join(lines)
    print(summary)
    if not args.report_only and not args.prove_only:
        with open(os.path.join(args.work, "summary.txt"), "a") as handle:
            handle.write(time.strftime("%Y-%m-%d %H:%M\n") + summary + "\n")
    failed = [f"{row['unit']} ({row['build']})" for row in rows if row["failed"]]
    if failed:
        say(f"failed: {', '.join(failed)}")
        return 1
    say(f"{len(rows)} of {len(rows)} units pass")
    return 0


if __name__ == "__main__":
    sys.exit(main())
