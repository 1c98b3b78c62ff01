#!/bin/bash
# usage: dv/mutants/draw.sh [total]              (from the repository root)
#        dv/mutants/draw.sh --add file:count ...
set -euo pipefail
SEED=${SEED:-speedwell-l1d-mutants-1}
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# seeded byte streams for shuf, as in the coreutils manual
for kind in control data; do
  openssl enc -aes-256-ctr -pass pass:"$SEED-$kind" -nosalt </dev/zero 2>/dev/null |
    head -c 1048576 >"$work/$kind.rand" || true
done

python3 - "$work" "$SEED" "$@" <<'EOF'
import os
import random
import re
import subprocess
import sys

work, seed, args = sys.argv[1], sys.argv[2], sys.argv[3:]
table = "dv/mutants/mutants.tsv"

# unit and killing test of every file that can be drawn
units = {
    "spw_fe.v": ("front_end", "random_mixed_1"),
    "spw_bank.v": ("bank_array", "unit:bank_array"),
    "spw_bank_array.v": ("bank_array", "unit:bank_array"),
    "spw_xbar.v": ("bank_array", "unit:bank_array"),
    "spw_tag_arb.v": ("tag_pipeline", "random_fences"),
    "spw_tag_pipe.v": ("tag_pipeline", "random_fences"),
    "spw_tag_store.v": ("tag_pipeline", "random_fences"),
    "spw_plru.v": ("tag_pipeline", "random_mixed_1"),
    "spw_mshr.v": ("mshr_file", "unit:tag_mshr"),
    "spw_park_pool.v": ("mshr_file", "unit:tag_mshr"),
    "spw_fill_stage.v": ("mshr_file", "unit:tag_mshr"),
    "spw_wb.v": ("write_back", "unit:wb_fence"),
    "spw_wt.v": ("write_back", "infer:random_fences"),
    "spw_write_hold.v": ("write_back", "unit:wb_fence"),
    "spw_fence.v": ("fence", "unit:wb_fence"),
    "spw_amo.v": ("fence", "amo_mixed"),
    "spw_amo_alu.v": ("fence", "unit:amo_alu"),
    "spw_regs.v": ("regs_l2_port", "carve_apb"),
    "spw_axi_port.v": ("regs_l2_port", "unit:axi_port"),
    "spw_l2_mux.v": ("regs_l2_port", "random_l2_err"),
    "spw_l2_port.v": ("regs_l2_port", "rst_l2_mid"),
    "spw_rst_sync.v": ("regs_l2_port", "reset_first_cycle"),
}
never = {"spw_sram_1r1w.v", "spw_sram_1rw_be.v", "spw_core.v", "spw_l1d_train.v",
         "spw_l1d_infer.v", "spw_l1d_shell.v"}

operators = ["cond_invert", "eq_ne", "land_lor", "and_or", "or_drop", "inc_dec", "mux_swap",
             "lt_le", "const_val", "reset_drop", "not_drop"]
swaps = {
    "eq_ne": (r"(?<![=!<>])(==|!=)(?!=)", {"==": "!=", "!=": "=="}),
    "land_lor": (r"&&|\|\|", {"&&": "||", "||": "&&"}),
    "and_or": (r"(?<![&|~^])[&|](?![&|=])", {"&": "|", "|": "&"}),
    "inc_dec": (r"(?<=\s)[+-](?=\s+(\d+'[bdh])?1(?![\w'\[]))", {"+": "-", "-": "+"}),
    "lt_le": (r"(?<![<>=!-])(<=|>=|<|>)(?![<>=])", {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}),
    "not_drop": (r"(?<![\w)\]])[!~](?=[\w(])", {"!": "", "~": ""}),
    "or_drop": (r"\s*(?<!\|)\|\|?\s*[!~]?[A-Za-z_]\w*(\[[^\]]*\])*(?=\s*[);?,])", None),
}

# a wide target is data when its name carries payload, control when it names a pointer,
# count, grant or select, or is cleared by reset
data_words = {"data", "wdata", "rdata", "addr", "address", "line", "tag", "set", "way", "row", "be",
              "wbe", "mask", "strb", "wstrb", "scope", "id", "epoch", "word", "payload", "image",
              "block", "value", "operand", "result"}
control_words = {"valid", "ready", "grant", "win", "ptr", "head", "tail", "next", "count", "used",
                 "rot", "sel", "select", "state", "credit", "avail", "ack", "hit", "pend", "busy",
                 "take", "give", "empty", "full", "age", "kind", "hold", "wait", "req", "open",
                 "done", "free", "alloc", "slot", "entry", "idx", "index", "we", "en", "pushes",
                 "reads", "banks", "lanes"}


def mutate(operator, code, start, in_reset, pick):
    if operator == "cond_invert":
        m = re.match(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*)\((.*)\)(\s*begin)?\s*$", code)
        return m and "%s(!(%s))%s" % (m.group(1), m.group(2), m.group(3) or "")
    if operator == "reset_drop":
        return "" if in_reset else None
    if in_reset or start < 0:
        return None
    if operator in swaps:
        pattern, replace = swaps[operator]
        hits = [m for m in re.finditer(pattern, code) if m.start() >= start]
        if not hits:
            return None
        m = pick(hits)
        return code[:m.start()] + (replace[m.group(0)] if replace else "") + code[m.end():]
    if operator == "mux_swap":
        m = re.search(r"\?\s*([^?:;]+?)\s*:\s*([^?:;]+?)\s*;", code[start:])
        return m and code[:start + m.start()] + "? %s : %s;" % (m.group(2), m.group(1))
    if operator == "const_val":
        rhs = code[start:].strip().rstrip(";").strip()
        if re.fullmatch(r"(\d+'[bdh])?[0-9a-fA-F_]+|\{[^{}]*\{1'b[01]\}\}|[A-Z_0-9]+", rhs):
            return None
        return code[:start] + " " + pick(["1'b0", "1'b1"]) + ";"


# one-line conditions and assignments, each with its class
def candidates(path):
    lines = open(path).read().split("\n")
    codes = [re.sub(r"//.*", "", line).rstrip() for line in lines]
    one_bit = set()
    for code in codes:
        m = re.match(r"^\s*(input|output)?\s*(wire|reg|logic)\s+(signed\s+)?(\w+)\s*[=;,]", code)
        if m:
            one_bit.add(m.group(4))
    found = []
    reset_depth = 0
    cleared = set()
    for number, code in enumerate(codes, 1):
        text = code.strip()
        if reset_depth:
            reset_depth += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
        if re.match(r"^if\s*\(\s*[!~]\s*rst\w*\s*\)\s*begin", text):
            reset_depth = 1
            continue
        in_reset = reset_depth > 0
        if re.match(r"^(end\s+)?(else\s+)?if\s*\(.*\)(\s*begin)?$", text):
            kind, start, target = "control", -1, None
        else:
            m = re.match(r"^\s*(assign\s+|(wire|reg)\s*(signed\s*)?(\[[^\]]+\])?\s*)?(\w+)\s*(\[[^\]]*\])*\s*(<=|=)(?!=)[^;]*;$", code)
            if not m or m.group(5) in ("begin", "end", "else", "default", "for", "localparam", "parameter"):
                continue
            target = m.group(5)
            start = code.index(m.group(7), m.start(5)) + len(m.group(7))
            words = set(target.lower().split("_"))
            words |= {word[:-1] for word in words if word.endswith("s")}
            if in_reset:
                cleared.add(target)
            if target in one_bit:
                kind = "control"
            elif words & data_words:
                kind = "data"
            elif words & control_words or target in cleared:
                kind = "control"
            else:
                kind = "data"
        fits = [op for op in operators if mutate(op, code, start, in_reset, lambda items: items[0]) is not None]
        if fits:
            found.append((number, kind, start, in_reset, fits))
    return lines, codes, found


def row(path, lines, codes, number, start, in_reset, fits):
    old = lines[number - 1]
    choose = random.Random("%s:%s:%s" % (seed, path, old.strip())).choice
    # a constant is the crudest fault, so it is used only where nothing else fits
    operator = choose([op for op in fits if op != "const_val"] or fits)
    new = mutate(operator, codes[number - 1], start, in_reset, choose)
    comment = old[len(codes[number - 1]):].strip()
    if new and comment:
        new += " " + comment
    unit, test = units[os.path.basename(path)]
    return [unit, path, str(number), old, new, operator, kind_of[(path, number)], test, "-"]


def shuffled(kind, entries):
    with open(os.path.join(work, kind + ".txt"), "w") as pool:
        pool.write("".join(entry + "\n" for entry in sorted(entries)))
    return subprocess.run(["shuf", "--random-source=" + os.path.join(work, kind + ".rand"),
                           os.path.join(work, kind + ".txt")],
                          check=True, capture_output=True, text=True).stdout.split()


def draw(names, want):
    pools = {"control": [], "data": []}
    for name in names:
        if name in never or name not in units:
            sys.exit("draw: rtl/%s is never drawn or names no unit and test" % name)
        path = "rtl/" + name
        lines, codes, found = candidates(path)
        for number, kind, start, in_reset, fits in found:
            parsed[(path, number)] = (lines, codes, start, in_reset, fits)
            kind_of[(path, number)] = kind
            pools[kind].append("%s:%d" % (path, number))
    added = []
    for kind in ("control", "data"):
        for entry in shuffled(kind, pools[kind]):
            if want[kind] <= 0:
                break
            path, number = entry.rsplit(":", 1)
            lines, codes, start, in_reset, fits = parsed[(path, int(number))]
            new_row = row(path, lines, codes, int(number), start, in_reset, fits)
            if (path, new_row[3]) not in taken:
                added.append(new_row)
                taken.add((path, new_row[3]))
                want[kind] -= 1
        if want[kind] > 0:
            sys.exit("draw: too few %s lines in %s" % (kind, " ".join(names)))
    return added


rows = [line.split("\t") for line in open(table).read().split("\n")
        if line and not line.startswith("#") and not line.startswith("id\t")] if os.path.exists(table) else []
taken = {(r[2], r[4]) for r in rows}
parsed, kind_of = {}, {}
added, note = [], ""
if args and args[0] == "--add":
    shipped = {os.path.basename(line.strip()) for listing in ("rtl/spw_l1d_train.f", "rtl/spw_l1d_infer.f")
               for line in open(listing) if line.strip()}
    for item in args[1:]:
        name, count = item.rsplit(":", 1)
        if name not in shipped or any(r[2] == "rtl/" + name for r in rows):
            sys.exit("draw: rtl/%s is in neither build or already has rows" % name)
        added += draw([name], {"control": int(count) // 2, "data": int(count) - int(count) // 2})
    note = "# Rows {first} to {last} added by dv/mutants/draw.sh %s with seed %s.\n" % (" ".join(args), seed)
else:
    total = int(args[0]) if args else 30
    want = {"control": total // 2, "data": total - total // 2}
    for r in rows:
        want[r[7]] -= 1
    names = sorted({os.path.basename(line.strip()) for line in open("rtl/spw_l1d_train.f") if line.strip()} - never)
    added = draw(names, want)

first = 1 + max([int(r[0]) for r in rows] or [0])
with open(table, "a") as out:
    if not rows:
        out.write("# Deliberate test bugs, planted one at a time in a copy of the RTL by dv/mutants/run.sh.\n"
                  "# None of them belongs in the design. Drawn by dv/mutants/draw.sh with seed %s.\n"
                  "# A row leaves only if it does not build or its line is gone, and later draws only\n"
                  "# add rows. The waiver column holds \"-\" or the reason.\n" % seed)
        out.write("id\tunit\tfile\tline\told\tnew\toperator\tclass\ttest\twaiver\n")
    if note and added:
        out.write(note.format(first=first, last=first + len(added) - 1))
    for offset, new_row in enumerate(added):
        out.write("\t".join([str(first + offset)] + new_row) + "\n")
print("draw: %d rows added, %d in the table" % (len(added), len(rows) + len(added)))
EOF
