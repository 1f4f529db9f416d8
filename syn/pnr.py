#!/usr/bin/env python3
"""Unit layout runner"""

import argparse
import os
import re
import shlex
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
CONFIG = os.path.join(ROOT, "syn", "config.mk")
CHECK_SCRIPT = os.path.join(ROOT, "syn", "pnr_check.tcl")
CHECK_KEYS = ["cells", "macros", "area", "signal_nets", "unrouted_nets", "drc",
              "setup_WC", "hold_WC", "setup_BC", "hold_BC"]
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
            if len(line) not in (2, 3) or line[1] not in CONFIGS:
                sys.exit(f"pnr: {path}:{number}: expected 'unit build [utilization]', got {' '.join(line)}")
            if len(line) == 3 and not line[2].isdigit():
                sys.exit(f"pnr: {path}:{number}: utilization '{line[2]}' is not a percentage")
            units.append((line[0], line[1], line[2] if len(line) == 3 else ""))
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


def lay_out(unit, build, utilization, args):
    work = os.path.join(args.work, build, unit)
    os.makedirs(work, exist_ok=True)
    synth_dir = os.path.join(work, "synth")
    stages = os.path.join(synth_dir, "stages")
    file_list = os.path.join("rtl", f"rl_{build}.f")
    row = {"unit": unit, "build": build, "failed": []}

    # Synthesize the unit alone with the build's configuration
    say(f"{unit} ({build}): synthesizing")
    env = dict(os.environ, SYNTH_PARAMETERS=f"Cfg={CONFIGS[build]}", SYNTH_STAGES=stages)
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
    status = run(flow + [f"RUN_SCRIPT={CHECK_SCRIPT}", "RUN_LOG_NAME_STEM=rl_check", "run"], log)
    report = os.path.join(work, "flow", "reports", "asap7", unit, build, "rl_check.rpt")
    figures = {}
    if status == 0 and os.path.isfile(report):
        with open(report) as handle:
            for line in handle:
                words = line.split()
                if len(words) == 2:
                    figures[words[0]] = words[1]
    missing = [key for key in CHECK_KEYS if key not in figures]
    if status != 0 or missing:
        tail(log)
        row["failed"].append("check report" + (f" (no {', '.join(missing)})" if missing else ""))
    row.update(figures)
    if figures.get("unrouted_nets", "1") != "0":
        row["failed"].append("unrouted nets")
    if figures.get("drc", "1") != "0":
        row["failed"].append("DRC")
    for key in ["setup_WC", "hold_WC", "setup_BC", "hold_BC"]:
        if key in figures and float(figures[key]) < 0:
            row["failed"].append(f"{key} slack")

    # Prove the routed netlist equal to the unit's RTL
    say(f"{unit} ({build}): proving the routed netlist")
    routed = os.path.join(work, "flow", "results", "asap7", unit, build, "6_final.v")
    log = os.path.join(work, "equiv.log")
    equiv = shlex.split(args.equiv_cmd) + [unit, file_list, routed, stages,
                                          os.path.join(work, "equiv"), f"Cfg={CONFIGS[build]}"]
    if run(equiv, log) == 0:
        row["equivalence"] = "proved"
    else:
        tail(log, 5)
        row["equivalence"] = "not proved"
        row["failed"].append("equivalence")
    return row


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--cores", type=int, default=3)
    parser.add_argument("--synth-cmd", required=True)
    parser.add_argument("--flow-cmd", required=True)
    parser.add_argument("--equiv-cmd", required=True)
    parser.add_argument("--only", help="regular expression on 'unit build'")
    args = parser.parse_args()

    units = read_units(args.units)
    if args.only:
        units = [unit for unit in units if re.search(args.only, f"{unit[0]} {unit[1]}")]
    if not units:
        sys.exit("pnr: no unit selected")

    rows = []
    for unit, build, utilization in units:
        start = time.time()
        row = lay_out(unit, build, utilization, args)
        row["minutes"] = f"{(time.time() - start) / 60:.1f}"
        rows.append(row)
        say(f"{unit} ({build}): {'FAIL ' + ', '.join(row['failed']) if row['failed'] else 'pass'}"
            f" in {row['minutes']} min")

    # Print one line per unit
    columns = ["unit", "build", "synth_cells", "cells", "macros", "area", "setup_WC", "hold_WC",
               "setup_BC", "hold_BC", "drc", "unrouted_nets", "equivalence", "minutes"]
    table = [columns] + [[str(row.get(name, "-")) for name in columns] for row in rows]
    widths = [max(len(line[index]) for line in table) for index in range(len(columns))]
    lines = ["  ".join(f"{word:>{width}}" for word, width in zip(line, widths)) for line in table]
    summary = "\n".join(lines)
    print(summary)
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
