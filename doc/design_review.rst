Design review
=============

The architecture plan was reviewed before design work by reviewers who had
no part in it. They worked concrete cases through the plan and kept only
faults they could show. Each row gives the failing case, its severity, the
fix that the design carries, and the test or run that covers it. A row
marked "not yet covered" has no test that shows the fix yet.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - More than 512 T-CONTs of one port hold a guaranteed grant. Every one
       kept a record, the packer deferred every ONU past record 512, and half
       the frame stayed empty.
     - high
     - Records are budgeted in the estimate pass up to 512 less the surplus
       reserve; the rest go to carry, charged neither capacity nor a gap; the
       start pointer moves to the first refused T-CONT.
     - ``top_guaranteed`` (ManyGuaranteed: 600 guaranteed T-CONTs on a 1,024 port, every guarantee met over the window); ``top_deadline_xgs`` and ``top_deadline_gpon`` (960 and 480 guaranteed T-CONTs per port against a guaranteed budget of 480 records)
   * - 2
     - 1,024 backlogged best-effort T-CONTs with weights 3 and 1. Slot
       holders took leftover capacity without debt and some T-CONTs were
       never refused, so they starved.
     - high
     - Signed deficits with debt, pointer on the first refused or unmet
       T-CONT, each tier's first round hands out that tier's records.
     - ``top_records_out`` (RecordsRunOut: 1,024 backlogged best-effort
       T-CONTs with weights 3 and 1, half of them slot holders, records out
       in every frame; over 256 DBA cycles every weight group is within 1% of
       its weight share, slot holders as much as the others, and no T-CONT
       waits more than 16 DBA cycles for surplus); ``top_besteffort``
       (1,024 backlogged best-effort T-CONTs with weights 3 and 1 over 16
       lists) and ``top_utilization_xgs`` and ``top_utilization_gpon``
       (every T-CONT backlogged); ``surplus_alloc_*`` (the allocator's round
       decisions, debt and first unmet T-CONT)
   * - 3
     - 1,024 random alloc-IDs in 512 four-way buckets under one hash leave
       about 38 keys without a way.
     - high
     - Two-choice map with two one-port halves, insert to the emptier bucket.
     - ``allocmap_xgs`` and ``allocmap_gpon`` (full random populations on three seeds), ``hash_xgs`` and ``hash_gpon`` (200 random sets each), ``top_deadline_xgs`` (8,192 inserts)
   * - 4
     - One fixed figure served as both a per-frame rate and a grant per
       service, so either reading broke the fixed guarantee.
     - high
     - Fixed is a grant size per service plus an interval. The PI floor uses
       the rate, the commit check sums grant sizes, a size above the record
       limit is refused.
     - ``top_main`` (MainPathOnePort with intervals 1 to 8, Oversubscribed)
   * - 5
     - A quiet window armed between a port's sync and the start of its
       computation was neither applied nor flagged late.
     - high
     - Every request is a snapshot taken at its sync, window and spill
       included; late means armed at or after that sync.
     - ``top_quiet`` (QuietWindows: armed before, in and after the sync, straddling window, cycle length changed after the sync)
   * - 6
     - A deactivation landed between the pass's read and write-back of the
       same entry, and the write-back restored the valid bit.
     - high
     - A slot on an entry in flight is held until write-back, also for the
       copy-back; every estimate pass clears the valid bit of inactive
       T-CONTs.
     - ``top_deactivate`` (DeactivateDuringPass: command start swept over offsets 0 to 233 of the pass, then reactivation); the engine's assertion that no slot write hits an entry in flight
   * - 7
     - A shadow write after the commit and before the boundary raised the
       fixed sum over capacity, and the unchecked bank took effect.
     - high
     - Shadow writes of the port answer busy from the commit write to the
       end of its copy-back.
     - ``top_commit`` (CommitTiming, CommitArmingEdges, CommitArmingSameCycle)
   * - 8
     - With a two-frame DBA cycle a lost burst cut off a later allocation,
       whose entry kept old valid figures, so the PI wound up.
     - high
     - The deframer must send a lost descriptor for every cut-off allocation,
       each giving an invalid update.
     - ``top_lost`` (LostBurstOneFrameCycle, LostBurstTwoFrameCycle, with the loss cutting off a later allocation)
   * - 9
     - A replaced request let the port swap observation banks again before
       the closed bank was read, doubling the error.
     - high
     - Unread bit and frame count per bank, swap skipped while unread, the
       replacing request inherits the flags, scaling by the frame count.
     - ``top_replace`` (ShortenedInterval)
   * - 10
     - XGS-PON grants capped at 16,383 words could not follow a large
       maximum.
     - high
     - A grant above the record limit is split into two or three records of
       the same burst.
     - ``top_split`` (SplitRecords with two and three records)
   * - 11
     - DBRu writes during an estimate pass needed engine slots and were
       dropped.
     - medium
     - Report store split even and odd, a write waits at most one clock
       cycle.
     - ``dbru_intake_xgs``, ``dbru_intake_gpon`` and ``dbru_intake_tiny``
       (a reader alternating halves meets the landing write, reports and
       descriptor lookups at both peak rates lose nothing); ``engine`` (the
       estimate pass reads the store alternating halves, checked by the
       store stand-in and asserted); ``top_reports_xgs`` and
       ``top_reports_gpon`` (ReportsDuringPass: reports of active T-CONTs
       through every estimate pass in the stream at its peak rate, each
       seen by its pass or new in the next, none lost; ReportIntake: both
       streams at their peak rates on both ports, every report counted)
   * - 12
     - The ONU work table needs a read and a write every clock cycle at any
       ONU and has no fitting macro.
     - medium
     - Flop array with a valid vector cleared in one clock cycle.
     - ``make synth BUILD=xgs``: the table of each engine, 60 bits per ONU
       with the FEC fields and 15,360 bits at 256 ONUs (30,720 bits for the
       two engines of the XGS-PON build), is built from registers and the
       build meets the clock by the synthesis estimate
   * - 13
     - The budget undercounted the GPON turnaround and the DBRu stalls.
     - low
     - Budget corrected to 55% and 57% worst case against 75%.
     - ``top_deadline_xgs``, ``top_deadline_gpon`` and ``top_deadline_p2``: all ports
       synchronized at a sync period of 75% of the frame, with loads that run
       all four surplus rounds over every T-CONT in every computation after
       the first, and no list missed over nine frames. The largest latency is
       26,341 clock cycles (49.6% of the frame) on XGS-PON and 27,081 (51.0%)
       on GPON. These loads split no grant and grant no software slot, so the
       worst case of the budget is not reached.
   * - 14
     - A non-reporting T-CONT with assured bandwidth gets its assured grant
       even when idle.
     - low
     - Kept as the requirements define it; the on-off idle test states its
       T-CONT mix.
     - ``top_idle`` (OnOffIdle: 8 CBR T-CONTs with assured figures and 24
       on-off T-CONTs with an assured figure of 100; the assured grant of an
       on-off T-CONT whose source is off counts as idle words, 7.08% idle in
       converged DBA cycles against the 10% target; at most 9.02% over seeds
       1 to 8 with ``make idle-seeds``)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A best-effort T-CONT refused a surplus record first in visiting order
       pins a single shared start pointer, so guaranteed T-CONTs past record
       512 never get a record.
     - high
     - Each tier has its own start pointer, moved only by refusals in that
       tier.
     - ``top_tiers`` (TierPointers: best-effort T-CONTs refused first in
       visiting order while 600 guaranteed T-CONTs rotate through 480
       records); ``top_rules`` (StartPointer, the guaranteed pointer)
   * - S2
     - A large guaranteed burst deferred once by a quiet window grows its
       carry past the frame and is deferred for good.
     - high
     - The guaranteed grant is capped at ``FRAME - GMAX - PLOAMU`` with the
       rest carried, and carry is capped at the frame. A burst that would
       pass the frame end is trimmed to the space left instead of deferred,
       and its T-CONTs carry what did not fit.
     - ``top_rules`` (CapAtFrame, TrimmedByWindow, DeferredServedNext),
       ``top_trim`` (SeveralTcontsOneOnu), ``burst_packer_*`` (trimmed
       bursts)
   * - S3
     - At full population a T-CONT without guarantees gets a record only
       every second frame and its residual caps it at half its maximum.
     - high
     - A refused T-CONT's unserved demand joins its next residual, bounded
       by its maximum times the frames since its last grant.
     - ``top_besteffort`` (1,024 best-effort T-CONTs of at most 50 words on
       256 ONUs with 32-word gaps, 100% of the capacity granted);
       ``top_surplus`` (ResidualCarriesUnserved)
   * - S4
     - With a multi-frame DBA cycle a reported occupancy is granted again in
       every frame of the cycle.
     - medium
     - A status-reporting T-CONT keeps its remaining occupancy in its
       state, less each frame's grant, and takes its demand from it.
     - ``dbru_demand`` (the demand stage over a report's lifetime);
       ``engine`` and ``engine_engine1_t32`` (reports over DBA cycles of one
       and two frames, remaining occupancy in the state checked against the
       compact reference); ``top_reports_xgs`` and ``top_reports_gpon``
       (ReportEightFrameCycle: one report per eight-frame DBA cycle, landing
       at frames 0, 3, 6 and 1 of the cycle; up to the next report each
       T-CONT gets the report once and its assured figure in the other
       frames)
   * - S5
     - The requirement that no T-CONT gets less than its guarantee or more
       than its maximum over the averaging window had no window defined and
       no check. A quiet window, a spill, a poll grant or the record budget
       could cut a guarantee committed at the check's limit, and no row would
       have seen a unit that was neither granted, carried nor counted.
     - medium
     - The averaging window is defined as 8 frames with both limits stated
       per T-CONT, the carry and unserved demand of its state and the units
       counted in ``GUARANTEE_DROPS`` included (Casiquiare-DBA interface
       specification, Averaging window). The scoreboard of every top-level
       row and the deadline bench check it on every streamed list.
     - ``top_window`` (AveragingWindow: guarantees at the check's limit cut
       by quiet windows of 9,000 to 20,000 words, two spills and poll grants,
       every guarantee restored within its window; on a second port every
       unit neither granted nor carried counted in ``GUARANTEE_DROPS``, with
       ``IRQ.GUARANTEE_DROP``)
   * - S6
     - 1,024 backlogged best-effort T-CONTs with weights 3 and 1, half of
       them holding a record through an assured figure of 8, records out in
       every frame: each weight group within 1% of its share, but single
       T-CONTs from -5.0% to +2.1% over 256 DBA cycles. The rounds handed
       out credit for the ONU charges of first-round takings and for the
       units that the later round's rounded-down shares left over, none of
       which any T-CONT was given, so the deficits rose by about 256 units a
       frame. The slot holders' debt ran out, slot holders refused a
       guaranteed record took free records, and the turn of the others
       slipped by a frame, which cost some of them one taking in the
       window.
     - medium
     - A first round's quantum leaves out the charges of the tier's first
       round in the port's previous computation, and a later round hands
       the remainder of each share on to the next T-CONT.
     - ``top_records_out`` (every T-CONT from -1.03% to +0.50% of its
       weight share after 48 lists of start-up); ``top_fairness`` (every
       T-CONT and weight group within 0.01%); ``top_mixed_full``, run by
       ``make fairness-full`` outside CI (busy non-assured T-CONTs from -1.85% to +0.28% and best-effort T-CONTs from -1.14% to +0.81% of their weight share inside their tier, no guarantee missed);
       ``surplus_alloc_*`` (the charges of a first round and the later
       round's remainder); ``engine`` (the rounds against the compact
       reference over whole computations)
   * - S7
     - Guarantees committed with 1,500 words a frame to spare and quiet
       windows that leave no room for ten frames. The carry filled to
       ``FRAME`` and was granted ahead of surplus in every later frame, but
       the frames stayed full, so each T-CONT stayed up to a frame of units
       behind its guarantee for as long as they did. Only the units past the
       carry cap were counted, and the averaging window counted the carry as
       owed, so no check could fail.
     - medium
     - A 3-bit carry age in the T-CONT state counts the computations that
       end with units in the carry, and the estimate pass drops a carry held
       at the end of 8 of them into ``GUARANTEE_DROPS`` with
       ``IRQ.GUARANTEE_DROP``. The averaging window gets a carry age limit
       (Casiquiare-DBA interface specification, Estimate pass and Averaging
       window).
     - ``top_window`` (AveragingWindow: on port 1, 131,122 units dropped
       from carries held through a window and none left at the end; on port
       0, every cut restored within 2 lists); ``guar_alloc_xgs`` and
       ``guar_alloc_gpon`` (random carry ages, and a carry fed back until
       the ninth pass drops it); ``engine`` and ``engine_engine1_t32``
       (CarryAgesOut: two carries dropped over 18 computations, the state
       against the compact reference); model self-tests

PI update review
----------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - An ONU that keeps its backlog in a queue of 4 DBA cycles at the
       maximum. The plain PI update settles the 20% to 80% step in 30 DBA
       cycles with the reset gains, because the backlog built while the
       grants are fully used must drain at the maximum less the offered
       rate. In the loop model of the plain update the best setting of Kp and
       Ki (1/16 to 2 in steps of 1/16) and the saturation setpoint (0.25 to
       4) still took 19 DBA cycles on its slowest step.
     - high
     - While the grants are fully used the error is boosted by 8 on the
       second and by 64 on every further update in a row, the first update
       that sees idle units snaps the demand to the data units plus the idle
       setpoint's share, and the update after the snap only holds. The
       recommended gains are Kp 0.75 and Ki 0.375. Rows P2 to P4 changed the
       snap and the hold.
     - ``top_loop`` (PiStepUp, PiStepDown and PiStepDownFromMaximum settle
       in 13, 8 and 7 DBA cycles, as the floating-point loop does, and in 15,
       8 and 7 around the offered rate); ``make model-check`` (the same three
       steps on both loop models over four maxima, ``lo`` at 0 and 5% and DBA
       cycles of 1 to 8 frames: at most 13, 8 and 8 DBA cycles, 15 for the
       step up around the offered rate)
   * - P2
     - Maximum 1,000, ``lo`` 0, 30 units per frame offered. The idle target
       ``(Sidle x G) >> 12`` rounds to 0, so the plain update drives the idle
       units to 0, a fully used reading boosts, and the snap lands back at 30.
       The grants run 30, 30, 30, 52, 221 and so on, with about 50% idle
       words. With ``lo`` 0 a snap to 0 leaves the T-CONT without grants
       until a poll grant arrives.
     - high
     - The plain update and the snap aim one unit above the idle setpoint's
       share, so every snap is 1 unit or more. Row P5 raised the unit to one
       XGEM header. A T-CONT whose demand falls to 0 is restarted by its
       port's poll grants, as the specification states.
     - model self-tests (with the allowance of row P5 the snap of 30 data
       units and 3 idle units gives 32, and the plain update holds at 31 on
       29 data units); ``make model-check`` (the step of PiLowRate on both
       loop models settles in 8 and 13 DBA cycles and holds at 33 with no
       grant of 0). At the top level ``top_loop`` PiLowRate (200 to 30 units
       per frame, ``lo`` 0) still cycled until row P6
   * - P3
     - Pinned at 1,000 for 100 DBA cycles, then 200 units per frame offered.
       The snap ``G + e`` is the data plus ``Sidle x G`` of the grant in
       force, not of the data rate, and gives 231 (15.6% high).
     - medium
     - The snap takes the data rate ``D = G - I`` and sets the demand to
       ``D + ((Sidle x D) >> 12) + 1``, 207 in this case.
     - model self-tests (the same case gives 208 with the allowance of row
       P5); ``top_loop``
       PiStepDownFromMaximum (every list matches the reference model)
   * - P4
     - Maximum 10,000, ``lo`` 500, ONU queue 4 DBA cycles deep at the
       maximum, 100 DBA cycles pinned at the maximum, then 2,000 units per
       frame. The queue drains for three DBA cycles and the fourth, the first
       idle reading, still carries 0.6 of a cycle of backlog, so the snap
       sets the demand to 83% of the maximum and the plain update undershoots
       on the way down: 17 DBA cycles to settle (22 with a queue of 6).
     - high
     - ``settle`` becomes 2 bits. The reading after the first snap is held,
       the next one, which carries no backlog, snaps again, and the one after
       that is held. A freeze or a hold steps ``settle`` as a hold does.
     - ``top_loop`` PiStepDownFromMaximum (7 DBA cycles, as the floating-point
       loop); ``make model-check`` (7 to 8 DBA cycles over the sweep, 12 to
       13 with a queue of 8 DBA cycles, printed for information); model
       self-tests of every ``settle`` transition
   * - P5
     - An ONU with a backlog pads the end of an allocation that is too short
       for another XGEM frame with idle, at most one header (2 units for
       XGS-PON, 5 for GPON). After any fully used reading a padded reading
       snaps the demand to the data rate, which for a backlogged T-CONT is
       its own grant, so its surplus need collapses and its deficit is
       cleared, and a plain update reads 2 units of padding on a grant below
       64 units as a negative error. In ``top_besteffort`` (port 1, 1,024
       backlogged best-effort T-CONTs, maximum 3,000, weights 3 and 1, grants
       of about 38 units a frame) the weight-3 to weight-1 share is 2.31
       (2.5 to 3.5 expected). In ``top_records_out`` single T-CONTs get
       -9.29% to +32.68% of their weight share (2% expected) and the
       weight-1 slot holders +17.65%. Every list matched the reference model.
     - high
     - The idle allowance ``H``, one XGEM header in grant units (2 for
       XGS-PON, 5 for GPON), replaces the one unit in the idle error and in
       the snap, and a snap is taken only when ``I > H``. A reading with
       ``0 < I <= H`` takes the plain update. The settled grant becomes about
       ``D / (1 - Sidle) + H``, so with a maximum of 300 the step down to 60
       units per frame settles at 64, 6.7% above the offered rate, outside
       its 5% band, which is listed as a known issue.
     - ``top_besteffort`` (weight-3 to weight-1 share 2.99);
       ``top_records_out`` (single T-CONTs from -1.23% to +0.52% of their
       weight share, weight groups within 0.12%); ``top_loop`` (PiStepUp,
       PiStepDown and PiStepDownFromMaximum settle in 13, 8 and 7 DBA cycles,
       15, 8 and 7 around the offered rate, while PiLowRate still cycles, the
       known issue of row P2); ``top_idle`` (8.33% idle words once converged,
       12.17% over every DBA cycle, seed 133); model self-tests (``I = H``
       after a climb and with ``settle`` 1 takes the plain update and
       ``I = H + 1`` snaps, the idle error and the snap with ``H`` of both variants, and
       the model passes its variant's ``H``); ``make model-check`` (at most 13,
       8 and 8 DBA cycles around the final grant over the sweep)
   * - P6
     - ``top_loop`` PiLowRate: ``lo`` 0, maximum 1,000, a step from 200 to 30
       units per frame. The grant swings from 35 to 287 units every 4 to 7
       DBA cycles, eight times the offered rate, and every list matches the
       reference model. A grant a few units above the offered rate reads
       fully used when the ONU sends a header or two more than usual, and
       the boost of that single reading lifts the grant by 75%. The
       testbench's ONU cut its queue into XGEM frames of random length, so
       its header count followed the grant, and the loop models sent no
       headers, so ``make model-check`` settled. With an ONU that sends one
       XGEM frame per SDU the header count still varies with the traffic,
       the loop model's step from 10% to 20% of a maximum of 300 swings
       from 65 to 116 units, and a T-CONT pinned at its maximum drops to
       about half of it on every reading padded with up to one header,
       because the plain update starts from an integral that conditional
       integration held low.
     - high
     - The first fully used reading takes the plain update with no idle and
       sets ``climb`` to 1, and only a second one in a row boosts the error,
       by 8 and then 64. During a climb a reading with ``0 < I <= H`` holds
       the demand and keeps the climb. The idle error and the snap aim at
       ``A = H + 1``, so a backlogged ONU that pads raises its grant instead
       of holding it. The testbench's ONU and both loop models send one
       XGEM frame per SDU of the test plan's mix and split only the SDU at
       the end of an allocation. The settled grant becomes about ``(W + A) /
       (1 - Sidle)`` of the units ``W`` sent, which the known issue of small
       rates covers.
     - ``top_loop`` (PiStepUp, PiStepDown and PiStepDownFromMaximum settle
       in 16, 8 and 7 DBA cycles, also around the units sent, as the
       floating-point loop does; PiLowRate holds 36 to 37 units over its
       last 20 DBA cycles, band 35.0 to 38.6); ``make model-check`` (every
       step between 11 loads from 1% to 100% of four maxima settles, worst
       31 DBA cycles; the three steps at most 16, 8 and 8); model
       self-tests of the full, climb, pad and snap cases; ``pi_lane`` and
       ``pi_lane_gpon`` against the bit-exact reference; ``top_surplus``,
       ``top_besteffort`` (weight-3 to weight-1 share 2.95); ``make
       idle-seeds`` (port at most 8.61% idle words once converged, 12.68%
       over every DBA cycle)

Cooperative DBA review
----------------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - Slots of 8 frames at the largest lead. At sync 1000 frame 1001 is
       still to be read while shares for 1002 to 1033 can be written, 33
       frames in 32 entries, so the share for 1033 overwrote the 1,200 units
       of frame 1001 and frame 1001 was computed without its forecast.
     - high
     - The open frames after sync ``n`` are ``n + 2`` to ``n + 32``. A frame's
       column is cleared at its sync, or at the end of the estimate pass that
       reads it, and a share for the frame 32 later waits for that clear.
     - ``top_forecast`` (ForecastLargestLead: four ports of 64 active
       T-CONTs syncing in one clock cycle, so the second port of each engine
       is read last, every link at the largest lead, slots of 1, 2, 4 and 8
       frames on the ports read last, every forecast unit granted in its
       frame)
   * - C2
     - A non-assured T-CONT forecast at 2,000 units a frame got 1,500 in an
       oversubscribed frame. The next frame asked only for its own 2,000, so
       500 words stayed queued at the ONU for good, and more piled up with
       every congestion, deferral or missed list.
     - high
     - A forecast backlog in the T-CONT state takes the unplaced part of the
       need (surplus refused, deferral, cap, missed list) into the next
       forecast frame, capped at one maximum with the rest counted in
       ``FC_DROPPED_UNITS``, and a frame without a forecast clears it.
     - ``top_forecast_congestion`` (every channel forecasting on an
       oversubscribed port, a spike above the frame every 32 frames and a
       quiet window that defers bursts: every forecast queue empty before the
       next spike, backlogs 0 after the drain, best-effort shares within 2%
       over 256 DBA cycles); ``top_forecast_errors`` (the backlog cap with
       ``FC_DROPPED_UNITS`` and ``IRQ.FORECAST_DROP``)
   * - C3
     - DBA cycle of one frame, no fixed or assured figure and a held PI
       demand of 300. A commit raised the assured figure to 3,000 during a
       run of forecasts, and the first frames without a forecast granted
       ``min(3000, 300)``, 5,400 words short of the assured figure.
     - medium
     - A PI hold keeps demand and integral but puts them inside the current
       clamps.
     - ``top_forecast_modes`` (ForecastStopAndCommit: every frame after the
       forecasts grants the new assured figure, states and averaging window
       against the model)
   * - C4
     - T-CONT 40 on channel 5 had forecasts written up to frame 3033 and was
       deactivated at frame 3000. T-CONT 77, bound to channel 5 by a later
       commit, was granted T-CONT 40's forecasts for frames 3003 to 3033. A
       short frame tag also let a stopped link's old entries read as
       forecasts again after 64 frames.
     - medium
     - Entries carry the whole 16-bit frame number. Ending a binding clears
       the channel's entries before a new binding takes effect, disabling a
       port's forecasts clears its calendar, and every read column is
       cleared.
     - ``top_forecast_modes`` (ForecastRebind: deactivation and rebinding in
       one frame with entries up to the last open frame);
       ``top_forecast_wrap`` (a link forecasts up to the last open frame and
       then stays silent for more than 2^16 frames while its T-CONT stays
       bound, every later grant of that T-CONT below half its old forecast
       and every list against the model; in the long registry, outside CI,
       because all 2^16 frames take about 40 minutes)
   * - C5
     - NR slot numbers wrap every 10.24 s, after 20,480 slots. The slot after
       20,479 mapped to a frame 81,920 frames in the past, and for 10 s
       every share was late or refused.
     - medium
     - The slot number is a 16-bit count that the source extends, so ``(E +
       s x 2^SLOT_LOG2) mod 2^16`` is continuous across its wrap. Shares are
       compared as a signed 16-bit distance, late shares up to 4 frames old
       move to the first open frame, and older ones are refused.
     - ``top_forecast`` (ForecastClosedLoop: the slot-number wrap on every
       slot length, no share late or refused, every list against the
       model); ``top_forecast_wrap`` (slots of 1, 2, 4 and 8 frames on four
       ports across the frame-number and slot-number wraps, every record
       taken, no share late or refused, every forecast unit granted in its
       frame, every list against the model; in the long registry, outside
       CI)

Burst profile and 25G/50G review
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - H1
     - 256 ONUs on a 25G FEC profile (K = 228, P = 42, gap 32), four
       backlogged best-effort T-CONTs each. Charging every grant ``g +
       ceil(g x P / K)`` and one P per ONU overshot the exact parity of
       bursts shorter than a codeword by about 18%, so about 83% of the data
       quanta were granted against the 95% target.
     - high
     - Each ONU keeps its running data total ``d``, and a grant is charged
       its exact burst growth ``L(d + g) - L(d)``. The capacity stage stays
       one compare and subtract, with the charge prepared ahead of it.
     - ``top_fec_utilization`` (every T-CONT backlogged on the reduced
       25G/50G build of 2 ports of 64 T-CONTs and 16 ONUs, every ONU at 50G
       with FEC on one port and 25G with FEC on the other, then 12.5G with
       FEC and the rates and FEC mixed: every list against the model and at
       least 95% of the quanta outside gaps, parity and quiet windows from the
       fifth list on); ``surplus_alloc_*`` (``test_fec_directed``: charges,
       a large shortfall through FIT and record refusals against the
       specification's charges); ``engine`` (``test_fec_charges``)
   * - H2
     - Profiles 0 (50G, FEC) and 1 (12.5G FEC fallback), all 256 ONUs on
       profile 0 with assured 100. Charging every ONU the slowest profile's
       PLOAMu and parity read 63,232 quanta for a set whose exact worst
       frame is 39,936, so assured was scaled to 51.
     - high
     - The check charges each guaranteed ONU the gap, PLOAMu and parity of
       its own shadow profile, from per-ONU guaranteed sums, in a walk of the
       ports' ONUs of fixed length.
     - ``top_profiles`` (ProfilesCheckOverhead: ONUs on several profiles with
       FEC on and off, a set that fits unscaled, one scaled and one refused,
       each outcome against the model and the test's own overhead sum);
       ``sla_ctrl_smoke*`` (every ONU of a port charged, sums just past a
       codeword boundary, capacities at and one below the overhead)
   * - H3
     - 200 guaranteed ONUs with assured 180 passed the check at 43,000
       quanta. Setting FEC on profile 0 afterwards made their bursts 50,800
       quanta, and about nine bursts a frame were trimmed or deferred with
       nothing scaled or flagged.
     - high
     - The profile set and each ONU's profile index are shadow figures that
       take effect only with the port's commit, with the set the check saw.
     - ``top_profiles`` (ProfilesCommitWindow: profile writes in cycle 0 of
       the check, after cycle 1, between the check and the boundary and
       without a commit; the active profiles change only at the boundary and
       the check sees the set of cycle 1); ``regs_smoke``
       (``test_profile_registers``)
   * - H4
     - DBA cycle of 8 frames, a fixed 500-quanta T-CONT moved from 50G to
       12.5G. The ONU write and the commit applied at different frames, and
       demand, integral, carry and backlog stayed in 50G quanta.
     - medium
     - The ONU's profile index commits with its T-CONTs' SLA. The state
       records its rate shift, and the first estimate pass at a new shift
       rescales by ``2^(new - old)`` (the plan's ``2^(old - new)`` scaled the
       wrong way) and the PI update holds at the first two DBA-cycle
       openings, because the loop delay of two DBA cycles still brings
       observations of lists computed at the old rate (the plan held once).
     - ``top_rate_move`` (RateMoveInService: an ONU with fixed, assured,
       estimated and status-reporting T-CONTs moved from 50G with FEC to
       12.5G with FEC and to 25G, every list and the moved T-CONTs' states,
       rescaled figures and holds against the model across each boundary);
       ``rescale_xgs`` and ``rescale_hs`` (every field, both directions,
       saturation); ``top_loop_hs`` (HsRateMoveSettle: an estimated T-CONT
       whose ONU sends 6,000 words per frame moved from 50G with FEC to 12.5G
       with FEC, within 5% of the rate sent at 12.5G from the first list at
       the new rate, 0 DBA cycles against the target of 16, measured with
       ``make coverage``)
   * - H5
     - A 12.5G FEC ONU with a PLOAM request and one grant of 456 quanta was
       charged gap + 624 while its exact burst is gap + 636, so bursts at
       the end of a full frame were trimmed while PLOAMs ran.
     - medium
     - The PLOAMu at the ONU's rate is charged with its gap, and ``d``
       starts at the PLOAMu size, so parity counts it.
     - ``top_rate_move`` (PloamFecFullFrames: every ONU on an FEC profile with
       its PLOAM request set in full frames, no burst that carries a guarantee
       trimmed, every assured and fixed grant in every list against the
       model)

Timing review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - The XGS-PON build at 2,353 ps, timed on its synthesized netlist. The
       frame sequencer subtracted a request's start time from a free-running
       count in the clock cycle that loads ``o_latency``, and the burst
       packer decoded its address copies, read its 256-entry work table,
       added the grant to the cursor and compared it with the room in the
       clock cycle that loads the placement's write. Both missed by 53.9 ps
       (total -208.4 ps), and the GPON estimate missed by 9 ps on the
       estimate pipeline's surplus need. Each repair then moved the worst
       path to another unit (the SLA check's charge -33.9 ps, a port's miss
       counter from the frame sync -9.3 ps), because synthesis spends on
       area the time its estimate leaves.
     - medium
     - The sequencer counts each port's queued and started ages, so the
       latency is loaded from a counter with the same value in the same
       clock cycle. The packer decodes its read address into a one-hot
       select, reads the PLOAMu owed and decides the write forward a clock
       cycle ahead, and forms both burst ends and every slot sum before the
       compares pick one. The estimate pipeline forms the unserved units
       less ``lo`` a stage ahead. The SLA check compares the gap pairs as it
       reads them and multiplies by the two halves of the ONU count. A
       port's miss counter forms its sums ahead of the events.
     - ``make synth BUILD=xgs`` (+31.6 ps netlist, in the PI lane; +86.0 ps
       elsewhere) and ``make synth BUILD=gpon`` (+88.1 ps netlist, estimate
       +123 ps), both on the revision of the repair, before the forecast
       unit joined (with it, +73.4 ps and +10.4 ps, README); ``burst_packer_*``, ``engine``, ``sla_ctrl_smoke*``,
       ``regs_smoke``, ``top_smoke``, ``top_main``, ``top_split``,
       ``top_trim``, ``top_quiet``, ``top_replace``, ``top_commit``,
       ``top_stats_xgs`` and ``top_deadline_p2`` unchanged; the packer and
       frame sequencer proofs of ``make formal``
   * - T2
     - The three full builds of release 1.2 at 2,353 ps, timed on their
       synthesized netlists. The GPON netlist missed by 113.3 ps (the
       surplus allocator's decision, through the engine, into the packer's
       PLOAMu read) and the 25G/50G netlist by 202.0 ps (the ONU totals'
       charge calculator into their 32-bit charge sum), with 4,459 and 9,130
       endpoints within 150 ps of the clock. Two rounds of repairs of the
       worst path had each moved it to another unit.
     - medium
     - Every path within 150 ps of the clock was restructured instead. The
       charge sum starts at the calculator's result register, the codeword
       counts have a stage of their own, the decision writes the ONU totals a
       clock cycle later from registers, and the allocator hands the packer
       and the state store registered values. The packer fetches a placed
       ONU's entry a clock cycle ahead and gives its layout's codeword count
       and burst length a stage each. The commit check takes its reciprocal
       product over two clock cycles within the same check length, and the
       PI lane, the guaranteed allocator, burst accounting, the forecast
       intake and the register file split their carry chains or register
       their inputs. The capacity step, the layout and the placement pass
       grew by five clock cycles a computation in all.
     - ``make synth`` of all four builds: no negative netlist slack, and 0
       (XGS-PON), 23 (GPON), 44 (25G/50G) and 14 (small) endpoints within
       150 ps, listed in the README's known issues; ``engine``,
       ``surplus_alloc_*``, ``burst_packer_*``, ``sla_ctrl_smoke*``, the
       ``top_fec_records*`` and ``top_fec_edges*`` rows and the rest of
       ``make ci``; ``make pnr``

Doze and cyclic sleep review
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - DBA cycle of 4 frames, doze written during frame 5. The bank closed
       at sync 7 holds frames 3 to 6, all granted while awake, with the
       ONU's last data in it. The low-power computation of list 8 read data
       above zero and woke the ONU before it was ever probed. A DBRu sent in
       frame 6 did the same, and every management answer carried in a later
       probe woke it again.
     - high
     - Only evidence from allocations granted in low power wakes an ONU. An
       observation entry counts only when every computation it covers was a
       low-power computation (``lp_edge`` set, ``awake_cycle`` clear), a
       report only when the T-CONT's last two computations were low-power
       ones, and data must exceed the port's wake threshold.
     - ``top_power_entry`` (doze and sleep written right after traffic and a
       report on DBA cycles of 1 and 4: no wake before the first probe, a
       probe with data at the threshold does not wake, lists against the
       model)
   * - D2
     - Dozing ONU with its default T-CONT probed and a best-effort T-CONT
       whose traffic arrives. Only the probe T-CONT was granted, so the
       other's traffic gave no observation or report, and a wake bound that
       claimed to cover every T-CONT was false.
     - medium
     - The probe bit may be set on several T-CONTs of an ONU, and each is
       probed. The specification's wake bound, ``2^kd + L + 2`` frames,
       covers traffic on a probe T-CONT. Other traffic wakes the ONU through
       its wake request and the software's mode write, which the block does
       not bound.
     - ``top_power_wake`` (90 wakes by the block within the bound, worst 127
       frames against 138; unprobed traffic waits for the software's mode
       write)
   * - D3
     - ONU moved from 12.4416 to 49.7664 Gb/s while asleep, demand 1,000 and
       carry 200 quanta. A factor of ``2^(old - new)`` gave 4,000 and 800
       instead of 250 and 50, and a single PI hold let the second opening
       read old-rate observations.
     - high for a plan; none in the block
     - The rescale already uses ``2^(new - old)`` and holds two openings.
       The low-power hold clears at the first opening whose observations come
       wholly from awake computations, and the update resumes only when both
       holds allow it.
     - ``top_power_rate`` (states read after every computation against the
       model, the PI held until the rule clears it)
   * - D4
     - XGS-PON port with about 1,000 assured T-CONTs and a surplus reserve of
       0. The guaranteed start pointer moved the served half every frame, and
       a sleeping ONU's probe T-CONT in the half served only in even frames,
       with odd probe frames, was refused a record in every probe frame.
     - medium
     - A probe takes its record from the whole 512, so it draws on the
       surplus reserve once the guaranteed budget is spent. The
       specification gives the reserve that covers a frame's probes, and
       asks for ``2^ks`` at or below half of ``Iaware`` so that a lost probe
       leaves another in the same aware period.
     - ``top_power_cyclic_full`` (224 sleeping ONUs on both halves of the
       pointer's turn, the guaranteed budget spent by 512 assured T-CONTs:
       1,996 of 1,996 due probes granted, every aware period with a probe);
       ``top_power_cyclic``; the low-power proof of ``make formal``
   * - D5
     - Sleeping ONU with a bound forecast channel whose source sends
       zero-byte records while the cell is idle. Every slot counted as a
       forecast frame, woke the ONU and granted all its T-CONTs while its
       receiver was off.
     - medium
     - Only forecast units above the wake threshold wake an ONU, and only
       while it dozes. A sleeping ONU's forecast frame is not granted and
       its need waits in the forecast backlog.
     - ``top_power_forecast`` (zero-byte and non-zero forecasts to a dozing
       and a sleeping ONU: lists, backlogs and wake flags against the model)

Estimator review
----------------

The PI update was redesigned for SDUs that arrive whole, and the new plan
was reviewed the same way. The figures come from the reviewer's own
closed-loop model of the plan at the recommended settings.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E1
     - Maximum 10,000, settled at 2,000 units with ``caution`` 0, load
       steps to 3,000. The first maximum grant drained the backlog, so the
       epoch ended two readings past the threshold and the plan took the
       weighted PI instead of a snap, raised ``caution`` and crept up over
       epochs of doubling length: 42 DBA cycles.
     - high
     - A probe also snaps when its epoch's rate needs a grant more than a
       quarter above the estimate, whatever its length, and only a probe
       that found neither raises ``caution``.
     - the model's hand-worked cases "short probe that found a rise snaps"
       and "short probe below a quarter's rise takes the PI"; the level sweep
       of ``make model-check`` (worst step 29 DBA cycles)
   * - E2
     - ``caution`` never falls, and a step from 20% to 80% of a 10,000 unit
       maximum settles in 14, 22, 53 and 46 DBA cycles at ``caution`` 0 to
       3, because the grant stays at the old rate for ``K + 1`` cycles and
       the backlog then drains at the maximum less the rate.
     - high
     - None in the update. Letting ``caution`` fall at each rise took the
       idle words of the whole-SDU on-off case from about 10% to 18%,
       because every switch on then costs a false probe again. The trade is
       stated in the specification and the slower step of a cautious T-CONT
       stands in the known issues.
     - ``pi_loop.sdu_*`` cases of ``make model-check`` (steps at 2,000 words
       and 4,000 bytes listed as known failures)
   * - E3
     - DBA cycle of ``L`` of 2 to 8 frames. The opening at frame ``m``
       reads lists ``m - L - 1`` to ``m - 2``, so the first reading at the
       probe's grant is ``K + 1`` and the step's own reading carries idle
       from before the step. At ``L = 8`` a step from 2,000 to 5,000 took
       31 DBA cycles and one to 8,000 took 32.
     - medium
     - None. The loop model, the settling rows and the README's figures use a
       loop delay of two whole DBA cycles, which this frame-level timing
       does not follow; the difference stands in the known issues.
     - not yet covered
   * - E4
     - Settled at 8,000, load falls to 6,500 or 7,000. Only a fall below
       three quarters of the estimate snaps, so these took 43 and 35 DBA
       cycles by the plain update.
     - medium
     - None. A band of one sixteenth made single readings of frames that
       received only small SDUs snap too low, and the whole-SDU steps and
       idle cases got worse. Falls of less than a quarter follow the plain
       update; this stands in the known issues.
     - not yet covered
   * - E5
     - ``epoch_count`` saturates at 31, so an epoch longer than that keeps a
       moving mean weighted to its last readings. A queue of 200,000 units
       stepped from 2,000 to 8,000 at ``caution`` 3 snapped 8.6% high and
       took 98 DBA cycles.
     - medium
     - None. The specification states that the mean of a longer epoch
       weighs its last 31 readings.
     - not yet covered
   * - E6
     - A T-CONT probing at its maximum when a forecast, low-power or rescale
       hold begins keeps its demand at the maximum for the whole hold, mostly
       as idle words.
     - medium
     - None. Granting the estimate instead was tried and sent backlogged
       T-CONTs whose queue never ran empty back to their last settled grant,
       often ``lo``, and a frame without a grant (records run out) then held
       them there, so their grants alternated between the maximum and 0. A
       probe keeps the maximum through a freeze or a hold, as the
       specification says.
     - the model's cases "freeze during a probe keeps the maximum" and "hold
       during a probe keeps the maximum"; ``top_fec_records``,
       ``top_surplus``
   * - E7
     - A non-reporting T-CONT with ``lo = 0`` on a port that does not poll
       starts with demand 0 and is never granted.
     - low
     - None: the same held before this redesign. Such a T-CONT needs its
       port's poll grants, as the specification says.
     - the estimate pass's poll rule in every top-level row with polling

The rules for pads and for a T-CONT at the estimate's floor were later
changed, and a reviewer with a closed-loop model of the changed plan worked
the rows below through it. Rows E8 and E9 are the faults that the change
mends. The first version of the jump test had no floor, and row E10 is the
case that added it. Row E12 was later mended by the probe grant of a
cautious T-CONT and the rules for low runs, and rows E16 and E17 come from
that change.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E8
     - XGS-PON, maximum 2,000 words, 64-byte SDUs (18 words with the
       header) stepping from 400 to 1,600 words a frame. The backlogged ONU
       pads a rest of 2 words at a grant of 416 in every frame. A pad
       outside an epoch read as an empty queue, so no epoch opened while the
       queue grew to 4,751 words, and the step took 25 DBA cycles.
     - high
     - A reading is fully used when ``I <= H``, whether or not an epoch is
       open.
     - ``top_loop_alone`` (``AloneSmallSteps``), the model's cases "pad
       outside an epoch opens one" and "pad after a low run opens an epoch",
       ``pi_loop.sdu_small_*``
   * - E9
     - 1,024 best-effort T-CONTs with ``lo = 0`` on 256 ONUs, polls of 50
       words every 4 frames, queues always full. A single fully used reading
       did not raise the demand, so each T-CONT probed only at its second
       poll, and the port granted 78.2% to 88.6% of its capacity in lists 5
       to 8.
     - medium
     - A fully used reading probes at once when ``E <= lo + A`` and ``D > E
       + (E >> 2) + A``.
     - ``top_besteffort``, the model's jump cases, the lane's jump items
   * - E10
     - GPON, maximum 10,000 bytes, 1,500-byte SDUs at 2,000 bytes a frame.
       Two frames of one SDU each snap the low run to 1,558, and the grant
       of 2,103 decided before the snap is then fully used. A jump test
       without the floor took ``D = 2103 > 1558 + 389 + 6`` as a jump, and
       the T-CONT locked into a six-frame cycle of probes with about 55% of
       its grants idle.
     - high
     - The jump test is made only at the floor, ``E <= lo + A``, which only
       a low snap to a rate near 0 or the assured figure reaches.
     - the model's cases "jump at the floor's top" and "no jump above the
       floor", ``top_idle_sdu``
   * - E11
     - XGS-PON, maximum 2,000 words, 1,500-byte SDUs at 400 words a frame
       for 300 DBA cycles. A one-SDU backlog against a grant of 413 gives
       runs of 10 to 17 fully used readings, so ``caution`` reaches 3, and
       the step to 1,600 waits 16 readings, overflows the queue and settles
       after 39 DBA cycles. After a warm-up of 300 DBA cycles the 1,500-byte
       and mix sources missed the step up at every maximum of the review
       (23 to 50 DBA cycles).
     - high
     - None. The step needs its probe within about two readings, and a
       settled state whose runs reach two at every grant inside the band
       cannot also stay inside the band. ``make model-check`` prints these
       runs for each source, and the misses stand in the known issues.
     - ``pi_loop.sdu_*`` (known failures), the runs table of ``make
       model-check``
   * - E12
     - GPON, maximum 4,000 bytes, ``lo = 200``, 1,500-byte SDUs at 200 bytes
       a frame. Each SDU gives two fully used readings at ``lo`` and a probe
       whose short epoch snaps on its rise with ``fresh`` set, so
       ``caution`` never rises, and two empty readings then snap back to
       ``lo``. The T-CONT is granted its maximum twice every 7 frames and
       84% of its grants are idle; the same happens for the mix at 5% and
       10% of small maxima.
     - high
     - A low snap that follows a probe's snap raises ``caution``, a run of
       readings that carried no data snaps only after ``K`` of them, a
       T-CONT that has learned caution probes with 8, 4 or 2 times its rate,
       doubling while the ONU fills the probe grant, and the epoch after a
       snap takes one caution step off ``K`` instead of two. The case now
       grants no maximum after its start and leaves 4.70% of its grants
       idle in DBA cycles 64 to 159 on the RTL. The mix at the same rates
       still leaves 11.23% (GPON) and 19.64% (XGS-PON), listed in the known
       issues.
     - ``top_loop_sparse``, ``top_loop_sparse_gpon``, ``pi_loop.sparse_*``
       of ``make model-check``, and the model's hand-worked cases of the
       probe grant, the low runs and the low snap after a snapped probe
   * - E13
     - XGS-PON, maximum 2,000 words, 64-byte SDUs at ``caution`` 2, step to
       1,600. The snap after the long probe lands low because of the drops,
       and the probe that follows finds a backlog within ``K + 2`` readings
       whose rise is below a quarter, so it takes the weighted PI and raises
       ``caution`` to 3: 53 DBA cycles.
     - medium
     - None. A full step after every probe helped one case and hurt
       another in the reviewer's model.
     - not yet covered
   * - E14
     - At 20% of a small maximum the setpoint takes 3.9% of the 5% band, so
       an epoch's PI on a lumpy mean can put the grant above the band: 846
       to 849 bytes for 1,500-byte SDUs at 800 bytes a frame (GPON, 4,000),
       421 to 423 words at 400 (XGS-PON, 2,000).
     - low
     - None. This is the settled grant's allowance of the known issues.
     - ``pi_loop.sweep_*`` (known failures)
   * - E15
     - On-off sources with ``lo = 0`` and no polls, on and off periods of 20
       or 50 frames: idle 17% to 55% of the granted units at an on-rate of
       20%, and 16% to 26% of the arrivals dropped at 80%, because ``K =
       16`` delays the probe at every switch on. Any estimator with the
       two-cycle loop delay grants for about three frames after a switch
       off, which is about 13% for 20-frame periods at 80%.
     - medium
     - None. The rows measure on and off periods of 40 frames and more.
     - ``top_idle``, ``top_idle_sdu``, ``top_idle_periodic``
   * - E16
     - On-off sources of 5% to 12% of a 2,000-word or 4,000-byte maximum,
       1,500-byte SDUs or the mix, assured 5%, on for 40 to 68 frames and
       off for 40 to 61. Each on period starts at ``lo``, below the rate,
       and the probes that its SDUs start before ``caution`` is learned
       again leave 43% to 70% of the grants of on periods that have lasted
       16 DBA cycles idle.
     - high
     - Partly, by the fixes of E12: 23.12% to 29.97% on the bit-exact loop
       model. The rest stands in the known issues.
     - ``pi_loop.low_onoff_*`` of ``make model-check`` (known failures)
   * - E17
     - A T-CONT at ``caution`` 3 whose rate rises probes with twice its
       rate and doubles from there, so a step from 20% to 80% of a
       10,000-unit maximum settles in 57 DBA cycles, against 46 with probes
       of the maximum (37 and 53 at ``caution`` 2, where the shorter
       threshold after the snap helps more than the smaller probe costs).
     - low
     - None. Caution of 2 or 3 follows runs of 8 or more fully used
       readings, which steps of the requirements cannot follow within 16
       DBA cycles whatever the probe grant.
     - the caution line of ``make model-check``, for information
