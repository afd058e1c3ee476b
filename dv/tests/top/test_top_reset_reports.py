"""Reset under DBRu report traffic."""

import cocotb
import pyuvm

from cqenv import CqBaseTest
from cqmodel import regs

from top.reportcommon import ReportTraffic
from top.test_top_reports import mixed_population
from top.topcommon import check_states, standard_port

PERIOD = 5000
RESET_CYCLES = 8


@pyuvm.test()
class ResetUnderReports(CqBaseTest):
    """A reset with nothing but reports running, through the reset and into the first clock
    cycle after it. In that cycle each port also gets a report and a descriptor that would count
    if taken, and a register write presented during the reset is taken as soon as reset ends.
    After the init sweep the ports are provisioned again and reports, descriptors and lists
    match the model. The test relies on reset only, so it also holds from a random initial
    state."""

    SEED = 161
    WATCHDOG_CYCLES = 200000

    async def provision_ports(self):
        params = self.params
        ports = range(min(2, params.num_ports))
        self.traffic = {}
        for port in ports:
            count = min(20, params.tconts - 4)
            specs = mixed_population(self.rng, params, count, min(6, params.onus),
                                     first_alloc_id=0x200 + 0x400 * port)
            await standard_port(self, port, specs, cycle_log2=port)
            self.traffic[port] = (specs, ReportTraffic(self, port, [spec.alloc_id for spec in specs],
                                                       unmapped=[0x100 + 0x400 * port]))
        self.start_syncs({port: PERIOD for port in ports}, {port: 1700 * port for port in ports})
        for port in ports:
            self.traffic[port][1].start()
        return list(ports)

    async def body(self):
        ports = await self.provision_ports()
        await self.frames_all(ports, 3)

        # Nothing but reports from here into the reset
        await self.wait_sync(0, PERIOD // 2)
        self.stop_agents()
        await self.ticker.wait(20)
        self.dut.i_rst_n.value = 0
        asserted = self.ticker.cycle
        self.logger.info(f"reset asserted at cycle {asserted} with reports running")
        await self.ticker.wait(2)
        self.scoreboard.reset()
        self.scoreboard.check(int(self.dut.o_list_valid.value) == 0, "list valid during reset")
        write = cocotb.start_soon(self.regs.write(regs.IRQ_ENABLE, 0x55))

        # Keep the report spacing into the first cycle after reset
        release = asserted + RESET_CYCLES
        await self.ticker.until(release - 4)
        for traffic in self.traffic.values():
            traffic[1].paused = True
        await self.ticker.until(release - 1)

        # A report and a descriptor of each port in the first clock cycle after reset
        for port in ports:
            self.env.reports.next_free[port] = 0
            self.env.reports.send(port, 0x100 + 0x400 * port, 77, release, crc_error=1 - port)
            self.env.deframer.next_free[port] = 0
            self.env.deframer.schedule[port].append(
                dict(alloc_id=0x100 + 0x400 * port, length=40, cycle=release, burst_start=1,
                     header_error=1 - port, lost=port))
        seen = {}

        def sample(cycle):
            if cycle == release:
                seen.update(reset_n=int(self.dut.i_rst_n.value), reports=int(self.dut.i_dbru_valid.value),
                            descriptors=int(self.dut.i_desc_valid.value))

        self.ticker.monitors.append(sample)
        await self.ticker.until(release)
        self.dut.i_rst_n.value = 1
        self.reset_release = release
        response, cycle = await write
        self.logger.info(f"write presented during reset taken {cycle - release} cycles after "
                         f"reset ended, reports and descriptors sent: {self.env.reports.sent}, "
                         f"{self.env.deframer.sent}")
        await self.regs.read(regs.IRQ_ENABLE)
        self.ticker.monitors.remove(sample)
        every = (1 << len(ports)) - 1
        self.scoreboard.check(seen == dict(reset_n=1, reports=every, descriptors=every),
                              f"first cycle after reset drove {seen}")
        await self.wait_init()

        # Nothing taken before the end of the sweep counts
        for port in ports:
            for offset in (regs.UNMAPPED, regs.CRC_ERRORS, regs.HEADER_ERRORS, regs.LOST_BURSTS):
                await self.regs.read_counter(port, offset)
            await self.check_counters(port)
        for traffic in self.traffic.values():
            traffic[1].stop()

        # A fresh provisioning under reports matches the model
        ports = await self.provision_ports()
        await self.frames_all(ports, 4)
        for port in ports:
            specs, traffic = self.traffic[port]
            traffic.stop()
            self.logger.info(f"port {port} reports after reset: {traffic.sent}")
        await self.ticker.wait(20)
        for port in ports:
            await check_states(self, port, [spec.index for spec in self.traffic[port][0]])
            await self.check_counters(port)
        self.logger.info("reset under reports and the first cycle after it match the model")
