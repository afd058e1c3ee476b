"""Wake latency of dozing ONUs: traffic on a probe T-CONT wakes the ONU within the wake bound,
traffic on another T-CONT waits for the software's mode write."""

import statistics

import cocotb
import pyuvm

from cqenv import CbrSource, CqBaseTest, TcontSpec
from cqenv.power import MODE_AWAKE, MODE_DOZE, PROBES, WAKES, DozeOnu, PowerBench, PowerSoftware, probe_frame
from cqmodel import regs

from top.powercommon import ListWatch, placed, power_port, set_probe, write_power

PERIOD = 3000
PROBE_SIZE = 64
WAKE_THRESHOLD = 16
ARRIVAL_UNITS = 800
# Port 0 runs DBA cycles of one frame, port 1 of eight
CYCLE_LOG2 = {0: 0, 1: 3}
# Doze exponents of the three phases and the wakes each probe ONU goes through in each
PHASES = ((0, 2), (3, 2), (7, 1))
REPORTING_ONUS = range(1, 5)
PROBED_ONUS = range(1, 10)
UNPROBED_ONUS = range(10, 13)
BACKGROUND_ONUS = (0, 13, 14, 15)


def probe_id(onu):
    return 0x200 + onu


def marker_id(onu):
    return 0x300 + onu


class Episode:
    """One doze of one ONU: the first list of the doze, the arrival frame and T-CONT, and the
    first list that grants the ONU in full again."""

    def __init__(self, port, onu, kind, first, arrival, alloc_id, doze_log2):
        self.port = port
        self.onu = onu
        self.kind = kind
        self.first = first
        self.arrival = arrival
        self.alloc_id = alloc_id
        self.doze_log2 = doze_log2
        self.awake = None
        self.arrived = False


@pyuvm.test()
class PowerWake(CqBaseTest):
    """Twelve ONUs per port doze, each with a probe T-CONT and a T-CONT with a fixed grant in
    every frame, which marks the lists that grant the ONU in full. Four ONUs report on their probe
    T-CONT. Traffic arrives at a random frame of the probe cycle on the probe T-CONT (ONUs 1 to
    9) or on the other T-CONT (ONUs 10 to 12). With doze exponents 0, 3 and 7 and DBA cycles of 1
    (port 0) and 8 frames (port 1), the first list with the ONU awake comes within 2^kd + L + 2
    frames of the arrival, 2^kd + 3 for a reporting probe T-CONT, and traffic on the other T-CONT
    waits for the software's mode write. While it dozes, the ONU gets nothing but its probes, one
    in each probe frame. Every list, wake flag, WAKES and PROBES match the model."""

    SEED = 1301
    WATCHDOG_CYCLES = 2_000_000

    async def body(self):
        ports = (0, 1)
        self.software = PowerSoftware(self)
        self.bench = PowerBench(self, self.software)
        self.watch = ListWatch(self, ports)
        self.episodes = []
        self.open = {}
        self.doze_log2 = {}
        for port in ports:
            await self.setup_port(port, PHASES[0][0])
        self.env.sync.listeners.append(self.on_sync)
        self.watch.hooks.append(self.on_list)
        self.start_syncs({port: PERIOD for port in ports}, {1: PERIOD // 2})
        await self.frames_all(ports, 4)
        self.software.start(ports)

        for doze_log2, wakes in PHASES:
            if doze_log2 != self.doze_log2[0]:
                async with self.software.lock:
                    for port in ports:
                        await self.software.between_passes(port)
                        await write_power(self, port, PROBE_SIZE, doze_log2, 3, WAKE_THRESHOLD)
                        self.doze_log2[port] = doze_log2
                        self.software.set_exponents(port, doze_log2, 3)
                        self.software.request_delay[port] = (1 << doze_log2) + (1 << CYCLE_LOG2[port]) + 6
            tasks = [cocotb.start_soon(self.run_onu(port, onu, wakes)) for port in ports
                     for onu in list(PROBED_ONUS) + list(UNPROBED_ONUS)]
            for task in tasks:
                await task
            self.report(doze_log2)
        self.software.stop()
        await self.frames_all(ports, 2)
        self.final_report(ports)
        await self.check_counts(ports)

    async def setup_port(self, port, doze_log2):
        specs = []
        for onu in list(PROBED_ONUS) + list(UNPROBED_ONUS):
            probe = TcontSpec(2 * onu, probe_id(onu), onu, assured=200, maximum=1500, weight=4,
                              reporting=1 if onu in REPORTING_ONUS else 0)
            specs.append(set_probe(probe))
            specs.append(TcontSpec(2 * onu + 1, marker_id(onu), onu, fixed_size=16, assured=100,
                                   maximum=600, weight=4))
        for number, onu in enumerate(BACKGROUND_ONUS):
            specs.append(TcontSpec(32 + 2 * number, 0x400 + 2 * number, onu, assured=300,
                                   maximum=3000, nonassured=1000, weight=16,
                                   source=CbrSource(900 + 200 * number)))
            specs.append(TcontSpec(33 + 2 * number, 0x401 + 2 * number, onu, maximum=2000,
                                   weight=8, source=CbrSource(400)))
        await power_port(self, port, specs, PROBE_SIZE, doze_log2, 3, WAKE_THRESHOLD,
                         cycle_log2=CYCLE_LOG2[port], ploam=(0,))
        self.doze_log2[port] = doze_log2
        self.software.set_exponents(port, doze_log2, 3)
        self.software.request_delay[port] = (1 << doze_log2) + (1 << CYCLE_LOG2[port]) + 6
        population = self.env.deframer.population(port)
        for onu in list(PROBED_ONUS) + list(UNPROBED_ONUS):
            self.software.add(DozeOnu(port, onu, population, [probe_id(onu)]))

    def frame_of(self, port):
        """The list that the port's last sync started streaming."""
        return self.model.ports[port].frame_counter - 1

    def on_sync(self, port, cycle):
        frame = self.frame_of(port)
        population = self.env.deframer.population(port)
        for episode in self.open.values():
            if episode.port == port and episode.arrival == frame and not episode.arrived:
                population.tconts[episode.alloc_id].sdus.arrive(ARRIVAL_UNITS)
                episode.arrived = True

    def on_list(self, port, frame_list):
        frame = frame_list.frame
        for episode in self.open.values():
            if episode.port != port or frame < episode.first or episode.awake is not None:
                continue
            records = [record for record in frame_list.records
                       if record.alloc_id in (probe_id(episode.onu), marker_id(episode.onu))]
            if any(record.alloc_id == marker_id(episode.onu) for record in records):
                episode.awake = frame
                continue
            self.scoreboard.check(not frame_list.missed,
                                  f"port {port} list {frame} missed while ONU {episode.onu} dozes")

            # Dozing: one probe of Pz units with the PLOAMu in each probe frame, nothing else
            due = probe_frame(frame, episode.onu, episode.doze_log2)
            sizes = [(record.alloc_id, placed(self, port, record), record.ploam) for record in records]
            expected = [(probe_id(episode.onu), PROBE_SIZE, 1)] if due else []
            self.scoreboard.check(
                sizes == expected,
                f"port {port} list {frame}: dozing ONU {episode.onu} granted {sizes}, expected "
                f"{expected} (probe frame {due})")

    async def run_onu(self, port, onu, wakes):
        software = self.software
        model = software.onus[(port, onu)]
        population = self.env.deframer.population(port)
        cycle = 1 << CYCLE_LOG2[port]
        for _ in range(wakes):
            # Doze once every queue of the ONU has been empty for two lists
            quiet = 0
            while quiet < 2 or model.mode != MODE_AWAKE:
                await self.frames(port, 1)
                quiet = 0 if model.traffic() or model.mode != MODE_AWAKE else quiet + 1
            doze_log2 = self.doze_log2[port]
            first = await software.write_mode(port, onu, MODE_DOZE, "test")
            probed = onu in PROBED_ONUS
            arrival = first + cycle + self.rng.randrange(1 << doze_log2)
            kind = ("report" if onu in REPORTING_ONUS else "probe") if probed else "unprobed"
            episode = Episode(port, onu, kind, first, arrival,
                              probe_id(onu) if probed else marker_id(onu), doze_log2)
            self.open[(port, onu)] = episode

            # Wait for the first list that grants the ONU in full
            while episode.awake is None:
                await self.frames(port, 1)
            del self.open[(port, onu)]
            self.episodes.append(episode)
            self.check_episode(episode, cycle)
            while model.mode != MODE_AWAKE:
                await self.frames(port, 1)

    def check_episode(self, episode, cycle):
        latency = episode.awake - episode.arrival
        where = (f"port {episode.port} ONU {episode.onu} ({episode.kind}, 2^kd {1 << episode.doze_log2}, "
                 f"L {cycle}): doze from list {episode.first}, traffic in frame {episode.arrival}, "
                 f"first awake list {episode.awake}")
        self.logger.info(f"{where}, {latency} frames")
        self.scoreboard.check(episode.awake > episode.arrival, f"{where}: awake before the traffic")
        if episode.kind == "unprobed":
            # The block cannot see this traffic: the ONU wakes with the software's mode write
            writes = [first for port, onu, mode, first, why in self.software.writes
                      if (port, onu, mode) == (episode.port, episode.onu, MODE_AWAKE)
                      and first > episode.first]
            self.scoreboard.check(writes and writes[0] == episode.awake,
                                  f"{where}: software wrote awake for list {writes[:1]}")
            self.scoreboard.check(not any(entry[:2] == (episode.port, episode.onu)
                                          and entry[3] == episode.first
                                          for entry in self.software.woken),
                                  f"{where}: the block set the wake flag")
            return
        bound = (1 << episode.doze_log2) + (3 if episode.kind == "report" else cycle + 2)
        episode.bound = bound
        self.scoreboard.defer_check(latency <= bound, f"{where}: {latency} frames, bound {bound}")
        self.scoreboard.defer_check(any(entry[:2] == (episode.port, episode.onu)
                                        and entry[3] == episode.first
                                        for entry in self.software.woken),
                                    f"{where}: no wake flag seen")

    def report(self, doze_log2):
        for kind in ("probe", "report"):
            for port in (0, 1):
                latencies = [episode.awake - episode.arrival for episode in self.episodes
                             if episode.kind == kind and episode.port == port
                             and episode.doze_log2 == doze_log2]
                if latencies:
                    bound = (1 << doze_log2) + (3 if kind == "report" else (1 << CYCLE_LOG2[port]) + 2)
                    self.logger.info(
                        f"wake latency, 2^kd {1 << doze_log2}, L {1 << CYCLE_LOG2[port]}, {kind} "
                        f"T-CONT: worst {max(latencies)}, mean {statistics.mean(latencies):.2f} "
                        f"frames over {len(latencies)} wakes, bound {bound}")

    def final_report(self, ports):
        probed = [episode for episode in self.episodes if episode.kind != "unprobed"]
        latencies = [episode.awake - episode.arrival for episode in probed]
        self.scoreboard.check(len(latencies) >= 64, f"only {len(latencies)} wakes by the block")
        margins = [episode.bound - (episode.awake - episode.arrival) for episode in probed]
        self.logger.info(f"wake latency over {len(latencies)} wakes by the block: worst "
                         f"{max(latencies)}, mean {statistics.mean(latencies):.2f} frames; least "
                         f"margin to the bound {min(margins)} frames")
        unprobed = [episode.awake - episode.arrival for episode in self.episodes
                    if episode.kind == "unprobed"]
        self.logger.info(f"traffic on other T-CONTs: {len(unprobed)} wakes by the software, worst "
                         f"{max(unprobed)}, mean {statistics.mean(unprobed):.2f} frames")

    async def check_counts(self, ports):
        async with self.software.lock:
            for port in ports:
                await self.settle(port)
                wakes = await self.regs.read_utilization(port, WAKES)
                expected = sum(1 for episode in self.episodes
                               if episode.port == port and episode.kind != "unprobed")
                self.scoreboard.check(wakes == expected, f"port {port} WAKES {wakes}, "
                                                         f"{expected} wakes by the block")
                await self.regs.read_utilization(port, PROBES)
                await self.check_counters(port)
            await self.regs.read(regs.IRQ_STATUS)
