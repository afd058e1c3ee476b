"""AXI4-Lite register and indirect table access, checked against the model."""

import logging
from collections import deque

from cocotbext.axi import AxiLiteBus, AxiLiteMaster
from pyuvm import uvm_component

from cqmodel import SlaEntry, StateEntry
from cqmodel import regs

from .profiles import PROFILES, pack_profiles
from .ticker import read_bits

OUTPUTS = ("awready", "wready", "bresp", "bvalid", "arready", "rdata", "rresp", "rvalid")
INPUTS = ("awaddr", "awvalid", "wdata", "wstrb", "wvalid", "bready", "araddr", "arvalid", "rready")
RESPONSE_NAMES = {0: "OKAY", 1: "EXOKAY", 2: "SLVERR", 3: "DECERR"}
COMMAND_CYCLES = 128


class _AxiPorts:
    """Presents the i_axi_/o_axi_ ports under one axi_ prefix."""

    def __init__(self, dut):
        self._log = dut._log
        self._name = dut._name
        for name in OUTPUTS:
            setattr(self, "axi_" + name, getattr(dut, "o_axi_" + name))
        for name in INPUTS:
            setattr(self, "axi_" + name, getattr(dut, "i_axi_" + name))


def axi_lite_bus(dut):
    """AXI4-Lite bus of a block with split i_axi_/o_axi_ ports."""
    return AxiLiteBus.from_prefix(_AxiPorts(dut), "axi")


def _contiguous_bytes(strobe):
    lanes = [lane for lane in range(4) if strobe >> lane & 1]
    if not lanes or lanes != list(range(lanes[0], lanes[-1] + 1)):
        raise ValueError(f"strobe {strobe:#x} is not one run of bytes")
    return lanes[0], len(lanes)


class RegisterAgent(uvm_component):
    """Register helper on top of AxiLiteMaster; its monitor feeds every handshake to the model."""

    def build_phase(self):
        self.dut = None
        self.scoreboard = None
        self.ticker = None
        self.master = None
        self.in_flight = 0
        self.write_expect = deque()
        self.read_expect = deque()
        self.write_address = deque()
        self.write_data = deque()
        self.last_write_cycle = None
        self.last_command_cycle = None

    def attach(self, dut, ticker, scoreboard):
        self.dut = dut
        self.ticker = ticker
        self.scoreboard = scoreboard
        self.ports = _AxiPorts(dut)
        self.master = AxiLiteMaster(AxiLiteBus.from_prefix(self.ports, "axi"), dut.i_clk)
        logging.getLogger(f"cocotb.{dut._name}.axi").setLevel(logging.WARNING)
        self.signals = {name: getattr(self.ports, "axi_" + name) for name in OUTPUTS + INPUTS}
        self.pending = []
        ticker.schedule(lambda cycle: cycle if self.in_flight or self.pending else None,
                        monitors=[self._monitor], late=[self._flush])

    # Monitor of the address and data handshakes
    def _monitor(self, cycle):
        if not self.in_flight:
            return
        signal = self.signals
        if read_bits(signal["awvalid"]) == "1" and read_bits(signal["awready"]) == "1":
            self.write_address.append((int(signal["awaddr"].value), cycle))
        if read_bits(signal["wvalid"]) == "1" and read_bits(signal["wready"]) == "1":
            self.write_data.append((int(signal["wdata"].value), int(signal["wstrb"].value), cycle))
        while self.write_address and self.write_data:
            address, address_cycle = self.write_address.popleft()
            data, strobe, data_cycle = self.write_data.popleft()
            done = max(address_cycle, data_cycle)
            self.pending.append(("write", address, data, strobe, done))
        if read_bits(signal["arvalid"]) == "1" and read_bits(signal["arready"]) == "1":
            self.pending.append(("read", int(signal["araddr"].value), 0, 0, cycle))

    # Model calls after the syncs and descriptors of the same cycle
    def _flush(self, cycle):
        for kind, address, data, strobe, done in self.pending:
            if kind == "write":
                response = self.scoreboard.axi_write(address, data, strobe, done)
                self.write_expect.append((address, data, strobe, response, done))
                self.last_write_cycle = done
                if address == regs.TBL_CMD:
                    self.last_command_cycle = done
            else:
                self.read_expect.append((address, self.scoreboard.axi_read(address, done), done))
        self.pending = []

    # Plain accesses
    async def write(self, address, data, strobe=0xF, check=True):
        """Write and compare the response with the model; return (response, handshake cycle)."""
        first, count = _contiguous_bytes(strobe)
        payload = ((data >> (8 * first)) & ((1 << (8 * count)) - 1)).to_bytes(count, "little")
        self.in_flight += 1
        self.ticker.kick()
        try:
            result = await self.master.write(address + first, payload)
        finally:
            self.in_flight -= 1
        response = int(result.resp)
        expected_address, _, _, expected, cycle = self.write_expect.popleft()
        if check and response != expected:
            self.scoreboard.check(
                False,
                f"write {address:#05x} <- {data:#010x} strobe {strobe:#x}: response "
                f"{RESPONSE_NAMES[response]}, expected {RESPONSE_NAMES[expected]}")
        return response, cycle

    async def read(self, address, check=True):
        """Read and compare with the model under its mask; return the value."""
        self.in_flight += 1
        self.ticker.kick()
        try:
            result = await self.master.read(address, 4)
        finally:
            self.in_flight -= 1
        value = int.from_bytes(result.data, "little")
        response = int(result.resp)
        _, (expected_response, expected, mask), cycle = self.read_expect.popleft()
        self.last_read = (value, response, cycle)
        if check and response != expected_response:
            self.scoreboard.check(
                False,
                f"read {address:#05x}: response {RESPONSE_NAMES[response]}, "
                f"expected {RESPONSE_NAMES[expected_response]}")
        if check and (value ^ expected) & mask != 0:
            self.scoreboard.check(
                False,
                f"read {address:#05x} at cycle {cycle}: {value:#010x}, expected {expected:#010x} "
                f"(compared bits {mask:#010x})")
        return value

    async def write_port(self, port, offset, value):
        return await self.write(regs.port_register(port, offset), value)

    async def read_port(self, port, offset):
        return await self.read(regs.port_register(port, offset))

    async def read_counter(self, port, offset, check=True):
        return await self.read(regs.counter_register(port, offset), check=check)

    async def read_utilization(self, port, offset, check=True):
        return await self.read(regs.utilization_register(port, offset), check=check)

    # Indirect tables
    async def command(self, table, operation, port, index=0, data=None):
        """Run one table command; return (result code, data words) after checking both."""
        if data is not None:
            for word in range(len(data)):
                if data[word] is not None:
                    await self.write(regs.TBL_DATA[word], data[word])
        await self.write(regs.TBL_CMD, regs.table_command(table, operation, port, index))
        issued = self.last_command_cycle
        busy_at = None
        while True:
            status = await self.read(regs.TBL_STATUS, check=False)
            if not status & 1:
                break
            busy_at = self.last_read[2]
        if busy_at is not None:
            self.scoreboard.defer_check(
                busy_at <= issued + COMMAND_CYCLES,
                f"table command {table}/{operation} port {port} index {index} issued at cycle "
                f"{issued} still busy {busy_at - issued} cycles later (limit {COMMAND_CYCLES})")
        result = (status >> 4) & 0xF
        expected = self.scoreboard.model.tbl_result
        self.scoreboard.check(
            result == expected,
            f"table command {table}/{operation} port {port} index {index}: result {result}, "
            f"expected {expected}")
        words = None
        if operation == regs.OP_READ and table in (regs.TABLE_SHADOW, regs.TABLE_ACTIVE,
                                                   regs.TABLE_STATE, regs.TABLE_MAP, regs.TABLE_ONU):
            words = [await self.read(address) for address in regs.TBL_DATA]
        return result, words

    async def shadow_write(self, port, index, entry):
        value = entry.pack()
        words = [(value >> (32 * word)) & 0xFFFFFFFF for word in range(4)]
        result, _ = await self.command(regs.TABLE_SHADOW, regs.OP_WRITE, port, index, words)
        return result

    async def read_sla(self, port, index, active=False):
        table = regs.TABLE_ACTIVE if active else regs.TABLE_SHADOW
        _, words = await self.command(table, regs.OP_READ, port, index)
        return SlaEntry.unpack(sum(word << (32 * number) for number, word in enumerate(words)))

    async def read_state(self, port, index):
        _, words = await self.command(regs.TABLE_STATE, regs.OP_READ, port, index)
        return StateEntry.unpack(sum(word << (32 * number) for number, word in enumerate(words)))

    async def map_insert(self, port, alloc_id, index):
        result, _ = await self.command(regs.TABLE_MAP, regs.OP_INSERT, port, index,
                                       [alloc_id, None, None, None])
        return result

    async def map_delete(self, port, alloc_id):
        result, _ = await self.command(regs.TABLE_MAP, regs.OP_DELETE, port, 0,
                                       [alloc_id, None, None, None])
        return result

    async def map_lookup(self, port, alloc_id):
        result, words = await self.command(regs.TABLE_MAP, regs.OP_LOOKUP, port, 0,
                                           [alloc_id, None, None, None])
        return result, words[0]

    async def onu_write(self, port, onu, profile=0, ploam=0):
        result, _ = await self.command(regs.TABLE_ONU, regs.OP_WRITE, port, onu,
                                       [profile | ploam << 2, None, None, None])
        return result

    async def onu_read(self, port, onu):
        """Return the ONU's (shadow profile, PLOAM request, active profile), checked against the model."""
        _, words = await self.command(regs.TABLE_ONU, regs.OP_READ, port, onu)
        return words[0] & 3, words[0] >> 2 & 1, words[0] >> 4 & 3

    async def onu_mode_write(self, port, onu, mode):
        """Write an ONU's mode with table 4 operation 2; return (result code, TBL_CMD handshake
        cycle)."""
        result, _ = await self.command(regs.TABLE_ONU, regs.OP_MODE, port, onu,
                                       [(mode & 3) << 8, None, None, None])
        return result, self.last_command_cycle

    async def onu_mode_read(self, port, onu):
        """Return the ONU's (mode, wake flag), checked against the model."""
        _, words = await self.command(regs.TABLE_ONU, regs.OP_READ, port, onu)
        return words[0] >> 8 & 3, words[0] >> 12 & 1

    async def write_power(self, port, probe_size, doze_log2, sleep_log2):
        """Write POWER: probe size Pz in units and the doze and sleep exponents."""
        return await self.write_port(port, regs.POWER,
                                     (probe_size & 0xFFFF) | (doze_log2 & 7) << 16
                                     | (sleep_log2 & 7) << 20)

    async def write_wake(self, port, threshold):
        """Write WAKE, the wake threshold Wt in units."""
        return await self.write_port(port, regs.WAKE, threshold & 0xFFFF)

    async def read_probes(self, port, check=True):
        return await self.read_utilization(port, regs.PROBES, check=check)

    async def read_wakes(self, port, check=True):
        return await self.read_utilization(port, regs.WAKES, check=check)

    async def write_profiles(self, port, profiles):
        """Write PROFILES with four (rate shift, FEC enable) pairs; return (response, cycle)."""
        return await self.write_port(port, PROFILES, pack_profiles(profiles))

    async def write_gaps(self, port, gaps):
        """Write GAPS01 and GAPS23; return the handshake cycle of the second."""
        await self.write_port(port, regs.GAPS01, gaps[0] | gaps[1] << 16)
        _, cycle = await self.write_port(port, regs.GAPS23, gaps[2] | gaps[3] << 16)
        return cycle

    async def deactivate(self, port, index, alloc_id):
        result, _ = await self.command(regs.TABLE_DEACTIVATE, regs.OP_DEACTIVATE, port, index,
                                       [alloc_id, None, None, None])
        return result

    async def commit(self, ports, wait=True):
        """Write COMMIT; optionally wait for the end of the check and compare its results."""
        _, cycle = await self.write(regs.COMMIT, ports)
        if wait:
            await self.ticker.until(cycle + self.scoreboard.model.params.check_cycles + 2)
            await self.read(regs.COMMIT_PENDING)
            await self.read(regs.COMMIT_REFUSED)
            await self.read(regs.COMMIT_SCALED)
        return cycle
