# Casiquiare-DBA

Casiquiare-DBA is the upstream dynamic bandwidth assignment engine of a PON
OLT, delivered as SystemVerilog RTL with its testbench. It holds 8,192
T-CONTs over 8 XGS-PON ports or 16 GPON ports and streams one allocation list
per port every 125 us frame, on one clock near 425 MHz.

```
             AXI4-Lite                                    frame syncs
                 |                                             |
           +-----v-----+   +-------------+              +------v------+
           |  cq_regs  |-->| cq_sla_ctrl |              | cq_frame_seq|
           +-----+-----+   +------+------+              +--+-------+--+
                 | slots, map,    | commit                 | requests
                 | ONU config     |                        |
 descriptors  +--v---------+   +--v---------------------------v---+
 ------------>| cq_burst_  |   |  cq_engine x 2                   |
 (per port)   | acct       |   |  cq_sla_table    cq_pi_lane      |
 DBRu reports | cq_dbru_   |   |  cq_dbru_demand  cq_guar_alloc   |
 ------------>| intake     |   |  cq_surplus_alloc cq_stats       |
              |  cq_allocmap   |  cq_burst_packer cq_burst_place  |
              +--+-------+-+   +--+---------+-------------+-------+
                 | updates|reports | read    |             | records
              +--v------+ |        | and     |      +------v------+
              |cq_obs_  |<+--------+ clear   |      | cq_list_buf |--> lists
              |store    |   report store <---+      +-------------+  (per port)
              +---------+
```

The design is described in `doc/`:

| Document | Contents |
| --- | --- |
| `doc/interface.rst` | ports, registers, tables and every behaviour seen outside |
| `doc/microarchitecture.rst` | units and the ports and protocols between them |
| `doc/design_review.rst` | review findings, their fixes and the tests that cover them |
| `doc/test_plan.rst` | tests, their cover points and the cases planned for units not built yet |

Software sees the registers through `sw/cq_regs.h`.

## Variants and builds

| Build | Parameters | Ports | T-CONTs per port | ONUs per port |
| --- | --- | --- | --- | --- |
| xgs | `VARIANT=0` | 8 | 1,024 | 256 |
| gpon | `VARIANT=1` | 16 | 512 | 128 |
| small | `NUM_PORTS=2 TCONTS_PER_PORT=128 ONUS_PER_PORT=32` | 2 | 128 | 32 |

The small build is the reduced size for layout (`make pnr`); the full builds
are synthesized and timed (`make synth BUILD=xgs`, `BUILD=gpon`). The
figures and scripts are described in `syn/README.rst`.

## Features

Only what works today is listed here.

- Both variants from one RTL, selected by `VARIANT`, with reduced builds by
  parameter.
- AXI4-Lite register file with per-port parameters, counters, interrupts and
  indirect access to the SLA banks, the T-CONT state, the alloc-ID map and the
  ONU configuration, and a one-command deactivation.
- Active and shadow SLA banks with a commit at the DBA-cycle boundary, the
  oversubscription check with deterministic assured scaling that charges
  every guaranteed ONU the largest gap and the PLOAMu, and the busy window
  from the commit to the end of the copy-back.
- Two-choice hashed alloc-ID map per port with an 8-entry stash and hitless
  updates.
- Burst accounting per port at one descriptor every three clock cycles, with
  header errors, lost bursts, unmapped alloc-IDs and queue overflow.
- Two observation banks per port with read-modify-write forwarding, unread
  bits and frame counts.
- DBRu intake per port at one report every three clock cycles beside the
  descriptors, sharing the map's lookup port, with CRC errors, unmapped
  alloc-IDs and a report store of sequence and occupancy per T-CONT. A fresh
  report drives the demand of a status-reporting T-CONT, lowered by every
  grant until the next report, and a stale one falls back to the PI estimate.
- Statistics per engine: granted, used and idle words per T-CONT in 48-bit
  counters, read or read and cleared through table 6, and the used and idle
  words of each port's last DBA cycle.
- Frame sequencer with per-port request snapshots, replaced requests, quiet
  windows with spill and late detection, and computation latency.
- Two scheduling engines. The estimate pass runs the PI lane (bit-exact to the
  specification's formats) and the guaranteed allocator with poll grants, the
  record budget, carry and rotating start pointer. Four surplus rounds share
  the capacity left over between the non-assured and best-effort tiers with
  deficits, debt and their own start pointers, and carry a refused
  T-CONT's unserved demand into its next residual. The burst layout honours
  quiet windows and trims a burst at the frame end, and the placement pass
  splits large grants, returns what a trimmed burst could not place to the
  deficits and the carry, counts dropped guaranteed units, and sets the PLOAM
  and DBRu flags.
- Double-buffered list buffers streaming a header and the records, with
  missed and overrun handling.

## Build and test

The test command, which CI runs, is:

```
make ci
```

It runs `make lint` (Verilator and slang on every build), `make test` (every
row of the test registry on the simulator), `make model-check` (the reference
model's self-tests and the closed-loop settling check), `make elab`
(synthesis lint with chip rules and no latches), `make formal` (the
SymbiYosys proofs) and `make mutants` (the deliberate test bugs of the units
whose tests pass), and ends with one `N passed, N failed` line. It takes
about 10 minutes on 8 cores. `make test T=name` runs one row of `dv/tests/tests.tsv`.
`make coverage` runs the same tests under Verilator for line and branch
coverage and is not part of CI. The tools behind each step are listed in
`tools/README.rst`.

## Verification

The reference model in `dv/model/cqmodel` is written from the interface
specification and gives every expected list, state entry and register value.
The cocotb and pyuvm environment in `dv/env/cqenv` drives the registers with
cocotbext-axi and models the ONUs (CBR, on-off and Poisson sources), the
deframer and the framer with random backpressure. Every list is compared with
the model and checked for overlap, frame and quiet-window bounds, burst
contiguity, start-time order and the 512-record limit. The top-level tests in
`dv/tests/top` cover the rows of the design review that they name, and the
closed-loop rows answer every list with ONU models whose queues fill the
grants with data or idle XGEM. The hardest units (observation store, alloc-ID
map, PI lane, guaranteed and surplus allocators, burst packer, DBRu intake,
statistics, engine) have testbenches of their own.

SymbiYosys proves, at small sizes and without a depth bound, that the
observation store loses and duplicates nothing, that the packer's bursts stay
inside the frame, outside the quiet region and apart, and that the frame
sequencer serves requests oldest first (`make formal`, `formal/README.rst`).
The mutants in `dv/mutants/mutants.tsv` are deliberate test bugs, applied to a
copy of `rtl/` only. Two survivors are waived by reasoning, because they change
only reset values that are never observed (`regs-02`, `sla_ctrl-02`). Two more
are proved equivalent with the Yosys equivalence passes, as their rows state:
`surplus_alloc-02` in 25 seconds and `pi_lane-01` in PIMINUTES minutes, because
eqy's partitioning of the lane's multipliers did not finish. `make mutants`
counts a row marked equivalent without proving it again, and
`formal/equiv/prove_mutant.sh ID DIR` repeats a proof.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Largest computation latency, 8 ports of 1,024, one-frame DBA cycle, all syncs aligned, all four surplus rounds running | 75% of the frame | 26,341 clock cycles (49.6%), no missed list over nine frames at a 75% sync period | `make test T=top_deadline_xgs` |
| Largest computation latency, 16 GPON ports of 512, all four surplus rounds running | 75% of the frame | 27,081 clock cycles (51.0%), no missed list | `make test T=top_deadline_gpon` |
| Granted share of the capacity with guarantees that fill the frame | 95% | at least 98.0% (XGS-PON) and 100% (GPON) from the fifth list on | `make test T=top_deadline_xgs`, `T=top_deadline_gpon` |
| Granted share of the capacity with reported demand above the guarantees, all four surplus rounds running | 95% | at least 96.5% (XGS-PON) and 96.7% (GPON) from the fifth list on | `make test T=top_deadline_xgs`, `T=top_deadline_gpon` |
| PI step 20% to 80% of the maximum, loop model with the lane's exact arithmetic | 16 DBA cycles to within 5% | 11 cycles, worst 13 over the swept cases | `make model-check` |
| Alloc-ID map at full population, 200 random sets per variant | no refusal | no refusal | `make test T=hash_xgs`, `T=hash_gpon` |
| Line and branch coverage of the RTL over every registry row | 90% each | 88.3% of lines, 86.2% of branches | `make coverage` |
| Small build laid out at 2,353 ps (425 MHz), slow and fast corners | no negative slack, every net routed, no router violation, routed netlist equal to the RTL | setup +296 ps (slow), hold +16 ps (fast), 0 violations, 0 open nets, proved equal | `make pnr` |
| Full XGS-PON build synthesized at 2,353 ps | timed | 269,146 cells, 296 macros, +28 ps by the synthesis estimate | `make synth BUILD=xgs` |
| Full GPON build synthesized at 2,353 ps | timed | 348,464 cells, 368 macros, +20 ps by the synthesis estimate | `make synth BUILD=gpon` |

The deadline loads split no grant and grant no software slot, so the latency
figures stay below the worst case of the budget (Casiquiare-DBA
microarchitecture, Scheduling engine).

## Known issues

| Issue | Reason |
| --- | --- |
| Surplus allocator and poll grants not built | Grants are fixed, assured and carry only. The 95% utilization target with backlogged best-effort T-CONTs, the 10% idle target with on-off sources, best-effort fairness, and the design-review rows 2 and 14 and second-review rows S1 (surplus tiers) and S3 wait for it. PI demand has no effect on grants until then, because it never falls below the assured figure. |
| PI tracking not measured on the RTL in closed loop | The lane is bit-exact to the model (`make test T=pi_lane`) and the loop model settles in 13 cycles, but the step tests at the top level need surplus grants above the assured figure. |
| Guarantees in frames that the commit check cannot see | The check charges every guaranteed ONU its overhead, so a commit that passes holds in every plain frame, but it cannot see quiet windows, spill, carry, poll grants or the guaranteed record budget (interface specification, SLA tables and commit). |
| Synthesis and layout figures of the whole builds predate the guarantee accounting | `make synth` of the builds and `make pnr` were not run again; only the changed register file, SLA control and table engine units were (`syn/README.rst`). |
| `GUARANTEE_DROPS` and `IRQ.GUARANTEE_DROP` never count | The register, counter and interrupt are built, but the engine's dropped guaranteed units are tied to zero at the top until the engine drives them. |
| Descriptor queue overflow cannot be reached from the ports at the specified rate | The overflow path is tested in the burst accounting unit test only. |
| Line and branch coverage below 90% | `make coverage` measured 88.3% of lines and 86.2% of branches over every registry row, counted per instance. Unreached: a poll register write, a list finished in the clock cycle of its sync, a shadow write refused busy after its read, the table engine's default state; the 16-port builds exercise few of their ports. No exclusion is taken beyond the elaboration-time functions. |
