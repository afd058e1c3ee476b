Test plan
=========

Every test is a row of ``dv/tests/tests.tsv`` and runs on a fixed seed with a
cycle watchdog. Expected values come from the reference model
(``dv/model/cqmodel``) or, in unit tests, from a Python reference written
from the interface specification. ``make test`` runs them all, and ``make
coverage`` runs the same rows under Verilator for line and branch coverage.

Unit tests
----------

.. list-table::
   :header-rows: 1

   * - Unit
     - Rows
     - What they check
   * - RAM wrappers, FIFO, divider, hashes
     - ``ram_*``, ``fifo*``, ``div_*``, ``hash_*``
     - exact read latency on flop and macro tilings, FIFO order and limits,
       quotients and saturation, hash spread and full-population capacity
   * - Register file, SLA control
     - ``regs_smoke``, ``sla_ctrl_smoke*``
     - register map, strobes, SLVERR, table command sequences and their sum
       updates, TBL_DATA0..7, GUARANTEE_DROPS and its interrupt, the
       LATENCY_MAX clear, commit check timing and scale with the guaranteed
       ONUs recounted from the shadow entries (moves inside and across count
       words, deactivations, updates in the commit's clock cycle and the
       next), the count sweep from random initial values, on 2, 6 and 16
       ports
   * - Alloc-ID map
     - ``allocmap_*``
     - full random populations, duplicates, deletes, lookups racing updates
   * - Burst accounting
     - ``burst_acct_*``
     - allocation rules, errors, overflow, one descriptor every three clock
       cycles
   * - Observation store
     - ``obs_store_*``
     - same-entry bursts through the forwarding path, swaps under traffic,
       skipped swaps, frame counts
   * - PI lane, guaranteed allocator
     - ``pi_lane``, ``guar_alloc_*``
     - random operands and every clamp against the arithmetic reference, with
       stalls; record budget and splits
   * - Surplus allocator
     - ``surplus_alloc_*``
     - first and later rounds against the round function of the reference
       model with random quanta, capacities, free records, deficits near both
       saturation limits and ONU charges, with stalls and bubbles; T-CONTs of
       one ONU back to back after a taking; ONU marks and the overhead sum
   * - Burst packer
     - ``burst_packer_*``
     - exact records, quiet windows and spill, deferral, splits, PLOAM and
       DBRu flags, list invariants
   * - Engine
     - ``engine*``
     - lists and state against a compact reference, copy-back, slots racing
       the passes, reported demand from a report store stand-in, statistics
       and port sums, statistics reads racing the estimate pass, reads and
       clears
   * - Statistics
     - ``stats_*``
     - counters and port sums against a reference, with random stalls, reads
       and reads and clears racing the pass, wrap at 2^48 from preset RAM
       contents, the init sweep from random RAM contents, flop and macro
       halves

Top-level tests
---------------

.. list-table::
   :header-rows: 1

   * - Rows
     - Cover points
   * - ``top_smoke*``
     - reset values, address map, SLVERR, access in the first clock cycle
       after reset, table results, map capacity
   * - ``top_main*``, ``top_ports_*``
     - main path on one port and every port of both variants, fixed
       intervals 1 to 8, oversubscription scaling; the smoke tests' address
       map and table commands again on these builds
   * - ``top_commit``
     - commit before, in and after the boundary clock cycle, shadow write
       inside the commit window
   * - ``top_deactivate``
     - deactivation with grants in the finished list, at every offset of a
       running estimate pass, reactivation
   * - ``top_quiet``
     - windows inside and across the frame end, armed around the sync, late
       windows
   * - ``top_lost``
     - lost bursts cutting off later allocations with one- and two-frame
       cycles, descriptor floods
   * - ``top_guaranteed``, ``top_split``, ``top_rules``
     - more than 512 guaranteed T-CONTs, grants over the record limit, start
       pointer, grant cap and carry
   * - ``top_replace``, ``top_saturation``
     - replaced requests, overruns, interrupts, saturated observations
   * - ``top_reset*``
     - reset in mid-traffic, from random initial values
   * - ``top_deadline_*``
     - full population of both variants and of a two-port build, with all
       syncs aligned at 75% of the frame and one-frame DBA cycles. Every
       T-CONT is status-reporting with one report of the largest occupancy
       and a staleness limit of 15, and has a weight and non-assured and
       best-effort residuals. Guarantees on 15 in 16 T-CONTs take the whole
       guaranteed record budget. All four surplus rounds run over every
       T-CONT in every computation after the reports, checked on the
       reference model. Exact lists, no miss, ``LATENCY_MAX`` within the
       sync period, and ``GRANTED_UNITS`` at least 95% of ``CAPACITY_UNITS``
       after the fourth list. A second case on two ports has guarantees
       that fill the frame at a raised guarantee capacity.
   * - ``top_surplus``
     - poll grants with their interval and countdown, polling turned off by
       a poll size or interval of 0, unserved demand carried into the next
       residual, a trimmed and a deferred burst returning surplus to both
       deficits before the carry, guarantee drops with their interrupt
   * - ``top_tiers``
     - best-effort T-CONTs refused surplus records first in visiting order
       while 600 guaranteed T-CONTs rotate through a budget of 480 records
   * - ``top_utilization_*``, ``top_besteffort``
     - every T-CONT backlogged at full population (1,024 per port for
       XGS-PON, 512 for GPON, two ports): ``GRANTED_UNITS`` at least 95% of
       ``CAPACITY_UNITS`` in every list after the fourth, printed per list;
       1,024 best-effort T-CONTs with a maximum of 50 words on 256 ONUs with
       32-word gaps; weights 3 and 1 on alternate indices sharing between
       2.5 and 3.5 to 1, no T-CONT starved
   * - ``top_loop``
     - PI step from 20% to 80% of the maximum, and a step down after 100 DBA
       cycles on the maximum clamp, in closed loop against the floating-point
       loop model
   * - ``top_idle``
     - idle words with on-off sources once the loop has converged
   * - ``top_fairness``
     - fixed and assured figures met in every DBA cycle, best-effort shares
       with weights 1 to 8 under oversubscription
   * - ``top_records_out``
     - 1,024 backlogged best-effort T-CONTs past the record limit, debt of
       slot holders, no starvation
   * - ``top_guarantee_*``
     - fixed and assured figures that fill the frame exactly with the gap and
       PLOAMu the check charges per guaranteed ONU, at the reset capacity and
       reserve, with and without profile gaps: every guarantee met in every
       frame and no guarantee drop; one assured unit more scaled and met at
       the scaled figures; one fixed unit more, and a guaranteed T-CONT on
       one more ONU, refused with the committed bank left in force; a
       best-effort T-CONT on a new ONU charged nothing
   * - ``top_reports_*``
     - reports at one every three clock cycles on both ports with descriptors
       at their own peak rate, CRC errors, unknown alloc-IDs and mapped
       inactive T-CONTs; status-reporting and non-reporting T-CONTs mixed,
       reports going stale and the demand falling back to estimation; reports
       through every estimate pass, each seen by its pass or new in the next;
       one report per eight-frame DBA cycle granted once; reports around the
       sync and the entry the pass reads, and after deactivation commands,
       followed by a reactivation that adopts the entry's sequence
   * - ``top_reset_reports*``
     - reset with reports alone running, a report, a descriptor and a
       register write in the first clock cycle after reset, from random
       initial values
   * - ``top_stats_*``
     - statistics of every T-CONT, read and read and cleared, after lost
       bursts, header errors and unmapped allocations with two-frame DBA
       cycles; one-frame cycles; ``USED_UNITS`` and ``IDLE_UNITS``; table 6
       commands at offsets into the estimate pass, each with all or none of
       the pass's units

Measured with ``make test`` on the deadline rows, where the latency is the
largest ``LATENCY_MAX`` of any port over nine frames and the utilization the
lowest ``GRANTED_UNITS`` over ``CAPACITY_UNITS``, or over the capacity of the
placed bursts where that is smaller, of any list after the fourth:

.. list-table::
   :header-rows: 1

   * - Row
     - Largest latency
     - Lowest utilization
   * - ``top_deadline_xgs``
     - 26,341 clock cycles (49.6% of the frame)
     - 96.5%
   * - ``top_deadline_gpon``
     - 27,081 clock cycles (51.0% of the frame)
     - 96.7%
   * - ``top_deadline_p2``
     - 6,586 clock cycles (12.4% of the frame)
     - 97.1%

Closed-loop targets
-------------------

The closed-loop rows answer every list with ONU models. Each T-CONT has a
queue fed by a CBR or on-off source, and its ONU fills every grant with data
while the queue lasts and with idle XGEM frames after that. The deframer
descriptors follow the granted lists, and every list is compared exactly
with the reference model. The builds are reduced (64 T-CONTs and 16 ONUs a
port, or 1,024 and 256 for ``top_records_out``), DBA cycles are one frame
long, and the registers keep their reset gains and setpoints.

.. list-table::
   :header-rows: 1

   * - Target
     - Row and stimulus
     - How it is measured
   * - A load step settles within 5% in 16 DBA cycles, and the grant never
       exceeds the maximum
     - ``top_loop``: a probe T-CONT (assured 500, maximum 10,000, best-effort
       tier) beside six non-assured T-CONTs with CBR and on-off sources, its
       load stepped from 2,000 to 8,000 units per frame, and from 15,000 (100
       DBA cycles on the clamp) to 2,000. Its ONU drops what a grant leaves,
       as the plant of the floating-point loop model does.
     - settling against the loop model's final grant, every DBA cycle within
       the 5% band of the floating-point loop driven by the same load
   * - Idle words at or below 10% of granted words with on-off sources once
       the loop has converged
     - ``top_idle``: 8 CBR T-CONTs whose assured figure equals their rate
       (800 units per frame) and 24 on-off T-CONTs (1,200 units per frame
       while on, on and off for 64 DBA cycles on average, maximum 2,000,
       assured 100), with ONU queues that keep their backlog
     - idle over granted words of every T-CONT in the DBA cycles in which its
       source has held its state for 16 cycles, over 256 cycles after 32 of
       convergence. Every granted word counts, so the assured grant of an
       on-off T-CONT whose source is off enters the figure as idle words.
   * - Best-effort shares within 2% of their weights over 256 DBA cycles
     - ``top_fairness``: 8 guaranteed T-CONTs (fixed intervals 1 to 4 and
       assured figures) and 8 backlogged best-effort T-CONTs with weights 1,
       3, 2, 6, 1, 8, 3 and 1 under oversubscription; ``top_records_out``:
       1,024 backlogged best-effort T-CONTs with weights 3 and 1, half of them
       holding a record through an assured figure of 8 units, so records run
       out in every frame. Both poll every 8 frames with 64 units, which
       starts the T-CONTs that have no guarantee.
     - each T-CONT's units over its weight share (``top_fairness``), and each
       group of one weight and one kind over its weight share, so slot
       holders that took capacity without debt would show
       (``top_records_out``). No T-CONT may wait more than twice the cycles
       that the free records need to go round the T-CONTs without a
       guaranteed record.

Measured with ``make test`` on these rows:

.. list-table::
   :header-rows: 1

   * - Row
     - Result
   * - ``top_loop``
     - settles after 13 DBA cycles for the step up and 11 for the step down,
       as the floating-point loop does; the grant reaches the maximum and
       never passes it
   * - ``top_idle``
     - 8.7% idle words in converged cycles; 12.1% over every cycle, where
       the transients after each switch of a source count too; 11.4% and
       15.6% for the on-off T-CONTs alone
   * - ``top_fairness``
     - largest share error 0.85%; every guarantee met in every DBA cycle
   * - ``top_records_out``
     - weight groups within 0.98% of 3:1, slot holders 0.9% to 1.0% below
       and the others 0.9% to 1.0% above their weight share; single T-CONTs
       from -5.0% to +2.1%; longest wait for surplus 16 DBA cycles (limit 34)

Coverage
--------

``make coverage`` runs every row of the registry under Verilator with line,
branch and user coverage, sharing one model between the rows of one
toplevel and parameter set, and merges the data. The report counts the line
and branch points of ``rtl/*.sv`` once per instance of each module and
parameter set, as ``verilator_coverage`` does. The instances of one generate
loop share their points, so a point of a port's unit counts as hit when any
port of that build reaches it. The macro simulation models in
``rtl/macros/`` and the bind file are not counted. Each figure is parsed
from the summary that ``verilator_coverage --annotate`` prints for the kept
points and is checked against the report's own count of the same points.
Below 90% of lines or of branches, ``make coverage`` fails. The report
prints the figures of every file and writes the unreached points to
``build/coverage/report/unreached.txt`` and the annotated sources to
``build/coverage/report/annotated/``. A row runs under Verilator with three
times its registry timeout (``COVERAGE_TIMEOUT_SCALE``), because the
instrumented model is slower than the simulator.

Every exclusion is a row of ``dv/coverage_exclusions.tsv`` with its reason.
A row names a ``coverage_off`` region of a source file by its first
statement, removes the points on the source lines that match a pattern, or
removes the points of a conditional block such as ``ifndef SYNTHESIS`` up
to its own ``endif``.
The rows match code rather than line numbers, so they hold when lines move.
A ``coverage_off`` region that has no row, or a row that matches nothing,
fails the report. Exclusions are taken only for code that no build can
reach: functions evaluated at elaboration and the assertion-only code at
the end of a module.

Verilator 5.052 never counts a line point whose statement is a ``return``
inside a ``case`` item or an ``if`` branch of a function, so such points
read 0 however often they run (``split_total`` in the placement and
``records_for`` in the surplus allocator). They stay in the count.

Cover points
~~~~~~~~~~~~

The cover points of the top-level tests are cover properties in
``dv/cover/cq_cover_bind.sv``. ``make coverage`` binds them into the top-level
builds only, on the ports of ``cq_dba_top`` and the nets between its units,
on the ports of the table access engine and on the ports of the observation
store, so the RTL files carry none of them. Verilator counts each cover
property in the coverage data of every row, and the coverage report sums the
counts over the rows and prints every cover point as hit or not hit. A cover
point that no row hits fails ``make coverage`` unless the README lists it
under the known issues with its reason.

.. list-table::
   :header-rows: 1

   * - Rows
     - Cover properties
   * - ``top_smoke*``
     - ``c_slverr_read``, ``c_slverr_write``, ``c_write_first_cycle``,
       ``c_table_done``, ``c_map_full``
   * - ``top_main*``, ``top_ports_*``
     - ``c_list_every_port``, ``c_fixed_interval_8``, ``c_assured_scaled``
   * - ``top_commit``
     - ``c_commit_taken``, ``c_commit_at_boundary``,
       ``c_boundary_before_arming``, ``c_boundary_with_arming``,
       ``c_shadow_write_busy``
   * - ``top_deactivate``
     - ``c_deactivate``, ``c_map_delete_in_computation``,
       ``c_map_insert_after_delete``
   * - ``top_quiet``
     - ``c_quiet_applied``, ``c_quiet_across_frame_end``, ``c_quiet_late``
   * - ``top_lost``
     - ``c_lost_burst``, ``c_lost_two_frame_cycle``, ``c_desc_peak_rate``
   * - ``top_guaranteed``, ``top_split``, ``top_rules``
     - ``c_records_full``, ``c_split_grant``, ``c_deferred``,
       ``c_record_at_frame_end``
   * - ``top_replace``, ``top_saturation``
     - ``c_replaced``, ``c_overrun``, ``c_miss``, ``c_irq``,
       ``c_obs_entry_saturated``, ``c_obs_count_saturated``
   * - ``top_reset*``
     - ``c_reset_mid_traffic``, ``c_reset_in_computation``
   * - ``top_deadline_*``
     - ``c_all_syncs_aligned_full``, ``c_latency``, ``c_records_full``
   * - ``top_surplus``
     - ``c_poll_grant``, ``c_ploam_record``, ``c_deferred``,
       ``c_guarantee_drop``
   * - ``top_idle``
     - ``c_desc_idle``
   * - ``top_guarantee_*``
     - ``c_commit_refused``, ``c_assured_scaled``
   * - ``top_reports_*``
     - ``c_report_peak_rate``, ``c_report_with_desc``, ``c_report_at_sync``,
       ``c_report_crc_error``, ``c_report_unmapped``
   * - ``top_reset_reports*``
     - ``c_report_first_cycle``, ``c_desc_first_cycle``,
       ``c_write_first_cycle``
   * - ``top_stats_*``
     - ``c_stats_read``, ``c_stats_read_clear``, ``c_stats_in_computation``,
       ``c_header_error``, ``c_desc_unmapped``, ``c_lost_two_frame_cycle``

The start pointer, the grant cap, the carry, the PI clamp and the shares of
``top_loop``, ``top_tiers``, ``top_utilization_*``, ``top_fairness`` and
``top_records_out`` are measured figures or engine state that the rows check
against the reference model. They have no cover property, because the
engine's internal names are not stable enough to bind to.

Not covered yet
---------------


* Surplus shares over 256 DBA cycles at full population with non-assured and
  best-effort T-CONTs on alternate indices. The weighted case of
  ``top_besteffort`` runs 16 lists, because a longer run at full population
  does not fit the time of a CI row.
