"""Reset in mid-traffic."""

import cocotb
import pyuvm

from cqenv import CqBaseTest
from cqmodel import regs

from top.topcommon import random_population, standard_port

PERIOD = 4000


@pyuvm.test()
class ResetMidTraffic(CqBaseTest):
    """Reset while lists stream and descriptors arrive, an access in the first cycle after reset,
    then a fresh provisioning whose lists match the model. The test relies on reset only, so it
    also holds from a random initial state."""

    SEED = 101
    WATCHDOG_CYCLES = 150000

    async def body(self):
        params = self.params
        count = min(30, params.tconts)
        for round_number in range(2):
            specs = random_population(self.rng, params, count, onus=min(8, params.onus), load=0.5)
            for port in range(params.num_ports):
                await standard_port(self, port, specs, cycle_log2=round_number)
            self.start_syncs({port: PERIOD for port in range(params.num_ports)},
                             {port: 900 * port for port in range(params.num_ports)})
            await self.frames(0, 3)
            if round_number:
                break

            # Reset in the middle of a frame, with a write presented through the release
            await self.wait_sync(0, 30)
            self.dut.i_rst_n.value = 0
            self.stop_agents()
            self.logger.info(f"reset asserted at cycle {self.ticker.cycle}")
            await self.ticker.wait(3)
            self.scoreboard.check(int(self.dut.o_list_valid.value) == 0, "list valid during reset")
            self.scoreboard.reset()
            write = cocotb.start_soon(self.regs.write(regs.IRQ_ENABLE, 0x3F))
            await self.ticker.wait(3)
            self.dut.i_rst_n.value = 1
            self.reset_release = self.ticker.cycle
            response, cycle = await write
            self.logger.info(f"write after reset taken {cycle - self.reset_release} cycles after release")
            await self.regs.read(regs.IRQ_ENABLE)
            await self.wait_init()
            for port in range(params.num_ports):
                await self.check_counters(port)
                await self.regs.read_port(port, regs.PORT_CTRL)
                for index in range(0, count, 7):
                    await self.regs.read_state(port, index)
                    await self.regs.read_sla(port, index, active=True)
        self.logger.info("traffic after reset matches the model")
