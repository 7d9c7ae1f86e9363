"""Doppler buffer held full by slow pipelines"""

import cocotb

from test_doppler_reader import GATHER_BASE, MAX_READ_BURSTS, Pass, ReaderEnv, frame_lookup, gather_set, log

# Reads return far faster than the lanes take samples, so the buffer stays full and bursts wait for room
LANE_READY = [0.5, 0.45]
LATENCY = (100, 300)


@cocotb.test()
async def test_buffer_full(dut):
    """Slow lanes against fast reads: bursts wait for buffer room, transforms, gathers and done stay exact."""
    env = ReaderEnv(dut, "buffer full")
    await env.reset()
    env.start_watchdog(120_000)
    env.set_memory_timing(LATENCY, r_gap=0.05)
    env.lane_ready = LANE_READY
    env.gather_idle = 0.9
    doppler = Pass(slot=2, rx=4, tx=2, log_loops=6, bins=64, base=0x0006_0000, missing={(1, 4)})
    await env.open_slot(doppler)
    gathers = gather_set(env.rng, (16, 5, 33), (0, 11))
    await env.start_pass(doppler)
    env.send_gathers(gathers)
    await env.wait_until(lambda: env.done, "the end of the pass")
    total = sum(g.beats for g in gathers)
    await env.wait_until(lambda: len(env.elements) >= total, "every gathered element")
    await env.cycles(50)

    # Compare every transform, burst and gathered element
    errors = []
    for lane in (0, 1):
        errors += env.check_transforms(doppler, env.transforms[lane], set(), lane)
    last_taken = max(env.transforms[lane][-1]["end"] for lane in (0, 1) if env.transforms[lane])
    if len(env.done) != 1 or env.done[0] <= last_taken:
        errors.append(f"done in cycles {env.done}, last transform taken in cycle {last_taken}")
    errors += env.check_bursts([doppler], gathers)
    errors += env.check_gathers(gathers, set())
    errors += env.check_errors(set(), frame_lookup([doppler], gathers))

    # Check that buffer room, not the read limit, paced the Doppler bursts
    issued = [cycle for _, cycle, address, _ in env.ar_log if address < GATHER_BASE]
    spread = issued[-1] - issued[0] if issued else 0
    read_limited = len(issued) // MAX_READ_BURSTS * LATENCY[1]
    log(f"{env.name}: {len(issued)} Doppler bursts over {spread} cycles, the read limit alone allows them in about "
        f"{read_limited}, at most {env.max_outstanding} bursts outstanding, done in cycle {env.done[0]}")
    if env.max_outstanding > MAX_READ_BURSTS:
        errors.append(f"{env.max_outstanding} bursts outstanding, more than {MAX_READ_BURSTS}")
    if spread <= 4 * read_limited:
        errors.append(f"stimulus: the Doppler bursts took {spread} cycles, the buffer never held them back")
    env.finish(errors)
