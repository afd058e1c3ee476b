"""ONU queue that sends one XGEM frame per SDU."""

import random
from collections import deque
from copy import deepcopy

# SDU payload sizes in bytes, taken in this order and then over again
SDU_MIX_BYTES = (1500, 64, 576, 1500, 128, 64, 1500, 576)
FIXED_SDU_BYTES = 1500
SMALL_SDU_BYTES = 64

# Grant units: XGS-PON 4-byte words, GPON bytes
UNIT_BYTES = (4, 1)
HEADER_UNITS = (2, 5)


def sdu_mix(variant=0):
    """SDU payload sizes of the mix in the variant's units."""
    unit = UNIT_BYTES[variant]
    return tuple(-(-size // unit) for size in SDU_MIX_BYTES)


def sdu_fixed(variant=0):
    """Payload of the fixed SDU in the variant's units."""
    return -(-FIXED_SDU_BYTES // UNIT_BYTES[variant])


def sdu_small(variant=0):
    """Payload of the small SDU in the variant's units."""
    return -(-SMALL_SDU_BYTES // UNIT_BYTES[variant])


class SduQueue:
    """SDUs waiting in one T-CONT's queue.

    `arrive` cuts each frame's arrivals into SDUs of the mix sizes in turn and
    cuts the frame's last SDU short to what remains, so a steady source offers
    the same units every frame. `add` queues whole SDUs as a source releases
    them. An SDU that would take the queue past its limit is dropped.
    """

    def __init__(self, header, mix, limit=200000):
        self.header = header
        self.mix = mix
        self.limit = limit
        self.position = 0
        self.turn = sum(mix)
        self.smallest = min(mix)
        self.sdus = deque()
        self.units = 0

    def arrive(self, units):
        # Skip whole turns of the mix while even its smallest SDU would pass the limit; a turn
        # leaves the position where it was
        mix = self.mix
        turn = self.turn
        if units > turn and self.units + self.smallest > self.limit:
            units -= (units - 1) // turn * turn
        while units > 0:
            size = min(mix[self.position], units)
            self.position = (self.position + 1) % len(mix)
            units -= size
            if self.units + size <= self.limit:
                self.sdus.append(size)
                self.units += size

    def add(self, sizes):
        """Queue whole SDUs, dropping each one that would take the queue past its limit."""
        for size in sizes:
            if self.units + size <= self.limit:
                self.sdus.append(size)
                self.units += size

    def send(self, grant):
        """Return the XGEM frame lengths that fill `grant` units and the idle units left.

        Every SDU goes out whole with its own header, and the SDU that does not
        fit is split at the end of the allocation. A rest too short for a
        header and one unit of data is idle.
        """
        left = grant
        lengths = []
        while self.sdus and left > self.header:
            size = self.sdus[0]
            if size + self.header <= left:
                self.sdus.popleft()
                length = size + self.header
            else:
                self.sdus[0] = size - (left - self.header)
                length = left
            self.units -= length - self.header
            lengths.append(length)
            left -= length
        return lengths, left


def sent_rate(offered, variant=0, frames=256):
    """Mean units per frame, headers included, that a source offering `offered` units sends."""
    queue = SduQueue(HEADER_UNITS[variant], sdu_mix(variant))
    total = 0
    for _ in range(frames):
        queue.arrive(offered)
        lengths, _ = queue.send(offered + HEADER_UNITS[variant] * (len(queue.sdus) + 1))
        total += sum(lengths)
    return total / frames


class SteadySdus:
    """Whole SDUs at a constant rate, their sizes taken from `sizes` in turn.

    Each frame adds `rate` payload units to an accumulator and releases every
    whole SDU it holds, keeping the rest for the next frame.
    """

    def __init__(self, rate, sizes):
        self.rate = rate
        self.sizes = tuple(sizes)
        self.position = 0
        self.held = 0

    def release(self):
        self.held += self.rate
        sizes = self.sizes
        released = []
        while self.held >= sizes[self.position]:
            size = sizes[self.position]
            self.held -= size
            released.append(size)
            self.position = (self.position + 1) % len(sizes)
        return released


class PoissonSdus:
    """SDUs at random times, each of a size drawn from `sizes`.

    The SDUs of a frame are a Poisson number whose mean carries `rate` payload
    units on average.
    """

    def __init__(self, rate, sizes, seed):
        self.rate = rate
        self.sizes = tuple(sizes)
        self.mean_size = sum(self.sizes) / len(self.sizes)
        self.random = random.Random(seed)

    def release(self):
        released = []
        if self.rate <= 0:
            return released

        # Step through exponential gaps between arrivals to the end of the frame
        per_frame = self.rate / self.mean_size
        draw = self.random
        time = draw.expovariate(per_frame)
        while time < 1.0:
            released.append(draw.choice(self.sizes))
            time += draw.expovariate(per_frame)
        return released


class OnOffSdus:
    """A source of whole SDUs switched on and off, with geometric periods of the given means in
    frames; `rate` is its rate while on."""

    def __init__(self, source, mean_on, mean_off, seed, on=True):
        self.source = source
        self.rate = source.rate
        self.mean_on = mean_on
        self.mean_off = mean_off
        self.random = random.Random(seed)
        self.on = on

    def release(self):
        if self.on and self.random.random() < 1.0 / self.mean_on:
            self.on = False
        elif not self.on and self.random.random() < 1.0 / self.mean_off:
            self.on = True
        self.source.rate = self.rate if self.on else 0
        return self.source.release()


class PeriodicSdus:
    """A source of whole SDUs switched on for `on_frames` frames and off for `off_frames`, in
    turn; `rate` is its rate while on."""

    def __init__(self, source, on_frames, off_frames, on=True):
        self.source = source
        self.rate = source.rate
        self.on_frames = on_frames
        self.off_frames = off_frames
        self.on = on
        self.left = on_frames if on else off_frames

    def release(self):
        if self.left == 0:
            self.on = not self.on
            self.left = self.on_frames if self.on else self.off_frames
        self.left -= 1
        self.source.rate = self.rate if self.on else 0
        return self.source.release()


SOURCE_KINDS = ("fixed", "mix", "poisson", "small")


def whole_sdus(kind, rate, variant=0, seed=1):
    """A source of whole SDUs of `rate` payload units per frame: fixed SDUs of 1,500 bytes, the
    mix or small SDUs of 64 bytes at a constant rate, or Poisson arrivals of SDUs drawn from the
    mix."""
    if kind == "fixed":
        return SteadySdus(rate, (sdu_fixed(variant),))
    if kind == "small":
        return SteadySdus(rate, (sdu_small(variant),))
    if kind == "mix":
        return SteadySdus(rate, sdu_mix(variant))
    if kind == "poisson":
        return PoissonSdus(rate, sdu_mix(variant), seed)
    raise ValueError(f"unknown source {kind!r}, want one of {', '.join(SOURCE_KINDS)}")


def sent_units(sizes, header):
    """Units that SDUs of `sizes` take on the line, one XGEM header each."""
    return sum(sizes) + header * len(sizes)


def phase_rate(source, frames, header):
    """Mean units per frame, headers included, that a copy of `source` releases over the next
    `frames` frames, which the source itself will release too."""
    copy = deepcopy(source)
    return sum(sent_units(copy.release(), header) for _ in range(frames)) / frames
