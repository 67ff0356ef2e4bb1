#!/usr/bin/env python3
"""Line, branch and cover point summary of one block"""

import argparse
import os
import re
import subprocess
import sys
from collections import defaultdict

# Cover points of each block's verification plan, as checker file and cover label
COLLECTOR_POINTS = [
    ("a victim rescanned", "bza_gc_erase_chk.sv", "c_rescan"),
    ("a victim STUCK", "bza_gc_erase_chk.sv", "c_stuck"),
    ("an erase waiting on HEAD_SEQ", "bza_gc_erase_chk.sv", "c_head_held"),
    ("a full in-flight table", "bza_gc_move_chk.sv", "c_table_full"),
    ("the in-flight table full at MAX_INFLIGHT", "bza_gc_move_chk.sv", "c_limit_reached"),
    ("a full erase-wait queue", "bza_gc_erase_chk.sv", "c_queue_full"),
    ("back-to-back updates of one entry", "bza_gc_table_chk.sv", "c_back_to_back"),
    ("a LANDED answer before its release", "bza_gc_erase_chk.sv", "c_landed_before_release"),
    ("a LANDED answer after its release", "bza_gc_erase_chk.sv", "c_landed_after_release"),
]

READ_RECOVERY_POINTS = [
    ("a full job table", "bza_rr_job_chk.sv", "c_table_full"),
    ("all four sense banks busy in one loader wait", "bza_rr_sense_chk.sv", "c_banks_busy_loader_waits"),
    ("a decoder read waiting on a pending column", "bza_rr_ldpc_chk.sv", "c_pending_stall"),
    ("two read-modify-writes of one count row back to back", "bza_rr_sense_chk.sv", "c_row_rmw_back_to_back"),
    ("a RETRY_OK result", "bza_rr_out_chk.sv", "c_result_retry_ok"),
    ("a SOFT_OK result", "bza_rr_out_chk.sv", "c_result_soft_ok"),
    ("an UNCORRECTABLE result", "bza_rr_out_chk.sv", "c_result_uncorrectable"),
    ("a READ_FAIL result", "bza_rr_out_chk.sv", "c_result_read_fail"),
    ("a hard decode failing at HARD_ITER", "bza_rr_ldpc_chk.sv", "c_hard_iter_limit"),
    ("a soft decode failing at SOFT_ITER", "bza_rr_ldpc_chk.sv", "c_soft_iter_limit"),
    ("a stray beat before fl_idle", "bza_rr_sense_chk.sv", "c_stray_before_fl_idle"),
    ("a stray beat after fl_idle", "bza_rr_sense_chk.sv", "c_stray_after_fl_idle"),
    ("both posterior banks held with the output buffer full", "bza_rr_out_chk.sv", "c_banks_held_buffer_full"),
    ("a history hit", "bza_rr_job_chk.sv", "c_history_hit"),
]

BLOCKS = {
    "gc": ("collector", COLLECTOR_POINTS),
    "rr": ("read-recovery", READ_RECOVERY_POINTS),
}


def relative(path, root):
    return path[len(root):] if path.startswith(root) else path


def read_file_list(path):
    files = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#")[0].strip()
            if line and not line.startswith("+"):
                files.append(line)
    return files


def read_exclusions(path, files, block, problems):
    """Return the exclusions as [file, first, last, arm, instance, reason, points, reached]."""
    exclusions = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split(None, 2)
            match = re.fullmatch(r"(\d+)(?:-(\d+))?(?::(\w+))?", fields[1]) if len(fields) > 1 else None
            if len(fields) < 3 or not match:
                problems.append(f"exclusions line {number}: expected FILE LINE[-LINE][:ARM] [@INSTANCE] REASON")
                continue
            if fields[0] not in files:
                problems.append(f"exclusions line {number}: {fields[0]} is not in the {block} build")
                continue
            instance = None
            reason = fields[2]
            if reason.startswith("@"):
                instance, _, reason = reason.partition(" ")
                instance = instance[1:]
            if not reason.strip():
                problems.append(f"exclusions line {number}: no reason given")
                continue
            first = int(match.group(1))
            last = int(match.group(2) or first)
            exclusions.append([fields[0], first, last, match.group(3), instance, reason.strip(), 0, 0])
    return exclusions


def filter_points(data, kept, root, exclusions):
    """Copy the coverage data without the excluded points."""
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(data, encoding="latin-1") as source, open(kept, "w", encoding="latin-1") as target:
        for text in source:
            match = pattern.match(text.rstrip("\n"))
            if match:
                fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
                exclusion = excluded_by(exclusions, relative(fields.get("f", ""), root), fields)
                if exclusion:
                    exclusion[6] += 1
                    exclusion[7] += int(match.group(2)) > 0
                    continue
            target.write(text)


def read_info(path, root):
    """Return per file the line hits and the branch points of an lcov file."""
    lines = defaultdict(dict)
    branches = defaultdict(list)
    current = None
    with open(path) as handle:
        for text in handle:
            text = text.rstrip("\n")
            if text.startswith("SF:"):
                current = relative(text[3:], root)
            elif text.startswith("DA:"):
                line, hits = text[3:].split(",")[:2]
                line = int(line)
                lines[current][line] = max(lines[current].get(line, 0), int(hits))
            elif text.startswith("BRDA:"):
                line, _block, arm, hits = text[5:].split(",")
                branches[current].append((int(line), arm, 0 if hits == "-" else int(hits)))
    return lines, branches


def read_user_covers(path, root):
    """Return the hits of each cover property, summed over its instances."""
    hits = defaultdict(int)
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="latin-1") as handle:
        for text in handle:
            match = pattern.match(text.rstrip("\n"))
            if not match:
                continue
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
            if fields.get("t") != "user":
                continue
            name = relative(fields.get("f", ""), root).split("/")[-1]
            hits[(name, fields.get("o", ""))] += int(match.group(2))
    return hits


def excluded_by(exclusions, file, fields):
    if fields.get("t") not in ("line", "branch"):
        return None
    line = int(fields.get("l", 0))
    for exclusion in exclusions:
        name, first, last, arm, instance = exclusion[:5]
        if name != file or not first <= line <= last:
            continue
        if arm is not None and fields.get("o") != arm:
            continue
        if instance is not None and instance not in fields.get("h", ""):
            continue
        return exclusion
    return None


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--block", choices=sorted(BLOCKS), default="gc")
    parser.add_argument("--root", required=True)
    parser.add_argument("--minimum", type=float, required=True)
    parser.add_argument("--files", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--data", required=True)
    parser.add_argument("--kept", required=True)
    options = parser.parse_args()
    root = options.root.rstrip("/") + "/"
    block, cover_points = BLOCKS[options.block]
    problems = []

    # Drop the excluded points and convert the rest
    files = read_file_list(options.files)
    exclusions = read_exclusions(options.exclusions, files, block, problems)
    filter_points(options.data, options.kept + ".dat", root, exclusions)
    converted = subprocess.run(["verilator_coverage", "--write-info", options.kept + ".info", options.kept + ".dat"])
    if converted.returncode != 0:
        print("coverage: the kept points could not be converted")
        return 1
    lines, branches = read_info(options.kept + ".info", root)

    # Sum each file of the build
    rows = []
    totals = [0, 0, 0, 0]
    for file in files:
        if file not in lines and file not in branches:
            with open(os.path.join(root, file)) as handle:
                procedural = re.search(r"\balways\b|\binitial\b", handle.read())
            if procedural:
                problems.append(f"{file} has no coverage data")
            else:
                print(f"{file} has no procedural code and no coverage points")
            continue
        counts = [len(lines[file]), sum(hits > 0 for hits in lines[file].values()),
                  len(branches[file]), sum(hits > 0 for _, _, hits in branches[file])]
        totals = [total + count for total, count in zip(totals, counts)]
        rows.append((percent(counts[1], counts[0]), percent(counts[3], counts[2]), counts[0], counts[2], file))

    print("  line%  branch% lines branches  file")
    for row in sorted(rows):
        print("%6.1f %6.1f %5d %5d  %s" % row)

    # Report the exclusions, each of which must match only unreached points
    excluded = sum(exclusion[6] for exclusion in exclusions)
    print(f"{excluded} coverage points excluded by {len(exclusions)} exclusions")
    for name, first, last, arm, instance, reason, points, reached in exclusions:
        where = f"{name}:{first}" + (f"-{last}" if last != first else "") + (f" {arm}" if arm else "")
        where += f" in {instance}" if instance else ""
        print(f"  {where} ({points} point{'' if points == 1 else 's'}): {reason}")
        if points == 0:
            problems.append(f"exclusion {where} matches no coverage point")
        if reached:
            problems.append(f"exclusion {where} holds {reached} points that were reached")

    line_total = percent(totals[1], totals[0])
    branch_total = percent(totals[3], totals[2])
    print("%s RTL lines %.1f%% (%d of %d), branches %.1f%% (%d of %d), required %g%%" %
          (block, line_total, totals[1], totals[0], branch_total, totals[3], totals[2], options.minimum))
    if line_total < options.minimum or branch_total < options.minimum:
        problems.append(f"line or branch coverage below {options.minimum:g}%")

    # Check the plan's cover points
    covers = read_user_covers(options.data, root)
    print("cover points of the verification plan:")
    for case, file, label in cover_points:
        hits = covers.get((file, label))
        if hits is None:
            problems.append(f"cover point {label} is not in the coverage data")
            print(f"  {'MISSING':>9s} {label:26s} {case}")
            continue
        print(f"  {hits:9d} {label:26s} {case}")
        if hits == 0:
            problems.append(f"cover point {label} ({case}) was not reached")
    planned = {(file, label) for _, file, label in cover_points}
    others = [key for key in covers if key not in planned]
    missed = sorted(f"{file}:{label}" for file, label in others if covers[(file, label)] == 0)
    print(f"other cover properties: {len(others) - len(missed)} of {len(others)} reached")
    for name in missed:
        print(f"  not reached: {name}")

    for problem in problems:
        print(f"coverage: {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
