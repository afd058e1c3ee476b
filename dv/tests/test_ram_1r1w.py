"""Two-port flop RAM against a dictionary."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, with_timeout

PERIOD_NS = 10
READ_LATENCY = 2


def parameters(dut):
    depth = int(dut.DEPTH.value)
    width = int(dut.WIDTH.value)
    assert len(dut.i_wdata) == width and len(dut.o_rdata) == width
    return depth, width


async def reset(dut):
    cocotb.start_soon(Clock(dut.i_clk, PERIOD_NS, unit="ns").start())
    dut.i_rst_n.value = 0
    dut.i_wen.value = 0
    dut.i_waddr.value = 0
    dut.i_wdata.value = 0
    dut.i_ren.value = 0
    dut.i_raddr.value = 0
    for _ in range(4):
        await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1


class RamChecker:
    """Drives one read and one write per clock cycle and checks o_rdata every cycle.

    A read in cycle k returns the word as it was before any write of cycle k,
    on o_rdata from cycle k + 2 until the data of the next read arrives.
    """

    def __init__(self, dut, depth, width, rng):
        self.dut = dut
        self.depth = depth
        self.width = width
        self.rng = rng
        self.memory = {}
        self.cycle = 0
        self.reads = []
        self.current = None
        self.checked = 0
        self.same_word = 0

    def check_output(self):
        while self.reads and self.reads[0][0] <= self.cycle - READ_LATENCY:
            self.current = self.reads.pop(0)
        if self.current is None:
            return
        issued, address, expected = self.current
        value = self.dut.o_rdata.value
        assert value.is_resolvable, (
            f"cycle {self.cycle}: o_rdata {value} unknown for read of {address:#x} in cycle {issued}"
        )
        assert int(value) == expected, (
            f"cycle {self.cycle}: o_rdata {int(value):#x}, expected {expected:#x} "
            f"from read of {address:#x} in cycle {issued}"
        )
        self.checked += 1

    async def step(self, write=None, read=None):
        """Finish the current cycle: check outputs, then drive this cycle's ports."""
        await FallingEdge(self.dut.i_clk)
        self.check_output()
        dut = self.dut
        if read is not None:
            dut.i_ren.value = 1
            dut.i_raddr.value = read
            self.reads.append((self.cycle, read, self.memory[read]))
            if write is not None and write[0] == read:
                self.same_word += 1
        else:
            dut.i_ren.value = 0
            dut.i_raddr.value = self.rng.randrange(self.depth)
        if write is not None:
            dut.i_wen.value = 1
            dut.i_waddr.value = write[0]
            dut.i_wdata.value = write[1]
            self.memory[write[0]] = write[1]
        else:
            dut.i_wen.value = 0
            dut.i_waddr.value = self.rng.randrange(self.depth)
            dut.i_wdata.value = self.rng.getrandbits(self.width)
        self.cycle += 1

    async def drain(self):
        for _ in range(READ_LATENCY + 2):
            await self.step()


async def fill(checker):
    checker.dut._log.info("filling %d words", checker.depth)
    for address in range(checker.depth):
        await checker.step(write=(address, checker.rng.getrandbits(checker.width)))


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def random_access(dut):
    """Random concurrent reads and writes with the exact read latency."""
    depth, width = parameters(dut)
    rng = random.Random(0x5EED0101)
    cycles = 5000
    await reset(dut)
    checker = RamChecker(dut, depth, width, rng)

    async def body():
        await fill(checker)
        dut._log.info("running %d random cycles", cycles)
        for count in range(cycles):
            write = None
            read = None
            if rng.random() < 0.5:
                write = (rng.randrange(depth), rng.getrandbits(width))
            if rng.random() < 0.5:
                read = rng.randrange(depth)
            await checker.step(write, read)
            if count % 1000 == 999:
                dut._log.info("%d cycles, %d outputs checked", count + 1, checker.checked)
        await checker.drain()

    await with_timeout(body(), (depth + cycles + 100) * PERIOD_NS, "ns")
    assert checker.checked > cycles // 3, f"only {checker.checked} outputs checked"
    dut._log.info("checked o_rdata in %d cycles", checker.checked)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def read_during_write(dut):
    """A read of the word written in the same cycle returns the old data."""
    depth, width = parameters(dut)
    rng = random.Random(0x5EED0102)
    rounds = 1000
    await reset(dut)
    checker = RamChecker(dut, depth, width, rng)

    async def body():
        await fill(checker)
        dut._log.info("running %d same-word rounds", rounds)
        for _ in range(rounds):
            address = rng.randrange(depth)
            await checker.step(write=(address, rng.getrandbits(width)), read=address)
            await checker.step(read=address)
            if rng.random() < 0.5:
                await checker.step(write=(address, rng.getrandbits(width)))
            await checker.step()
        await checker.drain()

    await with_timeout(body(), (depth + 4 * rounds + 100) * PERIOD_NS, "ns")
    assert checker.same_word == rounds, f"{checker.same_word} same-word reads"
    assert checker.checked > 2 * rounds, f"only {checker.checked} outputs checked"
    dut._log.info("checked o_rdata in %d cycles", checker.checked)
