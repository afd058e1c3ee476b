"""Idle XGEM words with on-off sources of fixed periods in closed loop."""

import pyuvm

from cqenv import CqBaseTest
from cqmodel import regs

from top.loopcommon import (IDLE_TARGET, PERIODIC_POLL, PERIODIC_TCONTS, RECOMMENDED_GAINS,
                            RECOMMENDED_SETPOINTS, SETTLE_TARGET, idle_figures, idle_logs,
                            periodic_population, periodic_timing)

PERIOD = 2500
GAPS = (32, 48, 64, 64)
MARGIN = 8


@pyuvm.test()
class PeriodicOnOffIdle(CqBaseTest):
    """Idle words stay at or below 10% of granted words in on periods that have lasted 16 DBA
    cycles, with eight on-off T-CONTs of fixed periods.

    Each T-CONT is on its own ONU of port 0 (periodic_population), starts off,
    and releases whole SDUs of the mix at a constant rate while on. The port
    polls with 20 units every 8 frames, which starts a T-CONT whose demand has
    fallen to 0, and takes the recommended gains and setpoints and one-frame
    DBA cycles. The ONU queues keep their backlog. The run covers two on
    periods of every T-CONT from the first list. A T-CONT's DBA cycle counts
    once its source has been on for the 16 cycles of the settling target.
    The figure over every cycle, in which the poll grants of off periods are
    idle words, and the figure over the cycles in which the source has held
    either state for 16 cycles, as the other idle rows count it, are printed
    beside it.
    """

    SEED = 193
    WATCHDOG_CYCLES = 1000000

    async def body(self):
        params = self.params
        specs = periodic_population(params.variant)
        grants, words, sources = idle_logs(self, specs)
        await self.configure_port(0, gaps=GAPS, setpoints=RECOMMENDED_SETPOINTS,
                                  gains=RECOMMENDED_GAINS)
        await self.regs.write_port(0, regs.POLL, PERIODIC_POLL)
        await self.provision(0, specs, onu_profiles={onu: onu % 4 for onu in range(PERIODIC_TCONTS)})
        await self.regs.commit(1)
        await self.enable(0)
        self.start_syncs({0: PERIOD}, {})

        # Run over two on periods of every T-CONT
        length = max(2 * sum(periodic_timing(number)[1:]) for number in range(PERIODIC_TCONTS))
        length += MARGIN
        for number in range(PERIODIC_TCONTS):
            load, on_frames, off_frames = periodic_timing(number)
            self.logger.info(f"T-CONT {number}: {load:.0%} of the maximum while on, on for "
                             f"{on_frames} frames and off for {off_frames}, from off")
        self.logger.info(f"running {length} DBA cycles")
        await self.frames(0, length)
        first = min(grants.grants)
        frames = list(range(first, first + length))
        while not grants.has(frames):
            await self.ticker.wait(64)

        # Print each T-CONT's grant and idle words by frame, + where its source is on
        alloc_ids = [spec.alloc_id for spec in specs]
        self.logger.info("frame " + "".join(f"{f'T-CONT {number}':>14s}"
                                             for number in range(PERIODIC_TCONTS)))
        for frame in frames:
            cells = []
            for alloc_id in alloc_ids:
                _, idle = words.words.get(frame, {}).get(alloc_id, (0, 0))
                on = "+" if sources.states.get(frame, {}).get(alloc_id) else " "
                cells.append(f"{grants.grant(frame, alloc_id):>8d}/{idle:<4d}{on}")
            self.logger.info(f"{frame:5d} " + "".join(cells))

        # Figures of each T-CONT and of the port
        on = idle_figures(grants, words, sources, frames, alloc_ids, SETTLE_TARGET, True)
        held = idle_figures(grants, words, sources, frames, alloc_ids, SETTLE_TARGET)
        for number, alloc_id in enumerate(alloc_ids):
            alone = idle_figures(grants, words, sources, frames, [alloc_id], SETTLE_TARGET, True)
            idle, granted = alone["converged"]
            share = idle / granted if granted else 0.0
            self.logger.info(f"T-CONT {number}, on for {SETTLE_TARGET} cycles: {idle} idle of "
                             f"{granted} granted words, {share:.2%}")
        for name, (idle, granted) in ((f"on for {SETTLE_TARGET} cycles", on["converged"]),
                                      ("every cycle", on["all"]),
                                      (f"either state held for {SETTLE_TARGET} cycles",
                                       held["converged"])):
            share = idle / granted if granted else 0.0
            self.logger.info(f"every T-CONT, {name}: {idle} idle of {granted} granted words, "
                             f"{share:.2%}")
        idle, granted = on["converged"]
        self.scoreboard.check(granted > 0, "no DBA cycle of an on period that has lasted "
                                           f"{SETTLE_TARGET} cycles in the run")
        self.scoreboard.defer_check(idle <= IDLE_TARGET * granted,
                                    f"idle words {idle / granted:.2%} of granted words in on "
                                    f"periods that have lasted {SETTLE_TARGET} cycles, target "
                                    f"{IDLE_TARGET:.0%}")
