#!/usr/bin/env python3
"""Mutant draw."""

import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

EXCLUDED = {"bza_awc_top.v", "bza_gc_top.v", "bza_rr_top.v", "bza_ram_1r1w.v", "bza_ram_1rw.v", "bza_fifo.v",
            "bza_sync.v"}

# Unit test of each file
# The shadow map script takes its seed list, and one seed is enough here.
# The collector's flash port has no unit test, so its mutants run the
# collector's top-level tests that drive every command class. Its output
# stage runs under the mover's unit test, which freezes the mover with remap
# requests shown and waiting. Bzura-RR's output unit has no unit test either,
# so its mutants run the top-level tests that end jobs with every result
# status, hold both output streams back and check the error log and counters.
ARGUMENTS = {"dv/unit/shadow_map/run.sh": "1",
             "dv/gc_tb/run_tests.sh": "^gc_(smoke|relocate_answers|copy_program_fail|erase_head|unknown_tags)$",
             "dv/rr_tb/run_tests.sh":
                 "^rr_(smoke|soft_order|soft_read_fail|iteration_limits|wrong_length|hold_outputs)$"}
TESTS = [
    (r"bza_(apply|ap_\w+)\.v", "dv/unit/apply/run.sh"),
    (r"bza_axi_port\.v", "dv/unit/axi_port/run.sh"),
    (r"bza_(commit_seq|cs_gc|journal_wr|jw_\w+|crc32c)\.v", "dv/unit/journal/run.sh"),
    (r"bza_cpl_arb\.v", "dv/unit/cpl_arb/run.sh"),
    (r"bza_csr(_errlog)?\.v", "dv/unit/csr/run.sh"),
    (r"bza_(intake|shadow_map|sm_\w+|prog_tracker|pt_\w+)\.v", "dv/unit/shadow_map/run.sh"),
    (r"bza_l2p_read\.v", "dv/unit/l2p_read/run.sh"),
    (r"bza_pwr_ctl\.v", "dv/unit/pwr_ctl/run.sh"),
    (r"bza_(range_lock|rl_\w+)\.v", "dv/unit/range_lock/run.sh"),
    (r"bza_reg_slice\.v", "dv/unit/reg_slice/run.sh"),
    (r"bza_rel_arb\.v", "dv/unit/rel_arb/run.sh"),
    (r"bza_(replay|rp_\w+)\.v", "dv/unit/replay/run.sh"),
    (r"bza_gc_table(_\w+)?\.v", "dv/unit/gc_table/run.sh"),
    (r"bza_gc_select\.v", "dv/unit/gc_select/run.sh"),
    (r"bza_gc_(scan|axi_rd)\.v", "dv/unit/gc_scan/run.sh"),
    (r"bza_gc_move\.v", "dv/unit/gc_move/run.sh"),
    (r"bza_gc_erase(_\w+)?\.v", "dv/unit/gc_erase/run.sh"),
    (r"bza_gc_csr(_\w+)?\.v", "dv/unit/gc_csr/run.sh"),
    (r"bza_gc_flash\.v", "dv/gc_tb/run_tests.sh"),
    (r"bza_gc_out_stage\.v", "dv/unit/gc_move/run.sh"),
    (r"bza_rr_ldpc(_\w+)?\.v", "dv/unit/rr_ldpc/run.sh"),
    (r"bza_rr_(sense(_\w+)?|load)\.v", "dv/unit/rr_sense/run.sh"),
    (r"bza_rr_(job|seq|hist)\.v", "dv/unit/rr_seq/run.sh"),
    (r"bza_rr_csr(_\w+)?\.v", "dv/unit/rr_csr/run.sh"),
    (r"bza_rr_out\.v", "dv/rr_tb/run_tests.sh"),
]

SKIP_START = re.compile(
    r"^(input|output|inout|reg|integer|genvar|localparam|parameter|module|endmodule|`|"
    r"generate|endgenerate|always|initial|function|endfunction|task|endtask|case|casez|"
    r"endcase|default|begin|end|for|\.|\)|\$)\b|^[.)]")
CONDITION = re.compile(r"^(end\s+)?(else\s+)?if\s*\((.*)\)\s*(begin)?$")
ASSIGN = re.compile(
    r"^(assign\s+|wire\s+(\[[^\]]*\]\s*)?)?"
    r"(\{?\s*[A-Za-z_]\w*(\s*\[[^\]]*\])*(\s*,\s*[A-Za-z_]\w*(\s*\[[^\]]*\])*)*\s*\}?)"
    r"\s*(<=|=)\s*(.*)$")

# Name parts that mark control rather than data
CONTROL_STEMS = (
    "valid", "ready", "state", "st", "en", "enable", "cnt", "count", "ptr", "fire", "grant",
    "busy", "done", "req", "ack", "stall", "full", "empty", "run", "hold", "pend", "credit",
    "start", "stop", "freeze", "quiesce", "last", "sel", "lock", "wait", "idle", "phase",
    "take", "push", "pop", "kill", "flush", "err", "fatal", "retry", "mode", "active",
    "avail", "go", "hit", "match", "prefer", "turn", "left", "remain", "level", "seen",
    "armed", "issue", "accept", "need", "can", "allow", "drop", "first", "open", "wrap",
    "act", "room", "fits", "abort", "allocated", "picked", "load", "clear", "irq")
DATA_WORDS = {
    "tag", "data", "ppa", "ppas", "addr", "beat", "crc", "seq", "lpn", "row", "rows", "chunk",
    "len", "aux", "reason", "id", "mask", "status", "slots", "group", "age", "lba", "lane",
    "word", "value", "code", "summary", "info", "header", "sum"}


def is_control(target, one_bit):
    base = re.sub(r"\[[^\]]*\]", "", target).strip("{} ")
    names = [name.strip() for name in base.split(",")]
    words = [word for name in names for word in name.lower().split("_")]
    if any(word in DATA_WORDS for word in words):
        return False
    if len(names) == 1 and "[" not in target and names[0] in one_bit:
        return True
    return any(word.startswith(stem) for word in words for stem in CONTROL_STEMS
               if len(stem) > 2 or word == stem)


def mask_brackets(text):
    """Blank out bracketed index and part-select text so operators skip it."""
    out = []
    depth = 0
    for char in text:
        if char == "[":
            depth += 1
        out.append(char if depth == 0 else " ")
        if char == "]":
            depth -= 1
    return "".join(out)


def binary_at(text, pos):
    """True when the operator at pos has an operand on its left."""
    left = text[:pos].rstrip()
    return bool(left) and (left[-1].isalnum() or left[-1] in "_)]}'")


def replace_at(text, pos, old, new):
    return text[:pos] + new + text[pos + len(old):]


# Fixed operator list, tried in order on the expression part of a line
def op_eq_ne(expr, masked):
    for match in re.finditer(r"(?<![=!<>])(==|!=)(?!=)", masked):
        swap = "!=" if match.group(1) == "==" else "=="
        return replace_at(expr, match.start(), match.group(1), swap)
    return None


def op_and_or(expr, masked):
    pos = masked.find("&&")
    return replace_at(expr, pos, "&&", "||") if pos >= 0 else None


def op_or_and(expr, masked):
    pos = masked.find("||")
    return replace_at(expr, pos, "||", "&&") if pos >= 0 else None


def op_relational(expr, masked):
    for match in re.finditer(r"(?<![<>=!])(<=|>=|<|>)(?![<>=])", masked):
        swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[match.group(1)]
        return replace_at(expr, match.start(), match.group(1), swap)
    return None


def constant_operands(masked, pos):
    left = re.search(r"([\w']+)\s*$", masked[:pos])
    right = re.match(r"\s*([\w']+)", masked[pos + 1:])
    constant = re.compile(r"[A-Z0-9_']+|\d+'[bdh][0-9a-fA-F_]+")
    return bool(left and right and constant.fullmatch(left.group(1))
                and constant.fullmatch(right.group(1)))


def op_plus_minus(expr, masked):
    for match in re.finditer(r"(?<![+:])\+(?![+:])", masked):
        if binary_at(masked, match.start()) and not constant_operands(masked, match.start()):
            return replace_at(expr, match.start(), "+", "-")
    return None


def op_minus_plus(expr, masked):
    for match in re.finditer(r"(?<![-:])-(?![-:>])", masked):
        if binary_at(masked, match.start()) and not constant_operands(masked, match.start()):
            return replace_at(expr, match.start(), "-", "+")
    return None


def op_const_bit(expr, masked):
    match = re.search(r"1'b[01]", masked)
    if not match:
        return None
    swap = "1'b1" if match.group(0) == "1'b0" else "1'b0"
    return replace_at(expr, match.start(), match.group(0), swap)


def op_drop_not(expr, masked):
    match = re.search(r"!(?!=)", masked)
    return replace_at(expr, match.start(), "!", "") if match else None


def op_invert_condition(expr, masked, kind):
    if kind != "condition":
        return None
    return "!(" + expr + ")"


def op_or_to_and(expr, masked):
    for match in re.finditer(r"(?<![|])\|(?![|])", masked):
        if binary_at(masked, match.start()):
            return replace_at(expr, match.start(), "|", "&")
    return None


def op_and_to_or(expr, masked):
    for match in re.finditer(r"(?<![&])&(?![&])", masked):
        if binary_at(masked, match.start()):
            return replace_at(expr, match.start(), "&", "|")
    return None


def op_bit_index(expr, masked):
    match = re.search(r"(?<=[\w\]])\[(\d+)\]", expr)
    if not match:
        return None
    index = int(match.group(1))
    other = index - 1 if index > 0 else 1
    return expr[:match.start(1)] + str(other) + expr[match.end(1):]


def op_drop_tilde(expr, masked):
    pos = masked.find("~")
    return replace_at(expr, pos, "~", "") if pos >= 0 else None


def op_invert_value(expr, masked, kind):
    if kind != "statement":
        return None
    return "~(" + expr + ")"


OPERATORS = [
    ("eq-ne", op_eq_ne),
    ("and-or", op_and_or),
    ("or-and", op_or_and),
    ("relational", op_relational),
    ("plus-minus", op_plus_minus),
    ("minus-plus", op_minus_plus),
    ("const-bit", op_const_bit),
    ("drop-not", op_drop_not),
    ("invert-condition", op_invert_condition),
    ("bitwise-or-and", op_or_to_and),
    ("bitwise-and-or", op_and_to_or),
    ("bit-index", op_bit_index),
    ("drop-tilde", op_drop_tilde),
    ("invert-value", op_invert_value),
]


def mutate(expr, kind):
    masked = mask_brackets(expr)
    for name, function in OPERATORS:
        if function in (op_invert_condition, op_invert_value):
            new = function(expr, masked, kind)
        else:
            new = function(expr, masked)
        if new is not None and new != expr:
            return name, new
    return None, None


def strip_comment(line):
    return line.split("//", 1)[0].rstrip()


def candidates(path):
    """Yield (line number, class, operator, old, new) for each line with logic."""
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    one_bit = set()
    for raw in lines:
        declaration = re.match(r"^\s*(input|output)?\s*(wire|reg)\s+([A-Za-z_]\w*)\s*[;=]", raw)
        if declaration:
            one_bit.add(declaration.group(3))
    reset_indent = None
    in_ports = False
    in_instance = False
    in_block_comment = False
    statement_class = None
    for number, raw in enumerate(lines, 1):
        text = strip_comment(raw).strip()
        if in_block_comment:
            if "*/" in text:
                in_block_comment = False
            continue
        if text.startswith("/*"):
            in_block_comment = "*/" not in text
            continue
        if not text:
            continue
        indent = len(raw) - len(raw.lstrip())

        # Skip reset values
        if reset_indent is not None:
            if indent > reset_indent:
                continue
            reset_indent = None
        if re.fullmatch(r"if\s*\(\s*!\s*rst_n\s*\)\s*begin", text):
            reset_indent = indent
            continue
        if text.startswith("module "):
            in_ports = True
        if in_ports:
            if text.endswith(");"):
                in_ports = False
            continue
        if re.match(r"^bza_\w+\s*(#\(|\w+\s*\()", text) or text.startswith("bza_"):
            in_instance = True
        if in_instance:
            if text.endswith(");"):
                in_instance = False
            continue

        # Continue a statement split over lines
        if statement_class is not None:
            kind = "fragment"
            cls = statement_class
            if text.endswith(";"):
                statement_class = None
            body = text.rstrip(";")
            name, new = mutate(body, kind)
            if name and name != "invert-value":
                yield number, cls, name, text, new + (";" if text.endswith(";") else "")
            continue

        if SKIP_START.match(text) and not CONDITION.match(text):
            continue
        if text == "end else begin" or text == "else begin":
            continue

        condition = CONDITION.match(text)
        if condition:
            cond = condition.group(3)
            name, new = mutate(cond, "condition")
            if name:
                yield number, "control", name, text, text.replace("(" + cond + ")", "(" + new + ")", 1)
            continue

        if text.startswith("wire") and "=" not in text:
            continue
        assign = ASSIGN.match(text)
        if not assign:
            continue
        target = assign.group(3)
        rhs = assign.group(8)
        if target.startswith("unused"):
            continue
        boolean = "?" not in rhs and re.search(r"&&|\|\||==|!=|<|>", mask_brackets(rhs))
        cls = "control" if boolean or is_control(target, one_bit) else "data"
        if not text.endswith(";"):
            statement_class = cls
            name, new = mutate(rhs, "fragment")
            if name and name != "invert-value":
                yield number, cls, name, text, text[:assign.start(8)] + new
            continue
        expr = rhs[:-1].rstrip()
        name, new = mutate(expr, "statement")
        if name:
            yield number, cls, name, text, text[:assign.start(8)] + new + ";"


def test_for(filename):
    for pattern, script in TESTS:
        if re.fullmatch(pattern, filename):
            return script
    return None


def random_source(seed, path):
    with open(path, "wb") as handle:
        for block in range(1 << 15):
            handle.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())


def shuffle(items, count, seed, workdir):
    listing = os.path.join(workdir, "list.txt")
    source = os.path.join(workdir, "random.bin")
    with open(listing, "w", encoding="utf-8") as handle:
        handle.write("".join(item + "\n" for item in items))
    random_source(seed, source)
    result = subprocess.run(["shuf", "-n", str(count), "--random-source=" + source, listing],
                            check=True, capture_output=True, text=True)
    return result.stdout.split()


def main():
    parser = argparse.ArgumentParser(description="Draw mutant lines from the RTL")
    parser.add_argument("--root", default=".", help="repository root")
    parser.add_argument("--seed", default="bzura-awc", help="seed of the shuf random source")
    parser.add_argument("--control", type=int, default=15, help="control lines to draw")
    parser.add_argument("--data", type=int, default=15, help="data lines to draw")
    parser.add_argument("--first-id", type=int, default=1)
    parser.add_argument("--files", nargs="+", metavar="FILE",
                        help="draw only from these files of rtl/ (default every file)")
    parser.add_argument("--list", action="store_true", help="print every candidate and stop")
    args = parser.parse_args()

    rtl = os.path.join(args.root, "rtl")
    files = sorted(name for name in os.listdir(rtl)
                   if re.fullmatch(r"bza_\w+\.v", name) and name not in EXCLUDED)
    if args.files:
        unknown = sorted(set(args.files) - set(files))
        if unknown:
            sys.exit(f"draw: not a drawable file of rtl/: {' '.join(unknown)}")
        files = sorted(args.files)
    table = {}
    for name in files:
        if test_for(name) is None:
            sys.exit(f"draw: no test is known for rtl/{name}")
        for number, cls, operator, old, new in candidates(os.path.join(rtl, name)):
            table[f"rtl/{name}:{number}"] = (cls, operator, old, new)

    if args.list:
        for key, (cls, operator, old, new) in table.items():
            print(f"{key}\t{cls}\t{operator}\t{old}\t{new}")
        return
    print(f"draw: {len(table)} candidate lines in {len(files)} files", file=sys.stderr)

    picked = []
    with tempfile.TemporaryDirectory() as workdir:
        for cls, count in (("control", args.control), ("data", args.data)):
            keys = [key for key, row in table.items() if row[0] == cls]
            print(f"draw: {len(keys)} {cls} lines, drawing {count}", file=sys.stderr)
            if count > 0:
                picked += shuffle(keys, count, f"{args.seed}:{cls}", workdir)

    for offset, key in enumerate(picked):
        path, number = key.split(":")
        cls, operator, old, new = table[key]
        test = test_for(os.path.basename(path))
        fields = [f"m{args.first_id + offset:02d}", path, number, cls, operator, old, new, test,
                  ARGUMENTS.get(test, "-"), "-"]
        print("\t".join(fields))


if __name__ == "__main__":
    main()
