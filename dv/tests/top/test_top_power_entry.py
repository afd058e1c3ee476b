"""ONUs that enter doze and sleep right after their traffic and a report."""

import pyuvm

from cqenv import CbrSource, CqBaseTest, TcontSpec
from cqmodel import regs

from top.powerwatch import DbruOnus, PowerWatch, seen_flags, write_mode

PERIOD = 4000
REPORT_OFFSET = 2200
ENTRY_OFFSET = 2600
PROBE_SIZE = 48
SLEEP_LOG2 = 2
IRQ_ONU_WAKE = 1 << 9

# ONUs of each port: two enter low power with empty queues after their last data and report,
# one dozes with a probe T-CONT that always has data, and the others stay awake
DOZING = 1
SLEEPING = 2
LOADED = 3
AWAKE_ONUS = (0, 4, 5, 6)

# Frames of traffic before the entry, frames with the threshold at Pz, then frames with it lower
WARM = 6
HELD = 24
LOWERED = 12


def entry_population(first_alloc_id):
    """Per ONU a probe T-CONT and a data T-CONT. The probe T-CONTs of the entering ONUs report
    their queue; the loaded ONU's probe T-CONT does not and is offered 30 units per frame."""
    specs = []
    for number, onu in enumerate((DOZING, SLEEPING, LOADED) + AWAKE_ONUS):
        index = 2 * number
        probe = TcontSpec(index, first_alloc_id + index, onu, assured=100, maximum=600, weight=4,
                          reporting=int(onu != LOADED), source=CbrSource(30 if onu == LOADED else 80))
        probe.entry.probe = 1
        data = TcontSpec(index + 1, first_alloc_id + index + 1, onu, fixed_size=300,
                         interval=2, assured=400, maximum=6000, weight=8, reporting=1,
                         source=CbrSource(3000))
        specs += [probe, data]
    return specs


class EntryBase(CqBaseTest):
    """Traffic and reports on every ONU; after a list and its reports, two ONUs with emptied
    queues enter doze and sleep, and an ONU whose probe T-CONT keeps data dozes. The awake data
    and the report sent before the entry wake nothing, the probes follow at their frames, and a
    probe whose data is at the wake threshold (WAKE = Pz) never wakes its ONU. With the
    threshold lowered below the probe's data the loaded ONU wakes. The doze exponent gives the
    loaded ONU one probe per closed observation entry."""

    CYCLE_LOG2 = 0
    DOZE_LOG2 = 1
    WATCHDOG_CYCLES = (WARM + HELD + LOWERED + 40) * PERIOD

    async def body(self):
        port = 0
        length = 1 << self.CYCLE_LOG2
        specs = entry_population(0x300)
        self.specs = {spec.alloc_id: spec for spec in specs}
        await self.configure_port(port, cycle_log2=self.CYCLE_LOG2, gaps=(32, 48, 64, 64))
        await self.regs.write_port(port, regs.POLL, 15 << 24)
        await self.regs.write_power(port, PROBE_SIZE, self.DOZE_LOG2, SLEEP_LOG2)
        await self.regs.write_wake(port, PROBE_SIZE)
        await self.provision(port, specs)
        await self.regs.commit(1)
        await self.regs.write(regs.IRQ_ENABLE, IRQ_ONU_WAKE)
        await self.enable(port, self.CYCLE_LOG2)
        watch = PowerWatch(self, port, specs)
        self.scoreboard.list_hooks.append(watch.on_list)
        self.scoreboard.list_hooks.append(DbruOnus(self, port, REPORT_OFFSET).on_list)
        self.data = {}
        self.env.deframer.listeners.append(self.on_burst)
        self.start_syncs({port: PERIOD}, {})
        await self.frames(port, WARM)

        # The entry, in the frame of the last awake list's data and after its reports
        population = self.env.deframer.population(port)
        await self.wait_sync(port, ENTRY_OFFSET)
        last = (self.model.ports[port].frame_counter - 1) & 0xFFFF
        sent = {alloc_id: units for alloc_id, units in self.data.get(last, {}).items()
                if self.specs[alloc_id].onu in (DOZING, SLEEPING)}
        self.scoreboard.check(len(sent) == 4 and min(sent.values()) > PROBE_SIZE,
                              f"stimulus: the entering ONUs sent {sent} in answer to list {last}")
        for alloc_id, traffic in population.tconts.items():
            if traffic.onu in (DOZING, SLEEPING):
                traffic.source.rate = 0
                traffic.sdus.sdus.clear()
                traffic.sdus.units = 0
        for onu, mode in ((DOZING, regs.MODE_DOZE), (SLEEPING, regs.MODE_SLEEP),
                          (LOADED, regs.MODE_DOZE)):
            await write_mode(self, port, onu, mode)
        entry = (self.model.ports[port].frame_counter + 1) & 0xFFFF
        self.logger.info(f"entry after the data sent in answer to list {last} and its reports; "
                         f"list {entry} is the first computed in low power")

        # No wake before the first probe, then probes at their frames and still no wake
        first_probe = {onu: next(frame for frame in range(entry, entry + 8)
                                 if (frame + onu) % (1 << exponent) == 0)
                       for onu, exponent in ((DOZING, self.DOZE_LOG2), (SLEEPING, SLEEP_LOG2),
                                             (LOADED, self.DOZE_LOG2))}
        # The design's WAKES and flags after each computation, logged before they are compared
        for _ in range(max(first_probe.values()) - entry + 1):
            await self.frames(port, 1)
            await self.settle(port)
            await seen_flags(self, port, (DOZING, SLEEPING, LOADED))
        wakes = await self.regs.read_wakes(port)
        self.scoreboard.check(wakes == 0, f"{wakes} wakes before the first probes")
        await self.frames(port, HELD)
        await self.settle(port)
        wakes = await self.regs.read_wakes(port)
        await self.check_irq()
        for onu in (DOZING, SLEEPING, LOADED):
            mode, flag = await self.regs.onu_mode_read(port, onu)
            self.scoreboard.check(not flag, f"ONU {onu} woken")
        self.scoreboard.check(wakes == 0, f"{wakes} wakes with every probe at or below the "
                                          f"threshold")
        loaded = self.probe_alloc_id(LOADED)
        carried = sorted({units.get(loaded, 0) for frame, units in self.data.items()
                          if frame >= entry and units.get(loaded)})
        self.logger.info(f"loaded probe data units per probe allocation {carried}, threshold "
                         f"{PROBE_SIZE}")
        self.scoreboard.check(carried and max(carried) <= PROBE_SIZE
                              and max(carried) >= PROBE_SIZE - 2 * self.params.header,
                              f"stimulus: the loaded probe carried {carried}, not data up to the "
                              f"threshold of {PROBE_SIZE}")
        self.scoreboard.check(watch.probes_due >= HELD // 2 and not watch.problems,
                              f"{watch.probes_due} due probes: " + "; ".join(watch.problems[:4]))

        # A threshold below the probe's data wakes the loaded ONU within the wake bound
        await self.regs.write_wake(port, PROBE_SIZE - 2 * self.params.header - 4)
        lowered = self.model.ports[port].frame_counter
        await self.frames(port, LOWERED)
        await self.settle(port)
        await self.regs.read_wakes(port)
        await self.check_irq()
        for onu in (DOZING, SLEEPING, LOADED):
            await self.regs.onu_mode_read(port, onu)
        woken = self.model.onu_mode(port, LOADED)[1]
        self.scoreboard.check(woken and self.model.ports[port].power.counters["WAKES"] == 1,
                              f"stimulus: the loaded ONU did not wake after WAKE was lowered at "
                              f"frame {lowered}")
        await self.check_counters(port)
        await self.regs.read_probes(port)
        self.logger.info(f"{watch.probes_seen} probes granted of {watch.probes_due} due, DBA "
                         f"cycle {length} frames")

    def probe_alloc_id(self, onu):
        return next(alloc_id for alloc_id, spec in self.specs.items()
                    if spec.onu == onu and spec.entry.probe)

    def on_burst(self, port, frame, descriptors):
        """Data units, headers included, that each T-CONT sent in answer to list `frame`."""
        data = self.data.setdefault(frame, {})
        for descriptor in descriptors:
            if not descriptor.get("idle") and not descriptor.get("lost"):
                alloc_id = descriptor["alloc_id"]
                data[alloc_id] = data.get(alloc_id, 0) + descriptor.get("length", 0)


@pyuvm.test()
class EntryCycleOne(EntryBase):
    """Entry with DBA cycles of 1 frame."""

    SEED = 1311
    CYCLE_LOG2 = 0


@pyuvm.test()
class EntryCycleFour(EntryBase):
    """Entry with DBA cycles of 4 frames."""

    SEED = 1312
    CYCLE_LOG2 = 2
    DOZE_LOG2 = 2
