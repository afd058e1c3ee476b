"""Closed-loop lists with ONUs in doze and sleep against the list and averaging checkers."""

import random
import sys
from pathlib import Path

import pytest

from cqmodel import Params, SlaEntry
from cqmodel import regs
from cqmodel.fec import ploamu

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "env"))
from cqenv.averaging import AveragingWindow, WindowModel  # noqa: E402
from cqenv.invariants import list_violations  # noqa: E402
from cqenv.traffic import CbrSource, OnOffSource, OnuPopulation  # noqa: E402

PERIOD = 4000
GAPS = (40, 64, 100, 128)
POWER_PHASES = ((64, 1, 3), (200, 0, 2), (16, 2, 1), (120, 3, 3))


class Logger:
    def info(self, message):
        pass


class LoopPort:
    """Port 0 of a small build answering its own lists: each ONU sends its queue in its grants
    and reports it in every DBRu allocation; modes change at random frames."""

    def __init__(self, seed, cycle_log2):
        self.rng = random.Random(seed)
        self.params = Params(0, 2, 64, 16)
        self.model = WindowModel(self.params, 64, 900)
        self.model.finish_init()
        self.window = AveragingWindow(self.params, Logger())
        self.population = OnuPopulation(2, 2, 12)
        self.cycle = 100
        self.cycle_log2 = cycle_log2
        self.entries = {}
        self.shares = []
        self.probes_due = 0
        self.problems = []

    def tick(self, cycles=1):
        self.cycle += cycles
        return self.cycle

    def write(self, address, data):
        assert self.model.axi_write(address, data, 0xF, self.tick()) == 0

    def command(self, table, operation, index, data=None):
        if data is not None:
            for word in range(4):
                self.write(regs.TBL_DATA[word], (data >> (32 * word)) & 0xFFFFFFFF)
        self.write(regs.TBL_CMD, regs.table_command(table, operation, 0, index))
        assert self.model.tbl_result == 0

    def provision(self):
        rng = self.rng
        gaps = GAPS
        self.write(regs.port_register(0, regs.GAPS01), gaps[0] | gaps[1] << 16)
        self.write(regs.port_register(0, regs.GAPS23), gaps[2] | gaps[3] << 16)
        self.write(regs.port_register(0, regs.POLL), 15 << 24)
        self.write(regs.port_register(0, regs.WAKE), 40)
        for onu in range(16):
            self.command(regs.TABLE_ONU, regs.OP_WRITE, onu, onu % 4)
            index = 3 * onu
            source = OnOffSource(60, 6, 20) if rng.random() < 0.25 else CbrSource(0)
            self.add(index, SlaEntry(weight=1, maximum=400, reporting=1, onu=onu,
                                     alloc_id=0x200 + index, active=1, probe=1), source)
            for number in (1, 2):
                fixed = 400 if number == 1 and onu % 3 == 0 else 0
                entry = SlaEntry(weight=rng.randint(1, 255), maximum=self.params.frame // 2,
                                 nonassured=rng.randint(0, 2000), assured=rng.randint(100, 500),
                                 fixed_size=fixed, fixed_interval=onu % 4 if fixed else 0,
                                 reporting=1, onu=onu, alloc_id=0x200 + index + number, active=1)
                self.add(index + number, entry, CbrSource(self.params.frame))
        self.write(regs.COMMIT, 1)
        self.tick(self.params.check_cycles + 2)
        self.power(0)
        for onu in range(16):
            self.mode(onu, (regs.MODE_DOZE, regs.MODE_SLEEP, regs.MODE_AWAKE)[onu % 3])
        self.write(regs.port_register(0, regs.PORT_CTRL), 1 | self.cycle_log2 << 4)

    def add(self, index, entry, source):
        self.command(regs.TABLE_SHADOW, regs.OP_WRITE, index, entry.pack())
        self.command(regs.TABLE_MAP, regs.OP_INSERT, index, entry.alloc_id)
        self.population.add(entry.alloc_id, entry.onu, source)
        self.entries[entry.alloc_id] = entry

    def power(self, phase):
        size, doze, sleep = POWER_PHASES[phase]
        self.write(regs.port_register(0, regs.POWER), size | doze << 16 | sleep << 20)

    def mode(self, onu, mode):
        awake = [number for number in range(16) if number != onu
                 and self.model.onu_mode(0, number)[0] == regs.MODE_AWAKE]
        if mode != regs.MODE_AWAKE and len(awake) < 4:
            mode = regs.MODE_AWAKE
        self.command(regs.TABLE_ONU, regs.OP_MODE, onu, mode << 8)

    def frame(self, number):
        rng = self.rng
        model = self.model
        sync = self.tick(PERIOD - (self.cycle - self.cycle // PERIOD * PERIOD))
        listed = model.sync(0, sync)
        self.population.frame_tick(rng)
        if listed is None or listed == "skip" or listed.missed:
            return
        request = listed.context
        onus = {alloc_id: entry.onu for alloc_id, entry in self.entries.items()}
        problems = list_violations(listed, self.params, request.cfg["gaps"], onus.get,
                                   request.quiet_start, request.quiet_end, request.spill,
                                   lowpower=request.lowpower)
        problems += self.window.on_list(0, listed, listed)
        self.problems += [f"list {listed.frame}: {problem}" for problem in problems]
        self.watch(listed, request)

        # The ONUs answer the list, then report in their DBRu allocations
        cycle = sync + 200
        bursts = []
        for record in listed.records:
            onu = onus[record.alloc_id]
            if not bursts or bursts[-1][0] != onu:
                bursts.append((onu, []))
            units = record.size - (12 if record.ploam else 0) - (2 if record.dbru else 0)
            bursts[-1][1].append((record.alloc_id, units))
        reports = []
        for onu, allocations in bursts:
            descriptors = []
            for alloc_id, units in allocations:
                for length, idle in self.population.fill(alloc_id, max(units, 1), rng, 6):
                    descriptors.append(dict(alloc_id=alloc_id, length=length, idle=idle))
            descriptors[0]["burst_start"] = 1
            descriptors[-1]["burst_end"] = 1
            for descriptor in descriptors:
                model.descriptor(0, cycle, descriptor["alloc_id"], descriptor["length"],
                                 descriptor["idle"], 0, descriptor.get("burst_start", 0),
                                 descriptor.get("burst_end", 0), 0)
                cycle += 3
        for record in listed.records:
            if record.dbru:
                reports.append((record.alloc_id, self.population.tconts[record.alloc_id].queue))
        self.cycle = max(self.cycle, cycle)
        if number % 24 == 0 and number:
            self.power(number // 24 % 4)
        self.tick(max(0, sync + 1600 - self.cycle))
        if rng.random() < 0.9:
            self.mode(rng.randrange(16), rng.choice((1, 2, 1, 2, 0, 0, 0)))
        self.tick(max(0, sync + 2200 - self.cycle))
        for alloc_id, occupancy in reports:
            model.dbru(0, self.tick(3), alloc_id, min(occupancy, (1 << 24) - 1))

    def watch(self, listed, request):
        lowpower = request.lowpower
        sleeping = set() if lowpower is None else lowpower["doze"] | lowpower["sleep"]
        granted = {record.alloc_id for record in listed.records}
        if lowpower:
            for onu in sleeping:
                exponent = lowpower["doze_log2"] if onu in lowpower["doze"] else lowpower["sleep_log2"]
                probe = 0x200 + 3 * onu
                if (listed.frame + onu) % (1 << exponent) == 0 and probe in lowpower["probes"]:
                    self.probes_due += 1
                    if probe not in granted:
                        self.problems.append(f"list {listed.frame}: due probe of ONU {onu} missing")
        room = self.params.frame
        awake = 0
        seen = set()
        for record in listed.records:
            onu = self.entries[record.alloc_id].onu
            if onu not in seen:
                room -= request.cfg["gaps"][record.profile]
                seen.add(onu)
            if onu in sleeping:
                room -= record.size
            else:
                awake += record.size
        self.shares.append((listed.frame, awake / room))


@pytest.mark.parametrize("cycle_log2", (0, 1, 3))
def test_power_lists_keep_the_checks(cycle_log2):
    port = LoopPort(1300 + cycle_log2, cycle_log2)
    port.provision()
    for number in range(96):
        port.frame(number)
    assert not port.problems, port.problems[:4]
    assert not port.window.finish()
    steady = [share for frame, share in port.shares if frame > 24]
    wakes = port.model.ports[0].power.counters["WAKES"]
    print(f"L = {1 << cycle_log2}: lowest awake share {min(steady):.3f}, {port.probes_due} probes "
          f"due, {wakes} wakes, {port.window.summary()}")
    assert min(steady) >= 0.95
    assert port.probes_due > 20 and wakes > 0
    assert ploamu(0, 0) == 12
