"""PI demand loop in closed loop on ONUs of the 25G/50G rates."""

import numpy as np
import pyuvm

import onu_queue
import pi_loop
from cqenv import CqBaseTest

from top.loopcommon import (PROBE_ALLOC_ID, PROBE_ASSURED, PROBE_MAXIMUM, QUEUE_CYCLES,
                            RECOMMENDED, RECOMMENDED_GAINS, RECOMMENDED_SETPOINTS, SETTLE_BAND,
                            SETTLE_TARGET, GrantLog, run_levels, step_population)
from top.profilecommon import (check_outcome, require_profile_input, scale_sources,
                               words_per_quantum)

PERIOD = 2500
GAPS = (32, 48, 64, 64)
XGEM_HEADER_WORDS = 2

# The probe on ONU 0 names profile 0, and the other ONUs take the profiles in turn
PROBE_PROFILES = {
    "12G": [(2, 0), (1, 0), (0, 1), (2, 1)],
    "50G FEC": [(0, 1), (1, 0), (2, 0), (0, 0)],
    "50G FEC to 12G FEC": [(0, 1), (1, 0), (2, 0), (2, 1)],
}
ONU_PROFILES = {onu: onu % 4 for onu in range(8)}


def header_quanta(shift):
    """XGEM header allowance of the PI update at a rate shift."""
    return 2 if shift == 2 else 1


class WordPlant:
    """The probe's ONU as the testbench runs it: a queue of SDUs in 4-byte words, a grant of g
    quanta carrying g x `words` words, and the data and idle words of the allocation each
    converted to quanta with a ceiling, as burst accounting does."""

    def __init__(self, loop, words):
        self.words = words
        self.depth = loop.buffer_cycles * loop.maximum * words
        self.queue = onu_queue.SduQueue(XGEM_HEADER_WORDS, onu_queue.sdu_mix(0), self.depth)

    def cycle(self, grant, offered):
        arriving = int(round(offered)) * self.words
        self.queue.limit = max(self.depth, arriving)
        self.queue.arrive(arriving)
        lengths, idle = self.queue.send(int(round(grant)) * self.words)
        data = -(-sum(lengths) // self.words)
        idle = -(-idle // self.words)
        return data + idle, idle


def floating_run(loop, offered, words, start):
    """The floating-point PI update of the loop model on the word plant, two cycles of delay."""
    plant = WordPlant(loop, words)
    state = pi_loop.FloatState(integral=start, demand=start)
    pending = [start] * pi_loop.LOOP_DELAY
    grants = []
    for load in offered:
        grants.append(pending[0])
        received, idle = plant.cycle(pending[0], load)
        pi_loop.float_update(loop, state, received, idle)
        pending = pending[1:] + [state.demand]
    return np.array(grants, dtype=float)


def sent_quanta(offered, words):
    """Quanta per frame that the ONU sends for `offered` quanta of SDUs, one header each."""
    return onu_queue.sent_rate(offered * words, 0) / words


class HsStepBase(CqBaseTest):
    """One-frame DBA cycles; the probe's offered load in quanta follows LEVELS after WARM cycles
    at the first. Its ONU runs at the rate and FEC of profile 0 of RATE and keeps its backlog in
    a queue of QUEUE_CYCLES DBA cycles at the maximum."""

    RATE = "12G"
    LEVELS = ()
    WARM = 40
    PINNED = 0
    MAXIMUM = PROBE_MAXIMUM
    ASSURED = PROBE_ASSURED

    def loop(self, shift):
        return pi_loop.Loop(kp=RECOMMENDED.kp, ki=RECOMMENDED.ki,
                            idle_setpoint=RECOMMENDED.idle_setpoint, maximum=self.MAXIMUM, lo=self.ASSURED, frames=1,
                            buffer_cycles=QUEUE_CYCLES, header=header_quanta(shift))

    def offer(self, traffic, rate, words):
        traffic.source.source.rate = rate
        traffic.queue_limit = max(QUEUE_CYCLES * self.MAXIMUM, rate) * words

    async def bring_up(self, rate):
        """Provision the port with its profile set, commit and enable it, offer the probe `rate`
        quanta per frame and start the syncs; return the specs, the grant log, the probe's
        traffic and its shift and words per quantum."""
        require_profile_input(self)
        params = self.params
        profiles = PROBE_PROFILES[self.RATE]
        shift, fec = profiles[0]
        words = words_per_quantum(params, shift)
        specs = step_population(self.MAXIMUM, self.ASSURED)
        scale_sources(params, specs, lambda onu: profiles[ONU_PROFILES[onu]][0])
        grants = GrantLog(0, params.ploamu)
        self.scoreboard.list_hooks.append(grants.on_list)

        # Provision the port with its profile set and commit it
        await self.configure_port(0, gaps=GAPS, setpoints=RECOMMENDED_SETPOINTS,
                                  gains=RECOMMENDED_GAINS, profiles=profiles)
        await self.provision(0, specs, onu_profiles=ONU_PROFILES)
        await self.regs.commit(1)
        await check_outcome(self, 0, "fits", specs, ONU_PROFILES, params.frame)
        await self.enable(0)
        self.logger.info(f"probe on ONU 0 at rate shift {shift}, FEC {fec}, "
                         f"{words} words per quantum")
        probe = self.env.deframer.population(0).tconts[PROBE_ALLOC_ID]
        self.offer(probe, rate, words)
        self.start_syncs({0: PERIOD}, {})
        return specs, grants, probe, shift, words

    async def body(self):
        _, grants, probe, shift, words = await self.bring_up(self.LEVELS[0][0])
        await self.frames(0, self.WARM)

        # Change the offered load ahead of the syncs that start each level
        def offer(rate):
            self.offer(probe, rate, words)
            self.logger.info(f"probe offered {rate} quanta per frame from frame "
                             f"{self.model.ports[0].frame_counter}")
            return rate

        frames, offered = await run_levels(self, self.LEVELS, PERIOD, grants, offer)
        measured = grants.series(PROBE_ALLOC_ID, frames)
        step = len(offered) - self.LEVELS[-1][1]
        self.check_response(shift, words, measured, offered, step)

        # Check the maximum and the cycles pinned on it
        self.check_maximum(grants)
        if self.PINNED:
            pinned = measured[step - self.PINNED:step]
            self.scoreboard.check(all(grant == self.MAXIMUM for grant in pinned),
                                  f"probe not pinned at its maximum for the {self.PINNED} "
                                  f"cycles before the step: {sorted(set(pinned))[:6]}")

    def check_maximum(self, grants):
        largest = max(grants.grant(frame, PROBE_ALLOC_ID) for frame in grants.grants)
        self.logger.info(f"largest probe grant {largest} quanta, maximum {self.MAXIMUM}")
        self.scoreboard.check(largest <= self.MAXIMUM,
                              f"probe granted {largest} quanta, maximum {self.MAXIMUM}")

    def check_response(self, shift, words, measured, offered, step):
        """Settle within 5% of the offered rate and of the final grant within the target, following
        the floating-point loop."""
        loop = self.loop(shift)
        sent = sent_quanta(offered[-1], words)
        idle_share = loop.idle_setpoint / pi_loop.SETPOINT_ONE
        final = min(max((sent + loop.header + 1) / (1.0 - idle_share), loop.lo), loop.maximum)
        floating = floating_run(loop, offered, words, measured[0])
        after = np.array(measured[step:], dtype=float)
        settle = pi_loop.settling_cycles(after, final)
        offered_settle = pi_loop.settling_cycles(after, sent)
        float_settle = pi_loop.settling_cycles(floating[step:], final)

        # Print the response beside the floating-point loop on the same plant
        self.logger.info(f"offered {offered[0]} then {offered[-1]} quanta per frame, "
                         f"{sent:.1f} quanta sent per frame with their headers, final grant "
                         f"{final:.1f}")
        self.logger.info("cycle  offered  measured  floating")
        for cycle, (load, seen, expected) in enumerate(zip(offered, measured, floating)):
            self.logger.info(f"{cycle - step:5d} {load:8d} {seen:9d} {expected:9.1f}")
        deviation = max(abs(seen - expected) for seen, expected in zip(measured, floating))
        self.logger.info(f"largest distance from the floating-point loop {deviation:.1f} quanta")
        self.logger.info(f"settled within {SETTLE_BAND:.0%} of the offered rate after "
                         f"{offered_settle} DBA cycles and of the final grant after {settle}, "
                         f"floating-point loop {float_settle}, target {SETTLE_TARGET}")

        # Check the distance from the floating-point loop
        band = SETTLE_BAND * final
        apart = [f"cycle {cycle - step}: grant {seen}, floating loop {expected:.1f}"
                 for cycle, (seen, expected) in enumerate(zip(measured, floating))
                 if abs(seen - expected) > band]
        self.scoreboard.check(not apart, f"probe leaves the band of {band:.1f} quanta around "
                                         f"the floating-point loop: " + "; ".join(apart[:4]))

        # Check the settling targets
        for kind, cycles in (("the offered rate", offered_settle), ("the final grant", settle)):
            if cycles >= len(after):
                self.scoreboard.check(False, f"probe not within {SETTLE_BAND:.0%} of {kind} "
                                             f"within the {len(after)} cycles run")
            else:
                self.scoreboard.check(cycles <= SETTLE_TARGET,
                                      f"probe within {SETTLE_BAND:.0%} of {kind} after {cycles} "
                                      f"DBA cycles, target {SETTLE_TARGET}")


@pyuvm.test()
class HsStepUp12G(HsStepBase):
    """A probe on a 12.4416 Gb/s ONU steps from 20% to 80% of its maximum and settles within 5%
    of the offered rate in 16 DBA cycles."""

    SEED = 171
    WATCHDOG_CYCLES = 300000
    RATE = "12G"
    LEVELS = ((2000, 4), (8000, 30))


@pyuvm.test()
class HsStepDown12G(HsStepBase):
    """A probe on a 12.4416 Gb/s ONU steps from 80% to 20% of its maximum and settles within 5%
    of the offered rate in 16 DBA cycles."""

    SEED = 172
    WATCHDOG_CYCLES = 300000
    RATE = "12G"
    LEVELS = ((8000, 4), (2000, 30))


@pyuvm.test()
class HsStepDownFromMaximum12G(HsStepBase):
    """A probe on a 12.4416 Gb/s ONU is offered 150% of its maximum, sits on the maximum for 100
    DBA cycles, then drops to 20% and settles within 5% in 16 DBA cycles."""

    SEED = 173
    WATCHDOG_CYCLES = 600000
    RATE = "12G"
    LEVELS = ((2000, 4), (15000, 110), (2000, 30))
    PINNED = 100


@pyuvm.test()
class HsStepUp50GFec(HsStepBase):
    """A probe on a 49.7664 Gb/s ONU with FEC steps from 20% to 80% of its maximum and settles
    within 5% of the offered rate in 16 DBA cycles."""

    SEED = 174
    WATCHDOG_CYCLES = 300000
    RATE = "50G FEC"
    LEVELS = ((2000, 4), (8000, 30))


@pyuvm.test()
class HsStepDown50GFec(HsStepBase):
    """A probe on a 49.7664 Gb/s ONU with FEC steps from 80% to 20% of its maximum and settles
    within 5% of the offered rate in 16 DBA cycles."""

    SEED = 175
    WATCHDOG_CYCLES = 300000
    RATE = "50G FEC"
    LEVELS = ((8000, 4), (2000, 30))


@pyuvm.test()
class HsStepDownFromMaximum50GFec(HsStepBase):
    """A probe on a 49.7664 Gb/s ONU with FEC is offered 150% of its maximum, sits on the maximum
    for 100 DBA cycles, then drops to 20% and settles within 5% in 16 DBA cycles."""

    SEED = 176
    WATCHDOG_CYCLES = 600000
    RATE = "50G FEC"
    LEVELS = ((2000, 4), (15000, 110), (2000, 30))
    PINNED = 100


@pyuvm.test()
class HsRateMoveSettle(HsStepBase):
    """The probe's ONU offers 6,000 words per frame at 49.7664 Gb/s with FEC and moves through its
    profile index to 12.4416 Gb/s with FEC at a commit, its bytes unchanged. From the first list
    at the new rate the probe comes within 5% of the offered rate in quanta of that rate, with
    the headers, in 16 DBA cycles and never passes its maximum."""

    SEED = 177
    WATCHDOG_CYCLES = 300000
    RATE = "50G FEC to 12G FEC"
    OFFERED_WORDS = 6000

    # Warm up for 64 DBA cycles, because the first probe's epoch also carries the arrivals queued
    # before the first grant and snaps about 25% above the settled grant, which the plain PI
    # takes some 45 DBA cycles to bring within 5% of the offered rate
    WARM = 64
    BEFORE = 6
    AFTER = 30
    MOVED_PROFILE = 3

    async def body(self):
        params = self.params
        profiles = PROBE_PROFILES[self.RATE]
        specs, grants, probe, _, old_words = await self.bring_up(
            self.OFFERED_WORDS // words_per_quantum(params, profiles[0][0]))
        new_shift = profiles[self.MOVED_PROFILE][0]
        new_words = words_per_quantum(params, new_shift)
        shown = {}

        def probe_profiles(port, frame_list, start_cycle=0, end_cycle=0):
            if port == 0 and not frame_list.missed:
                shown[frame_list.frame] = {record.profile for record in frame_list.records
                                           if record.alloc_id == PROBE_ALLOC_ID}

        self.scoreboard.list_hooks.append(probe_profiles)
        await self.frames(0, self.WARM)

        # Move the probe's ONU to the new profile and commit right after a sync
        onu_profiles = dict(ONU_PROFILES)
        onu_profiles[0] = self.MOVED_PROFILE
        result = await self.regs.onu_write(0, 0, profile=self.MOVED_PROFILE, ploam=0)
        self.scoreboard.check(result == 0, f"ONU 0 write answered {result}")
        await self.wait_sync(0, 8)
        await self.regs.commit(1)
        await check_outcome(self, 0, "fits", specs, onu_profiles, params.frame)
        self.logger.info(f"ONU 0 moves to profile {self.MOVED_PROFILE} (rate shift {new_shift}, "
                         f"FEC {profiles[self.MOVED_PROFILE][1]}), commit written in frame "
                         f"{self.model.ports[0].frame_counter}")

        # Keep the words per frame and size the queue for the new rate
        probe.source.words_per_unit = 1
        self.offer(probe, self.OFFERED_WORDS, new_words)
        await self.frames(0, self.AFTER + 2)
        while not any(self.MOVED_PROFILE in shown.get(frame, ()) for frame in shown):
            await self.frames(0, 1)
        moved = min(frame for frame, seen in shown.items() if self.MOVED_PROFILE in seen)
        frames = list(range(moved, moved + self.AFTER))
        while not grants.has(frames):
            await self.frames(0, 1)
        self.check_move(grants, shown, moved, old_words, new_words)
        self.check_maximum(grants)

    def check_move(self, grants, shown, moved, old_words, new_words):
        """Check the probe's profile around the move, that the loop had settled before it, and the
        settling at the new rate."""
        before = grants.series(PROBE_ALLOC_ID, range(moved - self.BEFORE, moved))
        after = grants.series(PROBE_ALLOC_ID, range(moved, moved + self.AFTER))
        old_sent = sent_quanta(self.OFFERED_WORDS // old_words, old_words)
        new_sent = sent_quanta(self.OFFERED_WORDS // new_words, new_words)
        late = [frame for frame in range(moved, moved + self.AFTER)
                if shown.get(frame) != {self.MOVED_PROFILE}]
        self.scoreboard.check(not late, f"probe not on profile {self.MOVED_PROFILE} in lists "
                                        f"{late[:6]} after list {moved}")

        # Print the grants around the move
        self.logger.info(f"first list at the new rate {moved}; offered {old_sent:.1f} quanta per "
                         f"frame with headers before, {new_sent:.1f} after")
        self.logger.info("cycle  offered  measured")
        for cycle, grant in enumerate(before + after):
            sent = old_sent if cycle < self.BEFORE else new_sent
            self.logger.info(f"{cycle - self.BEFORE:5d} {sent:8.1f} {grant:9d}")

        # Check that the loop had settled at the old rate
        outside = pi_loop.settling_cycles(np.array(before, dtype=float), old_sent)
        self.scoreboard.check(outside == 0, f"stimulus: probe not within {SETTLE_BAND:.0%} of "
                                            f"{old_sent:.1f} quanta in the {self.BEFORE} lists "
                                            f"before the move: {before}")

        # Check the settling at the new rate
        settle = pi_loop.settling_cycles(np.array(after, dtype=float), new_sent)
        self.logger.info(f"settled within {SETTLE_BAND:.0%} of the offered rate at the new rate "
                         f"after {settle} DBA cycles, target {SETTLE_TARGET}")
        if settle >= len(after):
            self.scoreboard.check(False, f"probe not within {SETTLE_BAND:.0%} of {new_sent:.1f} "
                                         f"quanta within the {len(after)} cycles run after the "
                                         f"move")
        else:
            self.scoreboard.check(settle <= SETTLE_TARGET,
                                  f"probe within {SETTLE_BAND:.0%} of {new_sent:.1f} quanta "
                                  f"after {settle} DBA cycles at the new rate, target "
                                  f"{SETTLE_TARGET}")
