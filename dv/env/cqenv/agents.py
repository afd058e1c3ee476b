"""Frame-sync generator, framer and deframer models."""

import random
from collections import deque

import cocotb
from cocotb.triggers import Event, RisingEdge
from pyuvm import uvm_component

from cqmodel import FrameList

from .profiles import VARIANT_50G
from .ticker import read_bits

DESCRIPTOR_SPACING = 3
PROFILE_W = 2


def _pack(values, width):
    packed = 0
    for port, value in enumerate(values):
        packed |= (value & ((1 << width) - 1)) << (width * port)
    return packed


class SyncAgent(uvm_component):
    """Frame-sync pulses with a period in clock cycles and a phase offset per port."""

    def build_phase(self):
        self.next_sync = {}
        self.periods = {}
        self.extra = {}
        self.fire_now = set()
        self.write_triggers = []
        self.last_value = None
        self.listeners = []
        self.history = {}

    def attach(self, dut, ticker, ports):
        self.dut = dut
        self.ticker = ticker
        self.ports = ports
        self.history = {port: [] for port in range(ports)}
        ticker.schedule(self._due, drivers=[self._drive])

    def _due(self, cycle):
        if self.last_value or self.fire_now:
            return cycle
        cycles = [when for when in self.next_sync.values() if when >= cycle]
        cycles += [when for extra in self.extra.values() for when in extra if when >= cycle]
        return min(cycles) if cycles else None

    def start(self, port, period, first_cycle):
        self.periods[port] = period
        self.next_sync[port] = first_cycle
        self.ticker.kick()

    def stop(self, port):
        self.next_sync.pop(port, None)

    def sync_at(self, port, cycle, rebase=True):
        """Pulse an extra sync at `cycle`; with rebase the period restarts from it."""
        self.extra.setdefault(port, set()).add(cycle)
        if rebase and port in self.next_sync:
            self.next_sync[port] = cycle + self.periods[port]
        self.ticker.kick()

    def upcoming(self, port):
        return self.next_sync.get(port)

    def last(self, port):
        return self.history[port][-1] if self.history[port] else None

    def fire_on_write(self, port, address, registers, delay=0):
        """Pulse the sync of `port` `delay` cycles after a write to `address` completes its handshake."""
        state = {}
        self.write_triggers.append((port, address, registers, state, delay))
        return state

    def _write_completes(self, address, registers):
        signal = registers.signals
        address_now = read_bits(signal["awvalid"]) == "1" and read_bits(signal["awready"]) == "1"
        data_now = read_bits(signal["wvalid"]) == "1" and read_bits(signal["wready"]) == "1"
        if address_now and (int(signal["awaddr"].value) & ~3) == address:
            return data_now or bool(registers.write_data)
        if data_now and registers.write_address:
            return (registers.write_address[0][0] & ~3) == address
        return False

    def _drive(self, cycle):
        if self.last_value == 0 and not (self.write_triggers or self.fire_now) \
                and cycle not in self.next_sync.values() \
                and not any(cycle in extra for extra in self.extra.values()):
            return
        for trigger in list(self.write_triggers):
            port, address, registers, state, delay = trigger
            if self._write_completes(address, registers):
                state["cycle"] = cycle
                state["sync"] = cycle + delay
                if delay:
                    self.extra.setdefault(port, set()).add(cycle + delay)
                else:
                    self.fire_now.add(port)
                if port in self.next_sync:
                    self.next_sync[port] = cycle + delay + self.periods[port]
                self.write_triggers.remove(trigger)
        value = 0
        for port in range(self.ports):
            fire = port in self.fire_now or cycle in self.extra.get(port, ())
            if self.next_sync.get(port) == cycle:
                fire = True
                self.next_sync[port] = cycle + self.periods[port]
            if fire:
                value |= 1 << port
                self.extra.get(port, set()).discard(cycle)
                self.history[port].append(cycle)
                for listener in self.listeners:
                    listener(port, cycle)
        self.fire_now.clear()
        if value != self.last_value:
            self.dut.i_frame_sync.value = value
            self.last_value = value


class FramerAgent(uvm_component):
    """Takes every port's list stream with seeded random backpressure and collects lists."""

    def build_phase(self):
        self.listeners = []
        self.ready_policy = {}
        self.beats = {}
        self.start_cycle = {}
        self.held = {}
        self.ready_value = 0
        self.last_ready = None
        self.in_reset = False
        self.busy = True
        self.quiet = False
        self.changed = True
        self.drawn = 0

    def attach(self, dut, ticker, ports, seed, scoreboard):
        self.dut = dut
        self.ticker = ticker
        self.ports = ports
        self.rng = random.Random(seed)
        self.scoreboard = scoreboard
        for port in range(ports):
            self.ready_policy[port] = ("random", 0.6)
            self.beats[port] = []
        self.drawn = ticker.cycle
        self.handles = {name: getattr(dut, name) for name in
                        ("i_rst_n", "o_list_valid", "o_list_data", "o_list_last", "i_list_ready")}
        ticker.schedule(self._due, drivers=[self._drive], monitors=[self._monitor],
                        wake=[dut.o_list_valid, dut.i_rst_n])
        cocotb.start_soon(self._watch(dut.o_list_valid))
        dut.i_list_ready.value = 0

    async def _watch(self, signal):
        change = signal.value_change
        while True:
            await change
            self.changed = True

    def set_ready(self, port, policy, level=0.6):
        """Policy "random" (probability `level` of ready high), "high" or "low"."""
        self._catch_up(self.ticker.cycle)
        self.ready_policy[port] = (policy, level)
        self.ticker.kick()

    def _due(self, cycle):
        return cycle if self.busy else None

    def _catch_up(self, cycle):
        # Draw the ready values of the cycles the ticker slept through, so that every cycle
        # takes the same draws whether it ran or not
        skipped = cycle - self.drawn
        if skipped > 0:
            draws = sum(1 for policy, _ in self.ready_policy.values() if policy == "random")
            for _ in range(skipped * draws):
                self.rng.random()
            self.drawn = cycle

    def streaming(self, port):
        return bool(self.beats[port])

    def _drive(self, cycle):
        self._catch_up(cycle - 1)
        value = 0
        for port in range(self.ports):
            policy, level = self.ready_policy[port]
            if policy == "high" or (policy == "random" and self.rng.random() < level):
                value |= 1 << port
        self.drawn = cycle
        self.ready_value = value
        if value != self.last_ready:
            self.handles["i_list_ready"].value = value
            self.last_ready = value

    def _monitor(self, cycle):
        # Drop partial lists in reset; outputs must be idle from the first reset edge on
        self.busy = True
        handles = self.handles
        if read_bits(handles["i_rst_n"]) == "0":
            self.quiet = False
            if self.in_reset:
                self.scoreboard.check(int(handles["o_list_valid"].value) == 0,
                                      f"list valid during reset (cycle {cycle})")
            self.in_reset = True
            self.held.clear()
            for port in self.beats:
                self.beats[port] = []
            return
        self.in_reset = False

        # Skip the read while list valid has not changed since a look that found nothing to take
        if self.quiet and not self.changed:
            self.busy = False
            return
        self.quiet = False
        self.changed = False
        valid = int(read_bits(handles["o_list_valid"]), 2)
        ready = self.ready_value
        if not valid and not self.held:
            # Nothing to take until a valid rises
            self.busy = False
            self.quiet = True
            return
        data = read_bits(handles["o_list_data"]).upper() if valid else ""
        last = read_bits(handles["o_list_last"]).upper() if valid else ""
        for port in range(self.ports):
            port_valid = valid >> port & 1
            beat = port_last = 0
            if port_valid:
                bits = data[len(data) - 64 * (port + 1):len(data) - 64 * port]
                last_bit = last[len(last) - 1 - port]
                # Build the message only for a failure; this runs for every beat
                if not (set(bits) <= {"0", "1"} and last_bit in "01"):
                    self.scoreboard.check(False, f"port {port} list beat {bits} last {last_bit} "
                                                 f"not 0/1 at cycle {cycle}")
                beat = int(bits, 2)
                port_last = int(last_bit)
            held = self.held.pop(port, None)
            if held is not None and not (port_valid and held == (beat, port_last)):
                self.scoreboard.check(
                    False, f"port {port} list beat changed or dropped while ready was low (cycle {cycle})")
            if not port_valid:
                continue
            if not ready >> port & 1:
                self.held[port] = (beat, port_last)
                continue
            if not self.beats[port]:
                self.start_cycle[port] = cycle
            self.beats[port].append(beat)
            if port_last:
                beats = self.beats[port]
                self.beats[port] = []
                for listener in self.listeners:
                    listener(port, beats, self.start_cycle[port], cycle)
            elif len(self.beats[port]) > 513:
                self.scoreboard.check(False, f"port {port} list longer than 513 beats without last")


class DeframerAgent(uvm_component):
    """Answers every port's list with the descriptors of the ONUs' bursts."""

    def build_phase(self):
        self.populations = {}
        self.schedule = {}
        self.losses = {}
        self.header_errors = {}
        self.extra_allocations = {}
        self.start_delay = {}
        self.margin = 60
        self.last_valid = False
        self.sent = {}
        self.listeners = []
        self.answer = None

    def attach(self, dut, ticker, params, seed, scoreboard, sync_agent):
        self.dut = dut
        self.ticker = ticker
        self.params = params
        self.rng = random.Random(seed)
        self.scoreboard = scoreboard
        self.sync_agent = sync_agent
        self.id_w = params.id_w
        for port in range(params.num_ports):
            self.schedule[port] = deque()
            self.start_delay[port] = 200
            self.sent[port] = 0
        self.next_free = {port: 0 for port in range(params.num_ports)}
        self.widths = {"valid": 1, "alloc_id": self.id_w, "length": 16, "idle": 1,
                       "header_error": 1, "burst_start": 1, "burst_end": 1, "lost": 1,
                       "profile": PROFILE_W}

        # The XGS-PON and GPON variants ignore the profile input, so their rows also run on a
        # design without it
        self.has_profile = hasattr(dut, "i_desc_profile")
        if not self.has_profile:
            del self.widths["profile"]
            scoreboard.check(params.variant != VARIANT_50G,
                             "the design has no i_desc_profile input, which the 25G/50G variant reads")
        ticker.schedule(self._due, drivers=[self._drive])
        self.handles = {}
        self.driven = {}
        for name in self.widths:
            self.handles[name] = getattr(dut, "i_desc_" + name)
            self.handles[name].value = 0
            self.driven[name] = 0
        self.taken = Event()
        cocotb.start_soon(self._clear())
        for name in ("valid", "alloc_id", "occupancy", "crc_error"):
            getattr(dut, "i_dbru_" + name).value = 0

    def population(self, port):
        return self.populations[port]

    def ploamu_of(self, port, profile):
        return self.profiles.ploamu(port, profile)

    def lose_burst(self, port, frame, onu, allocation=0, before=1):
        """Cut off the burst of `onu` in `frame` at its allocation number `allocation`."""
        self.losses[(port, frame, onu)] = (allocation, before)

    def header_error(self, port, frame, alloc_id):
        self.header_errors[(port, frame, alloc_id)] = True

    def unmapped_allocation(self, port, frame, alloc_id, units):
        self.extra_allocations.setdefault((port, frame), []).append((alloc_id, units))

    def send_burst(self, port, allocations, first_cycle, profile=0):
        """Send one burst of [(alloc_id, units)] at the stated rate, independent of any list; the
        units are the ONU's own (4-byte words in the 25G/50G variant)."""
        population = self.populations[port]
        descriptors = []
        for alloc_id, units in allocations:
            pieces = population.fill(alloc_id, units, self.rng, 3)
            descriptors.extend(dict(alloc_id=alloc_id, length=length, idle=idle) for length, idle in pieces)
        descriptors[0]["burst_start"] = 1
        descriptors[0]["profile"] = profile
        descriptors[-1]["burst_end"] = 1
        for number, descriptor in enumerate(descriptors):
            descriptor["cycle"] = first_cycle + DESCRIPTOR_SPACING * number
        self.schedule[port].extend(descriptors)
        self.ticker.kick()

    def flood(self, port, alloc_id, count, first_cycle, length=40):
        """Send one unmapped burst of `count` descriptors on consecutive cycles, above the stated rate."""
        for number in range(count):
            self.schedule[port].append(dict(alloc_id=alloc_id, length=length, cycle=first_cycle + number,
                                            spacing=1, burst_start=int(number == 0),
                                            burst_end=int(number == count - 1)))
        self.ticker.kick()

    def on_sync(self, port, cycle):
        population = self.populations.get(port)
        if population is not None:
            population.frame_tick(self.rng)

    def on_list(self, port, frame_list, start_cycle, end_cycle):
        population = self.populations.get(port)
        if population is None or frame_list.missed:
            return
        sync_cycle = self.sync_agent.last(port)
        deadline = (self.sync_agent.upcoming(port) or end_cycle + 4000) - self.margin
        first = max(end_cycle + 4, (sync_cycle or 0) + self.start_delay[port])

        # Bursts and their allocations, each sent with the profile of its grants; in the 25G/50G
        # variant a quantum of the ONU's rate carries 2^(2 - s) words
        bursts = []
        for record in frame_list.records:
            onu = population.onu_of(record.alloc_id)
            if not bursts or bursts[-1]["onu"] != onu:
                bursts.append({"onu": onu, "profile": record.profile, "allocations": [],
                               "records": []})
            burst = bursts[-1]
            burst["records"].append(record)
            allocations = burst["allocations"]
            data = record.size - (self.ploamu_of(port, record.profile) if record.ploam else 0)
            if self.params.variant == VARIANT_50G:
                data <<= 2 - self.profiles.shift(port, record.profile)
            if not allocations or allocations[-1]["alloc_id"] != record.alloc_id:
                units = data - (population.dbru_units if record.dbru else 0)
                allocations.append({"alloc_id": record.alloc_id, "units": units})
            else:
                allocations[-1]["units"] += data
        for alloc_id, units in self.extra_allocations.pop((port, frame_list.frame), []):
            bursts.append({"onu": None, "profile": 0,
                           "allocations": [{"alloc_id": alloc_id, "units": units}]})

        # Descriptor budget
        allocation_count = sum(len(burst["allocations"]) for burst in bursts)
        if not allocation_count:
            return
        slots = (deadline - first) // DESCRIPTOR_SPACING
        self.scoreboard.check(
            slots >= allocation_count + 2 * len(bursts),
            f"port {port} frame {frame_list.frame}: {allocation_count} allocations do not fit the "
            f"{deadline - first} cycles left in the frame (test period too short)")
        max_frames = max(1, min(6, slots // allocation_count - 1))

        # Descriptors of every burst
        descriptors = []
        for burst in bursts:
            loss = self.losses.pop((port, frame_list.frame, burst["onu"]), None)

            # An ONU that leaves its burst unanswered sends nothing, and the deframer reports
            # every allocation of the burst lost
            if self.answer is not None and burst["onu"] is not None and \
                    not self.answer(port, frame_list.frame, burst["onu"], burst["records"]):
                loss = (0, 0)
            burst_descriptors = []
            for number, allocation in enumerate(burst["allocations"]):
                alloc_id = allocation["alloc_id"]
                if loss is not None and number > loss[0]:
                    burst_descriptors.append(dict(alloc_id=alloc_id, length=0, lost=1))
                    continue
                pieces = population.fill(alloc_id, max(allocation["units"], 1), self.rng, max_frames)
                if loss is not None and number == loss[0]:
                    pieces = pieces[:loss[1]]
                entries = [dict(alloc_id=alloc_id, length=length, idle=idle) for length, idle in pieces]
                if self.header_errors.pop((port, frame_list.frame, alloc_id), False) and entries:
                    entries[self.rng.randrange(len(entries))]["header_error"] = 1
                if loss is not None and number == loss[0]:
                    entries.append(dict(alloc_id=alloc_id, length=0, lost=1))
                burst_descriptors.extend(entries)
            if burst_descriptors:
                burst_descriptors[0]["burst_start"] = 1
                burst_descriptors[0]["profile"] = burst["profile"]
                if loss is None:
                    burst_descriptors[-1]["burst_end"] = 1
            descriptors.extend(burst_descriptors)
        if len(descriptors) > slots:
            self.scoreboard.check(False, f"port {port} frame {frame_list.frame}: {len(descriptors)} "
                                         f"descriptors exceed {slots} slots")
        cycle = first
        for descriptor in descriptors:
            descriptor["cycle"] = cycle
            cycle += DESCRIPTOR_SPACING + (1 if self.rng.random() < 0.2 else 0)
        for listener in self.listeners:
            listener(port, frame_list.frame, descriptors)
        self.schedule[port].extend(descriptors)

    def idle(self):
        return all(not queue for queue in self.schedule.values())

    def _due(self, cycle):
        cycles = [max(queue[0]["cycle"], self.next_free[port])
                  for port, queue in self.schedule.items() if queue]
        return min(cycles) if cycles else None

    def _drive(self, cycle):
        active = []
        for port in range(self.params.num_ports):
            queue = self.schedule[port]
            if queue and queue[0]["cycle"] <= cycle and self.next_free[port] <= cycle:
                descriptor = queue.popleft()
                active.append((port, descriptor))
                self.next_free[port] = cycle + descriptor.get("spacing", DESCRIPTOR_SPACING)
        if not active:
            return
        packed = dict.fromkeys(self.widths, 0)
        for port, descriptor in active:
            packed["valid"] |= 1 << port
            for name, width in self.widths.items():
                if name != "valid":
                    packed[name] |= (descriptor.get(name, 0) & ((1 << width) - 1)) << (width * port)
            self.sent[port] += 1
            self.scoreboard.descriptor(port, cycle, descriptor)
        for name, value in packed.items():
            self._write(name, value)
        self.last_valid = True
        self.taken.set()

    def _write(self, name, value):
        # Skip a write that would not change the input
        if value != self.driven[name]:
            self.handles[name].value = value
            self.driven[name] = value

    async def _clear(self):
        # Clear the descriptor right after the rising edge that takes it, so that the ticker
        # needs no wake for it
        rising = RisingEdge(self.dut.i_clk)
        while True:
            await self.taken.wait()
            self.taken.clear()
            await rising
            for name in self.driven:
                self._write(name, 0)
            self.last_valid = False


def frame_list_of(beats):
    return FrameList.from_beats(beats)
