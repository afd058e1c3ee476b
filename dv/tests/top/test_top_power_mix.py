"""ONU doze and cyclic sleep with backlogged traffic on two ports."""

import pyuvm

from cqenv import CbrSource, CqBaseTest, OnOffSource, TcontSpec
from cqmodel import regs

from top.powerwatch import DbruOnus, PowerWatch, write_mode

PERIOD = 4000
REPORT_OFFSET = 2200
MODE_OFFSET = 1600
GAPS = (40, 64, 100, 128)
TCONTS_PER_ONU = 3
WAKE_THRESHOLD = 40
UTILIZATION_TARGET = 0.95
IRQ_ONU_WAKE = 1 << 9

# Frames run, the frame after which shares count, and the frame at which port 0 moves from DBA
# cycles of 1 frame to 2
FRAMES = 96
WARMUP = 24
CYCLE_CHANGE = 48

# (Pz, kd, ks) of each quarter of the run
POWER_PHASES = ((64, 1, 3), (200, 0, 2), (16, 2, 1), (120, 3, 3))


def mix_population(rng, params, first_alloc_id):
    """Per ONU a status-reporting probe T-CONT on its management channel, light traffic on a
    quarter of them, and two backlogged status-reporting data T-CONTs with assured or fixed
    figures and maxima that each fill half a frame."""
    specs = []
    alloc_ids = rng.sample(range(first_alloc_id, first_alloc_id + 0x800), params.onus * TCONTS_PER_ONU)
    for onu in range(params.onus):
        index = onu * TCONTS_PER_ONU
        source = OnOffSource(60, 6, 20) if rng.random() < 0.25 else CbrSource(0)
        probe = TcontSpec(index, alloc_ids[index], onu, assured=0, maximum=400, weight=1,
                          reporting=1, source=source)
        probe.entry.probe = 1
        specs.append(probe)
        for number in (1, 2):
            fixed = 400 if number == 1 and onu % 3 == 0 else 0
            specs.append(TcontSpec(index + number, alloc_ids[index + number], onu,
                                   fixed_size=fixed, interval=1 + onu % 4 if fixed else 1,
                                   assured=rng.randint(100, 500), maximum=params.frame // 2,
                                   nonassured=rng.randint(0, 2000), weight=rng.randint(1, 255),
                                   reporting=1, source=CbrSource(params.frame)))
    return specs


@pyuvm.test()
class PowerMix(CqBaseTest):
    """A third of the ONUs doze and a third sleep, entering and leaving at random frames, with
    probe sizes and both exponents varied every quarter. Port 0 runs DBA cycles of 1 frame, then
    2; port 1 runs cycles of 8. No grant reaches an ONU in low power but its probes, every due
    probe is granted, the awake ONUs get at least 95% of the capacity that gaps, probes and quiet
    windows leave, every guarantee of an awake computation is met (averaging window), and every
    list matches the model."""

    SEED = 1301
    WATCHDOG_CYCLES = (FRAMES + 40) * PERIOD

    async def body(self):
        params = self.params
        ports = (0, 1)
        cycles = {0: 0, 1: 3}
        specs = {port: mix_population(self.rng, params, 0x200 + 0x1000 * port) for port in ports}
        self.watches = {}
        for port in ports:
            await self.configure_port(port, cycle_log2=cycles[port], gaps=GAPS)
            await self.regs.write_port(port, regs.POLL, 15 << 24)
            await self.regs.write_wake(port, WAKE_THRESHOLD)
            await self.provision(port, specs[port],
                                 onu_profiles={onu: onu % 4 for onu in range(params.onus)})
            self.watches[port] = PowerWatch(self, port, specs[port])
            self.scoreboard.list_hooks.append(self.watches[port].on_list)
            self.scoreboard.list_hooks.append(DbruOnus(self, port, REPORT_OFFSET).on_list)
        await self.regs.commit(0b11)
        self.scoreboard.check(not self.model.commit_refused & 3,
                              f"stimulus: commit refused {self.model.commit_refused:#x}")
        await self.regs.write(regs.IRQ_ENABLE, IRQ_ONU_WAKE)

        # A third of the ONUs doze and a third sleep from the start
        self.modes = {port: {} for port in ports}
        for port in ports:
            await self.set_power(port, 0)
            for onu in range(params.onus):
                await self.change(port, onu, (regs.MODE_DOZE, regs.MODE_SLEEP,
                                              regs.MODE_AWAKE)[onu % 3])
            await self.enable(port, cycles[port])
        self.start_syncs({0: PERIOD, 1: PERIOD}, {1: PERIOD // 2})
        await self.frames_all(ports, 2)

        # One mode write per port and frame on average, a quarter of them to awake
        start = self.model.ports[0].frame_counter
        while self.model.ports[0].frame_counter < start + FRAMES:
            run = self.model.ports[0].frame_counter - start
            for port in ports:
                await self.wait_sync(port, MODE_OFFSET)
                if run % (FRAMES // len(POWER_PHASES)) == 0 and run:
                    await self.set_power(port, run * len(POWER_PHASES) // FRAMES)
                if port == 0 and run == CYCLE_CHANGE:
                    await self.enable(0, 1)
                    self.logger.info("port 0 runs DBA cycles of 2 frames")
                if self.rng.random() < 0.9:
                    await self.change(port, self.rng.randrange(params.onus), self.rng.choice(
                        (regs.MODE_DOZE, regs.MODE_SLEEP, regs.MODE_DOZE, regs.MODE_SLEEP,
                         regs.MODE_AWAKE, regs.MODE_AWAKE, regs.MODE_AWAKE)))
                if run % 16 == 8:
                    await self.settle(port)
                    await self.regs.read_wakes(port)
                    await self.regs.read_probes(port)
                    await self.check_irq()
        await self.frames_all(ports, 3)

        # The ONUs woken by their probes' data, the counters and the flags
        for port in ports:
            await self.settle(port)
            await self.regs.read_wakes(port)
            await self.regs.read_probes(port)
            for onu in range(params.onus):
                await self.regs.onu_mode_read(port, onu)
            await self.check_counters(port)
        await self.check_irq()
        self.report(ports)

    async def set_power(self, port, phase):
        probe_size, doze_log2, sleep_log2 = POWER_PHASES[phase]
        await self.regs.write_power(port, probe_size, doze_log2, sleep_log2)
        self.logger.info(f"port {port}: Pz {probe_size}, kd {doze_log2}, ks {sleep_log2}")

    async def change(self, port, onu, mode):
        """Write a mode, keeping at least four ONUs of the port awake."""
        modes = self.modes[port]
        awake = [number for number in range(self.params.onus)
                 if modes.get(number, regs.MODE_AWAKE) == regs.MODE_AWAKE and number != onu]
        if mode != regs.MODE_AWAKE and len(awake) < 4:
            mode = regs.MODE_AWAKE
        await write_mode(self, port, onu, mode)
        modes[onu] = mode

    def report(self, ports):
        for port in ports:
            watch = self.watches[port]
            steady, lowest, low = watch.utilization(WARMUP, UTILIZATION_TARGET)
            mean = sum(share for *_, share in steady) / max(len(steady), 1)
            wakes = self.model.ports[port].power.counters["WAKES"]
            self.logger.info(f"port {port}: {len(steady)} lists after frame {WARMUP}, awake share "
                             f"lowest {100 * (lowest or 0):.1f}%, mean {100 * mean:.1f}%; "
                             f"{watch.probes_seen} of {watch.probes_due} due probes granted in "
                             f"{watch.lowpower_lists} lists with ONUs in low power; {wakes} wakes")
            self.scoreboard.check(not watch.problems, "; ".join(watch.problems[:4]))
            self.scoreboard.check(steady and not low,
                                  f"port {port}: lists below {100 * UTILIZATION_TARGET:.0f}% of "
                                  f"the capacity left to the awake ONUs: {low[:8]}")
            self.scoreboard.check(watch.probes_due > 20 and watch.lowpower_lists > 40,
                                  f"stimulus: port {port} had {watch.probes_due} due probes in "
                                  f"{watch.lowpower_lists} lists with ONUs in low power")
            self.scoreboard.check(wakes > 0, f"stimulus: no ONU of port {port} woke")
