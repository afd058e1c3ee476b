"""Lean top-level bench for the deadline and utilization tests."""

import logging
import random
import time

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer
from cocotb.utils import get_sim_time

from cqenv import build_params
from cqenv.averaging import AveragingWindow, WindowModel
from cqenv.profiles import PROFILES, pack_profiles, ploamu_at
from cqenv.invariants import list_violations
from cqmodel import FrameList, Header, SlaEntry
from cqmodel import regs

CLOCK_PERIOD_PS = 2352
FRAME_CYCLES = 53125
COMMAND_CYCLES = 128
OCCUPANCY_W = 24
REPORT_SPACING = 3
DRIVEN_INPUTS = ("i_frame_sync", "i_desc_valid", "i_desc_alloc_id", "i_desc_length", "i_desc_idle",
                 "i_desc_header_error", "i_desc_burst_start", "i_desc_burst_end", "i_desc_lost",
                 "i_dbru_valid", "i_dbru_alloc_id", "i_dbru_occupancy", "i_dbru_crc_error")


class LeanAxiLite:
    """AXI4-Lite master that drives at falling edges and samples in the settled phase before the
    rising edge. Writes go back to back; one access runs at a time."""

    def __init__(self, dut):
        self.clock = dut.i_clk
        self.inputs = {name: getattr(dut, "i_axi_" + name) for name in
                       ("awaddr", "awvalid", "wdata", "wstrb", "wvalid", "bready", "araddr",
                        "arvalid", "rready")}
        self.outputs = {name: getattr(dut, "o_axi_" + name) for name in
                        ("awready", "wready", "bvalid", "bresp", "arready", "rvalid", "rdata",
                         "rresp")}
        self.driven = {}
        for name, value in (("awaddr", 0), ("awvalid", 0), ("wdata", 0), ("wstrb", 0xF),
                            ("wvalid", 0), ("bready", 1), ("araddr", 0), ("arvalid", 0),
                            ("rready", 1)):
            self._drive(name, value)

    def _drive(self, name, value):
        if self.driven.get(name) != value:
            self.inputs[name].value = value
            self.driven[name] = value

    def _high(self, name):
        return str(self.outputs[name].value) == "1"

    async def _falling_edge(self):
        # Start in the current cycle when already at its falling edge
        if int(get_sim_time("ps")) % CLOCK_PERIOD_PS != CLOCK_PERIOD_PS // 2:
            await FallingEdge(self.clock)

    async def write_many(self, writes):
        """Write [(address, data)] with all four strobes; return the responses in order."""
        await self._falling_edge()
        count = len(writes)
        addresses = data = 0
        responses = []
        while len(responses) < count:
            self._drive("awvalid", int(addresses < count))
            if addresses < count:
                self._drive("awaddr", writes[addresses][0])
            self._drive("wvalid", int(data < count))
            if data < count:
                self._drive("wdata", writes[data][1])
            await ReadOnly()
            address_taken = addresses < count and self._high("awready")
            data_taken = data < count and self._high("wready")
            response = int(self.outputs["bresp"].value) if self._high("bvalid") else None
            await FallingEdge(self.clock)
            addresses += address_taken
            data += data_taken
            if response is not None:
                responses.append(response)
        self._drive("awvalid", 0)
        self._drive("wvalid", 0)
        return responses

    async def read(self, address):
        """Read one word; return (data, response)."""
        await self._falling_edge()
        self._drive("araddr", address)
        self._drive("arvalid", 1)
        while True:
            await ReadOnly()
            taken = self._high("arready")
            answer = None
            if self._high("rvalid"):
                answer = (int(self.outputs["rdata"].value), int(self.outputs["rresp"].value))
            await FallingEdge(self.clock)
            if taken:
                self._drive("arvalid", 0)
            if answer is not None:
                return answer


class DeadlineBench:
    """Clock, reset, register access and list capture, with Python woken only when needed."""

    def __init__(self, dut, seed, forecasts=False):
        self.dut = dut
        self.log = logging.getLogger("cocotb.deadline")
        self.log.setLevel(logging.INFO)
        self.rng = random.Random(seed)
        self.params = build_params(dut)
        self.ports = self.params.num_ports

        # Model that takes every computation as finished one cycle after it starts
        self.model = WindowModel(self.params, latency_min=0, latency_max=1)
        self.window = AveragingWindow(self.params, self.log)
        self.failures = []
        self.commands = 0
        self.command_polls = 0
        self.command_cycles_max = 0
        self.poll_busy = {}
        self.poll_done = {}
        self.started = time.monotonic()

        # With `forecasts`, every channel of every port forecasts a grant in every frame
        self.forecasts = forecasts
        self.forecast_bytes = {port: {} for port in range(self.ports)}
        self.forecast_task = None
        self.forecasts_sent = 0
        self.syncs = 0

    # Failures, collected and raised at the end
    def check(self, condition, message):
        if not condition:
            self.failures.append(message)
            if len(self.failures) <= 20:
                self.log.error(message)
        return condition

    def finish(self):
        for problem in self.window.finish():
            self.check(False, f"averaging window at the end: {problem}")
        assert not self.failures, f"{len(self.failures)} failures, first: {self.failures[:5]}"

    def cycle(self):
        """Index of the last rising edge."""
        return int(get_sim_time("ps")) // CLOCK_PERIOD_PS

    def elapsed(self):
        return time.monotonic() - self.started

    # Waits that do not wake Python every cycle
    async def wait_cycles(self, count):
        """Return at a falling edge `count` clock cycles on."""
        await self.wait_until(self.cycle() + count)

    async def wait_until(self, cycle):
        """Return at the falling edge ahead of rising edge `cycle` + 1, at once if it has passed."""
        now = int(get_sim_time("ps"))
        target = cycle * CLOCK_PERIOD_PS + CLOCK_PERIOD_PS // 2
        if now >= target:
            return
        if target - now > CLOCK_PERIOD_PS // 2:
            await Timer(target - now - CLOCK_PERIOD_PS // 4, "ps")
        await FallingEdge(self.dut.i_clk)

    async def watchdog(self, limit):
        await Timer(limit * CLOCK_PERIOD_PS, "ps")
        raise TimeoutError(f"watchdog: test still running after {limit} clock cycles")


    async def start(self, watchdog_cycles):
        dut = self.dut
        for name in DRIVEN_INPUTS:
            getattr(dut, name).value = 0
        if hasattr(dut, "i_desc_profile"):
            dut.i_desc_profile.value = 0
        if self.forecasts:
            dut.i_fc_valid.value = 0
        dut.i_list_ready.value = (1 << self.ports) - 1
        dut.i_rst_n.value = 0

        # Start the clock on a whole period, as the cycle arithmetic assumes. A test that follows
        # another in the same run can start half a period off.
        offset = int(get_sim_time("ps")) % CLOCK_PERIOD_PS
        if offset:
            await Timer(CLOCK_PERIOD_PS - offset, "ps")
        cocotb.start_soon(Clock(dut.i_clk, CLOCK_PERIOD_PS, "ps").start())
        self.watchdog_task = cocotb.start_soon(self.watchdog(watchdog_cycles))
        await self.wait_cycles(4)
        self.master = LeanAxiLite(dut)
        await self.wait_cycles(8)
        dut.i_rst_n.value = 1
        release = self.cycle()

        # Wait for the init sweep within its bound
        bound = self.params.init_bound()
        await self.wait_cycles(bound // 2)
        while not (await self.read(regs.STATUS)) & 1:
            if not self.check(self.cycle() - release <= bound + 64,
                              f"init_done still low {self.cycle() - release} cycles after reset"):
                break
            await self.wait_cycles(4)
        self.check(self.cycle() - release <= bound + 16,
                   f"init_done seen {self.cycle() - release} cycles after reset, bound {bound}")
        self.model.finish_init()
        self.log.info(f"build {self.params}: init done {self.cycle() - release} cycles after reset")

    # Plain register access, mirrored into the model
    async def write(self, address, data):
        response, = await self.master.write_many([(address, int(data))])
        expected = self.model.axi_write(address, data, 0xF, self.cycle())
        self.check(response == expected,
                   f"write {address:#05x}: response {response}, expected {expected}")

    async def read(self, address):
        value, response = await self.master.read(address)
        self.check(response == 0, f"read {address:#05x}: response {response}")
        return value

    async def read_checked(self, address):
        """Read and compare with the model under its mask."""
        value = await self.read(address)
        _, expected, mask = self.model.axi_read(address, self.cycle())
        self.check((value ^ expected) & mask == 0,
                   f"read {address:#05x}: {value:#010x}, expected {expected:#010x}")
        return value

    # Table command: data words and command back to back, then poll until done
    async def command(self, table, operation, port, index, words):
        writes = [(regs.TBL_DATA[word], value) for word, value in enumerate(words)
                  if value is not None]
        writes.append((regs.TBL_CMD, regs.table_command(table, operation, port, index)))
        responses = await self.master.write_many(writes)
        issued = self.cycle()
        for (address, value), response in zip(writes, responses):
            self.check(response == 0, f"write {address:#05x}: response {response}")
            self.model.axi_write(address, value, 0xF, issued)
        expected = self.model.tbl_result

        # Start polling where the earlier commands of this kind place the end of busy
        kind = (table, operation)
        first_poll = self.first_poll(kind)
        await self.wait_until(issued + first_poll)
        while True:
            polled = self.cycle() - issued
            status = await self.read(regs.TBL_STATUS)
            self.command_polls += 1
            if not status & 1:
                break
            self.poll_busy[kind] = max(self.poll_busy.get(kind, -1), polled)
            if not self.check(self.cycle() - issued <= COMMAND_CYCLES + 16,
                              f"table command {table}/{operation} port {port} index {index} "
                              f"busy {self.cycle() - issued} cycles"):
                break
        self.commands += 1
        self.command_cycles_max = max(self.command_cycles_max, self.cycle() - issued)
        if not status & 1:
            self.poll_done[kind] = min(self.poll_done.get(kind, polled), polled)
        result = (status >> 4) & 0xF
        self.check(result == expected,
                   f"table command {table}/{operation} port {port} index {index}: result {result}, "
                   f"expected {expected}")
        self.check(not status >> 8 & 1,
                   f"table command {table}/{operation} port {port} index {index}: "
                   f"written while busy")
        return result

    def first_poll(self, kind):
        """Cycles from a command's issue to its first status poll: one past the latest poll seen
        busy, at most the earliest poll seen done, and at once for a new kind of command."""
        return min(self.poll_busy.get(kind, -1) + 1, self.poll_done.get(kind, COMMAND_CYCLES))

    async def shadow_write(self, port, index, entry):
        value = entry.pack()
        words = [(value >> (32 * word)) & 0xFFFFFFFF for word in range(4)]
        return await self.command(regs.TABLE_SHADOW, regs.OP_WRITE, port, index, words)

    async def map_insert(self, port, alloc_id, index):
        return await self.command(regs.TABLE_MAP, regs.OP_INSERT, port, index, [alloc_id])

    async def onu_write(self, port, onu, profile, ploam):
        return await self.command(regs.TABLE_ONU, regs.OP_WRITE, port, onu, [profile | ploam << 2])

    # Provisioning of every port
    async def provision(self, specs, gaps, onu_config, capacity=None, poll=None, profiles=None):
        """specs[port] lists (index, SlaEntry); onu_config[port] maps ONU to (profile, ploam).
        `capacity` replaces the reset guarantee capacity, the surplus reserve kept at 32, and
        `poll` the reset POLL value. `profiles`, four (shift, fec) pairs, is written to PROFILES
        of every port when given."""
        for port in range(self.ports):
            await self.write(regs.port_register(port, regs.GAPS01), gaps[0] | gaps[1] << 16)
            await self.write(regs.port_register(port, regs.GAPS23), gaps[2] | gaps[3] << 16)
            if profiles is not None:
                await self.write(regs.port_register(port, PROFILES), pack_profiles(profiles))
            if capacity is not None:
                await self.write(regs.port_register(port, regs.GUARANTEE), capacity | 32 << 16)
            if poll is not None:
                await self.write(regs.port_register(port, regs.POLL), poll)
            for onu, (profile, ploam) in sorted(onu_config[port].items()):
                await self.onu_write(port, onu, profile, ploam)
            for index, entry in specs[port]:
                if self.forecasts and index < self.params.fc_channels:
                    self.bind_channel(port, index, entry)
                await self.map_insert(port, entry.alloc_id, index)
                await self.shadow_write(port, index, entry)
            if not specs[port]:
                continue
            self.log.info(f"port {port}: {len(specs[port])} T-CONTs and "
                          f"{len(onu_config[port])} ONUs provisioned by cycle {self.cycle()} "
                          f"({self.commands} commands, {self.command_polls} status polls, "
                          f"longest {self.command_cycles_max} cycles, {self.elapsed():.0f} s)")

    async def commit_all(self):
        ports = (1 << self.ports) - 1
        await self.write(regs.COMMIT, ports)
        check_cycles = self.params.check_cycles
        limit = self.cycle() + check_cycles + 64
        await self.wait_cycles(check_cycles)
        while (await self.read(regs.COMMIT_PENDING)) >> 31 & 1:
            if not self.check(self.cycle() <= limit, f"commit check still running "
                                                     f"{check_cycles + 64} cycles after COMMIT"):
                break
            await self.wait_cycles(8)
        refused = await self.read_checked(regs.COMMIT_REFUSED)
        scaled = await self.read_checked(regs.COMMIT_SCALED)
        self.log.info(f"commit: refused {refused:#06x}, scaled {scaled:#06x}")
        return refused, scaled

    async def enable(self, ports, cycle_log2=0):
        for port in ports:
            if self.forecasts:
                await self.write(regs.port_register(port, regs.SLOT_EPOCH), 0)
                await self.write(regs.port_register(port, regs.FORECAST), 1)
            await self.write(regs.port_register(port, regs.PORT_CTRL), 1 | cycle_log2 << 4)

    # DBRu reports of every port at the closest spacing
    async def report_all(self, reports):
        """Send reports[port], a list of (alloc_id, occupancy), on all ports side by side."""
        dut = self.dut
        ports = self.ports
        id_w = self.params.id_w
        longest = max((len(queue) for queue in reports.values()), default=0)
        await FallingEdge(dut.i_clk)
        for number in range(longest):
            valid = alloc_ids = occupancies = 0
            cycle = self.cycle() + 1
            for port, queue in reports.items():
                if number >= len(queue):
                    continue
                alloc_id, occupancy = queue[number]
                valid |= 1 << port
                alloc_ids |= alloc_id << (id_w * port)
                occupancies |= occupancy << (OCCUPANCY_W * port)
                self.model.dbru(port, cycle, alloc_id, occupancy)
            dut.i_dbru_valid.value = valid
            dut.i_dbru_alloc_id.value = alloc_ids
            dut.i_dbru_occupancy.value = occupancies
            await FallingEdge(dut.i_clk)
            dut.i_dbru_valid.value = 0
            for _ in range(REPORT_SPACING - 1):
                await FallingEdge(dut.i_clk)
        return self.cycle()

    # One sync on every port, then the streamed lists
    async def sync_all(self, beat_limit, enabled, at=None):
        """Pulse every sync in cycle `at` (or the next); return (sync cycle, expected, beats).

        Only the ports in `enabled` may stream.
        """
        dut = self.dut
        ports = self.ports
        if at is None:
            await FallingEdge(dut.i_clk)
        else:
            self.check(self.cycle() < at, f"sync for cycle {at} asked at cycle {self.cycle()}")
            await self.wait_until(at - 1)
        dut.i_frame_sync.value = (1 << ports) - 1
        sync_cycle = self.cycle() + 1
        expected = [self.model.sync(port, sync_cycle) for port in range(ports)]

        # Forecasts for the next frame once the first computation has learned the bindings
        self.syncs += 1
        if self.forecasts and self.syncs > 2:
            if self.forecast_task is not None:
                await self.forecast_task
            slot = (self.model.ports[0].frame_counter + 1) % 65536
            self.forecast_task = cocotb.start_soon(self.send_forecasts(slot))
        beats = {port: [] for port in range(ports)}
        done = set(range(ports)) - set(enabled)
        width = 64 * ports
        for _ in range(beat_limit):
            await FallingEdge(dut.i_clk)
            dut.i_frame_sync.value = 0
            valid = str(dut.o_list_valid.value)
            if "1" not in valid:
                continue
            data = str(dut.o_list_data.value)
            last = str(dut.o_list_last.value)
            for port in range(ports):
                if valid[ports - 1 - port] != "1":
                    continue
                if port not in enabled:
                    self.check(False, f"disabled port {port} streams a beat")
                    continue
                if port in done:
                    self.check(False, f"port {port} streams a beat after its last one")
                    continue
                text = data[width - 64 * (port + 1):width - 64 * port]
                if not self.check(set(text) <= {"0", "1"},
                                  f"port {port} list beat with unknown bits: {text}"):
                    done.add(port)
                    continue
                beats[port].append(int(text, 2))
                if last[ports - 1 - port] == "1":
                    done.add(port)
            if len(done) == ports:
                break
        for port in enabled:
            self.check(port in done, f"port {port}: no last beat within {beat_limit} cycles of "
                                     f"sync at cycle {sync_cycle}")
        return sync_cycle, expected, beats

    def check_list(self, port, sync_cycle, expected, beats, gaps, onu_of, profiles=None):
        """Check one streamed list against the model and the list invariants; return it.
        `profiles` gives the (gap, shift, fec) of the four profiles in force, else `gaps` the
        gaps of profiles without FEC."""
        where = f"port {port} sync at cycle {sync_cycle}"
        if not self.check(beats, f"{where}: no list streamed"):
            return None
        header = Header.unpack(beats[0])
        self.check(beats[0] >> 27 == 0, f"{where}: header bits 63:27 not zero: {beats[0]:#018x}")
        for number, beat in enumerate(beats[1:]):
            self.check(beat >> 50 == 0, f"{where}: record {number} bits 63:50 not zero")
        self.check(header.count == len(beats) - 1,
                   f"{where}: header count {header.count}, {len(beats) - 1} records streamed")
        streamed = FrameList.from_beats(beats)
        if isinstance(expected, FrameList):
            self.check(streamed.header() == expected.header(),
                       f"{where}: header {streamed.header()}, expected {expected.header()}")
            if streamed.records != expected.records:
                first = next((number for number, (seen, wanted) in
                              enumerate(zip(streamed.records, expected.records)) if seen != wanted),
                             min(len(streamed.records), len(expected.records)))
                self.check(False, f"{where}: list {header.frame} differs from the model at record "
                                  f"{first}: seen {streamed.describe(0)}, expected "
                                  f"{expected.describe(0)}; "
                                  f"seen {streamed.records[first:first + 2]}, expected "
                                  f"{expected.records[first:first + 2]}")
        else:
            self.check(False, f"{where}: the model expects no list ({expected})")
        request = getattr(expected, "context", None)
        quiet = (0, 0, 0) if request is None else (request.quiet_start, request.quiet_end,
                                                   request.spill)
        for problem in list_violations(streamed, self.params, gaps, onu_of, *quiet,
                                       profiles=profiles):
            self.check(False, f"{where}: {problem}")
        ploamu_of = None
        if profiles is not None:
            def ploamu_of(record):
                return ploamu_at(self.params, profiles[record.profile][1])
        for problem in self.window.on_list(port, expected, streamed, ploamu_of):
            self.check(False, f"{where}: averaging window: {problem}")
        return streamed

    # Forecast records of every channel, one slot of one frame each
    def bind_channel(self, port, index, entry):
        """Bind channel `index` to the T-CONT, with a forecast above its fixed and assured figures
        so it still takes part in both surplus tiers."""
        entry.channel_valid = 1
        entry.channel = index
        units = entry.fixed_size + entry.assured + entry.nonassured + 64
        # Size 25G/50G forecasts in 16-byte blocks, read as at least `units` quanta at any rate
        bytes_per_unit = (4, 1, 16)[self.params.variant]
        self.forecast_bytes[port][index] = bytes_per_unit * units

    async def send_forecasts(self, slot):
        dut = self.dut
        await FallingEdge(dut.i_clk)
        for port in range(self.ports):
            for channel, nbytes in sorted(self.forecast_bytes[port].items()):
                dut.i_fc_port.value = port
                dut.i_fc_channel.value = channel
                dut.i_fc_slot.value = slot
                dut.i_fc_bytes.value = nbytes
                dut.i_fc_valid.value = 1
                while True:
                    await ReadOnly()
                    taken = str(dut.o_fc_ready.value) == "1"
                    cycle = self.cycle() + 1
                    await FallingEdge(dut.i_clk)
                    if taken:
                        self.model.forecast(port, channel, slot, nbytes, cycle)
                        self.forecasts_sent += 1
                        break
        dut.i_fc_valid.value = 0

    async def check_forecasts(self):
        """Every record taken and counted, none late or refused."""
        if self.forecast_task is not None:
            await self.forecast_task
        await self.wait_until(self.model.fc_done + 16)
        records = 0
        for port in range(self.ports):
            base = regs.utilization_register(port, 0)
            records += await self.read_checked(base + regs.FC_RECORDS)
            for offset in (regs.FC_LATE_SHARES, regs.FC_REFUSED_OLD, regs.FC_REFUSED_HORIZON,
                           regs.FC_REFUSED_UNBOUND, regs.FC_REFUSED_DISABLED):
                value = await self.read_checked(base + offset)
                self.check(value == 0, f"port {port}: forecast counter {offset:#x} reads {value}")
        self.check(records == self.forecasts_sent,
                   f"FC_RECORDS sum to {records}, {self.forecasts_sent} records sent")
        self.log.info(f"{self.forecasts_sent} forecast records taken, every one counted")

    async def wait_first_lists(self, ports, limit):
        """Poll LATENCY_LAST until every port in `ports` has finished a computation."""
        waiting = set(ports)
        while waiting:
            for port in sorted(waiting):
                if await self.read(regs.counter_register(port, regs.LATENCY_LAST)):
                    waiting.discard(port)
            if not waiting or not self.check(self.cycle() < limit,
                                             f"ports {sorted(waiting)}: no computation finished "
                                             f"by cycle {limit}"):
                break
            await self.wait_cycles(64)

    async def counters(self, port):
        values = {}
        for name in ("MISSES", "OVERRUNS", "DEFERRED_BURSTS", "LATENCY_LAST", "LATENCY_MAX",
                     "GRANTED_UNITS", "CAPACITY_UNITS"):
            values[name] = await self.read(regs.counter_register(port, getattr(regs, name)))
        return values


def full_load_population(rng, params, target):
    """Every T-CONT active with a one-frame fixed service, fixed and assured summing to `target`."""
    tconts = params.tconts
    weights = [rng.uniform(0.5, 1.5) for _ in range(tconts)]
    scale = target / sum(weights)
    rates = [max(2, int(weight * scale)) for weight in weights]
    rates[-1] += target - sum(rates)
    alloc_ids = rng.sample(range(0x100, 1 << params.id_w), tconts)
    entries = []
    for index, rate in enumerate(rates):
        fixed_size = rng.randint(1, rate - 1)
        entries.append((index, SlaEntry(
            weight=rng.randrange(256), maximum=rate + rng.randrange(0, rate), nonassured=0,
            assured=rate - fixed_size, fixed_size=fixed_size, fixed_interval=0,
            reporting=rng.randrange(2), onu=index % params.onus, alloc_id=alloc_ids[index],
            active=1)))
    return entries



def surplus_population(rng, params, guarantee_units, occupancy):
    """Every T-CONT active and status-reporting, with a weight and a maximum above its guarantee.

    Fifteen in sixteen T-CONTs hold a guarantee, the fixed sizes and assured figures summing to
    about `guarantee_units`. Odd T-CONTs have a best-effort residual of at most 16 units, so the
    first best-effort round leaves capacity to its later round.
    """
    tconts = params.tconts
    guaranteed = [index % 16 != 15 for index in range(tconts)]
    share = guarantee_units / sum(guaranteed)
    alloc_ids = rng.sample(range(0x100, 1 << params.id_w), tconts)
    entries = []
    reports = []
    for index in range(tconts):
        fixed_size = assured = 0
        interval = 1
        if guaranteed[index]:
            interval = rng.randint(1, 8)
            fixed_size = max(1, int(share / 2 * rng.uniform(0.5, 1.5)))
            assured = max(1, int(share / 2 * rng.uniform(0.5, 1.5)))
        nonassured = rng.randint(1, 16)
        best_effort = rng.randint(1, 16) if index % 2 else rng.randint(64, 1024)
        entries.append((index, SlaEntry(
            weight=rng.randint(1, 255), maximum=fixed_size + assured + nonassured + best_effort,
            nonassured=nonassured, assured=assured, fixed_size=fixed_size,
            fixed_interval=interval - 1, reporting=1, onu=index % params.onus,
            alloc_id=alloc_ids[index], active=1)))
        reports.append((alloc_ids[index], occupancy))
    return entries, reports
