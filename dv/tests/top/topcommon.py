"""Shared scenarios of the top-level tests."""

from cqenv import CbrSource, OnOffSource, PoissonSource, TcontSpec

from cqmodel import regs

# Kp = Ki = 1.0, the largest gains the weighted gains keep; a backlogged T-CONT reaches its
# maximum through the probe, from its first fully used reading at the estimate's floor
FAST_GAINS = 0x1000_1000
UTILIZATION_TARGET = 0.95


def random_population(rng, params, count, onus=None, first_alloc_id=0x100, fixed_share=0.5,
                      load=0.6, intervals=range(1, 9)):
    """T-CONTs with fixed (intervals 1 to 8) and assured figures whose guarantees fill `load` of a frame."""
    onus = onus or params.onus
    budget = params.frame * load / count
    specs = []
    alloc_ids = rng.sample(range(first_alloc_id, (1 << params.id_w) - 64), count)
    for index in range(count):
        onu = index % onus
        fixed_size = 0
        interval = 1
        if rng.random() < fixed_share:
            interval = rng.choice(list(intervals))
            fixed_size = max(1, int(budget * interval * rng.uniform(0.2, 0.6)))
            fixed_size = min(fixed_size, params.max_grant)
        assured = int(budget * rng.uniform(0.1, 0.5))
        maximum = assured + int(budget * rng.uniform(0.0, 1.0))
        kind = rng.randrange(3)
        if kind == 0:
            source = CbrSource(int(assured * rng.uniform(0.5, 1.5)) + 1)
        elif kind == 1:
            source = OnOffSource(int(maximum * rng.uniform(0.8, 1.5)) + 1, 4, 3)
        else:
            source = PoissonSource(rng.uniform(1, 4), max(1, assured // 2))
        specs.append(TcontSpec(index, alloc_ids[index], onu, fixed_size=fixed_size, interval=interval,
                               assured=assured, maximum=maximum, source=source,
                               reporting=1 if rng.random() < 0.2 else 0, weight=rng.randrange(256),
                               nonassured=rng.randrange(1000)))
    return specs


async def standard_port(test, port, specs, cycle_log2=0, gaps=(0, 0, 0, 0), profiles=None,
                        ploam=(), reserve=32):
    """Configure, provision and commit one port, then enable it."""
    await test.configure_port(port, cycle_log2=cycle_log2, gaps=gaps, reserve=reserve)
    await test.provision(port, specs, onu_profiles=profiles, ploam=ploam)
    await test.regs.commit(1 << port)
    await test.enable(port, cycle_log2)


async def check_states(test, port, indices, margin=200):
    """Read T-CONT states between computations of the port and compare them with the model."""
    await test.settle(port)
    for index in indices:
        upcoming = test.env.sync.upcoming(port)
        if upcoming is not None and upcoming - test.ticker.cycle < margin:
            await test.ticker.until(upcoming + 1)
            await test.settle(port)
        await test.regs.read_state(port, index)


def grants_by_frame(test, port):
    """Return a dict, filled as lists stream, of list frame to {alloc-ID: granted units}."""
    grants = {}

    def collect(list_port, frame_list, start, end):
        if list_port != port or frame_list.missed:
            return
        units = grants.setdefault(frame_list.frame, {})
        for record in frame_list.records:
            units[record.alloc_id] = units.get(record.alloc_id, 0) + record.size

    test.scoreboard.list_hooks.append(collect)
    return grants


def backlogged_population(rng, params, count, first_alloc_id=0x100, guaranteed_share=0.3,
                          load=0.5, headroom=None):
    """Every T-CONT backlogged: sources far above their maximum, mixed guaranteed, non-assured and
    best-effort figures, weights 1 to 255; guarantees sum to about `load` of a frame. `headroom`
    (lowest, highest) draws each maximum's part above the assured figure instead of the mix of
    small and large ones."""
    budget = params.frame * load / (count * guaranteed_share)
    alloc_ids = rng.sample(range(first_alloc_id, (1 << params.id_w) - 64), count)
    specs = []
    for index in range(count):
        assured = int(budget * rng.uniform(0.5, 1.5)) if rng.random() < guaranteed_share else 0
        if headroom is None:
            maximum = assured + rng.choice((50, rng.randint(50, 400), rng.randint(400, 3000)))
        else:
            maximum = assured + rng.randint(*headroom)
        nonassured = rng.choice((0, rng.randint(0, maximum - assured)))
        specs.append(TcontSpec(index, alloc_ids[index], index % params.onus, assured=assured,
                               maximum=maximum, nonassured=nonassured, weight=rng.randint(1, 255),
                               source=CbrSource(2 * maximum + 100)))
    return specs


async def measure_utilization(test, ports, lists, warmup):
    """Read GRANTED_UNITS and CAPACITY_UNITS of every list of `ports` (checked against the model),
    print them, and check the target in every list after `warmup`."""
    figures = {port: [] for port in ports}
    for _ in range(lists):
        await test.frames_all(ports, 1)
        for port in ports:
            await test.settle(port)
        for port in ports:
            frame = test.model.ports[port].frame_counter
            granted = await test.regs.read_counter(port, regs.GRANTED_UNITS)
            capacity = await test.regs.read_counter(port, regs.CAPACITY_UNITS)
            share = granted / capacity if capacity else 0.0
            figures[port].append((frame, granted, capacity, share))
            test.logger.info(f"port {port} list {frame}: GRANTED_UNITS {granted}, CAPACITY_UNITS "
                             f"{capacity}, {100 * share:.1f}%")
    for port in ports:
        steady = [figure for figure in figures[port] if figure[0] > warmup]
        test.scoreboard.check(steady, f"port {port}: no list after list {warmup} measured")
        low = [(frame, f"{100 * share:.1f}%") for frame, _, _, share in steady
               if share < UTILIZATION_TARGET]
        lowest = min(share for *_, share in steady)
        test.logger.info(f"port {port}: lowest utilization after list {warmup} {100 * lowest:.1f}% "
                         f"over {len(steady)} lists, target {100 * UTILIZATION_TARGET:.0f}%")
        test.scoreboard.check(not low,
                              f"port {port}: lists below {100 * UTILIZATION_TARGET:.0f}% of "
                              f"CAPACITY_UNITS: {low}")
    return figures
