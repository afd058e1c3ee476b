"""Lists of random FEC stimulus against the list invariants."""

import random
import sys
from pathlib import Path

import pytest

from cqmodel import CqModel, Params, SlaEntry
from cqmodel import regs

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "env"))
from cqenv.invariants import list_violations  # noqa: E402


class RandomPort:
    """Port 0 of a small build under random SLAs, profiles, windows and traffic."""

    def __init__(self, variant, seed):
        self.rng = random.Random(seed)
        self.params = Params(variant, 2, 64, 16)
        self.model = CqModel(self.params, 1, 5)
        self.model.finish_init()
        self.cycle = 100
        self.onu_of = {}
        self.contexts = {}

    def tick(self, cycles=1):
        self.cycle += cycles
        return self.cycle

    def write(self, address, data):
        self.model.axi_write(address, data, 0xF, self.tick())

    def command(self, table, operation, index, data=None):
        if data is not None:
            for word in range(4):
                self.write(regs.TBL_DATA[word], (data >> (32 * word)) & 0xFFFFFFFF)
        self.write(regs.TBL_CMD, regs.table_command(table, operation, 0, index))

    def profiles(self):
        rng = self.rng
        gaps = [rng.choice((0, 10, 100, 400)) for _ in range(4)]
        self.write(regs.port_register(0, regs.GAPS01), gaps[0] | gaps[1] << 16)
        self.write(regs.port_register(0, regs.GAPS23), gaps[2] | gaps[3] << 16)
        nibbles = [rng.randint(0, self.params.shift_max) | rng.randrange(2) << 2 for _ in range(4)]
        value = sum(nibble << (4 * number) for number, nibble in enumerate(nibbles))
        self.write(regs.port_register(0, regs.PROFILES), value)
        for onu in range(self.params.onus):
            config = rng.randrange(4) | rng.randrange(2) << 2
            self.command(regs.TABLE_ONU, regs.OP_WRITE, onu, config)

    def provision(self):
        rng = self.rng
        budget = 40000
        for index in rng.sample(range(self.params.tconts), rng.randint(5, 60)):
            fixed = rng.choice((0, 0, rng.randint(1, 3000), rng.randint(1, self.params.max_grant)))
            assured = rng.choice((0, rng.randint(0, 3000)))
            if fixed + assured > budget:
                fixed = assured = 0
            budget -= fixed + assured
            onu = rng.randrange(self.params.onus)
            entry = SlaEntry(weight=rng.randrange(256), maximum=rng.randint(0, 20000),
                             nonassured=rng.randint(0, 5000), assured=assured, fixed_size=fixed,
                             fixed_interval=rng.randrange(4), reporting=rng.randrange(2), onu=onu,
                             alloc_id=0x100 + index, active=1)
            self.command(regs.TABLE_SHADOW, regs.OP_WRITE, index, entry.pack())
            self.command(regs.TABLE_MAP, regs.OP_INSERT, index, 0x100 + index)
            self.onu_of[0x100 + index] = onu

    def commit(self):
        self.write(regs.COMMIT, 1)
        self.tick(self.params.check_cycles + 2)

    def frame(self):
        """One sync and the traffic after it; return the problems of the list it streamed."""
        rng = self.rng
        model = self.model
        if rng.random() < 0.3:
            self.write(regs.port_register(0, regs.QUIET_FRAME), model.ports[0].frame_counter + 1)
            self.write(regs.port_register(0, regs.QUIET_WINDOW),
                       rng.randint(0, self.params.frame) | rng.randint(0, self.params.frame) << 16)
        listed = model.sync(0, self.tick(50))
        problems = []
        if listed is not None and listed != "skip" and listed.frame in self.contexts:
            request = self.contexts.pop(listed.frame)
            problems = list_violations(listed, self.params, request.cfg["gaps"], self.onu_of.get,
                                       request.quiet_start, request.quiet_end, request.spill,
                                       profiles=request.cfg["profiles"])
        self.tick(50)
        for number, entry in model.ports[0].lists.items():
            self.contexts[number] = entry[0].context

        # Allocations and reports for the next DBA cycle
        alloc_ids = sorted(self.onu_of)
        for alloc_id in rng.sample(alloc_ids, min(len(alloc_ids), 10)):
            model.descriptor(0, self.tick(3), alloc_id, rng.randint(0, 20000),
                             idle=rng.randrange(2), burst_start=1, burst_end=1,
                             profile=rng.randrange(4))
        for alloc_id in rng.sample(alloc_ids, min(len(alloc_ids), 4)):
            model.dbru(0, self.tick(3), alloc_id, rng.randint(0, 30000))
        self.tick(30)
        return problems, 0 if listed is None or listed == "skip" else len(listed.records)


@pytest.mark.parametrize("variant", (0, 1, 2))
@pytest.mark.parametrize("seed", (1, 2))
def test_random_fec_lists_keep_the_invariants(variant, seed):
    port = RandomPort(variant, seed)
    port.profiles()
    port.write(regs.port_register(0, regs.GUARANTEE), port.rng.choice((0, 32, 100)) << 16 | 65535)
    port.write(regs.port_register(0, regs.GAINS), 0x0400_1000)
    port.write(regs.port_register(0, regs.SETPOINTS), 0x0000_1000)
    port.write(regs.port_register(0, regs.POLL), port.rng.choice((0, 200 | 4 << 16 | 6 << 24)))
    port.provision()
    port.commit()
    port.write(regs.port_register(0, regs.PORT_CTRL), 1 | port.rng.randrange(3) << 4)

    # Thirty frames, with new profiles taken by a commit halfway
    records = 0
    for number in range(30):
        if number == 15:
            port.profiles()
            port.commit()
        problems, count = port.frame()
        assert not problems, f"variant {variant} seed {seed} frame {number}: {problems}"
        records += count
    print(f"variant {variant} seed {seed}: {records} records checked")
    assert records > 0
