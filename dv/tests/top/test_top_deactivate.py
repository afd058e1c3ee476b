"""Deactivation against finished lists and running estimate passes."""

import pyuvm

from cqenv import CqBaseTest, TcontSpec
from cqenv.env import longest_computation
from cqmodel import regs

from top.topcommon import check_states, random_population, standard_port

# Clock cycles after the longest computation: the sync period, and the start of the bursts
PERIOD_AFTER = 3730
BURSTS_AFTER_LIST = 1230
BURSTS_AFTER_PASS = 230


def sync_period(params):
    return longest_computation(params) + PERIOD_AFTER


def granted(frame_list, alloc_id):
    return sum(record.size for record in frame_list.records if record.alloc_id == alloc_id)


@pyuvm.test()
class DeactivateAfterList(CqBaseTest):
    """Deactivation while its grants for the next frame are already in the list."""

    SEED = 41

    @property
    def WATCHDOG_CYCLES(self):
        return 24 * sync_period(self.params)

    async def body(self):
        params = self.params
        count = min(30, params.tconts)
        specs = random_population(self.rng, params, count, onus=min(8, params.onus), load=0.4,
                                  fixed_share=0.0)
        await standard_port(self, 0, specs, cycle_log2=0)

        # Start the bursts after the deactivation, so that the victim's granted burst counts as
        # unmapped
        self.env.deframer.start_delay[0] = longest_computation(params) + BURSTS_AFTER_LIST
        self.start_syncs({0: sync_period(params)}, {})
        await self.frames(0, 3)

        # Deactivate once the next list is complete
        victim = specs[3]
        sync = await self.wait_sync(0, 0)
        await self.ticker.until(sync + self.model.latency_max + 50)
        expected = self.model.expected_list(0, self.model.ports[0].frame_counter)
        self.scoreboard.check(expected is not None and granted(expected, victim.alloc_id) > 0,
                              "the victim has no grant in the finished list")
        result = await self.regs.deactivate(0, victim.index, victim.alloc_id)
        self.scoreboard.check(result == 0, f"deactivation answered {result}")
        self.logger.info(f"deactivated alloc-ID {victim.alloc_id} after list {expected.frame} was complete")
        await self.regs.read_state(0, victim.index)
        await self.regs.read_sla(0, victim.index, active=True)
        await self.regs.read_sla(0, victim.index)
        await self.regs.map_lookup(0, victim.alloc_id)
        await self.frames(0, 4)
        await self.regs.read_counter(0, regs.UNMAPPED)
        self.logger.info("deactivation after the list matches the model")


@pyuvm.test()
class DeactivateDuringPass(CqBaseTest):
    """Deactivation at each pipeline offset of a running estimate pass, then reactivation.

    Design-review row 6.
    """

    SEED = 42
    OFFSETS = (0, 1, 2, 3, 5, 8, 13, 21, 34, 55, 89, 144, 233)

    @property
    def WATCHDOG_CYCLES(self):
        return 80 * sync_period(self.params)

    async def body(self):
        params = self.params
        count = min(params.tconts - 4, 120)
        specs = random_population(self.rng, params, count, onus=min(16, params.onus), load=0.4,
                                  fixed_share=0.0)
        await standard_port(self, 0, specs, cycle_log2=0)

        # Start the bursts once the longest computation has ended
        self.env.deframer.start_delay[0] = longest_computation(params) + BURSTS_AFTER_PASS
        self.start_syncs({0: sync_period(params)}, {})
        await self.frames(0, 2)
        offsets = [offset for offset in self.OFFSETS if offset < params.tconts * 2 + 60]
        next_alloc_id = (1 << params.id_w) - 2
        for number, offset in enumerate(offsets):
            victim = specs[(number * 7 + 5) % count]

            # Deactivate at `offset` cycles after the sync
            await self.regs.write(regs.TBL_DATA[0], victim.alloc_id)
            command = regs.table_command(regs.TABLE_DEACTIVATE, regs.OP_DEACTIVATE, 0, victim.index)
            sync = await self.wait_sync(0, -40)
            self.scoreboard.branch_deactivation(0, victim.index, victim.alloc_id, command)
            await self.ticker.until(sync + offset)
            result, _ = await self.regs.command(regs.TABLE_DEACTIVATE, regs.OP_DEACTIVATE, 0,
                                                victim.index)
            self.scoreboard.check(result == 0, f"deactivation answered {result}")
            self.logger.info(f"offset {offset}: deactivation of index {victim.index} alloc-ID "
                             f"{victim.alloc_id} taken {self.regs.last_command_cycle - sync} "
                             f"cycles after the sync")
            await self.frames(0, 1)
            await check_states(self, 0, [victim.index])

            # Reactivate under a new alloc-ID through the shadow bank and a commit
            fresh = TcontSpec(victim.index, next_alloc_id, victim.onu, assured=victim.entry.assured,
                              maximum=victim.entry.maximum, source=victim.source)
            next_alloc_id -= 1
            specs[specs.index(victim)] = fresh
            await self.provision(0, [fresh])
            await self.regs.commit(1)
            await self.frames(0, 2)
            await check_states(self, 0, [fresh.index])
        await self.check_counters(0)
        self.logger.info(f"{len(offsets)} deactivation offsets match the model")
