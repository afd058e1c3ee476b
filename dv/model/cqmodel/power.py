"""ONU modes, wake flags, probes and the low-power counters."""

MODE_AWAKE = 0
MODE_DOZE = 1
MODE_SLEEP = 2
MODE_REFUSED = 3

POWER_RESET = 0x0033_0008
POWER_MASK = 0x0077_FFFF
WAKE_MASK = 0xFFFF
IRQ_ONU_WAKE = 1 << 9
MASK32 = 0xFFFFFFFF

# Utilization block offsets of the low-power counters
PROBES = 0x24
WAKES = 0x28
POWER_COUNTERS = {PROBES: "PROBES", WAKES: "WAKES"}

# Clock cycles from the TBL_CMD handshake to the end of a command, at most
COMMAND_CYCLES = 128

# Choices of a mode write that meets a computation of its port (see CqModel.mode_order)
START_CHOICES = ("old", "new")
WAKE_CHOICES = ("before", "same", "after")


def power_fields(value):
    """(Pz, kd, ks) of a POWER value."""
    return value & 0xFFFF, (value >> 16) & 7, (value >> 20) & 7


def power_value(merged):
    """The value a POWER write leaves: unused bits clear, a probe size of 0 stored as 1."""
    value = merged & POWER_MASK
    if value & 0xFFFF == 0:
        value |= 1
    return value


class PowerPort:
    """Low-power side of one port: the ONU modes and wake flags, the mode writes that a
    computation may meet, the wakes that a mode write may meet, and the two counters."""

    def __init__(self, onus):
        self.power = POWER_RESET
        self.wake_threshold = 0
        self.mode = [MODE_AWAKE] * onus
        self.wake = [0] * onus
        self.changes = []
        self.wakes = []
        self.counters = {"PROBES": 0, "WAKES": 0}
        self.pending_probes = {}

    def count(self, name, amount=1):
        self.counters[name] = (self.counters[name] + amount) & MASK32


class PowerView:
    """What one computation took of its port's ONUs when it started."""

    def __init__(self, lowpower, doze, probe_frames, ploam):
        self.lowpower = lowpower
        self.doze = doze
        self.probe_frames = probe_frames
        self.ploam = ploam


class PowerModel:
    """Low-power part of the reference model, mixed into CqModel.

    A mode write takes effect in one clock cycle between the one after its TBL_CMD handshake
    and the end of the command. A computation whose start may fall in that window raises
    ModelAmbiguity unless ``mode_order`` named the outcome for the write, and so does a wake of
    the same ONU that may fall in it.
    """

    def _power_reset(self):
        self.mode_order = None

    def power_port(self, port):
        power = getattr(port, "power", None)
        if power is None:
            power = PowerPort(self.params.onus)
            port.power = power
        return power

    def onu_mode(self, port_number, onu):
        """(mode, wake flag) of an ONU as the model holds them now."""
        power = self.power_port(self.ports[port_number])
        return power.mode[onu], power.wake[onu]

    # Table 4 operation 2
    def _mode_write(self, port, onu, value, cycle):
        """Write an ONU's mode and clear its wake flag; return the result code."""
        mode = (value >> 8) & 3
        order = self.mode_order or {}
        self.mode_order = None
        if mode == MODE_REFUSED:
            return "bad"
        power = self.power_port(port)
        low, high = cycle + 1, cycle + COMMAND_CYCLES
        before = (power.mode[onu], power.wake[onu])
        power.mode[onu] = mode
        power.wake[onu] = 0

        # A wake of the ONU that the model already applied may come after the write
        for wake in power.wakes:
            if wake["onu"] != onu or wake["high"] < low or wake["low"] > high:
                continue
            choice = order.get("wake")
            if choice not in WAKE_CHOICES:
                raise self._ambiguity(f"port {port.number} ONU {onu} mode write at {cycle} meets "
                                      f"its wake in [{wake['low']}, {wake['high']}]")
            if choice == "before":
                power.wake[onu] = 1
            elif choice == "same" and wake["counted"]:
                power.count("WAKES", -1)
                wake["counted"] = False
                if wake["irq_was_clear"]:
                    self.irq_status &= ~IRQ_ONU_WAKE
        power.changes.append(dict(onu=onu, low=low, high=high, before=before,
                                  start=order.get("start"), wake=order.get("wake")))
        horizon = self.now - 4 * self.latency_max - COMMAND_CYCLES
        power.changes = [change for change in power.changes if change["high"] >= horizon]
        power.wakes = [wake for wake in power.wakes if wake["high"] >= horizon]
        return "done"

    def forget_mode_writes(self, port_number, cycle):
        """Drop the mode writes and wakes of a port that ended before `cycle`, once no request
        of the port waits, so that branches that differ only in the order of a write that met
        nothing are the same model again."""
        if any(request.port == port_number for engine in self.engines for request in engine.queue):
            return
        power = self.power_port(self.ports[port_number])
        power.changes = [change for change in power.changes if change["high"] >= cycle]
        power.wakes = [wake for wake in power.wakes if wake["high"] >= cycle]

    def _mode_read_value(self, port, onu, cycle):
        """Bits 9:8 and 12 of a table 4 read, and the mask of the bits the model knows."""
        power = self.power_port(port)
        value = power.mode[onu] << 8 | power.wake[onu] << 12
        mask = MASK32
        if any(wake["onu"] == onu and wake["low"] <= cycle <= wake["high"] for wake in power.wakes):
            mask &= ~(1 << 12)
        return value, mask

    # Computation
    def _power_view(self, port, request, start_low, start_high):
        """Modes, wake flags and effective PLOAM requests that the computation takes at its start."""
        params = self.params
        power = self.power_port(port)
        modes = list(power.mode)
        wakes = list(power.wake)
        for change in reversed(power.changes):
            if change["high"] < start_low or change["low"] > start_high:
                continue
            if change["start"] not in START_CHOICES:
                raise self._ambiguity(
                    f"port {port.number} ONU {change['onu']} mode write in [{change['low']}, "
                    f"{change['high']}] meets the start of the computation of frame "
                    f"{request.frame} in [{start_low}, {start_high}] with no order for it")
            if change["start"] == "old":
                modes[change["onu"]], wakes[change["onu"]] = change["before"]
        cfg = request.cfg
        lowpower = set()
        doze = set()
        probe_frames = set()
        for onu in range(params.onus):
            if modes[onu] not in (MODE_DOZE, MODE_SLEEP) or wakes[onu]:
                continue
            lowpower.add(onu)
            exponent = cfg["sleep_log2"]
            if modes[onu] == MODE_DOZE:
                doze.add(onu)
                exponent = cfg["doze_log2"]
            if (request.frame + onu) % (1 << exponent) == 0:
                probe_frames.add(onu)
        ploam = [int(port.onu_ploam[onu] or onu in probe_frames) for onu in range(params.onus)]
        return PowerView(lowpower, doze, probe_frames, ploam)

    def _wake(self, port, work, onu):
        """The pass of `work` wakes `onu`: set its flag, count a flag that goes from clear to set."""
        power = self.power_port(port)
        if onu in work.woken:
            return
        work.woken.add(onu)
        low, high = work.window
        wake = dict(onu=onu, low=low, high=high, counted=False, irq_was_clear=False)

        # A mode write of the ONU that the model applied first may come after the wake
        later = [change for change in power.changes
                 if change["onu"] == onu and change["low"] <= high and change["high"] >= low]
        choice = "before"
        if later:
            choice = later[-1]["wake"]
            if choice not in WAKE_CHOICES:
                raise self._ambiguity(f"port {port.number} ONU {onu} wake in [{low}, {high}] meets "
                                      f"its mode write in [{later[-1]['low']}, {later[-1]['high']}]")
        if choice == "before" and not power.wake[onu]:
            power.wake[onu] = 1
            wake["counted"] = True
        elif choice == "after":
            wake["counted"] = True
        if wake["counted"]:
            power.count("WAKES")
            wake["irq_was_clear"] = not self.irq_status & IRQ_ONU_WAKE
            self.irq_status |= IRQ_ONU_WAKE
        work.wakes.append(onu)
        power.wakes.append(wake)

    def _probes_finish(self, port, request, work, finish_low, finish_high):
        power = self.power_port(port)
        power.pending_probes[request.frame] = (work.probes_placed, finish_low, finish_high)

    def _probes_sync(self, port, frame, cycle):
        """The sync of list `frame`: count its placed probes if the list finished in time."""
        power = self.power_port(port)
        pending = power.pending_probes.pop(frame, None)
        if pending is None:
            return
        count, finish_low, finish_high = pending
        if finish_high <= cycle:
            power.count("PROBES", count)
        elif finish_low <= cycle and count:
            raise self._ambiguity(f"port {port.number} list {frame} with {count} probes finishes in "
                                  f"[{finish_low}, {finish_high}] around its sync at {cycle}")

    def _power_counter_read(self, port, offset, cycle):
        power = self.power_port(port)
        name = POWER_COUNTERS[offset]
        if name == "PROBES":
            value = power.counters["PROBES"]
            for count, finish_low, finish_high in power.pending_probes.values():
                if finish_high <= cycle:
                    value += count
                elif finish_low <= cycle and count:
                    return 0, 0, 0
            return 0, value & MASK32, MASK32
        if any(wake["counted"] and wake["low"] <= cycle <= wake["high"] for wake in power.wakes):
            return 0, 0, 0
        return 0, power.counters["WAKES"], MASK32

    def _wake_irq_in_flight(self, cycle):
        return any(wake["low"] <= cycle <= wake["high"]
                   for port in self.ports for wake in self.power_port(port).wakes)

    def _ambiguity(self, message):
        from .model import ModelAmbiguity
        return ModelAmbiguity(message)
