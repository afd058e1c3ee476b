"""Burst charges of one ONU."""

from . import fec


class OnuBurst:
    """One ONU's profile in force and its running data total ``d_o`` in one computation."""

    def __init__(self, variant, profile, gap, shift, fec_on, ploam):
        self.variant = variant
        self.profile = profile
        self.gap = gap
        self.shift = shift
        self.fec = int(bool(fec_on))
        self.ploam = ploam
        self.ploamu = fec.ploamu(variant, shift)
        self.first = fec.first_data(variant, shift, ploam)
        self.total = self.first

    def length(self, data):
        return fec.length(self.variant, self.shift, self.fec, data)

    def fit(self, room):
        return fec.fit(self.variant, self.shift, self.fec, room)

    def open(self):
        return fec.open_charge(self.variant, self.shift, self.fec, self.gap, self.ploam)

    def cost(self, grant):
        return fec.cost(self.variant, self.shift, self.fec, self.total, grant)

    def afford(self, allowance):
        return fec.afford(self.variant, self.shift, self.fec, self.total, allowance)

    def grow(self, grant):
        self.total += grant

    def record_offset(self, placed):
        return fec.record_offset(self.variant, self.shift, self.fec, placed)

    @property
    def factor(self):
        return fec.cost_factor(self.variant, self.fec)

    def __repr__(self):
        return (f"OnuBurst(profile={self.profile}, gap={self.gap}, s={self.shift}, fec={self.fec}, "
                f"ploam={self.ploam}, d={self.total})")


class PlainCharge:
    """Charges without FEC, from a function that gives an ONU's gap and PLOAMu."""

    def __init__(self, charge, onu):
        self.charge = charge
        self.onu = onu

    def open(self):
        return self.charge(self.onu)

    def cost(self, grant):
        return grant

    def afford(self, allowance):
        return allowance

    def grow(self, grant):
        pass
