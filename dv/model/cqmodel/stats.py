"""Statistics table and per-port utilization."""

MASK32 = 0xFFFFFFFF

# Table 6 entry: field, low bit, width
STATS_LAYOUT = (
    ("granted", 0, 48),
    ("used", 64, 48),
    ("idle", 128, 48),
)
TABLE_STATS = 6
UTILIZATION_BASE = 0xC00
UTILIZATION_STRIDE = 0x40
UTILIZATION_OFFSETS = {0x00: "used", 0x04: "idle"}


class StatsPort:
    def __init__(self, tconts):
        self.counters = [dict(granted=0, used=0, idle=0) for _ in range(tconts)]
        self.utilization = dict(used=0, idle=0)
        self.sums = None


def pack_stats(counters):
    value = 0
    for name, low, width in STATS_LAYOUT:
        value |= (counters[name] & ((1 << width) - 1)) << low
    return value


class StatsModel:
    """Statistics part of the reference model, mixed into CqModel."""

    def stats_port(self, port):
        stats = getattr(port, "stats", None)
        if stats is None:
            stats = StatsPort(self.params.tconts)
            port.stats = stats
        return stats

    def _stats_cycle(self, port, index, closed_bank):
        """Add one T-CONT's DBA cycle to its counters, active or not. The estimate pass of a
        request that opens a DBA cycle calls this with the state and the closed entry as it reads
        them, before it changes either."""
        stats = self.stats_port(port)
        counters = stats.counters[index]
        width = {name: width for name, _, width in STATS_LAYOUT}
        state = port.state[index]
        granted = state.cycle_granted if state is not None and state.valid else 0
        used = closed_bank.data[index]
        idle = closed_bank.idle[index]
        for name, amount in (("granted", granted), ("used", used), ("idle", idle)):
            counters[name] = (counters[name] + amount) & ((1 << width[name]) - 1)
        if stats.sums is None:
            stats.sums = dict(used=0, idle=0)
        stats.sums["used"] += used
        stats.sums["idle"] += idle

    def _stats_finish(self, port, request):
        """Publish the port's sums at the end of a computation that opened a DBA cycle."""
        stats = self.stats_port(port)
        if request.opens_cycle:
            sums = stats.sums or dict(used=0, idle=0)
            stats.utilization = {name: value & MASK32 for name, value in sums.items()}
        stats.sums = None

    def _stats_command(self, port, index, operation):
        """Table 6: operation 0 reads, operation 1 reads and clears."""
        stats = self.stats_port(port)
        value = pack_stats(stats.counters[index])
        words = len(self.tbl_data)
        self.tbl_data = [(value >> (32 * word)) & MASK32 for word in range(words)]
        self.tbl_data_mask = [MASK32] * words
        if operation == 1:
            stats.counters[index] = dict(granted=0, used=0, idle=0)
        return 0

    def utilization_read(self, address):
        port_number, offset = divmod(address - UTILIZATION_BASE, UTILIZATION_STRIDE)
        if port_number >= self.params.num_ports or offset not in UTILIZATION_OFFSETS:
            return 2, 0, MASK32
        stats = self.stats_port(self.ports[port_number])
        return 0, stats.utilization[UTILIZATION_OFFSETS[offset]], MASK32

    def utilization_write(self, address):
        port_number, offset = divmod(address - UTILIZATION_BASE, UTILIZATION_STRIDE)
        if port_number >= self.params.num_ports or offset not in UTILIZATION_OFFSETS:
            return 2
        return 0
