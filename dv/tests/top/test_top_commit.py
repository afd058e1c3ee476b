"""SLA commit timing against DBA-cycle boundaries and the shadow busy window."""

import pyuvm

from cqenv import CqBaseTest, TcontSpec
from cqmodel import regs

from top.topcommon import random_population, standard_port

PERIOD = 4000


@pyuvm.test()
class CommitTiming(CqBaseTest):
    """Commit before a boundary sync, in the same cycle as one, and a shadow write after the commit.

    Design-review row 7.
    """

    SEED = 31
    WATCHDOG_CYCLES = 150000

    async def body(self):
        params = self.params
        count = min(40, params.tconts)
        specs = random_population(self.rng, params, count, onus=min(10, params.onus), load=0.5)
        await standard_port(self, 0, specs, cycle_log2=1)
        self.start_syncs({0: PERIOD}, {})
        await self.frames(0, 3)

        # Commit well before a boundary sync, scaled by a lower capacity
        await self.wait_for_frame(parity_next_boundary=True)
        for spec in specs[:6]:
            spec.entry.assured += 50
            await self.regs.shadow_write(0, spec.index, spec.entry)
        await self.regs.write_port(0, regs.GUARANTEE, (params.frame // 3) | 32 << 16)
        commit_cycle = await self.regs.commit(1, wait=False)
        self.logger.info(f"commit at cycle {commit_cycle}, boundary sync at {self.env.sync.upcoming(0)}")

        # Shadow writes inside the window answer busy
        result = await self.regs.shadow_write(0, specs[7].index, specs[7].entry)
        self.scoreboard.check(result == 1, f"shadow write after the commit answered {result}, want busy")
        await self.ticker.until(commit_cycle + params.check_cycles + 4)
        await self.regs.read(regs.COMMIT_SCALED)
        await self.regs.read(regs.COMMIT_PENDING)
        await self.frames(0, 2)
        await self.regs.read_counter(0, regs.ASSURED_SCALE)
        await self.ticker.wait(200)
        result = await self.regs.shadow_write(0, specs[7].index, specs[7].entry)
        self.scoreboard.check(result == 0, f"shadow write after the copy answered {result}")
        self.logger.info("commit before the boundary took effect")

        # Commit taken in the clock cycle of a boundary sync waits for the next boundary
        await self.regs.write_port(0, regs.GUARANTEE, params.frame | 32 << 16)
        for spec in specs[6:12]:
            spec.entry.fixed_size = spec.entry.fixed_size // 2
            await self.regs.shadow_write(0, spec.index, spec.entry)
        await self.frames(0, 1)
        await self.wait_for_frame(parity_next_boundary=True)
        await self.ticker.wait(PERIOD // 3)
        state = self.sync_on_write(0, regs.COMMIT)
        await self.regs.commit(1, wait=False)
        self.scoreboard.check(state.get("cycle") is not None, "commit handshake not seen")
        self.logger.info(f"commit and boundary sync in cycle {state['cycle']}")
        await self.ticker.wait(params.check_cycles + 4)
        await self.regs.read(regs.COMMIT_PENDING)
        await self.regs.read_counter(0, regs.ASSURED_SCALE)
        await self.frames(0, 4)
        await self.regs.read_counter(0, regs.ASSURED_SCALE)

        # A commit during a running check is ignored
        await self.regs.commit(1, wait=False)
        await self.regs.commit(1, wait=True)
        await self.frames(0, 3)

        # Arm an idle port, then commit it again under a lower capacity: refused and disarmed
        await self.regs.write(regs.IRQ_STATUS, 0x3F)
        spare = TcontSpec(0, 0x3001, 0, fixed_size=params.max_grant // 2, assured=100)
        await self.provision(1, [spare])
        await self.regs.commit(2)
        await self.regs.read(regs.COMMIT_PENDING)
        result = await self.regs.shadow_write(1, 1, spare.entry)
        self.scoreboard.check(result == 1, f"shadow write to an armed port answered {result}")
        await self.regs.write_port(1, regs.GUARANTEE, 1000 | 32 << 16)
        await self.regs.commit(2)
        await self.regs.read(regs.COMMIT_REFUSED)
        await self.regs.read(regs.COMMIT_PENDING)
        await self.regs.read(regs.IRQ_STATUS)
        result = await self.regs.shadow_write(1, 1, spare.entry)
        self.scoreboard.check(result == 0, f"shadow write after the refusal answered {result}")
        await self.frames(0, 2)
        self.logger.info("commit timing matches the model")

    async def wait_for_frame(self, parity_next_boundary):
        """Return just after a sync whose next sync opens a DBA cycle (frame counter odd)."""
        while True:
            await self.wait_sync(0, 8)
            counter = self.model.ports[0].frame_counter
            if ((counter + 1) % 2 == 0) == parity_next_boundary:
                return


@pyuvm.test()
class CommitArmingEdges(CqBaseTest):
    """Boundary syncs one cycle before and one cycle after the end of the oversubscription check:
    the first waits for the next boundary, the second takes the commit.

    Design-review row 7.
    """

    SEED = 32
    WATCHDOG_CYCLES = 150000
    DELAYS = (-1, 1)

    async def body(self):
        params = self.params
        check = params.check_cycles
        count = min(20, params.tconts)
        specs = random_population(self.rng, params, count, onus=min(6, params.onus), load=0.4)
        await standard_port(self, 0, specs, cycle_log2=1)
        self.start_syncs({0: PERIOD}, {})
        await self.frames(0, 2)
        for step, delay in enumerate(self.DELAYS):
            await self.settle(0)
            for spec in specs[step * 4:step * 4 + 4]:
                spec.entry.assured += 30
                await self.regs.shadow_write(0, spec.index, spec.entry)
            await self.frames(0, 1)
            while (self.model.ports[0].frame_counter + 1) % 2:
                await self.frames(0, 1)
            await self.ticker.wait(PERIOD // 3)

            # The boundary sync lands `delay` cycles from the end of the check
            state = self.sync_on_write(0, regs.COMMIT, delay=check + delay)
            await self.regs.commit(1, wait=False)
            await self.ticker.wait(check + delay + 4)
            self.logger.info(f"commit at cycle {state.get('cycle')}, boundary sync at {state.get('sync')} "
                             f"({delay:+d} from the end of the check)")
            await self.regs.read(regs.COMMIT_PENDING)
            await self.regs.read_counter(0, regs.ASSURED_SCALE)
            await self.frames(0, 4)
            await self.regs.read(regs.COMMIT_PENDING)
        self.logger.info("arming edges match the model")


@pyuvm.test()
class CommitArmingSameCycle(CommitArmingEdges):
    """A boundary sync in the clock cycle in which the check's results and arming appear takes the
    commit, as a register read in that cycle sees them.

    Design-review row 7.
    """

    SEED = 33
    DELAYS = (0,)
