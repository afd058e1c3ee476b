"""Burst profiles of each port as the testbench sees them."""

from cqmodel import regs

PROFILES = 0x30
PROFILE_REFUSED = 0x01C
NUM_PROFILES = 4
VARIANT_50G = 2

# FEC codeword data and parity at rate shift 0, and the weight cost, per variant
FEC_DATA = (54, 239, 114)
FEC_PARITY = (8, 16, 21)
FEC_COST = (38, 17, 47)


def shift_max(variant):
    return 2 if variant == VARIANT_50G else 0


def ploamu_at(params, shift):
    """PLOAMu of an ONU at rate shift `shift`."""
    return 3 << shift if params.variant == VARIANT_50G else params.ploamu


def codeword(params, shift):
    """FEC codeword data and parity units of an ONU at rate shift `shift`."""
    if params.variant == VARIANT_50G:
        return FEC_DATA[2] << shift, FEC_PARITY[2] << shift
    return FEC_DATA[params.variant], FEC_PARITY[params.variant]


def fec_length(params, shift, fec, data):
    """Units of a burst's data with its parity; the last codeword keeps its full parity."""
    if not fec:
        return data
    data_units, parity = codeword(params, shift)
    return data + -(-data // data_units) * parity


def pack_profiles(profiles):
    """PROFILES value of four (shift, fec) pairs."""
    value = 0
    for number, (shift, fec) in enumerate(profiles):
        value |= (shift & 3 | (1 if fec else 0) << 2) << (4 * number)
    return value


class ProfileSet:
    """Gaps, rate shifts and FEC enables of the four profiles of one port."""

    __slots__ = ("gaps", "shifts", "fec")

    def __init__(self, gaps=(0, 0, 0, 0), shifts=(0, 0, 0, 0), fec=(0, 0, 0, 0)):
        self.gaps = list(gaps)
        self.shifts = list(shifts)
        self.fec = list(fec)

    def copy(self):
        return ProfileSet(self.gaps, self.shifts, self.fec)

    def figures(self):
        """(gap, shift, fec) of each profile."""
        return list(zip(self.gaps, self.shifts, self.fec))

    def plain(self):
        """No FEC and every shift 0, where every list is one of release 1.1."""
        return not any(self.fec) and not any(self.shifts)

    def __repr__(self):
        return f"ProfileSet(gaps={self.gaps}, shifts={self.shifts}, fec={self.fec})"


def _strobe_mask(strobe):
    return sum(0xFF << (8 * lane) for lane in range(4) if strobe >> lane & 1)


class ProfileTracker:
    """Follows the shadow profile set of every port through register writes, the set that a
    commit check takes in its cycle 1, and the active set from the list whose request took the
    commit.

    It answers the testbench's own questions (the rate at which an ONU fills a grant, the parity
    of a streamed burst, the list invariants); expected lists still come from the model.
    """

    def __init__(self, params):
        self.params = params
        self.reset()

    def reset(self):
        ports = self.params.num_ports
        self.shadow_gaps = [[0, 0, 0, 0] for _ in range(ports)]
        self.shadow_profiles = [0] * ports
        self.pending = [ProfileSet() for _ in range(ports)]
        self.armed = [[] for _ in range(ports)]
        self.active = [ProfileSet() for _ in range(ports)]
        self.check_end = None
        self.refused_writes = 0

    def shadow(self, port):
        value = self.shadow_profiles[port]
        return ProfileSet(self.shadow_gaps[port],
                          [value >> (4 * number) & 3 for number in range(NUM_PROFILES)],
                          [value >> (4 * number + 2) & 1 for number in range(NUM_PROFILES)])

    def write(self, address, data, strobe, cycle):
        """One register write whose handshakes complete in `cycle`."""
        address &= ~3
        mask = _strobe_mask(strobe)
        if address == regs.COMMIT:
            if self.check_end is not None and cycle < self.check_end:
                return
            self.check_end = cycle + self.check_cycles()
            for port in range(self.params.num_ports):
                if (data & mask) >> port & 1:
                    self.pending[port] = self.shadow(port)
                    self.armed[port].append((self.check_end, self.pending[port]))
            return
        if not regs.PORT_BASE <= address < regs.PORT_BASE + regs.PORT_STRIDE * self.params.num_ports:
            return
        port, offset = divmod(address - regs.PORT_BASE, regs.PORT_STRIDE)
        gaps = self.shadow_gaps[port]
        if offset in (regs.GAPS01, regs.GAPS23):
            first = 0 if offset == regs.GAPS01 else 2
            old = gaps[first] | gaps[first + 1] << 16
            new = (old & ~mask) | (data & mask)
            gaps[first], gaps[first + 1] = new & 0xFFFF, new >> 16 & 0xFFFF
        elif offset == PROFILES:
            new = (self.shadow_profiles[port] & ~mask) | (data & mask)
            largest = shift_max(self.params.variant)
            if any(new >> (4 * number) & 3 > largest for number in range(NUM_PROFILES)):
                self.refused_writes += 1
                return
            self.shadow_profiles[port] = new & 0xFFFF

    def check_cycles(self):
        return self.params.num_ports * (self.params.onus + 24)

    def take(self, port, context):
        """A streamed list of `port` computed from request `context`. A request that took a
        commit brings the set of the last check whose results appeared by its sync, because a
        later check may already run while that list is computed."""
        if context is not None and getattr(context, "commit", False):
            armed = [figures for end, figures in self.armed[port] if end <= context.sync_cycle]
            if armed:
                self.active[port] = armed[-1].copy()
            self.armed[port] = [(end, figures) for end, figures in self.armed[port]
                                if end > context.sync_cycle]
        return self.active[port]

    def plain(self, port):
        return self.active[port].plain()

    def shift(self, port, profile):
        return self.active[port].shifts[profile]

    def ploamu(self, port, profile):
        return ploamu_at(self.params, self.active[port].shifts[profile])

    def parity(self, port, profile, data):
        """Parity units of a burst of `data` units on active profile `profile`."""
        active = self.active[port]
        return fec_length(self.params, active.shifts[profile], active.fec[profile], data) - data
