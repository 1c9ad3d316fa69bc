#!/usr/bin/env python3
"""Reset of one unit netlist from X in Icarus: every control output known."""
import argparse
import glob
import os
import re
import signal
import subprocess
import sys
import time

# Outputs that must be known after reset: names containing a handshake or
# interrupt (as in m_axi_awvalid_o), or with an enable as a whole word
CONTROL_PARTS = ("valid", "ready", "irq", "interrupt")
CONTROL_WORDS = {"en", "enable", "re", "we", "ren", "wen"}
PERIOD_PS = 2604
RESET_CYCLES = 8
SETTLE_CYCLES = 4
CHECK_TIME_PS = (RESET_CYCLES + SETTLE_CYCLES) * PERIOD_PS
PHYSICAL_CELL = re.compile(r"^(TAPCELL|FILLER|DECAP)")
MACRO = re.compile(r"^fake(ram|regfile)")
KEYWORDS = {"module", "endmodule", "input", "output", "inout", "wire", "reg", "assign", "supply0",
            "supply1", "tri", "always", "initial", "specify", "endspecify", "parameter"}
MODULE_LINE = re.compile(r"^\s*module\s+([A-Za-z_][\w$]*)\s*(.*)$")
INSTANCE_LINE = re.compile(r"^\s*([A-Za-z_][\w$]*)\s+(?:#|\\\S+\s*\(|[A-Za-z_][\w$]*\s*\()")
DECLARATION = re.compile(r"^\s*(input|output|inout)\b\s*(?:(?:wire|reg|logic)\b\s*)?"
                         r"(?:\[\s*(\d+)\s*:\s*(\d+)\s*\]\s*)?(.*)$", re.S)
IDENTIFIER = re.compile(r"^[A-Za-z_][\w$]*$")


def fail(message):
    sys.exit(f"gate-xreset: {message}")


def is_control(name, named=()):
    if name in named:
        return True
    name = name.lower()
    return (any(part in name for part in CONTROL_PARTS)
            or any(word in CONTROL_WORDS for word in name.split("_")))


class Module:
    def __init__(self, name):
        self.name = name
        self.header = []
        self.ports = {}
        self.instances = {}


def read_modules(netlists):
    """Port lists and instance counts of every module in the netlist files."""
    modules = {}
    for netlist in netlists:
        module = None
        header = None
        statement = None
        with open(netlist) as f:
            for line in f:
                if module is None:
                    match = MODULE_LINE.match(line)
                    if match:
                        module = Module(match.group(1))
                        if module.name in modules:
                            fail(f"module {module.name} defined twice")
                        modules[module.name] = module
                        header = match.group(2)
                        if ";" in header:
                            module.header = header_ports(module.name, header)
                            header = None
                    continue
                if header is not None:
                    header += line
                    if ";" in line:
                        module.header = header_ports(module.name, header)
                        header = None
                    continue

                # Port declarations, possibly over several lines
                if statement is not None:
                    statement += line
                    if ";" in line:
                        declare(module, statement)
                        statement = None
                    continue
                stripped = line.lstrip()
                if stripped.startswith(("input", "output", "inout")):
                    if ";" in line:
                        declare(module, line)
                    else:
                        statement = line
                    continue
                if stripped.startswith("endmodule"):
                    module = None
                    continue
                match = INSTANCE_LINE.match(line)
                if match and match.group(1) not in KEYWORDS:
                    kind = match.group(1)
                    module.instances[kind] = module.instances.get(kind, 0) + 1
        if module is not None or header is not None or statement is not None:
            fail(f"{netlist} ends inside module {module.name if module else '?'}")
    return modules


def header_ports(module, text):
    body = text[:text.index(";")].strip()
    if not body:
        return []
    if not (body.startswith("(") and body.endswith(")")):
        fail(f"cannot read the port list of module {module}")
    names = [name.strip() for name in body[1:-1].split(",") if name.strip()]
    for name in names:
        if not IDENTIFIER.match(name):
            fail(f"port '{name}' of module {module} is not a plain name")
    return names


def declare(module, statement):
    match = DECLARATION.match(statement[:statement.index(";")])
    if not match:
        fail(f"cannot read declaration '{statement.strip()}' in module {module.name}")
    direction, msb, lsb, names = match.groups()
    width = abs(int(msb) - int(lsb)) + 1 if msb else 1
    for name in names.split(","):
        name = name.strip()
        if not IDENTIFIER.match(name):
            fail(f"cannot read port '{name}' of module {module.name}")
        module.ports[name] = (direction, width)


def port_list(modules, top, named):
    if top not in modules:
        fail(f"module {top} not found in the netlists")
    module = modules[top]
    if not module.header:
        fail(f"module {top} has no ports")
    undeclared = [name for name in module.header if name not in module.ports]
    surplus = [name for name in module.ports if name not in module.header]
    if undeclared or surplus:
        fail(f"ports of {top} without a declaration: {' '.join(undeclared) or '-'}, "
             f"declared but not in the header: {' '.join(surplus) or '-'}")
    found = [(module.ports[name][0], name, module.ports[name][1]) for name in module.header]
    for direction, name, width in found:
        if direction == "inout":
            fail(f"inout port {name} of {top} is not handled")
    for name in ("clk_i", "rst_ni"):
        if ("input", name, 1) not in found:
            fail(f"{top} has no 1-bit input {name}")
    outputs = [name for direction, name, _ in found if direction == "output"]
    for name in named:
        if name not in outputs:
            fail(f"{name} of --control is not an output of {top}")
    if not any(is_control(name, named) for name in outputs):
        fail(f"{top} has no valid, ready, enable or interrupt output and none named by --control")
    return found


def leaf_cells(modules, top):
    """Cells and macros below top, with netlist modules expanded."""
    cells = {}

    def walk(name, count, depth):
        if depth > 64:
            fail(f"instance loop below {name}")
        for kind, number in modules[name].instances.items():
            if kind in modules:
                walk(kind, count * number, depth + 1)
            elif not PHYSICAL_CELL.match(kind):
                cells[kind] = cells.get(kind, 0) + count * number

    walk(top, 1, 0)
    macros = sum(number for kind, number in cells.items() if MACRO.match(kind))
    return sum(cells.values()) - macros, macros


def testbench(top, ports, named):
    lines = ["// Generated by pnr/gate_xreset.py", "`timescale 1ns/1ps", "module cl_xreset_tb;", "  reg clk_i = 1'b0;",
             "  reg rst_ni = 1'b0;"]
    for direction, name, width in ports:
        if name in ("clk_i", "rst_ni"):
            continue
        kind = "reg" if direction == "input" else "wire"
        lines.append(f"  {kind} [{width - 1}:0] {name};")
    lines.append("  integer unknown = 0;")
    lines.append("")
    lines.append(f"  {top} u_dut (")
    lines.append(",\n".join(f"    .{name}({name})" for _, name, _ in ports))
    lines.append("  );")
    lines.append("")
    lines.append(f"  always #{PERIOD_PS / 2000:.3f} clk_i = ~clk_i;")
    lines.append("")

    # State starts at X, inputs held at zero as by a neighbour in reset
    lines.append("  initial begin")
    for direction, name, width in ports:
        if direction == "input" and name not in ("clk_i", "rst_ni"):
            lines.append(f"    {name} = '0;")
    lines.append(f"    repeat ({RESET_CYCLES}) @(negedge clk_i);")
    lines.append("    rst_ni = 1'b1;")
    lines.append(f"    repeat ({SETTLE_CYCLES}) @(negedge clk_i);")
    lines.append("    $display(\"check at %0.0f ps\", $realtime * 1000.0);")
    for direction, name, width in ports:
        if direction != "output":
            continue
        kind = "control" if is_control(name, named) else "data"
        lines.append(f"    if ((^{name}) === 1'bx) begin")
        lines.append(f"      $display(\"unknown {kind} {name} {width} %b\", {name});")
        if kind == "control":
            lines.append("      unknown = unknown + 1;")
        if kind == "control":
            lines.append(f"    end else $display(\"known {kind} {name} {width} %b\", {name});")
        else:
            lines.append(f"    end else $display(\"known {kind} {name} {width}\");")
    lines.append("    $display(\"unknown control outputs: %0d\", unknown);")
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def run(command, log_path, timeout):
    """Run one tool with its output in log_path: exit code, seconds, peak memory in bytes."""
    start = time.monotonic()
    expired = []
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT)

        def expire(signum, frame):
            expired.append(signum)
            process.kill()

        signal.signal(signal.SIGALRM, expire)
        signal.alarm(timeout)
        _, status, usage = os.wait4(process.pid, 0)
        signal.alarm(0)
        process.returncode = os.waitstatus_to_exitcode(status)
    if expired:
        fail(f"{command[0]} did not finish in {timeout} s, see {log_path}")
    return process.returncode, time.monotonic() - start, usage.ru_maxrss * 1024


def check_log(text, top, ports, named):
    """Every output reported once, at the expected time, and the count agrees."""
    checked = re.search(r"^check at (\d+) ps$", text, re.M)
    if not checked:
        fail(f"{top} simulation ended before the check")
    if int(checked.group(1)) != CHECK_TIME_PS:
        fail(f"{top} checked at {checked.group(1)} ps, not at {CHECK_TIME_PS} ps")
    expected = {name: ("control" if is_control(name, named) else "data", width)
                for direction, name, width in ports if direction == "output"}
    reported = {}
    for state, kind, name, width in re.findall(r"^(known|unknown) (control|data) (\w+) (\d+)\b",
                                               text, re.M):
        if name in reported:
            fail(f"output {name} reported twice")
        if name not in expected or expected[name] != (kind, int(width)):
            fail(f"unexpected report of output {name}")
        reported[name] = state
    missing = [name for name in expected if name not in reported]
    if missing:
        fail(f"outputs not reported: {' '.join(missing)}")
    total = re.findall(r"^unknown control outputs: (\d+)$", text, re.M)
    controls = [name for name, (kind, _) in expected.items() if kind == "control"]
    unknown = [name for name in controls if reported[name] == "unknown"]
    if len(total) != 1 or int(total[0]) != len(unknown):
        fail(f"{top} count of unknown control outputs does not match the report")
    return controls, unknown, reported


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True, help="netlist files, space separated")
    parser.add_argument("--top", required=True)
    parser.add_argument("--cells", required=True)
    parser.add_argument("--models", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--control", default="",
                        help="further outputs to check, space separated, such as done strobes")
    parser.add_argument("--timeout", type=int, default=3600, help="seconds for each tool")
    args = parser.parse_args()

    os.makedirs(args.out, exist_ok=True)
    netlists = args.netlist.split()
    if not netlists:
        fail("no netlist given")
    for path in netlists + args.cells.split():
        if not os.path.isfile(path):
            fail(f"{path} not found")
    models = sorted(glob.glob(os.path.join(args.models, "*.sv")))
    if not models:
        fail(f"no macro models in {args.models}")
    modules = read_modules(netlists)
    named = args.control.split()
    ports = port_list(modules, args.top, named)
    cells, macros = leaf_cells(modules, args.top)
    tb = os.path.join(args.out, "cl_xreset_tb.v")
    with open(tb, "w") as f:
        f.write(testbench(args.top, ports, named))

    sim = os.path.join(args.out, "sim.vvp")
    if os.path.exists(sim):
        os.remove(sim)
    compile_log = os.path.join(args.out, "iverilog.log")
    code, compile_seconds, compile_memory = run(
        ["iverilog", "-g2012", "-o", sim, "-s", "cl_xreset_tb", tb, *netlists,
         *args.cells.split(), *models], compile_log, args.timeout)
    if code:
        fail(f"iverilog failed, see {compile_log}")
    sim_log = os.path.join(args.out, "sim.log")
    code, sim_seconds, sim_memory = run(["vvp", "-n", sim], sim_log, args.timeout)
    with open(sim_log) as f:
        text = f.read()
    if code:
        fail(f"{args.top} simulation exited with {code}, see {sim_log}")
    controls, unknown, reported = check_log(text, args.top, ports, named)

    widths = {name: width for _, name, width in ports}
    data_unknown = [name for name, state in reported.items()
                    if state == "unknown" and name not in controls]
    summary = [
        f"{args.top}: {cells} cells, {macros} macros",
        f"{len(controls) - len(unknown)} of {len(controls)} control outputs known after reset"
        + (f", {len(named)} of them named by --control" if named else ""),
        f"unknown control outputs: {' '.join(unknown) or '-'}",
        "other outputs still X: "
        + (" ".join(f"{name} ({widths[name]})" for name in data_unknown) or "-"),
        f"iverilog {compile_seconds:.0f} s {compile_memory / 1e9:.2f} GB, "
        f"vvp {sim_seconds:.0f} s {sim_memory / 1e9:.2f} GB",
    ]
    with open(os.path.join(args.out, "result.txt"), "w") as f:
        f.write("\n".join(summary) + "\n")
    for line in summary:
        print(f"gate-xreset: {line}")
    return 1 if unknown else 0


if __name__ == "__main__":
    sys.exit(main())
