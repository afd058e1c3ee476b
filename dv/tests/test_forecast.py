"""Forecast unit tests against a calendar-level reference that follows every allowed order."""

import copy
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from cqmodel.forecast import (COLUMNS, WRITE_BOUND, Calendar, FcConfig, check_record,
                              ended_channels, slot_shares)

CLOCK_NS = 10
READ_LATENCY = 4
PORT_W = 4
CHANNEL_W = 6
SLOT_W = 16
BYTES_W = 24
LOCAL_W = 10
FRAME_W = 16
UNIT_W = 16
CFG_W = 1 + 2 + FRAME_W + UNIT_W
FRAME_MODULO = 1 << FRAME_W
ENGINES = 2

# cq_fc_events_t from its lowest bit
EVENT_NAMES = ("refused_disabled", "refused_unbound", "refused_horizon", "refused_old",
               "late_share", "record")
OUTCOME_EVENTS = {
    "FC_RECORDS": "record",
    "FC_REFUSED_OLD": "refused_old",
    "FC_REFUSED_HORIZON": "refused_horizon",
    "FC_REFUSED_UNBOUND": "refused_unbound",
    "FC_REFUSED_DISABLED": "refused_disabled",
}

# Clear times are not bounded by the specification; records in flight are given this much more
COLUMN_CLEAR_SLACK = 2
CHANNEL_CLEAR_SLACK = 2 * COLUMNS
# Clock cycles after the last write bound before the event counts are compared
PULSE_SLACK = 8
MAX_BRANCHES = 64


class Fork(Exception):
    def __init__(self, record, count):
        super().__init__(f"record {record} has {count} outcomes")
        self.record = record
        self.count = count


def pack_cfg(config):
    return (config.enable << 34) | (config.slot_log2 << 32) | (config.epoch << 16) | config.overhead


class UnitReference:
    """Calendars, binding tables and the record queue of every port. Every handler works out its
    outcomes before it changes anything, so that an order it cannot decide forks the reference."""

    def __init__(self, variant, ports, channels):
        self.variant = variant
        self.channels = channels
        self.calendars = [Calendar(channels) for _ in range(ports)]
        self.bindings = [{} for _ in range(ports)]
        self.configs = [FcConfig(0, 0, 0, 0)] * ports
        self.counters = [0] * ports
        self.passes = {}
        self.delayed = {}
        self.deferred = {}
        self.pending = []
        self.done = -1
        self.events = [dict.fromkeys(EVENT_NAMES, 0) for _ in range(ports)]
        self.expected = {}
        self.choices = {}
        self.taken = 0
        self.clear_until = -1

    # Records
    def take(self, cycle, port, channel, slot, nbytes):
        # A clear that may still run holds up the intake, as the write bound allows
        self.done = max(cycle, self.done, self.clear_until) + WRITE_BOUND
        self.taken += 1
        if port < len(self.calendars):
            self.pending.append(dict(id=self.taken, port=port, channel=channel, slot=slot,
                                     nbytes=nbytes, taken=cycle, done=self.done))

    def in_flight(self):
        return bool(self.pending)

    def _outcomes(self, record, configs, bindings, counter, straddle):
        effects = {}
        for config in configs:
            count = 1 << config.slot_log2
            splits = range(-1, count + 1) if straddle else [None]
            for bound, wiped in bindings:
                for split in splits:
                    following = (counter + 1) % FRAME_MODULO
                    if split is None:
                        check, writes = counter, [counter] * count
                    elif split < 0:
                        check, writes = following, [following] * count
                    else:
                        check, writes = counter, [counter] * split + [following] * (count - split)
                    outcome = check_record(self.variant, self.channels, config, bound, check,
                                           writes, record["channel"], record["slot"],
                                           record["nbytes"])
                    gone = wiped and outcome.counter == "FC_RECORDS"
                    effects[(outcome.counter, "wiped" if gone else outcome.writes,
                             outcome.late)] = outcome
        return [effects[key] for key in sorted(effects, key=repr)]

    def _choose(self, record, outcomes):
        if len(outcomes) == 1:
            return outcomes[0]
        choice = self.choices.get(record["id"])
        if choice is None:
            raise Fork(record["id"], len(outcomes))
        return outcomes[choice]

    def _plan(self, port, before, **options):
        """Outcomes of the port's records taken before `before`, in arrival order."""
        plans = []
        for record in self.pending:
            if record["port"] != port or record["taken"] >= before:
                continue
            straddles = record["done"] >= before
            configs = options.get("configs", [self.configs[port]]) if straddles else [
                self.configs[port]]
            table = self.bindings[port]
            bindings = options.get("bindings") if straddles and "bindings" in options else [
                (record["channel"] in table, False)]
            if callable(bindings):
                bindings = bindings(record["channel"])
            outcomes = self._outcomes(record, configs, bindings, self.counters[port],
                                      straddles and options.get("sync", False))
            plans.append((record, self._choose(record, outcomes)))
        return plans

    def _apply(self, plans):
        for record, outcome in plans:
            self.pending.remove(record)
            events = self.events[record["port"]]
            events[OUTCOME_EVENTS[outcome.counter]] += 1
            events["late_share"] += outcome.late
            for frame, units in outcome.writes:
                column = (record["port"], frame % COLUMNS)
                if column in self.deferred:
                    # The column waits for the clear at the end of the pass that reads it
                    self.deferred[column].append((record["channel"], frame, units))
                else:
                    self.calendars[record["port"]].add(record["channel"], frame, units)

    def _delay(self, cycle, cycles):
        self.clear_until = max(self.clear_until, cycle + cycles)
        for record in self.pending:
            if record["done"] >= cycle:
                record["done"] += cycles
        if self.done >= cycle:
            self.done += cycles

    def advance(self, cycle):
        """Apply the records whose write bound ended before `cycle`."""
        ports = {record["port"] for record in self.pending if record["done"] < cycle}
        for port in sorted(ports):
            plans = [(record, outcome) for record, outcome in self._plan(port, cycle)
                     if record["done"] < cycle]
            self._apply(plans)

    # Port events
    def config(self, cycle, port, config):
        old = self.configs[port]
        if config == old:
            return
        plans = self._plan(port, cycle, configs=[old, config])
        self._apply(plans)
        self.configs[port] = config
        if old.enable and not config.enable:
            self.calendars[port].clear()
            self._delay(cycle, 2 * COLUMNS * self.channels)

    def sync(self, cycle, port):
        frame = self.counters[port]
        plans = self._plan(port, cycle, sync=True)
        running = [state for state in self.passes.values()
                   if state["port"] == port and state["frame"] == frame]
        if running:
            self.delayed[(port, frame)] = True
            self.deferred[(port, frame % COLUMNS)] = []
        else:
            self.calendars[port].clear_column(frame % COLUMNS)
        self._apply(plans)
        self.counters[port] = (frame + 1) % FRAME_MODULO
        self._delay(cycle, COLUMN_CLEAR_SLACK * self.channels)

    def pass_start(self, engine, port, frame):
        self.passes[engine] = dict(port=port, frame=frame, before=dict(self.bindings[port]),
                                   read={})

    def read(self, cycle, engine, port, channel, index, frame):
        state = self.passes.get(engine)
        if state is not None and state["port"] == port:
            state["read"][channel] = index
        before = state["before"] if state is not None else self.bindings[port]
        units = self.calendars[port].read(channel, frame)
        hit = bool(self.configs[port].enable and before.get(channel) == index
                   and units is not None)
        self.expected.setdefault(cycle + READ_LATENCY, {})[engine] = (
            int(hit), units if hit else 0)

    def pass_end(self, cycle, engine):
        state = self.passes.pop(engine)
        port = state["port"]
        update = cycle + 1
        old = self.bindings[port]
        new = state["read"]
        ended = ended_channels(old, new)
        plans = self._plan(port, update, bindings=lambda channel: [
            (channel in old, channel in ended), (channel in new, False)])
        self._apply(plans)
        self.bindings[port] = new
        for channel in ended:
            self.calendars[port].clear_channel(channel)
        if ended:
            self._delay(update, CHANNEL_CLEAR_SLACK)
        if self.delayed.pop((port, state["frame"]), False):
            self.calendars[port].clear_column(state["frame"] % COLUMNS)
            for channel, frame, units in self.deferred.pop((port, state["frame"] % COLUMNS)):
                self.calendars[port].add(channel, frame, units)


class ForecastBench:
    """Record source, sync and frame counters, configuration and two engines' passes, every clock
    cycle, with the reference followed along every order it allows."""

    def __init__(self, dut, seed, cycle_limit):
        self.dut = dut
        self.rng = random.Random(seed)
        self.variant = int(dut.VARIANT.value)
        self.ports = int(dut.NUM_PORTS.value)
        self.channels = int(dut.FORECAST_CHANNELS.value)
        self.per_engine = self.ports // 2
        self.cycle_limit = cycle_limit
        self.cycle = 0
        self.errors = []
        self.offers = []
        self.offer = None
        self.taken = 0
        self.offered = 0
        self.sync_queue = {}
        self.config_queue = []
        self.engine_ops = [[] for _ in range(ENGINES)]
        self.configs = [FcConfig(0, 0, 0, 0)] * self.ports
        self.frames = [0] * self.ports
        self.observed = [dict.fromkeys(EVENT_NAMES, 0) for _ in range(self.ports)]
        self.reads_checked = 0
        self.hits = 0
        self.forks = 0
        self.in_reset = True
        self.reset_cycles = 0
        self.branches = [UnitReference(self.variant, self.ports, self.channels)]
        self.counts_checked = 0
        self.last_done = -1
        self.pulse_cycle = None
        self.driven = {}

    # Set-up
    async def start(self, frames=None):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start())
        self.frames = list(frames) if frames else [self.rng.randrange(FRAME_MODULO)
                                                   for _ in range(self.ports)]
        self.branches[0].counters = list(self.frames)
        self.idle_inputs()
        dut.i_rst_n.value = 0
        await ClockCycles(dut.i_clk, 3)
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        cocotb.start_soon(self.run())
        await self.wait_init()

    def idle_inputs(self):
        dut = self.dut
        for name in ("i_fc_valid", "i_fc_port", "i_fc_channel", "i_fc_slot", "i_fc_bytes",
                     "i_sync", "i_rd_valid", "i_rd_port", "i_rd_channel", "i_rd_index",
                     "i_rd_frame", "i_pass_start", "i_pass_end", "i_pass_port", "i_pass_frame"):
            getattr(dut, name).value = 0
        dut.i_cfg.value = sum(pack_cfg(config) << (CFG_W * port)
                              for port, config in enumerate(self.configs))
        dut.i_frame_number.value = sum(frame << (FRAME_W * port)
                                       for port, frame in enumerate(self.frames))
        self.driven = {}

    def put(self, name, value):
        """Write an input of the cycle driver, skipping a write of the value it already holds."""
        if self.driven.get(name) != value:
            getattr(self.dut, name).value = value
            self.driven[name] = value

    async def wait_init(self):
        """The sweep writes every entry of a port, FORECAST_CHANNELS x 32 clock cycles."""
        bound = COLUMNS * self.channels + 64
        waited = 0
        while not int(self.dut.o_init_done.value):
            await FallingEdge(self.dut.i_clk)
            waited += 1
            assert waited <= bound, f"init sweep still running after {waited} clock cycles"
        self.in_reset = False
        self.dut._log.info("init sweep done after %d clock cycles", waited)
        return waited

    def reference_reset(self):
        self.branches = [UnitReference(self.variant, self.ports, self.channels)]
        for branch in self.branches:
            branch.counters = list(self.frames)
        self.observed = [dict.fromkeys(EVENT_NAMES, 0) for _ in range(self.ports)]
        self.configs = [FcConfig(0, 0, 0, 0)] * self.ports

    # Stimulus requests, taken by the cycle driver
    def set_config(self, port, enable=1, slot_log2=0, epoch=0, overhead=0):
        self.config_queue.append((port, FcConfig(enable, slot_log2, epoch % FRAME_MODULO,
                                                 overhead)))

    def sync(self, port, delay=1):
        self.sync_queue.setdefault(self.cycle + delay, []).append(port)

    def engine_pass(self, port, frame, pairs, gaps=0.0, stretch=0):
        """Queue a pass of `port` for `frame` reading every (channel, index) pair."""
        engine = port // self.per_engine
        ops = []
        for number, (channel, index) in enumerate(pairs):
            ops.append(("read", port, channel, index, frame, number == 0))
            if gaps and self.rng.random() < gaps:
                ops.append(None)
        if not pairs:
            ops.append(("start", port, frame))
        ops.extend([None] * (1 + stretch))
        ops.append(("end", port, frame))
        self.engine_ops[engine].extend(ops)

    def record(self, port, channel, slot, nbytes):
        self.offers.append((port, channel, slot % FRAME_MODULO, nbytes))

    def gap(self, cycles):
        self.offers.extend([None] * cycles)

    def counter(self, port):
        return self.frames[port]

    # Cycle driver
    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.i_clk)
            self.cycle += 1
            if self.cycle > self.cycle_limit:
                self.errors.append(f"cycle watchdog: {self.cycle_limit} clock cycles passed")
                raise AssertionError(self.errors[-1])
            if self.cycle == self.pulse_cycle:
                self.start_pulse()
                continue
            if not int(dut.i_rst_n.value):
                if self.pulse_cycle is not None and self.cycle == self.pulse_cycle + 1:
                    # End the reset pulse after one clock edge
                    dut.i_rst_n.value = 1
                    self.pulse_cycle = None
                    continue
                # Checked from the first clock edge that samples the reset on
                self.reset_cycles += 1
                if self.reset_cycles > 1 and int(dut.o_fc_ready.value):
                    self.errors.append(f"cycle {self.cycle}: o_fc_ready high during reset")
                continue
            self.reset_cycles = 0
            self.sample()
            self.drive()

    def start_pulse(self):
        """Hold the reset for one clock edge; whatever was in flight is dropped."""
        self.dut.i_rst_n.value = 0
        self.in_reset = True
        self.offers = []
        self.offer = None
        self.engine_ops = [[] for _ in range(ENGINES)]
        self.sync_queue = {}
        self.config_queue = []
        self.reference_reset()
        self.idle_inputs()

    def sample(self):
        dut = self.dut
        events = int(dut.o_events.value)
        # Count the events of the ports that have one
        port = 0
        while events:
            bits = events & ((1 << len(EVENT_NAMES)) - 1)
            for number, name in enumerate(EVENT_NAMES):
                self.observed[port][name] += bits >> number & 1
            events >>= len(EVENT_NAMES)
            port += 1
        hits = int(dut.o_rd_hit.value)
        units = int(dut.o_rd_units.value)
        for engine in range(ENGINES):
            got = (hits >> engine & 1, units >> (UNIT_W * engine) & 0xFFFF)
            keep = [branch for branch in self.branches
                    if branch.expected.get(self.cycle, {}).get(engine, got) == got]
            expected = [branch.expected.get(self.cycle, {}).get(engine) for branch in self.branches]
            if any(value is not None for value in expected):
                self.reads_checked += 1
                self.hits += got[0]
                if not keep:
                    self.errors.append(f"cycle {self.cycle}: engine {engine} read hit/units "
                                       f"{got}, expected {sorted(set(map(str, expected)))}")
                else:
                    self.branches = keep
            elif got != (0, 0) and got[0]:
                self.errors.append(f"cycle {self.cycle}: engine {engine} hit {got} with no read")
        for branch in self.branches:
            branch.expected.pop(self.cycle, None)
        self.compare_counts()

    def compare_counts(self):
        if any(branch.in_flight() for branch in self.branches):
            return
        done = max(branch.done for branch in self.branches)
        if self.cycle <= done + PULSE_SLACK or self.last_done == done:
            return
        self.last_done = done
        keep = [branch for branch in self.branches if branch.events == self.observed]
        self.counts_checked += 1
        if not keep:
            self.errors.append(f"cycle {self.cycle}: event counts {self.observed}, expected "
                               f"{self.branches[0].events}")
            for branch in self.branches:
                branch.events = copy.deepcopy(self.observed)
        else:
            self.branches = keep

    def each(self, action):
        """Apply one event to every branch, forking a branch whose outcome the order leaves
        open."""
        work = list(self.branches)
        result = []
        while work:
            branch = work.pop(0)
            try:
                action(branch)
                result.append(branch)
            except Fork as fork:
                self.forks += 1
                for choice in range(fork.count):
                    other = copy.deepcopy(branch)
                    other.choices[fork.record] = choice
                    work.append(other)
        if len(result) > MAX_BRANCHES:
            raise AssertionError(f"cycle {self.cycle}: {len(result)} reference branches")
        self.branches = result

    def drive(self):
        dut = self.dut
        cycle = self.cycle
        if any(branch.pending for branch in self.branches):
            self.each(lambda branch: branch.advance(cycle))

        # Configuration
        changed = False
        for port, config in self.config_queue:
            self.configs[port] = config
            changed = True
            self.each(lambda branch, port=port, config=config: branch.config(cycle, port, config))
        self.config_queue = []
        if changed:
            dut.i_cfg.value = sum(pack_cfg(config) << (CFG_W * port)
                                  for port, config in enumerate(self.configs))

        # Syncs; the counter takes its new value in the next clock cycle
        syncing = self.sync_queue.pop(cycle, [])
        self.put("i_sync", sum(1 << port for port in syncing))
        self.put("i_frame_number", sum(frame << (FRAME_W * port)
                                       for port, frame in enumerate(self.frames)))
        for port in syncing:
            self.each(lambda branch, port=port: branch.sync(cycle, port))
            self.frames[port] = (self.frames[port] + 1) % FRAME_MODULO

        # Engine passes
        fields = dict(i_rd_valid=0, i_rd_port=0, i_rd_channel=0, i_rd_index=0, i_rd_frame=0,
                      i_pass_start=0, i_pass_end=0, i_pass_port=0, i_pass_frame=0)
        for engine in range(ENGINES):
            op = self.engine_ops[engine].pop(0) if self.engine_ops[engine] else None
            if op is None:
                continue
            kind, port = op[0], op[1]
            if kind == "start" or (kind == "read" and op[5]):
                frame = op[2] if kind == "start" else op[4]
                fields["i_pass_start"] |= 1 << engine
                fields["i_pass_port"] |= port << (PORT_W * engine)
                fields["i_pass_frame"] |= frame << (FRAME_W * engine)
                self.each(lambda branch, e=engine, p=port, f=frame: branch.pass_start(e, p, f))
            if kind == "read":
                _, port, channel, index, frame, _ = op
                fields["i_rd_valid"] |= 1 << engine
                fields["i_rd_port"] |= port << (PORT_W * engine)
                fields["i_rd_channel"] |= channel << (CHANNEL_W * engine)
                fields["i_rd_index"] |= index << (LOCAL_W * engine)
                fields["i_rd_frame"] |= frame << (FRAME_W * engine)
                fields["i_pass_port"] |= port << (PORT_W * engine)
                fields["i_pass_frame"] |= frame << (FRAME_W * engine)
                self.each(lambda branch, e=engine, p=port, c=channel, i=index, f=frame:
                          branch.read(cycle, e, p, c, i, f))
            if kind == "end":
                fields["i_pass_end"] |= 1 << engine
                fields["i_pass_port"] |= port << (PORT_W * engine)
                fields["i_pass_frame"] |= op[2] << (FRAME_W * engine)
                self.each(lambda branch, e=engine: branch.pass_end(cycle, e))
        for name, value in fields.items():
            self.put(name, value)

        # Record offer, held until taken
        if self.offer is None and self.offers:
            self.offer = self.offers.pop(0)
            if self.offer is not None:
                self.offered += 1
        if self.offer is None:
            dut.i_fc_valid.value = 0
            return
        port, channel, slot, nbytes = self.offer
        ready = int(dut.o_fc_ready.value)
        if ready and not int(dut.o_init_done.value):
            self.errors.append(f"cycle {self.cycle}: o_fc_ready high before the init sweep ends")
        dut.i_fc_valid.value = 1
        dut.i_fc_port.value = port
        dut.i_fc_channel.value = channel
        dut.i_fc_slot.value = slot
        dut.i_fc_bytes.value = nbytes
        if ready:
            self.taken += 1
            self.offer = None
            self.each(lambda branch: branch.take(cycle, port, channel, slot, nbytes))

    async def drain(self, limit=20000):
        waited = 0
        # A record applied at an event still has its write bound to run
        while (self.offers or self.offer is not None or any(self.engine_ops)
               or self.sync_queue or self.config_queue
               or any(branch.in_flight() for branch in self.branches)
               or self.cycle <= max(branch.done for branch in self.branches)):
            await FallingEdge(self.dut.i_clk)
            waited += 1
            assert waited <= limit, "bench did not drain"
        await ClockCycles(self.dut.i_clk, PULSE_SLACK + 4)

    async def cycles(self, count):
        await ClockCycles(self.dut.i_clk, count)

    def reference(self):
        return self.branches[0]

    def finish(self, name):
        self.dut._log.info("%s: %d records taken, %d reads checked (%d hits), %d count checks, "
                           "%d forks, %d branches left, events %s", name, self.taken,
                           self.reads_checked, self.hits, self.counts_checked, self.forks,
                           len(self.branches), self.observed[:2])
        if self.errors:
            for line in self.errors[:20]:
                self.dut._log.error(line)
            raise AssertionError(f"{len(self.errors)} mismatches, first: {self.errors[0]}")


# Helpers shared by the tests
def owner_table(bench, port, count, rng):
    """Distinct channels bound to distinct local indices."""
    channels = rng.sample(range(bench.channels), min(count, bench.channels))
    indices = rng.sample(range(64), len(channels))
    return dict(zip(channels, indices))


async def frame_step(bench, port, table, stretch=0):
    """Sync a port, then run the pass of the frame that sync queued, reading `table`. The frame
    lasts long enough for the column clear of its sync, as a real frame does many times over."""
    bench.sync(port)
    await bench.cycles(3)
    frame = bench.counter(port)
    pairs = sorted(table.items())
    bench.rng.shuffle(pairs)
    bench.engine_pass(port, frame, pairs, gaps=0.3, stretch=stretch)
    await bench.cycles(COLUMN_CLEAR_SLACK * bench.channels + 16)


async def bind(bench, port, table):
    """Learn `table` with one pass and let the clears end."""
    await frame_step(bench, port, table)
    await bench.drain()
    await bench.cycles(4 * COLUMNS)


# Tests
@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_shares_on_every_slot_length(dut):
    """Records of every slot length, random bytes and overheads, read back by passes."""
    bench = ForecastBench(dut, 11, 400000)
    await bench.start()
    rng = bench.rng
    port = bench.ports - 1
    table = owner_table(bench, port, 6, rng)
    for slot_log2 in range(4):
        bench.set_config(port, 1, slot_log2, rng.randrange(FRAME_MODULO), rng.randrange(40))
        await bench.cycles(4)
        await bind(bench, port, table)
        length = 1 << slot_log2
        for _ in range(12):
            channel = rng.choice(list(table))
            counter = bench.counter(port)
            epoch = bench.reference().configs[port].epoch
            target = (counter + rng.randrange(2, 30 - length)) % FRAME_MODULO
            slot = ((target - epoch) % FRAME_MODULO) >> slot_log2
            bench.record(port, channel, slot, rng.choice([0, 1, 3, 4, 1001, rng.randrange(1 << 20)]))
            bench.gap(rng.randrange(3))
        await bench.drain()
        for _ in range(32):
            await frame_step(bench, port, table)
            await bench.drain()
    bench.finish("shares")
    assert bench.hits > 20, f"only {bench.hits} forecast hits"


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_boundaries_and_saturation(dut):
    """Late, too old and beyond the horizon at their edges; saturation and the largest count."""
    bench = ForecastBench(dut, 12, 400000)
    await bench.start(frames=[65530] * int(dut.NUM_PORTS.value))
    port = 0
    table = {3: 7, bench.channels - 1: 1}
    bench.set_config(port, 1, 0, 0, 5)
    await bench.cycles(4)
    await bind(bench, port, table)
    counter = bench.counter(port)
    for offset in (-6, -5, -4, -1, 0, 1, 2, 31, 32, 33, 20000):
        bench.record(port, 3, counter + offset, 400)
    if bench.ports < 16:
        bench.record(bench.ports, 3, counter + 2, 400)
    bench.record(port, 3, counter + 5, (1 << BYTES_W) - 1)
    for _ in range(3):
        bench.record(port, bench.channels - 1, counter + 6, 4 * 30000)
    bench.record(port, bench.channels - 1, counter + 7, 0)
    if bench.channels < 64:
        bench.record(port, bench.channels, counter + 8, 40)
    bench.record(port, 5, counter + 8, 40)
    await bench.drain()
    events = bench.reference().events[port]
    assert events["refused_old"] == 2 and events["refused_horizon"] == 3, events
    assert events["late_share"] == 3, events
    # Eight-frame slots: first frame 4 before the counter passes, 5 before is too old, last frame
    # 31 ahead passes and 32 ahead is beyond the horizon
    for first in (-4, -5, 24, 25):
        bench.set_config(port, 1, 3, (counter + first) % FRAME_MODULO, 0)
        await bench.cycles(4)
        bench.record(port, 3, 0, 8 * 40)
        await bench.drain()
    for _ in range(34):
        await frame_step(bench, port, table)
        await bench.drain()
    bench.finish("boundaries")
    events = bench.reference().events[port]
    assert events["refused_old"] == 3 and events["refused_horizon"] == 4, events


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_record_around_a_sync(dut):
    """A record for the first open frame one clock cycle before, in and after a sync, and at the
    edge of the write bound; either side only inside the bound."""
    bench = ForecastBench(dut, 13, 400000)
    await bench.start()
    port = 0
    table = {2: 9}
    bench.set_config(port, 1, 0, 0, 0)
    await bench.cycles(4)
    await bind(bench, port, table)
    for lead in (WRITE_BOUND + 1, WRITE_BOUND, 1, 0, -1):
        counter = bench.counter(port)
        late_before = bench.reference().events[port]["late_share"]
        forks_before = bench.forks
        # The record is offered so that it is taken `lead` clock cycles before the sync
        bench.gap(2)
        bench.record(port, 2, counter + 1, 40)
        bench.sync(port, delay=lead + 3)
        await bench.drain()
        bench.engine_pass(port, bench.counter(port), sorted(table.items()))
        await bench.drain()
        late = bench.reference().events[port]["late_share"] - late_before
        forked = bench.forks > forks_before
        dut._log.info("record %d clock cycles before a sync: %d late, %s", lead, late,
                      "either side allowed" if forked else "one side only")
        if lead > WRITE_BOUND:
            assert late == 0 and not forked
        if lead <= 0:
            assert late == 1 and not forked
        await frame_step(bench, port, table)
        await bench.drain()
        await frame_step(bench, port, table)
        await bench.drain()
    bench.finish("around a sync")


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_pass_across_a_sync_at_the_largest_lead(dut):
    """A pass of frame n still reading at sync n keeps its column, and the share for frame n + 32,
    which opens at that sync, waits for the clear at the end of the pass."""
    bench = ForecastBench(dut, 18, 400000)
    await bench.start()
    port = bench.ports - 1
    engine = port // bench.per_engine
    table = {2: 9, 4 % bench.channels: 11}
    bench.set_config(port, 1, 0, 0, 0)
    await bench.cycles(4)
    await bind(bench, port, table)
    frame = (bench.counter(port) + 1) % FRAME_MODULO
    for channel in table:
        bench.record(port, channel, frame, 4 * 300)
    await bench.drain()
    bench.sync(port)
    await bench.drain()

    # The pass of the frame reads one channel before its sync and one after
    bench.engine_ops[engine].extend([("read", port, 2, 9, frame, True)] + [None] * 80
                                    + [("read", port, 4 % bench.channels, 11, frame, False),
                                       None, ("end", port, frame)])
    bench.sync(port, delay=12)
    bench.gap(14)
    bench.record(port, 2, frame + 32, 4 * 77)
    await bench.drain()
    for _ in range(33):
        await frame_step(bench, port, table)
        await bench.drain()
    bench.finish("largest lead")
    assert bench.hits >= 3, f"only {bench.hits} hits"


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_bindings_owner_changes_and_disables(dut):
    """Bound, unbound and rebound channels, owner changes, disables and the clears they make."""
    bench = ForecastBench(dut, 14, 600000)
    await bench.start()
    rng = bench.rng
    port = bench.per_engine
    bench.set_config(port, 1, 1, 0, 3)
    await bench.cycles(4)
    table = owner_table(bench, port, 4, rng)
    for round_number in range(10):
        # Records for every channel of the table and one unbound
        counter = bench.counter(port)
        for channel in list(table) + [rng.randrange(bench.channels)]:
            bench.record(port, channel, (counter + rng.randrange(2, 20)) >> 1, rng.randrange(4000))
        await bench.drain()
        change = rng.randrange(4)
        if change == 0 and table:
            table.pop(rng.choice(list(table)))
        elif change == 1 and table:
            channel = rng.choice(list(table))
            table[channel] = (table[channel] + 1 + rng.randrange(60)) % 64
        elif change == 2:
            free = [channel for channel in range(bench.channels) if channel not in table]
            if free:
                table[rng.choice(free)] = rng.randrange(64, 128)
        else:
            bench.set_config(port, 0, 1, 0, 3)
            await bench.cycles(rng.choice([1, 5, 300]))
            bench.set_config(port, 1, 1, 0, 3)
            await bench.cycles(2 * COLUMNS * bench.channels + 64)
        for _ in range(3):
            await frame_step(bench, port, table)
            await bench.drain()
        dut._log.info("round %d: table %s", round_number, table)
    bench.finish("bindings")


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_random_traffic_every_port(dut):
    """Random records without backpressure gaps on every port, syncs and passes of both
    engines, with the column of each frame cleared after its pass."""
    bench = ForecastBench(dut, 15, 2000000)
    await bench.start()
    rng = bench.rng
    tables = {}
    for port in range(bench.ports):
        bench.set_config(port, 1, rng.randrange(4), rng.randrange(FRAME_MODULO), rng.randrange(8))
        tables[port] = owner_table(bench, port, 3, rng)
    await bench.cycles(4)
    for port in range(bench.ports):
        await frame_step(bench, port, tables[port])
        await bench.drain()
    for step in range(60):
        port = rng.randrange(bench.ports)
        config = bench.reference().configs[port]
        counter = bench.counter(port)
        for _ in range(rng.randrange(1, 12)):
            target = rng.randrange(FRAME_MODULO) if rng.random() < 0.1 else (
                counter + rng.randrange(2, 28)) % FRAME_MODULO
            slot = ((target - config.epoch) % FRAME_MODULO) >> config.slot_log2
            channel = rng.choice(list(tables[port]) + [rng.randrange(1 << CHANNEL_W)])
            bench.record(port, channel, slot, rng.randrange(1 << rng.choice([4, 12, 24])))
            if rng.random() < 0.3:
                bench.gap(rng.randrange(4))
        await bench.drain()
        await frame_step(bench, port, tables[port])
        await bench.drain()
    bench.finish("random traffic")


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_throughput_at_slot_length_8(dut):
    """Every port at a slot length of 8: at least one record every 32 clock cycles, measured."""
    bench = ForecastBench(dut, 16, 800000)
    await bench.start()
    rng = bench.rng
    tables = {}
    for port in range(bench.ports):
        bench.set_config(port, 1, 3, 0, 1)
        tables[port] = owner_table(bench, port, 2, rng)
    await bench.cycles(4)
    for port in range(bench.ports):
        await frame_step(bench, port, tables[port])
        await bench.drain()
    count = 256
    for number in range(count):
        port = number % bench.ports
        counter = bench.counter(port)
        slot = ((counter + 9) % FRAME_MODULO) >> 3
        bench.record(port, rng.choice(list(tables[port])), slot, rng.randrange(1 << 16))
    start = bench.cycle
    first = bench.taken
    while bench.taken - first < count:
        await FallingEdge(dut.i_clk)
        assert bench.cycle - start < 64 * count, "records stopped being taken"
    cycles = bench.cycle - start
    await bench.drain()
    per_record = cycles / count
    dut._log.info("throughput: %d records in %d clock cycles, %.1f clock cycles a record at a "
                  "slot length of 8 (target at most 32)", count, cycles, per_record)
    bench.finish("throughput")
    assert per_record <= 32, f"{per_record:.1f} clock cycles a record, above 32"


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_reset_in_mid_traffic(dut):
    """Reset while records stream and a pass reads; a record offered in the first clock cycle
    after reset waits for the init sweep, and nothing written before the reset survives."""
    bench = ForecastBench(dut, 17, 800000)
    await bench.start()
    rng = bench.rng
    port = 1 % bench.ports
    table = {1: 4, 6 % bench.channels: 5}
    bench.set_config(port, 1, 0, 0, 2)
    await bench.cycles(4)
    await bind(bench, port, table)
    counter = bench.counter(port)
    for _ in range(20):
        bench.record(port, rng.choice(list(table)), counter + rng.randrange(2, 20), 400)
    await bench.cycles(37)

    # Reset in mid-traffic
    dut.i_rst_n.value = 0
    bench.in_reset = True
    await bench.cycles(5)
    bench.offers = [(port, 1, counter + 3, 40)]
    bench.offer = None
    bench.engine_ops = [[] for _ in range(ENGINES)]
    bench.sync_queue = {}
    bench.config_queue = []
    bench.reference_reset()
    bench.set_config(port, 1, 0, 0, 2)
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    bench.offer = bench.offers.pop(0)
    dut.i_fc_valid.value = 1
    dut.i_fc_port.value, dut.i_fc_channel.value, dut.i_fc_slot.value, dut.i_fc_bytes.value = (
        bench.offer)
    await bench.wait_init()
    await bench.drain()
    # Bindings were emptied: the record is refused as unbound
    assert bench.reference().events[port]["refused_unbound"] == 1
    await bind(bench, port, table)
    bench.record(port, 1, bench.counter(port) + 2, 40)
    await bench.drain()
    for _ in range(4):
        await frame_step(bench, port, table)
        await bench.drain()
    bench.finish("reset")
    assert bench.hits >= 1


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_one_cycle_reset_behind_two_reads(dut):
    """A reset held for one clock edge right behind two hitting reads of a pass; neither read
    answers after the reset, and the unit works again after its init sweep."""
    bench = ForecastBench(dut, 19, 400000)
    await bench.start()
    port = 0
    engine = port // bench.per_engine
    table = {2: 9, 5: 3}
    pairs = sorted(table.items())
    bench.set_config(port, 1, 0, 0, 0)
    await bench.cycles(4)
    await bind(bench, port, table)
    frame = (bench.counter(port) + 2) % FRAME_MODULO
    for channel in table:
        bench.record(port, channel, frame, 4 * 50)
    await bench.drain()

    # Read both channels back to back once without a reset, so both reads are known to hit
    hits_before = bench.hits
    bench.engine_pass(port, frame, pairs)
    await bench.drain()
    await bench.cycles(READ_LATENCY + 2)
    assert bench.hits - hits_before == 2, f"{bench.hits - hits_before} hits of 2 reads"

    # The same reads again, with the reset sampled on the clock edge after the second
    await RisingEdge(dut.i_clk)
    first = bench.cycle + 1
    bench.engine_ops[engine].extend([("read", port, *pairs[0], frame, True),
                                     ("read", port, *pairs[1], frame, False)])
    bench.pulse_cycle = first + 2
    await bench.cycles(4)
    assert bench.pulse_cycle is None, "the reset pulse was not given"
    await bench.wait_init()
    bench.set_config(port, 1, 0, 0, 0)
    await bench.cycles(4)
    await bind(bench, port, table)
    bench.record(port, 2, bench.counter(port) + 2, 40)
    await bench.drain()
    hits_before = bench.hits
    for _ in range(4):
        await frame_step(bench, port, table)
        await bench.drain()
    bench.finish("one-cycle reset")
    assert bench.hits > hits_before, "no hit after the reset"


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_first_sync_after_reset_at_frame_zero(dut):
    """A sync of frame 0 with no pass since reset clears its column at once: a record for the
    frame that sync opens, taken as a long first pass ends, is read back right after its write
    bound."""
    bench = ForecastBench(dut, 20, 400000)
    await bench.start(frames=[0] * int(dut.NUM_PORTS.value))
    port = 0
    engine = port // bench.per_engine
    channel, index = 3, 6
    bench.set_config(port, 1, 0, 0, 0)
    await bench.cycles(4)
    bench.sync(port)
    await bench.cycles(3)

    # A first pass that outlasts the clear of that sync, and a record offered in the clock cycle
    # after it ends, which sees the binding the pass learned
    await RisingEdge(dut.i_clk)
    stretch = 4 * bench.channels + 40
    bench.engine_pass(port, bench.counter(port), [(channel, index)], stretch=stretch)
    opened = COLUMNS
    bench.gap(3 + stretch)
    bench.record(port, channel, opened, 4 * 50)
    taken = bench.taken
    while bench.taken == taken:
        await RisingEdge(dut.i_clk)
        assert bench.cycle < 4000, "the record was not taken"

    # Read the new frame one clock cycle after the write bound of the record
    hits_before = bench.hits
    bench.engine_ops[engine].extend([None] * WRITE_BOUND)
    bench.engine_pass(port, opened, [(channel, index)])
    await bench.drain()
    await bench.cycles(READ_LATENCY + 2)
    bench.finish("first sync at frame zero")
    assert bench.hits - hits_before == 1, f"{bench.hits - hits_before} hits of 1 read"
