#!/usr/bin/env python3
# Mutant draw

import argparse
import fnmatch
import glob
import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "status"]
RETIRED = ("no-build", "line-gone")

# Unit, its files and the test that should catch a fault in it
UNITS = [
    ("mesh_port", ["rl_mesh_port", "rl_link_tx"], "top/large/random_multi"),
    ("xlate", ["rl_xlate"], "unit/tag_pipe"),
    ("tag_pipe", ["rl_tag_pipe*"], "unit/tag_pipe"),
    ("repl", ["rl_repl"], "unit/tag_pipe"),
    ("data_array", ["rl_data_array"], "unit/tag_pipe"),
    ("home", ["rl_home_resv"], "unit/home_resv"),
    ("home", ["rl_home*"], "unit/home"),
    ("pipe_decode", ["rl_pipe_decode"], "unit/home"),
    ("snoop_filter", ["rl_snoop_filter"], "unit/tag_pipe"),
    ("binv_buf", ["rl_binv_buf"], "top/large/hit_binv_full"),
    ("mem_if", ["rl_mem_if"], "top/large/random_multi"),
    ("migrate", ["rl_migrate*"], "top/large/reg_reject"),
    ("profile", ["rl_profile"], "top/large/random_multi"),
    ("regs", ["rl_regs*"], "top/large/reg_reject"),
    ("fifo", ["rl_fifo"], "unit/rl_fifo"),
    ("onehot_mux", ["rl_onehot_mux"], "unit/rl_onehot_mux"),
    ("credit", ["rl_credit_rx"], "unit/rl_credit_rx"),
    ("credit", ["rl_credit_tx"], "unit/rl_credit_tx"),
    ("secded", ["rl_secded_enc", "rl_secded_dec"], "unit/rl_secded"),
    ("ram", ["rl_ram_sp", "rl_ram_1r1w", "rl_ram_tiles"], "unit/rl_ram_macros"),
]
# Packages and the top-level wrappers are not units
NOT_UNITS = ["rl_*pkg", "rl_llc_*"]

# Files drawn on their own after the main draw, with their rows per class. They are left out of
# the main draw's pool and counts, so that its thirty rows stay as they were drawn.
OWN_DRAWS = {"rl_home_issue": 2}

# Rows chosen by hand over a piece of logic (--choose) are listed here, one id a line. They count
# in neither the main draw nor a file's own draw.
CHOSEN = os.path.join(ROOT, "dv", "mutants", "chosen.txt")

CONTROL_WORDS = set("""valid ready en enable state phase step next count counter cnt credit credits
    pointer ptr push pop req request gnt grant ack stall busy full empty done start fire load advance
    accept issue retire alloc free pending turn allowed idle active wait hold lock open close closed
    clear flush kill sel select selected timer window booked book go give take send""".split())
STRONG_WORDS = set("""valid ready vld rdy state phase count counter cnt credit credits enable en ptr
    pointer req gnt grant ack stall busy""".split())

LVALUE = r"(?:[A-Za-z_]\w*(?:\s*\[[^\]]*\]|\.\w+)*|\{[^}]*\})"
ASSIGN = re.compile(r"^\s*(?:[\w':]+\s*(?:,\s*[\w']+\s*)*:\s*)?(?:assign\s+)?(" + LVALUE +
                    r")\s*(<=|=|\+=|-=)(?!=)")
CONDITION = re.compile(r"^\s*(?:end\s+)?(?:else\s+)?if\s*\(")
SKIP = re.compile(r"^\s*(?:for\s*\(|.*\bbegin\s*:|if\s*\(\s*!\s*rst_ni\s*\))")


def unit_of(name):
    for unit, patterns, test in UNITS:
        if any(fnmatch.fnmatch(name, p) for p in patterns):
            return unit, test
    if any(fnmatch.fnmatch(name, p) for p in NOT_UNITS):
        return None, None
    sys.exit(f"draw: {name}.sv belongs to no unit, add it to UNITS")


def enum_literals(rtl):
    enums = {}
    for path in glob.glob(os.path.join(rtl, "*.sv")):
        for body in re.findall(r"typedef\s+enum[^{]*\{([^}]*)\}", open(path).read()):
            names = [re.sub(r"\s*=.*", "", n).strip() for n in re.sub(r"//.*", "", body).split(",")]
            names = [n for n in names if n]
            for index, name in enumerate(names):
                enums[name] = names[(index + 1) % len(names)]
    return enums


# Call a line control if it drives a valid, ready, enable, handshake, counter or state
def classify(target, rhs, enums):
    name = re.sub(r"\[[^\]]*\]", "", target)
    tokens = [t for t in re.split(r"[_\W]+", name) if t and t not in ("i", "o", "q", "d", "n")]
    if (tokens and tokens[-1] in CONTROL_WORDS) or set(tokens) & STRONG_WORDS:
        return "control"
    if re.search(r"(?<![\w.])" + re.escape(name.strip()) + r"\s*[+-]", rhs):
        return "control"
    if any(word in enums for word in re.findall(r"\b[A-Z]\w*", rhs)):
        return "control"
    return "data"


def candidates(path, enums):
    rows, skip_depth, in_header, in_block = [], 0, False, False
    lines = open(path).read().split("\n")
    for number, raw in enumerate(lines, 1):
        text = raw
        if in_block:
            if "*/" not in text:
                continue
            text, in_block = text.split("*/", 1)[1], False
        text = re.sub(r"/\*.*?\*/", "", re.sub(r"//.*", "", text))
        if "/*" in text:
            text, in_block = text.split("/*")[0], True
        stripped = text.strip()
        if not raw.startswith(text.rstrip()):
            continue

        # Leave out assertions, formal-only code, preprocessor lines and module headers
        opens_skip = re.match(r"`ifn?def\s+SYNTHESIS\b|`ifdef\s+FORMAL\b", stripped)
        if opens_skip or (skip_depth and stripped.startswith("`if")):
            skip_depth += 1
        if skip_depth:
            skip_depth -= stripped.startswith("`endif")
            continue
        if stripped.startswith("`"):
            continue
        if re.match(r"module\b", stripped):
            in_header = True
        if in_header:
            in_header = not stripped.endswith(");")
            continue
        if not stripped or "\t" in raw or lines.count(raw) > 1 or SKIP.match(text):
            continue

        if CONDITION.match(text):
            rows.append((number, raw, "control", None))
            continue
        match = ASSIGN.match(text)
        if match and not re.search(r"\b(assert|cover|assume)\b", text):
            rows.append((number, raw, classify(match.group(1), text[match.end():], enums), match.end()))
    return rows


def balanced(text, start, stop_chars):
    depth = 0
    for index in range(start, len(text)):
        char = text[index]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            if depth == 0:
                return index if ")" in stop_chars else None
            depth -= 1
        elif depth == 0 and char in stop_chars and text[index:index + 2] != "::":
            if not (char == ":" and text[index - 1] == ":"):
                return index
    return None


# Find the end of a primary such as a[i].b[j], starting at its first bracket
def primary_end(text, index):
    depth = 0
    while index < len(text):
        if text[index] == "[":
            depth += 1
        elif text[index] == "]":
            depth -= 1
        elif depth == 0:
            field = re.match(r"\.\w+|\s*\[", text[index:])
            if not field:
                return index
            index += len(field.group()) - 1
            depth += field.group().endswith("[")
        index += 1
    return index


# Apply the first operator of the fixed list that fits the line
def mutate(line, rhs, enums):
    if rhs is None:
        head = CONDITION.match(line).end()
        close = balanced(line, head, ")")
        if close is not None:
            return "negate-condition", line[:head] + "!(" + line[head:close] + ")" + line[close:]
        rhs = head
    left, right = line[:rhs], line[rhs:]
    code = right.split("//")[0]
    lead = code[:len(code) - len(code.lstrip())]
    simple = [
        ("swap-and-or", r"&&|\|\|", lambda m: "||" if m.group() == "&&" else "&&"),
        ("swap-eq-ne", r"==|!=", lambda m: "!=" if m.group() == "==" else "=="),
        ("flip-constant", r"1'b[01]", lambda m: "1'b0" if m.group() == "1'b1" else "1'b1"),
        ("shift-bound", r"(?<![<>=!-])(<=|>=|<|>)(?![<>=])",
         lambda m: {"<": "<=", ">": ">=", "<=": "<", ">=": ">"}[m.group()]),
    ]
    for name, pattern, change in simple:
        match = re.search(pattern, code)
        if match:
            return name, left + right[:match.start()] + change(match) + right[match.end():]
    operand = r"[~!]?(?:\w+(?:'\w+)?)(?:\[[^\]]*\]|\.\w+)*"
    match = re.search(r"(?<=[\w\)\]'])\s*(?<![|&])[|&](?![|&=])\s*" + operand, code)
    if match:
        return "drop-term", left + right[:match.start()] + right[match.end():]
    question = code.find("?")
    if question >= 0 and code.rstrip().endswith(";"):
        colon = balanced(code, question + 1, ":")
        end = code.rstrip().rfind(";")
        if colon is not None and end > colon:
            first, second = code[question + 1:colon].strip(), code[colon + 1:end].strip()
            if first != second:
                swapped = f"? ({second}) : ({first});"
                return "swap-mux", left + code[:question] + swapped + right[len(code.rstrip()):]
    match = re.search(r"(?<=[\w\)\]'])\s*([+-])(?![+:=-])(?!\s*1\s*:)", code)
    if match:
        sign = "-" if match.group(1) == "+" else "+"
        return "swap-add-sub", left + right[:match.start(1)] + sign + right[match.end(1):]
    stuck = re.search(r"(?:\b|_)(valid|enable|en|ready)(?:_\w*)?\s*(<=|=)\s*$", left)
    if stuck and code.rstrip().endswith(";"):
        return "stuck-at-one", left + lead + "'1;" + right[len(code.rstrip()):]
    for match in re.finditer(r"\b[A-Z]\w*\b", code):
        if match.group() in enums and enums[match.group()] != match.group():
            return "next-enum", left + right[:match.start()] + enums[match.group()] + right[match.end():]
    match = re.search(r"(?<![\w.$'])[A-Za-z_]\w*(?:\.\w+)*\s*\[", code)
    if match:
        end = primary_end(code, match.end() - 1)
        return "invert-select", left + right[:match.start()] + "(~" + right[match.start():end] + ")" + right[end:]
    if code.rstrip().endswith(";"):
        end = code.rstrip().rfind(";")
        return "invert-value", left + lead + "~(" + code[:end].strip() + ")" + right[end:]
    return None, None


def shuffled(items, seed):
    with tempfile.NamedTemporaryFile("w", suffix=".txt") as handle:
        handle.write("".join(f"{item}\n" for item in items))
        handle.flush()
        command = f"shuf --random-source=<(yes {seed}) {handle.name}"
        result = subprocess.run(["bash", "-c", command], capture_output=True, text=True, check=True)
    return result.stdout.split()


def own_file(path):
    name = os.path.basename(path)[:-3]
    return name if name in OWN_DRAWS else None


# Walk the shuffled list until each class is full, capping every unit
def pick(pool, live, per_class, unit_cap, seed, next_id):
    need = {kind: per_class - sum(row["class"] == kind for row in live) for kind in ("control", "data")}
    per_unit = {}
    for row in live:
        per_unit[row["unit"]] = per_unit.get(row["unit"], 0) + 1
    added = []
    for key in shuffled(sorted(pool), seed):
        unit, path, number, kind, operator, line, new, test = pool[key]
        if need[kind] <= 0 or per_unit.get(unit, 0) >= unit_cap:
            continue
        need[kind] -= 1
        per_unit[unit] = per_unit.get(unit, 0) + 1
        added.append([f"m{next_id:02d}", unit, path, str(number), kind, operator, line, new, test, ""])
        print(f"draw: m{next_id:02d} {path}:{number} {kind} {operator}")
        next_id += 1
    if any(need[kind] > 0 for kind in need):
        sys.exit(f"draw: too few candidates left, still short of {need}")
    return added


def read_chosen(path):
    if not os.path.exists(path):
        return set()
    with open(path) as handle:
        return {line.split("#", 1)[0].strip() for line in handle if line.split("#", 1)[0].strip()}


# Make a row of each named line, with the operator of the list and the test given or the unit's
def choose(specs, rows, enums, next_id):
    added = []
    for spec in specs.split(","):
        place, _, test = spec.partition("=")
        path, _, number = place.rpartition(":")
        name = os.path.basename(path)[:-3]
        unit, unit_test = unit_of(name)
        if unit is None:
            sys.exit(f"draw: {path} belongs to no unit")
        found = [c for c in candidates(os.path.join(ROOT, path), enums) if c[0] == int(number)]
        if not found:
            sys.exit(f"draw: {path}:{number} is no candidate line")
        _, line, kind, rhs = found[0]
        if any(row["file"] == path and row["old"] == line for row in rows):
            sys.exit(f"draw: {path}:{number} already has a row")
        operator, new = mutate(line, rhs, enums)
        if not operator or new == line:
            sys.exit(f"draw: no operator fits {path}:{number}")
        ident = f"m{next_id + len(added):02d}"
        added.append([ident, unit, path, number, kind, operator, line, new, test or unit_test, ""])
        print(f"draw: {ident} {path}:{number} {kind} {operator}, chosen")
    return added


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtl", default=os.path.join(ROOT, "rtl"))
    parser.add_argument("--table", default=os.path.join(ROOT, "dv", "mutants", "mutants.tsv"))
    parser.add_argument("--seed", default="rurutu")
    parser.add_argument("--per-class", type=int, default=15)
    parser.add_argument("--unit-cap", type=int, default=6)
    parser.add_argument("--chosen", default=CHOSEN)
    parser.add_argument("--choose", default="",
                        help="comma-separated FILE:LINE or FILE:LINE=TEST to add as chosen rows")
    args = parser.parse_args()

    # Read the table, whose rows are never rewritten
    rows = []
    if os.path.exists(args.table):
        with open(args.table) as handle:
            header = handle.readline().rstrip("\n").split("\t")
            if header != COLUMNS:
                sys.exit(f"draw: unexpected header in {args.table}")
            rows = [dict(zip(COLUMNS, line.rstrip("\n").split("\t"))) for line in handle if line.strip()]
    chosen = read_chosen(args.chosen)
    live = [row for row in rows if row["status"] not in RETIRED and row["id"] not in chosen]
    taken = {(row["file"], row["old"]) for row in rows}
    print(f"draw: {len(rows)} rows in the table, {len(live)} live and drawn")

    # List candidate lines and the fault of each
    enums = enum_literals(args.rtl)
    next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1
    if args.choose:
        added = choose(args.choose, rows, enums, next_id)
        append(args.table, added)
        with open(args.chosen, "a") as handle:
            handle.writelines(row[0] + "\n" for row in added)
        print(f"draw: added {len(added)} chosen rows to {args.table} and {args.chosen}")
        return 0
    pool = {}
    for path in sorted(glob.glob(os.path.join(args.rtl, "rl_*.sv"))):
        name = os.path.basename(path)[:-3]
        unit, test = unit_of(name)
        if unit is None:
            continue
        count = 0
        for number, line, kind, rhs in candidates(path, enums):
            operator, new = mutate(line, rhs, enums)
            if operator and new != line and ("rtl/" + name + ".sv", line) not in taken:
                pool[f"{name}:{number}"] = (unit, "rtl/" + name + ".sv", number, kind, operator, line, new, test)
                count += 1
        print(f"draw: {name}.sv {count} candidate lines")
    print(f"draw: {len(pool)} candidates, {sum(v[3] == 'control' for v in pool.values())} control")

    # Draw the main rows, then each file of its own
    added = []
    main_pool = {k: v for k, v in pool.items() if k.split(":")[0] not in OWN_DRAWS}
    main_live = [row for row in live if own_file(row["file"]) is None]
    added += pick(main_pool, main_live, args.per_class, args.unit_cap, args.seed, next_id)
    for name, per_class in OWN_DRAWS.items():
        file_pool = {k: v for k, v in pool.items() if k.split(":")[0] == name}
        file_live = [row for row in live if own_file(row["file"]) == name]
        print(f"draw: {name}.sv drawn on its own, {per_class} rows per class")
        added += pick(file_pool, file_live, per_class, args.unit_cap, args.seed, next_id + len(added))

    # Append the new rows
    if not added:
        print("draw: nothing to add")
        return 0
    append(args.table, added)
    print(f"draw: added {len(added)} rows to {args.table}")
    return 0


def append(table, added):
    fresh = not os.path.exists(table)
    with open(table, "a") as handle:
        if fresh:
            handle.write("\t".join(COLUMNS) + "\n")
        for row in added:
            handle.write("\t".join(row) + "\n")


if __name__ == "__main__":
    sys.exit(main())
