"""Forecast unit design tests against a calendar written from the interface specification."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

CLOCK_NS = 10
READ_LATENCY = 4
COLUMNS = 32
UNITS_MAX = 0xFFFF
CFG_W = 35
EVENT_NAMES = ("refused_disabled", "refused_unbound", "refused_horizon", "refused_old",
               "late_share", "record")
WATCHDOG_CYCLES = 400_000


def parameters(dut):
    """Read the unit's parameters from the design, and check them against the test row's."""
    values = {name: int(getattr(dut, name).value)
              for name in ("NUM_PORTS", "TCONTS_PER_PORT", "FORECAST_CHANNELS", "VARIANT")}
    for pair in os.environ.get("TEST_PARAMETERS", "").split():
        name, value = pair.split("=")
        if name in values and int(value) != values[name]:
            raise ValueError(f"the test row gives {name}={value}, the design has {values[name]}")
    return values


def signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


class CalendarModel:
    """Calendars, bindings and counters of every port, with clears taken at once."""

    def __init__(self, ports, channels, variant):
        self.ports = ports
        self.channels = channels
        self.variant = variant
        self.counter = [0] * ports
        self.cfg = [dict(enable=0, slot_log2=0, epoch=0, overhead=0) for _ in range(ports)]
        self.table = [dict() for _ in range(ports)]
        self.entries = [dict() for _ in range(ports)]
        self.events = [dict.fromkeys(EVENT_NAMES, 0) for _ in range(ports)]
        self.deferred = [None] * ports
        self.running = [None] * ports

    def units(self, count):
        """Bytes in the variant's forecast units: bytes, 4-byte words or 16-byte blocks."""
        if self.variant == 1:
            return count
        if self.variant == 2:
            return (count + 15) // 16
        return (count + 3) // 4

    def place(self, port, frame):
        count = self.counter[port]
        distance = signed16(frame - count)
        if 1 <= distance <= 31:
            return frame, False
        return (count + 1) & 0xFFFF, True

    def record(self, port, channel, slot, count):
        if port >= self.ports:
            return
        cfg = self.cfg[port]
        events = self.events[port]
        if not cfg["enable"]:
            events["refused_disabled"] += 1
            return
        if channel >= self.channels or channel not in self.table[port]:
            events["refused_unbound"] += 1
            return
        length = 1 << cfg["slot_log2"]
        first = (cfg["epoch"] + (slot << cfg["slot_log2"])) & 0xFFFF
        last = (first + length - 1) & 0xFFFF
        if signed16(first - self.counter[port]) < -4:
            events["refused_old"] += 1
            return
        if signed16(last - self.counter[port]) > 31:
            events["refused_horizon"] += 1
            return
        events["record"] += 1
        units = self.units(count)
        base = units >> cfg["slot_log2"]
        rest = units & (length - 1)
        for index in range(length):
            share = min(base + (rest if index == 0 else 0) + cfg["overhead"], UNITS_MAX)
            target, late = self.place(port, (first + index) & 0xFFFF)
            events["late_share"] += late
            key = (channel, target % COLUMNS)
            held = self.entries[port].get(key)
            if held is not None and held[0] == target:
                self.entries[port][key] = (target, min(held[1] + share, UNITS_MAX))
            else:
                self.entries[port][key] = (target, share)

    def clear_column(self, port, column):
        for channel in range(self.channels):
            self.entries[port].pop((channel, column), None)

    def clear_channel(self, port, channel):
        for column in range(COLUMNS):
            self.entries[port].pop((channel, column), None)

    def sync(self, port):
        frame = self.counter[port]
        if self.running[port] == frame:
            self.deferred[port] = frame % COLUMNS
        else:
            self.clear_column(port, frame % COLUMNS)
        self.counter[port] = (frame + 1) & 0xFFFF

    def set_enable(self, port, enable):
        if self.cfg[port]["enable"] and not enable:
            self.entries[port].clear()
        self.cfg[port]["enable"] = enable

    def read(self, port, channel, index, frame):
        if not self.cfg[port]["enable"] or self.table[port].get(channel) != index:
            return 0, 0
        held = self.entries[port].get((channel, frame % COLUMNS))
        if held is None or held[0] != frame:
            return 0, 0
        return 1, held[1]

    def pass_end(self, port, reads):
        old = self.table[port]
        for channel, owner in old.items():
            if reads.get(channel) != owner:
                self.clear_channel(port, channel)
        self.table[port] = dict(reads)
        if self.deferred[port] is not None:
            self.clear_column(port, self.deferred[port])
            self.deferred[port] = None
        self.running[port] = None


class Bench:
    """Drives the unit one clock cycle at a time and checks every answer and event."""

    def __init__(self, dut, values, rng):
        self.dut = dut
        self.rng = rng
        self.ports = values["NUM_PORTS"]
        self.channels = values["FORECAST_CHANNELS"]
        self.tconts = values["TCONTS_PER_PORT"]
        self.model = CalendarModel(self.ports, self.channels, values["VARIANT"])
        self.cycle = 0
        self.answers = []
        self.events = [dict.fromkeys(EVENT_NAMES, 0) for _ in range(self.ports)]
        self.frames = [0] * self.ports
        self.sync_next = [0] * self.ports
        self.hits = 0
        self.reads = 0
        self.collected = []
        self.driven_frames = None

    def drive_cfg(self):
        value = 0
        for port, cfg in enumerate(self.model.cfg):
            word = (cfg["enable"] << 34) | (cfg["slot_log2"] << 32) | (cfg["epoch"] << 16) | \
                cfg["overhead"]
            value |= word << (port * CFG_W)
        self.dut.i_cfg.value = value

    def drive_frames(self):
        """Drive the frame counters, skipping a write of the value they already hold."""
        value = 0
        for port, frame in enumerate(self.frames):
            value |= frame << (port * 16)
        if value != self.driven_frames:
            self.dut.i_frame_number.value = value
            self.driven_frames = value

    async def tick(self):
        await FallingEdge(self.dut.i_clk)
        self.cycle += 1
        assert self.cycle < WATCHDOG_CYCLES, "cycle watchdog expired"
        self.sample()
        self.dut.i_sync.value = 0
        self.dut.i_rd_valid.value = 0
        self.dut.i_pass_start.value = 0
        self.dut.i_pass_end.value = 0
        self.dut.i_fc_valid.value = 0
        for port in range(self.ports):
            if self.sync_next[port]:
                self.sync_next[port] = 0
                self.frames[port] = (self.frames[port] + 1) & 0xFFFF
        self.drive_frames()

    def sample(self):
        value = int(self.dut.o_events.value)
        for port in range(self.ports):
            bits = (value >> (port * 6)) & 0x3F
            if not bits:
                continue
            for position, name in enumerate(EVENT_NAMES):
                self.events[port][name] += (bits >> position) & 1
        hit_bits = int(self.dut.o_rd_hit.value)
        units_bits = int(self.dut.o_rd_units.value)
        due = [answer for answer in self.answers if answer[0] == self.cycle]
        self.answers = [answer for answer in self.answers if answer[0] != self.cycle]
        seen = set()
        for _, engine, expected_hit, expected_units, what in due:
            seen.add(engine)
            hit = (hit_bits >> engine) & 1
            units = (units_bits >> (16 * engine)) & 0xFFFF
            if expected_hit is None:
                self.collected.append((what, hit, units))
                continue
            assert (hit, units) == (expected_hit, expected_units), \
                f"cycle {self.cycle} engine {engine} read {what}: hit {hit} units {units}, " \
                f"expected {expected_hit} {expected_units}"
            self.hits += hit
        for engine in range(2):
            if engine not in seen:
                assert not (hit_bits >> engine) & 1, f"cycle {self.cycle}: hit without a read"

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.tick()

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start())
        dut.i_rst_n.value = 0
        for name in ("i_fc_valid", "i_fc_port", "i_fc_channel", "i_fc_slot", "i_fc_bytes",
                     "i_sync", "i_rd_valid", "i_rd_port", "i_rd_channel", "i_rd_index",
                     "i_rd_frame", "i_pass_start", "i_pass_end", "i_pass_port", "i_pass_frame"):
            getattr(dut, name).value = 0
        self.drive_cfg()
        self.driven_frames = None
        self.drive_frames()
        for _ in range(4):
            await FallingEdge(dut.i_clk)
        assert int(dut.o_fc_ready.value) == 0, "ready during reset"
        dut.i_rst_n.value = 1
        bound = 32 * self.channels
        for cycle in range(bound + 8):
            await self.tick()
            if int(dut.o_init_done.value):
                break
            assert int(dut.o_fc_ready.value) == 0, "ready before the sweep ended"
        assert int(dut.o_init_done.value), f"init sweep longer than {bound} cycles"
        dut._log.info("init sweep done after %d cycles", cycle + 1)

    async def send(self, port, channel, slot, count):
        dut = self.dut
        while True:
            dut.i_fc_valid.value = 1
            dut.i_fc_port.value = port
            dut.i_fc_channel.value = channel
            dut.i_fc_slot.value = slot
            dut.i_fc_bytes.value = count
            ready = int(dut.o_fc_ready.value)
            await self.tick()
            if ready:
                break
        self.model.record(port, channel, slot, count)

    async def sync(self, port):
        self.dut.i_sync.value = self.dut.i_sync.value.to_unsigned() | (1 << port)
        self.sync_next[port] = 1
        self.model.sync(port)
        assert self.model.counter[port] == (self.frames[port] + 1) & 0xFFFF
        await self.tick()

    async def estimate_pass(self, engine, port, frame, reads, sync_inside=False):
        dut = self.dut
        self.model.running[port] = frame
        dut.i_pass_start.value = 1 << engine
        dut.i_pass_port.value = port << (4 * engine)
        dut.i_pass_frame.value = frame << (16 * engine)
        for position, (channel, index) in enumerate(reads):
            if sync_inside and position == len(reads) // 2:
                await self.sync(port)
            dut.i_rd_valid.value = 1 << engine
            dut.i_rd_port.value = port << (4 * engine)
            dut.i_rd_channel.value = channel << (6 * engine)
            dut.i_rd_index.value = index << (10 * engine)
            dut.i_rd_frame.value = frame << (16 * engine)
            hit, units = self.model.read(port, channel, index, frame)
            self.answers.append((self.cycle + READ_LATENCY, engine, hit, units,
                                 f"port {port} channel {channel} frame {frame}"))
            self.reads += 1
            await self.tick()
            if self.rng.random() < 0.3:
                await self.tick()
        await self.idle(self.rng.randint(1, 3))
        dut.i_pass_end.value = 1 << engine
        dut.i_pass_port.value = port << (4 * engine)
        self.model.pass_end(port, {channel: index for channel, index in reads})
        await self.tick()

    async def read_frames(self, engine, port, channel, index, frames):
        """Reads outside a pass, answers collected and not checked."""
        dut = self.dut
        self.collected = []
        for frame in frames:
            dut.i_rd_valid.value = 1 << engine
            dut.i_rd_port.value = port << (4 * engine)
            dut.i_rd_channel.value = channel << (6 * engine)
            dut.i_rd_index.value = index << (10 * engine)
            dut.i_rd_frame.value = frame << (16 * engine)
            self.answers.append((self.cycle + READ_LATENCY, engine, None, None, frame))
            await self.tick()
        await self.idle(READ_LATENCY + 1)
        return list(self.collected)

    def check_events(self):
        for port in range(self.ports):
            assert self.events[port] == self.model.events[port], \
                f"port {port} events {self.events[port]}, expected {self.model.events[port]}"


def pick_bindings(rng, channels, tconts):
    chosen = rng.sample(range(channels), rng.randint(1, channels))
    owners = rng.sample(range(tconts), len(chosen))
    return list(zip(chosen, owners))


async def run(dut, seed, rounds, slot_log2_choices):
    values = parameters(dut)
    rng = random.Random(seed)
    bench = Bench(dut, values, rng)
    model = bench.model
    await bench.reset()
    ports = bench.ports
    for port in range(ports):
        model.cfg[port] = dict(enable=1, slot_log2=rng.choice(slot_log2_choices),
                               epoch=rng.getrandbits(16), overhead=rng.choice((0, 3, 40)))
    bench.drive_cfg()
    bindings = [pick_bindings(rng, bench.channels, bench.tconts) for _ in range(ports)]
    for port in range(ports):
        await bench.estimate_pass(port % 2, port, model.counter[port], bindings[port])
    await bench.idle(40 * bench.channels)
    for round_index in range(rounds):
        # Send records around each port's counter
        for _ in range(rng.randint(4, 16)):
            port = rng.randrange(ports + (1 if rng.random() < 0.1 else 0))
            if port < ports:
                cfg = model.cfg[port]
                target = (model.counter[port] + rng.randint(-8, 36)) & 0xFFFF
                slot = ((target - cfg["epoch"]) & 0xFFFF) >> cfg["slot_log2"]
            else:
                slot = rng.getrandbits(16)
            channel = rng.randrange(bench.channels + 2)
            count = rng.choice((0, 1, 5, rng.getrandbits(12), rng.getrandbits(24), 0xFFFFFF))
            await bench.send(port, channel, slot, count)
            await bench.idle(rng.choice((0, 0, 1, 5)))
        await bench.idle(40 * 16)
        bench.check_events()
        # Sync and compute each port, sometimes with the next sync inside the pass
        for port in range(ports):
            await bench.sync(port)
            await bench.idle(3 * bench.channels)
            frame = model.counter[port]
            if rng.random() < 0.2:
                bindings[port] = pick_bindings(rng, bench.channels, bench.tconts)
            inside = rng.random() < 0.3
            await bench.estimate_pass(port % 2, port, frame, bindings[port], inside)
            await bench.idle(40 * bench.channels)
        # Sometimes disable and enable a port's forecasts
        if rng.random() < 0.15:
            port = rng.randrange(ports)
            model.set_enable(port, 0)
            bench.drive_cfg()
            await bench.idle(4)
            await bench.send(port, bindings[port][0][0], 0, 100)
            await bench.idle(40 * bench.channels)
            model.set_enable(port, 1)
            bench.drive_cfg()
            await bench.idle(40 * bench.channels)
        dut._log.info("round %d: %d reads, %d hits, events %s", round_index, bench.reads,
                      bench.hits, bench.events)
    await bench.idle(8)
    bench.check_events()
    assert bench.hits > 0, "no read ever hit"
    for port in range(ports):
        assert bench.events[port]["record"] > 0, f"port {port} took no record"
    late = sum(bench.events[port]["late_share"] for port in range(ports))
    assert late > 0, "no late share"


@cocotb.test()
async def test_forecast_random(dut):
    """Records around the counter, passes, rebinding and disables, every slot length."""
    await run(dut, 1, 30, (0, 1, 2, 3))


@cocotb.test()
async def test_forecast_long_slots(dut):
    """Slot length 8 only."""
    await run(dut, 2, 20, (3,))


def shares_of(model, port, count):
    cfg = model.cfg[port]
    length = 1 << cfg["slot_log2"]
    units = model.units(count)
    base = units >> cfg["slot_log2"]
    rest = units & (length - 1)
    return [min(base + (rest if index == 0 else 0) + cfg["overhead"], UNITS_MAX)
            for index in range(length)]


@cocotb.test()
async def test_forecast_sync_race(dut):
    """A sync while a record's shares are written: every unit lands once, in an open frame."""
    values = parameters(dut)
    rng = random.Random(3)
    bench = Bench(dut, values, rng)
    model = bench.model
    await bench.reset()
    port = 0
    model.cfg[port] = dict(enable=1, slot_log2=3, epoch=rng.getrandbits(16), overhead=2)
    bench.drive_cfg()
    channels = list(range(bench.channels))
    owners = {channel: 10 + channel for channel in channels}
    await bench.estimate_pass(0, port, model.counter[port], list(owners.items()))
    await bench.idle(100)
    lates = 0
    replays = 0
    for iteration in range(96):
        channel = channels[iteration % len(channels)]
        cfg = model.cfg[port]
        # Keep the first frame at -3 or later, so the record is taken whichever side of the
        # sync its check falls
        lowest = (model.counter[port] - rng.randint(0, 3) - cfg["epoch"]) & 0xFFFF
        slot = (lowest + 7) >> 3
        first = (cfg["epoch"] + (slot << 3)) & 0xFFFF
        count = rng.randint(0, 40000)
        expected = sum(shares_of(model, port, count))
        late_before = bench.events[port]["late_share"]
        dut.i_fc_valid.value = 1
        dut.i_fc_port.value = port
        dut.i_fc_channel.value = channel
        dut.i_fc_slot.value = slot
        dut.i_fc_bytes.value = count
        assert int(dut.o_fc_ready.value)
        distance = signed16(first - model.counter[port])
        await bench.tick()
        # Load the port's RAM with engine reads while the shares are written
        for _ in range(iteration % 24):
            if rng.random() < 0.5:
                dut.i_rd_valid.value = 1
                dut.i_rd_port.value = port
                dut.i_rd_channel.value = rng.randrange(bench.channels)
                dut.i_rd_index.value = 0
                dut.i_rd_frame.value = rng.getrandbits(16)
                bench.answers.append((bench.cycle + READ_LATENCY, 0, None, None, 0))
            await bench.tick()
            replays += int(dut.u_intake.replay.value)
        assert distance >= -3
        model.events[port]["record"] += 1
        await bench.sync(port)
        for _ in range(80):
            await bench.tick()
            replays += int(dut.u_intake.replay.value)
        lates += bench.events[port]["late_share"] - late_before
        frames = [(model.counter[port] + offset) & 0xFFFF for offset in range(COLUMNS + 1)]
        answers = await bench.read_frames(0, port, channel, owners[channel], frames)
        total = sum(units for _, hit, units in answers if hit)
        assert total == expected, \
            f"iteration {iteration}: {total} units in the calendar, {expected} sent"
        # Clear the channel by dropping and restoring its binding
        others = [(ch, owner) for ch, owner in owners.items() if ch != channel]
        await bench.estimate_pass(0, port, model.counter[port], others)
        await bench.idle(60)
        await bench.estimate_pass(0, port, model.counter[port], list(owners.items()))
        await bench.idle(10)
    model.events[port]["late_share"] = bench.events[port]["late_share"]
    bench.check_events()
    assert lates > 0, "no share was late"
    assert replays > 0, "no share was replayed"
    dut._log.info("sync race: %d late shares and %d replays over 96 records", lates, replays)


@cocotb.test()
async def test_forecast_throughput(dut):
    """Back-to-back records at slot length 8: one per 32 cycles, shares within 64 cycles."""
    values = parameters(dut)
    rng = random.Random(4)
    bench = Bench(dut, values, rng)
    model = bench.model
    await bench.reset()
    for port in range(bench.ports):
        model.cfg[port] = dict(enable=1, slot_log2=3, epoch=0, overhead=1)
    bench.drive_cfg()
    for port in range(bench.ports):
        await bench.estimate_pass(port % 2, port, 0,
                                  [(channel, channel) for channel in range(bench.channels)])
    await bench.idle(100)
    records = 64
    started = bench.cycle
    longest = 0
    sent = 0
    accepted_at = None
    intake = dut.u_intake
    while sent < records or sum(events["record"] for events in bench.events) < records:
        if sent < records:
            port = sent % bench.ports
            dut.i_fc_valid.value = 1
            dut.i_fc_port.value = port
            dut.i_fc_channel.value = sent % bench.channels
            dut.i_fc_slot.value = 1 + sent % 3
            dut.i_fc_bytes.value = rng.getrandbits(16)
            if int(dut.o_fc_ready.value):
                model.record(port, sent % bench.channels, 1 + sent % 3, 0)
                sent += 1
        await bench.tick()
        if int(intake.accept.value):
            accepted_at = bench.cycle
        if accepted_at is not None and int(intake.record_done.value):
            longest = max(longest, bench.cycle - accepted_at)
            accepted_at = None
    await bench.idle(80)
    elapsed = bench.cycle - started
    per_record = elapsed / records
    dut._log.info("%d records in %d cycles, %.1f per record, longest write %d cycles",
                  records, elapsed, per_record, longest)
    assert per_record <= 32, f"{per_record:.1f} cycles per record, above 32"
    assert longest <= 64, f"a record took {longest} cycles to write"


@cocotb.test()
async def test_forecast_reset_in_traffic(dut):
    """Reset while records are written: ready low through the sweep, every entry and binding
    gone, and a record taken in the first clock cycle after the sweep."""
    values = parameters(dut)
    rng = random.Random(5)
    bench = Bench(dut, values, rng)
    model = bench.model
    await bench.reset()
    for port in range(bench.ports):
        model.cfg[port] = dict(enable=1, slot_log2=2, epoch=0, overhead=1)
    bench.drive_cfg()
    owners = [(channel, channel + 1) for channel in range(bench.channels)]
    for port in range(bench.ports):
        await bench.estimate_pass(port % 2, port, 0, owners)
    await bench.idle(20)
    for index in range(6):
        await bench.send(index % bench.ports, index % bench.channels, 1 + index % 4, 400)
    await bench.idle(rng.randint(3, 12))
    # Reset in the middle of the writes
    dut.i_rst_n.value = 0
    for _ in range(3):
        await FallingEdge(dut.i_clk)
        assert int(dut.o_fc_ready.value) == 0, "ready during reset"
    dut.i_rst_n.value = 1
    sweep = 0
    while True:
        dut.i_fc_valid.value = 1
        dut.i_fc_port.value = 0
        dut.i_fc_channel.value = 0
        dut.i_fc_slot.value = 2
        dut.i_fc_bytes.value = 40
        ready = int(dut.o_fc_ready.value)
        done = int(dut.o_init_done.value)
        assert ready == done, "ready and the end of the sweep differ"
        await FallingEdge(dut.i_clk)
        sweep += 1
        assert sweep <= 32 * bench.channels + 2, "sweep too long after reset"
        if ready:
            break
    dut.i_fc_valid.value = 0
    dut._log.info("record taken %d clock cycles after reset", sweep)
    cfg = model.cfg
    model = bench.model = CalendarModel(bench.ports, bench.channels, values["VARIANT"])
    model.cfg = cfg
    model.counter = list(bench.frames)
    # The binding table is empty, so the record is refused as unbound
    unbound = 0
    for _ in range(20):
        await FallingEdge(dut.i_clk)
        unbound += (int(dut.o_events.value) >> 1) & 1
    assert unbound == 1, "the record after reset was not refused as unbound"
    # Bind again and read every frame: the calendar is empty
    bench.answers = []
    for port in range(bench.ports):
        await bench.estimate_pass(port % 2, port, 0, [(0, 1)])
        await bench.idle(4)
        dut.i_pass_start.value = 1 << (port % 2)
        dut.i_pass_port.value = port << (4 * (port % 2))
        answers = await bench.read_frames(port % 2, port, 0, 1,
                                          [frame for frame in range(COLUMNS)])
        assert not any(hit for _, hit, _ in answers), "an entry survived the reset"
        dut.i_pass_end.value = 1 << (port % 2)
        dut.i_pass_port.value = port << (4 * (port % 2))
        await bench.tick()
