"""ONUs in cyclic sleep at full population get every due probe while assured T-CONTs spend the
guaranteed record budget."""

import pyuvm

from cqenv import CbrSource, CqBaseTest, TcontSpec
from cqenv.power import MODE_SLEEP, PROBES, PowerBench, PowerSoftware, SleepOnu
from cqmodel import regs

from top.powercommon import ListWatch, SleepWatch, power_port, set_probe

PERIOD = 8000
PROBE_SIZE = 40
WAKE_THRESHOLD = 16
SLEEP_LOG2 = 3
AWARE = 16
ASLEEP = 16
ASSURED = 40


@pyuvm.test()
class CyclicSleepFullPopulation(CqBaseTest):
    """Port 0 of the full-size build: 224 ONUs sleep, each with one probe T-CONT at every eighth
    local index, so probes sit on both halves of the guaranteed start pointer's turn, and 32
    awake ONUs carry 512 assured T-CONTs on the other indices, more records than the guaranteed
    budget of 480. With 2^ks = 8, half of the aware period of 16 frames, 28 probes share each
    probe frame, inside the surplus reserve of 32. Every due probe is granted, every aware period
    holds a probe, and every list and PROBES match the model.

    Design-review case: every due probe granted, every aware period holds a probe."""

    SEED = 1321
    WATCHDOG_CYCLES = 3_000_000

    async def body(self):
        params = self.params
        port = 0
        sleepers = range(params.onus - 224, params.onus)
        awake = range(0, params.onus - 224)
        software = PowerSoftware(self)
        PowerBench(self, software)
        watch = ListWatch(self, [port])
        sleep_watch = SleepWatch(self, watch, software, PROBE_SIZE)
        specs = []
        for number, onu in enumerate(sleepers):
            specs.append(set_probe(TcontSpec(8 * number, 0x1000 + onu, onu, assured=20, maximum=400,
                                             weight=1)))
        assured_indices = [index for index in range(params.tconts) if index % 2 == 1][:512]
        for number, index in enumerate(assured_indices):
            onu = awake[number % len(awake)]
            specs.append(TcontSpec(index, 0x2000 + index, onu, assured=ASSURED, maximum=4 * ASSURED,
                                   weight=4, source=CbrSource(3 * ASSURED)))
        await power_port(self, port, specs, PROBE_SIZE, SLEEP_LOG2, SLEEP_LOG2, WAKE_THRESHOLD)
        software.set_exponents(port, SLEEP_LOG2, SLEEP_LOG2)
        population = self.env.deframer.population(port)
        for onu in sleepers:
            software.add(SleepOnu(port, onu, population, [0x1000 + onu], ASLEEP, AWARE,
                                  phase=self.rng.randrange(ASLEEP + AWARE)))
        self.start_syncs({port: PERIOD}, {})
        await self.frames(port, 3)
        software.start([port])
        for onu in sleepers:
            await software.write_mode(port, onu, MODE_SLEEP)
        await self.frames(port, 2 * (ASLEEP + AWARE) + 4)
        software.stop()
        await self.frames(port, 1)
        due, granted, periods = sleep_watch.finish()
        self.logger.info(f"{due} probes due, {granted} granted, {periods} aware periods checked")
        self.scoreboard.check(periods >= len(sleepers), f"only {periods} aware periods checked")
        refused = self.model.ports[port].last_computation
        self.logger.info(f"last computation: {getattr(refused, 'refused', '?')} refused")
        async with software.lock:
            await self.settle(port)
            await self.regs.read_utilization(port, PROBES)
            await self.check_counters(port)
            await self.regs.read(regs.IRQ_STATUS)
