"""ONUs in cyclic sleep get a probe in every aware period."""

import pyuvm

from cqenv import CbrSource, CqBaseTest, TcontSpec
from cqenv.power import MODE_SLEEP, PROBES, WAKES, PowerBench, PowerSoftware, SleepOnu
from cqmodel import regs

from top.powercommon import ListWatch, SleepWatch, power_port, set_probe

PERIOD = 3000
PROBE_SIZE = 40
WAKE_THRESHOLD = 16
SLEEP_LOG2 = 2
AWARE = 8
ASLEEP = 12
SLEEPERS = range(1, 13)
EARLY = (11, 12)


@pyuvm.test()
class CyclicSleep(CqBaseTest):
    """Twelve ONUs of each port sleep for 12 frames and are aware for 8, each from its own phase,
    with 2^ks = 4, half the aware period. Each has a probe T-CONT (a reporting one on every third
    ONU) and an assured T-CONT. Every probe frame of a sleeping ONU grants its probe and nothing
    else, every aware period holds a probe, and the ONU answers it. Two ONUs per port find
    traffic while asleep, wake early, and send their data and wake request in the next probe.
    Every list, wake flag, PROBES and WAKES match the model."""

    SEED = 1311
    WATCHDOG_CYCLES = 1_500_000

    async def body(self):
        ports = (0, 1)
        software = PowerSoftware(self, request_delay=6)
        PowerBench(self, software)
        watch = ListWatch(self, ports)
        sleep_watch = SleepWatch(self, watch, software, PROBE_SIZE)
        for port in ports:
            specs = []
            for onu in SLEEPERS:
                specs.append(set_probe(TcontSpec(2 * onu, 0x200 + onu, onu, assured=100, maximum=800,
                                                 weight=2, reporting=int(onu % 3 == 0))))
                specs.append(TcontSpec(2 * onu + 1, 0x300 + onu, onu, assured=150, maximum=900,
                                       weight=2))
            for number, onu in enumerate((0, 13, 14, 15)):
                specs.append(TcontSpec(40 + number, 0x400 + number, onu, assured=400, maximum=4000,
                                       nonassured=2000, weight=8, source=CbrSource(1500)))
            await power_port(self, port, specs, PROBE_SIZE, 3, SLEEP_LOG2, WAKE_THRESHOLD,
                             cycle_log2=port, ploam=(0,))
            software.set_exponents(port, 3, SLEEP_LOG2)
            population = self.env.deframer.population(port)
            for onu in SLEEPERS:
                software.add(SleepOnu(port, onu, population, [0x200 + onu], ASLEEP, AWARE,
                                      phase=self.rng.randrange(ASLEEP + AWARE), early=onu in EARLY))
        self.start_syncs({port: PERIOD for port in ports}, {1: PERIOD // 2})
        await self.frames_all(ports, 4)
        software.start(ports)
        for port in ports:
            for onu in SLEEPERS:
                await software.write_mode(port, onu, MODE_SLEEP)
        await self.frames_all(ports, 30)

        # Traffic for two sleepers of each port while they are asleep
        for port in ports:
            for onu in EARLY:
                self.env.deframer.population(port).tconts[0x300 + onu].sdus.arrive(600)
        await self.frames_all(ports, 40)
        software.stop()
        await self.frames_all(ports, 2)
        due, granted, periods = sleep_watch.finish()
        self.logger.info(f"{due} probes due, {granted} granted, {periods} aware periods checked")
        self.scoreboard.check(periods >= 2 * len(SLEEPERS) * 2, f"only {periods} aware periods checked")
        for port in ports:
            woken = [model.onu for (model_port, _), model in software.onus.items()
                     if model_port == port and model.mode != MODE_SLEEP]
            self.logger.info(f"port {port}: ONUs out of sleep {woken}")
            self.scoreboard.check(set(EARLY) <= set(woken), f"port {port}: early ONUs not woken")
        async with software.lock:
            for port in ports:
                await self.settle(port)
                await self.regs.read_utilization(port, PROBES)
                await self.regs.read_utilization(port, WAKES)
                await self.check_counters(port)
            await self.regs.read(regs.IRQ_STATUS)
