"""Averaging-window check of guarantees and maximums."""

from collections import Counter

from cqmodel import CqModel
from cqmodel.arith import figures

WINDOW_FRAMES = 8
CARRY_WINDOW = 8
UNIT_MAX = 0xFFFF


class OpenWindow:
    """What one model branch knows of a port's running window: the states its first computation
    read, the assured scale, the poll size of each computation, the dropped units so far and, per
    computation, the fixed grant and assured part ``a`` of each T-CONT in a forecast frame and the
    allowance of each T-CONT served in low power."""

    __slots__ = ("first", "count", "start", "scale", "polls", "dropped", "forecasts", "lowpower")

    def __init__(self, first, start, scale):
        self.first = first
        self.count = 0
        self.start = start
        self.scale = scale
        self.polls = ()
        self.dropped = 0
        self.forecasts = ()
        self.lowpower = ()

    def __deepcopy__(self, memo):
        return self

    def extended(self, poll, dropped, forecasts, lowpower=None):
        window = OpenWindow(self.first, self.start, self.scale)
        window.count = self.count + 1
        window.polls = self.polls + (poll,)
        window.dropped = self.dropped + dropped
        window.forecasts = self.forecasts + (forecasts,)
        window.lowpower = self.lowpower + (lowpower or {},)
        return window


class WindowFacts:
    """One computation's run, states after it, active SLA bank, GUARANTEE_DROPS, its own number
    among the port's computations, the units it dropped and the T-CONTs whose state it found
    not valid, and the T-CONTs it served in low power. Nothing changes it later, so model branches
    share it instead of copying it."""

    __slots__ = ("window", "states", "active", "drops", "sequence", "dropped", "fresh", "lowpower")

    def __init__(self, window, states, active, drops, sequence=0, dropped=0, fresh=(),
                 lowpower=frozenset()):
        self.window = window
        self.states = states
        self.active = active
        self.drops = drops
        self.sequence = sequence
        self.dropped = dropped
        self.fresh = fresh
        self.lowpower = lowpower

    def __deepcopy__(self, memo):
        return self


class WindowModel(CqModel):
    """Reference model whose computed lists carry the window facts of their branch."""

    def _compute(self, request, finish_low, finish_high):
        port = self.ports[request.port]
        before = list(port.state)
        first = not hasattr(port, "window")
        result = super()._compute(request, finish_low, finish_high)
        cfg = request.cfg
        poll = cfg["poll_size"] if cfg["poll_size"] and cfg["poll_interval"] else 0
        window = getattr(port, "window", None)

        # Open a run at a multiple of 8 or at the port's first computation, extend it while
        # frames follow without a commit
        if first or request.frame % WINDOW_FRAMES == 0:
            window = OpenWindow(request.frame, before, request.assured_scale)
        elif window is None or request.commit or request.frame != window.first + window.count:
            window = None
        if window is not None:
            forecasts = {index: (facts["fixed"], facts["assured"])
                         for index, facts in port.last_computation.forecast.items()}
            lowpower = {index: facts["allowance"]
                        for index, facts in getattr(port.last_computation, "lowpower", {}).items()}
            window = window.extended(poll, port.last_computation.dropped, forecasts, lowpower)
        port.window = window
        port.window_sequence = getattr(port, "window_sequence", 0) + 1
        fresh = frozenset(index for index, state in enumerate(before)
                          if state is None or not state.valid)
        served_low = frozenset(getattr(port.last_computation, "lowpower", {}))
        result.window = WindowFacts(window, list(port.state), list(port.active),
                                    port.counters["GUARANTEE_DROPS"], port.window_sequence,
                                    port.last_computation.dropped, fresh,
                                    frozenset(getattr(port.last_computation, "lowpower", {})))
        return result


class AveragingWindow:
    """Checks every T-CONT of every port over each averaging window, from the streamed lists and
    the committed SLA entries, states and dropped units of the model branch that predicted them."""

    def __init__(self, params, logger):
        self.params = params
        self.logger = logger
        self.reset()

    def reset(self):
        self.runs = {}
        self.carry_runs = {}
        self.aged = Counter()
        self.last_facts = {}
        self.windows = Counter()
        self.tcont_windows = Counter()
        self.carried = Counter()
        self.dropped = Counter()

    def on_list(self, port, expected, actual, ploamu_of=None):
        """Add one streamed list; return the broken carry age limit of its computation and the
        broken limits of a window that it closes. `ploamu_of(record)` gives the PLOAMu of the
        record's ONU, the variant's PLOAMu when omitted."""
        facts = getattr(expected, "window", None)
        self.last_facts[port] = facts
        return self._carry_age(port, facts) + self._window(port, facts, actual, ploamu_of)

    def _carry_age(self, port, facts):
        """Follow, per T-CONT, how many consecutive computations ended with its carry above 0.
        After CARRY_WINDOW of them the next computation must count that carry as dropped. A
        T-CONT whose run cannot be followed, after a computation that was not seen, is checked
        again from a computation that leaves its carry at 0, and one whose state the computation
        found not valid, after a deactivation, starts a new run. A computation that serves the
        T-CONT in low power leaves its run as it was, because the carry waits there without
        ageing."""
        track = self.carry_runs.pop(port, None)
        if facts is None:
            return []
        if facts.sequence == 1:
            track = {"sequence": 0, "runs": {}, "carries": {}, "shifts": {}}
        follow = track is not None and facts.sequence == track["sequence"] + 1
        runs = {}
        owed = 0
        aged = []
        for index, state in enumerate(facts.states):
            sla = facts.active[index]
            if state is None or not state.valid or sla is None or not sla.active:
                runs[index] = 0
                continue
            run = track["runs"].get(index, 0) if follow else None
            if index in facts.fresh:
                run = 0
            if index in facts.lowpower:
                # The carry waits through low power without ageing
                runs[index] = run
                continue
            if run == CARRY_WINDOW:
                carry = _rescaled(track["carries"][index], getattr(state, "rate_shift", 0)
                                  - track["shifts"].get(index, 0))
                owed += carry
                aged.append(f"index {index} alloc-ID {sla.alloc_id} carry {carry}")
                run = 0
            if state.carry == 0:
                runs[index] = 0
            else:
                runs[index] = None if run is None else run + 1
        self.carry_runs[port] = {
            "sequence": facts.sequence, "runs": runs,
            "carries": {index: state.carry for index, state in enumerate(facts.states)
                        if state is not None},
            "shifts": {index: getattr(state, "rate_shift", 0) for index, state in enumerate(facts.states)
                       if state is not None}}
        self.aged[port] += owed
        if owed > facts.dropped:
            return [f"carries held at the end of {CARRY_WINDOW} computations hold {owed} units, "
                    f"the next computation dropped {facts.dropped}: " + "; ".join(aged[:4])]
        return []

    def _window(self, port, facts, actual, ploamu_of=None):
        frame = actual.frame
        run = self.runs.get(port)
        window = None if facts is None else facts.window
        if window is not None and window.first == frame:
            run = {"first": frame, "granted": {}}
            self.runs[port] = run
        elif run is None or (run["last"] + 1) & 0xFFFF != frame:
            self.runs.pop(port, None)
            return []
        if actual.missed or window is None:
            del self.runs[port]
            return []

        # Placed grant per alloc-ID, PLOAMu left out, and the placed grant of each probe, which
        # the window owes as well
        granted = run["granted"]
        probes = run.setdefault("probes", {})
        lowpower = window.lowpower[-1] if window.lowpower else {}
        served_low = {facts.active[index].alloc_id for index in lowpower
                      if facts.active[index] is not None}
        ploamu = self.params.ploamu
        for record in actual.records:
            units = record.size - ((ploamu_of(record) if ploamu_of else ploamu) if record.ploam else 0)
            granted[record.alloc_id] = granted.get(record.alloc_id, 0) + units
            if record.alloc_id in served_low:
                probes[record.alloc_id] = probes.get(record.alloc_id, 0) + units
        run["facts"] = facts
        run["last"] = frame
        if frame % WINDOW_FRAMES != WINDOW_FRAMES - 1:
            return []
        return self._close(port)

    def finish(self):
        """Check the runs that the end of the test leaves inside a window."""
        problems = []
        for port in list(self.runs):
            problems += [f"port {port}: {problem}" for problem in self._close(port)]
        return problems

    def _close(self, port):
        run = self.runs.pop(port)
        granted = run["granted"]
        frame = run["last"]
        computations = frame - run["first"] + 1
        facts = run["facts"]
        window, end, active = facts.window, facts.states, facts.active
        if window.first != run["first"] or window.count != computations:
            return [f"the model's window holds {window.count} computations from frame "
                    f"{window.first}, the lists {computations} from frame {run['first']}"]
        problems = []
        shortfalls = []
        short = 0
        checked = 0
        for index, sla in enumerate(active):
            if sla is None or not sla.active or end[index] is None or not end[index].valid:
                continue
            checked += 1
            start = window.start[index]
            carry_in, unserved_in, countdown, backlog_in = 0, 0, 0, 0
            if start is not None and start.valid:
                carry_in, unserved_in, countdown = start.carry, start.unserved, start.countdown
                backlog_in = start.backlog

                # A commit at the window's first computation may move the ONU to another rate, and
                # that computation rescales what the window starts owing into the new rate's quanta
                moved = getattr(end[index], "rate_shift", 0) - getattr(start, "rate_shift", 0)
                if moved:
                    carry_in, unserved_in, backlog_in = (_rescaled(value, moved) for value in
                                                         (carry_in, unserved_in, backlog_in))
            carry_out = end[index].carry
            _, assured, low, high = figures(sla, window.scale)

            # A computation that serves the T-CONT in low power owes nothing but its probe's
            # placed grant, and a fixed service that falls due in it is not counted
            lowpower = {position: facts[index] for position, facts in enumerate(window.lowpower)
                        if index in facts}
            services = 0
            if sla.fixed_size:
                services = sum(1 for position in range(countdown, computations,
                                                       sla.fixed_interval + 1)
                               if position not in lowpower)
            fixed = services * sla.fixed_size

            # A forecast frame owes its fixed grant and a in place of As
            forecast = {position: facts[index] for position, facts in enumerate(window.forecasts)
                        if index in facts}
            probed = run.get("probes", {}).get(sla.alloc_id, 0)
            owed = (fixed + (computations - len(lowpower)) * assured + probed
                    - sum(assured - part for _, part in forecast.values()))
            received = granted.get(sla.alloc_id, 0)
            where = f"index {index} alloc-ID {sla.alloc_id}"

            # Guarantee: what is neither granted nor in the carry must be dropped and counted
            shortfall = owed + carry_in - carry_out - received
            if shortfall > 0:
                short += shortfall
                shortfalls.append(f"{where} short by {shortfall} (owed {owed}, carry {carry_in} "
                                  f"to {carry_out}, granted {received})")
            if carry_in or carry_out:
                self.carried[port] += 1

            # Maximum, poll grants and what the window started owing included; a forecast frame
            # allows max(hi, fixed grant) in place of its hi - lo, poll and fixed service
            ceiling = (fixed + (computations - len(forecast) - len(lowpower)) * (high - low)
                       + carry_in + unserved_in + backlog_in
                       + sum(max(assured, poll if low < poll else 0)
                             for position, poll in enumerate(window.polls)
                             if position not in forecast and position not in lowpower)
                       + sum(max(high, given) - (sla.fixed_size if given else 0)
                             for given, _ in forecast.values())
                       + sum(lowpower.values()))
            if received > ceiling:
                problems.append(f"{where} granted {received}, above its maximum of {ceiling} "
                                f"(fixed {fixed}, As {assured}, lo {low}, hi {high}, carry "
                                f"{carry_in}, unserved {unserved_in})")
        if short > window.dropped:
            problems.append(f"{short} guaranteed units short, {window.dropped} counted in "
                            f"GUARANTEE_DROPS: " + "; ".join(shortfalls[:4]))
        self.windows[port] += 1
        self.tcont_windows[port] += checked
        self.dropped[port] += window.dropped
        self.logger.info(f"port {port} window {window.first}..{frame}: {checked} T-CONTs checked, "
                         f"{short} units short, {window.dropped} dropped, "
                         f"{len(problems)} limits broken")
        return problems

    def summary(self):
        return {port: (self.windows[port], self.tcont_windows[port], self.carried[port],
                       self.dropped[port], self.aged[port])
                for port in sorted(set(self.windows) | set(self.aged))}


def _rescaled(value, shift):
    """A 16-bit state figure at a rate `shift` steps lower (left, saturating) or higher (right)."""
    if shift > 0:
        return min(value << shift, UNIT_MAX)
    return value >> -shift
