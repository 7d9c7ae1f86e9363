"""Abort with every read burst still in flight"""

import cocotb

from test_doppler_reader import GATHER_BASE, MAX_READ_BURSTS, Pass, ReaderEnv, log

# Far longer than the 32 bursts take to issue, so the abort finds all of them unanswered
LATENCY = (1200, 1200)


@cocotb.test()
async def test_abort_latency(dut):
    """Abort before any block is complete: done waits for the last beat of every burst, then a clean pass."""
    env = ReaderEnv(dut, "abort latency")
    await env.reset()
    env.start_watchdog(60_000)
    env.set_memory_timing(LATENCY)
    errors = []

    # Abort once the read limit is reached, long before the first answer
    first = Pass(slot=0, rx=4, tx=2, log_loops=6, bins=64, base=0x0008_0000)
    await env.open_slot(first)
    await env.start_pass(first)
    await env.wait_until(lambda: len(env.ar_log) >= MAX_READ_BURSTS, "the read limit")
    dut.seq_dr_abort.value = 1
    in_flight = len(env.ar_log) - len(env.r_last)
    await env.wait_until(lambda: env.done, "the end of the aborted pass")
    done_cycle = env.done[0]
    await env.cycles(3)
    dut.seq_dr_abort.value = 0
    taken = [cycle for _, cycle, address, _ in env.ar_log if address < GATHER_BASE]
    answered = [cycle for cycle, address in env.r_last if address is not None and address < GATHER_BASE]
    log(f"{env.name}: abort in cycle {env.abort_cycle} with {in_flight} bursts in flight, done in cycle {done_cycle}, "
        f"{len(taken)} bursts taken, {len(answered)} answered, the last in cycle {max(answered, default=None)}")
    if in_flight < MAX_READ_BURSTS:
        errors.append(f"stimulus: {in_flight} bursts in flight at the abort, {MAX_READ_BURSTS} wanted")
    if len(answered) != len(taken) or (answered and max(answered) >= done_cycle):
        errors.append(f"done in cycle {done_cycle} with {len(taken) - len(answered)} bursts unanswered, last answer "
                      f"in cycle {max(answered) if answered else None}")
    offered = [len(env.transforms[lane]) for lane in (0, 1)]
    if any(offered):
        errors.append(f"transforms {offered} offered by a pass aborted before its first block was complete")

    # Run a full pass after the abort
    second = Pass(slot=1, rx=2, tx=2, log_loops=5, bins=32, base=0x0010_0000, out_shift=1)
    await env.open_slot(second)
    bursts_before = len(env.ar_log)
    env.done.clear()
    env.set_memory_timing((0, 200))
    await env.start_pass(second)
    await env.wait_until(lambda: env.done, "the end of the pass after the abort")
    for lane in (0, 1):
        errors += env.check_transforms(second, env.transforms[lane], set(), lane)
    seen = [(address, beats) for _, _, address, beats in env.ar_log[bursts_before:] if address < GATHER_BASE]
    if seen != second.bursts():
        errors.append(f"pass after the abort: {len(seen)} bursts, expected {len(second.bursts())}")
    env.finish(errors)
