"""SECDED (39,32) encoder and decoder tests."""

import random

import cocotb
from cocotb.triggers import Timer

DATA_BITS = 32
CODE_BITS = 39
CHECK_BITS = CODE_BITS - DATA_BITS
DATA_MASK = (1 << DATA_BITS) - 1


async def apply(dut, data, flip):
    dut.in_data.value = data
    dut.in_flip.value = flip
    await Timer(1, unit="ns")
    return (
        int(dut.out_code.value),
        int(dut.out_data.value),
        int(dut.out_single.value),
        int(dut.out_double.value),
    )


def data_patterns(rng, count):
    patterns = [0, DATA_MASK, 0x55555555, 0xAAAAAAAA]
    patterns += [1 << i for i in range(DATA_BITS)]
    patterns += [rng.getrandbits(DATA_BITS) for _ in range(count)]
    return patterns


@cocotb.test()
async def test_matrix(dut):
    """Data columns are distinct, of odd weight and clear of the check columns."""
    columns = []
    for bit in range(DATA_BITS):
        code, _, _, _ = await apply(dut, 1 << bit, 0)
        assert code & DATA_MASK == 1 << bit, f"data bit {bit} not passed through"
        columns.append(code >> DATA_BITS)
    dut._log.info("columns: %s", " ".join(f"{c:02x}" for c in columns))

    assert len(set(columns)) == DATA_BITS, "repeated column"
    for bit, column in enumerate(columns):
        weight = bin(column).count("1")
        assert weight % 2 == 1 and weight >= 3, f"column {bit} has weight {weight}"
    row_weights = [sum((c >> row) & 1 for c in columns) for row in range(CHECK_BITS)]
    dut._log.info("row weights: %s", row_weights)
    assert max(row_weights) - min(row_weights) <= 1, "rows are not balanced"

    # The code must be linear in the data
    rng = random.Random(1)
    for _ in range(500):
        data = rng.getrandbits(DATA_BITS)
        code, _, _, _ = await apply(dut, data, 0)
        expected = 0
        for bit in range(DATA_BITS):
            if (data >> bit) & 1:
                expected ^= columns[bit]
        assert code == (expected << DATA_BITS) | data, f"wrong code for {data:08x}"
    dut._log.info("linearity checked on 500 words")


@cocotb.test()
async def test_clean(dut):
    """Words without errors decode unchanged and unflagged."""
    rng = random.Random(2)
    patterns = data_patterns(rng, 500)
    for data in patterns:
        _, out, single, double = await apply(dut, data, 0)
        assert (out, single, double) == (data, 0, 0), f"clean word {data:08x} decoded as {out:08x} {single} {double}"
    dut._log.info("%d clean words decoded", len(patterns))


@cocotb.test()
async def test_single(dut):
    """Every single-bit error, in data or check bits, is corrected and flagged."""
    rng = random.Random(3)
    patterns = data_patterns(rng, 100)
    for data in patterns:
        for position in range(CODE_BITS):
            _, out, single, double = await apply(dut, data, 1 << position)
            assert out == data, f"bit {position} of {data:08x} not corrected, got {out:08x}"
            assert single == 1 and double == 0, f"bit {position} of {data:08x} flagged {single} {double}"
    dut._log.info("%d single-bit errors corrected", len(patterns) * CODE_BITS)


@cocotb.test()
async def test_double(dut):
    """Random double-bit errors are flagged as double and never as single."""
    rng = random.Random(4)
    trials = 20000
    for _ in range(trials):
        data = rng.getrandbits(DATA_BITS)
        first, second = rng.sample(range(CODE_BITS), 2)
        _, _, single, double = await apply(dut, data, (1 << first) | (1 << second))
        assert single == 0 and double == 1, f"bits {first},{second} of {data:08x} flagged {single} {double}"
    dut._log.info("%d double-bit errors detected", trials)
