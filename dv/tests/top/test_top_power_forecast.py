"""Forecasts to a dozing and a sleeping ONU."""

import pyuvm

from cqenv import CbrSource, CqBaseTest, TcontSpec
from cqenv.power import MODE_DOZE, MODE_SLEEP, WAKES, DozeOnu, PowerBench, PowerSoftware, SleepOnu
from cqmodel import regs

from top.forecastcommon import ForecastBench, forecast_spec, overhead, read_fc_counters
from top.powercommon import ListWatch, placed, power_port, set_probe
from top.topcommon import check_states

PERIOD = 3000
PROBE_SIZE = 32
DOZER = 1
SLEEPER = 2
LEAD = 4


@pyuvm.test()
class PowerForecasts(CqBaseTest):
    """ONU 1 dozes and ONU 2 sleeps (aware 4 frames of 10, 2^ks = 2), each with a probe T-CONT, a
    T-CONT bound to a forecast channel and a T-CONT with a fixed grant in every frame. The wake
    threshold equals the forecast overhead OH. Zero-byte records give the dozing ONU's bound
    T-CONT its share of OH units and nothing else of the ONU but its probes, wake neither ONU and
    give the sleeping ONU nothing but its probes. A record of 2,000 bytes wakes the dozing ONU
    in its frame, so the next list grants it in full, while the sleeping ONU's record waits in
    its backlog. Every list, wake flag, forecast counter, state and WAKES match the model."""

    SEED = 1331
    WATCHDOG_CYCLES = 1_500_000

    async def body(self):
        params = self.params
        port = 0
        oh = overhead(params)
        software = PowerSoftware(self, request_delay=4)
        PowerBench(self, software)
        watch = ListWatch(self, [port])
        specs = []
        bound = {}
        for onu, channel in ((DOZER, 1), (SLEEPER, 2)):
            specs.append(set_probe(TcontSpec(3 * onu, 0x200 + onu, onu, assured=100, maximum=800,
                                             weight=2)))
            bound[onu] = forecast_spec(3 * onu + 1, 0x300 + onu, onu, channel, maximum=4000)
            specs.append(bound[onu])
            specs.append(TcontSpec(3 * onu + 2, 0x400 + onu, onu, fixed_size=16, maximum=100))
        for number, onu in enumerate((0, 3, 4)):
            specs.append(TcontSpec(20 + number, 0x500 + number, onu, assured=300, maximum=3000,
                                   nonassured=1000, weight=8, source=CbrSource(1200)))
        await power_port(self, port, specs, PROBE_SIZE, 2, 1, oh, ploam=(0,))
        software.set_exponents(port, 2, 1)
        population = self.env.deframer.population(port)
        dozer = software.add(DozeOnu(port, DOZER, population, [0x200 + DOZER]))
        sleeper = software.add(SleepOnu(port, SLEEPER, population, [0x200 + SLEEPER], 6, 4))
        bench = ForecastBench(self)
        bench.checking = False
        scheduler = bench.scheduler(port)
        links = {onu: bench.link(port, bound[onu], LEAD, 0) for onu in (DOZER, SLEEPER)}
        self.start_syncs({port: PERIOD}, {})
        await self.frames(port, 4)
        await bench.program(port)
        scheduler.stop()
        software.start([port])
        await software.write_mode(port, DOZER, MODE_DOZE)
        first = await software.write_mode(port, SLEEPER, MODE_SLEEP)
        await self.frames(port, 3)

        # Zero-byte records for four frames, to both channels
        frames = await self.send_records(port, scheduler, links, {DOZER: 0, SLEEPER: 0}, 4)
        await self.frames(port, LEAD + 6)
        for frame in frames:
            self.check_list(watch, port, frame, DOZER, 0x300 + DOZER, oh, 0x400 + DOZER)
            self.check_list(watch, port, frame, SLEEPER, None, 0, 0x400 + SLEEPER)
        self.scoreboard.check(not software.woken, f"zero-byte forecasts woke {software.woken}")
        for onu in (DOZER, SLEEPER):
            async with software.lock:
                await software.between_passes(port)
                mode, wake = await software.read_onu(port, onu)
            self.scoreboard.check(wake == 0, f"ONU {onu} wake flag set by a zero-byte forecast")

        # A record of 2,000 bytes to each channel: the dozing ONU wakes in its frame
        frames = await self.send_records(port, scheduler, links, {DOZER: 2000, SLEEPER: 2000}, 1)
        frame = frames[0]
        units = scheduler.units(2000) + oh
        await self.frames(port, LEAD + 4)
        self.check_list(watch, port, frame, DOZER, 0x300 + DOZER, units, 0x400 + DOZER)
        self.check_list(watch, port, frame, SLEEPER, None, 0, 0x400 + SLEEPER)
        awake = watch.records(port, frame + 1, [0x400 + DOZER])
        self.scoreboard.check(awake, f"list {frame + 1}: the dozing ONU is not granted in full after "
                                     f"its forecast of {units} units")
        self.scoreboard.check(any(entry[:2] == (port, DOZER) for entry in software.woken),
                              "no wake flag seen for the dozing ONU")
        await self.frames(port, 20)
        software.stop()
        await self.frames(port, 1)
        self.logger.info(f"sleeping ONU answered {sleeper.answered}, missed {sleeper.unanswered[:20]}; "
                         f"dozing ONU left {dozer.unanswered} unanswered; first sleep list {first}")
        async with software.lock:
            await read_fc_counters(self, port)
            await check_states(self, port, [3 * DOZER + 1, 3 * SLEEPER + 1, 3 * DOZER, 3 * SLEEPER])
            await self.regs.read_utilization(port, WAKES)
            await self.check_counters(port)
            await self.regs.read(regs.IRQ_STATUS)

    async def send_records(self, port, scheduler, links, nbytes, count):
        """Send one record per frame for `count` frames from LEAD frames ahead, between the
        computations of the port; return the frames."""
        await self.settle(port)
        counter = self.model.ports[port].frame_counter
        frames = []
        for step in range(count):
            frame = counter + LEAD + step
            for onu, link in links.items():
                scheduler.send(link, frame, self.ticker.cycle + 20 + 8 * len(frames), nbytes[onu])
            frames.append(frame)
        return frames

    def check_list(self, watch, port, frame, onu, alloc_id, units, marker):
        records = watch.records(port, frame)
        self.scoreboard.check(records is not None, f"list {frame} not seen")
        population = self.env.deframer.population(port)
        mine = [record for record in records if population.onu_of(record.alloc_id) == onu]
        probes = {0x200 + onu}
        others = [record for record in mine if record.alloc_id not in probes]
        where = f"list {frame}: ONU {onu}"
        if alloc_id is None:
            self.scoreboard.check(not others, f"{where} sleeping, granted {others}")
            return
        granted = sum(placed(self, port, record) for record in others if record.alloc_id == alloc_id)
        self.scoreboard.check(all(record.alloc_id == alloc_id for record in others),
                              f"{where} dozing, granted other T-CONTs: {others}")
        self.scoreboard.check(granted >= units, f"{where} dozing forecast T-CONT granted {granted}, "
                                                f"forecast {units}")
        self.scoreboard.check(not any(record.alloc_id == marker for record in mine),
                              f"{where} dozing, fixed T-CONT granted")
