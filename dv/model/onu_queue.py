"""ONU queue that sends one XGEM frame per SDU."""

from collections import deque

# SDU payload sizes in bytes, taken in this order and then over again
SDU_MIX_BYTES = (1500, 64, 576, 1500, 128, 64, 1500, 576)

# Grant units: XGS-PON 4-byte words, GPON bytes
UNIT_BYTES = (4, 1)
HEADER_UNITS = (2, 5)


def sdu_mix(variant=0):
    """SDU payload sizes of the mix in the variant's units."""
    unit = UNIT_BYTES[variant]
    return tuple(-(-size // unit) for size in SDU_MIX_BYTES)


class SduQueue:
    """SDUs waiting in one T-CONT's queue.

    Each frame's arrivals are cut into SDUs of the mix sizes in turn, and the
    frame's last SDU is cut short to what remains, so a steady source offers
    the same units every frame. An SDU that would take the queue past its
    limit is dropped.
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
