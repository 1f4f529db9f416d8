#!/usr/bin/env python3
# Line and branch coverage report of the RTL

import argparse
import glob
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))

# Lines between these markers are simulation-only checks. Their failure branches run only when
# a check fails, so they are left out of the figures; the documents give the reason.
CHECKS_START = re.compile(r"^\s*`ifndef\s+SYNTHESIS\b")
CHECKS_END = re.compile(r"^\s*`endif\b")
PLAN = os.path.join(ROOT, "doc", "testplan.rst")
PLAN_POINT = re.compile(r"``(cg_\w+)\.(\w+)``")


def check_lines(path):
    lines = set()
    inside = False
    with open(path, errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            if not inside and CHECKS_START.match(text):
                inside = True
            if inside:
                lines.add(number)
                if CHECKS_END.match(text):
                    inside = False
    return lines


def read_info(path):
    files = {}
    current = None
    with open(path) as handle:
        for raw in handle:
            line = raw.strip()
            if line.startswith("SF:"):
                current = files.setdefault(line[3:], {"lines": {}, "branches": {}})
            elif line.startswith("DA:") and current is not None:
                number, count = line[3:].split(",")[:2]
                number = int(number)
                current["lines"][number] = current["lines"].get(number, 0) + int(count)
            elif line.startswith("BRDA:") and current is not None:
                number, block, branch, taken = line[5:].split(",")
                key = (int(number), block, branch)
                hits = 0 if taken == "-" else int(taken)
                current["branches"][key] = current["branches"].get(key, 0) + hits
    return files


# Bins of each covergroup by coverpoint, summed over instances
def read_points(path):
    groups = {}
    with open(path, errors="replace") as handle:
        for raw in handle:
            match = re.match(r"^C '(.*)' (\d+)\s*$", raw)
            if not match:
                continue
            fields = {}
            for item in match.group(1).split("\x01"):
                if "\x02" in item:
                    name, value = item.split("\x02", 1)
                    fields[name] = value
            if fields.get("t") != "covergroup" or "h" not in fields:
                continue
            parts = fields["h"].split(".")
            if len(parts) < 3:
                continue
            group, point, name = parts[-3], parts[-2], parts[-1]
            bins = groups.setdefault(group, {}).setdefault(point, {})
            bins[name] = bins.get(name, 0) + int(match.group(2))
    return groups


def plan_points():
    with open(PLAN) as handle:
        return sorted(set(PLAN_POINT.findall(handle.read())))


def report_points(merged, out):
    user = os.path.join(out, "points.dat")
    subprocess.run(["verilator_coverage", "--filter-type", "covergroup", "--write", user, merged],
                   check=True)
    groups = read_points(user)
    if not groups:
        print("coverage: the data holds no cover point")
        return False

    ok = True
    missed = []
    hit_all = total_all = 0
    print(f"{'covergroup':34s} {'bins':>15s}")
    for group in sorted(groups):
        hit = total = 0
        for point, bins in sorted(groups[group].items()):
            for name, count in sorted(bins.items()):
                total += 1
                if count > 0:
                    hit += 1
                else:
                    missed.append(f"{group}.{point}.{name}")
        hit_all += hit
        total_all += total
        print(f"{group:34s} {hit:6d}/{total:<6d}{100.0 * hit / max(total, 1):5.1f}%")

    # Every cover point of the plan must be in the data
    for group, point in plan_points():
        if group not in groups or point not in groups[group]:
            print(f"coverage: cover point {group}.{point} of the test plan is not in the data")
            ok = False

    if missed:
        print(f"coverage: {len(missed)} bins never hit:")
        for name in missed:
            print(f"  {name}")
    pct = 100.0 * hit_all / max(total_all, 1)
    print(f"MEASURE coverage_points {pct:.1f} 100")
    print(f"coverage: cover points {hit_all}/{total_all} bins hit ({pct:.1f}%)")
    return ok and not missed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True, help="folder of coverage data files")
    parser.add_argument("--out", required=True, help="folder for the merged data and report")
    parser.add_argument("--min-lines", type=float, default=90.0)
    parser.add_argument("--min-branches", type=float, default=90.0)
    args = parser.parse_args()

    # Merge every run's data
    inputs = sorted(glob.glob(os.path.join(args.data, "*.dat")))
    if not inputs:
        print(f"coverage: no data files in {args.data}; run the tests with coverage first")
        return 1
    os.makedirs(args.out, exist_ok=True)
    merged = os.path.join(args.out, "merged.dat")
    info = os.path.join(args.out, "merged.info")
    print(f"coverage: merging {len(inputs)} data files", flush=True)
    subprocess.run(["verilator_coverage", "--write", merged, *inputs], check=True)
    subprocess.run(["verilator_coverage", "--write-info", info, merged], check=True)
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(args.out, "annotated"),
                    "--annotate-min", "1", merged], check=True, stdout=subprocess.DEVNULL)

    # Count the RTL's lines and branches, leaving out its simulation-only checks
    rows = []
    for source, data in sorted(read_info(info).items()):
        relative = os.path.relpath(os.path.join(ROOT, source), ROOT)
        if not relative.startswith("rtl" + os.sep):
            continue
        skip = check_lines(os.path.join(ROOT, relative))
        lines = {n: c for n, c in data["lines"].items() if n not in skip}
        branches = {k: c for k, c in data["branches"].items() if k[0] not in skip}
        rows.append((relative, sum(1 for c in lines.values() if c > 0), len(lines),
                     sum(1 for c in branches.values() if c > 0), len(branches)))
    if not rows:
        print("coverage: the data holds no RTL file")
        return 1

    # Report each file and the totals
    print(f"{'file':34s} {'lines':>15s} {'branches':>15s}")
    for name, line_hit, line_all, branch_hit, branch_all in rows:
        print(f"{name:34s} {line_hit:6d}/{line_all:<6d}{100.0 * line_hit / max(line_all, 1):5.1f}%"
              f" {branch_hit:6d}/{branch_all:<6d}{100.0 * branch_hit / max(branch_all, 1):5.1f}%")
    line_hit = sum(row[1] for row in rows)
    line_all = sum(row[2] for row in rows)
    branch_hit = sum(row[3] for row in rows)
    branch_all = sum(row[4] for row in rows)
    line_pct = 100.0 * line_hit / max(line_all, 1)
    branch_pct = 100.0 * branch_hit / max(branch_all, 1)
    print(f"MEASURE coverage_lines {line_pct:.1f} {args.min_lines:.0f}")
    print(f"MEASURE coverage_branches {branch_pct:.1f} {args.min_branches:.0f}")
    print(f"coverage: lines {line_hit}/{line_all} ({line_pct:.1f}%), "
          f"branches {branch_hit}/{branch_all} ({branch_pct:.1f}%); "
          f"annotated sources in {os.path.join(args.out, 'annotated')}")
    ok = line_pct >= args.min_lines and branch_pct >= args.min_branches
    if not ok:
        print(f"coverage: below the target of {args.min_lines:.0f}% of lines and "
              f"{args.min_branches:.0f}% of branches")

    # Report the test plan's cover points
    if not report_points(merged, args.out):
        print("coverage: some cover points of the test plan were missed")
        ok = False
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
