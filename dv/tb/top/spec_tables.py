"""Register map read from the specification and the C header"""

import os
import re
from dataclasses import dataclass, field

REPO_ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
INTERFACE_DOC = os.path.join(REPO_ROOT, "doc", "interface.rst")
REGISTER_HEADER = os.path.join(REPO_ROOT, "include", "mrs_regs.h")
WORD_MASK = 0xFFFF_FFFF


@dataclass
class ListTable:
    title: str
    header: list
    rows: list


@dataclass
class Register:
    """One 32-bit word of the register map."""

    address: int
    name: str
    access: str
    reset: int
    mask: int
    fields: dict = field(default_factory=dict)
    shadowed: bool = False
    half: str = ""


def clean(text: str) -> str:
    """Drop reST inline markup from a cell."""
    text = text.replace("``", "")
    text = re.sub(r"\\ :sup:`([^`]*)`", r"^\1", text)
    text = re.sub(r":sup:`([^`]*)`", r"^\1", text)
    return " ".join(text.split())


def list_tables(path=INTERFACE_DOC) -> list:
    """Return every list-table of a reST file with its rows of cleaned cells."""
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().splitlines()
    tables = []
    index = 0
    while index < len(lines):
        match = re.match(r"^(\s*)\.\. list-table::\s*(.*)$", lines[index])
        if not match:
            index += 1
            continue
        indent = len(match.group(1))
        title = clean(match.group(2))
        header_rows = 0
        rows = []
        cell_lines = None
        index += 1

        # Take the indented body of the directive
        while index < len(lines):
            line = lines[index]
            if line.strip() and len(line) - len(line.lstrip()) <= indent:
                break
            stripped = line.strip()
            option = re.match(r"^:header-rows:\s*(\d+)", stripped)
            if option:
                header_rows = int(option.group(1))
            elif stripped.startswith("* - ") or stripped == "* -":
                rows.append([])
                cell_lines = [stripped[4:]]
                rows[-1].append(cell_lines)
            elif stripped.startswith("- ") or stripped == "-":
                cell_lines = [stripped[2:]]
                rows[-1].append(cell_lines)
            elif stripped and cell_lines is not None and not stripped.startswith(":"):
                cell_lines.append(stripped)
            index += 1
        cells = [[clean(" ".join(cell)) for cell in row] for row in rows]
        tables.append(ListTable(title, cells[0] if header_rows else [], cells[header_rows:]))
    return tables


def table(tables, prefix) -> ListTable:
    for candidate in tables:
        if candidate.title.startswith(prefix):
            return candidate
    raise KeyError(f"no list-table titled {prefix!r} in the specification")


def bit_range(high, low=None) -> int:
    low = high if low is None else low
    return ((1 << (high - low + 1)) - 1) << low


def field_bits(text: str) -> dict:
    """Return {field name: bit mask} of a Fields cell, the name empty when none is given."""
    fields = {}

    # Expand "S0 [1:0] to S6 [13:12]" into one span
    span = re.search(r"(\w+) \[(\d+):(\d+)\] to (\w+) \[(\d+):(\d+)\]", text)
    if span:
        fields[f"{span.group(1)}_{span.group(4)}"] = bit_range(int(span.group(5)), int(span.group(3)))
        text = text[:span.start()] + text[span.end():]
    for clause in text.split(";"):
        write_only = "reads 0" in clause
        for part in clause.split(","):
            match = re.search(r"(?:([A-Z][A-Z0-9_]*)\b[^\[]*)?\[(\d+)(?::(\d+))?\]", part)
            if not match:
                continue
            high = int(match.group(2))
            low = int(match.group(3)) if match.group(3) is not None else None
            name = match.group(1) or f"bits {high}"
            fields[name] = fields.get(name, 0) | (0 if write_only else bit_range(high, low))
    return fields


def parse_number(text: str) -> int:
    return int(text.replace("_", "").split()[0], 0)


def text_reset(name: str, path=INTERFACE_DOC) -> int:
    """Find 'NAME ... reads 0x...' in the prose for a reset given as 'see text'."""
    with open(path, encoding="utf-8") as handle:
        prose = clean(handle.read())
    match = re.search(re.escape(name) + r"[^.]*?\breads (0x[0-9A-Fa-f_]+)", prose)
    if not match:
        raise ValueError(f"no reset value of {name} in the text")
    return parse_number(match.group(1))


def register_map(path=INTERFACE_DOC) -> dict:
    """Return {address: Register} for every word of the control, profile and counter tables."""
    tables = list_tables(path)
    irq = table(tables, "Interrupts")
    irq_mask = 0
    for bit, _name, _meaning in irq.rows:
        irq_mask |= 1 << int(bit)
    registers = {}
    by_name = {}
    previous = None

    def add(addresses, name, access, reset, fields_text, shadowed):
        nonlocal previous
        reference = re.search(r"^as ([A-Z][A-Z0-9_]*)$", fields_text)
        if fields_text == "as above":
            fields = dict(by_name[previous])
        elif reference:
            fields = dict(by_name[reference.group(1)])
        elif "see the interrupt table" in fields_text or "per IRQ_STATUS bit" in fields_text:
            fields = {"IRQ": irq_mask}
        else:
            fields = field_bits(fields_text)
        by_name[name] = fields
        previous = name
        mask = 0
        for bits in fields.values():
            mask |= bits
        if not fields:
            mask = WORD_MASK if len(addresses) == 1 else (1 << 64) - 1
        for index, address in enumerate(addresses):
            half = "" if len(addresses) == 1 else ("LO", "HI")[index]
            word_mask = mask >> (32 * index) & WORD_MASK
            word_fields = {key: bits >> (32 * index) & WORD_MASK for key, bits in fields.items()}
            registers[address] = Register(address, name, access, reset >> (32 * index) & WORD_MASK, word_mask,
                                          word_fields, shadowed, half)

    for row in table(tables, "Control and status").rows:
        address, name, access, reset, fields_text = row
        reset_value = text_reset(name, path) if reset == "see text" else parse_number(reset)
        add([parse_number(address)], name, access, reset_value, fields_text, False)
    for row in table(tables, "Shadowed profile").rows:
        address, name, reset, fields_text = row
        addresses = [parse_number(part) for part in address.split(",")]
        add(addresses, name, "RW", parse_number(reset), fields_text, True)
    for row in table(tables, "Counters").rows:
        address, name, counts = row
        addresses = [parse_number(part) for part in address.split(",")]
        add(addresses, name, "WC", 0, counts, False)
    return registers


def irq_bits(path=INTERFACE_DOC) -> dict:
    return {name: int(bit) for bit, name, _ in table(list_tables(path), "Interrupts").rows}


@dataclass
class TableBank:
    name: str
    base: int
    bank_stride: int
    entries: int
    banks: int
    mask: int


def table_windows(path=INTERFACE_DOC) -> list:
    """Return the table banks of the 'Table windows' list-table."""
    banks = []
    for address, name, count, entry in table(list_tables(path), "Table windows").rows:
        match = re.match(r"(0x[0-9A-Fa-f]+) \+ (0x[0-9A-Fa-f]+) x b \+ 4 x \w", address)
        entries = re.search(r"= 0 to ([\d,]+)", name)
        if not match or not entries:
            raise ValueError(f"cannot read the table window row {address!r}, {name!r}")
        mask = 0
        for bits in field_bits(entry).values():
            mask |= bits
        if not mask:
            mask = dict((bank.name, bank.mask) for bank in banks).get("range window", WORD_MASK)
        banks.append(TableBank(name.split(",")[0], int(match.group(1), 16), int(match.group(2), 16),
                               int(entries.group(1).replace(",", "")) + 1, int(count), mask))
    return banks


def header_defines(path=REGISTER_HEADER) -> dict:
    """Return {macro: value} of every object-like #define with a plain value."""
    defines = {}
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            match = re.match(r"^#define\s+(\w+)\s+(.+?)\s*(/\*.*)?$", line)
            if not match or "(" in match.group(1):
                continue
            value = match.group(2)
            value = re.sub(r"(0x[0-9A-Fa-f]+|\d+)u\b", r"\1", value)
            try:
                defines[match.group(1)] = int(eval(value, {"__builtins__": {}}))
            except (SyntaxError, NameError, TypeError):
                continue
    return defines


def header_functions(path=REGISTER_HEADER) -> dict:
    """Return {macro: python function} of the function-like address macros."""
    functions = {}
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            match = re.match(r"^#define\s+(\w+)\(([\w, ]+)\)\s+(.+?)\s*$", line)
            if not match:
                continue
            body = re.sub(r"(0x[0-9A-Fa-f]+|\d+)u\b", r"\1", match.group(3))
            functions[match.group(1)] = eval(f"lambda {match.group(2)}: {body}", {"__builtins__": {}})
    return functions


def header_name(register: Register) -> str:
    """Return the header macro of a register word: MRS_NAME, or _LO and _HI for a pair."""
    name = register.name
    if register.half:
        name = re.sub(r"_ADDR$", "", name) + "_" + register.half
    return "MRS_" + name
