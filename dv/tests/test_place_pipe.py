"""Placement pass pipeline testbench: the shortfall split, probes and the pass figures."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

import packer_ref as ref

CLOCK_NS = 10
PLACE_LATENCY = 4
DEFICIT_W = 24
DEFICIT_MAX = (1 << (DEFICIT_W - 1)) - 1
DEFICIT_MIN = -(1 << (DEFICIT_W - 1))
CYCLE_MAX = (1 << 20) - 1
FIGURE_MASK = (1 << 32) - 1
# Packed layouts, (name, width) from bit 0 upwards
STATE_FIELDS = (("last_grant", 16), ("dbru_age", 4), ("dbru_seq", 4), ("deficit_be", 24),
                ("deficit_na", 24), ("carry", 16), ("fixed_countdown", 3), ("demand", 16),
                ("integral", 24), ("valid", 1), ("unserved", 16), ("poll_countdown", 8),
                ("remaining", 24), ("cycle_granted", 20), ("caution", 2), ("probe", 1),
                ("fresh", 1), ("carry_age", 3), ("fc_backlog", 16), ("fc_last", 1),
                ("fc_cycle", 1), ("fc_edge", 1), ("rate_shift", 2), ("rescale_hold", 1),
                ("lp_last", 1), ("lp_prior", 1), ("lp_cycle", 1), ("awake_cycle", 1),
                ("lp_edge", 1), ("epoch_mean", 16), ("epoch_count", 5), ("low", 1))
SCRATCH_FIELDS = (("given_be", 16), ("given_na", 16), ("deficit_be", 24), ("deficit_na", 24),
                  ("residual_be", 16), ("residual_na", 16), ("records", 2), ("grant", 16),
                  ("need", 16), ("ploam", 1), ("fec", 1), ("shift", 2), ("charge", 17),
                  ("weight", 8), ("hungry", 1), ("active", 1), ("dbru", 1), ("onu", 8),
                  ("alloc_id", 14), ("hi", 16), ("forecast", 1), ("probe", 1))
SIGNED = {"deficit_na", "deficit_be"}


def pack(fields, values):
    word, shift = 0, 0
    for name, width in fields:
        word |= (values.get(name, 0) & ((1 << width) - 1)) << shift
        shift += width
    return word


def unpack(fields, word):
    values, shift = {}, 0
    for name, width in fields:
        value = (word >> shift) & ((1 << width) - 1)
        if name in SIGNED and value >> (width - 1):
            value -= 1 << width
        values[name] = value
        shift += width
    return values


def sat(value):
    return min(max(value, DEFICIT_MIN), DEFICIT_MAX)


def place(variant, state, scratch, placed):
    """New state and dropped units of one T-CONT, as the Placement pass and Low-power service give."""
    frame = ref.frame_units(variant)
    new = dict(state)
    dropped = 0
    if scratch["active"]:
        new["deficit_na"] = scratch["deficit_na"]
        new["deficit_be"] = scratch["deficit_be"]
        new["unserved"] = scratch["need"] if scratch["hungry"] and scratch["records"] == 0 else 0
    if scratch["records"] > 0:
        new["last_grant"] = placed
        if not scratch["probe"]:
            short = scratch["grant"] - placed
            back = min(short, scratch["given_na"] + scratch["given_be"])
            back_be = min(back, scratch["given_be"])
            new["deficit_be"] = sat(new["deficit_be"] + back_be * 256)
            new["deficit_na"] = sat(new["deficit_na"] + (back - back_be) * 256)
            carry = state["carry"] + short - back
            new["carry"] = min(carry, frame)
            dropped = max(carry - frame, 0)
    new["cycle_granted"] = min(state["cycle_granted"] + placed, CYCLE_MAX)
    new["remaining"] = max(state["remaining"] - placed, 0)
    return new, dropped


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.variant = int(dut.VARIANT.value)
        self.tconts = int(dut.TCONTS_PER_PORT.value)
        self.onus = int(dut.ONUS_PER_PORT.value)
        self.feed_stage = int(dut.FEED_STAGE.value)
        self.frame = ref.frame_units(self.variant)
        self.split = ref.split_units(self.variant)
        self.cycle = 0
        assert len(dut.i_state) == sum(width for _, width in STATE_FIELDS), "state layout differs"
        assert len(dut.i_scratch) == sum(width for _, width in SCRATCH_FIELDS), "scratch layout differs"

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start())
        for name in ("i_comp_start", "i_freeze", "i_issue", "i_issue_index", "i_answer_valid",
                     "i_answer_units", "i_state", "i_scratch"):
            getattr(dut, name).value = 0
        dut.i_rst_n.value = 0
        for _ in range(3):
            await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        await FallingEdge(dut.i_clk)

    def random_tcont(self, probe_share):
        rng = self.rng
        state = {name: rng.randrange(1 << width) for name, width in STATE_FIELDS}
        for name in SIGNED:
            state[name] = rng.randrange(DEFICIT_MIN, DEFICIT_MAX + 1)
        state["carry"] = rng.choice([0, rng.randrange(self.frame + 1), self.frame])
        probe = rng.random() < probe_share
        records = rng.choice([0, 1, 1, 1, 2, 3])
        grant = rng.randrange((records - 1) * self.split + 1, records * self.split + 1) if records else 0
        if probe and records:
            grant = rng.randrange(1, min(self.split, 600) + 1)
            records = 1
        given = 0 if probe else rng.randrange(grant + 1)
        given_be = rng.randrange(given + 1)
        scratch = {name: rng.randrange(1 << width) for name, width in SCRATCH_FIELDS}
        scratch.update(
            records=records, grant=grant, given_na=given - given_be, given_be=given_be, forecast=0,
            probe=int(probe), hungry=0 if probe else rng.randrange(2), onu=rng.randrange(self.onus),
            active=1 if probe or records else int(rng.random() < 0.7))
        for name in SIGNED:
            scratch[name] = 0 if probe else rng.randrange(DEFICIT_MIN, DEFICIT_MAX + 1)
        if probe:
            scratch["need"] = 0
        if records:
            roll = rng.random()
            placed = grant if roll < 0.4 else (0 if roll < 0.6 else rng.randrange(grant + 1))
        else:
            placed = 0
        return state, scratch, placed

    async def computation(self, count, probe_share, label):
        dut = self.dut
        tconts = [self.random_tcont(probe_share) for _ in range(count)]
        dut.i_comp_start.value = 1
        await FallingEdge(dut.i_clk)
        dut.i_comp_start.value = 0
        self.cycle += 1

        # Issue every T-CONT, a feed answered PLACE_LATENCY clock cycles later
        issued = {}
        answers = {}
        written = []
        index = 0
        wait = 0
        while len(written) < count:
            cycle = self.cycle
            dut.i_issue.value = 0
            if index < count and wait == 0:
                dut.i_issue.value = 1
                dut.i_issue_index.value = index % self.tconts
                issued[cycle] = index
                wait = max(tconts[index][1]["records"], 1) + (self.rng.randrange(3) if self.rng.random() < 0.3 else 0)
                index += 1
            wait = max(wait - 1, 0)
            at_feed = issued.get(cycle - self.feed_stage)
            if at_feed is not None:
                dut.i_state.value = pack(STATE_FIELDS, tconts[at_feed][0])
                dut.i_scratch.value = pack(SCRATCH_FIELDS, tconts[at_feed][1])
            else:
                dut.i_state.value = self.rng.randrange(1 << len(dut.i_state))
                dut.i_scratch.value = pack(SCRATCH_FIELDS, {"records": 0})
            answer = answers.pop(cycle, None)
            dut.i_answer_valid.value = int(answer is not None)
            dut.i_answer_units.value = answer if answer is not None else self.rng.randrange(1 << 16)

            # Outputs of this clock cycle
            await ReadOnly()
            consume = int(dut.o_consume.value)
            assert consume == (at_feed is not None), f"{label}: consume {consume} at cycle {cycle}"
            if int(dut.o_feed.value):
                state, scratch, placed = tconts[at_feed]
                assert scratch["records"] > 0, f"{label}: T-CONT {at_feed} fed without records"
                got = (int(dut.o_feed_onu.value), int(dut.o_feed_units.value), int(dut.o_feed_records.value))
                want = (scratch["onu"] % self.onus, scratch["grant"], scratch["records"])
                assert got == want, f"{label}: T-CONT {at_feed} fed {got}, expected {want}"
                answers[cycle + PLACE_LATENCY] = placed
            elif at_feed is not None:
                assert tconts[at_feed][1]["records"] == 0, f"{label}: T-CONT {at_feed} not fed"
            if int(dut.o_wb.value):
                position = len(written)
                state, scratch, placed = tconts[position]
                assert int(dut.o_wb_index.value) == position % self.tconts, f"{label}: write-back order"
                got = unpack(STATE_FIELDS, int(dut.o_state.value))
                want, _ = place(self.variant, state, scratch, placed)
                for name, value in want.items():
                    assert got[name] == value, (
                        f"{label}: T-CONT {position} (probe {scratch['probe']}, grant {scratch['grant']}, "
                        f"placed {placed}) {name} {got[name]}, expected {value}"
                    )
                written.append(position)
            await FallingEdge(dut.i_clk)
            self.cycle += 1

        # Figures of the pass, complete two clock cycles after the last write-back
        for _ in range(3):
            await FallingEdge(dut.i_clk)
            self.cycle += 1
        dropped = sum(place(self.variant, *tcont)[1] for tcont in tconts) & FIGURE_MASK
        probes = sum(scratch["probe"] and scratch["records"] > 0 and placed > 0 for _, scratch, placed in tconts)
        records = sum(ref.records_needed(placed, self.variant) for _, _, placed in tconts)
        got = (int(dut.o_dropped.value), int(dut.o_probes.value), int(dut.o_records_expected.value))
        assert got == (dropped, probes, records), (
            f"{label}: dropped, probes and records {got}, expected {(dropped, probes, records)}"
        )
        return tconts


def seed_of(name):
    return sum(ord(character) * (index + 1) for index, character in enumerate(name))


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_shortfall(dut):
    """Shortfall returns, carry and drops of every T-CONT, and a probe's dropped shortfall."""
    bench = Bench(dut, seed_of("shortfall"))
    await bench.start()
    seen = {"probe short": 0, "probe placed": 0, "probe deferred": 0, "returned": 0, "carried": 0, "dropped": 0}
    for frame in range(40):
        share = [0.0, 0.3, 1.0][frame % 3]
        tconts = await bench.computation(bench.rng.randrange(1, 40), share, f"frame {frame}")
        for state, scratch, placed in tconts:
            if not scratch["records"]:
                continue
            short = scratch["grant"] - placed
            if scratch["probe"]:
                seen["probe short"] += short > 0
                seen["probe placed"] += placed > 0
                seen["probe deferred"] += placed == 0
            else:
                back = min(short, scratch["given_na"] + scratch["given_be"])
                seen["returned"] += back > 0
                seen["carried"] += short > back
                seen["dropped"] += place(bench.variant, state, scratch, placed)[1] > 0
    dut._log.info("cases reached: %s", seen)
    for case, count in seen.items():
        assert count > 0, f"no T-CONT reached the {case} case"
