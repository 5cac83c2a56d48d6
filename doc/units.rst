Batna-OLT units
==============

The block is eleven units in one clock domain. The shared types are in
``bat_pkg``, and ``bat_olt`` connects the units by name. This note gives each
unit's contract with its neighbours: what crosses each link, when, and what
happens when requests meet. The ports themselves are those of the instances in
``bat_olt``.

Common rules
------------

- Every link between units is valid/ready unless it is listed as a pulse. A
  pulse link has no ready and its receiver takes every pulse.
- Every unit drives a full ``evt_vec_t`` with its own events as one-cycle
  pulses and zero elsewhere. The top ORs them and ``bat_stats_port`` counts
  them. Each event index belongs to one unit.
- ``bat_time`` drives ``o_sweep_busy`` for the 256 cycles after ``i_rst_n`` is
  released, with ``o_sweep_addr`` counting 0 to 255. Each unit that owns a
  per-LLID RAM writes its reset value at ``sweep_addr`` in those cycles. Host
  window requests are not issued during the sweep.
- RAMs are reached only through ``bat_ram_1p`` and ``bat_ram_2p``. Both read
  with one cycle of latency. ``bat_ram_1p`` leaves ``o_rdata`` undefined after
  a write. ``bat_ram_2p`` must not be read at the address it writes in the same
  cycle, and an assertion checks it. Flop FIFOs use ``bat_fifo``, and the signal
  detect input goes through ``bat_sync``.
- Host windows (``host_req_t``) are held valid until the unit answers with a
  one-cycle ``ack`` carrying ``rdata``. A unit answers within 6 cycles of the
  request, so ``bat_regs`` meets the 8-cycle PREADY bound.

bat_time
--------

``o_now`` is a register. It is zero, with fraction zero, in the cycle that ends
with the first clock edge at which ``i_rst_n`` is sampled high, and each edge
after that adds 4 fifths. ``o_sweep_addr`` is zero in that same cycle. The fraction
therefore runs 0, 4, 3, 2, 1 and ``tq`` advances by 0, 1, 1, 1, 1. The
package functions ``time_add``, ``time_round``, ``ltime_round`` and ``tq_diff``
are the only time arithmetic in the design. Every comparison of two times is a
signed 32-bit difference.

bat_ds_mac
----------

Input. Frames from the client pass a small skid buffer and are cut through. At
the first beat the LLID check, the broadcast bit and the reset discard rule
apply (see the interface specification, Client streams and Resets).

Output. ``o_xgmii[0]`` and ``o_xgmii[1]`` carry the two blocks of each cycle
as XGMII characters, slot 0 first, every cycle (idle when there is nothing to
send). A frame is: /S/ and the seven preamble bytes, DA to pad, FCS, /T/. An
errored frame ends with a block of eight /E/ characters in place of the rest
of the frame and its /T/. ``o_side[s].sop`` marks the block holding /S/, with
the codeword data position that MAC Control predicts for it and the FEC buffer
bound it computed.

Multiplexer. At each frame boundary the choice is REGISTER, then GATE, then
client. MPCP frames start at byte 0 of slot 0. ``o_reg_ready`` and
``o_gate_ready`` pulse when a descriptor is taken. ``o_reg_sent_valid`` pulses
in the cycle a REGISTER's /S/ block leaves, echoing its descriptor. A GATE is
checked when it is taken: it is cancelled when its timestamp plus
``GATE_LEAD`` is later than its first grant's start, or when it is unicast and
its LLID is not in ``i_llid_active``. ``o_gate_done_valid`` pulses once for
every GATE taken, with ``cancelled`` set for one not sent.

Timestamp. The timestamp is ``time_round`` of ``i_now`` in the cycle the /S/
block leaves, written into the frame before the FCS is computed over it.

Timing. A descriptor takes part in the choice from the second cycle after it
is presented. An MPCP frame's /S/ block leaves exactly 4 cycles after its
``o_reg_ready`` or ``o_gate_ready``, and ``o_gate_done_valid`` follows one
cycle after the ready. While an MPCP frame is eligible, client frames wait for
its start. Configuration fields in an MPCP frame are sampled when its
descriptor is taken. A GATE carries only ``count`` grants, and a discovery GATE
carries grant 0 and then the sync time. ``EV_DS_FRAME``, ``EV_DS_GATE_SENT``
and ``EV_DS_REG_SENT`` pulse in the cycle the /S/ block leaves, and ingress
events and ``EV_DS_GATE_CANCEL`` one cycle after their cause.

Errors. An error block fills the whole block where the missing or errored beat
would have started, and may replace up to four bytes already begun. The gap is
measured as if /T/ were in the first lane after it. With TUSER error the last
beat's data is not sent. An oversize frame is cut at byte 1,984. An underrun
is any cycle inside a frame with TVALID low. ``EV_DS_RESET_DISCARD`` pulses at
the first discarded beat. Note that the first frame after every sweep is
discarded, even from a client that was reset at the same time.

MAC Control. The unit mirrors the PCS codeword phase ``p`` and deletion
deficit ``d`` block by block and applies the hold ``P`` of the interface
specification. The first block in a cycle with ``i_sweep_busy`` low takes
codeword position 0. ``N`` counts blocks from the /S/ block up to, not
including, the block in which the next frame could start by Deference, so when
a start at byte 4 is possible the block holding the last gap bytes belongs to
the next frame. No /S/ block leaves while ``d`` is non-zero. The gap is kept at
an average of 12 bytes by a deficit idle count, which changes only at a
nominal start, so extra idle from a hold or from MPCP alignment leaves it
alone.

A client frame's length is not known at its /S/ block, so ``o_side.bound`` is
``4 floor((p + 253) / 27)`` for a client frame, the largest ``P`` any frame can
have from position ``p``, and ``max(4 floor((p + 10) / 27), 4)`` for an MPCP
frame. The hold always uses the exact ``P``.

bat_ds_pcs
----------

The PCS encodes each XGMII block to 64B/66B, deletes all-idle blocks while its
deficit is non-zero, scrambles, and passes data blocks through the FEC buffer
(two banks of 32 blocks in flops) while the RS encoder computes parity at 16
symbols per cycle. The four parity blocks follow every 27th data block. The
latency from ``i_xgmii`` to ``o_pma_data`` for an /S/ block with zero deficit
is exactly ``L_DS_CYCLES`` (10) cycles, slot preserved.

The buffer's constant base is 2 blocks, and ``i_side.bound`` is at least the
number of blocks that the frame can displace, so occupancy stays at or below
2 + bound until the next /S/ block, and at most 42. Within a cycle slot 0 is
decided before slot 1, so a 27th data block in slot 0 already lets an idle
block in slot 1 be deleted, and MAC Control's mirror does the same. Blocks
offered during the sweep are ignored. The codeword position and deficit start
at the first cycle after the sweep, and ``o_pma_laser_en`` rises with the
first block of the first codeword, 10 cycles later. Only blocks of eight /I/
are deleted. A control block mixing /I/ and /E/ is encoded 0x1E with a code
per lane, and any other block that cannot be encoded becomes eight /E/.

If the buffer would overflow, ``o_fatal`` rises and stays high until
``i_rst_n``, ``EV_FEC_BUF_FATAL`` pulses once, and from then on only scrambled idle
blocks leave, with no parity and the laser on.
Assertions check, at every /S/ block, that the deficit is zero and that the
codeword position equals ``i_side.phase``, and that occupancy never exceeds
``i_side.bound``.

bat_us_sync
-----------

The unit searches all 132 windows that start in the newest 132 bits for the
burst delimiter within ``BD_TOL`` bit errors, takes the first (earliest)
match, locks the bit offset and emits two aligned blocks per cycle. It holds
blocks back far enough that every block leaves with its final kind: the four
blocks before the end delimiter are ``BK_PARITY``, the block before them is
``BK_LAST_DATA``, and in a full codeword the 27th data block is
``BK_LAST_DATA`` and the next four are parity. ``cw_start`` marks the first
block of each codeword, ``burst_start`` the first block after the delimiter,
and ``burst_end`` the last parity block. The end delimiter itself is not
passed on. A burst cut at its window end ends with ``burst_end`` on whatever
block was last, which then is not a parity block, and the decoder treats that
unfinished codeword as uncorrectable. ``o_tag`` is valid with the
``burst_start`` slot and holds the window's LLID, the discovery flag, the
delimiter's arrival time to the line bit and the seed.

The arrival time is the ``localTime`` of the cycle in which the delimiter's
first bit was on ``i_pma_data``, plus its bit offset in that word. The first
block after the delimiter leaves on ``o_slot`` 11 cycles after that cycle.

Special cases are settled as follows:

- A cut burst ends on its latest data block that started no later than the
  window end plus ``WIN_TOL``. Later blocks are dropped, so ``burst_end``
  never lands on a parity block of a cut burst.
- A delimiter inside an active discovery burst truncates the old burst the
  same way, counts ``EV_COLLISION`` and starts the new burst.
- A second delimiter in a unicast window, or one in a cancelled window, is
  unexpected. An inactive LLID is checked first and gives ``EV_BURST_DEREG``.
  Delimiters during the sweep are ignored.
- ``EV_COLLISION`` is counted here. Signal detect that falls inside an open
  discovery window with no delimiter
  seen while it was high counts a collision.
- The receiver reset is pulsed once per window, cancelled windows included,
  and skipped when that window's delimiter has already arrived.
- A window is popped 4 TQ plus ``WIN_TOL`` before its earliest accepted
  delimiter, so ``bat_grant`` must mark a cancelled window before then.
  ``o_missed_valid`` follows ``localTime`` by about 5 cycles. The window
check pops ``i_win`` in time order as described in the interface
specification, Upstream burst reception. ``o_missed_valid`` pulses with the
LLID of each missed unicast window.

bat_us_fec
----------

Two decoder lanes take codewords in turn. Each computes syndromes at 16
symbols per cycle, runs an inversionless Berlekamp-Massey solver at two
iterations per cycle, and runs Chien search and Forney at 16 positions per
cycle. Blocks wait in a 64-deep delay RAM. Every block leaves exactly the same
number of cycles after it entered (the latency, under 80), parity removed.
Corrections are applied only to a codeword whose root count equals its locator
degree. Every data block of any other codeword leaves with ``bad`` set.
``burst_start`` and the tag travel with the first data block, and
``burst_end`` with the last data block of the burst. Each codeword pulses one
of ``EV_FEC_CW_OK``, ``EV_FEC_CW_CORR`` and ``EV_FEC_CW_FAIL`` at its verdict,
before its blocks leave, and ``o_sym_corr`` carries the number of symbols
corrected (parity included) with ``EV_FEC_CW_CORR``, zero otherwise.

The latency is 56 cycles. A codeword passes when the locator degree equals
the solver's length, every root lies in a transmitted position, and no
correction sets a pad bit. In a codeword that passes, bit 1 of every data block
is rebuilt as the inverse of the corrected bit 0. A failed codeword's blocks
leave exactly as received. Blocks outside any codeword, such as those after a
reset in mid-burst, leave marked bad. The delay RAM is 64 x 144 because each
slot's control fields are stored with its block.

A lane can take a new codeword 17 cycles after its previous one, and the tag
FIFO holds 8 bursts. A codeword must therefore start at least 35 blocks after
the one two places before it. The smallest legal grant and gap
(``LASER_ON + SYNC_TIME + LASER_OFF + GUARD`` of at least 5 TQ) keep to this.

bat_us_mac
----------

The descrambler is loaded with the tag's seed at each ``burst_start``. The unit
decodes 64B/66B, delineates frames, checks the preamble CRC-8, the LLID (the
window's LLID, or the broadcast LLID in a discovery window) and the FCS, and
drops and counts each failing frame once, under the first failing check in that
order. A frame with an invalid block or cut by the burst end is counted as
``EV_US_CODE_DROP``. A frame with any block marked bad is dropped if it fails
FCS, and otherwise delivered with TUSER error and counted as
``EV_US_FEC_MARKED``, except that an MPCP frame with a bad block is dropped.

MPCP frames (EtherType 0x8808) never reach the client. REPORT, REGISTER_REQ
and REGISTER_ACK leave on ``o_msg`` with the RTT computed from the tag's
arrival time and the frame's timestamp. A REPORT also leaves on ``o_rpt``.
When ``i_msg_ready`` or ``i_rpt_ready`` is low the message is dropped and
counted as ``EV_US_MPCP_DROP``; both queues are sized so that this cannot
happen at the GATE rate. Other opcodes are dropped and counted the same way.

Checks run in this order: block coding (an invalid block, a start inside a
frame, a cut, a length under 64 or over 2,000 bytes with FCS), CRC-8, LLID,
FCS. Control codes in start-at-byte-4 and terminate blocks are not checked,
and an all-control block must hold only idle or error codes. Each MPCP message
is offered for one cycle. A REPORT counts as passed only when both
``i_msg_ready`` and ``i_rpt_ready`` are high. The RTT is the low 16 bits of the
rounded difference. ``EV_US_FRAME`` and ``EV_US_FEC_MARKED`` pulse when the
client takes a frame's last beat.

Client frames pass through a 256-beat output FIFO in RAM. A frame is written as
it arrives and committed at its end. If the FIFO cannot hold it, or it fails a
check, it is rolled back and counted.

bat_disc
--------

bat_disc owns the LLID states (flops), the free list (flops, 256 x 8), the ONU
MAC and last-seen RAMs and the quarantine FIFO. Its LLID-state pipeline, with
its slot order, stalls and forwarding, is specified in the protocol model note
(MPCP protocol models). The handshake is that of the architecture, with these
rules:

- A discovery window is requested every ``DISC_PERIOD`` while ``DISC_EN`` is
  set and ``o_disc_hold`` is low. ``o_disc_hold`` is high for ``ONU_TIMEOUT``
  plus 6,400 TQ after the sweep. The 6,400 TQ cover the longest one-way delay
  with Lds, because a GATE sent just before the reset can still restart an
  ONU's timer when it lands.
- The REGISTER_ACK grant (length ``ACK_LEN``) is requested only after
  ``i_reg_sent_valid`` for that LLID's REGISTER. ``i_place_valid`` reports the
  placed window. With no REGISTER_ACK by the window's end plus 1,000 TQ the
  LLID is deregistered.
- Every REPORT and REGISTER_REQ from an LLID refreshes its last-seen time, and
  every REPORT's RTT is written to the RTT RAM through ``o_rtt_wr`` so that
  windows placed later follow a drifting fiber.
- Deregistration sends a REGISTER with the deregister flag and puts the LLID in
  quarantine until ``now + max(i_horizon, ONU_TIMEOUT) + 6400``, for the same
  reason. An LLID is released
  only after its deregister REGISTER has been queued.
- An MPCP timeout deregisters an LLID between ``ONU_TIMEOUT`` and
  ``ONU_TIMEOUT`` + 13,200 TQ after its last MPCPDU. A missing REGISTER_ACK
  deregisters it between 1,000 and 9,100 TQ after the window end. A refused
  REGISTER_ACK, or one that echoes another port, deregisters the LLID at once.
  ``ONU_TIMEOUT`` values above 2^27 - 2^14 TQ act as that maximum.
- A REGISTER_REQ during the reset hold is dropped without a count.
- ``i_missed_valid`` is counted by the port counters only. A missed
  REGISTER_ACK window is found by its deadline.

bat_dba
-------

The allocator runs one pass at each cycle boundary and sends its grants to
``bat_grant`` as requests on the ``dba`` port. The rules that decide each
grant are in the interface specification (Allocation). This section gives the
pipeline that applies them and the contract with the neighbouring units. A
pass streams the LLIDs through three phases, one LLID per cycle in each.

Boundaries. The first boundary is the first cycle after the sweep. A boundary
latches ``DBA_CYCLE``, the burst overheads, ``GATE_LEAD``, ``DBA_POLL``,
``ONU_TIMEOUT``, ``i_horizon``, ``i_llid_registered`` and ``localTime``, and
the next boundary is the first cycle whose ``localTime`` is at or past the
latched ``localTime`` plus the latched cycle. A boundary that comes while a
pass is still running waits for it to end, and the new pass then latches its
values in the first cycle with no pass running. The pass length bound keeps
this from happening at any ``DBA_CYCLE`` that the registers accept. A cycle
whose ``localTime`` is before the last boundary's is also a boundary. This
never happens while ``localTime`` runs, but a ``localTime`` that is moved
(a testbench preset) then starts a pass at once instead of waiting for the
old boundary time to come round.

Phases. With ``b`` the boundary cycle and ``s`` the pass's first LLID:

- Scan. LLID ``(s + i) mod 256`` is read in cycle ``b + 1 + i``. Its demand
  is formed in three cycles, ``F(gb)`` and ``F(q)`` come from two
  ``bat_dba_size`` pipelines nine cycles later, and the guaranteed decision
  is taken 13 cycles after the read, one LLID per cycle in rotation order.
  The applied configuration and the eligibility are written back 2 cycles
  after the read, the credit and stamp at the decision. Each served LLID is
  appended to the served list with its footprint and unmet excess. The scan
  ends in cycle ``b + 271``.
- Excess rounds. Each round streams the served list once: a setup cycle that
  forms the share, one cycle per entry and 4 cycles to drain. Four rounds of
  ``n`` served LLIDs take at most ``4 (n + 5)`` cycles.
- Greedy and issue. One more stream over the list hands out the remainder in
  rotation order and pushes each final grant into an 8-deep grant queue. A
  list entry is read only when the queue has room for it and for every grant
  still in the pipeline. The head of the queue is offered to ``bat_grant``.

Pass length. While ``i_req_ready`` is high a pass offers its last request at
most 1,580 cycles after its boundary (256 served LLIDs, four rounds, one
split grant), and every cycle in which a request is offered and not taken
adds at most one cycle. An assertion checks 1,600 cycles less those waiting
cycles. At the top level ``bat_grant`` takes an allocator request only as
fast as ``bat_ds_mac`` takes GATEs. In ``dba_many_llids`` (256 LLIDs, up to
255 grants a pass) the last request of a pass was taken at most 2,009 cycles
after its boundary, inside the 4,096 cycles of the interface specification
(Numbers) and far below the shortest cycle of 15,625 TQ (19,531 cycles).

Division. ``T(b)`` uses two ``bat_dba_recip`` units, one dividing by 27 and
one by 5. Each multiplies by ``floor(2^18 / d)``, which gives the quotient or
one less for every 18-bit input, and corrects it by comparing the remainder
with ``d``. It takes one input per cycle and its ``o_valid`` follows
``i_valid`` by 3 cycles. ``bat_dba_size`` adds 91 and 299 to ``b`` and shifts
by 3 to get ``D`` and ``D + 26``, divides by 27, forms
``2 (D + 4C + 2) + 4``, divides by 5 and adds the four burst overheads, in 9
cycles.

State. Every table is a ``bat_ram_2p`` read by the scan and written at the
addresses the scan has passed, so a read never meets a write at one address.
The sweep clears the configuration, account and REPORT tables, and
``i_rst_n`` clears the flags.

.. list-table::
   :header-rows: 1
   :widths: 18 16 14 52

   * - table
     - unit
     - size
     - contents
   * - configuration
     - ``bat_dba_scan``
     - 256 x 32
     - admin enable, maximum and guaranteed rate as the last pass applied
       them, eligible in the last pass
   * - pending writes
     - ``bat_dba_scan``
     - 512 x 31
     - the last ``LLID_CFG`` write of each LLID, one bank per epoch, with a
       pending flag per bank and LLID in flops
   * - account
     - ``bat_dba_scan``
     - 256 x 37
     - guaranteed credit (21 bits, at most 3 Gb) and last-grant stamp
       (16 bits)
   * - REPORT
     - ``bat_dba_rpt``
     - 256 x 32
     - queued bytes of the latest REPORT, with a fresh flag per LLID in flops
   * - served list
     - ``bat_dba_excess``
     - 256 x 44
     - LLID, footprint (17 bits) and unmet excess (19 bits) of each served
       LLID in rotation order

Configuration writes. ``bat_regs`` passes every host write of
``LLID_CFG[n]`` on ``i_cfg_wr``, a pulse in the cycle its window writes its
own table, at most one every second cycle. The allocator takes every pulse
into the bank of the current epoch and sets that LLID's pending flag. The
epoch flips at each boundary, and the scan reads only the other bank, where
it applies and clears a pending write as it reads the LLID. A write in the
boundary cycle or before it is therefore applied by that boundary's pass and
a later one by the next pass, whichever LLIDs the scan has reached. Of
several writes to one LLID between two boundaries the last one counts.

REPORTs. ``bat_us_mac`` offers each REPORT to ``bat_regs`` and to the
allocator at once (``o_rpt``), and it counts as taken only when both are
ready, so the top gates each one's valid with the other's ready. The
allocator queues REPORTs in a FIFO of 8 and writes one per cycle to the
REPORT table, setting the LLID's fresh flag. ``o_rpt_ready`` is low in reset,
in the sweep and while the FIFO is full. A REPORT for an LLID that is not
REGISTERED when it is dequeued is dropped and counted in ``DBA_RPT_DROP``.
With an empty FIFO a REPORT taken in cycle ``t`` is written in cycle
``t + 1``, unless the scan reads its LLID in that cycle, when it waits one
cycle.

A REPORT meeting the pass. The scan reads LLID ``n``'s REPORT and clears its
fresh flag in the same cycle, and gives the flag back at the decision when it
does not serve ``n``. A REPORT written before that cycle is used by the pass.
One written later sets the flag again, so the next pass uses it whether this
pass served the LLID or not.

Requests. Each grant is one request, or two for a split grant (the first with
``last`` clear), with the lengths of the interface specification. Requests
leave in the pass's rotation order. The head of the grant queue is offered
only while its LLID's ``i_llid_registered`` bit, read in the cycle offered,
is set. When the bit is clear the grant is dropped, the second half of a
split grant included, so no grant follows a deregistration that was visible
in that cycle, and a request already offered is withdrawn when its LLID is
deregistered before ``bat_grant`` takes it. A grant already taken by
``bat_grant`` follows the GATE cancel rule of ``bat_ds_mac``.

Deregistration. An LLID deregistered after the boundary stays eligible for
that pass and is charged its footprint, but its request is dropped. The next
pass finds it not eligible, so its credit becomes zero and its next eligible
pass polls it. Its fresh REPORT is cleared only when a pass serves it, and
REPORTs for it are dropped while it is not REGISTERED.

Admin disable. A write that clears admin enable is applied at the next
boundary like any other ``LLID_CFG`` write, so a running pass still grants
the LLID. From the next pass it is not eligible and its credit is zero.

Reset. ``i_rst_n`` in the middle of a pass abandons it: the flags, queues and
pipelines are reset, ``o_req_valid`` and ``o_rpt_ready`` fall in the first
cycle of the reset, and the sweep clears the tables. No request is offered
until the sweep is over, and the first pass, at the first cycle after it,
starts at LLID 0 with every credit, REPORT and stamp at zero.

Status. ``o_status.busy`` is high from the cycle after the boundary to the
pass end, the cycle after the last request is taken or dropped. At the pass
end ``o_status.overload`` takes that pass's result and ``o_passes`` counts
it, both visible in the next cycle, when ``o_overload`` also pulses if the
pass left an LLID out. That pulse sets ``IRQ_STATUS.DBA_OVERLOAD``.
``o_rpt_drop`` counts dropped REPORTs and wraps at 2^32.

bat_grant
---------

bat_grant takes requests from bat_disc first, then the allocator, then the host
FIFO, and places each at ``A = max(next_free, now + GATE_LEAD + RTT + 200)``
(RTT zero for discovery). 200 TQ bounds the GATE queue's drain time. The window
ends at ``A + len`` (``A + len + 12512`` for discovery) and ``next_free``
becomes that end plus ``LASER_OFF + GUARD``. Whenever ``next_free`` falls
behind ``now`` it is moved up to ``now``, so a stale value never looks like a
future time after a long idle period. Requests with ``last`` clear are grouped,
up to four for one LLID, into one GATE. ``o_horizon`` is ``next_free - now``.

A request with ``last`` clear opens or extends a GATE group. The group closes
with the request that has ``last`` set, with its fourth grant, when the next
request is a discovery request or for another LLID, or when no request joins
it for 8 cycles. A discovery request always has a GATE of its own. One request
is taken per cycle, and ``now`` in the placement rule is ``localTime`` one
cycle after the request is taken. ``o_horizon`` is registered and zero when
``next_free`` is not ahead of ``now``.

Each window is appended to the expected-arrival list (512 entries in RAM) in
placement order, which is time order. When the list is full no request is
taken. A cancelled GATE marks its windows cancelled before ``bat_us_sync`` pops
them. A cancel that arrives after its windows were popped is ignored. The RTT
RAM (256 x 16, single port) serves the sweep, then ``i_rtt_wr``, then a host
read, then a placement read. A host read is answered 2 cycles after the
request, or 3 when an RTT write meets it.

bat_regs
--------

bat_regs implements the register map of the interface specification. It owns
the configuration (``o_cfg``), the LLID_CFG and LLID_REPORT RAMs, the host grant
FIFO, the interrupt and the APB slave. RAM windows of other units go out on
``o_disc_host`` (``sel`` 0 ONU_MAC_LO, 1 ONU_MAC_HI, 2 LAST_SEEN, 3
LLID_STATE) and ``o_grant_host`` (``sel`` 0 RTT). Interrupt status bits are set
by the matching events of ``i_evt`` and by ``i_fatal``. REPORTs from
``bat_us_mac`` wait in an 8-deep FIFO and are written to LLID_REPORT in cycles
the host does not use. Every host write of ``LLID_CFG`` that completes
without PSLVERR is passed to the allocator on ``o_cfg_wr`` with the stored
fields, one cycle after the access starts its window.


bat_stats
---------

With ``STATS_EN = 1`` the top instantiates ``bat_stats`` in place of
``bat_stats_port``, which it contains. The units that see a per-link event
report it on a per-LLID event port of their own, with the link index and,
for frames, the byte count. ``bat_stats`` counts them in RAM by
read-modify-write, with forwarding for back-to-back events on one link, and
answers the host's ``MIB`` window, ``STATS_CMD`` and ``SNAP`` reads through
``bat_regs``. The event ports, the worst-case event rate, the queue depths
and the RAM layout are given here with the unit.

bat_stats_port
--------------

One 32-bit counter for each event of ``evt_vec_t``, plus the corrected-symbol
counter. ``i_clear`` zeroes them all. An event in the clear cycle lands after the
clear, so that counter then reads one.
