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

# Section of the design chapter that holds the tables, and their columns
RULE_SECTION = "Gate-level reset"
RULE_HEADER = ("Output", "Qualifier", "Inactive level")
RULE_LEVELS = {"low": 0, "high": 1}
RULE_NONE = "none"
HEADING_CHARS = "=-~^\"'`#*+.:_"
TABLE_TITLE = re.compile(r"^``(?P<block>\w+)``$")
OUTPUT_CELL = re.compile(r"^``(?P<name>\w+)``$")
QUALIFIER_CELL = re.compile(r"^``(?P<name>\w+)(?:\[(?P<bit>\d+)\])?``$")

# Flop models whose output gets a clock-to-output delay
FLOP_MODULE = re.compile(r"^module\s+(DFF|SDF)\w*_ASAP7_75t_R\b")
FLOP_OUTPUT = re.compile(r"^(\s*)buf\s*\((\s*QN?\s*,)")
FLOP_DELAY_NS = "0.01"

# Port name for a block without a clock or a reset, and the state-holding
# cells such a block must not contain
NO_PORT = "none"
STATE_CELL = re.compile(r"^\s*(?:(?:ASYNC_)?DFF|SDF|DHL|DLL|ICG)\w*_ASAP7_75t_\w+\s|^\s*fakeram7_\w+\s")
TIME_BASE = "time_base"


class RuleError(Exception):
    """A table of the rule that is missing, unparsable or does not fit the netlist."""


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


def heading_level(lines, index, levels):
    """Return the level of the heading whose title is lines[index], or None."""
    if index + 1 >= len(lines):
        return None
    title = lines[index].rstrip()
    underline = lines[index + 1].rstrip()
    if not title or title[0].isspace() or not underline:
        return None
    if underline[0] not in HEADING_CHARS or underline != underline[0] * len(underline):
        return None
    if len(underline) < len(title):
        return None
    if underline[0] not in levels:
        levels.append(underline[0])
    return levels.index(underline[0])


def rule_section(path):
    """Return the lines of the Gate-level reset section with their line numbers."""
    lines = Path(path).read_text(encoding="utf-8").splitlines()
    levels = []
    start = None
    level = None
    for index in range(len(lines)):
        found = heading_level(lines, index, levels)
        if found is None:
            continue
        if start is None:
            if lines[index].strip() == RULE_SECTION:
                start, level = index + 2, found
        elif found <= level:
            return [(number + 1, lines[number]) for number in range(start, index)]
    if start is None:
        raise RuleError(f"{path} has no section {RULE_SECTION}")
    return [(number + 1, lines[number]) for number in range(start, len(lines))]


def split_rows(body, path):
    """Split the body lines of a list-table into rows of cell texts."""
    rows = []
    cell_indent = None
    for number, line in body:
        if not line.strip():
            continue
        row = re.match(r"^(\s*)\* - ?(.*)$", line)
        cell = re.match(r"^(\s*)- ?(.*)$", line)
        if row:
            rows.append([row.group(2).strip()])
            cell_indent = len(row.group(1)) + 2
        elif cell and rows and len(cell.group(1)) == cell_indent:
            rows[-1].append(cell.group(2).strip())
        elif rows and cell_indent is not None and len(line) - len(line.lstrip()) > cell_indent:
            rows[-1][-1] = (rows[-1][-1] + " " + line.strip()).strip()
        else:
            raise RuleError(f"{path}:{number}: unparsable line in a table: {line.strip()}")
    return rows


def read_tables(path):
    """Return {block: (line, rows)} for every titled list-table of the rule section."""
    section = rule_section(path)
    tables = {}
    index = 0
    while index < len(section):
        number, line = section[index]
        directive = re.match(r"^(\s*)\.\. list-table::\s*(.*)$", line)
        index += 1
        if not directive:
            continue
        indent = len(directive.group(1))
        title = directive.group(2).strip()

        # Take the options, then the indented body up to the first line back at the margin
        header_rows = 0
        body = []
        while index < len(section):
            body_number, body_line = section[index]
            if body_line.strip() and len(body_line) - len(body_line.lstrip()) <= indent:
                break
            option = re.match(r"^\s*:([\w-]+):\s*(.*)$", body_line)
            if option and not body:
                if option.group(1) == "header-rows":
                    header_rows = int(option.group(2))
            elif body_line.strip() or body:
                body.append((body_number, body_line))
            index += 1
        if not title:
            continue

        # A titled table must name a block and have the rule's columns
        match = TABLE_TITLE.match(title)
        if not match:
            raise RuleError(f"{path}:{number}: table title {title} is not a block name in double backquotes")
        block = match.group("block")
        if block in tables:
            raise RuleError(f"{path}:{number}: second table for {block}")
        rows = split_rows(body, path)
        if header_rows != 1 or not rows or tuple(rows[0]) != RULE_HEADER:
            raise RuleError(f"{path}:{number}: table {block} must have one header row "
                            f"{', '.join(RULE_HEADER)}")
        tables[block] = (number, rows[1:])
    return tables


def parse_rows(block, number, rows, path):
    """Return the listed outputs of a block, {output: (qualifiers, level)}."""
    if not rows:
        raise RuleError(f"{path}:{number}: table {block} has no body row")
    if len(rows) == 1 and rows[0][0] == RULE_NONE:
        if any(cell for cell in rows[0][1:]) or len(rows[0]) != len(RULE_HEADER):
            raise RuleError(f"{path}:{number}: table {block}, a row of none must have empty cells")
        return {}
    listed = {}
    for row in rows:
        if len(row) != len(RULE_HEADER):
            raise RuleError(f"{path}:{number}: table {block}, row {row} does not have "
                            f"{len(RULE_HEADER)} cells")
        output_cell, qualifier_cell, level_cell = row
        output = OUTPUT_CELL.match(output_cell)
        if not output:
            raise RuleError(f"{path}:{number}: table {block}, output {output_cell} is not a port name")
        qualifiers = []
        for text in qualifier_cell.split(" and "):
            qualifier = QUALIFIER_CELL.match(text.strip())
            if not qualifier:
                raise RuleError(f"{path}:{number}: table {block}, qualifier {text} is neither a port "
                                f"nor port[bit]")
            bit = qualifier.group("bit")
            qualifiers.append((qualifier.group("name"), int(bit) if bit is not None else None))
        if level_cell not in RULE_LEVELS:
            raise RuleError(f"{path}:{number}: table {block}, inactive level {level_cell} is neither "
                            f"{' nor '.join(RULE_LEVELS)}")
        name = output.group("name")
        if name in listed:
            raise RuleError(f"{path}:{number}: table {block} lists {name} twice")
        listed[name] = (qualifiers, RULE_LEVELS[level_cell])
    return listed


def check_rows(block, listed, ports, path):
    """Check that every listed output and qualifier is an output of the netlist that fits."""
    outputs = {name: width for direction, width, name in ports if direction == "output"}
    for name, (qualifiers, _) in listed.items():
        if name not in outputs:
            raise RuleError(f"{path}: table {block} lists {name}, which is not an output of the netlist")
        for qualifier, bit in qualifiers:
            if qualifier not in outputs:
                raise RuleError(f"{path}: table {block}, qualifier {qualifier} of {name} is not an "
                                f"output of the netlist")
            width = outputs[qualifier]
            if bit is not None and bit >= width:
                raise RuleError(f"{path}: table {block}, qualifier {qualifier}[{bit}] of {name} is "
                                f"outside its {width} bits")


def qualifier_text(qualifiers):
    return " and ".join(name if bit is None else f"{name}[{bit}]" for name, bit in qualifiers)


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


def count_state_cells(netlist):
    """Return the number of flop, latch, clock-gate and macro instances in a netlist."""
    with open(netlist, encoding="utf-8") as handle:
        return sum(1 for line in handle if STATE_CELL.match(line))


def write_testbench(path, top, ports, clock, reset, listed):
    """Write a testbench that starts the netlist from X through reset.

    A block without a clock port runs on a time base of the same period that
    drives nothing. A block without a reset port goes through the same phases
    with its outputs checked from the first one on.
    """
    inputs = [port for port in ports if port[0] == "input" and port[2] not in (clock, reset)]
    clock = clock or TIME_BASE
    outputs = [port for port in ports if port[0] == "output"]
    widths = {name: width for _, width, name in outputs}
    checked = [name for _, _, name in outputs if name not in listed]
    excused = [name for _, _, name in outputs if name in listed]
    lines = ["`timescale 1ps / 1ps", "", "module gate_tb;", ""]
    lines.append(f"  reg {clock} = 1'b0;")
    if reset:
        lines.append(f"  reg {reset} = 1'bx;")
    for _, width, name in inputs:
        lines.append(f"  reg [{width - 1}:0] {name} = {width}'d0;")
    for _, width, name in outputs:
        lines.append(f"  wire [{width - 1}:0] {name};")
    lines.append("  reg clock_run = 1'b1;")
    lines.append(f"  reg [8*24-1:0] phase = \"{'before reset' if reset else 'first phase'}\";")
    lines.append("  integer cycle = 0;")
    lines.append(f"  reg [{len(outputs) - 1}:0] reported = 0;")
    lines.append(f"  reg [{len(outputs) - 1}:0] failed = 0;")
    lines.append(f"  integer unknown_cycles [0:{len(outputs) - 1}];")
    lines.append("  integer index;")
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

    # Check every output at each falling edge, a listed one against its qualifiers
    lines.append("  task check_outputs;")
    lines.append("    begin")
    for index, (_, _, name) in enumerate(outputs):
        unknown = f"((^{name}) === 1'bx)"
        if name in listed:
            qualifiers, level = listed[name]
            inactive = " && ".join(
                f"({qualifier} === {widths[qualifier]}'b{str(level) * widths[qualifier]})" if bit is None
                else f"({qualifier}[{bit}] === 1'b{level})"
                for qualifier, bit in qualifiers)
            text = qualifier_text(qualifiers)
            lines.append(f"      if ({unknown} && ({inactive})) unknown_cycles[{index}] = "
                         f"unknown_cycles[{index}] + 1;")
            lines.append(f"      if ({unknown} && !({inactive}) && !reported[{index}]) begin")
            lines.append(f"        reported[{index}] = 1'b1;")
            lines.append(f"        failed[{index}] = 1'b1;")
            lines.append(f"        $display(\"gate: cycle %0d, %0s, {name} is unknown while {text} is not "
                         f"known and inactive: %b, {text} %b\", cycle, phase, {name}, "
                         f"{{{', '.join(q if b is None else f'{q}[{b}]' for q, b in qualifiers)}}});")
            lines.append("      end")
        else:
            lines.append(f"      if ({unknown} && !reported[{index}]) begin")
            lines.append(f"        reported[{index}] = 1'b1;")
            lines.append(f"        failed[{index}] = 1'b1;")
            lines.append(f"        $display(\"gate: cycle %0d, %0s, {name} is unknown: %b\", cycle, phase, "
                         f"{name});")
            lines.append("      end")
    lines.append("    end")
    lines.append("  endtask")
    lines.append("")

    # Start from X, assert reset, release it and watch the outputs
    lines.append("  initial begin")
    lines.append(f"    for (index = 0; index < {len(outputs)}; index = index + 1) unknown_cycles[index] = 0;")
    lines.append(f"    $display(\"gate: {top}, {len(checked)} outputs checked, {len(excused)} listed outputs "
                 f"checked against their qualifiers\");")
    if reset:
        lines.append(f"    repeat ({RESET_UNKNOWN_CYCLES}) @(negedge {clock});")
    else:
        lines.append(f"    repeat ({RESET_UNKNOWN_CYCLES}) begin")
        lines.append(f"      @(negedge {clock});")
        lines.append("      check_outputs;")
        lines.append("    end")
    count = " + ".join(f"(((^{name}) === 1'bx) ? 1 : 0)" for _, _, name in outputs)
    lines.append(f"    $display(\"gate: cycle %0d, %0d of {len(outputs)} outputs unknown "
                 f"{'before reset' if reset else 'in the first phase'}\", cycle, {count});")

    # Assert reset with the clock stopped, so only the asynchronous reset acts
    lines.append("    clock_run = 1'b0;")
    if reset:
        lines.append(f"    {reset} = 1'b0;")
        lines.append("    $display(\"gate: cycle %0d, reset asserted with the clock stopped\", cycle);")
    else:
        lines.append(f"    $display(\"gate: cycle %0d, no reset port, {clock} stopped\", cycle);")
    lines.append(f"    #({RESET_STOPPED_CYCLES} * {CLOCK_PERIOD_PS});")
    lines.append(f"    phase = \"{'clock stopped in reset' if reset else 'clock stopped'}\";")
    lines.append("    check_outputs;")
    lines.append("    clock_run = 1'b1;")
    lines.append(f"    $display(\"gate: cycle %0d, {'clock started in reset' if reset else clock + ' started'}\", "
                 f"cycle);")
    lines.append(f"    repeat ({RESET_CYCLES}) @(negedge {clock});")
    lines.append(f"    phase = \"{'last reset cycle' if reset else 'third phase'}\";")
    lines.append("    reported = 0;")
    lines.append("    check_outputs;")
    lines.append(f"    phase = \"{'after reset' if reset else 'last phase'}\";")
    lines.append("    reported = 0;")
    if reset:
        lines.append(f"    {reset} = 1'b1;")
        lines.append("    $display(\"gate: cycle %0d, reset released\", cycle);")
    lines.append(f"    repeat ({CHECK_CYCLES}) begin")
    lines.append(f"      @(negedge {clock});")
    lines.append("      check_outputs;")
    lines.append("    end")

    # Say how long each listed output was unknown under its inactive qualifiers
    for index, (_, _, name) in enumerate(outputs):
        if name in listed:
            text = qualifier_text(listed[name][0])
            lines.append(f"    $display(\"gate: listed {name} unknown with {text} inactive in %0d of "
                         f"{CHECK_CYCLES + 2} checks\", unknown_cycles[{index}]);")
    lines.append("    if (failed == 0) begin")
    lines.append(f"      $display(\"gate: {top} passed, every output known or qualified inactive through "
                 f"{CHECK_CYCLES} cycles {'after reset' if reset else 'of the last phase'}\");")
    lines.append("    end else begin")
    lines.append(f"      $display(\"gate: {top} FAIL, %0d outputs unknown outside the rule\", $countones(failed));")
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
    return checked, excused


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
    parser.add_argument("--rules", required=True,
                        help="design chapter whose Gate-level reset section holds the tables")
    parser.add_argument("--results", help="ORFS results folder of the block")
    parser.add_argument("--netlist", help="netlist to simulate, in place of the one found in --results")
    parser.add_argument("--work", required=True, help="build folder of the run")
    parser.add_argument("--cell-models", nargs="+", required=True,
                        help="cell Verilog models, copied into the build folder")
    parser.add_argument("--macro-models", nargs="*", default=[])
    parser.add_argument("--openroad", default="openroad",
                        help="OpenROAD binary that writes a routed netlist from 5_route.odb")
    parser.add_argument("--clock", default="clk",
                        help=f"clock port, or {NO_PORT} for a block with no state-holding cell")
    parser.add_argument("--reset", default="rst_n",
                        help=f"asynchronous reset port, or {NO_PORT} for a block with no state-holding cell")
    arguments = parser.parse_args()
    top = arguments.top

    work = Path(arguments.work)
    work.mkdir(parents=True, exist_ok=True)

    # Read the block's table before anything is built
    try:
        tables = read_tables(arguments.rules)
        if top not in tables:
            raise RuleError(f"{arguments.rules} has no table ``{top}`` in section {RULE_SECTION}")
        number, rows = tables[top]
        listed = parse_rows(top, number, rows, arguments.rules)
    except (OSError, RuleError, ValueError) as error:
        print(f"gate: {top} FAIL, {error}")
        return 1
    print(f"gate: {top} table at {arguments.rules}:{number}, {len(listed)} outputs listed")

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

    # Read the ports and fit the table to them
    ports = read_ports(netlist, top)
    names = [name for _, _, name in ports]
    clock = None if arguments.clock == NO_PORT else arguments.clock
    reset = None if arguments.reset == NO_PORT else arguments.reset
    for required in (clock, reset):
        if required is not None and required not in names:
            print(f"gate: {top} FAIL, no port {required} in the netlist")
            return 1

    # Run a block without a clock or a reset only if nothing in it holds state
    if clock is None or reset is None:
        state_cells = count_state_cells(netlist)
        if state_cells:
            print(f"gate: {top} FAIL, {state_cells} flop, latch, clock-gate or macro instances in a "
                  f"netlist run without a {'clock' if clock is None else 'reset'}")
            return 1
        if TIME_BASE in names:
            print(f"gate: {top} FAIL, port {TIME_BASE} clashes with the testbench time base")
            return 1
        print(f"gate: {top} has no flop, latch, clock gate or macro, run with "
              f"{'no clock' if clock is None else 'clock ' + clock} and "
              f"{'no reset' if reset is None else 'reset ' + reset}")
    try:
        check_rows(top, listed, ports, arguments.rules)
    except RuleError as error:
        print(f"gate: {top} FAIL, {error}")
        return 1
    for name in sorted(listed):
        qualifiers, level = listed[name]
        print(f"gate: {top} lists {name}, may be unknown while {qualifier_text(qualifiers)} is "
              f"{'high' if level else 'low'}")

    # Write the testbench
    testbench = work / "gate_tb.v"
    checked, excused = write_testbench(testbench, top, ports, clock, reset, listed)
    print(f"gate: {top} has {len(ports)} ports, {len(checked)} outputs checked, "
          f"{len(excused)} listed outputs checked against their qualifiers")
    if not checked and not excused:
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
    for line in gate_lines[:80]:
        print(line)
    if len(gate_lines) > 80:
        print(f"gate: {len(gate_lines) - 80} more lines in {work / 'vvp.log'}")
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
