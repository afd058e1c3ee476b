Casiquiare-DBA interface specification
======================================

Casiquiare-DBA computes one upstream allocation list per PON port for every
125 us frame. You program SLA tables and per-port parameters through an
AXI4-Lite slave, the deframer feeds it one descriptor per received XGEM header,
and the block streams each port's list to the framer. Everything runs on one
clock (``i_clk``, about 425 MHz, 53,125 clock cycles per frame) with one
synchronous active-low reset (``i_rst_n``).

This document specifies everything that can be seen at the ports and
registers. A test that agrees with it passes, whatever the RTL does inside.
Where this document and the RTL disagree, the RTL is wrong.

Parameters
----------

One parameter picks the variant. The population parameters default to the
variant's full size and can be lowered for reduced builds.

.. list-table::
   :header-rows: 1

   * - Parameter
     - XGS-PON
     - GPON
     - 25G/50G
     - Small build
     - Meaning
   * - ``VARIANT``
     - 0
     - 1
     - 2
     - 0
     - variant select
   * - ``NUM_PORTS``
     - 8
     - 16
     - 8
     - 2
     - PON ports, even, at most 16
   * - ``TCONTS_PER_PORT``
     - 1,024
     - 512
     - 1,024
     - 128
     - T-CONTs per port, a power of two from 16 to 1,024
   * - ``ONUS_PER_PORT``
     - 256
     - 128
     - 256
     - 32
     - ONUs per port, a power of two from 4 to 256, at most ``TCONTS_PER_PORT``
   * - ``FORECAST_CHANNELS``
     - 64
     - 32
     - 64
     - 8
     - forecast channels per port, a power of two from 2 to 64
   * - ``ID_W`` (derived)
     - 14
     - 12
     - 14
     - 14
     - alloc-ID width
   * - frame units (derived)
     - 38,880 words
     - 19,440 bytes
     - 48,600 quanta
     - 38,880 words
     - upstream units per frame, ``FRAME``
   * - largest grant per record (derived)
     - 16,383
     - 19,440
     - 16,383
     - 16,383
     - ``MAX_GRANT``
   * - PLOAMu size (derived)
     - 12 words
     - 13 bytes
     - 12 quanta, the largest ``PLOAMU_o``
     - 12 words
     - ``PLOAMU``
   * - split size (derived)
     - 16,371
     - 19,427
     - 16,371
     - 16,371
     - ``SPLIT = MAX_GRANT - PLOAMU``

Each port has 512 records per frame. A T-CONT is named by its port and its
local index ``0 .. TCONTS_PER_PORT-1``. Engine 0 serves ports ``0 ..
NUM_PORTS/2-1`` and engine 1 the others.

Ports
-----

Per-port signals are packed arrays ``[NUM_PORTS-1:0][W-1:0]`` with port 0 in
the low bits.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_clk``
     - in
     - 1
     - clock
   * - ``i_rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``i_axi_aw*``, ``i_axi_w*``, ``o_axi_b*``, ``i_axi_ar*``, ``o_axi_r*``
     - 
     - 
     - AXI4-Lite slave, 12-bit address, 32-bit data (``awaddr awvalid
       awready wdata wstrb wvalid wready bresp bvalid bready araddr arvalid
       arready rdata rresp rvalid rready``, each prefixed ``i_axi_`` or
       ``o_axi_`` by direction)
   * - ``o_irq``
     - out
     - 1
     - interrupt, level, ``|(IRQ_STATUS & IRQ_ENABLE)``
   * - ``i_frame_sync``
     - in
     - P
     - one-cycle pulse per port at its frame start
   * - ``i_desc_valid``
     - in
     - P
     - descriptor present, no ready
   * - ``i_desc_alloc_id``
     - in
     - P x ``ID_W``
     - alloc-ID of the allocation the header belongs to
   * - ``i_desc_length``
     - in
     - P x 16
     - XGEM frame length in units, header included
   * - ``i_desc_idle``
     - in
     - P
     - idle XGEM frame
   * - ``i_desc_header_error``
     - in
     - P
     - header failed its check
   * - ``i_desc_burst_start``
     - in
     - P
     - first descriptor of a burst
   * - ``i_desc_profile``
     - in
     - P x 2
     - burst profile index, taken with ``burst_start``
   * - ``i_desc_burst_end``
     - in
     - P
     - last descriptor of a burst
   * - ``i_desc_lost``
     - in
     - P
     - lost descriptor for an allocation that a loss cut off
   * - ``i_dbru_valid``
     - in
     - P
     - DBRu report present, no ready
   * - ``i_dbru_alloc_id``
     - in
     - P x ``ID_W``
     - alloc-ID of the report
   * - ``i_dbru_occupancy``
     - in
     - P x 24
     - reported buffer occupancy in the variant's reported unit
   * - ``i_dbru_crc_error``
     - in
     - P
     - report failed its CRC
   * - ``o_list_valid``
     - out
     - P
     - list beat present
   * - ``o_list_data``
     - out
     - P x 64
     - header beat or record beat
   * - ``o_list_last``
     - out
     - P
     - last beat of the list
   * - ``i_list_ready``
     - in
     - P
     - framer takes the beat
   * - ``i_fc_valid``, ``o_fc_ready``, ``i_fc_port``, ``i_fc_channel``, ``i_fc_slot``, ``i_fc_bytes``
     - 
     - 
     - forecast record stream (see Forecasts)

Descriptor stream
~~~~~~~~~~~~~~~~~

The deframer sends at most one descriptor every three clock cycles per port.
The stream cannot be stalled. A descriptor describes one XGEM frame of
``i_desc_length`` units inside the allocation of ``i_desc_alloc_id``. Idle
frames count as idle units, other frames as data units, and both count toward
the allocation's received units ``G``.

An allocation is a run of descriptors of one alloc-ID inside one burst. It
opens on a descriptor whose alloc-ID differs from the open allocation's or that
has ``burst_start`` set. It closes when the next allocation opens, and on a
descriptor with ``burst_end`` or ``lost`` set, after that descriptor is
counted. A closed allocation of a mapped alloc-ID adds its data units, idle
units and invalid flag to its T-CONT's observation entry. An allocation's
data and idle units each saturate at 65,535. In the 25G/50G variant lengths
are 4-byte words and a closed allocation's sums are converted to quanta at its
burst's rate (see 25G/50G variant). ``i_desc_profile`` is read only on a
descriptor with ``burst_start`` set and is ignored in the other variants.

A descriptor with ``header_error`` set marks its allocation invalid and its
length is not counted. A descriptor with ``lost`` set marks its allocation
invalid, its length is not counted, and it closes the allocation. When a burst
is lost, the deframer, which holds the bandwidth map, must send one lost
descriptor for the allocation being received and one for every later
allocation of that burst, so that every allocation the loss cut off gives an
invalid update. An alloc-ID that is not in the map is counted once per
allocation in ``UNMAPPED`` and its units are dropped.

Descriptors pass through an 8-entry queue. A descriptor that arrives while
the queue is full is dropped, the allocation that the next accepted
descriptor belongs to (after that descriptor's open rule) is marked invalid, the port's bit in ``OVERFLOW_STICKY``
is set and ``FIFO_OVERFLOWS`` counts the drop. At the stated rate the queue
never fills. Descriptors are ignored until the init sweep ends.

DBRu report stream
~~~~~~~~~~~~~~~~~~

The deframer sends at most one report every three clock cycles per port,
alongside descriptors at their own rate. The stream cannot be stalled, and no
report or descriptor is lost when both run at their peak rates. A report names
a T-CONT by its alloc-ID and gives the T-CONT's buffer occupancy. Reports are
ignored until the init sweep ends.

A report with ``i_dbru_crc_error`` set is dropped and counted in
``CRC_ERRORS``. Any other report looks its alloc-ID up in the port's map. A
report whose alloc-ID is not in the map is dropped and counted in
``UNMAPPED``. A report of a mapped alloc-ID is accepted: it writes its
occupancy into its T-CONT's report entry and adds one, modulo 16, to the
entry's 4-bit sequence number. An accepted report that arrives in clock cycle
``c`` is in its entry by clock cycle ``c + 8``, so an estimate pass that reads
the entry later sees it. The init sweep clears every report entry to
sequence 0 and occupancy 0.

The occupancy is converted to grant units when the report is accepted.

.. list-table::
   :header-rows: 1

   * - Variant
     - Reported unit
     - Stored occupancy
   * - XGS-PON
     - 4-byte word
     - the reported figure, unchanged
   * - GPON
     - 48-byte block
     - ``min(occupancy x 48, 2^24 - 1)`` bytes
   * - 25G/50G
     - 4-byte word
     - the reported figure, unchanged, converted to quanta when the estimate
       pass reads it

The estimate pass uses the entry of a status-reporting T-CONT whose report is
fresh (see Estimate pass), and the placement pass lowers what remains of the
report by every grant, so a multi-frame DBA cycle grants one report once.

List stream
~~~~~~~~~~~

Each port streams one list per frame, starting at its frame sync: a header
beat, then the records in start-time order, with ``o_list_last`` on the final
beat. A beat moves when ``o_list_valid`` and ``i_list_ready`` are both high;
``o_list_data`` and ``o_list_last`` hold while valid is high and ready is low.
The framer may hold ready low for any time.

.. list-table:: Header beat
   :header-rows: 1

   * - Bits
     - Field
   * - 15:0
     - frame number of the list
   * - 25:16
     - record count, 0 to 512
   * - 26
     - missed: the list was not ready at its sync and is empty
   * - 63:27
     - zero

.. list-table:: Record beat
   :header-rows: 1

   * - Bits
     - Field
   * - 13:0
     - alloc-ID
   * - 29:14
     - start time in units from the frame start
   * - 45:30
     - grant size in units
   * - 46
     - DBRu flag
   * - 47
     - PLOAM flag
   * - 49:48
     - burst-profile index
   * - 63:50
     - zero

A list with no records is a header beat with ``o_list_last`` set.

Frame timeline
--------------

Each port has a 16-bit frame counter, reset to zero. A sync of port ``p``
whose counter holds ``n`` is sync ``n``. In its clock cycle:

1. The list buffer of ``p`` starts streaming list ``n`` if the computation of
   list ``n`` has finished. Otherwise it streams an empty list with
   ``missed`` set, and counts a miss if list ``n`` was requested. If list
   ``n-1`` is still streaming, list ``n`` is skipped entirely and
   ``OVERRUNS`` counts it.
2. If the port is enabled, a request for list ``n+1`` is queued with the
   port's engine. The request is a snapshot taken in this clock cycle: frame
   number ``n+1``, whether frame ``n+1`` opens a DBA cycle, whether an armed
   SLA commit applies, every per-port parameter, the quiet window of frame
   ``n+1``, the spill of the window of frame ``n``, and ``late``. Nothing
   that happens later changes it. ``late`` is set when the port's last
   computation that ran had not finished at the sync that should have
   streamed its list, so that list was discarded, and no computation since
   has run with ``late`` set.
3. The observation store of ``p`` counts one more frame in its open bank and,
   if frame ``n+1`` opens a DBA cycle and the closed bank has been read, swaps
   banks.
4. The counter becomes ``n+1``.

A disabled port still counts frames and swaps banks, queues no request and
streams nothing. Syncs before the end of the init sweep are ignored
entirely.

The DBA cycle is ``L = 2^CYCLE_LOG2`` frames (1, 2, 4 or 8). Frame ``m``
opens a DBA cycle when ``m mod L = 0``, using the ``L`` of the snapshot.

Each engine serves its requests in sync order, one port at a time. A request
whose port already has one waiting replaces the waiting one in its queue
position, counts a miss, and takes the replaced request's DBA-cycle,
commit and ``late`` flags ORed into its own. A computation that is not finished at its
port's next sync runs to the end, so the T-CONT state stays consistent, but
its list is discarded.

The latency of a computation is the number of clock cycles from the sync that
queued it to the clock cycle its list is complete. ``LATENCY_LAST`` and
``LATENCY_MAX`` hold it per port.

Observation banks
~~~~~~~~~~~~~~~~~

Each port has two observation banks with one entry per T-CONT: data units,
idle units (20 bits each, saturating) and a sticky invalid flag. Closed
allocations add into the open bank. Each bank carries an unread bit, set at a
swap and cleared at the end of the estimate pass that reads it, and a frame
count (5 bits, saturating at 31). Every sync adds one to the open bank's frame
count. An estimate pass that ends reading the closed bank in the clock cycle
of a sync counts as having read it, so that sync may swap. A swap makes the open bank the closed one with its count, and the new
open bank starts at count 0. A sync that would swap while the closed bank is
unread does not swap.

An allocation counts in the bank that is open in the clock cycle its update
is taken, so allocations that close after the sync count toward the new DBA
cycle. The estimate pass of a request that opens a DBA cycle reads and clears
every entry of the closed bank.

Computation
-----------

A computation builds one list from its request. It has an estimate pass, up
to four surplus rounds, a burst layout and a placement pass. The estimate and
placement passes visit all local indices of the port in the order ``start,
start+1, ... `` modulo ``TCONTS_PER_PORT``, where ``start`` is the port's
guaranteed start pointer (reset to 0). The surplus rounds visit in the same
way from their tier's own pointer. The burst layout visits ONUs in the order ``onu_start,
onu_start+1, ...`` modulo ``ONUS_PER_PORT``; ``onu_start`` is reset to 0 and
advances by one at the end of every computation of the port.

All arithmetic below is on unsigned integers unless marked signed. ``>>`` on
a signed value is an arithmetic shift (floor). ``clamp(x, lo, hi)`` is
``min(max(x, lo), hi)``.

Reciprocal table
~~~~~~~~~~~~~~~~

``RECIP[n] = floor(65536 / n)`` for ``n`` from 1 to 31, and ``RECIP[0] = 0``.
It is 17 bits wide (``RECIP[1] = 65536``).

Per-T-CONT figures
~~~~~~~~~~~~~~~~~~

From the active SLA entry and the request:

* fixed rate ``F = (fixed_size x RECIP[fixed_interval + 1]) >> 16``
* scaled assured ``As = (assured x assured_scale) >> 16``, with the
  request's assured scale (65,536 when no scaling is in force)
* ``lo = min(F + As, 65535)``
* ``hi = max(maximum, lo)``

Estimate pass
~~~~~~~~~~~~~

For each T-CONT in visiting order:

1. If its active SLA entry is not active, its state valid bit is cleared and
   nothing else happens. It is not hungry in either surplus tier.
2. If it is active and its state is not valid, the state is initialized:
   ``integral = lo << 8``, ``demand = lo``, every other field zero, valid
   set.
3. If the request opens a DBA cycle, the PI update below runs and the units
   granted in the running DBA cycle are cleared. The update takes the freeze
   case when the PI hold of Forecasts or the low-power hold of Estimator
   (ONU doze and cyclic sleep) applies.
4. Reported demand: see below. It can replace the demand and integral of
   steps 2 and 3.
5. Fixed grant: if ``fixed_size = 0`` the countdown is set to 0 and the
   fixed grant is 0. Otherwise, if the countdown is 0, the fixed grant is
   ``fixed_size`` and the countdown is reloaded with ``fixed_interval``
   (the interval minus one); if not, the fixed grant is 0 and the countdown
   drops by one.
6. Poll: polling is on when the port's poll size ``Ps`` and poll interval
   ``Pi`` are both above 0. If polling is on and ``demand < Ps``, a poll is
   due when ``poll_countdown = 0``, which then becomes ``Pi - 1``; otherwise
   ``poll_countdown`` drops by one and no poll is due. If polling is off or
   ``demand >= Ps``, ``poll_countdown = 0`` and no poll is due.
7. Carry age: if ``carry = 0``, ``carry_age = 0``. Otherwise ``carry_age``
   goes up by one. If that makes it 8, the carry has held units at the end of
   each of the port's last 8 computations, a whole averaging window, so its
   units are dropped guaranteed units (see Guarantee drops), ``carry = 0``
   and ``carry_age = 0``.
8. Guaranteed total ``T = fixed grant + min(As, demand) + carry``, and
   ``T = max(T, Ps)`` when a poll is due. The grant is ``g = min(T, FRAME -
   GMAX - PLOAMU)``, where ``GMAX`` is the largest of the port's four profile
   gaps (the cap is 0 if the gap exceeds ``FRAME - PLOAMU``) and ``PLOAMU``
   is the variant's, whatever the ONU's rate.
9. If ``g > 0`` it needs ``r = ceil(g / SPLIT)`` records (1 to 3). If at
   least ``r`` of the guaranteed record budget are left, it takes them, its
   ONU is marked as holding records, ``carry = min(T - g, FRAME)``, and
   ``last_grant = g``. If not, it takes none, ``carry = min(T, FRAME)``,
   ``last_grant = 0``, and it is refused. If ``g = 0`` it takes no record, is
   not refused, ``carry = min(T, FRAME)`` and ``last_grant = 0``. The budget
   is ``512 - SURPLUS_RESERVE - taken``, or 0 where that is negative, with
   ``taken`` the records that the pass has taken so far, probes included (see
   Probes). The units that the ``min`` with ``FRAME`` removes from the carry
   are dropped guaranteed units (see Guarantee drops).
10. Surplus need: ``need = min(max(demand - lo, 0) + unserved, 65535)``,
    split into the non-assured residual ``Lna = min(nonassured, need)`` and
    the best-effort residual ``Lbe = need - Lna``. The T-CONT is hungry in a
    tier when that residual and its weight are both above 0. A T-CONT that is
    not hungry in a tier has that tier's deficit cleared. The hungry weights
    ``Wna`` and ``Wbe`` are the sums of the weights of the T-CONTs hungry in
    each tier.
11. The closed observation entry is cleared when the request opens a DBA
    cycle.

In a forecast frame steps 6, 8 and 10 change as Forecast need gives. For a
T-CONT served in low power steps 5 to 10 change as Low-power service gives.

At the end of the pass the guaranteed start pointer moves to the first
refused T-CONT in visiting order and stays where it was if none was refused.

Each T-CONT leaves the pass with its grant ``Gt`` (``g`` if it took
records, else 0) and record count ``Rt`` (``r`` or 0). The port leaves it
with the capacity for surplus

``C = max(FRAME - Q - OH - sum(g), 0)``

where ``Q`` is the quiet length of Burst layout, ``OH`` is the sum of
``gap[profile] + (PLOAMU if the PLOAM request is set)`` over the ONUs marked
as holding records and ``sum(g)`` is over the
T-CONTs that took records, and with the free records ``Fr = 512 - (records
taken)``. Where a profile has FEC, the charges of Burst profiles and FEC
replace ``OH`` and ``sum(g)``, and the hungry weights carry each ONU's cost
factor. Without FEC they are the same figures.

PI update
~~~~~~~~~

The PI update estimates the demand of a T-CONT from what it did with the
grants of the last DBA cycle. A grant with idle units above one header shows
that the ONU's queue ran empty, so every unit that reached the queue since it
was last empty has been sent and the data units give the arrival rate
exactly. A fully used grant shows only that the ONU had at least that much.
The update therefore collects the fully used readings of a T-CONT in an
epoch, which ends at the first reading that shows the queue empty, and
integrates the idle error of the whole epoch at its end. While the readings
stay fully used it probes: after a number of fully used readings in a row it
grants the maximum, or a multiple of its rate that doubles while it is
filled, until the queue runs empty. The number and the multiple depend on
what earlier probes found, so a source whose SDUs arrive whole and fill a
grant near its rate now and then stops being probed.

The update keeps these state fields besides the demand and the integral, all
0 when the state is initialized:

.. list-table:: PI state fields
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``epoch_mean``
     - 16
     - mean data rate of the readings in the open epoch or low run
   * - ``epoch_count``
     - 5
     - readings in the open epoch or low run, 0 when none is open
   * - ``low``
     - 1
     - the readings counted are a low run, not an epoch
   * - ``probe``
     - 1
     - the T-CONT is being granted its maximum to empty its queue
   * - ``caution``
     - 2
     - the number of probes that found no more than a short backlog
   * - ``fresh``
     - 1
     - the last epoch ended a probe that found the rate changed

The closed observation entry gives ``Gsum = data + idle`` and ``Isum =
idle``, and the closed bank its frame count ``c``:

* ``G = min((Gsum x RECIP[c]) >> 16, 65535)``
* ``I = min((Isum x RECIP[c]) >> 16, 65535)``
* the data rate ``D = G - I``

The setpoint and gains are U4.12: ``Sidle`` is the idle setpoint, ``Kp`` and
``Ki`` the gains. ``H`` is the size of one XGEM header in grant units, 2 for
XGS-PON (4-byte words) and 5 for GPON (bytes), and the idle allowance is ``A
= H + 1``. The update uses these figures, with every field at its value
before the update:

* the grant estimate ``E = integral >> 8``
* the target grant of a data rate ``x``, ``T(x) = x + ((Sidle x x) >> 12) +
  A``
* the probe threshold ``K = 2 << caution`` (2, 4, 8 or 16), or ``2 <<
  max(caution - 1, 0)`` when ``fresh`` is set (2, 2, 4 or 8)
* the mean step ``mean(x)``: ``epoch_count`` becomes ``n = min(epoch_count
  + 1, 31)`` and ``epoch_mean`` becomes ``epoch_mean + (((x - epoch_mean) x
  RECIP[n]) >> 16)``, the difference and the product signed, so the first
  reading of an epoch sets ``epoch_mean = x``

A reading is fully used when ``I <= H``. ``I`` is the idle per frame, so the
pad of a grant split into several records counts once. An ONU with a
backlog fills its grant up to the end and splits the SDU that does not fit,
so its allocation ends with no idle or with a pad of at most ``H`` units
where the rest is too short for a header and data. A backlogged ONU whose
grant leaves such a rest pads it in every frame while its SDUs are of one
size, so a pad is counted as fully used whether or not an epoch is open. A
reading is low when it is not fully used and ``4 x D < 3 x E``.

The update takes the first case of the table that applies.

.. list-table:: PI update cases
   :header-rows: 1

   * - Case
     - Condition
     - Update
   * - freeze
     - the entry is invalid
     - held
   * - hold
     - ``G = 0``
     - held
   * - full
     - the reading is fully used
     - If ``low = 1``: ``epoch_count = 0`` and ``low = 0``. Then
       ``mean(D)``. If ``probe = 1``, the new ``epoch_count >= K``, or ``E
       <= lo + A`` and ``D > E + (E >> 2) + A``: held, then ``probe = 1``
       and the probe grant below. Otherwise held.
   * - epoch
     - ``epoch_count > 0`` and ``low = 0``
     - ``mean(D)``, giving ``n`` and the epoch's rate ``r = epoch_mean``. If
       ``probe = 1``, and ``n > K + 2`` or ``T(r) > E + (E >> 2)``: snapped
       to ``r`` and ``fresh = 1``.
       Otherwise PI with the rate ``r`` and the weight ``n``, ``caution =
       min(caution + 1, 3)`` if ``probe = 1``, and ``fresh = 0``. Then
       ``probe = 0``, ``epoch_count = 0`` and ``epoch_mean = 0``.
   * - low
     - the reading is low
     - If ``low = 0``: ``epoch_count = 0``, ``epoch_mean = 0`` and ``low =
       1``. Then ``mean(D)``. If the new ``epoch_count`` is at least 2 and
       the new ``epoch_mean`` is not 0, or at least ``K`` and the new
       ``epoch_mean`` is 0: snapped to ``epoch_mean``, ``low = 0``,
       ``epoch_count = 0`` and ``epoch_mean = 0``, and if ``fresh = 1``,
       ``caution = min(caution + 1, 3)`` and ``fresh = 0``. Otherwise PI
       with the rate ``D`` and the weight 1.
   * - plain
     - every other reading
     - ``low = 0``, ``epoch_count = 0``, ``epoch_mean = 0``, then PI with the
       rate ``D`` and the weight 1

Fields that a case does not name keep their value. The figures of the table
are:

* held: ``demand = clamp(demand, lo, hi)``, ``integral = clamp(integral, lo
  << 8, hi << 8)``
* the probe grant: if ``probe = 0`` before the update, ``demand = hi`` at
  ``caution = 0`` and ``demand = clamp(max(E, D) << (4 - caution), lo,
  hi)`` otherwise (8, 4 or 2 times the larger of the estimate and the data
  rate). If ``probe = 1`` before the update and ``G >= demand - (demand >>
  4)``, with the held demand, ``demand = min(hi, demand << 1)``. Otherwise
  the held demand.
* snapped to ``x``: ``demand = clamp(T(x), lo, hi)`` and ``integral = demand
  << 8``
* PI with the rate ``r`` and the weight ``n``:

  - the idle error ``e = ((Sidle x E) >> 12) + A - (E - r)``, signed 24
    bits, the error of a grant of ``E`` that carried the data rate ``r``
  - the weighted gains ``Kpn = min(n x Kp, 4096)`` and ``Kin = min(n x Ki,
    4096)``
  - ``P = (Kpn x e) >> 12``, signed
  - ``u = P + E``, signed, with no overflow (it lies between ``-2^20`` and
    ``2^21``)
  - ``demand = clamp(u, lo, hi)``
  - the update integrates when ``lo <= u <= hi``, or ``u > hi`` and ``e <
    0``, or ``u < lo`` and ``e > 0``. Then ``integral = clamp(integral +
    ((Kin x e) >> 4), lo << 8, hi << 8)`` (the sum signed). Otherwise
    ``integral = clamp(integral, lo << 8, hi << 8)``.

The integral is U16.8 in 24 bits and the demand is in units per frame. Both
always lie inside ``[lo, hi]`` (the integral scaled by 256).

The loop has a delay of two DBA cycles: the update at the start of DBA cycle
``t+1`` reads the observation of cycle ``t``, and its demand is the grant of
cycle ``t+2``. The error is therefore the idle setpoint times the grant less
the observed idle with both taken at the grant estimate, that is the idle
that a grant of ``E`` leaves for the data rate read, rather than at the
grants of the epoch, which were decided from older estimates. An epoch of
``n`` readings weighs like ``n`` readings of its mean rate, up to a whole
step.

A probe that lasts more than two readings past its threshold found a
backlog that the old rate cannot explain: the queue was still full when the
maximum granted at the threshold reached it. So did a probe whose epoch rate
needs a grant more than a quarter above the estimate. The epoch's mean is
then the arrival rate since the queue was last empty, and the update snaps
to it. Any other probe found only the backlog that whole SDUs leave now and
then, and raises ``caution``, so the next probe waits for twice as many fully
used readings. ``caution`` falls only when the state is initialized, so a
T-CONT that has learned it follows a rise only after ``K`` fully used
readings. The epoch after a snap probes with the threshold of one caution
step less, because a queue that overflowed while the rate rose makes the
snapped rate too low. It keeps most of the threshold, because the probe of a
source of less than one SDU a frame often snaps on the SDU it found. A freeze or a hold during a probe keeps the probe
grant, because the estimate has not followed the rate while the queue stayed
full: granting it would send a backlogged T-CONT back to its last settled
grant, and a frame without a grant would then hold it there.

A T-CONT at ``caution = 0`` probes with its maximum, which empties a queue
that a rise has filled as fast as the port allows. A T-CONT that has learned
caution carries SDUs that are large against its rate, so most of its probes
find one or two SDUs, and a probe of the maximum would leave the maximum idle
for the two DBA cycles that the loop's delay keeps it granted. It therefore
probes with 8, 4 or 2 times its rate and doubles the probe grant each time
the ONU fills one, so a real rise still reaches the maximum. The test allows
the probe grant less 1/16 because ``G`` is the frame mean of the granted
units, which the reciprocal rounds down, and the port can grant a little
less than the demand.

A T-CONT whose estimate has fallen to its floor, ``E <= lo + A``, is granted
more than its demand by a poll grant, or by the grant decided before the
snap that brought it there. When it fills a grant more than a quarter and
one allowance above the estimate, it probes at once, so a backlogged T-CONT
started from a demand of 0 reaches its maximum from its first poll. Above
the floor the test is not made, because there the grant that a reading
shows, decided two DBA cycles before, often lies far above an estimate that
a snap has since lowered, and a probe on it would mostly find the backlog of
a few SDUs.

Two low readings in a row, each with its data rate below three quarters of
the grant estimate, snap to their mean, so a fall in the offered rate is
followed within two DBA cycles. A single low reading, which a frame that
received only small SDUs gives, takes the plain update. A run of readings
that carried no data snaps only after ``K`` of them, because a source of
less than one SDU a frame leaves such runs between its SDUs, most of all
after a probe has emptied its queue, and a snap to 0 there would put the
estimate at ``lo``, below the rate, where the next SDU starts a probe again.
A T-CONT that learned no caution still follows a source that stops within
two DBA cycles. A low snap that follows a snapped probe shows that the
probe found no lasting rise, so it raises ``caution`` and clears ``fresh``.

A freeze or a hold keeps every field of this section but the demand and the
integral. A freeze in the middle of an epoch therefore keeps the epoch open,
as for a lost burst. A T-CONT
whose demand falls to 0, which ``lo = 0`` allows, is granted nothing for its
demand and holds until a grant gives it an observation again. That is a poll
grant when its port polls (see Estimate pass), a fixed grant, or the grant
of a fresh report.

The recommended settings are ``Kp = Ki = 0x0100`` (1/16) and an idle setpoint
of ``0x0080`` (1/32), that is ``SETPOINTS = 0x0000_0080`` and ``GAINS =
0x0100_0100``. The reset value of ``GAINS`` is higher, so you program it.

Reported demand
~~~~~~~~~~~~~~~

Every active T-CONT follows its report entry through the state fields
``dbru_seq``, ``dbru_age`` and ``remaining``, whether or not it is
status-reporting. The estimate pass reads the entry (sequence ``s``, occupancy
``o``) and updates the fields in this order:

* If the state was initialized in step 2: ``dbru_seq = s``, ``dbru_age =
  15`` and ``remaining = 0``. A report accepted before this pass is therefore
  never used.
* Otherwise, if ``s`` differs from ``dbru_seq``, the entry holds a new report:
  ``dbru_seq = s``, ``dbru_age = 0`` and ``remaining = o``.
* Otherwise, if the request opens a DBA cycle, ``dbru_age`` rises by one and
  saturates at 15.

The report is fresh when the new ``dbru_age`` is below the port's staleness
limit (``POLL`` bits 27:24), so a limit of 0 turns reports off for the port. A
T-CONT whose SLA entry is status-reporting and whose report is fresh takes

* ``demand = clamp(remaining, lo, hi)``
* ``integral = demand << 8``
* ``epoch_count``, ``epoch_mean``, ``low``, ``probe`` and ``fresh`` 0

in place of the figures of steps 2 and 3, whether or not the request opens a
DBA cycle. ``caution`` keeps the value that step 3 left. Every other T-CONT keeps the figures
of steps 2 and 3. Because the integral follows the reported demand, a T-CONT
whose reports go stale starts its PI updates from the last reported figure
with no epoch open.

The placement pass lowers ``remaining`` by each frame's placed grant (see
Placement pass), so the demand of the frames after a report is what the
report left ungranted.

Surplus rounds
~~~~~~~~~~~~~~

The surplus rounds share out ``C`` between the estimate pass and the burst
layout. There are four rounds, in this order: the non-assured first round
(NA1), the non-assured later round (NA2), the best-effort first round (BE1)
and the best-effort later round (BE2). In the non-assured rounds ``L`` is a
T-CONT's ``Lna`` and ``D`` its ``deficit_na``, in the best-effort rounds
``Lbe`` and ``deficit_be``. ``C`` and ``Fr`` carry from round to round.

A round runs when ``C > 0`` at its start and its hungry weight ``W`` is above
0. ``W`` is ``Wna`` for NA1 and ``Wbe`` for BE1, both from the estimate pass,
and for NA2 and BE2 it is summed by NA1 and BE1. A round that does not run
changes nothing. A running round visits every T-CONT of the port in the
order ``start, start+1, ...`` from its tier's start pointer (reset to 0).
Each tier has its own pointer, and the guaranteed pointer is separate from
both. A running later round has the quantum ``q = floor(C x 256 / W)`` and a
running first round ``q = floor(max(C - K, 0) x 256 / W)``, with ``C`` at the
start of the round. Burst profiles and FEC gives the quantum and the charges
that replace these where a profile has FEC, and which reduce to them without
it. ``K`` is the sum of the charges that takings paid in the
same tier's first round of the port's previous computation. It is 0 after
reset and after a computation in which that round did not run. Each port
keeps one ``K`` per tier. A charge is spent on a gap and never given to a
T-CONT. Leaving the last charges out keeps the credit that the rounds hand
out close to the units they give, so the deficits of backlogged T-CONTs do
not drift upward from one computation to the next.

Deficits are signed S15.8 (24 bits, in 1/256 units) and every update of one
saturates to ``[-2^23, 2^23 - 1]``. ``sat(x)`` below is that saturation.
``MAXG = 3 x SPLIT`` is the largest grant of one T-CONT, and ``charge(o)`` is
0 if ONU ``o`` holds records (from the estimate pass or an earlier taking in
this computation) and ``gap[profile] + (PLOAMU if the PLOAM request is
set)`` otherwise.

In a first round (NA1, BE1), each T-CONT that is hungry in the tier (``L >
0``, weight ``w > 0``, active) is handled as follows; others are passed over.

1. Credit ``c = D + q x w`` (signed, 1/256 units) and ``want = min(max(c, 0)
   >> 8, L, MAXG - Gt)``.
2. ``extra = ceil((Gt + want) / SPLIT) - Rt``, the records it needs beyond
   those it holds.
3. If ``want = 0``, ``given = 0``. Otherwise, if ``extra <= Fr`` and ``C >
   charge(onu)``, it takes: ``given = min(want, C - charge(onu))``, ``C = C -
   charge(onu) - given``, ``Fr = Fr - extra``, and its ONU holds records.
   Otherwise, if ``Rt > 0``, ``given = min(want, Rt x SPLIT - Gt, C)`` and
   ``C = C - given``. Otherwise ``given = 0`` and it is refused a record.
4. ``Gt = Gt + given``, ``Rt = ceil(Gt / SPLIT)``, ``L = L - given``, and
   ``D = 0`` if ``L = 0``, else ``D = sat(c - given x 256)``.
5. It is unmet when ``given < want``. At the end of the round the tier's
   start pointer moves to the first unmet T-CONT in the round's visiting
   order and stays where it was if none was unmet.
6. If afterwards ``Rt > 0``, ``L > 0`` and ``Gt < Rt x SPLIT``, its weight
   is added to the ``W`` of the tier's later round.

In a later round (NA2, BE2), each active T-CONT with ``w > 0``, ``Rt > 0``,
``L > 0`` and ``Gt < Rt x SPLIT`` is handled in visiting order with a running
remainder ``f``, which is 0 at the start of the round:

1. ``s = f + q x w`` and ``f = s mod 256``.
2. ``given = min(s >> 8, L, Rt x SPLIT - Gt, C)``, then ``C = C - given``,
   ``Gt = Gt + given``, ``L = L - given``, and ``D = 0`` if ``L = 0``, else
   ``D = sat(D - given x 256)``.

The remainder hands the fractions of ``q x w`` on to the next T-CONT, so the
round gives out all but less than ``W / 256 + 1`` units of ``C`` when no
other limit binds. A later round moves no pointer. What it gives beyond a
T-CONT's credit is booked as debt, a negative deficit that lowers its credit
in later computations.

Each T-CONT leaves the rounds with ``Gt``, ``Rt``, its two deficits, and the
surplus it was given in each tier, ``Sna`` and ``Sbe``.

Burst layout
~~~~~~~~~~~~

The rules below are the ones without FEC, and ``PLOAMU`` stands for the ONU's
``PLOAMU_o``. Burst profiles and FEC gives the lengths, trim and start times
of bursts whose profile has FEC, which reduce to these without it.

Each ONU that holds records has a burst length ``B = gap[profile] + (sum of
its T-CONTs' Gt) + (PLOAMU if its PLOAM request is set)`` and a record count
(sum of its T-CONTs' ``Rt``). The quiet region of the frame is ``[0, spill)``
and ``[quiet_start, quiet_end)`` from the request. Its length, the quiet
length ``Q``, counts a unit that lies in both once: ``Q = max(spill,
quiet_end)`` when ``quiet_start <= spill``, and ``Q = spill + quiet_end -
quiet_start`` otherwise. The cursor starts at
``spill`` and the records used at 0. For each ONU in layout order that holds
records:

1. ``start = cursor``. If ``start < quiet_end`` and ``start + B >
   quiet_start``, then ``start = quiet_end``.
2. If ``used + count > 512``, or ``start + B > FRAME`` and ``FRAME - start <=
   gap[profile] + P`` (``P`` is ``PLOAMU`` if the ONU's PLOAM request is set,
   else 0), the burst is deferred and ``DEFERRED_BURSTS`` counts it.
3. Otherwise the burst is placed at ``start`` with the end ``E = min(start +
   B, FRAME)``, its record base is ``used``, ``used = used + count`` and
   ``cursor = E``. A burst with ``E < start + B`` is trimmed: it ends at the
   frame end and its T-CONTs get what fits, in placement order.

Placement pass
~~~~~~~~~~~~~~

The placement pass visits T-CONTs in the same order as the estimate pass.
Each T-CONT with ``Rt > 0``:

* Its placed grant is ``p = min(Gt, E - cursor - P1)``, where ``cursor`` is
  the ONU's cursor, which starts at the burst start plus the gap, and ``P1``
  is ``PLOAMU`` for the first T-CONT placed in a burst of an ONU with a PLOAM
  request and 0 otherwise. ``p`` is 0 when the ONU's burst was deferred or
  when nothing fits. The first T-CONT of a placed burst always gets ``p >
  0``, and ``p = Gt`` unless the burst was trimmed.
* The shortfall ``Gt - p`` comes out of the surplus first: ``Ls = min(Gt -
  p, Sna + Sbe)``, of which ``Lbe = min(Ls, Sbe)`` returns to
  ``deficit_be = sat(deficit_be + Lbe x 256)`` and ``Ls - Lbe`` to
  ``deficit_na`` in the same way. The rest goes to the carry, ``carry =
  min(carry + (Gt - p - Ls), FRAME)``, and the units that this ``min``
  removes are dropped guaranteed units. ``last_grant = p``.
* A T-CONT with ``p > 0`` gets ``ceil(p / SPLIT)`` records at the ONU's next
  record slots and the ONU's cursor. All records but the last have size
  ``SPLIT`` and the last the rest of ``p``. The first record of the burst
  also carries the PLOAMu: its size grows by ``PLOAMU`` and its PLOAM flag is
  set, when the ONU's PLOAM request is set.
  The first record of a T-CONT whose SLA entry is status-reporting has its
  DBRu flag set. Every record carries the ONU's profile index. The cursor
  advances by each record's size.

Every T-CONT adds ``p`` to its units granted in the running DBA cycle, which
saturate at ``2^20 - 1``, and its remaining reported occupancy becomes
``max(remaining - p, 0)``, where ``p`` is 0 for a T-CONT with ``Rt = 0``.

A probe's shortfall goes neither to the deficits nor to the carry (see
Low-power service).

For every active T-CONT the pass also writes the deficits it left the
surplus rounds with (after the returns above) and ``unserved``, which is
``need`` if the T-CONT was hungry in a tier and ends the rounds with ``Rt =
0``, and 0 otherwise. A T-CONT refused a record thus finds its unserved
demand in its next residual. Each frame adds at most ``demand - lo <=
maximum`` to it, so it stays within the maximum times the frames since the
T-CONT's last grant.

The record count of the list is the sum of the placed records. A trimmed burst
keeps the record slots of its whole count and the slots it leaves unused are
not streamed. It ends at the frame end, so the unused slots are always the
last ones.
``GRANTED_UNITS`` is the sum of their sizes and ``CAPACITY_UNITS`` is
``FRAME - Q - (sum of the gaps of ONUs holding records)``. The gap of an ONU whose burst was deferred still counts,
because the capacity is fixed before the layout.

Guarantee drops
~~~~~~~~~~~~~~~

A guaranteed grant that cannot be placed waits in the carry, which is capped
at ``FRAME`` and aged in whole computations. The units that the cap removes,
in the estimate pass and in the placement pass, and the carry that the
estimate pass drops at a carry age of 8 (step 7) are summed per computation.
When the sum is above 0 at the end of the computation, ``GUARANTEE_DROPS``
adds it and ``IRQ.GUARANTEE_DROP`` is set, whether or not the list is sent in
time.

The carry has one age for all its units. It restarts only at a computation
that finds the carry empty, and units that join an aging carry are dropped
with it, even if they joined in its last frame. A guaranteed unit is
therefore granted within the 8 computations that start with its own, or
dropped and counted. The age counts the computations of the port, not its
frames, so a frame without a computation does not age the carry.

Averaging window
~~~~~~~~~~~~~~~~

A T-CONT gets at least its guarantee and at most its maximum over every
averaging window of its port. A window is 8 frames (``8 / L`` DBA cycles) and
starts at each frame whose number is a multiple of 8, so it holds whole DBA
cycles and at least one fixed service of every interval. The limits below
hold over the 8 computations of a window, and also over every part of a window
that starts at its first computation or at the port's first computation after
reset, with its ``m`` computations in place of 8.

For one T-CONT over ``m`` such computations, with ``As``, ``lo`` and ``hi``
taken from its active SLA entry and the assured scale of those computations:

* ``R`` is the sum of its placed grants in their lists, that is, the sizes of
  its records less ``PLOAMU`` on a record with the PLOAM flag.
* ``c0``, ``u0`` and ``k0`` are the carry, unserved and fixed countdown of its
  state as the first of them reads it, or 0 if that state is not valid.
  ``c1`` is its carry after the last of them.
* ``n`` is its number of fixed services among them, 0 if ``fixed_size = 0``
  or ``k0 >= m``, and otherwise ``1 + floor((m - 1 - k0) / (fixed_interval +
  1))``.
* Its guarantee is ``O = n x fixed_size + m x As``. The demand never falls
  below ``lo``, which is at least ``As``, so every active T-CONT is owed
  ``As`` in every frame, and a status-reporting one whatever it reported.

A computation in which the T-CONT is served in low power changes its terms as
Guarantees in low power gives.

The three limits are:

* Guarantee. The shortfall ``max(O + c0 - c1 - R, 0)`` is the part of the
  guarantee that was neither granted nor left waiting in the carry. The
  shortfalls of the port's checked T-CONTs sum to at most the units that
  ``GUARANTEE_DROPS`` adds for the same computations.
* Maximum. ``R`` is at most ``n x fixed_size + m x (hi - lo) + c0 + u0``
  plus, for each of the computations, ``max(As, Pk)``, where ``Pk`` is the
  poll size ``Ps`` of that computation if polling is on and ``lo < Ps``, and
  0 otherwise.
* Carry age. A T-CONT whose state is valid with a carry above 0 at the end
  of each of 8 consecutive computations of its port has that carry dropped
  by the next computation, so ``GUARANTEE_DROPS`` adds at least the sum of
  such carries for it. This limit runs over consecutive computations
  whatever windows they lie in.

Units in the carry at the end of a window are owed, not lost. The carry is
part of the next guaranteed total and is granted ahead of any surplus. It
waits for room at most 8 computations, so while a port's frames stay full a
T-CONT falls behind its guarantee by at most ``FRAME`` units, and the units
it stays behind by for longer are counted (see SLA tables and commit).

Nothing is checked over a window, or part of one, in which a frame has no
list computed and sent in time (a missed list, an overrun, a replaced request,
a disabled port or a reset), or in which a commit takes effect after its
first computation. A T-CONT is not checked over one after whose last
computation its active SLA entry is not active or its state is not valid,
which covers a deactivation in it. The guarantee and maximum limits hold in
every other case. The carry age limit holds in every case but two: a
deactivation before the next computation, whose state initialization clears
the carry, and a write of the T-CONT's state entry through the table, which
sets the age itself.

Quiet windows
~~~~~~~~~~~~~

A port's quiet window has a target frame ``f``, a start ``s`` (at most
``FRAME``, a later start is forbidden) and a length ``len`` (at most
``FRAME``). Writing ``QUIET_WINDOW`` arms it. At sync ``n`` the request for
frame ``n+1`` takes an armed window whose target is ``n+1``: its
``quiet_start = s`` and ``quiet_end = min(s + len, FRAME)`` when ``len > 0``
and ``s < FRAME``, and no window otherwise. The window's spill into frame
``n+2`` is ``max(s + len - FRAME, 0)`` in either case, which the next request
takes, so a window that starts at ``FRAME`` lies wholly in frame ``n+2``. A
window of length 0 is no window and has no spill. The window is then
disarmed and ``applied`` is set. An
armed window whose target lies before ``n+1`` (the 16-bit difference ``f -
(n+1)`` is negative) is disarmed, ``late`` is set and ``IRQ.QUIET_LATE``
raised. A window armed in the clock cycle of the sync that queues its frame
is therefore late. A request with no window has ``quiet_start = quiet_end =
0``. Rearming never changes a spill that a request has already taken.

Burst profiles and FEC
----------------------

Each port has four burst profiles. A profile has an overhead gap in units, a
rate shift ``s`` and an FEC enable. Each ONU names one of its port's
profiles, and every burst of the ONU is sent with it. The rate shift matters
only in the 25G/50G variant, where it picks the ONU's line rate (see
25G/50G variant). The XGS-PON and GPON variants accept only ``s = 0``.

The profile set of a port and the profile index of each ONU are written to a
shadow copy and take effect only with the port's commit (see Profiles and the
commit). The PLOAM request of an ONU is not part of the commit and takes
effect in the next computation whose estimate pass has not started.

Profile figures
~~~~~~~~~~~~~~~

For an ONU ``o`` with active profile index ``k``, ``gap_o``, ``s_o`` and
``f_o`` are profile ``k``'s gap, rate shift and FEC enable in the port's
active set. Its PLOAMu, FEC codeword and cost factor are given by the variant
and ``s_o``.

.. list-table::
   :header-rows: 1

   * - Figure
     - XGS-PON
     - GPON
     - 25G/50G
   * - ``PLOAMU_o``
     - 12
     - 13
     - ``3 x 2^s``
   * - codeword data ``K_o``
     - 54 (RS(248,216))
     - 239 (RS(255,239))
     - ``114 x 2^s`` (LDPC (17280,14592))
   * - codeword parity ``P_o``
     - 8
     - 16
     - ``21 x 2^s``
   * - FEC weight cost ``COST``
     - 38
     - 17
     - 47

``COST`` is ``round(256 x P / K)``, the same at every rate shift. The
variant's ``PLOAMU`` (12, 13 and 12) is the largest ``PLOAMU_o`` and still
sizes ``SPLIT``.

The FEC length of ``x`` data units of ONU ``o`` is

``L_o(x) = x + ceil(x / K_o) x P_o`` when ``f_o`` is set, and ``L_o(x) = x``
otherwise.

The last codeword of a burst is shortened and keeps its full parity.
``FIT_o(R)`` is the largest ``x >= 0`` with ``L_o(x) <= R``, for ``R >= 0``.
Without FEC it is ``R``. With FEC, ``n = floor(R / (K_o + P_o))`` and ``m = R
- n x (K_o + P_o)`` give ``FIT_o(R) = n x K_o + max(m - P_o, 0)``.

An ONU's burst starts with ``d0_o`` data units, ``PLOAMU_o`` when its PLOAM
request is set and 0 otherwise. Its running data total ``d_o`` starts at
``d0_o`` in every computation and grows by every grant to a T-CONT of the ONU,
in the order of the passes below. Growing ``d_o`` by ``g`` costs

``cost_o(g) = L_o(d_o + g) - L_o(d_o)``

units of the frame, and an ONU that first holds records costs ``open_o =
gap_o + L_o(d0_o)``. Summed over a computation, the charges of one ONU come to
``gap_o + L_o(D_o)``, its exact burst length, where ``D_o`` is its final data
total. ``AFFORD_o(A)`` is the largest ``g`` with ``cost_o(g) <= A``, which is
``FIT_o(L_o(d_o) + A) - d_o``.

With every FEC enable clear, ``L_o(x) = x`` and every list of the XGS-PON and
GPON variants is the list of release 1.1 with the same parameters.

Charges in the estimate pass
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A T-CONT that takes records in step 9 of the estimate pass charges
``cost_o(g)`` and grows ``d_o`` by ``g``, and its ONU charges ``open_o``
when it is first marked. The capacity for surplus is

``C = max(FRAME - Q - OH - CG, 0)``

where ``OH`` is the sum of ``open_o`` over the ONUs marked as holding
records and ``CG`` is the sum of ``cost_o(g)`` over the T-CONTs that took
records. Without FEC this is the ``C`` of the estimate pass.

The hungry weights are summed with the cost factor of each T-CONT's ONU,
``cf_o = 256 + COST`` when ``f_o`` is set and 256 otherwise, in 1/256
weight units: ``Wna = sum(w x cf_o)`` over the T-CONTs hungry in the
non-assured tier, and ``Wbe`` likewise. The later rounds' ``W`` is summed the
same way.

Charges in the surplus rounds
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A running round has the quantum ``q = floor(C x 65536 / W)`` (later round)
or ``q = floor(max(C - K, 0) x 65536 / W)`` (first round), with ``W`` in
1/256 weight units. Without FEC, ``W`` is 256 times the plain weight sum and
``q`` is the quantum of the Surplus rounds. ``charge(o)`` is 0 if ONU ``o``
holds records and ``open_o`` otherwise, and ``K`` sums the ``charge(o)``
paid in the first round, as before.

Step 3 of a first round becomes:

3. If ``want = 0``, ``given = 0``. Otherwise, with ``A = C - charge(o)``: if
   ``extra <= Fr``, ``A >= 0`` and ``AFFORD_o(A) > 0``, it takes: ``given =
   min(want, AFFORD_o(A))``, ``C = A - cost_o(given)``, ``Fr = Fr - extra``,
   and its ONU holds records. Otherwise, if ``Rt > 0``, ``given = min(want,
   Rt x SPLIT - Gt, AFFORD_o(C))`` and ``C = C - cost_o(given)``. Otherwise
   ``given = 0`` and it is refused a record.

Step 2 of a later round becomes ``given = min(s >> 8, L, Rt x SPLIT - Gt,
AFFORD_o(C))`` and ``C = C - cost_o(given)``. In both, ``d_o`` grows by
``given`` before the next T-CONT. Without FEC ``AFFORD_o(A) = A`` and
``cost_o(g) = g``, which are the rules of the Surplus rounds.

Burst layout with FEC
~~~~~~~~~~~~~~~~~~~~~

An ONU that holds records has the data total ``D_o = d0_o + (sum of its
T-CONTs' Gt)`` and the burst length ``B = gap_o + L_o(D_o)``. Steps 2 and 3
of the Burst layout become:

2. If ``used + count > 512``, the burst is deferred. Otherwise, if ``start +
   B > FRAME``, its data limit is ``Dl_o = FIT_o(FRAME - start - gap_o)``
   (0 when ``FRAME - start < gap_o``), and it is deferred when ``Dl_o <=
   d0_o``. A deferred burst is counted in ``DEFERRED_BURSTS``.
3. Otherwise the burst is placed at ``start``. It has ``Dl_o = D_o`` and ``E
   = start + B`` when it fits, and is trimmed with ``E = start + gap_o +
   L_o(Dl_o)`` when it does not. Its record base is ``used`` and ``used =
   used + count``. ``cursor = E`` after a burst that fits and ``cursor =
   FRAME`` after a trimmed one.

Without FEC a trimmed burst ends at ``FRAME``, as before. With FEC it can end
up to ``P_o`` units before it, and the layout still defers every later burst
of the frame, so the record slots that a trimmed burst leaves unused stay the
last ones of the list.

Placement with FEC
~~~~~~~~~~~~~~~~~~

The placement pass keeps, per ONU, the data ``x`` already placed in its burst,
starting at 0. A T-CONT with ``Rt > 0`` gets ``p = min(Gt, Dl_o - x - P1)``
(0 when that is negative or the burst was deferred), with ``P1 = d0_o`` for
the first T-CONT placed in the ONU's burst and 0 for the others. Each record
of the burst, of ``z`` units (the first one carrying ``PLOAMU_o`` as before),
starts at

``start = burst start + gap_o + x + floor(x / K_o) x P_o``

(``floor(x / K_o) x P_o`` is 0 without FEC), with ``x`` its ONU's placed data
before the record, and ``x`` grows by ``z``. The record's grant size excludes
parity, and its start time includes the parity of every codeword completed
before it. The parity of the codeword in which a record starts and ends is
sent after the record's data, inside the burst. The shortfall, carry, deficit
and record rules of the Placement pass are unchanged.

``GRANTED_UNITS`` is still the sum of record sizes, and ``CAPACITY_UNITS``
still subtracts only the quiet length and the gaps, so parity counts as capacity
not granted. In the Averaging window, ``R`` subtracts ``PLOAMU_o`` on a record
with the PLOAM flag.

Profiles and the commit
~~~~~~~~~~~~~~~~~~~~~~~

You write a port's profile set in ``GAPS01``, ``GAPS23`` and ``PROFILES``,
and an ONU's profile index through table 4. Both are shadow figures. A write
of ``PROFILES`` that holds a rate shift above the variant's largest (0 for
XGS-PON and GPON, 2 for 25G/50G) is refused: nothing is written, it answers
OKAY and the port's bit in ``PROFILE_REFUSED`` is set. The check applies to
the value the write would leave in the register, its strobes taken into
account.

The commit check of a port takes the port's shadow profile set in clock
cycle 1 of the check, so a write in cycle 0 or before counts and a later one
waits for the next commit. A port that is armed takes that set, with its
pending scale, at the sync that takes the commit, and the computation of that
request and every later one use it. The ONU profile indices follow the SLA
banks: when the commit's computation starts, every ONU of the port takes its
shadow index as its active index, and table writes of ONU profile indices of
the port answer busy from the commit write to the end of the copy-back, as
SLA shadow writes do. Before the first commit of a port every profile is
gap 0, shift 0 and FEC off, and every ONU names profile 0 as its shadow and
active index. Reset also clears every PLOAM request, and a PLOAM request that
you write takes effect as given above, commit or not. The ONU field of an SLA entry names
ONU ``onu mod ONUS_PER_PORT`` here as everywhere else.

The commit check charges each guaranteed ONU its own profile, taken from the
shadow profile set and the ONU's shadow index. For ONU ``o`` with the sum
``S_o`` of fixed sizes and assured figures of its port's guaranteed shadow
entries, its overhead is

``OH_o = gap_o + PLOAMU_o``, plus ``P_o + ceil((S_o + PLOAMU_o) x P_o /
K_o)`` when ``f_o`` is set,

and the port's overhead is ``OH = sum(OH_o)`` over its guaranteed ONUs. The
refusal and scale rules of SLA tables and commit use this ``OH``. It bounds
the exact burst of every guaranteed ONU in the frame in which every fixed
T-CONT falls due, with the assured figures unscaled.

25G/50G variant
---------------

The 25G/50G variant (``VARIANT = 2``) serves ports whose upstream runs at
49.7664, 24.8832 or 12.4416 Gb/s, chosen per burst by the ONU's profile. It
keeps the XGS-PON population and record limits. Its unit is the quantum, the
time of 16 bytes at 49.7664 Gb/s (2.572 ns), so a frame is 48,600 quanta at
every rate. A quantum carries ``16 / 2^s`` bytes at rate shift ``s``: 16 bytes
at ``s = 0`` (49.7664 Gb/s), 8 at ``s = 1`` and 4 at ``s = 2``
(12.4416 Gb/s).

Every per-T-CONT figure of this variant (SLA rates, demand, grants, carry,
deficits, forecast backlog and observations) is in quanta of data at the
rate of the T-CONT's ONU, and a record's grant size is data quanta, parity
excluded. Software converts bandwidth to quanta with the ONU's rate. Gaps,
quiet windows and start times are quanta of time, which are the same thing.

Conversions
~~~~~~~~~~~

Byte counts enter the block at three places and become quanta there.

* Observations. Descriptor lengths are in 4-byte words. Burst accounting sums
  an allocation's data and idle words, each saturating at 65,535, and when
  the allocation closes converts each to quanta at the rate shift of its
  burst's profile: ``ceil(words / 2^(2 - s))``. The burst's profile is the
  ``i_desc_profile`` of its burst-start descriptor (taken whenever
  ``burst_start`` is set, with a header error or a loss as well), looked up in the port's
  active profile set in the clock cycle the allocation closes. An allocation
  opened without a burst start in the same burst keeps the burst's profile,
  and one opened after a burst end, before the next burst start, keeps the
  profile of the port's last burst start (profile 0 before the first after
  reset).
* DBRu reports. The stored occupancy is in 4-byte words, as on XGS-PON. The
  estimate pass reads it as ``ceil(occupancy / 2^(2 - s_o))`` quanta.
* Forecasts. Shares are counted in 16-byte blocks: a slot's bytes become
  ``ceil(bytes / 16)`` blocks, spread over the slot's frames as in Slots and
  shares, and each share gets the forecast overhead ``OH`` in blocks. The
  estimate pass reads a forecast as ``min(amount x 2^s_o, 65535)`` quanta.

The XGEM header allowance of the PI update (``H``) is 1 quantum at ``s`` of 0
or 1 and 2 quanta at ``s = 2``, the 8 bytes of a header rounded up.

Rate changes
~~~~~~~~~~~~

The T-CONT state records the rate shift ``rate_shift`` its figures are in.
State initialization sets it to the ONU's ``s_o``. When an estimate pass
finds a valid T-CONT whose ONU is at another shift, before step 3, it
rescales by ``2^(s_o - rate_shift)``: ``demand``, ``carry``, ``unserved``,
``B`` and ``epoch_mean`` (16 bits), ``integral`` and the remaining reported occupancy (24
bits) are shifted left and saturate at their largest
value, or shifted right with the bits shifted out dropped, and the two
deficits are shifted in the same way as signed values and saturate to
``[-2^23, 2^23 - 1]``. It then sets ``rate_shift = s_o`` and
``rescale_hold``. The PI update of the pass that rescaled takes the freeze
case and leaves ``rescale_hold`` set. The next PI update of the T-CONT takes
the freeze case as well and clears ``rescale_hold``. The update therefore
holds at the first two DBA-cycle openings at the new rate, because their
observations include allocations of lists computed at the old rate (the loop
delay is two DBA cycles). The state's other fields are not rescaled.

The factor is ``2^(s_o - rate_shift)`` because a higher shift carries fewer
bytes per quantum: an ONU moved from 49.7664 to 12.4416 Gb/s needs four
times the quanta for the same bytes.

A profile's rate changes only with a commit, and a commit is taken at a
DBA-cycle boundary, so the pass that rescales always runs the PI update.

Statistics
----------

Every T-CONT has three statistics counters: granted units, used units and
idle units. Each is 48 bits wide and wraps modulo 2^48. The init sweep clears
them.

The estimate pass of every computation whose request opens a DBA cycle adds
to the counters of each T-CONT of the port, active or not, with the closed
observation entry that the pass reads and then clears.

.. list-table::
   :header-rows: 1

   * - Counter
     - Adds
   * - granted
     - the state's units granted in the running DBA cycle as the pass reads
       them, or 0 if the state is not valid
   * - used
     - the data units of the closed observation entry
   * - idle
     - the idle units of the closed observation entry

The used and idle counters take the raw sums of the DBA cycle, not the
frame-scaled ``G`` and ``I`` of the PI update. The units of an allocation
marked invalid still count, while the lengths that a header error or a lost
descriptor drops were never counted. A closed entry holds up to 2^20 - 1
units per field, more than a DBA cycle of 8 frames can carry, so the counts
are exact unless a bank stayed closed and unread over several DBA cycles and
saturated.

The units of one T-CONT cannot exceed ``FRAME`` per frame, so a counter wraps
no sooner than 2^48 / (8,000 x ``FRAME``) seconds after it was cleared: 10.4
days for XGS-PON (words) and 20.9 days for GPON (bytes). Read each entry
within that time, or take differences modulo 2^48.

You reach the counters through indirect table 6. Operation 0 reads an entry,
and operation 1 reads it and clears it as one step: it returns the entry as it
was at that step, and units that a pass adds later count toward the next
read. Where a command meets the estimate pass on the same entry is given in
Where requests meet.

.. list-table:: Statistics entry
   :header-rows: 1

   * - Bits
     - Field
     - Data words
   * - 47:0
     - granted units
     - ``TBL_DATA0``, ``TBL_DATA1[15:0]``
   * - 111:64
     - used units
     - ``TBL_DATA2``, ``TBL_DATA3[15:0]``
   * - 175:128
     - idle units
     - ``TBL_DATA4``, ``TBL_DATA5[15:0]``

The other bits of the entry read as zero.

Each port also has two read-only utilization registers in a block at ``0xC00
+ 0x40 x p``. They hold the sums, over the port's T-CONTs, of the used and
idle units that the estimate pass of the port's last finished computation that
opened a DBA cycle added to the counters. They are taken when that
computation finishes, whether or not its list is sent in time, and are 0 after
reset.

.. list-table:: Per-port utilization (offset from the utilization block)
   :header-rows: 1

   * - Offset
     - Name
     - Holds
   * - 0x00
     - USED_UNITS
     - data units of the port's last DBA cycle
   * - 0x04
     - IDLE_UNITS
     - idle units of the port's last DBA cycle

The forecast counters at offsets 0x08 to 0x20 are given under Forecasts.
Two low-power counters follow them. They are 32 bits, read-only, wrap, and
are 0 after reset.

.. list-table:: Low-power counters (offset from the utilization block)
   :header-rows: 1

   * - Offset
     - Name
     - Counts
   * - 0x24
     - PROBES
     - probes placed in lists finished in time (see Low-power registers and
       errors)
   * - 0x28
     - WAKES
     - wake flags of the port's ONUs set by the block

Forecasts
---------

A mobile scheduler knows some slots ahead how many bytes each of its links
will send upstream. It sends one forecast record per link and slot, and the
block grants those bytes in the frames in which they reach the ONU, instead
of waiting for the estimator or a DBRu report to see them. A link is a
forecast channel of a port, and a channel is bound to at most one T-CONT of
its port through the T-CONT's SLA entry.

Each port has ``FORECAST_CHANNELS`` channels (64 for XGS-PON, 32 for GPON, 8
in the small build). A port's forecasts are enabled when both
``PORT_CTRL.enable`` and ``FORECAST.enable`` are set.

Forecast stream
~~~~~~~~~~~~~~~

A record moves when ``i_fc_valid`` and ``o_fc_ready`` are both high.
``o_fc_ready`` is low while ``i_rst_n`` is low and until the init sweep ends.
The block takes at least one record every 32 clock cycles with every port at
a slot length of 8 frames, and the stream never holds up a computation.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_fc_valid``
     - in
     - 1
     - record present
   * - ``o_fc_ready``
     - out
     - 1
     - the block takes the record
   * - ``i_fc_port``
     - in
     - 4
     - port
   * - ``i_fc_channel``
     - in
     - 6
     - forecast channel of the port
   * - ``i_fc_slot``
     - in
     - 16
     - slot number, a free-running count that wraps at 2^16
   * - ``i_fc_bytes``
     - in
     - 24
     - bytes the channel's link sends upstream in the slot

The source extends the mobile network's own slot numbering into the 16-bit
count, so it keeps counting across that numbering's wrap. A record for a
port at or above ``NUM_PORTS`` is taken and dropped, and nothing counts it.

Slots and shares
~~~~~~~~~~~~~~~~

A port's slot length is ``2^SLOT_LOG2`` frames (1, 2, 4 or 8, for the 120,
60, 30 and 15 kHz numerologies), and its slot epoch ``E`` is the frame number
at which slot 0 starts, processing delay included. Slot ``s`` covers the
``2^SLOT_LOG2`` frames from ``F0 = (E + s x 2^SLOT_LOG2) mod 2^16``. Because
the slot count wraps at 2^16 and the length is a power of two, the mapping
stays continuous across the slot wrap.

A record's bytes become units ``u`` (``ceil(bytes / 4)`` for XGS-PON,
``bytes`` for GPON). Frame ``F0 + i`` of the slot gets the share

* ``(u >> SLOT_LOG2) + (u mod 2^SLOT_LOG2) + OH`` for ``i = 0``,
* ``(u >> SLOT_LOG2) + OH`` for the other frames,

where ``OH`` is the port's forecast overhead in units (``FORECAST[31:16]``),
meant for the XGEM headers that the share needs. Every share gets ``OH``,
including the shares of a record of zero bytes.

Forecast counters
~~~~~~~~~~~~~~~~~

Each port has seven forecast counters in its utilization block at ``0xC00 +
0x40 x p``. They are 32 bits, read-only, wrap, and are 0 after reset. A late
share or a refused record sets ``IRQ.FORECAST_LATE``.

.. list-table:: Forecast counters (offset from the utilization block)
   :header-rows: 1

   * - Offset
     - Name
     - Counts
   * - 0x08
     - FC_RECORDS
     - records taken and not refused
   * - 0x0C
     - FC_LATE_SHARES
     - shares moved to frame ``c + 1``
   * - 0x10
     - FC_REFUSED_OLD
     - records refused, first frame too old
   * - 0x14
     - FC_REFUSED_HORIZON
     - records refused, last frame beyond the horizon
   * - 0x18
     - FC_REFUSED_UNBOUND
     - records refused, channel not bound
   * - 0x1C
     - FC_REFUSED_DISABLED
     - records refused, forecasts disabled
   * - 0x20
     - FC_DROPPED_UNITS
     - forecast backlog units dropped (see Forecast need)

Calendar
~~~~~~~~

Each port has a calendar with one entry per channel and frame column, 32
columns deep. An entry holds a valid bit, the 16-bit frame number it was
written for, and units (16 bits). A share for frame ``F`` of channel ``ch``
uses the entry of column ``F mod 32``. If that entry is valid and holds frame
``F``, the share is added and the units saturate at 65,535. Otherwise the
entry becomes valid with frame ``F`` and the share, saturated at 65,535.

Frame distance
~~~~~~~~~~~~~~

A frame ``F`` is compared with the port's frame counter ``c`` as the signed
16-bit distance ``d = (F - c) mod 2^16``, read in ``-32768 .. 32767``. After
sync ``n`` the counter holds ``c = n + 1``, the request for frame ``c`` is
queued and frames ``c+1`` to ``c+31`` are open.

* ``1 <= d <= 31``: open.
* ``-4 <= d <= 0``: late. The share is added to frame ``c + 1`` instead, and
  ``FC_LATE_SHARES`` counts it.
* ``d < -4``: too old.
* ``d > 31``: beyond the horizon.

Taking a record
~~~~~~~~~~~~~~~

Records wait in a queue of 8 in arrival order. A record leaves the queue
when the previous one has been written, and it is checked then against the
first reason that applies:

1. The port's forecasts are disabled: refused, ``FC_REFUSED_DISABLED``.
2. The channel is not bound (see Bindings), or the channel number is at or
   above ``FORECAST_CHANNELS``: refused, ``FC_REFUSED_UNBOUND``.
3. The first frame of the slot is too old: refused, ``FC_REFUSED_OLD``.
4. The last frame of the slot is beyond the horizon: refused,
   ``FC_REFUSED_HORIZON``.

A refused record writes nothing. Any other record counts in ``FC_RECORDS``
and its shares are written in frame order. A record waits at the head of the
queue, without a check, while its channel is bound and the channel's entries
are being cleared.

Each share is placed against the frame counter in the clock cycle its
calendar write takes effect, where a sync of the port in that clock cycle
counts as already taken. A share that is open then is written to its own
frame, and any other share is late and goes to frame ``c + 1``. The sync and
the calendar write are therefore atomic with respect to each other, so a
share never lands in a frame whose computation has been requested. A record
that leaves the queue in clock cycle ``t`` has all its shares written by
``t + 64``, not counting the clock cycles in which an engine reads the port's
calendar, unless the port's calendar is being cleared (see Clears).
Records are checked and written one at a time, in arrival order, so two
records for the same channel and frame add up in the order they arrived.

The parameters ``FORECAST``, ``SLOT_EPOCH`` and the enables are read when a
record is checked and its shares are formed, so a write to them applies to
records checked after it.

Bindings
~~~~~~~~

The SLA entry has a channel valid bit and a channel number. A shadow write
that makes an entry active with a channel that another active shadow entry
of the port holds is refused with result 7 (channel held). A channel number at
or above ``FORECAST_CHANNELS`` with the channel valid bit set answers bad
command.

The calendar learns the active bindings from the estimate passes. Every
estimate pass reads the calendar for each active T-CONT whose active SLA
entry has its channel valid bit set, whether or not the port's forecasts are
enabled. At the end of the pass, the port's binding table becomes exactly
the set of channel and T-CONT pairs that the pass read. A channel whose
binding ended there, or passed to another T-CONT, has all 32 of its entries
cleared. So a binding takes effect for records at the end of the first
estimate pass of the port that reads it, which is the first computation
after the commit that made it, and it ends at the end of the first estimate
pass after the deactivation or commit that ends it. Until then, records for
a deactivated T-CONT's channel are still written, and the clear removes
them. The init sweep empties every binding table.

Forecast frames
~~~~~~~~~~~~~~~

A frame is a forecast frame of a T-CONT when, in the estimate pass of the
frame's computation, the port's forecasts are enabled, the binding table
held the T-CONT's channel for that T-CONT before the pass, no clear of the
channel is pending, and the channel's entry in the frame's column is valid
and holds the frame's number. Its units ``U`` are the entry's units, and an
entry of 0 units still makes a forecast frame. In the first computation of a
new binding, the frame is therefore never a forecast frame. A forecast frame
of a T-CONT whose ONU is in low power is served as Forecasts in low power
gives.

Clears
~~~~~~

Entries are cleared (made invalid) in clock cycles that the engines leave
free:

* At sync ``n`` of a port, the column of frame ``n`` is cleared. If the
  estimate pass of frame ``n`` started and has not ended at that sync, the
  column is cleared at the end of that pass instead.
* At the end of an estimate pass, the entries of every channel whose binding
  ended or changed.
* When a port's forecasts become disabled, every entry of the port.
* The init sweep clears every entry.

A share for a column that is being cleared, and a record for a bound channel
whose entries are being cleared, wait until the clear ends. Frame ``n + 32``
opens at sync ``n``, so a column always holds a single frame's shares, and
an old entry never reads as a forecast, however many frames pass without a
write.

Forecast need
~~~~~~~~~~~~~

Every T-CONT state has a forecast backlog ``B`` (16 bits) and three flags:
``fc_last`` (the T-CONT's last computation was a forecast frame),
``fc_cycle`` (a forecast frame since the last DBA-cycle boundary) and
``fc_edge`` (``fc_last`` as it stood at that boundary). All are zero when the
state is initialized.

In the estimate pass of a forecast frame with units ``U``, for an active
T-CONT with ``lo``, ``hi`` and ``As`` as in Per-T-CONT figures:

1. If the request carries ``late`` (see Frame timeline) and ``fc_last`` is
   set, ``B = B + last_grant``.
2. The need is ``N = min(U + B, hi)``. The excess ``U + B - N`` is kept as
   ``K = min(U + B - N, hi)`` and the rest is dropped.
3. No poll is due and ``poll_countdown`` becomes 0.
4. The fixed grant is given as in step 5 of the Estimate pass. The need
   still lacks ``lack = max(N - fixed grant, 0)``, the assured part is ``a =
   min(As, lack)``, and step 8 takes ``T = fixed grant + a + carry``.
5. The surplus need in step 10 is ``lack - a``, and ``unserved`` is not
   added.
6. ``B = K``.

The stored demand and integral are used in no other way in a forecast frame.
In any other computation ``B`` becomes 0 and the T-CONT takes its demand
from its estimator or its reports as before.

In the placement pass of a forecast frame, the shortfall ``Ls`` of a T-CONT
with ``Rt > 0`` is not returned to the deficits. The surplus the T-CONT
placed is ``Sp = Sna + Sbe - Ls`` (0 when ``Rt = 0``), ``unserved`` is 0,
and ``B = min(B + (lack - a) - Sp, hi)``, the rest being dropped. The
guaranteed part of the shortfall goes to the carry as before. So the part of
the need that the surplus tiers could not give, that the packer deferred or
trimmed, or that the ``min`` with ``hi`` cut, is asked for again in the next
forecast frame, up to one ``hi``.

The units dropped in a computation, in the estimate and the placement
passes, are summed. When the sum is above 0 at the end of the computation,
``FC_DROPPED_UNITS`` adds it and ``IRQ.FORECAST_DROP`` is set.

The flags are updated in every estimate pass of an active T-CONT with valid
state. In a computation that opens a DBA cycle, ``fc_edge`` becomes
``fc_last`` and ``fc_cycle`` becomes 0, after the PI update has read them.
Then, in every computation, ``fc_last`` becomes 1 in a forecast frame and 0
otherwise, and ``fc_cycle`` is ORed with it.

PI hold
~~~~~~~

The PI update of a computation holds when ``fc_cycle`` or ``fc_edge`` is set
as it reads them, that is, when one of the T-CONT's computations from the
last one before the previous DBA-cycle boundary to the last one before this
computation was a forecast frame. Those computations include every list
whose allocations the observations can hold. A hold takes the frozen case of
the PI update: demand and integral keep their values, put inside the current
``[lo, hi]``, so a commit that changes the clamps during a run of forecasts
takes effect in the first frame without one.

Guarantees with forecasts
~~~~~~~~~~~~~~~~~~~~~~~~~

The commit check is unchanged and counts ``As`` in full. What a forecast
frame leaves of ``As`` goes to the surplus tiers. In the averaging window, a
forecast frame owes the T-CONT its fixed grant when due plus ``a`` in place
of ``As``, and its allowance under the maximum limit is ``max(hi, fixed
grant)`` in place of that computation's ``hi - lo``, ``max(As, Pk)`` and
fixed service, with ``B`` as it stood before the first computation added to
``c0 + u0``.

ONU doze and cyclic sleep
-------------------------

An ONU with nothing to send saves power in one of the low-power modes of the
TC layer's power management. In doze its transmitter is off and its receiver
on, so it reads every bandwidth map and turns its transmitter on when
upstream traffic arrives. In cyclic and watchful sleep its receiver is off as
well, and it reads the bandwidth map only in its aware periods. Grants to such
an ONU are wasted, so the block grants it only small probes at a rate you set,
gives the rest of its share of the frame to the ONUs that are awake, holds
the estimators of its T-CONTs, and grants it in full again as soon as the
probes show traffic.

The power-management state machine of the OLT runs in software. It takes the
ONU's sleep requests, allows them, and writes each ONU's mode into the block.

Modes and wake flags
~~~~~~~~~~~~~~~~~~~~

Each ONU has a mode and a wake flag. You write the mode with operation 2 of
table 4, and you read both with operation 0.

.. list-table:: ONU modes
   :header-rows: 1

   * - Value
     - Mode
     - Use
   * - 0
     - awake
     - full grants, the reset value
   * - 1
     - doze
     - transmitter off, receiver on
   * - 2
     - sleep
     - cyclic or watchful sleep, receiver on only while aware
   * - 3
     - 
     - refused with bad command, nothing is written

The mode is not a shadow figure. A mode write takes effect at once, answers
busy only during the init sweep, and clears the ONU's wake flag. The block
sets the wake flag (see Wake). A wake flag set in the clock cycle of a mode
write of the same ONU is lost and not counted, so the write always decides.

A computation takes the mode and the wake flag of every ONU of its port when
it starts, together with the PLOAM requests, so all T-CONTs of one list see
the same mode of their ONU. An ONU is in low power in a computation when its
mode is doze or sleep and its wake flag was clear when the computation
started. It dozes in that computation when its mode is doze, and sleeps when
its mode is sleep. A computation in which an ONU is in low power is a
low-power computation of the ONU and of each of its T-CONTs.

Probes
~~~~~~

``POWER`` gives each port a probe size ``Pz`` in units and two exponents, the
doze exponent ``kd`` and the sleep exponent ``ks`` (0 to 7). Frame ``f`` is a
probe frame of ONU ``o`` when the ONU is in low power in the computation of
frame ``f`` and ``(f + o) mod 2^k = 0``, with ``k = kd`` when it dozes and
``k = ks`` when it sleeps. The ONU index staggers the probes, so at most
``ceil(ONUS_PER_PORT / 2^min(kd, ks))`` ONUs of a port share a probe frame.

A T-CONT whose SLA entry has the probe bit set is a probe T-CONT. Set the bit
on the T-CONT that carries the ONU's PLOAM channel, its default alloc-ID,
and on every other T-CONT whose traffic must wake the ONU without waiting
for software (see Wake). Several T-CONTs of one ONU may have it. The bit is a
shadow field and takes effect with the commit. An ONU without a probe T-CONT
gets no probe.

In a probe frame of its ONU, each probe T-CONT of the ONU is probed: it gets
a grant of ``Pz`` units (see Low-power service), which is charged, laid out
and placed as a poll grant is. Its record has the DBRu flag when the T-CONT
is status-reporting. The ONU's effective PLOAM request in a computation is
its PLOAM request, ORed with whether the frame is a probe frame of the ONU.
The charges, the surplus rounds, the layout and the placement pass use the
effective request wherever this document reads the PLOAM request, so the
ONU's burst carries the PLOAMu in every probe frame and the ONU can send its
wake request there.

A probe takes its records from the whole 512, the surplus reserve included,
while the guaranteed grants of the estimate pass stop at ``512 -
SURPLUS_RESERVE`` (see Low-power service). Every probe of a frame finds its
record when

``SURPLUS_RESERVE >= ceil(ONUS_PER_PORT / 2^min(kd, ks)) x Np x ceil(Pz /
SPLIT)``

where ``Np`` is the largest number of probe T-CONTs of one ONU. With 256 ONUs
per port, ``kd = ks = 3``, one probe T-CONT per ONU and ``Pz <= SPLIT`` this
is 32, the reset value of ``SURPLUS_RESERVE``. A probe that finds no record,
or whose burst is deferred, trimmed to nothing or in a list that misses its
sync, is lost. It is not repeated before the ONU's next probe frame. A
sleeping ONU reads the bandwidth map only while aware, so set ``2^ks`` at or
below half of its aware period ``Iaware`` in frames. Every aware period then
holds at least two probe frames, and a lost probe leaves another in the same
period.

Low-power service
~~~~~~~~~~~~~~~~~

In a low-power computation of its ONU, a T-CONT is served in low power,
unless the ONU dozes and the frame is a forecast frame of the T-CONT. The
exception is given under Forecasts in low power. A T-CONT served in low power
runs the estimate pass with these changes:

* Step 5: the fixed countdown steps as usual, but the fixed grant is 0. A
  fixed service that falls due is skipped, not owed later.
* Step 6: the poll countdown steps as usual, but no poll is granted.
* Step 7: ``carry`` and ``carry_age`` keep their values.
* Steps 8 and 9: the guaranteed total is ``T = Pz`` when the T-CONT is
  probed and 0 otherwise, and ``g = min(T, FRAME - GMAX - PLOAMU)``. A probe
  with ``g > 0`` takes its ``r`` records when ``taken + r <= 512``, where
  ``taken`` is the number of records the pass has taken so far. It then marks
  its ONU as holding records and ``last_grant = g``. A probe that finds no
  record is refused, as in step 9, and ``last_grant = 0``. The carry is
  unchanged in both cases, and nothing is dropped. A T-CONT that is not
  probed has ``last_grant = 0``.
* Step 10: ``need = 0``. The T-CONT is hungry in neither tier, and both its
  deficits are cleared.

Every T-CONT that is not served in low power takes records in step 9 when
``taken + r <= 512 - SURPLUS_RESERVE``, which is the budget of step 9 whether
or not probes took records before it. The capacity for surplus and the free
records ``Fr`` count the probes' grants, charges and records as any other
taking. A T-CONT served in low power is never hungry, so the surplus rounds
give it nothing, and its ONU holds records only for its probes or a dozing
forecast frame. The capacity, records and gaps that such an ONU would have
used go to the awake ONUs of the port.

In the placement pass a probe is placed as any grant. Its shortfall ``g -
p`` goes neither to the deficits nor to the carry, and it is not a dropped
guaranteed unit. Every other T-CONT served in low power has ``Gt = 0``, and
its placement pass writes ``unserved = 0`` and its cleared deficits as for a
T-CONT that is not hungry.

Reports are followed as usual. A T-CONT served in low power whose report is
fresh still takes its demand from the report (see Reported demand), and the
placement pass lowers its remaining occupancy by its probe.

Forecasts in low power
~~~~~~~~~~~~~~~~~~~~~~

A dozing ONU still reads the bandwidth map, and the mobile scheduler has said
that traffic arrives in the frame. A forecast frame of a T-CONT whose ONU
dozes is therefore served as if the ONU were awake: every step of the
Estimate pass and of Forecast need runs unchanged for that T-CONT, and its
ONU holds records when it takes them. Only that T-CONT of the ONU is granted
in the computation, besides the ONU's probes. Such a T-CONT is not probed in
that frame, because a forecast frame grants no poll, and its burst carries
the PLOAMu when the ONU's effective PLOAM request is set.

A sleeping ONU cannot read the grant. A forecast frame of a T-CONT whose ONU
sleeps is served in low power and probed when due. Steps 1 and 2 of Forecast
need run, the backlog becomes ``B = N``, the excess ``U + B - N`` is dropped
and counted in ``FC_DROPPED_UNITS``, and the placement pass does not change
``B``. The frame still counts as a forecast frame in the flags ``fc_last``
and ``fc_cycle``. A bound forecast channel is therefore best kept out of
sleep: its need waits in the backlog, up to ``hi``, until the ONU wakes or its
next computation without a forecast clears the backlog.

Estimator
~~~~~~~~~

Observations that hold allocations of a low-power computation must not move
the PI state. Every T-CONT state has five low-power flags, all zero when the
state is initialized:

* ``lp_last``: the T-CONT's last computation was a low-power computation,
* ``lp_prior``: the computation before that one was,
* ``lp_cycle``: a low-power computation since the last DBA-cycle boundary,
* ``awake_cycle``: a computation that was not low-power since that boundary,
* ``lp_edge``: ``lp_last`` as it stood at that boundary.

They are updated in every estimate pass of an active T-CONT, in the same way
as the forecast flags. In a computation that opens a DBA cycle, ``lp_edge``
becomes ``lp_last`` and ``lp_cycle`` and ``awake_cycle`` become 0, after the
PI update and the wake rules have read them. Then ``lp_prior`` becomes
``lp_last``, ``lp_last`` becomes 1 in a low-power computation and 0
otherwise, and ``lp_cycle`` and ``awake_cycle`` are ORed with it and with its
inverse.

The PI update of a computation takes the freeze case when ``lp_cycle`` or
``lp_edge`` is set as it reads them, besides the holds of PI hold and Rate
changes. The computations that these flags cover, from the last one before
the previous DBA-cycle boundary to the last one before this computation,
hold every list whose allocations the observations can contain. The hold
therefore sets in with the first low-power computation and clears at the
first DBA-cycle opening whose observations come wholly from computations in
which the ONU was awake. A rate change in low power adds its own hold of two
openings, so the update resumes only when both rules allow it. A hold keeps
the demand and the integral inside the current ``[lo, hi]``, so a T-CONT
leaves low power with the demand and integral it entered with, unless a fresh
report replaced them. Report age advances as usual, and a stale report falls
back to the held estimate.

Wake
~~~~

In a low-power computation of its ONU, a T-CONT with valid state that is not
initialized in that pass wakes the ONU when one of these holds, with ``Wt``
the port's wake threshold in units and the flags as the pass reads them:

1. The request opens a DBA cycle, the closed observation entry is not
   invalid, its data units are above ``Wt``, ``lp_edge`` is set and
   ``awake_cycle`` is clear. Every computation that the entry can hold
   allocations of was then a low-power computation.
2. The pass finds a new report (its sequence differs from ``dbru_seq``) with
   an occupancy above 0, and ``lp_last`` and ``lp_prior`` are set. The report
   then came in the allocation of a low-power computation, which grants the
   DBRu flag only to probes and dozing forecast frames.
3. The ONU dozes, the frame is a forecast frame of the T-CONT, and its units
   ``U`` (at the T-CONT's rate in the 25G/50G variant) are above ``Wt``.

A wake sets the ONU's wake flag, and the ONU is awake from the next
computation of its port until you write its mode. Evidence from allocations
granted while the ONU was awake never wakes it, so an ONU that sent its last
data or report just before it entered low power stays there. The threshold
lets a probe carry a management answer without waking the ONU: set ``Wt`` at
or above the largest answer you expect, and at or above the forecast overhead
``OH`` of the port if a zero-byte forecast must not wake a dozing ONU. Every
wake flag that goes from clear to set counts in the port's ``WAKES`` and sets
``IRQ.ONU_WAKE``. You find the woken ONUs by reading table 4.

The block sees only the traffic of probe T-CONTs. Traffic on any other T-CONT
wakes the ONU through its wake request, which it sends in a probe's PLOAMu,
and the mode that software then writes. The block does not bound that delay.

For traffic on a probe T-CONT of a dozing ONU, let data reach the ONU's queue
in frame ``a``, and let the next probe frame ``P``, the first whose grant
starts after the arrival, be at most ``a + 2^kd``. The probe carries the data
upstream in frame ``P``. Its allocation closes in the bank that the next
DBA-cycle opening ``m``, the first multiple of ``L`` at or after ``P + 2``,
reads, and the computation of frame ``m`` wakes the ONU, so the first list
with the ONU awake is ``m + 1 <= P + L + 2``. The wake bound is

``first awake list - a <= 2^kd + L + 2`` frames

for a DBA cycle of ``L`` frames. It holds when the probe's data exceeds
``Wt`` (``Pz`` must leave room for more than ``Wt`` data units after the
XGEM header), the probe is placed, the lists from ``P`` to ``m`` are sent in
time, and the ONU has been in low power in every computation from frame ``P
- L + 1`` on. A status-reporting probe T-CONT wakes sooner by its report: the
report of the probe in frame ``P`` is new in the computation of frame ``P +
1`` or ``P + 2``, so the first awake list is at most ``P + 3``, or ``a + 2^kd
+ 3``.

A sleeping ONU is held to both bounds with ``2^ks`` in place of ``2^kd``,
for traffic that reaches it while it is aware and on the further condition
that it reads the bandwidth map of frame ``P``. No bound is given for traffic
that reaches a sleeping ONU while its receiver is off, because the ONU
decides when it next reads the map.

Guarantees in low power
~~~~~~~~~~~~~~~~~~~~~~~

The averaging window owes a T-CONT nothing for a computation in which it is
served in low power. For the limits of Averaging window, such a computation:

* adds nothing to the guarantee ``O``: it contributes no ``As``, and a fixed
  service that falls due in it is not among the ``n`` services,
* adds its probe's placed grant to ``O`` as well as to ``R``, so a probe is
  owed exactly what was placed,
* allows ``Pz`` under the maximum limit when the T-CONT is probed and 0
  otherwise, in place of that computation's ``hi - lo``, ``max(As, Pk)`` and
  fixed service.

A dozing forecast frame is checked as any forecast frame (see Guarantees with
forecasts). The carry terms ``c0`` and ``c1`` are unchanged, because the carry
waits through low power without ageing, and the carry age limit counts only
the computations that do not serve the T-CONT in low power. The commit check is unchanged and
charges every guaranteed ONU in full, because any ONU can wake in the next
frame.

Low-power registers and errors
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The per-port registers ``POWER`` and ``WAKE``, the counters ``PROBES`` and
``WAKES``, the interrupt ``IRQ.ONU_WAKE``, the mode and wake flag of table 4
and the probe bit of the SLA entry are given under Registers and Indirect
tables. ``POWER`` and ``WAKE`` go through the request snapshot. ``PROBES``
adds, when a computation finishes in time, the number of probes that its
placement pass placed with ``p > 0``. A list that misses its sync adds
nothing, while a list finished in time counts even if its sync then skips it
because the previous list still streams, or finds the port disabled. No pass is added and no computation is longer.

.. list-table:: Errors in low power
   :header-rows: 1

   * - Condition
     - Action
     - Reported as
   * - Mode value 3
     - write refused
     - bad command
   * - ONU in low power without a probe T-CONT
     - no probe
     - nothing
   * - Probe that finds no record, is deferred or trimmed to nothing, or is in
       a list that misses its sync
     - lost until the ONU's next probe frame
     - not counted in ``PROBES``
   * - Probe left unanswered
     - lost burst as the deframer reports it, PI already held
     - ``LOST_BURSTS``

SLA tables and commit
---------------------

Every T-CONT has an active and a shadow SLA entry. The engine reads only the
active one. You write the shadow entry and commit a set of ports.

Writing ``COMMIT`` with a port set starts the oversubscription check. The
clock cycle in which the later of the write's address and data handshakes
completes is cycle 0, ``COMMIT_PENDING.checking`` is high in cycles 1 to
``N - 1`` with ``N = NUM_PORTS x (ONUS_PER_PORT + 24)``, and the results, the arming and the
interrupts appear together in cycle ``N``. A ``COMMIT`` with an empty set
still runs the check.

The check charges every ONU that holds a guarantee its burst overhead. A
shadow entry is guaranteed when it is active and its fixed size or its
assured figure is above 0, and an ONU is guaranteed when at least one
guaranteed shadow entry of the port names it (the ONU field modulo
``ONUS_PER_PORT``). For each port of the set the
check takes the shadow sums of the active shadow entries (``fixed_sum`` of
fixed sizes, ``assured_sum`` of assured figures), the port's guarantee
capacity ``cap``, and the overhead ``OH``, the sum of ``OH_o`` over the
guaranteed ONUs, each charged its own shadow profile (see Profiles and the
commit). Without FEC, ``OH_o = gap_o + PLOAMU_o``.

* If ``fixed_sum + OH > cap`` the port's commit is refused: its bit in
  ``COMMIT_REFUSED`` and ``IRQ.COMMIT_REFUSED`` are set.
* Otherwise, if ``fixed_sum + OH + assured_sum > cap``, the pending scale is
  ``floor((cap - fixed_sum - OH) x 65536 / assured_sum)``, its bit in
  ``COMMIT_SCALED`` and ``IRQ.ASSURED_SCALED`` are set.
* Otherwise the pending scale is 65,536.

For example, with ``cap = 38880``, three guaranteed ONUs on profiles with
gaps of 100, 300 and 300 units and no FEC, ``fixed_sum = 30000`` and
``assured_sum = 10000`` on XGS-PON, ``OH = 112 + 312 + 312 = 736`` and the
pending scale is ``floor(8144 x 65536 / 10000) = 53372``.

A commit that passes the check at a capacity of at most ``FRAME`` holds in
every frame. The fixed grants, the scaled assured grants and the gap and
PLOAMu of each guaranteed ONU then fit in the frame together, so no burst
that carries a guarantee is deferred or trimmed. The check cannot see what
only the frame shows:

* a quiet window and its spill into the next frame, which shorten that frame,
* carry, which a deferral, a trimmed burst or a refused record leaves behind
  and the next frame grants on top of the guarantee,
* poll grants, which raise a T-CONT's guaranteed total to the poll size,
* the guaranteed record budget, which can refuse T-CONTs when a port has
  more guaranteed records than ``512 - SURPLUS_RESERVE``,
* the parity of assured figures that were scaled down, which the check
  charges unscaled.

Guaranteed units that do not fit for these reasons wait in the carry, and
those that the carry cap removes or that wait in it for a whole averaging
window are counted (see Guarantee drops and Averaging window). Lower
the capacity by the length of the quiet windows you plan if their frames
must hold every guarantee as well.

A port that is not refused is then armed. The first request of that port
whose frame opens a DBA cycle and whose sync comes after the arming takes the
commit. The snapshot takes the pending scale, which becomes the port's assured
scale at that sync, and when the computation starts the port's active and
shadow banks swap. A commit written in
the clock cycle of such a sync, or while the check runs, therefore waits for
the next boundary, while a boundary sync in cycle ``N`` itself takes the
commit. The computation's estimate pass copies every new active entry into
the new shadow bank.

From the commit write until the end of that copy, shadow writes to the port
answer busy, so the banks that take effect are the ones that were checked.
For a refused port the window ends with the check. Deactivation is still
accepted. A ``COMMIT`` write while a check runs is ignored. A second commit
of an armed port checks it again, and a refusal then disarms it.

Deactivation
~~~~~~~~~~~~

A deactivation command names the port, the local index and the alloc-ID
mapped to the index. It deletes the alloc-ID from the port's map, clears the
active bit in both SLA entries, takes the shadow entry out of the shadow sums
and the guaranteed ONUs if it was active, and clears the T-CONT state entry
to zero. An alloc-ID that is not in the map leaves the map unchanged, the
index is still deactivated and the result is map not found (4). An alloc-ID
mapped to another index is forbidden. A list already finished keeps the
T-CONT's grant, lists whose computation starts after the command has
finished do not have it, and a computation already running may go either
way. Descriptors for the old alloc-ID then count as unmapped. The next
activation of the index goes through the shadow bank and a commit, and its
first estimate pass finds invalid state and initializes it.

Registers
---------

Registers are 32 bits at 4-byte aligned addresses. An access to an address
that is not listed, or to the block of a port at or above ``NUM_PORTS``,
answers SLVERR (reads return 0). Writes to read-only registers are ignored
and answer OKAY. Write strobes are honoured on read-write registers; on
command and write-one-to-clear registers a byte whose strobe is low reads as
zero. The slave takes one write and one read at a time, back to back, and
holds ``awready``, ``wready`` and ``arready`` low while ``i_rst_n`` is low.
Address bits 1:0 are ignored. Arming a quiet window clears its ``applied``
and ``late`` bits.

.. list-table:: Global registers
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Fields
   * - 0x000
     - ID
     - RO
     - [31:16] 0x4351, [15:8] release major, [7:0] release minor. Release 1.3
       reads 0x4351_0103.
   * - 0x004
     - CONFIG0
     - RO
     - [1:0] variant, [12:8] ports
   * - 0x008
     - CONFIG1
     - RO
     - [10:0] T-CONTs per port, [24:16] ONUs per port
   * - 0x00C
     - STATUS
     - RO
     - [0] init done
   * - 0x010
     - IRQ_STATUS
     - W1C
     - [0] MISS, [1] OVERRUN, [2] FIFO_OVERFLOW, [3] COMMIT_REFUSED,
       [4] ASSURED_SCALED, [5] QUIET_LATE, [6] GUARANTEE_DROP,
       [7] FORECAST_LATE, [8] FORECAST_DROP, [9] ONU_WAKE
   * - 0x014
     - IRQ_ENABLE
     - RW
     - same bits, reset 0
   * - 0x018
     - OVERFLOW_STICKY
     - W1C
     - [15:0] descriptor queue overflow per port
   * - 0x01C
     - PROFILE_REFUSED
     - W1C
     - [15:0] a ``PROFILES`` write with an unsupported rate shift, per port
   * - 0x020
     - TBL_CMD
     - WO
     - [2:0] table, [5:4] operation, [11:8] port, [25:16] local index or ONU
   * - 0x024
     - TBL_STATUS
     - RO
     - [0] busy, [7:4] result of the last command, [8] a command was written
       while busy (cleared by the next accepted command)
   * - 0x030 to 0x03C
     - TBL_DATA0 to TBL_DATA3
     - RW
     - entry bits 31:0 to 127:96
   * - 0x040
     - COMMIT
     - WO
     - [15:0] port set
   * - 0x044
     - COMMIT_PENDING
     - RO
     - [15:0] ports checking or armed, [31] check running
   * - 0x048
     - COMMIT_REFUSED
     - RO
     - [15:0] result of each port's last check
   * - 0x04C
     - COMMIT_SCALED
     - RO
     - [15:0] result of each port's last check
   * - 0x050 to 0x05C
     - TBL_DATA4 to TBL_DATA7
     - RW
     - entry bits 159:128 to 255:224

Per-port parameter registers lie at ``0x100 + 0x40 x p``. They take effect at
the next sync of the port, through the request snapshot, except the profile
registers ``GAPS01``, ``GAPS23`` and ``PROFILES``, which are shadow figures
and take effect with the port's commit (see Profiles and the commit).

.. list-table:: Per-port parameters (offset from the port block)
   :header-rows: 1

   * - Offset
     - Name
     - Fields
     - Reset
   * - 0x00
     - PORT_CTRL
     - [0] enable, [5:4] CYCLE_LOG2
     - 0
   * - 0x04
     - SETPOINTS
     - [15:0] idle setpoint, U4.12
     - 0x0000_0080
   * - 0x08
     - GAINS
     - [15:0] Kp, [31:16] Ki, U4.12 (recommended values under PI update)
     - 0x0400_0400
   * - 0x0C
     - POLL
     - [15:0] poll size, [23:16] poll interval, [27:24] staleness limit
     - 0x0408_0000
   * - 0x10
     - GAPS01
     - [15:0] profile 0 gap, [31:16] profile 1 gap
     - 0
   * - 0x14
     - GAPS23
     - [15:0] profile 2 gap, [31:16] profile 3 gap
     - 0
   * - 0x18
     - GUARANTEE
     - [15:0] guarantee capacity, [25:16] SURPLUS_RESERVE
     - FRAME, 32
   * - 0x1C
     - QUIET_FRAME
     - [15:0] target frame
     - 0
   * - 0x20
     - QUIET_WINDOW
     - [15:0] start (at most ``FRAME``), [31:16] length; a write arms the
       window
     - 0
   * - 0x24
     - QUIET_STATUS
     - RO: [0] armed, [1] applied, [2] late (cleared by the next arming)
     - 0
   * - 0x28
     - FORECAST
     - [0] forecast enable, [5:4] SLOT_LOG2, [31:16] forecast overhead
       ``OH`` in units
     - 0
   * - 0x2C
     - SLOT_EPOCH
     - [15:0] frame number at which slot 0 starts
     - 0
   * - 0x30
     - PROFILES
     - profile ``k`` in bits ``4k+3:4k``: [1:0] rate shift, [2] FEC enable
     - 0
   * - 0x34
     - POWER
     - [15:0] probe size ``Pz`` in units (a write of 0 stores 1), [18:16]
       doze exponent ``kd``, [22:20] sleep exponent ``ks``
     - 0x0033_0008
   * - 0x38
     - WAKE
     - [15:0] wake threshold ``Wt`` in units
     - 0

The guarantee capacity bounds a port's guaranteed units per frame, burst
overhead included, and resets to the whole frame (see SLA tables and commit).
``FORECAST`` and ``SLOT_EPOCH`` do not go through the snapshot. The
forecast intake reads them when it checks a record (see Forecasts).

Per-port counters lie at ``0x800 + 0x40 x p``. They are 32 bits, wrap, and
are read-only except ``LATENCY_MAX``, which a write clears.

.. list-table:: Per-port counters (offset from the counter block)
   :header-rows: 1

   * - Offset
     - Name
     - Counts or holds
   * - 0x00
     - MISSES
     - empty lists sent for a requested list, and replaced requests
   * - 0x04
     - OVERRUNS
     - lists skipped because the previous one was still streaming
   * - 0x08
     - FIFO_OVERFLOWS
     - descriptors dropped at a full queue
   * - 0x0C
     - UNMAPPED
     - allocations and DBRu reports of unknown alloc-IDs
   * - 0x10
     - HEADER_ERRORS
     - descriptors with a header error
   * - 0x14
     - LOST_BURSTS
     - lost descriptors
   * - 0x18
     - CRC_ERRORS
     - DBRu reports with a CRC error
   * - 0x1C
     - DEFERRED_BURSTS
     - bursts deferred by the layout
   * - 0x20
     - LATENCY_LAST
     - latency of the last finished computation
   * - 0x24
     - LATENCY_MAX
     - largest latency since reset or the last write
   * - 0x28
     - GRANTED_UNITS
     - granted units of the last finished list
   * - 0x2C
     - CAPACITY_UNITS
     - capacity units of the last finished list
   * - 0x30
     - ASSURED_SCALE
     - [16:0] assured scale in force
   * - 0x34
     - FRAME_NUMBER
     - [15:0] frame counter
   * - 0x38
     - GUARANTEE_DROPS
     - dropped guaranteed units (see Guarantee drops)

The per-port utilization registers at ``0xC00 + 0x40 x p`` are given under
Statistics.

Interrupt status bits are set by their event (MISS, OVERRUN and
FIFO_OVERFLOW by any port) and cleared by writing one.

Indirect tables
---------------

You reach a table entry by writing its data to ``TBL_DATA0..7`` (for a
write) and then ``TBL_CMD``. ``TBL_STATUS.busy`` is high until the command
has finished, then the result code tells the outcome and a read leaves the
entry in ``TBL_DATA0..7``, zero-extended. Writes to ``TBL_DATA0..7`` while a
command runs are ignored. When several results apply, the first of init
busy, bad command, fixed size above the limit and commit window busy is
given, and channel held comes after fixed size above the limit and before
commit window busy. A command takes at most 128 clock cycles.

.. list-table:: Tables and operations
   :header-rows: 1

   * - Table
     - Operation 0
     - Operation 1
     - Operation 2
     - Entry
   * - 0 SLA shadow
     - read
     - write
     - 
     - SLA entry
   * - 1 SLA active
     - read
     - 
     - 
     - SLA entry
   * - 2 T-CONT state
     - read
     - 
     - 
     - state entry
   * - 3 alloc-ID map
     - lookup
     - insert
     - delete
     - DATA0 [13:0] alloc-ID (GPON ignores bits 13:12). A lookup writes
       DATA0 alone: bits 13:0 keep the alloc-ID as written, [25:16] take the
       index and [31] found (both 0 when nothing is found, with result 4), and
       the other bits are 0. ``TBL_DATA1..7`` keep their values. The insert
       takes the index from ``TBL_CMD``.
   * - 4 ONU config
     - read
     - write
     - write mode
     - DATA0 [1:0] shadow profile index, [2] PLOAM request, [5:4] active
       profile index (read only), [9:8] mode, [12] wake flag (read only);
       operation 2 writes the mode alone
   * - 5 deactivate
     - 
     - deactivate
     - 
     - DATA0 [13:0] alloc-ID
   * - 6 statistics
     - read
     - read and clear
     - 
     - statistics entry (see Statistics)

.. list-table:: Result codes
   :header-rows: 1

   * - Code
     - Meaning
   * - 0
     - done
   * - 1
     - busy: init sweep running, or a shadow write to a port inside its
       commit window; nothing was done
   * - 2
     - map full: both buckets and the stash are full
   * - 3
     - map duplicate: the alloc-ID is already mapped
   * - 4
     - map not found
   * - 5
     - fixed size above ``MAX_GRANT``; nothing was written
   * - 6
     - bad command: unknown table or operation, port or index out of range,
       or a channel at or above ``FORECAST_CHANNELS`` with its valid bit set
   * - 7
     - channel held: the shadow write would make the entry active with a
       channel that another active shadow entry of the port holds; nothing
       was written

The SLA entry is the packed record below, bit 0 in ``TBL_DATA0[0]``.

.. list-table:: SLA entry
   :header-rows: 1

   * - Bits
     - Field
   * - 7:0
     - surplus weight
   * - 23:8
     - maximum, units per frame
   * - 39:24
     - non-assured, units per frame
   * - 55:40
     - assured, units per frame
   * - 71:56
     - fixed size, units per service
   * - 74:72
     - fixed interval minus one (1 to 8 frames)
   * - 75
     - status-reporting
   * - 83:76
     - ONU
   * - 97:84
     - alloc-ID
   * - 98
     - active
   * - 99
     - channel valid
   * - 105:100
     - forecast channel
   * - 106
     - probe

.. list-table:: T-CONT state entry
   :header-rows: 1

   * - Bits
     - Field
   * - 15:0
     - last grant
   * - 19:16
     - DBRu age
   * - 23:20
     - DBRu sequence
   * - 47:24
     - best-effort deficit, signed S15.8
   * - 71:48
     - non-assured deficit, signed S15.8
   * - 87:72
     - carry
   * - 90:88
     - fixed countdown
   * - 106:91
     - demand
   * - 130:107
     - integral, U16.8
   * - 131
     - valid
   * - 147:132
     - unserved
   * - 155:148
     - poll countdown
   * - 179:156
     - remaining reported occupancy, in units
   * - 199:180
     - units granted in the running DBA cycle
   * - 201:200
     - ``caution``
   * - 202
     - ``probe``
   * - 203
     - ``fresh``
   * - 206:204
     - carry age
   * - 222:207
     - forecast backlog ``B``
   * - 223
     - ``fc_last``
   * - 224
     - ``fc_cycle``
   * - 225
     - ``fc_edge``
   * - 227:226
     - ``rate_shift``
   * - 228
     - ``rescale_hold``
   * - 229
     - ``lp_last``
   * - 230
     - ``lp_prior``
   * - 231
     - ``lp_cycle``
   * - 232
     - ``awake_cycle``
   * - 233
     - ``lp_edge``
   * - 249:234
     - ``epoch_mean``
   * - 254:250
     - ``epoch_count``
   * - 255
     - ``low``

The alloc-ID map of a port holds two halves of ``TCONTS_PER_PORT / 4``
four-way buckets and an 8-entry stash. An insert goes to the emptier of the
alloc-ID's two buckets (bucket 0 on a tie), then to the stash, and moves no
resident entry. With random distinct alloc-IDs every port reaches its full
population; the capacity figures are measured by the map's unit test.

An ONU's PLOAM request stays set until you clear it, and every burst of the
ONU carries the PLOAMu while it is set. The estimate pass and the layout read
the request, so a change takes effect in the next computation whose estimate
pass has not started. A write of table 4 (operation 1) writes the shadow
profile index and the PLOAM request together, and answers busy inside the
port's commit window without writing either. Operation 2 writes the mode from
``DATA0[9:8]`` and clears the wake flag, and leaves the other fields as they
are. It is refused with bad command for the value 3 and is never busy for a
commit window (see ONU doze and cyclic sleep).

Where requests meet
-------------------

Where a row below counts clock cycles, cycle 0 is the clock cycle in which
the later of the register write's address and data handshakes completes, as
for ``COMMIT``.

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - Shadow write and copy-back of the same port
     - the write answers busy
   * - Table access and the engine's pass on the same entry
     - the access waits until the entry is written back, then takes effect;
       the pass never overwrites it
   * - Map update and lookup of the same alloc-ID in one clock cycle
     - the lookup sees the old or the new mapping, never a mix
   * - ``COMMIT`` write in the clock cycle of a DBA-cycle boundary sync
     - the commit waits for the next boundary
   * - Quiet window armed in the clock cycle of its sync
     - late, not applied
   * - Write to ``GUARANTEE`` of a port while a commit check runs
     - the check of that port uses the old or the new value
   * - Write to ``GAPS01``, ``GAPS23`` or ``PROFILES`` of a port while a
       commit check runs
     - a write in cycle 0 of the check or before counts for this commit, a
       later one waits for the next commit
   * - Two updates of one observation entry in flight
     - both are summed
   * - Sync and a finished computation of the same port in one clock cycle
     - the list counts as finished in time
   * - Deactivation and a running computation of its port
     - the computation may keep or drop the grant; later ones drop it
   * - Sync while the previous list streams
     - the new list is skipped, ``OVERRUNS`` counts it
   * - State table read during a computation of its port
     - returns the entry as before the estimate pass, after it, or after
       the placement pass
   * - Statistics read, or read and clear, and the estimate pass on the same
       entry
     - the command waits while the pass holds the entry, so it returns the
       entry with all of that pass's units or none of them; after a read and
       clear that returned none, they are in the cleared entry
   * - DBRu report in the clock cycle the estimate pass reads its T-CONT's
       report entry
     - the pass sees the entry before or after the report; a report it does
       not see is new in the next estimate pass of the port
   * - DBRu report across a deactivation and reactivation of its T-CONT
     - a report looked up before the map delete is stored, later ones count
       in ``UNMAPPED`` until the alloc-ID is mapped again; the first estimate
       pass after the reactivation adopts the entry's sequence, so no report
       from before that pass is used
   * - DBRu report during the init sweep
     - ignored and not counted
   * - DBRu report and descriptor lookups of one port in one clock cycle
     - both are served, the report first and the descriptor's one clock cycle
       later; neither is lost
   * - Forecast share and a sync of its port around its calendar write
     - the share is placed against the counter in the clock cycle of its
       write, the sync counting first; a record taken within 64 clock cycles
       before a sync can land on either side of it
   * - Forecast record for a channel whose binding ends (deactivation or
       commit) before the next estimate pass of the port
     - written while the binding table still holds the channel, and cleared
       with the channel's entries at the end of that pass
   * - Commit that binds a channel
     - records are refused as unbound until the end of the first estimate
       pass of the commit's computation; that computation reads no forecast
       for the new binding
   * - Commit that changes ``As`` or ``hi`` of a T-CONT with forecasts
     - the forecast frames of the commit's computation on use the new
       figures; a PI hold applies the new clamps
   * - Forecasts disabled while a computation of the port runs
     - T-CONTs read before the change may see their forecasts, later ones
       do not; every entry of the port is then cleared
   * - Forecast record while the port's entries are being cleared after a
       disable
     - refused while the port stays disabled; after it is enabled again, the
       record waits until the clear ends
   * - Mode write and the start of a computation of its port
     - the computation takes the old or the new mode, the same for all of its
       T-CONTs
   * - Table 4 command and a wake of the same ONU
     - the command reaches the ONU's entry in cycle 2. A read returns the
       wake flag with every wake up to cycle 1. A mode write takes effect in
       cycle 2: a wake in cycle 2 is lost and not counted, the write clears
       the flag of an earlier wake, and a later wake sets the flag again
   * - ``IRQ_STATUS`` clear of ``ONU_WAKE`` and a wake
     - a wake that sets a clear flag in clock cycle ``w`` sets ``ONU_WAKE``
       and counts in ``WAKES`` in cycle ``w + 2``, and ``o_irq`` follows in
       cycle ``w + 3``. The clear takes effect in cycle 0 and a bit set in
       that cycle stays set, so the clear removes ``ONU_WAKE`` for a wake in
       cycle -3 or earlier and not for a later one
   * - Mode write or wake during a computation of the ONU's port
     - the computation keeps the modes and flags it took at its start; the
       next computation takes the new ones
   * - Commit and a mode change of the same port
     - independent: the mode applies from the next computation, the commit
       at its boundary; the probe bit takes effect with the commit
   * - Deactivation of a probe T-CONT while its ONU is in low power
     - the ONU's probes stop with the deactivation, as its grants do
   * - Reset during forecast traffic
     - the queue, every calendar entry, every binding and every backlog are
       emptied; records are not taken until the init sweep ends

Reset and init
--------------

While ``i_rst_n`` is low every register returns to its reset value, every
stream is idle (``o_list_valid`` low) and no AXI channel accepts a transfer.
Reset makes every ONU awake with its wake flag clear. After reset the init
sweep clears every valid bit, counter and accumulator in
RAM. It ends within ``max(TCONTS_PER_PORT x NUM_PORTS / 4, 32 x
FORECAST_CHANNELS) + 64`` clock cycles,
and ``STATUS.init_done`` goes high. Until then syncs, descriptors and reports
are ignored and table commands answer busy. Register reads and writes work
from the first clock cycle after reset. A reset ends a list in flight without
its last beat and drops any AXI access in progress with its response, so
reset the framer and the AXI master with the block.

Known limits
------------

The sequence number has 4 bits. If 16 reports of one T-CONT are accepted
between two estimate passes of its port, the entry's sequence comes back to
``dbru_seq`` and the last of them is not seen as new. An ONU sends a report
only in an allocation with the DBRu flag, one per T-CONT and frame, so this
cannot happen while the port is enabled.

When the free records cannot serve every T-CONT that needs one in a frame,
the T-CONTs without a guaranteed record take them in turn, one taking every
``P`` frames, where ``P`` is the number of T-CONTs taking turns over the
free records of a frame. Each taking holds the credit of about ``P`` frames,
so over a window of ``N`` DBA cycles of one frame such a T-CONT's surplus can
differ from its weight share by up to about ``P / (2N)`` of that share. The
difference is near 0 when ``N`` is a multiple of ``P``.
