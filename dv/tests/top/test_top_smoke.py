"""Top-level smoke tests: reset, identification, address map and table basics."""

import cocotb
import pyuvm

from cqenv import CqBaseTest
from cqenv.profiles import PROFILE_REFUSED, PROFILES
from cqmodel import regs

ACCESS_FREE = (0x000, 0x004, 0x008, 0x00C, 0x014)

# Indices that the table command's 10-bit index field can name
TABLE_INDICES = 1024


@pyuvm.test()
class SmokeReset(CqBaseTest):
    """Reset values, ID and CONFIG, init_done, and an access in the first cycle after reset."""

    WATCHDOG_CYCLES = 20000

    async def body(self):
        dut = self.dut

        # Check that nothing moves while reset is low
        dut.i_rst_n.value = 0
        for _ in range(6):
            await self.ticker.wait(1)
            self.scoreboard.check(int(dut.o_list_valid.value) == 0, "list valid during reset")
            self.scoreboard.check(int(dut.o_axi_awready.value) == 0 and int(dut.o_axi_wready.value) == 0
                                  and int(dut.o_axi_arready.value) == 0, "AXI ready during reset")
        self.scoreboard.reset()

        # Present a write during reset so that it is taken in the first cycle after it
        write = cocotb.start_soon(self.regs.write(regs.IRQ_ENABLE, 0x2A))
        await self.ticker.wait(2)
        dut.i_rst_n.value = 1
        self.reset_release = self.ticker.cycle
        response, cycle = await write
        self.logger.info(f"write presented during reset taken at cycle {cycle}, "
                         f"{cycle - self.reset_release} after reset")
        self.scoreboard.check(cycle >= self.reset_release, "write accepted while reset was low")
        await self.regs.read(regs.IRQ_ENABLE)

        # Identification and reset values
        for address in (regs.ID, regs.CONFIG0, regs.CONFIG1, regs.IRQ_STATUS, regs.OVERFLOW_STICKY,
                        PROFILE_REFUSED, regs.COMMIT_PENDING, regs.COMMIT_REFUSED, regs.COMMIT_SCALED):
            await self.regs.read(address)
        await self.wait_init()
        await self.regs.read(regs.STATUS)
        for port in range(self.params.num_ports):
            for offset in range(0, regs.WAKE + 4, 4):
                await self.regs.read_port(port, offset)
            await self.regs.read_probes(port)
            await self.regs.read_wakes(port)
            await self.check_counters(port)
        self.logger.info("reset values match")


@pyuvm.test()
class SmokeAddressMap(CqBaseTest):
    """SLVERR on unmapped addresses, read-only and strobed writes, every read-write port register,
    back-to-back accesses."""

    WATCHDOG_CYCLES = 40000

    async def body(self):
        ports = self.params.num_ports
        unmapped = [0x028, 0x02C, 0x060, 0x0FC, 0x100 + 0x28, 0x100 + 0x3C, 0x800 + 0x3C,
                    0x500, 0x7FC, 0xC08, 0xC2C, 0xFFC]

        # Blocks of the ports that the build does not have
        if ports < 16:
            unmapped += [0x100 + 0x40 * ports, 0x800 + 0x40 * ports, 0xC00 + 0x40 * ports,
                         0x800 + 0x40 * 15]
        for address in unmapped:
            await self.regs.read(address)
            await self.regs.write(address, 0xFFFFFFFF)
        self.logger.info(f"{len(unmapped)} unmapped addresses answered SLVERR")

        # Read-only registers ignore writes
        for address in (regs.ID, regs.CONFIG0, regs.STATUS, regs.COMMIT_REFUSED,
                        regs.counter_register(0, regs.MISSES)):
            await self.regs.write(address, 0x12345678)
            await self.regs.read(address)

        # Byte strobes on read-write registers
        await self.regs.write(regs.TBL_DATA[0], 0x11223344)
        await self.regs.write(regs.TBL_DATA[0], 0xAABBCCDD, strobe=0b0010)
        await self.regs.write(regs.TBL_DATA[0], 0xEEFF0000, strobe=0b1100)
        await self.regs.read(regs.TBL_DATA[0])
        await self.regs.write_port(0, regs.SETPOINTS, 0x12345678, )
        await self.regs.write(regs.port_register(0, regs.SETPOINTS), 0x0000AB00, strobe=0b0010)
        await self.regs.read_port(0, regs.SETPOINTS)

        # Write and read back every read-write port register on the first and the last port
        for port in sorted({0, ports - 1}):
            for offset in (regs.SETPOINTS, regs.GAINS, regs.POLL, regs.GAPS01, regs.GAPS23,
                           regs.GUARANTEE, regs.QUIET_FRAME, regs.QUIET_WINDOW, PROFILES,
                           regs.POWER, regs.WAKE):
                await self.regs.write_port(port, offset, self.rng.getrandbits(32))
                await self.regs.read_port(port, offset)

        # Back-to-back writes, then back-to-back reads
        values = [self.rng.getrandbits(32) for _ in range(4)]
        writes = [cocotb.start_soon(self.regs.write(address, value))
                  for address, value in zip(regs.TBL_DATA, values)]
        writes.append(cocotb.start_soon(self.regs.write(regs.IRQ_ENABLE, 0x15)))
        cycles = [(await task)[1] for task in writes]
        self.logger.info(f"back-to-back write handshakes at cycles {cycles}")
        reads = [cocotb.start_soon(self.regs.read(address))
                 for address in list(regs.TBL_DATA) + [regs.IRQ_ENABLE, regs.ID]]
        for task in reads:
            await task
        self.scoreboard.check(cycles[-1] - cycles[0] <= 5 * 6,
                              f"five back-to-back writes took {cycles[-1] - cycles[0]} cycles")

        # LATENCY_MAX clears on a write
        await self.regs.write(regs.counter_register(0, regs.LATENCY_MAX), 0)
        value = await self.regs.read_counter(0, regs.LATENCY_MAX, check=False)
        self.scoreboard.check(value == 0, f"LATENCY_MAX {value} after the clearing write")


@pyuvm.test()
class SmokeTables(CqBaseTest):
    """Table commands: bad commands, map insert/lookup/duplicate/delete, ONU config, SLA read back,
    statistics and deactivation."""

    WATCHDOG_CYCLES = 40000

    async def body(self):
        from cqenv import TcontSpec

        params = self.params
        bad = [(7, 0, 0, 0), (1, 1, 0, 0), (2, 1, 0, 0), (5, 0, 0, 0), (3, 3, 0, 0), (4, 3, 0, 0)]

        # A T-CONT index and a port past the build's, where the command's fields can hold them
        if params.tconts < TABLE_INDICES:
            bad.append((0, 0, 0, params.tconts))
        bad.append((4, 0, 0, params.onus))
        if params.num_ports < 16:
            bad.append((0, 0, params.num_ports, 0))
        for table, operation, port, index in bad:
            await self.regs.command(table, operation, port, index, [0, 0, 0, 0])
            self.scoreboard.check(self.model.tbl_result == 6, "model expects bad command")

        # Map
        for alloc_id, index in ((0x155, 3), (0x2AA, 4), (0x3FF, 5)):
            await self.regs.map_insert(0, alloc_id, index)
        await self.regs.map_insert(0, 0x155, 9)
        await self.regs.map_lookup(0, 0x2AA)
        await self.regs.map_lookup(0, 0x2AB)
        await self.regs.map_delete(0, 0x2AA)
        await self.regs.map_delete(0, 0x2AA)
        await self.regs.map_lookup(0, 0x2AA)
        await self.regs.map_lookup(1, 0x155)

        # ONU config and SLA shadow
        await self.regs.onu_write(1, 3, profile=2, ploam=1)
        await self.regs.command(regs.TABLE_ONU, regs.OP_READ, 1, 3)

        # ONU modes: doze, sleep, the refused value 3, and awake again
        for mode in (regs.MODE_DOZE, regs.MODE_SLEEP, 3, regs.MODE_AWAKE):
            await self.regs.onu_mode_write(1, 3, mode)
            await self.regs.onu_mode_read(1, 3)
        await self.regs.onu_mode_write(0, params.onus - 1, regs.MODE_SLEEP)
        await self.regs.onu_mode_read(0, params.onus - 1)
        spec = TcontSpec(7, 0x123, 3, fixed_size=200, interval=4, assured=300, maximum=900,
                         reporting=1, weight=17, nonassured=55)
        await self.regs.shadow_write(1, 7, spec.entry)
        await self.regs.read_sla(1, 7)
        await self.regs.read_sla(1, 7, active=True)
        await self.regs.read_state(1, 7)
        spec.entry.fixed_size = params.max_grant + 1
        await self.regs.shadow_write(1, 8, spec.entry)
        await self.regs.read_sla(1, 8)

        # Statistics read, read and clear, and a deactivation of the entry written above
        await self.regs.command(6, 0, 1, 7)
        await self.regs.command(6, 1, 1, 7)
        await self.regs.deactivate(1, 7, 0x123)
        await self.regs.read_sla(1, 7)
        self.logger.info("table commands match the model")


@pyuvm.test()
class SmokeMapCapacity(CqBaseTest):
    """Map inserts of random alloc-IDs until the map is full, deletes and re-inserts; every result
    code and lookup against the model's buckets and stash."""

    SEED = 5
    WATCHDOG_CYCLES = 200000

    async def body(self):
        params = self.params
        alloc_ids = self.rng.sample(range(1 << params.id_w), 3 * params.tconts)
        inserted = []
        full = 0
        for number, alloc_id in enumerate(alloc_ids):
            result = await self.regs.map_insert(1, alloc_id, number % params.tconts)
            if result == 0:
                inserted.append(alloc_id)
            elif result == 2:
                full += 1
                if full >= 8:
                    break
        self.logger.info(f"{len(inserted)} alloc-IDs mapped before eight map-full answers")
        self.scoreboard.check(full >= 1, "the map never answered full")
        for alloc_id in self.rng.sample(inserted, min(20, len(inserted))):
            await self.regs.map_delete(1, alloc_id)
            await self.regs.map_lookup(1, alloc_id)
        for alloc_id in alloc_ids[len(inserted) + full:len(inserted) + full + 30]:
            await self.regs.map_insert(1, alloc_id, 1)
        for alloc_id in self.rng.sample(inserted, min(20, len(inserted))):
            await self.regs.map_lookup(1, alloc_id)
