#!/usr/bin/env python3
# Coverage report of the RTL and the test plan

import argparse
import fnmatch
import os
import re
import shlex
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
PLAN = os.path.join(ROOT, "doc", "testplan.rst")
PLAN_POINT = re.compile(r"``(cg_\w+)\.(\w+)``")
EXCLUSIONS = os.path.join(ROOT, "dv", "coverage_exclusions.txt")
RUN_LIST = "runs.txt"
DATA_HEADER = "# SystemC::Coverage-3"
DATA_LINE = re.compile(r"^C '(.*)' (\d+)$")
SPAN = re.compile(r"^(\d+)(?:-(\d+))?$")
RTL_TYPES = ("line", "branch", "expr", "toggle")
USER_TYPES = ("covergroup", "user")
EXCLUSION_FIELDS = {"ifndef": 2, "line": 2, "branch": 3, "bin": 1}


class CoverageError(Exception):
    pass


class Exclusion:
    def __init__(self, kind, fields, reason, where):
        self.kind = kind
        self.fields = fields
        self.reason = reason
        self.where = where
        self.matched = 0
        self.hit = 0

    def describe(self):
        return f"{self.kind} {' '.join(shlex.quote(field) for field in self.fields)}"


def read_runs(data):
    path = os.path.join(data, RUN_LIST)
    if not os.path.exists(path):
        raise CoverageError(f"no run list {path}; the test run did not finish, "
                            "so run make test again")
    scope = None
    runs = []
    ended = False
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.rstrip("\n")
            words = text.split(" ")
            if not text or text.startswith("#"):
                continue
            if words[0] == "scope" and len(words) > 1:
                scope = text[len("scope "):]
            elif words[0] == "run" and len(words) == 4:
                runs.append((words[1], words[2], words[3]))
            elif text == "end":
                ended = True
            else:
                raise CoverageError(f"{path}:{number}: cannot parse '{text}'")
    if scope is None or not ended:
        raise CoverageError(f"{path} is cut short")
    if not runs:
        raise CoverageError(f"{path} lists no Verilator run")
    return scope, runs


def read_exclusions(path):
    rules = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.strip()
            if not text or text.startswith("#"):
                continue
            where = f"{os.path.relpath(path, ROOT)}:{number}"
            try:
                words = shlex.split(text)
            except ValueError as error:
                raise CoverageError(f"{where}: {error}")
            count = EXCLUSION_FIELDS.get(words[0])
            if count is None:
                raise CoverageError(f"{where}: unknown kind '{words[0]}'")
            if len(words) < count + 2:
                raise CoverageError(f"{where}: an exclusion needs its fields and a reason")
            rules.append(Exclusion(words[0], words[1:count + 1], " ".join(words[count + 1:]),
                                   where))
    return rules


def read_data(path):
    points = []
    with open(path, encoding="utf-8", errors="strict") as handle:
        if handle.readline().rstrip("\n") != DATA_HEADER:
            raise CoverageError(f"{path}: no '{DATA_HEADER}' header")
        for number, raw in enumerate(handle, 2):
            match = DATA_LINE.match(raw.rstrip("\n"))
            if not match:
                raise CoverageError(f"{path}:{number}: cannot parse '{raw.strip()[:80]}'")
            fields = {}
            for item in match.group(1).split("\x01"):
                if not item:
                    continue
                if "\x02" not in item:
                    raise CoverageError(f"{path}:{number}: field without a value '{item}'")
                name, value = item.split("\x02", 1)
                fields[name] = value
            kind = fields.get("t")
            if kind not in RTL_TYPES + USER_TYPES:
                raise CoverageError(f"{path}:{number}: unknown point type '{kind}'")
            points.append((fields, int(match.group(2))))
    return points


# A point counts for its own line, where its condition is evaluated, and for the lines of its block
def point_lines(fields, where):
    lines = [int(fields["l"])]
    for span in fields.get("S", "").split(",") if fields.get("S") else []:
        match = SPAN.match(span)
        if not match:
            raise CoverageError(f"{where}: cannot parse the line span '{fields['S']}'")
        first = int(match.group(1))
        lines += range(first, int(match.group(2) or first) + 1)
    return lines


# Source text of the RTL, read once
class Sources:
    def __init__(self):
        self.text = {}

    def lines(self, name):
        if name not in self.text:
            path = os.path.join(ROOT, name)
            if not os.path.exists(path):
                raise CoverageError(f"{name} is in the data but not in the tree")
            with open(path, errors="replace") as handle:
                self.text[name] = handle.read().split("\n")
        return self.text[name]

    def line(self, name, number):
        lines = self.lines(name)
        return lines[number - 1] if 0 < number <= len(lines) else ""


# Lines from `ifndef MACRO to its own `endif, counting nested conditionals
def ifndef_lines(source, macro):
    opening = re.compile(r"^\s*`ifndef\s+" + re.escape(macro) + r"\b")
    nested = re.compile(r"^\s*`(ifdef|ifndef)\b")
    closing = re.compile(r"^\s*`endif\b")
    lines = set()
    depth = 0
    for number, text in enumerate(source, 1):
        if depth == 0:
            if opening.match(text):
                depth = 1
                lines.add(number)
            continue
        lines.add(number)
        if nested.match(text):
            depth += 1
        elif closing.match(text):
            depth -= 1
    return lines


# RTL points keyed by file and line (lines) or by file, line, column and arm (branches). Every
# point but a plain block marks an arm of a decision, whether Verilator types it as a line or a
# branch point, because it types the arms of a case and of an else-if chain as lines.
def collect_rtl(points, sources):
    lines = {}
    branches = {}
    expressions = {}
    for fields, count in points:
        name = os.path.relpath(os.path.join(ROOT, fields.get("f", "")), ROOT)
        if not name.startswith("rtl" + os.sep) or fields["t"] not in RTL_TYPES:
            continue
        sources.lines(name)
        where = f"{name}:{fields.get('l')}"
        if fields["t"] in ("line", "branch"):
            for number in point_lines(fields, where):
                lines[(name, number)] = lines.get((name, number), 0) + count
        if fields["t"] in ("line", "branch") and fields.get("o", "block") != "block":
            key = (name, int(fields["l"]), fields.get("n", ""), fields["o"])
            branches[key] = branches.get(key, 0) + count
        elif fields["t"] == "expr":
            key = (name, int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
            expressions[key] = expressions.get(key, 0) + count
    return lines, branches, expressions


def apply_rtl_exclusions(rules, sources, lines, branches):
    files = sorted({key[0] for key in lines} | {key[0] for key in branches})
    excluded_lines = set()
    excluded_branches = set()
    for rule in rules:
        if rule.kind == "ifndef":
            pattern, macro = rule.fields
            chosen = set()
            for name in files:
                if fnmatch.fnmatch(name, pattern):
                    chosen |= {(name, number) for number in ifndef_lines(sources.lines(name), macro)}
        elif rule.kind in ("line", "branch"):
            name, text = rule.fields[0], rule.fields[1]
            chosen = {(name, number) for number, source in enumerate(sources.lines(name), 1)
                      if text in source} if name in files else set()
        else:
            continue
        if rule.kind in ("ifndef", "line"):
            matched_lines = {key for key in lines if key in chosen}
            matched_branches = {key for key in branches if key[:2] in chosen}
        else:
            matched_lines = set()
            matched_branches = {key for key in branches
                                if key[:2] in chosen and key[3] == rule.fields[2]}
        rule.matched = len(matched_lines) + len(matched_branches)
        rule.hit = (sum(1 for key in matched_lines if lines[key] > 0) +
                    sum(1 for key in matched_branches if branches[key] > 0))
        excluded_lines |= matched_lines
        excluded_branches |= matched_branches
    return excluded_lines, excluded_branches


def ranges(numbers):
    spans = []
    for number in sorted(numbers):
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return ", ".join(str(first) if first == last else f"{first}-{last}" for first, last in spans)


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def figure(hit, total):
    share = f"{percent(hit, total):5.1f}%" if total else "     -"
    return f"{hit:6d}/{total:<6d}{share}"


def report_rtl(args, points, rules):
    sources = Sources()
    lines, branches, expressions = collect_rtl(points, sources)
    if not lines:
        raise CoverageError("the data holds no line of the RTL")
    if not branches:
        raise CoverageError("the data holds no branch of the RTL")
    excluded_lines, excluded_branches = apply_rtl_exclusions(rules, sources, lines, branches)
    lines = {key: count for key, count in lines.items() if key not in excluded_lines}
    branches = {key: count for key, count in branches.items() if key not in excluded_branches}

    # Print each file and the totals
    print(f"{'file':34s} {'lines':>15s} {'branches':>15s}")
    for name in sorted({key[0] for key in lines} | {key[0] for key in branches}):
        file_lines = [count for key, count in lines.items() if key[0] == name]
        file_branches = [count for key, count in branches.items() if key[0] == name]
        line_hit = sum(1 for count in file_lines if count)
        branch_hit = sum(1 for count in file_branches if count)
        print(f"{name:34s} {figure(line_hit, len(file_lines))} "
              f"{figure(branch_hit, len(file_branches))}")
    line_hit = sum(1 for count in lines.values() if count)
    branch_hit = sum(1 for count in branches.values() if count)
    line_pct = percent(line_hit, len(lines))
    branch_pct = percent(branch_hit, len(branches))

    # List the missed lines and branches
    missed_lines = sorted(key for key, count in lines.items() if not count)
    missed_branches = sorted(key for key, count in branches.items() if not count)
    if missed_lines:
        print(f"coverage: {len(missed_lines)} lines never run:")
        for name in sorted({key[0] for key in missed_lines}):
            print(f"  {name}: {ranges(key[1] for key in missed_lines if key[0] == name)}")
    if missed_branches:
        print(f"coverage: {len(missed_branches)} branches never taken:")
        for name, number, _, label in missed_branches:
            print(f"  {name}:{number} {label}")

    # Report expression terms for information
    if expressions:
        expression_hit = sum(1 for count in expressions.values() if count)
        print(f"coverage: expression terms {expression_hit}/{len(expressions)} "
              f"({percent(expression_hit, len(expressions)):.1f}%), no target")

    print(f"MEASURE coverage_lines {line_pct:.1f} {args.min_lines:.0f}")
    print(f"MEASURE coverage_branches {branch_pct:.1f} {args.min_branches:.0f}")
    print(f"coverage: lines {line_hit}/{len(lines)} ({line_pct:.1f}%), "
          f"branches {branch_hit}/{len(branches)} ({branch_pct:.1f}%), "
          f"{len(excluded_lines)} lines and {len(excluded_branches)} branches excluded")
    ok = line_pct >= args.min_lines and branch_pct >= args.min_branches
    if not ok:
        print(f"coverage: below the target of {args.min_lines:.0f}% of lines and "
              f"{args.min_branches:.0f}% of branches")
    return ok


# Bins of each covergroup by coverpoint, summed over instances and runs
def collect_bins(points):
    groups = {}
    for fields, count in points:
        if fields["t"] != "covergroup":
            continue
        parts = fields.get("h", "").split(".")
        if len(parts) < 3:
            raise CoverageError(f"covergroup point without group, point and bin: '{fields.get('h')}'")
        group, point, name = parts[-3], parts[-2], parts[-1]
        bins = groups.setdefault(group, {}).setdefault(point, {})
        bins[name] = bins.get(name, 0) + count
    return groups


def plan_points():
    with open(PLAN) as handle:
        return sorted(set(PLAN_POINT.findall(handle.read())))


def report_bins(points, rules):
    groups = collect_bins(points)
    if not groups:
        raise CoverageError("the data holds no cover point")
    ok = True

    # Match the bin exclusions
    excluded = set()
    for rule in rules:
        if rule.kind != "bin":
            continue
        parts = rule.fields[0].split(".")
        count = groups.get(parts[0], {}).get(parts[1], {}).get(parts[2]) if len(parts) == 3 else None
        if count is not None:
            rule.matched = 1
            rule.hit = 1 if count else 0
            excluded.add(tuple(parts))

    # Print each covergroup
    missed = []
    hit_all = total_all = 0
    print(f"{'covergroup':34s} {'bins':>15s}")
    for group in sorted(groups):
        hit = total = 0
        for point, bins in sorted(groups[group].items()):
            for name, count in sorted(bins.items()):
                if (group, point, name) in excluded:
                    continue
                total += 1
                if count:
                    hit += 1
                else:
                    missed.append(f"{group}.{point}.{name}")
        hit_all += hit
        total_all += total
        print(f"{group:34s} {figure(hit, total)}")

    # Check that every cover point of the plan is in the data
    for group, point in plan_points():
        if point not in groups.get(group, {}):
            print(f"coverage: cover point {group}.{point} of the test plan is not in the data")
            ok = False

    if missed:
        print(f"coverage: {len(missed)} bins never hit:")
        for name in missed:
            print(f"  {name}")
    pct = percent(hit_all, total_all)
    print(f"MEASURE coverage_points {pct:.1f} 100")
    print(f"coverage: cover points {hit_all}/{total_all} bins hit ({pct:.1f}%), "
          f"{len(excluded)} bins excluded")
    return ok and not missed


def merge(runs, data, out):
    inputs = []
    ok = True
    for state, name, file_name in runs:
        path = os.path.join(data, file_name)
        if state != "PASS":
            print(f"coverage: {name} left out, it ended {state}")
        elif not os.path.exists(path) or os.path.getsize(path) == 0:
            print(f"coverage: {name} passed but wrote no data ({path})")
            ok = False
        else:
            inputs.append(path)
    if not inputs:
        raise CoverageError("no passing run wrote coverage data")
    os.makedirs(out, exist_ok=True)
    merged = os.path.join(out, "merged.dat")
    if os.path.exists(merged):
        os.remove(merged)
    print(f"coverage: merging {len(inputs)} data files", flush=True)
    subprocess.run(["verilator_coverage", "--write", merged, *inputs], cwd=ROOT, check=True)
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(out, "annotated"),
                    "--annotate-min", "1", merged], cwd=ROOT, check=True,
                   stdout=subprocess.DEVNULL)
    return merged, ok


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True,
                        help="folder of the coverage data and run list that make test writes")
    parser.add_argument("--out", required=True, help="folder for the merged data and annotations")
    parser.add_argument("--exclusions", default=EXCLUSIONS)
    parser.add_argument("--min-lines", type=float, default=90.0)
    parser.add_argument("--min-branches", type=float, default=90.0)
    args = parser.parse_args()
    args.data = os.path.abspath(args.data)
    args.out = os.path.abspath(args.out)

    try:
        # Read the run list and the exclusions
        scope, runs = read_runs(args.data)
        rules = read_exclusions(args.exclusions)
        ok = True
        if scope != "whole":
            print(f"coverage: the data is from a narrowed run ({scope[len('narrowed '):]}), "
                  "not the whole suite")
            ok = False

        # Merge the passing runs and report
        merged, merged_ok = merge(runs, args.data, args.out)
        ok = merged_ok and ok
        points = read_data(merged)
        ok = report_rtl(args, points, rules) and ok
        ok = report_bins(points, rules) and ok

        # Check every exclusion
        print(f"coverage: {len(rules)} exclusions in {os.path.relpath(args.exclusions, ROOT)}")
        for rule in rules:
            print(f"  {rule.where}: {rule.describe()} matches {rule.matched}, hit {rule.hit}")
            if not rule.matched:
                print(f"coverage: {rule.where}: the exclusion matches nothing")
                ok = False
    except (CoverageError, OSError, UnicodeDecodeError, subprocess.CalledProcessError) as error:
        print(f"coverage: {error}")
        print("coverage: FAIL")
        return 1

    print(f"coverage: {'PASS' if ok else 'FAIL'}")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
