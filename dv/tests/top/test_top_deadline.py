"""Top-level deadline and utilization tests at full population."""

import os

import cocotb

from cqenv.profiles import VARIANT_50G, codeword, fec_length, ploamu_at
from cqmodel import regs
from deadline_bench import (FRAME_CYCLES, REPORT_SPACING, DeadlineBench,
                            full_load_population, surplus_population)

SEED = 11
SYNC_PERIOD = FRAME_CYCLES * 3 // 4 + 1
CHECKED_LISTS = 9
GAPS = (16, 24, 8, 32)
LIST_BEAT_LIMIT = 4096
UTILIZATION_TARGET = 0.95
UTILIZATION_LISTS = 10
UTILIZATION_WARMUP = 4
SURPLUS_ROUNDS = 4
GUARANTEED_SHARE = 0.8
OCCUPANCY = (1 << 24) - 1
STALE_LIMIT = 15
REPORTED_LIST = 2
FIGURES_AHEAD = 1024
# 25G/50G: FEC on every profile, ONUs spread over rate shifts 0, 1 and 2 by profile
FEC_SHIFTS = (0, 1, 2, 1)


def row_variant():
    """VARIANT of the registry row, known before the design is reached."""
    row = dict(pair.split("=", 1) for pair in os.environ.get("TEST_PARAMETERS", "").split())
    return int(row.get("VARIANT", 0))


def burst_profiles(params):
    """(gap, shift, fec) of the four profiles: FEC and mixed rates on 25G/50G, else plain gaps."""
    if params.variant == VARIANT_50G:
        return [(gap, shift, 1) for gap, shift in zip(GAPS, FEC_SHIFTS)]
    return None


def guarantee_units(params, profiles, onus):
    """Guaranteed units per port, GUARANTEED_SHARE of the frame less the charged overhead.

    Without FEC every ONU is charged the largest gap and the PLOAMu. With FEC each ONU is charged
    its own gap, PLOAMu and one codeword's parity, and the guarantees are scaled down by the
    parity share of the codeword, so the commit check's rounding fits in the share left over."""
    if profiles is None:
        charged = params.onus * (max(GAPS) + params.ploamu)
        return int(GUARANTEED_SHARE * (params.frame - charged)), charged
    charged = 0
    for profile, _ in onus.values():
        gap, shift, _ = profiles[profile]
        data, parity = codeword(params, shift)
        charged += gap + ploamu_at(params, shift) + parity
    data, parity = codeword(params, 0)
    return int(GUARANTEED_SHARE * (params.frame - charged) * data / (data + parity)), charged


def onu_configuration(params):
    """Profiles spread over the ONUs, with a PLOAM request on every sixteenth."""
    return {onu: (onu % 4, int(onu % 16 == 5)) for onu in range(params.onus)}


def watchdog_cycles(params, ports, frames):
    commands = (2 * params.tconts + params.onus) * ports
    return commands * 200 + (frames + 3) * SYNC_PERIOD + 100000


async def first_sync(bench, enabled, onu_of, profiles=None):
    """List 0 was never requested, so it streams empty with missed set."""
    sync_cycle, expected, beats = await bench.sync_all(LIST_BEAT_LIMIT, enabled)
    for port in enabled:
        bench.check_list(port, sync_cycle, expected[port], beats[port], GAPS, onu_of[port].get,
                         profiles)
        bench.check(beats[port][:1] == [1 << 26],
                    f"port {port}: first list {beats[port][:1]}, expected an empty missed list 0")
    return sync_cycle


@cocotb.test()
async def test_deadline(dut):
    """Lists of all ports complete within 75% of the frame with every surplus round running and
    every forecast channel forecasting in every frame. On 25G/50G every profile has FEC and the
    ONUs are spread over rate shifts 0, 1 and 2."""
    bench = DeadlineBench(dut, SEED, forecasts=True)
    params = bench.params
    ports = list(range(params.num_ports))
    await bench.start(watchdog_cycles(params, len(ports), CHECKED_LISTS))

    # Provision guarantees on part of every port, below the frame less the charged overhead
    onus = onu_configuration(params)
    profiles = burst_profiles(params)
    guarantee, charged = guarantee_units(params, profiles, onus)
    populations = [surplus_population(bench.rng, params, guarantee, OCCUPANCY) for _ in ports]
    specs = [entries for entries, _ in populations]
    await bench.provision(specs, GAPS, [onus for _ in ports], poll=STALE_LIMIT << 24,
                          profiles=None if profiles is None else
                          [(shift, fec) for _, shift, fec in profiles])
    refused, _ = await bench.commit_all()
    bench.check(refused == 0, f"stimulus: COMMIT_REFUSED {refused:#06x}, built to pass")
    await bench.enable(ports, cycle_log2=0)
    onu_of = [{entry.alloc_id: entry.onu for _, entry in specs[port]} for port in ports]
    bench.log.info(f"provisioned {params.num_ports} x {params.tconts} T-CONTs by cycle "
                   f"{bench.cycle()} in {bench.elapsed():.0f} s; guarantees of about {guarantee} "
                   f"units per port, commit overhead {charged}, profiles {profiles or GAPS}")

    # First sync
    await bench.wait_cycles(256)
    sync_cycle = await first_sync(bench, ports, onu_of, profiles)
    frame_start = bench.elapsed()

    # Send one large report per T-CONT after the first computations. A report accepted before
    # the computation that sets up the T-CONT's state is never used.
    report_cycles = REPORT_SPACING * params.tconts
    await bench.wait_first_lists(ports, sync_cycle + SYNC_PERIOD - report_cycles - 64)
    first_report = bench.cycle()
    last_report = await bench.report_all({port: populations[port][1] for port in ports})
    bench.check(last_report < sync_cycle + SYNC_PERIOD - 16,
                f"reports end at cycle {last_report}, sync 1 at {sync_cycle + SYNC_PERIOD}")
    bench.log.info(f"{params.tconts} reports per port in cycles {first_report} to {last_report}")

    # Lists 1 onwards at 75% of the frame period
    records = 0
    figures = {port: [] for port in ports}
    registers = None
    for number in range(1, CHECKED_LISTS + 1):
        sync_cycle, expected, beats = await bench.sync_all(LIST_BEAT_LIMIT, ports,
                                                           sync_cycle + SYNC_PERIOD)
        counts = []
        for port in ports:
            streamed = bench.check_list(port, sync_cycle, expected[port], beats[port], GAPS,
                                        onu_of[port].get, profiles)
            if streamed is None:
                continue
            bench.check(streamed.frame == number,
                        f"port {port}: list {streamed.frame} at sync {number}")
            bench.check(not streamed.missed, f"port {port}: list {number} missed")
            counts.append(len(streamed.records))
            records += len(streamed.records)

            # Compare the list's utilization in the registers and in its own records
            if registers is None:
                continue
            granted, capacity = registers[port]
            sizes = sum(record.size for record in streamed.records)
            bench.check(sizes == granted, f"port {port} list {number}: records sum to {sizes}, "
                                          f"GRANTED_UNITS {granted}")
            placed = {onu_of[port][record.alloc_id] for record in streamed.records}
            own_capacity = params.frame - sum(GAPS[onus[onu][0]] for onu in placed)
            parity = list_parity(params, profiles, streamed, onu_of[port])
            figures[port].append((number, granted / (capacity - parity) if capacity else 0.0,
                                  sizes / (own_capacity - parity)))

        # Count the rounds of the computations this sync queued, from the model
        bench.model.advance(bench.cycle())
        rounds = []
        for port in ports:
            work = bench.model.ports[port].last_computation
            if not bench.check(work is not None and work.request.frame == number + 1,
                               f"port {port}: the model has not computed list {number + 1}"):
                continue
            ran = sum(outcome.ran for outcome in work.rounds)
            rounds.append(ran)
            if number + 1 < REPORTED_LIST:
                continue
            bench.check(ran == SURPLUS_ROUNDS and len(work.claims) == params.tconts,
                        f"port {port} list {number + 1}: {ran} rounds ran over "
                        f"{len(work.claims)} T-CONTs, expected {SURPLUS_ROUNDS} over "
                        f"{params.tconts}")
        shares = [figures[port][-1][1] for port in ports if figures[port]
                  and figures[port][-1][0] == number]
        utilization = f", lowest utilization {100 * min(shares):.1f}%" if shares else ""
        bench.log.info(f"sync {number} at cycle {sync_cycle}: record counts {counts}{utilization}, "
                       f"rounds of list {number + 1} {rounds} ({bench.elapsed():.0f} s)")

        # Read the figures of the next list, finished before its sync
        await bench.wait_until(sync_cycle + SYNC_PERIOD - FIGURES_AHEAD)
        registers = {}
        latencies = []
        for port in ports:
            granted = await bench.read_checked(regs.counter_register(port, regs.GRANTED_UNITS))
            capacity = await bench.read_checked(regs.counter_register(port, regs.CAPACITY_UNITS))
            registers[port] = (granted, capacity)
            latencies.append(await bench.read(regs.counter_register(port, regs.LATENCY_LAST)))
        bench.log.info(f"list {number + 1}: LATENCY_LAST largest {max(latencies)} cycles "
                       f"({100 * max(latencies) / FRAME_CYCLES:.1f}% of the frame)")
        await bench.wait_until(sync_cycle + SYNC_PERIOD - 2)
        bench.check("1" not in str(dut.o_list_valid.value),
                    f"list valid high before sync {number + 1}")
    bench.log.info(f"{CHECKED_LISTS} frames in {bench.elapsed() - frame_start:.0f} s")

    # Counters: no miss, no overrun, and the design's own latency figure
    latencies = []
    for port in ports:
        values = await bench.counters(port)
        bench.check(values["MISSES"] == 0, f"port {port}: MISSES {values['MISSES']}")
        bench.check(values["OVERRUNS"] == 0, f"port {port}: OVERRUNS {values['OVERRUNS']}")
        bench.check(values["LATENCY_MAX"] <= SYNC_PERIOD,
                    f"port {port}: LATENCY_MAX {values['LATENCY_MAX']} above {SYNC_PERIOD}")
        latencies.append(values["LATENCY_MAX"])
    worst = max(latencies)
    bench.log.info(f"LATENCY_MAX per port {latencies}; largest {worst} cycles, "
                   f"{100 * worst / FRAME_CYCLES:.1f}% of {FRAME_CYCLES}")

    # Check utilization once the deficits have settled. The requirements set no utilization
    # target for the 25G/50G deadline row, where it is only printed, outside parity.
    lowest = []
    for port in ports:
        steady = [figure for figure in figures[port] if figure[0] > UTILIZATION_WARMUP]
        bench.check(steady, f"port {port}: no list after list {UTILIZATION_WARMUP} measured")
        for number, share, own in steady if profiles is None else ():
            bench.check(share >= UTILIZATION_TARGET and own >= UTILIZATION_TARGET,
                        f"port {port} list {number}: utilization {100 * share:.1f}% of "
                        f"CAPACITY_UNITS, {100 * own:.1f}% of the placed bursts' capacity, "
                        f"target {100 * UTILIZATION_TARGET:.0f}%")
        lowest.extend(min(share, own) for _, share, own in steady)
    if lowest:
        bench.log.info(f"lowest utilization after list {UTILIZATION_WARMUP} "
                       f"{100 * min(lowest):.1f}% over {len(lowest)} lists")
    await bench.check_forecasts()
    bench.log.info(f"{records} records checked, {bench.commands} table commands, "
                   f"{len(bench.failures)} failures, {bench.elapsed():.0f} s")
    bench.finish()


def list_parity(params, profiles, frame_list, onu_of):
    """Parity units of the bursts of a list, 0 without FEC."""
    if profiles is None:
        return 0
    bursts = []
    for record in frame_list.records:
        onu = onu_of[record.alloc_id]
        if not bursts or bursts[-1][0] != onu:
            bursts.append((onu, record.profile, 0))
        onu, profile, data = bursts[-1]
        bursts[-1] = (onu, profile, data + record.size)
    total = 0
    for _, profile, data in bursts:
        _, shift, fec = profiles[profile]
        total += fec_length(params, shift, fec, data) - data
    return total


# The 25G/50G row measures the deadline with FEC on every profile; utilization with FEC and
# mixed rates at full load is measured by top_fec_utilization.
@cocotb.test(skip=row_variant() == VARIANT_50G)
async def test_utilization(dut):
    """Granted units fill at least 95% of each list's capacity under full guaranteed load."""
    bench = DeadlineBench(dut, SEED + 1)
    params = bench.params
    ports = [0, params.num_ports // 2]
    await bench.start(watchdog_cycles(params, len(ports), UTILIZATION_LISTS))

    # Guarantees of each port sum to the frame less every ONU's gap and PLOAMu
    onus = onu_configuration(params)
    overhead = sum(GAPS[profile] + (params.ploamu if ploam else 0)
                   for profile, ploam in onus.values())
    target = params.frame - overhead
    specs = [full_load_population(bench.rng, params, target) if port in ports else []
             for port in range(params.num_ports)]
    # The check charges every ONU the largest gap and the PLOAMu, more than this mix of profiles
    # needs, so the capacity is raised to keep the guarantees unscaled
    await bench.provision(specs, GAPS, [onus if port in ports else {}
                                        for port in range(params.num_ports)], capacity=0xFFFF)
    await bench.commit_all()
    await bench.enable(ports, cycle_log2=0)
    onu_of = {port: {entry.alloc_id: entry.onu for _, entry in specs[port]} for port in ports}
    bench.log.info(f"ports {ports}: guarantees of {target} units per frame, "
                   f"{params.frame} less {overhead} of gaps and PLOAMu")

    # First sync
    await bench.wait_cycles(256)
    sync_cycle = await first_sync(bench, ports, onu_of)
    figures = {port: [] for port in ports}
    for number in range(1, UTILIZATION_LISTS + 1):

        # Figures of list `number`, the last one finished before its sync
        await bench.wait_until(sync_cycle + SYNC_PERIOD - 256)
        registers = {}
        for port in ports:
            granted = await bench.read_checked(regs.counter_register(port, regs.GRANTED_UNITS))
            capacity = await bench.read_checked(regs.counter_register(port, regs.CAPACITY_UNITS))
            registers[port] = (granted, capacity)

        # List `number` and its own sums
        sync_cycle, expected, beats = await bench.sync_all(LIST_BEAT_LIMIT, ports,
                                                           sync_cycle + SYNC_PERIOD)
        for port in ports:
            streamed = bench.check_list(port, sync_cycle, expected[port], beats[port], GAPS,
                                        onu_of[port].get)
            if streamed is None:
                continue
            granted, capacity = registers[port]
            sizes = sum(record.size for record in streamed.records)
            bench.check(sizes == granted, f"port {port} list {number}: records sum to {sizes}, "
                                          f"GRANTED_UNITS {granted}")
            placed = {onu_of[port][record.alloc_id] for record in streamed.records}
            own_capacity = params.frame - sum(GAPS[onus[onu][0]] for onu in placed)
            register_share = granted / capacity if capacity else 0.0
            own_share = sizes / own_capacity
            figures[port].append((number, register_share, own_share))
            bench.log.info(f"port {port} list {number}: {len(streamed.records)} records, "
                           f"{sizes} units granted, CAPACITY_UNITS {capacity} "
                           f"({100 * register_share:.1f}%), capacity of the placed bursts "
                           f"{own_capacity} ({100 * own_share:.1f}%)")

    # Steady state after the carry has built up
    for port in ports:
        deferred = await bench.read(regs.counter_register(port, regs.DEFERRED_BURSTS))
        steady = [figure for figure in figures[port] if figure[0] > UTILIZATION_WARMUP]
        lowest = min(min(share, own) for _, share, own in steady)
        bench.log.info(f"port {port}: lowest utilization after list {UTILIZATION_WARMUP} "
                       f"{100 * lowest:.1f}%, {deferred} bursts deferred")
        for number, share, own in steady:
            bench.check(share >= UTILIZATION_TARGET and own >= UTILIZATION_TARGET,
                        f"port {port} list {number}: utilization {100 * share:.1f}% of "
                        f"CAPACITY_UNITS, {100 * own:.1f}% of the placed bursts' capacity, "
                        f"target {100 * UTILIZATION_TARGET:.0f}%")
    bench.finish()
