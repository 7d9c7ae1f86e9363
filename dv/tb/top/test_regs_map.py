"""Register map against the interface chapter and the C header"""

import re

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

import spec_tables as spec
from mrs_model import ingest
from top_env import ChirpStart, TopEnv, report, seed_for

WATCHDOG_CYCLES = 400_000
REGISTER_SPACE = 0x400
TABLE_SPACE_END = 0x1_0000
CHANNEL_ENTRIES = 256
HEADER_ADDRESS_SECTIONS = ("Control and status", "Shadowed profile", "Counters")


def header_address_macros(path=spec.REGISTER_HEADER) -> dict:
    """Return the first block of defines under each register section comment of the header."""
    macros = {}
    section = None
    in_block = False
    defines = spec.header_defines(path)
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            comment = re.match(r"^/\*\s*(.*?)\s*\*/$", line.strip())
            if comment:
                section = comment.group(1) if comment.group(1).startswith(HEADER_ADDRESS_SECTIONS) else None
                in_block = section is not None
                continue
            if not line.strip():
                in_block = False
                continue
            match = re.match(r"^#define\s+(\w+)\s", line)
            if in_block and match and match.group(1) in defines:
                macros[match.group(1)] = defines[match.group(1)]
    return macros


def check_header(registers) -> list:
    """Compare include/mrs_regs.h with the register tables of the specification."""
    errors = []
    defines = spec.header_defines()
    functions = spec.header_functions()

    # Register addresses both ways
    expected = {spec.header_name(register): address for address, register in registers.items()}
    for name, address in sorted(expected.items(), key=lambda item: item[1]):
        if name not in defines:
            errors.append(f"header lacks {name} ({address:#05x})")
        elif defines[name] != address:
            errors.append(f"header {name} is {defines[name]:#05x}, the specification has {address:#05x}")
    for name, value in header_address_macros().items():
        if name not in expected:
            errors.append(f"header {name} ({value:#05x}) names no register of the specification")

    # Interrupt bits
    for name, bit in spec.irq_bits().items():
        macro = f"MRS_IRQ_{name}"
        if defines.get(macro) != 1 << bit:
            errors.append(f"header {macro} is {defines.get(macro)}, expected bit {bit}")

    # Fields of the control registers, the drop causes and the CFAR windows
    prefixes = {"CTRL": "MRS_CTRL_", "COMMIT": "MRS_COMMIT_", "STATUS": "MRS_STATUS_", "ERR_INJECT": "MRS_ERR_INJECT_",
                "DROP_CAUSE": "MRS_DROP_", "LANE_MASK": "MRS_LANE_MASK_", "CHIRP_PROFILE": "MRS_CHIRP_PROFILE_",
                "RANGE_BINS": "MRS_RANGE_BINS_", "GROUP": "MRS_", "RANGE_SCHEDULE": "MRS_SCHEDULE_",
                "INGEST_CTRL": "MRS_INGEST_", "TABLE_SELECT": "MRS_TABLE_", "CFAR_CTRL": "MRS_CFAR_",
                "CFAR_RANGE_WINDOW": "MRS_CFAR_", "CFAR_RANGE_OFFSET": "MRS_CFAR_", "ANGLE_CTRL": "MRS_ANGLE_",
                "PHASE_STEP": "MRS_PHASE_", "FRAME_CTRL": "MRS_FRAME_", "DDM_CTRL": "MRS_DDM_"}
    by_name = {register.name: register for register in registers.values()}
    checked = 0
    for register_name, prefix in prefixes.items():
        register = by_name[register_name]
        for field_name, mask in register.fields.items():
            macro = prefix + field_name
            bits = mask or _written_bit(register_name, field_name)
            if bits and bits & (bits - 1) == 0:
                checked += 1
                if defines.get(macro) != bits:
                    errors.append(f"header {macro} is {defines.get(macro)}, expected {bits:#x}")
            elif macro + "_MASK" in defines:
                checked += 1
                if defines[macro + "_MASK"] != bits:
                    errors.append(f"header {macro}_MASK is {defines[macro + '_MASK']:#x}, expected {bits:#x}")
            elif bits and re.fullmatch(r"[A-Z][A-Z0-9]*(_[A-Z][A-Z0-9]*)*", field_name) \
                    and not re.fullmatch(r"S\d+_S\d+", field_name):
                errors.append(f"header lacks {macro}_MASK ({bits:#x})")

            # Every field of more than one bit needs its shift too
            if bits and bits & (bits - 1) and macro + "_SHIFT" not in defines \
                    and not re.fullmatch(r"S\d+_S\d+", field_name):
                errors.append(f"header lacks {macro}_SHIFT")
            if bits and macro + "_SHIFT" in defines:
                checked += 1
                low = (bits & -bits).bit_length() - 1
                if defines[macro + "_SHIFT"] != low:
                    errors.append(f"header {macro}_SHIFT is {defines[macro + '_SHIFT']}, expected {low}")
    if defines.get("MRS_ID_VALUE") != by_name["ID"].reset:
        errors.append(f"header MRS_ID_VALUE {defines.get('MRS_ID_VALUE')}, expected {by_name['ID'].reset:#x}")

    # Reset values, one macro per word and one shared by the counters
    reset_macros = set()
    for register in registers.values():
        if register.name == "ID":
            continue
        macro = "MRS_COUNTER_RESET" if register.access == "WC" else spec.header_name(register) + "_RESET"
        reset_macros.add(macro)
        checked += 1
        if macro not in defines:
            errors.append(f"header lacks {macro} ({register.reset:#010x})")
        elif defines[macro] != register.reset:
            errors.append(f"header {macro} is {defines[macro]:#010x}, the specification has {register.reset:#010x} "
                          f"for {register.name}{register.half}")
    for name in sorted(set(defines) - reset_macros):
        if name.endswith("_RESET"):
            errors.append(f"header {name} names no register of the specification")

    # Table window macros at every bank and a few entries
    macro_of = {"range window": "MRS_RANGE_WINDOW", "Doppler window": "MRS_DOPPLER_WINDOW",
                "channel calibration": "MRS_CALIBRATION", "virtual-array map": "MRS_ARRAY_MAP"}
    for bank_table in spec.table_windows():
        function = functions.get(macro_of[bank_table.name])
        if function is None:
            errors.append(f"header lacks {macro_of[bank_table.name]}(bank, index)")
            continue
        for bank in range(bank_table.banks):
            for index in (0, 1, bank_table.entries - 1):
                address = bank_table.base + bank_table.bank_stride * bank + 4 * index
                if function(bank, index) != address:
                    errors.append(f"header {macro_of[bank_table.name]}({bank}, {index}) is "
                                  f"{function(bank, index):#x}, expected {address:#x}")
    array_map = next(bank_table for bank_table in spec.table_windows() if bank_table.name == "virtual-array map")
    if defines.get("MRS_ARRAY_MAP_ENABLE", 0) & array_map.mask != 1 << 31:
        errors.append("header MRS_ARRAY_MAP_ENABLE is not bit 31")
    # Bit positions of the list header and record beats, where the header names them
    tables = spec.list_tables()
    for prefix, title in (("MRS_HEADER_", "List header"), ("MRS_RECORD_", "Detection record")):
        spans = {}
        for bits, _ in spec.table(tables, title).rows:
            high, _, low = bits.partition(":")
            spans[int(low or high)] = int(high) - int(low or high) + 1
        for name, value in defines.items():
            if not name.startswith(prefix):
                continue
            checked += 1
            if name.endswith("_BIT") and value not in spans:
                errors.append(f"header {name} is bit {value}, which starts no field of the {title.lower()} table")
            width_of = name[:-len("_WIDTH")] + "_BIT"
            if name.endswith("_WIDTH") and width_of in defines and spans.get(defines[width_of]) != value:
                errors.append(f"header {name} is {value}, the field at bit {defines[width_of]} is "
                              f"{spans.get(defines[width_of])} bits wide")
    cocotb.log.info(f"header: {len(expected)} register words, {checked} fields, interrupt bits and table macros "
                    "compared")
    return errors


def _written_bit(register_name, field_name):
    """Return the bit of a write-only field, which has no readable mask."""
    bits = spec.field_bits(_fields_text(register_name))
    if field_name in bits and bits[field_name] == 0:
        match = re.search(re.escape(field_name) + r" \[(\d+)\]", _fields_text(register_name))
        return 1 << int(match.group(1)) if match else 0
    return 0


def _fields_text(register_name):
    for row in spec.table(spec.list_tables(), "Control and status").rows:
        if row[1] == register_name:
            return row[4]
    return ""


class MapChecker:
    """Register accesses with the expected contents of every word."""

    def __init__(self, env, registers):
        self.env = env
        self.registers = registers
        self.state = {address: register.reset for address, register in registers.items()}
        self.errors = []
        self.accesses = 0

    def error(self, message):
        if len(self.errors) < 60:
            self.errors.append(message)

    async def read(self, address, expect_error=False):
        self.accesses += 1
        data, slave_error = await self.env.access(address)
        if slave_error != expect_error:
            self.error(f"read of {address:#06x}: PSLVERR {slave_error}, expected {int(expect_error)}")
        return data

    async def write(self, address, value, expect_error=False):
        self.accesses += 1
        _, slave_error = await self.env.access(address, value)
        if slave_error != expect_error:
            self.error(f"write of {value:#010x} to {address:#06x}: PSLVERR {slave_error}, "
                       f"expected {int(expect_error)}")

    async def expect(self, address, value, label):
        seen = await self.read(address)
        if seen != value:
            self.error(f"{label}: {address:#06x} reads {seen:#010x}, expected {value:#010x}")
        return seen

    async def compare_all(self, label):
        """Read every register word and compare it with the expected state."""
        for address, value in self.state.items():
            if self.registers[address].name in ("STATUS",):
                continue
            await self.expect(address, value, label)


@cocotb.test()
async def test_regs_map(dut):
    """Every register of the interface chapter: reset, access type, ones and zeros, reserved bits and PSLVERR."""
    registers = spec.register_map()
    env = TopEnv(dut, seed_for("regs_map"))
    rng = np.random.default_rng(seed_for("regs_map"))
    await env.reset()
    env.start_watchdog(WATCHDOG_CYCLES, "register map")
    env.progress(f"{len(registers)} register words read from the specification")

    header_errors = check_header(registers)
    env.progress(f"header: {len(header_errors)} disagreements with the specification")
    check = MapChecker(env, registers)

    # Reset values and reserved bits of the reset values
    env.progress("reset values")
    for address, register in registers.items():
        if register.reset & ~register.mask:
            check.error(f"specification: reset {register.reset:#x} of {register.name} sets a reserved bit")
        await check.expect(address, register.reset, f"reset value of {register.name}")
    if int(dut.irq.value):
        check.error("irq high after reset")

    by_name = {register.name: register for register in registers.values()}
    commit = by_name["COMMIT"].address

    # Access type of every word
    env.progress("ones and zeros written to every register word")
    for address, register in registers.items():
        access = register.access
        if access == "RO":
            before = await check.read(address)
            await check.write(address, 0xFFFF_FFFF, expect_error=True)
            await check.write(address, 0, expect_error=True)
            after = await check.read(address)
            if register.name != "STATUS" and after != before:
                check.error(f"read-only {register.name} changed from {before:#x} to {after:#x}")
            if after & ~register.mask:
                check.error(f"{register.name} reads {after:#x} with a reserved bit set")
        elif access == "RW":
            if register.shadowed:
                await check.write(commit, 1)
            await check.write(address, 0xFFFF_FFFF)
            await check.expect(address, register.mask, f"all ones to {register.name}{register.half}")
            if register.shadowed:
                await check.expect(commit, 0, f"COMMIT after a write to {register.name}{register.half}")
            if register.name == "IRQ_ENABLE" and int(dut.irq.value):
                check.error("irq high with every enable set and no status bit")
            await check.write(address, 0)
            await check.expect(address, 0, f"all zeros to {register.name}{register.half}")
            value = int(rng.integers(0, 1 << 32))
            await check.write(address, value)
            await check.expect(address, value & register.mask, f"{value:#010x} to {register.name}{register.half}")
            await check.write(address, register.reset)
            await check.expect(address, register.reset, f"reset value written back to {register.name}")
        elif access == "W1S":
            await check.write(address, 0)
            await check.expect(address, 0, "COMMIT after writing 0")
            await check.write(address, 0xFFFF_FFFF)
            await check.expect(address, register.mask, "COMMIT after writing ones")
            await check.write(address, 0)
            await check.expect(address, register.mask, "COMMIT after writing 0 while set")
            await check.write(by_name["LANE_MASK"].address, by_name["LANE_MASK"].reset)
            await check.expect(address, 0, "COMMIT after a shadow write")
        elif access == "W1C":
            await check.write(address, 0xFFFF_FFFF)
            await check.expect(address, 0, f"{register.name} after writing ones")
            await check.write(address, 0)
            await check.expect(address, 0, f"{register.name} after writing zeros")
        elif access == "WO":
            # Arms every error buffer; the block is reset before any traffic
            await check.write(address, 0xFFFF_FFFF)
            await check.expect(address, 0, f"write-only {register.name} after writing ones")
            await check.write(address, 0)
            await check.expect(address, 0, f"write-only {register.name} after writing zeros")
        elif access == "WC":
            await check.write(address, 0xFFFF_FFFF)
            await check.expect(address, 0, f"counter {register.name}{register.half} after writing ones")
            await check.write(address, 0)
            await check.expect(address, 0, f"counter {register.name}{register.half} after writing zeros")
        else:
            check.error(f"unknown access code {access} of {register.name}")
    check.state[by_name["CTRL"].address] = by_name["CTRL"].reset

    # Errors on unmapped, unaligned and read-only words
    env.progress("PSLVERR on every unmapped word of the register space")
    unmapped = [address for address in range(0, REGISTER_SPACE, 4) if address not in registers]
    for address in unmapped:
        await check.read(address, expect_error=True)
        await check.write(address, 0xFFFF_FFFF, expect_error=True)
    banks = spec.table_windows()
    holes = []
    for bank_table in banks:
        for bank in range(bank_table.banks):
            start = bank_table.base + bank_table.bank_stride * bank
            holes += range(start + 4 * bank_table.entries, start + min(bank_table.bank_stride, 4 * CHANNEL_ENTRIES), 4)
    env.progress(f"PSLVERR on {len(holes)} channel words 192 to 255 of the calibration and array-map banks")
    for address in holes:
        await check.read(address, expect_error=True)
        await check.write(address, 0xFFFF_FFFF, expect_error=True)
    table_end = max(bank_table.base + bank_table.bank_stride * bank_table.banks for bank_table in banks)
    samples = [REGISTER_SPACE, 0x1000, 0x3FFC, table_end, table_end + 0x400, TABLE_SPACE_END - 4]
    samples += [int(address) * 4 for address in rng.integers(REGISTER_SPACE // 4, 0x4000 // 4, 8)]
    samples += [int(address) * 4 for address in rng.integers(table_end // 4, TABLE_SPACE_END // 4, 8)]
    env.progress(f"PSLVERR on {len(samples)} words outside the register and table windows")
    for address in samples:
        await check.read(address, expect_error=True)
        await check.write(address, 0xFFFF_FFFF, expect_error=True)
    env.progress("PSLVERR on unaligned addresses")
    unaligned = [address + offset for address in list(registers)[::3] for offset in (1, 2, 3)]
    unaligned += [bank_table.base + offset for bank_table in banks for offset in (1, 2, 3)]
    for address in unaligned:
        await check.read(address, expect_error=True)
        await check.write(address, 0xFFFF_FFFF, expect_error=True)
    await check.compare_all("after the error accesses")

    # Array-map entries read 0 after reset, where the specification says so
    with open(spec.INTERFACE_DOC, encoding="utf-8") as handle:
        reset_zero = "every array-map entry reads 0" in " ".join(handle.read().split())
    if reset_zero:
        array_map = next(bank_table for bank_table in spec.table_windows() if bank_table.name == "virtual-array map")
        env.progress("array-map entries after reset")
        for bank in range(array_map.banks):
            for index in range(array_map.entries):
                await check.expect(array_map.base + array_map.bank_stride * bank + 4 * index, 0,
                                   f"array-map bank {bank} entry {index} after reset")

    # Tables: bank 0 busy, the others free
    busy = await check.read(by_name["BANK_BUSY"].address)
    env.progress(f"table banks, BANK_BUSY {busy:#06x}")
    busy_shift = {"range window": 0, "Doppler window": 4, "channel calibration": 8, "virtual-array map": 12}
    for bank_table in banks:
        last = bank_table.entries - 1
        for bank in range(bank_table.banks):
            entries = sorted({0, last, *(int(index) for index in rng.integers(0, bank_table.entries, 2))})
            is_busy = bool(busy >> (busy_shift[bank_table.name] + bank) & 1)
            for index in entries:
                address = bank_table.base + bank_table.bank_stride * bank + 4 * index
                if is_busy:
                    before = await check.read(address)
                    await check.write(address, ~before & 0xFFFF_FFFF, expect_error=True)
                    await check.expect(address, before, f"busy {bank_table.name} bank {bank} entry {index}")
                    continue
                for value in (0xFFFF_FFFF, 0, int(rng.integers(0, 1 << 32))):
                    await check.write(address, value)
                    await check.expect(address, value & bank_table.mask,
                                       f"{bank_table.name} bank {bank} entry {index} after {value:#010x}")
    if busy != by_name["BANK_BUSY"].reset:
        check.error(f"BANK_BUSY {busy:#x} before any commit, expected {by_name['BANK_BUSY'].reset:#x}")

    # W1C and WC with real events: a chirp and its valids outside a frame
    env.progress("IRQ_STATUS W1C and counter WC after a chirp outside any frame")
    irq_bits = spec.irq_bits()
    extra = 1 << irq_bits["EXTRA_SAMPLES"]
    await check.write(by_name["IRQ_ENABLE"].address, extra)
    await check.write(by_name["CTRL"].address, 1)
    chirp = ingest.Chirp(tx_slot=0, i=np.zeros((16, 3), dtype=np.int64), q=np.zeros((16, 3), dtype=np.int64),
                         gaps=np.array([4, 8, 8], dtype=np.int64))
    await env.play_segment([ChirpStart(chirp, 20)])
    await env.clock_cycles(20)
    status_address = by_name["IRQ_STATUS"].address
    await check.expect(status_address, extra, "IRQ_STATUS after stray valids")
    await check.expect(by_name["EXTRA_SAMPLES"].address, 3, "EXTRA_SAMPLES after three stray valids")
    await check.expect(by_name["EXTRA_CHIRPS"].address, 1, "EXTRA_CHIRPS after a stray chirp-start")
    if not int(dut.irq.value):
        check.error("irq low with EXTRA_SAMPLES set and enabled")
    await check.write(status_address, 0)
    await check.expect(status_address, extra, "IRQ_STATUS after writing 0")
    await check.write(status_address, ~extra & 0xFFFF_FFFF)
    await check.expect(status_address, extra, "IRQ_STATUS after writing 1 to every other bit")
    await check.write(status_address, extra)
    await check.expect(status_address, 0, "IRQ_STATUS after writing 1 to the set bit")
    if int(dut.irq.value):
        check.error("irq high after the W1C write")
    await check.write(by_name["EXTRA_SAMPLES"].address, 0)
    await check.expect(by_name["EXTRA_SAMPLES"].address, 0, "EXTRA_SAMPLES after a write of 0")
    await check.write(by_name["EXTRA_CHIRPS"].address, 0x1234_5678)
    await check.expect(by_name["EXTRA_CHIRPS"].address, 0, "EXTRA_CHIRPS after a write of 0x12345678")

    # Drop the error requests armed by the ERR_INJECT write
    await env.reset()
    env.stop_watchdog()
    env.progress(f"{check.accesses} register accesses")
    report(header_errors + check.errors, "register map")


# Write strobes other than all four, none included, and every protection code
PARTIAL_STROBES = (0x0, 0x1, 0x2, 0x4, 0x8, 0x3, 0xC, 0x5, 0xA, 0x7, 0xE)
TABLE_WORDS = {"range window": (0x4000 + 0x2000, 0x3_FFFF), "Doppler window": (0x8000 + 0x400, 0x3_FFFF),
               "calibration": (0x9000 + 0x400, 0xFFFF_FFFF), "array map": (0xA000 + 0x400, 0x8000_1FFF)}


@cocotb.test()
async def test_strobes_ignored(dut):
    """PSTRB and PPROT are ignored: every write with partial or no strobes writes the whole word."""
    registers = spec.register_map()
    env = TopEnv(dut, seed_for("regs_strobes"))
    rng = np.random.default_rng(seed_for("regs_strobes"))
    await env.reset()
    env.start_watchdog(WATCHDOG_CYCLES, "strobes ignored")
    errors = []
    checked = 0
    seen_strobes = set()
    partial = [False]

    # Keep the strobes at the pins in the access phases of the writes below
    async def watch_strobes():
        while True:
            await FallingEdge(dut.clk)
            if partial[0] and int(dut.apb_psel.value) and int(dut.apb_penable.value) and int(dut.apb_pwrite.value):
                seen_strobes.add(int(dut.apb_pstrb.value))

    watcher = cocotb.start_soon(watch_strobes())

    async def write(address, value):
        strobes = int(rng.choice(PARTIAL_STROBES))
        partial[0] = True
        await env.apb.write(address, value, strb=strobes, prot=int(rng.integers(0, 8)))
        partial[0] = False
        if int(dut.apb_pslverr.value):
            errors.append(f"write of {value:#010x} to {address:#06x} with PSTRB {strobes:#x} returned PSLVERR")
        return strobes

    async def expect(address, expected, label, strobes):
        nonlocal checked
        seen = int.from_bytes(await env.apb.read(address, prot=int(rng.integers(0, 8))), "little")
        checked += 1
        if seen != expected:
            errors.append(f"{label} written with PSTRB {strobes:#x} reads {seen:#010x}, expected {expected:#010x}")

    # Write every RW register word twice with random data and partial strobes
    env.progress("RW registers with partial write strobes")
    for address, register in registers.items():
        if register.access != "RW":
            continue
        for _ in range(2):
            value = int(rng.integers(0, 1 << 32))
            strobes = await write(address, value)
            await expect(address, value & register.mask, f"{register.name}{register.half}", strobes)
        strobes = await write(address, register.reset)
        await expect(address, register.reset, f"reset value of {register.name}{register.half}", strobes)

    # Write a word of a free bank of every table
    env.progress("table words with partial write strobes")
    for name, (base, mask) in TABLE_WORDS.items():
        for index in (0, 1, 2, 3, 37):
            value = int(rng.integers(0, 1 << 32))
            strobes = await write(base + 4 * index, value)
            await expect(base + 4 * index, value & mask, f"{name} bank 1 entry {index}", strobes)

    # Set COMMIT and clear IRQ_STATUS with partial strobes
    commit = next(address for address, register in registers.items() if register.name == "COMMIT")
    strobes = await write(commit, 1)
    await expect(commit, 1, "COMMIT", strobes)
    await env.enable()
    await env.play_segment([ChirpStart(ingest.Chirp(tx_slot=0, i=np.zeros((ingest.NUM_LANES, 1), dtype=np.int64),
                                                    q=np.zeros((ingest.NUM_LANES, 1), dtype=np.int64),
                                                    gaps=np.array([4], dtype=np.int64)), 40)])
    await env.clock_cycles(40)
    irq_status = next(address for address, register in registers.items() if register.name == "IRQ_STATUS")
    status = await env.read(irq_status)
    if not status:
        errors.append("stimulus: a chirp-start outside a frame set no IRQ_STATUS bit")
    strobes = await write(irq_status, status)
    await expect(irq_status, 0, f"IRQ_STATUS after a W1C of {status:#x}", strobes)
    watcher.cancel()
    if not seen_strobes or seen_strobes & {0xF}:
        errors.append(f"stimulus: write strobes {sorted(seen_strobes)} at the pins, only partial ones wanted")
    env.progress(f"{checked} words read back after writes with partial strobes, "
                 f"{len(seen_strobes)} strobe patterns seen at the pins")
    env.stop_watchdog()
    report(errors, "strobes ignored")
