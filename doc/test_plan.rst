Test plan
=========

Every test is a row of ``dv/tests/tests.tsv`` and runs on a fixed seed with a
cycle watchdog. Expected values come from the reference model
(``dv/model/cqmodel``) or, in unit tests, from a Python reference written
from the interface specification. ``make test`` runs each row once, on the
simulator or, where its last column says ``verilator``, under Verilator with
coverage. Every top-level row but ``top_ports_sixteen`` is marked
``verilator``. ``make coverage`` runs the rows marked ``verilator`` and merges
their coverage, so CI runs the simulator's rows in ``make test``, the others
in ``make coverage``, and every row once. A parameter ``INIT=random:S`` starts
every register and memory from random values of seed ``S``. On the simulator
it is an option of the build, under Verilator an option of the run, so a
random start shares its model with the rows of the same parameters.
``COVERAGE=points``, an option of the run under Verilator, builds the model
with the cover points only.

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
     - ``regs_smoke``, ``regs_fc8``, ``sla_ctrl_smoke*``
     - register map, strobes, SLVERR, table command sequences and their sum
       updates, TBL_DATA0..7, GUARANTEE_DROPS and its interrupt, the
       forecast parameters, counters and interrupts, channel bindings
       (channel held, a channel beyond an 8-channel build, the order of
       results, random writes and deactivations against the shadow entries),
       the LATENCY_MAX clear, commit check timing and scale with the guaranteed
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
     - ``pi_lane*``, ``guar_alloc_*``
     - random operands, random PI fields and every clamp against the
       arithmetic reference, with stalls, in both variants; every case and
       action of the update table and every branch of the PI; fully used
       runs that reach the probe threshold at each caution with and without
       ``fresh``, probes that end short (raising caution, also at 3) and long
       (snapping, at each caution), epochs that end with every weight from 2
       to 31 and weighted gains at their bound, the count saturated at 31, a
       pad of one header inside an epoch and opening one, jumps at the
       floor, at its top and above it and at the jump's bound, probe grants
       at their start at each caution, capped at ``hi`` and raised to ``lo``,
       doubled when filled and kept when not, low runs that snap at two, runs
       of empty readings that wait for ``K``, low snaps with ``fresh`` set,
       single low readings, snaps clamped at each bound, and freeze and
       hold inside an epoch, a probe and a low run; record budget and splits;
       no poll in a forecast frame
   * - Surplus allocator
     - ``surplus_alloc_*``
     - first and later rounds against the round function of the reference
       model with random quanta, capacities, free records, deficits near both
       saturation limits and ONU charges, with stalls and bubbles; T-CONTs of
       one ONU back to back after a taking; ONU marks and the overhead sum;
       FEC charges against their own computation from the profile figures,
       and no hold in a round without a record shortage or a large shortfall,
       also after an ONU is refused for its opening charge
   * - Burst packer
     - ``burst_packer_*``
     - exact records, quiet windows and spill, deferral, splits, PLOAM and
       DBRu flags, list invariants; shadow profile writes, the commit that
       makes them active and the ONU view; bursts with FEC at every rate
       shift, with record starts after the parity, trims at rooms around each
       multiple of ``K + P`` and the burst after a trim
   * - FEC arithmetic of the packer
     - ``fec_calc_*``
     - ``L(x)``, ``floor(x / K) x P`` and ``FIT(R)`` of the packer's dividers
       and sums, through the harness ``cq_fec_calc_harness``, against the
       profile figures for every ``x`` of the first three codewords and every
       neighbour of a multiple of ``K`` and ``K + P`` up to 65,535, at every
       rate shift with FEC on and off, in each variant, then 4,000 inputs whose
       shift and FEC enable change on every clock cycle. ``fec_calc_50g_w16``
       names the 16-bit width that ``fec_calc_50g`` already takes.
   * - Engine
     - ``engine*``
     - lists and state against a compact reference, copy-back, slots racing
       the passes, reported demand from a report store stand-in, statistics
       and port sums, statistics reads racing the estimate pass, reads and
       clears; forecast frames from a calendar stand-in that answers every read
       after exactly the read latency, with the need, the kept and dropped
       backlog, the late rule, the PI hold, forecasts turned off and on, and a
       binding moved and ended
   * - Statistics
     - ``stats_*``
     - counters and port sums against a reference, with random stalls, reads
       and reads and clears racing the pass, wrap at 2^48 from preset RAM
       contents, the init sweep from random RAM contents, flop and macro
       halves

Top-level tests
---------------

The top-level rows run on nine builds under Verilator, so that the coverage
step builds few models, and ``top_ports_sixteen`` runs on the simulator, which
needs no model build. Each row takes the build nearest to the size that it
tests, and its frame periods and watchdogs come from that build's longest
computation. The rows on the builds of full-size ports (512 T-CONTs a GPON
port, 1,024 an XGS-PON or 25G/50G port) carry ``COVERAGE=points``: they count
their cover points but not their lines and branches (see Coverage).

.. list-table::
   :header-rows: 1

   * - Build
     - Rows
   * - 2 ports of 64 T-CONTs and 16 ONUs, XGS-PON and GPON
     - most rows of the in-service and closed-loop cases, ``top_fec_smoke*``,
       ``top_profiles``, ``top_fec_edges``, ``top_fec_edges_gpon``,
       ``top_fec_fit``, ``top_table_range_gpon`` and the low-power rows but
       three
   * - 2 ports of 64 T-CONTs and 16 ONUs, 25G/50G
     - ``top_smoke_hs``, ``top_hs_smoke*``, ``top_fec_utilization``,
       ``top_rate_move``, ``top_loop_hs``, ``top_fairness_hs``,
       ``top_fec_edges_hs``, ``top_power_rate`` and the eleven reduced-build
       rows that also run here (``*_hs``)
   * - 2 ports of 1,024 T-CONTs and 256 ONUs, XGS-PON
     - ``top_main``, ``top_deactivate``, ``top_replace``, the full-port rows
       of guarantees, tiers, utilization, best effort, records out and the
       two-port deadline, ``top_fec_records``, ``top_power_cyclic_full``
   * - 2 ports of 512 T-CONTs and 128 ONUs, GPON
     - ``top_main_gpon``, ``top_utilization_gpon``
   * - 4 ports of 64 T-CONTs, 16 ONUs and 16 forecast channels
     - ``top_ports_four``, ``top_table_range_four``, the forecast rows and
       ``top_power_forecast``
   * - 16 GPON ports of 16 T-CONTs and 4 ONUs, on the simulator
     - ``top_ports_sixteen``
   * - full XGS-PON, full GPON and full 25G/50G
     - ``top_deadline_xgs``, ``top_deadline_gpon``, ``top_deadline_hs``, and
       ``top_fec_records_hs`` on the full 25G/50G build, whose ports of 1,024
       T-CONTs alone can run out of records at every rate shift

Every list that a top-level row streams is compared with the model and
checked for the list invariants and for the averaging window (Casiquiare-DBA
interface specification, Averaging window). Each window, and the part of a
window in which a row starts or ends, is checked for every T-CONT against its
committed SLA entry and against the states and dropped units of the model
branch that predicted the lists. The windows that the specification leaves
unchecked are skipped, and each row logs per port how many windows and
T-CONT windows it checked. The carry age limit is checked on every list, from
the carries of that branch's states, over runs of consecutive computations. A row shorter than its first whole window still
checks the part it streams.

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
       map and table commands again on the builds of these rows that no
       ``top_smoke*`` row shares
   * - ``top_commit``
     - commit before, in and after the boundary clock cycle, shadow write
       inside the commit window
   * - ``top_deactivate``
     - deactivation with grants in the finished list, at every offset of a
       running estimate pass, reactivation
   * - ``top_quiet``
     - windows inside and across the frame end, armed around the sync, late
       windows
   * - ``top_quiet_spill*``
     - four backlogged T-CONTs on four ONUs with gaps 0: windows that start
       exactly at the frame end with lengths of 1, a third of the frame and
       the whole frame, so that their frame has no window and the next one
       starts with the whole length as spill; windows of a quarter frame
       starting from an eighth to a quarter of the frame inside a spill of
       half a frame, where ``CAPACITY_UNITS`` is half the frame and at least
       95% of it is granted; a window of length 0, which is none
   * - ``top_table_range*``
     - every table and operation with every port number from
       ``NUM_PORTS`` to 15, T-CONT and ONU indices past the build up to
       1,023 on every port, and shadow writes with forecast channels past
       the build, with their valid bit set on active and inactive entries
       and beside a fixed size above ``MAX_GRANT``: every one answers bad
       command with data that would change an entry, no assertion fires,
       and every provisioned entry, map entry, ONU config and statistics
       entry reads back as the model has it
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
       that fill the frame at a raised guarantee capacity. The testbench
       waits for the commit check for the length that the specification
       gives it, ``NUM_PORTS x (ONUS_PER_PORT + 24)`` clock cycles.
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
     - PI steps from 20% to 80% and from 80% to 20% of the maximum, and a
       step down after 100 DBA cycles on the maximum clamp, in closed loop
       against the floating-point loop model
   * - ``top_loop_hs``
     - the three PI steps of ``top_loop`` on a 12.4416 Gb/s ONU and on a
       49.7664 Gb/s ONU with FEC, in quanta at the ONU's rate, and the
       settling of the probe after its ONU moves from 49.7664 Gb/s with FEC
       to 12.4416 Gb/s with FEC in service
   * - ``top_idle``
     - idle words with on-off sources once the loop has converged
   * - ``top_fairness``
     - fixed and assured figures met in every DBA cycle, best-effort shares
       with weights 1 to 8 under oversubscription
   * - ``top_fairness_hs``
     - the same on ONUs at 12.4416, 24.8832 and 49.7664 Gb/s with and
       without FEC, shares of data quanta
   * - ``top_records_out``
     - 1,024 backlogged best-effort T-CONTs past the record limit, debt of
       slot holders, no starvation
   * - ``top_mixed_full`` (``make fairness-full``, not in CI)
     - 1,024 T-CONTs, non-assured and best-effort on alternate indices, 256
       of them guaranteed, records out in every frame, brought up in
       batches so the polls stay inside the guaranteed record budget
   * - ``top_guarantee_*``
     - fixed and assured figures that fill the frame exactly with the gap and
       PLOAMu the check charges per guaranteed ONU, at the reset capacity and
       reserve, with and without profile gaps: every guarantee met in every
       frame and no guarantee drop; one assured unit more scaled and met at
       the scaled figures; one fixed unit more, and a guaranteed T-CONT on
       one more ONU, refused with the committed bank left in force; a
       best-effort T-CONT on a new ONU charged nothing
   * - ``top_window``
     - guarantees committed at the check's limit with 2,500 words to spare,
       fixed intervals from 1 to 8, poll grants every second frame and
       best-effort T-CONTs taking the rest, cut by quiet windows of 9,000 to
       20,000 words at the start, middle and end of a frame, one spilling
       into the next frame and one into the next window: what each T-CONT is
       owed and not granted, counted from the lists alone, equals the model's
       carry after every list and is back to 0 at the end of each window that
       no quiet window reaches past; on a second port with scaled guarantees
       and eight-frame DBA cycles and ten frames of 30,000-word quiet
       windows, longer than a window, the carries held through a whole
       window are dropped, the units owed and neither granted nor carried
       equal ``GUARANTEE_DROPS`` after every list, no carry is left at the
       end, and ``IRQ.GUARANTEE_DROP`` drives ``o_irq``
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
   * - ``top_forecast``
     - a mobile scheduler's links on eight channels, slots of 1, 2, 4 and 8
       frames, leads from 2 frames to the largest, back-to-back and gapped
       records, slot numbers across their wrap; every forecast unit granted
       in its frame and every forecast ONU queue empty after its frame's
       grant; queueing delay with and without forecasts; the largest lead on
       four ports of 64 active T-CONTs syncing in one clock cycle
   * - ``top_forecast_errors``
     - late shares at 0 and 4 frames, too old at 5, the horizon at the last
       open frame and one past it, on slots of one and eight frames; an
       unbound channel, a channel outside the build, a port outside the
       build, forecasts and port disabled, a run of records across the
       estimate pass; result 7 and result 6 at the
       shadow write; a record one clock cycle before, in and after a sync,
       both outcomes followed; entry saturation by the largest byte count,
       the backlog cap with ``FC_DROPPED_UNITS`` and both interrupt bits
   * - ``top_forecast_modes``
     - forecasts that stop, a commit raising the assured figure during a run
       of forecasts, deactivation and rebinding of a channel with entries in
       the calendar, DBA cycles of 1, 2, 4 and 8 frames with forecasts
       starting and stopping at every phase, a status-reporting T-CONT with
       forecasts, reset during forecast traffic with a record offered in the
       first clock cycle after reset
   * - ``top_forecast_congestion``
     - every channel forecasting on an oversubscribed port beside saturated
       best-effort T-CONTs, spikes above the frame and quiet windows that
       defer bursts; backlogs and forecast queues drained, best-effort
       shares within 2% over 256 DBA cycles
   * - ``top_forecast_wrap`` (``dv/tests/long.tsv``, not in CI)
     - a link silent for more than 2^16 frames, the frame-number and
       slot-number wraps on slots of 1, 2, 4 and 8 frames; the frame counter
       cannot be set, so the row runs all 2^16 frames on the smallest
       four-port build, at a frame period of 306 clock cycles while the
       silent T-CONT is the only active one
   * - ``top_deadline_xgs``, ``top_deadline_gpon``, ``top_deadline_hs``
     - the deadline case with a forecast on every channel of every port in
       every frame, every record counted and none late or refused
   * - ``top_deadline_hs``
     - the deadline case on the full 25G/50G build with FEC on every
       profile of every port and the ONUs spread over rate shifts 0, 1 and
       2, every list checked with the profiles in force, parity included.
       The row runs only the deadline case, because utilization with FEC is
       the subject of ``top_fec_utilization``, and prints its utilization
       outside parity without a target
   * - ``top_fec_smoke``, ``top_fec_smoke_gpon``
     - FEC on two profiles of one port and on all four of the other, PLOAM
       requests on FEC ONUs, random guaranteed and surplus T-CONTs, one- and
       two-frame DBA cycles; ``PROFILES`` read back, a rate shift refused
       with ``PROFILE_REFUSED`` set and cleared, the ONU table's shadow and
       active profile index around a commit; an ONU on a FEC profile asking
       for more than the frame, whose burst is trimmed to end at most
       ``P_o`` units before the frame end and is the last of its list, with
       the bursts behind it deferred and counted in ``DEFERRED_BURSTS``
   * - ``top_hs_smoke*``, ``top_smoke_hs``
     - ONUs at rate shifts 0, 1 and 2, each with and without FEC, PLOAM
       requests, DBRu reports in words; ``CONFIG0``, shifts up to 2 read
       back and a shift of 3 refused; reset while those bursts run, with a
       ``PROFILES`` write taken in the first clock cycle after it, also from
       random initial values; the smoke cases on the 25G/50G build
   * - ``top_profiles``
     - a profile set written before a commit taken at its boundary and one
       written after cycle 1 of the check kept for the next commit, lists
       on the old set until the boundary, a set written without a commit
       kept out over two boundaries and seen by the next check, ONU table
       writes answering busy in the commit window and writing neither
       field; commit checks of ONUs on FEC and plain profiles with the
       capacity at the edges of fits, scaled (down to a scale of 0) and
       refused, before and after ONUs move between profiles
   * - ``top_fec_utilization``
     - every T-CONT backlogged with every ONU at 49.7664 Gb/s with FEC,
       24.8832 Gb/s with FEC, 12.4416 Gb/s with FEC, and mixed rates with
       and without FEC: ``GRANTED_UNITS`` at least 95% of ``CAPACITY_UNITS``
       less the parity of the list's bursts in every list after the fourth,
       printed per list
   * - ``top_rate_move``
     - an ONU with a fixed, an assured and an estimated T-CONT moved from
       49.7664 Gb/s with FEC to 12.4416 Gb/s through a new profile index,
       to 24.8832 Gb/s through a new rate shift of its profile and back to
       49.7664 Gb/s without FEC, with the moved T-CONTs' states after each
       move and a status-reporting T-CONT whose report in words is read at
       each rate, rescaled by each move and left to go stale; every ONU on a FEC profile with its PLOAM request set in full
       frames, every assured figure met in every list and every fixed size
       in every run of its interval, no guarantee drop; a quiet window
       spilling into the next frame with FEC bursts on both sides; FEC
       bursts at shifts 0 and 2 lost at their start and after an allocation;
       forecast links on ONUs at every rate, their shares in 16-byte blocks
       granted at the ONU's rate in their frames with every forecast ONU
       queue empty after them, through a move of one ONU at a commit
   * - ``top_fec_records``, ``top_fec_records_hs``
     - every T-CONT of two full-size ports backlogged on ONUs with FEC at
       every rate shift of the build, runs of one to eight adjacent T-CONTs
       on one ONU, a third of them holding guaranteed records: the free
       records run out inside a first surplus round in most lists, behind
       T-CONTs of the same ONU that fill their held records, and heavy
       T-CONTs that waited for a record run the capacity out with shortfalls
       past the codeword after the open one, at every rate shift; PLOAM
       requests change and a quiet window of random place and length is
       armed between every two computations, for 60 lists
   * - ``top_fec_edges*``
     - guaranteed T-CONTs of two ports asking for 1.3 frames on profiles
       with FEC at every rate shift of the build and gaps up to a twentieth
       of the frame: a FEC burst trimmed at the frame end in almost every
       list of 90, with and without a PLOAMu and with quiet windows and
       spill, and bursts deferred for too little room before the frame end;
       commit checks of one or both ports with FEC profiles of random shifts
       and gaps and one ONU holding five guarantee shares, at the capacity
       edges of fits, scaled by one unit, scaled to zero and refused by one
       unit, chained back to back with each commit landing one clock cycle
       before, in or after the cycle of the previous check's results, a
       profile write landing inside a check, and the commit registers read
       across the end of the check
   * - ``top_fec_fit``
     - four T-CONTs on four ONUs of an XGS-PON port with gaps up to 3,000
       words and FEC on two profiles; after a frame quiet from start to end
       the non-assured T-CONT of an FEC ONU wants its whole residual in
       every first round, its burst with parity does not fit, and the
       allocator holds the round for the fit while the allowance, less one
       codeword's parity, exceeds the residual, in at least 5 of 8 lists,
       with the assertions on
   * - ``top_power_mix``
     - backlogged T-CONTs on both ports, a third of the ONUs dozing and a
       third sleeping, entering and leaving low power at random frames, both
       exponents varied, DBA cycles of 1, 2 and 8 frames: no grant to a
       low-power ONU but its probes and dozing forecast frames, every due
       probe granted, at least 95% of the frame outside the spill, quiet
       window, the listed bursts' gaps and the probe bursts granted to the
       awake ONUs in every list after frame 24, the averaging window on
       every awake computation
   * - ``top_power_entry``
     - doze and sleep written right after traffic and a report, on DBA
       cycles of 1 and 4 frames: no wake before the first probe, probes
       follow, and a probe carrying data at or below the wake threshold does
       not wake (design review D1)
   * - ``top_power_estimator``
     - a non-reporting T-CONT at 60% of its maximum dozes for 50 DBA cycles
       and returns to the same load, its demand and integral read through
       table 2 against the model and its grant within 5% of the offered
       rate from the first update after the hold; a step from 20% to 80% at
       the wake settles within 16 DBA cycles
   * - ``top_power_service``
     - a mode write swept across the start of a computation and across a
       wake of the same ONU, a commit meeting a mode change, a probe
       T-CONT deactivated while its ONU sleeps, and a reset with ONUs
       asleep in mid-traffic with a register access in the first clock
       cycle after it
   * - ``top_power_wake``
     - traffic arriving at dozing ONUs' probe T-CONTs with ``2^kd`` of 1, 8
       and 128 and DBA cycles of 1 and 8: the first awake list within the
       specification's wake bound, worst and mean printed, for T-CONTs that
       wake by observation and by report; traffic on an unprobed T-CONT
       waits for the software model's mode write (design review D2)
   * - ``top_power_cyclic``, ``top_power_cyclic_full``
     - the cyclic sleep model with ``2^ks`` at half its aware period gets a
       probe in every aware period and answers it; on the full-size build,
       224 sleeping ONUs with probe T-CONTs on both halves of the
       guaranteed start pointer's turn and 512 assured T-CONTs that spend
       the guaranteed record budget: every due probe granted (design review
       D4)
   * - ``top_power_forecast``
     - zero-byte and non-zero forecasts to a dozing and a sleeping ONU:
       lists, backlogs, forecast counters and wake flags against the model
       (design review D5)
   * - ``top_power_rate``
     - a profile commit that moves a sleeping ONU's rate on the 25G/50G
       build, then its wake: states against the model after every
       computation, the PI held until the hold rule clears it (design
       review D3)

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
     - 26,377 clock cycles (49.7% of the frame)
     - 96.5%
   * - ``top_deadline_gpon``
     - 27,153 clock cycles (51.1% of the frame)
     - 97.4%
   * - ``top_deadline_p2``
     - 6,595 clock cycles (12.4% of the frame)
     - 97.3%
   * - ``top_deadline_hs``
     - 26,377 clock cycles (49.7% of the frame)
     - 94.2% of the capacity less parity, printed only

The ``top_deadline_hs`` figures were measured with ``make coverage
T=top_deadline_hs``. Its latency target is 75% of the frame (39,844 clock
cycles), the same as for the other variants.

Closed-loop targets
-------------------

The closed-loop rows answer every list with ONU models. Each T-CONT has a
queue fed by a CBR, on-off or Poisson source, and its ONU fills every grant
with data while the queue lasts and with idle XGEM frames after that. The
deframer descriptors follow the granted lists, and every list is compared
exactly with the reference model.

The queue holds SDUs, whose payloads take their sizes from this mix:

.. list-table:: SDU mix
   :header-rows: 1

   * - Order
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
   * - Payload (bytes)
     - 1,500
     - 64
     - 576
     - 1,500
     - 128
     - 64
     - 1,500
     - 576

Sizes are rounded up to whole 4-byte words for XGS-PON and the 25G/50G
variant and taken in bytes for GPON. In most rows each frame's arrivals are
cut into SDUs of the mix sizes in turn, over and over, and the frame's last
SDU is cut short to what remains, so a steady source offers the same units
every frame. The rows ending in ``_sdu`` and the whole-SDU cases of ``make
model-check`` take SDUs that arrive whole instead, so the units that reach a
queue vary from frame to frame by up to an SDU, and by more with Poisson
arrivals. Their sources (``dv/model/onu_queue.py``) serve the loop model and
the ONU models of the testbench alike:

.. list-table:: Sources of whole SDUs
   :header-rows: 1

   * - Source
     - SDUs released in a frame
   * - Fixed
     - The rate in payload units is added to an accumulator, and every whole
       SDU of 1,500 payload bytes that the accumulator holds is released. The
       rest stays for the next frame.
   * - Mix
     - The same, with sizes taken from the mix in turn.
   * - Small
     - The same, with SDUs of 64 payload bytes.
   * - Poisson
     - A Poisson number of SDUs at random times, whose mean is the rate over
       the mean size of the mix, each of a size drawn at random from the mix.
       Each source draws from a seed of its own.
   * - On-off
     - One of the above while on, switched on and off with geometric periods
       drawn from a seed of its own.
   * - Periodic on-off
     - One of the above while on, switched on and off for periods of a fixed
       number of frames.

The ONU sends one XGEM frame, with its own header (2 units for
XGS-PON, 5 for GPON), for every SDU, and splits the SDU that does not fit
at the end of the allocation. A rest too short for a header and one unit of
data is sent as idle. The header count therefore follows the traffic and
not the grant. The offered rate that a settling band is drawn around is the
units the ONU sends per frame for its SDUs, headers included. For the
sources of whole SDUs it is the mean over the phase after the step of the
units that reach the queue in a frame with one header per SDU. Where an
allocation holds more XGEM frames than the descriptor stream can carry in
the short test frame, neighbouring frames share one descriptor, which
leaves every unit count as it was. In the 25G/50G variant a mobile
scheduler's link forecasts ``ceil(bytes / 16)`` blocks per slot, and its ONU
queue receives the slot's ``ceil(bytes / 4)`` words, each frame at most the
words of its share of blocks. In that variant the ONU counts
its queue, its headers and its DBRu reports in 4-byte words and fills a
grant of ``g`` quanta with ``g x 2^(2 - s)`` words at the rate shift ``s``
of the grant's profile, after the PLOAMu, and every burst's first
descriptor carries that profile. The sources of these rows are given in
quanta at the ONU's rate and sent as words, except those of the ONU that
``top_rate_move`` moves, which keep sending the same words at every rate.
The builds are reduced (64 T-CONTs and 16 ONUs a
port, or 1,024 and 256 for ``top_records_out``) and DBA cycles are one frame
long. The ``top_loop*`` and ``top_idle*`` rows program the recommended gains
and setpoints of the interface specification (PI update), and the other rows
keep the reset values.

A queue takes each frame's arrivals first and drops the SDUs that pass its
depth, before the frame's grant drains it. The queue of the ``top_loop``
probe is 4 DBA cycles deep at the T-CONT's maximum (40,000 units), and every
other T-CONT's queue holds 200,000 units. The loop model
(``dv/model/pi_loop.py``) runs the same queue and the same segmentation, 4
DBA cycles deep at the maximum, in every case and in both loops. ``make
model-check`` runs it on the three steps of ``top_loop``, both in real
numbers and with the lane's exact arithmetic, for the probe's figures and
over the maxima 300, 2,000, 10,000 and 65,535 (with ``lo`` at 0 and at 5% of
the maximum) and DBA cycles of 1, 2, 4 and 8 frames. Each case must settle
within 5% of its final grant and within 5% of the offered rate in 16 DBA
cycles, and no grant may pass the maximum. The same sweep with a queue of 8
DBA cycles is printed for information and not counted.

The whole-SDU cases of ``make model-check`` run both loops on the same queue,
4 DBA cycles deep at the maximum, which drops whole SDUs beyond that. Each
source (Poisson on seeds 1 to 4) takes three steps: from 20% to 80% of the
maximum, from 80% to 20%, and to 20% after 110 DBA cycles at 150%, whose
grant must sit on the maximum for the last 100 of them. The first two steps
follow 40 DBA cycles at the first load, and every step is measured over the
40 DBA cycles after it. The loads of the steps are units on the line, with
one header per SDU, so a source of small SDUs takes 80% of the maximum with
its headers. The maxima
are 2,000, 10,000 and 65,535 words for
XGS-PON and 4,000, 10,000 and 65,535 bytes for GPON, with DBA cycles of 1 and
2 frames and ``lo`` at 0 and at 5% of the maximum. The settling of a step is
counted from the step to the last DBA cycle whose grant lies outside the 5%
band around the offered rate. It must be at most 16 DBA cycles, and no grant
may pass the maximum. The runs are reported by source, step and variant
(``pi_loop.sdu_mix_up_xgs``, for example). ``python3 dv/model/pi_loop.py
--sdu-only`` runs these cases alone.

The idle case of the loop model runs eight on-off T-CONTs, each in its own
loop, whose sources release SDUs of the mix at 20%, 25% and so on up to 55%
of the maximum while on, and are on and off for 64 DBA cycles on average. The
maximum is 2,000 words for XGS-PON and 8,000 bytes for GPON, with ``lo`` at
5% of it. Idle units are counted over granted units in the 512 DBA cycles
after 32, on seeds 1 to 4, and must stay at or below 10% on every seed in the
DBA cycles whose source has been on for 16 cycles. The share over every DBA
cycle is printed beside it.

The level sweep of ``make model-check`` steps the bit-exact loop between
every two of the loads 1%, 2%, 5%, 10%, 20%, 35%, 50%, 65%, 80%, 95% and 100%
of the maximum, over the same maxima and both ``lo``, one frame per DBA
cycle, 40 DBA cycles before the step and 80 after it. Every load down to 1%
of 300 units is at least one SDU per frame, because the last SDU of a frame
is cut short. A step fails when its grant has not entered and stayed inside
the 5% band around its final value, the mean of its last 20 grants, by the
last 20 DBA cycles, or when a grant passes the maximum. The sweep reports its
worst settling, which has no 16-cycle target because most of its steps are
not those of the requirements.

.. list-table::
   :header-rows: 1

   * - Target
     - Row and stimulus
     - How it is measured
   * - A load step settles within 5% in 16 DBA cycles, and the grant never
       exceeds the maximum
     - ``top_loop``: a probe T-CONT (assured 500, maximum 10,000, best-effort
       tier) beside six non-assured T-CONTs with CBR and on-off sources, its
       load stepped from 2,000 to 8,000 units per frame, from 8,000 to 2,000,
       and from 15,000 (100 DBA cycles on the clamp) to 2,000. Its ONU queue
       is 4 DBA cycles deep at the maximum and keeps its backlog. PiLowRate
       steps a probe with ``lo`` 0 and a maximum of 1,000 from 200 to 30
       units per frame, with the port polling 8 units every 4 frames.
     - settling from the last step to within 5% of the final grant, the
       units sent per frame plus the idle allowance of one header and one
       unit over one less the idle setpoint, and to within 5% of the units
       sent per frame. The RTL follows the
       floating-point loop when, in every DBA cycle from 4 cycles before the
       first change of the load to 30 cycles after the last, the probe's
       grant differs from the grant of the floating-point loop driven by the
       same offered load by no more than that 5% band. The largest grant
       over the run must not pass the maximum. PiLowRate must hold every
       grant of its last 20 DBA cycles inside the band around its final
       grant and grant more than 0 after the step.
   * - The same with SDUs that arrive whole
     - ``top_loop_sdu``: the population of ``top_loop`` with a probe of
       maximum 2,000 and assured 100 whose queue is 4 DBA cycles deep at the
       maximum. Fixed SDUs step from 400 to 1,600 words per frame, the mix
       from 1,600 to 400, and Poisson arrivals from 3,000 (120 DBA cycles,
       the last 100 on the maximum, because a T-CONT that learned caution in
       the warm-up doubles its probe grant up to the maximum) to 400. Poisson arrivals also step from 2,000 to
       8,000 for the probe of ``top_loop`` (maximum 10,000, assured 500).
     - settling from the step to within 5% of the offered rate, over the 40
       DBA cycles after it. The largest grant over the run must not pass the
       maximum, and the grant must sit on the maximum for the 100 DBA cycles
       before the step down.
   * - The same on the 25G/50G rates
     - ``top_loop_hs``: the probe and population of ``top_loop`` with figures
       in quanta, the probe's ONU at 12.4416 Gb/s without FEC (shift 2) or at
       49.7664 Gb/s with FEC (shift 0), the other ONUs spread over the
       other profiles. The steps are 2,000 to 8,000 quanta per frame, 8,000
       to 2,000, and 15,000 (100 DBA cycles on the clamp) to 2,000.
     - as for ``top_loop``, with the header allowance of the PI update (1
       quantum at shift 0, 2 at shift 2). The floating-point loop runs on a
       copy of the ONU queue in words whose data and idle words are each
       converted to quanta with a ceiling, as burst accounting does.
   * - The same on the 25G/50G rates with SDUs that arrive whole
     - ``top_loop_hs_sdu``: the population of ``top_loop_hs`` with a probe of
       maximum 2,000 quanta and assured 100, whose source releases words at
       its rate in quanta times the words per quantum of its profile. The mix
       steps from 400 to 1,600 quanta per frame on the 12.4416 Gb/s ONU, fixed
       SDUs from 1,600 to 400 on the 49.7664 Gb/s ONU with FEC, Poisson
       arrivals from 3,000 (110 DBA cycles, 100 on the maximum) to 400 on the
       12.4416 Gb/s ONU, and Poisson arrivals from 400 to 1,600 on the
       49.7664 Gb/s ONU with FEC.
     - as for ``top_loop_sdu``, with the offered rate in quanta.
   * - The same for a T-CONT alone on its port
     - ``top_loop_alone`` and ``top_loop_alone_gpon``: one non-reporting
       T-CONT alone on port 0 with an assured figure of 5% of its maximum, a
       non-assured figure equal to the maximum and weight 1. Its ONU queue
       is 4 DBA cycles deep at the maximum, and the port does not poll. A
       level is a share of the maximum in units with one header per SDU, and
       the source releases SDUs at the payload rate that gives it. Small
       SDUs (18 words or 69 bytes with the header) take 20%, 80% and again
       20% of the maximum, 30 DBA cycles each: 400, 1,600 and 400 words per
       frame at a maximum of 2,000 words, and on GPON 800, 3,200 and 800
       bytes at a maximum of 4,000 bytes. On XGS-PON fixed SDUs (377 words
       with the header) also step from 2,000 to 8,000 words per frame at a
       maximum of 10,000, 30 DBA cycles each. Each run starts with 4 DBA
       cycles at its first level, in which the first list after the port is
       enabled falls.
     - as for ``top_loop_sdu``, for the step up and the step down, each over
       the 30 DBA cycles after it.
   * - An estimated T-CONT settles within 5% in 16 DBA cycles at the new
       rate after its ONU moves to another rate, and the grant never exceeds
       the maximum
     - ``top_loop_hs`` (HsRateMoveSettle): the probe and population of
       ``top_loop_hs``, the probe's ONU sending 6,000 words (24,000 bytes)
       per frame. After 36 DBA cycles at 49.7664 Gb/s with FEC (profile 0,
       shift 0) a commit moves the ONU through its profile index to
       12.4416 Gb/s with FEC (profile 3, shift 2), its bytes unchanged, and
       its queue is resized to 4 DBA cycles at the maximum at the new rate.
     - settling, counted from the first list in which the probe's records
       name the new profile, to within 5% of the units sent per frame at the
       new rate (6,000 quanta of SDUs with their XGEM headers, counted as for
       the steps). The probe must be within 5% of the units sent at the old
       rate in the 6 lists before the move. The largest grant over the run
       must not pass the maximum. Every list is compared with the model.
   * - Idle words at or below 10% of granted words with on-off sources once
       the loop has converged
     - ``top_idle``: 8 CBR T-CONTs whose assured figure equals their rate
       (800 units per frame) and 24 on-off T-CONTs (1,200 units per frame
       while on, on and off for 64 DBA cycles on average, maximum 2,000,
       assured 100), with ONU queues that keep their backlog. One seed runs
       in CI, and ``make idle-seeds`` runs seeds 1 to 8.
     - idle over granted words of every T-CONT in the DBA cycles in which its
       source has held its state for 16 cycles, over 256 cycles after 32 of
       convergence. This reading of convergence was chosen after the first
       figures were seen, so the figure over every cycle is given beside it.
       Every granted word counts, so the assured grant of an on-off T-CONT
       whose source is off enters the figure as idle words.
   * - The same with SDUs that arrive whole
     - ``top_idle_sdu``: the port of ``top_idle``. The CBR T-CONTs release
       SDUs of the mix at their rate, and the on-off T-CONTs take fixed SDUs,
       the mix and Poisson arrivals in turn while on. One seed runs in CI, and
       ``make idle-seeds-sdu`` runs seeds 1 to 8.
     - as for ``top_idle``.
   * - The same with on and off periods of fixed length
     - ``top_idle_periodic``: 8 on-off T-CONTs, each on its own ONU, with a
       maximum of 2,000 words, no assured figure, a non-assured figure equal
       to the maximum and weight 1. T-CONT ``k`` (0 to 7) releases SDUs of
       the mix at (20 + 5k)% of the maximum in payload units while on, is on
       for 40 + 4k frames and off for 40 + 3k, and starts off. The port
       polls with 20 words every 8 frames. The 266 DBA cycles from the first
       list cover two on periods of every T-CONT.
     - idle over granted words of every T-CONT in the DBA cycles in which
       its source has been on for 16 cycles, over the whole run. The figure
       over every cycle, in which the poll grants of the off periods are
       idle, and the figure over the cycles in which the source has held
       either state for 16 cycles, as ``top_idle`` counts, are given beside
       it.
   * - A constant source of less than about one SDU a frame converges,
       with idle words at or below 10% of granted words
     - ``top_loop_sparse`` and ``top_loop_sparse_gpon``: one non-reporting
       T-CONT alone on port 0, non-assured figure equal to the maximum,
       weight 1, recommended settings, no polls, ONU queue of 4 DBA cycles
       at the maximum, state initialized at activation. Fixed 1,500-byte
       SDUs at the floor (100 payload words a frame with maximum 2,000 and
       assured 100 on XGS-PON, 200 bytes with maximum 4,000 and assured 200
       on GPON), the same at 7% of the maximum (140 words, 280 bytes), and
       SDUs of the mix at the floor. ``make model-check`` runs these and a
       few more on the bit-exact and floating loops (``pi_loop.sparse_*``),
       and on-off sources of 5% to 12% of the maximum, on for 40 to 68
       frames and off for 40 to 61 (``pi_loop.low_onoff_*``).
     - in DBA cycles 64 to 159, counted from the first list that is not
       missed: no grant of the maximum, and idle at most 10% of the granted
       units, as the ONU answered them. The on-off sources of the model are
       measured in on periods that have lasted 16 DBA cycles.
   * - Best-effort shares within 2% of their weights over 256 DBA cycles
     - ``top_fairness``: 8 guaranteed T-CONTs (fixed intervals 1 to 4 and
       assured figures) and 8 backlogged best-effort T-CONTs with weights 1,
       3, 2, 6, 1, 8, 3 and 1 under oversubscription; ``top_records_out``:
       1,024 backlogged best-effort T-CONTs with weights 3 and 1, half of them
       holding a record through an assured figure of 8 units, so records run
       out in every frame. Both poll every 8 frames with 64 units, which
       starts the T-CONTs that have no guarantee.
     - each T-CONT's units over its weight share, and each group of one
       weight (``top_fairness``) or of one weight and one kind
       (``top_records_out``, so slot holders that took capacity without
       debt would show) over its weight share. ``top_records_out`` measures
       after 48 lists of start-up. No T-CONT may wait more than twice the
       cycles that the free records need to go round the T-CONTs without a
       guaranteed record.
   * - The same on the 25G/50G rates, with weights counted in data quanta
     - ``top_fairness_hs``: the guaranteed T-CONTs of ``top_fairness`` and 8
       backlogged best-effort T-CONTs with weights 1, 8, 2, 7, 3, 6, 4 and 5
       (maximum 30,000 quanta), each on its own ONU. ONU ``n`` names profile
       ``n mod 4``: 12.4416 Gb/s, 49.7664 Gb/s with FEC, 24.8832 Gb/s with
       FEC and 49.7664 Gb/s without. The port polls as ``top_fairness``
       does.
     - each T-CONT's data quanta (grant sizes, parity excluded) over its
       weight share, and each group of one profile over its weight share,
       over 256 DBA cycles after 48 of start-up; every fixed and assured
       figure in every DBA cycle; the row fails if a best-effort queue falls
       below half its depth, which would mean the port is not
       oversubscribed.
   * - Each T-CONT within 2% of its weight share inside its tier over 256
       DBA cycles, guarantees met in every DBA cycle, at full population
     - ``top_mixed_full``: non-assured T-CONTs on even indices (every second
       one busy with a need of 20 units per weight, half of those with an
       assured figure, a quarter with a fixed grant too, the others without
       traffic) and backlogged best-effort T-CONTs on odd indices, one in
       four with an assured figure; weights 1 to 4
     - each busy non-assured T-CONT's and each best-effort T-CONT's surplus
       over its weight share among the T-CONTs of its kind, after 48 lists
       from the last batch; every fixed and assured figure in every list
       from the first

Measured with ``make test`` on these rows, and with ``make model-check``:

.. list-table::
   :header-rows: 1

   * - Row
     - Result
   * - ``top_loop``
     - settles within 5% of the final grant after 14 DBA cycles for the step
       up, 3 for the step down and 7 for the step after the maximum clamp,
       each as the floating-point loop does, and within 5% of the units sent
       after 14, 3 and 7; the grant stays within 61.3 units of the
       floating-point loop's in every DBA cycle and within 5.7 from the
       settling on (bands of 104.5 and 417.6 units), reaches the maximum and
       never passes it. PiLowRate settles after 3 DBA cycles and holds 36 to
       37 units over its last 20 (band 35.0 to 38.6)
   * - ``make model-check``
     - over the swept maxima, ``lo`` and frames per DBA cycle, the steps up,
       down and after the maximum clamp settle in at most 15, 3 and 8 DBA
       cycles on both loop models, and within 5% of the units sent in 14, 3
       and 8 from a maximum of 2,000 up; with a maximum of 300 the settled
       grant lies too far above small rates (known failures
       ``pi_loop.sweep_up``, ``pi_loop.sweep_down`` and
       ``pi_loop.sweep_pinned``); 15, 3 and 14 with a queue of 8 DBA cycles,
       for information; the low-rate step of PiLowRate in 3 on both loop
       models. The level sweep settles every one of its 880 steps, worst 35
       DBA cycles (maximum 2,000, ``lo`` 0, 2% to 80%), and no step passes
       through a grant of 0
   * - ``make model-check``, whole SDUs
     - with small SDUs every run of the steps down and after the maximum
       clamp settles within 16 DBA cycles in both variants, and every run of
       the step up on XGS-PON; on GPON the step up takes 22 at a maximum of
       4,000 bytes with one-frame DBA cycles (known failure
       ``pi_loop.sdu_small_up_gpon``). With fixed SDUs or the mix 2 to 8 of
       the 12 runs of each step and variant settle within 16, and with
       Poisson arrivals 2 of the 144 runs on XGS-PON and none on GPON. The
       grant reaches the maximum and never passes it. The on-off idle case
       reads at worst 7.55% (median 6.82%) on XGS-PON and 7.53% (6.88%) on
       GPON in on periods that have lasted 16 DBA cycles. The 18 cases of
       fixed SDUs, the mix and Poisson arrivals are known failures. The
       sources of less than one SDU a frame read 3.98% to 9.49% idle with
       1,500-byte SDUs on the bit-exact loop (up to 11.35% on the floating
       loop, known failure ``pi_loop.sparse_fixed_floating``) and 18.70%
       and 12.22% with the mix (known failures ``pi_loop.sparse_mix*``),
       with no grant of the maximum; the on-off sources of 5% to 12% read
       23.12% to 29.97% (known failures ``pi_loop.low_onoff_*``). The
       step at each caution, printed for information, settles in 14, 22, 37
       and 57 DBA cycles at ``caution`` 0 to 3
   * - ``top_loop_hs`` (``make coverage``)
     - on the 12.4416 Gb/s ONU within 5% of the offered rate and of the
       final grant after 14 DBA cycles for the step up, 3 for the step down
       and 7 after the maximum clamp; on the 49.7664 Gb/s ONU with FEC after
       14, 3 and 7. The floating-point loop settles after the same cycles in
       each case. The grant reaches the maximum of 10,000 quanta, never
       passes it, and sits on it for the 100 DBA cycles before the step down
       in both cases. HsRateMoveSettle is within 5% of the quanta sent per
       frame at 12.4416 Gb/s from the first list at the new rate, so it
       settles after 0 DBA cycles (target 16)
   * - ``top_loop_sdu``
     - within 5% of the offered rate after 37 DBA cycles for the step up
       with fixed SDUs (1,611.7 words offered with headers), after 34 for
       the step down with the mix (399.9), after 37 for the pinned step with
       Poisson arrivals (508.6) and after 25 for the step up with Poisson
       arrivals at a maximum of 10,000 (7,817.8). The grant
       sits on the maximum for the 100 DBA cycles before the step down and
       never passes it. All four cases are known failures
   * - ``top_loop_hs_sdu``
     - within 5% of the offered rate after 29 DBA cycles for the step up of
       the mix on the 12.4416 Gb/s ONU, after 22 for the step down of fixed
       SDUs on the 49.7664 Gb/s ONU with FEC and after 20 for its step up
       with Poisson arrivals; the pinned step with Poisson arrivals on the
       12.4416 Gb/s ONU does not settle within the 40 DBA cycles run. The
       grant reaches the maximum of 2,000 quanta and never passes it. All
       four cases are known failures
   * - ``top_loop_alone``
     - with small SDUs within 5% of the 1,600.2 words sent per frame after
       13 DBA cycles for the step up and of the 399.6 words after 3 for the
       step down; with fixed SDUs within 5% of the 7,992.4 words after 13 for
       the step up. The grant reaches the maximum and never passes it
   * - ``top_loop_alone_gpon``
     - within 5% of the 3,199.3 bytes sent per frame after 13 DBA cycles for
       the step up and of the 800.4 bytes after 3 for the step down. The
       grant reaches the maximum of 4,000 bytes and never passes it
   * - ``top_loop_sparse``
     - 1,500-byte SDUs at 100 words a frame 5.20% idle and at 140 words
       3.98% in DBA cycles 64 to 159, no grant of the maximum; the mix at
       100 words a frame 19.64%, a known failure
   * - ``top_loop_sparse_gpon``
     - 1,500-byte SDUs at 200 bytes a frame 4.70% idle and at 280 bytes
       4.14% in DBA cycles 64 to 159, no grant of the maximum; the mix at
       200 bytes a frame 11.23%, a known failure
   * - ``top_idle``
     - 7.68% idle words in converged cycles on seed 133; 9.56% for the on-off
       T-CONTs alone
   * - ``make idle-seeds``
     - ``top_idle`` on seeds 1 to 8, worst and median: 9.13% and 8.24% in
       converged cycles, 12.10% and 11.14% over every cycle; for the on-off
       T-CONTs alone 12.21% and 10.51% converged, 15.69% and 14.12% over
       every cycle
   * - ``top_idle_sdu``
     - 8.73% idle words in converged cycles on seed 184; 10.99% for the
       on-off T-CONTs alone
   * - ``make idle-seeds-sdu``
     - ``top_idle_sdu`` on seeds 1 to 8, worst and median: 10.40% and 9.93%
       in converged cycles, 15.37% and 14.42% over every cycle; for the on-off
       T-CONTs alone 13.93% and 12.96% converged. Four seeds of eight fail
       the target
   * - ``top_idle_periodic``
     - 8.81% idle words in on periods that have lasted 16 DBA cycles, 22.73%
       over every cycle and 11.07% in the cycles in which the source has
       held either state for 16 cycles. The T-CONTs read from 4.41% (55% of
       the maximum while on) to 16.22% (35%)
   * - ``top_fairness``
     - every T-CONT and every weight group within 0.01% of its weight share;
       every guarantee met in every DBA cycle
   * - ``top_fairness_hs`` (``make coverage``)
     - best-effort T-CONTs from -0.26% to +0.13% of their weight share,
       profile groups within 0.13%; every guarantee met in every DBA cycle
   * - ``top_records_out``
     - single T-CONTs from -1.03% to +0.50% of their weight share, weight
       groups within 0.15%; longest wait for surplus 15 DBA cycles (limit
       34)
   * - ``top_mixed_full``
     - busy non-assured T-CONTs from -1.85% to +0.28% of their weight
       share (weight groups within 1.14%), best-effort T-CONTs from -1.14%
       to +0.81% (groups within 0.13%); records out in every list of the
       window; no fixed or assured shortfall in lists 1 to 344

Gate-level runs
---------------

``make pnr`` also simulates the small build's synthesized netlist with the
PDK's cell models. Neither run is part of ``make test``.

.. list-table::
   :header-rows: 1

   * - Run
     - What it checks
   * - ``netlist_smoke`` (``dv/netlist/tests.tsv``, ``make netlist-test``)
     - the four cases of ``top_smoke`` at 2 ports of 128 T-CONTs and 32
       ONUs, against the reference model
   * - ``cq_reset_x_tb`` (``make netlist-reset``)
     - from unknown values with no random start, every valid, ready,
       interrupt and AXI response output known in every clock cycle from the
       first edge in reset, streams idle and AXI ready low during reset, ID
       read from the first cycle after reset, ``init_done`` within the bound of
       the interface specification (Reset and init), and one list a port at
       each of three syncs

Coverage
--------

``make coverage`` runs the rows marked ``verilator`` with line, branch and
user coverage, sharing one model between the rows of one toplevel and
parameter set, and merges the data. The rows on the builds of full-size
ports carry ``COVERAGE=points`` and are built with the cover points only.
Their long rows run about a fifth faster that way, and their lines and
branches are those of the reduced builds, so the line and branch figures
come from the four reduced builds (two ports of 64 T-CONTs in each variant,
and four ports with 16 forecast channels). The unit rows run on the
simulator, which counts no coverage, so the units are counted inside the
reduced top-level builds. The report counts the line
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
store, so the RTL files carry none of them. The cover points of doze and
cyclic sleep sit in the estimate pass, on its ONU view, its read and write
stages and its pipeline registers, and on the packer config's mode write and
wake ports. Verilator counts each cover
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
   * - ``top_forecast``
     - ``c_fc_record``, ``c_fc_back_to_back``, ``c_fc_held``, ``c_fc_hit``,
       ``c_fc_slot_1``, ``c_fc_slot_2``, ``c_fc_slot_4``, ``c_fc_slot_8``,
       ``c_fc_slot_first``, ``c_fc_slot_last``
   * - ``top_forecast_errors``
     - ``c_fc_late_share``, ``c_fc_refused_old``, ``c_fc_refused_horizon``,
       ``c_fc_refused_unbound``, ``c_fc_refused_disabled``,
       ``c_fc_port_outside``, ``c_fc_bytes_max``, ``c_fc_record_at_sync``,
       ``c_fc_record_at_pass_end``
   * - ``top_forecast_modes``
     - ``c_fc_offered_first_cycle``, ``c_fc_offered_in_reset``
   * - ``top_fec_smoke*``
     - ``c_fec_trim``, ``c_fec_record``, ``c_plain_record``,
       ``c_profile_commit``
   * - ``top_hs_smoke*``, ``top_rate_move``
     - ``c_rate_shift_0``, ``c_rate_shift_1``, ``c_rate_shift_2``,
       ``c_rate_rescale``
   * - ``top_power_wake``
     - ``c_power_view_doze``, ``c_power_probe_doze``,
       ``c_power_wake_observation``, ``c_power_wake_report``
   * - ``top_power_cyclic``, ``top_power_cyclic_full``
     - ``c_power_view_sleep``, ``c_power_probe_sleep``,
       ``c_power_hold_clear`` (``top_power_cyclic``)
   * - ``top_power_forecast``
     - ``c_power_view_doze``, ``c_power_view_sleep``, ``c_power_probe_doze``,
       ``c_power_probe_sleep``, ``c_power_forecast_doze``,
       ``c_power_forecast_sleep``, ``c_power_wake_forecast``,
       ``c_power_hold_clear``
   * - ``top_power_rate``
     - ``c_power_view_sleep``, ``c_power_probe_sleep``,
       ``c_power_wake_observation``, ``c_power_hold_clear``
   * - ``top_power_mix``
     - ``c_power_view_doze``, ``c_power_view_sleep``, ``c_power_probe_doze``,
       ``c_power_probe_sleep``, ``c_power_wake_observation``,
       ``c_power_wake_report``, ``c_power_hold_clear``
   * - ``top_power_entry``
     - ``c_power_view_doze``, ``c_power_view_sleep``, ``c_power_probe_doze``,
       ``c_power_probe_sleep``, ``c_power_wake_observation``,
       ``c_power_hold_clear``
   * - ``top_power_estimator``
     - ``c_power_view_doze``, ``c_power_probe_doze``, ``c_power_hold_clear``
   * - ``top_power_service``
     - ``c_power_probe_doze``, ``c_power_probe_sleep``,
       ``c_power_wake_mode_write``

The low-power cover points mean the following. ``c_power_view_doze`` and
``c_power_view_sleep``: the estimate pass takes the ONU view of an active
T-CONT whose ONU is in low power and dozes or sleeps.
``c_power_probe_doze`` and ``c_power_probe_sleep``: a probe takes its records
in each mode. ``c_power_wake_observation``, ``c_power_wake_report`` and
``c_power_wake_forecast``: a T-CONT wakes its ONU on each rule of Wake, the
first two on the evidence that the cover module forms from the read stage
itself and carries to the write stage, the third with neither of them, a
dozing ONU and a forecast hit. ``c_power_wake_mode_write``: a wake of an ONU
in the clock cycle of a mode write of the same ONU, which loses the wake.
``c_power_forecast_doze`` and ``c_power_forecast_sleep``: a forecast hit of a
T-CONT whose ONU dozes or sleeps. ``c_power_hold_clear``: a DBA-cycle opening
that was held by ``lp_cycle`` or ``lp_edge`` writes both flags clear, so the
next opening is not held by them unless the ONU goes back to low power.
These points read the estimate pass's pipeline registers, so a renamed
register stops the coverage build rather than leaving a point unhit.

``top_power_service`` reaches ``c_power_wake_mode_write``
by sweeping the mode writes one clock cycle apart around the interrupt of the
wake, which it finds in a first computation, and it fails unless the sweep
meets the wake in one clock cycle.

The start pointer, the grant cap, the carry, the PI clamp and the shares of
``top_loop``, ``top_tiers``, ``top_utilization_*``, ``top_fairness`` and
``top_records_out`` are measured figures or engine state that the rows check
against the reference model. They have no cover property, because the
engine's internal names are not stable enough to bind to.

Burst profiles and FEC
~~~~~~~~~~~~~~~~~~~~~~

The testbench follows each port's profile set on its own, from the register
writes: the shadow set, the set that a commit check takes in its cycle 1, and
the active set, which a request that takes a commit brings from the last check
whose results appeared by its sync. It uses that set
to fill grants at the ONU's rate, to take the PLOAMu of the ONU's rate out of
a record in the averaging window, and to pass the set to the list invariants
of every list whose set has FEC or a rate shift. The FEC rows also check on
every list that each record of a FEC burst starts after the parity of every
codeword completed before it, and that every burst, with its parity, lies in
the frame, after the previous one and outside the quiet region. They work out
the commit check's overhead from the profile figures and compare the outcome
with ``COMMIT_REFUSED`` and ``COMMIT_SCALED``, besides the model. Each row
confirms that its stimulus reached its case (records after a whole codeword,
a PLOAMu in a FEC burst, a trimmed FEC burst with a burst deferred behind it,
the rate shifts in use, a spill, full frames, a lost descriptor) and fails if it did not.

The reference model counts the rare cases of the surplus rounds and the
layout that it passes through (``events`` of the model), without changing a
result: first-round T-CONTs of FEC ONUs that need a record which was still
free three T-CONTs before them but is gone at their turn, and the T-CONTs of
the same ONU in the three turns after such a T-CONT, whose running data total
the surplus allocator must form again; shortfalls of FEC ONUs where
``AFFORD_o`` binds, and those whose allowance reaches past the codeword after
the open one, per rate shift, and those of a first round whose allowance less
one codeword's parity still exceeds the residual; trimmed FEC bursts, per rate shift, with a
PLOAMu and in a frame with a quiet window or spill; and FEC bursts deferred
for too little room before the frame end. ``top_fec_records*``,
``top_fec_edges*`` and ``top_fec_fit`` print these counts as they run and fail
below a minimum of each case they are built for.

.. list-table:: Rare cases counted by the model on this revision, over 60 lists of two ports
   (``top_fec_records*``) and 150 (``top_fec_edges*``)
   :header-rows: 1

   * - Row
     - Records gone at the turn, and T-CONTs behind them
     - Shortfalls past the next codeword, per shift
     - FEC trims, per shift, with a PLOAMu, with a quiet window
     - Deferred for too little room
   * - ``top_fec_records``
     - 105 and 115
     - 31 (shift 0)
     - 73 (shift 0), 35, 73
     - 36
   * - ``top_fec_records_hs``
     - 81 and 99
     - 34 (10, 13 and 11 at shifts 0, 1 and 2)
     - 45 (17, 16 and 12), 21, 45
     - 87
   * - ``top_fec_edges``
     - 0
     - 0
     - 283 (shift 0), 132, 225
     - 24
   * - ``top_fec_edges_gpon``
     - 0
     - 0
     - 283 (shift 0), 130, 225
     - 11
   * - ``top_fec_edges_hs``
     - 0
     - 0
     - 279 (57, 51 and 171), 139, 216
     - 39

A commit taken at the first computation of an averaging window may move an
ONU to another rate, and that computation rescales the T-CONT's carry,
unserved demand and forecast backlog. The window check takes those figures
rescaled into the new rate, as the state holds them, and so does the carry
age limit for a carry that ages across a move.

The utilization of ``top_fec_utilization`` is measured on the reduced 25G/50G
build, 2 ports of 64 T-CONTs and 16 ONUs, and its log labels the figure as
reduced-size. So that the maxima sum to several frames, as they do at full
population, each maximum on the reduced build lies 2 to 6 frame shares
(``FRAME / TCONTS_PER_PORT``) above its assured figure, and the full frames of
``top_rate_move`` are drawn the same way. The full-population run is
``top_fec_utilization_full`` in ``dv/tests/long.tsv``, outside CI (``make
test REGISTRY=dv/tests/long.tsv T=top_fec_utilization_full``).

Not covered yet
---------------

The rows of burst profiles, FEC and the 25G/50G variant ran against the
release 1.2 RTL and model in ``make coverage`` and pass, apart from
``top_fec_utilization_full`` in ``dv/tests/long.tsv``, which was run against
the model alone and not against the RTL. The following are not covered by any
top-level row yet:

* forecast errors, slot lengths other than two frames and the forecast
  backlog across a rate move in the 25G/50G variant,
* a rate move of a T-CONT that is sure to hold a carry, unserved demand or a
  negative deficit at the move,
* ``top_guarantee``, ``top_rules``, ``top_surplus`` and ``top_trim`` on the
  25G/50G build: their stimulus and their own checks are sized for the
  XGS-PON frame of 38,880 words, so they run on the XGS-PON and GPON builds
  only. Eleven other rows of the reduced XGS-PON build run on the reduced
  25G/50G build as well (``top_split_hs``, ``top_quiet_hs``, ``top_lost_hs``,
  ``top_commit_hs``, ``top_reset_hs``, ``top_saturation_hs``,
  ``top_stats_hs``, ``top_reset_reports_hs``, ``top_ports_hs``,
  ``top_replace_hs`` and ``top_deactivate_hs``),
* cover properties of ``PROFILE_REFUSED`` and the ONU table's busy answer
  (both are checked by ``top_profiles`` and ``regs_smoke``).

Every other case above has a row. ``top_mixed_full`` runs only through ``make
fairness-full``, outside CI. ``top_forecast_wrap`` runs only through ``make
test REGISTRY=dv/tests/long.tsv T=top_forecast_wrap``, outside CI, because
it takes about 30 minutes, so ``c_fc_frame_wrap`` is hit by no CI row. Its
last full run, on the testbench and RTL of this release, crossed the
frame-number wrap with every list matching the model, kept the silent link
silent for 65,572 frames, and passed its checks after the silence.
