#!/usr/bin/env python3
"""Reset from X of a gate-level netlist in Icarus, every output bit known"""

import os
import re
import subprocess
import sys

PORT_LINE = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s*)?(\\?\S+?)\s*;")
RESET_CYCLES = 4
RELEASE_CYCLES = 32


def fail(message):
    print(f"gl_reset: {message}", file=sys.stderr)
    sys.exit(1)


def read_ports(netlist, top):
    """Ports of the top module, in the netlist's own declarations"""
    ports = []
    inside = False
    with open(netlist) as netlist_file:
        for line in netlist_file:
            if re.match(rf"^\s*module\s+\\?{re.escape(top)}\b", line):
                inside = True
                continue
            if inside and re.match(r"^\s*endmodule", line):
                break
            if inside:
                match = PORT_LINE.match(line)
                if match:
                    direction, msb, lsb, name = match.groups()
                    width = abs(int(msb) - int(lsb)) + 1 if msb is not None else 1
                    ports.append((direction, name, width))
    if not inside:
        fail(f"{netlist}: no module {top}")
    return ports


def testbench(top, ports):
    names = {name for _, name, _ in ports}
    for needed in ["clk_i", "rst_ni"]:
        if needed not in names:
            fail(f"{top} has no port {needed}")
    inouts = [name for direction, name, _ in ports if direction == "inout"]
    if inouts:
        fail(f"{top} has inout ports: {' '.join(inouts)}")

    lines = ["`timescale 1ns/1ps", "module tb_gl_reset;", "  reg clk_i = 1'b0;", "  reg rst_ni = 1'bx;"]
    outputs = []
    for direction, name, width in ports:
        if name in ("clk_i", "rst_ni"):
            continue
        vector = f"[{width - 1}:0] " if width > 1 else ""
        if direction == "input":
            lines.append(f"  reg {vector}{name} = '0;")
        else:
            lines.append(f"  wire {vector}{name};")
            outputs.append(name)
    if not outputs:
        fail(f"{top} has no output")

    lines.append(f"  {top} dut (")
    lines.append(",\n".join(f"    .{name}({name})" for _, name, _ in ports))
    lines.append("  );")
    lines.append("")
    lines.append("  always #1.5 clk_i = ~clk_i;")
    lines.append("")
    lines.append("  integer unknown = 0;")
    lines.append("  task check(input [8*16-1:0] phase, input integer cycle);")
    lines.append("    begin")
    for name in outputs:
        lines.append(f"      if (^{name} === 1'bx) begin")
        lines.append(f"        $display(\"ERROR: %0s cycle %0d: {name} = %b\", phase, cycle, {name});")
        lines.append("        unknown = unknown + 1;")
        lines.append("      end")
    lines.append("    end")
    lines.append("  endtask")
    lines.append("")
    lines.append("  integer cycle;")
    lines.append("  initial begin")
    lines.append("    #1 rst_ni = 1'b0;")
    lines.append(f"    for (cycle = 0; cycle < {RESET_CYCLES}; cycle = cycle + 1) @(posedge clk_i);")
    lines.append("    #0.5 check(\"in reset\", 0);")
    lines.append("    @(negedge clk_i) rst_ni = 1'b1;")
    lines.append(f"    for (cycle = 1; cycle <= {RELEASE_CYCLES}; cycle = cycle + 1) begin")
    lines.append("      @(posedge clk_i);")
    lines.append("      #0.5 check(\"after release\", cycle);")
    lines.append("    end")
    lines.append(f"    $display(\"outputs checked: {len(outputs)}, unknown: %0d\", unknown);")
    lines.append("    if (unknown == 0) $display(\"TEST PASSED\");")
    lines.append("    else $display(\"TEST FAILED\");")
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def main():
    if len(sys.argv) < 5:
        fail("usage: gl_reset.py NETLIST TOP WORKDIR CELL_MODEL...")
    netlist, top, workdir = sys.argv[1:4]
    models = sys.argv[4:]
    os.makedirs(workdir, exist_ok=True)
    bench = os.path.join(workdir, "tb_gl_reset.v")
    with open(bench, "w") as bench_file:
        bench_file.write(testbench(top, read_ports(netlist, top)))

    binary = os.path.join(workdir, "tb_gl_reset.vvp")
    compile_run = subprocess.run(["iverilog", "-g2012", "-o", binary, "-s", "tb_gl_reset", bench, netlist]
                                 + models, capture_output=True, text=True)
    if compile_run.returncode != 0:
        print(compile_run.stdout + compile_run.stderr)
        fail("iverilog failed")
    sim = subprocess.run(["vvp", "-n", binary], capture_output=True, text=True)
    with open(os.path.join(workdir, "tb_gl_reset.log"), "w") as log_file:
        log_file.write(sim.stdout + sim.stderr)
    errors = [line for line in sim.stdout.splitlines() if line.startswith("ERROR")]
    for line in errors[:20]:
        print(line)
    summary = [line for line in sim.stdout.splitlines() if line.startswith("outputs checked")]
    print(summary[0] if summary else "gl_reset: no summary line")
    if sim.returncode != 0 or not summary or errors or "TEST PASSED" not in sim.stdout.splitlines():
        fail(f"{top}: reset from X leaves outputs unknown or the run failed")
    print(f"gl_reset: {top} PASSED")


if __name__ == "__main__":
    main()
