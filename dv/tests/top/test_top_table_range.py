"""Table commands that name a port, index or channel beyond the build."""

import pyuvm

from cqenv import CbrSource, CqBaseTest, TcontSpec
from cqmodel import regs

BAD_COMMAND = 6
SYNC_PERIOD = 3000
PORT_FIELD = 16
INDEX_FIELD = 1024
TABLES = 8
OPERATIONS = 4

# Commands whose local index names a T-CONT, and those whose index names an ONU
TCONT_COMMANDS = ((0, 0), (0, 1), (1, 0), (2, 0), (3, 1), (5, 1), (6, 0), (6, 1))
ONU_COMMANDS = ((4, 0), (4, 1), (4, 2))


def entry_words(entry):
    value = entry.pack()
    return [(value >> (32 * word)) & 0xFFFFFFFF for word in range(4)]


class RangeBase(CqBaseTest):
    """Every port of the build provisioned with T-CONTs at its first and last local index, on
    its first and last ONU, holding forecast channels, so that a command that reached a port or
    entry of the build in place of the one it names would change something the model checks."""

    WATCHDOG_CYCLES = 400000

    def population(self, port):
        params = self.params
        base = 0x200 + 0x10 * port
        specs = [TcontSpec(0, base, 0, assured=100, maximum=400, weight=3,
                           source=CbrSource(100)),
                 TcontSpec(params.tconts - 1, base + 1, params.onus - 1, fixed_size=50,
                           maximum=300, weight=1, reporting=1, source=CbrSource(50))]
        for number, spec in enumerate(specs):
            spec.entry.channel_valid = 1
            spec.entry.channel = number
        return specs

    async def provision_all(self):
        params = self.params
        self.specs = {}
        for port in range(params.num_ports):
            self.specs[port] = self.population(port)
            await self.provision(port, self.specs[port], onu_profiles={params.onus - 1: 2},
                                 ploam=(params.onus - 1,))
        await self.regs.commit((1 << params.num_ports) - 1)
        self.scoreboard.check(not self.model.commit_refused, "stimulus: commit refused")

        # Run two lists a port, so the commit lands and the state entries are valid, then stop
        # the syncs so that no computation meets a command
        ports = range(params.num_ports)
        for port in ports:
            await self.enable(port)
        self.start_syncs({port: SYNC_PERIOD for port in ports},
                         {port: SYNC_PERIOD * port // params.num_ports for port in ports})
        await self.frames_all(ports, 2)
        for port in ports:
            self.env.sync.stop(port)
        for port in ports:
            await self.settle(port)

    def data_for(self, table, operation, port):
        """TBL_DATA of a command that would change an entry if it were taken: an active SLA
        entry with a channel of the build, the alloc-IDs of port 0, an ONU config with the
        PLOAM request and the doze mode."""
        if table == regs.TABLE_SHADOW:
            entry = self.specs[0][0].entry.copy()
            entry.alloc_id = 0x3F0 + port
            entry.channel = 2
            return entry_words(entry)
        if table in (regs.TABLE_MAP, regs.TABLE_DEACTIVATE):
            alloc_id = self.specs[0][0].alloc_id if operation != regs.OP_INSERT else 0x3E0 + port
            return [alloc_id, 0, 0, 0]
        if table == regs.TABLE_ONU:
            return [1 | 1 << 2 | regs.MODE_DOZE << 8, 0, 0, 0]
        return [0, 0, 0, 0]

    async def bad(self, table, operation, port, index, data=None):
        """Issue one command that the specification refuses with bad command."""
        result, _ = await self.regs.command(table, operation, port, index, data)
        self.scoreboard.check(self.model.tbl_result == BAD_COMMAND,
                              f"model: command {table}/{operation} port {port} index {index} "
                              f"answered {self.model.tbl_result}")
        self.scoreboard.check(result == BAD_COMMAND,
                              f"command {table}/{operation} port {port} index {index}: result "
                              f"{result}, not bad command")
        self.commands += 1

    async def check_unchanged(self):
        """Read back every provisioned entry, map entry, ONU config and statistics entry."""
        params = self.params
        for port, specs in self.specs.items():
            for spec in specs:
                await self.regs.read_sla(port, spec.index)
                await self.regs.read_sla(port, spec.index, active=True)
                await self.regs.read_state(port, spec.index)
                await self.regs.map_lookup(port, spec.alloc_id)
                await self.regs.command(6, 0, port, spec.index)
            for onu in (0, params.onus - 1):
                await self.regs.command(regs.TABLE_ONU, regs.OP_READ, port, onu)
        await self.regs.read(regs.IRQ_STATUS)
        await self.regs.read(regs.COMMIT_PENDING)


@pyuvm.test()
class PortsBeyondBuild(RangeBase):
    """Every table and operation with every port number from NUM_PORTS to 15, each with data
    that would change an entry: each answers bad command, nothing changes and no assertion
    fires."""

    SEED = 91

    async def body(self):
        params = self.params
        self.commands = 0
        await self.provision_all()
        self.scoreboard.check(params.num_ports < PORT_FIELD,
                              "stimulus: every port number of the command names a port of this "
                              "build")
        for table in range(TABLES):
            for operation in range(OPERATIONS):
                for port in range(params.num_ports, PORT_FIELD):
                    data = self.data_for(table, operation, port)
                    index = self.rng.choice((0, params.tconts - 1, params.onus - 1))
                    await self.bad(table, operation, port, index, data)
        self.logger.info(f"{self.commands} commands to ports {params.num_ports} to "
                         f"{PORT_FIELD - 1} answered bad command")
        await self.check_unchanged()


@pyuvm.test()
class IndicesBeyondBuild(RangeBase):
    """T-CONT indices from TCONTS_PER_PORT and ONU indices from ONUS_PER_PORT up to the field's
    largest, on every port, for every table and operation that takes one, and ports and indices
    both beyond the build: each answers bad command and nothing changes."""

    SEED = 92

    async def body(self):
        params = self.params
        self.commands = 0
        await self.provision_all()
        tcont_indices = sorted({params.tconts, params.tconts + 1, 2 * params.tconts - 1,
                                INDEX_FIELD - 1} & set(range(params.tconts, INDEX_FIELD)))
        onu_indices = sorted({params.onus, params.onus + 1, params.onus + params.tconts,
                              INDEX_FIELD - 1} & set(range(params.onus, INDEX_FIELD)))
        for port in range(params.num_ports):
            for commands, indices in ((TCONT_COMMANDS, tcont_indices), (ONU_COMMANDS, onu_indices)):
                for table, operation in commands:
                    for index in indices:
                        await self.bad(table, operation, port, index,
                                       self.data_for(table, operation, port))
        if params.num_ports < PORT_FIELD:
            for table, operation in TCONT_COMMANDS + ONU_COMMANDS:
                await self.bad(table, operation, PORT_FIELD - 1, INDEX_FIELD - 1,
                               self.data_for(table, operation, 0))
        self.logger.info(f"{self.commands} commands with T-CONT indices {tcont_indices} and ONU "
                         f"indices {onu_indices} answered bad command")
        await self.check_unchanged()


@pyuvm.test()
class ChannelsBeyondBuild(RangeBase):
    """Shadow writes with a forecast channel from FORECAST_CHANNELS up to the field's largest and
    the valid bit set, on active and inactive entries and beside a fixed size above MAX_GRANT,
    answer bad command; the same channels with the valid bit clear are written."""

    SEED = 93

    async def body(self):
        params = self.params
        self.commands = 0
        await self.provision_all()
        channels = sorted({params.fc_channels, params.fc_channels + 1, 63} & set(range(64)))
        self.scoreboard.check(channels, f"stimulus: every channel number names one of the "
                                        f"{params.fc_channels} channels of this build")
        for port in range(params.num_ports):
            for index in (0, 1, params.tconts - 1):
                for channel in channels:
                    for active, oversize in ((1, False), (0, False), (1, True)):
                        entry = self.specs[port][0].entry.copy()
                        entry.alloc_id = 0x3C0 + index
                        entry.active = active
                        entry.channel_valid = 1
                        entry.channel = channel
                        if oversize:
                            entry.fixed_size = params.max_grant + 1
                        await self.bad(regs.TABLE_SHADOW, regs.OP_WRITE, port, index,
                                       entry_words(entry))
        self.logger.info(f"{self.commands} shadow writes with channels {channels} answered bad "
                         f"command")

        # The valid bit clear leaves the channel unbound, so the entry is written
        entry = self.specs[0][0].entry.copy()
        entry.alloc_id = 0x3C1
        entry.channel_valid = 0
        entry.channel = channels[-1]
        result = await self.regs.shadow_write(0, 1, entry)
        self.scoreboard.check(result == 0,
                              f"shadow write with an unbound channel answered {result}")
        await self.regs.read_sla(0, 1)
        await self.check_unchanged()
