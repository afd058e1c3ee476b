"""Scoreboard: the reference model, exact list comparison and list invariants."""

import inspect
import pickle
from collections import deque

from pyuvm import uvm_component

from cqmodel import FrameList

from .averaging import AveragingWindow, WindowModel
from .invariants import list_violations
from .profiles import VARIANT_50G, ProfileTracker


class Scoreboard(uvm_component):
    """Feeds every input event to the model and compares every list the design streams.

    The model may run in several branches when the specification allows more
    than one outcome; each streamed list keeps the branches that predicted it.
    """

    def build_phase(self):
        self.models = []
        self.expected = {}
        self.errors = []
        self.deferred = []
        self.lists_checked = {}
        self.records_checked = 0
        self.deframer = None
        self.sync_agent = None
        self.framer = None
        self.list_hooks = []
        self.branch_requests = {}
        self.skip_commands = {}
        self.table_requests = {}
        self.contexts = {}
        self.mode_branches = {}

    def attach(self, params, latency_min, latency_max):
        self.params = params
        self.models = [WindowModel(params, latency_min, latency_max)]
        self.window = AveragingWindow(params, self.logger)
        self.profiles = ProfileTracker(params)

        # A burst's profile reaches the model in every variant where the model takes it; only
        # the 25G/50G variant reads it, so an older model is still right for the other variants
        accepts = "profile" in inspect.signature(self.models[0].descriptor).parameters
        self.pass_profile = accepts or params.variant == VARIANT_50G
        for port in range(params.num_ports):
            self.expected[port] = deque()
            self.lists_checked[port] = 0

    @property
    def model(self):
        return self.models[0]

    def defer_check(self, condition, message):
        """Record a failure that ends the test at its end, so the rest of the test still runs."""
        if not condition:
            self.deferred.append(message)
            self.logger.error(message)

    def check(self, condition, message):
        if not condition:
            self.errors.append(message)
            self.logger.error(message)
            raise AssertionError(message)

    # Model inputs
    def branch_mode_write(self, command, orders):
        """Follow every outcome in `orders` (the model's ``mode_order`` dicts) of the next write
        of `command` to TBL_CMD, a mode write that may meet a computation of its port."""
        self.mode_branches[command] = list(orders)

    def axi_write(self, address, data, strobe, cycle):
        self.profiles.write(address, data, strobe, cycle)
        orders = self.mode_branches.pop(data, None) if address == 0x020 else None
        if orders:
            for parent, model in enumerate(list(self.models)):
                for order in orders[1:]:
                    twin = model.clone()
                    twin.mode_order = dict(order)
                    self._add_branch(parent, twin)
                model.mode_order = dict(orders[0])
        responses = []
        for branch, model in enumerate(self.models):
            skip = self.skip_commands.get(branch)
            if skip is not None and address == 0x020 and data == skip:
                del self.skip_commands[branch]
                model.tbl_result = 0
                responses.append(0)
                continue
            responses.append(model.axi_write(address, data, strobe, cycle))
        return responses[0]

    def axi_read(self, address, cycle):
        results = [model.axi_read(address, cycle) for model in self.models]
        return results[0]

    def descriptor(self, port, cycle, descriptor):
        extra = {"profile": descriptor.get("profile", 0)} if self.pass_profile else {}
        for model in self.models:
            model.descriptor(port, cycle, descriptor["alloc_id"], descriptor.get("length", 0),
                             descriptor.get("idle", 0), descriptor.get("header_error", 0),
                             descriptor.get("burst_start", 0), descriptor.get("burst_end", 0),
                             descriptor.get("lost", 0), **extra)

    def report(self, port, cycle, report):
        """Feed a report to every branch. A report with `fork_unmapped` meets a map delete, so
        each branch gets a twin in which its lookup finds nothing."""
        tag = report.get("tag")
        arguments = (port, cycle, report["alloc_id"], report["occupancy"], report.get("crc_error", 0))
        for parent, model in enumerate(list(self.models)):
            marks = getattr(model, "report_marks", {})
            order, after_pass = marks.pop(tag, (None, None)) if tag is not None else (None, None)
            if order == "skip":
                continue
            if "fork_index" in report:
                twin = model.clone()
                twin.dbru(*arguments, order=order, after_pass=after_pass, mapped=report["fork_index"])
                self._add_branch(parent, twin)
            model.dbru(*arguments, order=order, after_pass=after_pass)

    def _add_branch(self, parent, branch):
        """Append a model branch that shares `parent`'s outcomes of the lists already queued."""
        self.models.append(branch)
        for queue in self.expected.values():
            for position, (cycle, outcomes) in enumerate(queue):
                if len(outcomes) == len(self.models) - 1:
                    queue[position] = (cycle, outcomes + [outcomes[parent]])

    def branch_report(self, port, report, cycle):
        """Follow both outcomes of a tagged `report` that will meet the next pass of `port`: a
        new branch of every model sees it in that pass, the others see it in the pass after."""
        for parent, model in enumerate(list(self.models)):
            branch = model.clone()
            branch.dbru(port, cycle, report["alloc_id"], report["occupancy"], report.get("crc_error", 0),
                        order="settled")
            marks = getattr(model, "report_marks", {})
            passes = model.report_store(model.ports[port]).passes
            branch.report_marks = dict(marks, **{report["tag"]: ("skip", None)})
            model.report_marks = dict(marks, **{report["tag"]: ("after", passes)})
            self._add_branch(parent, branch)

    def keep_models(self, predicate, what):
        """Keep the model branches for which `predicate(model)` holds; fail if none does."""
        matching = [branch for branch, model in enumerate(self.models) if predicate(model)]
        self.check(bool(matching), f"no model branch agrees with {what}")

        # Branches that have come back to the same state are followed once
        signatures = set()
        distinct = []
        for branch in matching:
            signature = _signature(self.models[branch])
            if signature not in signatures:
                signatures.add(signature)
                distinct.append(branch)
        matching = distinct
        if len(matching) == len(self.models):
            return
        self.models = [self.models[branch] for branch in matching]
        self.skip_commands = {matching.index(branch): command
                              for branch, command in self.skip_commands.items() if branch in matching}
        for queue in self.expected.values():
            for position, (cycle, later) in enumerate(queue):
                queue[position] = (cycle, [later[branch] for branch in matching])
        self.logger.info(f"{what} kept model branches {matching}")

    def finish_init(self):
        # A forecast handshake may have ended the init sweep of the model first
        for model in self.models:
            if not model.init_done:
                model.finish_init()

    def forecast(self, record):
        """Feed a record taken in `record.cycle` to every branch. A record with several `options`
        (choices of the model's forecast call) gets a twin of every branch per further option."""
        options = record.options or [record.choice]
        arguments = (record.port, record.channel, record.slot, record.nbytes, record.cycle)
        for parent, model in enumerate(list(self.models)):
            if not model.init_done:
                model.finish_init()
            for option in options[1:]:
                twin = model.clone()
                twin.forecast(*arguments, **option)
                self._add_branch(parent, twin)
            model.forecast(*arguments, **options[0])

    def reset(self):
        for model in self.models[1:]:
            self.models.remove(model)
        self.model.reset()
        self.window.reset()
        self.profiles.reset()
        for port in self.expected:
            self.expected[port].clear()
            self.lists_checked[port] = 0

    def branch_table_command(self, port, command):
        """At the next sync of `port`, add a twin of every branch that runs the table `command`
        ahead of that sync's pass; the twin skips the command when the test writes it."""
        self.table_requests[port] = command

    def branch_deactivation(self, port, index, alloc_id, command):
        """At the next sync of `port`, add a branch with the deactivation applied before it."""
        self.branch_requests[port] = (index, alloc_id, command)

    def on_sync(self, port, cycle):
        streaming = bool(self.expected[port]) or (self.framer is not None and self.framer.streaming(port))
        request = self.branch_requests.pop(port, None)
        if request is not None:
            index, alloc_id, command = request
            branch = self.model.clone()
            branch.advance(cycle)
            branch.deactivate(port, index, alloc_id)
            self.models.append(branch)
            self.skip_commands[len(self.models) - 1] = command
        command = self.table_requests.pop(port, None)
        if command is not None:
            for parent, model in enumerate(list(self.models)):
                twin = model.clone()
                twin.axi_write(0x020, command, 0xF, cycle)
                self._add_branch(parent, twin)
                self.skip_commands[len(self.models) - 1] = command
        outcomes = [model.sync(port, cycle, streaming) for model in self.models]
        if self.deframer is not None:
            self.deframer.on_sync(port, cycle)
        if isinstance(outcomes[0], FrameList):
            self.expected[port].append((cycle, outcomes))

    # List comparison
    def on_list(self, port, beats, start_cycle, end_cycle):
        actual = FrameList.from_beats(beats)
        header_count = actual.header().count
        self.check(header_count == len(beats) - 1,
                   f"port {port} list {actual.frame}: header count {header_count}, "
                   f"{len(beats) - 1} record beats")
        self.check(self.expected[port],
                   f"port {port} streamed list {actual.frame} at cycle {start_cycle} with none expected")
        sync_cycle, outcomes = self.expected[port].popleft()
        matching = [branch for branch, outcome in enumerate(outcomes)
                    if isinstance(outcome, FrameList) and _same(outcome, actual)]
        if not matching:
            expected = outcomes[0]
            self.check(False, f"port {port} list from sync at {sync_cycle} differs from the model: "
                              f"{_difference(expected, actual)}\nexpected {expected.describe()}\n"
                              f"seen     {actual.describe()}")
            matching = [0]
        expected = outcomes[matching[0]]
        if len(self.models) > len(matching):
            # Keep only the branches that predicted this list
            self.models = [self.models[branch] for branch in matching]
            self.skip_commands = {matching.index(branch): command
                                  for branch, command in self.skip_commands.items()
                                  if branch in matching}
            for queue in self.expected.values():
                for position, (cycle, later) in enumerate(queue):
                    queue[position] = (cycle, [later[branch] for branch in matching])
            self.logger.info(f"port {port} list {actual.frame} kept model branches {matching} "
                             f"of {len(outcomes)}")

        # Invariants of the list itself; bursts with FEC or at a lower rate need the profile set
        context = getattr(expected, "context", None)
        self.contexts[port] = context
        profiles = self.profiles.take(port, context)
        gaps = context.cfg["gaps"] if context is not None else [0, 0, 0, 0]
        population = self.deframer.populations.get(port) if self.deframer else None
        onu_of = population.onu_of if population is not None else (lambda alloc_id: alloc_id)
        extra = {} if profiles.plain() else {"profiles": profiles.figures()}
        lowpower = getattr(context, "lowpower", None)
        if lowpower and not actual.missed:
            extra["lowpower"] = lowpower
        problems = list_violations(actual, self.params, gaps, onu_of,
                                   context.quiet_start if context else 0,
                                   context.quiet_end if context else 0,
                                   context.spill if context else 0, **extra)
        self.check(not problems, f"port {port} list {actual.frame}: " + "; ".join(problems))
        problems = self.window.on_list(port, expected, actual,
                                       lambda record: self.profiles.ploamu(port, record.profile))
        self.check(not problems, f"port {port} averaging window to list {actual.frame}: "
                                 + "; ".join(problems))
        self.lists_checked[port] += 1
        self.records_checked += len(actual.records)
        self.logger.info(f"port {port} list {actual.frame}: {len(actual.records)} records match"
                         + (" (missed)" if actual.missed else ""))
        for hook in self.list_hooks:
            hook(port, actual, start_cycle, end_cycle)
        if self.deframer is not None:
            self.deframer.on_list(port, actual, start_cycle, end_cycle)

    def final_check(self, now, grace):
        """Every list expected from a sync older than `grace` cycles must have arrived."""
        problems = self.window.finish()
        self.logger.info(f"averaging windows per port (windows, T-CONT windows, with carry, "
                         f"dropped units, aged carry units): {self.window.summary()}")
        self.check(not problems, "averaging window at the end: " + "; ".join(problems))
        for port, queue in self.expected.items():
            for sync_cycle, _ in queue:
                self.check(sync_cycle > now - grace,
                           f"port {port}: list of the sync at cycle {sync_cycle} never arrived")


def _signature(model):
    """Everything a model branch predicts from, its log and event counts left out."""
    log = model.log
    events = getattr(model, "events", None)
    model.log = []
    model.events = None
    try:
        return pickle.dumps(model)
    finally:
        model.log = log
        model.events = events


def _same(expected, actual):
    return (expected.frame == actual.frame and expected.missed == actual.missed
            and expected.records == actual.records)


def _difference(expected, actual):
    if expected.frame != actual.frame:
        return f"frame number {actual.frame}, expected {expected.frame}"
    if expected.missed != actual.missed:
        return f"missed {actual.missed}, expected {expected.missed}"
    missing = sorted(set(expected.records) - set(actual.records), key=lambda record: record.start)
    extra = sorted(set(actual.records) - set(expected.records), key=lambda record: record.start)
    if missing or extra:
        detail = f"; expected but not seen {missing[:4]}; seen but not expected {extra[:4]}"
    else:
        detail = ""
    if len(expected.records) != len(actual.records):
        first = next((number for number, (left, right) in
                      enumerate(zip(expected.records, actual.records)) if left != right), None)
        return (f"{len(actual.records)} records, expected {len(expected.records)}"
                + (f", first difference at record {first}" if first is not None else "") + detail)
    for number, (left, right) in enumerate(zip(expected.records, actual.records)):
        if left != right:
            return f"record {number}: seen {right}, expected {left}" + detail
    return "no difference"
