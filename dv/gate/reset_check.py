#!/usr/bin/env python3
# Reset check of the synthesized netlist in Icarus

import argparse
import re
import subprocess
import sys
from pathlib import Path

# Outputs that must be known once reset is released
CONTROL = re.compile(r"(valid|ready|credit|resp)_o$|^(pslverr_o|irq_o)$")
CLOCKS = {"clk_i": 2222, "pclk_i": 10000}
RESETS = ("rst_ni", "presetn_i")
RESET_CYCLES = 16
CHECK_CYCLES = 400


def fail(message):
    print(f"gate-reset: FAILED: {message}")
    sys.exit(1)


# Read the top module's ports from the netlist
def read_ports(netlist, top):
    text = netlist.read_text()
    match = re.search(r"^module\s+\\?" + re.escape(top) + r"\s*\((.*?)\);(.*?)^endmodule", text,
                      re.S | re.M)
    if not match:
        fail(f"no module {top} in {netlist}")
    names = [name.strip().lstrip("\\") for name in match.group(1).split(",")]
    ports = {}
    for direction, width, name in re.findall(
            r"^\s*(input|output)\s+(?:wire\s+)?(\[\d+:\d+\])?\s*\\?(\S+?)\s*;", match.group(2), re.M):
        ports[name] = (direction, width or "")
    for name in names:
        if name not in ports:
            fail(f"no declaration of port {name} in {netlist}")
    return [(name, *ports[name]) for name in names]


# Write a bench that starts every flop at X, holds reset with the clocks
# running, then checks the control outputs on every clock edge
def write_bench(path, top, ports, reset_level):
    lines = ["`timescale 1ps/1ps", "", "module au_gate_reset_tb;", ""]
    for name, direction, width in ports:
        kind = "reg" if direction == "input" else "wire"
        lines.append(f"  {kind} {width} {name};")
    lines.append("  integer cycle;")
    lines.append("  integer unknown;")
    lines.append("")
    lines.append(f"  {top} u_dut (")
    lines.append(",\n".join(f"      .{name}({name})" for name, _, _ in ports))
    lines.append("  );")
    lines.append("")
    for name, period in CLOCKS.items():
        if any(port[0] == name for port in ports):
            lines.append(f"  initial {name} = 1'b0;")
            lines.append(f"  always #{period // 2} {name} = ~{name};")
    lines.append("")

    # Valid, ready and credit inputs are idle, every other input is unknown
    lines.append("  initial begin")
    for name, direction, width in ports:
        if direction != "input" or name in CLOCKS:
            continue
        if name in RESETS:
            lines.append(f"    {name} = 1'b{reset_level};")
        elif re.search(r"(valid|ready|credit|sel|enable)_i$", name):
            lines.append(f"    {name} = '0;")
        else:
            lines.append(f"    {name} = 'x;")
    lines.append(f"    repeat ({RESET_CYCLES}) @(posedge clk_i);")
    resets = [name for name in RESETS if any(port[0] == name for port in ports)]
    for name in resets:
        lines.append(f"    {name} = 1'b1;")
    lines.append("    unknown = 0;")
    lines.append(f"    for (cycle = 0; cycle < {CHECK_CYCLES}; cycle = cycle + 1) begin")
    lines.append("      @(posedge clk_i);")
    lines.append("      #100;")
    for name, direction, width in ports:
        if direction == "output" and CONTROL.search(name):
            lines.append(f"      if ((^{name}) === 1'bx) begin")
            lines.append("        unknown = unknown + 1;")
            lines.append("        if (unknown <= 40)")
            lines.append(f"          $display(\"gate-reset: cycle %0d: {name} = %b\", cycle, {name});")
            lines.append("      end")
    lines.append("    end")
    checked = sum(1 for name, direction, _ in ports if direction == "output" and CONTROL.search(name))
    lines.append(f"    $display(\"gate-reset: %0d cycles after reset, {checked} control outputs, "
                 "%0d unknown samples\", cycle, unknown);")
    lines.append("    if (unknown == 0) $display(\"gate-reset: PASSED\");")
    lines.append("    else $display(\"gate-reset: FAILED\");")
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("")
    lines.append("endmodule")
    path.write_text("\n".join(lines) + "\n")
    return checked


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", type=Path, required=True)
    parser.add_argument("--top", default="au_dcoh")
    parser.add_argument("--cells", type=Path, required=True, help="the platform's cell model folder")
    parser.add_argument("--macros", type=Path, required=True)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--no-reset", action="store_true",
                        help="never assert reset, to show that the check sees unknown outputs")
    args = parser.parse_args()

    if not args.netlist.is_file():
        fail(f"missing netlist {args.netlist}")
    args.out.mkdir(parents=True, exist_ok=True)
    ports = read_ports(args.netlist, args.top)
    bench = args.out / "au_gate_reset_tb.v"
    checked = write_bench(bench, args.top, ports, 1 if args.no_reset else 0)
    print(f"gate-reset: {len(ports)} ports, {checked} control outputs checked")
    if checked == 0:
        fail("no control output found")

    # Compile with the cell models and the macro models
    cells = sorted(args.cells.glob("*RVT*.v")) + [args.cells / "empty.v"]
    for path in cells:
        if not path.is_file():
            fail(f"missing cell model {path}")
    image = args.out / "au_gate_reset.vvp"
    command = ["iverilog", "-g2012", "-o", str(image), "-s", "au_gate_reset_tb",
               str(bench), str(args.netlist), str(args.macros)] + [str(path) for path in cells]
    print("gate-reset: compile")
    result = subprocess.run(command, capture_output=True, text=True)
    (args.out / "compile.log").write_text(result.stdout + result.stderr)
    if result.returncode != 0:
        print(result.stderr[-3000:])
        fail(f"iverilog failed, log {args.out / 'compile.log'}")

    # Run and read the verdict
    print("gate-reset: run")
    result = subprocess.run(["vvp", "-n", str(image)], capture_output=True, text=True)
    log = result.stdout + result.stderr
    (args.out / "run.log").write_text(log)
    for line in log.splitlines():
        if line.startswith("gate-reset:"):
            print(line)
    if result.returncode != 0 or not re.search(r"^gate-reset: (PASSED|FAILED)$", log, re.M):
        fail(f"no verdict, log {args.out / 'run.log'}")
    passed = "gate-reset: PASSED" in log

    # Without reset the control outputs must stay unknown, or the check is blind
    if args.no_reset:
        if passed:
            fail("every control output was known without reset")
        print("gate-reset: control run without reset saw unknown outputs, as it must")
        return
    if not passed:
        fail(f"log {args.out / 'run.log'}")
    print("gate-reset: 1 passed, 0 failed")


if __name__ == "__main__":
    main()
