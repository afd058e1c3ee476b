"""Statistics table and per-port utilization after traffic with errors."""

import pyuvm

from cqenv import CbrSource, CqBaseTest, TcontSpec
from cqmodel import regs
from cqmodel.stats import TABLE_STATS, UTILIZATION_BASE, UTILIZATION_STRIDE

from top.reportcommon import MASK32
from top.topcommon import check_states, random_population

PERIOD = 4000
OP_READ_CLEAR = 1


class StatsBase(CqBaseTest):
    WATCHDOG_CYCLES = 300000
    CYCLE_LOG2 = 1

    async def read_stats(self, port, index, operation=0):
        """Run a table 6 command and compare the entry in every data word with the model."""
        result, _ = await self.regs.command(TABLE_STATS, operation, port, index)
        self.scoreboard.check(result == 0, f"statistics command answered {result}")
        words = [await self.regs.read(address) for address in regs.TBL_DATA]
        value = sum(word << (32 * number) for number, word in enumerate(words))
        mask = (1 << 48) - 1
        return value & mask, (value >> 64) & mask, (value >> 128) & mask

    async def read_utilization(self, port):
        base = UTILIZATION_BASE + UTILIZATION_STRIDE * port
        return await self.regs.read(base), await self.regs.read(base + 4)


@pyuvm.test()
class StatsAfterErrors(StatsBase):
    """Two ports with two-frame DBA cycles, ONU traffic, lost bursts cutting off later
    allocations, header errors and unmapped allocations. Every T-CONT's counters, read and read
    and clear, and each port's USED_UNITS and IDLE_UNITS match the model; the counters of
    allocations marked invalid still hold their units."""

    SEED = 171

    async def body(self):
        params = self.params
        ports = list(range(min(2, params.num_ports)))
        populations = {}
        for port in ports:
            specs = random_population(self.rng, params, min(24, params.tconts - 8), onus=6, load=0.5,
                                      first_alloc_id=0x100 + 0x800 * port)
            base = len(specs)
            for number in range(4):
                specs.append(TcontSpec(base + number, 0x40 + 0x800 * port + number, 7,
                                       assured=300 + 50 * number, maximum=2000, source=CbrSource(500)))
            await self.configure_port(port, cycle_log2=self.CYCLE_LOG2, gaps=(20, 40, 60, 80))
            await self.provision(port, specs, onu_profiles={onu: onu % 4 for onu in range(8)})
            await self.regs.commit(1 << port)
            await self.enable(port, self.CYCLE_LOG2)
            populations[port] = specs
        self.start_syncs({port: PERIOD for port in ports}, {port: 1500 * port for port in ports})
        await self.frames_all(ports, 3)

        # Errors over two DBA cycles
        for port in ports:
            frame = self.model.ports[port].frame_counter
            specs = populations[port]
            self.env.deframer.lose_burst(port, frame, 7, allocation=1, before=1)
            self.env.deframer.header_error(port, frame + 1, specs[0].alloc_id)
            self.env.deframer.header_error(port, frame + 2, specs[5].alloc_id)
            self.env.deframer.unmapped_allocation(port, frame + 1, 0xF0 + port, 300)
        await self.frames_all(ports, 6)
        for port in ports:
            counters = self.model.ports[port].counters
            self.scoreboard.check(counters["LOST_BURSTS"] >= 3 and counters["HEADER_ERRORS"] >= 2,
                                  f"stimulus missed on port {port}: {counters['LOST_BURSTS']} lost, "
                                  f"{counters['HEADER_ERRORS']} header errors")

        # Every entry between passes, half of them read and cleared
        for port in ports:
            await self.settle(port)
            used, idle = await self.read_utilization(port)
            self.logger.info(f"port {port} utilization of its last DBA cycle: {used} used, {idle} idle")
            totals = [0, 0, 0]
            for index in range(params.tconts):
                upcoming = self.env.sync.upcoming(port)
                if upcoming - self.ticker.cycle < 400:
                    await self.ticker.until(upcoming + 1)
                    await self.settle(port)
                operation = OP_READ_CLEAR if index % 2 else 0
                entry = await self.read_stats(port, index, operation)
                totals = [total + field for total, field in zip(totals, entry)]
            self.logger.info(f"port {port} counters summed: {totals[0]} granted, {totals[1]} used, "
                             f"{totals[2]} idle units")
            self.scoreboard.check(totals[0] > 0 and totals[1] > 0, f"stimulus: port {port} counted nothing")

        # The cleared half counts again from zero
        await self.frames_all(ports, 2 << self.CYCLE_LOG2)
        for port in ports:
            await self.settle(port)
            for index in range(0, len(populations[port]) + 2):
                await self.read_stats(port, index)
            await self.read_utilization(port)
            await check_states(self, port, range(0, len(populations[port]), 5))
            await self.check_counters(port)
        self.logger.info("statistics and utilization match the model")


@pyuvm.test()
class StatsOneFrameCycle(StatsBase):
    """One-frame DBA cycles: each pass adds the previous frame's grant and observations."""

    SEED = 172
    CYCLE_LOG2 = 0

    async def body(self):
        params = self.params
        specs = random_population(self.rng, params, min(16, params.tconts), onus=4, load=0.4)
        await self.configure_port(0, cycle_log2=0)
        await self.provision(0, specs)
        await self.regs.commit(1)
        await self.enable(0, 0)
        self.start_syncs({0: PERIOD}, {})
        await self.frames(0, 2)
        for _ in range(3):
            await self.frames(0, 1)
            await self.settle(0)
            await self.read_utilization(0)
            for index in range(len(specs)):
                await self.read_stats(0, index)
        await self.check_counters(0)
        self.logger.info("per-frame statistics match the model")


@pyuvm.test()
class StatsReadRacesPass(StatsBase):
    """Reads and reads and clears of table 6 written at offsets into the estimate pass that adds
    to the same entry: each returns the entry with all of the pass's units or none, and after a
    read and clear that returned none they are in the cleared entry."""

    SEED = 173
    CYCLE_LOG2 = 0
    OFFSETS = (0, 2, 5, 9, 14, 20, 30, 45, 60, 90, 130, 200)

    async def body(self):
        params = self.params
        count = min(48, params.tconts)
        specs = [TcontSpec(index, 0x300 + index, index % 4, assured=100 + 10 * index, maximum=700,
                           source=CbrSource(100 + 5 * index)) for index in range(count)]
        await self.configure_port(0, cycle_log2=0)
        await self.provision(0, specs)
        await self.regs.commit(1)
        await self.enable(0, 0)
        self.start_syncs({0: PERIOD}, {})
        await self.frames(0, 3)
        for number, offset in enumerate(self.OFFSETS):
            # Sweep from entries the pass has passed to ones it has yet to reach
            index = min(max(offset - 6, 0) + 3 * number, count - 1)
            operation = OP_READ_CLEAR if number % 2 == 0 else 0
            command = regs.table_command(TABLE_STATS, operation, 0, index)
            sync = await self.wait_sync(0, -40)
            self.scoreboard.branch_table_command(0, command)
            await self.ticker.until(sync + offset - 2)
            await self.regs.write(regs.TBL_CMD, command)
            while (await self.regs.read(regs.TBL_STATUS, check=False)) & 1:
                pass
            words = [await self.regs.read(address, check=False) for address in regs.TBL_DATA]

            def agrees(model):
                return all((word ^ model.tbl_data[number]) & model.tbl_data_mask[number] & MASK32 == 0
                           for number, word in enumerate(words))

            later = agrees(self.scoreboard.models[0])
            self.scoreboard.keep_models(agrees, f"statistics entry {index} written {offset} cycles "
                                                f"after the sync")
            self.logger.info(f"offset {offset}: {'read and clear' if operation else 'read'} of entry "
                             f"{index} taken {'after' if later else 'ahead of'} the pass")
            await self.settle(0)
            await self.read_stats(0, index)
            await self.frames(0, 1)
        await self.check_counters(0)
        self.logger.info("statistics commands racing the pass match an allowed outcome")
