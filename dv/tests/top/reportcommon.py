"""Shared DBRu report traffic and model-branch pruning of the top-level tests."""

import cocotb

from cqmodel import regs
from cqmodel.dbru import STORE_LATENCY

MASK32 = 0xFFFFFFFF


class ReportTraffic:
    """Reports on one port at the stream's peak rate.

    Reports of active T-CONTs go out only where no estimate pass of the port can be reading the
    report store; the other slots carry CRC errors, unknown alloc-IDs and reports of mapped
    T-CONTs that are not active, which no pass reads.
    """

    def __init__(self, test, port, active, inactive=(), unmapped=(), per_frame=2, occupancy=None):
        self.test = test
        self.port = port
        self.active = list(active)
        self.inactive = list(inactive)
        self.unmapped = list(unmapped)
        self.per_frame = per_frame
        self.occupancy = occupancy or (lambda alloc_id, rng: rng.randrange(0, 6000))
        self.silent = set()
        self.budget = {}
        self.frame_seen = None
        self.sent = {"active": 0, "crc": 0, "unmapped": 0, "inactive": 0, "planned": 0}
        self.planned = []
        self.reserved = set()
        self.running = False
        self.paused = False
        self.task = None

    def plan(self, alloc_id, occupancy, cycle, tag):
        """Send a tagged report in the first slot from `cycle` on, window or not. Until it is
        sent, its T-CONT gets no other report, so that the model branches keep the order."""
        self.reserved.add(alloc_id)
        self.planned.append(dict(alloc_id=alloc_id, occupancy=occupancy, cycle=cycle, tag=tag))
        self.planned.sort(key=lambda report: report["cycle"])

    def start(self):
        self.running = True
        self.task = cocotb.start_soon(self._run())

    def stop(self):
        self.running = False

    def unsafe(self, cycle):
        """True where a report of an active T-CONT could meet a pass of the port."""
        sync = self.test.env.sync
        upcoming = sync.upcoming(self.port)
        last = sync.last(self.port)
        if upcoming is not None and upcoming - cycle <= STORE_LATENCY + 4:
            return True
        return last is not None and cycle - last <= self.test.model.latency_max + 20

    def _pick(self, cycle, rng):
        frame = self.test.model.ports[self.port].frame_counter
        if frame != self.frame_seen:
            self.frame_seen = frame
            self.budget = {alloc_id: self.per_frame for alloc_id in self.active
                           if alloc_id not in self.silent}
        if not self.unsafe(cycle):
            ready = [alloc_id for alloc_id, left in self.budget.items()
                     if left and alloc_id not in self.reserved]
            if ready and rng.random() < 0.6:
                alloc_id = rng.choice(ready)
                self.budget[alloc_id] -= 1
                return "active", alloc_id, 0
        kinds = ["crc"] + (["unmapped"] if self.unmapped else []) + (["inactive"] if self.inactive else [])
        kind = rng.choice(kinds)
        if kind == "crc":
            return kind, rng.choice(self.active + self.unmapped + self.inactive), 1
        if kind == "unmapped":
            return kind, rng.choice(self.unmapped), 0
        return kind, rng.choice(self.inactive), 0

    async def _run(self):
        test = self.test
        agent = test.env.reports
        rng = test.rng
        while self.running:
            if self.paused:
                await test.ticker.wait(1)
                continue
            cycle = test.ticker.cycle + 1
            if self.planned and self.planned[0]["cycle"] <= cycle:
                report = self.planned.pop(0)
                self.reserved.discard(report["alloc_id"])
                agent.send(self.port, report["alloc_id"], report["occupancy"], cycle, tag=report["tag"])
                self.sent["planned"] += 1
                report["sent"] = cycle
                await test.ticker.wait(agent.spacing)
                continue
            kind, alloc_id, crc_error = self._pick(cycle, rng)
            agent.send(self.port, alloc_id, self.occupancy(alloc_id, rng), cycle, crc_error)
            self.sent[kind] += 1
            await test.ticker.wait(agent.spacing)


async def table_read_unchecked(test, table, port, index):
    """Run a table read without comparing it; return the entry as one integer."""
    agent = test.regs
    await agent.write(regs.TBL_CMD, regs.table_command(table, regs.OP_READ, port, index))
    while (await agent.read(regs.TBL_STATUS, check=False)) & 1:
        pass
    words = [await agent.read(address, check=False) for address in regs.TBL_DATA]
    return sum(word << (32 * number) for number, word in enumerate(words))


async def between_passes(test, port, margin=400):
    """Return once no computation of `port` runs and its next sync is at least `margin` away."""
    await test.settle(port)
    upcoming = test.env.sync.upcoming(port)
    if upcoming is not None and upcoming - test.ticker.cycle < margin:
        await test.ticker.until(upcoming + 1)
        await test.settle(port)


async def prune_by_state(test, port, index):
    """Read a T-CONT state entry between passes, keep the model branches that predict it, then
    compare it."""
    await between_passes(test, port)
    value = await table_read_unchecked(test, regs.TABLE_STATE, port, index)

    def agrees(model):
        return all(((value >> (32 * word)) ^ model.tbl_data[word]) & model.tbl_data_mask[word] & MASK32 == 0
                   for word in range(len(model.tbl_data)))

    test.scoreboard.keep_models(agrees, f"state entry {index} of port {port}")
    return await test.regs.read_state(port, index)


async def prune_by_counter(test, port, offset, name):
    """Read a counter, keep the model branches that predict it, then compare it."""
    value = await test.regs.read_counter(port, offset, check=False)
    test.scoreboard.keep_models(lambda model: model.ports[port].counters[name] == value,
                                f"{name} of port {port} at {value}")
    return await test.regs.read_counter(port, offset)
