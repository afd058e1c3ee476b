"""Low-power populations, reports in DBRu allocations and the probe and utilization checks."""

from cqmodel import regs

MODES = {regs.MODE_AWAKE: "awake", regs.MODE_DOZE: "doze", regs.MODE_SLEEP: "sleep"}
OCCUPANCY_MAX = (1 << 24) - 1


class DbruOnus:
    """The ONUs answer every record with the DBRu flag with a report of the T-CONT's queue,
    sent `offset` clock cycles after the sync that streamed the list, when the list has ended
    by then, so that no report meets a pass of its port."""

    def __init__(self, test, port, offset):
        self.test = test
        self.port = port
        self.offset = offset
        self.sent = 0

    def on_list(self, port, frame_list, start_cycle, end_cycle):
        if port != self.port or frame_list.missed:
            return
        test = self.test
        sync = test.env.sync.last(port)
        when = sync + self.offset
        if end_cycle + 8 > when:
            return
        population = test.env.deframer.population(port)
        reports = []
        for record in frame_list.records:
            traffic = population.tconts.get(record.alloc_id)
            if record.dbru and traffic is not None:
                reports.append((record.alloc_id, min(traffic.queue, OCCUPANCY_MAX), 0))
        test.env.reports.send_many(port, reports, when)
        self.sent += len(reports)


class PowerWatch:
    """Checks every list of a port against the low-power view of its computation: each due probe
    is granted, and the awake ONUs get the capacity that gaps, probes and quiet windows leave.

    The share of a list is the awake ONUs' granted units over ``FRAME - Q - (gaps of the bursts
    in the list) - (units of the probe bursts)``, ``Q`` being the quiet length.
    """

    def __init__(self, test, port, specs):
        self.test = test
        self.port = port
        self.params = test.params
        self.probe_onus = {}
        for spec in specs:
            if spec.entry.probe:
                self.probe_onus.setdefault(spec.onu % self.params.onus, set()).add(spec.alloc_id)
        self.shares = []
        self.probes_due = 0
        self.probes_seen = 0
        self.lowpower_lists = 0
        self.problems = []

    def on_list(self, port, frame_list, start_cycle, end_cycle):
        if port != self.port or frame_list.missed:
            return
        context = self.test.scoreboard.contexts.get(port)
        if context is None or context.frame != frame_list.frame:
            return
        population = self.test.env.deframer.population(port)
        onus = self.params.onus
        lowpower = context.lowpower
        frame = frame_list.frame
        sleeping = set() if lowpower is None else lowpower["doze"] | lowpower["sleep"]
        if lowpower:
            self.lowpower_lists += 1

        # Every due probe of the computation is in the list
        granted = {record.alloc_id for record in frame_list.records}
        if lowpower:
            active = lowpower["probes"]
            for onu in sleeping:
                exponent = lowpower["doze_log2"] if onu in lowpower["doze"] else lowpower["sleep_log2"]
                if (frame + onu) % (1 << exponent):
                    continue
                for alloc_id in self.probe_onus.get(onu, set()) & active:
                    self.probes_due += 1
                    if alloc_id in granted:
                        self.probes_seen += 1
                    else:
                        self.problems.append(f"port {port} list {frame}: due probe of alloc-ID "
                                             f"{alloc_id} (ONU {onu}) not granted")

        # Capacity left by gaps, probes and quiet windows, and what the awake ONUs got
        gaps = context.cfg["gaps"]
        room = self.params.frame - context.quiet_length
        awake = 0
        seen = set()
        for record in frame_list.records:
            onu = population.onu_of(record.alloc_id) % onus
            if onu not in seen:
                room -= gaps[record.profile]
                seen.add(onu)
            if onu in sleeping:
                room -= record.size
            else:
                awake += record.size
        self.shares.append((frame, awake, room, awake / room if room > 0 else 1.0))

    def utilization(self, after, target):
        """Lowest share of the lists after frame `after`, and the lists below `target`."""
        steady = [share for share in self.shares if share[0] > after]
        low = [(frame, f"{100 * share:.1f}%") for frame, _, _, share in steady if share < target]
        lowest = min((share for *_, share in steady), default=None)
        return steady, lowest, low


async def seen_flags(test, port, onus):
    """Read WAKES and the mode and wake flag of `onus` as the design has them, without comparing
    them with the model, so that a test can say which ONU woke before it compares."""
    wakes = await test.regs.read_wakes(port, check=False)
    flags = {}
    for onu in onus:
        await test.regs.write(regs.TBL_CMD, regs.table_command(regs.TABLE_ONU, regs.OP_READ, port,
                                                                onu))
        while (await test.regs.read(regs.TBL_STATUS, check=False)) & 1:
            pass
        word = await test.regs.read(regs.TBL_DATA[0], check=False)
        flags[onu] = (word >> 8 & 3, word >> 12 & 1)
    expected = {onu: test.model.onu_mode(port, onu) for onu in onus}
    test.logger.info(f"port {port}: WAKES {wakes} (model "
                     f"{test.model.ports[port].power.counters['WAKES']}), (mode, wake flag) per "
                     f"ONU {flags}, model {expected}")
    return wakes, flags


async def write_mode(test, port, onu, mode):
    """Write an ONU's mode and check the result against the model."""
    result, cycle = await test.regs.onu_mode_write(port, onu, mode)
    test.scoreboard.check(result == test.model.tbl_result, f"mode write answered {result}")
    test.logger.info(f"port {port} ONU {onu} {MODES.get(mode, mode)} from cycle {cycle}, "
                     f"frame counter {test.model.ports[port].frame_counter}")
    return cycle
