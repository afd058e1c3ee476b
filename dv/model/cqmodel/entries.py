"""Packed table entries, list beats and their fields."""

from dataclasses import dataclass, field, fields


def _get(value, low, width):
    return (value >> low) & ((1 << width) - 1)


def _copy(entry, names):
    # Copy field by field in declaration order; dataclasses.replace() costs several times more
    copy = object.__new__(type(entry))
    values = entry.__dict__
    if len(values) != len(names):
        values = {name: values[name] for name in names}
    copy.__dict__.update(values)
    return copy


def _signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


@dataclass
class SlaEntry:
    weight: int = 0
    maximum: int = 0
    nonassured: int = 0
    assured: int = 0
    fixed_size: int = 0
    fixed_interval: int = 0  # interval minus one
    reporting: int = 0
    onu: int = 0
    alloc_id: int = 0
    active: int = 0
    channel_valid: int = 0
    channel: int = 0
    probe: int = 0

    # Field layout, low bit and width
    LAYOUT = (
        ("weight", 0, 8),
        ("maximum", 8, 16),
        ("nonassured", 24, 16),
        ("assured", 40, 16),
        ("fixed_size", 56, 16),
        ("fixed_interval", 72, 3),
        ("reporting", 75, 1),
        ("onu", 76, 8),
        ("alloc_id", 84, 14),
        ("active", 98, 1),
        ("channel_valid", 99, 1),
        ("channel", 100, 6),
        ("probe", 106, 1),
    )
    WIDTH = 107
    VALID_BIT = 98

    def pack(self):
        value = 0
        for name, low, width in self.LAYOUT:
            value |= (getattr(self, name) & ((1 << width) - 1)) << low
        return value

    @classmethod
    def unpack(cls, value):
        return cls(**{name: _get(value, low, width) for name, low, width in cls.LAYOUT})

    def copy(self):
        return _copy(self, self.NAMES)


SlaEntry.NAMES = tuple(item.name for item in fields(SlaEntry))


@dataclass
class StateEntry:
    last_grant: int = 0
    dbru_age: int = 0
    dbru_seq: int = 0
    deficit_be: int = 0
    deficit_na: int = 0
    carry: int = 0
    countdown: int = 0
    demand: int = 0
    integral: int = 0
    valid: int = 0
    unserved: int = 0
    poll_countdown: int = 0
    remaining: int = 0
    cycle_granted: int = 0
    caution: int = 0
    probe: int = 0
    fresh: int = 0
    carry_age: int = 0
    backlog: int = 0
    fc_last: int = 0
    fc_cycle: int = 0
    fc_edge: int = 0
    rate_shift: int = 0
    rescale_hold: int = 0
    lp_last: int = 0
    lp_prior: int = 0
    lp_cycle: int = 0
    awake_cycle: int = 0
    lp_edge: int = 0
    epoch_mean: int = 0
    epoch_count: int = 0
    low: int = 0

    LAYOUT = (
        ("last_grant", 0, 16),
        ("dbru_age", 16, 4),
        ("dbru_seq", 20, 4),
        ("deficit_be", 24, 24),
        ("deficit_na", 48, 24),
        ("carry", 72, 16),
        ("countdown", 88, 3),
        ("demand", 91, 16),
        ("integral", 107, 24),
        ("valid", 131, 1),
        ("unserved", 132, 16),
        ("poll_countdown", 148, 8),
        ("remaining", 156, 24),
        ("cycle_granted", 180, 20),
        ("caution", 200, 2),
        ("probe", 202, 1),
        ("fresh", 203, 1),
        ("carry_age", 204, 3),
        ("backlog", 207, 16),
        ("fc_last", 223, 1),
        ("fc_cycle", 224, 1),
        ("fc_edge", 225, 1),
        ("rate_shift", 226, 2),
        ("rescale_hold", 228, 1),
        ("lp_last", 229, 1),
        ("lp_prior", 230, 1),
        ("lp_cycle", 231, 1),
        ("awake_cycle", 232, 1),
        ("lp_edge", 233, 1),
        ("epoch_mean", 234, 16),
        ("epoch_count", 250, 5),
        ("low", 255, 1),
    )
    SIGNED = ("deficit_be", "deficit_na")
    WIDTH = 256
    VALID_BIT = 131

    def pack(self):
        value = 0
        for name, low, width in self.LAYOUT:
            value |= (getattr(self, name) & ((1 << width) - 1)) << low
        return value

    @classmethod
    def unpack(cls, value):
        values = {}
        for name, low, width in cls.LAYOUT:
            field = _get(value, low, width)
            values[name] = _signed(field, width) if name in cls.SIGNED else field
        return cls(**values)

    def copy(self):
        return _copy(self, self.NAMES)


StateEntry.NAMES = tuple(item.name for item in fields(StateEntry))


@dataclass(frozen=True)
class Record:
    alloc_id: int
    start: int
    size: int
    dbru: int = 0
    ploam: int = 0
    profile: int = 0

    def pack(self):
        return (
            (self.alloc_id & 0x3FFF)
            | (self.start & 0xFFFF) << 14
            | (self.size & 0xFFFF) << 30
            | (self.dbru & 1) << 46
            | (self.ploam & 1) << 47
            | (self.profile & 3) << 48
        )

    @classmethod
    def unpack(cls, beat):
        return cls(
            alloc_id=_get(beat, 0, 14),
            start=_get(beat, 14, 16),
            size=_get(beat, 30, 16),
            dbru=_get(beat, 46, 1),
            ploam=_get(beat, 47, 1),
            profile=_get(beat, 48, 2),
        )

    @property
    def end(self):
        return self.start + self.size


@dataclass(frozen=True)
class Header:
    frame: int
    count: int
    missed: int = 0

    def pack(self):
        return (self.frame & 0xFFFF) | (self.count & 0x3FF) << 16 | (self.missed & 1) << 26

    @classmethod
    def unpack(cls, beat):
        return cls(frame=_get(beat, 0, 16), count=_get(beat, 16, 10), missed=_get(beat, 26, 1))


@dataclass
class FrameList:
    """One list as streamed: header fields and records."""

    frame: int
    missed: int
    records: list
    context: object = field(default=None, compare=False, repr=False)

    def header(self):
        return Header(self.frame, len(self.records), self.missed)

    def beats(self):
        return [self.header().pack()] + [record.pack() for record in self.records]

    @classmethod
    def from_beats(cls, beats):
        header = Header.unpack(beats[0])
        return cls(header.frame, header.missed, [Record.unpack(beat) for beat in beats[1:]])

    def describe(self, limit=8):
        lines = [f"frame {self.frame} missed {self.missed} records {len(self.records)}"]
        for number, record in enumerate(self.records[:limit]):
            lines.append(f"  [{number}] {record}")
        if len(self.records) > limit:
            lines.append(f"  ... {len(self.records) - limit} more")
        return "\n".join(lines)


def entry_fields(entry):
    return {field.name: getattr(entry, field.name) for field in fields(entry)}
