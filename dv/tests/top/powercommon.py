"""Shared scenarios of the low-power top-level tests."""

from cqenv.power import POWER, WAKE, power_register, probe_frame
from cqmodel import SlaEntry

PROBE_FIELD = "probe"


def set_probe(spec, probe=1):
    """Set the probe bit of a T-CONT's SLA entry."""
    fields = [name for name, _, _ in SlaEntry.LAYOUT]
    if PROBE_FIELD not in fields:
        raise AssertionError("the model's SLA entry has no probe bit (bit 106)")
    spec.entry.probe = probe
    return spec


async def power_port(test, port, specs, probe_size, doze_log2, sleep_log2, wake_threshold,
                     cycle_log2=0, ploam=(), reserve=32, capacity=None, gains=None,
                     onu_profiles=None, profiles=None, gaps=(0, 0, 0, 0)):
    """Configure a port with its POWER and WAKE registers, provision and commit it, enable it."""
    await test.configure_port(port, cycle_log2=cycle_log2, reserve=reserve, capacity=capacity,
                              gains=gains, profiles=profiles, gaps=gaps)
    await write_power(test, port, probe_size, doze_log2, sleep_log2, wake_threshold)
    await test.provision(port, specs, onu_profiles=onu_profiles, ploam=ploam)
    await test.regs.commit(1 << port)
    await test.enable(port, cycle_log2)


async def write_power(test, port, probe_size, doze_log2, sleep_log2, wake_threshold):
    await test.regs.write_port(port, POWER, power_register(probe_size, doze_log2, sleep_log2))
    await test.regs.write_port(port, WAKE, wake_threshold)
    await test.regs.read_port(port, POWER)
    await test.regs.read_port(port, WAKE)


class ListWatch:
    """Records of every streamed list of the watched ports, by port and frame."""

    def __init__(self, test, ports):
        self.test = test
        self.ports = set(ports)
        self.lists = {port: {} for port in ports}
        self.hooks = []
        test.scoreboard.list_hooks.append(self._on_list)

    def _on_list(self, port, frame_list, start_cycle=0, end_cycle=0):
        if port not in self.ports:
            return
        self.lists[port][frame_list.frame] = (frame_list.missed, list(frame_list.records))
        for hook in self.hooks:
            hook(port, frame_list)

    def records(self, port, frame, alloc_ids=None):
        """Records of a list, only those of `alloc_ids` where given; None for a list not seen."""
        seen = self.lists[port].get(frame)
        if seen is None:
            return None
        return [record for record in seen[1] if alloc_ids is None or record.alloc_id in alloc_ids]


def placed(test, port, record):
    """A record's grant without the PLOAMu of its ONU's profile."""
    profiles = test.scoreboard.profiles
    return record.size - (profiles.ploamu(port, record.profile) if record.ploam else 0)


class SleepWatch:
    """Checks the lists of sleeping ONUs: a probe of Pz units in each of its probe frames while
    the ONU is in low power, nothing else, and a probe in each of its aware periods.

    An ONU is in low power from the first list of its sleep to the list before the first one
    that grants it anything but its probe, or the first list of a later mode write.
    """

    def __init__(self, test, watch, software, probe_size):
        self.test = test
        self.software = software
        self.probe_size = probe_size
        self.due = 0
        self.granted = 0
        self.periods = 0
        self.spans = {}
        watch.hooks.append(self._on_list)

    def _on_list(self, port, frame_list):
        frame = frame_list.frame
        for (onu_port, onu), model in self.software.onus.items():
            if onu_port != port or model.kind != "sleep":
                continue
            mode, log2 = model.mode_at(frame)
            span = self.spans.get((port, onu))
            first = model.modes[-1][0]
            if mode != 2 or (span is not None and span["first"] == first and span["end"] is not None):
                continue
            if span is None or span["first"] != first:
                span = {"first": first, "end": None, "probes": [], "log2": log2}
                self.spans[(port, onu)] = span
            records = [record for record in frame_list.records
                       if self.test.env.deframer.population(port).onu_of(record.alloc_id) == onu]
            others = [record for record in records if record.alloc_id not in model.probes]
            if others:
                span["end"] = frame
                self._close(port, onu, model, span)
                continue
            due = probe_frame(frame, onu, log2)
            sizes = sorted((record.alloc_id, placed(self.test, port, record), record.ploam)
                           for record in records)
            expected = sorted((alloc_id, self.probe_size, 1) for alloc_id in model.probes) if due else []
            self.due += len(expected)
            self.granted += len(sizes) if due else 0
            self.test.scoreboard.check(
                sizes == expected,
                f"port {port} list {frame}: sleeping ONU {onu} granted {sizes}, expected {expected}")
            if sizes:
                span["probes"].append(frame)
            span["last"] = frame

    def _close(self, port, onu, model, span):
        last = span.get("last")
        if last is None:
            return
        for begin, end in model.aware_periods(span["first"], last):
            self.periods += 1
            probes = [frame for frame in span["probes"] if begin <= frame <= end]
            self.test.scoreboard.check(probes, f"port {port} ONU {onu}: no probe in its aware period "
                                               f"{begin}..{end}")
            self.test.scoreboard.check(
                any(begin <= frame <= end for frame in model.answered),
                f"port {port} ONU {onu}: answered no probe in its aware period {begin}..{end}")

    def finish(self):
        """Close the spans still open and return (probes due, probes granted, aware periods)."""
        for (port, onu), span in self.spans.items():
            if span["end"] is None:
                span["end"] = span.get("last")
                self._close(port, onu, self.software.onus[(port, onu)], span)
        return self.due, self.granted, self.periods
