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
       the passes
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
       intervals 1 to 8, oversubscription scaling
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
     - full population of both variants with all syncs aligned at 75% of
       the frame, granted share of the capacity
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

Planned
-------

These cases wait for units that are not built yet:

* Surplus fairness over 256 DBA cycles at full population with mixed weights,
  and with non-assured and best-effort T-CONTs on alternate indices. The
  weighted case of ``top_besteffort`` runs 16 lists, because a longer run
  at full population does not fit the time of a CI row.
* PI step from 20% to 80% of the maximum, and a step down after 100 cycles
  at the maximum clamp, on the RTL in closed loop.
* Idle words at or below 10% of granted words with on-off sources, stating
  the T-CONT mix.
* DBRu reports at one every three clock cycles during the port's estimate
  pass with none lost, and a reported occupancy over an eight-frame DBA
  cycle granted once.
