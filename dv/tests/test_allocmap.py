"""Alloc-ID map unit tests against the reference map model."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

from cqmodel import model as cq
from cqmodel.params import Params

CLOCK_NS = 10
LOOKUP_LATENCY = 3
UPDATE_CYCLE_LIMIT = 200
SEEDS = (11, 23, 37)

# cq_map_op_e and cq_map_status_e
OP_LOOKUP = 0
OP_INSERT = 1
OP_DELETE = 2
STATUS_OK = 0
STATUS_FULL = 1
STATUS_DUPLICATE = 2
STATUS_NOT_FOUND = 3

MODEL_STATUS = {
    cq.DONE: STATUS_OK,
    cq.MAP_FULL: STATUS_FULL,
    cq.MAP_DUPLICATE: STATUS_DUPLICATE,
    cq.MAP_NOT_FOUND: STATUS_NOT_FOUND,
}
STATUS_NAME = {STATUS_OK: "ok", STATUS_FULL: "full", STATUS_DUPLICATE: "duplicate",
               STATUS_NOT_FOUND: "not found"}


def build_params(dut):
    """Return the model parameters of the build under test."""
    tconts = int(dut.TCONTS_PER_PORT.value)
    id_w = int(dut.ID_W.value)
    params = Params(variant=1 if id_w == 12 else 0, tconts=tconts)
    params.id_w = id_w
    return params


class MapBench:
    """Cycle driver with an update requester and a checked lookup stream."""

    def __init__(self, dut, params):
        self.dut = dut
        self.params = params
        self.model = cq.AllocMap(params)
        self.cycle = 0
        self.update = None
        self.update_result = None
        self.update_hold = False
        self.lookups = []
        self.lookup_plan = []
        self.checked_lookups = 0
        self.errors = []
        # The update and lookup inputs as last driven, so that a held value is not written again
        self.driven_update = None
        self.driven_lookup = False

    async def start(self, wait_init=True):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start())
        dut.i_rst_n.value = 0
        dut.i_lookup_valid.value = 0
        dut.i_lookup_alloc_id.value = 0
        dut.i_update_req.value = 0
        dut.i_update_op.value = 0
        dut.i_update_alloc_id.value = 0
        dut.i_update_index.value = 0
        self.driven_update = None
        self.driven_lookup = False
        await ClockCycles(dut.i_clk, 3)
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        cocotb.start_soon(self.run())
        if not wait_init:
            return
        waited = 0
        while not int(dut.o_init_done.value):
            await FallingEdge(dut.i_clk)
            waited += 1
            assert waited <= self.params.tconts // 4 + 8, "init sweep did not finish"
        dut._log.info("init sweep done after %d cycles", waited)

    async def run(self):
        """Drive and check one clock cycle per falling edge."""
        dut = self.dut
        while True:
            await FallingEdge(dut.i_clk)
            self.cycle += 1

            # Retire a finished update, keeping the request up through its done cycle
            if self.update_hold:
                self.update_hold = False
                dut.i_update_req.value = 0
                self.driven_update = None
            if self.update is not None and int(dut.o_update_done.value):
                op, alloc_id, index = self.update
                status = int(dut.o_update_status.value)
                found_index = int(dut.o_update_index.value)
                self.update_result = self.apply_model(op, alloc_id, index, status, found_index)
                self.update = None
                self.update_hold = True
            if self.update is not None and self.update != self.driven_update:
                op, alloc_id, index = self.update
                dut.i_update_req.value = 1
                dut.i_update_op.value = op
                dut.i_update_alloc_id.value = alloc_id
                dut.i_update_index.value = index
                self.driven_update = self.update

            # Check the lookup answer due in this clock cycle
            valid = int(dut.o_lookup_valid.value)
            due = self.lookups[0] if self.lookups and self.lookups[0][0] == self.cycle else None
            if due is None:
                if valid:
                    self.errors.append(f"cycle {self.cycle}: lookup answer without a lookup")
            else:
                self.lookups.pop(0)
                self.check_lookup(due, valid)

            # Issue the next planned lookup
            if self.lookup_plan:
                alloc_id = self.lookup_plan.pop(0)
            else:
                alloc_id = None
            if alloc_id is None:
                if self.driven_lookup:
                    dut.i_lookup_valid.value = 0
                    self.driven_lookup = False
            else:
                dut.i_lookup_valid.value = 1
                self.driven_lookup = True
                dut.i_lookup_alloc_id.value = alloc_id
                self.lookups.append((self.cycle + LOOKUP_LATENCY, alloc_id,
                                     self.model.lookup(alloc_id)))

    def check_lookup(self, due, valid):
        cycle, alloc_id, before = due
        after = self.model.lookup(alloc_id)
        found = int(self.dut.o_lookup_found.value)
        index = int(self.dut.o_lookup_index.value) if found else None
        self.checked_lookups += 1
        if not valid:
            self.errors.append(f"cycle {cycle}: lookup of {alloc_id:#x} gave no answer")
        elif index not in (before, after):
            self.errors.append(f"cycle {cycle}: lookup of {alloc_id:#x} gave {index}, "
                               f"expected {before} or {after}")

    def apply_model(self, op, alloc_id, index, status, found_index):
        if op == OP_INSERT:
            expected = MODEL_STATUS[self.model.insert(alloc_id, index)]
            expected_index = None
        elif op == OP_DELETE:
            expected = MODEL_STATUS[self.model.delete(alloc_id)]
            expected_index = None
        else:
            mapped = self.model.lookup(alloc_id)
            expected = STATUS_OK if mapped is not None else STATUS_NOT_FOUND
            expected_index = mapped
        if status != expected:
            self.errors.append(f"cycle {self.cycle}: op {op} of {alloc_id:#x} answered "
                               f"{STATUS_NAME[status]}, model {STATUS_NAME[expected]}")
        elif expected_index is not None and found_index != expected_index:
            self.errors.append(f"cycle {self.cycle}: update-port lookup of {alloc_id:#x} gave "
                               f"{found_index}, model {expected_index}")
        return status

    async def do_update(self, op, alloc_id, index=0, limit=UPDATE_CYCLE_LIMIT):
        """Run one update through the port and return its status."""
        self.update = (op, alloc_id, index)
        self.update_result = None
        waited = 0
        while self.update_result is None:
            await FallingEdge(self.dut.i_clk)
            waited += 1
            assert waited <= limit, f"update {op} of {alloc_id:#x} never finished"
        return self.update_result

    async def drain_lookups(self):
        waited = 0
        while self.lookup_plan or self.lookups:
            await FallingEdge(self.dut.i_clk)
            waited += 1
            assert waited <= len(self.lookup_plan) + 4 * LOOKUP_LATENCY + 100000, "lookups stuck"
        await ClockCycles(self.dut.i_clk, 2)

    def raise_errors(self):
        if self.errors:
            for line in self.errors[:20]:
                self.dut._log.error(line)
            raise AssertionError(f"{len(self.errors)} mismatches, first: {self.errors[0]}")


def distinct_ids(rng, count, id_w, exclude=()):
    pool = set(exclude)
    ids = []
    while len(ids) < count:
        alloc_id = rng.randrange(1 << id_w)
        if alloc_id not in pool:
            pool.add(alloc_id)
            ids.append(alloc_id)
    return ids


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_full_population(dut):
    """Insert a full population on several seeds, then look every ID up."""
    params = build_params(dut)
    bench = MapBench(dut, params)
    await bench.start()
    for seed in SEEDS:
        rng = random.Random(seed)
        if seed != SEEDS[0]:
            for alloc_id in list(bench.model.entries):
                assert await bench.do_update(OP_DELETE, alloc_id) == STATUS_OK
        ids = distinct_ids(rng, params.tconts, params.id_w)
        refused = 0
        for position, alloc_id in enumerate(ids):
            if await bench.do_update(OP_INSERT, alloc_id, position) != STATUS_OK:
                refused += 1
        dut._log.info("seed %d: %d of %d inserted, %d refused, %d stash entries used",
                      seed, params.tconts - refused, params.tconts, refused, bench.model.stash)
        assert refused == 0, f"seed {seed}: full population refused {refused} inserts"

        # Look up every mapped ID back to back, then absent ones
        bench.lookup_plan = list(ids)
        await bench.drain_lookups()
        absent = distinct_ids(rng, 256, params.id_w, exclude=ids)
        bench.lookup_plan = list(absent)
        await bench.drain_lookups()
        dut._log.info("seed %d: %d lookups checked", seed, bench.checked_lookups)
        bench.raise_errors()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_capacity(dut):
    """Insert random distinct IDs until the map refuses one and report the capacity."""
    params = build_params(dut)
    bench = MapBench(dut, params)
    await bench.start()
    for seed in SEEDS:
        rng = random.Random(seed * 7 + 1)
        for alloc_id in list(bench.model.entries):
            assert await bench.do_update(OP_DELETE, alloc_id) == STATUS_OK
        inserted = 0
        order = list(range(1 << params.id_w))
        rng.shuffle(order)
        first_refusal = None
        for alloc_id in order:
            status = await bench.do_update(OP_INSERT, alloc_id, inserted % params.tconts)
            if status == STATUS_OK:
                inserted += 1
            else:
                first_refusal = inserted
                break
        dut._log.info("seed %d: first refusal after %s entries (%.2f of the population), "
                      "stash %d of 8", seed, first_refusal,
                      (first_refusal or inserted) / params.tconts, bench.model.stash)
        assert first_refusal is not None, f"seed {seed}: the map never refused an insert"
        assert first_refusal >= params.tconts, (
            f"seed {seed}: map full at {first_refusal} entries, below the population")
        assert bench.model.stash == 8, f"seed {seed}: refused with {bench.model.stash} in stash"

        # Free a stash entry, give it to the refused ID, re-insert the freed one
        refused_id = alloc_id
        stashed = [key for key, (_, place) in bench.model.entries.items() if place == ("stash",)]
        freed = rng.choice(stashed)
        assert await bench.do_update(OP_DELETE, freed) == STATUS_OK
        assert await bench.do_update(OP_LOOKUP, freed) == STATUS_NOT_FOUND
        await bench.do_update(OP_INSERT, refused_id, 1)
        await bench.do_update(OP_INSERT, freed, 2)
        dut._log.info("seed %d: after the stash swap the map holds %d entries, stash %d",
                      seed, len(bench.model.entries), bench.model.stash)

        # Every resident ID still answers
        bench.lookup_plan = list(bench.model.entries)
        await bench.drain_lookups()
        bench.raise_errors()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_errors_and_reinsert(dut):
    """Duplicate and not-found answers, delete and re-insert, update-port lookups."""
    params = build_params(dut)
    bench = MapBench(dut, params)
    await bench.start()
    rng = random.Random(5)
    ids = distinct_ids(rng, params.tconts // 2, params.id_w)
    for position, alloc_id in enumerate(ids):
        assert await bench.do_update(OP_INSERT, alloc_id, position) == STATUS_OK

    # Duplicates keep the first mapping
    for alloc_id in rng.sample(ids, min(32, len(ids))):
        status = await bench.do_update(OP_INSERT, alloc_id, rng.randrange(params.tconts))
        assert status == STATUS_DUPLICATE, f"duplicate {alloc_id:#x} answered {status}"

    # Deleting or finding an absent ID
    absent = distinct_ids(rng, 32, params.id_w, exclude=ids)
    for alloc_id in absent:
        assert await bench.do_update(OP_DELETE, alloc_id) == STATUS_NOT_FOUND
        assert await bench.do_update(OP_LOOKUP, alloc_id) == STATUS_NOT_FOUND
    for alloc_id in rng.sample(ids, min(32, len(ids))):
        assert await bench.do_update(OP_LOOKUP, alloc_id) == STATUS_OK

    # Delete half, check, re-insert with new indices
    removed = rng.sample(ids, len(ids) // 2)
    for alloc_id in removed:
        assert await bench.do_update(OP_DELETE, alloc_id) == STATUS_OK
    for alloc_id in removed[:16]:
        assert await bench.do_update(OP_DELETE, alloc_id) == STATUS_NOT_FOUND
    bench.lookup_plan = list(ids)
    await bench.drain_lookups()
    for alloc_id in removed:
        status = await bench.do_update(OP_INSERT, alloc_id, rng.randrange(params.tconts))
        assert status == STATUS_OK
    bench.lookup_plan = list(ids) + absent
    await bench.drain_lookups()
    dut._log.info("%d lookups checked, stash %d", bench.checked_lookups, bench.model.stash)
    bench.raise_errors()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_during_init(dut):
    """Lookups answer not found and an update waits until the init sweep ends."""
    params = build_params(dut)
    bench = MapBench(dut, params)
    rng = random.Random(3)
    early = distinct_ids(rng, 4, params.id_w)
    bench.lookup_plan = [alloc_id for alloc_id in early for _ in range(4)]
    await bench.start(wait_init=False)
    status = await bench.do_update(OP_INSERT, early[0], 7,
                                   limit=UPDATE_CYCLE_LIMIT + params.tconts // 4)
    assert int(dut.o_init_done.value), "an update finished before the init sweep ended"
    assert status == STATUS_OK
    assert bench.cycle >= params.tconts // 4, f"update done at cycle {bench.cycle}"
    bench.lookup_plan = list(early)
    await bench.drain_lookups()
    dut._log.info("%d lookups checked around the init sweep", bench.checked_lookups)
    bench.raise_errors()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_lookups_race_updates(dut):
    """Lookups on most clock cycles of the IDs being inserted and deleted."""
    params = build_params(dut)
    bench = MapBench(dut, params)
    await bench.start()
    rng = random.Random(99)
    background = distinct_ids(rng, params.tconts // 2, params.id_w)
    for position, alloc_id in enumerate(background):
        assert await bench.do_update(OP_INSERT, alloc_id, position) == STATUS_OK
    hot = distinct_ids(rng, 12, params.id_w, exclude=background)
    stop = False

    async def lookup_stream():
        while not stop:
            if not bench.lookup_plan:
                plan = []
                for _ in range(64):
                    roll = rng.random()
                    if roll < 0.6:
                        plan.append(rng.choice(hot))
                    elif roll < 0.8:
                        plan.append(rng.choice(background))
                    else:
                        plan.append(None)
                bench.lookup_plan = plan
            await FallingEdge(dut.i_clk)

    cocotb.start_soon(lookup_stream())
    operations = 0
    for _ in range(1500):
        alloc_id = rng.choice(hot)
        op = rng.choice((OP_INSERT, OP_INSERT, OP_DELETE, OP_LOOKUP))
        await bench.do_update(op, alloc_id, rng.randrange(params.tconts))
        operations += 1
    stop = True
    bench.lookup_plan = []
    await bench.drain_lookups()
    dut._log.info("%d updates raced %d checked lookups", operations, bench.checked_lookups)
    bench.raise_errors()
