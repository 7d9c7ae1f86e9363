#!/usr/bin/env python3
"""Gate-level reset check of one block netlist in Icarus Verilog."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

CLOCK_PERIOD_PS = 2500
RESET_UNKNOWN_CYCLES = 4
RESET_STOPPED_CYCLES = 4
RESET_CYCLES = 16
CHECK_CYCLES = 256
WATCHDOG_CYCLES = RESET_UNKNOWN_CYCLES + RESET_STOPPED_CYCLES + RESET_CYCLES + CHECK_CYCLES + 64

PORT_PATTERN = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s+)?([\\\w$.\[\]]+)\s*;")

# Netlists by preference, routed first
ROUTED_NETLISTS = ("6_final.v", "5_route.v", "5_route.odb.v")
SYNTHESIZED_NETLISTS = ("1_2_yosys.v", "1_synth.v")

# Data-output classes of the rule in the Design chapter, section Gate-level reset
AXI_STROBE = re.compile(r"^(?P<interface>axi_(?:aw|w|ar))valid$")
PULSE_STROBES = ("_open", "_start")
VALID_STROBES = ("_valid", "_write", "_request", "_done", "_start")
# Pulses that stay control outputs inside a strobe's interface
CONTROL_PULSES = VALID_STROBES + ("_end", "_flush", "_open")
ECC_EVENTS = ("_single", "_double")
READ_DATA_SUFFIXES = ("_prdata", "_window_coef", "_calibration", "_array_map", "_read_value")
FRAME_SLOT_NAME = "seq_frames"
FRAME_SLOT_PREFIX = "seq_frame_"
HALF_DESCRIPTOR_PREFIX = "jobs_read_"
ROW_TABLE_NAMES = ("rows_rank", "rows_number")

# Flop models whose output gets a clock-to-output delay
FLOP_MODULE = re.compile(r"^module\s+(DFF|SDF)\w*_ASAP7_75t_R\b")
FLOP_OUTPUT = re.compile(r"^(\s*)buf\s*\((\s*QN?\s*,)")
FLOP_DELAY_NS = "0.01"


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


def is_handshake(name):
    return name.endswith("valid") or name.endswith("ready")


def data_outputs(outputs):
    """Apply the data-output rule to the output names, return {name: reason}."""
    names = set(outputs)
    reasons = {}

    # Valid, write, request, done and start strobes qualify the rest of their interface
    for strobe in sorted(names):
        axi = AXI_STROBE.match(strobe)
        if axi:
            interface = axi.group("interface")
            members = [name for name in names if name.startswith(interface)]
        elif strobe.endswith(VALID_STROBES):
            interface = strobe[:strobe.rindex("_")]
            members = [name for name in names if name == interface or name.startswith(interface + "_")]
        else:
            continue
        for name in members:
            if not is_handshake(name) and not name.endswith(CONTROL_PULSES):
                reasons.setdefault(name, f"qualified by {strobe}")

    # A pair of single-bit and double-bit error events qualifies its fields
    for strobe in sorted(names):
        if strobe.endswith(ECC_EVENTS[0]):
            interface = strobe[:-len(ECC_EVENTS[0])]
            if interface + ECC_EVENTS[1] in names:
                for name in names:
                    if name.startswith(interface + "_") and not name.endswith(ECC_EVENTS):
                        reasons.setdefault(name, f"qualified by {strobe} and {interface}{ECC_EVENTS[1]}")

    # Open and start pulses qualify their own fields
    for strobe in sorted(names):
        if strobe.endswith(PULSE_STROBES):
            for name in names:
                if name.startswith(strobe + "_") and not is_handshake(name):
                    reasons.setdefault(name, f"qualified by {strobe}")

    # FFT sample ports carry their valid bit in the tag
    for tag in sorted(names):
        if tag.endswith("_tag"):
            interface = tag[:-len("_tag")]
            for name in (interface + "_data", interface + "_desc"):
                if name in names:
                    reasons.setdefault(name, f"qualified by the valid bit of {tag}")

    # Read data follows a read request, frame slots, halves and rows are read only when in use
    for name in names:
        if name.endswith(READ_DATA_SUFFIXES):
            reasons.setdefault(name, "read data, defined only after a read request")
        if name == FRAME_SLOT_NAME or name.startswith(FRAME_SLOT_PREFIX):
            reasons.setdefault(name, "frame descriptor slot, read only for a slot in use")
        if name.startswith(HALF_DESCRIPTOR_PREFIX):
            reasons.setdefault(name, "chirp-buffer half descriptor, read only for a half in use")
        if name in ROW_TABLE_NAMES:
            reasons.setdefault(name, "array-map row table, read only for a row set in rows_populated")
    return reasons


def pick_netlist(results):
    """Return the routed netlist in results if there is one, else the synthesized one."""
    for kind, candidates in (("routed", ROUTED_NETLISTS), ("synthesized", SYNTHESIZED_NETLISTS)):
        for name in candidates:
            path = Path(results) / name
            if path.is_file():
                return path, kind
    return None, None


def copy_cell_models(models, work):
    """Copy the cell models with every flop output delayed by 10 ps.

    A routed clock tree of zero-delay buffers would otherwise let a flop on a
    short branch change before a flop on a long branch has sampled it.
    """
    copies = []
    delayed = 0
    for model in models:
        source = Path(model)
        target = work / source.name
        lines = source.read_text(encoding="utf-8").splitlines()
        in_flop = False
        for index, line in enumerate(lines):
            if line.startswith("module"):
                in_flop = bool(FLOP_MODULE.match(line))
            elif line.startswith("endmodule"):
                in_flop = False
            elif in_flop and FLOP_OUTPUT.match(line):
                lines[index] = FLOP_OUTPUT.sub(rf"\1buf #({FLOP_DELAY_NS}) (\2", line)
                delayed += 1
        target.write_text("\n".join(lines) + "\n", encoding="utf-8")
        copies.append(str(target))
    return copies, delayed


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
    lines.append("  reg clock_run = 1'b1;")
    lines.append("  reg [8*24-1:0] phase = \"before reset\";")
    lines.append("  integer cycle = 0;")
    lines.append(f"  reg [{max(len(checked), 1) - 1}:0] reported = 0;")
    lines.append(f"  reg [{max(len(checked), 1) - 1}:0] failed = 0;")
    lines.append("")
    lines.append(f"  {top} u_dut (")
    connections = [f"      .{name}({name})" for _, _, name in ports]
    lines.append(",\n".join(connections))
    lines.append("  );")
    lines.append("")
    lines.append(f"  always #{CLOCK_PERIOD_PS // 2} if (clock_run) {clock} = ~{clock};")
    lines.append("")
    lines.append(f"  always @(posedge {clock}) cycle <= cycle + 1;")
    lines.append("")

    # Check every control output at each falling edge
    lines.append("  task check_outputs;")
    lines.append("    begin")
    for index, (_, _, name) in enumerate(checked):
        lines.append(f"      if (((^{name}) === 1'bx) && !reported[{index}]) begin")
        lines.append(f"        reported[{index}] = 1'b1;")
        lines.append(f"        failed[{index}] = 1'b1;")
        lines.append(f"        $display(\"gate: cycle %0d, %0s, {name} is unknown: %b\", cycle, phase, {name});")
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

    # Assert reset with the clock stopped, so only the asynchronous reset acts
    lines.append("    clock_run = 1'b0;")
    lines.append(f"    {reset} = 1'b0;")
    lines.append(f"    $display(\"gate: cycle %0d, reset asserted with the clock stopped\", cycle);")
    lines.append(f"    #({RESET_STOPPED_CYCLES} * {CLOCK_PERIOD_PS});")
    lines.append("    phase = \"clock stopped in reset\";")
    lines.append("    check_outputs;")
    lines.append("    clock_run = 1'b1;")
    lines.append(f"    $display(\"gate: cycle %0d, clock started in reset\", cycle);")
    lines.append(f"    repeat ({RESET_CYCLES}) @(negedge {clock});")
    lines.append("    phase = \"last reset cycle\";")
    lines.append("    reported = 0;")
    lines.append("    check_outputs;")
    lines.append("    phase = \"after reset\";")
    lines.append("    reported = 0;")
    lines.append(f"    {reset} = 1'b1;")
    lines.append(f"    $display(\"gate: cycle %0d, reset released\", cycle);")
    lines.append(f"    repeat ({CHECK_CYCLES}) begin")
    lines.append(f"      @(negedge {clock});")
    lines.append("      check_outputs;")
    lines.append("    end")
    for _, _, name in skipped:
        lines.append(f"    if ((^{name}) === 1'bx) $display(\"gate: data output {name} is unknown, not checked\");")
    lines.append("    if (failed == 0) begin")
    lines.append(f"      $display(\"gate: {top} passed, every control output known through "
                 f"{CHECK_CYCLES} cycles after reset\");")
    lines.append("    end else begin")
    lines.append(f"      $display(\"gate: {top} FAIL, %0d control outputs unknown\", $countones(failed));")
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


def write_routed_netlist(results, work, openroad, top):
    """Write the netlist of 5_route.odb into the build folder, or return None."""
    database = Path(results) / "5_route.odb"
    if not database.is_file():
        return None
    netlist = work / "5_route.v"
    if netlist.is_file() and netlist.stat().st_mtime > database.stat().st_mtime:
        return netlist
    script = work / "write_netlist.tcl"
    script.write_text(f"read_db {database}\nwrite_verilog {netlist}\nexit\n", encoding="utf-8")
    print(f"gate: {top} writing the netlist of {database}")
    written = subprocess.run([openroad, "-no_init", "-exit", str(script)], capture_output=True,
                             text=True, check=False, timeout=1800)
    (work / "write_netlist.log").write_text(written.stdout + written.stderr, encoding="utf-8")
    if written.returncode != 0 or not netlist.is_file():
        print(f"gate: {top} could not write the netlist of {database}, see {work / 'write_netlist.log'}")
        return None
    return netlist


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True)
    parser.add_argument("--results", help="ORFS results folder of the block")
    parser.add_argument("--netlist", help="netlist to simulate, in place of the one found in --results")
    parser.add_argument("--work", required=True, help="build folder of the run")
    parser.add_argument("--cell-models", nargs="+", required=True,
                        help="cell Verilog models, copied into the build folder")
    parser.add_argument("--macro-models", nargs="*", default=[])
    parser.add_argument("--openroad", default="openroad",
                        help="OpenROAD binary that writes a routed netlist from 5_route.odb")
    parser.add_argument("--clock", default="clk")
    parser.add_argument("--reset", default="rst_n")
    arguments = parser.parse_args()
    top = arguments.top

    work = Path(arguments.work)
    work.mkdir(parents=True, exist_ok=True)

    # Pick the netlist, routed before synthesized
    if arguments.netlist:
        netlist, kind = Path(arguments.netlist), "given"
    elif arguments.results:
        netlist, kind = pick_netlist(arguments.results)
        if kind != "routed":
            routed = write_routed_netlist(arguments.results, work, arguments.openroad, top)
            if routed:
                netlist, kind = routed, "routed"
    else:
        print(f"gate: {top} FAIL, neither --netlist nor --results given")
        return 1
    if netlist is None or not netlist.is_file():
        print(f"gate: {top} FAIL, no netlist in {arguments.netlist or arguments.results}")
        return 1
    print(f"gate: {top} {kind} netlist {netlist}")

    # Copy the cell models next to the run
    for model in arguments.cell_models:
        if not Path(model).is_file():
            print(f"gate: {top} FAIL, cell model {model} is missing")
            return 1
    models, delayed = copy_cell_models(arguments.cell_models, work)
    if delayed == 0:
        print(f"gate: {top} FAIL, no flop output found in the cell models")
        return 1

    # Read the ports and apply the data-output rule
    ports = read_ports(netlist, top)
    names = [name for _, _, name in ports]
    for required in (arguments.clock, arguments.reset):
        if required not in names:
            print(f"gate: {top} FAIL, no port {required} in the netlist")
            return 1
    reasons = data_outputs([name for direction, _, name in ports if direction == "output"])
    for name in sorted(reasons):
        print(f"gate: {top} leaves out {name}, {reasons[name]}")

    # Write the testbench
    testbench = work / "gate_tb.v"
    checked, skipped = write_testbench(testbench, top, ports, arguments.clock, arguments.reset,
                                       set(reasons))
    print(f"gate: {top} has {len(ports)} ports, {len(checked)} outputs checked, "
          f"{len(skipped)} data outputs left out")
    if not checked:
        print(f"gate: {top} FAIL, no output to check")
        return 1

    # Compile and run
    image = work / "gate_tb.vvp"
    compile_command = ["iverilog", "-g2012", "-o", str(image), "-s", "gate_tb",
                       str(testbench), str(netlist), *models, *arguments.macro_models]
    print(f"gate: compiling {netlist}")
    compiled = subprocess.run(compile_command, capture_output=True, text=True, check=False)
    (work / "iverilog.log").write_text(compiled.stdout + compiled.stderr, encoding="utf-8")
    if compiled.returncode != 0:
        print("\n".join((compiled.stdout + compiled.stderr).splitlines()[:20]))
        print(f"gate: {top} FAIL, iverilog exited with {compiled.returncode}")
        return 1
    print("gate: running")
    try:
        run = subprocess.run(["vvp", "-n", str(image)], capture_output=True, text=True,
                             check=False, timeout=1800)
    except subprocess.TimeoutExpired:
        print(f"gate: {top} FAIL, vvp did not finish in 1800 s")
        return 1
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
    print(f"gate: {top} passed on the {kind} netlist")
    return 0


if __name__ == "__main__":
    sys.exit(main())
