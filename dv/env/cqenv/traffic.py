"""Traffic sources and ONU models that answer grants with XGEM frames."""

import math

from onu_queue import SduQueue, sdu_mix


class CbrSource:
    """Constant bit rate, in units per frame."""

    def __init__(self, rate):
        self.rate = rate

    def arrivals(self, rng):
        return self.rate


class OnOffSource:
    """Rate while on; on and off periods are geometric with the given means in frames."""

    def __init__(self, rate, mean_on, mean_off):
        self.rate = rate
        self.mean_on = mean_on
        self.mean_off = mean_off
        self.on = True

    def arrivals(self, rng):
        if self.on and rng.random() < 1.0 / self.mean_on:
            self.on = False
        elif not self.on and rng.random() < 1.0 / self.mean_off:
            self.on = True
        return self.rate if self.on else 0


class PoissonSource:
    """Poisson packet arrivals per frame with a fixed packet size."""

    def __init__(self, packets_per_frame, packet_units):
        self.mean = packets_per_frame
        self.packet_units = packet_units

    def arrivals(self, rng):
        # Knuth's method is enough for the small means used here
        limit = math.exp(-self.mean)
        count = 0
        product = rng.random()
        while product > limit:
            count += 1
            product *= rng.random()
        return count * self.packet_units


class TcontTraffic:
    """One T-CONT's source and its ONU queue of SDUs.

    A source with `release` gives whole SDUs (the sources of `onu_queue`), and
    one with `arrivals` gives units that the queue cuts into SDUs of the mix.
    """

    def __init__(self, alloc_id, onu, source=None, queue_limit=200000, header=2, mix=sdu_mix(0)):
        self.alloc_id = alloc_id
        self.onu = onu
        self.source = source
        self.sdus = SduQueue(header, mix, queue_limit)

    @property
    def queue(self):
        return self.sdus.units

    @property
    def queue_limit(self):
        return self.sdus.limit

    @queue_limit.setter
    def queue_limit(self, limit):
        self.sdus.limit = limit

    def frame_tick(self, rng):
        if self.source is None:
            return

        # Queue the whole SDUs of a source that releases them, else cut the units into SDUs
        release = getattr(self.source, "release", None)
        if release is not None:
            self.sdus.add(release())
        else:
            self.sdus.arrive(self.source.arrivals(rng))


class OnuPopulation:
    """The T-CONTs of one port, keyed by alloc-ID."""

    def __init__(self, header_units, dbru_units, ploamu, variant=0):
        self.tconts = {}
        self.header_units = header_units
        self.dbru_units = dbru_units
        self.ploamu = ploamu
        self.mix = sdu_mix(variant)

    def add(self, alloc_id, onu, source=None):
        self.tconts[alloc_id] = TcontTraffic(alloc_id, onu, source, header=self.header_units,
                                             mix=self.mix)

    def remove(self, alloc_id):
        self.tconts.pop(alloc_id, None)

    def onu_of(self, alloc_id):
        traffic = self.tconts.get(alloc_id)
        return None if traffic is None else traffic.onu

    def frame_tick(self, rng):
        for traffic in self.tconts.values():
            traffic.frame_tick(rng)

    def fill(self, alloc_id, units, rng, max_frames):
        """Return the XGEM frames [(length, idle)] that fill `units` of one allocation.

        The ONU sends one XGEM frame per SDU and splits the SDU at the end of the
        allocation. Where the allocation has more SDUs than `max_frames` less one,
        neighbouring frames share one descriptor, which keeps the descriptor stream
        inside its rate and leaves every unit count as it was.
        """
        traffic = self.tconts.get(alloc_id)
        longest_frame = 0xFFFF
        if traffic is None:
            lengths, idle = [], units
        else:
            lengths, idle = traffic.sdus.send(units)

        # Merge neighbours into at most max_frames - 1 data descriptors
        slots = max(1, max_frames - 1)
        frames = []
        per_slot = -(-len(lengths) // slots) if lengths else 0
        for start in range(0, len(lengths), max(per_slot, 1)):
            length = sum(lengths[start:start + per_slot])
            while length > longest_frame:
                frames.append((longest_frame, 0))
                length -= longest_frame
            frames.append((length, 0))

        # Idle rest, in frames no longer than a descriptor carries
        while idle > longest_frame:
            frames.append((longest_frame, 1))
            idle -= longest_frame
        if idle > 0:
            frames.append((idle, 1))
        return frames
