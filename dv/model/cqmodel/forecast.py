"""Forecast intake, calendar, bindings and forecast need."""

from collections import namedtuple

from .fec import GPON, HIGH_SPEED, forecast_blocks

FRAME_MODULO = 1 << 16
COLUMNS = 32
UNITS_MAX = 0xFFFF
LATE_LIMIT = -4
HORIZON = 31
BYTES_MAX = (1 << 24) - 1

# Clock cycles from a record leaving the queue to its last calendar write, at most
WRITE_BOUND = 64

# Utilization block offsets of the forecast counters
FC_COUNTERS = {
    0x08: "FC_RECORDS",
    0x0C: "FC_LATE_SHARES",
    0x10: "FC_REFUSED_OLD",
    0x14: "FC_REFUSED_HORIZON",
    0x18: "FC_REFUSED_UNBOUND",
    0x1C: "FC_REFUSED_DISABLED",
    0x20: "FC_DROPPED_UNITS",
}
FC_COUNTER_NAMES = tuple(FC_COUNTERS.values())
REFUSALS = ("FC_REFUSED_OLD", "FC_REFUSED_HORIZON", "FC_REFUSED_UNBOUND", "FC_REFUSED_DISABLED")

IRQ_FORECAST_LATE = 1 << 7
IRQ_FORECAST_DROP = 1 << 8

FcConfig = namedtuple("FcConfig", "enable slot_log2 epoch overhead")
RESET_CONFIG = FcConfig(0, 0, 0, 0)


def distance(frame, counter):
    """Signed 16-bit distance of `frame` from the frame counter, -32768 .. 32767."""
    difference = (frame - counter) % FRAME_MODULO
    return difference - FRAME_MODULO if difference >= FRAME_MODULO // 2 else difference


def forecast_units(variant, nbytes):
    """Bytes as calendar units: 4-byte words rounded up for XGS-PON, bytes for GPON and 16-byte
    blocks rounded up for 25G/50G."""
    if variant == GPON:
        return nbytes
    if variant == HIGH_SPEED:
        return forecast_blocks(nbytes)
    return -(-nbytes // 4)


def slot_shares(variant, slot_log2, epoch, overhead, slot, nbytes):
    """The (frame, units) shares of one record, in frame order."""
    units = forecast_units(variant, nbytes)
    length = 1 << slot_log2
    first = (epoch + slot * length) % FRAME_MODULO
    even = units >> slot_log2
    rest = units & (length - 1)
    return [((first + step) % FRAME_MODULO, even + (rest if step == 0 else 0) + overhead)
            for step in range(length)]


class Calendar:
    """One port's calendar: per channel and column a frame tag and saturating units."""

    def __init__(self, channels):
        self.channels = channels
        self.entries = {}

    def add(self, channel, frame, share):
        key = (channel, frame % COLUMNS)
        entry = self.entries.get(key)
        if entry is not None and entry[0] == frame:
            self.entries[key] = (frame, min(entry[1] + share, UNITS_MAX))
        else:
            self.entries[key] = (frame, min(share, UNITS_MAX))

    def read(self, channel, frame):
        """Units of a valid entry that holds `frame`, else None."""
        entry = self.entries.get((channel, frame % COLUMNS))
        if entry is None or entry[0] != frame:
            return None
        return entry[1]

    def entry(self, channel, column):
        """(valid, frame, units) as the RAM holds it; an invalid entry reads (0, None, None)."""
        entry = self.entries.get((channel, column))
        return (0, None, None) if entry is None else (1, entry[0], entry[1])

    def clear_column(self, column):
        for channel in range(self.channels):
            self.entries.pop((channel, column), None)

    def clear_channel(self, channel):
        for column in range(COLUMNS):
            self.entries.pop((channel, column), None)

    def clear(self):
        self.entries = {}


Outcome = namedtuple("Outcome", "counter writes late")


def check_record(variant, channels, cfg, bound, check_counter, write_counters, channel, slot,
                 nbytes):
    """Check a record and place its shares.

    `bound` tells whether the binding table holds the channel at the check, `check_counter` is the
    frame counter at the check and `write_counters` the counter at each share's write, in frame
    order. Returns the counter that the record adds to, the (frame, units) writes and the number of
    late shares.
    """
    if not cfg.enable:
        return Outcome("FC_REFUSED_DISABLED", (), 0)
    if channel >= channels or not bound:
        return Outcome("FC_REFUSED_UNBOUND", (), 0)
    shares = slot_shares(variant, cfg.slot_log2, cfg.epoch, cfg.overhead, slot, nbytes)
    if distance(shares[0][0], check_counter) < LATE_LIMIT:
        return Outcome("FC_REFUSED_OLD", (), 0)
    if distance(shares[-1][0], check_counter) > HORIZON:
        return Outcome("FC_REFUSED_HORIZON", (), 0)
    writes = []
    late = 0
    for (frame, units), counter in zip(shares, write_counters):
        if 1 <= distance(frame, counter) <= HORIZON:
            writes.append((frame, units))
        else:
            writes.append(((counter + 1) % FRAME_MODULO, units))
            late += 1
    return Outcome("FC_RECORDS", tuple(writes), late)


def learned_bindings(bank):
    """The channel and T-CONT pairs that an estimate pass over SLA bank `bank` reads."""
    table = {}
    for index, entry in enumerate(bank):
        if entry is not None and entry.active and entry.channel_valid:
            table[entry.channel] = index
    return table


def ended_channels(old, new):
    """Channels whose binding ended or passed to another T-CONT."""
    return {channel for channel, index in old.items() if new.get(channel) != index}


class PendingRecord:
    __slots__ = ("port", "channel", "slot", "nbytes", "taken", "done", "choice")

    def __init__(self, port, channel, slot, nbytes, taken, done, choice):
        self.port = port
        self.channel = channel
        self.slot = slot
        self.nbytes = nbytes
        self.taken = taken
        self.done = done
        self.choice = choice

    def __repr__(self):
        return (f"record(port {self.port} channel {self.channel} slot {self.slot} bytes "
                f"{self.nbytes} taken {self.taken} written by {self.done})")


class ForecastPort:
    """Forecast side of one port."""

    def __init__(self, channels):
        self.calendar = Calendar(channels)
        self.bindings = {}
        self.changes = []
        self.forecast = 0
        self.slot_epoch = 0
        self.config_log = [(-1, RESET_CONFIG)]
        self.counters = {name: 0 for name in FC_COUNTER_NAMES}
        self.late = False
        self.last_pass = None
        self.recent = []

    def count(self, name, amount=1):
        self.counters[name] = (self.counters[name] + amount) & 0xFFFFFFFF

    def config_at(self, cycle):
        """Configuration in force for a check after clock cycle `cycle`."""
        value = self.config_log[0][1]
        for when, config in self.config_log:
            if when <= cycle:
                value = config
        return value

    def config_options(self, low, high):
        """Configurations a check in (low, high] can see: the one in force at `low`, then every
        one written in the window."""
        options = [self.config_at(low)]
        options += [config for when, config in self.config_log if low < when <= high]
        return options


class ForecastModel:
    """Forecast part of the reference model, mixed into CqModel.

    A record is applied when nothing can change its outcome any more: once its write bound has
    passed, or at a sync or a forecast register write of its port that comes before that. The
    binding changes of estimate passes are kept with the window in which the pass may end.
    """

    def _fc_reset(self):
        self.fc_pending = []
        self.fc_done = -1
        self.fc_irq_unknown = 0

    def fc_channels(self):
        return self.params.fc_channels

    # Intake
    def forecast(self, port_number, channel, slot, nbytes, cycle, split=None, binding=None,
                 config=None):
        """One record taken in clock cycle `cycle`.

        The record is checked and written within its write bound. Where a sync, a pass end or a
        register write of its port falls inside that bound and the outcome depends on the order,
        the model raises ModelAmbiguity unless the call names the order: `split` is the number of
        shares written before the sync (-1 when the check itself comes after it), `binding` is
        "old" or "new" (or the number of pass ends before the check), `config` is "old" or "new".
        """
        self.advance(cycle)
        if not self.init_done:
            raise _errors()[1]("a forecast record is never taken before the init sweep ends")
        done = max(cycle, self.fc_done) + WRITE_BOUND
        self.fc_done = done
        port_number &= 0xF
        if port_number >= self.params.num_ports:
            return
        record = PendingRecord(port_number, channel & 0x3F, slot & 0xFFFF, nbytes & BYTES_MAX,
                               cycle, done, dict(split=split, binding=binding, config=config))
        self.fc_pending.append(record)

    def forecast_shares(self, port_number, slot, nbytes):
        """The (frame, units) shares that a record would get with the port's registers now."""
        config = self.ports[port_number].fc.config_log[-1][1]
        return slot_shares(self.params.variant, config.slot_log2, config.epoch, config.overhead,
                           slot, nbytes)

    def forecast_pending(self):
        """Records taken whose outcome the model has not applied yet."""
        return list(self.fc_pending)

    def _fc_settle(self, cycle):
        """Apply every record whose write bound ends before `cycle`."""
        while self.fc_pending and self.fc_pending[0].done < cycle:
            record = self.fc_pending.pop(0)
            self._fc_commit(record, *self._fc_plan(record))
        for port in self.ports:
            port.fc.recent = [record for record in port.fc.recent if record.done >= cycle]

    def _fc_delay(self, cycle, cycles):
        """A clear that starts in `cycle` can hold up every record still in flight."""
        for record in self.fc_pending:
            if record.done >= cycle:
                record.done += cycles
        if self.fc_done >= cycle:
            self.fc_done += cycles

    def _fc_plan(self, record, sync=None):
        """Return (outcome, wiped) of a record. `sync` is (cycle, counter before) of a sync of
        its port inside its write bound. Raises ModelAmbiguity when the outcome stays open."""
        params = self.params
        port = self.ports[record.port]
        fc = port.fc
        configs = fc.config_options(record.taken, record.done)
        bindings = self._fc_binding_options(port, record)
        counter = port.frame_counter if sync is None else sync[1]
        following = (counter + 1) % FRAME_MODULO
        candidates = {}
        for config_choice, config in enumerate(configs):
            count = 1 << config.slot_log2
            splits = [None] if sync is None else list(range(-1, count + 1))
            for binding_choice, (bound, wiped, wiped_run) in enumerate(bindings):
                for split in splits:
                    if split is None:
                        check_counter, writes = counter, [counter] * count
                    elif split < 0:
                        check_counter, writes = following, [following] * count
                    else:
                        check_counter = counter
                        writes = [counter] * split + [following] * (count - split)
                    outcome = check_record(params.variant, params.fc_channels, config, bound,
                                           check_counter, writes, record.channel, record.slot,
                                           record.nbytes)
                    gone = wiped and outcome.counter == "FC_RECORDS"
                    effect = (outcome.counter, "wiped" if gone else outcome.writes, outcome.late)
                    key = (config_choice, binding_choice, split, count)
                    candidates[key] = (effect, outcome, gone and wiped_run)
        chosen = {key: value for key, value in candidates.items()
                  if _agrees(record.choice, key, len(configs), len(bindings))}
        effects = {value[0] for value in chosen.values()}
        if len(effects) != 1:
            raise _errors()[0](
                f"{record} meets a sync, pass end or register write of its port with "
                f"{len(effects)} outcomes: " + "; ".join(sorted({str(e) for e in effects}))[:400])
        _, outcome, wiped_run = next(iter(chosen.values()))
        return outcome, wiped_run

    def _fc_commit(self, record, outcome, wiped_run):
        port = self.ports[record.port]
        fc = port.fc
        fc.count(outcome.counter)
        if outcome.late:
            fc.count("FC_LATE_SHARES", outcome.late)
        if outcome.counter in REFUSALS or outcome.late:
            self.irq_status |= IRQ_FORECAST_LATE
        if not wiped_run:
            for frame, units in outcome.writes:
                fc.calendar.add(record.channel, frame, units)
        fc.recent.append(record)
        self.log.append(f"{record}: {outcome.counter}, {outcome.late} late, writes {outcome.writes}"
                        + (" cleared since" if wiped_run else ""))

    # Bindings
    def _fc_binding_options(self, port, record):
        """(bound, wiped, wiped by a pass the model has run) for a check before each pass end
        that may fall inside the record's write bound, and after the last of them."""
        fc = port.fc
        changes = [change for change in fc.changes if change["high"] >= record.taken]
        changes += self._fc_predicted(port)
        base = changes[0]["old"] if changes else fc.bindings
        overlapping = 0
        while overlapping < len(changes) and changes[overlapping]["low"] <= record.done:
            overlapping += 1
        options = []
        for position in range(overlapping + 1):
            table = base if position == 0 else changes[position - 1]["new"]
            later = changes[position:]
            wiped = any(record.channel in change["ended"] for change in later)
            wiped_run = any(record.channel in change["ended"] for change in later if change["run"])
            options.append((record.channel in table, wiped, wiped_run))
        return options

    def _fc_predicted(self, port):
        """Binding changes of the port's requests still waiting in the model."""
        engine = self.engines[port.engine]
        table = port.fc.bindings
        bank = port.active
        low = max([change["low"] for change in port.fc.changes] + [engine.busy_low])
        predicted = []
        for request in engine.queue:
            if request.port != port.number:
                continue
            if request.commit:
                bank = port.shadow
            new = learned_bindings(bank)
            low = max(low, request.sync_cycle)
            if new != table:
                predicted.append(dict(low=low, high=float("inf"), old=table, new=new,
                                      ended=ended_channels(table, new), run=False))
            table = new
        return predicted

    # Events of a port
    def _fc_check_recent(self, port, cycle, what):
        for record in port.fc.recent:
            if record.taken < cycle <= record.done:
                raise _errors()[0](f"{record}, applied at an earlier event, also meets {what} at "
                                   f"{cycle}")

    def _fc_sync(self, port, cycle, frame):
        """Sync `frame` of a port in `cycle`: records taken before it, and the column clear."""
        self._fc_check_recent(port, cycle, "a sync")
        plans = []
        for record in self.fc_pending:
            if record.port == port.number and record.taken < cycle:
                sync = (cycle, frame) if record.done >= cycle else None
                plans.append((record, self._fc_plan(record, sync)))
        port.fc.calendar.clear_column(frame % COLUMNS)
        for record, plan in plans:
            self.fc_pending.remove(record)
            self._fc_commit(record, *plan)
        self._fc_delay(cycle, 2 * self.params.fc_channels)

    def _fc_config_write(self, port, cycle, config):
        """A write that changes the port's forecast configuration in `cycle`."""
        fc = port.fc
        old = fc.config_log[-1][1]
        if config == old:
            return
        self._fc_check_recent(port, cycle, "a forecast register write")
        last = fc.last_pass
        if old.enable != config.enable and last is not None and last[1] >= cycle and last[2]:
            raise _errors()[0](f"port {port.number} forecast enable changes at {cycle} while a "
                               f"pass that may end by {last[1]} reads forecasts")
        fc.config_log.append((cycle, config))
        del fc.config_log[:-64]
        plans = [(record, self._fc_plan(record)) for record in self.fc_pending
                 if record.port == port.number and record.taken < cycle]
        for record, plan in plans:
            self.fc_pending.remove(record)
            self._fc_commit(record, *plan)
        if old.enable and not config.enable:
            fc.calendar.clear()
            self._fc_delay(cycle, 2 * COLUMNS * self.params.fc_channels)

    # Estimate pass
    def _fc_pass_start(self, port, start_low, finish_high):
        fc = port.fc
        enables = {config.enable for config in fc.config_options(start_low, finish_high)}
        fc.pass_state = dict(enables=enables, before=dict(fc.bindings), read={}, any=False,
                             window=(start_low, finish_high))

    def _fc_read(self, port, request, index, sla):
        """Calendar read of an active T-CONT: the forecast units of its frame, or None."""
        if not sla.channel_valid:
            return None
        fc = port.fc
        state = fc.pass_state
        state["read"][sla.channel] = index
        if state["before"].get(sla.channel) != index:
            return None
        units = fc.calendar.read(sla.channel, request.frame)
        if units is None or 1 not in state["enables"]:
            return None
        if len(state["enables"]) > 1:
            raise _errors()[0](f"port {port.number} forecast enable changes during the pass of "
                               f"frame {request.frame} in {state['window']}")
        state["any"] = True
        return units

    def _fc_pass_end(self, port):
        fc = port.fc
        state = fc.pass_state
        old = fc.bindings
        new = state["read"]
        low, high = state["window"]
        if new != old:
            ended = ended_channels(old, new)
            fc.changes.append(dict(low=low, high=high, old=old, new=new, ended=ended, run=True))
            for channel in ended:
                fc.calendar.clear_channel(channel)
            if ended:
                self._fc_delay(low, 2 * COLUMNS)
        fc.bindings = new
        fc.last_pass = (low, high, state["any"])
        earliest = min([record.taken for record in self.fc_pending] + [self.now])
        while fc.changes and fc.changes[0]["high"] < earliest:
            fc.changes.pop(0)

    # Registers
    def _fc_counter_read(self, port, offset, cycle):
        fc = port.fc
        name = FC_COUNTERS[offset]
        open_records = [record for record in self.fc_pending + fc.recent
                        if record.port == port.number and record.taken < cycle <= record.done]
        if open_records and name != "FC_DROPPED_UNITS":
            return 0, 0, 0
        return 0, fc.counters[name], 0xFFFFFFFF

    def _fc_irq_in_flight(self, cycle):
        records = self.fc_pending + [record for port in self.ports for record in port.fc.recent]
        return any(record.taken < cycle <= record.done for record in records)


def _agrees(choice, key, configs, bindings):
    """Whether a candidate outcome (config, binding, split, share count) is the one chosen."""
    config_choice, binding_choice, split, count = key
    wanted = choice.get("config")
    if wanted is not None and config_choice != {"old": 0, "new": configs - 1}.get(wanted, wanted):
        return False
    wanted = choice.get("binding")
    if wanted is not None and binding_choice != {"old": 0, "new": bindings - 1}.get(wanted, wanted):
        return False
    wanted = choice.get("split")
    if wanted is not None and split is not None:
        if wanted == "after":
            wanted = -1
        elif wanted == "before":
            wanted = count
        if split != min(wanted, count):
            return False
    return True


def _errors():
    from .model import ModelAmbiguity, ModelError
    return ModelAmbiguity, ModelError
