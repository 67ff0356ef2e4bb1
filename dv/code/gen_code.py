#!/usr/bin/env python3
"""Bzura-RR code generator."""

import argparse
import os
import random
import sys

DEFAULT_SEED = 20261221
ROW_MAX = 32

# Full code and the small code of the proofs
FULL = {"z": 64, "layers": 16, "info": 128, "entries": 417}
SMALL = {"z": 4, "layers": 8, "info": 16, "entries": None}

# Decoder timing used to estimate the stalls
# Phase 2 of a layer issues its first entry PHASE2_START cycles after the
# layer's last phase-1 read, or after the previous layer's phase 2, and each
# entry lands WRITE_DELAY cycles after its issue. A read may follow a write one
# cycle later.
PHASE2_START = 5
WRITE_DELAY = 5


class CodeError(Exception):
    pass


def check(condition, message):
    if not condition:
        raise CodeError(message)


def parity_col(info, layers, k):
    return info + (k % layers)


# Parity part
def parity_entries(z, layers, info, rng):
    middle = layers // 2 - 1
    shift0 = rng.randrange(1, z)
    rows = [dict() for _ in range(layers)]
    rows[0][parity_col(info, layers, 0)] = shift0
    rows[middle][parity_col(info, layers, 0)] = 0
    rows[layers - 1][parity_col(info, layers, 0)] = shift0
    for k in range(1, layers):
        rows[k - 1][parity_col(info, layers, k)] = 0
        rows[k][parity_col(info, layers, k)] = 0
    return rows


def cyclic_distance(a, b, layers):
    d = abs(a - b) % layers
    return min(d, layers - d)


def makes_four_cycle(rows, shifts, z):
    """Return True when a new column with these shifts closes a 4-cycle."""
    diffs = {}
    for layer, new_shift in shifts.items():
        for other, shift in rows[layer].items():
            diffs.setdefault(other, []).append((new_shift - shift) % z)
    return any(len(d) != len(set(d)) for d in diffs.values())


# Information part
def add_info_columns(rows, z, layers, info, rng):
    degree = [0] * layers
    triples = []
    for a in range(layers):
        for b in range(a + 1, layers):
            for c in range(b + 1, layers):
                if min(cyclic_distance(a, b, layers), cyclic_distance(b, c, layers),
                       cyclic_distance(a, c, layers)) >= 2:
                    triples.append((a, b, c))
    for col in range(info):
        placed = False
        for _ in range(2000):
            low = min(sum(degree[l] for l in t) for t in triples)
            choices = [t for t in triples if sum(degree[l] for l in t) <= low + 1]
            triple = rng.choice(choices)
            for _ in range(50):
                shifts = {layer: rng.randrange(z) for layer in triple}
                if not makes_four_cycle(rows, shifts, z):
                    for layer, shift in shifts.items():
                        rows[layer][col] = shift
                        degree[layer] += 1
                    placed = True
                    break
            if placed:
                break
        if not placed:
            return False
    return True


# Entry order
def order_layer(rows, layer, layers, info, rng, shuffle):
    """Order one layer for the decoder's overlap.

    The parity column shared with the next layer comes first, so that its
    phase-2 write lands early, and the one shared with the previous layer
    comes last, so that its phase-1 read comes late. Of the rest, columns that
    the layer two ahead also reads come first and columns that the layer two
    behind writes come last, because only those pairs can meet in the
    pipeline. Ties are broken at random.
    """
    next_col = parity_col(info, layers, layer + 1)
    prev_col = parity_col(info, layers, layer)
    ahead = set(rows[(layer + 2) % layers])
    behind = set(rows[(layer - 2) % layers])
    rest = [c for c in rows[layer] if c not in (next_col, prev_col)]
    rng.shuffle(rest)

    def key(col):
        return (0 if col in ahead else 1) + (1 if col in behind else 0)

    if not shuffle:
        rest.sort(key=key)
    return [next_col] + rest + [prev_col]


# Rule checks
def check_rules(z, layers, info, rows, order, expected_entries):
    cols = info + layers
    middle = layers // 2 - 1
    weight = [0] * cols
    for layer in range(layers):
        check(len(rows[layer]) <= ROW_MAX, f"layer {layer} has {len(rows[layer])} entries")
        # Keep each layer longer than the decoder's four-cycle state prefetch
        check(len(rows[layer]) >= 5, f"layer {layer} has fewer than 5 entries")
        for col, shift in rows[layer].items():
            check(0 <= col < cols and 0 <= shift < z, f"entry ({col}, {shift}) out of range")
            weight[col] += 1
    for col in range(info):
        check(weight[col] == 3, f"information column {col} has weight {weight[col]}")

    # Parity part
    p0 = parity_col(info, layers, 0)
    p0_layers = sorted(l for l in range(layers) if p0 in rows[l])
    check(p0_layers == [0, middle, layers - 1], f"p0 in layers {p0_layers}")
    check(rows[0][p0] != 0 and rows[0][p0] == rows[layers - 1][p0], "p0 shifts in layers 0 and last differ or are 0")
    check(rows[middle][p0] == 0, "p0 shift in the middle layer is not 0")
    for k in range(1, layers):
        pk = parity_col(info, layers, k)
        pk_layers = sorted(l for l in range(layers) if pk in rows[l])
        check(pk_layers == [k - 1, k], f"p{k} in layers {pk_layers}")
        check(rows[k - 1][pk] == 0 and rows[k][pk] == 0, f"p{k} shift not 0")

    # Adjacent layers share exactly their parity column
    for layer in range(layers):
        nxt = (layer + 1) % layers
        shared = set(rows[layer]) & set(rows[nxt])
        check(shared == {parity_col(info, layers, layer + 1)},
              f"layers {layer} and {nxt} share {sorted(shared)}")

    # No 4-cycle
    col_entries = [dict() for _ in range(cols)]
    for layer in range(layers):
        for col, shift in rows[layer].items():
            col_entries[col][layer] = shift
    for a in range(cols):
        for b in range(a + 1, cols):
            common = sorted(set(col_entries[a]) & set(col_entries[b]))
            diffs = [(col_entries[a][l] - col_entries[b][l]) % z for l in common]
            check(len(diffs) == len(set(diffs)), f"4-cycle through columns {a} and {b}")

    # Order
    total = 0
    for layer in range(layers):
        check(sorted(order[layer]) == sorted(rows[layer]), f"layer {layer} order is not a permutation")
        check(order[layer][0] == parity_col(info, layers, layer + 1), f"layer {layer} does not start with its next-layer column")
        check(order[layer][-1] == parity_col(info, layers, layer), f"layer {layer} does not end with its previous-layer column")
        total += len(order[layer])
    if expected_entries is not None:
        check(total == expected_entries, f"{total} entries, expected {expected_entries}")


# Encoder self-check
def rotate_word(bits, shift, z):
    return [bits[(i + shift) % z] for i in range(z)]


def check_encoding(z, layers, info, rows, rng, words):
    middle = layers // 2 - 1
    p0 = parity_col(info, layers, 0)
    for _ in range(words):
        word = [[rng.randrange(2) for _ in range(z)] for _ in range(info)] + [[0] * z for _ in range(layers)]

        # Sum each layer over the information columns
        lam = []
        for layer in range(layers):
            acc = [0] * z
            for col, shift in rows[layer].items():
                if col < info:
                    acc = [x ^ y for x, y in zip(acc, rotate_word(word[col], shift, z))]
            lam.append(acc)

        # Solve p0 from the sum of all layers, then back-substitute
        total = [0] * z
        for acc in lam:
            total = [x ^ y for x, y in zip(total, acc)]
        word[p0] = total
        for k in range(1, layers):
            acc = list(lam[k - 1])
            if p0 in rows[k - 1]:
                acc = [x ^ y for x, y in zip(acc, rotate_word(word[p0], rows[k - 1][p0], z))]
            if k - 1 >= 1:
                acc = [x ^ y for x, y in zip(acc, word[parity_col(info, layers, k - 1)])]
            word[parity_col(info, layers, k)] = acc
        check(middle > 0, "middle layer is layer 0")

        # Check every parity equation
        for layer in range(layers):
            syn = [0] * z
            for col, shift in rows[layer].items():
                syn = [x ^ y for x, y in zip(syn, rotate_word(word[col], shift, z))]
            check(not any(syn), f"encoded word breaks layer {layer}")


# Overlap estimate
def iteration_cycles(order, layers, iterations=3):
    """Cycles of one iteration with reads that wait on pending writes."""
    written = {}
    time = 0
    stalls = 0
    starts = []
    phase2_free = 0
    for _ in range(iterations):
        starts.append(time)
        for layer in range(layers):
            for col in order[layer]:
                ready = written.get(col, -1) + 1
                if ready > time:
                    stalls += ready - time
                    time = ready
                time += 1
            issue = max(time - 1 + PHASE2_START, phase2_free)
            for j, col in enumerate(order[layer]):
                written[col] = issue + j + WRITE_DELAY
            phase2_free = issue + len(order[layer])
    return starts[-1] - starts[-2], stalls


# Output files
def header_lines(prefix, seed, small, shuffle=False):
    option = (" --small" if small else "") + (" --shuffle" if shuffle else "")
    return [f"{prefix} Generated by dv/code/gen_code.py{option} --seed {seed}. Do not edit.",
            f"{prefix} Rerun the script to change the code."]


def write_verilog(path, z, layers, info, order, seed, small, shuffle):
    entries = [(layer, col, shift, j == 0, j == len(order[layer]) - 1)
               for layer in range(layers) for j, (col, shift) in enumerate(order[layer])]
    cols = info + layers
    index_w = max(1, (len(entries) - 1).bit_length())
    layer_w = max(1, (layers - 1).bit_length())
    col_w = max(1, (cols - 1).bit_length())
    shift_w = max(1, (z - 1).bit_length())
    lines = header_lines("//", seed, small, shuffle) + [""]
    lines += ["// Code size",
              f"localparam integer BZA_RR_CODE_Z = {z};",
              f"localparam integer BZA_RR_CODE_LAYERS = {layers};",
              f"localparam integer BZA_RR_CODE_COLS = {cols};",
              f"localparam integer BZA_RR_ENTRIES = {len(entries)};",
              f"localparam integer BZA_RR_ENTRY_W = {index_w};",
              f"localparam integer BZA_RR_ENTRY_LAYER_W = {layer_w};",
              f"localparam integer BZA_RR_ENTRY_COL_W = {col_w};",
              f"localparam integer BZA_RR_ENTRY_SHIFT_W = {shift_w};",
              f"localparam integer BZA_RR_ENTRY_BITS = {layer_w + col_w + shift_w + 2};",
              "",
              "// Entry record fields",
              "localparam integer BZA_RR_ENTRY_LAST_BIT = 0;",
              "localparam integer BZA_RR_ENTRY_FIRST_BIT = 1;",
              "localparam integer BZA_RR_ENTRY_SHIFT_LSB = 2;",
              f"localparam integer BZA_RR_ENTRY_COL_LSB = {2 + shift_w};",
              f"localparam integer BZA_RR_ENTRY_LAYER_LSB = {2 + shift_w + col_w};",
              ""]
    lines += ["// Entry record: layer, column, shift, first, last",
              "function automatic [BZA_RR_ENTRY_BITS-1:0] bza_rr_code_entry;",
              "  input [BZA_RR_ENTRY_W-1:0] index;",
              "  begin",
              "    case (index)"]
    for i, (layer, col, shift, first, last) in enumerate(entries):
        lines.append(f"      {index_w}'d{i}: bza_rr_code_entry = {{{layer_w}'d{layer}, {col_w}'d{col}, "
                     f"{shift_w}'d{shift}, 1'b{int(first)}, 1'b{int(last)}}};")
    lines += ["      default: bza_rr_code_entry = {BZA_RR_ENTRY_BITS{1'b0}};",
              "    endcase",
              "  end",
              "endfunction"]
    os.makedirs(os.path.dirname(path), exist_ok=True)
    with open(path, "w") as f:
        f.write("\n".join(lines) + "\n")


def write_header(path, z, layers, info, order, seed, small, shuffle):
    entries = [(layer, col, shift) for layer in range(layers) for col, shift in order[layer]]
    lines = header_lines("//", seed, small, shuffle) + [""]
    lines += ["#ifndef RR_CODE_TABLE_H", "#define RR_CODE_TABLE_H", "",
              f"#define RR_CODE_Z {z}",
              f"#define RR_CODE_LAYERS {layers}",
              f"#define RR_CODE_COLS {info + layers}",
              f"#define RR_CODE_INFO_COLS {info}",
              f"#define RR_CODE_ENTRIES {len(entries)}",
              "",
              "// Entries in processing order: layer, column, shift",
              "struct rr_code_entry {",
              "  int layer;",
              "  int column;",
              "  int shift;",
              "};",
              "",
              "static const struct rr_code_entry rr_code_table[RR_CODE_ENTRIES] = {"]
    for layer, col, shift in entries:
        lines.append(f"    {{{layer}, {col}, {shift}}},")
    lines += ["};", "", "#endif"]
    os.makedirs(os.path.dirname(path), exist_ok=True)
    with open(path, "w") as f:
        f.write("\n".join(lines) + "\n")


def write_rst(path, layers, order, seed, small, shuffle):
    width = 66
    lines = header_lines("..", seed, small, shuffle) + [""]
    rule = "=====  =======  " + "=" * width
    lines += [rule, "Layer  Entries  Column:shift of each entry, in processing order", rule]
    for layer in range(layers):
        cells = [f"{col}:{shift}" for col, shift in order[layer]]
        rows = [[]]
        for cell in cells:
            if rows[-1] and len(", ".join(rows[-1] + [cell])) + 1 > width:
                rows.append([])
            rows[-1].append(cell)
        for i, row in enumerate(rows):
            text = ", ".join(row) + ("," if i < len(rows) - 1 else "")
            first = f"{layer:<5}  {len(cells):<7}" if i == 0 else " " * 14
            lines.append(f"{first}  {text}")
    lines.append(rule)
    os.makedirs(os.path.dirname(path), exist_ok=True)
    with open(path, "w") as f:
        f.write("\n".join(lines) + "\n")


def build(seed, spec, shuffle):
    z, layers, info = spec["z"], spec["layers"], spec["info"]
    rng = random.Random(seed)
    for attempt in range(200):
        rows = parity_entries(z, layers, info, rng)
        if add_info_columns(rows, z, layers, info, rng):
            rows = [{c: s for c, s in row.items()} for row in rows]
            order = []
            for layer in range(layers):
                cols = order_layer(rows, layer, layers, info, rng, shuffle)
                order.append([(c, rows[layer][c]) for c in cols])
            return rows, order, attempt
    raise CodeError("no code found in 200 attempts")


def main():
    parser = argparse.ArgumentParser(description="Generate Bzura-RR's LDPC code tables.")
    parser.add_argument("--seed", type=int, default=DEFAULT_SEED)
    parser.add_argument("--small", action="store_true", help="write the small code of the proofs")
    parser.add_argument("--root", default=os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
    parser.add_argument("--words", type=int, default=8, help="random words encoded in the self-check")
    parser.add_argument("--shuffle", action="store_true",
                        help="leave the middle of each layer in random order, for hazard tests")
    parser.add_argument("--out", help="write the tables into this folder instead")
    args = parser.parse_args()
    spec = SMALL if args.small else FULL
    z, layers, info = spec["z"], spec["layers"], spec["info"]
    root = os.path.abspath(args.root)

    try:
        # Build and check the code
        print(f"gen_code: seed {args.seed}, Z = {z}, {layers} x {info + layers}")
        rows, order, attempt = build(args.seed, spec, args.shuffle)
        check_rules(z, layers, info, rows, [[c for c, _ in o] for o in order], spec["entries"])
        weights = [len(o) for o in order]
        print(f"gen_code: {sum(weights)} entries after {attempt + 1} attempts, layers of {min(weights)} to {max(weights)}")

        # Prove the structure encodable
        check_encoding(z, layers, info, rows, random.Random(args.seed + 1), args.words)
        print(f"gen_code: {args.words} random words encoded, every parity equation holds")

        # Estimate the overlap
        cycles, stalls = iteration_cycles([[c for c, _ in o] for o in order], layers)
        print(f"gen_code: about {cycles} cycles an iteration, {stalls} read stalls over three iterations")
    except CodeError as err:
        print(f"gen_code: FAILED: {err}", file=sys.stderr)
        return 1

    # Write the tables
    # The small code of the proofs is not documented, so it gets no RST table.
    if args.out:
        vh = os.path.join(os.path.abspath(args.out), "bza_rr_code.vh")
        hdr = os.path.join(os.path.abspath(args.out), "rr_code_table.h")
        rst = os.path.join(os.path.abspath(args.out), "rr_code_table.rst")
    elif args.small:
        vh = os.path.join(root, "dv", "code", "small", "bza_rr_code.vh")
        hdr = os.path.join(root, "dv", "code", "small", "rr_code_table.h")
        rst = None
    else:
        vh = os.path.join(root, "rtl", "include", "bza_rr_code.vh")
        hdr = os.path.join(root, "dv", "rr_model", "rr_code_table.h")
        rst = os.path.join(root, "doc", "rr_code_table.rst")
    write_verilog(vh, z, layers, info, order, args.seed, args.small, args.shuffle)
    write_header(hdr, z, layers, info, order, args.seed, args.small, args.shuffle)
    written = [vh, hdr]
    if rst:
        write_rst(rst, layers, order, args.seed, args.small, args.shuffle)
        written.append(rst)
    if not args.out:
        written = [os.path.relpath(path, root) for path in written]
    print(f"gen_code: wrote {', '.join(written)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
