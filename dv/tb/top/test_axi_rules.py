"""Burst rules of the memory port under random backpressure"""

from collections import Counter

import cocotb
from cocotb.triggers import FallingEdge

from angle_env import READ_LATENCY_CYCLES, angle_profile, random_calibration
from frame_env import FrameEnv, check_frames, post_budget, random_targets, scene_events
from test_angle_exact import mixed_array
from top_env import report, seed_for

# V = 12 with the mixed array of the angle tests, 16 azimuth and 32 elevation points
PROFILE = angle_profile(lane_mask=0x0C03, tx_slots=3, group_chirps=48, group_count=1, range_window_enable=True,
                        doppler_window_enable=True, azimuth_log_size=4, elevation_log_size=5)
TARGETS = 4
SNR_DB = (22.0, 30.0)
PAUSE = 0.3
ANGLE_CYCLES = 40_000

# Interface, Ports: write bursts of one or two beats, read bursts of at most 16
WRITE_BEATS = (1, 2)
MAX_READ_BEATS = 16

# Cycles after rst_n rises that the internal reset still holds the outputs
INTERNAL_RESET_CYCLES = 2

AW_PAYLOAD = ("axi_awaddr", "axi_awlen", "axi_awsize", "axi_awburst", "axi_awid", "axi_awlock", "axi_awcache",
              "axi_awprot", "axi_awqos")
W_PAYLOAD = ("axi_wdata", "axi_wstrb", "axi_wlast")
AR_PAYLOAD = ("axi_araddr", "axi_arlen", "axi_arsize", "axi_arburst", "axi_arid", "axi_arlock", "axi_arcache",
              "axi_arprot", "axi_arqos")
CHANNELS = (("AW", "axi_awvalid", "axi_awready", AW_PAYLOAD), ("W", "axi_wvalid", "axi_wready", W_PAYLOAD),
            ("AR", "axi_arvalid", "axi_arready", AR_PAYLOAD))


class AxiRules:
    """Check the burst rules of the interface chapter in every cycle.

    A valid stays up with a steady payload until its handshake, a write burst
    offers AWVALID with the WVALID of its first beat, the next write burst waits
    for the address and the last beat of the one before, BREADY is 1 outside
    reset, and burst lengths stay within the stated ones.
    """

    def __init__(self, dut):
        self.dut = dut
        self.violations = []
        self.counts = Counter()
        self._task = cocotb.start_soon(self._run())

    def stop(self):
        self._task.cancel()

    def _violation(self, message):
        self.counts["violations"] += 1
        if len(self.violations) < 20:
            self.violations.append(message)

    def _value(self, name):
        return int(getattr(self.dut, name).value)

    async def _run(self):
        held = {}
        write = None
        out_of_reset = 0
        while True:
            await FallingEdge(self.dut.clk)
            cycle = self._value("cycle_count")
            if not self._value("rst_n"):
                held.clear()
                write = None
                out_of_reset = 0
                continue
            out_of_reset += 1
            if out_of_reset > INTERNAL_RESET_CYCLES and not self._value("axi_bready"):
                self._violation(f"BREADY low outside reset at cycle {cycle}")

            # Keep each offer up and steady until it is taken
            for name, valid_name, ready_name, payload_names in CHANNELS:
                valid, ready = self._value(valid_name), self._value(ready_name)
                payload = tuple(self._value(signal) for signal in payload_names)
                if name in held:
                    self.counts[f"{name} held"] += 1
                    if not valid:
                        self._violation(f"{name}VALID withdrawn before its handshake at cycle {cycle}")
                    elif payload != held[name]:
                        changed = [signal for signal, old, new in zip(payload_names, held[name], payload) if old != new]
                        self._violation(f"{name} payload changed while waiting at cycle {cycle}: {changed}")
                if valid and not ready:
                    held[name] = payload
                else:
                    held.pop(name, None)

            # Offer one write burst at a time, address with the first beat
            aw_valid, w_valid = self._value("axi_awvalid"), self._value("axi_wvalid")
            if write is None:
                if aw_valid:
                    beats = self._value("axi_awlen") + 1
                    if beats not in WRITE_BEATS:
                        self._violation(f"write burst of {beats} beats at cycle {cycle}")
                    if not w_valid:
                        self._violation(f"AWVALID without the WVALID of the first beat at cycle {cycle}")
                    write = {"beats": beats, "address": False, "taken": 0}
                    self.counts["write bursts"] += 1
                elif w_valid:
                    self._violation(f"WVALID with no write burst offered at cycle {cycle}")
            else:
                if write["address"] and aw_valid:
                    self._violation(f"next AWVALID before the last beat of the burst before at cycle {cycle}")
                if write["taken"] == write["beats"] and w_valid:
                    self._violation(f"WVALID beyond the beats of the burst at cycle {cycle}")
            if write is not None:
                if aw_valid and self._value("axi_awready"):
                    write["address"] = True
                if w_valid and self._value("axi_wready"):
                    write["taken"] += 1
                if write["address"] and write["taken"] == write["beats"]:
                    write = None

            if self._value("axi_arvalid") and self._value("axi_arready"):
                self.counts["read bursts"] += 1
                beats = self._value("axi_arlen") + 1
                if beats > MAX_READ_BEATS:
                    self._violation(f"read burst of {beats} beats at cycle {cycle}")


@cocotb.test()
async def test_axi_rules(dut):
    """A frame with the angle pass under random AW, W, B, AR and R backpressure keeps every burst rule."""
    env = FrameEnv(dut, seed_for("axi_rules"))
    await env.reset()
    rules = AxiRules(dut)
    env.start_watchdog(post_budget(PROFILE) + ANGLE_CYCLES, "AXI rules")
    env.slow_memory(PAUSE)
    env.reader.latency = (0, READ_LATENCY_CYCLES)
    array_map = mixed_array()
    await env.start_frames(PROFILE, calibration=random_calibration(env.rng), array_map=array_map)

    targets = random_targets(env.rng, PROFILE, TARGETS, SNR_DB)
    env.progress("frame 0: targets " + ", ".join(f"k {t.k} d {t.d} azimuth {t.azimuth}" for t in targets))
    await env.run(scene_events(env.rng, PROFILE, targets, array_map=array_map,
                               range_table=env.tables.get(PROFILE.range_window_bank),
                               doppler_table=env.doppler_tables.get(PROFILE.doppler_window_bank)))
    await env.wait_frames_done(1, 60_000 + ANGLE_CYCLES, "frame 0")
    rules.stop()

    errors = await check_frames(env, [0], 0)
    env.progress("burst rules: " + ", ".join(f"{name} {count}" for name, count in sorted(rules.counts.items())))
    errors += [f"AXI rule: {message}" for message in rules.violations]
    for name in ("AW held", "W held", "AR held"):
        if not rules.counts[name]:
            errors.append(f"stimulus: no {name[:2]} offer ever waited, so the hold rule was not exercised")
    if not any(word >> 193 & 1 for word in env.result(0).records):
        errors.append("stimulus: no record has an azimuth peak, so no angle gather was checked")
    env.stop_watchdog()
    report(errors, "AXI rules")
