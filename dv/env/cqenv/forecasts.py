"""Forecast stream driver, mobile-scheduler model and queueing delay meter."""

import random
from collections import deque

from pyuvm import uvm_component

from .ticker import read_bits

FRAME_MODULO = 1 << 16
HORIZON = 31
SIGNALS = (("port", 4), ("channel", 6), ("slot", 16), ("bytes", 24))


def frame_distance(frame, counter):
    """Signed 16-bit distance of `frame` from a frame counter."""
    difference = (frame - counter) % FRAME_MODULO
    return difference - FRAME_MODULO if difference >= FRAME_MODULO // 2 else difference


class ForecastRecord:
    """One record to offer; `cycle` is its handshake cycle once taken. `choice` settles the
    model's forecast call, and `options`, a list of such choices, makes the scoreboard follow
    each of them in its own model branch."""

    def __init__(self, port, channel, slot, nbytes, at=0, choice=None, options=None):
        self.port = port
        self.channel = channel
        self.slot = slot & 0xFFFF
        self.nbytes = nbytes
        self.at = at
        self.choice = choice or {}
        self.options = options
        self.cycle = None
        self.offered = None

    def __repr__(self):
        return (f"forecast(port {self.port} channel {self.channel} slot {self.slot} bytes "
                f"{self.nbytes} taken {self.cycle})")


class ForecastAgent(uvm_component):
    """Offers forecast records on the valid-ready stream and feeds every handshake to the model.

    The valid pattern is "burst" (each record offered as soon as it is due) or "gapped" (a
    record due waits each cycle with probability 1 - `level` before it is offered). An offered
    record stays on the stream, reset included, until the block takes it.
    """

    def build_phase(self):
        self.queue = deque()
        self.current = None
        self.pattern = ("burst", 1.0)
        self.listeners = []
        self.taken = []
        self.valid = 0
        self.in_reset = False
        self.attached = False

    def attach(self, dut, ticker, seed, scoreboard):
        self.dut = dut
        self.ticker = ticker
        self.rng = random.Random(seed)
        self.scoreboard = scoreboard
        self.attached = True
        self.reset = dut.i_rst_n
        self.ready = dut.o_fc_ready
        dut.i_fc_valid.value = 0
        for name, _ in SIGNALS:
            getattr(dut, "i_fc_" + name).value = 0
        ticker.schedule(self._due, drivers=[self._drive], monitors=[self._monitor])

    def set_pattern(self, pattern, level=0.5):
        self.pattern = (pattern, level)

    def send(self, port, channel, slot, nbytes, at=None, choice=None, options=None):
        """Queue a record, offered from cycle `at` (the next cycle by default); return it."""
        record = ForecastRecord(port, channel, slot, nbytes,
                                self.ticker.cycle + 1 if at is None else at, choice, options)
        self.queue.append(record)
        self.ticker.kick()
        return record

    def idle(self):
        return self.current is None and not self.queue

    async def drain(self):
        """Wait until every queued record has been taken."""
        while not self.idle():
            await self.ticker.wait(16)

    def clear(self):
        """Drop the records not yet offered."""
        self.queue.clear()

    def _due(self, cycle):
        if self.current is not None or self.valid:
            return cycle
        if self.queue:
            return max(cycle, self.queue[0].at)
        return None

    def _drive(self, cycle):
        if self.current is None and self.queue and self.queue[0].at <= cycle:
            pattern, level = self.pattern
            if pattern == "burst" or self.rng.random() < level:
                self.current = self.queue.popleft()
                self.current.offered = cycle
                record = self.current
                self.dut.i_fc_port.value = record.port
                self.dut.i_fc_channel.value = record.channel
                self.dut.i_fc_slot.value = record.slot
                self.dut.i_fc_bytes.value = record.nbytes
        valid = int(self.current is not None)
        if valid != self.valid:
            self.dut.i_fc_valid.value = valid
            self.valid = valid

    def _monitor(self, cycle):
        # Read ready only where it is checked or taken
        if read_bits(self.reset) == "0":
            # Ready must be low from the first reset edge on
            if self.in_reset:
                ready = read_bits(self.ready).upper()
                self.scoreboard.check(ready == "0",
                                      f"o_fc_ready {ready} during reset (cycle {cycle})")
            self.in_reset = True
            return
        self.in_reset = False
        if self.current is None or not self.valid:
            return
        ready = read_bits(self.ready).upper()
        if ready not in ("0", "1"):
            self.scoreboard.check(False, f"o_fc_ready {ready} at cycle {cycle}")
        if ready != "1":
            return
        record = self.current
        record.cycle = cycle
        self.current = None
        self.taken.append(record)
        self.scoreboard.forecast(record)
        for listener in self.listeners:
            listener(record)


class MobileLink:
    """One forecast channel: the link's bytes per slot and how many frames ahead it forecasts.

    `lead` is the distance from the frame counter at which the record is sent to the slot's
    first frame, from 2 to 32 less the slot length, so the slot's last frame is open.
    """

    def __init__(self, channel, alloc_id, lead, mean_bytes, spread=0.5):
        self.channel = channel
        self.alloc_id = alloc_id
        self.lead = lead
        self.mean_bytes = mean_bytes
        self.spread = spread
        self.slot = None
        self.sending = True
        self.arrivals = {}
        self.forecast = {}
        self.sent = []

    def draw(self, rng):
        low = int(self.mean_bytes * (1 - self.spread))
        high = int(self.mean_bytes * (1 + self.spread))
        return rng.randint(max(low, 0), max(high, 0))


class ForecastSource:
    """Traffic source of an ONU queue that delivers a link's data units in their frames.

    `frame_of()` gives the frame whose list the sync that calls arrivals() starts streaming.
    """

    def __init__(self, link, frame_of):
        self.link = link
        self.frame_of = frame_of
        self.log = {}

    def arrivals(self, rng):
        frame = self.frame_of()
        units = self.link.arrivals.get(frame, 0)
        self.log[frame] = units
        return units


class MobileScheduler:
    """The mobile scheduler of one port: one record per link and slot, sent `lead` frames ahead.

    At each sync of the port it sends the records of every slot whose first frame has come
    within its link's lead, and books the bytes of each frame of the slot as the arrivals of the
    link's ONU queue in that frame, split as the specification splits a record into shares.
    """

    def __init__(self, agent, params, rng, port, slot_log2=0, epoch=0, overhead=0, delay=40):
        self.agent = agent
        self.params = params
        self.rng = rng
        self.port = port
        self.slot_log2 = slot_log2
        self.epoch = epoch
        self.overhead = overhead
        self.delay = delay
        self.links = {}
        self.running = False
        self.counter = None
        self.records = []

    @property
    def length(self):
        return 1 << self.slot_log2

    def forecast_register(self):
        return 1 | self.slot_log2 << 4 | self.overhead << 16

    def add(self, link):
        self.links[link.channel] = link
        return link

    def slot_frame(self, slot):
        return (self.epoch + slot * self.length) % FRAME_MODULO

    def units(self, nbytes):
        """Forecast units of a slot's bytes: GPON bytes, XGS-PON words, 25G/50G 16-byte blocks."""
        if self.params.variant == 1:
            return nbytes
        return -(-nbytes // (16 if self.params.variant == 2 else 4))

    def shares(self, slot, nbytes):
        """Data units of each frame of a slot, without the overhead."""
        units = self.units(nbytes)
        even = units >> self.slot_log2
        rest = units & (self.length - 1)
        first = self.slot_frame(slot)
        return [((first + step) % FRAME_MODULO, even + (rest if step == 0 else 0))
                for step in range(self.length)]

    def arrival_shares(self, slot, nbytes):
        """Units that the link's ONU queue receives in each frame of a slot: the forecast shares,
        except in the 25G/50G variant, where the queue counts 4-byte words and each frame takes
        the words that its share of blocks carries."""
        shares = self.shares(slot, nbytes)
        if self.params.variant != 2:
            return shares
        words = -(-nbytes // 4)
        arrivals = []
        for frame, blocks in shares:
            part = min(4 * blocks, words)
            words -= part
            arrivals.append((frame, part))
        return arrivals

    def start(self, counter, first_slot=None):
        """Start every link from the frame counter `counter`. With `first_slot`, the epoch is set
        so that the slot at the smallest lead is `first_slot`; the caller writes SLOT_EPOCH."""
        self.counter = counter
        nearest = min(link.lead for link in self.links.values())
        if first_slot is not None:
            first = (counter + nearest) % FRAME_MODULO
            self.epoch = (first - first_slot * self.length) % FRAME_MODULO
        for link in self.links.values():
            if first_slot is None:
                offset = (counter + link.lead - self.epoch) % FRAME_MODULO
                slot = -(-offset // self.length)
            else:
                slot = first_slot + -(-(link.lead - nearest) // self.length)
            link.slot = slot % FRAME_MODULO
        self.running = True
        return self.epoch

    def stop(self):
        self.running = False

    def on_sync(self, port, cycle, counter):
        """After sync of `port` in `cycle`, with `counter` the frame counter it left."""
        if port != self.port:
            return

        # Forget frames long past, so a frame number that comes round again starts empty
        for link in self.links.values():
            for book in (link.arrivals, link.forecast):
                for frame in [frame for frame in book if frame_distance(frame, counter) < -8]:
                    del book[frame]
        if not self.running:
            return
        self.counter = counter
        for link in self.links.values():
            if not link.sending:
                continue
            while True:
                first = self.slot_frame(link.slot)
                distance = frame_distance(first, counter)
                if distance > link.lead:
                    break
                if distance >= 2:
                    self.send(link, link.slot, cycle + self.delay)
                link.slot = (link.slot + 1) % FRAME_MODULO

    def send(self, link, slot, at, nbytes=None, **options):
        nbytes = link.draw(self.rng) if nbytes is None else nbytes
        record = self.agent.send(self.port, link.channel, slot, nbytes, at=at, **options)
        for frame, units in self.shares(slot, nbytes):
            link.forecast[frame] = link.forecast.get(frame, 0) + units + self.overhead
        for frame, units in self.arrival_shares(slot, nbytes):
            link.arrivals[frame] = link.arrivals.get(frame, 0) + units
        link.sent.append(record)
        self.records.append(record)
        return record


class QueueDelay:
    """Queueing delay in frames of one ONU queue: units arrive at the sync of their frame and leave
    in the answers to lists, first in, first out."""

    def __init__(self, population, port, alloc_id, source):
        self.population = population
        self.port = port
        self.alloc_id = alloc_id
        self.source = source
        self.before = {}
        self.after = {}

    def queue(self):
        return self.population.tconts[self.alloc_id].queue

    def on_list(self, port, frame_list, start_cycle=0, end_cycle=0):
        if port == self.port and not frame_list.missed:
            self.before[frame_list.frame] = self.queue()

    def on_burst(self, port, frame, descriptors):
        if port == self.port:
            self.after[frame] = self.queue()

    def figures(self, frames):
        """Mean and worst delay in frames over the units that arrived in `frames` (in order) and
        left by the last of them, and the units still queued."""
        waiting = deque()
        delays = []
        for position, frame in enumerate(frames):
            units = self.source.log.get(frame, 0)
            if units:
                waiting.append([position, units])
            before = self.before.get(frame)
            after = self.after.get(frame, before)
            sent = 0 if before is None else before - after
            while sent > 0 and waiting:
                arrived, left = waiting[0]
                taken = min(left, sent)
                delays.append((position - arrived, taken))
                sent -= taken
                waiting[0][1] -= taken
                if not waiting[0][1]:
                    waiting.popleft()
        total = sum(units for _, units in delays)
        mean = sum(delay * units for delay, units in delays) / total if total else 0.0
        worst = max((delay for delay, _ in delays), default=0)
        return mean, worst, total, sum(left for _, left in waiting)
