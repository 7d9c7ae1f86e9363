"""Host port: table read waits, angle reads beside the other table's accesses, array-map rows, profile write waits,
blanking counter, CTRL commands, size limits, DDM registers and limits"""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

CLOCK_PERIOD_PS = 2500
RESET_CYCLES = 4

# The longest wait of a table read in wait states, from Interface, Registers
TABLE_READ_WAIT_BOUND = 1

# Give up on one APB access after this many wait states
APB_WAIT_LIMIT = 64

REG_CTRL = 0x008
REG_COMMIT = 0x00C
REG_IRQ_STATUS = 0x014
REG_ABORTED_FRAME = 0x028
REG_FRAMES_ABORTED = 0x240
CTRL_ENABLE = 1 << 0
CTRL_END_FRAME = 1 << 8
CTRL_ABORT_POST = 1 << 9
IRQ_FRAME_OVERRUN = 1 << 6
REG_TABLE_SELECT = 0x124
REG_ANGLE_CTRL = 0x13C
REG_FRAME_CTRL = 0x144
REG_RANGE_BINS = 0x108
REG_IRQ_ENABLE = 0x018
REG_BLANKED_SAMPLES = 0x254
REG_LANE_MASK = 0x100
REG_CHIRP_PROFILE = 0x104
REG_GROUP = 0x10C
REG_CONFIG_ERRORS = 0x244
IRQ_CONFIG_ERROR = 1 << 7
CHIRP_BLANKED_MAX = 16384

RANGE_DEPTH = 2048
DOPPLER_DEPTH = 256
ANGLE_DEPTH = 192
COEF_MASK = (1 << 18) - 1
MAP_MASK = 0x8000_1FFF
MAP_ENABLE = 1 << 31
MAX_ANGLE_CELLS = 4096

# Bank busy bits: range [1:0], Doppler [7:4], calibration [11:8], array map [15:12]
TABLE_RANGE, TABLE_DOPPLER, TABLE_CALIBRATION, TABLE_MAP = range(4)


def table_address(table, bank, index):
    if table == TABLE_RANGE:
        return 0x4000 + 0x2000 * bank + 4 * index
    base = {TABLE_DOPPLER: 0x8000, TABLE_CALIBRATION: 0x9000, TABLE_MAP: 0xA000}[table]
    return base + 0x400 * bank + 4 * index


def busy_bit(table, bank):
    return 1 << (4 * table + bank)


class HostEnv:
    """Clock, reset, cycle count and an APB requester with wait counting."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.log = dut._log
        self.cycle = 0
        self.watchdog = None
        self.clock = Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps")

    def progress(self, message):
        self.log.info("cycle %d: %s", self.cycle, message)

    def start_watchdog(self, cycles, label):
        async def expire():
            await Timer(cycles * CLOCK_PERIOD_PS, unit="ps")
            raise AssertionError(f"cycle watchdog: {label} still running after {cycles} cycles")

        self.watchdog = cocotb.start_soon(expire())

    def stop_watchdog(self):
        if self.watchdog is not None:
            self.watchdog.cancel()
            self.watchdog = None

    async def count_cycles(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1

    async def reset(self):
        dut = self.dut
        for name in (
            "apb_psel", "apb_penable", "apb_pwrite", "apb_paddr", "apb_pwdata", "commit_taken",
            "commit_refused", "bank_busy", "fe_frame_start", "ing_window_valid", "ing_window_bank",
            "ing_window_index", "dr_window_valid", "dr_window_bank", "dr_window_index",
            "ang_table_valid", "ang_table_map", "ang_table_bank", "ang_table_channel", "ing_blanked", "seq_blanked",
            "cw_blanked", "dr_blanked", "aborted_frame", "seq_aborted",
        ):
            getattr(dut, name).value = 0

        # Start the clock after a falling rst_n edge, so no flop leaves its random state on a clock edge
        dut.rst_n.value = 1
        await Timer(CLOCK_PERIOD_PS, unit="ps")
        dut.rst_n.value = 0
        await Timer(CLOCK_PERIOD_PS, unit="ps")
        self.clock.start()
        cocotb.start_soon(self.count_cycles())
        for _ in range(RESET_CYCLES):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        for _ in range(3):
            await FallingEdge(dut.clk)
        self.progress("reset released")

    async def access(self, address, value=None):
        """Run one APB access from a falling edge, return (data, pslverr, first access cycle, waits)."""
        dut = self.dut
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = int(value is not None)
        dut.apb_paddr.value = address
        dut.apb_pwdata.value = 0 if value is None else value
        await FallingEdge(dut.clk)
        dut.apb_penable.value = 1
        first = self.cycle
        waits = 0
        while True:
            await ReadOnly()
            if int(dut.apb_pready.value):
                data = int(dut.apb_prdata.value)
                slave_error = int(dut.apb_pslverr.value)
                break
            if waits >= APB_WAIT_LIMIT:
                raise AssertionError(f"access of {address:#06x} never completed")
            await FallingEdge(dut.clk)
            waits += 1
        await FallingEdge(dut.clk)
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = 0
        return data, slave_error, first, waits

    async def write(self, address, value, error=False):
        _, slave_error, _, _ = await self.access(address, value)
        if slave_error != int(error):
            raise AssertionError(f"write of {address:#06x}: PSLVERR {slave_error}, expected {int(error)}")

    async def read(self, address):
        data, slave_error, _, _ = await self.access(address)
        if slave_error:
            raise AssertionError(f"read of {address:#06x}: PSLVERR")
        return data

    async def idle(self, cycles):
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)


def report(errors, label):
    if errors:
        for error in errors[:20]:
            cocotb.log.error(error)
        raise AssertionError(f"{label}: {len(errors)} errors, first: {errors[0]}")


# ---------------------------------------------------------------------------
# Unit read ports


class UnitPort:
    """One unit read port that reads in the worst pattern its rule allows and checks its data.

    The angle port names one of its tables in each read, the calibration (0) or the array map (1).
    """

    def __init__(self, env, name, bank, depth, tables, every_cycle):
        self.env = env
        self.name = name
        self.bank = bank
        self.depth = depth
        self.tables = tables
        self.every_cycle = every_cycle
        self.running = False
        self.reads = 0
        self.errors = []

    def next_read(self, last):
        """Return (table, index) of the next read, last being the one before or None."""
        rng = self.env.rng
        if not self.every_cycle:
            return rng.randrange(len(self.tables)), rng.randrange(self.depth)

        # Read pairs 2p then 2p + 1, so the bank memory is read every other cycle
        if last is not None and last[1] % 2 == 0:
            return last[0], last[1] + 1
        if last is not None and last[1] + 1 < self.depth and rng.random() < 0.5:
            return rng.randrange(len(self.tables)), last[1] + 1
        return rng.randrange(len(self.tables)), 2 * rng.randrange(self.depth // 2)

    def drive(self, valid, table, index):
        dut = self.env.dut
        if self.name == "ingest":
            dut.ing_window_valid.value = valid
            dut.ing_window_bank.value = self.bank
            dut.ing_window_index.value = index
        elif self.name == "doppler":
            dut.dr_window_valid.value = valid
            dut.dr_window_bank.value = self.bank
            dut.dr_window_index.value = index
        else:
            dut.ang_table_valid.value = valid
            dut.ang_table_map.value = table
            dut.ang_table_bank.value = self.bank
            dut.ang_table_channel.value = index

    def seen(self, table):
        dut = self.env.dut
        if self.name == "ingest":
            return int(dut.ing_window_coef.value)
        if self.name == "doppler":
            return int(dut.dr_window_coef.value)
        return int(dut.ang_array_map.value) if table else int(dut.ang_calibration.value)

    async def run(self):
        """Request at every falling edge and check the data two cycles after each request."""
        dut = self.env.dut
        requests = {}
        last = None
        toggle = False
        self.running = True
        while self.running or requests:
            await FallingEdge(dut.clk)
            cycle = self.env.cycle
            if cycle - 2 in requests:
                table, index = requests.pop(cycle - 2)
                seen = self.seen(table)
                expected = self.tables[table][index]
                if seen != expected:
                    self.errors.append(
                        f"{self.name} read of table {table} index {index} in cycle {cycle - 2}: {seen:#x}, "
                        f"expected {expected:#x}"
                    )
            requests.pop(cycle - 3, None)
            toggle = not toggle
            if self.running and (self.every_cycle or toggle):
                last = self.next_read(last)
                requests[cycle] = last
                self.drive(1, *last)
                self.reads += 1
            else:
                self.drive(0, 0, 0)


async def load_table(env, table, bank, values):
    for index, value in enumerate(values):
        await env.write(table_address(table, bank, index), value)


@cocotb.test()
async def test_table_read_bound(dut):
    """APB table reads of banks that units read in every cycle wait at most the stated bound."""
    env = HostEnv(dut, 0x7AB1E)
    env.start_watchdog(120_000, "table read bound")
    await env.reset()
    errors = []

    # Load one bank of every table while the banks are free
    rng = env.rng
    range_table = [rng.randrange(1 << 18) for _ in range(RANGE_DEPTH)]
    doppler_table = [rng.randrange(1 << 18) for _ in range(DOPPLER_DEPTH)]
    calibration_table = [rng.randrange(1 << 32) for _ in range(ANGLE_DEPTH)]
    map_table = [rng.randrange(1 << 32) & MAP_MASK for _ in range(ANGLE_DEPTH)]
    env.progress("loading range bank 1, Doppler bank 2, calibration and array-map bank 1")
    await load_table(env, TABLE_RANGE, 1, range_table)
    await load_table(env, TABLE_DOPPLER, 2, doppler_table)
    await load_table(env, TABLE_CALIBRATION, 1, calibration_table)
    await load_table(env, TABLE_MAP, 1, map_table)

    # Make the banks busy and start the unit reads
    dut.bank_busy.value = (
        busy_bit(TABLE_RANGE, 1) | busy_bit(TABLE_DOPPLER, 2)
        | busy_bit(TABLE_CALIBRATION, 1) | busy_bit(TABLE_MAP, 1)
    )
    ports = [
        UnitPort(env, "ingest", 1, RANGE_DEPTH, [range_table], every_cycle=False),
        UnitPort(env, "doppler", 2, DOPPLER_DEPTH, [doppler_table], every_cycle=True),
        UnitPort(env, "angle", 1, ANGLE_DEPTH, [calibration_table, map_table], every_cycle=True),
    ]
    tasks = [cocotb.start_soon(port.run()) for port in ports]
    await env.idle(4)

    # Read the same banks from the host at random times
    targets = [
        (TABLE_RANGE, 1, range_table),
        (TABLE_DOPPLER, 2, doppler_table),
        (TABLE_CALIBRATION, 1, calibration_table),
        (TABLE_MAP, 1, map_table),
    ]
    reads = 2000
    longest = 0
    waited = 0
    env.progress(f"{reads} host reads against unit reads in every cycle")
    for count in range(reads):
        table, bank, values = rng.choice(targets)
        index = rng.randrange(len(values))
        await env.idle(rng.randrange(3))
        data, slave_error, _, waits = await env.access(table_address(table, bank, index))
        longest = max(longest, waits)
        waited += int(waits > 0)
        if slave_error:
            errors.append(f"read of table {table} bank {bank} index {index} returned PSLVERR")
        if data != values[index]:
            errors.append(f"read of table {table} bank {bank} index {index}: {data:#x}, expected {values[index]:#x}")
        if waits > TABLE_READ_WAIT_BOUND:
            errors.append(f"read of table {table} bank {bank} index {index} waited {waits} cycles")
        if count % 500 == 499:
            env.progress(f"{count + 1} host reads, longest wait {longest}, {waited} waited")

    for port in ports:
        port.running = False
    for task in tasks:
        await task
    for port in ports:
        env.progress(f"{port.name} port made {port.reads} reads, {len(port.errors)} data errors")
        errors += port.errors
    env.progress(f"longest table read wait {longest} cycles in {reads} reads, {waited} reads waited")
    if waited == 0:
        errors.append("no host read met a unit read, the test did not reach the bound")
    env.stop_watchdog()
    report(errors, "table read bound")


# ---------------------------------------------------------------------------
# Angle reads beside the other table


ANGLE_TABLES = (TABLE_CALIBRATION, TABLE_MAP)
TABLE_NAMES = {TABLE_CALIBRATION: "calibration", TABLE_MAP: "array map"}
MEETING_EVENTS = ("write setup", "write completion", "read setup", "read completion")


def entry_mask(table):
    return MAP_MASK if table == TABLE_MAP else (1 << 32) - 1


class AngleReader:
    """Angle-port reads of busy calibration and array-map banks in the patterns that the unit read rules allow.

    A request is (table, bank, channel, from_pair) or None. A read of 2p + 1 in the cycle after the read of 2p from
    the same bank is served from the pair register, and no bank memory is read in two cycles running.
    """

    def __init__(self, rng, targets):
        self.rng = rng
        self.targets = targets
        self.last = None

    def next(self):
        rng = self.rng
        last = self.last
        memory_last = last is not None and not last[3]
        if memory_last and last[2] % 2 == 0 and rng.random() < 0.6:
            request = (last[0], last[1], last[2] + 1, True)
        elif rng.random() < 0.15:
            request = None
        else:
            choices = [target for target in self.targets if not (memory_last and target == last[:2])]
            table, bank = rng.choice(choices)
            request = (table, bank, rng.randrange(ANGLE_DEPTH), False)
        self.last = request
        return request


def meeting_accesses(rng, free, busy, count):
    """Return APB accesses as [idle cycles before, table, bank, entry, write value or None].

    Most are a write to a free bank followed at once by a read of its entry and of the other entry of its pair.
    """
    accesses = []
    while len(accesses) < count:
        gap = 0 if rng.random() < 0.5 else rng.randrange(1, 3)
        entry = rng.randrange(ANGLE_DEPTH)
        pick = rng.random()
        if pick < 0.55:
            table, bank = rng.choice(free)
            accesses += [
                [gap, table, bank, entry, rng.randrange(1 << 32)],
                [0, table, bank, entry, None],
                [0, table, bank, entry ^ 1, None],
            ]
        elif pick < 0.8:
            accesses.append([gap, *rng.choice(free), entry, None])
        elif pick < 0.95:
            accesses.append([gap, *rng.choice(busy), entry, None])
        else:
            accesses.append([gap, *rng.choice(busy), entry, rng.randrange(1 << 32)])
    return accesses


def relation(request, table, bank):
    """Name how a unit request stands to an APB access of (table, bank)."""
    if request is None or request[1] != bank:
        return None
    return "same table" if request[0] == table else "other table"


async def run_meeting(env, tables, busy, accesses, bins, errors):
    """Run the accesses against angle reads of the busy banks, one cycle at a time, and check both sides."""
    dut = env.dut
    busy_set = set(busy)
    reader = AngleReader(env.rng, busy)
    pending = list(reversed(accesses))
    requests = {}
    outputs = [int(dut.ang_calibration.value), int(dut.ang_array_map.value)]
    access = None
    state = "idle"
    done = False
    tail = 0
    counts = {"writes": 0, "refused": 0, "reads": 0, "waited": 0, "unit reads": 0}

    while pending or access is not None or tail < 3:
        await FallingEdge(dut.clk)
        cycle = env.cycle

        # Request a unit read while accesses remain
        running = bool(pending) or access is not None
        request = reader.next() if running else None
        tail = 0 if running else tail + 1
        requests[cycle] = request
        dut.ang_table_valid.value = int(request is not None)
        if request is not None:
            table, bank, channel, _ = request
            dut.ang_table_map.value = int(table == TABLE_MAP)
            dut.ang_table_bank.value = bank
            dut.ang_table_channel.value = channel
            counts["unit reads"] += 1

        # Step the APB access, a new setup cycle may follow a completion at once
        if done:
            access, state, done = None, "idle", False
        if state == "idle" and access is None and pending:
            access = pending.pop()
        if state == "idle" and access is not None and access[0] > 0:
            access[0] -= 1
            dut.apb_psel.value = 0
            dut.apb_penable.value = 0
        elif state == "idle" and access is not None:
            _, table, bank, entry, value = access
            dut.apb_psel.value = 1
            dut.apb_penable.value = 0
            dut.apb_pwrite.value = int(value is not None)
            dut.apb_paddr.value = table_address(table, bank, entry)
            dut.apb_pwdata.value = 0 if value is None else value
            state, setup, waits = "setup", cycle, 0
        elif state == "setup":
            dut.apb_penable.value = 1
            state = "access"
        elif state == "access":
            waits += 1
        else:
            dut.apb_psel.value = 0
            dut.apb_penable.value = 0

        await ReadOnly()

        # Check the unit data, the named table's entry two cycles after the request, the other output kept
        requests.pop(cycle - 5, None)
        earlier = requests.get(cycle - 2)
        for table_map, table in enumerate(ANGLE_TABLES):
            seen = int(dut.ang_array_map.value) if table_map else int(dut.ang_calibration.value)
            if earlier is not None and earlier[0] == table:
                expected = tables[earlier[:2]][earlier[2]]
                label = f"{TABLE_NAMES[table]} bank {earlier[1]} entry {earlier[2]}"
            else:
                expected = outputs[table_map]
                label = f"{TABLE_NAMES[table]} output kept"
            if seen != expected:
                errors.append(f"cycle {cycle}: unit read of {label} gives {seen:#x}, expected {expected:#x}")
            outputs[table_map] = seen

        if access is None or state == "idle":
            continue
        _, table, bank, entry, value = access
        write = value is not None
        meets = relation(request, table, bank)
        if meets is not None:
            side = "busy" if (table, bank) in busy_set else "free"
            kind = "pair register" if request[3] else "memory"
            if state == "setup":
                key = ("write setup" if write else "read setup", side, meets, kind, request[0])
                bins[key] = bins.get(key, 0) + 1

        # Complete the access, a read of a busy bank waits exactly when the unit read its memory in the setup cycle
        if state != "access" or not int(dut.apb_pready.value):
            if state == "access" and waits >= APB_WAIT_LIMIT:
                raise AssertionError(f"access of {TABLE_NAMES[table]} bank {bank} entry {entry} never completed")
            continue
        done = True
        if meets is not None:
            key = ("write completion" if write else "read completion", side, meets, kind, request[0])
            bins[key] = bins.get(key, 0) + 1
        target = f"{'write' if write else 'read'} of {TABLE_NAMES[table]} bank {bank} entry {entry}"
        data = int(dut.apb_prdata.value)
        slave_error = int(dut.apb_pslverr.value)
        at_setup = requests.get(setup)
        expected_waits = int(not write and relation(at_setup, table, bank) == "same table" and not at_setup[3])
        counts["waited"] += int(waits > 0)
        if waits != expected_waits:
            errors.append(f"cycle {cycle}: {target} waited {waits} cycles, expected {expected_waits} "
                          f"(unit request {at_setup} in its setup cycle)")
        refused = write and (table, bank) in busy_set
        if slave_error != int(refused):
            errors.append(f"cycle {cycle}: {target} gave PSLVERR {slave_error}, expected {int(refused)}")
        if write and not refused:
            tables[(table, bank)][entry] = value & entry_mask(table)
        counts["refused" if refused else "writes" if write else "reads"] += 1
        if not write and data != tables[(table, bank)][entry]:
            errors.append(f"cycle {cycle}: {target} gives {data:#x}, expected {tables[(table, bank)][entry]:#x}")

    await FallingEdge(dut.clk)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    dut.ang_table_valid.value = 0
    return counts


@cocotb.test()
async def test_angle_read_other_table(dut):
    """Angle reads of one table meet host writes and reads of the other table's bank of the same number in every
    cycle alignment, every write is kept with its pair, and only a read of the unit's own bank memory waits."""
    env = HostEnv(dut, 0xA96E5)
    env.start_watchdog(200_000, "angle reads beside the other table")
    await env.reset()
    errors = []
    rng = env.rng

    # Load every calibration and array-map bank while all are free
    tables = {}
    for table in ANGLE_TABLES:
        for bank in range(4):
            tables[(table, bank)] = [rng.randrange(1 << 32) & entry_mask(table) for _ in range(ANGLE_DEPTH)]
    env.progress("loading the four calibration and four array-map banks")
    for (table, bank), values in tables.items():
        await load_table(env, table, bank, values)

    # Make one calibration and one array-map bank busy, the host works on the other tables of those numbers
    bins = {}
    for calibration_bank, map_bank in ((1, 2), (0, 3)):
        busy = [(TABLE_CALIBRATION, calibration_bank), (TABLE_MAP, map_bank)]
        free = [(TABLE_MAP, calibration_bank), (TABLE_CALIBRATION, map_bank)]
        dut.bank_busy.value = sum(busy_bit(table, bank) for table, bank in busy)
        await env.idle(2)
        env.progress(f"calibration bank {calibration_bank} and array-map bank {map_bank} busy and read by the unit")
        counts = await run_meeting(env, tables, busy, meeting_accesses(rng, free, busy, 3000), bins, errors)
        env.progress(f"{counts['writes']} writes kept, {counts['refused']} refused, {counts['reads']} reads "
                     f"({counts['waited']} waited), {counts['unit reads']} unit reads, {len(errors)} errors so far")

        # Read every bank back with the unit idle
        dut.bank_busy.value = 0
        for (table, bank), values in tables.items():
            for entry, expected in enumerate(values):
                seen = await env.read(table_address(table, bank, entry))
                if seen != expected:
                    errors.append(f"{TABLE_NAMES[table]} bank {bank} entry {entry} reads {seen:#x} after the run, "
                                  f"expected {expected:#x}")
        env.progress(f"every calibration and array-map entry read back, {len(errors)} errors so far")

    # Check that every alignment was met, and the waits of the unit's own banks
    needed = [(event, "free", "other table", kind, table) for event in MEETING_EVENTS
              for kind in ("memory", "pair register") for table in ANGLE_TABLES]
    needed += [("read setup", "busy", "same table", kind, table) for kind in ("memory", "pair register")
               for table in ANGLE_TABLES]
    for key in needed:
        event, side, meets, kind, table = key
        env.progress(f"{event} on a {side} bank, unit {kind} read of the {meets} ({TABLE_NAMES[table]} read): "
                     f"{bins.get(key, 0)} times")
        if not bins.get(key):
            errors.append(f"no {event} on a {side} bank met a unit {kind} read of the {meets} "
                          f"({TABLE_NAMES[table]} read)")
    env.stop_watchdog()
    report(errors, "angle reads beside the other table")


# ---------------------------------------------------------------------------
# Array map


def populated_rows(entries):
    return len({(value >> 8) & 0x1F for value in entries if value & MAP_ENABLE})


@cocotb.test()
async def test_array_map_rows(dut):
    """Array-map entries read 0 after reset and the commit check counts the populated rows."""
    env = HostEnv(dut, 0xA77A7)
    env.start_watchdog(60_000, "array map rows")
    await env.reset()
    errors = []
    rng = env.rng

    # Every entry reads 0 on APB and on the angle port
    env.progress("reading every array-map entry after reset")
    for bank in range(4):
        for channel in range(ANGLE_DEPTH):
            value = await env.read(table_address(TABLE_MAP, bank, channel))
            if value != 0:
                errors.append(f"array-map bank {bank} entry {channel} reads {value:#x} after reset")
    dut.bank_busy.value = busy_bit(TABLE_MAP, 2)
    for channel in range(ANGLE_DEPTH):
        await FallingEdge(dut.clk)
        dut.ang_table_valid.value = 1
        dut.ang_table_map.value = 1
        dut.ang_table_bank.value = 2
        dut.ang_table_channel.value = channel
        if channel >= 2 and int(dut.ang_array_map.value) != 0:
            errors.append(f"angle port reads {int(dut.ang_array_map.value):#x} from unwritten entry {channel - 2}")
    await FallingEdge(dut.clk)
    dut.ang_table_valid.value = 0
    dut.ang_table_map.value = 0
    dut.bank_busy.value = 0

    # Name bank 1 with the angle pass on, azimuth size 256, so 16 rows fit
    bank = 1
    await env.write(REG_TABLE_SELECT, bank << 12)
    await env.write(REG_FRAME_CTRL, 1)
    entries = [0] * ANGLE_DEPTH
    checks = 0
    for azimuth_log in (8, 7, 8):
        await env.write(REG_ANGLE_CTRL, 0x300 | azimuth_log << 4 | 1)
        env.progress(f"random array-map writes with azimuth size {1 << azimuth_log}")
        for step in range(300):
            channel = rng.randrange(ANGLE_DEPTH)
            row = rng.randrange(32) if rng.random() < 0.7 else rng.randrange(16)
            enable = rng.random() < 0.75
            value = (MAP_ENABLE if enable else 0) | row << 8 | rng.randrange(256) | rng.randrange(1 << 31) & 0x7FFF_E000
            await env.write(table_address(TABLE_MAP, bank, channel), value)
            entries[channel] = value & MAP_MASK
            if step % 3 == 0:
                readback = await env.read(table_address(TABLE_MAP, bank, channel))
                if readback != entries[channel]:
                    errors.append(f"entry {channel} reads {readback:#x}, expected {entries[channel]:#x}")
            await env.idle(4)
            rows = populated_rows(entries)
            expected = rows << azimuth_log <= MAX_ANGLE_CELLS
            seen = int(dut.profile_valid.value)
            checks += 1
            if seen != int(expected):
                errors.append(f"{rows} populated rows with azimuth size {1 << azimuth_log}: valid {seen}, expected {int(expected)}")
        env.progress(f"{populated_rows(entries)} populated rows at the end, {checks} checks so far")

    # Keep the rows over 16 and turn the angle pass or the post pass off
    for channel in range(17):
        value = MAP_ENABLE | channel << 8
        await env.write(table_address(TABLE_MAP, bank, channel), value)
        entries[channel] = value
    await env.write(REG_ANGLE_CTRL, 0x381)
    await env.idle(6)
    if int(dut.profile_valid.value) != 0:
        errors.append(f"{populated_rows(entries)} rows of 256 azimuth cells accepted")
    await env.write(REG_ANGLE_CTRL, 0x380)
    await env.idle(6)
    if int(dut.profile_valid.value) != 1:
        errors.append("row limit applied with the angle pass off")
    await env.write(REG_ANGLE_CTRL, 0x381)
    await env.write(REG_FRAME_CTRL, 0)
    await env.idle(6)
    if int(dut.profile_valid.value) != 1:
        errors.append("row limit applied with the post pass off")

    # Another bank named, or other banks written, leave the check alone
    await env.write(REG_FRAME_CTRL, 1)
    await env.write(REG_TABLE_SELECT, 3 << 12)
    await env.idle(6)
    if int(dut.profile_valid.value) != 1:
        errors.append("empty bank 3 refused")
    await env.write(REG_TABLE_SELECT, bank << 12)
    await env.idle(6)
    if int(dut.profile_valid.value) != 0:
        errors.append("bank 1 with 17 rows accepted after naming it again")

    # A pending commit makes the bank busy, so its writes are refused
    for channel in range(17, ANGLE_DEPTH):
        entries[channel] = 0
        await env.write(table_address(TABLE_MAP, bank, channel), 0)
    await env.write(table_address(TABLE_MAP, bank, 16), 0)
    entries[16] = 0
    await env.write(REG_COMMIT, 1)
    await env.idle(6)
    if int(dut.commit_pending.value) != 1 or int(dut.profile_valid.value) != 1:
        errors.append("16 rows of 256 cells not offered as a valid commit")
    await env.write(table_address(TABLE_MAP, bank, 16), MAP_ENABLE | 16 << 8, error=True)
    await env.idle(6)
    if int(dut.profile_valid.value) != 1:
        errors.append("a refused write to the pending bank changed the check")

    env.progress(f"{checks} row checks done")
    env.stop_watchdog()
    report(errors, "array map rows")


# ---------------------------------------------------------------------------
# Profile writes and frame-starts


def expected_completion(first, pins):
    """First cycle after the first access cycle with no frame-start in the four cycles before."""
    cycle = first + 1
    while any(cycle - 4 <= pin <= cycle - 1 for pin in pins):
        cycle += 1
    return cycle


@cocotb.test()
async def test_profile_write_wait(dut):
    """Profile writes take one wait state and wait while a frame-start is at most four cycles old."""
    env = HostEnv(dut, 0x9F0F1)
    env.start_watchdog(20_000, "profile write wait")
    await env.reset()
    errors = []
    rng = env.rng

    async def pulse(cycle):
        while env.cycle < cycle:
            await FallingEdge(dut.clk)
        dut.fe_frame_start.value = 1
        await FallingEdge(dut.clk)
        dut.fe_frame_start.value = 0

    cases = 0
    for address in (REG_RANGE_BINS, REG_COMMIT, REG_IRQ_ENABLE):
        profile = address != REG_IRQ_ENABLE
        for offset in range(-6, 8):
            await env.idle(8)
            # Plan the frame-starts, then start the setup cycle at its planned cycle
            setup = env.cycle + 10
            first = setup + 1
            pins = [first + offset]
            if rng.random() < 0.3:
                pins.append(first + offset + rng.randrange(1, 6))
            pulses = [cocotb.start_soon(pulse(pin)) for pin in pins]
            while env.cycle < setup:
                await FallingEdge(dut.clk)
            value = 0x0100_0000 if address == REG_RANGE_BINS else (1 if address == REG_COMMIT else 0)
            _, slave_error, seen_first, waits = await env.access(address, value)
            for task in pulses:
                await task
            done = seen_first + waits
            expected = expected_completion(seen_first, pins) if profile else seen_first
            cases += 1
            if seen_first != first:
                errors.append(f"write of {address:#05x}: access began in cycle {seen_first}, planned {first}")
            if slave_error:
                errors.append(f"write of {address:#05x} returned PSLVERR")
            if done != expected:
                errors.append(
                    f"write of {address:#05x} with frame-starts at {[pin - first for pin in pins]} "
                    f"from its first access cycle done after {waits} waits, expected {expected - seen_first}"
                )
    # Clear the commit left pending by the COMMIT writes
    await env.write(REG_RANGE_BINS, 0x0100_0000)
    env.progress(f"{cases} writes met frame-starts")
    env.stop_watchdog()
    report(errors, "profile write wait")


# ---------------------------------------------------------------------------
# Blanking counter


@cocotb.test()
async def test_blanked_samples(dut):
    """BLANKED_SAMPLES adds every source's count, up to a whole chirp of 16,384 a cycle, and clears on a write."""
    env = HostEnv(dut, 0xB1A4C)
    env.start_watchdog(20_000, "blanked samples")
    await env.reset()
    errors = []
    rng = env.rng
    sources = (dut.ing_blanked, dut.seq_blanked, dut.cw_blanked, dut.dr_blanked)

    for burst in range(3):
        total = 0
        cycles = rng.randrange(500, 2000)
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            for source in sources:
                count = rng.choice((0, 0, 1, 2, rng.randrange(3, CHIRP_BLANKED_MAX + 1)))
                source.value = count
                total += count
        await FallingEdge(dut.clk)
        for source in sources:
            source.value = 0
        await env.idle(4)
        seen = await env.read(REG_BLANKED_SAMPLES)
        env.progress(f"burst {burst}: {cycles} cycles, {seen} blanked samples counted, {total} expected")
        if seen != total:
            errors.append(f"burst {burst}: BLANKED_SAMPLES reads {seen}, expected {total}")
        await env.write(REG_BLANKED_SAMPLES, 0)
        if await env.read(REG_BLANKED_SAMPLES) != 0:
            errors.append(f"burst {burst}: BLANKED_SAMPLES not cleared by a write")
    env.stop_watchdog()
    report(errors, "blanked samples")


# ---------------------------------------------------------------------------
# CTRL commands and ABORTED_FRAME


@cocotb.test()
async def test_ctrl_commands(dut):
    """END_FRAME and ABORT_POST pulse once per write and read 0, ABORTED_FRAME is read-only, aborts are counted."""
    env = HostEnv(dut, 0xAB027)
    env.start_watchdog(20_000, "CTRL commands")
    await env.reset()
    errors = []
    rng = env.rng
    pulses = {"abort_post": [], "end_frame": []}

    async def watch():
        while True:
            await ReadOnly()
            for name in pulses:
                if int(getattr(dut, name).value):
                    pulses[name].append(env.cycle)
            await RisingEdge(dut.clk)

    watcher = cocotb.start_soon(watch())
    writes = []
    for step in range(40):
        value = rng.choice((0, CTRL_ENABLE)) | rng.choice((0, CTRL_END_FRAME)) | rng.choice((0, CTRL_ABORT_POST))
        value |= rng.randrange(1 << 32) & ~(CTRL_ENABLE | CTRL_END_FRAME | CTRL_ABORT_POST) & 0xFFFF_FC00
        _, slave_error, first, waits = await env.access(REG_CTRL, value)
        writes.append((first + waits, value))
        if slave_error:
            errors.append(f"CTRL write of {value:#010x} returned PSLVERR")
        await env.idle(rng.randrange(3))
        readback = await env.read(REG_CTRL)
        if readback != value & CTRL_ENABLE:
            errors.append(f"CTRL reads {readback:#x} after a write of {value:#010x}, expected {value & CTRL_ENABLE:#x}")
        if int(dut.enable.value) != value & CTRL_ENABLE:
            errors.append(f"ENABLE output {int(dut.enable.value)} after a write of {value:#010x}")
    await env.idle(4)
    watcher.cancel()
    for name, bit in (("abort_post", CTRL_ABORT_POST), ("end_frame", CTRL_END_FRAME)):
        expected = [done + 1 for done, value in writes if value & bit]
        env.progress(f"{name}: {len(pulses[name])} pulses for {len(expected)} writes that set the bit")
        if pulses[name] != expected:
            errors.append(f"{name} pulsed in cycles {pulses[name]}, expected {expected}")
        if not expected:
            errors.append(f"no write set {name}, the test did not reach it")

    # ABORTED_FRAME follows the sequencer and refuses writes
    for number in (0, 1, 0x7FFF_FFFF, rng.randrange(1 << 32), 0xFFFF_FFFF):
        dut.aborted_frame.value = number
        seen = await env.read(REG_ABORTED_FRAME)
        if seen != number:
            errors.append(f"ABORTED_FRAME reads {seen:#x}, expected {number:#x}")
        await env.write(REG_ABORTED_FRAME, rng.randrange(1 << 32), error=True)
        if await env.read(REG_ABORTED_FRAME) != number:
            errors.append("a refused write changed ABORTED_FRAME")

    # Abort events count in FRAMES_ABORTED and raise FRAME_OVERRUN
    await env.write(REG_IRQ_STATUS, IRQ_FRAME_OVERRUN)
    if await env.read(REG_IRQ_STATUS) & IRQ_FRAME_OVERRUN:
        errors.append("FRAME_OVERRUN set before any abort")
    events = rng.randrange(5, 12)
    for _ in range(events):
        await FallingEdge(dut.clk)
        dut.seq_aborted.value = 1
        await FallingEdge(dut.clk)
        dut.seq_aborted.value = 0
        await env.idle(rng.randrange(3))
    await env.idle(4)
    counted = await env.read(REG_FRAMES_ABORTED)
    status = await env.read(REG_IRQ_STATUS)
    env.progress(f"{events} abort events, FRAMES_ABORTED {counted}, IRQ_STATUS {status:#x}")
    if counted != events:
        errors.append(f"FRAMES_ABORTED {counted}, expected {events}")
    if not status & IRQ_FRAME_OVERRUN:
        errors.append("FRAME_OVERRUN not raised by the abort events")
    env.stop_watchdog()
    report(errors, "CTRL commands")


# ---------------------------------------------------------------------------
# Size limits of the build


def size_limits(fft_log_max, angle_log_max, lanes=16):
    """Largest range, loop, bin, azimuth and elevation sizes and lanes of a build, from Interface, Parameters."""
    return {
        "lanes": lanes,
        "range": fft_log_max,
        "loops": min(9, fft_log_max),
        "bins": 1 << fft_log_max,
        "azimuth": min(angle_log_max, fft_log_max),
        "elevation": min(5, fft_log_max),
    }


def reset_sizes(limits):
    """Reset sizes of the build, the default ones cut to its limits."""
    range_log = min(8, limits["range"])
    return {"range": range_log, "bins": 1 << range_log, "azimuth": min(6, limits["azimuth"])}


def size_set(range_log=4, loops_log=4, bins=16, azimuth_log=3, elevation_log=3, lane_mask=0xF):
    """Shadow writes of 4 lanes, 3 TX slots, groups of one chirp and the angle pass on."""
    return [
        (REG_LANE_MASK, lane_mask),
        (REG_CHIRP_PROFILE, range_log | 3 << 4 | loops_log << 8),
        (REG_RANGE_BINS, bins << 16),
        (REG_GROUP, 1 | (3 << loops_log) << 16),
        (REG_ANGLE_CTRL, 1 | azimuth_log << 4 | elevation_log << 8),
        (REG_FRAME_CTRL, 1),
    ]


def size_cases(limits):
    """(label, shadow writes, accepted) at and just above every size limit."""
    largest_range, largest_loops, lanes = limits["range"], limits["loops"], limits["lanes"]
    lane_cases = [("highest lane of the build", size_set(lane_mask=0x7 | 1 << (lanes - 1)), True)]
    if lanes < 16:
        lane_cases.append(("lane above the build", size_set(lane_mask=0x7 | 1 << lanes), False))
    return lane_cases + [
        ("largest range size and bin count", size_set(range_log=largest_range, bins=limits["bins"]), True),
        ("range size above the limit", size_set(range_log=largest_range + 1), False),
        ("bin count above the limit", size_set(range_log=largest_range, bins=limits["bins"] + 8), False),
        ("largest Doppler size", size_set(loops_log=largest_loops), True),
        ("Doppler size above the limit", size_set(loops_log=largest_loops + 1), False),
        ("largest azimuth size", size_set(azimuth_log=limits["azimuth"]), True),
        ("azimuth size above the limit", size_set(azimuth_log=limits["azimuth"] + 1), False),
        ("largest elevation size", size_set(elevation_log=limits["elevation"]), True),
        ("elevation size above the limit", size_set(elevation_log=limits["elevation"] + 1), False),
    ]


async def run_reset_profile(dut, fft_log_max, angle_log_max):
    """The reset set holds sizes the build can run and is offered as a valid commit."""
    env = HostEnv(dut, 0x5E7 + fft_log_max)
    env.start_watchdog(5_000, "reset profile")
    await env.reset()
    errors = []
    sizes = reset_sizes(size_limits(fft_log_max, angle_log_max))
    expected = {
        REG_CHIRP_PROFILE: sizes["range"] | 3 << 4 | 4 << 8,
        REG_RANGE_BINS: sizes["bins"] << 16,
        REG_ANGLE_CTRL: sizes["azimuth"] << 4 | 3 << 8,
    }
    env.progress(f"reading the reset sizes of a build with FFT log size {fft_log_max}, azimuth log size {angle_log_max}")
    for address, value in expected.items():
        seen = await env.read(address)
        if seen != value:
            errors.append(f"register {address:#05x} reads {seen:#010x} after reset, expected {value:#010x}")
    await env.write(REG_COMMIT, 1)
    await env.idle(6)
    if int(dut.commit_pending.value) != 1 or int(dut.profile_valid.value) != 1:
        errors.append(f"reset set offered with pending {int(dut.commit_pending.value)}, "
                      f"valid {int(dut.profile_valid.value)}, expected 1 and 1")
    env.stop_watchdog()
    report(errors, "reset profile")


async def run_size_limits(dut, fft_log_max, angle_log_max, lanes=16):
    """Commit sets at and just above every size limit and act on the offer as the sequencer does."""
    env = HostEnv(dut, 0x517E + fft_log_max)
    env.start_watchdog(20_000, "size limits")
    await env.reset()
    errors = []
    limits = size_limits(fft_log_max, angle_log_max, lanes)
    env.progress(f"limits of the build: {limits}")

    await env.write(REG_IRQ_STATUS, IRQ_CONFIG_ERROR)
    refused = 0
    for label, writes, accepted in size_cases(limits):
        for address, value in writes:
            await env.write(address, value)
        await env.write(REG_COMMIT, 1)
        await env.idle(6)
        pending = int(dut.commit_pending.value)
        valid = int(dut.profile_valid.value)
        env.progress(f"{label}: pending {pending}, valid {valid}")
        if pending != 1:
            errors.append(f"{label}: commit not offered")
        if valid != int(accepted):
            errors.append(f"{label}: valid {valid}, expected {int(accepted)}")

        # Take or refuse the offer at a frame-start, by the valid flag
        await FallingEdge(dut.clk)
        signal = dut.commit_taken if valid else dut.commit_refused
        signal.value = 1
        await FallingEdge(dut.clk)
        signal.value = 0
        refused += 1 - valid
        await env.idle(2)
        if await env.read(REG_COMMIT) != 0:
            errors.append(f"{label}: COMMIT still pending after the frame-start")

        # Check the refusal count and interrupt
        count = await env.read(REG_CONFIG_ERRORS)
        status = await env.read(REG_IRQ_STATUS)
        if count != refused:
            errors.append(f"{label}: CONFIG_ERRORS {count}, expected {refused}")
        if bool(status & IRQ_CONFIG_ERROR) != (not valid):
            errors.append(f"{label}: IRQ_STATUS {status:#x} after a {'refused' if not valid else 'taken'} commit")
        await env.write(REG_IRQ_STATUS, IRQ_CONFIG_ERROR)
    env.progress(f"{len(size_cases(limits))} sets committed, {refused} refused")
    env.stop_watchdog()
    report(errors, "size limits")


@cocotb.test()
async def test_reset_profile(dut):
    """The default build leaves reset with its usual sizes and a valid set."""
    await run_reset_profile(dut, 12, 8)


@cocotb.test()
async def test_size_limits(dut):
    """The default build accepts sets at its size limits and refuses sets just above them."""
    await run_size_limits(dut, 12, 8)


# ---------------------------------------------------------------------------
# Commit check rules


REG_RANGE_SCHEDULE = 0x110
REG_DOPPLER_SCHEDULE = 0x114
REG_AZIMUTH_SCHEDULE = 0x118
REG_ELEVATION_SCHEDULE = 0x11C
REG_INGEST_CTRL = 0x120
REG_CFAR_CTRL = 0x128
REG_CFAR_RANGE_WINDOW = 0x12C
REG_CFAR_DOPPLER_WINDOW = 0x134
SCHEDULES = {
    "range": REG_RANGE_SCHEDULE,
    "Doppler": REG_DOPPLER_SCHEDULE,
    "azimuth": REG_AZIMUTH_SCHEDULE,
    "elevation": REG_ELEVATION_SCHEDULE,
}


def rule_set(lanes=0x000F, range_log=6, tx_slots=3, loops_log=4, bin_start=0, bins=32, group=1, group_count=None,
             schedules=None, angle=True, azimuth_log=3, elevation_log=3, range_window=(8, 2, 8),
             doppler_window=(8, 2, 8), doppler_enable=True, post_enable=True):
    """Every shadow register of a set that keeps every limit unless a field is given outside it.

    GROUP_COUNT follows T x L / G unless given. Schedules default to no stage shift and an output shift of 8,
    and a schedule is given as (stage shifts S0 to S6, OUT_SHIFT). CFAR windows are (TRAIN, GUARD, RANK).
    """
    if group_count is None:
        group_count = tx_slots * (1 << loops_log) // group if group else 0
    schedule_words = {}
    for name, address in SCHEDULES.items():
        shifts, out_shift = (schedules or {}).get(name, ((0,) * 7, 8))
        word = out_shift << 16
        for position, shift in enumerate(shifts):
            word |= shift << 2 * position
        schedule_words[address] = word

    def window(train, guard, rank):
        return train | guard << 8 | rank << 16

    return [
        (REG_LANE_MASK, lanes),
        (REG_CHIRP_PROFILE, range_log | tx_slots << 4 | loops_log << 8),
        (REG_RANGE_BINS, bin_start | bins << 16),
        (REG_GROUP, group | group_count << 16),
        *schedule_words.items(),
        (REG_INGEST_CTRL, 1),
        (REG_TABLE_SELECT, 0),
        (REG_CFAR_CTRL, int(doppler_enable) << 1),
        (REG_CFAR_RANGE_WINDOW, window(*range_window)),
        (REG_CFAR_DOPPLER_WINDOW, window(*doppler_window)),
        (REG_ANGLE_CTRL, int(angle) | azimuth_log << 4 | elevation_log << 8),
        (REG_FRAME_CTRL, int(post_enable)),
    ]


def rule_cases():
    """(label, shadow writes, accepted) at and just past each rule of the commit check, Interface, Registers."""
    shift3 = (0, 0, 0, 3, 0, 0, 0)
    cases = [
        ("base set", rule_set(), True),
        ("lane mask 0", rule_set(lanes=0), False),
        ("16 lanes", rule_set(lanes=0xFFFF), True),
        ("16 points with 16 bins", rule_set(range_log=4, bins=16), True),
        ("smallest range size, 8 points with 8 bins", rule_set(range_log=3, bins=8), True),
        ("8 points with 16 bins, BIN_START + K = N + 8", rule_set(range_log=3, bins=16), False),
        ("8 points with 8 bins from bin 1", rule_set(range_log=3, bin_start=1, bins=8), False),
        ("16 points with 8 bins at BIN_START 8", rule_set(range_log=4, bin_start=8, bins=8), True),
        ("TX slots 0", rule_set(tx_slots=0), False),
        ("TX slots 12", rule_set(tx_slots=12), True),
        ("TX slots 13", rule_set(tx_slots=13), False),
        ("LOG_LOOPS 3", rule_set(loops_log=3), False),
        ("bin count 0", rule_set(bins=0), False),
        ("bin count 4, below the smallest", rule_set(bins=4), False),
        ("bin count 8", rule_set(bins=8), True),
        ("bin count 12, not a multiple of 8", rule_set(bins=12), False),
        ("bin count 20, not a multiple of 8", rule_set(bins=20), False),
        ("bin count 16", rule_set(bins=16), True),
        ("bin count 24, a multiple of 8 and not of 16", rule_set(bins=24), True),
        ("bin count 28, not a multiple of 8", rule_set(bins=28), False),
        ("BIN_START + K = N", rule_set(bin_start=48, bins=16), True),
        ("BIN_START + K = N + 1", rule_set(bin_start=49, bins=16), False),
        ("R x N = 16,384 (16 lanes, 1,024 points)", rule_set(lanes=0xFFFF, range_log=10, bins=16), True),
        ("R x N = 32,768 (8 lanes, 4,096 points)", rule_set(lanes=0x00FF, range_log=12, bins=16), False),
        ("G x R x N = 16,384 (G 4, 4 lanes, 1,024 points)", rule_set(range_log=10, group=4), True),
        ("G x R x N = 32,768 (G 2, 4 lanes, 4,096 points)", rule_set(range_log=12, group=2), False),
        ("G 0", rule_set(group=0, group_count=48), False),
        ("G x GROUP_COUNT = T x L with G 3", rule_set(group=3, group_count=16), True),
        ("G x GROUP_COUNT below T x L", rule_set(group=3, group_count=15), False),
        ("G x GROUP_COUNT above T x L", rule_set(group=3, group_count=17), False),
        ("K x L = 65,536 (4,096 bins, 16 loops)",
         rule_set(range_log=12, tx_slots=1, bins=4096), True),
        ("K x L = 131,072 (4,096 bins, 32 loops)",
         rule_set(range_log=12, tx_slots=1, loops_log=5, bins=4096), False),
        ("K x L = 65,536 (128 bins, 512 loops)",
         rule_set(range_log=12, tx_slots=1, loops_log=9, bins=128), True),
        ("K x L = 131,072 (256 bins, 512 loops)",
         rule_set(range_log=12, tx_slots=1, loops_log=9, bins=256), False),
        ("stage shifts of 2 in every position of every schedule",
         rule_set(schedules={name: ((2,) * 7, 0) for name in SCHEDULES}), True),
        ("azimuth and elevation sizes 3 to 5", rule_set(azimuth_log=5, elevation_log=5), True),
        ("AZIMUTH_LOG_SIZE 2", rule_set(azimuth_log=2), False),
        ("ELEVATION_LOG_SIZE 2", rule_set(elevation_log=2), False),
        ("AZIMUTH_LOG_SIZE 2 with the angle pass off", rule_set(angle=False, azimuth_log=2), False),
        ("CFAR TRAIN 32, GUARD 8, RANK 64 in both directions at 32 loops",
         rule_set(loops_log=5, range_window=(32, 8, 64), doppler_window=(32, 8, 64)), True),
        ("CFAR TRAIN 32, GUARD 8, RANK 64 in both directions at 16 loops, no Doppler training cell",
         rule_set(range_window=(32, 8, 64), doppler_window=(32, 8, 64)), False),
        ("CFAR range TRAIN 32, GUARD 8 at 16 loops", rule_set(range_window=(32, 8, 64)), True),
        ("CFAR Doppler GUARD 6 at 16 loops, one training cell a side", rule_set(doppler_window=(32, 6, 64)), True),
        ("CFAR Doppler GUARD 7 at 16 loops", rule_set(doppler_window=(1, 7, 1)), False),
        ("CFAR Doppler GUARD 7 at 16 loops, POST_ENABLE and DOPPLER_ENABLE 0",
         rule_set(doppler_window=(8, 7, 8), doppler_enable=False, post_enable=False), False),
        ("CFAR Doppler GUARD 8 at 512 loops", rule_set(range_log=12, tx_slots=1, loops_log=9, bins=128,
                                                     doppler_window=(32, 8, 64)), True),
    ]
    for name in SCHEDULES:
        cases.append((f"{name} stage shift 3 in S3", rule_set(schedules={name: (shift3, 8)}), False))
        cases.append((f"{name} stage shift 3 in S0, inactive at 64 points",
                      rule_set(schedules={name: ((3, 0, 0, 0, 0, 0, 0), 8)}), False))
        cases.append((f"{name} stage shift 3 in S6", rule_set(schedules={name: ((0,) * 6 + (3,), 8)}), False))
        cases.append((f"{name} OUT_SHIFT 9", rule_set(schedules={name: ((0,) * 7, 9)}), False))
    for name, field in (("range", "range_window"), ("Doppler", "doppler_window")):
        for label, window in (("TRAIN 0", (0, 2, 1)), ("TRAIN 33", (33, 2, 8)), ("GUARD 9", (8, 9, 8)),
                              ("RANK 0", (8, 2, 0)), ("RANK 2 x TRAIN + 1", (8, 2, 17))):
            cases.append((f"CFAR {name} window {label}", rule_set(**{field: window}), False))
    return cases


async def commit_cases(env, cases, errors):
    """Commit every (label, shadow writes, accepted) set, act on the offer as the sequencer does and check the
    refusal count and interrupt. Return the number of sets refused."""
    dut = env.dut
    await env.write(REG_IRQ_STATUS, IRQ_CONFIG_ERROR)
    start = await env.read(REG_CONFIG_ERRORS)
    refused = 0
    for label, writes, accepted in cases:
        for address, value in writes:
            await env.write(address, value)
        await env.write(REG_COMMIT, 1)
        await env.idle(6)
        pending = int(dut.commit_pending.value)
        valid = int(dut.profile_valid.value)
        env.progress(f"{label}: valid {valid}, expected {int(accepted)}")
        if pending != 1:
            errors.append(f"{label}: commit not offered")
        if valid != int(accepted):
            errors.append(f"{label}: {'accepted' if valid else 'refused'}, the interface chapter "
                          f"{'accepts' if accepted else 'refuses'} it")

        # Take or refuse the offer at a frame-start, by the valid flag, as the sequencer does
        await FallingEdge(dut.clk)
        signal = dut.commit_taken if valid else dut.commit_refused
        signal.value = 1
        await FallingEdge(dut.clk)
        signal.value = 0
        refused += 1 - valid
        await env.idle(2)
        if await env.read(REG_COMMIT) != 0:
            errors.append(f"{label}: COMMIT still pending after the frame-start")
        count = await env.read(REG_CONFIG_ERRORS)
        status = await env.read(REG_IRQ_STATUS)
        if count != start + refused:
            errors.append(f"{label}: CONFIG_ERRORS {count}, expected {start + refused}")
        if bool(status & IRQ_CONFIG_ERROR) != (not valid):
            errors.append(f"{label}: IRQ_STATUS {status:#x} after a {'refused' if not valid else 'taken'} commit")
        await env.write(REG_IRQ_STATUS, IRQ_CONFIG_ERROR)
    return refused


@cocotb.test()
async def test_commit_rules(dut):
    """Every rule of the commit check, with a set just inside and just outside each limit."""
    env = HostEnv(dut, 0xC0417)
    env.start_watchdog(60_000, "commit rules")
    await env.reset()
    errors = []
    cases = rule_cases()
    refused = await commit_cases(env, cases, errors)
    env.progress(f"{len(cases)} sets committed, {sum(not accepted for _, _, accepted in cases)} to be refused, "
                 f"{refused} refused")
    env.stop_watchdog()
    report(errors, "commit rules")


# ---------------------------------------------------------------------------
# Doppler-division MIMO profile


REG_DDM_CTRL = 0x180
REG_DDM_BANDS_LO = 0x184
REG_DDM_BANDS_HI = 0x188
DDM_CTRL_RESET = 0x0000_0120
DDM_CTRL_MASK = 0x0000_0F71
DDM_BANDS_LO_MASK = 0xFFFF_FFFF
DDM_BANDS_HI_MASK = 0x0000_FFFF
DDM_MAX_TX = 12
DDM_MIN_FOLDED_BINS = 8
MAP_CELLS = 65536


def ddm_ctrl(enable=True, log_bands=2, tx_count=1):
    return int(enable) | log_bands << 4 | tx_count << 8


def ddm_band_words(bands):
    """DDM_BANDS_LO and DDM_BANDS_HI of up to twelve band entries, 0 for the entries not given."""
    entries = list(bands) + [0] * (DDM_MAX_TX - len(bands))
    low = sum(band << 4 * t for t, band in enumerate(entries[:8]))
    high = sum(band << 4 * t for t, band in enumerate(entries[8:]))
    return low, high


def ddm_set(bands=(0, 1, 3), log_bands=2, tx_count=None, enable=True, loops_log=6, group=1, group_count=None,
            tx_slots=3, **fields):
    """Shadow writes of a DDM set that keeps every limit unless a field is given outside it.

    T defaults to the number of bands given. GROUP_COUNT follows L / G in a DDM set and T x L / G in a TDM one,
    with T from TX_SLOTS, unless given.
    """
    if tx_count is None:
        tx_count = len(bands)
    if group_count is None:
        chirps = (1 << loops_log) * (1 if enable else tx_slots)
        group_count = chirps // group
    low, high = ddm_band_words(bands)
    writes = rule_set(tx_slots=tx_slots, loops_log=loops_log, group=group, group_count=group_count, **fields)
    return writes + [
        (REG_DDM_CTRL, ddm_ctrl(enable, log_bands, tx_count)),
        (REG_DDM_BANDS_LO, low),
        (REG_DDM_BANDS_HI, high),
    ]


def rotate(mask, step, width):
    whole = (1 << width) - 1
    return ((mask << step) | (mask >> (width - step))) & whole


def ddm_reference(log_bands, tx_count, bands, loops_log, bins=32, guard=2):
    """Return the DDM rules of the Profile section that a set breaks, every rotation of the mask compared."""
    broken = []
    if not 1 <= log_bands <= 4:
        broken.append("LOG_BANDS out of range")
    if not 1 <= tx_count <= DDM_MAX_TX:
        broken.append("TX_COUNT out of range")
    if broken:
        return broken
    count = 1 << log_bands
    active = bands[:tx_count]
    if tx_count >= count:
        broken.append("T not below M")
    if any(band >= count for band in active):
        broken.append("band M or above")
    if len(set(active)) != len(active):
        broken.append("band repeated")
    if (1 << loops_log) // count < DDM_MIN_FOLDED_BINS:
        broken.append("L / M below 8")
    occupancy = sum(1 << band for band in set(active) if band < count)
    if any(rotate(occupancy, step, count) == occupancy for step in range(1, count)):
        broken.append("occupancy mask equals a rotation")
    folded = (1 << loops_log) >> log_bands
    if folded and bins * folded > MAP_CELLS:
        broken.append("K x L / M above 65,536")
    if folded and guard >= (folded - 1) // 2:
        broken.append("Doppler GUARD without a training cell")
    return broken


def ddm_cases():
    """(label, shadow writes, accepted) at and just past each DDM rule of the limit check."""
    twelve = tuple(range(12))
    return [
        ("DDM base set, M 4, b = (0, 1, 3), L 64", ddm_set(), True),
        ("DDM fields out of range with ENABLE 0", ddm_set(enable=False, log_bands=0, tx_count=0, bands=(5, 5)),
         True),
        ("LOG_BANDS 0", ddm_set(log_bands=0, bands=(0,)), False),
        ("LOG_BANDS 5", ddm_set(log_bands=5, loops_log=9, bins=8, bands=(0, 1, 3)), False),
        ("LOG_BANDS 7", ddm_set(log_bands=7, loops_log=9, bins=8, bands=(0, 1, 3)), False),
        ("M 2, T 1, b = (1)", ddm_set(log_bands=1, bands=(1,)), True),
        ("M 16, T 12, b = (0 to 11), L 128, Ld 8", ddm_set(log_bands=4, loops_log=7, bands=twelve), True),
        ("TX_COUNT 0", ddm_set(tx_count=0), False),
        ("TX_COUNT 13 at M 16", ddm_set(log_bands=4, loops_log=7, tx_count=13, bands=twelve), False),
        ("T = M, M 4, b = (0, 1, 2, 3)", ddm_set(bands=(0, 1, 2, 3)), False),
        ("T = M, M 2, b = (0, 1)", ddm_set(log_bands=1, bands=(0, 1)), False),
        ("T above M, T 5 at M 4", ddm_set(tx_count=5, bands=(0, 1, 3, 2, 1)), False),
        ("repeated band b = (0, 1, 1)", ddm_set(bands=(0, 1, 1)), False),
        ("repeated band in entries 0 and 11, M 16",
         ddm_set(log_bands=4, loops_log=7, bands=(11,) + tuple(range(11))[:10] + (11,)), False),
        ("band 4 at M 4", ddm_set(bands=(0, 1, 4)), False),
        ("band 15 at M 8, entry 2", ddm_set(log_bands=3, bands=(0, 1, 15)), False),
        ("entries at and above T out of range and repeated, not checked",
         ddm_set(tx_count=3, bands=(0, 1, 3, 15, 15, 3, 0, 9, 1, 14, 14, 2)), True),
        ("symmetric b = (0, 2) at M 4", ddm_set(bands=(0, 2)), False),
        ("b = (0, 1) at M 4", ddm_set(bands=(0, 1)), True),
        ("symmetric b = (0, 4) at M 8", ddm_set(log_bands=3, bands=(0, 4)), False),
        ("symmetric b = (6, 0, 2, 4) at M 8, period 2", ddm_set(log_bands=3, bands=(6, 0, 2, 4)), False),
        ("symmetric b = (0, 1, 4, 5) at M 8, period 4", ddm_set(log_bands=3, bands=(0, 1, 4, 5)), False),
        ("b = (0, 1, 4) at M 8", ddm_set(log_bands=3, bands=(0, 1, 4)), True),
        ("symmetric b = (1, 9) at M 16", ddm_set(log_bands=4, loops_log=7, bands=(1, 9)), False),
        ("symmetric b = (3, 7, 11, 15) at M 16", ddm_set(log_bands=4, loops_log=7, bands=(3, 7, 11, 15)), False),
        ("b = (3, 7, 11, 14) at M 16", ddm_set(log_bands=4, loops_log=7, bands=(3, 7, 11, 14)), True),
        ("L 16 at M 4, Ld 4", ddm_set(loops_log=4, doppler_window=(1, 0, 1)), False),
        ("L 32 at M 4, Ld 8", ddm_set(loops_log=5), True),
        ("L 64 at M 16, Ld 4", ddm_set(log_bands=4, loops_log=6, bands=(0, 1), doppler_window=(1, 0, 1)), False),
        ("G x GROUP_COUNT = L with G 4", ddm_set(group=4), True),
        ("G x GROUP_COUNT = T x L with TX_SLOTS 3", ddm_set(group_count=192), False),
        ("G x GROUP_COUNT below L", ddm_set(group_count=63), False),
        ("TX_SLOTS 0 in a DDM set, not used", ddm_set(tx_slots=0), True),
        ("TX_SLOTS 13 in a DDM set, not used", ddm_set(tx_slots=13), True),
        ("TX_SLOTS 1 with ENABLE 0", ddm_set(enable=False, tx_slots=1), True),
        ("TX_SLOTS 12 with ENABLE 0", ddm_set(enable=False, tx_slots=12), True),
        ("TX_SLOTS 13 with ENABLE 0", ddm_set(enable=False, tx_slots=13), False),
        ("TDM K x L = 262,144 (4,096 bins, 64 loops)",
         ddm_set(enable=False, tx_slots=1, range_log=12, bins=4096), False),
        ("DDM K x L / M = 65,536 (4,096 bins, 64 loops, M 4)", ddm_set(range_log=12, bins=4096), True),
        ("DDM K x L / M = 131,072 (4,096 bins, 128 loops, M 4)",
         ddm_set(range_log=12, loops_log=7, bins=4096), False),
        ("DDM K x L / M = 65,536 (2,048 bins, 512 loops, M 16)",
         ddm_set(log_bands=4, loops_log=9, range_log=11, bins=2048, bands=(0, 1, 3)), True),
        ("DDM K x L / M = 131,072 (2,048 bins, 512 loops, M 8)",
         ddm_set(log_bands=3, loops_log=9, range_log=11, bins=2048, bands=(0, 1, 3)), False),
        ("Doppler GUARD 6 at Ld 16", ddm_set(doppler_window=(8, 6, 8)), True),
        ("Doppler GUARD 7 at Ld 16", ddm_set(doppler_window=(8, 7, 8)), False),
        ("TDM Doppler GUARD 7 at L 64", ddm_set(enable=False, doppler_window=(8, 7, 8)), True),
        ("Doppler GUARD 2 at Ld 8", ddm_set(loops_log=5, doppler_window=(32, 2, 64)), True),
        ("Doppler GUARD 3 at Ld 8", ddm_set(loops_log=5, doppler_window=(8, 3, 8)), False),
        ("Doppler GUARD 3 at Ld 8, POST_ENABLE and DOPPLER_ENABLE 0",
         ddm_set(loops_log=5, doppler_window=(8, 3, 8), doppler_enable=False, post_enable=False), False),
    ]


def read_descriptor(dut):
    return {
        "tx_slots": int(dut.profile_tx_slots.value),
        "rx_count": int(dut.profile_rx_count.value),
        "channel_count": int(dut.profile_channel_count.value),
        "log_loops": int(dut.profile_log_loops.value),
        "ddm_enable": int(dut.profile_ddm_enable.value),
        "ddm_log_bands": int(dut.profile_ddm_log_bands.value),
        "ddm_tx_count": int(dut.profile_ddm_tx_count.value),
        "ddm_bands": int(dut.profile_ddm_bands.value),
    }


@cocotb.test()
async def test_ddm_registers(dut):
    """DDM_CTRL, DDM_BANDS_LO and DDM_BANDS_HI: reset, reserved bits, the shadow rule and the offered descriptor."""
    env = HostEnv(dut, 0xDD301)
    env.start_watchdog(30_000, "DDM registers")
    await env.reset()
    errors = []
    rng = env.rng
    registers = ((REG_DDM_CTRL, DDM_CTRL_RESET, DDM_CTRL_MASK), (REG_DDM_BANDS_LO, 0, DDM_BANDS_LO_MASK),
                 (REG_DDM_BANDS_HI, 0, DDM_BANDS_HI_MASK))

    # Reset values and the reset descriptor
    env.progress("reset values of the DDM registers")
    for address, reset, _ in registers:
        seen = await env.read(address)
        if seen != reset:
            errors.append(f"register {address:#05x} reads {seen:#010x} after reset, expected {reset:#010x}")
    seen = read_descriptor(dut)
    want = {"ddm_enable": 0, "ddm_log_bands": 2, "ddm_tx_count": 1, "ddm_bands": 0, "tx_slots": 3,
            "channel_count": 12, "rx_count": 4}
    for name, value in want.items():
        if seen[name] != value:
            errors.append(f"reset descriptor {name} {seen[name]}, expected {value}")

    # Ones, zeros and random words, reserved bits read 0
    env.progress("ones, zeros and random words written to the DDM registers")
    for address, _, mask in registers:
        for value in (0xFFFF_FFFF, 0, *(rng.randrange(1 << 32) for _ in range(6))):
            await env.write(address, value)
            seen = await env.read(address)
            if seen != value & mask:
                errors.append(f"register {address:#05x} reads {seen:#010x} after {value:#010x}, "
                              f"expected {value & mask:#010x}")

    # Unmapped neighbours
    for address in (0x18C, 0x190, 0x1FC):
        _, slave_error, _, _ = await env.access(address)
        if not slave_error:
            errors.append(f"read of unmapped {address:#05x} completed without PSLVERR")

    # A shadow write clears the commit, so no frame-start takes the set until COMMIT is written again
    env.progress("DDM writes against COMMIT")
    base = ddm_set(bands=(2, 0, 1), log_bands=2, lanes=0x0707)
    for address, value in base:
        await env.write(address, value)
    await env.write(REG_COMMIT, 1)
    await env.idle(6)
    if int(dut.commit_pending.value) != 1 or int(dut.profile_valid.value) != 1:
        errors.append("valid DDM set not offered after COMMIT")
    seen = read_descriptor(dut)
    low, high = ddm_band_words((2, 0, 1))
    want = {"ddm_enable": 1, "ddm_log_bands": 2, "ddm_tx_count": 3, "ddm_bands": low | high << 32, "tx_slots": 1,
            "rx_count": 6, "channel_count": 6, "log_loops": 6}
    for name, value in want.items():
        if seen[name] != value:
            errors.append(f"offered DDM descriptor {name} {seen[name]:#x}, expected {value:#x}")
    for address, value in ((REG_DDM_CTRL, ddm_ctrl(True, 3, 5)), (REG_DDM_BANDS_LO, 0x7654_3210),
                           (REG_DDM_BANDS_HI, 0xBA98)):
        await env.write(address, value)
        if await env.read(REG_COMMIT) != 0 or int(dut.commit_pending.value):
            errors.append(f"write of {address:#05x} left the commit pending")
    await env.write(REG_COMMIT, 1)
    await env.idle(6)
    seen = read_descriptor(dut)
    want = {"ddm_enable": 1, "ddm_log_bands": 3, "ddm_tx_count": 5, "ddm_bands": 0xBA98_7654_3210,
            "tx_slots": 1, "channel_count": 6}
    for name, value in want.items():
        if seen[name] != value:
            errors.append(f"second DDM descriptor {name} {seen[name]:#x}, expected {value:#x}")
    if int(dut.commit_pending.value) != 1:
        errors.append("second DDM set not offered after COMMIT")

    # Back to TDM, the descriptor has T x R channels again
    await env.write(REG_DDM_CTRL, ddm_ctrl(False, 3, 5))
    await env.write(REG_COMMIT, 1)
    await env.idle(6)
    seen = read_descriptor(dut)
    if (seen["ddm_enable"], seen["tx_slots"], seen["channel_count"]) != (0, 3, 18):
        errors.append(f"TDM descriptor after DDM: {seen}, expected ENABLE 0, 3 TX slots, 18 channels")
    env.progress(f"descriptor fields compared, {len(errors)} errors")
    env.stop_watchdog()
    report(errors, "DDM registers")


@cocotb.test()
async def test_ddm_rules(dut):
    """Every DDM rule of the limit check just inside and just outside, with CONFIG_ERROR and CONFIG_ERRORS."""
    env = HostEnv(dut, 0xDD302)
    env.start_watchdog(80_000, "DDM rules")
    await env.reset()
    errors = []
    cases = ddm_cases()
    refused = await commit_cases(env, cases, errors)

    # A refused set stays in the shadow registers and is refused again
    env.progress("refused symmetric table committed a second time")
    again = [("symmetric b = (0, 2) at M 4", ddm_set(bands=(0, 2)), False)]
    refused += await commit_cases(env, again, errors)
    await env.write(REG_COMMIT, 1)
    await env.idle(6)
    if int(dut.commit_pending.value) != 1 or int(dut.profile_valid.value) != 0:
        errors.append("a third commit of the symmetric table was not offered as invalid")
    low, high = ddm_band_words((0, 2))
    if (await env.read(REG_DDM_BANDS_LO), await env.read(REG_DDM_BANDS_HI)) != (low, high):
        errors.append("refused band table not kept in the shadow registers")
    expected = sum(not accepted for _, _, accepted in cases) + 1
    env.progress(f"{len(cases) + 1} sets committed, {expected} to be refused, {refused} refused")
    env.stop_watchdog()
    report(errors, "DDM rules")


@cocotb.test()
async def test_ddm_tables(dut):
    """Random DDM band tables at every M against a reference that compares every rotation of the mask."""
    env = HostEnv(dut, 0xDD303)
    env.start_watchdog(120_000, "DDM tables")
    await env.reset()
    errors = []
    rng = env.rng
    loops_log = 7

    # Keep every other field of a valid set, so the DDM words alone decide
    for address, value in ddm_set(loops_log=loops_log):
        await env.write(address, value)
    tables = 600
    accepted = 0
    symmetric = 0
    for count in range(tables):
        log_bands = rng.choice((1, 2, 3, 4, 4, 3, 2, 0, 5))
        bands_count = 1 << min(log_bands, 4)
        tx_count = rng.randrange(1, min(bands_count, DDM_MAX_TX) + 1) if rng.random() < 0.9 else rng.randrange(16)
        if rng.random() < 0.85:
            # Distinct bands below M, and a periodic mask now and then
            if rng.random() < 0.3 and bands_count > 2:
                period = rng.choice([p for p in (1, 2, 4, 8) if p < bands_count])
                shape = [n for n in range(period) if rng.random() < 0.5] or [0]
                active = [n + period * k for k in range(bands_count // period) for n in shape]
                rng.shuffle(active)
                tx_count = min(len(active), 15)
            else:
                active = rng.sample(range(bands_count), min(tx_count, bands_count))
        else:
            active = [rng.randrange(16) for _ in range(tx_count)]
        bands = (list(active) + [rng.randrange(16) for _ in range(DDM_MAX_TX)])[:DDM_MAX_TX]
        low, high = ddm_band_words(bands)
        await env.write(REG_DDM_CTRL, ddm_ctrl(True, log_bands, tx_count))
        await env.write(REG_DDM_BANDS_LO, low)
        await env.write(REG_DDM_BANDS_HI, high)
        await env.write(REG_COMMIT, 1)
        await env.idle(4)
        broken = ddm_reference(log_bands, tx_count, bands, loops_log)
        valid = int(dut.profile_valid.value)
        accepted += valid
        symmetric += "occupancy mask equals a rotation" in broken
        if int(dut.commit_pending.value) != 1:
            errors.append(f"table {count}: commit not offered")
        if valid != int(not broken):
            errors.append(f"table {count}: m {log_bands}, T {tx_count}, bands {bands}: valid {valid}, "
                          f"the reference breaks {broken or 'nothing'}")
        if count % 100 == 99:
            env.progress(f"{count + 1} tables, {accepted} accepted, {symmetric} symmetric")
    if symmetric < 20 or accepted < 100:
        errors.append(f"only {symmetric} symmetric and {accepted} accepted tables, the sweep missed a rule")
    env.stop_watchdog()
    report(errors, "DDM tables")
