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
Corrections are applied only to a decoded codeword whose root count equals its
locator degree. Every data block of any other codeword leaves with ``bad`` set.
``burst_start`` and the tag travel with the first data block, and
``burst_end`` with the last data block of the burst. Each codeword pulses one
of ``EV_FEC_CW_OK``, ``EV_FEC_CW_CORR`` and ``EV_FEC_CW_FAIL`` in the cycle its
first block leaves, and ``o_sym_corr`` carries the number of symbols corrected
(parity included) with ``EV_FEC_CW_CORR``, zero otherwise.

The latency is 56 cycles. A codeword passes when the locator degree equals
the solver's length, every root lies in a transmitted position, and no
correction sets a pad bit. In a codeword that passes, bit 1 of every data block
is rebuilt as the inverse of the corrected bit 0. A failed codeword's blocks
leave exactly as received. Blocks outside any codeword, such as those after a
reset in mid-burst, leave marked bad and are not counted.

Lanes
~~~~~

A codeword's first pair is the cycle of its first block, or the next cycle
when that block is in slot 1. A lane works on a codeword for 17 cycles from
its first pair. Each codeword is offered the lane that the latest decoded
codeword did not take, and it is decoded when all of these hold:

- its first pair is at least 17 cycles after the first pair of that lane's
  latest codeword,
- its burst does not end within the codeword's first cycle (such a codeword
  holds at most two blocks and cannot pass), and
- its burst has a tag entry.

Any other codeword takes no lane. Its blocks leave as received with ``bad``
set, no verdict or correction of another codeword is applied to them, and it
counts as ``EV_FEC_CW_FAIL``. The lanes and counts of the codewords after it
are not disturbed. A codeword that starts on a parity block is not counted
when it takes no lane, which only a framing that ``bat_us_sync`` never sends
can cause.

The tag FIFO holds 8 bursts. A burst takes an entry when its first block
enters and frees it as that block leaves, so a burst has no entry when its
first block enters while 8 bursts with an entry entered in the 54 cycles
before it. None of its codewords is decoded, and its first block leaves with
``o_tag`` still holding the tag of the latest burst that had an entry.

Spacing decoded in full
~~~~~~~~~~~~~~~~~~~~~~~

Every codeword gets a lane, and every burst a tag entry, when each codeword
starts at least 34 blocks after the codeword two places before it. When that
codeword starts in slot 0, 33 blocks are enough.

Bursts in separate windows keep to this spacing when

    ``LASER_ON + SYNC_TIME + LASER_OFF + GUARD >= WIN_TOL + 4`` TQ.

The tightest case is three bursts of one shortened codeword each. A grant for
such a burst covers 7 line blocks in 3 TQ, the next delimiter comes the
overhead sum after that, and each burst may land up to ``WIN_TOL`` from its
expected time. The first and third delimiters are then at least 14 TQ (17.5
cycles) apart, and each burst's first block reaches the decoder a fixed time
after its delimiter. The reset values of the registers give 118 TQ. The
registers accept smaller values, so placement must enforce the rule: after
each window ``bat_grant`` should add the shortfall,
``max(0, WIN_TOL + 4 - LASER_ON - SYNC_TIME - LASER_OFF - GUARD)`` TQ, to
``next_free``. This release does not, and below the rule the codewords of
neighbouring bursts can be marked instead of decoded.

Discovery bursts that meet in one window, and bursts cut short by a delimiter
inside them, can come as close as one cycle. Their codewords are then marked
as above whenever a lane or a tag entry is missing.

Delay RAM
~~~~~~~~~

Blocks wait two cycles before they are written to the delay RAM. By then the
parity blocks after a codeword's last data block have arrived, so when the
burst ends on one of them, ``burst_end`` moves to that data block before it
is stored. A RAM entry keeps the slot layout (64 x 144). The first block of a
codeword that takes no lane is stored with block kind 3, which no input block
has, and on that block ``cw_start`` then marks a burst without a tag entry. A
second tracker at the RAM output gives lanes only to the codewords stored with
``cw_start``, so it hands out the same lanes and block indices as the tracker
at the input.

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

The allocator is not part of this release, and the host grant FIFO is the only
source of unicast grants. The rules below are fixed now so that the
allocator's tests can be written against them.

- A pass runs at each cycle boundary over the registered LLIDs with admin
  enable set. Each LLID gets at most one grant per cycle, sized by the byte to
  TQ arithmetic of the interface specification and charged its whole
  footprint (grant length plus ``LASER_OFF + GUARD``).
- Capacity is the cycle length less every window placed since the last pass
  by anyone else (discovery, REGISTER_ACK and host grants). Any excess is
  carried into later passes, so the schedule pointer stays within one cycle
  of the allocator.
- When the LLIDs with work do not all fit, the pass serves as many as fit
  with payload, and the next pass starts at the first LLID left out. An LLID
  left out keeps its guaranteed credit, and no registered LLID waits longer
  than half of ``ONU_TIMEOUT`` for a grant.
- An LLID with nothing queued gets a REPORT-only polling grant once per
  polling interval.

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
the host does not use.


bat_stats_port
--------------

One 32-bit counter for each event of ``evt_vec_t``, plus the corrected-symbol
counter. ``i_clear`` zeroes them all. An event in the clear cycle lands after the
clear, so that counter then reads one.
