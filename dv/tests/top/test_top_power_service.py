"""Mode writes that meet computations, wakes, commits, deactivations and reset."""

import cocotb
import pyuvm

from cqenv import CbrSource, CqBaseTest, TcontSpec
from cqmodel import regs

from top.powerwatch import seen_flags, write_mode

PERIOD = 4000
MODE_OFFSET = 2000
WAKE_THRESHOLD = 20
IRQ_ONU_WAKE = 1 << 9
START_ORDERS = ({"start": "old"}, {"start": "new"})
WAKE_ORDERS = tuple({"start": start, "wake": wake} for start in ("old", "new")
                    for wake in ("before", "same", "after"))


def service_population():
    """ONU 0: two probe T-CONTs with data on the first, and a fixed T-CONT; ONU 1: a probe
    T-CONT and a fixed T-CONT with no data; ONUs 2 to 5 awake with backlogged T-CONTs."""
    specs = []

    def add(onu, probe=0, fixed=0, assured=0, maximum=0, weight=0, rate=0):
        index = len(specs)
        spec = TcontSpec(index, 0x500 + index, onu, fixed_size=fixed, assured=assured,
                         maximum=maximum, weight=weight, source=CbrSource(rate))
        spec.entry.probe = probe
        specs.append(spec)
        return spec

    add(0, probe=1, assured=50, maximum=300, weight=2, rate=40)
    add(0, probe=1, maximum=100, weight=1)
    add(0, fixed=800)
    add(1, probe=1, maximum=100, weight=1)
    add(1, fixed=600)
    for onu in range(2, 6):
        add(onu, assured=500, maximum=9000, weight=10, rate=12000)
    return specs


class ServiceBase(CqBaseTest):
    """Port 0 with DBA cycles of one frame, probes in every frame (kd = ks = 0) of 32 units."""

    WATCHDOG_CYCLES = 600000

    async def start(self):
        port = 0
        self.specs = service_population()
        await self.configure_port(port, gaps=(16, 16, 16, 16))
        await self.regs.write_power(port, 32, 0, 0)
        await self.regs.write_wake(port, WAKE_THRESHOLD)
        await self.provision(port, self.specs)
        await self.regs.commit(1)
        await self.regs.write(regs.IRQ_ENABLE, IRQ_ONU_WAKE)
        await self.enable(port)
        self.start_syncs({port: PERIOD}, {})
        await self.frames(port, 3)

    def mode_command(self, onu):
        return regs.table_command(regs.TABLE_ONU, regs.OP_MODE, 0, onu)

    async def timed_mode_write(self, onu, mode, cycle, orders):
        """Issue the TBL_CMD write of a mode write so that its handshake comes at `cycle` or
        as close after it as the bus allows, following every outcome in `orders`."""
        await self.regs.write(regs.TBL_DATA[0], mode << 8)
        if orders:
            self.scoreboard.branch_mode_write(self.mode_command(onu), orders)
        else:
            # The design takes the modes a few clock cycles after the sync, so a write just after
            # it may still reach the computation: follow a twin that runs it ahead of the pass
            self.scoreboard.branch_table_command(0, self.mode_command(onu))
        await self.ticker.until(cycle - 2)
        _, taken = await self.regs.write(regs.TBL_CMD, self.mode_command(onu))
        while (await self.regs.read(regs.TBL_STATUS, check=False)) & 1:
            pass
        return taken

    def forget(self, port):
        """Follow once the branches that differ only in the order of a write that met nothing."""
        for model in self.scoreboard.models:
            model.forget_mode_writes(port, self.ticker.cycle)
        self.scoreboard.keep_models(lambda model: True, "the mode writes settled")

    async def decide(self, port, onu):
        """Keep the model branches that agree with WAKES, the wake flag and IRQ_STATUS."""
        await self.settle(port)
        wakes = await self.regs.read_wakes(port, check=False)
        self.scoreboard.keep_models(
            lambda model: model.ports[port].power.counters["WAKES"] == wakes, f"WAKES {wakes}")
        _, flags = await seen_flags(self, port, (onu,))
        flag = flags[onu][1]
        self.scoreboard.keep_models(lambda model: model.onu_mode(port, onu)[1] == flag,
                                    f"wake flag {flag}")
        status = await self.regs.read(regs.IRQ_STATUS, check=False)
        self.scoreboard.keep_models(
            lambda model: bool(model.irq_status & IRQ_ONU_WAKE) == bool(status & IRQ_ONU_WAKE),
            f"IRQ_STATUS {status:#x}")
        await self.regs.read_wakes(port)
        await self.regs.onu_mode_read(port, onu)
        await self.check_irq()
        self.forget(port)
        return wakes, flag


@pyuvm.test()
class ModeWriteAtComputationStart(ServiceBase):
    """A mode write whose TBL_CMD handshake comes from 140 clock cycles before to 16 after a
    sync: the computation takes the old or the new mode, the same for every T-CONT of the ONU
    (ONU 1 alternates between awake and sleep; its probe and fixed T-CONTs are granted as one).
    A write from the sync on is followed both ways, as the design's computation starts a few
    clock cycles after its sync."""

    SEED = 1331

    async def body(self):
        port = 0
        await self.start()
        outcomes = {}
        granted = {}
        probe, fixed = self.specs[3].alloc_id, self.specs[4].alloc_id

        def collect(list_port, frame_list, start, end):
            if list_port == port and not frame_list.missed:
                granted[frame_list.frame] = {record.alloc_id for record in frame_list.records}

        self.scoreboard.list_hooks.append(collect)
        mode = regs.MODE_SLEEP
        for lead in list(range(140, 8, -12)) + list(range(8, -17, -1)):
            sync = self.env.sync.upcoming(port)
            if sync - self.ticker.cycle < lead + 400:
                await self.wait_sync(port, 200)
                sync = self.env.sync.upcoming(port)
            frame = (self.model.ports[port].frame_counter + 1) & 0xFFFF
            taken = await self.timed_mode_write(1, mode, sync - lead,
                                                START_ORDERS if lead >= 0 else None)
            await self.frames(port, 2)
            await self.settle(port)

            # The list of the sync shows which mode its computation took, for both T-CONTs
            self.forget(port)
            seen = granted.get(frame, set()) & {probe, fixed}
            sleeping = seen == {probe}
            self.scoreboard.check(seen in ({probe}, {fixed}),
                                  f"list {frame}: ONU 1 granted {seen}, not as one ONU")
            outcome = "new" if sleeping == (mode == regs.MODE_SLEEP) else "old"
            self.logger.info(f"mode write {lead} clock cycles before the sync of list {frame}, "
                             f"taken at {taken - sync}: {outcome} mode, "
                             f"{len(self.scoreboard.models)} model branches")
            outcomes.setdefault(outcome, []).append(taken - sync)
            mode = regs.MODE_AWAKE if mode == regs.MODE_SLEEP else regs.MODE_SLEEP
        self.logger.info(f"outcomes by TBL_CMD handshake cycle from the sync: {outcomes}")
        self.scoreboard.check("old" in outcomes and "new" in outcomes,
                              f"stimulus: the writes did not meet a computation start both ways: "
                              f"{outcomes}")
        await self.check_counters(port)


@pyuvm.test()
class ModeWriteMeetsWake(ServiceBase):
    """ONU 0 dozes and its probe carries data above the wake threshold, so every computation from
    the third in doze wakes it. Mode writes of ONU 0 are swept across the pass that wakes it, one
    per trial: one clock cycle apart from 12 clock cycles before the interrupt of the wake to 2
    after it, and 8 apart further out. The write decides in its own clock cycle, and every outcome
    (write first: flag set and counted; same cycle: flag clear, not counted; wake first: flag
    clear, counted) is followed by the model and kept by WAKES, the flag and IRQ_STATUS. The
    sweep must meet each outcome, the same clock cycle included."""

    SEED = 1332
    WATCHDOG_CYCLES = 1200000
    FINE = range(-2, 13)
    COARSE = (-10, 20, 28, 44, 60, 76, 92, 108, 124, 140)

    async def body(self):
        port = 0
        await self.start()

        # Find the clock cycle of the wake from the interrupt line
        await self.enter(port)
        sync = self.env.sync.upcoming(port)
        await self.ticker.until(sync)
        while not int(self.dut.o_irq.value) and self.ticker.cycle < sync + 1500:
            await self.ticker.wait(1)
        self.scoreboard.check(int(self.dut.o_irq.value) == 1,
                              "stimulus: the probe data did not wake ONU 0")
        offset = self.ticker.cycle - sync
        self.logger.info(f"o_irq set {offset} clock cycles after the sync")
        await self.decide(port, 0)

        # Sweep the mode writes across the wake, allowing for the command's own latency
        outcomes = {}
        for lead in sorted(set(self.FINE) | set(self.COARSE)):
            await self.enter(port)
            sync = self.env.sync.upcoming(port)
            before = self.model.ports[port].power.counters["WAKES"]
            taken = await self.timed_mode_write(0, regs.MODE_DOZE, sync + offset - lead, WAKE_ORDERS)

            # Decide only on the computation of this sync, which a write before it precedes
            await self.ticker.until(sync + 1)
            wakes, flag = await self.decide(port, 0)
            outcome = {(1, 1): "write first: flag set, counted",
                       (1, 0): "wake first: flag clear, counted",
                       (0, 0): "one clock cycle: flag clear, not counted"}.get(
                           ((wakes - before) & 0xFFFFFFFF, flag), f"{wakes - before} wakes, flag {flag}")
            outcomes.setdefault(outcome, []).append(taken - sync)
            self.logger.info(f"mode write taken {taken - sync} clock cycles after the sync, "
                             f"o_irq at {offset}: {outcome}")
        self.logger.info(f"outcomes by TBL_CMD handshake cycle from the sync: {outcomes}")
        self.scoreboard.check(len(outcomes) == 3,
                              f"stimulus: the sweep did not meet all three outcomes: {outcomes}")
        await self.check_counters(port)

    async def enter(self, port):
        """Leave ONU 0 dozing so that the next computation wakes it, IRQ.ONU_WAKE clear."""
        await self.regs.write(regs.IRQ_STATUS, IRQ_ONU_WAKE)
        while True:
            await self.wait_sync(port, MODE_OFFSET)
            mode, flag = self.model.onu_mode(port, 0)
            if mode != regs.MODE_DOZE or flag:
                await write_mode(self, port, 0, regs.MODE_DOZE)
            state = self.model.ports[port].state[0]
            if state.lp_edge and state.lp_last and not state.awake_cycle:
                return


@pyuvm.test()
class CommitMeetsModeChange(ServiceBase):
    """A commit that sets the probe bit of ONU 1's fixed T-CONT and clears it on its probe
    T-CONT, with mode writes of ONU 1 during the check and between the arming and the boundary:
    the mode applies from the next computation, the probe bit with the commit, and table 4
    operation 2 is never busy in the commit window while operation 1 is."""

    SEED = 1333

    async def body(self):
        port = 0
        await self.start()
        await write_mode(self, port, 1, regs.MODE_SLEEP)
        await self.frames(port, 2)
        probe, fixed = self.specs[3], self.specs[4]
        probe.entry.probe = 0
        fixed.entry.probe = 1
        for spec in (probe, fixed):
            result = await self.regs.shadow_write(port, spec.index, spec.entry)
            self.scoreboard.check(result == 0, f"shadow write answered {result}")
        await self.wait_sync(port, MODE_OFFSET)
        cycle = await self.regs.commit(1, wait=False)
        await write_mode(self, port, 1, regs.MODE_DOZE)
        result = await self.regs.onu_write(port, 1, 0, 0)
        self.scoreboard.check(result == 1, f"ONU config write in the commit window answered {result}")
        await self.ticker.until(cycle + self.params.check_cycles + 2)
        await self.regs.read(regs.COMMIT_PENDING)
        await self.frames(port, 3)
        await write_mode(self, port, 1, regs.MODE_SLEEP)
        await self.frames(port, 4)
        await self.check_counters(port)
        await self.regs.read_probes(port)


@pyuvm.test()
class DeactivateProbeInSleep(ServiceBase):
    """ONU 0 sleeps with two probe T-CONTs; the first is deactivated between computations and
    the second while a computation of the port may run (both outcomes followed): its probes
    stop with the deactivation, and the ONU's other probe goes on until its own deactivation."""

    SEED = 1334

    async def body(self):
        port = 0
        await self.start()
        await write_mode(self, port, 0, regs.MODE_SLEEP)
        await self.frames(port, 3)
        first, second = self.specs[0], self.specs[1]
        await self.wait_sync(port, MODE_OFFSET)
        await self.regs.deactivate(port, first.index, first.alloc_id)
        await self.frames(port, 3)
        await self.regs.read_probes(port)

        # The second while the computation may run
        await self.wait_sync(port, -30)
        command = regs.table_command(regs.TABLE_DEACTIVATE, regs.OP_DEACTIVATE, port, second.index)
        self.scoreboard.branch_deactivation(port, second.index, second.alloc_id, command)
        await self.regs.write(regs.TBL_DATA[0], second.alloc_id)
        await self.ticker.until(self.env.sync.upcoming(port) + 2)
        await self.regs.write(regs.TBL_CMD, command)
        while (await self.regs.read(regs.TBL_STATUS, check=False)) & 1:
            pass
        await self.frames(port, 5)
        await self.settle(port)
        await self.regs.read_probes(port)
        await self.regs.read_state(port, first.index)
        await self.check_counters(port)


@pyuvm.test()
class ResetWithOnusAsleep(CqBaseTest):
    """Reset in mid-traffic with ONUs dozing and sleeping and a wake counted, a write of POWER
    presented through the release and taken in the first cycle after it; every ONU is then
    awake with its flag clear, POWER, WAKE and the counters are at their reset values, and the
    lists after a fresh provisioning match the model."""

    SEED = 1335
    WATCHDOG_CYCLES = 300000

    async def body(self):
        port = 0
        specs = service_population()
        await self.configure_port(port, gaps=(16, 16, 16, 16))
        await self.regs.write_power(port, 32, 0, 1)
        await self.regs.write_wake(port, WAKE_THRESHOLD)
        await self.provision(port, specs)
        await self.regs.commit(1)
        await self.enable(port)
        self.start_syncs({port: PERIOD}, {})
        await self.frames(port, 2)
        await write_mode(self, port, 0, regs.MODE_DOZE)
        await write_mode(self, port, 1, regs.MODE_SLEEP)
        await self.frames(port, 5)
        await self.settle(port)
        await self.regs.read_wakes(port)

        # Reset while a list streams, with a write presented through the release
        await self.wait_sync(port, 20)
        self.dut.i_rst_n.value = 0
        self.stop_agents()
        await self.ticker.wait(3)
        self.scoreboard.check(int(self.dut.o_list_valid.value) == 0, "list valid during reset")
        self.scoreboard.reset()
        write = cocotb.start_soon(self.regs.write_power(port, 100, 2, 5))
        await self.ticker.wait(3)
        self.dut.i_rst_n.value = 1
        self.reset_release = self.ticker.cycle
        _, cycle = await write
        self.logger.info(f"POWER write taken {cycle - self.reset_release} cycles after the release")
        self.scoreboard.check(cycle == self.reset_release,
                              f"write taken {cycle - self.reset_release} cycles after the release")
        await self.regs.read_port(port, regs.POWER)
        await self.regs.read_port(port, regs.WAKE)
        await self.regs.read_wakes(port)
        await self.regs.read_probes(port)
        await self.regs.read(regs.IRQ_STATUS)
        await self.wait_init()
        for onu in range(self.params.onus):
            await self.regs.onu_mode_read(port, onu)

        # A fresh provisioning with every ONU awake
        for spec in specs:
            self.env.deframer.population(port).remove(spec.alloc_id)
        specs = service_population()
        await self.configure_port(port, gaps=(16, 16, 16, 16))
        await self.provision(port, specs)
        await self.regs.commit(1)
        await self.enable(port)
        self.start_syncs({port: PERIOD}, {})
        await self.frames(port, 4)
        await write_mode(self, port, 1, regs.MODE_DOZE)
        await self.frames(port, 3)
        await self.check_counters(port)
        await self.regs.read_probes(port)
