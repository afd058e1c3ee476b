"""PI update cases worked out by hand from the specification."""

from dataclasses import dataclass, field

# Recommended settings, XGS-PON header: Sidle = 1/32, Kp = Ki = 1/16, H = 2, A = 3
REC = dict(idle_setpoint=0x0080, kp=0x0100, ki=0x0100, header=2)
FIELDS = ("integral", "demand", "epoch_mean", "epoch_count", "low", "probe", "caution", "fresh")


@dataclass
class PiCase:
    """One update: the PI fields before, the observation as raw sums (data, idle, frames),
    and the fields after with the case name and action."""
    title: str
    before: dict
    lo: int
    hi: int
    observation: tuple
    after: dict
    case: tuple
    freeze: int = 0
    settings: dict = field(default_factory=lambda: dict(REC))

    def state_before(self):
        return {name: self.before.get(name, 0) for name in FIELDS}

    def state_after(self):
        before = self.state_before()
        return {name: self.after.get(name, before[name]) for name in FIELDS}


def _settings(**changes):
    return {**REC, **changes}


CLEARED = dict(epoch_mean=0, epoch_count=0, probe=0)
CASES = []


def case(*args, **kwargs):
    CASES.append(PiCase(*args, **kwargs))


# Freeze and hold put demand and integral inside [lo, hi] and keep every other field
OPEN = dict(epoch_mean=700, epoch_count=3, low=0, probe=1, caution=2, fresh=1)
case("freeze below lo", dict(integral=50 << 8, demand=50, **OPEN), 100, 1000, (400, 0, 1),
     dict(integral=100 << 8, demand=100), ("freeze", "held"), freeze=1)
case("freeze above hi", dict(integral=2000 << 8, demand=2000, **OPEN), 100, 1000, (400, 200, 1),
     dict(integral=1000 << 8, demand=1000), ("freeze", "held"), freeze=1)
# A probing T-CONT frozen or held keeps its demand of hi, not its estimate E = 800
case("freeze during a probe keeps the maximum", dict(integral=800 << 8, demand=1000, **OPEN),
     100, 1000, (400, 0, 1), dict(demand=1000), ("freeze", "held"), freeze=1)
case("hold during a probe keeps the maximum", dict(integral=800 << 8, demand=1000, **OPEN),
     100, 1000, (0, 0, 1), dict(demand=1000), ("hold", "held"))
LOW_RUN = dict(epoch_mean=900, epoch_count=2, low=1, probe=0, caution=3, fresh=0)
case("hold, no units", dict(integral=2000 << 8, demand=2000, **LOW_RUN), 100, 1000, (0, 0, 1),
     dict(integral=1000 << 8, demand=1000), ("hold", "held"))
case("hold, frame count 0", dict(integral=2000 << 8, demand=2000, **LOW_RUN), 100, 1000,
     (400, 200, 0), dict(integral=1000 << 8, demand=1000), ("hold", "held"))

# Full: D = 1000 opens an epoch, n = 1 sets the mean, K = 2 not reached
case("full opens an epoch", dict(integral=1000 << 8, demand=1000), 100, 5000, (1000, 0, 1),
     dict(epoch_mean=1000, epoch_count=1), ("full", "held"))
# G = 4000 x 16384 >> 16 = 1000 over four frames
case("full over four frames", dict(integral=1000 << 8, demand=1000), 100, 5000, (4000, 0, 4),
     dict(epoch_mean=1000, epoch_count=1), ("full", "held"))
# held clamps the demand and the integral into [lo, hi]
case("full held clamps", dict(integral=6000 << 8, demand=6000), 100, 5000, (1000, 0, 1),
     dict(integral=5000 << 8, demand=5000, epoch_mean=1000, epoch_count=1), ("full", "held"))
# I = H inside an epoch is a pad: D = 998, mean 1000 + (-2 x 32768 >> 16) = 999, n = 2 = K
case("pad inside an epoch probes", dict(integral=1000 << 8, demand=1000, epoch_mean=1000,
                                        epoch_count=1), 100, 5000, (998, 2, 1),
     dict(demand=5000, probe=1, epoch_mean=999, epoch_count=2), ("full", "probe"))
# GPON pad of 5: D = 995, 1000 + floor(-5 x 32768 / 65536) = 1000 - 3 = 997
case("GPON pad inside an epoch", dict(integral=1000 << 8, demand=1000, epoch_mean=1000,
                                      epoch_count=1), 100, 5000, (995, 5, 1),
     dict(demand=5000, probe=1, epoch_mean=997, epoch_count=2), ("full", "probe"),
     settings=_settings(header=5))

# Thresholds: D = 1004 against a mean of 1000; K = 2 << caution, or 2 << max(caution - 1, 0)
# with fresh. Means: n = 2 +2, n = 3 and 4 +1, n = 7, 8, 15 and 16 +0. A probe starts at hi
# for caution 0, else at max(E, D) = 1004 times 8, 4 or 2: 8032 capped at 5000, 4016, 2008
BASE = dict(integral=1000 << 8, demand=1000, epoch_mean=1000)
for caution, fresh, count, mean, demand in (
        (0, 0, 1, 1002, 5000), (1, 0, 2, 1001, None), (1, 0, 3, 1001, 5000),
        (2, 0, 6, 1000, None), (2, 0, 7, 1000, 4016), (3, 0, 14, 1000, None),
        (3, 0, 15, 1000, 2008), (3, 1, 6, 1000, None), (3, 1, 7, 1000, 2008),
        (2, 1, 2, 1001, None), (2, 1, 3, 1001, 4016), (1, 1, 1, 1002, 5000),
        (0, 1, 1, 1002, 5000)):
    after = dict(epoch_mean=mean, epoch_count=count + 1)
    if demand is not None:
        after.update(probe=1, demand=demand)
    case(f"threshold caution {caution} fresh {fresh} reading {count + 1}",
         dict(BASE, epoch_count=count, caution=caution, fresh=fresh), 100, 5000, (1004, 0, 1),
         after, ("full", "held" if demand is None else "probe"))
case("first reading of an epoch", dict(integral=1000 << 8, demand=1000), 100, 5000,
     (1004, 0, 1), dict(epoch_mean=1004, epoch_count=1), ("full", "held"))
# A probe whose reading falls short keeps its demand: G = 1004 < 5000 - 312; the integral is
# held, clamped to hi << 8
case("probe continues", dict(integral=6000 << 8, demand=5000, epoch_mean=1000, epoch_count=1,
                             probe=1, caution=3), 100, 5000, (1004, 0, 1),
     dict(integral=5000 << 8, epoch_mean=1002, epoch_count=2), ("full", "probe"))
# epoch_count saturates at 31: n = 31, RECIP[31] = 2114, 310 x 2114 >> 16 = 9
case("full at 31 readings", dict(integral=2000 << 8, demand=5000, epoch_mean=2000,
                                 epoch_count=31, probe=1), 100, 5000, (2310, 0, 1),
     dict(epoch_mean=2009), ("full", "probe"))

# Probe start at caution 0: hi whatever E, here 20000 against 16 x 1000; n = 2 = K
START_0 = dict(integral=1000 << 8, demand=1000, epoch_mean=1000, epoch_count=1)
for hi in (20000, 1200):
    case(f"probe start at caution 0, hi {hi}", START_0, 100, hi, (1000, 0, 1),
         dict(demand=hi, probe=1, epoch_count=2), ("full", "probe"))
# Caution 1, K = 4: E = 400 over D = 390, 400 << 3 = 3200; mean 400 + floor(-163840 / 65536)
# = 397
START_1 = dict(integral=400 << 8, demand=400, epoch_mean=400, epoch_count=3, caution=1)
case("probe start at caution 1", START_1, 100, 5000, (390, 0, 1),
     dict(demand=3200, probe=1, epoch_mean=397, epoch_count=4), ("full", "probe"))
case("probe start at caution 1 capped at hi", START_1, 100, 3000, (390, 0, 1),
     dict(demand=3000, probe=1, epoch_mean=397, epoch_count=4), ("full", "probe"))
# Caution 2, K = 8: D = 620 over E = 600, 620 << 2 = 2480; mean 600 + (163840 >> 16) = 602
START_2 = dict(integral=600 << 8, demand=600, epoch_mean=600, epoch_count=7, caution=2)
case("probe start at caution 2", START_2, 100, 5000, (620, 0, 1),
     dict(demand=2480, probe=1, epoch_mean=602, epoch_count=8), ("full", "probe"))
case("probe start at caution 2 capped at hi", START_2, 100, 2000, (620, 0, 1),
     dict(demand=2000, probe=1, epoch_mean=602, epoch_count=8), ("full", "probe"))
# Caution 3, K = 16: E = 1500 over D = 1480, 1500 << 1 = 3000; mean 1500 + floor(-81920 /
# 65536) = 1498
START_3 = dict(integral=1500 << 8, demand=1500, epoch_mean=1500, epoch_count=15, caution=3)
case("probe start at caution 3", START_3, 100, 5000, (1480, 0, 1),
     dict(demand=3000, probe=1, epoch_mean=1498, epoch_count=16), ("full", "probe"))
case("probe start at caution 3 capped at hi", START_3, 100, 2500, (1480, 0, 1),
     dict(demand=2500, probe=1, epoch_mean=1498, epoch_count=16), ("full", "probe"))

# Probe escalation: demand 1600 doubles when G >= 1600 - 100 = 1500. n = 3, RECIP[3] = 21845:
# 600 x 21845 >> 16 = 199, 498 x 21845 >> 16 = 165, 499 x 21845 >> 16 = 166
ESCALATE = dict(integral=1000 << 8, demand=1600, epoch_mean=1000, epoch_count=2, probe=1,
                caution=2)
case("probe escalates at G = demand", ESCALATE, 100, 5000, (1600, 0, 1),
     dict(demand=3200, epoch_mean=1199, epoch_count=3), ("full", "probe"))
# G = 1500 with a pad of 2, so D = 1498 lies below the bound and only G reaches it
case("probe escalates at G = demand - demand / 16", ESCALATE, 100, 5000, (1498, 2, 1),
     dict(demand=3200, epoch_mean=1165, epoch_count=3), ("full", "probe"))
case("probe keeps its demand one below the bound", ESCALATE, 100, 5000, (1499, 0, 1),
     dict(epoch_mean=1166, epoch_count=3), ("full", "probe"))
# 3200 doubles to 6400, capped at 5000; 2200 x 21845 >> 16 = 733
case("probe escalation capped at hi", dict(ESCALATE, demand=3200), 100, 5000, (3200, 0, 1),
     dict(demand=5000, epoch_mean=1733, epoch_count=3), ("full", "probe"))

# Epoch ending a long probe: G = 5000, I = 3000, D = 2000; n = 5, 500 x 13107 >> 16 = 99,
# r = 1599 and n > K + 2 = 4: T(1599) = 1599 + (128 x 1599 >> 12) + 3 = 1599 + 49 + 3 = 1651
PROBED = dict(integral=1000 << 8, demand=5000, epoch_mean=1500, epoch_count=4, probe=1)
case("probe snap", PROBED, 100, 5000, (2000, 3000, 1),
     dict(integral=1651 << 8, demand=1651, fresh=1, **CLEARED), ("epoch", "snap"))
case("GPON probe snap", PROBED, 100, 5000, (2000, 3000, 1),
     dict(integral=1654 << 8, demand=1654, fresh=1, **CLEARED), ("epoch", "snap"),
     settings=_settings(header=5))
case("probe snap clamps to hi", PROBED, 100, 1600, (2000, 3000, 1),
     dict(integral=1600 << 8, demand=1600, fresh=1, **CLEARED), ("epoch", "snap"))
case("probe snap clamps to lo", PROBED, 1700, 5000, (2000, 3000, 1),
     dict(integral=1700 << 8, demand=1700, fresh=1, **CLEARED), ("epoch", "snap"))
# caution 3 with fresh: K = 8, n = 7 is not above K + 2, but 500 x 9362 >> 16 = 71, r = 1571,
# T = 1571 + 49 + 3 = 1623 > 1000 + 250, a rise
case("fresh probe snap keeps caution", dict(PROBED, epoch_count=6, caution=3, fresh=1), 100, 5000,
     (2000, 3000, 1), dict(integral=1623 << 8, demand=1623, **CLEARED), ("epoch", "snap"))

# Epoch ending a short probe: D = 1200 = r, n = 4 = K + 2, no snap. E = 1000,
# e = (128 x 1000 >> 12) + 3 - (1000 - 1200) = 31 + 3 + 200 = 234, Kpn = Kin = 1024,
# P = 239616 >> 12 = 58, u = 1058, integral += 239616 >> 4 = 14976
SHORT = dict(integral=1000 << 8, demand=5000, epoch_mean=1200, epoch_count=3, probe=1)
case("short probe raises caution", SHORT, 100, 5000, (1200, 3800, 1),
     dict(integral=256000 + 14976, demand=1058, caution=1, **CLEARED),
     ("epoch", "pi", "inside_integrate"))
# caution 3 stays 3: K = 16, n = 18 = K + 2; Kpn = min(18 x 256, 4096) = 4096, P = 234,
# integral += 4096 x 234 >> 4 = 59904
case("short probe at caution 3", dict(SHORT, epoch_count=17, caution=3), 100, 5000,
     (1200, 3800, 1), dict(integral=256000 + 59904, demand=1234, **CLEARED),
     ("epoch", "pi", "inside_integrate"))
# fresh, caution 3: K = 8, n = 6 < K + 2; Kpn = 1536, P = 359424 >> 12 = 87, += 22464
case("short probe clears fresh", dict(SHORT, epoch_count=5, caution=3, fresh=1), 100, 5000,
     (1200, 3800, 1), dict(integral=256000 + 22464, demand=1087, fresh=0, **CLEARED),
     ("epoch", "pi", "inside_integrate"))

# Epoch ending a short probe that found a rise: E = 1000, D = 1400, n = 4 = K + 2 with
# K = 2; mean 1200 + (200 x 16384 >> 16) = 1250 = r, T(r) = 1250 + (128 x 1250 >> 12) + 3 =
# 1250 + 39 + 3 = 1292 > 1000 + 250, so it snaps: demand 1292, fresh 1, caution kept
case("short probe that found a rise snaps", SHORT, 100, 5000, (1400, 3600, 1),
     dict(integral=1292 << 8, demand=1292, fresh=1, **CLEARED), ("epoch", "snap"))
# The same epoch with D = 1236: r = 1200 + (36 x 16384 >> 16) = 1209, T = 1209 + 37 + 3 =
# 1249, not above 1250, so the PI with n = 4: e = 31 + 3 - (1000 - 1209) = 243, Kpn = Kin =
# 1024, P = 243 x 1024 >> 12 = 60, demand 1060, integral 256000 + (243 x 1024 >> 4) = 271552
case("short probe below a quarter's rise takes the PI", SHORT, 100, 5000, (1236, 3764, 1),
     dict(integral=271552, demand=1060, caution=1, fresh=0, **CLEARED), ("epoch", "pi"))
# Epoch without a probe: D = 940, n = 3, 60 x 21845 >> 16 = 19, r = 899;
# e = 31 + 3 - (1000 - 899) = -67, Kpn = Kin = 768, P = floor(-51456 / 4096) = -13, u = 987,
# integral += -51456 >> 4 = -3216; caution kept, fresh cleared
case("epoch weight 3", dict(integral=1000 << 8, demand=1000, epoch_mean=880, epoch_count=2,
                            caution=1, fresh=1), 100, 5000, (940, 100, 1),
     dict(integral=256000 - 3216, demand=987, fresh=0, **CLEARED),
     ("epoch", "pi", "inside_integrate"))
# I = H + 1 ends an epoch: D = 997, n = 2, 1000 + floor(-3 x 32768 / 65536) = 998;
# e = 31 + 3 - 2 = 32, Kpn = 512, P = 4, integral += 16384 >> 4 = 1024
case("idle of one header and one unit ends the epoch",
     dict(integral=1000 << 8, demand=1000, epoch_mean=1000, epoch_count=1), 100, 5000,
     (997, 3, 1), dict(integral=256000 + 1024, demand=1004, **CLEARED),
     ("epoch", "pi", "inside_integrate"))
# n at 31 with Kp = Ki = 1/64: D = 2310, r = 2009; e = 62 + 3 + 9 = 74, Kpn = 31 x 64 = 1984,
# P = 146816 >> 12 = 35, u = 2035, integral += 146816 >> 4 = 9176
case("epoch weight 31", dict(integral=2000 << 8, demand=2000, epoch_mean=2000, epoch_count=31),
     100, 5000, (2310, 100, 1), dict(integral=512000 + 9176, demand=2035, **CLEARED),
     ("epoch", "pi", "inside_integrate"), settings=_settings(kp=0x0040, ki=0x0040))

# Weighted gains capped at 4096: D = 3000 = r, n = 5, E = 3000, e = 93 + 3 = 96
EVEN = dict(integral=3000 << 8, demand=3000, epoch_mean=3000, epoch_count=4)
# Kpn = min(5 x 1024, 4096) = 4096, P = 96; Kin = 5 x 768 = 3840, += 368640 >> 4 = 23040
case("Kpn capped", EVEN, 100, 5000, (3000, 200, 1),
     dict(integral=768000 + 23040, demand=3096, **CLEARED), ("epoch", "pi", "inside_integrate"),
     settings=_settings(kp=0x0400, ki=0x0300))
# Kpn = 3840, P = 368640 >> 12 = 90; Kin = 4096, += 24576
case("Kin capped", EVEN, 100, 5000, (3000, 200, 1),
     dict(integral=768000 + 24576, demand=3090, **CLEARED), ("epoch", "pi", "inside_integrate"),
     settings=_settings(kp=0x0300, ki=0x0400))
# weight 1 caps a gain above 1.0 as well
case("gains above one capped at weight 1", dict(integral=3000 << 8, demand=3000), 100, 5000,
     (3000, 200, 1), dict(integral=768000 + 24576, demand=3096), ("plain", "pi", "inside_integrate"),
     settings=_settings(kp=0x2000, ki=0x2000))

# Low: E = 2000, D = 1200, 4800 < 6000. e = 62 + 3 - 800 = -735, P = floor(-188160 / 4096)
# = -46, u = 1954, integral += -188160 >> 4 = -11760
case("first low reading", dict(integral=2000 << 8, demand=2000, epoch_mean=777), 100, 5000,
     (1200, 800, 1), dict(integral=512000 - 11760, demand=1954, low=1, epoch_count=1,
                          epoch_mean=1200), ("low", "pi", "inside_integrate"))
# 4 x 1499 = 5996 < 6000: low; e = -436, P = -28, integral += -6976
case("low just below three quarters", dict(integral=2000 << 8, demand=2000), 100, 5000,
     (1499, 501, 1), dict(integral=512000 - 6976, demand=1972, low=1, epoch_count=1,
                          epoch_mean=1499), ("low", "pi", "inside_integrate"))
# 4 x 1500 = 6000 is not below: plain, e = -435, P = -28, integral += -6960
case("three quarters is not low", dict(integral=2000 << 8, demand=2000), 100, 5000,
     (1500, 500, 1), dict(integral=512000 - 6960, demand=1972), ("plain", "pi", "inside_integrate"))
# Second low: E = 500240 >> 8 = 1954, D = 1100; n = 2, 1200 + (-100 x 32768 >> 16) = 1150,
# T(1150) = 1150 + 35 + 3 = 1188
AFTER_LOW = dict(integral=500240, demand=1954, low=1, epoch_count=1, epoch_mean=1200)
case("second low reading snaps", AFTER_LOW, 100, 5000, (1100, 854, 1),
     dict(integral=1188 << 8, demand=1188, low=0, **CLEARED), ("low", "snap"))
case("GPON second low reading snaps", AFTER_LOW, 100, 5000, (1100, 854, 1),
     dict(integral=1191 << 8, demand=1191, low=0, **CLEARED), ("low", "snap"),
     settings=_settings(header=5))
# A low run ended by a reading that is not low: plain, e = 65 - 100 = -35, P = -3, += -560
LOW_ONE = dict(integral=2000 << 8, demand=2000, low=1, epoch_count=1, epoch_mean=1200)
case("low run then plain", LOW_ONE, 100, 5000, (1900, 100, 1),
     dict(integral=512000 - 560, demand=1997, low=0, **CLEARED), ("plain", "pi", "inside_integrate"))
# A fully used reading after a low run opens an epoch: D = 2000, n = 1
case("low run then full", LOW_ONE, 100, 5000, (2000, 0, 1),
     dict(low=0, epoch_count=1, epoch_mean=2000), ("full", "held"))
# A pad after a low run is fully used and opens an epoch: D = 1998, n = 1
case("pad after a low run opens an epoch", LOW_ONE, 100, 5000, (1998, 2, 1),
     dict(low=0, epoch_count=1, epoch_mean=1998), ("full", "held"))

# Low run of D = 0 with G = I = E: the new mean 0 snaps at K, here 2 at caution 0, to
# T(0) = A = 3 with lo = 0
ZERO_RUN = dict(integral=1000 << 8, demand=1000, low=1, epoch_count=1, epoch_mean=0)
case("zero low run snaps at 2 at caution 0", ZERO_RUN, 0, 5000, (0, 1000, 1),
     dict(integral=3 << 8, demand=3, low=0, **CLEARED), ("low", "snap"))
# Caution 2, K = 8, so n = 2 takes the PI with D = 0 and weight 1: e = 31 + 3 - 1000 = -966,
# P = floor(-247296 / 4096) = -61, u = 939, integral += -247296 >> 4 = -15456
case("zero low run at caution 2 continues at 2", dict(ZERO_RUN, caution=2), 0, 5000,
     (0, 1000, 1), dict(integral=256000 - 15456, demand=939, epoch_count=2),
     ("low", "pi", "inside_integrate"))
# A run of 1 then 0 has the mean 1 + floor(-32768 / 65536) = 0, so it waits for K as well
case("low run whose mean floors to 0 continues at 2",
     dict(ZERO_RUN, epoch_mean=1, caution=2), 0, 5000, (0, 1000, 1),
     dict(integral=256000 - 15456, demand=939, epoch_mean=0, epoch_count=2),
     ("low", "pi", "inside_integrate"))
# E = 900, n = 7 < 8: e = 28 + 3 - 900 = -869, P = floor(-222464 / 4096) = -55, u = 845,
# integral += -222464 >> 4 = -13904
ZERO_LATE = dict(ZERO_RUN, integral=900 << 8, demand=900, caution=2)
case("zero low run at caution 2 continues at 7", dict(ZERO_LATE, epoch_count=6), 0, 5000,
     (0, 900, 1), dict(integral=230400 - 13904, demand=845, epoch_count=7),
     ("low", "pi", "inside_integrate"))
case("zero low run at caution 2 snaps at 8", dict(ZERO_LATE, epoch_count=7), 0, 5000,
     (0, 900, 1), dict(integral=3 << 8, demand=3, low=0, **CLEARED), ("low", "snap"))
# Mean 400 + (-100 x 32768 >> 16) = 350 is not 0, so the run snaps at 2 whatever K:
# T(350) = 350 + (44800 >> 12) + 3 = 363
RUN = dict(integral=1000 << 8, demand=1000, low=1, epoch_count=1, epoch_mean=400)
case("low run with data at caution 2 snaps at 2", dict(RUN, caution=2), 0, 5000, (300, 700, 1),
     dict(integral=363 << 8, demand=363, low=0, **CLEARED), ("low", "snap"))
# A low snap with fresh raises caution and clears fresh
case("fresh low snap raises caution 1", dict(RUN, caution=1, fresh=1), 0, 5000, (300, 700, 1),
     dict(integral=363 << 8, demand=363, low=0, caution=2, fresh=0, **CLEARED), ("low", "snap"))
# Caution 3 with fresh: K = 8 from the fields before the update, so n = 8 of D = 0 snaps to
# T(0) = 3, clamped to lo = 100; caution stays 3
case("fresh low snap at caution 3", dict(ZERO_RUN, epoch_count=7, caution=3, fresh=1), 100,
     5000, (0, 1000, 1),
     dict(integral=100 << 8, demand=100, low=0, caution=3, fresh=0, **CLEARED), ("low", "snap"))

# Plain: E = 7500, D = 7400, e = 234 + 3 - 100 = 137, P = 8, integral += 2192
PLAIN = dict(integral=7500 << 8, demand=7500)
case("plain", PLAIN, 500, 10000, (7400, 600, 1), dict(integral=1920000 + 2192, demand=7508),
     ("plain", "pi", "inside_integrate"))
# GPON: e = 234 + 6 - 100 = 140, P = 8, += 2240
case("GPON plain", PLAIN, 500, 10000, (7400, 600, 1), dict(integral=1920000 + 2240, demand=7508),
     ("plain", "pi", "inside_integrate"), settings=_settings(header=5))
# A pad with no epoch open is fully used: D = 7400 opens an epoch, K = 2 not reached
case("pad outside an epoch opens one", PLAIN, 500, 10000, (7400, 2, 1),
     dict(epoch_mean=7400, epoch_count=1), ("full", "held"))
# One unit above a pad is idle: plain, e = 234 + 3 - 100 = 137 as for the plain case
case("one unit above a pad is plain", PLAIN, 500, 10000, (7400, 3, 1),
     dict(integral=1920000 + 2192, demand=7508), ("plain", "pi", "inside_integrate"))

# Jump: E = lo = 100, E + (E >> 2) + A = 128, so D = 129 probes at the first reading and
# D = 128 holds
JUMP = dict(integral=100 << 8, demand=100)
case("jump probes at once", JUMP, 100, 2000, (129, 0, 1),
     dict(demand=2000, probe=1, epoch_mean=129, epoch_count=1), ("full", "probe"))
case("no jump at the bound", JUMP, 100, 2000, (128, 0, 1),
     dict(epoch_mean=128, epoch_count=1), ("full", "held"))
# The floor: E = 100 <= lo + A = 97 + 3 jumps, E = 100 > 96 + 3 holds whatever D
case("jump at the floor's top", JUMP, 97, 2000, (1000, 0, 1),
     dict(demand=2000, probe=1, epoch_mean=1000, epoch_count=1), ("full", "probe"))
case("no jump above the floor", JUMP, 96, 2000, (1000, 0, 1),
     dict(epoch_mean=1000, epoch_count=1), ("full", "held"))
# GPON: A = 6, floor 106, bound 131; a pad of 5 with D = 132 jumps
case("GPON jump on a pad", JUMP, 100, 2000, (132, 5, 1),
     dict(demand=2000, probe=1, epoch_mean=132, epoch_count=1), ("full", "probe"),
     settings=_settings(header=5))
# E = 0 after a fall to lo = 0: a poll of 50 that the ONU fills probes
case("jump from a demand of 0", dict(integral=0, demand=0), 0, 50, (50, 0, 1),
     dict(demand=50, probe=1, epoch_mean=50, epoch_count=1), ("full", "probe"))

# Jump at caution > 0: E = lo = 100, D = 300 > 128 with K not reached at n = 1, and D over E
# sizes the probe: 300 << 3 = 2400 capped at 2000, 300 << 2 = 1200, 300 << 1 = 600
for caution, demand in ((1, 2000), (2, 1200), (3, 600)):
    case(f"jump probes at caution {caution}", dict(JUMP, caution=caution), 100, 2000, (300, 0, 1),
         dict(demand=demand, probe=1, epoch_mean=300, epoch_count=1), ("full", "probe"))

# Clamps and integration
# E = 1000, D = 1000, e = 34, P = 2, u = 1002 > hi with e > 0: no integration
case("above hi, e > 0 holds the integral", dict(integral=1000 << 8, demand=1000), 100, 1000,
     (1000, 100, 1), dict(demand=1000), ("plain", "pi", "above"))
# E = 1200 > hi, D = 900 (3600 is not below 3600), e = 37 + 3 - 300 = -260, P = -17,
# u = 1183 > hi with e < 0: integral += 4096 x -260 >> 4 = -66560
case("above hi, e < 0 integrates", dict(integral=1200 << 8, demand=1000), 100, 1000,
     (900, 300, 1), dict(integral=307200 - 66560, demand=1000),
     ("plain", "pi", "above_integrate"), settings=_settings(ki=0x1000))
# E = 900 < lo, D = 1100, e = 28 + 3 + 200 = 231, P = 14, u = 914 < lo with e > 0:
# integral += 4096 x 231 >> 4 = 59136
case("below lo, e > 0 integrates", dict(integral=900 << 8, demand=1000), 1000, 5000,
     (1100, 100, 1), dict(integral=230400 + 59136, demand=1000),
     ("plain", "pi", "below_integrate"), settings=_settings(ki=0x1000))
# E = 1010, D = 800, e = 31 + 3 - 210 = -176, P = -11, u = 999 < lo with e < 0: held
case("below lo, e < 0 holds the integral", dict(integral=1010 << 8, demand=1010), 1000, 5000,
     (800, 100, 1), dict(demand=1000), ("plain", "pi", "below"))
# Kp = 0: u = E = 999 inside, integral 255744 + 8704 clamped to hi << 8
case("integral clamped to hi", dict(integral=999 << 8, demand=999), 100, 1000, (999, 100, 1),
     dict(integral=1000 << 8), ("plain", "pi", "inside_integrate"),
     settings=_settings(kp=0, ki=0x1000))
# Kp = 0: E = 1001, D = 900, e = -67, integral 256256 - 17152 clamped to lo << 8
case("integral clamped to lo", dict(integral=1001 << 8, demand=1001), 1000, 5000, (900, 100, 1),
     dict(integral=1000 << 8), ("plain", "pi", "inside_integrate"),
     settings=_settings(kp=0, ki=0x1000))

# Error at its extremes: 24 bits hold it. Largest: Sidle = 0xFFFF, E = 65535, D = 65532,
# e = (65535 x 65535 >> 12) + 3 - 3 = 1048544, Kpn capped at 4096: u far above hi
TOP = dict(integral=65535 << 8, demand=65535)
case("largest error", TOP, 0, 65535, (65532, 3, 1), dict(), ("plain", "pi", "above"),
     settings=_settings(idle_setpoint=0xFFFF, kp=0xFFFF, ki=0))
# Smallest: Sidle = 0, E = 65535, D = 0 (low), e = 3 - 65535 = -65532, P = -65532, u = 3,
# integral += 4096 x -65532 >> 4 = -16776192, leaving 768
case("smallest error", TOP, 0, 65535, (0, 65535, 1),
     dict(integral=768, demand=3, low=1, epoch_count=1, epoch_mean=0),
     ("low", "pi", "inside_integrate"), settings=_settings(idle_setpoint=0, kp=0x1000, ki=0x1000))
