"""Traffic sources and ONU models that answer grants with XGEM frames."""

import math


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
    def __init__(self, alloc_id, onu, source=None, queue_limit=200000):
        self.alloc_id = alloc_id
        self.onu = onu
        self.source = source
        self.queue = 0
        self.queue_limit = queue_limit

    def frame_tick(self, rng):
        if self.source is not None:
            self.queue = min(self.queue + self.source.arrivals(rng), self.queue_limit)


class OnuPopulation:
    """The T-CONTs of one port, keyed by alloc-ID."""

    def __init__(self, header_units, dbru_units, ploamu):
        self.tconts = {}
        self.header_units = header_units
        self.dbru_units = dbru_units
        self.ploamu = ploamu

    def add(self, alloc_id, onu, source=None):
        self.tconts[alloc_id] = TcontTraffic(alloc_id, onu, source)

    def remove(self, alloc_id):
        self.tconts.pop(alloc_id, None)

    def onu_of(self, alloc_id):
        traffic = self.tconts.get(alloc_id)
        return None if traffic is None else traffic.onu

    def frame_tick(self, rng):
        for traffic in self.tconts.values():
            traffic.frame_tick(rng)

    def fill(self, alloc_id, units, rng, max_frames):
        """Return the XGEM frames [(length, idle)] that fill `units` of one allocation."""
        traffic = self.tconts.get(alloc_id)
        queue = traffic.queue if traffic is not None else 0
        header = self.header_units
        frames = []
        remaining = units
        longest_frame = 0xFFFF
        longest = max(header + 1, rng.randint(max(units // 4, header + 1), max(units, header + 1)))
        longest = min(longest, longest_frame)
        while remaining > 0 and len(frames) < max_frames - 1 and queue > 0:
            length = min(rng.randint(header + 1, longest), remaining, queue + header)
            if length <= header:
                break
            frames.append((length, 0))
            queue -= length - header
            remaining -= length
        while remaining > longest_frame:
            frames.append((longest_frame, 1))
            remaining -= longest_frame
        if remaining > 0:
            if queue >= remaining - header and remaining > header:
                frames.append((remaining, 0))
                queue -= remaining - header
            else:
                # Send what is queued before padding, as an ONU does
                if queue > 0 and remaining > queue + header:
                    frames.append((queue + header, 0))
                    remaining -= queue + header
                    queue = 0
                frames.append((remaining, 1))
        if traffic is not None:
            traffic.queue = queue
        return frames
