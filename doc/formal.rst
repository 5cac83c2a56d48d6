Formal proofs
=============

We prove with SymbiYosys the two invariants of the requirements that random
simulation is least likely to break: the downstream FEC buffer never holds more
than the bound MAC Control computed, and placed upstream windows never overlap.
Two more proofs show that ``bat_disc`` never hands out an LLID twice or loses
one, and that ``bat_stats`` counts every event exactly once. A bounded proof
shows that the 1G frame buffer delivers every frame once, in order and with
its own context.
Each proof is a harness in ``formal/`` that instantiates the unit, constrains
its inputs with assumptions and binds a checker module into it. ``make formal``
runs every ``formal/*.sby`` in ``build/formal``, with each proof's log in
``build/formal/<proof>.log``, and fails unless every task of every proof ends
in PASS. A failed, undecided, timed-out or crashed task is a failure. The
proofs run side by side, and their tasks share ``JOBS`` job slots, so at most
``JOBS`` tasks run at once.

The checker modules hold each property twice. With ``FORMAL`` defined it is an
immediate assertion, which is the form that Yosys takes, and otherwise it is a
concurrent assertion, so the same modules can be bound into a simulation
(see `Simulation`_).

Downstream FEC buffer
---------------------

The bound is split at the link from ``bat_ds_mac`` to ``bat_ds_pcs``. A rule on
that link, in ``bat_fv_ds_side_rule``, is assumed at the PCS input in one proof
and checked at the MAC output in the other, from the same module, so the two
halves meet exactly.

The rule mirrors the stream as the interface specification describes it
(Downstream codeword stream). Blocks count from the first cycle after the
sweep, slot 0 before slot 1. An all-idle block that meets a deficit is deleted,
any other block takes the next data position, and the 27th data block adds 4
to the deficit. On this mirror the rule is:

- An /S/ sideband is never given during the sweep.
- At every /S/ block the deficit is zero, ``side.phase`` is the mirrored data
  position and ``side.bound`` is at most 40.
- Until the next /S/ block, the deficit after every block is at most the bound
  of the latest /S/.
- Before the first /S/ block after reset, every block is all-idle.

PCS under the rule
~~~~~~~~~~~~~~~~~~

``ds_pcs_bound.sby`` takes ``bat_ds_pcs`` with free blocks and sideband,
reset first, and a sweep that ends once per reset. Resets may come at any
time after that. It is a full proof by k-induction at depth 8.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - property
     - statement
   * - ``a_occupancy_bound``
     - ``occ_r`` is at most 2 plus the bound latched with the latest /S/
       block written into the buffer
   * - ``a_no_overflow``
     - the buffer never overflows and ``o_fatal`` never rises
   * - ``a_no_underflow``
     - the line never reads a block that was not written
   * - ``a_occupancy_exact``
     - four cycles after a block enters, ``occ_r`` equals the kept blocks that
       the line's data slots have not read, computed from the mirror
   * - ``a_line_exact``
     - the line schedule is at slot ``(pos - deficit) mod 31`` of the mirror
       four cycles earlier
   * - ``a_state_exact``, ``a_live_exact``, ``a_bound_exact``
     - the PCS's own position, deficit, pipeline start and latched bound
       follow the mirror, one to four cycles behind
   * - ``a_rule_state``
     - the mirror stays inside a codeword and within the latest bound

Before the first /S/ the PCS latches a bound of 0, and idle alone keeps the
occupancy at 2, which is why the rule asks for idle there.

MAC against the rule
~~~~~~~~~~~~~~~~~~~~

``ds_mac_side.sby`` takes the whole ``bat_ds_mac`` at its full size and checks
the rule on ``o_xgmii`` and ``o_side``. It is a full proof by k-induction at
depth 5, so the rule holds at every cycle after reset, for frames of every
length that the MAC passes up to its 2,000-byte maximum (125 beats). The
inputs are free except for reset first, a sweep that ends once per reset, and
the interface rules: TKEEP contiguous from byte 0 and full on every
beat but a last one, an AXI-S offer held until it is taken (its data may
change, because no data byte reaches the rule), REGISTER and GATE descriptors
held until taken, and a GATE count of 1 to 4. ``i_now``, ``i_cfg`` and the
LLID masks are free. The beat data, the FCS, the preamble LLID and the GATE
lateness and LLID checks are cut points (free values), because no data byte
can make a block all-idle and a cancel only withholds a start. The script
stops if one of these names no longer matches, and it maps the FIFO to flops
so that the data bits without a reader drop out of the model.

The rule alone is not inductive, because it says nothing of the state that
keeps it. ``bat_fv_ds_mac_chk`` therefore carries lemmas, and the proof checks
them together with the rule:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - property
     - statement
   * - ``a_out_side``, ``a_out_idle``, ``a_out_mirror``, ``a_out_bound``
     - the output four cycles on carries the scheduler's /S/ sideband, its
       busy slots as the only non-idle blocks, its mirror and its latest bound
   * - ``a_out_ramp``
     - in the four cycles after the sweep the output mirror counts the idle
       blocks that were already in the pipeline, two a cycle
   * - ``a_delay_chain``
     - each stage of the checker's delay lines follows from the one behind it
   * - ``a_tx_stages``
     - the transmit stages hold the scheduler's cycles of one to three cycles
       before, each well formed and each following from the one before it (a
       tail after a last beat of more than 11 bytes, a first beat after a
       start in slot 1, one lane offset through a frame, no last beat right
       after a frame end)
   * - ``a_sched_ranges``
     - after a frame end the trailing busy blocks, the tail and the lane
       offset follow from the last beat
   * - ``a_fifo_beats``, ``a_staged_beat``, ``a_ingress_count``,
       ``a_fifo_room``, ``a_head_index``
     - the FIFO and the ingress stage hold client beats in order, at most 125
       a frame, each indexed from its first beat, and the FIFO head is the
       beat the scheduler reads next
   * - ``a_fifo_feed``
     - the beat after the FIFO head is in the FIFO or staged, and the ingress
       stalls only on a nearly full FIFO, so a client frame is never starved
   * - ``a_sweep_state``
     - the scheduler, the ingress and the FIFO are idle in the sweep and in
       the cycle after it
   * - ``a_rule_sched``, ``a_idle_before``, ``a_bound_exact``
     - the scheduler's own deficit stays within the bound of its latest
       start, the scheduler is idle before its first start, and each bound
       follows from the start position
   * - ``a_body_state``, ``a_body_span``
     - inside a frame the mirror follows the span from the start, and the
       span, its split into codewords and position, the beat index and the
       cycle before agree
   * - ``a_hold_state``, ``a_after_hold``
     - after a frame end the FEC hold counts exactly the frame blocks, parity
       blocks and deficit left before the next start, and it ends with the
       deficit

The depth is 5 because the output register joins the last transmit stage
with the characters it kept from the cycle before, and no stage of the checker
holds that cycle. At depth 4 the induction fails on ``a_out_idle`` from such a
state. Five steps put that cycle into the trace.

The cover task reaches, within 24 cycles of reset, a frame that crosses a
codeword boundary, two deleted gap blocks in one cycle, an /S/ in slot 1 after
a deletion in slot 0 of the same cycle, and an MPCP /S/ with bound 4.

Window placement
----------------

``grant_overlap.sby`` takes ``bat_grant`` at full width, with the three
request ports, RTT writes, GATE handshakes, list pops and host reads free.
It is a full proof by k-induction at depth 8.

The environment keeps to these rules:

- ``localTime`` is zero after reset and advances by 0 or 1 TQ per cycle, as
  ``bat_time`` gives. The induction step starts from any value, so the 2^32
  wrap is covered.
- The configuration is held after reset.
- A requester holds its offer until it is taken, and no request is offered
  while ``o_horizon`` is above 2^27 TQ. The expected-arrival list holds at
  most 512 windows of at most 209,117 TQ each (length, discovery span and a
  gap of at most 131,070 TQ), so popped in time order the schedule stays
  below this.
- The list is popped only when it has a head, and host reads are reads.

With the 1.25 Gb/s path the proof must cover windows of both rates. The
harness then leaves the LLID rate vector and the rate of each discovery
request free, so that any sequence of 10G and 1G windows is placed, and
``a_no_overlap`` takes the gap of the previous window's own rate, ``G`` or
``G1``. ``G1`` is at most 131,070 TQ like ``G``, so the bound on a listed
window above is unchanged. The list RAM grows to 512 x 106. The checker
keeps the configuration each window was placed with, so the gap and the
first-arrival offset are those of the window's own rate.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - property
     - statement
   * - ``a_no_overlap``
     - a window appended to the list starts no earlier than the end of the
       previous window plus its gap ``G``, while that end is not yet past
   * - ``a_no_overlap_clocked``
     - the unit's own assertion of the same rule, taken as it is
   * - ``a_not_in_past``
     - a window never starts before last cycle's ``localTime``
   * - ``a_list_credit``, ``a_gate_credit``
     - list and GATE FIFO credits plus entries in flight plus entries held
       equal the depths, so no request is lost or placed twice
   * - ``a_group_room``
     - an open GATE group holds one to three grants, a GATE FIFO credit and
       list credit for the rest of its four grants
   * - ``a_count_range``, ``a_count_split``, ``a_pointers``
     - the list's count, unread count and pointers agree
   * - ``a_free_ahead``, ``a_free_after_prev``, ``a_free_after_append``,
       ``a_earliest_range``, ``a_span_range``, ``a_unit_reference``
     - lemmas: ``next_free`` is never behind ``localTime`` nor more than 2^28
       TQ ahead, is the latest window's end plus gap, and the stage 2 earliest
       arrival and spans are in range
   * - ``a_arrivals_apart``
     - a window appended to the list starts no earlier than the previous
       window's end plus the gap of that window's rate, ``G`` after a 10G
       window and ``G1`` after a 1G one
   * - ``a_entry_rate``
     - the listed rate is the discovery request's own, or the LLID's bit of
       the rate vector in the cycle the request was taken
   * - ``a_entry_first_arrival``
     - the entry's ``bd`` is its start plus ``LASER_ON + SYNC_TIME`` for a
       10G window and ``LASER_ON_1G + SYNC_TIME_1G`` for a 1G one
   * - ``a_prev_end``
     - lemma: the checker's record of the previous window's end and rate
       agrees with the unit's ``next_free``

The cover task reaches a window placed exactly at the previous end plus gap, a
discovery window placed behind an earlier window, the whole GATE FIFO credit
in use, a 1G window right behind a 10G one and a 10G window right behind a 1G
one, each at the exact gap, and a 1G discovery window.

1G frame buffer
---------------

``us1g_fec_order.sby`` takes ``bat_us1g_fec`` with a frame buffer of 4 words
(8 bytes) and a frame queue of 2, so that a short frame wraps the buffer
pointers and a third frame finds the queue full. The checker
(``formal/bat_fv_us1g_fec_chk.sv``) watches one frame, picked by any ordinal
among committed frames and held from reset, and one byte of it. It proves
that frames start only once committed, that bytes leave inside a frame from
first to last, and that the watched frame leaves with the context it arrived
with, its own length and the watched byte unchanged. With plain frames only
it also proves that the read never idles with a frame committed.

The environment keeps to the contract of ``bat_us1g_pcs``: packed slots,
``first`` in slot 0, one frame a cycle, each frame from ``first`` to ``last``,
and a cycle without bytes after a frame that ends good. Frames are plain,
because an FEC frame's readout waits for the decoder core, whose solver takes
some 90 cycles a codeword and is far beyond the depth. The FEC readout is
covered in simulation, where the same checker is bound into the unit bench
(``dv/unit/us1g_fec``) at full size and follows every frame of 64 ordinals.

This is a bounded proof of 16 cycles, which is deep enough to reach a
roll-back, a buffer drop, a wrap of the buffer pointers and a third frame out
(the cover task). It does not show the property for longer runs.

LLID ownership
--------------

``disc_free.sby`` takes ``bat_disc`` with its tables cut to four LLIDs by the
``LLIDS`` parameter (``LLID_N`` in the design) and proves that an LLID is never
handed out twice and never lost. It is a full proof by k-induction at depth 4.

The environment keeps to these rules, and every other input is free:

- Reset comes first, and later resets may come in any cycle. The sweep
  follows every reset, one LLID a cycle, as ``bat_time`` drives it, and no
  host read comes during it.
- Every LLID at an input is inside the table.

Time, configuration, horizon, MPCP messages, placements, sent REGISTERs, host
deregistrations and every ready are free. The proof therefore covers every
timeout and every order in which messages, the sweeper and the host meet in
the slot rotation, and also time that jumps or runs backwards.

``bat_fv_disc_chk`` keeps a shadow owner for each LLID: none (not yet swept
since reset), the free list, a link (REGISTERING or REGISTERED) or quarantine.
A second bit records that the LLID's deregister REGISTER has been pushed into
the REGISTER FIFO. The shadow follows the list's pushes and pops, the
deregistrations and the deregister REGISTER pushes, and the properties compare
it with the unit's own state.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - property
     - statement
   * - ``a_pop_listed``
     - an LLID taken from the free list was in it
   * - ``a_push_source``
     - during the sweep the list takes only LLIDs that it has not taken since
       reset, and after it only the quarantine head as that is released
   * - ``a_push_room``
     - the list is never full at a push
   * - ``a_dereg_linked``
     - every deregistration (sweeper, MPCP message or host) takes an LLID
       that a link holds
   * - ``a_release_built``
     - a released LLID is in quarantine and its deregister REGISTER is queued
   * - ``a_build_once``
     - one deregister REGISTER is queued for each quarantine, into a
       REGISTER FIFO with room
   * - ``a_counts``
     - after the sweep every LLID has an owner, the list level equals the
       shadow's listed LLIDs and the quarantine count its quarantined LLIDs
   * - ``a_link_states``
     - an LLID is REGISTERING or REGISTERED exactly when the shadow gives it
       to a link
   * - ``a_outputs_match``
     - the flops behind ``o_llid_active`` and ``o_llid_registered`` agree
       with the LLID states
   * - ``a_sweep_fill``
     - during the sweep the list holds exactly the LLIDs below the sweep
       address
   * - ``a_free_exact``, ``a_quar_exact``, ``a_pointers``,
       ``a_build_pending``, ``a_llid_range``
     - lemmas: each LLID is in the list's slots once when the shadow lists it
       and never otherwise, and the same holds for the quarantine FIFO and its
       built part. The pointers agree with the counts, the deregister REGISTER
       read in slot 3 is the entry at the build pointer, and the sweeper's
       LLID is inside the table.

The harness adds two lemmas of its own (``a_msg_queue``, ``a_reg_queue``):
queued messages name LLIDs of the table, and the REGISTER FIFO holds at most
its depth. Without them the induction step starts from queue contents that
the inputs cannot produce.

The cover task runs at two LLIDs, where the sweeper comes back to an LLID
soon enough. Within 20 cycles it reaches a deregistration by each route (host,
ONU request, refused REGISTER_ACK, MPCP timeout, missing REGISTER_ACK), two
LLIDs in quarantine with one deregister REGISTER queued, and a release back
to the list.

The proof also passed by hand at eight LLIDs, by k-induction at depth 4 with
bitwuzla in 90 s, before the state outputs came from flops of their own, and
was not run at that size again. Boolector did not finish that size within 10
minutes.

The checker sees REGISTERING and REGISTERED but does not tell FREE from
QUARANTINE in the state flops, which only the host's LLID_STATE read shows.
How long quarantine and the reset hold last is outside this proof. The MPCP
models and the unit testbench check those.

Statistics read-modify-write
----------------------------

``stats_rmw.sby`` takes one ``bat_stats_bank`` at four links, set by the
``LINKS`` parameter (``LLID_N`` in the design), and proves that every event is
counted exactly once, whatever the distance to the operations ahead of it on
its link, and that snapshots and clears meet it as the unit note says
(bat_stats, Pipeline and forwarding, Host read, Snapshot and clear). The
counters keep their full widths of 32 bits and 48 bits for the octets, so the
wrap is inside the proof. Two tasks prove the two bank shapes, each by
k-induction at depth 2:

- ``prove_slow``: two counters and the octet counter, which also covers the
  extra count of ``US_FEC_MARKED``.
- ``prove_fast``: one counter and no octets, as in the fast banks.

The environment offers one operation a cycle after the sweep (an event, a
read or a snapshot) on any link, and a clear of any link in any cycle. This
includes every order that ``bat_stats_group`` and the CLEAR_ALL sweep can
produce. Events count in fields that the bank holds, and a read may name any
counter.

``bat_fv_stats_chk`` stages the operations again on its own and keeps a
shadow word for each link in the bank's layout. In an event's add cycle its
field grows by ``inc``, its extra field by one and the octets by its bytes. A
snapshot zeroes the word in its add cycle, and a clear in the same cycle
comes after both. The sweep zeroes each link. A read expects the word that
its stage 1 sees, which leaves out the operation adding in that cycle, and a
snapshot expects the word that it adds to.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - property
     - statement
   * - ``a_read_in_time``, ``a_read_count``
     - every read is answered two cycles after it is offered, and only then,
       with the shadow count
   * - ``a_snap_in_time``, ``a_snap_word``
     - every snapshot hands out its word three cycles after it is offered,
       and only then, equal to the shadow word
   * - ``a_stage2_base``
     - the word that stage 2 adds to is the shadow word of its link
   * - ``a_values``, ``a_pipeline``, ``a_forward_regs``, ``a_link_range``
     - lemmas: the RAM word of each link, or the stage 3 word that is about to
       replace it, is the shadow word, and a cleared link's shadow word is
       zero. The bank's stages hold the operations offered, the write-back
       register is in the RAM, the RAM read of stage 1 is current unless the
       write-back register covers it, stage 2's cleared flag is the flag of
       its link, and every staged link is inside the RAM.

The cover task reaches within 16 cycles each forwarding distance (the
operation one, two and three ahead on the same link), an event after three
events on its link, a clear in the add cycle of an event on its link, and a
read of a cleared link while a write to it is pending. The slow task also
passed by hand at eight links (k-induction at depth 2, 37 s).

The queues, command slots and the split of fast counters over two banks in
``bat_stats_group``, and the sums into ``SNAP`` and the MIB answer in
``bat_stats``, are outside this proof. The unit testbench checks them against
its own model.

Results of the ownership and counting proofs
--------------------------------------------

Each proof file was run on its own with its tasks in sequence, on the shared
development machine:

.. list-table::
   :header-rows: 1

   * - proof
     - task
     - engine
     - depth
     - result
     - seconds
   * - ``disc_free``
     - prove
     - smtbmc boolector
     - k-induction, 4
     - PASS
     - 16
   * - ``disc_free``
     - cover, at two LLIDs
     - smtbmc boolector
     - 20
     - PASS, 7 of 7 reached
     - 30
   * - ``stats_rmw``
     - prove_slow
     - smtbmc bitwuzla
     - k-induction, 2
     - PASS
     - 24
   * - ``stats_rmw``
     - prove_fast
     - smtbmc bitwuzla
     - k-induction, 2
     - PASS
     - 7
   * - ``stats_rmw``
     - cover
     - smtbmc bitwuzla
     - 16
     - PASS, 6 of 6 reached
     - 3

The two files took 48 s and 37 s in all.

As for the other proofs, the scripts read the units' files as a separate
compilation unit with ``SYNTHESIS`` defined (``disc_rtl.units``,
``stats_rtl.units``), which drops the units' own assertions. The RAMs at
these sizes stay in flops.

``formal/bat_fv_disc_bind.sv`` binds the ownership checker into every
``bat_disc``, and ``formal/bat_fv_stats_bind.sv`` binds the bank checker into
every ``bat_stats_bank``, nine of them in ``bat_stats``. Both run at full size
with the unit testbenches. Their file lists are ``dv/unit/disc/disc_fv.f`` and
``dv/unit/stats/stats_fv.f``, and these rows of ``dv/tests/tests.txt`` use
them:

.. list-table::
   :header-rows: 1

   * - test
     - seeds
     - result
   * - ``disc_smoke_fv``
     - 1, 2, 3
     - pass
   * - ``disc_smoke_fv_rinit`` (random start state)
     - 3
     - pass
   * - ``disc_quar_release_fv`` (shortest quarantine, REGISTER path held)
     - 1, 2, 3
     - pass
   * - ``stats_repeat_fv``, ``stats_snapshot_fv``, ``stats_clear_fv``,
       ``stats_reset_fv``
     - 1, 2
     - pass

With the bank checker bound, a ``tb_stats`` run takes five to ten times as
long on the simulator, because every cycle compares all 256 links of nine
banks. All these rows also pass under Verilator.

We planted one-line faults in a copy of the RTL and ran the proof tasks and
the rows above against each, on the simulator. Every proof failed. The last
column names the first checker assertion that fired.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - fault
     - proof
     - simulation
   * - host deregistration also taken for a quarantined LLID
     - induction fails on ``a_dereg_linked``
     - both ``disc_smoke_fv`` rows fail on ``a_dereg_linked``
   * - quarantine head released before its deregister REGISTER is queued
     - induction fails on ``a_release_built``
     - both ``disc_smoke_fv`` rows pass, because every quarantine there
       outlasts its REGISTER. ``disc_quar_release`` and
       ``disc_quar_release_fv`` fail on every seed (the bench's ownership
       scoreboard sees an LLID free before its deregistering REGISTER is
       queued, and ``a_release_built`` fires)
   * - sweep pushes LLID 1 in place of LLID 0
     - fails at step 3 on ``a_push_source`` and ``a_sweep_fill``
     - both rows fail on ``a_push_source``
   * - write-back forwarding (three ahead) removed
     - both tasks fail on ``a_forward_regs`` and ``a_stage2_base``
     - the four ``stats_*_fv`` rows fail on ``a_stage2_base``
   * - snapshot does not zero the word it reads
     - both tasks fail on ``a_values``
     - the four rows fail on ``a_values``
   * - clear in stage 1's cycle not carried into stage 2
     - both tasks fail on ``a_forward_regs``, and a bounded run of 14 cycles
       from reset fails at step 8
     - ``stats_clear_fv`` and ``stats_reset_fv`` fail on ``a_stage2_base``.
       The other two rows send no clear.

How the RTL is read
-------------------

Yosys reads SystemVerilog with ``read_slang``, which stops on concurrent
assertions with implication, sequences, ``$past``, ``$stable``,
``$isunknown`` or ``$onehot0``. ``bat_grant``, ``bat_grant_list`` and
``bat_grant_rtt`` keep those under ``ifndef FORMAL`` and are read as they are.
The other files that the proofs use still have them, so the scripts read them
as a separate compilation unit with ``SYNTHESIS`` defined (``ds_rtl.units``,
``grant_rtl.units``), which drops all their assertions. For the RAM wrappers
this would select SRAM macros above 4,096 bits, so the expected-arrival list
RAM is read on its own at 512 x 106 with assertions ignored, and the grant
harness stops at elaboration if the list entry width changes. Once those files
guard their assertions the same way, these steps go and the units' own
one-expression assertions join the proofs.

Simulation
----------

Every checker module also runs on the simulator as concurrent assertions, bound
into its unit by a file of its own: ``bat_fv_ds_pcs_bind.sv`` (PCS checker,
rule checked rather than assumed), ``bat_fv_ds_mac_bind.sv`` (MAC checker with
its lemmas, also read by ``ds_mac_side.sby``) and ``bat_fv_grant_bind.sv``
(grant and list checkers). A test runs them through a file list that adds the
checker modules, the rule where it is used and the bind file to the unit's own
list. A checker that fires calls ``$error``, so the test fails, and ``make
lint`` reads these benches with Verilator like every other bench of the list.

.. list-table::
   :header-rows: 1
   :widths: 30 34 36

   * - tests
     - file list
     - checkers
   * - ``ds_throughput``, ``ds_cw_boundary``, ``ds_idle_cross``,
       ``ds_decode``, ``ds_drops``, ``ds_reset``, ``ds_rs_galois``
     - ``dv/unit/ds/ds.f``
     - rule, PCS, MAC with lemmas
   * - ``ds_pcs_smoke_fv``
     - ``dv/unit/ds_pcs_smoke/ds_pcs_fv.f``
     - rule, PCS
   * - ``ds_mac_smoke_fv``
     - ``dv/unit/ds_mac_smoke/ds_mac_fv.f``
     - rule, MAC with lemmas
   * - ``grant_smoke``, ``grant_smoke_rinit``
     - ``dv/unit/ctrl_smoke/grant.f``
     - grant, list

``ds_pcs_smoke_fv`` and ``ds_mac_smoke_fv`` repeat the smoke tests with the
same seeds and random start state. Every test of the table passes on the
simulator with the checkers of the current files. Under Verilator we ran
``ds_pcs_smoke_fv``, ``ds_mac_smoke_fv``, ``ds_cw_boundary`` and
``grant_smoke``. ``ds_pcs_overflow`` breaks the rule on
purpose to reach the overflow, so its list ``ds_pcs.f`` stays without the
checker.

The checkers of a further unit follow the same pattern:

- ``formal/bat_fv_<unit>_chk.sv`` holds each property once as an immediate
  assertion under ``FORMAL`` and once as a concurrent assertion with an
  ``$error`` message otherwise.
- ``formal/bat_fv_<unit>_bind.sv`` binds it into the unit and nothing else.
- A file list ``<list>_fv.f`` next to the bench's own list adds the checker
  and bind files, unless every test of the bench's list can take them.
- A row ``<test>_fv`` in ``dv/tests/tests.txt`` runs it with fixed seeds.

Each bound checker was shown to fire. We planted a fault in a copy of the RTL
outside the repository and ran the test on it:

.. list-table::
   :header-rows: 1
   :widths: 36 18 46

   * - fault
     - test
     - checker failures seen
   * - PCS deficit growing by 5 per codeword (``bat_ds_pcs``)
     - ``ds_pcs_smoke_fv``
     - ``a_state_exact``, ``a_occupancy_exact``, ``a_no_overflow``,
       ``a_no_underflow``, ``a_bound_exact``
   * - client /S/ bound one block short (``bat_ds_mac_sched``)
     - ``ds_mac_smoke_fv``
     - ``a_bound_exact``, ``a_rule_sched``, the rule's ``a_deficit_bound``
   * - window gap one TQ short (``bat_grant``)
     - ``grant_smoke``
     - ``a_no_overlap``, ``a_free_after_prev``, ``a_free_after_append``,
       ``a_span_range``
   * - unread count growing by 2 per append (``bat_grant_list``)
     - ``grant_smoke``
     - ``a_count_split``

The grant bench moves ``localTime`` forward by up to a million TQ in one cycle.
The grant lemmas are therefore stated against last cycle's ``localTime``,
which the unit itself samples, and they hold on that bench.

Results
-------

From one ``make formal`` on the shared machine with other jobs running (load
average about 12 on 8 cores), which took 1 min 52 s:

.. list-table::
   :header-rows: 1

   * - proof
     - task
     - engine
     - depth
     - result
     - seconds
   * - ``ds_pcs_bound``
     - prove
     - smtbmc yices
     - k-induction, 8
     - PASS
     - 9
   * - ``ds_pcs_bound``
     - cover
     - smtbmc yices
     - 40
     - PASS, 4 of 4 reached
     - 24
   * - ``ds_mac_side``
     - prove
     - smtbmc bitwuzla
     - k-induction, 5
     - PASS
     - 81
   * - ``ds_mac_side``
     - cover
     - smtbmc yices
     - 24
     - PASS, 4 of 4 reached
     - 38
   * - ``grant_overlap``
     - prove
     - smtbmc bitwuzla
     - k-induction, 8
     - PASS
     - 187
   * - ``grant_overlap``
     - cover
     - smtbmc bitwuzla
     - 20
     - PASS, 6 of 6 reached
     - 115
   * - ``us1g_fec_order``
     - bmc
     - smtbmc bitwuzla
     - 16, bounded
     - PASS
     - 135
   * - ``us1g_fec_order``
     - cover
     - smtbmc bitwuzla
     - 16
     - PASS, 5 of 5 reached
     - 267

The rows of ``grant_overlap`` and ``us1g_fec_order`` are from one
``make formal`` of the version with the 1.25 Gb/s path, on two cores
(``JOBS=2``) of the shared machine while other runs loaded it. Every task of
every proof passed, in 11 minutes for the whole target.

The ``ds_mac_side`` prove task took between 51 s and 101 s in six runs on the
same loaded machine. With yices the induction step of an earlier lemma set had
not ended after 14 minutes, where bitwuzla took 4, so the task uses bitwuzla.

On two cores (``JOBS=2``) of the shared machine, with other jobs keeping its
load average between 40 and 75, a ``make formal`` with the proofs side by side
passed every task in 17 min 24 s and used 4.3 CPU-minutes. The prove task of
``ds_mac_side`` was the longest, with 96 s of CPU time. The wall time there is
set by the load. The CPU time shows what two free cores would need, a little
over two minutes when both stay busy.

We also ran each proof with the other engines on the same loaded machine.
None is worth a change:

.. list-table::
   :header-rows: 1

   * - proof
     - task
     - engine in use, CPU seconds
     - other engines, CPU seconds
   * - ``disc_free``
     - prove
     - boolector, 18 to 27
     - bitwuzla 15, yices 21
   * - ``disc_free``
     - cover
     - boolector, 45 to 57
     - bitwuzla and yices timed out after 10 minutes
   * - ``ds_pcs_bound``
     - prove
     - yices, 11 to 13
     - bitwuzla 9, boolector 21
   * - ``ds_pcs_bound``
     - cover
     - yices, 31 to 38
     - bitwuzla 38, boolector 46
   * - ``ds_mac_side``
     - prove
     - bitwuzla, 96 to 106
     - boolector stopped unfinished after 14 minutes
   * - ``grant_overlap``
     - prove
     - bitwuzla, 50 to 60
     - yices 39, boolector timed out after 10 minutes
   * - ``grant_overlap``
     - cover
     - bitwuzla, 8 to 26
     - yices 7, boolector 42

The minutes given for the runs that did not end are wall time on the loaded
machine. The faster engines save at most 20 s of CPU time per task, which is
within the spread of one engine between runs there.

Each proof was also run against planted faults in a copy of the RTL or the
harness, and each run failed:

- The rule's bound weakened by one block: a bounded PCS run of 40 cycles fails
  on ``a_rule_state`` at step 16, and with that lemma taken out on
  ``a_occupancy_bound`` at step 22.
- The PCS deficit growing by 3 per codeword: the induction fails on
  ``a_state_exact``.
- The scheduler's mirror growing by 3 per codeword: the ``ds_mac_side``
  induction fails on ``a_delay_chain`` and ``a_hold_state``.
- An MPCP bound of 0 instead of 4 when the frame crosses no codeword
  boundary: the induction fails on ``a_bound_exact``.
- A client bound one block short: the induction fails on ``a_bound_exact``.
- ``next_free`` pulled up to ``localTime`` by an unsigned compare: the
  induction fails on ``a_free_ahead``, which is the 2^32 wrap.
- The placement taking the earlier of ``next_free`` and the earliest arrival:
  ``a_not_in_past`` fails at step 5.
- The 10G gap used after a 1G window, the 1G gap without its laser-off
  term, the 10G first-arrival offset on a 1G window, and the unicast rate
  forced to 10G: each fails the ``grant_overlap`` proof.

Equivalent mutants
------------------

Six mutants of ``dv/mutants/mutants.tsv`` survive their tests because they do
not change what the design does (``dv/mutants/equivalent.txt`` gives the
reasons). ``make mutants`` proves each of them equivalent on an unchanged copy
of ``rtl/`` and a copy with the mutant applied, with the job file
``dv/mutants/equiv_<id>.eqy`` (eqy, from any state) or
``dv/mutants/equiv_<id>.sby`` (SymbiYosys, from reset). A mutant counts as
equivalent only when its test passes and its proof ends in PASS. A failed, undecided, timed-out (after
15 minutes) or crashed proof counts it as a survivor, and so does a missing
job file.

.. list-table::
   :header-rows: 1

   * - mutant
     - unit
     - strategy
     - result
     - seconds
   * - 1
     - ``bat_ds_pcs``
     - sat and smtbmc bitwuzla, depth 5, on 764 partitions
     - PASS
     - 591
   * - 30
     - ``bat_dba``
     - smtbmc bitwuzla, induction depth 6, on 2 partitions
     - PASS
     - 225
   * - 40
     - ``bat_us1g_mac``
     - eqy, induction depth 3, on 1 partition
     - PASS
     - 276
   * - 32, 33, 35
     - ``bat_us1g_pcs``
     - miter of ``bat_us1g_pcs_frame`` from reset, k-induction depth 4,
       smtbmc yices
     - PASS
     - 146, 145, 85

These times are from one ``make mutants`` with ``JOBS=2`` on two cores of the
shared machine, at a load average between 25 and 50. Both proofs start first,
in the job pool of the mutant runs, and eqy runs two partitions at once. The
proof of mutant 1 starts Yosys once for each of its 764 partitions, which
makes it the longest step of ``make mutants``. In an earlier run, at a load
average near 40, it reached its 15-minute time-out and the target failed.
We tried grouping the bits of the wide data vectors into 68 partitions, but
stopped that run unfinished, so the job file keeps its 764 partitions. The
same job files with a wrong change
in place of each mutant (mutant 1 loading 2'd2 whenever ``c_live_r`` is set,
mutant 30 comparing ``r1_rest < 2``) end in FAIL, so each setup can tell an
equivalent mutant from a real fault.

The mutants of ``bat_us1g_pcs`` change its state only in cases that its
reachable states exclude, which an any-state proof cannot use. Each is proved
on a miter of the unit's delineation stage (``dv/mutants/bat_mut_us1g_pcs_frame.sv``):
both copies start in reset, every output is asserted equal, and invariants of
the stage (the two copies hold the same history and state except the running
disparity during a start or outside a burst, offsets in range, strike count
below 4, byte count during a start) are proved beside the outputs, never
assumed. Five facts of the stage's inputs are assumed: the gearbox never
sends 3 code-groups, a word that ends a burst carries none, the first
code-group's offset is -9 to 0 and the second's 1 to 6, and the fifth of
``localTime`` is at most 4. Each is argued from the RTL of the gearbox and
``bat_time`` in the miter's comments, but not proved. A miter of the whole
unit with abc pdr had not ended after 5.5 minutes and was stopped. The same
job with a wrong change of each line (``ui < 50``, ``frame != PLAIN``, and
clearing ``bad`` on the carrier) fails its induction. The times above are
from one ``make mutants MUTANTS="32 33 34 35"`` and one of rows 36 to 43
with ``JOBS=2`` at a load average near 23.

Not proved
----------

- The FEC buffer's data path (that each kept block leaves once, in order) is
  not proved, only its occupancy.
- The overflow behaviour after ``o_fatal`` is outside the PCS proof, because
  the rule excludes an overflow.
- Placement is proved with the configuration held and ``localTime`` advancing
  by at most one TQ per cycle. A configuration change between placements and
  a schedule running beyond 2^27 TQ are not covered.
