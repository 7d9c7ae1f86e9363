#!/usr/bin/env python3
"""Gate-level reset check of one block netlist in Icarus Verilog."""

import argparse
import re
import shutil
import subprocess
import sys
from pathlib import Path

CLOCK_PERIOD_PS = 2500
RESET_UNKNOWN_CYCLES = 4
RESET_CYCLES = 16
CHECK_CYCLES = 256
WATCHDOG_CYCLES = RESET_UNKNOWN_CYCLES + RESET_CYCLES + CHECK_CYCLES + 64

PORT_PATTERN = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s+)?([\\\w$.\[\]]+)\s*;")


def read_ports(netlist, top):
    """Return the (direction, width, name) ports of module top."""
    ports = []
    inside = False
    with open(netlist, encoding="utf-8") as handle:
        for line in handle:
            if not inside:
                if re.match(rf"^\s*module\s+{re.escape(top)}\s*\(", line):
                    inside = True
                continue
            if re.match(r"^\s*endmodule", line):
                break
            match = PORT_PATTERN.match(line)
            if match:
                direction, msb, lsb, name = match.groups()
                width = abs(int(msb) - int(lsb)) + 1 if msb is not None else 1
                ports.append((direction, width, name))
    return ports


def write_testbench(path, top, ports, clock, reset, exempt):
    """Write a testbench that starts the netlist from X through reset."""
    inputs = [port for port in ports if port[0] == "input" and port[2] not in (clock, reset)]
    outputs = [port for port in ports if port[0] == "output"]
    checked = [port for port in outputs if port[2] not in exempt]
    skipped = [port for port in outputs if port[2] in exempt]
    lines = ["`timescale 1ps / 1ps", "", "module gate_tb;", ""]
    lines.append(f"  reg {clock} = 1'b0;")
    lines.append(f"  reg {reset} = 1'bx;")
    for _, width, name in inputs:
        lines.append(f"  reg [{width - 1}:0] {name} = {width}'d0;")
    for _, width, name in outputs:
        lines.append(f"  wire [{width - 1}:0] {name};")
    lines.append("  integer cycle = 0;")
    lines.append("  integer unknown_ports = 0;")
    lines.append(f"  reg [{max(len(checked), 1) - 1}:0] reported = 0;")
    lines.append("")
    lines.append(f"  {top} u_dut (")
    connections = [f"      .{name}({name})" for _, _, name in ports]
    lines.append(",\n".join(connections))
    lines.append("  );")
    lines.append("")
    lines.append(f"  always #{CLOCK_PERIOD_PS // 2} {clock} = ~{clock};")
    lines.append("")
    lines.append(f"  always @(posedge {clock}) cycle <= cycle + 1;")
    lines.append("")

    # Check every control output at each falling edge
    lines.append("  task check_outputs;")
    lines.append("    begin")
    for index, (_, _, name) in enumerate(checked):
        lines.append(f"      if (((^{name}) === 1'bx) && !reported[{index}]) begin")
        lines.append(f"        reported[{index}] = 1'b1;")
        lines.append("        unknown_ports = unknown_ports + 1;")
        lines.append(f"        $display(\"gate: cycle %0d, {name} is unknown: %b\", cycle, {name});")
        lines.append("      end")
    lines.append("    end")
    lines.append("  endtask")
    lines.append("")

    # Start from X, assert reset, release it and watch the outputs
    lines.append("  initial begin")
    lines.append(f"    $display(\"gate: {top}, {len(checked)} control outputs checked, "
                 f"{len(skipped)} data outputs left out\");")
    lines.append(f"    repeat ({RESET_UNKNOWN_CYCLES}) @(negedge {clock});")
    count = " + ".join(f"(((^{name}) === 1'bx) ? 1 : 0)" for _, _, name in checked) or "0"
    lines.append(f"    $display(\"gate: cycle %0d, %0d of {len(checked)} control outputs unknown "
                 f"before reset\", cycle, {count});")
    lines.append(f"    {reset} = 1'b0;")
    lines.append(f"    $display(\"gate: cycle %0d, reset asserted\", cycle);")
    lines.append(f"    repeat ({RESET_CYCLES}) @(negedge {clock});")
    lines.append("    check_outputs;")
    lines.append(f"    {reset} = 1'b1;")
    lines.append(f"    $display(\"gate: cycle %0d, reset released\", cycle);")
    lines.append(f"    repeat ({CHECK_CYCLES}) begin")
    lines.append(f"      @(negedge {clock});")
    lines.append("      check_outputs;")
    lines.append("    end")
    for _, _, name in skipped:
        lines.append(f"    if ((^{name}) === 1'bx) $display(\"gate: data output {name} is unknown, not checked\");")
    lines.append("    if (unknown_ports == 0) begin")
    lines.append(f"      $display(\"gate: {top} passed, every control output known through "
                 f"{CHECK_CYCLES} cycles after reset\");")
    lines.append("    end else begin")
    lines.append(f"      $display(\"gate: {top} FAIL, %0d control outputs unknown\", unknown_ports);")
    lines.append("    end")
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("")

    # Stop a run that hangs
    lines.append("  initial begin")
    lines.append(f"    #({WATCHDOG_CYCLES} * {CLOCK_PERIOD_PS});")
    lines.append(f"    $display(\"gate: {top} FAIL, watchdog after {WATCHDOG_CYCLES} cycles\");")
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("")
    lines.append("endmodule")
    Path(path).write_text("\n".join(lines) + "\n", encoding="utf-8")
    return checked, skipped


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--work", required=True, help="build folder of the run")
    parser.add_argument("--cell-models", nargs="+", required=True,
                        help="cell Verilog models, copied into the build folder")
    parser.add_argument("--macro-models", nargs="*", default=[])
    parser.add_argument("--data-outputs", nargs="*", default=[],
                        help="outputs left out of the check")
    parser.add_argument("--clock", default="clk")
    parser.add_argument("--reset", default="rst_n")
    arguments = parser.parse_args()
    top = arguments.top

    work = Path(arguments.work)
    work.mkdir(parents=True, exist_ok=True)

    # Copy the cell models next to the run
    models = []
    for model in arguments.cell_models:
        source = Path(model)
        if not source.is_file():
            print(f"gate: {top} FAIL, cell model {model} is missing")
            return 1
        target = work / source.name
        shutil.copyfile(source, target)
        models.append(str(target))

    # Read the ports and write the testbench
    if not Path(arguments.netlist).is_file():
        print(f"gate: {top} FAIL, netlist {arguments.netlist} is missing")
        return 1
    ports = read_ports(arguments.netlist, top)
    names = [name for _, _, name in ports]
    for required in (arguments.clock, arguments.reset):
        if required not in names:
            print(f"gate: {top} FAIL, no port {required} in the netlist")
            return 1
    for name in arguments.data_outputs:
        if name not in names:
            print(f"gate: {top} FAIL, data output {name} is not a port")
            return 1
    testbench = work / "gate_tb.v"
    checked, skipped = write_testbench(testbench, top, ports, arguments.clock, arguments.reset,
                                       set(arguments.data_outputs))
    print(f"gate: {top} has {len(ports)} ports, {len(checked)} outputs checked, "
          f"{len(skipped)} data outputs left out")
    if not checked:
        print(f"gate: {top} FAIL, no output to check")
        return 1

    # Compile and run
    image = work / "gate_tb.vvp"
    compile_command = ["iverilog", "-g2012", "-o", str(image), "-s", "gate_tb",
                       str(testbench), arguments.netlist, *models, *arguments.macro_models]
    print(f"gate: compiling {arguments.netlist}")
    compiled = subprocess.run(compile_command, capture_output=True, text=True, check=False)
    (work / "iverilog.log").write_text(compiled.stdout + compiled.stderr, encoding="utf-8")
    if compiled.returncode != 0:
        print("\n".join((compiled.stdout + compiled.stderr).splitlines()[:20]))
        print(f"gate: {top} FAIL, iverilog exited with {compiled.returncode}")
        return 1
    print("gate: running")
    run = subprocess.run(["vvp", "-n", str(image)], capture_output=True, text=True,
                         check=False, timeout=1800)
    (work / "vvp.log").write_text(run.stdout + run.stderr, encoding="utf-8")
    gate_lines = [line for line in run.stdout.splitlines() if line.startswith("gate:")]
    for line in gate_lines[:60]:
        print(line)
    if run.returncode != 0:
        print(f"gate: {top} FAIL, vvp exited with {run.returncode}")
        return 1
    if not any(line.startswith(f"gate: {top} passed") for line in gate_lines):
        if not any(" FAIL" in line for line in gate_lines):
            print(f"gate: {top} FAIL, no verdict from the simulation")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
