"""A rate change of a sleeping ONU, then its wake."""

import pyuvm

from cqenv import CbrSource, CqBaseTest, TcontSpec
from cqenv.power import MODE_SLEEP, WAKES, PowerBench, PowerSoftware, SleepOnu
from cqmodel import regs

from top.forecastcommon import read_states
from top.powercommon import ListWatch, power_port, set_probe
from top.profilecommon import require_profile_input
from top.topcommon import FAST_GAINS

PERIOD = 4000
CYCLE_LOG2 = 1
PROBE_SIZE = 48
WAKE_THRESHOLD = 16
ONU = 1
PI_FIELDS = ("demand", "integral")


@pyuvm.test()
class PowerRateChange(CqBaseTest):
    """ONU 1 of the 25G/50G build carries a probe T-CONT with an assured figure, an estimated
    T-CONT and a T-CONT with a fixed grant in every frame. Its traffic stops, it goes to cyclic
    sleep (aware 4 frames of 8, 2^ks = 2), and while it sleeps a commit moves it from 49.7664
    Gb/s to 24.8832 Gb/s through a new profile index. Traffic then reaches its probe T-CONT, and
    the probe of its next aware period wakes it. The states of its T-CONTs, read after every
    computation, match the model; their PI figures do not move while the ONU sleeps, apart from
    the commit's rescale, nor before the first DBA-cycle opening whose observations all come
    from computations with the ONU awake."""

    SEED = 1341
    WATCHDOG_CYCLES = 1_500_000

    async def body(self):
        require_profile_input(self)
        port = 0
        cycle = 1 << CYCLE_LOG2
        software = PowerSoftware(self, request_delay=40)
        self.software = software
        PowerBench(self, software)
        watch = ListWatch(self, [port])
        profiles = [(0, 0), (1, 0), (2, 1), (0, 1)]
        onu_profiles = {onu: 0 for onu in range(4)}
        moved = [
            set_probe(TcontSpec(0, 0x300, ONU, assured=300, maximum=2000, weight=8,
                                source=CbrSource(600))),
            TcontSpec(1, 0x301, ONU, maximum=2500, nonassured=400, weight=20, source=CbrSource(1500)),
            TcontSpec(2, 0x302, ONU, fixed_size=16, maximum=100),
        ]
        others = [TcontSpec(4 + number, 0x400 + number, onu, assured=400, maximum=3000,
                            nonassured=1000, weight=8, source=CbrSource(1500))
                  for number, onu in enumerate((0, 2, 3))]
        await power_port(self, port, moved + others, PROBE_SIZE, 3, 1, WAKE_THRESHOLD,
                         cycle_log2=CYCLE_LOG2, gains=FAST_GAINS, profiles=profiles,
                         onu_profiles=onu_profiles, ploam=(0,))
        software.set_exponents(port, 3, 1)
        population = self.env.deframer.population(port)
        sleeper = software.add(SleepOnu(port, ONU, population, [0x300], 4, 4))
        self.start_syncs({port: PERIOD}, {})
        await self.frames(port, 12)

        # Traffic stops and drains, then the ONU sleeps
        for spec in moved:
            population.tconts[spec.alloc_id].source = None
        while sleeper.traffic():
            await self.frames(port, 1)
        await self.frames(port, 2)
        software.start([port])
        first = await software.write_mode(port, ONU, MODE_SLEEP)
        history = []
        await self.follow(port, history, 2 * cycle + 2)

        # New profile index, taken by a commit at a boundary while the ONU sleeps
        async with software.lock:
            result = await self.regs.onu_write(port, ONU, profile=1)
            self.scoreboard.check(result == 0, f"ONU {ONU} write answered {result}")
            while True:
                await self.wait_sync(port, 8)
                if self.model.ports[port].frame_counter % cycle == 0:
                    break
            await self.regs.commit(1 << port)
            commit = self.model.ports[port].frame_counter + cycle
        await self.follow(port, history, 3 * cycle + 2)
        self.check_held(history, first + 2 * cycle, None, commit)

        # Traffic on the probe T-CONT wakes the ONU in its next aware period
        await self.settle(port)
        population.tconts[0x300].sdus.arrive(1500)
        arrival = self.model.ports[port].frame_counter
        awake = None
        while awake is None or history[-1][0] < awake + 3 * cycle + 2:
            self.scoreboard.check(history[-1][0] < arrival + 40,
                                  f"ONU {ONU} not awake 40 frames after the traffic of frame {arrival}")
            await self.follow(port, history, 1)
            if awake is None:
                frames = sorted(frame for frame in watch.lists[port] if frame > arrival)
                awake = next((frame for frame in frames if watch.records(port, frame, [0x302])), None)
        opening = -(-(awake + cycle + 1) // cycle) * cycle
        self.logger.info(f"sleep from list {first}, commit at {commit}, traffic in frame {arrival}, "
                         f"first awake list {awake}, hold may clear from computation {opening}")
        self.check_held(history, commit + 2 * cycle, opening, None)
        software.stop()
        await self.frames(port, 1)
        async with software.lock:
            await self.regs.read_utilization(port, WAKES)
            await self.check_counters(port)
            await self.regs.read(regs.IRQ_STATUS)

    async def follow(self, port, history, count):
        """Read the states of the ONU's T-CONTs after each of `count` computations."""
        for _ in range(count):
            await self.frames(port, 1)
            async with self.software.lock:
                states = await read_states(self, port, [0, 1])
            history.append((self.model.ports[port].frame_counter, states))

    def check_held(self, history, start, end, before):
        """PI figures of every state read from computation `start` to before `end` (open when
        None) and before `before` (open when None) are those of the first of them."""
        held = [(frame, states) for frame, states in history
                if frame >= start and (end is None or frame < end) and (before is None or frame < before)]
        if not held:
            return
        reference = held[0][1]
        for frame, states in held[1:]:
            for index, state in states.items():
                figures = tuple(getattr(state, name) for name in PI_FIELDS)
                expected = tuple(getattr(reference[index], name) for name in PI_FIELDS)
                self.scoreboard.check(figures == expected,
                                      f"index {index} PI figures {figures} after computation {frame}, "
                                      f"held at {expected} from {held[0][0]}")
