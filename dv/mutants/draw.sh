#!/bin/bash
# usage: dv/mutants/draw.sh [total]   (from the repository root)
#        dv/mutants/draw.sh --add file:count ...
# rows already in dv/mutants/mutants.tsv are kept, so a larger total only adds rows.
# --add draws count more rows from each named file of either shipped build,
# for units that a previous draw did not read.
set -euo pipefail
SEED=${SEED:-speedwell-l1d-mutants-1}
if [ "${1:-}" = --add ]; then
  set -- "$@"
else
  set -- "${1:-30}"
fi
WORK=$(mktemp -d)
trap 'rm -rf "$WORK"' EXIT

# seeded byte stream for shuf, as in the coreutils manual
for kind in control data; do
  openssl enc -aes-256-ctr -pass pass:"$SEED-$kind" -nosalt </dev/zero 2>/dev/null |
    head -c 1048576 >"$WORK/$kind.rand" || true
done

python3 - "$WORK" "$SEED" "$@" <<'EOF'
import os
import random
import re
import subprocess
import sys

work = sys.argv[1]

skip_files = {"spw_sram_1r1w.v", "spw_sram_1rw_be.v", "spw_core.v", "spw_l1d_train.v",
              "spw_l1d_infer.v", "spw_l1d_shell.v"}

unit_of = {
    "spw_fe.v": "front_end",
    "spw_bank.v": "bank_array",
    "spw_bank_array.v": "bank_array",
    "spw_xbar.v": "bank_array",
    "spw_tag_arb.v": "tag_pipeline",
    "spw_tag_pipe.v": "tag_pipeline",
    "spw_tag_store.v": "tag_pipeline",
    "spw_plru.v": "tag_pipeline",
    "spw_mshr.v": "mshr_file",
    "spw_park_pool.v": "mshr_file",
    "spw_fill_stage.v": "mshr_file",
    "spw_wb.v": "write_back",
    "spw_fence.v": "fence",
    "spw_amo.v": "fence",
    "spw_amo_alu.v": "fence",
    "spw_wt.v": "write_back",
    "spw_write_hold.v": "write_back",
    "spw_regs.v": "regs_l2_port",
    "spw_axi_port.v": "regs_l2_port",
    "spw_l2_mux.v": "regs_l2_port",
    "spw_l2_port.v": "regs_l2_port",
    "spw_rst_sync.v": "regs_l2_port",
}

# unit benches where a unit has one, else the top-level test that drives it
# hardest. The front-end bench takes about five minutes to compile, longer
# than a top-level build, so front-end rows use a top-level test. infer:
# names a test of dv/tests/list_infer.txt.
test_of = {
    "spw_fe.v": "random_mixed_1",
    "spw_bank.v": "unit:bank_array",
    "spw_bank_array.v": "unit:bank_array",
    "spw_xbar.v": "unit:bank_array",
    "spw_mshr.v": "unit:tag_mshr",
    "spw_park_pool.v": "unit:tag_mshr",
    "spw_fill_stage.v": "unit:tag_mshr",
    "spw_wb.v": "unit:wb_fence",
    "spw_fence.v": "unit:wb_fence",
    "spw_amo.v": "amo_mixed",
    "spw_amo_alu.v": "unit:amo_alu",
    "spw_wt.v": "infer:random_fences",
    "spw_write_hold.v": "unit:wb_fence",
    "spw_axi_port.v": "unit:axi_port",
    "spw_tag_arb.v": "random_fences",
    "spw_tag_pipe.v": "random_fences",
    "spw_tag_store.v": "random_fences",
    "spw_plru.v": "random_mixed_1",
    "spw_regs.v": "carve_apb",
    "spw_l2_mux.v": "random_l2_err",
    "spw_l2_port.v": "rst_l2_mid",
    "spw_rst_sync.v": "reset_first_cycle",
}

OPERATORS = [
    "cond_invert", "eq_ne", "land_lor", "and_or", "or_drop", "inc_dec",
    "mux_swap", "lt_le", "const_val", "reset_drop", "not_drop",
]

# a multi-bit target is data when its name says it carries payload, and
# control when it names a pointer, count, grant or select, or is reset
DATA_WORDS = {"data", "wdata", "rdata", "addr", "address", "line", "tag", "set", "way", "row",
              "be", "wbe", "mask", "strb", "wstrb", "scope", "id", "epoch", "word", "payload",
              "image", "block", "value", "operand", "result"}
CONTROL_WORDS = {"valid", "ready", "grant", "win", "ptr", "head", "tail", "next", "count",
                 "used", "rot", "sel", "select", "state", "credit", "avail", "ack", "hit",
                 "pend", "busy", "take", "give", "empty", "full", "age", "kind", "hold", "wait",
                 "req", "open", "done", "free", "alloc", "slot", "entry", "idx", "index", "we", "en",
                 "pushes", "reads", "banks", "lanes"}

ident = r"[A-Za-z_]\w*"
operand = r"[!~]?" + ident + r"(?:\[[^\]]*\])*"


def split_comment(line):
    position = line.find("//")
    if position < 0:
        return line.rstrip("\n"), ""
    return line[:position], line[position:].rstrip("\n")


def balanced(text):
    depth = 0
    for char in text:
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
            if depth < 0:
                return False
    return depth == 0


def top_level(text, start, stops):
    depth = 0
    for position in range(start, len(text)):
        char = text[position]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            if depth == 0:
                return position
            depth -= 1
        elif depth == 0 and char in stops:
            return position
    return len(text)


def occurrences(pattern, text, begin):
    return [m for m in re.finditer(pattern, text) if m.start() >= begin]


def mutate(operator, code, region, reset_line, whole, choose, lead_binary=True):
    # None where the operator does not fit the line
    if operator == "cond_invert":
        m = re.match(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*)\((.*)\)(\s*begin)?\s*$", code)
        if not m or not balanced(m.group(2)):
            return None
        return "%s(!(%s))%s" % (m.group(1), m.group(2), m.group(3) or "")
    if operator == "reset_drop":
        return "" if reset_line and whole else None
    if reset_line:
        return None
    if operator == "eq_ne":
        hits = occurrences(r"(?<![=!<>])(==|!=)(?!=)", code, region)
        if not hits:
            return None
        m = choose(hits)
        return code[:m.start()] + ("!=" if m.group(1) == "==" else "==") + code[m.end():]
    if operator == "land_lor":
        hits = occurrences(r"&&|\|\|", code, region)
        if not hits:
            return None
        m = choose(hits)
        return code[:m.start()] + ("||" if m.group(0) == "&&" else "&&") + code[m.end():]
    if operator == "and_or":
        hits = occurrences(r"(?<![&|~^])[&|](?![&|=])", code, region)
        if not hits:
            return None
        m = choose(hits)
        return code[:m.start()] + ("|" if m.group(0) == "&" else "&") + code[m.end():]
    if operator == "or_drop":
        tail = r"(?=\s*(?:$|[);|?,]))"
        hits = occurrences(r"\s*(?<![|])(?:\|\||\|)(?![|=])\s*" + operand + tail, code, region)
        hits = [m for m in hits if re.search(r"[\w)\]}']\s*$", code[max(region, 0):m.start()])
                or (lead_binary and re.match(r"^\s*$", code[:m.start()]))]
        if not hits:
            return None
        m = choose(hits)
        return code[:m.start()] + code[m.end():]
    if operator == "inc_dec":
        hits = occurrences(r"(?<=\s)([+-])(\s+(?:\d+'[bdh])?1)(?![\w'\[])(?!\)\s*\{)", code, region)
        if not hits:
            return None
        m = choose(hits)
        sign = "-" if m.group(1) == "+" else "+"
        return code[:m.start()] + sign + m.group(2) + code[m.end():]
    if operator == "mux_swap":
        question = code.find("?", region)
        if question < 0:
            return None
        colon = top_level(code, question + 1, ":?")
        if colon >= len(code) or code[colon] != ":":
            return None
        end = top_level(code, colon + 1, ";?,")
        if end < len(code) and code[end] == "?":
            return None
        first = code[question + 1:colon]
        second = code[colon + 1:end]
        if not first.strip() or not second.strip():
            return None
        return (code[:question + 1] + " " + second.strip() + " : " + first.strip()
                + code[end:])
    if operator == "lt_le":
        hits = occurrences(r"(?<![<>=!])(<=|>=|<|>)(?![<>=])", code, region)
        hits = [m for m in hits if not code[:m.start()].endswith("-")]
        if not hits:
            return None
        m = choose(hits)
        swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
        return code[:m.start()] + swap[m.group(1)] + code[m.end():]
    if operator == "const_val":
        if not whole or region <= 0:
            return None
        rhs = code[region:].strip().rstrip(";").strip()
        if re.fullmatch(r"(\d+'[bdh])?[0-9a-fA-F_]+|\{[^{}]*\{1'b[01]\}\}|[A-Z_0-9]+", rhs):
            return None
        value = choose(["1'b0", "1'b1"])
        return code[:region] + " " + value + ";"
    if operator == "not_drop":
        hits = occurrences(r"(?<![\w)\]])[!~](?=[\w(])", code, region)
        if not hits:
            return None
        m = choose(hits)
        return code[:m.start()] + code[m.end():]
    raise ValueError(operator)


def parse(path):
    lines = open(path).read().split("\n")
    widths = {}
    for line in lines:
        code, _ = split_comment(line)
        m = re.match(r"^\s*(?:input|output|inout)?\s*(?:wire|reg)\s*(?:signed\s*)?(\[[^\]]+\])?\s*("
                     + ident + r")\s*(\[[^\]]+\])?\s*[=;,]", code)
        if m:
            widths[m.group(2)] = (m.group(1) is not None, m.group(3) is not None)

    # reset branches and the flops they clear
    reset_lines = set()
    reset_names = set()
    depth = None
    for number, line in enumerate(lines, 1):
        code, _ = split_comment(line)
        if depth is None:
            if re.match(r"^\s*if\s*\(\s*[!~]\s*rst\w*\s*\)\s*begin", code):
                depth = 1
            continue
        for word in re.findall(r"\b(?:begin|end)\b", code):
            depth += 1 if word == "begin" else -1
            if depth == 0:
                break
        if depth == 0:
            depth = None
            continue
        m = re.match(r"^\s*(" + ident + r")\s*(?:\[[^\]]*\])*\s*<=", code)
        if m:
            reset_lines.add(number)
            reset_names.add(m.group(1))

    candidates = []
    in_block = False
    open_statement = None
    statement_kind = "data"
    previous = ""
    for number, line in enumerate(lines, 1):
        code, comment = split_comment(line)
        if in_block:
            if "*/" in code:
                in_block = False
            continue
        if "/*" in code:
            if "*/" not in code:
                in_block = True
            continue
        stripped = code.strip()
        if not stripped:
            continue
        lead_binary = re.search(r"[\w)\]}']$", previous) is not None
        previous = stripped
        target = None
        region = -1
        decision = False
        continued = False
        whole = stripped.endswith(";")
        if re.match(r"^if\s*\(\s*[!~]\s*rst\w*\s*\)", stripped):
            open_statement = None
            continue
        if re.match(r"^(end\s+)?(else\s+)?if\b", stripped):
            decision = True
            region = code.find("(")
            close = top_level(code, region + 1, "")
            if code[close + 1:].strip() not in ("", "begin"):
                open_statement = None
                continue
        elif re.match(r"^(for|case|casez|always|module|endmodule|`|generate|genvar|integer|localparam|parameter|input|output|inout|\.|\)|#)", stripped):
            open_statement = None
            continue
        else:
            m = (re.match(r"^\s*assign\s+(" + ident + r")[^=]*?=(?!=)", code)
                 or re.match(r"^\s*(?:wire|reg)\s*(?:signed\s*)?(?:\[[^\]]+\])?\s*(" + ident + r")\s*=(?!=)", code)
                 or re.match(r"^\s*(?:[\w']+\s*(?:,\s*[\w']+\s*)*:\s*)?(" + ident + r")\s*(?:\[[^\]]*\])*\s*(?:<=|=)(?!=)", code))
            if m:
                target = m.group(1)
                region = m.end()
                open_statement = None if whole else target
            elif open_statement is not None and not re.match(r"^(wire|reg)\b", stripped):
                target = open_statement
                continued = True
                region = 0
                if whole:
                    open_statement = None
            else:
                continue
        if target is not None and target in ("begin", "end", "else", "default"):
            continue
        if decision:
            kind = "control"
        elif continued:
            kind = statement_kind
        else:
            packed, unpacked = widths.get(target, (True, True))
            indexed = re.search(re.escape(target) + r"\s*\[[^\]:]*\]\s*(<=|=)", code) is not None
            one_bit = not packed or (indexed and not unpacked)
            stem = re.sub(r"_(next|nxt|d)$", "", target)
            words = set(target.lower().split("_"))
            words |= {word[:-1] for word in words if word.endswith("s")}
            if one_bit:
                kind = "control"
            elif words & DATA_WORDS:
                kind = "data"
            elif words & CONTROL_WORDS or target in reset_names or stem in reset_names:
                kind = "control"
            else:
                kind = "data"
            statement_kind = kind
        reset_line = number in reset_lines
        applicable = []
        for operator in OPERATORS:
            if mutate(operator, code, region, reset_line, whole, lambda items: items[0],
                      lead_binary) is not None:
                applicable.append(operator)
        if applicable:
            candidates.append((number, kind, code, comment, region, reset_line, whole, lead_binary,
                               applicable))
    return lines, candidates



def read_table(path):
    rows = []
    if os.path.exists(path):
        for line in open(path).read().split("\n"):
            if line and not line.startswith("#") and not line.startswith("id\t"):
                rows.append(line.split("\t"))
    return rows


def shuffled(kind, entries):
    pool = os.path.join(work, kind + ".txt")
    with open(pool, "w") as out:
        out.write("\n".join(sorted(entries)) + "\n")
    return subprocess.run(
        ["shuf", "--random-source=" + os.path.join(work, kind + ".rand"), pool],
        check=True, capture_output=True, text=True).stdout.split()


def make_row(seed, parsed, path, number):
    lines, (number, kind, code, comment, region, reset_line, whole, lead_binary,
            applicable) = parsed[(path, number)]
    old = lines[number - 1]
    rng = random.Random("%s:%s:%s" % (seed, path, old.strip()))
    # a constant is the crudest fault, so it is used only where nothing else fits
    finer = [operator for operator in applicable if operator != "const_val"]
    operator = rng.choice(finer or applicable)
    new_code = mutate(operator, code, region, reset_line, whole, rng.choice, lead_binary)
    if operator == "reset_drop":
        new = ""
    else:
        new = new_code.rstrip() + (" " + comment if comment else "")
    name = os.path.basename(path)
    return [unit_of[name], path, str(number), old, new, operator, kind, test_of[name], "-"]


def shipped_files(lists):
    names = set()
    for listing in lists:
        names |= {os.path.basename(line.strip()) for line in open(listing) if line.strip()}
    return sorted(names)


def parse_file(name, parsed, pools):
    if name in skip_files:
        sys.exit("draw: rtl/%s is never drawn" % name)
    if name not in unit_of:
        sys.exit("draw: no unit or test named for rtl/%s" % name)
    path = "rtl/" + name
    lines, candidates = parse(path)
    for candidate in candidates:
        parsed[(path, candidate[0])] = (lines, candidate)
        pools[candidate[1]].append("%s:%d" % (path, candidate[0]))
    return path


def main():
    seed = sys.argv[2]
    table = "dv/mutants/mutants.tsv"
    rows = read_table(table)
    taken = {(row[2], row[4]) for row in rows}
    added = []
    note = ""

    if sys.argv[3] == "--add":
        quotas = []
        for item in sys.argv[4:]:
            name, count = item.rsplit(":", 1)
            quotas.append((name, int(count)))
        if not quotas:
            sys.exit("draw: --add needs file:count")
        shipped = shipped_files(["rtl/spw_l1d_train.f", "rtl/spw_l1d_infer.f"])
        drawn = {row[2] for row in rows}
        for name, count in quotas:
            if name not in shipped:
                sys.exit("draw: rtl/%s is in neither shipped build" % name)
            if "rtl/" + name in drawn:
                sys.exit("draw: rtl/%s already has rows" % name)
            parsed = {}
            pools = {"control": [], "data": []}
            path = parse_file(name, parsed, pools)
            want = {"control": count // 2, "data": count - count // 2}
            for kind in ("control", "data"):
                for entry in shuffled(kind, pools[kind]):
                    if want[kind] <= 0:
                        break
                    number = int(entry.rsplit(":", 1)[1])
                    row = make_row(seed, parsed, path, number)
                    if (path, row[3]) in taken:
                        continue
                    added.append(row)
                    taken.add((path, row[3]))
                    want[kind] -= 1
                if want[kind] > 0:
                    sys.exit("draw: rtl/%s has too few %s lines" % (name, kind))
        note = "# Rows {first} to {last} added by dv/mutants/draw.sh --add %s with seed %s.\n" % (
            " ".join(sys.argv[4:]), seed)
    else:
        total = int(sys.argv[3])
        want = {"control": total // 2, "data": total - total // 2}
        for row in rows:
            want[row[7]] -= 1
        parsed = {}
        pools = {"control": [], "data": []}
        shipped = [line.strip() for line in open("rtl/spw_l1d_train.f") if line.strip()]
        for name in sorted(os.path.basename(path) for path in shipped):
            if name not in skip_files:
                parse_file(name, parsed, pools)
        for kind in ("control", "data"):
            for entry in shuffled(kind, pools[kind]):
                if want[kind] <= 0:
                    break
                path, number = entry.rsplit(":", 1)
                row = make_row(seed, parsed, path, int(number))
                if (path, row[3]) in taken:
                    continue
                added.append(row)
                taken.add((path, row[3]))
                want[kind] -= 1

    first = 1 + max([int(row[0]) for row in rows] or [0])
    with open(table, "a") as out:
        if not rows:
            out.write(HEADER.format(seed=seed))
            out.write("id\tunit\tfile\tline\told\tnew\toperator\tclass\ttest\twaiver\n")
        if note and added:
            out.write(note.format(first=first, last=first + len(added) - 1))
        for offset, row in enumerate(added):
            out.write("\t".join(["%d" % (first + offset)] + row) + "\n")
    print("draw: %d rows added, %d in the table" % (len(added), len(rows) + len(added)))


HEADER = """\
# Deliberate test bugs. Every row is a one-line fault planted in a copy of the
# RTL by dv/mutants/run.sh to show that the named test notices it. None of
# these changes belongs in the design.
# Drawn by dv/mutants/draw.sh with seed {seed}. Columns are tab-separated.
# A row leaves the table only if it does not build or its line is gone, and
# later draws only add rows. The waiver column holds "-" or the reason.
"""

main()
EOF
