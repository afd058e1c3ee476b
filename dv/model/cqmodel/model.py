"""Transaction-level reference model of the whole block."""

import copy
from collections import Counter, namedtuple

from . import fec
from .arith import FRAME_COUNT_MAX, OBS_MAX, UNIT_MAX, figures, pi_update, records_needed, rescale
from .charges import OnuBurst
from .dbru import ReportModel
from .guarantee import check_port, commit_overhead, onu_sums
from .stats import UTILIZATION_BASE, StatsModel
from .entries import FrameList, Record, SlaEntry, StateEntry
from .forecast import (FC_COUNTERS, IRQ_FORECAST_DROP, IRQ_FORECAST_LATE, FcConfig, ForecastModel,
                       ForecastPort)
from .params import Params
from .power import (IRQ_ONU_WAKE, POWER_COUNTERS, PowerModel, PowerPort,
                    power_fields, power_value)
from . import regs
from .regs import ID_VALUE
from .surplus import BE, DEFICIT_ONE, NA, TIERS, Claim, saturate, surplus_rounds

try:
    from . import hash as map_hash
except ImportError:  # map capacity then never runs out
    map_hash = None

MASK32 = 0xFFFFFFFF
ALLOCATION_MAX = 0xFFFF
UNIT_SCALE_ONE = 65536
CYCLE_UNITS_MAX = (1 << 20) - 1
CARRY_WINDOW = 8
TABLE_WORDS = 8
PROFILE_COUNT = 4
PROFILE_BITS = 4
PROFILES_MASK = 0x7777
ONU_ENTRY_MASK = 0x37
STATE_FIELD_MAX = 0xFFFF
OCCUPANCY_FIELD_MAX = (1 << 24) - 1

# Table result codes
DONE = 0
BUSY = 1
MAP_FULL = 2
MAP_DUPLICATE = 3
MAP_NOT_FOUND = 4
FIXED_TOO_LARGE = 5
BAD_COMMAND = 6
CHANNEL_HELD = 7

# Interrupt status bits
IRQ_MISS = 1 << 0
IRQ_OVERRUN = 1 << 1
IRQ_FIFO_OVERFLOW = 1 << 2
IRQ_COMMIT_REFUSED = 1 << 3
IRQ_ASSURED_SCALED = 1 << 4
IRQ_QUIET_LATE = 1 << 5
IRQ_GUARANTEE_DROP = 1 << 6
IRQ_BITS = 0x3FF

COUNTER_NAMES = (
    "MISSES", "OVERRUNS", "FIFO_OVERFLOWS", "UNMAPPED", "HEADER_ERRORS", "LOST_BURSTS",
    "CRC_ERRORS", "DEFERRED_BURSTS", "LATENCY_LAST", "LATENCY_MAX", "GRANTED_UNITS",
    "CAPACITY_UNITS", "ASSURED_SCALE", "FRAME_NUMBER", "GUARANTEE_DROPS",
)
COUNTERS_END = 4 * (len(COUNTER_NAMES) - 1)


class ModelAmbiguity(Exception):
    """The stimulus leaves the outcome open within the latency bounds the model assumes."""


class ModelError(Exception):
    """The stimulus needs a value the model does not know."""


# One burst profile: overhead gap, rate shift and FEC enable
Profile = namedtuple("Profile", "gap shift fec")


def placed_grant(params, record, profiles=None):
    """A record's grant without the PLOAMu it carries: its size less PLOAMU_o on a record with
    the PLOAM flag, with the rate shift of its profile in `profiles` (a request's
    ``cfg["profiles"]``, shift 0 when not given)."""
    if not record.ploam:
        return record.size
    shift = 0 if profiles is None else profiles[record.profile][1]
    return record.size - params.ploamu_of(shift)


def profile_set(gaps01, gaps23, profiles):
    """The four profiles of a port from its GAPS01, GAPS23 and PROFILES values."""
    gaps = (gaps01 & 0xFFFF, gaps01 >> 16, gaps23 & 0xFFFF, gaps23 >> 16)
    return [Profile(gaps[number], (profiles >> (PROFILE_BITS * number)) & 3,
                    (profiles >> (PROFILE_BITS * number + 2)) & 1)
            for number in range(PROFILE_COUNT)]


class Request:
    def __init__(self, port, frame, opens_cycle, commit, assured_scale, quiet_start, quiet_end,
                 spill, cfg, sync_cycle, late=False):
        self.port = port
        self.frame = frame
        self.opens_cycle = opens_cycle
        self.commit = commit
        self.assured_scale = assured_scale
        self.quiet_start = quiet_start
        self.quiet_end = quiet_end
        self.spill = spill
        self.cfg = cfg
        self.sync_cycle = sync_cycle
        self.late = late
        self.lowpower = None

    def __repr__(self):
        return (f"Request(port={self.port}, frame={self.frame}, opens={self.opens_cycle}, "
                f"commit={self.commit}, scale={self.assured_scale}, quiet=[{self.quiet_start},"
                f"{self.quiet_end}), spill={self.spill}, late={int(self.late)}, sync={self.sync_cycle})")


class Computation:
    """Working figures of one computation, passed from pass to pass."""

    def __init__(self, request, order):
        self.request = request
        self.order = order
        self.claims = {}
        self.need = {}
        self.holding = set()
        self.capacity = 0
        self.capacity_left = 0
        self.free = 0
        self.rounds = []
        self.bursts = {}
        self.slots = 0
        self.gap_sum = 0
        self.dropped = 0
        self.forecast = {}
        self.fc_dropped = 0
        self.onus = {}
        self.rescaled = set()
        self.power = None
        self.window = (0, 0)
        self.lowpower = {}
        self.probes_placed = 0
        self.woken = set()
        self.wakes = []


class Allocation:
    def __init__(self, alloc_id, index, profile=0):
        self.alloc_id = alloc_id
        self.index = index
        self.profile = profile
        self.data = 0
        self.idle = 0
        self.invalid = 0


class ObsBank:
    def __init__(self, tconts):
        self.data = [0] * tconts
        self.idle = [0] * tconts
        self.invalid = [0] * tconts
        self.unread = 0
        self.count = 0

    def clear_entry(self, index):
        self.data[index] = 0
        self.idle[index] = 0
        self.invalid[index] = 0


class AllocMap:
    """Alloc-ID map of one port: two halves of four-way buckets and a stash."""

    WAYS = 4
    STASH = 8

    def __init__(self, params):
        self.id_w = params.id_w
        self.buckets = params.tconts // 4
        self.bucket_w = self.buckets.bit_length() - 1
        self.entries = {}
        self.occupancy = [[0] * self.buckets, [0] * self.buckets]
        self.stash = 0

    def lookup(self, alloc_id):
        entry = self.entries.get(alloc_id)
        return None if entry is None else entry[0]

    def insert(self, alloc_id, index):
        if alloc_id in self.entries:
            return MAP_DUPLICATE
        place = ("stash",)
        if map_hash is not None:
            bucket0 = map_hash.bucket0(alloc_id, self.id_w, self.bucket_w)
            bucket1 = map_hash.bucket1(alloc_id, self.id_w, self.bucket_w)
            used0 = self.occupancy[0][bucket0]
            used1 = self.occupancy[1][bucket1]
            if min(used0, used1) < self.WAYS:
                place = (0, bucket0) if used0 <= used1 else (1, bucket1)
            elif self.stash >= self.STASH:
                return MAP_FULL
            if place[0] == "stash":
                self.stash += 1
            else:
                self.occupancy[place[0]][place[1]] += 1
        self.entries[alloc_id] = (index, place)
        return DONE

    def delete(self, alloc_id):
        entry = self.entries.pop(alloc_id, None)
        if entry is None:
            return MAP_NOT_FOUND
        place = entry[1]
        if map_hash is not None:
            if place[0] == "stash":
                self.stash -= 1
            else:
                self.occupancy[place[0]][place[1]] -= 1
        return DONE


class PortModel:
    def __init__(self, params, number):
        frame = params.frame
        self.number = number
        self.engine = params.engine_of(number)

        # Parameter registers
        self.ctrl = 0
        self.setpoints = 0x00000080
        self.gains = 0x04000400
        self.poll = 0x04080000
        self.gaps01 = 0
        self.gaps23 = 0
        self.profiles = 0
        self.guarantee = (32 << 16) | frame
        self.quiet_frame = 0
        self.quiet_window = 0
        self.quiet_armed = 0
        self.quiet_applied = 0
        self.quiet_late = 0
        self.pending_spill = 0

        # Counters
        self.counters = {name: 0 for name in COUNTER_NAMES}
        self.counters["ASSURED_SCALE"] = UNIT_SCALE_ONE
        self.unknown_counters = set()
        self.latency_bound = 0

        # Commit, and the profile set in force
        self.pending_scale = UNIT_SCALE_ONE
        self.active_profiles = profile_set(0, 0, 0)
        self.pending_profiles = self.active_profiles
        self.armed_at = None
        self.commit_busy = False
        self.checking = False

        # Frame sequencer
        self.frame_counter = 0
        self.lists = {}
        self.requested = set()

        # Tables: None marks a field content the model does not know
        tconts = params.tconts
        self.shadow = [None] * tconts
        self.active = [None] * tconts
        self.state = [None] * tconts
        self.onu_shadow = [0] * params.onus
        self.onu_ploam = [0] * params.onus
        self.onu_active = [0] * params.onus
        self.alloc_map = AllocMap(params)
        self.start_pointer = 0
        self.surplus_pointers = [0, 0]
        self.surplus_charges = [0, 0]
        self.last_computation = None
        self.onu_start = 0

        # Observation store
        self.banks = [ObsBank(tconts), ObsBank(tconts)]
        self.open_bank = 0
        self.allocation = None
        self.burst_profile = 0

        # Forecast intake and calendar
        self.fc = ForecastPort(params.fc_channels)

        # ONU modes, wake flags and the low-power counters
        self.power = PowerPort(params.onus)

    # Per-port fields
    @property
    def enabled(self):
        return self.ctrl & 1

    @property
    def cycle_log2(self):
        return (self.ctrl >> 4) & 3

    def gaps(self):
        """Gaps of the shadow profile set."""
        return [profile.gap for profile in self.shadow_profiles()]

    def shadow_profiles(self):
        return profile_set(self.gaps01, self.gaps23, self.profiles)

    def onu_cfg(self, onu):
        """(active profile index, PLOAM request) of an ONU."""
        return self.onu_active[onu], self.onu_ploam[onu]

    def snapshot_cfg(self):
        probe_size, doze_log2, sleep_log2 = power_fields(self.power.power)
        return {
            "probe_size": probe_size,
            "doze_log2": doze_log2,
            "sleep_log2": sleep_log2,
            "wake_threshold": self.power.wake_threshold,
            "cycle_log2": self.cycle_log2,
            "idle_setpoint": self.setpoints,
            "kp": self.gains & 0xFFFF,
            "ki": self.gains >> 16,
            "gaps": [profile.gap for profile in self.active_profiles],
            "profiles": list(self.active_profiles),
            "surplus_reserve": (self.guarantee >> 16) & 0x3FF,
            "poll_size": self.poll & 0xFFFF,
            "poll_interval": (self.poll >> 16) & 0xFF,
            "stale_limit": (self.poll >> 24) & 0xF,
        }

    def fc_config(self):
        forecast = self.fc.forecast
        return FcConfig(self.ctrl & forecast & 1, (forecast >> 4) & 3, self.fc.slot_epoch,
                        forecast >> 16)

    def count(self, name, amount=1):
        self.counters[name] = (self.counters[name] + amount) & MASK32

    def sla_active(self, index, bank):
        entry = bank[index]
        return entry is not None and entry.active


class Engine:
    def __init__(self):
        self.queue = []
        self.busy_low = -1
        self.busy_high = -1


class CqModel(ReportModel, StatsModel, ForecastModel, PowerModel):
    """Reference model; every call names the clock cycle (rising edge) that samples the event."""

    def __init__(self, params=None, latency_min=None, latency_max=None):
        self.params = params or Params()
        self.latency_min = latency_min if latency_min is not None else self.params.tconts
        self.latency_max = latency_max if latency_max is not None else 40000
        self.log = []
        self.reset()

        # Rare cases of the surplus rounds and the layout since the model was made, for the tests
        # to report; nothing reads them back
        self.events = Counter()

    # Reset
    def reset(self):
        params = self.params
        self.init_done = False
        self.irq_status = 0
        self.irq_enable = 0
        self.overflow_sticky = 0
        self.profile_refused = 0
        self.tbl_data = [0] * TABLE_WORDS
        self.tbl_data_mask = [MASK32] * TABLE_WORDS
        self.tbl_result = 0
        self.tbl_written_busy = 0
        self.commit_refused = 0
        self.commit_scaled = 0
        self.check = None
        self.ports = [PortModel(params, number) for number in range(params.num_ports)]
        self.engines = [Engine(), Engine()]
        self.now = 0
        self._fc_reset()
        self._power_reset()

    def finish_init(self):
        self.init_done = True
        for port in self.ports:
            for index in range(self.params.tconts):
                port.shadow[index] = None
                port.active[index] = None
                port.state[index] = None

    # Time
    def advance(self, cycle):
        self.now = max(self.now, cycle)
        if self.check is not None and self.check["results"] is None and cycle > self.check["start"]:
            self._check_profiles()
        if self.check is not None and cycle >= self.check["end"]:
            self._finish_check()
        self._fc_settle(cycle)
        for engine in self.engines:
            while engine.queue:
                head = engine.queue[0]
                start_low = max(head.sync_cycle, engine.busy_low)
                start_high = max(head.sync_cycle, engine.busy_high)
                if start_high > cycle:
                    break
                engine.queue.pop(0)
                if head.late:
                    self.ports[head.port].fc.late = False
                engine.busy_low = start_low + self.latency_min
                engine.busy_high = start_high + self.latency_max
                self._compute(head, engine.busy_low, engine.busy_high)

    # Registers
    def axi_write(self, address, data, strobe, cycle):
        """Apply a write; return the expected response, 0 OKAY or 2 SLVERR."""
        self.advance(cycle)
        mask = _strobe_mask(strobe)
        data &= MASK32
        params = self.params
        address &= 0xFFC
        if address < 0x100:
            return self._write_global(address, data, mask, cycle)
        if 0x100 <= address < 0x500:
            port, offset = divmod(address - 0x100, 0x40)
            if port >= params.num_ports or offset > regs.WAKE:
                return 2
            self._write_port(self.ports[port], offset, data, mask)
            self._fc_config_write(self.ports[port], cycle, self.ports[port].fc_config())
            return 0
        if 0x800 <= address < 0xC00:
            port, offset = divmod(address - 0x800, 0x40)
            if port >= params.num_ports or offset > COUNTERS_END:
                return 2
            if offset == 0x24:
                self.ports[port].counters["LATENCY_MAX"] = 0
            return 0
        if UTILIZATION_BASE <= address:
            port_number, offset = divmod(address - UTILIZATION_BASE, 0x40)
            if port_number < params.num_ports and (offset in FC_COUNTERS or offset in POWER_COUNTERS):
                return 0
            return self.utilization_write(address)
        return 2

    def _write_global(self, address, data, mask, cycle):
        if address in (0x000, 0x004, 0x008, 0x00C, 0x024, 0x044, 0x048, 0x04C):
            return 0
        if address == 0x010:
            cleared = data & mask
            self.irq_status &= ~cleared
            if cleared & IRQ_FORECAST_LATE:
                # A record in flight may set the bit on either side of the clear
                if self._fc_irq_in_flight(cycle):
                    self.fc_irq_unknown |= IRQ_FORECAST_LATE
                else:
                    self.fc_irq_unknown &= ~IRQ_FORECAST_LATE
            return 0
        if address == 0x014:
            self.irq_enable = _merge(self.irq_enable, data, mask) & IRQ_BITS
            return 0
        if address == 0x018:
            self.overflow_sticky &= ~(data & mask)
            return 0
        if address == regs.PROFILE_REFUSED:
            self.profile_refused &= ~(data & mask)
            return 0
        if address == 0x020:
            self._table_command(data & mask, cycle)
            return 0
        if address in TABLE_DATA_WORDS:
            word = TABLE_DATA_WORDS[address]
            self.tbl_data[word] = _merge(self.tbl_data[word], data, mask)
            self.tbl_data_mask[word] = MASK32
            return 0
        if address == 0x040:
            self._commit(data & mask & 0xFFFF, cycle)
            return 0
        return 2

    def _write_port(self, port, offset, data, mask):
        if offset == 0x00:
            port.ctrl = _merge(port.ctrl, data, mask) & 0x31
        elif offset == 0x04:
            port.setpoints = _merge(port.setpoints, data, mask) & 0xFFFF
        elif offset == 0x08:
            port.gains = _merge(port.gains, data, mask)
        elif offset == 0x0C:
            port.poll = _merge(port.poll, data, mask) & 0x0FFFFFFF
        elif offset == 0x10:
            port.gaps01 = _merge(port.gaps01, data, mask)
        elif offset == 0x14:
            port.gaps23 = _merge(port.gaps23, data, mask)
        elif offset == 0x18:
            port.guarantee = _merge(port.guarantee, data, mask) & 0x03FFFFFF
        elif offset == 0x1C:
            port.quiet_frame = _merge(port.quiet_frame, data, mask) & 0xFFFF
        elif offset == 0x20:
            port.quiet_window = _merge(port.quiet_window, data, mask)
            port.quiet_armed = 1
            port.quiet_applied = 0
            port.quiet_late = 0
        elif offset == 0x28:
            port.fc.forecast = _merge(port.fc.forecast, data, mask) & 0xFFFF0031
        elif offset == 0x2C:
            port.fc.slot_epoch = _merge(port.fc.slot_epoch, data, mask) & 0xFFFF
        elif offset == regs.PROFILES:
            value = _merge(port.profiles, data, mask) & PROFILES_MASK
            if any(profile.shift > self.params.shift_max
                   for profile in profile_set(0, 0, value)):
                self.profile_refused |= 1 << port.number
            else:
                port.profiles = value
        elif offset == regs.POWER:
            port.power.power = power_value(_merge(port.power.power, data, mask))
        elif offset == regs.WAKE:
            port.power.wake_threshold = _merge(port.power.wake_threshold, data, mask) & 0xFFFF

    def axi_read(self, address, cycle):
        """Return (response, value, compare mask) expected for a read."""
        self.advance(cycle)
        params = self.params
        address &= 0xFFC
        if address < 0x100:
            return self._read_global(address, cycle)
        if 0x100 <= address < 0x500:
            port_number, offset = divmod(address - 0x100, 0x40)
            if port_number >= params.num_ports or offset > regs.WAKE:
                return 2, 0, MASK32
            port = self.ports[port_number]
            values = {
                0x00: port.ctrl, 0x04: port.setpoints, 0x08: port.gains, 0x0C: port.poll,
                0x10: port.gaps01, 0x14: port.gaps23, 0x18: port.guarantee,
                0x1C: port.quiet_frame, 0x20: port.quiet_window,
                0x24: port.quiet_armed | port.quiet_applied << 1 | port.quiet_late << 2,
                0x28: port.fc.forecast, 0x2C: port.fc.slot_epoch, regs.PROFILES: port.profiles,
                regs.POWER: port.power.power, regs.WAKE: port.power.wake_threshold,
            }
            return 0, values[offset], MASK32
        if 0x800 <= address < 0xC00:
            port_number, offset = divmod(address - 0x800, 0x40)
            if port_number >= params.num_ports or offset > COUNTERS_END:
                return 2, 0, MASK32
            port = self.ports[port_number]
            name = COUNTER_NAMES[offset // 4]
            if name == "FRAME_NUMBER":
                return 0, port.frame_counter, MASK32
            if name in ("LATENCY_LAST", "LATENCY_MAX") or name in port.unknown_counters:
                return 0, 0, 0
            return 0, port.counters[name], MASK32
        if UTILIZATION_BASE <= address:
            port_number, offset = divmod(address - UTILIZATION_BASE, 0x40)
            if port_number < params.num_ports and offset in FC_COUNTERS:
                return self._fc_counter_read(self.ports[port_number], offset, cycle)
            if port_number < params.num_ports and offset in POWER_COUNTERS:
                return self._power_counter_read(self.ports[port_number], offset, cycle)
            return self.utilization_read(address)
        return 2, 0, MASK32

    def _read_global(self, address, cycle=None):
        params = self.params
        if address == 0x000:
            return 0, ID_VALUE, MASK32
        if address == 0x004:
            return 0, params.variant | params.num_ports << 8, MASK32
        if address == 0x008:
            return 0, params.tconts | params.onus << 16, MASK32
        if address == 0x00C:
            return 0, int(self.init_done), MASK32
        if address == 0x010:
            unknown = self.fc_irq_unknown
            if cycle is not None and self._fc_irq_in_flight(cycle):
                unknown |= IRQ_FORECAST_LATE & ~self.irq_status
            if cycle is not None and self._wake_irq_in_flight(cycle):
                unknown |= IRQ_ONU_WAKE
            return 0, self.irq_status, MASK32 & ~unknown
        if address == 0x014:
            return 0, self.irq_enable, MASK32
        if address == 0x018:
            return 0, self.overflow_sticky, MASK32
        if address == regs.PROFILE_REFUSED:
            return 0, self.profile_refused, MASK32
        if address in (0x020, 0x040):
            return 0, 0, MASK32
        if address == 0x024:
            return 0, self.tbl_result << 4 | self.tbl_written_busy << 8, MASK32
        if address in TABLE_DATA_WORDS:
            word = TABLE_DATA_WORDS[address]
            return 0, self.tbl_data[word], self.tbl_data_mask[word]
        if address == 0x044:
            pending = 0
            for port in self.ports:
                if port.checking or port.armed_at is not None:
                    pending |= 1 << port.number
            running = 1 if self.check is not None else 0
            return 0, pending | running << 31, MASK32
        if address == 0x048:
            return 0, self.commit_refused, MASK32
        if address == 0x04C:
            return 0, self.commit_scaled, MASK32
        return 2, 0, MASK32

    def irq_line(self):
        return int(bool(self.irq_status & self.irq_enable))

    # Indirect tables
    def _table_command(self, command, cycle):
        params = self.params
        table = command & 7
        operation = (command >> 4) & 3
        port_number = (command >> 8) & 0xF
        index = (command >> 16) & 0x3FF
        self.tbl_written_busy = 0
        if not self.init_done:
            self.tbl_result = BUSY
            return
        if port_number >= params.num_ports:
            self.tbl_result = BAD_COMMAND
            return
        port = self.ports[port_number]
        limit = params.onus if table == 4 else params.tconts
        known = {(0, 0), (0, 1), (1, 0), (2, 0), (3, 0), (3, 1), (3, 2), (4, 0), (4, 1), (4, 2), (5, 1),
                 (6, 0), (6, 1)}
        if (table, operation) not in known or (table != 3 and index >= limit) \
                or (table == 3 and operation == 1 and index >= params.tconts):
            self.tbl_result = BAD_COMMAND
            return
        alloc_id = self.tbl_data[0] & 0x3FFF & ((1 << params.id_w) - 1)
        result = DONE
        if (table, operation) == (0, 0):
            self._load_entry(port.shadow[index], SlaEntry)
        elif (table, operation) == (0, 1):
            entry = SlaEntry.unpack(self._data_value())
            if entry.channel_valid and entry.channel >= params.fc_channels:
                result = BAD_COMMAND
            elif entry.fixed_size > params.max_grant:
                result = FIXED_TOO_LARGE
            elif entry.active and entry.channel_valid and any(
                    other is not None and other.active and other.channel_valid
                    and other.channel == entry.channel and number != index
                    for number, other in enumerate(port.shadow)):
                result = CHANNEL_HELD
            elif port.commit_busy:
                result = BUSY
            else:
                port.shadow[index] = entry
        elif table == 1:
            self._load_entry(port.active[index], SlaEntry)
        elif table == 2:
            self._load_entry(port.state[index], StateEntry)
        elif (table, operation) == (3, 0):
            found = port.alloc_map.lookup(alloc_id)
            value = (0 if found is None else found << 16 | 1 << 31)
            result = DONE if found is not None else MAP_NOT_FOUND
            self.tbl_data[0] = (self.tbl_data[0] & 0x3FFF) | value
            self.tbl_data_mask[0] = 0x83FF0000
        elif (table, operation) == (3, 1):
            result = port.alloc_map.insert(alloc_id, index)
        elif (table, operation) == (3, 2):
            result = port.alloc_map.delete(alloc_id)
        elif (table, operation) == (4, 0):
            mode, mask = self._mode_read_value(port, index, cycle)
            value = (port.onu_shadow[index] | port.onu_ploam[index] << 2
                     | port.onu_active[index] << 4 | mode)
            self.tbl_data = [value] + [0] * (TABLE_WORDS - 1)
            self.tbl_data_mask = [mask] + [MASK32] * (TABLE_WORDS - 1)
        elif (table, operation) == (4, 2):
            if self._mode_write(port, index, self.tbl_data[0], cycle) == "bad":
                result = BAD_COMMAND
        elif (table, operation) == (4, 1):
            if port.commit_busy:
                result = BUSY
            else:
                value = self.tbl_data[0]
                port.onu_shadow[index] = value & 3
                port.onu_ploam[index] = (value >> 2) & 1
        elif (table, operation) == (5, 1):
            result = self.deactivate(port_number, index, alloc_id)
        elif table == 6:
            result = self._stats_command(port, index, operation)
        self.tbl_result = result

    def _data_value(self):
        return sum(word << (32 * number) for number, word in enumerate(self.tbl_data))

    def _load_entry(self, entry, kind):
        """Place an entry in TBL_DATA; unknown contents compare only the known bits."""
        words = range(TABLE_WORDS)
        if entry is None or (kind is StateEntry and not entry.valid):
            # Only the valid or active bit and the zero extension are known
            known = (1 << kind.VALID_BIT) | (((1 << (32 * TABLE_WORDS)) - 1) & ~((1 << kind.WIDTH) - 1))
            self.tbl_data = [0] * TABLE_WORDS
            self.tbl_data_mask = [(known >> (32 * word)) & MASK32 for word in words]
            return
        value = entry.pack()
        self.tbl_data = [(value >> (32 * word)) & MASK32 for word in words]
        self.tbl_data_mask = [MASK32] * TABLE_WORDS

    def deactivate(self, port_number, index, alloc_id):
        port = self.ports[port_number]
        result = port.alloc_map.delete(alloc_id)
        for bank in (port.shadow, port.active):
            if bank[index] is not None:
                bank[index] = bank[index].copy()
                bank[index].active = 0
        if port.state[index] is not None:
            port.state[index] = port.state[index].copy()
            port.state[index].valid = 0
        return result

    # Commit
    def shadow_sums(self, port):
        fixed_sum = 0
        assured_sum = 0
        for entry in port.shadow:
            if entry is not None and entry.active:
                fixed_sum += entry.fixed_size
                assured_sum += entry.assured
        return fixed_sum, assured_sum

    def _commit(self, port_set, cycle):
        if self.check is not None:
            return
        taken = {}
        for port in self.ports:
            if not port_set >> port.number & 1:
                continue
            fixed_sum, assured_sum = self.shadow_sums(port)
            taken[port.number] = dict(capacity=port.guarantee & 0xFFFF, fixed_sum=fixed_sum,
                                      assured_sum=assured_sum,
                                      sums=onu_sums(port.shadow, self.params.onus),
                                      indices=list(port.onu_shadow))
            port.commit_busy = True
            port.checking = True
        self.check = {"start": cycle, "end": cycle + self.params.check_cycles, "taken": taken,
                      "results": None}

    def _check_profiles(self):
        """Cycle 1 of the check: take each port's shadow profile set and decide the check."""
        results = {}
        for number, taken in self.check["taken"].items():
            port = self.ports[number]
            profiles = port.shadow_profiles()
            overhead = commit_overhead(port, self.params, profiles, taken["sums"], taken["indices"])
            outcome = check_port(taken["capacity"], taken["fixed_sum"], taken["assured_sum"],
                                 overhead, UNIT_SCALE_ONE)
            results[number] = (outcome, profiles, overhead)
        self.check["results"] = results

    def _finish_check(self):
        end = self.check["end"]
        if self.check["results"] is None:
            self._check_profiles()
        for number, ((outcome, scale), profiles, _) in self.check["results"].items():
            port = self.ports[number]
            port.checking = False
            bit = 1 << number
            self.commit_refused &= ~bit
            self.commit_scaled &= ~bit
            if outcome == "refused":
                self.commit_refused |= bit
                self.irq_status |= IRQ_COMMIT_REFUSED
                port.commit_busy = False
                port.armed_at = None
                continue
            if outcome == "scaled":
                self.commit_scaled |= bit
                self.irq_status |= IRQ_ASSURED_SCALED
            port.pending_scale = scale
            port.pending_profiles = profiles
            port.armed_at = end
        self.check = None

    # Frame sequencer
    def sync(self, port_number, cycle, previous_streaming=False):
        """Process a frame sync; return None, "skip" or the FrameList streamed from this sync."""
        self.advance(cycle)
        if not self.init_done:
            return None
        port = self.ports[port_number]
        frame = port.frame_counter
        next_frame = (frame + 1) & 0xFFFF

        # Stream list n
        stream = None
        finished = port.lists.pop(frame, None)
        if port.enabled:
            if previous_streaming:
                stream = "skip"
                port.count("OVERRUNS")
                self.irq_status |= IRQ_OVERRUN
            elif finished is not None and finished[2] <= cycle:
                stream = finished[0]
            elif finished is not None and finished[1] <= cycle:
                raise ModelAmbiguity(
                    f"port {port_number} list {frame} finishes within [{finished[1]}, "
                    f"{finished[2]}] around its sync at {cycle}")
            else:
                stream = FrameList(frame, 1, [])
                if frame in port.requested:
                    port.count("MISSES")
                    self.irq_status |= IRQ_MISS
        if finished is not None and finished[1] > cycle:
            # The computation ran and its list is discarded
            port.fc.late = True
        self._probes_sync(port, frame, cycle)
        port.requested.discard(frame)

        # Queue the request for n+1
        if port.enabled:
            self._queue_request(port, next_frame, cycle)

        # Count the frame and swap banks
        open_bank = port.banks[port.open_bank]
        closed_bank = port.banks[1 - port.open_bank]
        open_bank.count = min(open_bank.count + 1, FRAME_COUNT_MAX)
        if next_frame % (1 << port.cycle_log2) == 0 and not closed_bank.unread:
            port.open_bank = 1 - port.open_bank
            open_bank.unread = 1
            closed_bank.count = 0

        # Records taken before the sync, and the column of frame n
        self._fc_sync(port, cycle, frame)

        port.frame_counter = next_frame
        port.counters["FRAME_NUMBER"] = next_frame
        self.advance(cycle)
        return stream

    def _queue_request(self, port, frame, cycle):
        opens_cycle = frame % (1 << port.cycle_log2) == 0
        commit = False
        if opens_cycle and port.armed_at is not None and port.armed_at <= cycle:
            commit = True
            port.counters["ASSURED_SCALE"] = port.pending_scale
            port.active_profiles = list(port.pending_profiles)
            port.armed_at = None

        # Quiet window and spill
        quiet_start = quiet_end = 0
        spill = port.pending_spill
        port.pending_spill = 0
        if port.quiet_armed:
            difference = (port.quiet_frame - frame) & 0xFFFF
            start = port.quiet_window & 0xFFFF
            length = port.quiet_window >> 16
            if difference == 0:
                quiet_start = start
                quiet_end = min(start + length, self.params.frame)
                port.pending_spill = max(start + length - self.params.frame, 0)
                port.quiet_armed = 0
                port.quiet_applied = 1
            elif difference >= 0x8000:
                port.quiet_armed = 0
                port.quiet_late = 1
                self.irq_status |= IRQ_QUIET_LATE

        request = Request(port.number, frame, opens_cycle, commit, port.counters["ASSURED_SCALE"],
                          quiet_start, quiet_end, spill, port.snapshot_cfg(), cycle, port.fc.late)
        port.requested.add(frame)

        # Replace a waiting request of the port
        engine = self.engines[port.engine]
        for position, waiting in enumerate(engine.queue):
            if waiting.port != port.number:
                continue
            start_low = max(waiting.sync_cycle, engine.busy_low) if position == 0 else None
            if position == 0 and start_low <= cycle:
                raise ModelAmbiguity(
                    f"port {port.number} request {waiting.frame} may have started by {cycle}")
            request.opens_cycle = request.opens_cycle or waiting.opens_cycle
            request.commit = request.commit or waiting.commit
            request.late = request.late or waiting.late
            engine.queue[position] = request
            port.count("MISSES")
            self.irq_status |= IRQ_MISS
            self.log.append(f"cycle {cycle}: port {port.number} request {frame} replaces {waiting.frame}")
            return
        engine.queue.append(request)

    def overflow(self, port_number):
        """The testbench exceeded the descriptor rate: the drop count is no longer predicted."""
        self.overflow_sticky |= 1 << port_number
        self.irq_status |= IRQ_FIFO_OVERFLOW
        self.ports[port_number].unknown_counters.add("FIFO_OVERFLOWS")

    # Burst accounting
    def descriptor(self, port_number, cycle, alloc_id, length, idle=0, header_error=0,
                   burst_start=0, burst_end=0, lost=0, profile=0):
        """One descriptor; `profile` is the burst profile index, read with `burst_start`."""
        self.advance(cycle)
        if not self.init_done:
            return
        port = self.ports[port_number]
        allocation = port.allocation
        if burst_start:
            port.burst_profile = profile & 3
        if allocation is None or allocation.alloc_id != alloc_id or burst_start:
            if allocation is not None:
                self._close(port, allocation)
            allocation = Allocation(alloc_id, port.alloc_map.lookup(alloc_id), port.burst_profile)
            port.allocation = allocation
        if header_error:
            allocation.invalid = 1
            port.count("HEADER_ERRORS")
        if lost:
            allocation.invalid = 1
            port.count("LOST_BURSTS")
        if not header_error and not lost:
            if idle:
                allocation.idle = min(allocation.idle + length, ALLOCATION_MAX)
            else:
                allocation.data = min(allocation.data + length, ALLOCATION_MAX)
        if burst_end or lost:
            self._close(port, allocation)
            port.allocation = None

    def _close(self, port, allocation):
        if allocation.index is None:
            port.count("UNMAPPED")
            return
        bank = port.banks[port.open_bank]
        index = allocation.index
        data, idle = allocation.data, allocation.idle

        # Words to quanta at the rate of the burst's profile in force now
        if self.params.variant == fec.HIGH_SPEED:
            shift = port.active_profiles[allocation.profile].shift
            data = fec.words_to_quanta(shift, data)
            idle = fec.words_to_quanta(shift, idle)
        bank.data[index] = min(bank.data[index] + data, OBS_MAX)
        bank.idle[index] = min(bank.idle[index] + idle, OBS_MAX)
        bank.invalid[index] |= allocation.invalid

    # Computation
    def _compute(self, request, finish_low, finish_high):
        params = self.params
        port = self.ports[request.port]
        if request.commit:
            port.active = [None if entry is None else entry.copy() for entry in port.shadow]
            port.onu_active = list(port.onu_shadow)
            port.commit_busy = False
        order = [(port.start_pointer + step) % params.tconts for step in range(params.tconts)]
        work = Computation(request, order)
        start_low = finish_low - self.latency_min
        start_high = finish_high - self.latency_max
        work.window = (start_low, finish_high)
        work.power = self._power_view(port, request, start_low, start_high)
        self._report_pass_start(port, start_low, finish_high)
        self._fc_pass_start(port, start_low, finish_high)

        self._estimate_pass(port, request, work)
        request.lowpower = self._lowpower_facts(port, request, work)
        self._fc_pass_end(port)
        self._surplus(port, request, work)
        self._layout(port, request, work)
        records = self._placement_pass(port, request, work)
        port.onu_start = (port.onu_start + 1) % params.onus
        self._stats_finish(port, request)
        self._probes_finish(port, request, work, finish_low, finish_high)
        port.last_computation = work

        # List and its figures
        result = FrameList(request.frame, 0, records, request)
        port.lists[request.frame] = (result, finish_low, finish_high)
        port.latency_bound = finish_high - request.sync_cycle
        granted = sum(record.size for record in records)
        capacity = (params.frame - request.spill - (request.quiet_end - request.quiet_start)
                    - work.gap_sum) & MASK32
        port.counters["GRANTED_UNITS"] = granted & MASK32
        port.counters["CAPACITY_UNITS"] = capacity
        if work.dropped > 0:
            port.count("GUARANTEE_DROPS", work.dropped)
            self.irq_status |= IRQ_GUARANTEE_DROP
        if work.fc_dropped > 0:
            port.fc.count("FC_DROPPED_UNITS", work.fc_dropped)
            self.irq_status |= IRQ_FORECAST_DROP
        self.log.append(f"port {port.number} computed list {request.frame}: {len(records)} records, "
                        f"{granted} units, C {work.capacity_left} left, {work.dropped} dropped, "
                        f"{request}")
        return result

    def _lowpower_facts(self, port, request, work):
        """What the list checker needs to tell a probe or a dozing forecast frame from any other
        grant to an ONU in low power, or None when every ONU is awake."""
        view = work.power
        if not view.lowpower:
            return None
        probes = set()
        for entry in port.active:
            if entry is not None and entry.active and entry.probe:
                probes.add(entry.alloc_id)
        forecasts = {port.active[index].alloc_id for index in work.forecast}
        cfg = request.cfg
        return dict(doze=set(view.doze), sleep=view.lowpower - view.doze,
                    doze_log2=cfg["doze_log2"], sleep_log2=cfg["sleep_log2"],
                    probe_size=cfg["probe_size"], probes=probes, forecasts=forecasts)

    def _onu_profile(self, port, request, onu):
        """Active profile index and profile of `onu` (the SLA field modulo ONUS_PER_PORT) in the
        computation of `request`."""
        index = port.onu_active[onu]
        return index, request.cfg["profiles"][index]

    def _onu_shift(self, port, request, onu):
        """Rate shift s_o of `onu`; always 0 outside the 25G/50G variant."""
        if self.params.shift_max == 0:
            return 0
        return self._onu_profile(port, request, onu)[1].shift

    def _onu_burst(self, port, request, work, onu):
        """The ONU's OnuBurst of this computation, with its running data total."""
        burst = work.onus.get(onu)
        if burst is None:
            index, profile = self._onu_profile(port, request, onu)
            burst = OnuBurst(self.params.variant, index, profile.gap, profile.shift, profile.fec,
                             work.power.ploam[onu])
            work.onus[onu] = burst
        return burst

    def _onu_factor(self, port, request, onu):
        """Cost factor cf_o of the ONU's weights."""
        return fec.cost_factor(self.params.variant, self._onu_profile(port, request, onu)[1].fec)

    def _carry(self, work, units):
        """Carry capped at FRAME; the units the cap removes are dropped guaranteed units."""
        frame_units = self.params.frame
        if units > frame_units:
            work.dropped += units - frame_units
        return min(units, frame_units)

    def _estimate_pass(self, port, request, work):
        params = self.params
        cfg = request.cfg
        closed_bank = port.banks[1 - port.open_bank]
        gaps = cfg["gaps"]
        grant_limit = max(params.frame - max(gaps) - params.ploamu, 0)
        budget = params.records - cfg["surplus_reserve"]
        power = work.power
        probe_size = cfg["probe_size"]
        wake_threshold = cfg["wake_threshold"]
        poll_size = cfg["poll_size"]
        poll_interval = cfg["poll_interval"]
        polling = poll_size > 0 and poll_interval > 0
        first_refused = None
        records_taken = 0
        overhead = 0
        charged = 0
        for index in work.order:
            if request.opens_cycle:
                self._stats_cycle(port, index, closed_bank)
            sla = port.active[index]
            if sla is None or not sla.active:
                if port.state[index] is not None:
                    port.state[index] = port.state[index].copy()
                    port.state[index].valid = 0
                if request.opens_cycle:
                    closed_bank.clear_entry(index)
                continue
            _, assured_scaled, low, high = figures(sla, request.assured_scale)
            onu = sla.onu % params.onus
            shift = self._onu_shift(port, request, onu)
            state = port.state[index]
            initialized = state is None or not state.valid
            rescaled = False
            if initialized:
                state = StateEntry(integral=low << 8, demand=low, valid=1, rate_shift=shift)
            else:
                state = state.copy()
                if state.rate_shift != shift:
                    rescale(state, shift)
                    work.rescaled.add(index)
                    rescaled = True
            units = self._fc_read(port, request, index, sla)
            forecast = units is not None
            if forecast and params.variant == fec.HIGH_SPEED:
                units = fec.forecast_quanta(shift, units)

            # Low power: a dozing ONU's forecast frame is served as if it were awake
            lowpower = onu in power.lowpower
            served_low = lowpower and not (forecast and onu in power.doze)
            probed = served_low and sla.probe and onu in power.probe_frames

            # Wake rules 1 and 3, on the flags and the closed entry as the pass reads them
            wakes = False
            if lowpower and not initialized:
                wakes = (request.opens_cycle and not closed_bank.invalid[index]
                         and closed_bank.data[index] > wake_threshold
                         and state.lp_edge and not state.awake_cycle)
                wakes = wakes or (forecast and onu in power.doze and units > wake_threshold)
            was_lowpower = state.lp_last and state.lp_prior
            sequence = state.dbru_seq
            if request.opens_cycle:
                # A forecast or a low-power computation since the last boundary but one holds the
                # PI loop, as does a rescale
                hold = (state.fc_cycle or state.fc_edge or state.rescale_hold or state.lp_cycle
                        or state.lp_edge)
                if state.rescale_hold and not rescaled:
                    state.rescale_hold = 0
                pi_update(state, low, high, closed_bank.data[index], closed_bank.idle[index],
                          closed_bank.invalid[index] or hold, closed_bank.count,
                          cfg["idle_setpoint"], cfg["kp"], cfg["ki"], params.header_of(shift))
                state.cycle_granted = 0
            self._report_demand(port, index, sla, state, initialized, request, low, high, shift)

            # Wake rule 2: a new report with data sent in a low-power allocation
            if lowpower and not initialized and was_lowpower and state.dbru_seq != sequence \
                    and state.remaining > 0:
                wakes = True
            if wakes:
                self._wake(port, work, onu)

            # Forecast and low-power flags
            was_last = state.fc_last
            if request.opens_cycle:
                state.fc_edge = state.fc_last
                state.fc_cycle = 0
                state.lp_edge = state.lp_last
                state.lp_cycle = 0
                state.awake_cycle = 0
            state.fc_last = int(forecast)
            state.fc_cycle |= state.fc_last
            state.lp_prior = state.lp_last
            state.lp_last = int(lowpower)
            state.lp_cycle |= state.lp_last
            state.awake_cycle |= 1 - state.lp_last

            # Fixed grant, skipped in low power
            if sla.fixed_size == 0:
                state.countdown = 0
                fixed = 0
            elif state.countdown == 0:
                fixed = sla.fixed_size
                state.countdown = sla.fixed_interval
            else:
                fixed = 0
                state.countdown -= 1
            if served_low:
                fixed = 0

            # Forecast need of a sleeping ONU waits in the backlog
            if served_low and forecast:
                backlog = state.backlog + (state.last_grant if request.late and was_last else 0)
                need = min(units + backlog, high)
                work.fc_dropped += units + backlog - need
                state.backlog = need
            elif served_low:
                state.backlog = 0

            # Forecast need in place of the demand
            elif forecast:
                backlog = state.backlog + (state.last_grant if request.late and was_last else 0)
                need = min(units + backlog, high)
                kept = min(units + backlog - need, high)
                work.fc_dropped += units + backlog - need - kept
                lack = max(need - fixed, 0)
                assured_part = min(assured_scaled, lack)
                work.forecast[index] = dict(units=units, backlog=state.backlog, need=need,
                                            fixed=fixed, lack=lack, assured=assured_part,
                                            high=high, late=request.late and was_last)
                state.backlog = kept
                state.poll_countdown = 0
            else:
                state.backlog = 0

            # Poll
            poll_due = False
            if forecast and not served_low:
                pass
            elif polling and state.demand < poll_size:
                if state.poll_countdown == 0:
                    poll_due = True
                    state.poll_countdown = poll_interval - 1
                else:
                    state.poll_countdown -= 1
            else:
                state.poll_countdown = 0
            if served_low:
                poll_due = False

            # Carry age: a carry held at the end of a whole window of computations is dropped;
            # it waits through low power without ageing
            if served_low:
                pass
            elif state.carry == 0:
                state.carry_age = 0
            elif state.carry_age + 1 == CARRY_WINDOW:
                work.dropped += state.carry
                state.carry = 0
                state.carry_age = 0
            else:
                state.carry_age += 1

            # Guaranteed total and record budget; a probe takes records from the whole 512
            if served_low:
                total = probe_size if probed else 0
            elif forecast:
                total = fixed + assured_part + state.carry
            else:
                total = fixed + min(assured_scaled, state.demand) + state.carry
            if poll_due:
                total = max(total, poll_size)
            grant = min(total, grant_limit)
            records = 0
            limit = params.records if served_low else budget
            carry = state.carry
            if grant > 0:
                needed = records_needed(grant, params.split)
                if records_taken + needed <= limit:
                    records = needed
                    records_taken += needed
                    burst = self._onu_burst(port, request, work, onu)
                    if onu not in work.holding:
                        overhead += burst.open()
                    charged += burst.cost(grant)
                    burst.grow(grant)
                    work.holding.add(onu)
                    carry = total - grant
                    state.last_grant = grant
                else:
                    carry = total
                    state.last_grant = 0
                    if first_refused is None:
                        first_refused = index
            else:
                carry = total
                state.last_grant = 0

            # The carry waits unchanged while the T-CONT is served in low power
            if not served_low:
                state.carry = self._carry(work, carry)
            else:
                work.lowpower[index] = dict(probed=probed, grant=grant if records else 0,
                                            allowance=probe_size if probed else 0)

            # Surplus need in two tiers, none in low power
            if served_low:
                need = 0
            elif forecast:
                need = lack - assured_part
            else:
                need = min(max(state.demand - low, 0) + state.unserved, UNIT_MAX)
            nonassured = min(sla.nonassured, need)
            claim = Claim(index, onu, sla.weight, grant if records else 0, records,
                          (nonassured, need - nonassured), (state.deficit_na, state.deficit_be))
            if claim.hungry[NA] or claim.hungry[BE]:
                claim.factor = self._onu_factor(port, request, onu)
            for tier in TIERS:
                if not claim.hungry[tier]:
                    claim.deficit[tier] = 0
            work.claims[index] = claim
            work.need[index] = need
            port.state[index] = state
            if request.opens_cycle:
                closed_bank.clear_entry(index)
        if first_refused is not None:
            port.start_pointer = first_refused
        if request.opens_cycle:
            closed_bank.unread = 0

        # Capacity and records left for the surplus
        quiet = request.quiet_end - request.quiet_start
        work.capacity = max(params.frame - request.spill - quiet - overhead - charged, 0)
        work.free = params.records - records_taken

    def _surplus(self, port, request, work):
        params = self.params
        capacity, free, pointers, outcomes = surplus_rounds(
            work.claims, work.capacity, work.free, port.surplus_pointers, work.holding,
            None, params.split, params.tconts, port.surplus_charges,
            lambda onu: self._onu_burst(port, request, work, onu), self.events)
        port.surplus_pointers = pointers
        port.surplus_charges = [outcomes[0].charged, outcomes[2].charged]
        work.capacity_left = capacity
        work.free = free
        work.rounds = outcomes

    def _layout(self, port, request, work):
        params = self.params
        frame_units = params.frame
        cursor = request.spill
        used = 0
        by_onu = {}
        for claim in work.claims.values():
            if claim.records:
                by_onu.setdefault(claim.onu, []).append(claim)
        for step in range(params.onus):
            onu = (port.onu_start + step) % params.onus
            if onu not in work.holding:
                continue
            burst = self._onu_burst(port, request, work, onu)
            gap = burst.gap
            work.gap_sum += gap
            members = by_onu.get(onu, [])
            data = burst.first + sum(claim.grant for claim in members)
            if data != burst.total:
                raise ModelError(f"port {port.number} ONU {onu} data total {burst.total} after the "
                                 f"rounds, {data} in its T-CONTs")
            length = gap + burst.length(data)
            count = sum(claim.records for claim in members)
            start = cursor
            if start < request.quiet_end and start + length > request.quiet_start:
                start = request.quiet_end

            # Defer, or place and trim to the data that fits before the frame end
            limit = data
            if used + count > params.records:
                deferred = True
            elif start + length > frame_units:
                limit = burst.fit(frame_units - start - gap) if frame_units - start >= gap else 0
                deferred = limit <= burst.first
            else:
                deferred = False
            if deferred:
                port.count("DEFERRED_BURSTS")
                if burst.fec and used + count <= params.records and start < frame_units:
                    self.events["fec_late_deferral"] += 1
                continue
            trimmed = limit < data
            if trimmed and burst.fec:
                self.events["fec_trim"] += 1
                self.events[f"fec_trim_shift_{burst.shift}"] += 1
                self.events["fec_trim_ploam"] += burst.ploam
                self.events["fec_trim_quiet"] += int(request.quiet_end > request.quiet_start
                                                     or request.spill > 0)
            end = start + gap + burst.length(limit)
            work.bursts[onu] = {"start": start, "gap": gap, "limit": limit, "placed": 0,
                                "end": end, "slot": used, "first": True,
                                "profile": burst.profile, "ploam": burst.ploam, "onu": burst}
            used += count

            # Defer every later burst after a trimmed one, so its unused slots stay last
            cursor = frame_units if trimmed else end
        work.slots = used

    def _placement_pass(self, port, request, work):
        params = self.params
        slots = [None] * work.slots
        for index in work.order:
            claim = work.claims.get(index)
            if claim is None:
                continue
            sla = port.active[index]
            state = port.state[index]
            forecast = work.forecast.get(index)
            placed_surplus = 0
            probe = work.lowpower.get(index)
            if claim.records:
                placed, returned = self._place(port, work, claim, sla, state, slots,
                                               forecast is None, probe is None)
                if probe is not None and placed > 0:
                    work.probes_placed += 1
                state.cycle_granted = min(state.cycle_granted + placed, CYCLE_UNITS_MAX)
                state.remaining = max(state.remaining - placed, 0)
                placed_surplus = claim.given[NA] + claim.given[BE] - returned

            # Deficits after the returns, and demand left unserved
            state.deficit_na, state.deficit_be = claim.deficit
            hungry = claim.hungry[NA] or claim.hungry[BE]
            state.unserved = work.need[index] if hungry and claim.records == 0 else 0

            # Unplaced forecast need back to the backlog, up to hi
            if forecast is not None:
                state.unserved = 0
                wanted = state.backlog + forecast["lack"] - forecast["assured"] - placed_surplus
                state.backlog = min(wanted, forecast["high"])
                work.fc_dropped += wanted - state.backlog
                forecast["placed_surplus"] = placed_surplus

        # Drop the unused slots of a trimmed burst, the last ones of the list
        return [record for record in slots if record is not None]

    def _place(self, port, work, claim, sla, state, slots, returns=True, carries=True):
        """Place one T-CONT's grant in its burst; return the placed units and the shortfall
        taken out of the surplus, which goes back to the deficits when `returns` is set. The rest
        of the shortfall goes to the carry when `carries` is set; a probe's is lost."""
        params = self.params
        burst = work.bursts.get(claim.onu)
        grant = claim.grant

        # Placed grant
        placed = 0
        if burst is not None:
            first_data = burst["onu"].first if burst["first"] else 0
            placed = max(min(grant, burst["limit"] - burst["placed"] - first_data), 0)
            if burst["first"] and placed == 0:
                raise ModelError(f"port {port.number} ONU {claim.onu} placed with no room for its first T-CONT")

        # Shortfall back to the surplus deficits first, then to the carry
        shortfall = grant - placed
        returned = min(shortfall, claim.given[NA] + claim.given[BE])
        returned_be = min(returned, claim.given[BE])
        if returns:
            claim.deficit[BE] = saturate(claim.deficit[BE] + returned_be * DEFICIT_ONE)
            claim.deficit[NA] = saturate(claim.deficit[NA] + (returned - returned_be) * DEFICIT_ONE)
        if carries:
            state.carry = self._carry(work, state.carry + shortfall - returned)
        state.last_grant = placed
        if placed == 0:
            return 0, returned

        # Records at the ONU's next slots, after the parity of every codeword completed before
        pieces = records_needed(placed, params.split)
        onu_burst = burst["onu"]
        for piece in range(pieces):
            size = params.split if piece < pieces - 1 else placed - (pieces - 1) * params.split
            ploam_flag = 0
            if burst["first"]:
                burst["first"] = False
                if burst["ploam"]:
                    size += onu_burst.ploamu
                    ploam_flag = 1
            dbru = 1 if (sla.reporting and piece == 0) else 0
            start = burst["start"] + burst["gap"] + onu_burst.record_offset(burst["placed"])
            slots[burst["slot"]] = Record(sla.alloc_id, start, size, dbru, ploam_flag,
                                          burst["profile"])
            burst["slot"] += 1
            burst["placed"] += size
        return placed, returned

    # Helpers for tests
    def clone(self):
        return copy.deepcopy(self)

    def state_of(self, port, index):
        return self.ports[port].state[index]

    def expected_list(self, port, frame):
        entry = self.ports[port].lists.get(frame)
        return None if entry is None else entry[0]


TABLE_DATA_WORDS = {address: word for word, address in
                    enumerate((0x030, 0x034, 0x038, 0x03C, 0x050, 0x054, 0x058, 0x05C))}


def _strobe_mask(strobe):
    mask = 0
    for byte in range(4):
        if strobe >> byte & 1:
            mask |= 0xFF << (8 * byte)
    return mask


def _merge(old, data, mask):
    return (old & ~mask) | (data & mask)
