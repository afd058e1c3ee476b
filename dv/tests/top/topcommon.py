"""Shared scenarios of the top-level tests."""

from cqenv import CbrSource, OnOffSource, PoissonSource, TcontSpec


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
