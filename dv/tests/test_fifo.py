"""First-word-fall-through FIFO against a queue model."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, with_timeout

PERIOD_NS = 10


def parameters(dut):
    width = int(dut.WIDTH.value)
    depth = int(dut.DEPTH.value)
    assert len(dut.i_data) == width and len(dut.o_data) == width
    return width, depth


async def reset(dut):
    cocotb.start_soon(Clock(dut.i_clk, PERIOD_NS, unit="ns").start())
    dut.i_rst_n.value = 0
    dut.i_push.value = 0
    dut.i_pop.value = 0
    dut.i_data.value = 0
    for _ in range(4):
        await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1


class FifoChecker:
    """Checks the outputs every cycle; a push while full is dropped."""

    def __init__(self, dut, width, depth, rng):
        self.dut = dut
        self.width = width
        self.depth = depth
        self.rng = rng
        self.queue = deque()
        self.pushed = 0
        self.popped = 0
        self.dropped = 0
        self.full_cycles = 0

    def check_output(self):
        dut = self.dut
        count = len(self.queue)
        assert int(dut.o_count.value) == count, f"o_count {int(dut.o_count.value)}, expected {count}"
        assert int(dut.o_empty.value) == (count == 0), f"o_empty wrong at count {count}"
        assert int(dut.o_full.value) == (count == self.depth), f"o_full wrong at count {count}"
        if count:
            value = dut.o_data.value
            assert value.is_resolvable, f"o_data {value} unknown"
            assert int(value) == self.queue[0], f"o_data {int(value):#x}, expected {self.queue[0]:#x}"
        self.full_cycles += count == self.depth

    async def step(self, push, pop):
        await FallingEdge(self.dut.i_clk)
        self.check_output()
        pop = pop and bool(self.queue)
        data = self.rng.getrandbits(self.width)
        self.dut.i_push.value = int(push)
        self.dut.i_pop.value = int(pop)
        self.dut.i_data.value = data
        accepted = push and len(self.queue) < self.depth
        if pop:
            self.queue.popleft()
            self.popped += 1
        if accepted:
            self.queue.append(data)
            self.pushed += 1
        elif push:
            self.dropped += 1


async def run_phases(dut, phases, seed):
    width, depth = parameters(dut)
    rng = random.Random(seed)
    await reset(dut)
    checker = FifoChecker(dut, width, depth, rng)
    cycles = sum(length for _, _, length in phases)

    async def body():
        for push_rate, pop_rate, length in phases:
            dut._log.info("push rate %.2f, pop rate %.2f for %d cycles", push_rate, pop_rate, length)
            for _ in range(length):
                await checker.step(rng.random() < push_rate, rng.random() < pop_rate)
        await checker.step(False, False)

    await with_timeout(body(), (cycles + 20) * PERIOD_NS, "ns")
    dut._log.info(
        "%d pushed, %d popped, %d dropped, %d cycles full",
        checker.pushed,
        checker.popped,
        checker.dropped,
        checker.full_cycles,
    )
    return checker


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def random_traffic(dut):
    """Random pushes and pops from empty to full and back."""
    phases = [
        (0.5, 0.5, 2000),
        (0.9, 0.3, 1000),
        (0.5, 0.5, 1000),
        (0.3, 0.9, 1000),
        (1.0, 1.0, 500),
    ]
    checker = await run_phases(dut, phases, 0x5EED0201)
    assert checker.popped > 1000 and checker.full_cycles > 0


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def push_while_full(dut):
    """Pushes while full, also with a pop in the same cycle, are dropped."""
    phases = [(1.0, 0.0, 100), (1.0, 0.5, 1000), (0.0, 1.0, 100)]
    checker = await run_phases(dut, phases, 0x5EED0202)
    assert checker.dropped > 100, f"only {checker.dropped} pushes dropped"
