#!/usr/bin/env python3
"""Reset of one unit netlist from X in Icarus: every control output known."""
import argparse
import glob
import os
import re
import subprocess
import sys

CONTROL = re.compile(r"valid|ready|irq|interrupt|(^|_)(re|we|en)(_|$)")
PERIOD_NS = 2.604
RESET_CYCLES = 8
SETTLE_CYCLES = 4


def ports(netlists, top):
    body = None
    for netlist in netlists:
        with open(netlist) as f:
            body = re.search(r"^module\s+" + re.escape(top) + r"\b(.*?)^endmodule", f.read(),
                             re.S | re.M)
        if body:
            break
    if not body:
        sys.exit(f"gate-xreset: module {top} not found in {' '.join(netlists)}")
    found = []
    for direction, msb, lsb, name in re.findall(
            r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s*)?(\w+)\s*;", body.group(1), re.M):
        width = abs(int(msb) - int(lsb)) + 1 if msb else 1
        found.append((direction, name, width))
    return found


def testbench(top, port_list):
    lines = ["`timescale 1ns/10ps", "module cl_xreset_tb;", "  reg clk_i = 1'b0;",
             "  reg rst_ni = 1'b0;"]
    for direction, name, width in port_list:
        if name in ("clk_i", "rst_ni"):
            continue
        kind = "reg" if direction == "input" else "wire"
        lines.append(f"  {kind} [{width - 1}:0] {name};")
    lines.append(f"  {top} u_dut (")
    lines.append(",\n".join(f"    .{name}({name})" for _, name, _ in port_list))
    lines.append("  );")
    lines.append(f"  always #{PERIOD_NS / 2} clk_i = ~clk_i;")

    # State starts at X, inputs held at zero as by a neighbour in reset
    lines.append("  integer unknown = 0;")
    lines.append("  initial begin")
    for direction, name, width in port_list:
        if direction == "input" and name not in ("clk_i", "rst_ni"):
            lines.append(f"    {name} = '0;")
    lines.append(f"    repeat ({RESET_CYCLES}) @(negedge clk_i);")
    lines.append("    rst_ni = 1'b1;")
    lines.append(f"    repeat ({SETTLE_CYCLES}) @(negedge clk_i);")
    for direction, name, width in port_list:
        if direction != "output":
            continue
        kind = "control" if CONTROL.search(name) else "data"
        lines.append(f"    if ((^{name}) === 1'bx) begin")
        lines.append(f"      $display(\"unknown {kind} {name} %b\", {name});")
        if kind == "control":
            lines.append("      unknown = unknown + 1;")
        lines.append("    end else $display(\"known {} {}\");".format(kind, name))
    lines.append("    $display(\"unknown control outputs: %0d\", unknown);")
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True, help="netlist files, space separated")
    parser.add_argument("--top", required=True)
    parser.add_argument("--cells", required=True)
    parser.add_argument("--models", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    os.makedirs(args.out, exist_ok=True)
    netlists = args.netlist.split()
    port_list = ports(netlists, args.top)
    tb = os.path.join(args.out, "cl_xreset_tb.v")
    with open(tb, "w") as f:
        f.write(testbench(args.top, port_list))

    models = sorted(glob.glob(os.path.join(args.models, "*.sv")))
    sim = os.path.join(args.out, "sim.vvp")
    compile_cmd = ["iverilog", "-g2012", "-o", sim, "-s", "cl_xreset_tb", tb, *netlists,
                   *args.cells.split(), *models]
    with open(os.path.join(args.out, "iverilog.log"), "w") as log:
        if subprocess.run(compile_cmd, stdout=log, stderr=subprocess.STDOUT).returncode:
            sys.exit(f"gate-xreset: iverilog failed, see {args.out}/iverilog.log")
    run = subprocess.run(["vvp", "-n", sim], capture_output=True, text=True)
    with open(os.path.join(args.out, "sim.log"), "w") as log:
        log.write(run.stdout + run.stderr)

    result = re.search(r"^unknown control outputs: (\d+)$", run.stdout, re.M)
    controls = len(re.findall(r"^(?:un)?known control ", run.stdout, re.M))
    data_unknown = len(re.findall(r"^unknown data ", run.stdout, re.M))
    if run.returncode or not result or controls == 0:
        sys.exit(f"gate-xreset: {args.top} simulation did not complete, see {args.out}/sim.log")
    for line in run.stdout.splitlines():
        if line.startswith("unknown control ") and not line.startswith("unknown control outputs"):
            print(line[:200])
    unknown = int(result.group(1))
    print(f"gate-xreset: {args.top}: {controls - unknown} of {controls} control outputs known "
          f"after reset, {data_unknown} data outputs still X")
    return 1 if unknown else 0


if __name__ == "__main__":
    sys.exit(main())
