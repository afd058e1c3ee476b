"""DBRu intake, report store and demand from reports."""

from .arith import clamp
from .fec import GPON, HIGH_SPEED, words_to_quanta

SEQUENCE_MODULO = 16
AGE_MAX = 15
OCCUPANCY_MAX = (1 << 24) - 1
GPON_BLOCK_BYTES = 48

# Clock cycles from a report at the ports to its store write, at most
STORE_LATENCY = 8


class ReportStore:
    """Report store of one port: sequence and occupancy per T-CONT, with the writes still in
    flight kept in order with their clock cycle, so that a pass can tell which it surely saw.

    A write's order is None (placed by its clock cycle), "settled" (seen by every later pass),
    or "after" (missed by the next pass of the port, seen by the ones after it).
    """

    def __init__(self, tconts):
        self.sequence = [0] * tconts
        self.occupancy = [0] * tconts
        self.writes = []
        self.last_pass = None
        self.passes = 0

    def visible(self, index, start_low, ambiguous):
        """Return (sequence, occupancy) that a pass starting no earlier than `start_low` reads."""
        sequence = self.sequence[index]
        occupancy = self.occupancy[index]
        for write in self.writes:
            if write["index"] != index:
                continue
            if write["order"] == "after":
                write["skipped"] = True
                break
            if write["order"] is None and write["cycle"] + STORE_LATENCY >= start_low:
                ambiguous.append(write)
                break
            sequence, occupancy = write["sequence"], write["occupancy"]
        return sequence, occupancy

    def start_pass(self, start_low, finish_high):
        """Release the writes an earlier pass missed and fold the ones every pass now sees."""
        for write in self.writes:
            if write.get("skipped"):
                write["order"] = "settled"
        while self.writes:
            write = self.writes[0]
            surely_seen = write["order"] == "settled" or (
                write["order"] is None and write["cycle"] + STORE_LATENCY < start_low)
            if not surely_seen:
                break
            self.sequence[write["index"]] = write["sequence"]
            self.occupancy[write["index"]] = write["occupancy"]
            self.writes.pop(0)
        self.last_pass = (start_low, finish_high, set())
        self.passes += 1

    def latest_sequence(self, index):
        sequence = self.sequence[index]
        for write in self.writes:
            if write["index"] == index:
                sequence = write["sequence"]
        return sequence


def occupancy_units(params, occupancy):
    """Stored occupancy: words unchanged, GPON 48-byte blocks in bytes. The 25G/50G variant
    stores words and converts them to quanta when the estimate pass reads them."""
    if params.variant == GPON:
        return min(occupancy * GPON_BLOCK_BYTES, OCCUPANCY_MAX)
    return min(occupancy, OCCUPANCY_MAX)


def report_demand(state, reporting, initialized, opens_cycle, stale_limit, sequence, occupancy,
                  low, high):
    """Follow the report entry after the PI update; return True if a fresh report set the demand."""
    if initialized:
        state.dbru_seq = sequence
        state.dbru_age = AGE_MAX
        state.remaining = 0
    elif sequence != state.dbru_seq:
        state.dbru_seq = sequence
        state.dbru_age = 0
        state.remaining = occupancy
    elif opens_cycle:
        state.dbru_age = min(state.dbru_age + 1, AGE_MAX)
    if not reporting or state.dbru_age >= stale_limit:
        return False
    state.demand = clamp(state.remaining, low, high)
    state.integral = state.demand << 8
    state.epoch_count = 0
    state.epoch_mean = 0
    state.low = 0
    state.probe = 0
    state.fresh = 0
    return True


class ReportModel:
    """DBRu part of the reference model, mixed into CqModel."""

    def report_store(self, port):
        store = getattr(port, "report_store", None)
        if store is None:
            store = ReportStore(self.params.tconts)
            port.report_store = store
        return store

    def dbru(self, port_number, cycle, alloc_id, occupancy, crc_error=0, order=None, after_pass=None,
             mapped=None):
        """One report at the ports.

        A report that meets the pass reading its entry needs an `order`: "settled" (the next pass
        sees it) or "after" (the pass that follows the port's pass number `after_pass` misses it).
        `mapped` settles a lookup that meets a map update: False finds nothing, an index finds it.
        """
        self.advance(cycle)
        if not self.init_done:
            return
        port = self.ports[port_number]
        if crc_error:
            port.count("CRC_ERRORS")
            return
        index = port.alloc_map.lookup(alloc_id & ((1 << self.params.id_w) - 1))
        if mapped is not None:
            index = None if mapped is False else mapped
        if index is None:
            port.count("UNMAPPED")
            return
        store = self.report_store(port)
        last = store.last_pass
        if order == "after" and store.passes > after_pass:
            # The pass it missed has already run in the model
            order = "settled"
        elif order is None and last is not None:
            start_low, finish_high, used = last
            if index in used and cycle + STORE_LATENCY >= start_low and cycle <= finish_high:
                raise _errors()[0](f"port {port_number} report for index {index} at cycle {cycle} "
                                   f"meets the pass running in [{start_low}, {finish_high}]")
        sequence = (store.latest_sequence(index) + 1) % SEQUENCE_MODULO
        store.writes.append(dict(index=index, cycle=cycle, order=order, sequence=sequence,
                                 occupancy=occupancy_units(self.params, occupancy)))

    def _report_pass_start(self, port, start_low, finish_high):
        self.report_store(port).start_pass(start_low, finish_high)

    def _report_demand(self, port, index, sla, state, initialized, request, low, high, shift=0):
        """Report fields and reported demand of an active T-CONT after its PI update; `shift` is
        the rate shift of its ONU, at which the 25G/50G variant reads the stored words."""
        store = self.report_store(port)
        start_low, _, used = store.last_pass
        ambiguous = []
        sequence, occupancy = store.visible(index, start_low, ambiguous)
        if ambiguous:
            raise _errors()[0](f"port {port.number} report for index {index} at cycle "
                               f"{ambiguous[0]['cycle']} meets the pass from {start_low}")
        used.add(index)
        if self.params.variant == HIGH_SPEED:
            occupancy = words_to_quanta(shift, occupancy)
        report_demand(state, sla.reporting, initialized, request.opens_cycle,
                      request.cfg["stale_limit"], sequence, occupancy, low, high)


def _errors():
    from .model import ModelAmbiguity, ModelError
    return ModelAmbiguity, ModelError
