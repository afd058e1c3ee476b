"""Scheduling engine pipeline against an independent computation model."""

import random
from collections import Counter

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

import pi_ref

# Fixed latencies of the surrounding units
RAM_LATENCY = 2
OBS_LATENCY = 4
FC_READ_LATENCY = 4
FC_COLUMNS = 32

# Variant figures: FRAME, MAX_GRANT, PLOAMU
VARIANTS = {0: (38880, 16383, 12), 1: (19440, 19440, 13)}

# FEC codeword data K, parity P and weight cost COST of the variant, from Burst profiles and FEC
FEC_FIGURES = {0: (54, 8, 38), 1: (239, 16, 17)}
RECORDS_PER_FRAME = 512
UNIT_MAX = 0xFFFF

# Slot operations
SLOT_SLA_READ, SLOT_SLA_WRITE, SLOT_STATE_READ, SLOT_STATE_WRITE = range(4)
SLOT_STATS_READ, SLOT_STATS_TAKE, SLOT_STATS_CLEAR = range(4, 7)

# Grant bound of a slot outside an in-flight hold, plus the longest hold
SLOT_GRANT_LIMIT = 16
SLOT_HOLD_LIMIT = 24

# Packed layouts, (name, width) from bit 0 upwards
SLA_FIELDS = (("weight", 8), ("maximum", 16), ("nonassured", 16), ("assured", 16),
              ("fixed_size", 16), ("fixed_interval", 3), ("reporting", 1), ("onu", 8),
              ("alloc_id", 14), ("active", 1), ("channel_valid", 1), ("channel", 6))
STATE_FIELDS = (("last_grant", 16), ("dbru_age", 4), ("dbru_seq", 4), ("deficit_be", 24),
                ("deficit_na", 24), ("carry", 16), ("countdown", 3), ("demand", 16),
                ("integral", 24), ("valid", 1), ("unserved", 16), ("poll_countdown", 8),
                ("remaining", 24), ("cycle_granted", 20), ("caution", 2), ("probe", 1),
                ("fresh", 1), ("carry_age", 3), ("fc_backlog", 16), ("fc_last", 1),
                ("fc_cycle", 1), ("fc_edge", 1), ("rate_shift", 2), ("rescale_hold", 1),
                ("lp_last", 1), ("lp_prior", 1), ("lp_cycle", 1), ("awake_cycle", 1),
                ("lp_edge", 1), ("epoch_mean", 16), ("epoch_count", 5), ("low", 1))
# PI fields of the state, as the PI reference keeps them
PI_NAMES = ("integral", "demand", "epoch_mean", "epoch_count", "low", "probe", "caution",
            "fresh")
DEFICIT_W = 24
DEFICIT_MAX = (1 << (DEFICIT_W - 1)) - 1
DEFICIT_MIN = -(1 << (DEFICIT_W - 1))
CYCLE_MAX = (1 << 20) - 1
AGE_MAX = 15
CARRY_WINDOW = 8
SEQ_MOD = 16
OCCUPANCY_W = 24
STATS_MASK = (1 << 48) - 1
STATS_LANE_W = 64
FIGURE_MASK = (1 << 32) - 1
RECORD_FIELDS = (("alloc_id", 14), ("start", 16), ("size", 16), ("dbru", 1), ("ploam", 1),
                 ("profile", 2))
CFG_FIELDS = (("wake_threshold", 16), ("sleep_log2", 3), ("doze_log2", 3), ("probe_size", 16),
              ("surplus_reserve", 10), ("fec0", 1), ("fec1", 1), ("fec2", 1), ("fec3", 1),
              ("shift0", 2), ("shift1", 2), ("shift2", 2), ("shift3", 2),
              ("gap0", 16), ("gap1", 16), ("gap2", 16), ("gap3", 16),
              ("stale_limit", 4), ("poll_interval", 8), ("poll_size", 16), ("ki", 16),
              ("kp", 16), ("idle_setpoint", 16),
              ("cycle_log2", 2), ("enable", 1))
CFG_W = sum(width for _, width in CFG_FIELDS)
REQUEST_FIELDS = (("cfg", CFG_W), ("spill", 16), ("quiet_end", 16), ("quiet_start", 16),
                  ("assured_scale", 17), ("commit", 1), ("opens_cycle", 1), ("frame", 16),
                  ("port", 4), ("late", 1))


def pack(fields, values):
    word, shift = 0, 0
    for name, width in fields:
        word |= (values.get(name, 0) & ((1 << width) - 1)) << shift
        shift += width
    return word


def unpack(fields, word):
    values, shift = {}, 0
    for name, width in fields:
        values[name] = (word >> shift) & ((1 << width) - 1)
        shift += width
    return values


def recip(n):
    return 0 if n == 0 else 65536 // n


def clamp(value, low, high):
    return min(max(value, low), high)


def quiet_length(req):
    """Units of the frame in the spill or the window, a unit in both counted once."""
    region = set(range(req["spill"])) | set(range(req["quiet_start"], req["quiet_end"]))
    return len(region)


def new_state():
    return {name: 0 for name, _ in STATE_FIELDS}


def unpack_stats(word):
    """Granted, used and idle counters of a statistics entry, checking the zero bits."""
    fields = []
    for lane in range(3):
        value = (word >> (STATS_LANE_W * lane)) & ((1 << STATS_LANE_W) - 1)
        assert value <= STATS_MASK, f"statistics lane {lane} has bits above bit 47"
        fields.append(value)
    assert word >> (3 * STATS_LANE_W) == 0, "statistics entry has bits above its third lane"
    return tuple(fields)


def sat(value):
    return clamp(value, DEFICIT_MIN, DEFICIT_MAX)


def encoded(state):
    """State entry as read back, signed deficits in two's complement."""
    word = dict(state)
    for name in ("deficit_na", "deficit_be"):
        word[name] &= (1 << DEFICIT_W) - 1
    return word


class EngineModel:
    """Estimate, layout and placement of one port, written from the interface specification."""

    def __init__(self, variant, tconts, onus):
        self.frame, max_grant, self.ploamu = VARIANTS[variant]
        self.codeword, self.parity, self.fec_cost = FEC_FIGURES[variant]
        self.split = max_grant - self.ploamu
        self.header = pi_ref.HEADER_UNITS[variant]
        self.tconts = tconts
        self.onus = onus
        self.state = [new_state() for _ in range(tconts)]
        self.start = 0
        self.onu_start = 0
        self.bank = 0
        self.trimmed = 0
        self.partial = 0
        self.starved = 0
        self.fewer = 0
        self.aged = 0
        self.tier_start = {"na": 0, "be": 0}
        self.tier_charges = {"na": 0, "be": 0}
        self.rounds = 0
        self.takings = 0
        self.later_given = 0
        self.returned = 0
        self.unserved = 0
        self.stats = [(0, 0, 0)] * tconts
        self.sums = (0, 0, 0)
        self.fresh = 0
        self.new_reports = 0
        self.bindings = {}
        self.fc_frames = 0
        self.fc_late = 0
        self.fc_held = 0
        self.fc_kept = 0
        self.fc_short = 0
        self.pi_cases = Counter()

    def pi_update(self, st, low, high, obs, frames, cfg):
        """The PI update of the bit-exact PI reference."""
        served, idle = pi_ref.averages(obs["data"] + obs["idle"], obs["idle"], frames)
        state = pi_ref.PiState(**{name: st[name] for name in PI_NAMES})
        state, case = pi_ref.pi_update(state, low, high, served, idle, obs["invalid"],
                                       cfg["idle_setpoint"], cfg["kp"], cfg["ki"], self.header)
        st.update({name: getattr(state, name) for name in PI_NAMES})
        self.pi_cases[case.name, case.action] += 1

    def reported_demand(self, st, entry, report, initialized, low, high, req):
        """Follow the report entry and take a fresh report's demand."""
        seq, occupancy = report
        if initialized:
            st.update(dbru_seq=seq, dbru_age=AGE_MAX, remaining=0)
        elif seq != st["dbru_seq"]:
            st.update(dbru_seq=seq, dbru_age=0, remaining=occupancy)
            self.new_reports += 1
        elif req["opens_cycle"]:
            st["dbru_age"] = min(st["dbru_age"] + 1, AGE_MAX)
        if entry["reporting"] and st["dbru_age"] < req["cfg"]["stale_limit"]:
            st["demand"] = clamp(st["remaining"], low, high)
            st["integral"] = st["demand"] << 8
            st.update(epoch_count=0, epoch_mean=0, low=0, probe=0, fresh=0)
            self.fresh += 1

    def add_stats(self, req, obs):
        """Statistics of a pass that opens a DBA cycle, from the state as the pass reads it."""
        if not req["opens_cycle"]:
            self.sums = (0, 0, 0)
            return
        used_sum = idle_sum = 0
        for index in range(self.tconts):
            st = self.state[index]
            granted = st["cycle_granted"] if st["valid"] else 0
            used, idle = obs[index]["data"], obs[index]["idle"]
            old = self.stats[index]
            self.stats[index] = ((old[0] + granted) & STATS_MASK, (old[1] + used) & STATS_MASK,
                                 (old[2] + idle) & STATS_MASK)
            used_sum += used
            idle_sum += idle
        self.sums = (1, used_sum & FIGURE_MASK, idle_sum & FIGURE_MASK)

    def compute(self, req, sla, obs, frames, onu_cfg, reports=None, calendar=None):
        """Return the list figures and the records by slot."""
        if reports is None:
            reports = [(0, 0)] * self.tconts
        fc_enabled, entries = calendar if calendar is not None else (False, {})
        bound_before = dict(self.bindings)
        read_pairs = {}
        fc_dropped = 0
        self.add_stats(req, obs)
        cfg = req["cfg"]
        gaps = [cfg[f"gap{i}"] for i in range(4)]
        grant_cap = max(self.frame - max(gaps) - self.ploamu, 0)
        budget = max(RECORDS_PER_FRAME - cfg["surplus_reserve"], 0)
        poll_size, poll_interval = cfg["poll_size"], cfg["poll_interval"]
        visit_start = self.start
        order = [(self.start + k) % self.tconts for k in range(self.tconts)]
        scratch = {}
        first_refused = None
        dropped = 0

        # FEC charges: L(x), cost(g) = L(d + g) - L(d), AFFORD(A) = FIT(L(d) + A) - d
        def fec_of(onu):
            return cfg.get(f"fec{onu_cfg[onu][0]}", 0)

        def length(onu, units):
            if not fec_of(onu):
                return units
            return units + -(-units // self.codeword) * self.parity

        def fit(onu, room):
            if not fec_of(onu):
                return room
            blocks, rest = divmod(room, self.codeword + self.parity)
            return blocks * self.codeword + max(rest - self.parity, 0)

        def open_charge(onu):
            profile, ploam = onu_cfg[onu]
            return gaps[profile] + length(onu, self.ploamu if ploam else 0)

        def cost(onu, units):
            return length(onu, totals[onu] + units) - length(onu, totals[onu])

        def afford(onu, room):
            return fit(onu, length(onu, totals[onu]) + room) - totals[onu]

        def factor(onu):
            return 256 + self.fec_cost if fec_of(onu) else 256

        totals = {onu: self.ploamu if onu_cfg[onu][1] else 0 for onu in range(self.onus)}

        # Estimate pass
        for index in order:
            entry = sla[index]
            st = self.state[index]
            if not entry["active"]:
                st["valid"] = 0
                continue
            fixed_rate = (entry["fixed_size"] * recip(entry["fixed_interval"] + 1)) >> 16
            assured = min((entry["assured"] * req["assured_scale"]) >> 16, UNIT_MAX)
            low = min(fixed_rate + assured, UNIT_MAX)
            high = max(entry["maximum"], low)
            initialized = not st["valid"]
            if initialized:
                st.update(new_state())
                st.update(integral=low << 8, demand=low, valid=1)
            if entry["channel_valid"]:
                read_pairs[entry["channel"]] = index
            if req["opens_cycle"]:
                # Forecast frames in this or the last DBA cycle hold the update
                held = st["fc_cycle"] or st["fc_edge"]
                self.fc_held += held
                self.pi_update(st, low, high, dict(obs[index], invalid=obs[index]["invalid"]
                                                   or held), frames, cfg)
                st["cycle_granted"] = 0
                st["fc_edge"], st["fc_cycle"] = st["fc_last"], 0
            self.reported_demand(st, entry, reports[index], initialized, low, high, req)

            # Forecast frame: a bound channel whose column holds this frame
            column = entries.get((entry["channel"], req["frame"] % FC_COLUMNS))
            forecast = (fc_enabled and entry["channel_valid"]
                        and bound_before.get(entry["channel"]) == index
                        and column is not None and column[0] == req["frame"])
            if forecast:
                self.fc_frames += 1
                backlog = st["fc_backlog"]
                if req["late"] and st["fc_last"]:
                    backlog += st["last_grant"]
                    self.fc_late += 1
                ask = column[1] + backlog
                need_fc = min(ask, high)
                keep = min(ask - need_fc, high)
                fc_dropped += ask - need_fc - keep
                self.fc_kept += keep > 0
            if entry["fixed_size"] == 0:
                fixed, st["countdown"] = 0, 0
            elif st["countdown"] == 0:
                fixed, st["countdown"] = entry["fixed_size"], entry["fixed_interval"]
            else:
                fixed = 0
                st["countdown"] -= 1
            poll_due = False
            if forecast:
                st["poll_countdown"] = 0
            elif poll_size > 0 and poll_interval > 0 and st["demand"] < poll_size:
                if st["poll_countdown"] == 0:
                    poll_due, st["poll_countdown"] = True, poll_interval - 1
                else:
                    st["poll_countdown"] -= 1
            else:
                st["poll_countdown"] = 0
            if st["carry"] == 0:
                st["carry_age"] = 0
            elif st["carry_age"] + 1 == CARRY_WINDOW:
                dropped += st["carry"]
                self.aged += 1
                st["carry"], st["carry_age"] = 0, 0
            else:
                st["carry_age"] += 1
            if forecast:
                lack = max(need_fc - fixed, 0)
                total = fixed + min(assured, lack) + st["carry"]
            else:
                total = fixed + min(assured, st["demand"]) + st["carry"]
            if poll_due:
                total = max(total, poll_size)
            grant = min(total, grant_cap)
            records = -(-grant // self.split)
            if grant > 0 and records <= budget:
                budget -= records
                taken = (grant, records)
                dropped += max(total - grant - self.frame, 0)
                st["carry"] = min(total - grant, self.frame)
                st["last_grant"] = grant
            else:
                if grant > 0 and first_refused is None:
                    first_refused = index
                taken = (0, 0)
                dropped += max(total - self.frame, 0)
                st["carry"] = min(total, self.frame)
                st["last_grant"] = 0
            if forecast:
                need = lack - min(assured, lack)
                st["fc_backlog"] = keep
            else:
                need = min(max(st["demand"] - low, 0) + st["unserved"], UNIT_MAX)
                st["fc_backlog"] = 0
            st["fc_last"] = int(forecast)
            st["fc_cycle"] |= st["fc_last"]
            # Every ONU is awake, so each computation marks the DBA cycle awake
            st["awake_cycle"] = 1
            residual_na = min(entry["nonassured"], need)
            residual = {"na": residual_na, "be": need - residual_na}
            hungry = {tier: residual[tier] > 0 and entry["weight"] > 0 for tier in residual}
            scratch[index] = {
                "onu": entry["onu"] % self.onus, "weight": entry["weight"], "need": need,
                "grant": taken[0], "records": taken[1], "residual": residual,
                "hungry": hungry,
                "deficit": {tier: st[f"deficit_{tier}"] if hungry[tier] else 0
                            for tier in residual},
                "given": {"na": 0, "be": 0}, "forecast": forecast, "high": high}
        if first_refused is not None:
            self.start = first_refused
        self.bindings = read_pairs
        self.estimated = [dict(st) for st in self.state]

        # Capacity and records left for surplus, the takings charged in visiting order
        holds = set()
        overhead = 0
        for s in scratch.values():
            if s["records"]:
                if s["onu"] not in holds:
                    holds.add(s["onu"])
                    overhead += open_charge(s["onu"])
                overhead += cost(s["onu"], s["grant"])
                totals[s["onu"]] += s["grant"]
        capacity = max(self.frame - quiet_length(req) - overhead, 0)
        free = RECORDS_PER_FRAME - sum(s["records"] for s in scratch.values())

        # Surplus rounds, first and later round of each tier
        top = 3 * self.split
        rounds_before = self.rounds
        for tier in ("na", "be"):
            weight = sum(s["weight"] * factor(s["onu"]) for s in scratch.values()
                         if s["hungry"][tier])
            later_weight = 0
            charged = 0
            if capacity > 0 and weight > 0:
                self.rounds += 1
                quantum = max(capacity - self.tier_charges[tier], 0) * 65536 // weight
                first_unmet = None
                for k in range(self.tconts):
                    index = (self.tier_start[tier] + k) % self.tconts
                    s = scratch.get(index)
                    if s is None or s["weight"] == 0 or s["residual"][tier] == 0:
                        continue
                    credit = s["deficit"][tier] + quantum * s["weight"]
                    want = min(max(credit, 0) >> 8, s["residual"][tier], top - s["grant"])
                    extra = -(-(s["grant"] + want) // self.split) - s["records"]
                    due = 0 if s["onu"] in holds else open_charge(s["onu"])
                    if want == 0:
                        given = 0
                    elif extra <= free and capacity >= due and afford(s["onu"], capacity - due):
                        given = min(want, afford(s["onu"], capacity - due))
                        capacity -= due + cost(s["onu"], given)
                        charged += due
                        free -= extra
                        holds.add(s["onu"])
                        self.takings += 1
                    elif s["records"] > 0:
                        given = min(want, s["records"] * self.split - s["grant"],
                                    afford(s["onu"], capacity))
                        capacity -= cost(s["onu"], given)
                    else:
                        given = 0
                    totals[s["onu"]] += given
                    s["grant"] += given
                    s["records"] = -(-s["grant"] // self.split)
                    s["residual"][tier] -= given
                    s["given"][tier] += given
                    s["deficit"][tier] = 0 if s["residual"][tier] == 0 else sat(credit - given * 256)
                    if given < want and first_unmet is None:
                        first_unmet = index
                    if s["records"] > 0 and s["residual"][tier] > 0 \
                            and s["grant"] < s["records"] * self.split:
                        later_weight += s["weight"] * factor(s["onu"])
                if first_unmet is not None:
                    self.tier_start[tier] = first_unmet
            self.tier_charges[tier] = charged
            if capacity > 0 and later_weight > 0:
                self.rounds += 1
                quantum = capacity * 65536 // later_weight
                fraction = 0
                for k in range(self.tconts):
                    index = (self.tier_start[tier] + k) % self.tconts
                    s = scratch.get(index)
                    if s is None or s["weight"] == 0 or s["records"] == 0 \
                            or s["residual"][tier] == 0 \
                            or s["grant"] >= s["records"] * self.split:
                        continue
                    share = fraction + quantum * s["weight"]
                    fraction = share & 255
                    given = min(share >> 8, s["residual"][tier],
                                s["records"] * self.split - s["grant"], afford(s["onu"], capacity))
                    capacity -= cost(s["onu"], given)
                    totals[s["onu"]] += given
                    s["grant"] += given
                    s["residual"][tier] -= given
                    s["given"][tier] += given
                    s["deficit"][tier] = 0 if s["residual"][tier] == 0 \
                        else sat(s["deficit"][tier] - given * 256)
                    self.later_given += given > 0
        took = {index: (s["grant"], s["records"]) for index, s in scratch.items() if s["records"]}

        # Burst layout, each burst as long as its FEC length and trimmed to the data that fits
        bursts = {}
        for index in order:
            if index in took:
                onu = sla[index]["onu"] % self.onus
                burst = bursts.setdefault(onu, {"units": 0, "count": 0})
                burst["units"] += took[index][0]
                burst["count"] += took[index][1]
        cursor, used, deferred, gap_total = req["spill"], 0, 0, 0
        placed = {}
        for k in range(self.onus):
            onu = (self.onu_start + k) % self.onus
            if onu not in bursts:
                continue
            profile, ploam = onu_cfg[onu]
            gap_total += gaps[profile]
            head = self.ploamu if ploam else 0
            data = head + bursts[onu]["units"]
            span = gaps[profile] + length(onu, data)
            start = cursor
            if start < req["quiet_end"] and start + span > req["quiet_start"]:
                start = req["quiet_end"]
            if used + bursts[onu]["count"] > RECORDS_PER_FRAME:
                deferred += 1
                continue
            limit = data
            if start + span > self.frame:
                room = self.frame - start - gaps[profile]
                limit = fit(onu, room) if room >= 0 else 0
                if limit <= head:
                    deferred += 1
                    continue
            placed[onu] = {"start": start + gaps[profile], "data": 0, "slot": used,
                           "first": True, "limit": limit}
            self.trimmed += limit < data
            used += bursts[onu]["count"]
            cursor = start + span if limit == data else self.frame

        # Placement pass, each T-CONT gets what fits before its burst end
        records = {}
        for index in order:
            if index not in scratch:
                continue
            s = scratch[index]
            st = self.state[index]
            part = 0
            if index in took:
                grant, needed = took[index]
                onu = sla[index]["onu"] % self.onus
                profile, ploam = onu_cfg[onu]
                burst = placed.get(onu)
                if burst is not None:
                    head = self.ploamu if burst["first"] and ploam else 0
                    part = max(0, min(grant, burst["limit"] - burst["data"] - head))
                short = grant - part
                back = min(short, s["given"]["na"] + s["given"]["be"])
                back_be = min(back, s["given"]["be"])
                if not s["forecast"]:
                    s["deficit"]["be"] = sat(s["deficit"]["be"] + back_be * 256)
                    s["deficit"]["na"] = sat(s["deficit"]["na"] + (back - back_be) * 256)
                    self.returned += back > 0
                placed_surplus = s["given"]["na"] + s["given"]["be"] - back
                dropped += max(st["carry"] + short - back - self.frame, 0)
                st["carry"] = min(st["carry"] + short - back, self.frame)
                st["last_grant"] = part
                self.partial += 0 < part < grant
                self.starved += burst is not None and part == 0
                count = -(-part // self.split)
                self.fewer += 0 < count < needed
                for k in range(count):
                    size = self.split if k < count - 1 else part - self.split * (count - 1)
                    first_of_burst = burst["first"] and ploam
                    if first_of_burst:
                        size += self.ploamu
                    # A record starts after the parity of every codeword completed before it
                    parity = burst["data"] // self.codeword * self.parity if fec_of(onu) else 0
                    records[burst["slot"]] = {
                        "alloc_id": sla[index]["alloc_id"],
                        "start": burst["start"] + burst["data"] + parity,
                        "size": size, "dbru": int(k == 0 and sla[index]["reporting"]),
                        "ploam": int(bool(first_of_burst)), "profile": profile}
                    burst["first"] = False
                    burst["data"] += size
                    burst["slot"] += 1
            st["deficit_na"] = s["deficit"]["na"]
            st["deficit_be"] = s["deficit"]["be"]
            hungry = s["hungry"]["na"] or s["hungry"]["be"]
            st["unserved"] = s["need"] if hungry and s["records"] == 0 else 0
            if s["forecast"]:
                # What the surplus tiers did not place waits in the backlog, up to hi
                ask = st["fc_backlog"] + s["need"] - (placed_surplus if index in took else 0)
                st["fc_backlog"] = min(ask, s["high"])
                fc_dropped += ask - st["fc_backlog"]
                self.fc_short += ask > 0
                st["unserved"] = 0
            self.unserved += st["unserved"] > 0
            st["cycle_granted"] = min(st["cycle_granted"] + part, CYCLE_MAX)
            st["remaining"] = max(st["remaining"] - part, 0)
        self.onu_start = (self.onu_start + 1) % self.onus
        capacity = (self.frame - quiet_length(req) - gap_total) & 0xFFFFFFFF
        granted = sum(r["size"] for r in records.values())
        return {"records": records, "count": len(records), "granted": granted,
                "opens": self.sums[0], "used": self.sums[1], "idle": self.sums[2],
                "capacity": capacity, "deferred": deferred, "visit_start": visit_start,
                "dropped": dropped, "fc_dropped": fc_dropped,
                # Every ONU stays awake here, so no T-CONT is probed
                "probes": 0,
                "rounds": self.rounds - rounds_before,
                "extra": sum(needed - 1 for _, needed in took.values())}


class CalendarStandIn:
    """Calendar of one port as the forecast unit keeps it, answering the engine's reads.

    Entries are keyed by channel and column and hold (frame, units). The binding table is
    learned from the reads of each estimate pass and takes effect at the pass end, where the
    entries of every channel whose binding ended or moved are cleared.
    """

    def __init__(self, rng):
        self.rng = rng
        self.enabled = False
        self.entries = {}
        self.bound = {}
        self.pass_reads = None
        self.pass_frame = None
        self.reads = 0
        self.hits = 0
        self.clears = 0

    def write(self, channel, frame, units):
        self.entries[(channel, frame % FC_COLUMNS)] = (frame, units)

    def snapshot(self):
        return self.enabled, dict(self.entries)

    def start_pass(self, frame):
        assert self.pass_reads is None, "estimate pass started twice"
        self.pass_reads = {}
        self.pass_frame = frame

    def read(self, channel, index, frame):
        """Answer (hit, units) of one read."""
        assert self.pass_reads is not None, "calendar read outside an estimate pass"
        assert frame == self.pass_frame, f"read of frame {frame} in the pass of {self.pass_frame}"
        assert channel not in self.pass_reads, f"channel {channel} read twice in one pass"
        self.pass_reads[channel] = index
        self.reads += 1
        entry = self.entries.get((channel, frame % FC_COLUMNS))
        hit = (self.enabled and self.bound.get(channel) == index and entry is not None
               and entry[0] == frame)
        self.hits += hit
        return int(hit), entry[1] if hit else 0

    def end_pass(self):
        assert self.pass_reads is not None, "estimate pass ended without a start"
        for channel, index in self.bound.items():
            if self.pass_reads.get(channel) != index:
                self.clears += 1
                for column in range(FC_COLUMNS):
                    self.entries.pop((channel, column), None)
        self.bound = self.pass_reads
        self.pass_reads = None


class Bench:
    """Stand-ins for the SLA table, observation store, request queue and slot user."""

    def __init__(self, dut):
        self.dut = dut
        self.variant = int(dut.VARIANT.value)
        self.tconts = int(dut.TCONTS_PER_PORT.value)
        self.onus = int(dut.ONUS_PER_PORT.value)
        self.num_ports = int(dut.NUM_PORTS.value)
        assert self.num_ports == 2, "the bench drives one port per engine"
        self.port = int(dut.ENGINE.value) * self.num_ports // 2
        self.model = EngineModel(self.variant, self.tconts, self.onus)
        self.banks = [[unpack(SLA_FIELDS, 0) for _ in range(self.tconts)] for _ in range(2)]
        self.obs = [{"data": 0, "idle": 0, "invalid": 0} for _ in range(self.tconts)]
        self.obs_count = 1
        self.reports = [(0, 0)] * self.tconts
        self.report_reads = 0
        # Active profile and PLOAM request of each ONU, and the shadow profile a commit makes active
        self.onu_cfg = [(0, 0)] * self.onus
        self.onu_shadow = [0] * self.onus
        self.cycle = 0
        self.events = []
        self.lists = []
        self.current = None
        self.sla_reads = []
        self.obs_cleared = set()
        self.pops = 0
        self.lengths_checked = 0
        self.fec_mode = False
        self.held = 0
        self.history = [[new_state() for _ in range(self.tconts)]] * 2
        self.stats_history = [list(self.model.stats)]
        self.calendar = CalendarStandIn(random.Random(7))
        self.fc_reads = []

    def start(self):
        cocotb.start_soon(Clock(self.dut.i_clk, 2, unit="ns").start())
        cocotb.start_soon(self.serve())

    async def reset(self):
        dut = self.dut
        dut.i_rst_n.value = 0
        dut.i_req_valid.value = 0
        dut.i_req.value = 0
        dut.i_sla_rd_data.value = 0
        dut.i_obs_rd_data.value = 0
        dut.i_obs_count.value = self.obs_count
        dut.i_dbru_rd_data.value = 0
        dut.i_fc_rd_hit.value = 0
        dut.i_fc_rd_units.value = 0
        dut.i_slot_req.value = 0
        dut.i_slot_op.value = 0
        dut.i_slot_shadow.value = 0
        dut.i_slot_index.value = 0
        dut.i_slot_wdata.value = 0
        dut.i_onu_we.value = 0
        dut.i_onu_mode.value = 0
        dut.i_onu_re.value = 0
        dut.i_onu_addr.value = 0
        dut.i_onu_wdata.value = 0
        for _ in range(4):
            await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        for _ in range(self.tconts * 2 + 16):
            await RisingEdge(dut.i_clk)
            if int(dut.o_init_done.value):
                break
        assert int(dut.o_init_done.value), "init sweep did not finish"
        dut._log.info("init sweep done")

    async def serve(self):
        """Answer the engine's reads and watch its outputs, once per clock cycle."""
        dut = self.dut
        sla_pipe = [None] * RAM_LATENCY
        obs_pipe = [None] * OBS_LATENCY
        report_pipe = [None] * OBS_LATENCY
        fc_pipe = [None] * FC_READ_LATENCY
        noise = random.Random(99)
        last_report_half = None
        while True:
            await FallingEdge(dut.i_clk)
            self.cycle += 1

            # Land reads issued RAM_LATENCY and OBS_LATENCY cycles ago
            landed = sla_pipe.pop(0)
            if landed is not None:
                dut.i_sla_rd_data.value = landed
            landed = obs_pipe.pop(0)
            if landed is not None:
                dut.i_obs_rd_data.value = landed
            landed = report_pipe.pop(0)
            if landed is not None:
                dut.i_dbru_rd_data.value = landed

            # Answer calendar reads after exactly FC_READ_LATENCY cycles, noise in between
            landed = fc_pipe.pop(0)
            if landed is None:
                landed = (noise.randint(0, 1), noise.randint(0, UNIT_MAX))
            dut.i_fc_rd_hit.value, dut.i_fc_rd_units.value = landed

            # Follow the estimate pass bounds and the calendar reads
            if int(dut.o_fc_pass_start.value):
                assert int(dut.o_fc_pass_port.value) == self.port
                self.calendar.start_pass(int(dut.o_fc_pass_frame.value))
            if int(dut.o_fc_rd_valid.value):
                assert int(dut.o_fc_rd_port.value) == self.port, "calendar read of another port"
                channel = int(dut.o_fc_rd_channel.value)
                index = int(dut.o_fc_rd_index.value)
                fc_pipe.append(self.calendar.read(channel, index, int(dut.o_fc_rd_frame.value)))
                self.fc_reads.append((channel, index))
            else:
                fc_pipe.append(None)
            if int(dut.o_fc_pass_end.value):
                assert int(dut.o_fc_pass_port.value) == self.port
                assert int(dut.o_fc_pass_frame.value) == self.calendar.pass_frame
                self.calendar.end_pass()

            # Take this cycle's reads and writes
            rd_en = int(dut.o_sla_rd_en.value)
            wr_en = int(dut.o_sla_wr_en.value)
            if rd_en:
                bank = int(dut.o_sla_rd_bank.value)
                index = int(dut.o_sla_rd_index.value)
                sla_pipe.append(pack(SLA_FIELDS, self.banks[bank][index]))
                self.sla_reads.append((self.cycle, bank, index))
            else:
                sla_pipe.append(None)
            if wr_en:
                bank = int(dut.o_sla_wr_bank.value)
                index = int(dut.o_sla_wr_index.value)
                if rd_en:
                    assert (bank, index % 2) != (int(dut.o_sla_rd_bank.value),
                                                 int(dut.o_sla_rd_index.value) % 2), \
                        "SLA read and write on one RAM"
                self.banks[bank][index] = unpack(SLA_FIELDS, int(dut.o_sla_wr_data.value))
                self.events.append((self.cycle, "sla_write", bank, index))
            if int(dut.o_obs_rd_en.value):
                index = int(dut.o_obs_rd_index.value)
                entry = self.obs[index]
                obs_pipe.append((entry["invalid"] << 40) | (entry["data"] << 20) | entry["idle"])
            else:
                obs_pipe.append(None)
            if int(dut.o_dbru_rd_en.value):
                index = int(dut.o_dbru_rd_index.value)
                assert last_report_half != index % 2, "report store half read twice in a row"
                last_report_half = index % 2
                seq, occupancy = self.reports[index]
                report_pipe.append((seq << OCCUPANCY_W) | occupancy)
                self.report_reads += 1
            else:
                last_report_half = None
                report_pipe.append(None)
            if int(dut.o_obs_clr_en.value):
                index = int(dut.o_obs_clr_index.value)
                if int(dut.o_obs_rd_en.value):
                    assert index % 2 != int(dut.o_obs_rd_index.value) % 2, \
                        "observation read and clear on one half"
                self.obs_cleared.add(index)

            # Watch the list and pass events
            if int(dut.o_req_pop.value):
                self.pops += 1
            if int(dut.o_list_start.value):
                self.current = {"start": self.cycle, "records": {},
                                "port": int(dut.o_list_port.value),
                                "frame": int(dut.o_list_frame.value)}
            if self.current is not None and int(dut.i_slot_req.value):
                self.current["slots"] = True
            if int(dut.o_list_wr_en.value):
                slot = int(dut.o_list_wr_slot.value)
                assert slot not in self.current["records"], f"slot {slot} written twice"
                self.current["records"][slot] = unpack(RECORD_FIELDS,
                                                       int(dut.o_list_wr_data.value))
            if int(dut.o_obs_read_done.value):
                self.current["read_done"] = self.cycle
            assert not int(dut.o_wake_event.value), f"cycle {self.cycle}: wake event with every ONU awake"
            if int(dut.o_copy_done.value):
                self.current["copy_done"] = self.cycle
                self.current["copy_port"] = int(dut.o_copy_port.value)
            if int(dut.o_list_done.value):
                self.current.update(
                    done=self.cycle, count=int(dut.o_list_count.value),
                    granted=int(dut.o_list_granted.value),
                    capacity=int(dut.o_list_capacity.value),
                    deferred=int(dut.o_list_deferred.value),
                    dropped=int(dut.o_list_dropped.value),
                    fc_dropped=int(dut.o_list_fc_dropped.value),
                    probes=int(dut.o_list_probes.value),
                    opens=int(dut.o_list_opens.value), used=int(dut.o_list_used.value),
                    idle=int(dut.o_list_idle.value))
                self.lists.append(self.current)

    async def write_onu(self, onu, profile, ploam):
        """Write the shadow profile ([4:3]) and the PLOAM request ([0]) of an ONU."""
        dut = self.dut
        await RisingEdge(dut.i_clk)
        dut.i_onu_we.value = 1
        dut.i_onu_addr.value = onu
        dut.i_onu_wdata.value = (profile << 3) | ploam
        await RisingEdge(dut.i_clk)
        dut.i_onu_we.value = 0
        self.onu_shadow[onu] = profile
        self.onu_cfg[onu] = (self.onu_cfg[onu][0], ploam)

    def request(self, frame, opens_cycle=0, commit=0, scale=65536, quiet=(0, 0), spill=0,
                gaps=(0, 0, 0, 0), reserve=32, kp=0x0400, ki=0x0800, idle_sp=0x0080, late=0):
        cfg = {"enable": 1, "idle_setpoint": idle_sp, "kp": kp,
               "ki": ki, "poll_size": 0, "poll_interval": 8, "stale_limit": 4,
               "surplus_reserve": reserve, "probe_size": 8, "doze_log2": 3, "sleep_log2": 3,
               "wake_threshold": 0}
        for i, gap in enumerate(gaps):
            cfg[f"gap{i}"] = gap
        return {"port": self.port, "frame": frame, "opens_cycle": opens_cycle, "commit": commit,
                "assured_scale": scale, "quiet_start": quiet[0], "quiet_end": quiet[1],
                "spill": spill, "late": late, "cfg": cfg}

    async def run(self, req, timeout=4000):
        """Queue one request, wait for its list and check it against the model."""
        dut = self.dut
        expected_bank = self.model.bank ^ req["commit"]
        self.model.bank = expected_bank
        active = [dict(entry) for entry in self.banks[expected_bank]]
        obs = [dict(entry) for entry in self.obs]
        reports = list(self.reports)
        calendar = self.calendar.snapshot()
        self.fc_reads = []
        reads_before = self.report_reads
        word = pack(REQUEST_FIELDS, {**req, "cfg": pack(CFG_FIELDS, req["cfg"])})
        done_before = len(self.lists)
        pops_before = self.pops
        self.obs_cleared = set()
        await RisingEdge(dut.i_clk)
        dut.i_req.value = word
        dut.i_req_valid.value = 1
        while self.pops == pops_before:
            await RisingEdge(dut.i_clk)
        dut.i_req_valid.value = 0
        for _ in range(timeout):
            await RisingEdge(dut.i_clk)
            if len(self.lists) > done_before:
                break
        assert len(self.lists) > done_before, f"list of frame {req['frame']} never finished"
        await FallingEdge(dut.i_clk)
        result = self.lists[-1]
        # A commit makes every ONU's shadow profile active when its computation starts
        if req["commit"]:
            self.onu_cfg = [(self.onu_shadow[onu], ploam) for onu, (_, ploam) in enumerate(self.onu_cfg)]
        expected = self.model.compute(req, active, obs, self.obs_count, self.onu_cfg, reports,
                                      calendar)
        self.history.append([encoded(st) for st in self.model.estimated])
        self.history.append([encoded(st) for st in self.model.state])
        self.stats_history.append(list(self.model.stats))
        reads = self.report_reads - reads_before
        assert reads == self.tconts, f"frame {req['frame']}: {reads} report reads"
        assert self.calendar.pass_reads is None, "estimate pass never ended"
        bound = sorted((entry["channel"], index) for index, entry in enumerate(active)
                       if entry["active"] and entry["channel_valid"])
        assert sorted(self.fc_reads) == bound, \
            f"frame {req['frame']}: calendar reads {sorted(self.fc_reads)} != {bound}"
        if not result.get("slots"):
            first_read = next(index for cycle, _, index in self.sla_reads
                              if cycle > result["start"])
            assert first_read == expected["visit_start"], \
                f"frame {req['frame']}: pass began at {first_read}, expected {expected['visit_start']}"
        self.check_list(req, result, expected)
        if req["opens_cycle"]:
            assert "read_done" in result, "no observation read done"
            assert self.obs_cleared == set(range(self.tconts)), "closed entries not all cleared"
            for index in range(self.tconts):
                self.obs[index] = {"data": 0, "idle": 0, "invalid": 0}
        else:
            assert "read_done" not in result, "observation read done without a DBA cycle"
        if req["commit"]:
            assert result.get("copy_port") == self.port, "no copy done for the committed port"
            assert self.banks[expected_bank ^ 1] == self.banks[expected_bank], \
                "copy-back left the shadow bank different"
        else:
            assert "copy_done" not in result, "copy done without a commit"
        return result

    def check_list(self, req, result, expected):
        frame = req["frame"]
        assert result["frame"] == frame and result["port"] == self.port
        for name in ("count", "granted", "capacity", "deferred", "dropped", "fc_dropped", "probes",
                     "opens", "used", "idle"):
            assert result[name] == expected[name], \
                f"frame {frame}: {name} {result[name]} != expected {expected[name]}"
        assert sorted(result["records"]) == sorted(expected["records"]), \
            f"frame {frame}: slots {sorted(result['records'])} != {sorted(expected['records'])}"
        for slot, record in expected["records"].items():
            if result["records"][slot] != record:
                for number in sorted(expected["records"]):
                    self.dut._log.error("slot %d: got %s, expected %s", number,
                                        result["records"][number], expected["records"][number])
            assert result["records"][slot] == record, \
                f"frame {frame} slot {slot}: {result['records'][slot]} != expected {record}"
        cycles = result["done"] - result["start"]
        self.dut._log.info(
            "frame %d: %d records, granted %d, capacity %d, %d deferred, %d rounds, %d cycles",
            frame, result["count"], result["granted"], result["capacity"], result["deferred"],
            expected["rounds"], cycles)

        # Pass lengths: 2T + ONUS_PER_PORT + 51 + R(T + 35) plus one per extra record, and with
        # FEC the surplus allocator's holds, at most 112. The charge sum takes each cost from the
        # calculator's result register, so the capacity step takes four clock cycles, and a fit
        # holds the round for four. The layout and the placement pass take two clock cycles each
        # for the packer's own stages.
        if not result.get("slots"):
            length = (2 * self.tconts + self.onus + 51 + expected["rounds"] * (self.tconts + 35)
                      + expected["extra"])
            if self.fec_mode:
                assert length <= cycles <= length + 112, \
                    f"frame {frame}: {cycles} cycles, expected {length} plus at most 112"
                self.held += cycles - length
            else:
                assert cycles == length, f"frame {frame}: {cycles} cycles, expected {length}"
            self.lengths_checked += 1

    async def slot(self, op, index, shadow=0, wdata=0):
        """Run one slot access; return (read data, cycles from request to done)."""
        dut = self.dut
        await RisingEdge(dut.i_clk)
        dut.i_slot_req.value = 1
        dut.i_slot_op.value = op
        dut.i_slot_shadow.value = shadow
        dut.i_slot_index.value = index
        dut.i_slot_wdata.value = wdata
        begin = self.cycle
        while True:
            await FallingEdge(dut.i_clk)
            if int(dut.o_slot_done.value):
                break
            assert self.cycle - begin < SLOT_GRANT_LIMIT + SLOT_HOLD_LIMIT + 8, "slot never done"
        rdata = int(dut.o_slot_rdata.value)
        waited = self.cycle - begin
        await RisingEdge(dut.i_clk)
        dut.i_slot_req.value = 0
        return rdata, waited

    async def check_state(self):
        """Read every state entry through the slot and compare with the model."""
        for index in range(self.tconts):
            rdata, _ = await self.slot(SLOT_STATE_READ, index)
            got = unpack(STATE_FIELDS, rdata)
            want = encoded(self.model.state[index])
            assert got == want, f"state {index}: {got} != expected {want}"
        self.dut._log.info("state of %d T-CONTs matches", self.tconts)

    async def check_stats(self):
        """Read every statistics entry through the slot and compare with the model."""
        for index in range(self.tconts):
            rdata, _ = await self.slot(SLOT_STATS_READ, index)
            got = unpack_stats(rdata)
            assert got == self.model.stats[index], \
                f"statistics {index}: {got} != expected {self.model.stats[index]}"
        self.dut._log.info("statistics of %d T-CONTs match", self.tconts)

    def report(self, index, occupancy):
        """Accept one report into the store stand-in, as the intake would."""
        seq, _ = self.reports[index]
        self.reports[index] = ((seq + 1) % SEQ_MOD, occupancy)


def random_sla(rng, index, onus, big=False):
    fixed = rng.choice([0, 0, rng.randint(1, 400), rng.randint(1000, 9000)])
    assured = rng.choice([0, rng.randint(1, 300), rng.randint(500, 6000)])
    if big:
        assured = rng.randint(12000, 30000)
    return {"weight": rng.randint(0, 255), "maximum": assured + rng.randint(0, 2000),
            "nonassured": rng.randint(0, 100), "assured": assured, "fixed_size": fixed,
            "fixed_interval": rng.randint(0, 7), "reporting": rng.randint(0, 1),
            "onu": rng.randrange(onus), "alloc_id": 1000 + index * 7, "active": 1,
            "channel_valid": 0, "channel": 0}


def fill_bank(bench, bank, rng, inactive=(), big=()):
    for index in range(bench.tconts):
        entry = random_sla(rng, index, bench.onus, big=index in big)
        entry["active"] = int(index not in inactive)
        bench.banks[bank][index] = entry


async def setup(dut, seed):
    bench = Bench(dut)
    bench.start()
    await bench.reset()
    rng = random.Random(seed)
    for onu in range(bench.onus):
        await bench.write_onu(onu, rng.randrange(4), int(onu % 3 == 0))
    return bench, rng


def report_surplus(bench, probes=True):
    model = bench.model
    bench.dut._log.info(
        "surplus: %d rounds, %d takings, %d later gifts, %d returns, %d unserved",
        model.rounds, model.takings, model.later_given, model.returned, model.unserved)
    bench.dut._log.info("PI update cases %s", dict(model.pi_cases))
    if probes:
        assert model.pi_cases["full", "probe"] and model.pi_cases["epoch", "snap"], \
            "no probe or probe snap in the estimate pass"
    assert model.rounds > 0 and model.takings > 0, "no surplus round gave records"
    bench.dut._log.info("pass lengths checked on %d lists", bench.lengths_checked)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_lists(dut):
    """Lists of several frames, with DBA cycles, quiet windows, refusals and deferrals."""
    bench, rng = await setup(dut, 5)
    fill_bank(bench, 0, rng, inactive={3, 9}, big={1, 6})
    gaps = (40, 120, 8, 300)

    # Plain frames without a DBA cycle
    for frame in range(1, 4):
        await bench.run(bench.request(frame, gaps=gaps))

    # DBA cycles with observations, one entry frozen and one idle-heavy
    for frame in range(4, 8):
        for index in range(bench.tconts):
            bench.obs[index] = {"data": rng.randint(0, 20000), "idle": rng.randint(0, 3000),
                                "invalid": int(index == 5)}
        bench.obs[2] = {"data": 0, "idle": 0, "invalid": 0}
        bench.obs_count = rng.randint(1, 8)
        dut.i_obs_count.value = bench.obs_count
        await bench.run(bench.request(frame, opens_cycle=1, gaps=gaps, scale=50000,
                                      kp=rng.randint(0, 0x3000), ki=rng.randint(0, 0x3000)))

    # Quiet window, spill and a small record budget with refusals
    await bench.run(bench.request(8, gaps=gaps, quiet=(9000, 21000), spill=700, reserve=506))
    await bench.run(bench.request(9, gaps=gaps, reserve=505))
    await bench.run(bench.request(10, gaps=gaps, reserve=600))

    # Deferred bursts from a crowded frame
    await bench.run(bench.request(11, gaps=gaps, quiet=(2000, 30000)))
    await bench.run(bench.request(12, gaps=gaps))

    # Tight budgets move the start pointer from frame to frame
    for frame in range(13, 21):
        await bench.run(bench.request(frame, gaps=gaps, reserve=rng.randint(498, 508),
                                      opens_cycle=frame % 3 == 0))
    await bench.check_state()

    # Polls of T-CONTs whose demand lies below the poll size
    for frame in range(21, 25):
        req = bench.request(frame, gaps=gaps, opens_cycle=frame % 2)
        req["cfg"].update(poll_size=9000, poll_interval=2)
        await bench.run(req)
    await bench.check_state()
    bench.dut._log.info("surplus: %d rounds", bench.model.rounds)
    bench.dut._log.info("PI update cases %s", dict(bench.model.pi_cases))


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_quiet_in_spill(dut):
    """Windows inside, across and beside the spill, and spills up to the whole frame, with
    demand above the frame so that the surplus rounds share what lies outside both."""
    bench, rng = await setup(dut, 67)
    for index in range(bench.tconts):
        assured = rng.randint(50, 300)
        bench.banks[0][index] = {
            "weight": rng.randint(1, 255), "maximum": assured + rng.randint(20000, 30000),
            "nonassured": rng.randint(2000, 9000), "assured": assured, "fixed_size": 0,
            "fixed_interval": 0, "reporting": 0, "onu": rng.randrange(bench.onus),
            "alloc_id": 3000 + index, "active": 1, "channel_valid": 0, "channel": 0}
    gaps = (40, 120, 8, 300)
    whole = bench.model.frame
    half, eighth = whole // 2, whole // 8
    cases = [
        (half, (eighth, eighth + 2 * eighth)),
        (half, (2 * eighth, half)),
        (half, (half, half + eighth)),
        (3000, (2000, 9000)),
        (3000, (0, 3000)),
        (whole, (eighth, whole)),
        (whole - 1, (whole - 1, whole)),
    ]
    for _ in range(5):
        spill = rng.randint(0, whole)
        start = rng.randint(0, min(spill, whole - 1))
        cases.append((spill, (start, rng.randint(start + 1, whole))))
    for frame, (spill, quiet) in enumerate(cases, start=1):
        for index in range(bench.tconts):
            bench.obs[index] = {"data": rng.randint(20000, 60000), "idle": 0, "invalid": 0}
        bench.obs_count = 1
        dut.i_obs_count.value = bench.obs_count
        dut._log.info("spill %d, window [%d, %d), quiet length %d", spill, quiet[0], quiet[1],
                      quiet_length({"spill": spill, "quiet_start": quiet[0], "quiet_end": quiet[1]}))
        await bench.run(bench.request(frame, opens_cycle=1, gaps=gaps, quiet=quiet, spill=spill,
                                      kp=0x2000, ki=0x1000))
    await bench.check_state()
    report_surplus(bench, probes=False)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_surplus_rounds(dut):
    """Demand above the guarantees shared out in both tiers, with debts, returns and unserved."""
    bench, rng = await setup(dut, 41)
    gaps = (30, 200, 60, 900)
    for index in range(bench.tconts):
        assured = rng.choice([0, rng.randint(50, 1500)])
        bench.banks[0][index] = {
            "weight": rng.choice([0, 1, rng.randint(1, 255), 255]),
            "maximum": assured + rng.randint(2000, 30000),
            "nonassured": rng.choice([0, rng.randint(100, 3000), 60000]),
            "assured": assured, "fixed_size": rng.choice([0, 0, 0, rng.randint(1, 3000)]),
            "fixed_interval": rng.randint(0, 3), "reporting": rng.randint(0, 1),
            "onu": rng.randrange(bench.onus), "alloc_id": 2000 + index, "active": 1,
            "channel_valid": 0, "channel": 0}
    bench.banks[0][5]["active"] = 0
    for frame in range(1, 25):
        opens = int(frame % 4 != 3)
        if opens:
            for index in range(bench.tconts):
                bench.obs[index] = {"data": rng.randint(1000, 60000),
                                    "idle": rng.choice([0, 0, rng.randint(0, 500)]),
                                    "invalid": 0}
            bench.obs_count = rng.randint(1, 4)
            dut.i_obs_count.value = bench.obs_count
        quiet = rng.choice([(0, 0), (0, 0), (5000, 5000 + rng.randint(0, 30000))])
        quiet = (quiet[0], min(quiet[1], bench.model.frame))
        req = bench.request(frame, opens_cycle=opens, gaps=gaps, quiet=quiet,
                            spill=rng.choice([0, rng.randint(0, 3000)]),
                            reserve=rng.choice([32, 500, 509]), kp=0x2000, ki=0x1000)
        if frame % 5 == 0:
            req["cfg"].update(poll_size=rng.randint(100, 4000), poll_interval=rng.randint(1, 3))
        await bench.run(req)
        if frame % 8 == 0:
            await bench.check_state()
    report_surplus(bench)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_fec_charges(dut):
    """Surplus rounds with FEC profiles: exact charges, cost-weighted quanta and the allocator's
    holds. Guarantees above the frame trim the last burst to the data that fits with its parity."""
    bench, rng = await setup(dut, 53)
    bench.fec_mode = True
    gaps = (30, 200, 60, 900)
    for index in range(bench.tconts):
        assured = rng.choice([0, rng.randint(50, 1500)])
        bench.banks[0][index] = {
            "weight": rng.choice([1, rng.randint(1, 255), 255]),
            "maximum": assured + rng.randint(2000, 30000),
            "nonassured": rng.choice([0, rng.randint(100, 3000), 60000]),
            "assured": assured, "fixed_size": rng.choice([0, 0, 0, rng.randint(1, 3000)]),
            "fixed_interval": rng.randint(0, 3), "reporting": rng.randint(0, 1),
            "onu": index % bench.onus if index % 3 else rng.randrange(bench.onus),
            "alloc_id": 3000 + index, "active": 1, "channel_valid": 0, "channel": 0}
    for frame in range(1, 25):
        opens = int(frame % 4 != 3)
        if opens:
            for index in range(bench.tconts):
                bench.obs[index] = {"data": rng.randint(1000, 60000),
                                    "idle": rng.choice([0, 0, rng.randint(0, 500)]),
                                    "invalid": 0}
            bench.obs_count = rng.randint(1, 4)
            dut.i_obs_count.value = bench.obs_count
        req = bench.request(frame, opens_cycle=opens, gaps=gaps,
                            reserve=rng.choice([32, 500, 505, 509]), kp=0x2000, ki=0x1000)
        req["cfg"].update({f"fec{profile}": int(profile != 0 or frame % 2 == 0)
                           for profile in range(4)})
        await bench.run(req)
    report_surplus(bench)
    dut._log.info("FEC: %d lists, %d hold cycles, %d trimmed bursts", bench.lengths_checked,
                  bench.held, bench.model.trimmed)
    assert bench.lengths_checked > 0


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_commit_copy(dut):
    """A commit swaps the banks and the estimate pass copies the new active bank."""
    bench, rng = await setup(dut, 11)
    fill_bank(bench, 0, rng)
    fill_bank(bench, 1, rng, inactive={0, 7, 8})
    await bench.run(bench.request(1, gaps=(16, 32, 48, 64)))
    assert bench.banks[0] != bench.banks[1]
    result = await bench.run(bench.request(2, opens_cycle=1, commit=1, gaps=(16, 32, 48, 64)))
    dut._log.info("copy done %d cycles after the list start", result["copy_done"] - result["start"])

    # The new active bank is bank 1, its entries now in both banks
    rdata, _ = await bench.slot(SLOT_SLA_READ, 7, shadow=0)
    assert unpack(SLA_FIELDS, rdata) == bench.banks[1][7]
    entry = dict(bench.banks[1][4], assured=77, active=1)
    await bench.slot(SLOT_SLA_WRITE, 4, shadow=1, wdata=pack(SLA_FIELDS, entry))
    assert bench.banks[0][4] == entry, "shadow write missed the new shadow bank"
    await bench.run(bench.request(3, gaps=(16, 32, 48, 64)))

    # Commit back to bank 0 with the edited entry
    await bench.run(bench.request(4, commit=1, opens_cycle=1, gaps=(16, 32, 48, 64)))
    await bench.check_state()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_slots_racing(dut):
    """Slot reads and writes while passes run leave the lists exact."""
    bench, rng = await setup(dut, 23)
    fill_bank(bench, 0, rng, inactive={4}, big={2})
    fill_bank(bench, 1, rng)
    gaps = (10, 20, 30, 40)
    stop = False
    waits = []
    mismatches = []

    async def slot_user():
        while not stop:
            for _ in range(rng.randint(0, 12)):
                await RisingEdge(dut.i_clk)
            index = rng.randrange(bench.tconts)
            op = rng.choice([SLOT_SLA_READ, SLOT_SLA_READ, SLOT_STATE_READ, SLOT_SLA_WRITE,
                             SLOT_STATS_READ])
            if op == SLOT_SLA_READ:
                shadow = rng.randint(0, 1)
                bank = bench.model.bank ^ shadow
                want = pack(SLA_FIELDS, bench.banks[bank][index])
                rdata, waited = await bench.slot(op, index, shadow=shadow)
                if rdata != want:
                    mismatches.append(("sla", index, shadow))
            elif op == SLOT_SLA_WRITE:
                entry = dict(bench.banks[bench.model.bank ^ 1][index], weight=rng.randint(0, 255))
                _, waited = await bench.slot(op, index, shadow=1, wdata=pack(SLA_FIELDS, entry))
                if bench.banks[bench.model.bank ^ 1][index] != entry:
                    mismatches.append(("shadow write", index))
            elif op == SLOT_STATS_READ:
                finished = len(bench.stats_history) - 1
                rdata, waited = await bench.slot(op, index)
                bench.stats_reads.append((index, unpack_stats(rdata), finished))
            else:
                finished = len(bench.history) - 1
                rdata, waited = await bench.slot(op, index)
                bench.state_reads.append((index, unpack(STATE_FIELDS, rdata), finished))
            waits.append(waited)

    bench.state_reads = []
    bench.stats_reads = []
    user = cocotb.start_soon(slot_user())
    for frame in range(1, 9):
        opens = int(frame % 2 == 0)
        if opens:
            for index in range(bench.tconts):
                bench.obs[index] = {"data": rng.randint(0, 9000), "idle": rng.randint(0, 900),
                                    "invalid": 0}
        await bench.run(bench.request(frame, opens_cycle=opens, gaps=gaps, reserve=rng.choice(
            [32, 500])))
    stop = True
    await user
    assert not mismatches, f"slot data wrong: {mismatches[:4]}"
    assert max(waits) <= SLOT_GRANT_LIMIT + SLOT_HOLD_LIMIT, f"slot waited {max(waits)} cycles"
    dut._log.info("%d slots during the passes, longest wait %d cycles", len(waits), max(waits))

    # A state read racing a computation sees the entry before it, after its estimate
    # pass or after its placement pass
    for index, got, finished in bench.state_reads:
        forms = [bench.history[n][index] for n in range(finished, min(finished + 3,
                                                                       len(bench.history)))]
        assert got in forms, f"state {index} read {got}, expected one of {forms}"
    dut._log.info("%d racing state reads consistent", len(bench.state_reads))

    # A statistics read racing a computation has all of its estimate pass's units or none
    for index, got, finished in bench.stats_reads:
        forms = [bench.stats_history[n][index]
                 for n in range(finished, min(finished + 2, len(bench.stats_history)))]
        assert got in forms, f"statistics {index} read {got}, expected one of {forms}"
    dut._log.info("%d racing statistics reads consistent", len(bench.stats_reads))
    await bench.check_state()
    await bench.check_stats()


def assured_only(onu, grant, alloc_id, reporting=0):
    """SLA entry whose first grant after initialization is exactly its assured figure."""
    return {"weight": 0, "maximum": grant, "nonassured": 0, "assured": grant, "fixed_size": 0,
            "fixed_interval": 0, "reporting": reporting, "onu": onu, "alloc_id": alloc_id,
            "active": 1, "channel_valid": 0, "channel": 0}


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_trimmed_bursts(dut):
    """Bursts trimmed at the frame end: partial and empty grants, PLOAM and split grants."""
    bench, _ = await setup(dut, 31)
    gaps = (40, 64, 96, 128)
    split = bench.model.split
    idle = unpack(SLA_FIELDS, 0)

    # Fill the frame ahead of a burst that keeps room units, then a late burst
    async def trim_frame(frame, room, grants, ploam, spill=0):
        fill_onu = bench.model.onu_start
        trim_onu = (fill_onu + 1) % bench.onus
        late_onu = (fill_onu + 2) % bench.onus
        await bench.write_onu(fill_onu, 0, 0)
        await bench.write_onu(trim_onu, 1, int(ploam))
        await bench.write_onu(late_onu, 0, 0)
        fill = bench.model.frame - spill - gaps[0] - gaps[1] - (bench.model.ploamu if ploam else 0) - room
        entries = [assured_only(fill_onu, fill // 2, 100), assured_only(fill_onu, fill - fill // 2, 101)]
        entries += [assured_only(trim_onu, grant, 200 + k, k % 2) for k, grant in enumerate(grants)]
        entries.append(assured_only(late_onu, 700, 300))
        assert len(entries) <= bench.tconts
        bench.banks[0] = entries + [dict(idle) for _ in range(bench.tconts - len(entries))]
        trimmed = bench.model.trimmed
        await bench.run(bench.request(frame, gaps=gaps, spill=spill))
        assert bench.model.trimmed == trimmed + 1, f"frame {frame}: case built wrong, no burst trimmed"

        # Run the same entries once more with their carries, then clear the states
        await bench.run(bench.request(frame + 1, gaps=gaps, spill=spill))
        await bench.check_state()
        bench.banks[0] = [dict(idle) for _ in range(bench.tconts)]
        await bench.run(bench.request(frame + 2, gaps=gaps))

    # Several T-CONTs in a trimmed burst, without and with a PLOAM request
    frame = 1
    for ploam in (0, 1):
        before = (bench.model.partial, bench.model.starved)
        await trim_frame(frame, 5500, (4000, 3000, 2000, 500), ploam)
        assert bench.model.partial > before[0] and bench.model.starved > before[1], "case built wrong"
        frame += 3

    # A split grant trimmed to fewer records, first in a PLOAM burst
    for room in (split - 1, split + 1, 20000):
        before = bench.model.fewer
        await trim_frame(frame, room, (2 * split + 700, 3000, 500), 1, spill=300)
        assert bench.model.fewer > before, "case built wrong"
        frame += 3
    dut._log.info("%d trimmed bursts, %d partial and %d empty grants, %d split grants cut",
                  bench.model.trimmed, bench.model.partial, bench.model.starved, bench.model.fewer)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_carry_ages_out(dut):
    """A guarantee above the grant cap keeps a carry until it has aged through a window."""
    bench, _ = await setup(dut, 57)
    gaps = (40, 64, 96, 128)
    idle = unpack(SLA_FIELDS, 0)
    await bench.write_onu(0, 3, 1)
    bench.banks[0] = [assured_only(0, 60000, 400)] + [dict(idle) for _ in range(bench.tconts - 1)]
    for frame in range(1, 2 * CARRY_WINDOW + 3):
        await bench.run(bench.request(frame, gaps=gaps))
    await bench.check_state()
    dut._log.info("%d carries dropped after a window", bench.model.aged)
    assert bench.model.aged == 2, "case built wrong"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_reports_and_stats(dut):
    """Reported demand of status-reporting T-CONTs, statistics and their slot operations."""
    bench, rng = await setup(dut, 53)
    fill_bank(bench, 0, rng, inactive={6})
    for index in range(bench.tconts):
        bench.banks[0][index]["reporting"] = int(index % 4 != 3)
    gaps = (20, 60, 100, 140)
    high = (1 << OCCUPANCY_W) - 1

    # Reports of many sizes, stale limits from off to long, DBA cycles now and then
    for frame in range(1, 31):
        for index in rng.sample(range(bench.tconts), rng.randint(0, bench.tconts // 2)):
            bench.report(index, rng.choice([0, rng.randint(1, 500), rng.randint(500, 20000),
                                            high]))
        opens = int(frame % 3 != 1)
        if opens:
            for index in range(bench.tconts):
                bench.obs[index] = {"data": rng.randint(0, 30000), "idle": rng.randint(0, 4000),
                                    "invalid": int(rng.random() < 0.1)}
            bench.obs_count = rng.randint(1, 4)
            dut.i_obs_count.value = bench.obs_count
        req = bench.request(frame, opens_cycle=opens, gaps=gaps, reserve=rng.choice([32, 500]),
                            kp=0x1000, ki=0x0800)
        req["cfg"]["stale_limit"] = rng.choice([0, 1, 3, 15]) if frame > 10 else 3
        await bench.run(req)
        if frame % 10 == 0:
            await bench.check_state()
            await bench.check_stats()

    # A T-CONT reactivated after a report adopts the entry's sequence and starts stale
    bench.banks[0][2]["active"] = 0
    await bench.run(bench.request(31, opens_cycle=1, gaps=gaps))
    bench.report(2, 9000)
    bench.banks[0][2]["active"] = 1
    await bench.run(bench.request(32, opens_cycle=1, gaps=gaps))
    await bench.check_state()
    st = bench.model.state[2]
    assert st["dbru_age"] == AGE_MAX and st["remaining"] == 0, "case built wrong"

    # Read and clear, alone and with an estimate pass between the take and the clear
    for index, between in ((1, False), (4, True), (5, False)):
        rdata, _ = await bench.slot(SLOT_STATS_TAKE, index)
        want = bench.model.stats[index]
        assert unpack_stats(rdata) == want, f"take {index}: {unpack_stats(rdata)} != {want}"
        bench.model.stats[index] = (0, 0, 0)
        if between:
            await bench.run(bench.request(33, opens_cycle=1, gaps=gaps))
        rdata, _ = await bench.slot(SLOT_STATS_CLEAR, index)
        assert unpack_stats(rdata) == (0, 0, 0), "a clear returned data"
    await bench.check_stats()
    model = bench.model
    dut._log.info("%d new reports, %d fresh reported demands", model.new_reports, model.fresh)
    dut._log.info("PI update cases %s", dict(model.pi_cases))
    assert model.new_reports > 0 and model.fresh > 0, "no report was used"
    assert any(entry[0] for entry in model.stats), "no granted units counted"


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_forecasts(dut):
    """Forecast need, backlog and drops, the late rule, the PI hold and the bindings."""
    bench, rng = await setup(dut, 67)
    fill_bank(bench, 0, rng, inactive={3})
    channels = rng.sample(range(64), bench.tconts)
    for index, entry in enumerate(bench.banks[0]):
        entry.update(channel=channels[index], channel_valid=int(index % 5 != 4),
                     maximum=entry["maximum"] + rng.choice([0, 3000]),
                     nonassured=rng.choice([0, 200, 5000]))
    gaps = (24, 80, 150, 400)
    calendar = bench.calendar
    calendar.enabled = True
    drops = 0

    for frame in range(1, 49):
        # Shares for this frame, some columns left holding an older frame
        for entry in bench.banks[0]:
            pick = rng.random()
            if pick < 0.65:
                units = rng.choice([0, rng.randint(1, 300), rng.randint(300, 6000),
                                    rng.randint(20000, 65535)])
                calendar.write(entry["channel"], frame, units)
            elif pick < 0.8:
                calendar.write(entry["channel"], frame - FC_COLUMNS, rng.randint(1, 5000))

        # Forecasts off for a while, so the flags and the hold run out
        calendar.enabled = not 20 <= frame < 27

        # Move one binding to another T-CONT and end another
        if frame == 30:
            first, second = 1, 2
            bench.banks[0][first]["channel"], bench.banks[0][second]["channel"] = \
                bench.banks[0][second]["channel"], bench.banks[0][first]["channel"]
            bench.banks[0][7]["channel_valid"] = 0
        if frame == 36:
            bench.banks[0][7]["channel_valid"] = 1

        opens = int(frame % 3 != 2)
        if opens:
            for index in range(bench.tconts):
                bench.obs[index] = {"data": rng.randint(0, 30000), "idle": rng.randint(0, 3000),
                                    "invalid": int(rng.random() < 0.05)}
            bench.obs_count = rng.randint(1, 3)
            dut.i_obs_count.value = bench.obs_count
        quiet = rng.choice([(0, 0), (0, 0), (4000, 4000 + rng.randint(0, 32000))])
        quiet = (quiet[0], min(quiet[1], bench.model.frame))
        req = bench.request(frame, opens_cycle=opens, gaps=gaps, quiet=quiet,
                            reserve=rng.choice([32, 32, 480, 505]), kp=0x1000, ki=0x0800,
                            late=int(rng.random() < 0.3))
        if frame % 4 == 1:
            req["cfg"].update(poll_size=rng.randint(100, 3000), poll_interval=rng.randint(1, 3))
        result = await bench.run(req)
        drops += result["fc_dropped"] > 0
        if frame % 8 == 0:
            await bench.check_state()

    model = bench.model
    dut._log.info(
        "%d forecast frames, %d late additions, %d held updates, %d kept excesses, "
        "%d backlogs after placement, %d lists with dropped forecast units, %d reads, "
        "%d hits, %d channel clears", model.fc_frames, model.fc_late, model.fc_held,
        model.fc_kept, model.fc_short, drops, calendar.reads, calendar.hits, calendar.clears)
    assert calendar.hits == model.fc_frames, "stand-in and model disagree on forecast frames"
    assert model.fc_frames > 0 and model.fc_late > 0 and model.fc_held > 0, "case built wrong"
    assert model.fc_kept > 0 and model.fc_short > 0 and drops > 0, "case built wrong"
    assert calendar.clears > 0, "no binding ended"
