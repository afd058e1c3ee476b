"""Register file smoke tests: AXI4-Lite access, counters, interrupts and table commands."""

import random
import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer
from cocotbext.axi import AxiLiteMaster, AxiResp
from cqenv.registers import axi_lite_bus

# Build under test
NUM_PORTS = 2
TCONTS_PER_PORT = 128
ONUS_PER_PORT = 32
PPE = NUM_PORTS // 2
LIDX_W = (TCONTS_PER_PORT - 1).bit_length()
EIDX_W = max(PPE - 1, 0).bit_length() + LIDX_W
OIDX_W = (ONUS_PER_PORT - 1).bit_length()
FRAME = 38880
MAX_GRANT = 16383
DATA_W = 256
DATA_WORDS = DATA_W // 32
SLA_W = 106
# Release 1.3
ID_VALUE = 0x4351_0103

# Register addresses
ID, CONFIG0, CONFIG1, STATUS = 0x000, 0x004, 0x008, 0x00C
IRQ_STATUS, IRQ_ENABLE, OVERFLOW_STICKY, PROFILE_REFUSED = 0x010, 0x014, 0x018, 0x01C
TBL_CMD, TBL_STATUS, TBL_DATA0, TBL_DATA4 = 0x020, 0x024, 0x030, 0x050
COMMIT, COMMIT_PENDING = 0x040, 0x044
GUARANTEE_DROPS = 0x38
IRQ_GUARANTEE_DROP = 1 << 6
IRQ_FORECAST_LATE = 1 << 7
IRQ_FORECAST_DROP = 1 << 8
IRQ_ONU_WAKE = 1 << 9
IRQ_MISS = 1 << 0
FORECAST, SLOT_EPOCH, GAPS01, GAPS23, PROFILES = 0x28, 0x2C, 0x10, 0x14, 0x30
POWER, WAKE = 0x34, 0x38
POWER_RESET = 0x0033_0008
FC_RECORDS, FC_DROPPED_UNITS = 0x08, 0x20
PROBES, WAKES = 0x24, 0x28

# Table results
RESULT_DONE, RESULT_BUSY, RESULT_FIXED_SIZE, RESULT_BAD_COMMAND = 0, 1, 5, 6
RESULT_CHANNEL_HELD = 7


def tbl_data(word):
    return TBL_DATA0 + 4 * word if word < 4 else TBL_DATA4 + 4 * (word - 4)


def param(port, offset):
    return 0x100 + 0x40 * port + offset


def counter(port, offset):
    return 0x800 + 0x40 * port + offset


def utilization(port, offset):
    return 0xC00 + 0x40 * port + offset


# Enumerations from the specification
SLOT_SLA_READ, SLOT_SLA_WRITE, SLOT_STATE_READ, SLOT_STATE_WRITE = range(4)
SLOT_STATS_READ, SLOT_STATS_TAKE, SLOT_STATS_CLEAR = range(4, 7)
SLOT_OP_W = 3
MAP_LOOKUP, MAP_INSERT, MAP_DELETE = range(3)
MAP_OK, MAP_FULL, MAP_DUPLICATE, MAP_NOT_FOUND = range(4)

# Profile fields of the port parameters and the ONU config record, low bits first
NUM_PROFILES = 4
UNIT_W = 16
SHIFT_W = 2
# cq_port_cfg_t from its low end: wake threshold, sleep and doze exponents, probe size,
# SURPLUS_RESERVE, FEC enables, rate shifts, gaps
PROBE_LOG2_W = 3
CFG_WAKE_LSB = 0
CFG_SLEEP_LSB = CFG_WAKE_LSB + UNIT_W
CFG_DOZE_LSB = CFG_SLEEP_LSB + PROBE_LOG2_W
CFG_PROBE_LSB = CFG_DOZE_LSB + PROBE_LOG2_W
CFG_FEC_LSB = CFG_PROBE_LSB + UNIT_W + 10
CFG_SHIFT_LSB = CFG_FEC_LSB + NUM_PROFILES
CFG_GAP_LSB = CFG_SHIFT_LSB + SHIFT_W * NUM_PROFILES
# cq_onu_cfg_t: PLOAM request, active profile, shadow profile, wake flag, mode
ONU_CFG_W = 8
ONU_AWAKE, ONU_DOZE, ONU_SLEEP = range(3)
# XGS-PON takes rate shift 0 only
SHIFT_MAX = 0


def onu_cfg(shadow=0, active=0, ploam=0, mode=0, wake=0):
    return mode << 6 | wake << 5 | shadow << 3 | active << 1 | ploam


def onu_fields(value):
    """(shadow, active, ploam, mode, wake) of a cq_onu_cfg_t value."""
    return (value >> 3 & 3, value >> 1 & 3, value & 1, value >> 6 & 3, value >> 5 & 1)


def onu_data0(shadow=0, active=0, ploam=0, mode=0, wake=0):
    """TBL_DATA0 of a table 4 read as the specification lays it out."""
    return shadow | ploam << 2 | active << 4 | mode << 8 | wake << 12


def power_fields(dut, port):
    """(probe size, doze exponent, sleep exponent, wake threshold) driven to the port."""
    width = len(dut.o_port_cfg) // NUM_PORTS
    value = field(int(dut.o_port_cfg.value), port, width)
    return (value >> CFG_PROBE_LSB & 0xFFFF, value >> CFG_DOZE_LSB & 7,
            value >> CFG_SLEEP_LSB & 7, value >> CFG_WAKE_LSB & 0xFFFF)


def profiles_word(profiles):
    """PROFILES register value of (shift, fec) pairs."""
    return sum((shift | fec << 2) << (4 * number) for number, (shift, fec) in enumerate(profiles))

# Event bits of one port, miss in the top bit
EVENT_BITS = ["miss", "overrun", "fifo_overflow", "unmapped", "report_unmapped", "header_error",
              "lost_burst", "crc_error", "late_quiet"]

# Forecast event bits of one port, record in the top bit, and the counter of each
FC_EVENT_BITS = ["record", "late_share", "refused_old", "refused_horizon", "refused_unbound",
                 "refused_disabled"]
FC_EVENT_COUNTERS = {"record": 0x08, "late_share": 0x0C, "refused_old": 0x10,
                     "refused_horizon": 0x14, "refused_unbound": 0x18, "refused_disabled": 0x1C}


def sla_entry(active=1, alloc_id=0, onu=0, reporting=0, fixed_interval=0, fixed_size=0,
              assured=0, nonassured=0, maximum=0, weight=0, channel_valid=0, channel=0):
    return (weight | maximum << 8 | nonassured << 24 | assured << 40 | fixed_size << 56
            | fixed_interval << 72 | reporting << 75 | onu << 76 | alloc_id << 84 | active << 98
            | channel_valid << 99 | channel << 100)


def binding(value):
    """The forecast channel an active entry holds, or None."""
    if value >> 98 & 1 and value >> 99 & 1:
        return value >> 100 & 0x3F
    return None


def guaranteed(value):
    """Active with a fixed size or an assured figure above 0."""
    return value >> 98 & 1 and (value >> 56 & 0xFFFF or value >> 40 & 0xFFFF)


def sum_fields(old, new):
    """Sum update of a shadow write: the ONU matters only for a guaranteed entry."""
    def side(value):
        active = value >> 98 & 1
        flag = int(bool(guaranteed(value)))
        return (value >> 56 & 0xFFFF if active else 0, value >> 40 & 0xFFFF if active else 0,
                value >> 76 & 0xFF if flag else None, flag)
    return side(old) + side(new)


def sla_fields(value):
    return {"active": value >> 98 & 1, "fixed_size": value >> 56 & 0xFFFF,
            "assured": value >> 40 & 0xFFFF}


def field(value, index, width):
    return value >> (index * width) & ((1 << width) - 1)


def set_field(handle, index, width, value):
    current = int(handle.value)
    mask = ((1 << width) - 1) << (index * width)
    handle.value = (current & ~mask) | (value << (index * width))


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.slot_log = []
        self.map_log = []
        self.sum_log = []
        self.onu_writes = []
        self.index_log = []
        self.sla = {}
        self.state = {}
        self.stats = {}
        self.maps = [dict() for _ in range(NUM_PORTS)]
        self.onu_cfg = {}
        self.slot_delay = (1, 16)
        self.channels = int(dut.FORECAST_CHANNELS.value)

    async def start(self, init_done=1, master=True):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
        for name in ["i_init_done", "i_axi_awaddr", "i_axi_awvalid", "i_axi_wdata", "i_axi_wstrb",
                     "i_axi_wvalid", "i_axi_bready", "i_axi_araddr", "i_axi_arvalid",
                     "i_axi_rready", "i_events", "i_replaced", "i_deferred_valid",
                     "i_deferred_port", "i_deferred_count", "i_list_done", "i_list_port",
                     "i_list_granted", "i_list_capacity", "i_list_dropped", "i_list_opens",
                     "i_list_used", "i_list_idle", "i_latency_valid", "i_latency",
                     "i_frame_number", "i_assured_scale", "i_overflow_sticky", "i_quiet_applied",
                     "i_quiet_late", "i_commit_pending", "i_commit_checking", "i_commit_refused",
                     "i_commit_scaled", "i_irq_refused", "i_irq_scaled", "i_shadow_busy",
                     "i_slot_done", "i_slot_rdata", "i_map_done", "i_map_status", "i_map_index",
                     "i_onu_rdata", "i_fc_events", "i_list_fc_dropped", "i_commit_taken",
                     "i_pending_gap", "i_pending_shift", "i_pending_fec", "i_list_in_time",
                     "i_list_probes", "i_wake_event", "i_wake_port"]:
            getattr(dut, name).value = 0
        dut.i_rst_n.value = 0
        await Timer(1, "ns")
        self.master = AxiLiteMaster(axi_lite_bus(dut), dut.i_clk) if master else None
        for _ in range(3):
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            assert int(dut.o_axi_awready.value) == 0, "awready high in reset"
            assert int(dut.o_axi_wready.value) == 0, "wready high in reset"
            assert int(dut.o_axi_arready.value) == 0, "arready high in reset"
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        dut.i_init_done.value = init_done
        cocotb.start_soon(self.count_cycles())
        cocotb.start_soon(self.slot_responder())
        cocotb.start_soon(self.map_responder())
        cocotb.start_soon(self.onu_responder())
        cocotb.start_soon(self.sum_monitor())
        cocotb.start_soon(self.index_monitor())

        # The channel owner table is emptied after reset, one word per port and channel
        waited = 0
        while not int(dut.o_init_done.value):
            await RisingEdge(dut.i_clk)
            waited += 1
            assert waited <= NUM_PORTS * self.channels + 4, "owner table sweep never ended"

    async def count_cycles(self):
        while True:
            await RisingEdge(self.dut.i_clk)
            self.cycle += 1

    async def read(self, address):
        response = await self.master.read(address, 4)
        return int.from_bytes(response.data, "little"), response.resp

    async def write(self, address, value):
        response = await self.master.write(address, value.to_bytes(4, "little"))
        return response.resp

    async def read_ok(self, address):
        value, resp = await self.read(address)
        assert resp == AxiResp.OKAY, f"read of 0x{address:03x} answered {resp}"
        return value

    async def write_ok(self, address, value):
        resp = await self.write(address, value)
        assert resp == AxiResp.OKAY, f"write of 0x{address:03x} answered {resp}"

    # Answer engine slots after a random delay from the Python tables
    async def slot_responder(self):
        dut = self.dut
        pending = [None, None]
        while True:
            await FallingEdge(dut.i_clk)
            done = 0
            rdata = int(dut.i_slot_rdata.value)
            # Read each output once for both engines
            requests = int(dut.o_slot_req.value)
            ops = int(dut.o_slot_op.value)
            shadows = int(dut.o_slot_shadow.value)
            indices = int(dut.o_slot_index.value)
            wdatas = int(dut.o_slot_wdata.value)
            for engine in range(2):
                request = requests >> engine & 1
                current = (field(ops, engine, SLOT_OP_W), shadows >> engine & 1,
                           field(indices, engine, EIDX_W), field(wdatas, engine, DATA_W))
                if pending[engine] is None:
                    if request:
                        pending[engine] = [random.randint(*self.slot_delay), current]
                        self.slot_log.append((engine,) + current)
                    continue
                assert request, "slot request dropped before done"
                assert current == pending[engine][1], "slot request changed before done"
                pending[engine][0] -= 1
                if pending[engine][0] > 0:
                    continue
                op, shadow, index, wdata = current
                if op == SLOT_SLA_READ:
                    value = self.sla.get((engine, shadow, index), 0)
                elif op == SLOT_SLA_WRITE:
                    self.sla[(engine, shadow, index)] = wdata
                    value = random.getrandbits(DATA_W)
                elif op == SLOT_STATE_READ:
                    value = self.state.get((engine, index), 0)
                elif op == SLOT_STATS_READ:
                    value = self.stats.get((engine, index), 0)
                elif op == SLOT_STATS_TAKE:
                    value = self.stats.pop((engine, index), 0)
                elif op == SLOT_STATS_CLEAR:
                    value = random.getrandbits(DATA_W)
                else:
                    self.state[(engine, index)] = wdata
                    value = random.getrandbits(DATA_W)
                mask = ((1 << DATA_W) - 1) << (DATA_W * engine)
                rdata = (rdata & ~mask) | (value << (DATA_W * engine))
                done |= 1 << engine
                pending[engine] = None
            dut.i_slot_done.value = done
            dut.i_slot_rdata.value = rdata

    # Answer map updates from a Python map per port
    async def map_responder(self):
        dut = self.dut
        pending = [None] * NUM_PORTS
        while True:
            await FallingEdge(dut.i_clk)
            done = 0
            requests = int(dut.o_map_req.value)
            request_fields = (int(dut.o_map_op.value), int(dut.o_map_alloc_id.value),
                              int(dut.o_map_index.value))
            for port in range(NUM_PORTS):
                request = requests >> port & 1
                current = request_fields
                if pending[port] is None:
                    if request:
                        pending[port] = [random.randint(1, 6), current]
                        self.map_log.append((port,) + current)
                    continue
                assert request, "map request dropped before done"
                assert current == pending[port][1], "map request changed before done"
                pending[port][0] -= 1
                if pending[port][0] > 0:
                    continue
                op, alloc_id, index = current
                table = self.maps[port]
                found_index = 0
                if op == MAP_INSERT:
                    status = MAP_DUPLICATE if alloc_id in table else MAP_OK
                    table.setdefault(alloc_id, index)
                elif op == MAP_LOOKUP:
                    status = MAP_OK if alloc_id in table else MAP_NOT_FOUND
                    found_index = table.get(alloc_id, random.getrandbits(10))
                else:
                    status = MAP_OK if table.pop(alloc_id, None) is not None else MAP_NOT_FOUND
                set_field(dut.i_map_status, port, 2, status)
                set_field(dut.i_map_index, port, 10, found_index)
                done |= 1 << port
                pending[port] = None
            dut.i_map_done.value = done

    # ONU config answers in the clock cycle after the read, garbage otherwise; a write keeps the
    # fields as the packer does: a mode write takes the mode and clears the wake flag, any other
    # write takes the shadow profile index and the PLOAM request
    async def onu_responder(self):
        dut = self.dut
        answer = [None, None]
        while True:
            await FallingEdge(dut.i_clk)
            rdata = 0
            address = int(dut.o_onu_addr.value)
            writes = int(dut.o_onu_we.value)
            reads = int(dut.o_onu_re.value)
            for engine in range(2):
                cfg = answer[engine] if answer[engine] is not None else \
                    random.getrandbits(ONU_CFG_W)
                rdata |= cfg << (ONU_CFG_W * engine)
                answer[engine] = None
                if writes >> engine & 1:
                    wdata = int(dut.o_onu_wdata.value)
                    mode_write = int(dut.o_onu_mode.value)
                    shadow, active, ploam, mode, wake = onu_fields(
                        self.onu_cfg.get((engine, address), 0))
                    new_shadow, _, new_ploam, new_mode, _ = onu_fields(wdata)
                    if mode_write:
                        self.onu_cfg[(engine, address)] = onu_cfg(shadow, active, ploam, new_mode)
                    else:
                        self.onu_cfg[(engine, address)] = onu_cfg(new_shadow, active, new_ploam,
                                                                  mode, wake)
                    self.onu_writes.append((engine, address, wdata, mode_write))
                if reads >> engine & 1:
                    answer[engine] = self.onu_cfg.get((engine, address), 0)
            dut.i_onu_rdata.value = rdata

    async def sum_monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.i_clk)
            if int(dut.o_sum_valid.value):
                sub_flag = int(dut.o_sum_sub_guaranteed.value)
                add_flag = int(dut.o_sum_add_guaranteed.value)
                self.sum_log.append((int(dut.o_sum_port.value), int(dut.o_sum_sub_fixed.value),
                                     int(dut.o_sum_sub_assured.value),
                                     int(dut.o_sum_sub_onu.value) if sub_flag else None,
                                     sub_flag, int(dut.o_sum_add_fixed.value),
                                     int(dut.o_sum_add_assured.value),
                                     int(dut.o_sum_add_onu.value) if add_flag else None,
                                     add_flag))

    async def index_monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.i_clk)
            if int(dut.o_index_valid.value):
                self.index_log.append((int(dut.o_index_port.value), int(dut.o_index_onu.value),
                                       int(dut.o_index_profile.value)))

    async def command(self, table, op, port, index, data=None):
        """Run one table command and return its result code and duration in clock cycles."""
        if data is not None:
            for word in range(DATA_WORDS):
                await self.write_ok(tbl_data(word), data >> (32 * word) & 0xFFFFFFFF)
        self.slot_log.clear()
        self.map_log.clear()
        self.sum_log.clear()
        self.index_log.clear()
        self.onu_writes.clear()
        await self.write_ok(TBL_CMD, table | op << 4 | port << 8 | index << 16)
        start = self.cycle
        while True:
            status = await self.read_ok(TBL_STATUS)
            if not status & 1:
                break
            assert self.cycle - start < 400, "table command never finished"
        return status >> 4 & 0xF, self.cycle - start

    async def data(self):
        value = 0
        for word in range(DATA_WORDS):
            value |= await self.read_ok(tbl_data(word)) << (32 * word)
        return value

    async def pulse(self, name, value):
        handle = getattr(self.dut, name)
        await FallingEdge(self.dut.i_clk)
        handle.value = value
        await FallingEdge(self.dut.i_clk)
        handle.value = 0


def slot_index(port, index):
    return ((port % PPE) << LIDX_W | index) if PPE > 1 else index


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_identity_and_reset_values(dut):
    """Identity, configuration and per-port reset values."""
    bench = Bench(dut)
    await bench.start()
    assert await bench.read_ok(ID) == ID_VALUE
    assert await bench.read_ok(CONFIG0) == NUM_PORTS << 8
    assert await bench.read_ok(CONFIG1) == ONUS_PER_PORT << 16 | TCONTS_PER_PORT
    assert await bench.read_ok(STATUS) == 1
    assert await bench.read_ok(PROFILE_REFUSED) == 0
    for port in range(NUM_PORTS):
        dut._log.info("checking reset values of port %d", port)
        expected = {0x00: 0, 0x04: 0x00000080, 0x08: 0x04000400, 0x0C: 0x04080000, 0x10: 0,
                    0x14: 0, 0x18: 32 << 16 | FRAME, 0x1C: 0, 0x20: 0, 0x24: 0, FORECAST: 0,
                    SLOT_EPOCH: 0, PROFILES: 0, POWER: POWER_RESET, WAKE: 0}
        for offset, value in expected.items():
            got = await bench.read_ok(param(port, offset))
            assert got == value, f"port {port} offset 0x{offset:02x}: 0x{got:08x} != 0x{value:08x}"
        for offset in range(0, GUARANTEE_DROPS + 4, 4):
            assert await bench.read_ok(counter(port, offset)) == 0
        for offset in range(0x00, WAKES + 4, 4):
            assert await bench.read_ok(utilization(port, offset)) == 0
        assert power_fields(dut, port) == (8, 3, 3, 0), "low-power parameters after reset"
    assert int(dut.o_guar_cap.value) == FRAME | FRAME << 16
    assert int(dut.o_fc_cfg.value) == 0, "forecast parameters not zero after reset"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_read_write_strobes_and_errors(dut):
    """Read-write registers honour strobes, read-only ignore writes, unmapped answer SLVERR."""
    bench = Bench(dut)
    await bench.start()

    # Full writes and readback; SETPOINTS holds the idle setpoint alone and reads 0 above it
    await bench.write_ok(param(1, 0x04), 0x12345678)
    assert await bench.read_ok(param(1, 0x04)) == 0x00005678
    await bench.write_ok(param(1, 0x08), 0x12345678)
    assert await bench.read_ok(param(1, 0x08)) == 0x12345678
    await bench.write_ok(param(0, 0x00), 0xFFFFFFFF)
    assert await bench.read_ok(param(0, 0x00)) == 0x31

    # One byte at a time through the strobes
    dut._log.info("checking write strobes")
    response = await bench.master.write(param(0, 0x08) + 2, b"\xAB")
    assert response.resp == AxiResp.OKAY
    assert await bench.read_ok(param(0, 0x08)) == 0x04AB0400
    response = await bench.master.write(param(0, 0x10) + 1, b"\xCD\xEF")
    assert await bench.read_ok(param(0, 0x10)) == 0x00EFCD00

    # Parameters reach the ports, the gaps only as shadow figures until a commit
    cfg = int(dut.o_port_cfg.value)
    cfg_w = len(dut.o_port_cfg) // NUM_PORTS
    port0 = cfg >> 0 & ((1 << cfg_w) - 1)
    assert port0 >> (cfg_w - 1) & 1 == 1, "enable not driven"
    assert port0 >> (cfg_w - 3) & 3 == 3, "cycle_log2 not driven"
    assert port0 >> CFG_GAP_LSB & (1 << (UNIT_W * NUM_PROFILES)) - 1 == 0, \
        "gaps in force before any commit"
    shadow = int(dut.o_shadow_gap.value)
    assert field(shadow, 0, UNIT_W) == 0xCD00, "gap of profile 0 not in the shadow set"
    assert field(shadow, 1, UNIT_W) == 0x00EF, "gap of profile 1 not in the shadow set"

    # Read-only registers keep their value
    assert await bench.write(ID, 0) == AxiResp.OKAY
    assert await bench.read_ok(ID) == ID_VALUE
    assert await bench.write(counter(0, 0x00), 5) == AxiResp.OKAY

    # Unmapped addresses and absent ports
    dut._log.info("checking unmapped addresses")
    for address in [0x028, 0x02C, 0x060, 0x0FC, param(0, 0x3C), param(1, 0x3C),
                    param(NUM_PORTS, 0), param(NUM_PORTS, FORECAST), param(15, 0), 0x500, 0x7FC,
                    counter(0, 0x3C), counter(NUM_PORTS, 0), counter(15, 0x34),
                    utilization(0, 0x2C), utilization(1, 0x3C), utilization(NUM_PORTS, 0),
                    utilization(NUM_PORTS, WAKES),
                    utilization(NUM_PORTS, FC_RECORDS), utilization(15, 0x04), 0xFFC]:
        value, resp = await bench.read(address)
        assert resp == AxiResp.SLVERR, f"read of 0x{address:03x} answered {resp}"
        assert value == 0
        assert await bench.write(address, 0xFFFFFFFF) == AxiResp.SLVERR
    assert await bench.read_ok(param(1, 0x04)) == 0x00005678
    assert await bench.read_ok(param(1, 0x08)) == 0x12345678


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_write_channel_orders(dut):
    """Address and data in either order or together, with a slow response taker."""
    bench = Bench(dut)
    await bench.start(master=False)
    dut.i_axi_rready.value = 1

    async def raw_write(address, data, strobe, order):
        await FallingEdge(dut.i_clk)
        if order in ("aw", "both"):
            dut.i_axi_awaddr.value = address
            dut.i_axi_awvalid.value = 1
        if order in ("w", "both"):
            dut.i_axi_wdata.value = data
            dut.i_axi_wstrb.value = strobe
            dut.i_axi_wvalid.value = 1
        for _ in range(3):
            await ReadOnly()
            aw_done = int(dut.i_axi_awvalid.value) and int(dut.o_axi_awready.value)
            w_done = int(dut.i_axi_wvalid.value) and int(dut.o_axi_wready.value)
            await FallingEdge(dut.i_clk)
            if aw_done:
                dut.i_axi_awvalid.value = 0
            if w_done:
                dut.i_axi_wvalid.value = 0
            if order == "aw" and aw_done:
                dut.i_axi_wdata.value = data
                dut.i_axi_wstrb.value = strobe
                dut.i_axi_wvalid.value = 1
                order = "done"
            elif order == "w" and w_done:
                dut.i_axi_awaddr.value = address
                dut.i_axi_awvalid.value = 1
                order = "done"
        assert not int(dut.i_axi_awvalid.value) and not int(dut.i_axi_wvalid.value), \
            "write not accepted"
        waited = 0
        await FallingEdge(dut.i_clk)
        while not int(dut.o_axi_bvalid.value):
            await FallingEdge(dut.i_clk)
            waited += 1
            assert waited < 10, "no write response"
        for _ in range(2):
            await FallingEdge(dut.i_clk)
            assert int(dut.o_axi_bvalid.value), "response dropped before bready"
            assert int(dut.o_axi_awready.value) == 0, "second write taken while response waits"
        resp = int(dut.o_axi_bresp.value)
        dut.i_axi_bready.value = 1
        await FallingEdge(dut.i_clk)
        dut.i_axi_bready.value = 0
        return resp

    async def raw_read(address):
        await FallingEdge(dut.i_clk)
        dut.i_axi_araddr.value = address
        dut.i_axi_arvalid.value = 1
        await RisingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)
        dut.i_axi_arvalid.value = 0
        while not int(dut.o_axi_rvalid.value):
            await FallingEdge(dut.i_clk)
        return int(dut.o_axi_rdata.value), int(dut.o_axi_rresp.value)

    for order, value in [("aw", 0x11111111), ("w", 0x22222222), ("both", 0x33333333)]:
        dut._log.info("writing with %s first", order)
        assert await raw_write(param(0, 0x14), value, 0xF, order) == 0
        assert (await raw_read(param(0, 0x14)))[0] == value
    assert await raw_write(param(0, 0x14), 0xAABBCCDD, 0b0101, "both") == 0
    assert (await raw_read(param(0, 0x14)))[0] == 0x33BB33DD
    assert await raw_write(0x500, 0, 0xF, "w") == 2


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_back_to_back(dut):
    """Queued writes and reads complete at the rate of the slave's handshakes."""
    bench = Bench(dut)
    await bench.start()
    values = [random.getrandbits(32) for _ in range(8)]
    handshakes = {"b": [], "r": [], "aw": [], "ar": []}

    async def watch():
        cycle = 0
        while True:
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            cycle += 1
            if int(dut.o_axi_bvalid.value) and int(dut.i_axi_bready.value):
                handshakes["b"].append(cycle)
            if int(dut.o_axi_rvalid.value) and int(dut.i_axi_rready.value):
                handshakes["r"].append(cycle)
            if int(dut.i_axi_awvalid.value) and int(dut.o_axi_awready.value):
                handshakes["aw"].append(cycle)
            if int(dut.i_axi_arvalid.value) and int(dut.o_axi_arready.value):
                handshakes["ar"].append(cycle)

    cocotb.start_soon(watch())
    offsets = [0x04, 0x08, 0x10, 0x14]
    # SETPOINTS keeps bits 15:0 only
    read_masks = {0x04: 0x0000FFFF}
    writes = [cocotb.start_soon(bench.master.write(param(index % 2, offsets[index // 2]),
                                                   value.to_bytes(4, "little")))
              for index, value in enumerate(values)]
    for task in writes:
        await task
    reads = [cocotb.start_soon(bench.master.read(param(index % 2, offsets[index // 2]), 4))
             for index in range(8)]
    results = [await task for task in reads]
    for index, result in enumerate(results):
        mask = read_masks.get(offsets[index // 2], 0xFFFFFFFF)
        assert int.from_bytes(result.data, "little") == values[index] & mask, \
            f"read {index} mismatch"
    dut._log.info("handshake cycles %s", handshakes)
    for response, request in (("b", "aw"), ("r", "ar")):
        for cycle in handshakes[response][:-1]:
            following = [c for c in handshakes[request] if c > cycle]
            assert following and following[0] - cycle <= 1, \
                f"{request} not taken in the clock cycle after the {response} handshake"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_interrupts_and_counters(dut):
    """Interrupt status, enable and W1C, sticky overflow clear, counters."""
    bench = Bench(dut)
    await bench.start()
    events_w = len(EVENT_BITS)

    def event(port, name):
        return 1 << (port * events_w + (events_w - 1 - EVENT_BITS.index(name)))

    # Event pulses count and raise interrupts
    for name in EVENT_BITS:
        await bench.pulse("i_events", event(1, name))
    await bench.pulse("i_events", event(0, "miss") | event(1, "miss"))
    # An unmapped allocation and an unmapped report in one clock cycle count two
    await bench.pulse("i_events", event(1, "unmapped") | event(1, "report_unmapped"))
    await bench.pulse("i_replaced", 0b10)
    await bench.pulse("i_irq_refused", 1)
    await bench.pulse("i_quiet_late", 0b01)
    expected_counts = [3, 1, 1, 4, 1, 1, 1]
    for offset, count in enumerate(expected_counts):
        got = await bench.read_ok(counter(1, 4 * offset))
        assert got == count, f"counter 0x{4 * offset:02x} of port 1: {got} != {count}"
    assert await bench.read_ok(counter(0, 0)) == 1
    status = await bench.read_ok(IRQ_STATUS)
    assert status == 0b101111, f"IRQ_STATUS 0x{status:x}"
    assert int(dut.o_irq.value) == 0, "irq raised while disabled"

    # Enable one bit, clear through the strobes
    dut._log.info("checking interrupt enable and write-one-to-clear")
    await bench.write_ok(IRQ_ENABLE, 0b000010)
    await FallingEdge(dut.i_clk)
    assert int(dut.o_irq.value) == 1
    response = await bench.master.write(IRQ_STATUS + 1, b"\xFF")
    assert await bench.read_ok(IRQ_STATUS) == 0b101111, "byte with low strobe cleared bits"
    await bench.write_ok(IRQ_STATUS, 0b000010)
    assert await bench.read_ok(IRQ_STATUS) == 0b101101
    await FallingEdge(dut.i_clk)
    assert int(dut.o_irq.value) == 0
    await bench.write_ok(IRQ_STATUS, 0xFFFFFFFF)
    assert await bench.read_ok(IRQ_STATUS) == 0

    # Sticky overflow reads the input and clears by pulse
    dut.i_overflow_sticky.value = 0b10
    assert await bench.read_ok(OVERFLOW_STICKY) == 0b10
    clears = []

    async def watch_clear():
        while True:
            await FallingEdge(dut.i_clk)
            if int(dut.o_overflow_clear.value):
                clears.append(int(dut.o_overflow_clear.value))

    cocotb.start_soon(watch_clear())
    await bench.write_ok(OVERFLOW_STICKY, 0b10)
    for _ in range(3):
        await FallingEdge(dut.i_clk)
    assert clears == [0b10], f"overflow clear pulses {clears}"

    # Deferred bursts, list figures and latency
    dut._log.info("checking list figures and latency")
    dut.i_deferred_port.value = 1 << 4
    dut.i_deferred_count.value = 7 << 10
    await bench.pulse("i_deferred_valid", 0b10)
    dut.i_list_port.value = 1 << 4
    dut.i_list_granted.value = 1234 << 32
    dut.i_list_capacity.value = 5678 << 32
    await bench.pulse("i_list_done", 0b10)
    for latency in [300, 900, 500]:
        dut.i_latency.value = latency
        await bench.pulse("i_latency_valid", 0b01)
    dut.i_assured_scale.value = 40000 << 17 | 65536
    dut.i_frame_number.value = 0xBEEF
    assert await bench.read_ok(counter(1, 0x1C)) == 7
    assert await bench.read_ok(counter(1, 0x28)) == 1234
    assert await bench.read_ok(counter(1, 0x2C)) == 5678

    # Utilization of the last computation that opened a DBA cycle
    dut._log.info("checking utilization registers")
    dut.i_list_used.value = 4321 << 32 | 11
    dut.i_list_idle.value = 8765 << 32 | 22
    dut.i_list_opens.value = 0b11
    await bench.pulse("i_list_done", 0b10)
    assert await bench.read_ok(utilization(1, 0x00)) == 4321
    assert await bench.read_ok(utilization(1, 0x04)) == 8765
    assert await bench.read_ok(utilization(0, 0x00)) == 0
    dut.i_list_opens.value = 0b01
    dut.i_list_used.value = 99 << 32 | 11
    await bench.pulse("i_list_done", 0b10)
    assert await bench.read_ok(utilization(1, 0x00)) == 4321
    assert await bench.write(utilization(1, 0x00), 5) == AxiResp.OKAY
    assert await bench.read_ok(utilization(1, 0x00)) == 4321
    dut.i_list_port.value = 0
    await bench.pulse("i_list_done", 0b01)
    assert await bench.read_ok(utilization(0, 0x00)) == 11
    assert await bench.read_ok(utilization(0, 0x04)) == 22
    dut.i_list_port.value = 1 << 4
    assert await bench.read_ok(counter(0, 0x20)) == 500
    assert await bench.read_ok(counter(0, 0x24)) == 900
    await bench.write_ok(counter(0, 0x24), 0)
    assert await bench.read_ok(counter(0, 0x24)) == 0
    assert await bench.read_ok(counter(1, 0x30)) == 40000
    assert await bench.read_ok(counter(0, 0x30)) == 65536
    assert await bench.read_ok(counter(0, 0x34)) == 0xBEEF

    # Dropped guaranteed units add up per port and raise GUARANTEE_DROP when above 0
    dut._log.info("checking guarantee drops")
    await bench.write_ok(IRQ_STATUS, 0xFFFFFFFF)
    dut.i_list_port.value = 1 << 4 | 0
    dut.i_list_dropped.value = 0 << 32 | 0
    await bench.pulse("i_list_done", 0b11)
    assert await bench.read_ok(IRQ_STATUS) & IRQ_GUARANTEE_DROP == 0, "drop bit without a drop"
    dut.i_list_dropped.value = 0xFFFFFFF0 << 32 | 100
    await bench.pulse("i_list_done", 0b11)
    dut.i_list_dropped.value = 0x25 << 32 | 23
    await bench.pulse("i_list_done", 0b01)
    await bench.pulse("i_list_done", 0b10)
    assert await bench.read_ok(counter(0, GUARANTEE_DROPS)) == 123
    assert await bench.read_ok(counter(1, GUARANTEE_DROPS)) == (0xFFFFFFF0 + 0x25) & 0xFFFFFFFF
    assert await bench.read_ok(IRQ_STATUS) == IRQ_GUARANTEE_DROP
    await bench.write_ok(IRQ_ENABLE, IRQ_GUARANTEE_DROP)
    await FallingEdge(dut.i_clk)
    assert int(dut.o_irq.value) == 1
    await bench.write_ok(IRQ_STATUS, IRQ_GUARANTEE_DROP)
    assert await bench.read_ok(IRQ_STATUS) == 0
    await bench.write_ok(counter(0, GUARANTEE_DROPS), 0)
    assert await bench.read_ok(counter(0, GUARANTEE_DROPS)) == 123, "GUARANTEE_DROPS cleared"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_quiet_and_commit(dut):
    """Quiet window arming and status, commit pulse and status registers."""
    bench = Bench(dut)
    await bench.start()
    quiet_w = len(dut.o_quiet) // NUM_PORTS
    await bench.write_ok(param(1, 0x1C), 77)
    await bench.write_ok(param(1, 0x20), 500 << 16 | 1000)
    quiet = int(dut.o_quiet.value) >> quiet_w
    assert quiet == 1 << 48 | 77 << 32 | 1000 << 16 | 500, f"quiet window 0x{quiet:x}"
    assert await bench.read_ok(param(1, 0x24)) == 0b001
    await bench.pulse("i_quiet_applied", 0b10)
    assert await bench.read_ok(param(1, 0x24)) == 0b010
    await bench.write_ok(param(1, 0x20), 500 << 16 | 1000)
    await bench.pulse("i_quiet_late", 0b10)
    assert await bench.read_ok(param(1, 0x24)) == 0b100

    # Commit pulse in the clock cycle of the write
    pulses = []

    async def watch_commit():
        while True:
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            if int(dut.o_commit_valid.value):
                pulses.append((bench.cycle, int(dut.o_commit_ports.value)))

    cocotb.start_soon(watch_commit())
    await bench.write_ok(COMMIT, 0xFFFF)
    assert len(pulses) == 1 and pulses[0][1] == 0b11, f"commit pulses {pulses}"
    dut.i_commit_pending.value = 0b10
    dut.i_commit_checking.value = 1
    dut.i_commit_refused.value = 0b01
    dut.i_commit_scaled.value = 0b10
    assert await bench.read_ok(COMMIT_PENDING) == 1 << 31 | 0b10
    assert await bench.read_ok(0x048) == 0b01
    assert await bench.read_ok(0x04C) == 0b10


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_table_commands(dut):
    """Table commands against Python slot, map and ONU responders."""
    bench = Bench(dut)
    await bench.start()
    port, index = 1, 5
    engine = port // PPE
    local = slot_index(port, index)

    # Shadow write of an inactive slot
    dut._log.info("shadow write")
    entry = sla_entry(alloc_id=0x123, onu=3, fixed_size=100, assured=200, maximum=900)
    result, cycles = await bench.command(0, 1, port, index, entry)
    assert result == 0
    assert [(e, op, sh, ix) for e, op, sh, ix, _ in bench.slot_log] == \
        [(engine, SLOT_SLA_READ, 1, local), (engine, SLOT_SLA_WRITE, 1, local)]
    assert bench.slot_log[1][4] == entry
    assert bench.sum_log == [(port, 0, 0, None, 0, 100, 200, 3, 1)]
    dut._log.info("shadow write took %d clock cycles", cycles)

    # Second write subtracts the old entry
    second = sla_entry(alloc_id=0x123, onu=3, fixed_size=50, assured=70)
    result, _ = await bench.command(0, 1, port, index, second)
    assert result == 0 and bench.sum_log == [(port, 100, 200, 3, 1, 50, 70, 3, 1)]

    # Guaranteed flags and ONUs of the old and new entries
    dut._log.info("guaranteed flags of sum updates")
    other = slot_index(port, index + 1)
    sequence = [sla_entry(onu=9, fixed_size=0, assured=0),
                sla_entry(onu=10, fixed_size=0, assured=1),
                sla_entry(active=0, onu=11, fixed_size=5, assured=5),
                sla_entry(onu=12, fixed_size=7, assured=0),
                sla_entry(onu=13, weight=5, maximum=100)]
    previous = bench.sla.get((engine, 1, other), 0)
    for value in sequence:
        result, _ = await bench.command(0, 1, port, index + 1, value)
        assert result == 0 and bench.sum_log == [(port,) + sum_fields(previous, value)], \
            f"sum update {bench.sum_log} for entry 0x{value:x}"
        previous = value

    # Reads of shadow, active and state, the state with its top bit 255
    dut._log.info("table reads")
    bench.sla[(engine, 0, local)] = sla_entry(fixed_size=9)
    bench.state[(engine, local)] = (1 << 255) | (1 << 199) | (1 << 123) | 0xABCDEF
    result, _ = await bench.command(0, 0, port, index)
    assert result == 0 and await bench.data() == second
    result, _ = await bench.command(1, 0, port, index)
    assert result == 0 and await bench.data() == sla_entry(fixed_size=9)
    result, _ = await bench.command(2, 0, port, index)
    assert result == 0 and await bench.data() == (1 << 255) | (1 << 199) | (1 << 123) | 0xABCDEF

    # Refusals
    dut._log.info("refused commands")
    big = sla_entry(fixed_size=MAX_GRANT + 1)
    result, _ = await bench.command(0, 1, port, index, big)
    assert result == 5 and bench.slot_log == []
    result, _ = await bench.command(0, 1, port, index, sla_entry(fixed_size=MAX_GRANT))
    assert result == 0
    dut.i_shadow_busy.value = 1 << port
    result, _ = await bench.command(0, 1, port, index, second)
    assert result == 1 and bench.slot_log == [] and bench.sum_log == []
    dut.i_shadow_busy.value = 0
    for table, op, cmd_port, cmd_index in [(6, 2, 0, 0), (6, 3, 0, 0), (6, 0, 0, TCONTS_PER_PORT),
                                           (7, 0, 0, 0), (1, 1, 0, 0),
                                           (2, 1, 0, 0), (3, 3, 0, 0), (5, 0, 0, 0),
                                           (4, 3, 0, 0), (0, 0, NUM_PORTS, 0),
                                           (0, 0, 0, TCONTS_PER_PORT), (4, 0, 0, ONUS_PER_PORT),
                                           (3, 1, 0, TCONTS_PER_PORT)]:
        result, _ = await bench.command(table, op, cmd_port, cmd_index)
        assert result == 6, f"table {table} op {op} port {cmd_port} index {cmd_index}: {result}"
        assert bench.slot_log == [] and bench.map_log == []

    # Statistics read, then read and clear through a take and a clear slot
    dut._log.info("statistics")
    counts = (0x123456789ABC, 0xFEDCBA987654, 0x111122223333)
    stats_value = counts[0] | counts[1] << 64 | counts[2] << 128
    visible = stats_value & ((1 << (32 * DATA_WORDS)) - 1)
    bench.stats[(engine, local)] = stats_value
    result, _ = await bench.command(6, 0, port, index)
    assert result == 0 and await bench.data() == visible
    assert [(e, op, ix) for e, op, _, ix, _ in bench.slot_log] == [(engine, SLOT_STATS_READ, local)]
    result, cycles = await bench.command(6, 1, port, index)
    assert result == 0 and await bench.data() == visible
    assert [(e, op, ix) for e, op, _, ix, _ in bench.slot_log] == [
        (engine, SLOT_STATS_TAKE, local), (engine, SLOT_STATS_CLEAR, local)]
    dut._log.info("read and clear took %d clock cycles", cycles)
    result, _ = await bench.command(6, 0, port, index)
    assert result == 0 and await bench.data() == 0

    # Map insert, duplicate, lookup, delete
    dut._log.info("map commands")
    result, _ = await bench.command(3, 1, port, 7, 0x123)
    assert result == 0 and bench.map_log == [(port, MAP_INSERT, 0x123, 7)]
    result, _ = await bench.command(3, 1, port, 9, 0x123)
    assert result == 3
    result, _ = await bench.command(3, 0, port, 0, 0x123)
    assert result == 0 and (await bench.data()) & 0xFFFFFFFF == 1 << 31 | 7 << 16 | 0x123
    result, _ = await bench.command(3, 0, port, 0, 0x456)
    assert result == 4 and (await bench.data()) & 0xFFFFFFFF == 0x456
    result, _ = await bench.command(3, 1, 0, 3, 0x456)
    assert result == 0 and bench.map_log == [(0, MAP_INSERT, 0x456, 3)]

    # ONU config write and read: shadow index and PLOAM request written, active index read back
    dut._log.info("ONU config")
    result, _ = await bench.command(4, 1, port, 3, 0b110)
    onu_address = ((port % PPE) << OIDX_W | 3) if PPE > 1 else 3
    assert result == 0 and bench.onu_writes == [(engine, onu_address, onu_cfg(2, 0, 1), 0)]
    assert bench.index_log == [(port, 3, 2)], f"index updates {bench.index_log}"
    result, _ = await bench.command(4, 0, port, 3, 0)
    assert result == 0 and await bench.data() == 0b110
    bench.onu_cfg[(engine, onu_address)] = onu_cfg(1, 3, 0)
    result, _ = await bench.command(4, 0, port, 3, 0)
    assert result == 0 and await bench.data() == 0b110001
    assert bench.index_log == [] and bench.onu_writes == []

    # In the port's commit window an ONU write answers busy and writes nothing
    dut.i_shadow_busy.value = 1 << port
    result, _ = await bench.command(4, 1, port, 4, 0b011)
    assert result == RESULT_BUSY and bench.onu_writes == [] and bench.index_log == []
    dut.i_shadow_busy.value = 1 << (1 - port) if NUM_PORTS == 2 else 0
    result, _ = await bench.command(4, 1, port, 4, 0b011)
    assert result == 0 and bench.onu_writes == [(engine, onu_address + 1, onu_cfg(3, 0, 0), 0)]
    assert bench.index_log == [(port, 4, 3)]
    dut.i_shadow_busy.value = 0

    # Deactivation of a mapped T-CONT
    dut._log.info("deactivation")
    active = sla_entry(alloc_id=0x123, fixed_size=40, assured=60)
    shadow = sla_entry(alloc_id=0x123, fixed_size=30, assured=20)
    bench.sla[(engine, 0, local)] = active
    bench.sla[(engine, 1, local)] = shadow
    result, cycles = await bench.command(5, 1, port, index, 0x123)
    assert result == 0
    assert bench.map_log == [(port, MAP_DELETE, 0x123, index)]
    assert [(e, op, sh, ix, wd) for e, op, sh, ix, wd in bench.slot_log] == [
        (engine, SLOT_SLA_READ, 0, local, bench.slot_log[0][4]),
        (engine, SLOT_SLA_WRITE, 0, local, active & ~(1 << 98)),
        (engine, SLOT_SLA_READ, 1, local, bench.slot_log[2][4]),
        (engine, SLOT_SLA_WRITE, 1, local, shadow & ~(1 << 98)),
        (engine, SLOT_STATE_WRITE, 0, local, 0)]
    assert bench.sum_log == [(port, 30, 20, 0, 1, 0, 0, None, 0)]
    dut._log.info("deactivation took %d clock cycles", cycles)

    # A second deactivation finds no mapping and still clears
    result, _ = await bench.command(5, 1, port, index, 0x123)
    assert result == 4 and len(bench.slot_log) == 5
    assert bench.sum_log == [(port, 0, 0, None, 0, 0, 0, None, 0)]


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_command_timing_and_busy(dut):
    """Busy during init, a command written while busy, and the 64-cycle bound with slow slots."""
    bench = Bench(dut)
    await bench.start(init_done=0)
    result, _ = await bench.command(0, 0, 0, 0)
    assert result == 1 and bench.slot_log == []
    result, _ = await bench.command(4, 2, 0, 0, ONU_DOZE << 8)
    assert result == RESULT_BUSY and bench.onu_writes == [], "mode write taken during init"
    dut.i_init_done.value = 1

    # Slots answer in exactly 16 clock cycles
    bench.slot_delay = (16, 16)
    longest = 0
    for table, op in [(0, 0), (0, 1), (1, 0), (2, 0), (3, 0), (4, 0), (4, 1), (4, 2), (6, 0),
                      (6, 1)]:
        result, cycles = await bench.command(table, op, 0, 1, sla_entry(fixed_size=1))
        assert result in (0, 4)
        longest = max(longest, cycles)
    dut._log.info("longest command without deactivation: %d clock cycles", longest)
    assert longest <= 64

    # A command written while another runs is flagged and dropped
    await bench.write_ok(TBL_CMD, 0 | 1 << 4 | 0 << 8 | 2 << 16)
    await bench.write_ok(TBL_CMD, 7)
    status = await bench.read_ok(TBL_STATUS)
    assert status & 1 and status >> 8 & 1, f"TBL_STATUS 0x{status:x}"
    while (await bench.read_ok(TBL_STATUS)) & 1:
        pass
    status = await bench.read_ok(TBL_STATUS)
    assert status >> 4 & 0xF == 0 and status >> 8 & 1
    await bench.write_ok(TBL_CMD, 7)
    while (status := await bench.read_ok(TBL_STATUS)) & 1:
        pass
    assert status >> 4 & 0xF == 6 and not status >> 8 & 1


async def raw_write_with_latency(dut, address, value, latency):
    """Write with address and data together, a latency pulse in the clock cycle of the handshake."""
    await FallingEdge(dut.i_clk)
    dut.i_axi_awaddr.value = address
    dut.i_axi_awvalid.value = 1
    dut.i_axi_wdata.value = value
    dut.i_axi_wstrb.value = 0xF
    dut.i_axi_wvalid.value = 1
    if latency is not None:
        dut.i_latency.value = latency
        dut.i_latency_valid.value = 1
    await ReadOnly()
    assert int(dut.o_axi_awready.value) and int(dut.o_axi_wready.value), "slave not ready"
    await FallingEdge(dut.i_clk)
    dut.i_axi_awvalid.value = 0
    dut.i_axi_wvalid.value = 0
    dut.i_latency_valid.value = 0
    dut.i_axi_bready.value = 1
    while not int(dut.o_axi_bvalid.value):
        await FallingEdge(dut.i_clk)
    await FallingEdge(dut.i_clk)
    dut.i_axi_bready.value = 0


async def raw_read(dut, address):
    await FallingEdge(dut.i_clk)
    dut.i_axi_araddr.value = address
    dut.i_axi_arvalid.value = 1
    dut.i_axi_rready.value = 1
    await FallingEdge(dut.i_clk)
    dut.i_axi_arvalid.value = 0
    while not int(dut.o_axi_rvalid.value):
        await FallingEdge(dut.i_clk)
    return int(dut.o_axi_rdata.value)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_latency_max_clear(dut):
    """LATENCY_MAX clears on a write, keeps a latency of the write's clock cycle and later ones."""
    bench = Bench(dut)
    await bench.start(master=False)
    latency_max = counter(0, 0x24)

    async def latency(value, ports=0b01):
        await FallingEdge(dut.i_clk)
        dut.i_latency.value = value | value << 32
        dut.i_latency_valid.value = ports
        await FallingEdge(dut.i_clk)
        dut.i_latency_valid.value = 0

    await latency(900, 0b11)
    assert await raw_read(dut, latency_max) == 900

    # A latency in the clock cycle of the clearing write is kept
    await raw_write_with_latency(dut, latency_max, 0, 300)
    assert await raw_read(dut, latency_max) == 300
    assert await raw_read(dut, counter(1, 0x24)) == 900, "the other port's maximum changed"

    # A latency in the clock cycle before the write is cleared, later ones count
    await latency(700)
    await raw_write_with_latency(dut, latency_max, 0, None)
    assert await raw_read(dut, latency_max) == 0
    await latency(200)
    await latency(150)
    assert await raw_read(dut, latency_max) == 200
    assert await raw_read(dut, counter(0, 0x20)) == 150


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_table_data_words(dut):
    """TBL_DATA0..7 read and write with strobes, a read command zero-extends into all eight."""
    bench = Bench(dut)
    await bench.start()
    values = [random.getrandbits(32) for _ in range(DATA_WORDS)]
    for word, value in enumerate(values):
        await bench.write_ok(tbl_data(word), value)
    for word, value in enumerate(values):
        assert await bench.read_ok(tbl_data(word)) == value, f"TBL_DATA{word}"
    await bench.master.write(tbl_data(6) + 1, b"\x5A")
    values[6] = values[6] & ~0xFF00 | 0x5A00
    assert await bench.read_ok(tbl_data(6)) == values[6]

    # A shadow read leaves the entry, zero-extended
    entry = sla_entry(alloc_id=0x2AB, onu=17, fixed_size=3, assured=4, maximum=5, weight=6)
    bench.sla[(0, 1, slot_index(0, 2))] = entry
    result, _ = await bench.command(0, 0, 0, 2)
    assert result == 0 and await bench.data() == entry

    # Writes while a shadow write runs are ignored, the command leaves the words as written
    bench.slot_delay = (16, 16)
    written = entry | 0xC0FFEE << 160
    for word in range(DATA_WORDS):
        await bench.write_ok(tbl_data(word), written >> (32 * word) & 0xFFFFFFFF)
    await bench.write_ok(TBL_CMD, 0 | 1 << 4 | 0 << 8 | 3 << 16)
    await bench.write_ok(tbl_data(5), 0x12345678)
    assert (await bench.read_ok(TBL_STATUS)) & 1, "command finished before the data write"
    while (await bench.read_ok(TBL_STATUS)) & 1:
        pass
    assert await bench.data() == written
    assert bench.sla[(0, 1, slot_index(0, 3))] == written & ((1 << SLA_W) - 1)


def fc_cfg(dut, port):
    """Forecast parameters of one port: (enable, slot_log2, epoch, overhead)."""
    width = len(dut.o_fc_cfg) // NUM_PORTS
    value = int(dut.o_fc_cfg.value) >> (port * width) & ((1 << width) - 1)
    return value >> 34 & 1, value >> 32 & 3, value >> 16 & 0xFFFF, value & 0xFFFF


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_forecast_registers(dut):
    """FORECAST and SLOT_EPOCH fields, strobes, and the forecast enable ANDed with the port's."""
    bench = Bench(dut)
    await bench.start()

    # Writable fields only
    await bench.write_ok(param(1, FORECAST), 0xFFFFFFFF)
    assert await bench.read_ok(param(1, FORECAST)) == 0xFFFF0031
    await bench.write_ok(param(1, SLOT_EPOCH), 0xFFFFFFFF)
    assert await bench.read_ok(param(1, SLOT_EPOCH)) == 0xFFFF
    assert fc_cfg(dut, 1) == (0, 3, 0xFFFF, 0xFFFF), "port disabled, forecast enable must read 0"
    assert fc_cfg(dut, 0) == (0, 0, 0, 0), "the other port's parameters changed"

    # Strobes on both registers
    dut._log.info("checking forecast register strobes")
    await bench.master.write(param(1, FORECAST) + 2, b"\x34\x12")
    assert await bench.read_ok(param(1, FORECAST)) == 0x12340031
    await bench.master.write(param(1, SLOT_EPOCH) + 1, b"\x5A")
    assert await bench.read_ok(param(1, SLOT_EPOCH)) == 0x5AFF
    await bench.write_ok(param(1, FORECAST), 0x0BCD_0021)
    assert await bench.read_ok(param(1, FORECAST)) == 0x0BCD0021
    assert fc_cfg(dut, 1) == (0, 2, 0x5AFF, 0x0BCD)

    # The enable follows both enables in the clock cycle after each write, without a sync
    dut._log.info("checking the forecast enable")
    for port_enable, forecast_enable in [(1, 1), (0, 1), (1, 1), (1, 0), (0, 0), (1, 1)]:
        await bench.write_ok(param(1, 0x00), port_enable)
        await bench.write_ok(param(1, FORECAST), 0x0BCD_0020 | forecast_enable)
        await FallingEdge(dut.i_clk)
        expected = port_enable & forecast_enable
        assert fc_cfg(dut, 1)[0] == expected, \
            f"enable {fc_cfg(dut, 1)[0]} with PORT_CTRL {port_enable} FORECAST {forecast_enable}"
    await bench.write_ok(param(1, 0x00), 0)
    await FallingEdge(dut.i_clk)
    assert fc_cfg(dut, 1)[0] == 0, "PORT_CTRL disable did not clear the forecast enable"
    assert fc_cfg(dut, 0) == (0, 0, 0, 0)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_forecast_counters_and_interrupts(dut):
    """Forecast counters per port, FORECAST_LATE and FORECAST_DROP, dropped units with the list."""
    bench = Bench(dut)
    await bench.start()
    width = len(FC_EVENT_BITS)
    expected = [{name: 0 for name in FC_EVENT_BITS} for _ in range(NUM_PORTS)]

    def event(port, names):
        value = 0
        for name in names:
            value |= 1 << (port * width + (width - 1 - FC_EVENT_BITS.index(name)))
        return value

    async def check_counts():
        for port in range(NUM_PORTS):
            for name, offset in FC_EVENT_COUNTERS.items():
                got = await bench.read_ok(utilization(port, offset))
                assert got == expected[port][name], \
                    f"port {port} {name} counter {got}, expected {expected[port][name]}"

    # Records alone count and raise nothing
    dut._log.info("checking forecast record counts")
    for _ in range(3):
        await bench.pulse("i_fc_events", event(1, ["record"]))
        expected[1]["record"] += 1
    await bench.pulse("i_fc_events", event(0, ["record"]) | event(1, ["record"]))
    expected[0]["record"] += 1
    expected[1]["record"] += 1
    await check_counts()
    assert await bench.read_ok(IRQ_STATUS) == 0, "a taken record raised an interrupt"

    # Each late share or refusal counts and raises FORECAST_LATE
    dut._log.info("checking late shares and refusals")
    for port in range(NUM_PORTS):
        for name in FC_EVENT_BITS[1:]:
            await bench.pulse("i_fc_events", event(port, [name]))
            expected[port][name] += 1
            status = await bench.read_ok(IRQ_STATUS)
            assert status == IRQ_FORECAST_LATE, f"{name} on port {port}: IRQ_STATUS 0x{status:x}"
            await bench.write_ok(IRQ_STATUS, IRQ_FORECAST_LATE)
            assert await bench.read_ok(IRQ_STATUS) == 0
    await bench.pulse("i_fc_events", event(1, FC_EVENT_BITS))
    for name in FC_EVENT_BITS:
        expected[1][name] += 1
    await check_counts()
    assert await bench.read_ok(IRQ_STATUS) == IRQ_FORECAST_LATE

    # Counters are read-only
    await bench.write_ok(utilization(1, FC_RECORDS), 0)
    assert await bench.read_ok(utilization(1, FC_RECORDS)) == expected[1]["record"]

    # Interrupt enable of the new bits
    await bench.write_ok(IRQ_ENABLE, 0xFFFFFFFF)
    assert await bench.read_ok(IRQ_ENABLE) == 0x3FF
    await bench.write_ok(IRQ_ENABLE, IRQ_FORECAST_LATE)
    await FallingEdge(dut.i_clk)
    assert int(dut.o_irq.value) == 1
    await bench.write_ok(IRQ_STATUS, IRQ_FORECAST_LATE)
    await FallingEdge(dut.i_clk)
    assert int(dut.o_irq.value) == 0

    # Dropped forecast units add up with the list's done, 0 raises nothing
    dut._log.info("checking dropped forecast units")
    dut.i_list_port.value = 1 << 4
    dut.i_list_fc_dropped.value = 0 << 32 | 0
    await bench.pulse("i_list_done", 0b11)
    assert await bench.read_ok(IRQ_STATUS) == 0, "a list with nothing dropped raised FORECAST_DROP"
    dut.i_list_fc_dropped.value = 0xFFFFFFF0 << 32 | 100
    await bench.pulse("i_list_done", 0b11)
    dut.i_list_fc_dropped.value = 0x25 << 32 | 23
    await bench.pulse("i_list_done", 0b01)
    await bench.pulse("i_list_done", 0b10)
    assert await bench.read_ok(utilization(0, FC_DROPPED_UNITS)) == 123
    assert await bench.read_ok(utilization(1, FC_DROPPED_UNITS)) == \
        (0xFFFFFFF0 + 0x25) & 0xFFFFFFFF
    assert await bench.read_ok(counter(0, GUARANTEE_DROPS)) == 0, "forecast drops counted as "\
        "guarantee drops"
    assert await bench.read_ok(IRQ_STATUS) == IRQ_FORECAST_DROP
    await bench.write_ok(IRQ_ENABLE, IRQ_FORECAST_DROP)
    await FallingEdge(dut.i_clk)
    assert int(dut.o_irq.value) == 1
    await bench.write_ok(IRQ_STATUS, IRQ_FORECAST_DROP)
    assert await bench.read_ok(IRQ_STATUS) == 0

    # A list without done adds nothing
    dut.i_list_fc_dropped.value = 7 << 32 | 7
    for _ in range(3):
        await FallingEdge(dut.i_clk)
    assert await bench.read_ok(utilization(0, FC_DROPPED_UNITS)) == 123
    assert await bench.read_ok(IRQ_STATUS) == 0
    await check_counts()


def shadow_key(port, index):
    return (port // PPE, 1, slot_index(port, index))


def expected_shadow_write(bench, port, index, entry, busy=False):
    """Result of a shadow write from the Python shadow tables, in the specification's order."""
    channel_valid = entry >> 99 & 1
    channel = entry >> 100 & 0x3F
    if channel_valid and channel >= bench.channels:
        return RESULT_BAD_COMMAND
    if entry >> 56 & 0xFFFF > MAX_GRANT:
        return RESULT_FIXED_SIZE
    wanted = binding(entry)
    if wanted is not None:
        for other in range(TCONTS_PER_PORT):
            if other != index and binding(bench.sla.get(shadow_key(port, other), 0)) == wanted:
                return RESULT_CHANNEL_HELD
    return RESULT_BUSY if busy else RESULT_DONE


async def shadow_write_checked(bench, port, index, entry, busy=False):
    """Run a shadow write and check its result and whether it wrote, against the shadow tables."""
    expected = expected_shadow_write(bench, port, index, entry, busy)
    before = bench.sla.get(shadow_key(port, index), 0)
    result, _ = await bench.command(0, 1, port, index, entry)
    assert result == expected, \
        f"shadow write port {port} index {index} entry 0x{entry:x}: result {result}, " \
        f"expected {expected}"
    if expected == RESULT_DONE:
        assert [op for _, op, _, _, _ in bench.slot_log] == [SLOT_SLA_READ, SLOT_SLA_WRITE]
        assert bench.sla[shadow_key(port, index)] == entry
        assert bench.sum_log == [(port,) + sum_fields(before, entry)]
    else:
        assert bench.slot_log == [] and bench.sum_log == [], \
            f"refused write with result {result} reached the table"
    return result


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_channel_bindings(dut):
    """Channel held, bad channel and the order of results; bindings follow writes and deactivations."""
    bench = Bench(dut)
    await bench.start()
    bench.slot_delay = (1, 4)
    channel = min(3, bench.channels - 1)
    other_channel = (channel + 1) % bench.channels

    # The channel fields go through the table access path
    dut._log.info("binding a channel")
    bound = sla_entry(alloc_id=0x11, onu=1, assured=10, channel_valid=1, channel=channel)
    await shadow_write_checked(bench, 1, 5, bound)
    assert bench.slot_log[1][4] == bound
    result, _ = await bench.command(0, 0, 1, 5)
    assert result == 0 and await bench.data() == bound

    # A second active entry of the port is refused, others are not
    dut._log.info("refusing a held channel")
    second = sla_entry(alloc_id=0x12, onu=2, assured=5, channel_valid=1, channel=channel)
    assert await shadow_write_checked(bench, 1, 6, second) == RESULT_CHANNEL_HELD
    assert await shadow_write_checked(bench, 0, 6, second) == RESULT_DONE
    assert await shadow_write_checked(bench, 1, 6, second & ~(1 << 98)) == RESULT_DONE
    assert await shadow_write_checked(bench, 1, 6, second & ~(1 << 99)) == RESULT_DONE
    assert await shadow_write_checked(bench, 1, 5, bound | 7 << 56) == RESULT_DONE

    # Order of results: fixed size, then channel held, then the commit window
    dut._log.info("checking the order of results")
    big = second | (MAX_GRANT + 1) << 56
    assert await shadow_write_checked(bench, 1, 6, big) == RESULT_FIXED_SIZE
    dut.i_shadow_busy.value = 1 << 1
    assert await shadow_write_checked(bench, 1, 6, second, busy=True) == RESULT_CHANNEL_HELD
    free = sla_entry(alloc_id=0x12, onu=2, channel_valid=1, channel=other_channel)
    assert await shadow_write_checked(bench, 1, 6, free, busy=True) == RESULT_BUSY
    dut.i_shadow_busy.value = 0
    assert bench.sla.get(shadow_key(1, 6)) == second & ~(1 << 99), "a busy write changed the entry"

    # Channels beyond the build answer bad command whenever their valid bit is set
    if bench.channels < 64:
        dut._log.info("checking channels beyond the build")
        for value in (bench.channels, 63):
            wide = sla_entry(onu=3, channel_valid=1, channel=value)
            assert await shadow_write_checked(bench, 1, 7, wide) == RESULT_BAD_COMMAND
            assert await shadow_write_checked(bench, 1, 7, wide & ~(1 << 98)) == \
                RESULT_BAD_COMMAND
            assert await shadow_write_checked(bench, 1, 7, wide | (MAX_GRANT + 1) << 56) == \
                RESULT_BAD_COMMAND
            assert await shadow_write_checked(bench, 1, 7, wide & ~(1 << 99)) == RESULT_DONE
    else:
        dut._log.info("every 6-bit channel is in a build of 64 channels, no channel is beyond it")

    # Moving the binding frees the old channel
    dut._log.info("moving and ending bindings")
    moved = sla_entry(alloc_id=0x11, onu=1, channel_valid=1, channel=other_channel)
    assert await shadow_write_checked(bench, 1, 5, moved) == RESULT_DONE
    assert await shadow_write_checked(bench, 1, 6, second) == RESULT_DONE
    assert await shadow_write_checked(bench, 1, 7, moved | 1 << 84) == RESULT_CHANNEL_HELD

    # A deactivation ends the binding, a refused write leaves it
    result, _ = await bench.command(5, 1, 1, 5, 0x11)
    assert result in (0, 4) and not bench.sla[shadow_key(1, 5)] >> 98 & 1
    assert await shadow_write_checked(bench, 1, 7, moved | 1 << 84) == RESULT_DONE
    assert await shadow_write_checked(bench, 1, 5, moved) == RESULT_CHANNEL_HELD
    assert await shadow_write_checked(bench, 1, 6, second & ~(1 << 98)) == RESULT_DONE
    assert await shadow_write_checked(bench, 1, 5, bound) == RESULT_DONE


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_channel_bindings_random(dut):
    """Random shadow writes and deactivations over few channels, checked against the shadow tables."""
    bench = Bench(dut)
    await bench.start()
    bench.slot_delay = (1, 3)
    random.seed(1101)
    channels = list(range(min(4, bench.channels)))
    if bench.channels < 64:
        channels.append(bench.channels)
    counts = {}
    for step in range(160):
        port = random.randrange(NUM_PORTS)
        index = random.randrange(6)
        if random.random() < 0.15:
            result, _ = await bench.command(5, 1, port, index, random.getrandbits(10))
            assert result in (0, 4), f"deactivation answered {result}"
            assert not bench.sla[shadow_key(port, index)] >> 98 & 1
            counts["deactivate"] = counts.get("deactivate", 0) + 1
            continue
        entry = sla_entry(active=int(random.random() < 0.8), onu=random.randrange(4),
                          assured=random.choice([0, 5]), channel_valid=int(random.random() < 0.8),
                          channel=random.choice(channels))
        busy = random.random() < 0.1
        dut.i_shadow_busy.value = (1 << port) if busy else 0
        result = await shadow_write_checked(bench, port, index, entry, busy)
        dut.i_shadow_busy.value = 0
        counts[result] = counts.get(result, 0) + 1
        if step % 40 == 39:
            dut._log.info("step %d, results so far %s", step + 1, counts)
    assert counts.get(RESULT_CHANNEL_HELD, 0) > 10 and counts.get(RESULT_DONE, 0) > 40, \
        f"too few held or written cases: {counts}"


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_profile_registers(dut):
    """PROFILES and GAPS as shadow figures, refusal of a rate shift, and the set taken at commit."""
    bench = Bench(dut)
    await bench.start()
    cfg_w = len(dut.o_port_cfg) // NUM_PORTS

    def port_cfg(port):
        return field(int(dut.o_port_cfg.value), port, cfg_w)

    def cfg_profiles(port):
        value = port_cfg(port)
        return ([field(value >> CFG_GAP_LSB, k, UNIT_W) for k in range(NUM_PROFILES)],
                [field(value >> CFG_SHIFT_LSB, k, SHIFT_W) for k in range(NUM_PROFILES)],
                [field(value >> CFG_FEC_LSB, k, 1) for k in range(NUM_PROFILES)])

    def shadow_profiles(port):
        slots = range(port * NUM_PROFILES, (port + 1) * NUM_PROFILES)
        return ([field(int(dut.o_shadow_gap.value), s, UNIT_W) for s in slots],
                [field(int(dut.o_shadow_shift.value), s, SHIFT_W) for s in slots],
                [field(int(dut.o_shadow_fec.value), s, 1) for s in slots])

    # Every profile is gap 0, shift 0 and FEC off before a commit
    for port in range(NUM_PORTS):
        assert cfg_profiles(port) == ([0] * 4, [0] * 4, [0] * 4)
        assert shadow_profiles(port) == ([0] * 4, [0] * 4, [0] * 4)

    # FEC enables are written, reserved bits read as zero
    word = profiles_word([(0, 1), (0, 0), (0, 1), (0, 1)])
    await bench.write_ok(param(1, PROFILES), word | 0x8888)
    assert await bench.read_ok(param(1, PROFILES)) == word
    await bench.write_ok(param(1, GAPS01), 0x0200_0010)
    await bench.write_ok(param(1, GAPS23), 0x0030_0400)
    assert shadow_profiles(1) == ([0x10, 0x200, 0x400, 0x30], [0] * 4, [1, 0, 1, 1])
    assert shadow_profiles(0) == ([0] * 4, [0] * 4, [0] * 4)
    assert cfg_profiles(1) == ([0] * 4, [0] * 4, [0] * 4), "shadow figures in force"
    assert await bench.read_ok(PROFILE_REFUSED) == 0

    # A rate shift above the variant's largest is refused whole: OKAY, nothing written, sticky bit
    for shift in range(SHIFT_MAX + 1, 4):
        for number in range(NUM_PROFILES):
            refused = profiles_word([(shift if k == number else 0, 0) for k in range(4)])
            assert await bench.write(param(1, PROFILES), refused) == AxiResp.OKAY
            assert await bench.read_ok(param(1, PROFILES)) == word
            assert await bench.read_ok(PROFILE_REFUSED) == 0b10
    assert shadow_profiles(1)[2] == [1, 0, 1, 1]

    # A byte strobe keeps the other byte, whose shifts are checked as merged
    response = await bench.master.write(param(1, PROFILES) + 1, bytes([0x04]))
    assert response.resp == AxiResp.OKAY
    word = (word & 0xFF) | 0x0400
    assert await bench.read_ok(param(1, PROFILES)) == word

    # Write one to clear, a byte with a low strobe clears nothing
    response = await bench.master.write(PROFILE_REFUSED + 1, bytes([0xFF]))
    assert await bench.read_ok(PROFILE_REFUSED) == 0b10
    await bench.write_ok(PROFILE_REFUSED, 0b01)
    assert await bench.read_ok(PROFILE_REFUSED) == 0b10
    await bench.write_ok(PROFILE_REFUSED, 0b10)
    assert await bench.read_ok(PROFILE_REFUSED) == 0
    assert await bench.write(param(0, PROFILES), profiles_word([(0, 0)] * 3 + [(3, 1)])) == \
        AxiResp.OKAY
    assert await bench.read_ok(PROFILE_REFUSED) == 0b01

    # The commit taken brings in the pending set, which the sequencer names, and only for its port
    gaps = [[7, 8, 9, 10], [0x1111, 0x2222, 0x3333, 0x4444]]
    fecs = [[1, 1, 0, 0], [0, 1, 0, 1]]
    dut.i_pending_gap.value = sum(gap << (UNIT_W * (port * NUM_PROFILES + k))
                                  for port in range(NUM_PORTS) for k, gap in enumerate(gaps[port]))
    dut.i_pending_fec.value = sum(fec << (port * NUM_PROFILES + k)
                                  for port in range(NUM_PORTS) for k, fec in enumerate(fecs[port]))
    await bench.pulse("i_commit_taken", 0b10)
    await ReadOnly()
    assert cfg_profiles(1) == (gaps[1], [0] * 4, fecs[1])
    assert cfg_profiles(0) == ([0] * 4, [0] * 4, [0] * 4)
    await FallingEdge(dut.i_clk)

    # The active set stays when the pending inputs move without a commit taken
    dut.i_pending_gap.value = 0
    dut.i_pending_fec.value = 0
    await FallingEdge(dut.i_clk)
    assert cfg_profiles(1) == (gaps[1], [0] * 4, fecs[1])
    await bench.pulse("i_commit_taken", 0b01)
    await ReadOnly()
    assert cfg_profiles(0) == ([0] * 4, [0] * 4, [0] * 4)
    assert cfg_profiles(1) == (gaps[1], [0] * 4, fecs[1])
    assert shadow_profiles(1) == ([0x10, 0x200, 0x400, 0x30], [0] * 4, [1, 0, 1, 0])


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_power_registers(dut):
    """POWER and WAKE fields, strobes, a probe size of 0 stored as 1, and the parameters driven."""
    bench = Bench(dut)
    await bench.start()

    # Writable fields only, the other port untouched
    await bench.write_ok(param(1, POWER), 0xFFFFFFFF)
    assert await bench.read_ok(param(1, POWER)) == 0x0077FFFF
    assert power_fields(dut, 1) == (0xFFFF, 7, 7, 0)
    await bench.write_ok(param(1, WAKE), 0xFFFFFFFF)
    assert await bench.read_ok(param(1, WAKE)) == 0xFFFF
    assert power_fields(dut, 1) == (0xFFFF, 7, 7, 0xFFFF)
    assert await bench.read_ok(param(0, POWER)) == POWER_RESET
    assert await bench.read_ok(param(0, WAKE)) == 0
    assert power_fields(dut, 0) == (8, 3, 3, 0), "the other port's parameters changed"

    # A probe size of 0 is stored as 1, the exponents as written
    dut._log.info("checking the probe size of 0")
    await bench.write_ok(param(1, POWER), 0x0025_0000)
    assert await bench.read_ok(param(1, POWER)) == 0x0025_0001
    assert power_fields(dut, 1) == (1, 5, 2, 0xFFFF)
    await bench.write_ok(param(1, POWER), 0x0012_0040)
    assert await bench.read_ok(param(1, POWER)) == 0x0012_0040
    assert power_fields(dut, 1) == (0x40, 2, 1, 0xFFFF)

    # Strobes: the exponents alone, then the probe size's bytes, merged before the zero check
    dut._log.info("checking strobes")
    await bench.master.write(param(1, POWER) + 2, b"\x64")
    assert await bench.read_ok(param(1, POWER)) == 0x0064_0040
    await bench.master.write(param(1, POWER) + 1, b"\x12")
    assert await bench.read_ok(param(1, POWER)) == 0x0064_1240
    await bench.master.write(param(1, POWER), b"\x00")
    assert await bench.read_ok(param(1, POWER)) == 0x0064_1200, "a merged size above 0 changed"
    await bench.master.write(param(1, POWER), b"\x00\x00")
    assert await bench.read_ok(param(1, POWER)) == 0x0064_0001
    assert power_fields(dut, 1) == (1, 4, 6, 0xFFFF)
    await bench.master.write(param(1, WAKE) + 1, b"\x0A")
    assert await bench.read_ok(param(1, WAKE)) == 0x0AFF
    await bench.master.write(param(1, WAKE) + 2, b"\x55\x55")
    assert await bench.read_ok(param(1, WAKE)) == 0x0AFF
    assert power_fields(dut, 1) == (1, 4, 6, 0x0AFF)

    # Random full writes read back as the fields give them
    for _ in range(20):
        port = random.randrange(NUM_PORTS)
        value = random.getrandbits(32)
        size = value & 0xFFFF or 1
        await bench.write_ok(param(port, POWER), value)
        assert await bench.read_ok(param(port, POWER)) == value & 0x0077_0000 | size
        threshold = random.getrandbits(32)
        await bench.write_ok(param(port, WAKE), threshold)
        assert await bench.read_ok(param(port, WAKE)) == threshold & 0xFFFF
        assert power_fields(dut, port) == (size, value >> 16 & 7, value >> 20 & 7,
                                           threshold & 0xFFFF)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_lowpower_counters(dut):
    """WAKES per engine and port, IRQ.ONU_WAKE, PROBES only for lists in time."""
    bench = Bench(dut)
    await bench.start()
    pie_w = max(PPE - 1, 0).bit_length() or 1
    probes = [0] * NUM_PORTS
    wakes = [0] * NUM_PORTS

    async def check_counts():
        for port in range(NUM_PORTS):
            got = await bench.read_ok(utilization(port, PROBES))
            assert got == probes[port], f"PROBES of port {port}: {got} != {probes[port]}"
            got = await bench.read_ok(utilization(port, WAKES))
            assert got == wakes[port], f"WAKES of port {port}: {got} != {wakes[port]}"

    async def wake(events):
        """One clock cycle of wake pulses, events a list of (engine, port in engine)."""
        event = 0
        ports = 0
        for engine, local in events:
            event |= 1 << engine
            ports |= local << (pie_w * engine)
            wakes[engine * PPE + local] += 1
        await FallingEdge(dut.i_clk)
        dut.i_wake_event.value = event
        dut.i_wake_port.value = ports
        await FallingEdge(dut.i_clk)
        dut.i_wake_event.value = 0
        dut.i_wake_port.value = random.getrandbits(2 * pie_w)

    # A wake port without its event counts nothing
    dut.i_wake_port.value = (1 << (2 * pie_w)) - 1
    for _ in range(3):
        await FallingEdge(dut.i_clk)
    await check_counts()
    assert await bench.read_ok(IRQ_STATUS) == 0

    # Wakes of both engines in one clock cycle count for both ports
    dut._log.info("checking wakes")
    await wake([(0, 0)])
    await wake([(1, PPE - 1)])
    await wake([(0, PPE - 1), (1, 0)])
    for _ in range(5):
        await wake([(engine, random.randrange(PPE)) for engine in range(2)
                    if random.random() < 0.7])
    await check_counts()
    assert await bench.read_ok(IRQ_STATUS) == IRQ_ONU_WAKE
    await bench.write_ok(IRQ_STATUS, IRQ_ONU_WAKE)
    assert await bench.read_ok(IRQ_STATUS) == 0
    await bench.write_ok(utilization(0, WAKES), 0)
    await check_counts()

    # A wake raises the interrupt in the same clock cycle as a miss pulsed alike
    async def irq_delay(name, value):
        await bench.write_ok(IRQ_STATUS, 0xFFFFFFFF)
        await FallingEdge(dut.i_clk)
        getattr(dut, name).value = value
        if name == "i_wake_event":
            dut.i_wake_port.value = 0
        cycles = 0
        while not int(dut.o_irq.value):
            await FallingEdge(dut.i_clk)
            getattr(dut, name).value = 0
            cycles += 1
            assert cycles < 10, f"no interrupt from {name}"
        return cycles

    await bench.write_ok(IRQ_ENABLE, IRQ_ONU_WAKE | IRQ_MISS)
    events_w = 9
    miss_cycles = await irq_delay("i_events", 1 << (events_w - 1))
    wake_cycles = await irq_delay("i_wake_event", 0b01)
    wakes[0] += 1
    assert wake_cycles == miss_cycles, \
        f"IRQ.ONU_WAKE after {wake_cycles} clock cycles, an event's after {miss_cycles}"
    await bench.write_ok(IRQ_STATUS, 0xFFFFFFFF)
    await bench.write_ok(IRQ_ENABLE, 0)

    # Probes add with the list's done only when it finished in time
    dut._log.info("checking probe counts")

    async def list_done(engines, in_time, counts, ports):
        value = 0
        port_value = 0
        for engine in range(2):
            value |= counts[engine] << (10 * engine)
            port_value |= ports[engine] << (4 * engine)
        dut.i_list_probes.value = value
        dut.i_list_port.value = port_value
        await FallingEdge(dut.i_clk)
        dut.i_list_done.value = engines
        dut.i_list_in_time.value = in_time
        await FallingEdge(dut.i_clk)
        dut.i_list_done.value = 0
        dut.i_list_in_time.value = 0
        for engine in range(2):
            if engines >> engine & 1 and in_time >> engine & 1:
                probes[ports[engine]] += counts[engine]

    await list_done(0b01, 0b01, [5, 0], [0, PPE])
    await list_done(0b10, 0b00, [0, 9], [0, PPE])
    await list_done(0b11, 0b10, [3, 7], [0, NUM_PORTS - 1])
    await list_done(0b11, 0b11, [512, 1], [PPE - 1, PPE])
    await list_done(0b00, 0b11, [100, 100], [0, PPE])
    await check_counts()
    assert await bench.read_ok(IRQ_STATUS) == 0, "probes raised an interrupt"

    # Past the lower half of the counter, with random in-time flags
    for step in range(320):
        engines = random.choice([0b01, 0b10, 0b11])
        in_time = random.getrandbits(2) | (0b11 if step % 3 else 0)
        await list_done(engines, in_time, [random.randint(400, 512) for _ in range(2)],
                        [random.randrange(PPE), PPE + random.randrange(PPE)])
    dut._log.info("PROBES reached %s", probes)
    assert max(probes) > 0xFFFF, "the counts never left the lower half"
    await check_counts()
    await bench.write_ok(utilization(1, PROBES), 0)
    await check_counts()


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_onu_mode_commands(dut):
    """Table 4 operation 2 writes the mode alone, refuses 3, ignores the commit window."""
    bench = Bench(dut)
    await bench.start()
    port = NUM_PORTS - 1
    engine = port // PPE

    def address(onu):
        return ((port % PPE) << OIDX_W | onu) if PPE > 1 else onu

    # A read returns every field
    bench.onu_cfg[(engine, address(6))] = onu_cfg(shadow=1, active=3, ploam=1, mode=ONU_SLEEP,
                                                  wake=1)
    result, _ = await bench.command(4, 0, port, 6, 0xFFFFFFFF)
    assert result == RESULT_DONE
    assert await bench.data() == onu_data0(1, 3, 1, ONU_SLEEP, 1) == 0x1235

    # Each mode is written alone and clears the wake flag, without an index update
    dut._log.info("mode writes")
    for mode in (ONU_DOZE, ONU_AWAKE, ONU_SLEEP, ONU_DOZE):
        bench.onu_cfg[(engine, address(6))] = onu_cfg(1, 3, 1, bench.onu_cfg[(engine, address(6))]
                                                      >> 6 & 3, 1)
        result, _ = await bench.command(4, 2, port, 6, mode << 8 | 0xFFFFFCFF)
        assert result == RESULT_DONE
        assert [(e, a, w >> 6 & 3, m) for e, a, w, m in bench.onu_writes] == \
            [(engine, address(6), mode, 1)], f"mode {mode}: writes {bench.onu_writes}"
        assert bench.index_log == [] and bench.sum_log == [] and bench.slot_log == []
        result, _ = await bench.command(4, 0, port, 6)
        assert result == RESULT_DONE and await bench.data() == onu_data0(1, 3, 1, mode, 0)

    # The mode value 3 answers bad command and writes nothing
    result, _ = await bench.command(4, 2, port, 6, 3 << 8)
    assert result == RESULT_BAD_COMMAND and bench.onu_writes == [] and bench.index_log == []
    result, _ = await bench.command(4, 0, port, 6)
    assert await bench.data() == onu_data0(1, 3, 1, ONU_DOZE, 0)

    # A mode write in the port's commit window is taken, a profile write is not
    dut._log.info("mode write in the commit window")
    dut.i_shadow_busy.value = 1 << port
    result, _ = await bench.command(4, 2, port, 7, ONU_SLEEP << 8 | 0b111)
    assert result == RESULT_DONE
    assert [(e, a, w >> 6 & 3, m) for e, a, w, m in bench.onu_writes] == \
        [(engine, address(7), ONU_SLEEP, 1)]
    result, _ = await bench.command(4, 1, port, 7, 0b111)
    assert result == RESULT_BUSY and bench.onu_writes == []
    dut.i_shadow_busy.value = 0
    result, _ = await bench.command(4, 0, port, 7)
    assert await bench.data() == onu_data0(0, 0, 0, ONU_SLEEP, 0)

    # A profile write with mode bits set leaves the mode, and is not a mode write
    result, _ = await bench.command(4, 1, port, 7, 3 << 8 | 0b110)
    assert result == RESULT_DONE and [m for _, _, _, m in bench.onu_writes] == [0]
    assert bench.index_log == [(port, 7, 2)]
    result, _ = await bench.command(4, 0, port, 7)
    assert await bench.data() == onu_data0(2, 0, 1, ONU_SLEEP, 0)

    # Range checks as for a profile write
    for cmd_port, cmd_index in [(NUM_PORTS, 0), (15, 0), (port, ONUS_PER_PORT), (0, 1023)]:
        result, _ = await bench.command(4, 2, cmd_port, cmd_index, ONU_DOZE << 8)
        assert result == RESULT_BAD_COMMAND and bench.onu_writes == [], \
            f"mode write of port {cmd_port} ONU {cmd_index}: {result}"

    # A mode write takes no longer than a profile write
    durations = {}
    for op, data in ((1, 0b001), (2, ONU_DOZE << 8)):
        cycles = []
        for _ in range(4):
            result, taken = await bench.command(4, op, port, 3, data)
            assert result == RESULT_DONE
            cycles.append(taken)
        durations[op] = min(cycles)
    dut._log.info("profile write %d, mode write %d clock cycles", durations[1], durations[2])
    assert durations[2] <= durations[1]
