"""DBRu report stream driver."""

from collections import deque

from pyuvm import uvm_component

from .agents import _pack

OCCUPANCY_W = 24
FIELDS = ("valid", "alloc_id", "occupancy", "crc_error")

# Closest spacing of two reports of one port, in clock cycles
REPORT_SPACING = 3


class ReportAgent(uvm_component):
    """Drives every port's report stream from a schedule of timed reports."""

    def build_phase(self):
        self.schedule = {}
        self.next_free = {}
        self.sent = {}
        self.last_valid = False
        self.spacing = 3
        self.listeners = []

    def attach(self, dut, ticker, params, scoreboard, spacing):
        self.dut = dut
        self.ticker = ticker
        self.params = params
        self.scoreboard = scoreboard
        self.spacing = spacing
        for port in range(params.num_ports):
            self.schedule[port] = deque()
            self.next_free[port] = 0
            self.sent[port] = 0
        self.handles = {name: getattr(dut, "i_dbru_" + name) for name in FIELDS}
        self.widths = {"valid": 1, "alloc_id": params.id_w, "occupancy": OCCUPANCY_W, "crc_error": 1}
        self.driven = dict.fromkeys(FIELDS)
        ticker.schedule(self._due, drivers=[self._drive])

    def send(self, port, alloc_id, occupancy, cycle, crc_error=0, tag=None):
        """Queue one report for `cycle` or the first free slot after it."""
        self.schedule[port].append(dict(alloc_id=alloc_id, occupancy=occupancy, crc_error=crc_error,
                                        cycle=cycle, tag=tag))
        self.ticker.kick()

    def send_many(self, port, reports, first_cycle, spacing=None):
        """Queue [(alloc_id, occupancy, crc_error)] back to back at `spacing` clock cycles."""
        spacing = spacing or self.spacing
        for number, (alloc_id, occupancy, crc_error) in enumerate(reports):
            self.send(port, alloc_id, occupancy, first_cycle + spacing * number, crc_error)

    def idle(self, port=None):
        ports = [port] if port is not None else list(self.schedule)
        return all(not self.schedule[number] for number in ports)

    def _due(self, cycle):
        if self.last_valid:
            return cycle
        cycles = [max(queue[0]["cycle"], self.next_free[port])
                  for port, queue in self.schedule.items() if queue]
        return min(cycles) if cycles else None

    def clear(self):
        for queue in self.schedule.values():
            queue.clear()

    def _drive(self, cycle):
        active = []
        for port, queue in self.schedule.items():
            if queue and queue[0]["cycle"] <= cycle and self.next_free[port] <= cycle:
                report = queue.popleft()
                report["cycle"] = cycle
                active.append((port, report))
                self.next_free[port] = cycle + self.spacing
        if not active and not self.last_valid:
            return
        ports = self.params.num_ports
        fields = {name: [0] * ports for name in FIELDS}
        for port, report in active:
            fields["valid"][port] = 1
            fields["alloc_id"][port] = report["alloc_id"]
            fields["occupancy"][port] = report["occupancy"]
            fields["crc_error"][port] = report["crc_error"]
            self.sent[port] += 1
            self.scoreboard.report(port, cycle, report)
            for listener in self.listeners:
                listener(port, cycle, report)
        # Skip a write that would not change the input
        for name, values in fields.items():
            value = _pack(values, self.widths[name])
            if value != self.driven[name]:
                self.handles[name].value = value
                self.driven[name] = value
        self.last_valid = bool(active)
