"""Environment and base test of the top level."""

import gc
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event
from pyuvm import uvm_env, uvm_test

from cqmodel import Params, SlaEntry
from cqmodel import regs

from .agents import DeframerAgent, FramerAgent, SyncAgent
from .forecasts import ForecastAgent
from .registers import RegisterAgent
from .reports import REPORT_SPACING, ReportAgent
from .scoreboard import Scoreboard
from .ticker import Ticker
from .traffic import OnuPopulation

CLOCK_PERIOD_PS = 2352


def build_params(dut):
    """Read the build parameters from the design's parameters, else from the test row's (a netlist
    has none), else from the port widths."""
    ports = len(dut.i_frame_sync)
    id_w = len(dut.i_desc_alloc_id) // ports
    row = dict(pair.split("=", 1) for pair in os.environ.get("TEST_PARAMETERS", "").split())
    if "NUM_PORTS" in row and int(row["NUM_PORTS"]) != ports:
        raise ValueError(f"the test row gives NUM_PORTS={row['NUM_PORTS']}, the design has {ports} ports")
    values = {}
    for name in ("VARIANT", "TCONTS_PER_PORT", "ONUS_PER_PORT", "FORECAST_CHANNELS"):
        try:
            values[name] = int(getattr(dut, name).value)
        except (AttributeError, TypeError, ValueError):
            values[name] = int(row[name]) if name in row else None
    variant = values["VARIANT"] if values["VARIANT"] is not None else (1 if id_w == 12 else 0)
    return Params(variant, ports, values["TCONTS_PER_PORT"], values["ONUS_PER_PORT"],
                  values["FORECAST_CHANNELS"])


def longest_computation(params):
    """Clock cycles of a computation with every surplus round running, every possible extra record
    and the table slot rate at its bound, with a margin for the start and the hand-over to the next."""
    tconts = params.tconts
    extra_records = min(2 * tconts, params.records)
    return 6 * tconts + params.onus + 180 + extra_records + 2 * tconts // 16 + 16


class TcontSpec:
    """One T-CONT to provision: SLA figures, alloc-ID, ONU and traffic source."""

    def __init__(self, index, alloc_id, onu, fixed_size=0, interval=1, assured=0, maximum=0,
                 reporting=0, source=None, weight=0, nonassured=0):
        self.index = index
        self.alloc_id = alloc_id
        self.onu = onu
        self.source = source
        self.entry = SlaEntry(weight=weight, maximum=maximum, nonassured=nonassured,
                              assured=assured, fixed_size=fixed_size, fixed_interval=interval - 1,
                              reporting=reporting, onu=onu, alloc_id=alloc_id, active=1)


class CqEnv(uvm_env):
    def build_phase(self):
        self.registers = RegisterAgent("registers", self)
        self.sync = SyncAgent("sync", self)
        self.framer = FramerAgent("framer", self)
        self.deframer = DeframerAgent("deframer", self)
        self.reports = ReportAgent("reports", self)
        self.scoreboard = Scoreboard("scoreboard", self)
        self.forecasts = ForecastAgent("forecasts", self)

    def attach(self, dut, ticker, params, seed, latency_min, latency_max):
        self.dut = dut
        self.params = params
        self.scoreboard.attach(params, latency_min, latency_max)
        self.registers.attach(dut, ticker, self.scoreboard)
        self.sync.attach(dut, ticker, params.num_ports)
        self.framer.attach(dut, ticker, params.num_ports, seed + 1, self.scoreboard)
        self.deframer.attach(dut, ticker, params, seed + 2, self.scoreboard, self.sync)
        self.reports.attach(dut, ticker, params, self.scoreboard, REPORT_SPACING)
        if hasattr(dut, "i_fc_valid"):
            self.forecasts.attach(dut, ticker, seed + 3, self.scoreboard)
        self.scoreboard.deframer = self.deframer
        self.scoreboard.framer = self.framer
        self.deframer.profiles = self.scoreboard.profiles
        self.sync.listeners.append(self.scoreboard.on_sync)
        self.framer.listeners.append(self.scoreboard.on_list)

        # ONUs count GPON bytes, and 4-byte words in the other variants
        gpon = params.variant == 1
        header_units = 5 if gpon else 2
        for port in range(params.num_ports):
            self.deframer.populations[port] = OnuPopulation(header_units, 2, params.ploamu,
                                                              1 if gpon else 0)


class CqBaseTest(uvm_test):
    """Clock, reset, init and the helpers every top-level test uses."""

    SEED = 1
    WATCHDOG_CYCLES = 200000
    LATENCY_MIN = None
    LATENCY_MAX = None

    def build_phase(self):
        self.env = CqEnv("env", self)

    async def run_phase(self):
        self.raise_objection()

        # Collect cyclic garbage less often than Python's default, whose full passes over the
        # model's long-lived objects cost more than the little garbage the tests leave
        gc.set_threshold(20000, 10, 10)
        self.dut = cocotb.top
        self.rng = random.Random(self.SEED)
        self.params = build_params(self.dut)
        self.logger.info(f"build {self.params}, seed {self.SEED}")
        cocotb.start_soon(Clock(self.dut.i_clk, CLOCK_PERIOD_PS, "ps").start())
        self.ticker = Ticker(self.dut.i_clk, self.WATCHDOG_CYCLES)
        self.dut.i_rst_n.value = 0
        self.ticker.start()

        # Let reset settle every output before the AXI master samples them
        await self.ticker.wait(4)
        latency_min = self.LATENCY_MIN if self.LATENCY_MIN is not None else self.params.tconts
        latency_max = self.LATENCY_MAX if self.LATENCY_MAX is not None else longest_computation(self.params)
        self.env.attach(self.dut, self.ticker, self.params, self.SEED, latency_min, latency_max)
        self.regs = self.env.registers
        self.scoreboard = self.env.scoreboard
        await self.reset()
        await self.body()
        self.scoreboard.final_check(self.ticker.cycle, self.grace_cycles())
        self.scoreboard.check(not self.scoreboard.deferred,
                              f"{len(self.scoreboard.deferred)} deferred failures, first: "
                              f"{self.scoreboard.deferred[:1]}")
        self.logger.info(f"checked lists per port {self.scoreboard.lists_checked}, "
                         f"{self.scoreboard.records_checked} records, descriptors sent "
                         f"{self.env.deframer.sent}, at cycle {self.ticker.cycle}, testbench woken in "
                         f"{self.ticker.cycles_run} cycles")
        self.drop_objection()

    async def body(self):
        raise NotImplementedError

    @property
    def model(self):
        return self.scoreboard.model

    def grace_cycles(self):
        periods = list(self.env.sync.periods.values())
        return 2 * max(periods) if periods else 0

    # Reset and init
    async def reset(self, cycles=8, wait_init=True):
        self.dut.i_rst_n.value = 0
        await self.ticker.wait(cycles)
        self.scoreboard.reset()
        self.dut.i_rst_n.value = 1
        self.reset_release = self.ticker.cycle
        if wait_init:
            await self.wait_init()

    async def wait_init(self):
        bound = self.params.init_bound()
        while True:
            status = await self.regs.read(regs.STATUS, check=False)
            if status & 1:
                break
            self.scoreboard.check(self.ticker.cycle < self.reset_release + bound + 64,
                                  f"init_done still low {self.ticker.cycle - self.reset_release} "
                                  f"cycles after reset (bound {bound})")
        cycle = self.regs.last_read[2]
        self.scoreboard.check(cycle <= self.reset_release + bound + 8,
                              f"init_done seen {cycle - self.reset_release} cycles after reset, "
                              f"bound {bound}")
        self.scoreboard.finish_init()
        self.logger.info(f"init done by cycle {cycle}")

    # Provisioning
    async def configure_port(self, port, cycle_log2=0, gaps=(0, 0, 0, 0), reserve=32,
                             capacity=None, setpoints=None, gains=None, profiles=None):
        """Write the port's parameters; `profiles` gives four (rate shift, FEC enable) pairs, which
        take effect with the port's next commit, as the gaps do."""
        await self.regs.write_gaps(port, gaps)
        if profiles is not None:
            response, _ = await self.regs.write_profiles(port, profiles)
            self.scoreboard.check(response == 0, f"port {port} PROFILES write answered {response}")
        capacity = self.params.frame if capacity is None else capacity
        await self.regs.write_port(port, regs.GUARANTEE, capacity | reserve << 16)
        if setpoints is not None:
            await self.regs.write_port(port, regs.SETPOINTS, setpoints)
        if gains is not None:
            await self.regs.write_port(port, regs.GAINS, gains)
        await self.regs.write_port(port, regs.PORT_CTRL, cycle_log2 << 4)

    async def provision(self, port, specs, onu_profiles=None, ploam=()):
        """Write ONU configs, shadow entries and map inserts, and register the traffic."""
        onus = sorted({spec.onu for spec in specs} | set(onu_profiles or {}))
        for onu in onus:
            profile = (onu_profiles or {}).get(onu, 0)
            result = await self.regs.onu_write(port, onu, profile, 1 if onu in ploam else 0)
            self.scoreboard.check(result == 0, f"ONU {onu} config write answered {result}")
        population = self.env.deframer.population(port)
        for spec in specs:
            result = await self.regs.shadow_write(port, spec.index, spec.entry)
            self.scoreboard.check(result == 0, f"shadow write of T-CONT {spec.index} answered {result}")
            result = await self.regs.map_insert(port, spec.alloc_id, spec.index)
            self.scoreboard.check(result == 0, f"map insert of alloc-ID {spec.alloc_id} answered {result}")
            population.add(spec.alloc_id, spec.onu, spec.source)

    async def enable(self, port, cycle_log2=0):
        await self.regs.write_port(port, regs.PORT_CTRL, 1 | cycle_log2 << 4)

    def start_syncs(self, periods, phases, lead=200):
        first = self.ticker.cycle + lead
        for port, period in periods.items():
            self.env.sync.start(port, period, first + phases.get(port, 0))

    async def frames(self, port, count):
        """Wait until `count` more lists of `port` were checked."""
        await self.frames_all([port], count)

    async def frames_all(self, ports, count):
        """Wait until every port in `ports` has `count` more lists checked; return in the cycle
        after the last of them."""
        checked = self.scoreboard.lists_checked
        targets = {port: checked[port] + count for port in ports}

        def reached():
            return all(checked[port] >= target for port, target in targets.items())

        if reached():
            return
        done = Event()

        def on_list(*_):
            if reached():
                done.set()

        self.scoreboard.list_hooks.append(on_list)
        try:
            await done.wait()
        finally:
            self.scoreboard.list_hooks.remove(on_list)

        # Lists are taken in the read-only phase, so step to the next cycle's callbacks
        await self.ticker.wait(1)

    async def wait_sync(self, port, offset=0):
        """Return in the cycle `offset` after the next sync of `port`."""
        upcoming = self.env.sync.upcoming(port)
        await self.ticker.until(upcoming + offset)
        return upcoming

    async def settle(self, port):
        """Wait until the computation queued by the last sync of `port` has surely finished."""
        while True:
            model = self.scoreboard.model
            model.advance(self.ticker.cycle)
            state = model.ports[port]
            finished = state.lists.get(state.frame_counter)
            if finished is not None:
                await self.ticker.until(finished[2] + 20)
                return
            if state.frame_counter not in state.requested:
                return
            await self.ticker.wait(32)

    def sync_on_write(self, port, address, delay=0):
        """Pulse the sync of `port` `delay` clock cycles after the next write to `address` is taken."""
        return self.env.sync.fire_on_write(port, address, self.regs, delay)

    def stop_agents(self):
        """Stop syncs and descriptors and drop partial lists, as for a reset."""
        for port in list(self.env.sync.next_sync):
            self.env.sync.stop(port)
        self.env.sync.extra.clear()
        for queue in self.env.deframer.schedule.values():
            queue.clear()
        self.env.reports.clear()
        for port in self.env.framer.beats:
            self.env.framer.beats[port] = []
        self.env.framer.held.clear()

    async def check_irq(self):
        """Compare IRQ_STATUS and the interrupt line with the model."""
        await self.regs.read(regs.IRQ_STATUS)
        line = int(self.dut.o_irq.value)
        expected = self.scoreboard.model.irq_line()
        self.scoreboard.check(line == expected, f"o_irq {line}, expected {expected} (status "
                                                f"{self.scoreboard.model.irq_status:#x}, enable "
                                                f"{self.scoreboard.model.irq_enable:#x})")

    async def check_counters(self, port):
        """Compare every counter with the model; latencies only against their bounds."""
        await self.settle(port)
        for offset in range(0, regs.GUARANTEE_DROPS + 4, 4):
            await self.regs.read_counter(port, offset)
        if self.scoreboard.lists_checked[port] > 1:
            last = await self.regs.read_counter(port, regs.LATENCY_LAST)
            largest = await self.regs.read_counter(port, regs.LATENCY_MAX)
            bound = self.scoreboard.model.ports[port].latency_bound
            self.logger.info(f"port {port} latency last {last}, largest {largest} clock cycles")
            self.scoreboard.defer_check(0 < last <= largest and last <= bound,
                                        f"port {port} latency last {last}, largest {largest}, "
                                        f"bound {bound}")

    async def check_state(self, port, index):
        """Read a T-CONT state entry through the table and compare it with the model."""
        return await self.regs.read_state(port, index)
