#!/usr/bin/env python3
# Port declarations for the reset testbench

import re
import sys

CLOCK = "clk"
RESET = "rst_n"
# Match the bare words, because AXI names run the channel into them (axi_awvalid)
CONTROL_SUFFIXES = ("valid", "ready")

# Name the checked outputs of each top
# Every output that ends in valid or ready is checked as well. "named" must
# all be present, and "low" are held low in reset besides those outputs.
# "idle_high" are the inputs driven high, all others are driven low.
# The collector runs past the end of its table sweep (about 1,030 cycles), so
# the readies that rise there are seen too. The read-recovery block sees
# fl_idle high, so its request input opens after reset.
BLOCKS = {
    "bza_awc_top": {
        "named": ("quiesce_done", "irq", "pready", "pslverr"),
        "low": ("pready",),
        "idle_high": ("power_fail_n",),
        "run_cycles": 200,
    },
    "bza_gc_top": {
        "named": ("rel_ready", "seal_ready", "free_valid", "grant_ready", "bad_valid", "fcmd_valid",
                  "fcpl_ready", "remap_req_valid", "remap_rsp_ready", "fence_req", "axi_arvalid",
                  "axi_rready", "irq", "pready", "pslverr"),
        "low": ("pready", "fence_req"),
        "idle_high": ("power_fail_n",),
        "run_cycles": 1200,
    },
    "bza_rr_top": {
        "named": ("req_ready", "cmd_valid", "rd_ready", "dout_valid", "res_valid", "irq", "pready",
                  "pslverr"),
        "low": ("pready",),
        "idle_high": ("fl_idle",),
        "run_cycles": 200,
    },
}


def fail(message):
    print(f"top_ports: {message}", file=sys.stderr)
    sys.exit(1)


def read_ports(path, top):
    with open(path) as handle:
        text = handle.read()

    # Find the port list of the top module
    header = re.search(r"\bmodule\s+" + re.escape(top) + r"\s*\(([^;]*)\)\s*;", text)
    if not header:
        fail(f"no module {top} in {path}")
    names = [name.strip() for name in header.group(1).split(",") if name.strip()]
    body = text[header.end():]
    end = re.search(r"\bendmodule\b", body)
    body = body[:end.start()] if end else body

    # Read the direction and width of each port
    ports = {}
    declaration = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+|reg\s+)?(?:\[(\d+):(\d+)\]\s*)?([^;]+);",
                             re.MULTILINE)
    for match in declaration.finditer(body):
        direction, msb, lsb, listed = match.groups()
        width = abs(int(msb) - int(lsb)) + 1 if msb is not None else 1
        for name in listed.split(","):
            ports[name.strip()] = (direction, width)

    # Refuse a port list that the declarations do not match
    missing = [name for name in names if name not in ports]
    if missing:
        fail(f"ports without a declaration: {' '.join(missing)}")
    extra = [name for name in ports if name not in names]
    if extra:
        fail(f"declarations outside the port list: {' '.join(extra)}")
    return [(name, *ports[name]) for name in names]


def write_include(top, block, ports, out):
    inputs = [(name, width) for name, direction, width in ports if direction == "input"]
    outputs = [(name, width) for name, direction, width in ports if direction == "output"]
    inouts = [name for name, direction, _ in ports if direction == "inout"]
    if inouts:
        fail(f"inout ports are not supported: {' '.join(inouts)}")
    input_names = [name for name, _ in inputs]
    idle_high = block["idle_high"]
    for name in (CLOCK, RESET, *idle_high):
        if name not in input_names:
            fail(f"input {name} is missing")
    controls = [(name, width) for name, width in outputs
                if name in block["named"] or name.endswith(CONTROL_SUFFIXES)]
    output_names = [name for name, _ in outputs]
    for name in block["named"]:
        if name not in output_names:
            fail(f"output {name} is missing")

    def packed(width):
        return f" [{width - 1}:0]" if width > 1 else ""

    lines = [f"// Ports of the design under test, {len(inputs)} inputs and {len(outputs)} outputs", ""]
    lines.append(f"`define RESET_X_TOP {top}")
    lines.append("")

    # Declare the port signals
    lines += [f"logic{packed(width)} {name};" for name, width in inputs]
    lines += [f"wire{packed(width)} {name};" for name, width in outputs]
    lines.append("")
    lines.append(f"localparam int RUN_CYCLES = {block['run_cycles']};")
    lines.append(f"localparam int CONTROL_OUTPUTS = {len(controls)};")
    lines.append("localparam string CONTROL_NAMES = \"" + " ".join(name for name, _ in controls) + "\";")
    lines.append("")

    # Drive every other input to its idle value
    lines.append("task automatic drive_idle();")
    for name, width in inputs:
        if name in (CLOCK, RESET):
            continue
        lines.append(f"  {name} = '{1 if name in idle_high else 0};")
    lines.append("endtask")
    lines.append("")

    # Count and report the unknown control outputs
    lines.append("task automatic check_controls(input int cycle, input string phase, inout int unknown);")
    for name, _ in controls:
        lines.append(f"  if ($isunknown({name})) begin")
        lines.append("    unknown++;")
        lines.append(f"    if (unknown <= REPORT_LIMIT) $error(\"cycle %0d %s: {name} is %b\", cycle, phase, {name});")
        lines.append("  end")
    lines.append("endtask")
    lines.append("")

    # Report handshake outputs that are not low in reset
    lines.append("task automatic check_low_in_reset(input int cycle, input string phase, inout int high);")
    for name, _ in controls:
        if not name.endswith(CONTROL_SUFFIXES) and name not in block["low"]:
            continue
        lines.append(f"  if ({name} !== 1'b0) begin")
        lines.append("    high++;")
        lines.append(f"    if (high <= REPORT_LIMIT) $error(\"cycle %0d %s: {name} is %b in reset\", cycle, phase, {name});")
        lines.append("  end")
    lines.append("endtask")

    with open(out, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return controls


def main():
    if len(sys.argv) != 4:
        print("usage: top_ports.py NETLIST TOP OUT.svh", file=sys.stderr)
        sys.exit(2)
    netlist, top, out = sys.argv[1:]
    if top not in BLOCKS:
        fail(f"no control outputs are listed for {top}")
    ports = read_ports(netlist, top)
    controls = write_include(top, BLOCKS[top], ports, out)
    if not controls:
        fail("no control outputs found")
    print(f"top_ports: {len(ports)} ports, checking {len(controls)} control outputs: "
          + " ".join(name for name, _ in controls))


if __name__ == "__main__":
    main()
