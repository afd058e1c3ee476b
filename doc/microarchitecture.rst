Casiquiare-DBA microarchitecture
================================

The block is split into the units below. Each unit has one module, and the
top level ``cq_dba_top`` connects them by name. Types, records and fixed
latencies are in ``cq_pkg``. This document gives the ports and protocols
between units; the behaviour seen outside is in the interface specification.

.. list-table::
   :header-rows: 1

   * - Module
     - Instances
     - Job
   * - ``cq_regs``
     - 1
     - global registers, address decode, read mux, interrupts, table access engine
   * - ``cq_axil_slave``
     - 1 (in ``cq_regs``)
     - AXI4-Lite channel handshakes, address capture, responses
   * - ``cq_port_regs``
     - per port (in ``cq_regs``)
     - per-port parameters, counters, quiet window status
   * - ``cq_channel_owners``
     - 1 (in ``cq_regs``)
     - owner of each port's forecast channels in the shadow bank
   * - ``cq_sla_ctrl``
     - 1
     - commit check control, commit window, pending profile sets
   * - ``cq_sla_sums``
     - 1 (in ``cq_sla_ctrl``)
     - shadow sums, ONU sums and shadow profile indices, their RAMs and init sweep
   * - ``cq_sla_check``
     - 1 (in ``cq_sla_ctrl``)
     - commit check walk, charges, total, compare and division
   * - ``cq_sla_charge``
     - 1 (in ``cq_sla_check``)
     - burst overhead of one guaranteed ONU, pipelined
   * - ``cq_sla_table``
     - per engine
     - active and shadow SLA banks, even and odd halves
   * - ``cq_allocmap``
     - per port
     - two-choice hashed alloc-ID map
   * - ``cq_burst_acct``
     - per port
     - descriptor queue, allocation tracking, observation updates
   * - ``cq_dbru_intake``
     - per port
     - report lookup, CRC filter, report store, shared map lookup port
   * - ``cq_obs_store``
     - per port
     - two observation banks with read-modify-write
   * - ``cq_frame_seq``
     - 1
     - frame counters, request snapshots and queues, latency
   * - ``cq_engine``
     - 2
     - the engine's units and their wiring
   * - ``cq_state_store``
     - per engine
     - T-CONT state and scratch RAMs, even and odd halves, write-back select
   * - ``cq_land_queues``
     - per engine
     - landing of pass reads and the queues that hold them for their stage
   * - ``cq_slot_access``
     - per engine
     - slot decode, SLA table port, slot read data return
   * - ``cq_list_stage``
     - per engine
     - list write register, record count, deferred count and capacity
   * - ``cq_est_pipe``, ``cq_round_pipe``, ``cq_place_pipe``
     - per engine
     - estimate pass, surplus rounds and placement pass pipelines of the engine
   * - ``cq_pass_ctrl``
     - per engine
     - computation sequence, pass counters, pointers, quantum divider, slot arbiter
   * - ``cq_pi_lane``, ``cq_pi_multiply``, ``cq_pi_gain_multiply``
     - per engine
     - per-T-CONT figures and PI update, the lane's three multipliers of 16
       by 16 bits and its error products
   * - ``cq_rescale``
     - per engine (in ``cq_est_pipe``)
     - rate-change rescale of the T-CONT state in the 25G/50G variant
   * - ``cq_dbru_demand``
     - per engine
     - report sequence and age, demand of status-reporting T-CONTs, rate freeze
   * - ``cq_guar_alloc``
     - per engine
     - fixed and assured grants, probes, record budget
   * - ``cq_power_gate``
     - per engine (in ``cq_est_pipe``)
     - low-power service, probes, wakes and low-power flags of the estimate
       pass
   * - ``cq_fc_need``
     - per engine (in ``cq_est_pipe``)
     - calendar reads and answer queue, forecast need, lack, kept backlog and
       dropped units of the estimate pass
   * - ``cq_est_charge``, ``cq_est_sums``
     - per engine (in ``cq_est_pipe``)
     - the ONU's charges and modes, and the estimate pass's records taken,
       weight sums and dropped guaranteed units
   * - ``cq_surplus_alloc``
     - per engine
     - surplus round pipeline, remaining capacity and free records
   * - ``cq_surplus_share``, ``cq_surplus_predict``, ``cq_surplus_decide``
     - per engine (in ``cq_surplus_alloc``)
     - the logic of its share stages, its predicted totals and its decision
   * - ``cq_surplus_fit``
     - per engine (in ``cq_surplus_alloc``)
     - fit of a large shortfall, in four clock cycles
   * - ``cq_surplus_update``
     - per engine (in ``cq_surplus_alloc``)
     - the T-CONT's new figures after its grant
   * - ``cq_onu_totals``
     - per engine (in ``cq_surplus_alloc``)
     - each ONU's data total and flags, the estimate pass's charges
   * - ``cq_charge_calc``
     - 2 per engine
     - FEC costs and codeword room of a data total, two stages
   * - ``cq_codeword_div``
     - 
     - division by a constant codeword size, exact reciprocal multiply in
       signed digits with a carry-save tree and a parallel-prefix carry
   * - ``cq_burst_packer``
     - per engine
     - ONU work table and its read port, placement hookup
   * - ``cq_packer_config``, ``cq_packer_acc``
     - per engine (in ``cq_burst_packer``)
     - ONU config table and view, accumulate stages
   * - ``cq_burst_layout``, ``cq_burst_trim``
     - per engine (in ``cq_burst_packer``)
     - burst layout walk, fit of a trimmed burst with FEC
   * - ``cq_stats``
     - per engine
     - per-T-CONT granted, used and idle counters, port sums
   * - ``cq_burst_place``
     - per engine
     - record placement inside the packer
   * - ``cq_fec_divmod``
     - 3 per engine (in ``cq_burst_packer``)
     - division by a constant codeword size, with a correction step
   * - ``cq_list_buf``
     - per port
     - double-buffered list and record stream
   * - ``cq_forecast``
     - 1
     - forecast intake, per-port calendars, bindings and clears, engine reads
   * - ``cq_ram_1rw``, ``cq_ram_1r1w``
     - 
     - RAM wrappers, two-cycle registered read
   * - ``cq_fifo``, ``cq_div_serial``, ``cq_alloc_hash``
     - 
     - FIFO, radix-2 serial divider, the two map hashes
   * - ``cq_init_sweep``
     - 
     - reset init sweep counter

Conventions
-----------

Every unit has ``i_clk`` and ``i_rst_n``. Per-port buses are packed arrays
with port 0 in the low bits. A "pulse" is high for one clock cycle. Unless a
handshake is named, a valid signal is taken in the clock cycle it is high.
Engine ``e`` owns ports ``e x PPE`` to ``e x PPE + PPE - 1`` with ``PPE =
NUM_PORTS / 2``. An engine-local T-CONT index is ``{port in engine, local
index}``. Every RAM wrapper returns read data exactly ``RAM_LATENCY`` (2)
clock cycles after the read, already registered, and takes one access per
clock cycle. A read of ``cq_ram_1r1w`` in the clock cycle of a write to the
same word returns the old word.

Every unit that owns RAM runs its own init sweep after reset and raises
``o_init_done`` at its end. ``cq_state_store``, ``cq_stats`` and
``cq_dbru_intake`` count their sweep with ``cq_init_sweep``. The top level
ANDs them, ``cq_regs`` and ``cq_forecast`` included, into ``init_done``,
which goes to ``cq_regs``, ``cq_frame_seq``, ``cq_burst_acct`` and
``cq_dbru_intake``.

Register file
-------------

``cq_regs`` holds the registers of the interface specification and the
counters. ``CONFIG0`` reads the variant in bits 1:0, and ``PROFILE_REFUSED``
keeps one sticky bit per port, set by a refused ``PROFILES`` write and
cleared by a write of one. A refusal in the clock cycle of the clearing
write wins. It takes per-port event pulses (``cq_port_events_t``) and counts
them. It drives ``o_port_cfg[P]`` (``cq_port_cfg_t``), ``o_guar_cap[P]`` and
``o_quiet[P]`` (``cq_quiet_t``), and takes ``i_quiet_applied[P]`` and
``i_quiet_late[P]`` pulses, which disarm the window and set its status. An
arming write in the same clock cycle as such a pulse wins. It drives
``o_fc_cfg[P]`` (``cq_fc_cfg_t``) to ``cq_forecast`` straight from
``FORECAST``, ``SLOT_EPOCH`` and ``PORT_CTRL.enable``, so a write reaches the
intake in the next clock cycle, and takes the intake's ``i_fc_events[P]``
(``cq_fc_events_t``) pulses into the forecast counters. A late share or any
refusal raises ``IRQ.FORECAST_LATE``.

``cq_regs`` reaches the bus through ``cq_axil_slave``, which takes write
address and data in either order, captures them, and hands the register map
one request at a time. A request is answered in the clock cycle it is made,
and the endpoint registers the answer into its AXI4-Lite response in the next
clock cycle. A write request is made in the clock cycle both halves of the
write are present. A read request is made one clock cycle after the read
address is taken, so ``RVALID`` rises two clock cycles after ``ARVALID`` and
``ARREADY`` meet. An unmapped word answers with an error, which the endpoint
turns into ``SLVERR`` with zero read data. The endpoint holds its readies low
while a response is waiting, so requests of one kind are never made in two
consecutive clock cycles.

.. list-table:: Register requests of ``cq_axil_slave``
   :header-rows: 1

   * - Signal
     - Dir (endpoint)
     - Meaning
   * - ``o_write_valid``
     - out
     - pulse, one write request
   * - ``o_write_addr``
     - out
     - byte address, ``ADDR_W`` (12) bits, valid with ``o_write_valid``
   * - ``o_write_data``, ``o_write_strb``
     - out
     - ``DATA_W`` (32) bits of data and their byte strobes
   * - ``i_write_error``
     - in
     - the address is unmapped, in the clock cycle of the request
   * - ``o_read_valid``
     - out
     - pulse, one read request
   * - ``o_read_addr``
     - out
     - byte address, valid with ``o_read_valid``
   * - ``i_read_data``
     - in
     - read word, in the clock cycle of the request
   * - ``i_read_error``
     - in
     - the address is unmapped, in the clock cycle of the request

Each ``cq_port_regs`` holds its port's shadow profile set (``GAPS01``,
``GAPS23`` and ``PROFILES``) and its active set. A ``PROFILES`` write whose
merged word, after the byte strobes, holds a rate shift above
``rate_shift_max(VARIANT)`` writes nothing and pulses ``o_profile_refused``.
The shadow set goes to ``cq_sla_ctrl`` for the commit check. The active set
drives ``o_port_cfg[P].gap``, ``.shift`` and ``.fec`` and resets to gap 0,
shift 0 and FEC off. It takes ``i_pending_*`` in the clock cycle of
``i_commit_taken``, so from the clock cycle after the sync that takes the
commit. The snapshot of that sync already holds the pending set, because
``cq_frame_seq`` selects it itself (see Frame sequencer).

Each ``cq_port_regs`` also holds ``POWER`` and ``WAKE``, which drive
``o_port_cfg[P].probe_size``, ``.doze_log2``, ``.sleep_log2`` and
``.wake_threshold`` and reach the engines through the snapshot. A ``POWER``
write whose merged probe size, after the byte strobes, is 0 stores 1.

The list figures of both engines (``i_list_done``, ``i_list_port``,
``i_list_granted``, ``i_list_capacity``, ``i_list_dropped`` and the deferred
count) are registered once inside ``cq_regs``, with the port they hit
already decoded, so the counters take them two clock cycles after the
engine's done. ``i_list_dropped`` (32 bits) adds to ``GUARANTEE_DROPS`` and
raises ``IRQ.GUARANTEE_DROP`` when it is above 0. ``i_list_fc_dropped`` (32
bits) adds to ``FC_DROPPED_UNITS`` and raises ``IRQ.FORECAST_DROP`` in the
same way. Both counters add the figure in two halves of 16 bits, the upper
half formed for both carries in, because a 32-bit carry chain behind the
list's hit left too little of the clock cycle. A write to ``LATENCY_MAX``
clears it in the next clock cycle, and a latency that arrives in the clock
cycle of the write is kept. ``i_list_probes`` (``COUNT_W`` bits) adds to
``PROBES`` in the same way, but only when the done comes with
``i_list_in_time`` (the sequencer's ``o_done_in_time``), and raises nothing.

The port events (``cq_port_events_t``) and the replaced requests are
registered once inside ``cq_regs`` too, so every event counts and raises its
interrupt one clock cycle after its pulse. The wakes of both engines
(``i_wake_event[2]`` with ``i_wake_port[2]``, the port in the engine) are
registered in the same way with the port they hit decoded, so two engines
can wake ONUs of two ports in one clock cycle. Each counts in its port's
``WAKES`` and sets ``IRQ.ONU_WAKE``. A miss, an overrun and a replaced
request come straight from the frame sync inputs, and with the counters'
carry chains behind them they left too little of the clock cycle.

Each port's parameter, counter and utilization registers are held in its own
``cq_port_regs``. ``cq_regs`` decodes the address, hands the port its write
strobes, and selects the read word from the three views the port returns. The
word offsets of the three blocks are named in ``cq_pkg``.

.. list-table:: Ports of ``cq_port_regs``
   :header-rows: 1

   * - Signal
     - Dir (port)
     - Meaning
   * - ``i_write_param``, ``i_write_counter``
     - in
     - pulse, a mapped write to this port's parameter or counter block
   * - ``i_write_word``
     - in
     - word offset in the block, ``REG_OFFSET_W`` (4) bits
   * - ``i_write_mask``, ``i_write_bits``
     - in
     - byte-strobe mask and the masked write data, 32 bits each
   * - ``i_events``, ``i_replaced``
     - in
     - the port's event pulses (``cq_port_events_t``) and replaced request
   * - ``i_latency_valid``, ``i_latency``
     - in
     - a latency of 32 bits for ``LATENCY_LAST`` and ``LATENCY_MAX``
   * - ``i_frame_number``, ``i_assured_scale``
     - in
     - live values read through ``FRAME_NUMBER`` and ``ASSURED_SCALE``
   * - ``i_quiet_applied``, ``i_quiet_late``
     - in
     - pulse, the sequencer applied the armed window or found it late
   * - ``i_deferred_hit``, ``i_deferred_count``
     - in
     - registered deferred count of the port's engine, and that it is this port's
   * - ``i_list_hit``
     - in
     - registered list done of the port's engine, and that it is this port's
   * - ``i_list_granted``, ``i_list_capacity``, ``i_list_dropped``
     - in
     - registered list figures of the port's engine, 32 bits each
   * - ``i_list_opens``, ``i_list_used``, ``i_list_idle``
     - in
     - the list opened a DBA cycle, and its used and idle words
   * - ``i_list_fc_dropped``
     - in
     - registered dropped forecast units of the port's engine, 32 bits
   * - ``i_probes_hit``, ``i_list_probes``
     - in
     - registered list done in time that is this port's, and the probe count
       of the port's engine
   * - ``i_wake_hit``
     - in
     - registered wake of an ONU of this port, pulse
   * - ``i_fc_events``
     - in
     - the port's forecast event pulses (``cq_fc_events_t``)
   * - ``i_commit_taken``
     - in
     - pulse, the sync that takes the port's commit
   * - ``i_pending_gap``, ``i_pending_shift``, ``i_pending_fec``
     - in
     - the port's pending profile set, four gaps, rate shifts and FEC enables
   * - ``o_shadow_gap``, ``o_shadow_shift``, ``o_shadow_fec``
     - out
     - the port's shadow profile set as written
   * - ``o_profile_refused``
     - out
     - pulse, a ``PROFILES`` write was refused
   * - ``o_port_cfg``, ``o_guar_cap``, ``o_quiet``, ``o_fc_cfg``
     - out
     - the port's parameters, as ``cq_regs`` drives them out, with the active
       profile set
   * - ``o_param_view``, ``o_counter_view``
     - out
     - ``REG_BLOCK_WORDS`` (16) read words of each block, zero where unmapped
   * - ``o_util_view``
     - out
     - ``UTIL_WORDS`` (11) read words of the utilization block

The table access engine runs one command at a time and answers busy while
``init_done`` is low. It reaches the other units through these ports.

.. list-table:: Engine slot, one per engine
   :header-rows: 1

   * - Signal
     - Dir (regs)
     - Meaning
   * - ``o_slot_req``
     - out
     - held high until ``i_slot_done``
   * - ``o_slot_op``
     - out
     - ``cq_slot_op_e``: SLA read, SLA write, state read, state write,
       statistics read, take and clear
   * - ``o_slot_shadow``
     - out
     - SLA access to the shadow bank (else active)
   * - ``o_slot_index``
     - out
     - engine-local T-CONT index
   * - ``o_slot_wdata``
     - out
     - ``TABLE_DATA_W`` (256) bits, SLA or state entry in the low bits
   * - ``i_slot_done``
     - in
     - pulse, the access is complete
   * - ``i_slot_rdata``
     - in
     - read entry, valid with ``i_slot_done``

The engine grants a slot within 16 clock cycles and at most one in 16, and
holds it while the entry lies between read and write-back in a pass. A
shadow write first reads the old entry through a slot, then writes, then
sends the sum update. A deactivation is: map delete, active SLA read and
write with ``active`` clear, shadow SLA read and write with ``active`` clear
(and its sum update), state write of all zeros. A map error on the delete is
reported and the rest still runs. A statistics read is one read slot. A read
and clear is a take slot, which reads the entry and holds a clear of it, then a
clear slot of the same entry.

The table engine keeps the forecast channel bindings of the shadow bank in
``cq_channel_owners``, a ``cq_ram_1rw`` of ``NUM_PORTS x FORECAST_CHANNELS``
words at ``{port, channel}``, each a bound bit and the owner's local index.
Its init sweep of one word per clock cycle gives ``cq_regs``'s
``o_init_done``, and commands answer busy until it ends. A shadow write
whose port, index and channel lie within the build reads the word of its
new channel in the check's clock cycle and decides channel held, then
commit window busy, two clock cycles later, before it reads the old entry.
A command that the check refuses as bad reaches neither this table nor any
slot, map, ONU or sum port, so every request carries a port, index and
channel within the build. The port and index of every request after the
check are asserted. An accepted write clears the old entry's binding in the
clock cycle of its slot write request and sets the new one at the slot's
done, so the two writes never meet and a rewrite of the same channel ends
bound. The shadow clear of a deactivation clears the binding of the entry it
clears. The commit's copy into the new shadow bank writes the entries that
the shadow bank already held, so it leaves the table as it is.

.. list-table:: Map update, shared buses with one request line per port
   :header-rows: 1

   * - Signal
     - Dir (regs)
     - Meaning
   * - ``o_map_req[P]``
     - out
     - held high until that port's ``i_map_done``
   * - ``o_map_op``
     - out
     - ``cq_map_op_e``
   * - ``o_map_alloc_id``
     - out
     - 14 bits
   * - ``o_map_index``
     - out
     - local index for an insert
   * - ``i_map_done[P]``
     - in
     - pulse
   * - ``i_map_status[P]``
     - in
     - ``cq_map_status_e``, valid with done
   * - ``i_map_index[P]``
     - in
     - index found by a lookup, valid with done

The sum update to ``cq_sla_ctrl`` is one pulse ``o_sum_valid`` with
``o_sum_port`` and the old and new entry's figures, ``o_sum_sub_*`` and
``o_sum_add_*``: a fixed size and an assured figure (zero for an inactive
entry), an ONU, and a guaranteed flag (active with a fixed size or an
assured figure above 0). A shadow write sends the entry it read and the one
it writes, a deactivation the shadow entry it clears and an empty new entry.
Two sum updates are always at least four clock cycles apart, because each
takes a slot read and a slot write. ``i_shadow_busy[P]`` from
``cq_sla_ctrl`` refuses shadow writes.

ONU config lives in the packer. The table engine writes it with
``o_onu_we[2]``, ``o_onu_addr`` (``{port in engine, ONU}``) and
``o_onu_wdata`` (``cq_onu_cfg_t``), and reads it with ``o_onu_re[2]`` and
``i_onu_rdata[2]``, valid one clock cycle after the read. A write of
operation 1 carries ``shadow_profile`` and ``ploam_request`` from
``TBL_DATA0`` bits 1:0 and 2, with ``o_onu_mode`` low, and the packer keeps
the active index, the mode and the wake flag. A read returns
``shadow_profile`` in bits 1:0, ``ploam_request`` in bit 2, ``profile`` in
bits 5:4, ``mode`` in bits 9:8 and ``wake`` in bit 12. A write of operation
1 of a port whose ``i_shadow_busy`` is high in the check's clock cycle
answers busy and writes nothing. An accepted write also pulses
``o_index_valid`` with ``o_index_port``, ``o_index_onu`` and
``o_index_profile`` to ``cq_sla_ctrl`` in the clock cycle of the ONU write,
one clock cycle after the busy check. The command then ends two clock cycles
later, so index and sum updates stay four clock cycles apart.

A mode write (operation 2) is checked as a write of operation 1 for the
port and the ONU, answers bad command for ``TBL_DATA0`` bits 9:8 at 3, and
ignores ``i_shadow_busy``. It raises ``o_onu_we`` with ``o_onu_mode``
(one bit, shared by both engines) high and ``o_onu_wdata.mode`` from bits
9:8, sends no index update, and takes as long as a write of operation 1.

SLA control
-----------

``cq_sla_ctrl`` runs the commit check and holds the commit window. Its
``cq_sla_sums`` keeps ``fixed_sum`` (26 bits) and ``assured_sum`` (26 bits)
per port in flops. Per ONU it keeps the sum ``S_o`` of the fixed sizes and
assured figures of the ONU's guaranteed shadow entries and the ONU's shadow
profile index. They lie in one ``cq_ram_1rw`` per port of ``ONUS_PER_PORT /
2`` words, two ONUs to a word, each lane a 2-bit index and a sum of
``$clog2(TCONTS_PER_PORT) + 17`` bits, wide enough for every T-CONT of the
port at its largest figures. An ONU is guaranteed when its sum is above 0,
because every guaranteed entry adds a fixed size or assured figure above 0.
The RAMs run their init sweep together, one word per clock cycle, and
``o_init_done`` joins the other units' at the top level.

A sum update (``i_sum_*``, the table engine's fields) is registered with the
port's sums. The change is added in the next clock cycle and registered, and
the port sums take the result, clamped to their range, in the clock cycle
after. The next update comes four clock cycles later at the earliest, so it
reads the sums written. The ONU sums take a
read-modify-write of at most two words: the first word (the old entry's ONU,
or the new entry's when the old entry is not guaranteed) is read in the clock
cycle of the update, the new entry's two clock cycles later, and each is
written back three clock cycles after its read. Old and new ONUs in one word
share one operation, and the same ONU on both sides adds the difference. The
operation carries the two entries' sums of fixed size and assured figure, and
nets them into each lane's change in the clock cycle after the read, so no
adder chain follows the update's inputs into the read. In that clock cycle it
also decodes the port and notes whether a write-back of the same word falls
after the read. The lanes are added to the read word in the next clock cycle
and the result is registered, so the RAM's write data comes from flops. To
keep the carry chain of that clock cycle short, a lane's change (19 bits,
signed) is added to the low 19 bits of the sum alone. The bits above are
formed as they are, one higher and one lower side by side, and the carry of
the low add and the sign of the change pick one of the three.
Reads of one port are at least two clock cycles apart, so the only
write-back a read can miss is that of the read two clock cycles before it.
When that was the same word, a copy of the last word written replaces the
RAM's data. An
index update (``i_index_valid`` with ``i_index_port``, ``i_index_onu`` and
``i_index_profile``) is one word operation that replaces the ONU's index.
Updates of both kinds must be four clock cycles apart (asserted).

.. list-table:: Ports of ``cq_sla_ctrl`` beyond the sum update
   :header-rows: 1

   * - Signal
     - Dir (ctrl)
     - Meaning
   * - ``i_index_valid``, ``i_index_port``, ``i_index_onu``, ``i_index_profile``
     - in
     - pulse, an accepted ONU shadow index write
   * - ``i_shadow_gap[P]``, ``i_shadow_shift[P]``, ``i_shadow_fec[P]``
     - in
     - the shadow profile sets of the register file
   * - ``i_guar_cap[P]``
     - in
     - guarantee capacities
   * - ``i_commit_valid``, ``i_commit_ports``
     - in
     - pulse, a ``COMMIT`` write and its port set
   * - ``i_commit_taken[P]``, ``i_copy_done[2]``, ``i_copy_port[2]``
     - in
     - the sync that takes a commit, and the end of each engine's copy-back
   * - ``o_checking``, ``o_pending[P]``, ``o_armed[P]``
     - out
     - check running, ports checking or armed, ports armed
   * - ``o_refused[P]``, ``o_scaled[P]``, ``o_irq_refused``, ``o_irq_scaled``
     - out
     - results of each port's last check, and the interrupt pulses
   * - ``o_pending_scale[P]``
     - out
     - the scale a commit takes
   * - ``o_pending_gap[P]``, ``o_pending_shift[P]``, ``o_pending_fec[P]``
     - out
     - the profile set a commit takes, gap 0, shift 0 and FEC off after reset
   * - ``o_shadow_busy[P]``
     - out
     - commit window, refuses shadow and ONU index writes

``i_commit_valid`` starts the check, which keeps exactly ``N = NUM_PORTS x
(ONUS_PER_PORT + 24)`` clock cycles from the commit write (cycle 0) to the
results in cycle ``N``. In cycle 1 it takes the shadow profile set of every
port of the set. A port that passes copies that set to its pending set when
the results are published, together with its pending scale. A refused port
keeps its pending set, so an armed port that is checked again and taken
during the second check takes the figures of the first one.

``cq_sla_check`` then walks the ports in order, one slot of ``ONUS_PER_PORT + 13``
clock cycles each. In its slot a port of the set reads two words in
back-to-back clock cycles out of every four, and the second word of a pair is
held for one clock cycle, so its ONUs leave one per clock cycle for
``ONUS_PER_PORT`` clock cycles. The ONU's index selects a profile of the set
taken in cycle 1, and ``cq_sla_charge`` computes ``OH_o`` in five pipelined
steps:

#. ``Y = min(S_o, 2^20 - 1) + PLOAMU_o``, and the gap plus ``PLOAMU_o``, plus
   ``P_o`` with FEC,
#. the products of ``Y`` with the high and the low half of the bits of
   ``R = floor(2^21 x P0 / K0)``, and the product ``Y x P0``,
#. the estimate ``q = floor(Y x R / 2^21)``, from the sum of the two
   products with the high one shifted up by the width of the low half,
#. the remainder ``Y x P0 - q x K0``, which lies below ``2 x K0``,
#. the codeword term ``q`` plus 0, 1 or 2 for a remainder of 0, up to
   ``K0`` or above it, added to the gap term with FEC.

``K0`` and ``P0`` are ``fec_data`` and ``fec_parity`` at shift 0. At rate
shift ``s`` both are multiplied by ``2^s``, so their ratio and the quotient
are the same. The product ``Y x R`` takes two clock cycles because as one
multiplier it does not fit the clock cycle in the GPON and 25G/50G
variants. An ONU sum at the clamp already charges more than the largest
capacity (``2^20 x 16 / 239`` is above 65,535 in the worst variant), so the
clamp changes no result. The charges of the port are added up, and the
port's sums and capacity are taken with its last charge, so that no adder
follows their port select. The fixed sum is added in the next clock cycle,
and the compare with the capacity and the assured sum follows in the one
after. A port that is
neither refused nor within the capacity starts ``cq_div_serial`` (16
quotient bits) in the next clock cycle, and its quotient arrives 17 clock
cycles later. The first read is placed so that the last port's quotient
arrives in cycle ``N - 1`` and joins the results directly. It falls in
cycle ``11 x NUM_PORTS - 14`` (8 or later), which leaves a sum or index
update of cycle 1 (one that passed the busy check in the commit's own clock
cycle) time to land, as it writes back its last word in cycle 6. Such an
update therefore counts for every port. The capacities are read with the
port's last charge, two clock cycles before its compare.

A checked port takes no shadow write or index write after cycle 0, but
deactivations still reach it during the walk. Their single word operation
waits while the walk reads the port's RAM in its clock cycle or three clock
cycles later, so that its read takes the free clock cycle before a pair and
its write-back the gap after the next pair. The wait is three clock cycles
at most. The check of that port may then see the deactivation in the ONU
sum, in the port sums, in both or in neither. Updates of ports outside the
set use their own RAMs and never wait.

``o_shadow_busy[P]`` is high from the commit write until ``i_copy_done`` for
the port, or until the end of the check for a refused port.
``i_commit_taken[P]`` from the frame sequencer clears ``o_armed``.

SLA table
---------

``cq_sla_table`` has two physical banks, each split into even and odd halves
by the lowest index bit, with ``PPE x TCONTS_PER_PORT`` entries per bank. It
has a read port (``i_rd_en``, ``i_rd_bank``, ``i_rd_index``, ``o_rd_data``
after ``RAM_LATENCY``) and a write port (``i_wr_en``, ``i_wr_bank``,
``i_wr_index``, ``i_wr_data``). A read and a write in one clock cycle must
fall on different RAMs (other bank or other half). The engine keeps each
port's bank select and maps active and shadow to physical banks.

Alloc-ID map
------------

``cq_allocmap`` has one lookup port and one update port. A lookup
(``i_lookup_valid``, ``i_lookup_alloc_id``) reads one bucket in each half in
one clock cycle and answers ``o_lookup_valid``, ``o_lookup_found`` and
``o_lookup_index`` exactly ``MAP_LOOKUP_LATENCY`` clock cycles later. One
lookup can be issued every clock cycle. Burst accounting and the DBRu intake
share the lookup port through the intake. The update port (``i_update_req``
held until ``o_update_done``, ``i_update_op``, ``i_update_alloc_id``,
``i_update_index``, ``o_update_status``, ``o_update_index``) runs one
read-modify-write at a time in clock cycles with no lookup. Its single write
is the step that changes the mapping. The stash is a flop array compared in
the lookup's last stage.

Burst accounting
----------------

``cq_burst_acct`` takes one port's descriptors, ignored until ``init_done``.
It issues one lookup per allocation with ``o_lookup_valid`` and
``o_lookup_alloc_id``, held until ``i_lookup_ready``. The answer comes
``MAP_LOOKUP_LATENCY`` clock cycles after the clock cycle in which the lookup
is taken. While a lookup is held, no new allocation opens. It sends one
``cq_obs_update_t`` per closed allocation of a mapped alloc-ID with
``o_update_valid`` and ``i_update_ready``. It raises event pulses for a
queue overflow, an unmapped allocation, a header error and a lost
descriptor, and drives ``o_overflow_sticky`` set by overflow until
``i_overflow_clear``.

The unit decides at the head of its descriptor queue whether a descriptor
is taken into the open allocation or first closes it, and registers that step
with the descriptor's counted data and idle units and its invalid flags. The
open allocation's saturated sums follow the steps one clock cycle later, in
the same order, because the queue's read mux and the sums' adders did not fit
one clock cycle together. A closed allocation therefore enters the pairing
queue one clock cycle after the step that closes it. The lookup, the credits
and the event pulses stay with the head.

Each descriptor carries ``i_desc_profile`` through the queue. A burst-start
descriptor sets the unit's burst profile (0 after reset), and the open
allocation always has that profile, because only a burst start changes it and
a burst start always opens an allocation. In the 25G/50G variant
(``VARIANT = 2``) the step that closes an allocation looks the profile up in
``i_profile_shift`` (the port's active set, ``o_port_cfg[p].shift``) and
registers the shift. The next clock cycle registers it with the saturated
word sums, and the one after converts the sums to quanta, ``ceil(words /
2^(2 - s))``, and pushes them into the pairing queue, because the
conversion's carry chain does not fit behind the sums' adders. The other
variants push the sums in the clock cycle after the step and ignore the
profile.

Observation store
-----------------

``cq_obs_store`` holds the open and closed banks of one port, each split
even and odd (four RAMs). ``i_update_valid``, ``i_update`` and
``o_update_ready`` take updates into the open bank through a
read-modify-write pipeline that forwards in-flight sums to a later update of
the same entry. Saturation is at ``2^20 - 1`` per field.

``i_sync`` with ``i_opens_cycle`` counts a frame and swaps as the interface
specification says. The engine side has ``i_eng_rd_en``,
``i_eng_rd_index`` and ``o_eng_rd_data`` (``cq_obs_t`` after
``RAM_LATENCY``) on the closed bank, ``i_eng_clr_en`` and
``i_eng_clr_index``, which write zero to the closed bank, ``o_closed_count``
and ``i_eng_read_done``, which clears the unread bit. A read and a clear in
one clock cycle fall on different halves.

The top level registers the engine's requests once and the read data once,
so the engine sees its read data ``OBS_LATENCY`` (4) clock cycles after its
request. Updates taken before a swap still write the newly closed bank in the
three clock cycles after it, so the engine must not reach the closed bank
then. It cannot: its first request reaches the store at least four clock
cycles after the sync that queued the computation.

DBRu intake
-----------

``cq_dbru_intake #(VARIANT, TCONTS_PER_PORT, ID_W)`` takes one port's
reports, owns the port's report store and arbitrates the port's map lookup
port. The store holds ``TCONTS_PER_PORT`` entries of ``cq_report_t``
(sequence and occupancy in grant units) in two ``cq_ram_1rw`` halves, even
and odd by the lowest index bit. The sequences are also kept in a private
RAM of ``TCONTS_PER_PORT / 2`` words of two sequences each, which the intake
reads and writes back one higher for every accepted report. The intake
therefore never reads the store and takes a store half only to write it. The init sweep clears both in
``TCONTS_PER_PORT / 2`` clock cycles and then raises ``o_init_done``. The
25G/50G variant stores the reported words unchanged, as XGS-PON does, and the
estimate pass converts them at the ONU's rate (see Engine hookup of the report
store).

A report in clock cycle ``c`` is handled on this schedule. The engine side
of the store sees it from the read the engine issues in clock cycle
``c + 8`` on. A read in ``c + 7`` or earlier returns the entry as before.

.. list-table::
   :header-rows: 1

   * - Clock cycle
     - Step
   * - ``c``
     - report taken if ``i_init_done``, CRC error filtered
   * - ``c + 1``
     - lookup at the map port, ``o_acct_lookup_ready`` low; ``o_crc_error``
       pulse for a report with a CRC error
   * - ``c + 4``
     - map answer, read of the private sequence
   * - ``c + 5``
     - ``o_unmapped`` pulse for a report that was not found
   * - ``c + 6``
     - sequence plus one written back, entry loaded into the write register
   * - ``c + 7``
     - store write, or in ``c + 8`` if the engine reads the same half in
       ``c + 7``

The engine's read always wins its half. The estimate pass reads
consecutive indices, so it never reads one half in two clock cycles in a
row, and the write register is free again before the next report reaches it.
Descriptor lookups go to the map in every clock cycle in which no report
takes the port, and ``o_acct_lookup_ready`` is low in exactly the clock
cycles a report takes it. It is therefore never low in two clock cycles in a
row.

.. list-table:: ``cq_dbru_intake`` ports besides clock and reset
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_init_done``
     - in
     - 1
     - reports are taken only while high
   * - ``o_init_done``
     - out
     - 1
     - own init sweep finished
   * - ``i_dbru_valid``, ``i_dbru_alloc_id``, ``i_dbru_occupancy``,
       ``i_dbru_crc_error``
     - in
     - 1, ``ID_W``, ``OCCUPANCY_W``, 1
     - the port's report stream, at most one report in three clock cycles
   * - ``i_acct_lookup_valid``, ``i_acct_lookup_alloc_id``
     - in
     - 1, ``ID_W``
     - descriptor lookup of burst accounting, held until ready
   * - ``o_acct_lookup_ready``
     - out
     - 1
     - the descriptor lookup is taken in this clock cycle
   * - ``o_acct_lookup_valid``, ``o_acct_lookup_found``,
       ``o_acct_lookup_index``
     - out
     - 1, 1, ``LOCAL_W``
     - answer to a descriptor lookup, ``MAP_LOOKUP_LATENCY`` clock cycles
       after it was taken
   * - ``o_map_lookup_valid``, ``o_map_lookup_alloc_id``
     - out
     - 1, ``ID_W``
     - to the map's lookup port
   * - ``i_map_lookup_valid``, ``i_map_lookup_found``,
       ``i_map_lookup_index``
     - in
     - 1, 1, ``LOCAL_W``
     - from the map's lookup port
   * - ``i_eng_rd_en``, ``i_eng_rd_index``
     - in
     - 1, ``LIDX_W``
     - engine read of one entry, never the same half in two clock cycles in
       a row, never during the init sweep
   * - ``o_eng_rd_data``
     - out
     - ``cq_report_t``
     - read entry, ``RAM_LATENCY`` clock cycles after the read
   * - ``o_crc_error``, ``o_unmapped``
     - out
     - 1, 1
     - event pulses, to ``crc_error`` and ``report_unmapped`` of
       ``cq_port_events_t``

The top level registers the engine's report requests once and the read data
once, as for the observation store, so the engine sees its data
``OBS_LATENCY`` clock cycles after its request. The request goes to the port
that ``o_obs_port`` names. ``cq_regs`` adds ``unmapped`` and
``report_unmapped`` into ``UNMAPPED``, so both in one clock cycle count two.

Frame sequencer
---------------

``cq_frame_seq`` takes ``i_frame_sync[P]`` (ignored until ``init_done``) and
keeps per port the frame counter, the spill taken by the last request, the
assured scale in force, and two ages in clock cycles, counted from the sync
of the waiting request and from that of the running one. Per engine it keeps a queue of port numbers in sync order and one
request register per port, so a replacing request keeps the queue position.

A snapshot that applies a quiet window takes it as its own window only when
its length is nonzero and it starts inside the frame. The part of the window
past the frame end becomes the next request's spill for any start up to
``FRAME``, so a window that starts at the frame end lies wholly in the next
frame.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir (seq)
     - Meaning
   * - ``o_req_valid[2]``, ``o_req[2]``
     - out
     - head request of each engine's queue, ``cq_request_t``
   * - ``i_req_pop[2]``
     - in
     - the engine takes the head
   * - ``i_done[2]``, ``i_done_port[2]``
     - in
     - a computation finished, pulse
   * - ``o_done_in_time[2]``
     - out
     - with ``i_done``, no sync of the port came from the clock cycle of the
       pop to the clock cycle before the done, so the list finished in time
   * - ``o_obs_sync[P]``, ``o_obs_opens_cycle[P]``
     - out
     - to the observation stores, at each sync
   * - ``o_list_sync[P]``, ``o_list_frame[P]``, ``o_list_requested[P]``, ``o_list_enabled[P]``
     - out
     - to the list buffers, at each sync
   * - ``i_commit_armed[P]``, ``o_commit_taken[P]``
     - in, out
     - the snapshot takes an armed commit and clears it
   * - ``i_pending_scale[P]``, ``o_assured_scale[P]``
     - in, out
     - the scale taken by a commit and the one in force
   * - ``i_pending_gap[P]``, ``i_pending_shift[P]``, ``i_pending_fec[P]``
     - in
     - the profile set that the snapshot of a commit takes in place of the
       active set of ``i_port_cfg``
   * - ``i_quiet[P]``, ``o_quiet_applied[P]``, ``o_quiet_late[P]``
     - in, out
     - quiet windows
   * - ``o_replaced[P]``
     - out
     - a waiting request was replaced, pulse
   * - ``o_latency_valid[P]``, ``o_latency[P]``
     - out
     - latency of a finished computation, 32 bits
   * - ``o_frame_number[P]``
     - out
     - frame counters

Scheduling engine
-----------------

``cq_engine`` pops a request when idle and runs its passes. It holds no logic
of its own beyond a few selects and instantiates ``cq_pass_ctrl``, the three
pass pipelines, ``cq_surplus_alloc``, ``cq_burst_packer``, ``cq_stats`` and
four units that carry its data. ``cq_state_store`` owns the T-CONT state RAM
(``PPE x TCONTS_PER_PORT`` entries, even and odd) and the scratch RAM
(``TCONTS_PER_PORT`` entries of ``cq_scratch_t``, even and odd).
``cq_land_queues`` follows every pass read to its data and queues it.
``cq_slot_access`` shares the SLA table between the estimate pass and the
software slot and returns slot read data. ``cq_list_stage`` registers the
packer's records on their way to the list buffer and counts them.
``cq_pass_ctrl`` keeps the per-port bank selects, the guaranteed, non-assured
and best-effort start pointers, the ONU start pointers and each tier's
first-round charges of the port's last computation. ``cq_est_pipe``
holds ``cq_pi_lane``, ``cq_rescale``, ``cq_dbru_demand``, ``cq_guar_alloc``,
``cq_power_gate``, ``cq_fc_need``, ``cq_est_charge`` and ``cq_est_sums``.

Each pass issues one T-CONT per clock cycle and writes back the T-CONT issued
an odd, fixed number of clock cycles earlier, so the read and the write fall
on different halves. The estimate pass writes the state and one scratch
entry per T-CONT with its per-frame figures: ``Gt``, ``Rt``, the residuals,
the deficits (cleared for a tier where it is not hungry), the weight, the
ONU's opening charge ``open_o``, rate shift, FEC enable and PLOAM request,
the need, the surplus given per tier, the forecast flag and ``hi`` of a
forecast frame, and the probe bit of a probe that took records. The surplus
rounds
read and write only the scratch RAM, so they never touch the state or SLA
RAMs, never freeze and hold no software slot. The placement pass reads the
state and the scratch entry and writes the state of every T-CONT. A slot
freezes the estimate and placement pipelines for one clock cycle.

Before the estimate pass ``cq_pass_ctrl`` forms the capacity base
``o_capacity_base``, ``FRAME - Q`` with ``Q`` the quiet length of the request.
In the first clock cycle it forms ``FRAME - spill`` and the part of the quiet
window that lies past the spill (the whole window when it starts past the
spill, else ``max(quiet_end - spill, 0)``), and in the second their
difference, so a unit in both the spill and the window counts once. The
base less the gaps of the ONUs holding records is the list's
``CAPACITY_UNITS``.

Between the estimate pass and the layout ``cq_pass_ctrl`` forms ``C`` from
the base and the charges that the surplus allocator summed over the pass's
takings and loads ``C`` and ``Fr`` into the allocator. Each round then starts the
quantum division on ``cq_div_serial`` (24 quotient bits) or, when ``C = 0``
or ``W = 0``, is passed over in one clock cycle. A later round divides ``C
x 65536`` and a first round ``max(C - K, 0) x 65536`` by ``W`` in 1/256
weight units (27 bits), with ``K`` the tier's charges of the port's last
computation, subtracted in the clock cycle that starts the division. The
round issues its first four T-CONTs in the division's last four clock
cycles, because they reach the product ``q x w`` only after the quotient is
loaded. At the end of a first round it moves the tier's start pointer to
the first unmet T-CONT, keeps the weight of the later round and stores the
round's charges (``o_charged``) as the tier's ``K``. A first round that is
passed over stores 0. Every surplus taking is added to the
ONU's burst in the packer as it is written back.

It drives the SLA table ports, the observation ports (``o_obs_port`` and the
requests above), the report store reads, ``o_copy_done`` with
``o_copy_port`` to ``cq_sla_ctrl``, and the list writes below, whose
``o_list_done`` and ``o_list_port`` also tell the frame sequencer that a
computation finished. At a computation
start with ``commit`` set it flips the port's bank select, and its estimate
pass copies each active entry into the other bank.

.. list-table:: List writes, to the list buffer of ``o_list_port``
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``o_list_start``
     - pulse, a computation of ``o_list_port`` for ``o_list_frame`` begins
   * - ``o_list_wr_en``, ``o_list_wr_slot``, ``o_list_wr_data``
     - one record (``cq_record_t``) at its slot
   * - ``o_list_done``, ``o_list_count``
     - pulse, the list is complete
   * - ``o_list_granted``, ``o_list_capacity``, ``o_list_deferred``
     - figures of the finished list, valid with done
   * - ``o_list_dropped``
     - dropped guaranteed units of the computation, 32 bits, valid with done
   * - ``o_list_opens``, ``o_list_used``, ``o_list_idle``
     - the request opened a DBA cycle, and the used and idle units its
       estimate pass added to the statistics, 32 bits each, valid with done

The engine pops a request and pulses ``o_list_start`` two clock cycles
later. The pass lengths for ``T`` T-CONTs are in the table below. From
``o_list_start`` to ``o_list_done`` a computation takes ``2T +
ONUS_PER_PORT + 51 + R x (T + 35)`` clock cycles for ``R`` running rounds
(0 to 4), plus one for each record beyond its first that a T-CONT holds
after the surplus rounds, placed or not, one per software slot granted in the
estimate or placement pass, four when the layout trims a burst with FEC
(at most once a list, because a trim moves the layout's cursor to the frame
end), and the surplus allocator's holds (only with FEC, at most 112, see
Surplus allocator), and the next request starts three clock cycles after
``o_list_done``. With every round running this is ``6T + ONUS_PER_PORT +
191``: 6,591 clock cycles for an XGS-PON port and 3,391 for a GPON port. An engine serves ``PPE`` ports one after the other, so at full
population with every round running, 512 extra records per list and the
slot rate at its bound (one in 16 clock cycles of the two passes), the last
list of an engine is complete about 28,900 (XGS-PON) and 31,700 (GPON)
clock cycles after the syncs, inside the 39,843 clock cycles that are 75% of
the frame. These figures are computed from the pass lengths, which the
engine unit test measures (``make test T=engine``). The full-population
deadline rows (``top_deadline_xgs``, ``top_deadline_gpon``) measure the
deadline itself.

.. list-table:: Pass lengths
   :header-rows: 1

   * - Step
     - Clock cycles
     - Made of
   * - estimate pass
     - ``T + 25``
     - four for the observations and reports, one, sixteen in the PI lane,
       two in the reported-demand stage, two in the allocator
   * - capacity
     - 4
     - end of the pass, three for the charges of the last takings to settle,
       load of ``C`` and ``Fr``; the charge sum takes each taking's cost from
       the calculator's result register, which keeps the 32-bit sum off the
       calculator's path and brings the last cost in a clock cycle after the
       calculator forms it
   * - running round
     - ``T + 36``
     - one to pick the round, 21 for the division alone, ``T + 13`` for the
       pass (read, landing, ten in the allocator) whose first four overlap
       the division, one to finish, plus the allocator's holds
   * - round passed over
     - 1
     - ``C = 0`` or ``W = 0``
   * - layout
     - ``ONUS_PER_PORT + 7``
     - one to start, then the packer's walk and turnaround, plus 4 when a
       burst with FEC is trimmed
   * - placement pass
     - ``T + 9``
     - the packer's ``PLACE_LATENCY`` of four, plus one per extra record
       as counted above, then two to finish

The layout and the placement pass each take two clock cycles of their own
for the clock: the packer registers the codeword count and the burst length
before it turns a burst into limits on the cursor, and it fetches a placed
ONU's work entry into a register and forms the grant's figures ahead of the
placement (see Burst packer).

Landed RAM, observation and report data wait in short queues, because
a slot can freeze the pipeline after a read is issued. A slot is held while
its entry lies anywhere in the running pass's in-flight window.

PI lane
~~~~~~~

``cq_pi_lane`` is a pipeline of exactly ``PI_LATENCY`` clock cycles that
takes one T-CONT per clock cycle and stalls with ``i_stall``. Inputs:
``i_valid``, ``i_init`` (state invalid), ``i_update`` (run the PI update),
``i_freeze`` (observation invalid, or the PI hold of forecasts or of low
power), ``i_gsum`` and ``i_isum`` (21 bits),
``i_count``, the SLA figures (fixed size and interval, assured, maximum),
``i_scale``, the idle setpoint and the gains, ``i_integral``, ``i_demand``
and the PI fields ``i_pi``. Outputs: ``o_valid``, ``o_integral``,
``o_demand``, ``o_pi``, ``o_assured_scaled``, ``o_lo`` and ``o_hi``. The PI
fields travel as one ``cq_pi_state_t`` (``epoch_mean``, ``epoch_count``,
``low``, ``probe``, ``caution`` and ``fresh``). With ``i_update`` low the
integral, demand and PI fields pass through (after initialization).

Stage ``n`` below is the register ``stage_r[n]``, written ``n + 1`` clock
cycles after the input. The update case is decided in stage 3 (pass, held
for a freeze or a hold, full, epoch, or plain), and stage 5 turns a plain
reading into a low one once ``4 x D`` is compared with ``3 x E``. The case
rides along to the selection in stage 15. What the case needs from the
state alone is formed in stages 1 and 2, beside the products of ``G`` and
``I``: ``n = min(epoch_count + 1, 31)``, ``RECIP[n]``, the threshold ``K``,
the probe test of a fully used reading, the two snap tests and the gains
weighted by ``n`` (a byte of each gain at a time in stage 2, summed in stage
3). None of this needs a stage of its own, so the update fits
the 16 stages of ``PI_LATENCY``. ``n`` and ``RECIP[n]`` are found from the
registered fields in stage 1, not from the inputs, because the table lookup
behind the input stage's stall select left too little of the clock cycle.

Three instances of ``cq_pi_multiply`` form the products of 16 by 16 bits,
each in three stages: the multiplicand times each 2-bit digit of the factor,
selected from the multiplicand, twice it and three times it (formed at least
a stage ahead), then the sums of the digits of each factor byte, then the
sum of the two bytes with an offset shifted left by 16. One forms ``Sidle x
E`` from stage 4, one the mean step ``(D - epoch_mean) x RECIP[n]`` with
``epoch_mean << 16`` as its offset from stage 5, and one ``Sidle x
epoch_mean`` for the snap target from stage 8. The mean step's difference is
signed, so the multiplier takes its low 16 bits and, when it is negative,
the offset ``epoch_mean - RECIP[n]``, which stage 2 forms. The snap target
``T(epoch_mean)`` also decides a probe's snap, when it lies above ``E + (E
>> 2)``, so the epoch case's choice between snap and PI is made only in
stage 15, from registered compares. ``RECIP[1] =
2^16`` does not fit the multiplier, and a mean step with ``n = 1`` gives
``D`` itself, so the lane takes ``D`` there, also for a fully used reading
that restarts the count after a low run.

The error ``e = ((Sidle x E) >> 12) + A - E + r`` is formed in two steps.
Stage 7 adds the terms that depend on the estimate alone, and stage 8 adds
the rate (the epoch's mean in the epoch case, ``D`` otherwise). The gains
are bounded at 4,096 and picked for the case by stage 4. ``cq_pi_gain_multiply``
forms the products ``Kpn x e`` and ``Kin x e``, 24 by 16 bits, in stages 9
to 12, and the lane reads them in stage 13. A sum of two 33-bit words in
stages 11 and 12 is a split sum:
its lower 16 bits and its upper 17 bits are added apart, the upper part for
both carries in, and the lower part's carry picks one, because a 33-bit
carry chain left too little of the clock cycle. The header size ``H`` (2
units for XGS-PON and 5 for GPON) and the idle allowance ``A = H + 1`` are
constants of ``VARIANT``. In the 25G/50G variant ``H`` is 1, 1 or 2 quanta
by the rate shift of the T-CONT's ONU, which the estimate pass looks up one
stage after the read, so the lane takes ``i_shift`` two clock cycles after
``i_valid``, with the T-CONT in stage 1, and carries ``H`` and ``A`` from
stage 2.

.. list-table:: PI lane stages
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - inputs, reciprocals of the frame count and the fixed interval, the
       PI fields cleared for a state being initialized
   * - 1
     - partial products of ``F`` and ``As`` (halves by halves) and of ``G``
       and ``I`` (7-bit parts of the sums by 6-bit parts of the reciprocal),
       ``n``, ``RECIP[n]``, ``K`` and ``3 x Sidle``
   * - 2
     - sums of the partial products, ``n`` times each byte of ``Kp`` and of
       ``Ki``, ``Kp`` and ``Ki`` bounded at 4,096, ``3 x RECIP[n]``,
       ``epoch_mean - RECIP[n]``,
       the probe test of a fully used reading (``K`` against the count,
       which restarts at 1 after a low run) and the snap tests (``n > K +
       2`` with ``probe`` set, and ``n >= 2`` and ``n >= K`` for a low run)
   * - 3
     - saturated ``G``, ``I``, ``As`` and ``lo``, ``n x Kp`` and ``n x Ki``,
       the update case (``I <= H`` compared on the unsaturated idle
       average), and whether the mean step gives ``D``
   * - 4
     - ``hi``, ``E`` and the init values, ``3 x E``, ``D = G - I``, ``D -
       epoch_mean``, the gains of the case (weighted ones bounded at 4,096),
       and the digits of ``Sidle x E``
   * - 5
     - a low reading taken from the plain case, ``E + (E >> 2)``, ``lo + A``,
       the digits of the mean step, and the demand clamped to ``[lo, hi]``
       for a probe
   * - 6
     - the jump test of a fully used reading, ``E <= lo + A`` and ``D > E +
       (E >> 2) + A``, which sets the probe test, and the clamped demand less
       1/16
   * - 7
     - ``((Sidle x E) >> 12) + A - E``, and whether ``G`` fills the probe
       grant
   * - 8
     - the new ``epoch_mean`` (the mean step or ``D``), the error, the
       digits of ``Sidle x epoch_mean``, and ``max(E, D)``
   * - 9
     - three times the error (``cq_pi_gain_multiply``), the probe grant
       (``hi`` at caution 0, else ``max(E, D)`` shifted by ``4 - caution``
       or the clamped demand doubled, bounded to ``[lo, hi]``), and the low
       snap (``n >= K`` while the new mean is 0, else ``n >= 2``)
   * - 10
     - the error times each 2-bit digit of ``Kpn`` and of ``Kin``, selected
       from the error, twice it and three times it (``cq_pi_gain_multiply``)
   * - 11
     - the sums of the digits of each gain byte, by two carry-save steps and
       a split sum (``cq_pi_gain_multiply``), and the snap target
       ``T(epoch_mean)``
   * - 12
     - ``P`` and the unbounded increment, by a split sum of the two bytes'
       sums (``cq_pi_gain_multiply``), the snap target clamped to ``[lo,
       hi]``, and whether it lies above ``E + (E >> 2)``
   * - 13
     - ``u = P + E`` and the bounded increment
   * - 14
     - ``u`` clamped, the integrate decision, the held demand and the
       integral sum
   * - 15
     - the integral clamped, the held, probe, snapped or PI results selected,
       and the new PI fields

Guaranteed allocator
~~~~~~~~~~~~~~~~~~~~

``cq_guar_alloc`` takes the demand stage's outputs, among them the assured
grant ``min(As, demand)``, with the fixed size, interval, countdown, poll
countdown, carry and carry age, and gives the fixed grant,
the new countdowns, ``g``, ``r``, the new carry and carry age,
``last_grant``, the units dropped and whether records were taken. Its two
loop-carried values are the record budget, ``512 - SURPLUS_RESERVE`` less the
records taken, and the free records, 512 less the records taken. Both are
loaded at the start of each estimate pass and lowered by every taking. It
also reports the first refused index of the pass.

The carry age is decided in the first stage from the age alone: an age of 7
clears the carry ahead of the guaranteed total's adder and registers the
carry as dropped units. The zero test of the carry only selects the new age,
so it stays off the adder's path. The aged units are added to the units that
the carry cap drops after the output register, because the cap's compare
chain already fills the second stage.

The first stage registers the sum ``fixed + min(As, demand) + carry`` and,
beside it, whether a poll is due and the poll size's record count, cap
compare, carry and drops. The second stage raises the sum to the poll size
when a poll is due and the sum is below it, by picking the poll size's
figures, so the sum's adder ends the first stage. The second stage reads each
compare straight from registers, the cap plus ``FRAME`` and the cap's record
count among them. The raised total is below the cap when the sum and the
poll size both are, and its record count is the larger of theirs, so the
records are picked by one cap compare. The budget's compares with one to
three records and what each leaves are formed from the budget register, and
the records only pick them. The carry and the drops for a grant that fits
the budget and for one that does not are both registered, and the budget
compare picks one after the register.

A T-CONT served in low power comes with ``i_lowpower``, and a probe with
``i_probe`` as well, both from registers. The first stage then masks the
fixed grant, the assured grant and the carry ahead of the adder, so the sum
is 0, keeps the carry's age, and registers the probe size and its record
count and cap compare in place of the poll size's, with the probe as the due
flag. The second stage raises the total to the probe size by the same pick
as a poll and caps it. A probe's compares with one to three records are
formed from the free records instead of the budget, and its taking lowers
the budget to no less than 0, so the budget stays ``max(512 -
SURPLUS_RESERVE - taken, 0)``. The output register passes the carry through
with no drops in low power, so a probe's carry and drops are never formed.

The estimate pass registers each
T-CONT's dropped units once more before it adds them to the pass's figure,
because that pick and the aged carry's add come first, so the figure is
complete one clock cycle after the last write-back, long before the list is
done.

Rate rescale
~~~~~~~~~~~~

``cq_rescale`` is combinational and sits in ``cq_est_pipe`` at
``RESCALE_STAGE``, the clock cycle in which the packer's ONU lookup answers
(``CHARGE_STAGE = EST_READ_STAGE + 2``). It takes the T-CONT's state from the
side figures and the ONU's rate shift ``s`` from the lookup's
``cq_onu_view_t``, and the pipeline writes its result into the side figures
of the next stage, so every stage from ``RESCALE_STAGE + 1`` on sees the state
at the ONU's rate. In the 25G/50G variant:

* A state being initialized takes ``rate_shift = s``.
* A valid state with ``rate_shift`` other than ``s`` has ``demand``,
  ``carry``, ``unserved``, ``fc_backlog``, ``epoch_mean``, ``integral`` and
  ``remaining`` shifted by ``s - rate_shift`` bits (left with saturation, right with the
  bits dropped) and both deficits shifted arithmetically with saturation to
  24 signed bits. It takes ``rate_shift = s``, sets ``rescale_hold`` and
  raises ``o_freeze``.
* A valid state with ``rescale_hold`` set and no rate change raises
  ``o_freeze`` and clears the hold when the request opens a DBA cycle.

The other variants pass the state through with ``o_freeze`` low. The freeze
rides in the side figures to ``EST_DBRU_STAGE``. The PI lane has by then run
on the state as read, so ``cq_dbru_demand`` replaces the lane's demand,
integral and PI fields by the freeze case of the stored, rescaled figures.
The demand and the integral are clamped to the lane's ``[lo, hi]`` when the
update runs and kept when it does not, and the PI fields, the rescaled
``epoch_mean`` among them, are kept. A probing T-CONT keeps its demand, so
the maximum, as in the lane's freeze case. The reported demand still takes
precedence after that. The late-list addition
to the forecast backlog, ``B + last_grant``, is made on the rescaled backlog
at ``RESCALE_STAGE + 1``, so its adder does not follow the rescale in one
clock cycle.

.. list-table:: ``cq_rescale`` ports besides clock and reset
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_valid``
     - in
     - 1
     - a T-CONT advances in this clock cycle, for the assertions only
   * - ``i_active``, ``i_init``, ``i_opens_cycle``
     - in
     - 1 each
     - SLA entry active, state being initialized, request opens a DBA cycle
   * - ``i_shift``
     - in
     - ``SHIFT_W``
     - rate shift of the T-CONT's ONU
   * - ``i_state``, ``o_state``
     - in, out
     - ``cq_state_t``
     - state as read and at the ONU's rate
   * - ``o_freeze``
     - out
     - 1
     - the PI update of this T-CONT takes the freeze case

Surplus allocator
~~~~~~~~~~~~~~~~~

``cq_surplus_alloc`` makes the decision of one surplus round for one T-CONT
per clock cycle, for the first and the later rounds alike. It keeps the
remaining capacity ``C`` and the free records ``Fr`` from one round to the
next. Besides ``C`` and ``Fr`` it carries two figures from T-CONT to
T-CONT: the charges paid by the takings of a first round, added in the
decision stage beside ``C``, and the 8-bit remainder of a later round's
shares. The remainder is added to ``q x w`` in stage 2. Its loop closes on
an 8-bit add, because the low bits of ``q x w`` come from the low
half-product alone.

The allocator holds the registers of its pipeline and of the round, and the
logic of its stages is in three parts: ``cq_surplus_share`` forms stages 1 to
3, ``cq_surplus_predict`` stages 4 and 5 and ``cq_surplus_decide`` the decision
stage with its limits, compares and shortfalls, and ``cq_surplus_update``
the T-CONT's new figures in the last stage. ``cq_surplus_fit`` fits a large
shortfall.

``cq_onu_totals`` inside it keeps, per ONU of the port, the data granted in
the computation (``d_o - d0_o``, 17 bits, saturating), a flag that the ONU
holds records, and two flags of the running round: spent (the ONU can get
nothing more) and shut (it cannot open a burst). The estimate pass's
takings (``i_mark_*``) add their grant and set the holds flag. Each taking
is charged ``cost_o(g)`` and, when it first marks its ONU, ``open_o``. The
taking's totals are registered, a calculator (``cq_charge_calc``) forms its
cost in the next two clock cycles, and ``o_charges`` (``OH + CG``) adds it
from the calculator's result register, so the 32-bit sum starts at a
register and includes the taking in the fourth clock cycle after it, the one
that loads ``C``. No loop runs over the capacity in the estimate pass.

``cq_charge_calc`` has two stages. The first holds the codeword counts alone:
each is a multiply by an exact reciprocal of ``K_o`` at rate shift 0, on a sum
that its user has shifted right by the rate shift a stage earlier, where the
shift's select is ready long before the sum
(``floor(x / (K x 2^s)) = floor((x >> s) / K)``). The second multiplies the
counts by ``K_o`` and ``P_o`` and forms the costs, the room
``r = K_o x ceil(d / K_o) - d`` in the open codeword, ``r + P_o + 1`` and
``r + P_o + K_o``, each from the same sums so that none waits on another.
``cq_codeword_div`` writes the reciprocal in signed digits, no two nonzero
digits side by side, which takes five to seven digits where the binary form
has nine or ten set bits. Each digit adds a copy of the value shifted to its
place, inverted for a minus digit, layers of full adders turn each three of
these rows into two, and one parallel-prefix sum adds the last two, so no
carry runs along a word until the end.

In a round the capacity recurrence stays one compare and one subtract per
clock cycle. Everything else about a T-CONT's charge is prepared in the
stages before the decision:

.. list-table:: Surplus allocator stages
   :header-rows: 1

   * - Stage
     - Work
   * - 0 to 3
     - ``q x w``, credit, ``want``, ``extra`` and ``keep = min(want, Rt x
       SPLIT - Gt)``. Stage 3 also reads the ONU's committed total, keeps the
       grant decided last if its write has not reached the total yet, and
       marks which T-CONTs in stages 3 to 5 and which one in the decision stage
       are of the same ONU.
   * - 4
     - predicted ``given``: ``want`` in a later round or when ``extra`` fits
       ``Fr`` now, else ``keep`` with records, else 0. The committed total
       read in stage 3 plus the grant kept there, the predictions of the
       marked T-CONTs, now in stages 4 to 6, and the grant decided as the
       T-CONT entered stage 3, alone and with ``d0_o + K_o - 1``
   * - 5
     - predicted total ``d``: the sums of stage 4 plus the grant decided as
       the T-CONT entered stage 4 if it went to the same ONU, and ``d + K_o -
       1`` alone, with ``want`` and with ``keep``, saturated and also shifted
       right by the rate shift
   * - 6, 7
     - ``cq_charge_calc``: the three quotients by ``K_o`` (stage 6), then
       ``cost_o(want)``, ``cost_o(keep)``, the cost of one unit, ``r`` and
       its two limits (stage 7). Stage 7 also takes the ONU's flags and
       committed total with the grant still on its way into it, the charge
       due and ``d0_o + K_o - 1``.
   * - 7
     - check of the predicted total, decision against ``C`` and ``Fr``
   * - 8, 9
     - ``given``, then the T-CONT's new figures

The predicted total is formed over three stages because the read of the
ONU's total selects one of up to 256 entries, and in the 25G/50G build the
select alone takes about 1 ns of the 2,353 ps clock cycle, ahead of the adds
(``make synth BUILD=hs``). The read therefore has stage 3 to itself and
registers the total before any add. A decision is written into its ONU's
total and flags a clock cycle after it is taken, from registers: the
decision stage keeps the total the ONU holds before its grant, so the write
adds the grant without reading the table. A read that comes while that write
is on its way keeps the grant beside the total it read. The grant decided as
the T-CONT enters stage 3 is added in stage 4 and the one decided as it
enters stage 4 in stage 5, so the total equals the one that a read in stage 4
would have given once every decision ahead of it was written. The decision
stage compares the prediction with the committed total plus the grant
decided as the T-CONT entered the stage, a sum of registers whose equality
with the prediction it finds without a carry chain.

With ``A = C - charge(o)`` the decision is: a taking or fill whose whole cost
fits gives its ``want`` or ``keep`` and subtracts its cost. A shortfall gives
``AFFORD_o(A)``, which below one codeword past the open one has the closed
form ``A`` (``A <= r``), ``A - P`` (``A - r > P``, ``C`` becomes 0) or ``r``
(``C`` becomes ``A - r``). After a shortfall ``C`` is below the cost of the
ONU's next unit and never grows, so the ONU is marked spent and its later
T-CONTs in the round get nothing, whatever their prepared figures say. An
ONU refused for its opening charge is marked shut and its later T-CONTs
without records get nothing. Without FEC ``cost_o(g) = g`` and
``AFFORD_o(A) = A``, and the decisions are those of release 1.1.

Every limit that ``C`` is compared with is a sum of two registers, the
charge due and one of the charges in force, and each difference ``C - a - b``
takes a carry-save sum and a parallel-prefix carry, so its sign and its bits
come after a few gate levels. A taking pays the charge and a fill of held
records does not, so each limit of a shortfall comes in both forms, and the
decision picks among whole results with the compare that decides a taking
last. ``C`` is below 2^16, so a difference takes the low 16 bits of its
parts, and a part of 2^16 or more makes it negative by itself.

The allocator holds the round (``o_hold``) in two cases, and the round
pipeline and the pass counter hold with it. ``o_hold`` is a register, so
neither the round pipeline nor the packer nor the state store waits on the
decision's logic:

* The predicted total of a T-CONT of an ONU with FEC differs from the
  committed one, because an older T-CONT of its ONU was given less than
  predicted for lack of records. The shared calculator in
  ``cq_onu_totals`` forms the charges again from the committed total in 3
  clock cycles. Its results are zero in a round except while recalculated
  charges are in force, and the prepared ones are cleared as these arrive, so
  the decision takes the OR of the two sets and no select fans out ahead of
  its compares. The stages up to the decision hold at once, the rest of the
  round a clock cycle later: the T-CONT offered in that clock cycle waits in
  a skid register, and the two stages after the decision go on by one,
  leaving a bubble that the held T-CONT's result fills.
* A shortfall of an ONU with FEC whose ``A`` reaches ``r + K_o + P_o``
  needs ``FIT`` with its division by ``K_o + P_o``. The decision takes it at
  once and leaves ``C`` as it is, and ``cq_surplus_fit`` divides the excess
  in two steps of half a word each, forms the rest and the data of the whole
  codewords, and in the fourth clock cycle gives the grant and the ``C`` after
  it. They replace the decision's in the given stage, in ``C`` and in the
  ONU's write, and ``o_hold`` holds the whole round for those 4 clock cycles
  from the clock cycle after the decision. Until then the given stage holds
  the decision's provisional grant, which can lie above the residual, so the
  update stage checks a grant against the residual and three records only
  in the clock cycle it goes on. No compare of ``C`` therefore
  decides whether the stages hold. After the fit ``C`` is at most ``P_o``,
  below ``K + P`` of every profile, so this happens at most once per
  computation (asserted).

A prediction is wrong only when ``Fr`` falls below a T-CONT's ``extra``
between the clock cycle that forms it and the decision. ``Fr`` only falls,
and ``extra`` is at most 3, so at most 4 T-CONTs for each value of
``extra``, 12 per computation, are predicted wrong, and each makes at most
the 3 younger T-CONTs of its ONU that formed their totals behind it
recalculate. The holds therefore add at most ``12 x 3 x 3 + 4 = 112`` clock
cycles to a computation (asserted). Without FEC the unit never holds, and
the pass lengths are those of the table above.

Burst packer
~~~~~~~~~~~~

``cq_burst_packer`` holds the ONU work table of the current port (flops with
a valid vector that clears in one clock cycle at ``i_comp_start``), shares
its read port between the phases and connects the units below.

.. list-table:: Units of the burst packer
   :header-rows: 1

   * - Unit
     - Work
   * - ``cq_packer_config``
     - the ONU config table of the engine (flops, with the software port),
       the commit copy, the modes and wake flags, the PLOAM requests and low
       power taken at the computation start, the profile figures, the ONU
       view and the wake port
   * - ``cq_packer_acc``
     - the accumulate read and add stages
   * - ``cq_burst_layout``
     - the layout walk, the burst figures, the limits on the cursor, the
       loop and the write-back
   * - ``cq_burst_trim``
     - the data limit of a trimmed burst with FEC, inside the layout
   * - ``cq_burst_place``
     - the placement of grants and their records

The packer's ports work as follows.

* Computation start: ``i_comp_start`` samples the request's gaps, rate
  shifts and FEC enables of the four profiles (``i_gap``, ``i_shift``,
  ``i_fec``), the quiet window, the spill and the ONU start. With
  ``i_commit`` set, every ONU of ``i_port`` copies its shadow profile index
  to its active index in the same clock cycle. The effective PLOAM requests
  of the port, with low power, doze and the probe frame (see Low power), are
  copied into flops per ONU, so the estimate pass and the layout use the same
  figures whatever software writes during the computation. ``i_frame``,
  ``i_doze_log2`` and ``i_sleep_log2`` give the request's frame number and
  exponents for the probe frames.
* ONU view: ``i_charge_en`` with ``i_charge_onu`` gives the ONU's
  ``cq_onu_view_t`` on ``o_onu_view`` one clock cycle later, held while
  ``i_charge_en`` is low: the active profile index, that profile's gap, rate
  shift and FEC enable, and the effective PLOAM request, low power, doze and
  probe frame taken at the computation start. The estimate pass forms the
  charges from it.
* Accumulate, during the estimate pass: ``i_acc_valid``, ``i_acc_onu``,
  ``i_acc_units`` (``g``), ``i_acc_records`` (``r``), one per clock cycle.
  An accumulate without records is ignored unless ``i_acc_surplus`` is set,
  which the surplus rounds do for units given inside records the ONU
  already holds.
* Charge: ``i_charge_en`` with ``i_charge_onu`` gives the ONU's figures in
  force on ``o_onu_view`` (``cq_onu_view_t``: the active profile's index, gap,
  rate shift and FEC enable and the PLOAM request) one clock cycle later,
  held while ``i_charge_en`` is low. The estimate pass forms ``open_o`` and
  the cost factor from it.
* ``i_comp_start`` and ``i_layout_start`` never come in the same clock cycle;
  the layout starts at least one clock cycle after the computation.
* An accumulation is read in the clock cycle after ``i_acc_valid`` and added
  and written back in the next, so ``i_layout_start`` must come at least two
  clock cycles after the last ``i_acc_valid``. A read of the ONU that the
  previous accumulation is writing takes the new sums from the adder, so
  accumulations at the same ONU may follow one another in every clock cycle.
  The engine meets the spacing without an idle clock cycle, because the round
  end (or the capacity steps after the estimate pass) lies between the last
  write-back and the layout start.
* Layout: ``i_layout_start``, then ``o_layout_done`` with
  ``o_deferred_count``, ``o_gap_total`` and ``o_records_used`` exactly
  ``ONUS_PER_PORT + 6`` clock cycles later, plus 4 when a burst with FEC is
  trimmed, which happens at most once a layout. The last work entry is
  written in the clock cycle of ``o_layout_done``.
* Placement: ``i_place_valid``, ``i_place_onu``, ``i_place_units``,
  ``i_place_records``, ``i_place_alloc_id``, ``i_place_dbru``. The engine
  leaves ``r - 1`` idle clock cycles after a T-CONT with ``r`` records. The
  packer answers ``o_place_deferred`` ``PLACE_LATENCY`` (4) clock cycles
  after the input and writes record ``k`` of the grant (``o_rec_valid``,
  ``o_rec_slot``, ``o_rec``) ``k`` clock cycles later. A placement fetches
  its ONU's work entry into a register a clock cycle before it places the
  grant and writes the entry back a clock cycle after. A fetch takes the
  entry that the placement of the same clock cycle or the held write is
  about to write for its ONU instead of the table's, so T-CONTs of one ONU
  may follow one another in every clock cycle.
* ``o_granted_units`` is the sum of the placed record sizes.

The layout walks one ONU per clock cycle through seven stages: the work
table read, the multiply, the correction, the burst length, the limits, the
loop and the write-back. The read stage adds the PLOAMu to the ONU's granted
units (``D = d0 + sum of Gt``), and the multiply stage multiplies ``D`` by
the reciprocal of the variant's smallest ``K``. Kept on the read stage, the
multiply left 0 ps to spare by the layout estimate at 32 ONUs (``make synth
BUILD=small TOP=cq_burst_packer``), and the read grows with the ONUs. The
correction stage corrects the quotient and registers it. The burst stage
forms ``B = gap + D + ceil(D / K) x P`` and the limits stage turns ``B``
and the head, ``gap + d0`` plus one parity when the profile has FEC, into
limits on the cursor. The correction, the parity and the limits took too
much of the clock cycle together in the 25G/50G variant, so each has a stage
of its own. A burst that does not fit whole is placed when its start lies
before ``FRAME - head``, which is ``FIT(FRAME - start - gap) > d0`` without a
division in the loop. Every trim moves the cursor to the frame end, so every
later burst of the frame is deferred and the record slots that the trimmed
burst leaves unused are the last ones of the list. A trimmed burst without
FEC ends at the frame end and takes the room after its gap as its data
limit.

A trimmed burst with FEC needs ``FIT`` of a room that depends on the cursor.
The cursor does not wait for it, so the loop keeps its pace of one ONU per
clock cycle. The trim registers the room and the rate shift, and
``cq_fec_divmod`` divides the room by ``K + P`` (the product, the
correction, then the limit ``Dl`` are registered one after the other), so
``Dl`` is ready four clock cycles after the trim. The trimmed ONU's entry is
kept in a register instead of being written back, and is written with ``Dl``
four clock cycles after the walk's last write-back, in the clock cycle of
``o_layout_done``. Because only one burst a layout can be trimmed, one set of
these registers serves. The write-back stores in the ONU's work entry the
first record's start (the burst start plus the gap), its record base, the
burst's data limit ``Dl``, the rate shift and the FEC enable.

The placement keeps, per ONU, the start of the next record including the
parity of the codewords already completed, the data still allowed (``Dl -
x``) and the fill of the open codeword (``x mod K``). It runs in four
stages: the input, the fetch, the placement and the records. The input stage
registers the grant and multiplies it by the reciprocal of ``K``, and the
fetch stage corrects the quotient while the work table is read. In the
25G/50G variant ``floor(g / (K x 2^s))`` is the quotient of the smallest
``K`` shifted right by ``s``, and the bits shifted out return to the
remainder. The fetch stage forms, for every rate shift with and without the
PLOAMu, the units needed, the size of the first record, the grant's fill
with ``K`` and ``2K`` less it, and the reach (the units and the parity of
the codewords that the grant completes by itself), and the entry it fetches
picks one set. It also compares the entry's room, which the table read gives
late, with the units needed of every set, and the entry picks one compare.
An entry that the placement of the same clock cycle writes is compared
through the sum of both grants' units, so that compare does not wait for the
room the placement leaves. A whole grant that is followed by another T-CONT of
the same ONU in the next clock cycle needs the next start from the fetched
entry alone, so the placement stage only compares the open codeword's fill
with ``K`` and ``2K`` less the grant's fill and picks the end for none, one
or two more codewords, which it forms beside the compares. Split records
take the codewords of ``SPLIT`` units (with or without the PLOAMu) from
constants of each rate shift, which each record takes along when it is
formed, so the next record's start is formed beside its fill compare. The
placement's latency ``PLACE_LATENCY`` is four clock cycles: the fetch
register and the grant's figures keep the table read, the forward select,
the shift select and the room compare off the placement stage, whose result
also feeds the next fetch.

The packer at full XGS-PON size meets the 2,353 ps clock in its netlist with
333 ps to spare (``make synth BUILD=xgs TOP=cq_burst_packer``), its worst
path the grant's product on the placement's input, and the 25G/50G variant
with 337 ps (``BUILD=hs``), its worst path the loop's cursor into the
write-back. The work table holds 60 bits per ONU (15,360 bits at 256 ONUs).

.. list-table:: FEC arithmetic in the packer
   :header-rows: 1

   * - Figure
     - Where
     - Divider
   * - ``ceil(D / K) x P`` of the burst length
     - multiply, correction and burst stages of the layout
     - by ``K``, product in the multiply stage, correction in the
       correction stage
   * - ``FIT(FRAME - start - gap)`` of a trimmed burst with FEC
     - beside the loop, ready 4 clock cycles after the trim
     - by ``K + P``, one stage each for the product and the correction
   * - codewords completed by a whole grant
     - input, fetch and placement stages of the placement
     - by ``K``, product on the input, correction beside the table read

``cq_fec_divmod #(WIDTH, DIVISOR, SHIFT_W, LATENCY)`` gives ``floor(x /
(DIVISOR x 2^s))`` and the remainder. It multiplies ``x >> s`` by
``floor(2^WIDTH / DIVISOR)``, which gives the quotient or one less, and
corrects it with one compare against the divisor. ``LATENCY`` 0, 1 or 2
places no register, one after the product, or one after the product and one
after the correction. ``i_enable`` loads its registers. The commit check can
use it with ``SHIFT_W = 1`` and the shift tied to 0.

The packer's FEC arithmetic is tested alone through a testbench harness,
``cq_fec_calc_harness`` in ``dv/tests/harness``, which is not part of the
design. It holds the three dividers of the table above with the packer's
parameters (16 bits wide) and forms the burst length ``L(x)`` as the burst
stage does, ``floor(x / K) x P`` as the placement does for an empty open
codeword, and ``FIT(x)`` as the trim does. It takes ``i_units``, ``i_shift``
and ``i_fec`` and gives ``o_length``, ``o_parity`` and ``o_fit`` three clock
cycles later with ``o_valid``. Registry rows compile it from its own file list,
``dv/tests/harness/harness.f``, which lint, synthesis lint and synthesis never
read. The harness repeats the packer's expressions instead of instancing
them, so a change to these figures in ``cq_burst_layout``, ``cq_burst_trim``
or ``cq_burst_place`` must be made in the harness too.

Statistics
----------

``cq_stats #(NUM_PORTS, TCONTS_PER_PORT)`` keeps a ``cq_stats_t`` entry
(three ``STATS_W`` counters) per engine-local T-CONT index in two
``cq_ram_1rw`` halves, even and odd by the lowest index bit, and runs its own
init sweep of ``PPE x TCONTS_PER_PORT / 2`` clock cycles.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Meaning
   * - ``o_init_done``
     - out
     - the sweep has cleared every entry
   * - ``i_stall``
     - in
     - holds the pipeline, valid included
   * - ``i_comp_start``, ``i_opens_cycle``
     - in
     - pulse, a computation starts: clears the port sums and takes whether
       its request opens a DBA cycle
   * - ``i_valid``, ``i_index`` [``EIDX_W``]
     - in
     - one T-CONT, taken in a clock cycle with ``i_stall`` low
   * - ``i_granted`` [``CYCLE_UNITS_W``], ``i_used``, ``i_idle`` [``OBS_W``]
     - in
     - units to add, with ``i_valid``
   * - ``o_sum_opens_cycle``, ``o_sum_used``, ``o_sum_idle`` [``PORT_FIGURE_W``]
     - out
     - the opens flag and the used and idle units taken since
       ``i_comp_start``
   * - ``i_slot_go``, ``i_slot_op``, ``i_slot_index`` [``EIDX_W``]
     - in
     - a granted slot; only the three statistics operations act
   * - ``o_slot_done``, ``o_slot_rdata`` [``STATS_ENTRY_W``]
     - out
     - pulse ``RAM_LATENCY + 1`` clock cycles after a statistics slot, with
       the entry in the table layout (zero for a clear)

A T-CONT is read when it is taken and written back exactly ``STATS_LATENCY``
(3) unstalled clock cycles later. Consecutive inputs must be consecutive
engine-local indices of one port, one per unstalled clock cycle, as a pass
issues them, so the read and the write-back of a clock cycle always fall on
different halves. Read data that lands while the pipeline is stalled waits in
a two-entry queue.

A statistics slot must come in a clock cycle in which nothing is taken or
written back (a stalled clock cycle or an empty pipeline) and never address an
entry between its input and its write-back. A read slot reads the entry. A
take slot reads it and holds a clear of it: the pass's next input of that
entry adds to zero and drops the hold, and the clear slot then writes zero
only if the hold is still there. At most one take is held.

Engine hookup
~~~~~~~~~~~~~

The engine instantiates one ``cq_stats`` and feeds it from the estimate pass
at ``EST_READ_STAGE``, where the pass consumes the SLA, state, observation and
report heads:

.. list-table::
   :header-rows: 1

   * - ``cq_stats`` port
     - Engine signal
   * - ``i_stall``
     - ``est_hold``
   * - ``i_comp_start``, ``i_opens_cycle``
     - ``comp_start``, ``req.opens_cycle``
   * - ``i_valid``
     - ``est_consume & req.opens_cycle``
   * - ``i_index``
     - ``{pie, est_consume_index}``
   * - ``i_granted``
     - ``state_head.valid ? state_head.cycle_granted : '0``
   * - ``i_used``, ``i_idle``
     - ``obs_head.data_units``, ``obs_head.idle_units``
   * - ``i_slot_go``, ``i_slot_op``, ``i_slot_index``
     - ``slot_go``, ``i_slot_op``, ``i_slot_index``
   * - ``o_init_done``
     - ANDed into ``o_init_done``

The statistics write-back falls at ``EST_READ_STAGE + STATS_LATENCY`` (8),
before ``EST_WRITE_STAGE`` (25), so the pass control's slot hold already keeps
slots off every entry in flight in ``cq_stats``. A slot freezes the pass, so
``est_hold`` stalls ``cq_stats`` in the slot's clock cycle, and outside the
estimate pass its pipeline is empty. ``cq_slot_access`` keeps its own slot
done timing and, for a statistics operation, returns ``o_slot_rdata`` of
``cq_stats`` zero-extended in place of its SLA or state data, so the slot bus
must be at least ``STATS_ENTRY_W`` (192) bits wide (checked at elaboration).
The engine outputs ``o_list_opens``, ``o_list_used`` and ``o_list_idle`` are
``o_sum_opens_cycle``, ``o_sum_used`` and ``o_sum_idle``, valid with
``o_list_done``. The top level registers them with the other list figures and
passes them to ``cq_regs`` (``i_list_opens``, ``i_list_used``,
``i_list_idle``), which keeps the sums of a computation that opened a DBA
cycle as the port's ``USED_UNITS`` and ``IDLE_UNITS``.

List buffer
-----------

``cq_list_buf`` holds two banks of 512 records for one port. ``i_wr_start``
with ``i_wr_frame`` picks the bank that is not streaming for the new list,
``i_wr_en``/``i_wr_slot``/``i_wr_data`` fill it and ``i_wr_done`` with
``i_wr_count`` marks it complete. At ``i_sync`` it streams as the interface
specification says and raises ``o_miss`` or ``o_overrun``. A list completed
for a frame other than the one expected at the next sync is discarded.

Forecast unit
-------------

``cq_forecast #(VARIANT, NUM_PORTS, TCONTS_PER_PORT, FORECAST_CHANNELS)``
(one instance) takes the forecast stream, keeps each port's calendar in a
``cq_ram_1rw`` of ``FORECAST_CHANNELS x 32`` entries of ``cq_fc_entry_t``
(address ``{channel, frame[4:0]}``), and answers the engines' calendar
reads. Each port's RAM serves, in this order of priority, the engine read,
the clear walker and the intake's read-modify-write, so the engine is never
held. The intake has one share pipeline shared by all ports, with
forwarding between shares of one entry, and replays a share whose port syncs
between its read and its write. Per port it keeps the binding table (a valid
bit and an owner index per channel, in flops), a pending-clear bit per
column and per channel, and the frame of a running estimate pass. The init
sweep writes every entry of every port in parallel, ``FORECAST_CHANNELS x
32`` clock cycles.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Meaning
   * - ``o_init_done``
     - out
     - the init sweep has ended
   * - ``i_fc_valid``, ``o_fc_ready``, ``i_fc_port`` [``PORT_W``],
       ``i_fc_channel`` [``FC_CHANNEL_W``], ``i_fc_slot`` [``FC_SLOT_W``],
       ``i_fc_bytes`` [``FC_BYTES_W``]
     - in, out
     - the forecast stream of the interface specification
   * - ``i_cfg[P]``
     - in
     - ``cq_fc_cfg_t`` per port from the register file; ``enable`` is
       ``PORT_CTRL.enable & FORECAST.enable``
   * - ``i_sync[P]``, ``i_frame_number[P]``
     - in
     - the frame sequencer's accepted syncs (``o_obs_sync``) and counters
       (``o_frame_number``, which takes the new value in the clock cycle
       after the sync)
   * - ``i_rd_valid[2]``, ``i_rd_port[2]`` [``PORT_W``],
       ``i_rd_channel[2]`` [``FC_CHANNEL_W``], ``i_rd_index[2]``
       [``LOCAL_W``], ``i_rd_frame[2]`` [``FRAME_NUM_W``]
     - in
     - calendar read of engine ``e`` for one T-CONT, global port number
   * - ``o_rd_hit[2]``, ``o_rd_units[2]`` [``UNIT_W``]
     - out
     - forecast frame and its units, exactly ``FC_READ_LATENCY`` clock
       cycles after ``i_rd_valid``; ``o_rd_units`` is 0 without a hit
   * - ``i_pass_start[2]``, ``i_pass_end[2]``, ``i_pass_port[2]``
       [``PORT_W``], ``i_pass_frame[2]`` [``FRAME_NUM_W``]
     - in
     - estimate pass start and end of engine ``e``, pulses; the end comes
       after the pass's last ``i_rd_valid``
   * - ``o_events[P]``
     - out
     - ``cq_fc_events_t`` pulses to the forecast counters and
       ``IRQ.FORECAST_LATE``

An engine reads only ports it owns, so the two read ports never meet on one
RAM. The unit registers ``i_pass_end`` and takes the binding table update and
the clears of a pass end in the clock cycle after it, so they apply from the
second clock cycle after ``i_pass_end``. ``i_cfg`` is registered too, so a
change applies one clock cycle later. A sync that meets a running pass of
its own frame holds that frame's column back from the clear walker until the
pass ends. The pass start and end come late from the engines, so the
calendar compares both the running pass's frame and a starting pass's frame
with the counter before the start picks one.

The intake reads and writes one share's entry two clock cycles apart and
keeps at most two shares between read and write, so it writes one share
every two or three clock cycles that the engine and the walker leave free
(24 clock cycles for a record of 8 shares). In a clock cycle with a sync of
the record's port it neither checks, reads nor writes, so every placement
uses the counter after the sync. It follows the port's counter as
``i_frame_number`` plus ``i_sync``, which assumes that ``i_frame_number``
moves only in the clock cycle after a sync. Beside that view it registers
the distance of the record's first frame from the counter. The first frame
holds still while the record's shares are issued, so a share's distance is
that distance plus the share's index, and the test whether the share's frame
is open (a distance of 1 to 31) adds the low five bits only, which keeps the
counter's subtract off the path to the read enable.

The top level ANDs ``i_fc_valid`` and the unit's ready with ``init_done``,
so the stream takes no record before every unit's init sweep has ended, as
``STATUS.init_done`` shows it.

In the 25G/50G variant the intake counts a record's bytes in 16-byte blocks,
``ceil(bytes / 16)``, in place of 4-byte words, and the calendar holds
blocks. The estimate pass reads an entry as ``min(units x 2^s, 65535)``
quanta at its ONU's rate shift ``s``.

Engine hookup of the calendar
-----------------------------

The estimate pass's ``cq_fc_need`` sends a calendar read when it consumes
an SLA head whose entry is active with ``channel_valid`` set, in the
consuming clock cycle, with ``req.frame``, and never in a frozen clock
cycle. The answer lands ``FC_READ_LATENCY`` clock cycles later in a queue
of ``FC_READ_LATENCY + 1`` entries that the pipeline pops at
``EST_READ_STAGE + FC_READ_LATENCY + 1``, the same landing rule as the observation and report queues, and it is
carried with the T-CONT to ``EST_DBRU_STAGE`` and ``EST_GUAR_STAGE``, where
the need replaces the demand. The PI hold does not wait for the answer,
because it depends only on the stored ``fc_cycle`` and ``fc_edge``: the
state consumed at ``EST_READ_STAGE`` ORs them into the PI lane's freeze
input. ``o_fc_pass_start`` pulses with the pass's first issue and
``o_fc_pass_end`` after its last consume.

``cq_fc_need`` forms the need beside the report stage, so no stage is
added:

.. list-table::
   :header-rows: 1

   * - Stage
     - Step
   * - ``RESCALE_STAGE + 1``
     - ``B + last_grant`` when the request is late and ``fc_last`` is set,
       on the rescaled ``B``
   * - ``EST_READ_STAGE + FC_READ_LATENCY + 1``
     - pop the answer, ``U + B`` (0 units without a hit), ``U`` raised to
       the ONU's rate in the 25G/50G variant
   * - ``EST_DBRU_STAGE``
     - ``N = min(U + B, hi)`` with the lane's ``hi``, the excess ``U + B - N``,
       and ``lack`` from the fixed grant that the allocator will give, which
       ``cq_dbru_demand`` takes as ``i_need``
   * - ``EST_DBRU_STAGE + 1``
     - ``K``, the dropped units and the surplus need ``lack - min(As, lack)``
   * - ``EST_GUAR_STAGE``
     - the allocator takes ``o_alloc_demand`` with ``i_forecast``
   * - ``EST_WRITE_STAGE``
     - ``B = K`` (0 outside a forecast frame), the flags, the scratch's
       forecast flag and ``hi``

The placement pass forms ``B + (lack - a)`` and the value less the surplus
placed in its prepare and answer stages, where ``Sp = max(p - (Gt - Sna -
Sbe), 0)`` falls out of the comparison that already splits the shortfall.
The write-back clamps it to ``hi``, writes no deficit return and no
``unserved``, and the units above ``hi`` are summed one clock cycle later.
The dropped forecast units of a computation, from both passes, are summed
like the guarantee drops and leave on ``o_list_fc_dropped`` [32] with
``o_list_done``.

The frame sequencer sets ``late`` in a request from a per-port flag that is
set at a sync whose port's running computation has not finished, ORed into a
replacing request and cleared when the engine pops a request carrying it.

Low power
---------

The ONU modes of ONU doze and cyclic sleep (interface specification) add no
pass and no stall. Four units carry them.

``cq_packer_config`` keeps each ONU's mode and wake flag in flops beside its
profile indices (``cq_onu_cfg_t.mode`` and ``.wake``, ``PPE x
ONUS_PER_PORT`` entries per engine, reset to awake and clear). The table
engine writes a mode with ``o_onu_we`` and ``o_onu_mode`` high together:
the write takes ``o_onu_wdata.mode``, clears the wake flag and leaves the
other fields. ``o_onu_we`` with ``o_onu_mode`` low writes the shadow profile
index and the PLOAM request as before. A read returns the mode and the wake
flag with the other fields.

At ``i_comp_start`` the packer config takes, for every ONU of the port, four
flops beside the PLOAM request it already took: low power (mode not awake and
the flag clear), doze (low power with the mode doze), the probe frame (low
power in a frame that probes the ONU) and the effective PLOAM request. The
probe frame needs no adder per ONU: ``(f + o) mod 2^k = 0`` is ``o mod 2^k =
(-f) mod 2^k``, so the start forms ``-f`` masked to ``kd`` and to ``ks`` bits
once and each ONU compares its constant index with one of them. The ONU view
(``cq_onu_view_t``) carries ``lowpower``, ``doze`` and ``probe_frame``, and
its ``ploam_request`` is the effective request, so the charges, the surplus
rounds, the layout walk (``o_walk_ploam``) and the placement see the PLOAMu
of a probe frame without a change of their own.

The wake port is ``i_wake`` with ``i_wake_onu`` [``OIDX_W``], an ONU of the
port of the running computation, at most one per clock cycle. It sets the
ONU's flag unless a mode write of the same ONU comes in the same clock cycle.
A flag that goes from clear to set pulses ``o_wake_event`` with
``o_wake_port`` [``PIE_W``] one clock cycle later.

``cq_est_pipe`` reads the view at ``CHARGE_STAGE`` as before and carries
``lowpower``, ``doze`` and ``probe_frame`` with the ONU's figures. Its
``cq_power_gate`` decides per T-CONT whether it is served in low power,
whether it is probed, and whether it wakes its ONU:

* The low-power hold joins ``pi_hold`` at the read stage from the state's
  ``lp_cycle`` and ``lp_edge`` alone.
* The observation and report rules of Wake are formed at the read stage from
  the landed entry, the report and the state flags, and ride to
  ``FC_STAGE`` in registers of their own. They are not a field of the side
  figures, because the gate reads its inputs from that record, and a field
  written back into it makes a combinational loop through one variable that
  the simulator may evaluate in the wrong order. The forecast rule is formed where
  the calendar answer lands (``FC_STAGE``), on the units at the T-CONT's
  rate.
* Service in low power, the probe and the forecast service are decided at
  ``FC_STAGE``, where the view and the calendar answer have both landed, and
  are registered there, well ahead of ``DBRU_STAGE``. The demand stage and
  the allocator take the forecast service in place of the calendar hit, so a
  sleeping ONU's forecast frame takes its demand, its poll countdown and its
  need as any T-CONT in low power, while the hit still sets ``fc_last`` and
  ``fc_cycle``. Beside the demand stage's second clock cycle
  ``cq_fc_need`` keeps ``B = N`` for such a frame instead of ``K`` and drops
  the whole excess into the pass's forecast drop figure, and its scratch has
  the forecast flag low.
* ``cq_guar_alloc`` takes ``i_lowpower`` and ``i_probe`` from those registers
  with the port's probe size (see Guaranteed allocator).
* The need is 0 in low power, so hungry, weights and deficits clear through
  the existing path. The zero is a third pick, from registers, beside the
  forecast need's pick into the need register.
* The write stage updates the five low-power flags, sets the scratch's
  ``probe`` bit for a probe that took records, and raises ``o_wake`` with
  ``o_wake_onu`` (the T-CONT's ONU) with ``o_wb`` for the packer config, at
  most one per clock cycle.

``cq_place_pipe`` places a probe as any grant. It drops a probe's shortfall
instead of returning it to the deficits or the carry, leaves it out of the
dropped guaranteed units, and counts the probes it places with ``p > 0``, one
clock cycle after the answer as it sums the drops. The count goes out with the list's done as
``o_list_probes`` [``COUNT_W``].

``cq_regs`` holds ``POWER`` and ``WAKE`` in each ``cq_port_regs``, which
drive ``o_port_cfg[p].probe_size``, ``.doze_log2``, ``.sleep_log2`` and
``.wake_threshold`` into the snapshot. It counts ``WAKES`` from each
engine's ``o_wake_event`` and ``o_wake_port``, and adds ``o_list_probes`` to
``PROBES`` when the list's done comes with ``o_done_in_time`` from the frame
sequencer. A flag per port, set by a sync while the computation runs or in the
clock cycle that pops its request, keeps it low. A wake sets
``IRQ.ONU_WAKE`` (bit 9). The table engine's operation 2 of table
4 checks the mode value, answers bad command for 3 and writes with
``o_onu_mode`` high. It is not checked against the commit window.

Engine unit ports
-----------------

The engine's units are built apart, so their ports are fixed here. Widths
named in capitals come from ``cq_pkg``; ``LIDX_W = $clog2(TCONTS_PER_PORT)``,
``EIDX_W = $clog2(PPE) + LIDX_W``, ``PIE_W = max($clog2(PPE), 1)`` and
``OIDX_W = $clog2(ONUS_PER_PORT)``.

``cq_pi_lane #(VARIANT)``: ``i_stall``; ``i_valid``, ``i_init``,
``i_update``, ``i_freeze``; ``i_gsum``, ``i_isum`` [``OBS_W``:0];
``i_count`` [``FRAME_CNT_W``]; ``i_fixed_size`` [``UNIT_W``],
``i_fixed_interval`` [3]; ``i_assured``, ``i_maximum`` [``UNIT_W``];
``i_scale`` [``SCALE_W``]; ``i_idle_setpoint`` [``SETPOINT_W``];
``i_kp``, ``i_ki`` [``GAIN_W``]; ``i_integral`` [``INTEGRAL_W``],
``i_demand`` [``UNIT_W``], ``i_pi`` (``cq_pi_state_t``); ``i_shift``
[``SHIFT_W``], two clock cycles after the rest. Outputs after exactly
``PI_LATENCY`` (16) unstalled clock cycles: ``o_valid``, ``o_integral``,
``o_demand``, ``o_pi``, ``o_assured_scaled``, ``o_lo``, ``o_hi``.
``i_stall`` holds every stage, valid included.

``cq_pi_multiply``: ``i_stall``; ``i_valid`` (for its assertion);
``i_multiplicand`` [16], ``i_triple`` [18] (three times the multiplicand),
``i_factor`` [16] and the signed ``i_offset`` [18]. ``o_product`` [34] is
``(i_offset << 16) + i_multiplicand x i_factor`` modulo ``2^34``, exactly
three unstalled clock cycles after its inputs. It has no valid of its own,
so the lane reads each product with the stage its inputs came from.

``cq_pi_gain_multiply``: ``i_stall``; ``i_valid`` (for its assertion);
the signed ``i_error`` [``ERROR_W``], ``i_kp`` and ``i_ki`` [``GAIN_W``].
``o_proportional`` (``(i_kp x i_error) >> 12``, signed) and ``o_increment``
(``(i_ki x i_error) >> 4``, signed) come exactly four unstalled clock cycles
after their inputs.

``cq_guar_alloc #(VARIANT)``: ``i_stall``; ``i_pass_start`` loads the
budget from ``i_budget`` [``COUNT_W``] and clears the first-refused record;
``i_valid``, ``i_index`` [``LOCAL_W``], ``i_active``, ``i_fixed_size``,
``i_fixed_interval``, ``i_countdown`` [3], ``i_assured_grant``
(``min(As, demand)``), ``i_demand``, ``i_forecast`` (no poll is due and the
poll countdown becomes 0), ``i_carry``, ``i_grant_cap`` [``UNIT_W``]
(``FRAME - GMAX - PLOAMU``), ``i_poll_size`` [``UNIT_W``], ``i_poll_interval``,
``i_poll_countdown`` [``POLL_W``], ``i_carry_age`` [``CARRY_AGE_W``],
``i_lowpower`` (served in low power, never with ``i_forecast``), ``i_probe``
(probed) and ``i_probe_size`` [``UNIT_W``].
Outputs after exactly ``GUAR_LATENCY`` unstalled clock cycles: ``o_valid``,
``o_index``, ``o_countdown``, ``o_grant`` (``g``), ``o_records`` [2],
``o_took``, ``o_carry``, ``o_last_grant``, ``o_poll_countdown``
[``POLL_W``], ``o_carry_age`` [``CARRY_AGE_W``], ``o_dropped`` [``UNIT_W +
2``, cap and age drops together]. Held outputs:
``o_refused_any`` and ``o_first_refused`` [``LOCAL_W``]. An inactive T-CONT
passes with zero grant and is never refused. A T-CONT in low power keeps its
carry and carry age, drops nothing, and takes records only as a probe with
``g > 0``, when the free records hold them; a probe that does not fit is
refused as any grant.

``cq_power_gate``: combinational, with ``i_clk``, ``i_rst_n``, ``i_fc_valid``
and ``i_write_valid`` for its assertions only. Request: ``i_opens_cycle``,
``i_wake_threshold`` [``UNIT_W``] (``Wt``). Read stage: ``i_read_known``
(active T-CONT with valid state), the stored flags ``i_read_lp_last``,
``i_read_lp_prior``, ``i_read_lp_cycle``, ``i_read_awake_cycle``,
``i_read_lp_edge``, ``i_read_dbru_seq`` [``SEQ_W``], the closed observation's
``i_read_obs_invalid`` and ``i_read_obs_data`` [``OBS_W``] and the report
``i_read_report``; outputs ``o_read_hold`` (``lp_cycle | lp_edge``) and
``o_read_evidence`` (wake rule 1 or 2 of a known T-CONT). Forecast stage:
``i_fc_known``, ``i_fc_evidence``, the view's ``i_fc_lowpower``,
``i_fc_doze`` and ``i_fc_probe_frame``, the SLA entry's ``i_fc_probe``, the
calendar's ``i_fc_hit`` and ``i_fc_units`` [``UNIT_W``] at the T-CONT's
rate; outputs ``o_fc_lowpower`` (served in low power), ``o_fc_probe``,
``o_fc_forecast`` (a forecast frame served as such) and ``o_fc_wake``. Write
stage: ``i_write_lowpower`` (a low-power computation of the ONU) and the
stored ``i_write_lp_last``, ``i_write_lp_cycle``, ``i_write_awake_cycle``,
``i_write_lp_edge``; outputs the five new flags ``o_write_lp_last``,
``o_write_lp_prior``, ``o_write_lp_cycle``, ``o_write_awake_cycle``,
``o_write_lp_edge``.

``cq_fc_need #(VARIANT, READ_STAGE, DBRU_STAGE, GUAR_STAGE, WRITE_STAGE)``:
``i_hold`` holds the stage registers, and ``i_comp_start`` clears the
dropped units. Read stage: ``i_consume``, ``i_active``, ``i_channel_valid`` and
``i_channel`` [``FC_CHANNEL_W``]; outputs the calendar read ``o_rd_valid``
and ``o_rd_channel``, answered by ``i_rd_hit`` and ``i_rd_units``
[``UNIT_W``] exactly ``FC_READ_LATENCY`` clock cycles later. Forecast stage:
``i_fc_valid``, ``i_fc_read``, ``i_fc_backlog`` [``UNIT_W + 1``] and
``i_fc_rate_shift`` [``SHIFT_W``]; outputs ``o_fc_hit`` and ``o_fc_units``
[``UNIT_W``] at the T-CONT's rate. Demand stage: ``i_dbru_valid`` (for the
assertions only), the lane's ``i_dbru_hi`` and ``i_dbru_assured_scaled``,
the SLA entry's ``i_dbru_fixed_size`` and the state's
``i_dbru_fixed_countdown`` [3]; output ``o_dbru_lack`` [``UNIT_W``] to
``cq_dbru_demand``. Its second clock cycle takes ``i_sleep`` (served in low
power). Allocator stage: ``o_guar_surplus`` (``lack - min(As, lack)``) and
``o_guar_lack`` [``UNIT_W``], the lack for the check of the allocator's
demand. Write stage: ``i_write`` and ``i_write_active``; outputs
``o_write_hit``, ``o_write_backlog`` (``K``, or ``N`` when asleep) and
``o_write_hi`` [``UNIT_W``]. Held output: ``o_dropped`` [32], the pass's
dropped forecast units.

``cq_est_charge #(VARIANT)``: combinational. It takes the lookup's
``i_view`` (``cq_onu_view_t``) and gives the opening charge ``o_open``
[``UNIT_W + 1``], ``o_shift`` [``SHIFT_W``] (0 outside the 25G/50G
variant), ``o_fec``, ``o_ploam``, ``o_lowpower``, ``o_doze`` and
``o_probe_frame``.

``cq_est_sums #(VARIANT)``: ``i_hold`` holds the need stage's weights, and
``i_comp_start`` clears the sums. Need stage: ``i_need_active``,
``i_need_weight`` [``WEIGHT_W``], ``i_need_fec``, ``i_need`` and ``i_need_residual_na`` [``UNIT_W``]. Write stage:
``i_write``, ``i_took``, ``i_records`` [2] and ``i_dropped`` [``UNIT_W +
2``]. Held outputs: ``o_records_taken`` [``COUNT_W``], ``o_weight_na`` and
``o_weight_be`` [``COST_SUM_W``] and ``o_dropped`` [32], the dropped
guaranteed units added a clock cycle after their write-back.

``cq_dbru_demand``: a pipeline of exactly ``DBRU_LATENCY`` (2) clock cycles
that takes one T-CONT per clock cycle, placed after the PI lane. ``i_stall``
holds every stage, valid included. Inputs: ``i_valid``, ``i_active`` (active
SLA entry), ``i_init`` (state initialized in this pass), ``i_reporting``
(status-reporting SLA entry), ``i_opens_cycle``, ``i_stale_limit``
[``AGE_W``]; the report entry ``i_report_seq`` [``SEQ_W``] and
``i_report_occupancy`` [``OCCUPANCY_W``]; the state's ``i_dbru_seq``,
``i_dbru_age`` and ``i_remaining``; the lane's ``i_lo``, ``i_hi``,
``i_demand`` [``UNIT_W``], ``i_integral`` [``INTEGRAL_W``], ``i_pi``
(``cq_pi_state_t``) and ``i_assured_scaled`` [``UNIT_W``];
``i_forecast`` and ``i_need`` [``UNIT_W``], the forecast frame and its
``lack``. Outputs: ``o_valid``, ``o_demand``, ``o_alloc_demand`` (``i_need``
in a forecast frame, else ``o_demand``), ``o_assured_grant``
(``min(i_assured_scaled, o_alloc_demand)``), ``o_integral``, ``o_pi``,
``o_dbru_seq``, ``o_dbru_age``, ``o_remaining``. The rule is
the interface specification's reported demand, which also closes the epoch
and the low run and clears ``probe`` and ``fresh``, keeping ``caution`` as
the PI update left it. An inactive T-CONT passes its demand,
integral and state fields through unchanged. The first stage settles sequence, age, remaining occupancy and
freshness, and the second clamps and picks the demand. The second stage also
forms the allocator's assured grant, a clock cycle ahead of the allocator,
because the compare in front of the allocator's adder left too little of its
clock cycle.

``cq_burst_packer #(VARIANT, PPE, ONUS_PER_PORT)``: ONU config port
``i_onu_we``, ``i_onu_mode``, ``i_onu_re``, ``i_onu_addr`` [``PIE_W + OIDX_W``],
``i_onu_wdata``, ``o_onu_rdata`` (``cq_onu_cfg_t``, one clock cycle after
``i_onu_re``); computation ``i_comp_start``, ``i_commit``, ``i_port``
[``PIE_W``], ``i_frame`` [``FRAME_NUM_W``], ``i_doze_log2``,
``i_sleep_log2`` [``PROBE_LOG2_W``], ``i_gap`` [``NUM_PROFILES``][``UNIT_W``], ``i_shift``
[``NUM_PROFILES``][``SHIFT_W``], ``i_fec`` [``NUM_PROFILES``],
``i_quiet_start``, ``i_quiet_end``, ``i_spill`` [``UNIT_W``], ``i_onu_start``
[``OIDX_W``]; ONU view ``i_charge_en``, ``i_charge_onu`` [``OIDX_W``],
``o_onu_view`` (``cq_onu_view_t``); wake ``i_wake``, ``i_wake_onu``
[``OIDX_W``], ``o_wake_event``, ``o_wake_port`` [``PIE_W``]; accumulate ``i_acc_valid``, ``i_acc_onu`` [``OIDX_W``],
``i_acc_units`` [``UNIT_W``], ``i_acc_records`` [2], ``i_acc_surplus``; layout ``i_layout_start``,
``o_layout_done``, ``o_deferred_count`` [``COUNT_W``], ``o_gap_total`` [24],
``o_records_used`` [``COUNT_W``]; placement ``i_place_valid``,
``i_place_onu`` [``OIDX_W``], ``i_place_units`` [``UNIT_W``],
``i_place_records`` [2], ``i_place_alloc_id`` [``ALLOC_ID_W``],
``i_place_dbru``; ``o_place_valid``, ``o_place_deferred`` and
``o_place_units`` [``UNIT_W``] (the placed grant ``p``, without the PLOAMu)
exactly ``PLACE_LATENCY`` clock cycles after ``i_place_valid``; ``o_rec_valid``,
``o_rec_slot`` [``SLOT_W``], ``o_rec`` (``cq_record_t``);
``o_granted_units`` [24], the sum since ``i_comp_start``. Placement has no
stall input: the engine spaces T-CONTs with ``r`` records ``r`` clock cycles
apart.

``cq_surplus_alloc #(VARIANT, ONUS_PER_PORT)`` has the ports below (besides
``i_clk`` and ``i_rst_n``), with ``CHARGE_W = UNIT_W + 1``. The charge of an
ONU is ``open_o = gap_o + L_o(d0_o)``. ``i_comp_start`` and ``i_load`` come
only while no T-CONT is inside the unit and ``i_round_start`` while none has
passed stage 0, and marks come only between ``i_comp_start`` and the first
``i_load``. The held outputs are final in the clock cycle after the last
T-CONT's ``o_valid``.

.. list-table:: ``cq_surplus_alloc`` ports
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``i_comp_start``
     - in
     - 1
     - clears every ONU total and flag and ``o_charges``
   * - ``i_mark_valid``
     - in
     - 1
     - a T-CONT took guaranteed records in the estimate pass
   * - ``i_mark_onu``
     - in
     - ``OIDX_W``
     - its ONU, whose flag is set
   * - ``i_mark_units``
     - in
     - ``UNIT_W``
     - its grant ``g``
   * - ``i_mark_charge``
     - in
     - ``CHARGE_W``
     - ``open_o`` of that ONU
   * - ``i_mark_fec``, ``i_mark_shift`` [``SHIFT_W``], ``i_mark_ploam``
     - in
     - 1, 2, 1
     - the ONU's FEC enable, rate shift and PLOAM request
   * - ``o_charges``
     - out
     - 32
     - ``OH + CG`` of the takings since ``i_comp_start``, four clock cycles
       after the mark
   * - ``i_load``
     - in
     - 1
     - loads ``C`` and ``Fr`` before the first round
   * - ``i_capacity``
     - in
     - ``UNIT_W``
     - ``C`` from the estimate pass
   * - ``i_free_records``
     - in
     - ``COUNT_W``
     - ``Fr`` from the estimate pass
   * - ``i_round_start``
     - in
     - 1
     - starts a round, takes ``i_later`` and ``i_quantum``, clears the unmet
       record and the later-round weight
   * - ``i_later``
     - in
     - 1
     - the round is a later round (NA2, BE2), else a first round
   * - ``i_quantum``
     - in
     - ``QUANTUM_W``
     - ``q`` of the round
   * - ``i_stall``
     - in
     - 1
     - holds every stage, valid included
   * - ``o_hold``
     - out
     - 1
     - the unit takes no T-CONT and the clock cycle counts for no stage, as
       for ``i_stall``; from a register
   * - ``i_valid``
     - in
     - 1
     - one T-CONT
   * - ``i_index``
     - in
     - ``LOCAL_W``
     - its local index
   * - ``i_active``
     - in
     - 1
     - its SLA entry is active
   * - ``i_weight``
     - in
     - ``WEIGHT_W``
     - ``w``
   * - ``i_residual``
     - in
     - ``UNIT_W``
     - ``L`` of the round's tier
   * - ``i_deficit``
     - in
     - ``DEFICIT_W``, signed
     - ``D`` of the round's tier
   * - ``i_grant``
     - in
     - ``UNIT_W``
     - ``Gt``
   * - ``i_records``
     - in
     - 2
     - ``Rt``
   * - ``i_onu``
     - in
     - ``OIDX_W``
     - its ONU
   * - ``i_charge``
     - in
     - ``CHARGE_W``
     - ``open_o`` of its ONU
   * - ``i_fec``, ``i_shift`` [``SHIFT_W``], ``i_ploam``
     - in
     - 1, 2, 1
     - its ONU's FEC enable, rate shift and PLOAM request
   * - ``o_valid``
     - out
     - 1
     - exactly ``SURPLUS_LATENCY`` (10) clock cycles with neither stall nor
       hold after ``i_valid``
   * - ``o_index``
     - out
     - ``LOCAL_W``
     - its local index
   * - ``o_given``
     - out
     - ``UNIT_W``
     - ``given``, 0 for a T-CONT the round passes over
   * - ``o_grant``
     - out
     - ``UNIT_W``
     - ``Gt`` after the round
   * - ``o_records``
     - out
     - 2
     - ``Rt`` after the round
   * - ``o_residual``
     - out
     - ``UNIT_W``
     - ``L`` after the round
   * - ``o_deficit``
     - out
     - ``DEFICIT_W``, signed
     - ``D`` after the round
   * - ``o_unmet``
     - out
     - 1
     - ``given < want`` in a first round
   * - ``o_capacity``
     - out
     - ``UNIT_W``
     - ``C`` now, held
   * - ``o_free_records``
     - out
     - ``COUNT_W``
     - ``Fr`` now, held
   * - ``o_later_weight``
     - out
     - ``COST_SUM_W``
     - ``W`` of the later round in 1/256 weight units (``w x cf_o``),
       summed by the running first round, held
   * - ``o_unmet_any``
     - out
     - 1
     - a T-CONT of the round was unmet, held
   * - ``o_first_unmet``
     - out
     - ``LOCAL_W``
     - the first unmet T-CONT of the round, held
   * - ``o_charged``
     - out
     - ``UNIT_W``
     - charges paid by the takings of the round, held; 0 in a later round

``cq_engine #(VARIANT, ENGINE, NUM_PORTS, TCONTS_PER_PORT, ONUS_PER_PORT)``:
``o_init_done``; ``i_req_valid``, ``i_req``, ``o_req_pop``; ``o_sla_rd_en``,
``o_sla_rd_bank``, ``o_sla_rd_index`` [``EIDX_W``], ``i_sla_rd_data``;
``o_sla_wr_en``, ``o_sla_wr_bank``, ``o_sla_wr_index``, ``o_sla_wr_data``;
``o_obs_port`` [``PIE_W``], ``o_obs_rd_en``, ``o_obs_rd_index``
[``LIDX_W``], ``i_obs_rd_data``, ``o_obs_clr_en``, ``o_obs_clr_index``,
``i_obs_count``, ``o_obs_read_done``; ``o_dbru_rd_en``, ``o_dbru_rd_index``
[``LIDX_W``], ``i_dbru_rd_data`` (``cq_report_t``); ``o_fc_rd_valid``,
``o_fc_rd_port`` [``PORT_W``], ``o_fc_rd_channel`` [``FC_CHANNEL_W``],
``o_fc_rd_index`` [``LOCAL_W``], ``o_fc_rd_frame`` [``FRAME_NUM_W``],
``i_fc_rd_hit``, ``i_fc_rd_units`` [``UNIT_W``] (exactly
``FC_READ_LATENCY`` clock cycles after the read); ``o_fc_pass_start``,
``o_fc_pass_end``, ``o_fc_pass_port`` [``PORT_W``], ``o_fc_pass_frame``
[``FRAME_NUM_W``]; ``i_slot_req``, ``i_slot_op``,
``i_slot_shadow``, ``i_slot_index`` [``EIDX_W``], ``i_slot_wdata``
[``TABLE_DATA_W``], ``o_slot_done``, ``o_slot_rdata`` [``TABLE_DATA_W``]; ``i_onu_we``,
``i_onu_mode``, ``i_onu_re``, ``i_onu_addr``, ``i_onu_wdata``, ``o_onu_rdata``
(to the packer); ``o_wake_event``, ``o_wake_port`` [``PIE_W``] (from the
packer);
``o_copy_done``, ``o_copy_port`` [``PORT_W``]; ``o_list_port``
[``PORT_W``], ``o_list_frame``, ``o_list_start``, ``o_list_wr_en``,
``o_list_wr_slot``, ``o_list_wr_data``, ``o_list_done``, ``o_list_count``
[``COUNT_W``], ``o_list_granted`` [32], ``o_list_capacity`` [32],
``o_list_deferred`` [``COUNT_W``], ``o_list_dropped`` [32],
``o_list_fc_dropped`` [32], ``o_list_probes`` [``COUNT_W``],
``o_list_opens``, ``o_list_used``, ``o_list_idle`` [32]. Ports are global numbers on every
output. ``i_obs_count`` is the closed count of the port on ``o_obs_port``.

``cq_state_store #(NUM_PORTS, TCONTS_PER_PORT)``: ``o_init_done``;
``i_port_in_engine`` [``PIE_W``], ``i_issue``, ``i_issue_index``
[``LIDX_W``], ``i_round_running``, ``i_place_running``; ``i_est_wb``,
``i_est_wb_index``, ``i_est_state``, ``i_est_scratch``; ``i_round_wb``,
``i_round_wb_index``, ``i_round_scratch``; ``i_place_wb``,
``i_place_wb_index``, ``i_place_state``; ``i_slot_state``, ``i_slot_write``,
``i_slot_index`` [``EIDX_W``], ``i_slot_wdata`` (``cq_state_t``);
``o_state_rdata`` [2] and ``o_scratch_rdata`` [2], the read data of the even
and odd halves ``RAM_LATENCY`` clock cycles after the read. The running pass
selects the write-back: placement for the state, rounds for the scratch,
otherwise the estimate pass. The sweep writes zero to every state entry. A
half takes its address from the sweep, else the slot, else the write-back,
else the pass read, and at most one of the last three uses a half in a clock
cycle (asserted).

``cq_land_queues #(EST_DEPTH, PLACE_DEPTH)``: ``i_issue``, ``i_issue_half``,
``i_est_running``, ``i_round_running``, ``i_place_running``,
``i_obs_rd_en``, ``i_dbru_rd_en``; the read data ``i_sla_rd_data``,
``i_state_rdata`` [2], ``i_scratch_rdata`` [2], ``i_obs_rd_data``,
``i_dbru_rd_data``; the pops ``i_est_consume``, ``i_round_consume``,
``i_place_consume`` with ``i_opens_cycle`` (``i_comp_start`` is only
checked); the heads ``o_sla_head``, ``o_state_head``, ``o_obs_head``,
``o_report_head``, ``o_scratch_head``. SLA, state and scratch data land
``RAM_LATENCY`` clock cycles after the read, observations and reports
``OBS_LATENCY``. The engine sizes the SLA, state, observation and report
queues at ``EST_FIFO_DEPTH`` (5) and the scratch queue at
``PLACE_FIFO_DEPTH`` (4).

``cq_slot_access #(NUM_PORTS, TCONTS_PER_PORT)``: ``i_slot_go``,
``i_slot_bank``, ``i_slot_op``, ``i_slot_index``, ``i_slot_wdata``
[``TABLE_DATA_W``]; ``o_slot_state``, ``o_slot_write`` to the state store;
``o_slot_done``, ``o_slot_rdata``; the estimate pass's
``i_port_in_engine``, ``i_active_bank``, ``i_est_running``, ``i_issue``,
``i_issue_index``, ``i_commit``, ``i_est_consume``,
``i_est_consume_index``, ``i_sla_head``; the SLA table ports as on
``cq_engine``; ``i_state_rdata`` [2], ``i_stats_done`` (only checked) and
``i_stats_rdata`` [``STATS_ENTRY_W``]. An SLA slot takes the SLA table ports
in its clock cycle. ``o_slot_done`` pulses ``RAM_LATENCY + 1`` clock cycles
after ``i_slot_go``.

``cq_list_stage #(TOTAL_W, FIGURE_W)``: ``i_comp_start``, ``i_rec_valid``,
``i_rec_slot``, ``i_rec``, ``i_layout_done``, ``i_deferred`` [``COUNT_W``],
``i_gap_total`` [``TOTAL_W``], ``i_capacity_base`` [``FIGURE_W``];
``o_wr_en``, ``o_wr_slot``, ``o_wr_data`` one clock cycle after the packer's
record; ``o_count``, the records written since ``i_comp_start``;
``o_deferred`` and ``o_capacity`` (``i_capacity_base`` less the gaps),
taken at ``i_layout_done``.

``cq_init_sweep #(DEPTH)``: ``o_busy``, high from reset for ``DEPTH`` clock
cycles, and ``o_addr``, which counts from 0 to ``DEPTH - 1`` meanwhile.

Engine hookup of the report store
---------------------------------

The estimate pass reads the report store of the port on ``o_obs_port`` with
``o_dbru_rd_en = est_running & issue`` and ``o_dbru_rd_index =
issue_index``, in every estimate pass whether or not it opens a DBA cycle.
The placement pass never reads the store. Consecutive indices alternate
halves and a freeze only leaves clock cycles without a read, so the store's
rule of no half read twice in a row holds (asserted). The top level registers
the request and the read data once each, so ``i_dbru_rd_data`` lands
``OBS_LATENCY`` clock cycles after the read, follows ``report_land_r`` of
``cq_land_queues`` into a
report queue of ``EST_FIFO_DEPTH`` entries and is popped with
``est_consume``.

The report reaches ``cq_dbru_demand``, which sits between the PI lane and the
guaranteed allocator, so the estimate stages are:

.. list-table::
   :header-rows: 1

   * - Stage
     - Value
     - Made of
   * - ``EST_READ_STAGE``
     - 5
     - ``OBS_LATENCY + 1``
   * - ``EST_DBRU_STAGE``
     - 21
     - ``EST_READ_STAGE + PI_LATENCY``
   * - ``EST_GUAR_STAGE``
     - 23
     - ``EST_DBRU_STAGE + DBRU_LATENCY``
   * - ``EST_WRITE_STAGE``
     - 25
     - ``EST_GUAR_STAGE + GUAR_LATENCY``, odd as every write-back distance

The side figures of ``cq_est_pipe`` carry the init flag and the report to
``EST_DBRU_STAGE``, where ``cq_dbru_demand`` takes them with the state's
``dbru_seq``, ``dbru_age`` and ``remaining``, the SLA entry's ``active`` and
``reporting`` bits, ``req.opens_cycle``, ``req.cfg.stale_limit`` and the
lane's ``lo``, ``hi``, scaled assured figure, demand and integral. It stalls
with ``est_hold``. The allocator takes its demand from ``o_alloc_demand`` and
its assured grant from ``o_assured_grant``, and the lane's ``lo`` is delayed
by ``DBRU_LATENCY`` registers that also hold on ``est_hold``. The written
state takes its integral and demand from the
unit, and its ``dbru_seq``, ``dbru_age``, ``remaining`` and PI fields from
the unit's outputs carried to ``EST_WRITE_STAGE``.

The unit also takes the rescaled state's ``rate_shift`` (``i_shift``), the
freeze flag of ``cq_rescale`` (``i_freeze``) and the stored demand, integral
and PI fields (``i_stored_*``). In the 25G/50G variant a new report's
occupancy becomes ``remaining = ceil(occupancy / 2^(2 - s))`` quanta as it is
taken.

The placement pass writes back every T-CONT, and its answer stage lowers
``remaining`` by the placed grant ``p``, saturating at zero.
