"""Forecast records that are late, refused, racing a sync or saturating, and duplicate bindings."""

import pyuvm

from cqenv import CqBaseTest, TcontSpec
from cqmodel import regs
from cqmodel.forecast import BYTES_MAX

from top.forecastcommon import (IRQ_FORECAST_DROP, IRQ_FORECAST_LATE, forecast_spec,
                                read_fc_counters, settle_forecasts)

PERIOD = 4000
RECORD_DELAY = 100
CHANNEL = 2
SPARE_CHANNEL = 3
SATURATED_CHANNEL = 4
SATURATED_MAXIMUM = 20000
PASS_RECORDS = 40


@pyuvm.test()
class ForecastErrors(CqBaseTest):
    """On port 0, with slots of one and of eight frames: late shares moved to the first open frame
    and counted, records refused as too old or beyond the horizon at their boundaries, records
    for an unbound channel, a channel outside the build, a disabled port and a port outside the
    build, a duplicate binding refused at the shadow write with result 7, records one clock cycle
    before, in and after a sync, an entry saturated by the largest byte count, and a need above
    the maximum whose excess the backlog cap drops into FC_DROPPED_UNITS with IRQ.FORECAST_DROP.
    Every counter is checked against both the model and a count kept by the test.
    """

    SEED = 411
    WATCHDOG_CYCLES = 900_000

    async def body(self):
        params = self.params
        self.expected = {name: 0 for name in ("FC_RECORDS", "FC_LATE_SHARES", "FC_REFUSED_OLD",
                                              "FC_REFUSED_HORIZON", "FC_REFUSED_UNBOUND",
                                              "FC_REFUSED_DISABLED")}
        bound = forecast_spec(0, 0x200, 0, channel=CHANNEL, assured=100, maximum=6000)
        spare = TcontSpec(1, 0x201, 1, assured=50, maximum=500, weight=1)
        saturated = forecast_spec(2, 0x202, 2, channel=SATURATED_CHANNEL, assured=100,
                                  maximum=SATURATED_MAXIMUM)
        await self.configure_port(0)
        await self.provision(0, [bound, spare, saturated])
        await self.regs.commit(1)
        await self.enable(0)
        await self.regs.write(regs.IRQ_ENABLE, IRQ_FORECAST_LATE | IRQ_FORECAST_DROP)
        await self.forecast_config(slot_log2=0, epoch=0)
        self.start_syncs({0: PERIOD}, {})
        await self.frames(0, 3)

        # Slots of one frame: late, too old, the horizon
        counter = await self.after_sync()
        for distance in (-4, 0, 1, 31):
            await self.record(CHANNEL, counter + distance, 400)
        self.expected["FC_RECORDS"] += 4
        self.expected["FC_LATE_SHARES"] += 2
        await self.record(CHANNEL, counter - 5, 400)
        await self.record(CHANNEL, counter + 32, 400)
        self.expected["FC_REFUSED_OLD"] += 1
        self.expected["FC_REFUSED_HORIZON"] += 1
        await self.check_fc("slots of one frame")
        await self.check_irq()
        await self.regs.write(regs.IRQ_STATUS, IRQ_FORECAST_LATE)
        await self.check_irq()

        # Slots of eight frames: the first frame decides old, the last one the horizon
        counter = await self.after_sync()
        await self.forecast_config(slot_log2=3, epoch=(counter - 4) % 65536)
        await self.record(CHANNEL, 0, 8 * 4 * 100)                 # frames c-4 .. c+3
        self.expected["FC_RECORDS"] += 1
        self.expected["FC_LATE_SHARES"] += 5
        await self.record(CHANNEL, 4, 8 * 4 * 100)                 # frames c+28 .. c+35
        self.expected["FC_REFUSED_HORIZON"] += 1
        await self.record(CHANNEL, 3, 8 * 4 * 100)                 # frames c+20 .. c+27
        self.expected["FC_RECORDS"] += 1
        await self.forecast_config(slot_log2=3, epoch=(counter - 5) % 65536)
        await self.record(CHANNEL, 0, 8 * 4 * 100)                 # frames c-5 .. c+2
        self.expected["FC_REFUSED_OLD"] += 1
        await self.forecast_config(slot_log2=3, epoch=(counter + 24) % 65536)
        await self.record(CHANNEL, 0, 8 * 4 * 100)                 # frames c+24 .. c+31
        self.expected["FC_RECORDS"] += 1
        await self.check_fc("slots of eight frames")
        await self.forecast_config(slot_log2=0, epoch=0)
        await self.frames(0, 34)

        # Unbound channel, channel outside the build, port outside the build, disabled forecasts
        counter = await self.after_sync()
        await self.record(SPARE_CHANNEL, counter + 3, 400)
        await self.record(params.fc_channels, counter + 3, 400)
        self.expected["FC_REFUSED_UNBOUND"] += 2
        if params.num_ports < 16:
            await self.record(CHANNEL, counter + 3, 400, port=params.num_ports)
        await self.forecast_config(slot_log2=0, epoch=0, enable=0)
        await self.record(CHANNEL, counter + 4, 400)
        self.expected["FC_REFUSED_DISABLED"] += 1
        await self.forecast_config(slot_log2=0, epoch=0)
        await self.check_fc("unbound and disabled")

        # A run of unbound records from the clock cycle after a sync, across the estimate pass
        sync = self.env.sync.upcoming(0)
        for number in range(PASS_RECORDS):
            self.env.forecasts.send(0, SPARE_CHANNEL, counter + 6, 40, at=sync + 1)
        await self.env.forecasts.drain()
        self.expected["FC_REFUSED_UNBOUND"] += PASS_RECORDS
        await self.check_fc("records across the estimate pass")
        await self.settle(0)
        await self.regs.write_port(0, regs.PORT_CTRL, 0)
        await self.record(CHANNEL, counter + 5, 400)
        self.expected["FC_REFUSED_DISABLED"] += 1
        await self.check_fc("port disabled")
        await self.enable(0)
        await self.frames(0, 2)

        # Duplicate binding and a channel outside the build at the shadow write
        entry = spare.entry.copy()
        entry.channel_valid = 1
        entry.channel = CHANNEL
        result = await self.regs.shadow_write(0, spare.index, entry)
        self.scoreboard.check(result == 7, f"shadow write binding a held channel answered {result}")
        entry.channel = params.fc_channels
        result = await self.regs.shadow_write(0, spare.index, entry)
        self.scoreboard.check(result == 6, f"shadow write of channel {params.fc_channels} answered "
                                           f"{result}, want bad command")
        entry.active = 0
        entry.channel = CHANNEL
        result = await self.regs.shadow_write(0, spare.index, entry)
        self.scoreboard.check(result == 0, f"inactive shadow write holding a bound channel "
                                           f"answered {result}")
        await self.regs.read_sla(0, spare.index)

        # One clock cycle before, in and after the snapshotting sync
        for offset in (-1, 0, 1):
            await self.race(offset)

        # The largest byte count saturates the entry; the need above the maximum is dropped
        counter = await self.after_sync()
        target = counter + 3
        for _ in range(2):
            await self.record(SATURATED_CHANNEL, target, BYTES_MAX)
        self.expected["FC_RECORDS"] += 2
        await self.check_fc("saturated entry")
        while self.model.ports[0].frame_counter <= target + 1:
            await self.frames(0, 1)
        await self.settle(0)
        values = await read_fc_counters(self, 0)
        self.scoreboard.check(values["FC_DROPPED_UNITS"] > 0,
                              "FC_DROPPED_UNITS 0 after a need above the maximum")
        status = await self.regs.read(regs.IRQ_STATUS)
        self.scoreboard.check(status & IRQ_FORECAST_DROP, f"IRQ_STATUS {status:#x} without "
                                                          f"FORECAST_DROP")
        await self.check_irq()
        await self.regs.write(regs.IRQ_STATUS, IRQ_FORECAST_DROP | IRQ_FORECAST_LATE)
        await self.check_irq()
        await self.frames(0, 3)
        await self.check_counters(0)

    async def forecast_config(self, slot_log2, epoch, enable=1):
        """Write SLOT_EPOCH and FORECAST once every record is written and no computation of the
        port runs, so the model knows which records and passes see the change."""
        await settle_forecasts(self)
        await self.settle(0)
        await self.regs.write_port(0, regs.SLOT_EPOCH, epoch)
        await self.regs.write_port(0, regs.FORECAST, enable | slot_log2 << 4 | 16 << 16)

    async def after_sync(self):
        """Return the frame counter a little after the next sync of port 0."""
        await self.wait_sync(0, RECORD_DELAY)
        return self.model.ports[0].frame_counter

    async def record(self, channel, slot, nbytes, port=0, options=None):
        agent = self.env.forecasts
        record = agent.send(port, channel, slot % 65536, nbytes, options=options)
        await agent.drain()
        return record

    async def check_fc(self, what):
        """Let every record be written, then compare the counters with the model and the test's
        own count."""
        await settle_forecasts(self)
        values = await read_fc_counters(self, 0)
        for name, count in self.expected.items():
            self.scoreboard.check(values[name] == count,
                                  f"{what}: {name} {values[name]}, the test counts {count}")
        self.logger.info(f"{what}: forecast counters {values}")

    async def race(self, offset):
        """A record for the frame after the sync's, taken `offset` cycles from the sync: before
        it the share is open, after it late. Both outcomes are followed where the write bound
        spans the sync, and the list and counters must agree on one."""
        await self.after_sync()
        sync = self.env.sync.upcoming(0)
        counter = (self.model.ports[0].frame_counter + 1) % 65536
        agent = self.env.forecasts
        record = agent.send(0, CHANNEL, counter, 4000, at=sync + offset,
                            options=[{"split": "before"}, {"split": "after"}])
        await agent.drain()
        self.scoreboard.check(record.cycle == sync + offset,
                              f"record offered for cycle {sync + offset} taken at {record.cycle}")
        await self.frames(0, 3)
        self.scoreboard.keep_models(lambda model: True, f"the lists after the record {offset:+d} "
                                                        f"cycles from the sync")
        self.scoreboard.check(len(self.scoreboard.models) == 1,
                              f"{len(self.scoreboard.models)} model branches left after the lists")
        late = self.model.ports[0].fc.counters["FC_LATE_SHARES"] - self.expected["FC_LATE_SHARES"]
        self.scoreboard.check(offset < 0 or late == 1,
                              f"record {offset:+d} cycles from the sync: {late} late shares")
        self.expected["FC_RECORDS"] += 1
        self.expected["FC_LATE_SHARES"] += late
        self.logger.info(f"record {offset:+d} cycles from the sync at {sync}: "
                         f"{'late' if late else 'on time'}")
        await self.check_fc(f"record {offset:+d} cycles from the sync")
