"""Single-port RAM wrapper against a dictionary."""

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
    dut.i_en.value = 0
    dut.i_we.value = 0
    dut.i_addr.value = 0
    dut.i_wdata.value = 0
    for _ in range(4):
        await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1


class RamChecker:
    """Drives one access per clock cycle and checks o_rdata every cycle.

    The read issued in cycle k must show on o_rdata from cycle k + 2 until
    the data of the next read arrives.
    """

    def __init__(self, dut, depth, width):
        self.dut = dut
        self.depth = depth
        self.width = width
        self.memory = {}
        self.cycle = 0
        self.reads = []
        self.current = None
        self.checked = 0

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

    async def step(self, operation=None, address=0, data=0):
        """Finish the current cycle: check outputs, then drive this cycle's access."""
        await FallingEdge(self.dut.i_clk)
        self.check_output()
        dut = self.dut
        if operation == "write":
            dut.i_en.value = 1
            dut.i_we.value = 1
            dut.i_addr.value = address
            dut.i_wdata.value = data
            self.memory[address] = data
        elif operation == "read":
            dut.i_en.value = 1
            dut.i_we.value = 0
            dut.i_addr.value = address
            dut.i_wdata.value = random.getrandbits(self.width)
            self.reads.append((self.cycle, address, self.memory[address]))
        else:
            dut.i_en.value = 0
            dut.i_we.value = random.getrandbits(1)
            dut.i_addr.value = random.randrange(self.depth)
            dut.i_wdata.value = random.getrandbits(self.width)
        self.cycle += 1

    async def drain(self):
        for _ in range(READ_LATENCY + 2):
            await self.step()


async def fill(checker, rng):
    checker.dut._log.info("filling %d words", checker.depth)
    for address in range(checker.depth):
        await checker.step("write", address, rng.getrandbits(checker.width))


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def random_access(dut):
    """Random reads, writes and idle cycles with the exact read latency."""
    depth, width = parameters(dut)
    rng = random.Random(0x5EED0001)
    random.seed(0x5EED0002)
    operations = 4000
    await reset(dut)
    checker = RamChecker(dut, depth, width)

    async def body():
        await fill(checker, rng)
        dut._log.info("running %d random accesses", operations)
        for count in range(operations):
            choice = rng.random()
            address = rng.randrange(depth)
            if choice < 0.45:
                await checker.step("read", address)
            elif choice < 0.8:
                await checker.step("write", address, rng.getrandbits(width))
            else:
                await checker.step()
            if count % 1000 == 999:
                dut._log.info("%d accesses, %d outputs checked", count + 1, checker.checked)
        await checker.drain()

    await with_timeout(body(), (depth + operations + 100) * PERIOD_NS, "ns")
    assert checker.checked > operations // 3, f"only {checker.checked} outputs checked"
    dut._log.info("checked o_rdata in %d cycles", checker.checked)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def read_after_write(dut):
    """Reads right after writes of the same word, back-to-back reads, and held data."""
    depth, width = parameters(dut)
    rng = random.Random(0x5EED0003)
    random.seed(0x5EED0004)
    rounds = 500
    await reset(dut)
    checker = RamChecker(dut, depth, width)

    async def body():
        await fill(checker, rng)
        dut._log.info("running %d write-read rounds", rounds)
        for _ in range(rounds):
            address = rng.randrange(depth)
            await checker.step("write", address, rng.getrandbits(width))
            await checker.step("read", address)
            await checker.step("write", address, rng.getrandbits(width))
            await checker.step("read", rng.randrange(depth))
            await checker.step("read", address)
            for _ in range(rng.randrange(4)):
                await checker.step()
            await checker.step("write", rng.randrange(depth), rng.getrandbits(width))
        await checker.drain()

    await with_timeout(body(), (depth + 12 * rounds + 100) * PERIOD_NS, "ns")
    assert checker.checked > rounds * 3, f"only {checker.checked} outputs checked"
    dut._log.info("checked o_rdata in %d cycles", checker.checked)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def every_word(dut):
    """Every word, row and column holds its own value."""
    depth, width = parameters(dut)
    rng = random.Random(0x5EED0005)
    random.seed(0x5EED0006)
    await reset(dut)
    checker = RamChecker(dut, depth, width)

    async def body():
        await fill(checker, rng)
        dut._log.info("reading back %d words", depth)
        for address in range(depth):
            await checker.step("read", address)
        await checker.drain()

    await with_timeout(body(), (2 * depth + 100) * PERIOD_NS, "ns")
    assert checker.checked >= depth, f"only {checker.checked} outputs checked"
    dut._log.info("checked o_rdata in %d cycles", checker.checked)
